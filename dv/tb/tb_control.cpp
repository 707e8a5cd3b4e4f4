// Top-level tests of stops, command errors and dropped passes inside the command stream, and of
// AXI IDs while one response is held back
#include "tb_control.h"

#include <algorithm>
#include <memory>
#include <string>
#include <vector>

#include "dm_stages.h"

namespace tb {

namespace {

// Cycles from the last vertex of the started draws (or the stop request, if later) within which
// STATUS.IDLE must read one. The front end turns a vertex into list records in well under 200
// clocks and the memory answers a write within latency plus jitter (174 clocks), so the list
// writer has nothing left long before this.
constexpr uint64_t kStopIdleBound = 2000;

// Cycles that a scene ending in a command error may take to reach IDLE
constexpr uint64_t kErrorSceneCycles = 200000;

// A triangle well inside the area, its corners in three separate regions
std::vector<dm::Vertex> inner_triangle(Random& random, uint32_t width, uint32_t height,
                                       uint32_t first_index) {
  auto at = [&](uint32_t index, double x0, double x1, double y0, double y1) {
    const double x = (x0 + (x1 - x0) * random.uniform()) * width;
    const double y = (y0 + (y1 - y0) * random.uniform()) * height;
    return vertex_at(index, x, y, width, height, float(0.1 + 0.8 * random.uniform()));
  };
  return {at(first_index, 0.05, 0.35, 0.05, 0.35), at(first_index + 1, 0.65, 0.95, 0.1, 0.5),
          at(first_index + 2, 0.2, 0.6, 0.65, 0.95)};
}

Env* new_env(Context& c, const EnvConfig& config) {
  Env* env = new Env(c.argc, c.argv, config);
  env->reset(8, true);
  return env;
}

// The list writer sweeps its tables after reset, so a scene whose timing is judged starts once
// the block is idle
void wait_for_idle_after_reset(Env& env) {
  const uint64_t released = env.cycle();
  while (!(env.read_reg(reg::kStatus) & reg::kStatusIdle)) {
    if (env.cycle() > released + 8192 || env.watchdog_fired()) {
      Errors::report("STATUS.IDLE does not rise within 8192 cycles of reset");
      return;
    }
    env.run(32);
  }
}

// Stop inside a pass

// A 48x40 pass with one RGBA8 target, a draw state and draws, the first of one triangle.
// pass_end is the dword index of the PASS_END header.
TestScene open_pass_scene(Random& random, unsigned draws, size_t* pass_end) {
  TestScene t;
  t.scene.name = "stop_in_pass";
  t.scene.memory = dm::Memory(random.next() | 1);
  dm::SceneBuilder b(t.scene);
  const uint32_t w = 48, h = 40;
  b.pass_begin(rgba8_pass(random, 0, w, h));
  b.draw_state(plain_state(w, h, 1));
  b.draw(dm::TOPO_TRI_LIST, inner_triangle(random, w, h, 0));
  for (unsigned d = 1; d < draws; d++) {
    b.draw(dm::TOPO_TRI_LIST, random_triangles(random, w, h, 4, 30, 100 * d));
  }
  *pass_end = t.scene.commands.size();
  b.pass_end();
  return t;
}

// CMD_WPTR at the PASS_END, so the pass stays open, and CTRL.STOP 500 clocks after CTRL.ENABLE.
// STATUS.IDLE must then rise within its bound, with nothing in flight.
void stop_in_open_pass(Env& env, SceneRun& run, const dm::Scene& scene, size_t pass_end) {
  const uint32_t stop_at = scene.ring_offset(pass_end);
  const std::vector<dm::PassResult>& passes = run.expected().passes;
  if (passes.empty() || !passes.front().valid || run.expected().vertices_consumed == 0) {
    Errors::report("the scene does not reach its case: the model has no valid pass with a draw");
  }

  run.start(stop_at);
  env.run(500);
  env.write_reg(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlStop);
  const uint64_t stop_cycle = env.cycle();
  env.wait_until([&] { return env.vertices.taken() == run.expected().vertices_consumed; }, 20000,
                 "the vertices of the started draws");
  const uint64_t from = std::max(env.vertices.last_cycle, stop_cycle);

  uint32_t status = 0;
  bool idle = false;
  while (!env.watchdog_fired()) {
    status = env.read_reg(reg::kStatus);
    if (status & reg::kStatusIdle) {
      idle = true;
      break;
    }
    if (env.cycle() > from + kStopIdleBound) break;
    env.run(16);
  }
  const uint32_t rptr = env.read_reg(reg::kCmdRptr);
  Errors::note("STATUS 0x%08x %llu cycles after the later of the stop and the last vertex, "
               "CMD_RPTR 0x%x, %zu AXI transactions and %zu groups in flight",
               status, (unsigned long long)(env.cycle() - from), rptr, env.axi.in_flight(),
               env.shader.pending());
  if (rptr != stop_at) {
    Errors::report("the scene does not reach its case: CMD_RPTR reads 0x%x at the stop, not the "
                   "PASS_END at 0x%x",
                   rptr, stop_at);
  }
  if (!idle) {
    env.run(8000);
    const uint32_t later = env.read_reg(reg::kStatus);
    Errors::report("STATUS reads 0x%08x %llu cycles after the last vertex of a stopped open pass, "
                   "and 0x%08x 8000 cycles later, with %zu AXI transactions and %zu groups in "
                   "flight; IDLE must rise within %llu cycles",
                   status, (unsigned long long)kStopIdleBound, later, env.axi.in_flight(),
                   env.shader.pending(), (unsigned long long)kStopIdleBound);
    return;
  }
  if (status != reg::kStatusIdle) {
    Errors::report("STATUS reads 0x%08x when stopped inside a pass, expected 0x%08x", status,
                   reg::kStatusIdle);
  }
  if (!env.axi.idle() || !env.shader.idle()) {
    Errors::report("STATUS.IDLE reads one with %zu AXI transactions and %zu groups in flight",
                   env.axi.in_flight(), env.shader.pending());
  }
}

// Stop, then the rest of the ring after STOP is cleared: the frame of the scene without a stop
void stop_and_resume(Context& c) {
  std::unique_ptr<Env> env(new_env(c, c.config));
  wait_for_idle_after_reset(*env);
  size_t pass_end = 0;
  TestScene t = open_pass_scene(c.random, 1, &pass_end);
  SceneRun run(*env, t.scene, t.options);
  run.prepare();
  stop_in_open_pass(*env, run, t.scene, pass_end);

  env->write_reg(reg::kCtrl, reg::kCtrlEnable);
  env->write_reg(reg::kCmdWptr, t.scene.cmd_wptr());
  Errors::note("STOP cleared and CMD_WPTR moved past the PASS_END");
  run.run_to_idle();
  run.check();
  print_stats(run);
  expect_counter(run, dm::CNT_GROUPS, 1, "groups");
}

// Stop, reset of the block alone, and a whole frame after it
void stop_and_reset(Context& c) {
  std::unique_ptr<Env> env(new_env(c, c.config));
  wait_for_idle_after_reset(*env);
  size_t pass_end = 0;
  TestScene t = open_pass_scene(c.random, 3, &pass_end);
  auto stopped = std::make_unique<SceneRun>(*env, t.scene, t.options);
  stopped->prepare();
  stop_in_open_pass(*env, *stopped, t.scene, pass_end);
  if (env->vertices.taken() != stopped->expected().vertices_consumed) {
    Errors::report("the block took %zu vertices before the reset, the model %zu",
                   env->vertices.taken(), stopped->expected().vertices_consumed);
  }
  stopped.reset();

  // With a transfer still open the reset has to take the models along
  const bool alone = env->axi.idle() && env->shader.idle();
  if (!alone) Errors::report("transfers are open at the reset, so the models are reset as well");
  Errors::note("reset of the block %s with the pass open", alone ? "alone" : "and its models");
  TestScene next = scene_random(c.random, 0);
  run_after_reset(*env, !alone, 3 + c.random.below(5), next,
                  [](SceneRun& run) { expect_traffic(run); });
}

// Command errors inside a pass

// The pass that the error ends must be valid, rendered as its last job and hold triangles
void expect_ended_by_error(const dm::RunResult& r, uint8_t code) {
  if (r.cmd_error != code || r.passes.empty()) {
    Errors::report("the scene does not reach its case: the model records command error %u, not "
                   "%u, after %zu passes",
                   r.cmd_error, code, r.passes.size());
    return;
  }
  const size_t last = r.passes.size() - 1;
  const dm::PassResult& pass = r.passes.back();
  size_t triangles = 0;
  for (const dm::TriangleResult& t : r.triangles) triangles += t.id.pass == last ? 1 : 0;
  size_t groups = 0;
  for (const dm::ExpectedGroup& g : r.groups) {
    groups += g.triangle >= 0 && r.triangles[size_t(g.triangle)].id.pass == last ? 1 : 0;
  }
  if (!pass.valid || pass.jobs.empty() || !pass.jobs.back().last_of_pass || triangles == 0 ||
      groups == 0) {
    Errors::report("the scene does not reach its case: the pass open at the error is not a valid "
                   "pass whose triangles the model renders");
    return;
  }
  Errors::note("the error at ring offset 0x%x ends pass %zu with %zu triangles and %zu groups",
               r.cmd_error_offset, last, triangles, groups);
}

void run_error_scene(Context& c, TestScene t, uint8_t code, const char* what) {
  Errors::note("%s", what);
  std::unique_ptr<Env> env(new_env(c, c.config));
  t.options.max_cycles = kErrorSceneCycles;
  SceneRun run(*env, t.scene, t.options);
  run.prepare();
  expect_ended_by_error(run.expected(), code);
  run.start();
  if (!run.run_to_idle()) {
    // Every scene of the test fails the same checks, so the state is noted for each
    Errors::note("no IDLE after the error: STATUS 0x%08x, CMD_ERROR %u at 0x%x, CMD_RPTR 0x%x "
                 "(model 0x%x), IRQ_STATUS 0x%02x, %zu of %zu vertices taken",
                 env->read_reg(reg::kStatus), env->read_reg(reg::kCmdError),
                 env->read_reg(reg::kCmdErrorOffset), env->read_reg(reg::kCmdRptr),
                 run.expected().cmd_rptr, env->read_reg(reg::kIrqStatus) | env->irq_seen,
                 env->vertices.taken(), run.expected().vertices_consumed);
    Errors::report("%s: the block does not reach IDLE after the error", what);
  }
  run.check();
  print_stats(run);
}

// Case B: one triangle, then an unknown opcode where the PASS_END would be
TestScene opcode_in_pass(Random& random) {
  TestScene t;
  t.scene.name = "opcode_in_pass";
  t.scene.memory = dm::Memory(random.next() | 1);
  dm::SceneBuilder b(t.scene);
  const uint32_t w = 48, h = 40;
  b.pass_begin(rgba8_pass(random, 0, w, h));
  b.draw_state(plain_state(w, h, 1));
  b.draw(dm::TOPO_TRI_LIST, inner_triangle(random, w, h, 0));
  b.raw({0xEE000000u});
  b.pass_end();
  return t;
}

// A whole pass, then a pass of two draws, the second of 60 triangles whose vertices are still
// coming when the failing packet behind it is parsed. Without failing dwords the next packet
// sits on a ring line whose read fails.
TestScene error_after_draws(Random& random, const std::vector<uint32_t>& failing,
                            const char* name) {
  TestScene t;
  t.scene.name = name;
  t.scene.memory = dm::Memory(random.next() | 1);
  dm::SceneBuilder b(t.scene);
  const uint32_t w = 64, h = 64;
  b.pass_begin(rgba8_pass(random, 0, w, h));
  b.draw_state(plain_state(w, h, 1));
  b.draw(dm::TOPO_TRI_LIST, random_triangles(random, w, h, 8, 40, 0));
  b.pass_end();

  const uint32_t w2 = 96, h2 = 64;
  b.pass_begin(rgba8_pass(random, 1, w2, h2));
  dm::DrawState state = plain_state(w2, h2, 2);
  random_blend(random, state, false);
  b.draw_state(state);
  b.draw(dm::TOPO_TRI_LIST, inner_triangle(random, w2, h2, 1000));
  b.draw(dm::TOPO_TRI_LIST, random_triangles(random, w2, h2, 60, 40, 2000));
  if (failing.empty()) {
    // A ring line that fails to read, starting with a DRAW behind NOPs up to the line
    const size_t at = t.scene.commands.size();
    b.nop(uint16_t((16 - (at + 1) % 16) % 16));
    dm::MemoryFault fault;
    fault.line_addr = t.scene.cmd_ring_base + t.scene.ring_offset(t.scene.commands.size());
    fault.resp = dm::AXI_SLVERR;
    t.scene.faults.push_back(fault);
    b.draw(dm::TOPO_TRI_LIST, inner_triangle(random, w2, h2, 2500));
  } else {
    b.raw(failing);
  }

  // Never parsed
  b.draw(dm::TOPO_TRI_LIST, random_triangles(random, w2, h2, 4, 40, 3000));
  b.pass_end();
  return t;
}

}  // namespace

void test_stop_in_pass(Context& c) {
  c.config.vertex_gap = 0.5;
  Errors::note("scene 1: stop in the open pass, then STOP cleared and the pass finished");
  stop_and_resume(c);
  Errors::note("scene 2: stop in the open pass, then a reset of the block alone");
  stop_and_reset(c);
}

void test_err_in_pass(Context& c) {
  c.config.vertex_gap = 0.7;
  // A block that never reaches IDLE is stopped by the watchdog, sooner than by its default
  c.config.idle_limit = 10000;
  run_error_scene(c, opcode_in_pass(c.random), dm::CMD_ERR_OPCODE,
                  "unknown opcode 0xEE after the draw of an open pass");
  run_error_scene(c,
                  error_after_draws(c.random, {dm::packet_header(dm::OP_DRAW, 4), 0, 6, 0, 0},
                                    "length_in_pass"),
                  dm::CMD_ERR_LENGTH, "DRAW of length 4 after two draws of an open pass");
  dm::Scene other;
  dm::SceneBuilder nested(other);
  nested.pass_begin(rgba8_pass(c.random, 2, 64, 64), false);
  run_error_scene(c, error_after_draws(c.random, other.commands, "sequence_in_pass"),
                  dm::CMD_ERR_SEQUENCE, "PASS_BEGIN after two draws of an open pass");
  run_error_scene(c, error_after_draws(c.random, {}, "read_in_pass"), dm::CMD_ERR_READ,
                  "SLVERR on the ring line of a DRAW after two draws of an open pass");
}

// Draw state across a dropped pass

namespace {

dm::AssembledTriangle assembled(const std::vector<dm::Vertex>& v, const dm::FeState& fe) {
  return dm::classify_triangle(dm::transform_vertex(v[0], fe), dm::transform_vertex(v[1], fe),
                               dm::transform_vertex(v[2], fe), fe);
}

// Pass 0 draws a triangle with d1, pass 1 (width 0) sets d2 and draws one, pass 2 draws two
// triangles without a DRAW_STATE of its own. d2 differs from d1 in every field that the group
// port or the image shows, and with cull_front it culls pass 2's triangles.
void run_dropped_state(Context& c, bool cull_front) {
  TestScene t;
  t.scene.name = cull_front ? "dropped_state_cull" : "dropped_state";
  t.scene.memory = dm::Memory(c.random.next() | 1);
  dm::SceneBuilder b(t.scene);
  const uint32_t w = 64, h = 64;
  const uint8_t facing = c.random.chance(0.5) ? dm::FRONT_CCW : dm::FRONT_CW;

  dm::DrawState d1 = plain_state(w, h, 11);
  d1.fe.front_face = facing;
  random_blend(c.random, d1, false);
  dm::DrawState d2 = plain_state(w / 2, h / 2, 22);
  d2.fe.front_face = facing == dm::FRONT_CW ? dm::FRONT_CCW : dm::FRONT_CW;
  d2.fe.cull_mode = cull_front ? dm::CULL_FRONT : dm::CULL_NONE;
  d2.be.may_discard = true;
  d2.be.blend[0].enable = true;
  d2.be.blend[0].write_mask = uint8_t(~d1.be.blend[0].write_mask & 0xF) | 0x1;
  d2.be.blend[0].src_rgb = dm::BF_ONE;
  d2.be.blend[0].dst_rgb = dm::BF_ONE;

  // Pass 2's triangles face the front under d2, so that d2's cull mode would remove them
  std::vector<dm::Vertex> third;
  for (unsigned k = 0; k < 2; k++) {
    std::vector<dm::Vertex> triangle = inner_triangle(c.random, w, h, 200 + 3 * k);
    if (!assembled(triangle, d2.fe).front_facing) std::swap(triangle[1], triangle[2]);
    third.insert(third.end(), triangle.begin(), triangle.end());
  }

  b.pass_begin(rgba8_pass(c.random, 0, w, h));
  b.draw_state(d1);
  b.draw(dm::TOPO_TRI_LIST, inner_triangle(c.random, w, h, 0));
  b.pass_end();
  dm::PassState dropped = rgba8_pass(c.random, 1, w, h);
  dropped.width = 0;
  b.pass_begin(dropped, false);
  b.draw_state(d2);
  b.draw(dm::TOPO_TRI_LIST, inner_triangle(c.random, w, h, 100));
  b.pass_end();
  b.pass_begin(rgba8_pass(c.random, 2, w, h));
  b.draw(dm::TOPO_TRI_LIST, third);
  b.pass_end();

  std::unique_ptr<Env> env(new_env(c, c.config));
  SceneRun run(*env, t.scene, t.options);
  run.prepare();

  // The case: pass 1 is dropped, pass 2 keeps d1's draw id and facing, and d2 would change both
  const dm::RunResult& r = run.expected();
  size_t with_d1 = 0;
  size_t groups = 0;
  for (const dm::TriangleResult& triangle : r.triangles) {
    with_d1 += triangle.id.pass == 2 && triangle.id.draw_id == 11 ? 1 : 0;
  }
  for (const dm::ExpectedGroup& g : r.groups) {
    groups += g.triangle >= 0 && r.triangles[size_t(g.triangle)].id.pass == 2 ? 1 : 0;
  }
  bool d2_differs = true;
  for (unsigned k = 0; k < 2; k++) {
    const std::vector<dm::Vertex> triangle(third.begin() + 3 * k, third.begin() + 3 * k + 3);
    const dm::AssembledTriangle under_d1 = assembled(triangle, d1.fe);
    const dm::AssembledTriangle under_d2 = assembled(triangle, d2.fe);
    d2_differs &= under_d1.front_facing != under_d2.front_facing;
    if (cull_front) d2_differs &= under_d2.fate == dm::TriangleFate::kCulled;
  }
  if (r.passes.size() != 3 || r.passes[1].cfg_error != dm::CFG_ERR_AREA || with_d1 != 2 ||
      groups == 0 || !d2_differs) {
    Errors::report("the scene does not reach its case: %zu passes, %zu triangles of pass 2 with "
                   "draw_id 11, %zu groups, d2 %s",
                   r.passes.size(), with_d1, groups,
                   d2_differs ? "changes facing" : "does not change facing or cull");
  }
  Errors::note("%s: pass 2 draws %zu triangles in %zu groups with draw_id 11", t.scene.name.c_str(),
               with_d1, groups);

  run.start();
  run.run_to_idle();
  run.check();
  print_stats(run);
}

}  // namespace

void test_invalid_pass_state(Context& c) {
  run_dropped_state(c, false);
  run_dropped_state(c, true);
}

// Responses held back

namespace {

constexpr unsigned kHoldCycles = 8000;

// A 128x96 pass of 32x32 RGBA8 tiles, each cleared or loaded and stored, with triangles of up
// to max_size pixels
TestScene stored_tiles_scene(Random& random, uint8_t load_op, unsigned triangles,
                             double max_size, const char* name) {
  TestScene t;
  t.scene.name = name;
  t.scene.memory = dm::Memory(random.next() | 1);
  dm::SceneBuilder b(t.scene);
  const uint32_t w = 128, h = 96;
  dm::PassState pass = rgba8_pass(random, 0, w, h);
  pass.target[0].load_op = load_op;
  pass.target[0].store_op = dm::STORE_SAMPLES;
  b.pass_begin(pass);
  b.draw_state(plain_state(w, h, 1));
  b.draw(dm::TOPO_TRI_LIST, random_triangles(random, w, h, triangles, max_size, 0));
  b.pass_end();
  return t;
}

struct HeldCase {
  const char* what;
  uint8_t client;
  bool write;
  unsigned index;
  // The case is reached when at least this many later transactions of the client were answered
  // while the held one waited, and more than its tag space followed it in all
  uint64_t min_passed;
  uint64_t min_after;
};

void run_held(Context& c, TestScene t, const HeldCase& held) {
  Errors::note("%s", held.what);
  EnvConfig config = c.config;
  config.axi.write_latency = 10;
  config.axi.response = 1.0;
  config.axi.hold_client = held.client;
  config.axi.hold_write = held.write;
  config.axi.hold_index = held.index;
  config.axi.hold_cycles = kHoldCycles;
  std::unique_ptr<Env> env(new_env(c, config));
  SceneRun run(*env, t.scene, t.options);
  run.run();
  print_stats(run);

  const AxiHold& hold = env->axi.hold();
  if (!hold.issued || !hold.answered) {
    Errors::report("the scene does not reach its case: the held %s of client %u was %s",
                   held.write ? "write" : "read", held.client,
                   hold.issued ? "never answered" : "never issued");
    return;
  }
  Errors::note("held %s id 0x%03x on m%u (line 0x%010llx) answered after %llu cycles; %llu later "
               "transactions of the client issued and %llu answered meanwhile, %llu after it in "
               "all",
               held.write ? "write" : "read", hold.id, hold.port, (unsigned long long)hold.addr,
               (unsigned long long)(hold.answer_cycle - hold.issue_cycle),
               (unsigned long long)hold.later_issued, (unsigned long long)hold.later_answered,
               (unsigned long long)hold.issued_after);
  if (hold.later_answered < held.min_passed || hold.issued_after < held.min_after) {
    Errors::report("the scene does not reach its case: %llu later transactions answered during "
                   "the hold (at least %llu needed) and %llu after it in all (at least %llu)",
                   (unsigned long long)hold.later_answered, (unsigned long long)held.min_passed,
                   (unsigned long long)hold.issued_after, (unsigned long long)held.min_after);
  }
}

}  // namespace

// The store's tags and the list writer's behind one write response held back. Each case needs
// the lines of a 32x32 RGBA8 tile (64) answered past the held write, and more writes after it
// than a client has tags (256).
void test_store_tag_held(Context& c) {
  run_held(c, stored_tiles_scene(c.random, dm::LOAD_CLEAR, 12, 40, "store_held"),
           {"the first store write answered 8000 cycles late", dm::CLIENT_STORE, true, 0, 64,
            256});
  run_held(c, stored_tiles_scene(c.random, dm::LOAD_CLEAR, 400, 12, "list_held"),
           {"the first list write answered 8000 cycles late", dm::CLIENT_LIST, true, 0, 64, 256});
}

// A tile load and a tile fetch read behind one read response held back. The load case needs a
// tile's lines answered past the held read. The fetcher cannot finish the held read's bin, so
// it only needs the reads of other bins' lists (16) past it.
void test_read_tag_held(Context& c) {
  run_held(c, stored_tiles_scene(c.random, dm::LOAD_LOAD, 12, 40, "load_held"),
           {"the ninth load read answered 8000 cycles late", dm::CLIENT_LOAD, false, 8, 64, 256});
  run_held(c, stored_tiles_scene(c.random, dm::LOAD_CLEAR, 400, 12, "fetch_held"),
           {"the fifth tile fetch read answered 8000 cycles late", dm::CLIENT_FETCH, false, 4, 16,
            256});
}

}  // namespace tb
