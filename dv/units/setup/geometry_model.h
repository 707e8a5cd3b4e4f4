// Reference model of triangle setup and binning, written from the setup specification
#pragma once

#include <cstdint>
#include <vector>

namespace geometry {

typedef __int128 wide_t;

struct Area {
  int width = 0;
  int height = 0;
  int msaa4 = 0;
};

struct Vertex {
  int64_t x = 0;
  int64_t y = 0;
  uint32_t z = 0;
  uint32_t w = 0;
  uint32_t index = 0;
};

struct Edge {
  int64_t a = 0;
  int64_t b = 0;
  int64_t c = 0;
  int tie = 0;
};

struct Box {
  int x0 = 1;
  int y0 = 1;
  int x1 = 0;
  int y1 = 0;
  bool empty() const { return x0 > x1 || y0 > y1; }
};

struct Setup {
  Edge edge[3];
  Box box;
  uint32_t z_ref = 0;
  uint32_t dzdx = 0;
  uint32_t dzdy = 0;
  uint32_t bary[3] = {0, 0, 0};
  int clamp = 0;
};

struct Beat {
  int valid[4] = {0, 0, 0, 0};
  int bx[4] = {0, 0, 0, 0};
  int by[4] = {0, 0, 0, 0};
  int first = 0;
  int last = 0;
};

// FP32 steps with subnormal inputs and results flushed to signed zero
uint32_t fp_mul(uint32_t a, uint32_t b);
uint32_t fp_add(uint32_t a, uint32_t b);
uint32_t fp_sub(uint32_t a, uint32_t b);
uint32_t fp_recip(uint32_t a);
uint32_t fp_from_int(int64_t value);
uint32_t float_bits(float f);
float bits_float(uint32_t u);

int64_t determinant(const Vertex v[3]);
Setup setup(const Vertex v[3], const Area &area);

// Sample positions in 1/256 pixel
int sample_count(const Area &area);
void sample_position(const Area &area, int px, int py, int s, int64_t &sx, int64_t &sy);
bool inside(const Edge edge[3], int64_t sx, int64_t sy);

// Bins of one triangle as beats in walk order
std::vector<Beat> bin(const Edge edge[3], const Box &box, int msaa4);
bool bin_listed(const Edge edge[3], int bx, int by, int msaa4);

}  // namespace geometry
