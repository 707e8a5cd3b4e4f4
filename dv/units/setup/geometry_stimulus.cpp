// Triangle generators shared by the setup and binner testbenches

#include "geometry_stimulus.h"

#include <algorithm>
#include <cmath>

namespace geometry {

Area Stimulus::random_area() {
  Area area;
  switch (range(0, 5)) {
    case 0:
      area.width = 3840;
      area.height = 2160;
      break;
    case 1:
      area.width = static_cast<int>(range(1, 100));
      area.height = static_cast<int>(range(1, 100));
      break;
    case 2:
      area.width = 4096;
      area.height = static_cast<int>(range(1, 4096));
      break;
    default:
      area.width = static_cast<int>(range(1, 2048));
      area.height = static_cast<int>(range(1, 2048));
      break;
  }
  area.msaa4 = chance(50);
  return area;
}

uint32_t Stimulus::random_w() {
  if (chance(25)) return 0x3f800000u;
  const float mantissa = 1.0f + static_cast<float>(range(0, (1 << 23) - 1)) / float(1 << 23);
  return float_bits(std::ldexp(mantissa, static_cast<int>(range(-12, 12))));
}

uint32_t Stimulus::random_z(uint32_t w) {
  switch (range(0, 9)) {
    case 0:
      return w;
    case 1:
      return 0;
    case 2:
      return 0x80000000u;
    case 3:
      return float_bits(-bits_float(w) * 0.01f);
    case 4:
      return float_bits(bits_float(w) * 1.01f);
    default: {
      const float u = static_cast<float>(range(0, 1 << 20)) / float(1 << 20);
      return float_bits(bits_float(w) * u);
    }
  }
}

int64_t Stimulus::snap(int64_t value) {
  switch (range(0, 9)) {
    case 0:
      return (value & ~int64_t(255)) + 128;  // pixel centre
    case 1:
      return value & ~int64_t(255);  // pixel corner
    case 2: {
      static const int offsets[4] = {-96, -32, 32, 96};
      return (value & ~int64_t(255)) + 128 + offsets[range(0, 3)];  // 4x sample line
    }
    case 3:
      return value & ~int64_t(8191);  // bin corner
    default:
      return value;
  }
}

bool Stimulus::finish(Triangle &t) {
  const int64_t det = determinant(t.v);
  if (det == 0) return false;
  for (int i = 0; i < 3; i++) {
    t.v[i].w = random_w();
    t.v[i].z = random_z(t.v[i].w);
    t.v[i].index = static_cast<uint32_t>(next());
  }
  t.det_positive = det > 0;
  t.front_facing = static_cast<int>(range(0, 1));
  return true;
}

Triangle Stimulus::random_triangle(const Area &area) {
  for (;;) {
    Triangle t;
    int64_t extent;
    switch (range(0, 9)) {
      case 0:
        extent = 300;
        break;
      case 1:
      case 2:
        extent = 3000;
        break;
      case 3:
      case 4:
        extent = 20000;
        break;
      case 5:
      case 6:
        extent = 200000;
        break;
      case 7:
        extent = 1000000;
        break;
      default:
        extent = kGuardMax;
        break;
    }
    const int64_t cx = range(-256 * 64, 256 * (int64_t(area.width) + 64));
    const int64_t cy = range(-256 * 64, 256 * (int64_t(area.height) + 64));
    const bool snapped = chance(40);
    for (int i = 0; i < 3; i++) {
      int64_t x = cx + range(-extent, extent);
      int64_t y = cy + range(-extent, extent);
      if (snapped) {
        x = snap(x);
        y = snap(y);
      }
      t.v[i].x = std::clamp(x, kGuardMin, kGuardMax);
      t.v[i].y = std::clamp(y, kGuardMin, kGuardMax);
    }
    if (finish(t)) return t;
  }
}

Triangle Stimulus::small_triangle(const Area &area, int64_t max_extent) {
  for (;;) {
    Triangle t;
    const int64_t cx = range(0, 256 * int64_t(area.width) - 1);
    const int64_t cy = range(0, 256 * int64_t(area.height) - 1);
    for (int i = 0; i < 3; i++) {
      t.v[i].x = cx + range(-max_extent, max_extent);
      t.v[i].y = cy + range(-max_extent, max_extent);
    }
    if (finish(t)) return t;
  }
}

// Long thin triangle on a bin boundary line x = 8192k (or y = 8192k)
Triangle Stimulus::sliver(const Area &area, bool vertical) {
  for (;;) {
    Triangle t;
    const int64_t span = vertical ? area.width : area.height;
    const int64_t other = vertical ? area.height : area.width;
    const int64_t line = 8192 * range(0, std::max<int64_t>(span / 32, 1));
    const int64_t start = range(-2000, 256 * other);
    const int64_t length = range(256, 256 * 200);
    const int64_t thickness = range(1, 400);
    int64_t across[3] = {line + range(-300, 300), line + range(-300, 300), 0};
    if (chance(50)) across[0] = line;
    if (chance(50)) across[1] = line;
    across[2] = across[chance(50) ? 0 : 1] + (chance(50) ? thickness : -thickness);
    int64_t along[3] = {start, start + length, start + range(0, length)};
    for (int i = 0; i < 3; i++) {
      t.v[i].x = vertical ? across[i] : along[i];
      t.v[i].y = vertical ? along[i] : across[i];
    }
    if (chance(50)) std::swap(t.v[0], t.v[1]);
    if (finish(t)) return t;
  }
}

std::vector<Triangle> Stimulus::mesh(const Area &area, bool snapped, int64_t &x_min,
                                     int64_t &y_min, int64_t &x_max, int64_t &y_max) {
  const int columns = static_cast<int>(range(4, 12));
  const int rows = static_cast<int>(range(4, 12));
  const int64_t cell = 256 * range(6, 40);
  x_min = range(-4000, 256 * 8);
  y_min = range(-4000, 256 * 8);
  if (snapped) {
    x_min = (x_min & ~int64_t(255)) + 128;
    y_min = (y_min & ~int64_t(255)) + 128;
  }
  x_max = x_min + columns * cell;
  y_max = y_min + rows * cell;
  (void)area;

  std::vector<std::vector<int64_t>> px(rows + 1, std::vector<int64_t>(columns + 1));
  std::vector<std::vector<int64_t>> py(rows + 1, std::vector<int64_t>(columns + 1));
  for (int j = 0; j <= rows; j++) {
    for (int i = 0; i <= columns; i++) {
      int64_t x = x_min + i * cell;
      int64_t y = y_min + j * cell;
      const bool edge_x = (i == 0 || i == columns);
      const bool edge_y = (j == 0 || j == rows);
      if (!snapped) {
        if (!edge_x) x += range(-cell / 4, cell / 4);
        if (!edge_y) y += range(-cell / 4, cell / 4);
        if (!edge_x && chance(30)) x = (x & ~int64_t(255)) + 128;
        if (!edge_y && chance(30)) y = (y & ~int64_t(255)) + 128;
      }
      px[j][i] = x;
      py[j][i] = y;
    }
  }

  std::vector<Triangle> triangles;
  for (int j = 0; j < rows; j++) {
    for (int i = 0; i < columns; i++) {
      Vertex p00, p10, p01, p11;
      p00.x = px[j][i];
      p00.y = py[j][i];
      p10.x = px[j][i + 1];
      p10.y = py[j][i + 1];
      p01.x = px[j + 1][i];
      p01.y = py[j + 1][i];
      p11.x = px[j + 1][i + 1];
      p11.y = py[j + 1][i + 1];
      const bool diagonal = chance(50);
      bool placed = false;
      for (int attempt = 0; attempt < 2 && !placed; attempt++) {
        const bool use = (attempt == 0) ? diagonal : !diagonal;
        Triangle pair[2];
        if (use) {
          pair[0].v[0] = p00, pair[0].v[1] = p10, pair[0].v[2] = p11;
          pair[1].v[0] = p00, pair[1].v[1] = p11, pair[1].v[2] = p01;
        } else {
          pair[0].v[0] = p00, pair[0].v[1] = p10, pair[0].v[2] = p01;
          pair[1].v[0] = p10, pair[1].v[1] = p11, pair[1].v[2] = p01;
        }
        if (determinant(pair[0].v) <= 0 || determinant(pair[1].v) <= 0) continue;
        for (auto &t : pair) {
          // Random start vertex and winding
          const int rotate = static_cast<int>(range(0, 2));
          Vertex r[3];
          for (int k = 0; k < 3; k++) r[k] = t.v[(k + rotate) % 3];
          if (chance(50)) std::swap(r[1], r[2]);
          for (int k = 0; k < 3; k++) t.v[k] = r[k];
          finish(t);
          triangles.push_back(t);
        }
        placed = true;
      }
      if (!placed) return {};
    }
  }
  return triangles;
}

}  // namespace geometry
