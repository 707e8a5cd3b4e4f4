// Reference model of the homogeneous path (vertex triples, setup and record), written from the
// assembly and setup specifications
#pragma once

#include <cstdint>

#include "geometry_model.h"

namespace homog {

typedef __int128 wide_t;

struct Viewport {
  uint32_t x_scale = 0x3f800000u;
  uint32_t x_offset = 0;
  uint32_t y_scale = 0x3f800000u;
  uint32_t y_offset = 0;
};

// A vertex as assembly hands it to setup
struct Vertex {
  int64_t x = 0;
  int64_t y = 0;
  int64_t w = 1;
  int scale_exp = 0;
  bool snapped = true;
  uint32_t z = 0;
  uint32_t w_clip = 0x3f800000u;
  uint32_t index = 0;
};

// Transform flags of a clip-space vertex
struct Flags {
  bool nonfinite = false;
  bool w_positive = false;
  bool homog_finite = true;
  int outside = 0;
};

Vertex transform(uint32_t x, uint32_t y, uint32_t z, uint32_t w, const Viewport &vp,
                 Flags *flags);

// Assembly's decision for a triangle on either path: 0 goes to setup, 1 NaN, 2 frustum,
// 3 zero area
int classify(const Vertex v[3], const Flags f[3], wide_t *det);

struct Edge {
  int64_t a = 0;
  int64_t b = 0;
  int64_t c = 0;
  int tie = 0;
};

struct Result {
  Edge edge[3];
  int shift[3] = {0, 0, 0};
  wide_t exact_a[3] = {0, 0, 0};
  wide_t exact_b[3] = {0, 0, 0};
  wide_t exact_c[3] = {0, 0, 0};
  wide_t det = 0;
  uint32_t bary[3] = {0, 0, 0};
  uint32_t z_ref = 0;
  uint32_t dzdx = 0;
  uint32_t dzdy = 0;
  int64_t x_ref = 0;
  int64_t y_ref = 0;
  int clamp = 0;
  geometry::Box box;
};

wide_t determinant(const Vertex v[3]);
Result setup(const Vertex v[3], int width, int height);

// FP32 helpers of the homogeneous path
uint32_t to_float(wide_t n);
uint32_t scale_by(uint32_t value, int power);

}  // namespace homog
