// Whole-pipeline run: command processor and pass validation, then the stages in program order
#include "dm_model.h"

#include <cmath>
#include <sstream>
#include <stdexcept>

#include "dm_fp32.h"
#include "dm_stages.h"

namespace dm {

// Pass validation, first failing rule
static uint8_t validate_pass(const PassState& p) {
  if (p.width == 0 || p.height == 0 || p.width > 4096 || p.height > 4096) return CFG_ERR_AREA;

  const uint64_t bins_x = (p.width + 31) / 32;
  const uint64_t bins_y = (p.height + 31) / 32;
  if (((bins_x + 1) / 2) * ((bins_y + 1) / 2) > 2048) return CFG_ERR_BIN_BANKS;

  bool any_target = false;
  bool format_ok = p.tile_size != 3 && p.tile_order != 3;
  for (unsigned slot = 1; slot < kMaxTargets; ++slot) {
    if (p.target[slot].enable && !p.target[slot - 1].enable) format_ok = false;
  }
  for (const TargetConfig& t : p.target) {
    if (!t.enable) continue;
    any_target = true;
    if (t.format == 3 || t.load_op == 3) format_ok = false;
    if (t.base % 64 || t.pitch % 64 || (p.msaa4 && t.ms_base % 64)) format_ok = false;
  }
  const DepthConfig& d = p.depth;
  if (d.enable) {
    if (d.load_op == 3 || d.store_op > 1) format_ok = false;
    if (d.base % 64 || d.pitch % 64 || (p.msaa4 && d.ms_base % 64)) format_ok = false;
  }
  if (!any_target || !format_ok) return CFG_ERR_FORMAT;

  uint64_t bytes = 0;
  for (const TargetConfig& t : p.target) bytes += t.enable ? format_bytes(t.format) : 0;
  bytes *= p.msaa4 ? 4 : 1;
  const uint64_t limit = p.tile_size == TILE_32X32 ? 64 : p.tile_size == TILE_32X16 ? 128 : 256;
  if (bytes > limit) return CFG_ERR_TILE_BYTES;

  const uint64_t bins = bins_x * bins_y;
  const uint64_t ring_needed = (bins + 7) / 8 * 64 + 192 + 64 * bins;
  if (p.ring_base % 64 || p.ring_size % 64 || p.ring_size < ring_needed) return CFG_ERR_RING;
  return CFG_ERR_NONE;
}

static bool packet_length_ok(uint8_t opcode, uint32_t length) {
  switch (opcode) {
    case OP_NOP: return true;
    case OP_PASS_BEGIN: return length == kPassDwords;
    case OP_DRAW_STATE: return length == kDrawStateDwords;
    case OP_DRAW: return length == kDrawDwords;
    default: return length == 0;
  }
}

namespace {

// Everything one run keeps between packets
class Run {
 public:
  Run(Memory& mem, const Scene& scene, RunResult& result, bool keep_coverage)
      : mem_(mem),
        scene_(scene),
        result_(result),
        back_(mem, scene, result.axi_errors),
        writer_(mem, scene, result.axi_errors, [this](JobLists& job) { job_done(job); }) {
    back_.keep_coverage = keep_coverage;
  }

  void execute();

 private:
  void fail(uint8_t code, size_t dword, size_t packet);
  bool dword_read_fails(size_t dword);
  void pass_begin(size_t at, const uint32_t* payload);
  void draw(const uint32_t* payload);
  void end_pass();
  void job_done(JobLists& job);
  void count(Counter counter, uint32_t n = 1) { result_.counters[counter] += n; }

  Memory& mem_;
  const Scene& scene_;
  RunResult& result_;
  BackEnd back_;
  ListWriter writer_;

  DrawState state_;  // latest DRAW_STATE, zero after reset
  bool in_pass_ = false;
  bool pass_valid_ = false;
  size_t next_vertex_ = 0;
  uint32_t partials_at_begin_ = 0;

 public:
  void finish();
};

bool Run::dword_read_fails(size_t dword) {
  const uint64_t addr = scene_.cmd_ring_base + scene_.ring_offset(dword);
  const MemoryFault* fault = scene_.fault_at(addr, false);
  if (!fault) return false;
  result_.axi_errors.push_back({CLIENT_CMD, fault->resp, addr & ~uint64_t(63), false});
  return true;
}

void Run::fail(uint8_t code, size_t dword, size_t packet) {
  result_.cmd_error = code;
  result_.cmd_error_offset = scene_.ring_offset(dword);
  result_.cmd_rptr = scene_.ring_offset(packet);
  result_.halted = true;
  result_.irq_status |= 1u << IRQ_CMD_ERROR;

  // The error ends an open pass at the failing packet, so its draws are rendered as its last job
  if (in_pass_) end_pass();
}

void Run::end_pass() {
  result_.passes.back().ended = true;
  if (pass_valid_) {
    writer_.end_pass();
    result_.passes.back().partial_renders = writer_.partial_renders() - partials_at_begin_;
  }
  in_pass_ = false;
  pass_valid_ = false;
}

void Run::execute() {
  const std::vector<uint32_t>& ring = scene_.commands;
  size_t at = 0;
  while (at < ring.size()) {
    // Header
    if (dword_read_fails(at)) return fail(CMD_ERR_READ, at, at);
    const uint32_t header = ring[at];
    const uint8_t opcode = uint8_t(header >> 24);
    const uint32_t length = header & 0xFFFF;
    if (opcode > OP_PASS_END) return fail(CMD_ERR_OPCODE, at, at);
    if (!packet_length_ok(opcode, length)) return fail(CMD_ERR_LENGTH, at, at);
    const bool needs_pass = opcode == OP_DRAW_STATE || opcode == OP_DRAW || opcode == OP_PASS_END;
    if ((needs_pass && !in_pass_) || (opcode == OP_PASS_BEGIN && in_pass_)) {
      return fail(CMD_ERR_SEQUENCE, at, at);
    }

    // Payload, which the write pointer must cover completely
    if (at + 1 + length > ring.size()) {
      result_.waiting_for_packet = true;
      result_.cmd_rptr = scene_.ring_offset(at);
      return;
    }
    for (size_t k = 1; k <= length; k++) {
      if (dword_read_fails(at + k)) return fail(CMD_ERR_READ, at + k, at);
    }
    const uint32_t* payload = ring.data() + at + 1;

    switch (opcode) {
      case OP_PASS_BEGIN:
        pass_begin(at, payload);
        break;
      case OP_DRAW_STATE:
        // A dropped pass leaves the state of the last valid pass for the draws after it
        if (pass_valid_) {
          state_ = DrawState::unpack(payload);
          writer_.state_change(state_.be);
        }
        break;
      case OP_DRAW:
        draw(payload);
        break;
      case OP_PASS_END:
        end_pass();
        break;
      default:
        break;
    }
    at += 1 + length;
    result_.cmd_rptr = scene_.ring_offset(at);
  }
}

void Run::pass_begin(size_t at, const uint32_t* payload) {
  PassResult pass;
  pass.state = PassState::unpack(payload);
  pass.ring_offset = scene_.ring_offset(at);
  pass.cfg_error = validate_pass(pass.state);
  pass.valid = pass.cfg_error == CFG_ERR_NONE;
  result_.passes.push_back(pass);
  in_pass_ = true;
  pass_valid_ = pass.valid;
  if (!pass.valid) {
    if (result_.cfg_error == CFG_ERR_NONE) result_.cfg_error = pass.cfg_error;
    result_.irq_status |= 1u << IRQ_CONFIG_ERROR;
    return;
  }
  count(CNT_PASSES);

  // Ring reuse is a software rule the model cannot see broken, because it runs passes in turn
  const PassState& now = result_.passes.back().state;
  for (size_t n = 0; n + 1 < result_.passes.size(); n++) {
    const PassResult& earlier = result_.passes[n];
    if (!earlier.valid) continue;
    const uint64_t begin = earlier.state.ring_base;
    const uint64_t end = begin + earlier.state.ring_size;
    if (now.ring_base < end && begin < now.ring_base + now.ring_size) {
      std::ostringstream text;
      text << "pass " << result_.passes.size() - 1 << " reuses ring space of pass " << n
           << ", so it may only start once pass " << n << " is done";
      result_.notes.push_back(text.str());
    }
  }
  partials_at_begin_ = writer_.partial_renders();
  back_.begin_pass(pass.state);
  writer_.begin_pass(pass.state);
}

void Run::draw(const uint32_t* payload) {
  const DrawCmd cmd = DrawCmd::unpack(payload);
  PassResult& pass = result_.passes.back();
  const uint32_t draw_number = pass.draws++;

  if (next_vertex_ + cmd.vertex_count > scene_.vertices.size()) {
    throw std::logic_error("scene: the vertex stream ends inside a draw");
  }
  const std::vector<Vertex> vertices(scene_.vertices.begin() + long(next_vertex_),
                                     scene_.vertices.begin() + long(next_vertex_ + cmd.vertex_count));
  next_vertex_ += cmd.vertex_count;
  result_.vertices_consumed = next_vertex_;
  if (!pass_valid_) return;

  const FeState& fe = state_.fe;
  std::vector<TransformedVertex> transformed;
  transformed.reserve(vertices.size());
  for (const Vertex& v : vertices) transformed.push_back(transform_vertex(v, fe));

  const auto triangles = assemble(cmd, vertices);
  for (uint32_t n = 0; n < triangles.size(); n++) {
    const auto& t = triangles[n];
    count(CNT_TRI_IN);
    const AssembledTriangle tri =
        classify_triangle(transformed[t[0]], transformed[t[1]], transformed[t[2]], fe);
    switch (tri.fate) {
      case TriangleFate::kNan: count(CNT_TRI_NAN); continue;
      case TriangleFate::kFrustum: count(CNT_TRI_FRUSTUM); continue;
      case TriangleFate::kZeroArea: count(CNT_TRI_ZERO_AREA); continue;
      case TriangleFate::kCulled: count(CNT_TRI_CULLED); continue;
      case TriangleFate::kSetup: break;
    }
    if (tri.homogeneous) count(CNT_TRI_HOMOG);

    const PassState& area = pass.state;
    const SetupTriangle setup = setup_triangle(tri, area.width, area.height, area.msaa4);
    TriangleResult entry;
    entry.id.pass = uint32_t(result_.passes.size() - 1);
    entry.id.draw = draw_number;
    entry.id.prim = n;
    entry.id.draw_id = state_.be.draw_id;
    for (unsigned i = 0; i < 3; i++) entry.id.index[i] = setup.geometry.index[i];
    entry.geometry = setup.geometry;
    result_.triangles.push_back(entry);

    const std::vector<BinBeat> beats = bin_triangle(setup, area.msaa4);
    uint32_t hits = 0;
    for (const BinBeat& beat : beats) {
      for (const BinHit& hit : beat) hits += hit.valid ? 1 : 0;
    }
    count(CNT_BIN_HITS, hits);
    if (hits != 0) count(CNT_TRI_BINNED);
    writer_.triangle(setup.record, beats, int32_t(result_.triangles.size() - 1));
    if (writer_.ring_error()) result_.irq_status |= 1u << IRQ_RING_ERROR;
  }
}

void Run::job_done(JobLists& job) {
  PassResult& pass = result_.passes.back();
  if (job.partial) {
    count(CNT_PARTIAL);
    if (pass.state.partial_irq_en) result_.irq_status |= 1u << IRQ_PARTIAL;
  }
  back_.render_job(job);
  if (job.last_of_pass) result_.irq_status |= 1u << IRQ_PASS_DONE;
  pass.jobs.push_back(job);
}

void Run::finish() {
  result_.counters[CNT_TILES] = back_.stats.tiles;
  result_.counters[CNT_GROUPS] = back_.stats.groups_min;
  for (unsigned n = 0; n < kNumCounters; n++) result_.counters_max[n] = result_.counters[n];
  result_.counters_max[CNT_GROUPS] = back_.stats.groups_max;
  back_.export_coverage(result_.triangles);
  result_.groups = back_.take_groups();
  result_.axi_errors_possible = back_.possible_errors;
  if (!result_.axi_errors.empty()) result_.irq_status |= 1u << IRQ_AXI_ERROR;
  if (!result_.passes.empty() && !result_.passes.back().ended && result_.passes.back().valid) {
    result_.passes.back().partial_renders = writer_.partial_renders() - partials_at_begin_;
    result_.notes.push_back("the last pass has no PASS_END, so only its partial renders ran");
  }
}

}  // namespace

RunResult Model::run(const Scene& scene) {
  mem_ = scene.memory;
  RunResult result;
  if (scene.ring_fits()) {
    scene.write_ring(mem_);
  } else {
    result.notes.push_back("the command stream is longer than its ring and was not written");
  }
  Run run(mem_, scene, result, keep_coverage);
  run.execute();
  run.finish();
  return result;
}

// Registers after the run

static uint32_t axi_error_value(const AxiErrorRecord& e) {
  return (uint32_t(e.client) & 7) | ((uint32_t(e.resp) & 3) << 4) | (uint32_t(e.pointer) << 8) |
         (1u << 31);
}

bool RunResult::expected_register(uint32_t offset, uint32_t* value) const {
  // AXI_ERROR is predicted only when a single error can come first
  bool axi_known = true;
  auto differs = [&](const AxiErrorRecord& e) {
    const AxiErrorRecord& first = axi_errors.front();
    return e.client != first.client || e.resp != first.resp || e.addr != first.addr ||
           e.pointer != first.pointer;
  };
  if (axi_errors.empty()) {
    axi_known = axi_errors_possible.empty();
  } else {
    for (const AxiErrorRecord& e : axi_errors) axi_known &= !differs(e);
    for (const AxiErrorRecord& e : axi_errors_possible) axi_known &= !differs(e);
  }

  switch (offset) {
    case 0x000: *value = 0x444D5442; return true;
    case 0x004: *value = 0x00010000; return true;
    case 0x00C:
      // A packet that the write pointer does not cover keeps the command processor busy. A pass
      // left open at a packet boundary waits for more input and is idle.
      if (waiting_for_packet) return false;
      *value = halted ? 0x3 : 0x1;
      return true;
    case 0x020: *value = cmd_rptr; return true;
    case 0x024: *value = irq_status; return true;
    case 0x030: *value = cmd_error; return true;
    case 0x034: *value = cmd_error_offset; return true;
    case 0x038: *value = cfg_error; return true;
    case 0x040:
      if (!axi_known) return false;
      *value = axi_errors.empty() ? 0 : axi_error_value(axi_errors.front());
      return true;
    case 0x044:
      if (!axi_known) return false;
      *value = axi_errors.empty() ? 0 : uint32_t(axi_errors.front().addr);
      return true;
    case 0x048:
      if (!axi_known) return false;
      *value = axi_errors.empty() ? 0 : uint32_t(axi_errors.front().addr >> 32) & 0xFF;
      return true;
    default:
      break;
  }
  if (offset >= 0x080 && offset < 0x080 + 4 * kNumCounters && offset % 4 == 0) {
    const unsigned n = (offset - 0x080) / 4;
    if (counters[n] != counters_max[n]) return false;
    *value = counters[n];
    return true;
  }
  return false;
}

// Barycentric reference

double bary_reference(const TriangleGeometry& g, uint32_t px, uint32_t py, double* b1,
                      double* b2) {
  const int64_t sx = 256 * int64_t(px) + 128;
  const int64_t sy = 256 * int64_t(py) + 128;
  double w[3];
  bool bounded = true;
  for (unsigned i = 0; i < 3; i++) {
    const int64_t e = g.edge(i, sx, sy);
    w[i] = double(e) * double(fp::to_float(g.bary_scale[i]));
    if (e < 0) bounded = false;
    // W_i as the interpolator forms it must be a normal number
    if (!fp::is_normal(fp::mul(fp::from_int(e), g.bary_scale[i]))) bounded = false;
  }
  const double sum = w[0] + w[1] + w[2];
  *b1 = w[1] / sum;
  *b2 = w[2] / sum;
  return bounded ? std::ldexp(1.0, -14) : -1.0;
}

// Depth at the group port: 72 fraction bits truncated toward zero, saturated at 2^32, rounded
// once to FP32. The sums need up to 131 bits, so they are kept as sign and three 64-bit limbs.

namespace {

struct Wide {
  bool negative = false;
  uint64_t limb[3] = {0, 0, 0};  // magnitude, least significant first
};

Wide wide_from(unsigned __int128 magnitude, bool negative) {
  Wide w;
  w.negative = negative && magnitude != 0;
  w.limb[0] = uint64_t(magnitude);
  w.limb[1] = uint64_t(magnitude >> 64);
  return w;
}

Wide wide_mul(const Wide& a, uint64_t b, bool b_negative) {
  Wide out;
  unsigned __int128 carry = 0;
  for (unsigned k = 0; k < 3; k++) {
    const unsigned __int128 part = static_cast<unsigned __int128>(a.limb[k]) * b + carry;
    out.limb[k] = uint64_t(part);
    carry = part >> 64;
  }
  out.negative = (a.negative != b_negative) && (out.limb[0] | out.limb[1] | out.limb[2]);
  return out;
}

int wide_compare_magnitude(const Wide& a, const Wide& b) {
  for (int k = 2; k >= 0; k--) {
    if (a.limb[k] != b.limb[k]) return a.limb[k] < b.limb[k] ? -1 : 1;
  }
  return 0;
}

Wide wide_add(const Wide& a, const Wide& b) {
  Wide out;
  if (a.negative == b.negative) {
    unsigned __int128 carry = 0;
    for (unsigned k = 0; k < 3; k++) {
      const unsigned __int128 part =
          static_cast<unsigned __int128>(a.limb[k]) + b.limb[k] + carry;
      out.limb[k] = uint64_t(part);
      carry = part >> 64;
    }
    out.negative = a.negative;
    return out;
  }
  const bool a_larger = wide_compare_magnitude(a, b) >= 0;
  const Wide& big = a_larger ? a : b;
  const Wide& small = a_larger ? b : a;
  uint64_t borrow = 0;
  for (unsigned k = 0; k < 3; k++) {
    const uint64_t x = big.limb[k];
    const uint64_t y = small.limb[k];
    out.limb[k] = x - y - borrow;
    borrow = (x < y || (x == y && borrow)) ? 1 : 0;
  }
  out.negative = big.negative && (out.limb[0] | out.limb[1] | out.limb[2]);
  return out;
}

bool wide_bit(const Wide& w, int bit) { return (w.limb[bit / 64] >> (bit % 64)) & 1; }

// Value w * 2^-72 rounded to FP32
uint32_t wide_to_fp32(const Wide& w) {
  int msb = 191;
  while (msb >= 0 && !wide_bit(w, msb)) msb--;
  if (msb < 0) return 0;
  uint64_t significand = 0;
  for (int k = 0; k < 24; k++) {
    const int bit = msb - k;
    significand = (significand << 1) | (bit >= 0 && wide_bit(w, bit) ? 1 : 0);
  }
  int exponent = msb - 72;
  const int round_bit = msb - 24;
  if (round_bit >= 0 && wide_bit(w, round_bit)) {
    bool sticky = false;
    for (int bit = round_bit - 1; bit >= 0 && !sticky; bit--) sticky = wide_bit(w, bit);
    if (sticky || (significand & 1)) significand++;
    if (significand == (uint64_t(1) << 24)) {
      significand >>= 1;
      exponent++;
    }
  }
  const uint32_t sign = w.negative ? fp::kSign : 0;
  if (exponent > 127) return sign | 0x7F800000u;
  return sign | (uint32_t(exponent + 127) << 23) | uint32_t(significand & 0x7FFFFFu);
}

Wide group_fixed(uint32_t c) {
  const bool negative = (c & fp::kSign) != 0;
  if (fp::is_zero_or_subnormal(c)) return Wide();
  const int biased = int((c >> 23) & 0xFF);
  if (fp::is_inf(c) || biased - 127 >= 32) {
    const unsigned __int128 limit = (static_cast<unsigned __int128>(1) << 104) - 1;
    return wide_from(limit, negative);
  }
  const unsigned __int128 m = (c & 0x7FFFFFu) | 0x800000u;
  const int shift = biased - 150 + 72;
  const unsigned __int128 magnitude = shift >= 0 ? m << shift : (-shift >= 128 ? 0 : m >> -shift);
  return wide_from(magnitude, negative);
}

}  // namespace

uint32_t group_depth(const TriangleGeometry& g, uint32_t px, uint32_t py) {
  if (fp::is_nan(g.z_ref) || fp::is_nan(g.dzdx) || fp::is_nan(g.dzdy)) return fp::kQuietNan;
  const int64_t dx = 256 * int64_t(px) + 128 - g.x_ref;
  const int64_t dy = 256 * int64_t(py) + 128 - g.y_ref;
  Wide z = group_fixed(g.z_ref);
  z = wide_add(z, wide_mul(group_fixed(g.dzdx), uint64_t(dx < 0 ? -dx : dx), dx < 0));
  z = wide_add(z, wide_mul(group_fixed(g.dzdy), uint64_t(dy < 0 ? -dy : dy), dy < 0));
  uint32_t result = wide_to_fp32(z);
  if (g.clamp) {
    if (result & fp::kSign) result = 0;
    if (fp::greater(result, fp::kOne)) result = fp::kOne;
  }
  return result;
}

bool TriangleGeometry::inside(int64_t sx, int64_t sy) const {
  for (unsigned i = 0; i < 3; i++) {
    const int64_t e = edge(i, sx, sy);
    if (e < 0 || (e == 0 && !tie[i])) return false;
  }
  return true;
}

}  // namespace dm
