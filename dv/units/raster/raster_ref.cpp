// Reference model of the rasterizer's coverage rule and group order, for the raster unit test

#include <cstddef>
#include <cstdint>
#include <deque>
#include <vector>

namespace {

struct Group {
  int prim_id = -1;
  int tile_last = 0;
  int block_x = 0;
  int block_y = 0;
  int block_in_tile = 0;
  int quad_valid[4] = {0, 0, 0, 0};
  int quad_x[4] = {0, 0, 0, 0};
  int quad_y[4] = {0, 0, 0, 0};
  uint32_t coverage[4] = {0, 0, 0, 0};
  int64_t edge[3] = {0, 0, 0};
  int64_t a[3] = {0, 0, 0};
  int64_t b[3] = {0, 0, 0};
};

struct Tile {
  int tx = 0;
  int ty = 0;
  int width_px = 32;
  int height_px = 32;
  int msaa4 = 0;
  int area_w = 0;
  int area_h = 0;
};

std::deque<Group> expected;
Tile tile;

// Floor division by a positive power of two
int64_t floor_div(int64_t n, int64_t d) {
  int64_t q = n / d;
  if ((n % d != 0) && (n < 0)) q--;
  return q;
}

const int kSampleX[4] = {-32, 96, -96, 32};
const int kSampleY[4] = {-96, -32, 32, 96};

}  // namespace

extern "C" void ref_reset() { expected.clear(); }

extern "C" void ref_tile(int tx, int ty, int tile_size, int msaa4, int width, int height) {
  tile.tx = tx;
  tile.ty = ty;
  tile.width_px = (tile_size == 2) ? 16 : 32;
  tile.height_px = (tile_size == 0) ? 32 : 16;
  tile.msaa4 = msaa4;
  tile.area_w = width;
  tile.area_h = height;
}

extern "C" void ref_tile_end() {
  Group g;
  g.tile_last = 1;
  expected.push_back(g);
}

namespace {

// Groups of one primitive from its normalized edges and its pixel box before clamping
void emit(int id, const int64_t a[3], const int64_t b[3], const int64_t c[3], int64_t x_lo,
          int64_t x_hi, int64_t y_lo, int64_t y_hi) {
  bool tie[3];
  for (int i = 0; i < 3; i++) tie[i] = (a[i] > 0) || (a[i] == 0 && b[i] > 0);
  auto value = [&](int i, int64_t sx, int64_t sy) {
    return static_cast<int64_t>(static_cast<__int128>(a[i]) * sx + static_cast<__int128>(b[i]) * sy + c[i]);
  };
  auto inside = [&](int64_t sx, int64_t sy) {
    for (int i = 0; i < 3; i++) {
      const int64_t e = value(i, sx, sy);
      if (e < 0 || (e == 0 && !tie[i])) return false;
    }
    return true;
  };

  // Clamped to the tile and the area
  const int64_t ox = int64_t(tile.tx) * tile.width_px;
  const int64_t oy = int64_t(tile.ty) * tile.height_px;
  if (x_lo < ox) x_lo = ox;
  if (y_lo < oy) y_lo = oy;
  if (x_hi > ox + tile.width_px - 1) x_hi = ox + tile.width_px - 1;
  if (y_hi > oy + tile.height_px - 1) y_hi = oy + tile.height_px - 1;
  if (x_hi > tile.area_w - 1) x_hi = tile.area_w - 1;
  if (y_hi > tile.area_h - 1) y_hi = tile.area_h - 1;
  if (x_lo > x_hi || y_lo > y_hi) return;

  const int blocks_per_row = tile.width_px / 8;
  for (int64_t v = (y_lo - oy) / 8; v <= (y_hi - oy) / 8; v++) {
    for (int64_t u = (x_lo - ox) / 8; u <= (x_hi - ox) / 8; u++) {
      const int64_t bx = ox / 8 + u;
      const int64_t by = oy / 8 + v;
      uint32_t cov[16] = {};
      for (int q = 0; q < 16; q++) {
        const int qx = q % 4;
        const int qy = q / 4;
        for (int p = 0; p < 4; p++) {
          const int64_t px = 8 * bx + 2 * qx + (p % 2);
          const int64_t py = 8 * by + 2 * qy + (p / 2);
          if (px >= tile.area_w || py >= tile.area_h) continue;
          const int64_t cx = 256 * px + 128;
          const int64_t cy = 256 * py + 128;
          if (tile.msaa4) {
            for (int s = 0; s < 4; s++) {
              if (inside(cx + kSampleX[s], cy + kSampleY[s])) cov[q] |= 1u << (4 * p + s);
            }
          } else if (inside(cx, cy)) {
            cov[q] |= 1u << (4 * p);
          }
        }
      }

      // Covered quads of each parity class in row-major order
      std::vector<int> cls[4];
      for (int q = 0; q < 16; q++) {
        if (cov[q] == 0) continue;
        const int qx = q % 4;
        const int qy = q / 4;
        cls[(qy % 2) * 2 + (qx % 2)].push_back(q);
      }
      std::size_t groups = 0;
      for (auto& list : cls) groups = list.size() > groups ? list.size() : groups;
      for (std::size_t k = 0; k < groups; k++) {
        Group g;
        g.prim_id = id;
        g.block_x = int(bx);
        g.block_y = int(by);
        g.block_in_tile = int(v * blocks_per_row + u);
        for (int i = 0; i < 3; i++) {
          g.edge[i] = value(i, 2048 * bx + 128, 2048 * by + 128);
          g.a[i] = a[i];
          g.b[i] = b[i];
        }
        for (int i = 0; i < 4; i++) {
          if (k < cls[i].size()) {
            const int q = cls[i][k];
            g.quad_valid[i] = 1;
            g.quad_x[i] = q % 4;
            g.quad_y[i] = q / 4;
            g.coverage[i] = cov[q];
          }
        }
        expected.push_back(g);
      }
    }
  }
}

}  // namespace

extern "C" void ref_prim(int id, int x0, int y0, int x1, int y1, int x2, int y2, int det_positive) {
  const int64_t X[3] = {x0, x1, x2};
  const int64_t Y[3] = {y0, y1, y2};
  int64_t a[3];
  int64_t b[3];
  int64_t c[3];
  for (int i = 0; i < 3; i++) {
    const int j = (i + 1) % 3;
    const int k = (i + 2) % 3;
    a[i] = Y[j] - Y[k];
    b[i] = X[k] - X[j];
    c[i] = X[j] * Y[k] - X[k] * Y[j];
    if (!det_positive) {
      a[i] = -a[i];
      b[i] = -b[i];
      c[i] = -c[i];
    }
  }

  // Pixel box as in triangle setup
  const int64_t m = tile.msaa4 ? 96 : 0;
  int64_t min_x = X[0], max_x = X[0], min_y = Y[0], max_y = Y[0];
  for (int i = 1; i < 3; i++) {
    if (X[i] < min_x) min_x = X[i];
    if (X[i] > max_x) max_x = X[i];
    if (Y[i] < min_y) min_y = Y[i];
    if (Y[i] > max_y) max_y = Y[i];
  }
  emit(id, a, b, c, -floor_div(-(min_x - 128 - m), 256), floor_div(max_x - 128 + m, 256),
       -floor_div(-(min_y - 128 - m), 256), floor_div(max_y - 128 + m, 256));
}

// A homogeneous record's edges and box, used as they are
extern "C" void ref_prim_edges(int id, const long long *a, const long long *b, const long long *c,
                               int x0, int y0, int x1, int y1) {
  const int64_t ea[3] = {a[0], a[1], a[2]};
  const int64_t eb[3] = {b[0], b[1], b[2]};
  const int64_t ec[3] = {c[0], c[1], c[2]};
  emit(id, ea, eb, ec, x0, x1, y0, y1);
}

extern "C" int ref_count() { return int(expected.size()); }

// Pops the next expected group; quad fields are packed as valid, x, y, coverage per slot
extern "C" int ref_pop(int* prim_id, int* tile_last, int* block_x, int* block_y, int* block_in_tile,
                       int* quad_valid, int* quad_pos, long long* coverage, long long* e0,
                       long long* e1, long long* e2, long long* a0, long long* a1, long long* a2,
                       long long* b0, long long* b1, long long* b2) {
  if (expected.empty()) return 0;
  const Group g = expected.front();
  expected.pop_front();
  *prim_id = g.prim_id;
  *tile_last = g.tile_last;
  *block_x = g.block_x;
  *block_y = g.block_y;
  *block_in_tile = g.block_in_tile;
  *quad_valid = 0;
  *quad_pos = 0;
  uint64_t cov = 0;
  for (int i = 0; i < 4; i++) {
    *quad_valid |= g.quad_valid[i] << i;
    *quad_pos |= (g.quad_x[i] | (g.quad_y[i] << 2)) << (4 * i);
    cov |= uint64_t(g.coverage[i]) << (16 * i);
  }
  *coverage = (long long)cov;
  *e0 = g.edge[0];
  *e1 = g.edge[1];
  *e2 = g.edge[2];
  *a0 = g.a[0];
  *a1 = g.a[1];
  *a2 = g.a[2];
  *b0 = g.b[0];
  *b1 = g.b[1];
  *b2 = g.b[2];
  return 1;
}
