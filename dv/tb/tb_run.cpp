// One scene through the block and its checks against the reference model
#include "tb_run.h"

#include <algorithm>
#include <cmath>
#include <cstring>
#include <map>
#include <memory>

#include "dm_packets.h"

namespace tb {

static unsigned popcount(uint32_t x) { return unsigned(__builtin_popcount(x)); }

static float as_float(uint32_t bits) {
  float f;
  std::memcpy(&f, &bits, 4);
  return f;
}

static unsigned enabled_targets(const dm::PassState& pass) {
  unsigned n = 0;
  for (const dm::TargetConfig& t : pass.target) n += t.enable ? 1 : 0;
  return n;
}

void tile_extent(uint8_t tile_size, uint32_t* width, uint32_t* height) {
  *width = tile_size == dm::TILE_16X16 ? 16 : 32;
  *height = tile_size == dm::TILE_32X32 ? 32 : 16;
}

std::unordered_map<uint16_t, dm::BeState> draw_states_of(const std::vector<uint32_t>& commands) {
  std::unordered_map<uint16_t, dm::BeState> states;
  size_t at = 0;
  while (at < commands.size()) {
    const uint8_t opcode = uint8_t(commands[at] >> 24);
    const uint32_t length = commands[at] & 0xFFFF;
    if (opcode == dm::OP_DRAW_STATE && length == dm::kDrawStateDwords &&
        at + length < commands.size()) {
      const dm::DrawState state = dm::DrawState::unpack(&commands[at + 1]);
      states[state.be.draw_id] = state.be;
    }
    at += 1 + length;
  }
  return states;
}

void write_shares(Env& env, const uint32_t share[5]) {
  uint32_t current[5] = {4, 3, 4, 2, 3};
  for (unsigned n = 0; n < 5; n++) current[n] = env.read_reg(uint16_t(reg::kShare0 + 4 * n));
  // Lower shares first, so the sum never passes 16 on the way
  for (int pass = 0; pass < 2; pass++) {
    for (unsigned n = 0; n < 5; n++) {
      const bool lower = share[n] < current[n];
      if ((pass == 0) == lower && share[n] != current[n]) {
        env.write_reg(uint16_t(reg::kShare0 + 4 * n), share[n]);
      }
    }
  }
}

SceneRun::SceneRun(Env& env, const dm::Scene& scene, const CheckOptions& options)
    : env_(env), scene_(scene), options_(options) {}

SceneRun::~SceneRun() {
  env_.shader.on_group = nullptr;
  env_.on_irq = nullptr;
  env_.on_cycle = nullptr;
}

void SceneRun::probe_update() {
  probe_shader_min_ = std::min(probe_shader_min_, env_.shader.pending());
  probe_axi_min_ = std::min(probe_axi_min_, env_.axi.in_flight());
  for (uint8_t client = 0; client < 5; client++) {
    probe_client_min_[client] = std::min(probe_client_min_[client], env_.axi.in_flight_of(client));
  }
  probe_inside_draw_ = probe_inside_draw_ && env_.vertices.inside_draw();
}

// STATUS read in traffic. A busy bit must be set when the testbench saw work of its unit through
// the whole read, such as a transaction of the unit's memory client in flight, a group at the
// shader or a draw with vertices left after some were taken.
void SceneRun::probe_status() {
  probing_ = true;
  probe_shader_min_ = env_.shader.pending();
  probe_axi_min_ = env_.axi.in_flight();
  for (uint8_t client = 0; client < 5; client++) {
    probe_client_min_[client] = env_.axi.in_flight_of(client);
  }
  probe_inside_draw_ = env_.vertices.inside_draw();
  env_.post_read(reg::kStatus, [this](uint32_t status, bool) {
    probing_ = false;
    const bool busy = (status >> 8) & 0x3F;
    const size_t back = std::max({probe_client_min_[dm::CLIENT_FETCH],
                                  probe_client_min_[dm::CLIENT_LOAD],
                                  probe_client_min_[dm::CLIENT_STORE]});
    std::string problem;
    if (status & ~0x3F03u) {
      problem = "bits outside the STATUS fields are set";
    } else if (bool(status & reg::kStatusIdle) == busy) {
      problem = "IDLE is not the NOR of bits 13:8";
    } else if ((status & reg::kStatusHalted) && expected_.cmd_error == dm::CMD_ERR_NONE) {
      problem = "HALTED set in a scene without a command error";
    } else if (probe_client_min_[dm::CLIENT_CMD] > 0 && !(status & (1u << 8))) {
      problem = "BUSY_CMD low with a command ring read in flight";
    } else if (probe_inside_draw_ && !(status & (1u << 9))) {
      problem = strprintf("BUSY_FRONT low in a draw with vertices left (%zu of %zu taken)",
                          env_.vertices.taken(), env_.vertices.total());
    } else if (probe_client_min_[dm::CLIENT_LIST] > 0 && !(status & (1u << 10))) {
      problem = "BUSY_LIST low with a list write in flight";
    } else if (back > 0 && !(status & (1u << 11))) {
      problem = strprintf("BUSY_BACK low with fetch, load or store transactions in flight "
                          "(%zu, %zu, %zu)",
                          probe_client_min_[dm::CLIENT_FETCH], probe_client_min_[dm::CLIENT_LOAD],
                          probe_client_min_[dm::CLIENT_STORE]);
    } else if (probe_shader_min_ > 0 && !(status & (1u << 12))) {
      problem = strprintf("BUSY_SHADER low with %zu or more groups at the shader", probe_shader_min_);
    } else if (probe_axi_min_ > 0 && !(status & (1u << 13))) {
      problem = strprintf("BUSY_MEMORY low with %zu or more AXI transactions in flight",
                          probe_axi_min_);
    }
    status_probes_++;
    status_bits_seen_ |= status;
    if (!problem.empty() && ++status_errors_ <= 3) {
      Errors::report("STATUS reads 0x%08x in traffic: %s", status, problem.c_str());
    }
  });
}

void SceneRun::prepare() {
  dm::Model model(model_memory_);
  expected_ = model.run(scene_);
  for (const std::string& note : expected_.notes) Errors::note("model: %s", note.c_str());

  env_.memory = scene_.memory;
  scene_.write_ring(env_.memory);
  for (auto& lines : env_.axi.written_strobes) lines.clear();
  env_.axi.set_faults(scene_.faults);
  env_.axi.config().arcache = scene_.axi_attr & 0xF;
  env_.axi.config().awcache = (scene_.axi_attr >> 4) & 0xF;
  env_.axi.config().prot = (scene_.axi_attr >> 8) & 0x7;
  env_.vertices.load(scene_.vertices, draw_vertex_counts(scene_.commands));

  triangle_of_.clear();
  for (size_t k = 0; k < expected_.triangles.size(); k++) {
    const dm::TriangleId& id = expected_.triangles[k].id;
    const TriangleKey key{id.draw_id, id.index[0], id.index[1], id.index[2]};
    auto it = triangle_of_.find(key);
    if (it == triangle_of_.end()) {
      triangle_of_[key] = int(k);
    } else {
      it->second = -2;
    }
  }
  state_of_draw_ = draw_states_of(scene_.commands);
  seen_coverage_.assign(expected_.triangles.size(), {});
  triangle_seen_.assign(expected_.triangles.size(), false);
  mesh_counts_.clear();
  for (const MeshCheck& mesh : options_.meshes) {
    mesh_counts_.emplace_back(size_t(mesh.width) * mesh.height * 4, 0);
  }

  partial_jobs_.clear();
  for (size_t p = 0; p < expected_.passes.size(); p++) {
    const dm::PassResult& pass = expected_.passes[p];
    if (!pass.valid || !pass.state.partial_irq_en) continue;
    for (size_t j = 0; j < pass.jobs.size(); j++) {
      if (pass.jobs[j].partial) partial_jobs_.push_back({p, j});
    }
  }

  env_.shader.on_group = [this](uint64_t cycle, uint64_t, const GroupPins& group) {
    on_group(cycle, group);
  };
  env_.on_irq = [this](uint32_t causes) { on_irq(causes); };
  stream_cursor_ = 0;
  prepared_ = true;
}

void SceneRun::start(int64_t wptr) {
  write_shares(env_, scene_.share);
  env_.write_reg(reg::kAxiAttr, scene_.axi_attr);
  env_.write_reg(reg::kCmdRingBaseLo, uint32_t(scene_.cmd_ring_base) & ~63u);
  env_.write_reg(reg::kCmdRingBaseHi, uint32_t(scene_.cmd_ring_base >> 32) & 0xFF);
  env_.write_reg(reg::kCmdRingSize, scene_.cmd_ring_size);
  env_.enable_irq_service(scene_.irq_enable);
  env_.write_reg(reg::kCmdWptr, wptr < 0 ? scene_.cmd_wptr() : uint32_t(wptr));
  env_.write_reg(reg::kCtrl, reg::kCtrlEnable);
  start_cycle = env_.cycle();
  groups_at_start_ = env_.shader.groups;
  env_.on_cycle = [this] {
    if (probing_) probe_update();
  };
}

bool SceneRun::run_to_idle() {
  bool polling = false;
  unsigned idle_polls = 0;
  bool finished = false;
  const uint64_t limit = env_.cycle() + options_.max_cycles;
  while (!finished) {
    env_.step();
    if (env_.watchdog_fired()) {
      end_cycle = env_.cycle();
      return false;
    }
    if (env_.cycle() > limit) {
      Errors::report("scene %s did not finish within %llu cycles", scene_.name.c_str(),
                     (unsigned long long)options_.max_cycles);
      end_cycle = env_.cycle();
      return false;
    }
    if (!probing_ && !polling && env_.cycle() % 1024 == 512) probe_status();
    if (polling || env_.cycle() % 128 != 0) continue;
    if (env_.vertices.taken() < expected_.vertices_consumed) continue;
    if (!env_.shader.idle() || !env_.axi.idle() || !env_.apb.idle()) {
      idle_polls = 0;
      continue;
    }
    polling = true;
    auto status = std::make_shared<uint32_t>(0);
    env_.post_read(reg::kStatus, [status](uint32_t value, bool) { *status = value; });
    env_.post_read(reg::kCmdRptr, [&, status](uint32_t rptr, bool) {
      polling = false;
      const bool idle = (*status & reg::kStatusIdle) != 0;
      const bool halted = (*status & reg::kStatusHalted) != 0;
      if (idle && halted == expected_.halted && rptr == expected_.cmd_rptr) {
        // Two polls in a row, so a one-cycle gap between units is not taken for the end
        if (++idle_polls >= 2) finished = true;
      } else {
        idle_polls = 0;
      }
    });
  }
  // Let the last interrupt service finish
  env_.wait_until([&] { return env_.apb.idle(); }, 1000, "the interrupt service");
  end_cycle = env_.cycle();
  return true;
}

bool SceneRun::run() {
  if (!prepared_) prepare();
  start();
  const bool done = run_to_idle();
  check();
  return done;
}

void SceneRun::on_irq(uint32_t causes) {
  if ((causes & (1u << dm::IRQ_PARTIAL)) == 0) return;
  if (partial_cursor_ >= partial_jobs_.size()) {
    Errors::report("IRQ_PARTIAL number %zu, the model has %zu partial renders with the interrupt",
                   partial_cursor_ + 1, partial_jobs_.size());
    partial_cursor_++;
    return;
  }
  const auto job = partial_jobs_[partial_cursor_++];
  if (options_.lists) check_lists_now(job.first, job.second, "at IRQ_PARTIAL");
}

void SceneRun::check_lists_now(size_t pass, size_t job, const char* when) {
  const dm::PassResult& result = expected_.passes[pass];
  dm::JobLists seen;
  std::string problem;
  if (!dm::decode_lists(env_.memory, result.state, &seen, &problem)) {
    Errors::report("lists of pass %zu job %zu %s do not decode: %s", pass, job, when,
                   problem.c_str());
    return;
  }
  std::string diff;
  if (!dm::compare_lists(result.jobs[job], seen, &diff)) {
    Errors::report("lists of pass %zu job %zu %s differ from the model: %s", pass, job, when,
                   diff.c_str());
  }
}

void SceneRun::on_group(uint64_t cycle, const GroupPins& g) {
  if (stats_.groups == 0) stats_.first_cycle = cycle;
  stats_.groups++;
  stats_.last_cycle = cycle;

  auto group_error = [this](const std::string& text) {
    if (++group_errors_ <= 20) Errors::report("group port: %s", text.c_str());
  };
  if (options_.groups) match_group(g);

  unsigned covered_pixels = 0;
  for (unsigned q = 0; q < kGroupQuads; q++) {
    if (((g.quad_valid >> q) & 1) == 0) continue;
    for (unsigned p = 0; p < 4; p++) covered_pixels += ((g.coverage[q] >> (4 * p)) & 0xF) ? 1 : 0;
  }
  stats_.pixels += covered_pixels;

  const TriangleKey key{g.draw_id, g.index[0], g.index[1], g.index[2]};
  const auto found = triangle_of_.find(key);
  if (found == triangle_of_.end()) {
    group_error(strprintf("tag %u block (%u,%u) draw_id %u indices %u,%u,%u: no such triangle "
                          "reaches setup in the model",
                          g.tag, g.block_x, g.block_y, g.draw_id, g.index[0], g.index[1],
                          g.index[2]));
    return;
  }
  if (found->second < 0) return;
  const int tri = found->second;
  const dm::TriangleResult& result = expected_.triangles[size_t(tri)];
  const dm::TriangleGeometry& geometry = result.geometry;
  const dm::PassState& pass = expected_.passes[result.id.pass].state;
  if (!triangle_seen_[size_t(tri)]) {
    triangle_seen_[size_t(tri)] = true;
    stats_.triangles++;
  }
  const std::string where = strprintf("tag %u block (%u,%u) triangle %d (draw_id %u, %u,%u,%u)",
                                      g.tag, g.block_x, g.block_y, tri, g.draw_id, g.index[0],
                                      g.index[1], g.index[2]);

  // Fields from the record, the state and the pass
  if (g.front_facing != geometry.front_facing) {
    group_error(where + strprintf(": front_facing %u, expected %u", g.front_facing,
                                  geometry.front_facing));
  }
  const auto state = state_of_draw_.find(g.draw_id);
  if (state != state_of_draw_.end() && g.may_discard != state->second.may_discard) {
    group_error(where + strprintf(": may_discard %u, the draw state has %u", g.may_discard,
                                  state->second.may_discard));
  }
  if (g.targets != enabled_targets(pass)) {
    group_error(where + strprintf(": targets %u, the pass enables %u", g.targets,
                                  enabled_targets(pass)));
  }
  if (8u * g.block_x >= pass.width || 8u * g.block_y >= pass.height) {
    group_error(where + ": block outside the render area");
  }

  // Tile changes and the gap between tiles
  uint32_t tile_w = 32, tile_h = 32;
  tile_extent(pass.tile_size, &tile_w, &tile_h);
  const uint64_t tile_key = (uint64_t(result.id.pass) << 40) | (uint64_t(g.buffer) << 32) |
                            (uint64_t(8u * g.block_y / tile_h) << 16) | (8u * g.block_x / tile_w);
  if (tile_key != last_tile_key_) {
    if (last_tile_key_ != ~uint64_t(0)) {
      const uint64_t gap = cycle - previous_group_cycle_ - 1;
      stats_.tile_changes++;
      stats_.gap_sum += gap;
      stats_.max_tile_gap = std::max(stats_.max_tile_gap, gap);
      if (gap > 16) stats_.gaps_over_16++;
    }
    last_tile_key_ = tile_key;
  }
  previous_group_cycle_ = cycle;

  const uint32_t block_key = (uint32_t(g.block_y) << 16) | g.block_x;
  auto& seen_block = seen_coverage_[size_t(tri)][block_key];
  for (unsigned q = 0; q < kGroupQuads; q++) {
    if (((g.quad_valid >> q) & 1) == 0) continue;
    const unsigned qx = g.quad_x[q];
    const unsigned qy = g.quad_y[q];
    const unsigned quad = qy * 4 + qx;

    // Submission order at each quad location
    const uint64_t location = (uint64_t(g.block_y) << 32) | (uint64_t(g.block_x) << 8) | quad;
    auto last = last_at_quad_.find(location);
    if (last != last_at_quad_.end() && last->second >= tri) {
      group_error(where + strprintf(": quad (%u,%u) comes after a group of triangle %d", qx, qy,
                                    last->second));
    }
    last_at_quad_[location] = tri;

    // Each sample once per triangle
    if (seen_block[quad] & g.coverage[q]) {
      group_error(where + strprintf(": quad (%u,%u) covers samples 0x%04x a second time", qx, qy,
                                    seen_block[quad] & g.coverage[q]));
    }
    seen_block[quad] |= g.coverage[q];
    if (!pass.msaa4 && (g.coverage[q] & 0xEEEE)) {
      group_error(where + strprintf(": single-sample coverage 0x%04x uses sample bits 1 to 3",
                                    g.coverage[q]));
    }

    for (unsigned p = 0; p < 4; p++) {
      const uint32_t px = 8u * g.block_x + 2 * qx + (p & 1);
      const uint32_t py = 8u * g.block_y + 2 * qy + (p >> 1);
      const unsigned lane = 4 * q + p;

      // Samples per draw for the closed meshes
      for (size_t m = 0; m < options_.meshes.size(); m++) {
        const MeshCheck& mesh = options_.meshes[m];
        if (mesh.draw_id != g.draw_id || px >= mesh.width || py >= mesh.height) continue;
        for (unsigned s = 0; s < 4; s++) {
          if ((g.coverage[q] >> (4 * p + s)) & 1) {
            uint8_t& count = mesh_counts_[m][(size_t(py) * mesh.width + px) * 4 + s];
            if (count < 255) count++;
          }
        }
      }

      // Depth is exact for every pixel of a valid quad
      const uint32_t depth = dm::group_depth(geometry, px, py);
      if (depth != g.depth[lane]) {
        group_error(where + strprintf(": pixel (%u,%u) depth 0x%08x, expected 0x%08x", px, py,
                                      g.depth[lane], depth));
      }

      // Barycentrics within the bound where it applies
      double b1 = 0.0;
      double b2 = 0.0;
      const double bound = dm::bary_reference(geometry, px, py, &b1, &b2);
      if (bound < 0.0) continue;
      stats_.bary_pixels++;
      const double e1 = std::fabs(double(as_float(g.b1[lane])) - b1);
      const double e2 = std::fabs(double(as_float(g.b2[lane])) - b2);
      const double error = std::isnan(e1) || std::isnan(e2) ? INFINITY : std::max(e1, e2);
      stats_.max_bary_error = std::max(stats_.max_bary_error, error);
      if (!(error <= bound)) {
        group_error(where + strprintf(": pixel (%u,%u) barycentrics (%.9g, %.9g), reference "
                                      "(%.9g, %.9g), error %.3g above %.3g",
                                      px, py, as_float(g.b1[lane]), as_float(g.b2[lane]), b1, b2,
                                      error, bound));
      }
    }
  }
}

// Group stream against the model

static std::string describe(const dm::ExpectedGroup& e) {
  std::string text = strprintf("triangle %d (draw_id %u, %u,%u,%u) tile (%u,%u) buffer %u front %u "
                               "discard %u targets %u block (%u,%u)",
                               e.triangle, e.draw_id, e.index[0], e.index[1], e.index[2], e.tile_x,
                               e.tile_y, e.buffer, e.front_facing, e.may_discard, e.targets,
                               e.block_x, e.block_y);
  for (unsigned i = 0; i < 4; i++) {
    if (e.quad[i] < 0) continue;
    text += strprintf(" [%u] (%d,%d)", i, e.quad[i] % 4, e.quad[i] / 4);
    if (e.can_be_early) text += strprintf(" early 0x%04x", e.early[i]);
    if (e.can_be_late) text += strprintf(" late 0x%04x", e.late[i]);
  }
  return text;
}

static std::string describe(const GroupPins& g) {
  std::string text = strprintf("tag %u draw_id %u (%u,%u,%u) buffer %u front %u discard %u "
                               "targets %u block (%u,%u)",
                               g.tag, g.draw_id, g.index[0], g.index[1], g.index[2], g.buffer,
                               g.front_facing, g.may_discard, g.targets, g.block_x, g.block_y);
  for (unsigned i = 0; i < kGroupQuads; i++) {
    if ((g.quad_valid >> i) & 1) {
      text += strprintf(" [%u] (%u,%u) 0x%04x", i, g.quad_x[i], g.quad_y[i], g.coverage[i]);
    }
  }
  return text;
}

// Same triangle, block and quad slots, whatever the coverage
static bool same_group(const dm::ExpectedGroup& e, const GroupPins& g) {
  if (e.draw_id != g.draw_id || e.block_x != g.block_x || e.block_y != g.block_y) return false;
  for (unsigned i = 0; i < 3; i++) {
    if (e.index[i] != g.index[i]) return false;
  }
  for (unsigned i = 0; i < kGroupQuads; i++) {
    if (((g.quad_valid >> i) & 1) == 0) continue;
    if (e.quad[i] < 0 || unsigned(e.quad[i]) != g.quad_y[i] * 4u + g.quad_x[i]) return false;
  }
  return true;
}

// A slot may be cleared when its coverage is empty, and must be held otherwise
static bool same_coverage(const uint16_t expected[4], const GroupPins& g) {
  for (unsigned i = 0; i < kGroupQuads; i++) {
    const bool valid = (g.quad_valid >> i) & 1;
    if (expected[i] != (valid ? g.coverage[i] : 0)) return false;
  }
  return true;
}

static bool matches(const dm::ExpectedGroup& e, const GroupPins& g) {
  if (!same_group(e, g) || e.buffer != g.buffer || e.front_facing != g.front_facing ||
      e.may_discard != g.may_discard || e.targets != g.targets) {
    return false;
  }
  return (e.can_be_early && e.issued_early() && same_coverage(e.early, g)) ||
         (e.can_be_late && e.issued_late() && same_coverage(e.late, g));
}

// Every group must be the next model group that can reach the shader. Groups that go only one
// of the two ways may be passed over, and passing over any other group means that it was lost.
void SceneRun::match_group(const GroupPins& g) {
  const std::vector<dm::ExpectedGroup>& stream = expected_.groups;
  auto stream_error = [this](const std::string& text) {
    if (++stream_errors_ <= 10) Errors::report("group stream: %s", text.c_str());
  };
  constexpr size_t kWindow = 256;

  // Groups that may be culled early are passed over without counting, because a covered
  // tile can hold more of them than the window
  size_t found = stream.size();
  size_t candidates = 0;
  for (size_t k = stream_cursor_; k < stream.size() && candidates < kWindow; k++) {
    if (!stream[k].possible()) continue;
    if (stream[k].certain()) candidates++;
    if (matches(stream[k], g)) {
      found = k;
      break;
    }
  }
  if (found == stream.size()) {
    // The next group that can be issued, for the report
    size_t next = stream_cursor_;
    while (next < stream.size() && !stream[next].possible()) next++;
    if (next < stream.size() && same_group(stream[next], g)) {
      const dm::ExpectedGroup& e = stream[next];
      const char* what = e.buffer != g.buffer || e.front_facing != g.front_facing ||
                                 e.may_discard != g.may_discard || e.targets != g.targets
                             ? "fields"
                             : "coverage masks";
      stream_error(strprintf("%s differ: %s, the model has %s (group %zu of %zu)", what,
                             describe(g).c_str(), describe(e).c_str(), next, stream.size()));
      stream_cursor_ = next + 1;
    } else {
      stream_error(strprintf("%s is not the next group of the model (%s)", describe(g).c_str(),
                             next < stream.size() ? describe(stream[next]).c_str() : "none left"));
    }
    return;
  }
  for (size_t k = stream_cursor_; k < found; k++) {
    if (stream[k].certain()) {
      stream_error(strprintf("lost group %s, the port went on with %s", describe(stream[k]).c_str(),
                             describe(g).c_str()));
    }
  }
  stream_matched_++;
  stream_cursor_ = found + 1;
}

void SceneRun::check_group_stream_end() {
  const std::vector<dm::ExpectedGroup>& stream = expected_.groups;
  uint64_t lost = 0;
  std::string first;
  for (size_t k = stream_cursor_; k < stream.size(); k++) {
    if (!stream[k].certain()) continue;
    if (lost++ == 0) first = describe(stream[k]);
  }
  if (lost) {
    Errors::report("group stream: %llu groups of the model never reached the port, first %s",
                   (unsigned long long)lost, first.c_str());
  }
}

void SceneRun::check_coverage() {
  for (size_t tri = 0; tri < expected_.triangles.size(); tri++) {
    const dm::TriangleResult& result = expected_.triangles[tri];
    const TriangleKey key{result.id.draw_id, result.id.index[0], result.id.index[1],
                          result.id.index[2]};
    if (triangle_of_[key] < 0) continue;
    const auto state = state_of_draw_.find(result.id.draw_id);
    // Without depth and stencil tests the port shows the rasterizer's coverage unchanged
    const bool exact = state != state_of_draw_.end() && !state->second.depth_test &&
                       !state->second.stencil_enable && result.geometry.clamp;
    const auto& seen = seen_coverage_[tri];
    std::unordered_map<uint32_t, const dm::BlockCoverage*> model_blocks;
    for (const dm::BlockCoverage& block : result.raster) {
      model_blocks[(uint32_t(block.block_y) << 16) | block.block_x] = &block;
    }
    unsigned reported = 0;
    for (const auto& entry : seen) {
      const auto it = model_blocks.find(entry.first);
      for (unsigned q = 0; q < 16; q++) {
        const uint16_t model_bits = it == model_blocks.end() ? 0 : it->second->quad[q];
        const uint16_t extra = entry.second[q] & ~model_bits;
        if (extra && reported++ < 3) {
          Errors::report("triangle %zu (draw_id %u): block (%u,%u) quad (%u,%u) covers samples "
                         "0x%04x that the model does not cover",
                         tri, result.id.draw_id, entry.first & 0xFFFF, entry.first >> 16, q % 4,
                         q / 4, extra);
        }
      }
    }
    if (!exact) continue;
    for (const dm::BlockCoverage& block : result.raster) {
      const uint32_t block_key = (uint32_t(block.block_y) << 16) | block.block_x;
      const auto it = seen.find(block_key);
      for (unsigned q = 0; q < 16; q++) {
        const uint16_t seen_bits = it == seen.end() ? 0 : it->second[q];
        const uint16_t missing = block.quad[q] & ~seen_bits;
        if (missing && reported++ < 3) {
          Errors::report("triangle %zu (draw_id %u): block (%u,%u) quad (%u,%u) samples 0x%04x "
                         "never reached the shader",
                         tri, result.id.draw_id, block.block_x, block.block_y, q % 4, q / 4,
                         missing);
        }
      }
    }
  }

  for (size_t m = 0; m < options_.meshes.size(); m++) {
    const MeshCheck& mesh = options_.meshes[m];
    uint64_t twice = 0;
    uint64_t missed = 0;
    std::string first;
    for (uint32_t py = 0; py < mesh.height; py++) {
      for (uint32_t px = 0; px < mesh.width; px++) {
        for (unsigned s = 0; s < mesh.samples; s++) {
          const unsigned count = mesh_counts_[m][(size_t(py) * mesh.width + px) * 4 + s];
          const bool inside = px >= mesh.x0 && px < mesh.x1 && py >= mesh.y0 && py < mesh.y1;
          if (count > 1 || (inside && count == 0)) {
            (count > 1 ? twice : missed)++;
            if (first.empty()) {
              first = strprintf("pixel (%u,%u) sample %u covered %u times", px, py, s, count);
            }
          }
        }
      }
    }
    if (twice || missed) {
      Errors::report("mesh draw_id %u: %llu samples covered twice or more, %llu inside the mesh "
                     "never covered; first %s",
                     mesh.draw_id, (unsigned long long)twice, (unsigned long long)missed,
                     first.c_str());
    }
  }
}

void SceneRun::check_registers() {
  static const uint16_t offsets[] = {reg::kId,        reg::kVersion,        reg::kStatus,
                                     reg::kCmdRptr,   reg::kCmdError,       reg::kCmdErrorOffset,
                                     reg::kCfgError,  reg::kAxiError,       reg::kAxiErrorAddrLo,
                                     reg::kAxiErrorAddrHi};
  static const char* names[] = {"ID",        "VERSION",          "STATUS",
                                "CMD_RPTR",  "CMD_ERROR",        "CMD_ERROR_OFFSET",
                                "CFG_ERROR", "AXI_ERROR",        "AXI_ERROR_ADDR_LO",
                                "AXI_ERROR_ADDR_HI"};
  for (size_t k = 0; k < sizeof offsets / sizeof offsets[0]; k++) {
    uint32_t value = 0;
    if (!expected_.expected_register(offsets[k], &value)) continue;
    const uint32_t seen = env_.read_reg(offsets[k]);
    if (seen != value) {
      Errors::report("register %s reads 0x%08x, the model expects 0x%08x", names[k], seen, value);
    }
  }
  static const char* counter_names[] = {"TRI_IN",   "TRI_NAN",   "TRI_FRUSTUM", "TRI_CULLED",
                                        "TRI_ZERO_AREA", "TRI_HOMOG", "TRI_BINNED", "BIN_HITS",
                                        "PARTIAL",  "TILES",     "GROUPS",      "PASSES"};
  for (unsigned n = 0; n < dm::kNumCounters; n++) {
    const uint32_t seen = env_.read_reg(uint16_t(reg::kCounter0 + 4 * n));
    if (seen < expected_.counters[n] || seen > expected_.counters_max[n]) {
      Errors::report("counter CNT_%s reads %u, the model expects %u to %u", counter_names[n], seen,
                     expected_.counters[n], expected_.counters_max[n]);
    }
  }
  const uint64_t taken = env_.shader.groups - groups_at_start_;
  if (taken != env_.read_reg(uint16_t(reg::kCounter0 + 4 * dm::CNT_GROUPS))) {
    Errors::report("CNT_GROUPS differs from the %llu groups the shader took",
                   (unsigned long long)taken);
  }

  // Causes seen by the interrupt service plus those still pending, without IRQ_TAG_ERROR
  const uint32_t pending = env_.read_reg(reg::kIrqStatus);
  const uint32_t causes = (pending | env_.irq_seen) & ~(1u << dm::IRQ_TAG_ERROR);
  if (causes != (expected_.irq_status & ~(1u << dm::IRQ_TAG_ERROR))) {
    Errors::report("interrupt causes 0x%02x, the model expects 0x%02x", causes,
                   expected_.irq_status & ~(1u << dm::IRQ_TAG_ERROR));
  }
  if (partial_cursor_ != partial_jobs_.size()) {
    Errors::report("%zu IRQ_PARTIAL seen, the model has %zu partial renders with the interrupt",
                   partial_cursor_, partial_jobs_.size());
  }
}

void SceneRun::check_image() {
  for (const dm::SurfaceRange& range : scene_.surfaces) {
    std::string diff;
    if (model_memory_.equal_range(env_.memory, range.addr, range.bytes, &diff)) continue;
    const size_t count = model_memory_.count_diff(env_.memory, range.addr, range.bytes);
    Errors::report("surface %s (0x%010llx, %llu bytes): %zu bytes differ from the model, first %s",
                   range.name.c_str(), (unsigned long long)range.addr,
                   (unsigned long long)range.bytes, count, diff.c_str());
    describe_image_diff(range);
  }
}

// Which bins of a resolved colour target differ, and what the model's jobs did with them
void SceneRun::describe_image_diff(const dm::SurfaceRange& range) {
  for (const dm::PassResult& pass : expected_.passes) {
    const dm::PassState& p = pass.state;
    for (unsigned t = 0; t < dm::kMaxTargets; t++) {
      const dm::TargetConfig& target = p.target[t];
      if (!pass.valid || !target.enable || target.base != range.addr) continue;
      const unsigned bytes = dm::format_bytes(target.format);
      const uint32_t bins_x = (p.width + 31) / 32;
      std::map<uint32_t, unsigned> bins;
      std::string pixels;
      unsigned listed = 0;
      for (uint32_t y = 0; y < p.height; y++) {
        for (uint32_t x = 0; x < p.width; x++) {
          const uint64_t addr = target.base + uint64_t(y) * target.pitch + uint64_t(x) * bytes;
          if (!model_memory_.equal_range(env_.memory, addr, bytes, nullptr)) {
            bins[(y / 32) * bins_x + x / 32]++;
            if (listed++ < 6 && bytes == 4) {
              pixels += strprintf(" (%u,%u) 0x%08x for 0x%08x", x, y, env_.memory.read32(addr),
                                  model_memory_.read32(addr));
            }
          }
        }
      }
      std::string text;
      unsigned shown = 0;
      for (const auto& bin : bins) {
        if (shown++ == 8) {
          text += " ...";
          break;
        }
        const uint32_t bx = bin.first % bins_x, by = bin.first / bins_x;
        std::string jobs;
        for (size_t j = 0; j < pass.jobs.size(); j++) {
          for (const dm::BinList& list : pass.jobs[j].bins) {
            if (list.bx == bx && list.by == by && !list.entries.empty()) {
              jobs += strprintf(" %zu%s", j, pass.jobs[j].partial ? "p" : "");
            }
          }
        }
        text += strprintf(" (%u,%u) %u pixels, listed in jobs [%s ]", bx, by, bin.second,
                          jobs.c_str());
      }
      Errors::note("  %zu bins differ:%s", bins.size(), text.c_str());
      if (!pixels.empty()) Errors::note("  first pixels, block for model:%s", pixels.c_str());
    }
  }
}

// Where both resolved and sample surfaces of an RGBA8 target are stored in a 4x pass, each
// stored pixel must be the box resolve of its stored samples, in the block's memory and the
// model's alike
void SceneRun::check_resolve() {
  for (const dm::PassResult& pass : expected_.passes) {
    const dm::PassState& p = pass.state;
    if (!pass.valid || !p.msaa4) continue;
    for (unsigned t = 0; t < dm::kMaxTargets; t++) {
      const dm::TargetConfig& target = p.target[t];
      if (!target.enable || target.format != dm::FMT_RGBA8 || target.store_op != dm::STORE_BOTH) {
        continue;
      }
      // Empty tiles of a target without a load or clear are not stored at all, so their two
      // surfaces keep unrelated initial bytes
      if (target.load_op == dm::LOAD_DONT_CARE) continue;
      const dm::Memory* memories[2] = {&env_.memory, &model_memory_};
      const char* names[2] = {"block", "model"};
      for (unsigned m = 0; m < 2; m++) {
        uint64_t wrong = 0;
        std::string first;
        for (uint32_t y = 0; y < p.height; y++) {
          for (uint32_t x = 0; x < p.width; x++) {
            const uint32_t stored = memories[m]->read32(target.base + uint64_t(y) * target.pitch + 4 * x);
            uint32_t resolved = 0;
            for (unsigned c = 0; c < 4; c++) {
              unsigned sum = 2;
              for (unsigned s = 0; s < 4; s++) {
                const uint32_t sample = memories[m]->read32(
                    target.ms_base + uint64_t(y) * 4 * target.pitch + 16ull * x + 4 * s);
                sum += (sample >> (8 * c)) & 0xFF;
              }
              resolved |= (sum / 4) << (8 * c);
            }
            if (resolved != stored) {
              if (wrong++ == 0) {
                first = strprintf("pixel (%u,%u) holds 0x%08x, its samples resolve to 0x%08x", x,
                                  y, stored, resolved);
              }
            }
          }
        }
        if (wrong) {
          Errors::report("%s memory: %llu resolved pixels of target %u differ from the resolve of "
                         "their stored samples; first %s",
                         names[m], (unsigned long long)wrong, t, first.c_str());
        }
      }
    }
  }
}

// Stores may set strobes only on the surfaces of a valid pass and list writes only inside its
// ring. The image check compares the surfaces alone, so a write past a surface's last row or
// elsewhere in memory is caught only here.
void SceneRun::check_write_ranges() {
  struct Range {
    uint64_t begin;
    uint64_t end;
  };
  std::vector<Range> surfaces, rings;
  for (const dm::PassResult& pass : expected_.passes) {
    if (!pass.valid) continue;
    for (const dm::SurfaceRange& range : dm::pass_surfaces(pass.state)) {
      surfaces.push_back({range.addr, range.addr + range.bytes});
    }
    rings.push_back({pass.state.ring_base, pass.state.ring_base + pass.state.ring_size});
  }

  auto check_client = [](const std::unordered_map<uint64_t, uint64_t>& lines,
                         const std::vector<Range>& allowed, const char* who, const char* where) {
    unsigned reported = 0;
    for (const auto& [line, strobes] : lines) {
      for (unsigned k = 0; k < 64; k++) {
        if (((strobes >> k) & 1) == 0) continue;
        const uint64_t addr = line + k;
        const bool inside = std::any_of(allowed.begin(), allowed.end(), [addr](const Range& r) {
          return addr >= r.begin && addr < r.end;
        });
        if (inside) continue;
        if (++reported <= 8) {
          Errors::report("%s wrote byte 0x%010llx (line strobes 0x%016llx), outside %s", who,
                         (unsigned long long)addr, (unsigned long long)strobes, where);
        }
        break;
      }
    }
  };
  check_client(env_.axi.written_strobes[dm::CLIENT_STORE], surfaces, "a store",
               "every surface of the valid passes");
  check_client(env_.axi.written_strobes[dm::CLIENT_LIST], rings, "the list writer",
               "the rings of the valid passes");
}

void SceneRun::check() {
  if (env_.vertices.taken() != expected_.vertices_consumed) {
    Errors::report("the block took %zu vertices, the model %zu", env_.vertices.taken(),
                   expected_.vertices_consumed);
  }
  if (!env_.axi.idle()) {
    Errors::report("%zu AXI transactions still in flight at the end", env_.axi.in_flight());
  }
  if (!env_.shader.idle()) {
    Errors::report("%zu groups still with the shader at the end", env_.shader.pending());
  }
  if (options_.lists) {
    for (size_t p = 0; p < expected_.passes.size(); p++) {
      const dm::PassResult& pass = expected_.passes[p];
      if (!pass.valid || pass.jobs.empty()) continue;
      bool reused = false;
      for (size_t later = p + 1; later < expected_.passes.size(); later++) {
        const dm::PassResult& other = expected_.passes[later];
        reused |= other.valid && other.state.ring_base == pass.state.ring_base;
      }
      if (!reused) check_lists_now(p, pass.jobs.size() - 1, "at the end");
    }
  }
  if (options_.registers) check_registers();
  check_write_ranges();
  if (options_.image) {
    check_image();
    check_resolve();
  }
  if (options_.groups) {
    check_coverage();
    check_group_stream_end();
  }
}

// Tile loads and stores at the ports

ResolveTraffic::~ResolveTraffic() { detach(); }

void ResolveTraffic::add_pass(unsigned n, const dm::PassState& pass,
                              const std::vector<uint16_t>& draw_ids) {
  passes_[n] = pass;
  for (const uint16_t id : draw_ids) pass_of_draw_[id] = n;
  uint32_t tile_w = 32, tile_h = 32;
  tile_extent(pass.tile_size, &tile_w, &tile_h);
  // A 4x pass also loads and stores its multisample surfaces, four samples a pixel and rows
  // four pitches apart
  for (const dm::TargetConfig& target : pass.target) {
    if (!target.enable) continue;
    const uint32_t bytes = target.format == dm::FMT_RGBA16F ? 8 : 4;
    surfaces_.push_back({n, target.base, target.pitch, bytes, pass.height, tile_w, tile_h});
    if (pass.msaa4) {
      surfaces_.push_back(
          {n, target.ms_base, 4 * target.pitch, 4 * bytes, pass.height, tile_w, tile_h});
    }
  }
  if (pass.depth.enable) {
    surfaces_.push_back({n, pass.depth.base, pass.depth.pitch, 4, pass.height, tile_w, tile_h});
    if (pass.msaa4) {
      surfaces_.push_back(
          {n, pass.depth.ms_base, 4 * pass.depth.pitch, 16, pass.height, tile_w, tile_h});
    }
  }
}

void ResolveTraffic::attach() {
  auto inner_cycle = env_.on_cycle;
  env_.on_cycle = [this, inner_cycle] {
    if (inner_cycle) inner_cycle();
    on_cycle();
  };
  auto inner_group = env_.shader.on_group;
  env_.shader.on_group = [this, inner_group](uint64_t cycle, uint64_t sequence,
                                             const GroupPins& group) {
    if (inner_group) inner_group(cycle, sequence, group);
    on_group(cycle, group);
  };
  attached_ = true;
}

// SceneRun clears the hooks when it ends, so only a recorder that outlives its run has any left
void ResolveTraffic::detach() {
  if (!attached_) return;
  env_.on_cycle = nullptr;
  env_.shader.on_group = nullptr;
  attached_ = false;
}

ResolveTraffic::Placement ResolveTraffic::place(uint64_t addr) const {
  for (const Surface& s : surfaces_) {
    if (addr < s.base || addr >= s.base + uint64_t(s.height) * s.pitch) continue;
    const uint64_t offset = addr - s.base;
    const uint64_t y = offset / s.pitch;
    const uint64_t x = offset % s.pitch / s.bytes_per_pixel;
    Placement placement;
    placement.tile = (uint64_t(s.pass) << 40) | ((y / s.tile_h) << 16) | (x / s.tile_w);
    placement.pair = unsigned(y % s.tile_h / 8 * (s.tile_w / 16) + x % s.tile_w / 16);
    return placement;
  }
  return Placement();
}

ResolveTraffic::Tile& ResolveTraffic::tile_of(uint64_t key) {
  Tile& tile = tiles_[key];
  tile.key = key;
  const auto pass = passes_.find(unsigned(key >> 40));
  if (pass != passes_.end()) tile.tile_size = pass->second.tile_size;
  return tile;
}

void ResolveTraffic::on_cycle() {
  const uint64_t cycle = env_.cycle();
  for (unsigned p = 0; p < kAxiPorts; p++) {
    const AxiManagerPins& out = env_.axi_out[p];
    const AxiSubordinatePins& in = env_.axi_in[p];

    // Addresses first, because a W beat may come with its own AW
    if (out.arvalid && ar_since_[p] == kNever) ar_since_[p] = cycle;
    if (out.awvalid && aw_since_[p] == kNever) aw_since_[p] = cycle;
    const uint64_t ar_since = ar_since_[p], aw_since = aw_since_[p];
    if (out.arvalid && in.arready) ar_since_[p] = kNever;
    if (out.awvalid && in.awready) aw_since_[p] = kNever;
    if (out.arvalid && in.arready && (out.arid >> 8) == dm::CLIENT_LOAD) {
      Line line;
      line.addr = out.araddr & ~uint64_t(63);
      line.requested = ar_since;
      line.issued = cycle;
      const Placement placement = place(line.addr);
      line.tile = placement.tile;
      line.pair = placement.pair;
      if (line.tile != kNever) tile_of(line.tile).loads.push_back(loads_.size());
      read_of_id_[(p << 11) | out.arid] = loads_.size();
      loads_.push_back(line);
      loads_in_flight_++;
    }
    if (out.awvalid && in.awready) {
      if ((out.awid >> 8) == dm::CLIENT_STORE) {
        Line line;
        line.addr = out.awaddr & ~uint64_t(63);
        line.requested = aw_since;
        line.issued = cycle;
        const Placement placement = place(line.addr);
        line.tile = placement.tile;
        line.pair = placement.pair;
        if (line.tile != kNever) tile_of(line.tile).stores.push_back(stores_.size());
        write_of_id_[(p << 11) | out.awid] = stores_.size();
        write_order_[p].push_back(int64_t(stores_.size()));
        stores_.push_back(line);
      } else {
        write_order_[p].push_back(-1);
      }
    }

    // Data and responses
    if (out.wvalid && in.wready && !write_order_[p].empty()) {
      if (++write_beats_[p] == 2) {
        const int64_t store = write_order_[p].front();
        if (store >= 0) stores_[size_t(store)].written = cycle;
        write_order_[p].pop_front();
        write_beats_[p] = 0;
      }
    }
    if (in.rvalid && out.rready && in.rlast) {
      const auto found = read_of_id_.find((p << 11) | in.rid);
      if (found != read_of_id_.end()) {
        loads_[found->second].done = cycle;
        read_of_id_.erase(found);
        loads_in_flight_--;
        loads_landed_++;
      }
    }
    if (in.bvalid && out.bready) {
      const auto found = write_of_id_.find((p << 11) | in.bid);
      if (found != write_of_id_.end()) {
        stores_[found->second].done = cycle;
        write_of_id_.erase(found);
      }
    }
  }
}

void ResolveTraffic::on_group(uint64_t cycle, const GroupPins& group) {
  const auto pass = pass_of_draw_.find(group.draw_id);
  if (pass == pass_of_draw_.end()) return;
  uint32_t tile_w = 32, tile_h = 32;
  tile_extent(passes_[pass->second].tile_size, &tile_w, &tile_h);
  const uint64_t key = (uint64_t(pass->second) << 40) | (uint64_t(8u * group.block_y / tile_h) << 16) |
                       (8u * group.block_x / tile_w);
  Tile& tile = tile_of(key);
  tile.buffer = group.buffer;
  tile.group_first = std::min(tile.group_first, cycle);
  tile.group_last = std::max(tile.group_last, cycle);
}

std::vector<const ResolveTraffic::Tile*> ResolveTraffic::tiles_by_first_group() const {
  std::vector<const Tile*> order;
  for (const auto& entry : tiles_) {
    if (entry.second.group_first != kNever) order.push_back(&entry.second);
  }
  std::sort(order.begin(), order.end(),
            [](const Tile* a, const Tile* b) { return a->group_first < b->group_first; });
  return order;
}

std::vector<const ResolveTraffic::Tile*> ResolveTraffic::previous_in_buffer(
    const std::vector<const Tile*>& order) const {
  std::vector<const Tile*> previous(order.size(), nullptr);
  const Tile* last[2] = {nullptr, nullptr};
  for (size_t k = 0; k < order.size(); k++) {
    const int buffer = order[k]->buffer & 1;
    previous[k] = last[buffer];
    last[buffer] = order[k];
  }
  return previous;
}

uint64_t ResolveTraffic::pair_written(const Tile& tile, unsigned pair) const {
  uint64_t written = kNever;
  for (const size_t k : tile.stores) {
    const Line& line = stores_[k];
    if (line.pair != pair) continue;
    written = written == kNever ? line.written : std::max(written, line.written);
  }
  return written;
}

}  // namespace tb
