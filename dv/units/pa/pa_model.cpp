// Reference model of primitive assembly, written from the assembly and FP32 specifications

#include <cmath>
#include <cstdint>
#include <cstring>
#include <algorithm>
#include <deque>

namespace {

constexpr int kKindTri = 0;
constexpr int kTopoList = 0;
constexpr int kTopoStrip = 1;
constexpr int kTopoFan = 2;
constexpr int kCullFront = 1;
constexpr int kCullBack = 2;
constexpr int kFrontCw = 0;
constexpr int64_t kBandMin = -(int64_t{8192} << 8);
constexpr int64_t kBandMax = (int64_t{8192} << 8) - 1;

struct Vertex {
  bool nonfinite;
  bool snapped;
  bool w_positive;
  bool homog_finite;
  int outside;
  int64_t x;
  int64_t y;
  uint32_t z;
  uint32_t w;
  uint32_t index;
  // Homogeneous triple and its scale exponent (k + 96)
  int64_t hx;
  int64_t hy;
  int64_t hw;
  int scale_exp;
};

struct Output {
  int kind;
  uint32_t area;
  int homogeneous;
  int det_positive;
  int front_facing;
  Vertex v[3];
};

// FP32 with subnormal inputs read as zero and subnormal results flushed to zero
bool subnormal_or_zero(uint32_t bits) { return ((bits >> 23) & 0xff) == 0; }

float to_float(uint32_t bits) {
  if (subnormal_or_zero(bits)) bits &= 0x80000000u;
  float value;
  std::memcpy(&value, &bits, 4);
  return value;
}

uint32_t to_bits(float value) {
  uint32_t bits;
  std::memcpy(&bits, &value, 4);
  if (subnormal_or_zero(bits)) bits &= 0x80000000u;
  if (std::isnan(value)) bits = 0x7fc00000u;
  return bits;
}

float fp_add(float a, float b) { return to_float(to_bits(a + b)); }
float fp_mul(float a, float b) { return to_float(to_bits(a * b)); }

// Exact 1/a rounds once through double: the double error is far below the distance from any
// binary32 rounding boundary, so the result is the correctly rounded binary32 value
float fp_recip(float a) { return to_float(to_bits(static_cast<float>(1.0 / static_cast<double>(a)))); }

bool finite_bits(uint32_t bits) { return ((bits >> 23) & 0xff) != 0xff; }

struct Draw {
  bool active = false;
  uint32_t remaining = 0;
  int topology = 0;
  bool restart_enable = false;
  uint32_t restart_index = 0;
  bool drop = false;
  int cull = 0;
  int front_face = 0;
  uint32_t viewport[4] = {0, 0, 0, 0};
  uint32_t area = 0;
};

struct Assembly {
  int count = 0;
  bool odd = false;
  Vertex a{};
  Vertex b{};
};

struct Stats {
  int64_t tri_in, nan, frustum, homogeneous, zero_area, culled;
};

std::deque<Output> expected;
Output current{};
Draw draw;
Assembly assembly;
Stats stats{};

Vertex transform(uint32_t index, uint32_t xb, uint32_t yb, uint32_t zb, uint32_t wb) {
  Vertex v{};
  v.index = index;
  v.z = zb;
  v.w = wb;
  v.nonfinite = !(finite_bits(xb) && finite_bits(yb) && finite_bits(zb) && finite_bits(wb));

  float x = to_float(xb);
  float y = to_float(yb);
  float z = to_float(zb);
  float w = to_float(wb);

  float rw = fp_recip(w);
  float xs = fp_add(fp_mul(fp_mul(x, rw), to_float(draw.viewport[0])), to_float(draw.viewport[1]));
  float ys = fp_add(fp_mul(fp_mul(y, rw), to_float(draw.viewport[2])), to_float(draw.viewport[3]));

  bool in_band = true;
  int64_t fixed[2] = {0, 0};
  float screen[2] = {xs, ys};
  for (int k = 0; k < 2; k++) {
    if (!std::isfinite(screen[k])) {
      in_band = false;
      continue;
    }
    double scaled = static_cast<double>(screen[k]) * 256.0;
    if (std::fabs(scaled) > 1e9) {
      in_band = false;
      continue;
    }
    double rounded = std::nearbyint(scaled);
    int64_t value = static_cast<int64_t>(rounded);
    if (value < kBandMin || value > kBandMax) in_band = false;
    fixed[k] = value;
  }
  v.snapped = !v.nonfinite && (w > 0.0f) && in_band;
  v.x = v.snapped || in_band ? fixed[0] : 0;
  v.y = v.snapped || in_band ? fixed[1] : 0;

  int outside = 0;
  if (x > w) outside |= 1;
  if (x < -w) outside |= 2;
  if (y > w) outside |= 4;
  if (y < -w) outside |= 8;
  if (z < 0.0f) outside |= 16;
  if (z > w) outside |= 32;
  v.outside = outside;

  // Homogeneous coordinates and the integer triple
  v.w_positive = w > 0.0f;
  float xh = fp_add(fp_mul(x, to_float(draw.viewport[0])), fp_mul(w, to_float(draw.viewport[1])));
  float yh = fp_add(fp_mul(y, to_float(draw.viewport[2])), fp_mul(w, to_float(draw.viewport[3])));
  v.homog_finite = std::isfinite(xh) && std::isfinite(yh);
  double comp[3] = {256.0 * static_cast<double>(xh), 256.0 * static_cast<double>(yh),
                    static_cast<double>(w)};
  int largest = 0;
  bool any = false;
  for (double c : comp) {
    if (c == 0.0 || !std::isfinite(c)) continue;
    int e = std::ilogb(c);
    if (!any || e > largest) largest = e;
    any = true;
  }
  int k = any ? std::min(39 - largest, 159) : 0;
  int64_t triple[3] = {0, 0, 0};
  if (v.homog_finite) {
    for (int c = 0; c < 3; c++) triple[c] = static_cast<int64_t>(std::nearbyint(std::ldexp(comp[c], k)));
  }
  v.hx = triple[0];
  v.hy = triple[1];
  v.hw = triple[2];
  v.scale_exp = (k + 96) & 0xff;
  return v;
}

typedef __int128 i128;

// Triple of a vertex as assembly passes it on
void triple_of(const Vertex& v, i128 t[3]) {
  if (v.snapped) {
    t[0] = v.x;
    t[1] = v.y;
    t[2] = 1;
  } else {
    t[0] = v.hx;
    t[1] = v.hy;
    t[2] = v.hw;
  }
}

void classify(const Vertex& v0, const Vertex& v1, const Vertex& v2) {
  stats.tri_in++;
  const Vertex* v[3] = {&v0, &v1, &v2};
  if (v0.nonfinite || v1.nonfinite || v2.nonfinite) {
    stats.nan++;
    return;
  }
  if (v0.outside & v1.outside & v2.outside) {
    stats.frustum++;
    return;
  }
  bool homogeneous = !(v0.snapped && v1.snapped && v2.snapped);
  if (homogeneous) {
    for (int i = 0; i < 3; i++) {
      if (!v[i]->snapped && !v[i]->homog_finite) {
        stats.nan++;
        return;
      }
    }
    if (!v0.w_positive && !v1.w_positive && !v2.w_positive) {
      stats.frustum++;
      return;
    }
  }
  i128 t[3][3];
  for (int i = 0; i < 3; i++) triple_of(*v[i], t[i]);
  i128 det = t[0][0] * (t[1][1] * t[2][2] - t[2][1] * t[1][2]) +
             t[1][0] * (t[2][1] * t[0][2] - t[0][1] * t[2][2]) +
             t[2][0] * (t[0][1] * t[1][2] - t[1][1] * t[0][2]);
  if (det == 0) {
    stats.zero_area++;
    return;
  }
  bool det_positive = det > 0;
  bool front = det_positive == (draw.front_face == kFrontCw);
  if ((draw.cull == kCullBack && !front) || (draw.cull == kCullFront && front)) {
    stats.culled++;
    return;
  }
  if (homogeneous) stats.homogeneous++;
  Output out{};
  out.kind = kKindTri;
  out.area = draw.area;
  out.homogeneous = homogeneous;
  out.det_positive = det_positive;
  out.front_facing = front;
  for (int i = 0; i < 3; i++) out.v[i] = *v[i];
  expected.push_back(out);
}

void assemble(const Vertex& vertex, bool restart) {
  if (restart) {
    assembly.count = 0;
    assembly.odd = false;
    return;
  }
  if (draw.topology != kTopoList && draw.topology != kTopoStrip && draw.topology != kTopoFan) return;
  if (assembly.count == 0) {
    assembly.a = vertex;
    assembly.count = 1;
    return;
  }
  if (assembly.count == 1) {
    assembly.b = vertex;
    assembly.count = 2;
    return;
  }
  if (draw.topology == kTopoList) {
    classify(assembly.a, assembly.b, vertex);
    assembly.count = 0;
  } else if (draw.topology == kTopoStrip) {
    if (assembly.odd) classify(assembly.b, assembly.a, vertex);
    else classify(assembly.a, assembly.b, vertex);
    assembly.a = assembly.b;
    assembly.b = vertex;
    assembly.odd = !assembly.odd;
  } else {
    classify(assembly.a, assembly.b, vertex);
    assembly.b = vertex;
  }
}

}  // namespace

extern "C" {

void pa_model_reset() {
  expected.clear();
  draw = Draw{};
  assembly = Assembly{};
  stats = Stats{};
}

void pa_model_cmd(int kind, int drop, int topology, int restart_enable, int restart_index,
                  int vertex_count, int cull, int front_face, int x_scale, int x_offset,
                  int y_scale, int y_offset, int area) {
  if (kind != kKindTri) {
    Output out{};
    out.kind = kind;
    out.area = static_cast<uint32_t>(area);
    expected.push_back(out);
    return;
  }
  if (vertex_count == 0) return;
  draw.active = true;
  draw.remaining = static_cast<uint32_t>(vertex_count);
  draw.topology = topology;
  draw.restart_enable = restart_enable != 0;
  draw.restart_index = static_cast<uint32_t>(restart_index);
  draw.drop = drop != 0;
  draw.cull = cull;
  draw.front_face = front_face;
  draw.viewport[0] = static_cast<uint32_t>(x_scale);
  draw.viewport[1] = static_cast<uint32_t>(x_offset);
  draw.viewport[2] = static_cast<uint32_t>(y_scale);
  draw.viewport[3] = static_cast<uint32_t>(y_offset);
  draw.area = static_cast<uint32_t>(area);
  assembly = Assembly{};
}

// Returns 0 when the vertex did not belong to a draw
int pa_model_vertex(int index, int x, int y, int z, int w) {
  if (!draw.active || draw.remaining == 0) return 0;
  draw.remaining--;
  if (draw.remaining == 0) draw.active = false;
  if (draw.drop) return 1;
  uint32_t idx = static_cast<uint32_t>(index);
  bool restart = draw.restart_enable && idx == draw.restart_index;
  Vertex v = transform(idx, static_cast<uint32_t>(x), static_cast<uint32_t>(y),
                       static_cast<uint32_t>(z), static_cast<uint32_t>(w));
  assemble(v, restart);
  return 1;
}

int pa_model_pending() { return static_cast<int>(expected.size()); }

int pa_model_pop() {
  if (expected.empty()) return 0;
  current = expected.front();
  expected.pop_front();
  return 1;
}

// Fields of the popped output: 0 kind, 1 area, 2 det_positive, 3 front_facing, then per vertex
// i at 4 + 5i: X, Y, clip z, clip w, index; 19 homogeneous; per vertex i at 20 + 3i: W,
// scale_exp, snapped
long long pa_model_field(int which) {
  switch (which) {
    case 0: return current.kind;
    case 1: return current.area;
    case 2: return current.det_positive;
    case 3: return current.front_facing;
    case 19: return current.homogeneous;
    default: break;
  }
  if (which >= 20) {
    int i = (which - 20) / 3;
    if (i > 2) return 0;
    const Vertex& v = current.v[i];
    switch ((which - 20) % 3) {
      case 0: return v.snapped ? 1 : v.hw;
      case 1: return v.snapped ? 0 : v.scale_exp;
      default: return v.snapped;
    }
  }
  int i = (which - 4) / 5;
  if (i < 0 || i > 2) return 0;
  const Vertex& v = current.v[i];
  switch ((which - 4) % 5) {
    case 0: return v.snapped ? v.x : v.hx;
    case 1: return v.snapped ? v.y : v.hy;
    case 2: return v.z;
    case 3: return v.w;
    default: return v.index;
  }
}

long long pa_model_stat(int which) {
  switch (which) {
    case 0: return stats.tri_in;
    case 1: return stats.nan;
    case 2: return stats.frustum;
    case 3: return stats.culled;
    case 4: return stats.zero_area;
    default: return stats.homogeneous;
  }
}

}  // extern "C"

// Binary32 bits of a real, for the testbench's stimulus
extern "C" int pa_f32_bits(double value) {
  float single = static_cast<float>(value);
  uint32_t bits;
  std::memcpy(&bits, &single, 4);
  return static_cast<int>(bits);
}
