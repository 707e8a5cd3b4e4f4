// Triangle generators shared by the setup and binner testbenches
#pragma once

#include <cstdint>
#include <random>
#include <vector>

#include "geometry_model.h"

namespace geometry {

struct Triangle {
  Vertex v[3];
  int det_positive = 0;
  int front_facing = 0;
};

// Guard band in 1/256 pixel
constexpr int64_t kGuardMin = -(int64_t(8192) << 8);
constexpr int64_t kGuardMax = (int64_t(8192) << 8) - 1;

class Stimulus {
 public:
  explicit Stimulus(uint64_t seed) : rng_(seed) {}

  uint64_t next() { return rng_(); }
  int64_t range(int64_t lo, int64_t hi) {
    return lo + static_cast<int64_t>(rng_() % static_cast<uint64_t>(hi - lo + 1));
  }
  bool chance(int percent) { return range(0, 99) < percent; }

  Area random_area();
  uint32_t random_w();
  uint32_t random_z(uint32_t w);
  // Fills z, w, index and orientation flags; false when det = 0
  bool finish(Triangle &t);
  Triangle random_triangle(const Area &area);
  Triangle sliver(const Area &area, bool vertical);
  Triangle small_triangle(const Area &area, int64_t max_extent);

  // Grid of points over a rectangle, triangulated; the union is the rectangle
  std::vector<Triangle> mesh(const Area &area, bool snapped, int64_t &x_min, int64_t &y_min,
                             int64_t &x_max, int64_t &y_max);

 private:
  int64_t snap(int64_t value);
  std::mt19937_64 rng_;
};

}  // namespace geometry
