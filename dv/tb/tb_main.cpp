// Top-level tests of dm_tbr: +test=NAME picks one, +seed=S seeds it
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstring>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "Vdm_tbr.h"
#include "dm_shader.h"
#include "dm_stages.h"
#include "sw/include/dm_tbr_regs.h"
#include "tb_control.h"
#include "tb_depth_cases.h"
#include "tb_env.h"
#include "tb_held.h"
#include "tb_run.h"
#include "tb_scenes.h"
#include "tb_slot_rates.h"
#include "tb_slots.h"
#include "tb_small_rates.h"
#include "tb_tests.h"
#include "verilated.h"

using namespace tb;

namespace {

// One scene from reset to its checks
void run_scene(Context& c, TestScene test, std::function<void(SceneRun&)> after = nullptr) {
  Env env(c.argc, c.argv, c.config);
  env.reset(8, true);
  SceneRun run(env, test.scene, test.options);
  run.run();
  print_stats(run);
  if (after) after(run);
}

// Samples and 32x32 tiles (ty << 16 | tx) in which the model rasterizes the triangles of a draw,
// or only the one that holds the given vertex
constexpr uint32_t kAnyVertex = ~0u;

struct TriangleReach {
  bool found = false;
  bool homogeneous = false;
  uint64_t samples = 0;
  std::set<uint32_t> tiles;
};

TriangleReach triangle_reach(const SceneRun& run, uint16_t draw_id, uint32_t vertex) {
  TriangleReach reach;
  for (const dm::TriangleResult& triangle : run.expected().triangles) {
    const uint32_t* index = triangle.id.index;
    if (triangle.id.draw_id != draw_id) continue;
    if (vertex != kAnyVertex && index[0] != vertex && index[1] != vertex && index[2] != vertex) {
      continue;
    }
    reach.found = true;
    reach.homogeneous = triangle.geometry.homogeneous;
    for (const dm::BlockCoverage& block : triangle.raster) {
      for (const uint16_t quad : block.quad) {
        if (quad == 0) continue;
        reach.samples += unsigned(__builtin_popcount(quad));
        reach.tiles.insert((uint32_t(block.block_y / 4) << 16) | (block.block_x / 4));
      }
    }
  }
  return reach;
}

// Command errors

TestScene command_error_scene(Random& random, uint8_t code) {
  TestScene t;
  t.scene.name = "command_error";
  t.scene.memory = dm::Memory(random.next() | 1);
  dm::SceneBuilder b(t.scene);
  const uint32_t w = 96, h = 64;
  b.pass_begin(rgba8_pass(random, 0, w, h));
  b.draw_state(plain_state(w, h, 1));
  b.draw(dm::TOPO_TRI_LIST, random_triangles(random, w, h, 6, 60, 0));
  b.pass_end();
  b.nop(3);
  switch (code) {
    case dm::CMD_ERR_OPCODE:
      b.raw({dm::packet_header(0x07, 0)});
      break;
    case dm::CMD_ERR_LENGTH:
      b.raw({dm::packet_header(dm::OP_DRAW, 4), 0, 6, 0, 0});
      break;
    case dm::CMD_ERR_SEQUENCE:
      b.raw({dm::packet_header(dm::OP_DRAW, 3), 0, 3, 0});
      break;
    default:
      break;
  }
  // Never parsed
  b.pass_begin(rgba8_pass(random, 1, w, h));
  b.draw_state(plain_state(w, h, 2));
  b.draw(dm::TOPO_TRI_LIST, random_triangles(random, w, h, 4, 60, 0));
  b.pass_end();
  return t;
}

void test_command_error(Context& c, uint8_t code) {
  TestScene test = command_error_scene(c.random, code);
  run_scene(c, test, [code](SceneRun& run) {
    if (run.expected().cmd_error != code) {
      Errors::report("the scene does not reach its case: the model records command error %u",
                     run.expected().cmd_error);
    }
  });
}

// Invalid pass configurations, each on its own after a reset, and a 3840x2160 pass accepted

void test_config_errors(Context& c) {
  struct Case {
    const char* name;
    uint8_t code;
    std::function<void(dm::PassState&)> edit;
  };
  const std::vector<Case> cases = {
      {"width 0", dm::CFG_ERR_AREA, [](dm::PassState& p) { p.width = 0; }},
      {"height 4097", dm::CFG_ERR_AREA, [](dm::PassState& p) { p.height = 4097; }},
      {"2912x2880", dm::CFG_ERR_BIN_BANKS,
       [](dm::PassState& p) {
         p.width = 2912;
         p.height = 2880;
         p.target[0].pitch = 2912 * 4;
         p.ring_size = 0x1000000;
       }},
      {"no target", dm::CFG_ERR_FORMAT, [](dm::PassState& p) { p.target[0].enable = false; }},
      {"target after a disabled one", dm::CFG_ERR_FORMAT,
       [](dm::PassState& p) {
         p.target[2] = p.target[0];
         p.target[1].enable = false;
       }},
      {"format 3", dm::CFG_ERR_FORMAT, [](dm::PassState& p) { p.target[0].format = 3; }},
      {"tile order 3", dm::CFG_ERR_FORMAT, [](dm::PassState& p) { p.tile_order = 3; }},
      {"pitch not a multiple of 64", dm::CFG_ERR_FORMAT,
       [](dm::PassState& p) { p.target[0].pitch += 4; }},
      {"depth store 2", dm::CFG_ERR_FORMAT,
       [](dm::PassState& p) {
         p.depth.enable = true;
         p.depth.base = kDepthBase;
         p.depth.pitch = p.target[0].pitch;
         p.depth.store_op = 2;
       }},
      {"4x with three RGBA16F targets", dm::CFG_ERR_TILE_BYTES,
       [](dm::PassState& p) {
         p.msaa4 = true;
         for (unsigned t = 0; t < 3; t++) {
           p.target[t] = p.target[0];
           p.target[t].format = dm::FMT_RGBA16F;
           p.target[t].base = kTargetBase + 0x01000000ull * t;
           p.target[t].ms_base = kTargetBase + 0x01000000ull * t + 0x00800000ull;
           p.target[t].pitch = p.width * 8;
         }
       }},
      {"ring below the minimum", dm::CFG_ERR_RING,
       [](dm::PassState& p) { p.ring_size = min_ring_size(p.width, p.height) - 64; }},
      {"ring base not a multiple of 64", dm::CFG_ERR_RING,
       [](dm::PassState& p) { p.ring_base += 32; }},
      {"3840x2160 accepted", dm::CFG_ERR_NONE,
       [](dm::PassState& p) {
         p.width = 3840;
         p.height = 2160;
         p.target[0].pitch = 3840 * 4;
         p.target[0].load_op = dm::LOAD_LOAD;
       }},
  };

  Env env(c.argc, c.argv, c.config);
  for (const Case& k : cases) {
    Errors::note("pass configuration: %s", k.name);
    env.reset(8, true);
    TestScene t;
    t.scene.name = k.name;
    t.scene.memory = dm::Memory(c.random.next() | 1);
    dm::SceneBuilder b(t.scene);
    dm::PassState pass = rgba8_pass(c.random, 0, 64, 48);
    // The pitch is rounded up to a whole 64 bytes, so only the edited field is invalid
    pass.width = 200;
    pass.height = 120;
    pass.target[0].pitch = 832;
    k.edit(pass);
    b.pass_begin(pass);
    b.draw_state(plain_state(pass.width ? pass.width : 64, pass.height ? pass.height : 64, 1));
    b.draw(dm::TOPO_TRI_LIST, random_triangles(c.random, 200, 120, 3, 60, 0));
    b.draw(dm::TOPO_TRI_STRIP, random_triangles(c.random, 200, 120, 1, 60, 100));
    b.pass_end();
    // Nothing of the refused pass may reach its ring
    t.scene.surfaces.push_back({"ring", pass.ring_base & ~uint64_t(63), 0x4000});
    const uint32_t w = 48, h = 40;
    b.pass_begin(rgba8_pass(c.random, 1, w, h));
    b.draw_state(plain_state(w, h, 2));
    b.draw(dm::TOPO_TRI_LIST, random_triangles(c.random, w, h, 3, 40, 0));
    b.pass_end();
    SceneRun run(env, t.scene, t.options);
    run.run();
    if (run.expected().cfg_error != k.code) {
      Errors::report("case %s: the model gives configuration error %u, not %u", k.name,
                     run.expected().cfg_error, k.code);
    }
  }
}

// Memory errors: a list record read and a command ring read

void test_memory_errors(Context& c) {
  Env env(c.argc, c.argv, c.config);

  // SLVERR on the record line of a triangle listed in several bins
  {
    env.reset(8, true);
    TestScene t = scene_mesh(c.random);
    t.options.meshes.clear();
    dm::Memory probe;
    dm::Model model(probe);
    const dm::RunResult clean = model.run(t.scene);
    const dm::PassResult& pass = clean.passes.at(0);
    uint32_t line = 0;
    for (const dm::BinList& bin : pass.jobs.back().bins) {
      if (bin.entries.size() > 3) {
        line = bin.entries[2].record_line;
        break;
      }
    }
    dm::MemoryFault fault;
    fault.line_addr = pass.state.ring_base + 64ull * line;
    fault.resp = dm::AXI_SLVERR;
    fault.on_read = true;
    t.scene.faults.push_back(fault);
    Errors::note("SLVERR on the list record line at 0x%llx", (unsigned long long)fault.line_addr);
    // Blocks of the truncated lists lose samples, so the mesh is not closed any more
    SceneRun run(env, t.scene, t.options);
    run.run();
    if (run.expected().axi_errors.empty()) {
      Errors::report("the model sees no memory error in the record fault scene");
    }
  }

  // DECERR on the second line of the command ring
  {
    env.reset(8, true);
    TestScene t = scene_draws(c.random);
    dm::MemoryFault fault;
    fault.line_addr = t.scene.cmd_ring_base + 64;
    fault.resp = dm::AXI_DECERR;
    t.scene.faults.push_back(fault);
    Errors::note("DECERR on the command ring line at 0x%llx", (unsigned long long)fault.line_addr);
    SceneRun run(env, t.scene, t.options);
    run.run();
    if (run.expected().cmd_error != dm::CMD_ERR_READ) {
      Errors::report("the model records command error %u for the ring fault",
                     run.expected().cmd_error);
    }
  }
}

// Shaded beats with tags that are not in flight, before and after a frame

void test_tag_error(Context& c) {
  Env env(c.argc, c.argv, c.config);
  env.reset(8, true);
  TestScene t = scene_mesh(c.random);
  SceneRun run(env, t.scene, t.options);
  run.prepare();
  env.shader.inject_return(5, 0);
  env.run(20);
  run.start();
  run.run_to_idle();
  env.shader.inject_return(77, 1);
  env.run(20);
  run.check();
  const uint32_t tag_error = env.read_reg(reg::kTagError);
  if ((tag_error & 0x7F) != 5 || (tag_error >> 16) != 2) {
    Errors::report("TAG_ERROR reads 0x%08x, expected tag 5 and count 2", tag_error);
  }
  const uint32_t causes = env.read_reg(reg::kIrqStatus) | env.irq_seen;
  if ((causes & (1u << dm::IRQ_TAG_ERROR)) == 0) Errors::report("IRQ_TAG_ERROR was not raised");
}

// Two groups at one pixel returned youngest first, the older one discarded there

void test_discard_order(Context& c) {
  c.config.shader.youngest_first = true;
  Env env(c.argc, c.argv, c.config);
  env.reset(8, true);
  TestScene t = scene_discard_order(c.random);
  SceneRun run(env, t.scene, t.options);
  run.prepare();

  struct Visit {
    uint64_t sequence;
    bool discarded;
  };
  std::map<uint32_t, std::vector<Visit>> visits;
  std::map<uint64_t, uint64_t> rank;
  uint64_t returns = 0;
  auto inner = env.shader.on_group;
  env.shader.on_group = [&](uint64_t cycle, uint64_t sequence, const GroupPins& g) {
    inner(cycle, sequence, g);
    if (!g.may_discard) return;
    for (unsigned q = 0; q < 4; q++) {
      if (((g.quad_valid >> q) & 1) == 0) continue;
      for (unsigned p = 0; p < 4; p++) {
        if (((g.coverage[q] >> (4 * p)) & 1) == 0) continue;
        const uint32_t px = 8u * g.block_x + 2u * g.quad_x[q] + (p & 1);
        const uint32_t py = 8u * g.block_y + 2u * g.quad_y[q] + (p >> 1);
        visits[(py << 16) | px].push_back(
            {sequence, dm::shade_discard(g.draw_id, g.index, px, py)});
      }
    }
  };
  env.shader.on_return = [&](uint64_t, uint64_t sequence) { rank[sequence] = returns++; };
  run.start();
  run.run_to_idle();
  run.check();
  print_stats(run);

  uint64_t events = 0;
  for (const auto& entry : visits) {
    const auto& list = entry.second;
    for (size_t a = 0; a < list.size(); a++) {
      for (size_t b = a + 1; b < list.size(); b++) {
        if (list[a].discarded && rank[list[b].sequence] < rank[list[a].sequence]) events++;
      }
    }
  }
  Errors::note("%llu pixel cases of an older discarded group returned after a younger one",
               (unsigned long long)events);
  if (events == 0) Errors::report("the scene never returned a younger group first over an older "
                                  "discarded one");
}

// Reset in traffic

void test_reset_together(Context& c) {
  Env env(c.argc, c.argv, c.config);
  env.reset(8, true);
  for (unsigned round = 0; round < 2; round++) {
    // Each round starts from reset, so the command pointers are at zero
    if (round > 0) env.reset(8, true);
    TestScene first = scene_random(c.random, 1);
    auto interrupted = std::make_unique<SceneRun>(env, first.scene, first.options);
    interrupted->prepare();
    interrupted->start();
    const uint64_t groups = 10 + c.random.below(200);
    env.wait_until([&] { return env.shader.groups >= groups || env.axi.writes[4] > 20; }, 400000,
                   "traffic before the reset");
    env.run(c.random.below(300));
    Errors::note("reset together with the AXI memory, vertex source and shader, %zu AXI "
                 "transactions and %zu groups in flight",
                 env.axi.in_flight(), env.shader.pending());
    interrupted.reset();
    const uint64_t hold = 3 + c.random.below(5);
    TestScene next = scene_random(c.random, 0);
    run_after_reset(env, true, hold, next);
  }
}

void test_reset_quiesce(Context& c) {
  Env env(c.argc, c.argv, c.config);
  env.reset(8, true);
  for (unsigned round = 0; round < 2; round++) {
    // Each round starts from reset, so the command pointers are at zero
    if (round > 0) env.reset(8, true);
    // Pass A runs; pass B is queued behind CTRL.STOP and never parsed
    TestScene first = scene_random(c.random, 0);
    dm::Scene queued;
    dm::SceneBuilder extra(queued);
    const uint32_t w = 64, h = 64;
    extra.pass_begin(rgba8_pass(c.random, 3, w, h));
    extra.draw_state(plain_state(w, h, 900));
    extra.draw(dm::TOPO_TRI_LIST, random_triangles(c.random, w, h, 3, 40, 0));
    extra.pass_end();

    auto stopped = std::make_unique<SceneRun>(env, first.scene, first.options);
    stopped->prepare();
    stopped->start();
    const uint32_t end_of_a = first.scene.cmd_wptr();
    const uint64_t groups = 5 + c.random.below(100);
    env.wait_until([&] { return env.shader.groups >= groups || env.axi.writes[4] > 10; }, 400000,
                   "traffic before the stop");
    bool parsed = false;
    while (!parsed && !env.watchdog_fired()) {
      parsed = env.read_reg(reg::kCmdRptr) == end_of_a;
      env.run(50);
    }
    env.write_reg(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlStop);
    for (size_t k = 0; k < queued.commands.size(); k++) {
      env.memory.write32(first.scene.cmd_ring_base + end_of_a + 4 * k, queued.commands[k]);
    }
    env.write_reg(reg::kCmdWptr, end_of_a + uint32_t(4 * queued.commands.size()));
    Errors::note("stop requested with %zu AXI transactions and %zu groups in flight",
                 env.axi.in_flight(), env.shader.pending());
    bool idle = false;
    const uint64_t limit = env.cycle() + 1000000;
    while (!idle && !env.watchdog_fired() && env.cycle() < limit) {
      idle = env.read_reg(reg::kStatus) & reg::kStatusIdle;
      if (!idle) env.run(64);
    }
    if (!idle) Errors::report("STATUS.IDLE never rose after CTRL.STOP");
    if (!env.axi.idle() || !env.shader.idle()) {
      Errors::report("STATUS.IDLE reads one with %zu AXI transactions and %zu groups in flight",
                     env.axi.in_flight(), env.shader.pending());
    }
    stopped->check();
    stopped.reset();

    Errors::note("reset of the block alone");
    const uint64_t hold = 3 + c.random.below(5);
    TestScene next = scene_random(c.random, 0);
    run_after_reset(env, false, hold, next);
  }
}

// Register map through the APB slave, with every offset, field and reset value from the header

struct RegisterInfo {
  uint32_t addr;
  unsigned access;
  uint32_t reset;
  uint32_t fields;
  std::string name;
};

uint32_t irq_causes() {
  return DM_TBR_IRQ_CMD_ERROR | DM_TBR_IRQ_CONFIG_ERROR | DM_TBR_IRQ_AXI_ERROR |
         DM_TBR_IRQ_PARTIAL | DM_TBR_IRQ_TAG_ERROR | DM_TBR_IRQ_PASS_DONE | DM_TBR_IRQ_RING_ERROR;
}

// STATUS has no fixed reset value, so its entry holds the value once the block is idle
std::vector<RegisterInfo> register_map() {
  std::vector<RegisterInfo> map = {
      {DM_TBR_ID_OFFSET, DM_TBR_ID_ACCESS, DM_TBR_ID_RESET, DM_TBR_ID_VALUE_MASK, "ID"},
      {DM_TBR_VERSION_OFFSET, DM_TBR_VERSION_ACCESS, DM_TBR_VERSION_RESET,
       DM_TBR_VERSION_MAJOR_MASK | DM_TBR_VERSION_MINOR_MASK, "VERSION"},
      {DM_TBR_CTRL_OFFSET, DM_TBR_CTRL_ACCESS, DM_TBR_CTRL_RESET,
       DM_TBR_CTRL_ENABLE | DM_TBR_CTRL_STOP, "CTRL"},
      {DM_TBR_STATUS_OFFSET, DM_TBR_STATUS_ACCESS, DM_TBR_STATUS_IDLE,
       DM_TBR_STATUS_IDLE | DM_TBR_STATUS_HALTED | DM_TBR_STATUS_BUSY_CMD |
           DM_TBR_STATUS_BUSY_FRONT | DM_TBR_STATUS_BUSY_LIST | DM_TBR_STATUS_BUSY_BACK |
           DM_TBR_STATUS_BUSY_SHADER | DM_TBR_STATUS_BUSY_MEMORY,
       "STATUS"},
      {DM_TBR_CMD_RING_BASE_LO_OFFSET, DM_TBR_CMD_RING_BASE_LO_ACCESS,
       DM_TBR_CMD_RING_BASE_LO_RESET, DM_TBR_CMD_RING_BASE_LO_ADDR_MASK, "CMD_RING_BASE_LO"},
      {DM_TBR_CMD_RING_BASE_HI_OFFSET, DM_TBR_CMD_RING_BASE_HI_ACCESS,
       DM_TBR_CMD_RING_BASE_HI_RESET, DM_TBR_CMD_RING_BASE_HI_ADDR_MASK, "CMD_RING_BASE_HI"},
      {DM_TBR_CMD_RING_SIZE_OFFSET, DM_TBR_CMD_RING_SIZE_ACCESS, DM_TBR_CMD_RING_SIZE_RESET,
       DM_TBR_CMD_RING_SIZE_SIZE_MASK, "CMD_RING_SIZE"},
      {DM_TBR_CMD_WPTR_OFFSET, DM_TBR_CMD_WPTR_ACCESS, DM_TBR_CMD_WPTR_RESET,
       DM_TBR_CMD_WPTR_OFFSET_MASK, "CMD_WPTR"},
      {DM_TBR_CMD_RPTR_OFFSET, DM_TBR_CMD_RPTR_ACCESS, DM_TBR_CMD_RPTR_RESET,
       DM_TBR_CMD_RPTR_OFFSET_MASK, "CMD_RPTR"},
      {DM_TBR_IRQ_STATUS_OFFSET, DM_TBR_IRQ_STATUS_ACCESS, DM_TBR_IRQ_STATUS_RESET,
       irq_causes(), "IRQ_STATUS"},
      {DM_TBR_IRQ_ENABLE_OFFSET, DM_TBR_IRQ_ENABLE_ACCESS, DM_TBR_IRQ_ENABLE_RESET,
       irq_causes(), "IRQ_ENABLE"},
      {DM_TBR_CMD_ERROR_OFFSET, DM_TBR_CMD_ERROR_ACCESS, DM_TBR_CMD_ERROR_RESET,
       DM_TBR_CMD_ERROR_CODE_MASK, "CMD_ERROR"},
      {DM_TBR_CMD_ERROR_OFFSET_OFFSET, DM_TBR_CMD_ERROR_OFFSET_ACCESS,
       DM_TBR_CMD_ERROR_OFFSET_RESET, DM_TBR_CMD_ERROR_OFFSET_OFFSET_MASK, "CMD_ERROR_OFFSET"},
      {DM_TBR_CFG_ERROR_OFFSET, DM_TBR_CFG_ERROR_ACCESS, DM_TBR_CFG_ERROR_RESET,
       DM_TBR_CFG_ERROR_CODE_MASK, "CFG_ERROR"},
      {DM_TBR_AXI_ERROR_OFFSET, DM_TBR_AXI_ERROR_ACCESS, DM_TBR_AXI_ERROR_RESET,
       DM_TBR_AXI_ERROR_CLIENT_MASK | DM_TBR_AXI_ERROR_RESP_MASK | DM_TBR_AXI_ERROR_POINTER |
           DM_TBR_AXI_ERROR_VALID,
       "AXI_ERROR"},
      {DM_TBR_AXI_ERROR_ADDR_LO_OFFSET, DM_TBR_AXI_ERROR_ADDR_LO_ACCESS,
       DM_TBR_AXI_ERROR_ADDR_LO_RESET, DM_TBR_AXI_ERROR_ADDR_LO_ADDR_MASK, "AXI_ERROR_ADDR_LO"},
      {DM_TBR_AXI_ERROR_ADDR_HI_OFFSET, DM_TBR_AXI_ERROR_ADDR_HI_ACCESS,
       DM_TBR_AXI_ERROR_ADDR_HI_RESET, DM_TBR_AXI_ERROR_ADDR_HI_ADDR_MASK, "AXI_ERROR_ADDR_HI"},
      {DM_TBR_TAG_ERROR_OFFSET, DM_TBR_TAG_ERROR_ACCESS, DM_TBR_TAG_ERROR_RESET,
       DM_TBR_TAG_ERROR_TAG_MASK | DM_TBR_TAG_ERROR_COUNT_MASK, "TAG_ERROR"},
      {DM_TBR_AXI_ATTR_OFFSET, DM_TBR_AXI_ATTR_ACCESS, DM_TBR_AXI_ATTR_RESET,
       DM_TBR_AXI_ATTR_ARCACHE_MASK | DM_TBR_AXI_ATTR_AWCACHE_MASK | DM_TBR_AXI_ATTR_PROT_MASK,
       "AXI_ATTR"},
  };
  const uint32_t share_resets[DM_TBR_NUM_SHARES] = {DM_TBR_SHARE0_RESET, DM_TBR_SHARE1_RESET,
                                                    DM_TBR_SHARE2_RESET, DM_TBR_SHARE3_RESET,
                                                    DM_TBR_SHARE4_RESET};
  for (unsigned n = 0; n < DM_TBR_NUM_SHARES; n++) {
    map.push_back({DM_TBR_SHARE_OFFSET(n), DM_TBR_SHARE_ACCESS, share_resets[n],
                   DM_TBR_SHARE_SLOTS_MASK, "SHARE" + std::to_string(n)});
  }
  for (unsigned n = 0; n < DM_TBR_NUM_COUNTERS; n++) {
    map.push_back({DM_TBR_COUNTER_OFFSET(n), DM_TBR_COUNTER_ACCESS, DM_TBR_COUNTER_RESET,
                   DM_TBR_COUNTER_COUNT_MASK, "COUNTER" + std::to_string(n)});
  }
  return map;
}

// Bytes of a write that its strobes let through
uint32_t strobed(uint32_t old, uint32_t data, uint8_t strb) {
  uint32_t lanes = 0;
  for (unsigned b = 0; b < 4; b++) {
    if ((strb >> b) & 1) lanes |= 0xFFu << (8 * b);
  }
  return (old & ~lanes) | (data & lanes);
}

void test_registers(Context& c) {
  Env env(c.argc, c.argv, c.config);
  env.reset(8, true);
  auto expect = [&](uint32_t addr, uint32_t value, const std::string& name) {
    const uint32_t seen = env.read_reg(uint16_t(addr));
    if (seen != value) {
      Errors::report("%s (0x%03x) reads 0x%08x, expected 0x%08x", name.c_str(), addr, seen, value);
    }
  };
  const std::vector<RegisterInfo> map = register_map();
  if (DM_TBR_NUM_COUNTERS != dm::kNumCounters) {
    Errors::report("the header has %u counters and the model %u", DM_TBR_NUM_COUNTERS,
                   dm::kNumCounters);
  }

  // The list writer sweeps its bin tail table after reset, with BUSY_LIST set meanwhile
  const uint64_t released = env.cycle();
  uint32_t status = env.read_reg(DM_TBR_STATUS_OFFSET);
  while (status != DM_TBR_STATUS_IDLE && env.cycle() < released + 4096) {
    if (status != DM_TBR_STATUS_BUSY_LIST) Errors::report("STATUS reads 0x%08x after reset", status);
    env.run(64);
    status = env.read_reg(DM_TBR_STATUS_OFFSET);
  }
  Errors::note("STATUS reads 0x%08x %llu cycles after reset", status,
               (unsigned long long)(env.cycle() - released));

  // Reset values
  auto expect_resets = [&] {
    for (const RegisterInfo& r : map) {
      expect(r.addr, r.reset, r.name);
    }
  };
  expect_resets();

  // Unmapped dwords up to the end of the counters, two beyond and two unaligned addresses
  std::set<uint32_t> mapped;
  for (const RegisterInfo& r : map) mapped.insert(r.addr);
  std::vector<uint32_t> unmapped = {0x100, 0xFFC, DM_TBR_ID_OFFSET + 1, DM_TBR_VERSION_OFFSET + 2};
  for (uint32_t addr = 0; addr <= DM_TBR_COUNTER_OFFSET(DM_TBR_NUM_COUNTERS); addr += 4) {
    if (mapped.count(addr) == 0) unmapped.push_back(addr);
  }
  for (uint32_t addr : unmapped) {
    const uint32_t value = env.read_reg(uint16_t(addr), 1);
    if (value != 0) Errors::report("unmapped read at 0x%03x gives 0x%08x", addr, value);
    env.write_reg(uint16_t(addr), 0xFFFFFFFFu, 1);
  }

  // Read-only registers refuse writes
  for (const RegisterInfo& r : map) {
    if (r.access == DM_TBR_ACCESS_RO) env.write_reg(uint16_t(r.addr), 0xFFFFFFFFu, 1);
  }
  expect_resets();

  // Writable bits only. CTRL would start the command processor, and the shares have a limit
  // of their own.
  for (const RegisterInfo& r : map) {
    const bool share =
        r.addr >= DM_TBR_SHARE_OFFSET(0) && r.addr < DM_TBR_SHARE_OFFSET(DM_TBR_NUM_SHARES);
    if (r.access != DM_TBR_ACCESS_RW || r.addr == DM_TBR_CTRL_OFFSET || share) continue;
    env.write_reg(uint16_t(r.addr), 0xFFFFFFFFu);
    expect(r.addr, r.fields, r.name);
    const uint32_t pattern = uint32_t(c.random.next());
    env.write_reg(uint16_t(r.addr), pattern);
    expect(r.addr, pattern & r.fields, r.name);
    env.write_reg(uint16_t(r.addr), r.reset);
    expect(r.addr, r.reset, r.name);
  }

  // Byte strobes
  const uint32_t attr_fields =
      DM_TBR_AXI_ATTR_ARCACHE_MASK | DM_TBR_AXI_ATTR_AWCACHE_MASK | DM_TBR_AXI_ATTR_PROT_MASK;
  uint32_t attr = DM_TBR_AXI_ATTR_RESET;
  const struct {
    uint32_t data;
    uint8_t strb;
  } strobe_writes[] = {{0xFFFFFF55u, 0x1}, {0xFFFF06FFu, 0x2}, {0xFFFFFFFFu, 0xC}, {0x12345678u, 0x6}};
  for (const auto& w : strobe_writes) {
    env.write_reg(DM_TBR_AXI_ATTR_OFFSET, w.data, 0, w.strb);
    attr = strobed(attr, w.data, w.strb) & attr_fields;
    expect(DM_TBR_AXI_ATTR_OFFSET, attr, "AXI_ATTR after a write with strobes " +
                                             std::to_string(w.strb));
  }
  env.write_reg(DM_TBR_AXI_ATTR_OFFSET, DM_TBR_AXI_ATTR_RESET);

  // Share limit, starting from the reset shares
  uint32_t shares[DM_TBR_NUM_SHARES] = {DM_TBR_SHARE0_RESET, DM_TBR_SHARE1_RESET,
                                        DM_TBR_SHARE2_RESET, DM_TBR_SHARE3_RESET,
                                        DM_TBR_SHARE4_RESET};
  auto write_share = [&](unsigned n, uint32_t data) {
    uint32_t total = 0;
    for (unsigned k = 0; k < DM_TBR_NUM_SHARES; k++) {
      total += k == n ? (data & DM_TBR_SHARE_SLOTS_MASK) : shares[k];
    }
    const bool refused = total > DM_TBR_SHARE_TOTAL_MAX;
    env.write_reg(uint16_t(DM_TBR_SHARE_OFFSET(n)), data, refused ? 1 : 0);
    if (!refused) shares[n] = data & DM_TBR_SHARE_SLOTS_MASK;
    expect(DM_TBR_SHARE_OFFSET(n), shares[n],
           "SHARE" + std::to_string(n) + (refused ? " after a refused write" : ""));
  };
  uint32_t reset_total = 0;
  for (uint32_t share : shares) reset_total += share;
  const uint32_t spare = DM_TBR_SHARE_TOTAL_MAX - reset_total;
  write_share(0, shares[0] + spare + 1);
  write_share(3, 0);
  write_share(0, shares[0] + spare + DM_TBR_SHARE3_RESET);
  write_share(1, shares[1] + 1);
  write_share(4, ~DM_TBR_SHARE_SLOTS_MASK);
  write_share(1, shares[1] + DM_TBR_SHARE4_RESET);
  write_share(2, 0);
  write_share(4, DM_TBR_SHARE_TOTAL_MAX);
  write_share(4, DM_TBR_SHARE_SLOTS_MASK);

  // Nothing pending, so clearing every IRQ_STATUS bit leaves it at zero
  env.write_reg(DM_TBR_IRQ_STATUS_OFFSET, 0xFFFFFFFFu);
  expect(DM_TBR_IRQ_STATUS_OFFSET, DM_TBR_IRQ_STATUS_RESET, "IRQ_STATUS");
  expect(DM_TBR_STATUS_OFFSET, DM_TBR_STATUS_IDLE, "STATUS");
  if (env.irq) Errors::report("irq_o is high with nothing pending");
}

// Two overlapping blended triangles whose groups the shader returns youngest first

void test_blend_order(Context& c) {
  c.config.shader.youngest_first = true;
  Env env(c.argc, c.argv, c.config);
  env.reset(8, true);
  TestScene t = scene_blend_order(c.random);
  SceneRun run(env, t.scene, t.options);
  run.prepare();

  // Sequence numbers of the groups that covered each pixel, in port order
  std::map<uint32_t, std::vector<uint64_t>> visits;
  std::map<uint64_t, uint64_t> rank;
  uint64_t returns = 0;
  auto inner = env.shader.on_group;
  env.shader.on_group = [&](uint64_t cycle, uint64_t sequence, const GroupPins& g) {
    inner(cycle, sequence, g);
    for (unsigned q = 0; q < 4; q++) {
      if (((g.quad_valid >> q) & 1) == 0) continue;
      for (unsigned p = 0; p < 4; p++) {
        if (((g.coverage[q] >> (4 * p)) & 1) == 0) continue;
        const uint32_t px = 8u * g.block_x + 2u * g.quad_x[q] + (p & 1);
        const uint32_t py = 8u * g.block_y + 2u * g.quad_y[q] + (p >> 1);
        visits[(py << 16) | px].push_back(sequence);
      }
    }
  };
  env.shader.on_return = [&](uint64_t, uint64_t sequence) { rank[sequence] = returns++; };
  run.start();
  run.run_to_idle();
  run.check();
  print_stats(run);

  // Pixels whose two groups came back in reverse order, and of those the ones where the two
  // orders of blending give different colours, so the image check decides the case
  const dm::PassState& pass = run.expected().passes.at(0).state;
  const auto states = draw_states_of(t.scene.commands);
  const dm::BeState& state = states.at(1);
  const dm::Vertex* v = t.scene.vertices.data();
  const uint32_t first[3] = {v[0].index, v[1].index, v[2].index};
  const uint32_t second[3] = {v[3].index, v[4].index, v[5].index};
  uint64_t reversed = 0;
  uint64_t telling = 0;
  for (const auto& entry : visits) {
    const auto& list = entry.second;
    if (list.size() != 2 || rank[list[1]] > rank[list[0]]) continue;
    reversed++;
    const uint32_t px = entry.first & 0xFFFF, py = entry.first >> 16;
    const uint8_t format = pass.target[0].format;
    const uint64_t clear = pass.target[0].clear_color;
    const uint64_t a = dm::shade_color(1, first, px, py, 0);
    const uint64_t b = dm::shade_color(1, second, px, py, 0);
    const dm::BlendTarget& blend = state.blend[0];
    const uint64_t in_order = dm::blend_color(
        format, blend, state.blend_constant, b,
        dm::blend_color(format, blend, state.blend_constant, a, clear));
    const uint64_t swapped = dm::blend_color(
        format, blend, state.blend_constant, a,
        dm::blend_color(format, blend, state.blend_constant, b, clear));
    if (in_order != swapped) telling++;
  }
  Errors::note("%zu pixels covered, %llu returned youngest first, %llu of them where the "
               "blend order shows in the colour",
               visits.size(), (unsigned long long)reversed, (unsigned long long)telling);
  if (telling == 0) {
    Errors::report("no pixel had its two groups returned in reverse order with a blend that "
                   "depends on the order");
  }
}

// Reset together with the AXI memory, the vertex source and the shader at a random time after
// a random scene starts, then a new scene from reset

void test_reset_random(Context& c) {
  Env env(c.argc, c.argv, c.config);
  for (unsigned round = 0; round < 3; round++) {
    env.reset(8, true);
    TestScene first = scene_random(c.random, 0);
    auto interrupted = std::make_unique<SceneRun>(env, first.scene, first.options);
    interrupted->prepare();
    const uint64_t list_writes = env.axi.writes[dm::CLIENT_LIST];
    const uint64_t stores = env.axi.writes[dm::CLIENT_STORE];
    const uint64_t groups = env.shader.groups;
    interrupted->start();
    const uint64_t delay = c.random.below(round == 0 ? 2000 : 12000);
    env.run(delay);
    Errors::note("reset %llu cycles after CTRL.ENABLE: %zu of %zu vertices taken, %llu list "
                 "writes, %llu of %u groups, %llu stores, %zu AXI transactions and %zu groups "
                 "in flight",
                 (unsigned long long)delay, env.vertices.taken(), env.vertices.total(),
                 (unsigned long long)(env.axi.writes[dm::CLIENT_LIST] - list_writes),
                 (unsigned long long)(env.shader.groups - groups),
                 interrupted->expected().counters[dm::CNT_GROUPS],
                 (unsigned long long)(env.axi.writes[dm::CLIENT_STORE] - stores),
                 env.axi.in_flight(), env.shader.pending());
    interrupted.reset();
    const uint64_t hold = 2 + c.random.below(8);
    TestScene next = scene_random(c.random, 0);
    run_after_reset(env, true, hold, next, expect_traffic);
    if (Errors::count()) break;
  }
}

// Targets

// The raster rates are measured with a short shader latency, so that the 128 tags in flight
// never limit the group rate and the figures are those of the block. The tile gap is measured
// there and again at the shader model's usual latency, where the tags do run out.
constexpr unsigned kRasterShaderLatency = 40;
constexpr unsigned kSlowShaderLatency = 120;

// Front-end rate target, and the bytes per clock that the two 32-byte write channels take with
// ready high 70% of the time
constexpr double kFrontEndRate = 0.5;
constexpr double kWriteCapacity = 2 * 32 * 0.7;

struct FrontEndFigure {
  double rate = 0.0;
  double bytes_per_triangle = 0.0;
  double max_bary = 0.0;
  uint64_t bary_pixels = 0;
};

// One triangle-list draw into a pass that stores nothing. The job goes to the back end only
// after its last list write, so the back end neither renders nor stores while the front end is
// measured, from the first vertex taken to the last list write below the headers.
FrontEndFigure measure_front_end(Context& c, const char* name, uint32_t width, uint32_t height,
                                 const std::vector<dm::Vertex>& list, double ready) {
  EnvConfig config = c.config;
  config.vertex_gap = 0.0;
  config.axi.ready = ready;
  Env env(c.argc, c.argv, config);
  env.reset(8, true);
  TestScene t;
  t.scene.name = name;
  t.scene.memory = dm::Memory(c.random.next() | 1);
  dm::SceneBuilder b(t.scene);
  dm::PassState pass = rgba8_pass(c.random, 0, width, height);
  pass.target[0].store_op = dm::STORE_NONE;
  b.pass_begin(pass);
  b.draw_state(plain_state(width, height, 1));
  b.draw(dm::TOPO_TRI_LIST, list);
  b.pass_end();

  const uint64_t bins = uint64_t((width + 31) / 32) * ((height + 31) / 32);
  const uint64_t header_end = pass.ring_base + (bins * 8 + 63) / 64 * 64;
  uint64_t last_list_write = 0;
  env.axi.on_address = [&](const AxiEvent& e) {
    if (e.write && e.client == dm::CLIENT_LIST && e.addr >= header_end) last_list_write = e.cycle;
  };
  SceneRun run(env, t.scene, t.options);
  run.run();
  env.axi.on_address = nullptr;

  FrontEndFigure figure;
  const uint32_t binned = run.expected().counters[dm::CNT_TRI_BINNED];
  const size_t triangles = list.size() / 3;
  if (binned == 0 || last_list_write <= env.vertices.first_cycle) {
    Errors::report("perf: front end, %s: no list write after the first vertex", name);
    return figure;
  }
  const double cycles = double(last_list_write - env.vertices.first_cycle + 1);
  const double port =
      double(triangles) / double(env.vertices.last_cycle - env.vertices.first_cycle + 1);
  figure.rate = double(binned) / cycles;
  figure.bytes_per_triangle = 64.0 * double(env.axi.writes[dm::CLIENT_LIST]) / double(binned);
  figure.max_bary = run.groups().max_bary_error;
  figure.bary_pixels = run.groups().bary_pixels;
  Errors::note("perf: front end, %s: %.3f triangles per clock with AXI ready %.0f%% (%u binned "
               "triangles from the first vertex to the last list write, %.0f cycles), vertex "
               "port %.3f",
               name, figure.rate, 100 * ready, binned, cycles, port);
  Errors::note("perf: front end, %s: %.1f B of list writes per triangle, so %.1f B per clock at "
               "%.1f triangles per clock (the two ports take %.1f at 70%% ready)",
               name, figure.bytes_per_triangle, figure.bytes_per_triangle * kFrontEndRate,
               kFrontEndRate, kWriteCapacity);
  return figure;
}

// Small triangles around bin corners, so that each lists one to four bins and the back end has
// little to render afterwards
std::vector<dm::Vertex> corner_triangles(Random& random, uint32_t width, uint32_t height,
                                         unsigned count) {
  std::vector<dm::Vertex> list;
  for (unsigned k = 0; k < count; k++) {
    const double x0 = 32.0 * (1 + random.below(width / 32 - 1)) - 6.0;
    const double y0 = 32.0 * (1 + random.below(height / 32 - 1)) - 6.0;
    for (unsigned v = 0; v < 3; v++) {
      list.push_back(vertex_at(3 * k + v, x0 + random.uniform() * 12,
                               y0 + random.uniform() * 12, width, height));
    }
  }
  return list;
}

// Rows of square cells split into two triangles, each row swept left to right across the area
std::vector<dm::Vertex> mesh_rows(uint32_t width, uint32_t height, double cell, unsigned rows) {
  const double left = 3.0, top = 5.0;
  const unsigned columns = unsigned((width - left) / cell) - 1;
  std::vector<dm::Vertex> list;
  auto corner = [&](unsigned i, unsigned j) {
    return vertex_at(j * (columns + 1) + i, left + i * cell, top + j * cell, width, height);
  };
  for (unsigned j = 0; j < rows; j++) {
    for (unsigned i = 0; i < columns; i++) {
      list.push_back(corner(i, j));
      list.push_back(corner(i + 1, j));
      list.push_back(corner(i, j + 1));
      list.push_back(corner(i, j + 1));
      list.push_back(corner(i + 1, j));
      list.push_back(corner(i + 1, j + 1));
    }
  }
  return list;
}

// The tile gap scenes: four opaque full-screen layers over 256x256 in 32x32 tiles, behind a
// shader that takes every group at once. The pass and each layer's draw state may be changed
// before they go into the command stream.
constexpr uint32_t kLayerSize = 256;
constexpr uint16_t kLayers = 4;

EnvConfig gap_config(const Context& c, unsigned shader_latency) {
  EnvConfig config = c.config;
  config.shader.ready = 1.0;
  config.shader.mean_latency = shader_latency;
  return config;
}

// Full-screen layers, each a draw of its own with its own state
void draw_layers(dm::SceneBuilder& b, TestScene& t, uint32_t w, uint32_t h, uint16_t layers,
                 const std::function<void(dm::DrawState&)>& edit_state) {
  for (uint16_t layer = 0; layer < layers; layer++) {
    dm::DrawState state = plain_state(w, h, uint16_t(layer + 1));
    if (edit_state) edit_state(state);
    b.draw_state(state);
    const uint32_t base = 4 * layer;
    const dm::Vertex v0 = vertex_at(base, 0, 0, w, h), v1 = vertex_at(base + 1, w, 0, w, h);
    const dm::Vertex v2 = vertex_at(base + 2, 0, h, w, h), v3 = vertex_at(base + 3, w, h, w, h);
    b.draw(dm::TOPO_TRI_LIST, {v0, v1, v2, v2, v1, v3});
    t.options.meshes.push_back({uint16_t(layer + 1), w, h, 0, 0, w, h, 1});
  }
}

TestScene layer_scene(Context& c, const char* name, dm::PassState* pass,
                      const std::function<void(dm::PassState&)>& edit_pass = nullptr,
                      const std::function<void(dm::DrawState&)>& edit_state = nullptr) {
  TestScene t;
  t.scene.name = name;
  t.scene.memory = dm::Memory(c.random.next() | 1);
  dm::SceneBuilder b(t.scene);
  const uint32_t w = kLayerSize, h = kLayerSize;
  *pass = rgba8_pass(c.random, 0, w, h);
  if (edit_pass) edit_pass(*pass);
  b.pass_begin(*pass);
  draw_layers(b, t, w, h, kLayers, edit_state);
  b.pass_end();
  return t;
}

// The layer scene with an environment of its own, out of reset
struct LayerScene {
  LayerScene(Context& c, const EnvConfig& config, const char* name,
             const std::function<void(dm::PassState&)>& edit_pass = nullptr,
             const std::function<void(dm::DrawState&)>& edit_state = nullptr)
      : env(c.argc, c.argv, config) {
    env.reset(8, true);
    test = layer_scene(c, name, &pass, edit_pass, edit_state);
  }

  Env env;
  TestScene test;
  dm::PassState pass;
};

// Tiles change only at the group port, so the gap counts from the last group of one non-empty
// tile to the first group of the next
GroupStats measure_raster(Context& c, unsigned shader_latency, bool rate_judged) {
  LayerScene layers(c, gap_config(c, shader_latency), "raster rate");
  Env& env = layers.env;
  TestScene& t = layers.test;
  SceneRun run(env, t.scene, t.options);
  run.run();
  const GroupStats& g = run.groups();
  const double cycles = double(g.last_cycle - g.first_cycle + 1);
  const double rate = double(g.pixels) / cycles;
  Errors::note("perf: raster at shader latency %u: %.2f pixels per clock on large opaque "
               "triangles (%.1f%% of 16, %s), %llu pixels in %.0f cycles",
               shader_latency, rate, 100.0 * rate / 16.0, rate_judged ? "target 90%" : "not judged",
               (unsigned long long)g.pixels, cycles);
  Errors::note("perf: tile gap at shader latency %u: at most %llu cycles between non-empty tiles, "
               "mean %.1f over %llu changes, %llu above 16 (target at most 16)",
               shader_latency, (unsigned long long)g.max_tile_gap,
               g.tile_changes ? double(g.gap_sum) / double(g.tile_changes) : 0.0,
               (unsigned long long)g.tile_changes, (unsigned long long)g.gaps_over_16);
  return g;
}

// Targets missed and the largest barycentric error over the scenes of one rate test
class PerfTargets {
 public:
  void miss(const std::string& what) { missed_ += (missed_.empty() ? "" : ", ") + what; }
  void bary(double error, uint64_t pixels) {
    max_bary_ = std::max(max_bary_, error);
    bary_pixels_ += pixels;
  }

  // The barycentric bound holds over every pixel the test rendered
  void finish() {
    const double bound = std::ldexp(1.0, -14);
    Errors::note("perf: barycentric error at most %.3g (2^%.2f), bound 2^-14", max_bary_,
                 max_bary_ > 0 ? std::log2(max_bary_) : -INFINITY);
    if (max_bary_ > bound) miss("barycentric error");
    if (bary_pixels_ == 0) {
      Errors::report("perf: no rendered pixel was held to the barycentric bound");
    }
    if (!missed_.empty()) Errors::report("perf: targets missed: %s", missed_.c_str());
  }

 private:
  std::string missed_;
  double max_bary_ = 0.0;
  uint64_t bary_pixels_ = 0;
};

// Front end on up to four bins per triangle. The target holds with AXI ready 70% of the time;
// a run with ready always high is printed too.
void test_perf_front_bins(Context& c) {
  PerfTargets targets;
  const uint32_t w = 256, h = 256;
  const std::vector<dm::Vertex> list = corner_triangles(c.random, w, h, 2000);
  const FrontEndFigure judged = measure_front_end(c, "up to four bins", w, h, list, 0.7);
  const FrontEndFigure open = measure_front_end(c, "up to four bins, ready 100%", w, h, list, 1.0);
  Errors::note("perf: front end, up to four bins: %.3f triangles per clock, target %.1f",
               judged.rate, kFrontEndRate);
  if (judged.rate < kFrontEndRate) targets.miss("front end on up to four bins");
  targets.bary(judged.max_bary, judged.bary_pixels);
  targets.bary(open.max_bary, open.bary_pixels);
  targets.finish();
}

// Front end on a coherent 1920x1080 mesh. It keeps to 25 rows, because the back end then takes
// four times as long as the front end.
void test_perf_front_mesh(Context& c) {
  PerfTargets targets;
  const uint32_t w = 1920, h = 1080;
  const FrontEndFigure mesh =
      measure_front_end(c, "1920x1080 mesh", w, h, mesh_rows(w, h, 10.0, 25), 0.7);
  Errors::note("perf: front end, 1920x1080 mesh: %.3f triangles per clock, target %.1f",
               mesh.rate, kFrontEndRate);
  if (mesh.rate < kFrontEndRate) targets.miss("front end on the 1920x1080 mesh");
  targets.bary(mesh.max_bary, mesh.bary_pixels);
  targets.finish();
}

// Front end on scattered 1920x1080 triangles, whose list lines are mostly written part full.
// The rate is printed only.
void test_perf_front_scattered(Context& c) {
  PerfTargets targets;
  const uint32_t w = 1920, h = 1080;
  const FrontEndFigure scattered = measure_front_end(
      c, "1920x1080 scattered", w, h, corner_triangles(c.random, w, h, 3000), 0.7);
  Errors::note("perf: front end, 1920x1080 scattered: %.3f triangles per clock, not judged",
               scattered.rate);
  targets.bary(scattered.max_bary, scattered.bary_pixels);
  targets.finish();
}

// Raster rate and tile gap. The rate is judged at the short shader latency only.
void test_perf_raster(Context& c, unsigned shader_latency) {
  PerfTargets targets;
  const bool rate_judged = shader_latency == kRasterShaderLatency;
  const GroupStats g = measure_raster(c, shader_latency, rate_judged);
  const double rate = double(g.pixels) / double(g.last_cycle - g.first_cycle + 1);
  if (rate_judged && rate < 0.9 * 16.0) targets.miss("raster rate");
  if (g.max_tile_gap > 16 || g.tile_changes == 0) {
    targets.miss(strprintf("tile gap at shader latency %u", shader_latency));
  }
  targets.bary(g.max_bary_error, g.bary_pixels);
  targets.finish();
}

// Tile gap on tiles that load

// Load and store rate of the resolve unit, bytes per clock each way
constexpr double kResolveRate = 32.0;

// Colour, and depth when asked, loaded in every tile of the layer scene. The layers write neither
// alpha nor depth, so the stored surfaces hold every loaded alpha byte and depth word and the
// image check catches a load that lands wrong.
void load_layers(dm::PassState& pass, bool depth) {
  pass.target[0].load_op = dm::LOAD_LOAD;
  if (!depth) return;
  pass.depth.enable = true;
  pass.depth.load_op = dm::LOAD_LOAD;
  pass.depth.store_op = dm::DEPTH_STORE_STORE;
  pass.depth.base = kDepthBase;
  pass.depth.pitch = pass.width * 4;
}

void keep_loaded(dm::DrawState& state, bool depth) {
  state.be.blend[0].write_mask = 0x7;
  state.be.depth_test = depth;
  state.be.depth_write = false;
  state.be.depth_func = dm::CMP_ALWAYS;
}

// Loaded bytes that no layer writes must be stored as they were in memory, whatever the model
// says, so this check does not rest on the model's loads
void check_loads_kept(Env& env, const dm::Memory& before, const dm::PassState& pass) {
  uint64_t alpha_wrong = 0, depth_wrong = 0;
  for (uint32_t y = 0; y < pass.height; y++) {
    for (uint32_t x = 0; x < pass.width; x++) {
      const uint64_t alpha = pass.target[0].base + uint64_t(y) * pass.target[0].pitch + 4 * x + 3;
      if (env.memory.read8(alpha) != before.read8(alpha)) alpha_wrong++;
      const uint64_t word = pass.depth.base + uint64_t(y) * pass.depth.pitch + 4 * x;
      if (pass.depth.enable && env.memory.read32(word) != before.read32(word)) depth_wrong++;
    }
  }
  if (alpha_wrong || depth_wrong) {
    Errors::report("loads stored back wrong: %llu alpha bytes and %llu depth words differ from "
                   "the memory before the pass",
                   (unsigned long long)alpha_wrong, (unsigned long long)depth_wrong);
  }
}

GroupStats measure_load_gap(Context& c, unsigned shader_latency, bool depth) {
  LayerScene layers(
      c, gap_config(c, shader_latency), "load gap",
      [depth](dm::PassState& pass) { load_layers(pass, depth); },
      [depth](dm::DrawState& state) { keep_loaded(state, depth); });
  Env& env = layers.env;
  const EnvConfig& config = env.config;
  TestScene& t = layers.test;
  const dm::PassState& pass = layers.pass;
  const uint32_t w = kLayerSize, h = kLayerSize;
  const uint64_t loads_before = env.axi.reads[dm::CLIENT_LOAD];
  const uint64_t stores_before = env.axi.writes[dm::CLIENT_STORE];

  // Per tile, by row-major tile number: first and last load request, first and last load beat,
  // last store request and first group at the port. Both surfaces have a 1024-byte pitch and four
  // bytes a pixel.
  struct TileTimes {
    uint64_t load_first = ~uint64_t(0);
    uint64_t load_last = 0;
    uint64_t beat_first = ~uint64_t(0);
    uint64_t load_landed = 0;
    uint64_t store_last = 0;
    uint64_t group_first = ~uint64_t(0);
  };
  const uint32_t tiles_x = w / 32;
  std::vector<TileTimes> times(tiles_x * (h / 32));
  auto tile_of = [&](uint64_t addr) -> int {
    for (const uint64_t base : {pass.target[0].base, kDepthBase}) {
      if (addr < base || addr >= base + uint64_t(h) * pass.target[0].pitch) continue;
      const uint64_t offset = addr - base;
      const uint64_t y = offset / pass.target[0].pitch, x = offset % pass.target[0].pitch / 4;
      return int(y / 32 * tiles_x + x / 32);
    }
    return -1;
  };
  std::map<uint32_t, int> tile_of_read;  // by port and ID
  env.axi.on_address = [&](const AxiEvent& e) {
    const int tile = tile_of(e.addr);
    if (tile < 0) return;
    TileTimes& time = times[size_t(tile)];
    if (e.client == dm::CLIENT_LOAD && !e.write) {
      time.load_first = std::min(time.load_first, e.cycle);
      time.load_last = std::max(time.load_last, e.cycle);
      tile_of_read[(e.port << 16) | (uint32_t(e.client) << 8) | e.tag] = tile;
    }
    if (e.client == dm::CLIENT_STORE && e.write) {
      time.store_last = std::max(time.store_last, e.cycle);
    }
  };

  SceneRun run(env, t.scene, t.options);
  ResolveTraffic traffic(env);
  traffic.add_pass(0, pass, {1, 2, 3, 4});
  run.prepare();
  auto inner = env.shader.on_group;
  env.shader.on_group = [&](uint64_t cycle, uint64_t sequence, const GroupPins& group) {
    inner(cycle, sequence, group);
    const size_t tile = size_t(group.block_y / 4) * tiles_x + group.block_x / 4;
    if (group.block_x / 4 < tiles_x && tile < times.size()) {
      times[tile].group_first = std::min(times[tile].group_first, cycle);
    }
  };
  run.start();
  auto inner_cycle = env.on_cycle;
  env.on_cycle = [&] {
    if (inner_cycle) inner_cycle();
    for (unsigned port = 0; port < kAxiPorts; port++) {
      const AxiSubordinatePins& in = env.axi_in[port];
      if (!in.rvalid || !env.axi_out[port].rready) continue;
      const auto found = tile_of_read.find((port << 16) | in.rid);
      if (found == tile_of_read.end()) continue;
      TileTimes& time = times[size_t(found->second)];
      time.beat_first = std::min(time.beat_first, env.cycle());
      if (in.rlast) time.load_landed = std::max(time.load_landed, env.cycle());
    }
  };
  traffic.attach();
  run.run_to_idle();
  run.check();
  env.axi.on_address = nullptr;
  const GroupStats& g = run.groups();
  const char* what = depth ? "colour and depth" : "colour";

  check_loads_kept(env, t.scene.memory, pass);

  // What memory allows. Loads take the two R channels and stores the two W channels, 32 bytes
  // a beat each, with a beat offered or taken at the memory model's rates.
  const double tiles = double(run.expected().counters[dm::CNT_TILES]);
  const double load_bytes = 64.0 * double(env.axi.reads[dm::CLIENT_LOAD] - loads_before) / tiles;
  const double store_bytes =
      64.0 * double(env.axi.writes[dm::CLIENT_STORE] - stores_before) / tiles;
  const double read_capacity = 2 * 32 * config.axi.response;
  const double write_capacity = 2 * 32 * config.axi.ready;
  const double memory_cycles = std::max(load_bytes / read_capacity, store_bytes / write_capacity);
  const double resolve_cycles = std::max(load_bytes, store_bytes) / kResolveRate;
  const double cycles = double(g.last_cycle - g.first_cycle + 1);
  const double render_cycles = (cycles - double(g.gap_sum)) / tiles;
  const double mean_gap = g.tile_changes ? double(g.gap_sum) / double(g.tile_changes) : 0.0;
  Errors::note("perf: tile gap loading %s at shader latency %u: at most %llu cycles between "
               "non-empty tiles, mean %.1f over %llu changes, %llu above 16 (target at most 16)",
               what, shader_latency, (unsigned long long)g.max_tile_gap, mean_gap,
               (unsigned long long)g.tile_changes, (unsigned long long)g.gaps_over_16);
  Errors::note("perf: tile gap loading %s at shader latency %u: %.0f B loaded and %.0f B stored "
               "per tile, which the two ports move in %.1f cycles (reads %.1f B/clk, writes "
               "%.1f B/clk), against %.1f cycles of groups per tile, so memory forces a mean gap "
               "of at least %.1f",
               what, shader_latency, load_bytes, store_bytes, memory_cycles, read_capacity,
               write_capacity, render_cycles, std::max(0.0, memory_cycles - render_cycles));
  Errors::note("perf: tile gap loading %s at shader latency %u: at %.0f B/clk each way the "
               "resolve unit moves a tile in %.1f cycles",
               what, shader_latency, kResolveRate, resolve_cycles);

  // Tiles take the two buffers in turn, so tile n waits for the read-out of tile n - 2
  double wait = 0, load_span = 0, landing = 0, to_group = 0, from_first_beat = 0;
  unsigned timed = 0;
  for (size_t n = 2; n < times.size(); n++) {
    const TileTimes& time = times[n];
    const uint64_t store_last = times[n - 2].store_last;
    if (time.load_landed == 0 || store_last == 0 || time.group_first == ~uint64_t(0)) continue;
    wait += double(time.load_first) - double(store_last);
    load_span += double(time.load_last - time.load_first);
    landing += double(time.load_landed) - double(time.load_last);
    to_group += double(time.group_first) - double(time.load_landed);
    from_first_beat += double(time.group_first) - double(time.beat_first);
    timed++;
  }
  if (timed + 2 < times.size()) {
    Errors::report("the scene does not reach its case: %u of %zu tiles have loads, stores and "
                   "groups",
                   timed + 2, times.size());
  }
  if (timed > 0) {
    Errors::note("perf: tile gap loading %s at shader latency %u: means over %u tiles, the "
                 "first load request comes %.1f cycles after the last store request of the "
                 "previous tile of its buffer, the load requests span %.1f cycles, the last load "
                 "beat comes %.1f cycles after the last request and the first group %.1f cycles "
                 "after the last beat and %.1f after the first",
                 what, shader_latency, timed, wait / timed, load_span / timed, landing / timed,
                 to_group / timed, from_first_beat / timed);
  }
  const ReadOutSpan span = read_out_span(traffic);
  Errors::note("perf: tile gap loading %s at shader latency %u: read-out at the ports, from the "
               "first to the last store line of a tile written, %.1f cycles on average over %u "
               "tiles (%llu to %llu), %.1f in buffer 0 and %.1f in buffer 1",
               what, shader_latency, span.mean, span.tiles, (unsigned long long)span.min,
               (unsigned long long)span.max, span.mean_by_buffer[0], span.mean_by_buffer[1]);
  Errors::note("perf: tile gap loading %s at shader latency %u: %.2f pixels per clock over "
               "%.0f tiles in %.0f cycles",
               what, shader_latency, double(g.pixels) / cycles, tiles, cycles);
  if (tiles < 64 || g.tile_changes + 1 < 64) {
    Errors::report("the scene does not reach its case: %.0f tiles and %llu tile changes", tiles,
                   (unsigned long long)g.tile_changes);
  }
  if (load_bytes == 0) Errors::report("the scene does not reach its case: no tile loads");
  return g;
}

// Gap between consecutive non-empty tiles, in raster cycles, and the raster rate on large opaque
// triangles in pixels per clock
constexpr uint64_t kTileGapTarget = 16;
constexpr double kRasterRateTarget = 0.9 * 16.0;

void test_load_gap(Context& c) {
  struct Setting {
    unsigned latency;
    bool depth;
  };
  // Colour alone at 120 comes last, so the first three keep the scenes they had before it
  const Setting settings[] = {{kRasterShaderLatency, true},
                              {kSlowShaderLatency, true},
                              {kRasterShaderLatency, false},
                              {kSlowShaderLatency, false}};
  std::string missed;
  std::string summary;
  std::string rates;
  for (const Setting& setting : settings) {
    const GroupStats g = measure_load_gap(c, setting.latency, setting.depth);
    const char* what = setting.depth ? "colour and depth" : "colour";
    const double mean = g.tile_changes ? double(g.gap_sum) / double(g.tile_changes) : 0.0;
    const bool met = g.tile_changes > 0 && g.max_tile_gap <= kTileGapTarget;
    summary += strprintf("\n  %-16s at shader latency %3u: max %4llu, mean %6.1f, %s", what,
                         setting.latency, (unsigned long long)g.max_tile_gap, mean,
                         met ? "met" : "missed");
    if (!met) {
      missed += strprintf("%stile gap loading %s at shader latency %u", missed.empty() ? "" : ", ",
                          what, setting.latency);
    }

    // The rate is judged at the short latency only, as in top_perf
    if (setting.latency != kRasterShaderLatency) continue;
    const double rate =
        g.groups ? double(g.pixels) / double(g.last_cycle - g.first_cycle + 1) : 0.0;
    const bool rate_met = rate >= kRasterRateTarget;
    rates += strprintf("\n  %-16s at shader latency %3u: %6.2f pixels per clock, %s", what,
                       setting.latency, rate, rate_met ? "met" : "missed");
    if (!rate_met) {
      missed += strprintf("%sraster rate loading %s at shader latency %u",
                          missed.empty() ? "" : ", ", what, setting.latency);
    }
  }
  Errors::note("perf: tile gap on tiles that load, target at most %llu cycles:%s",
               (unsigned long long)kTileGapTarget, summary.c_str());
  Errors::note("perf: raster rate on tiles that load, target at least %.1f pixels per clock:%s",
               kRasterRateTarget, rates.c_str());
  if (!missed.empty()) Errors::report("perf: targets missed: %s", missed.c_str());
}

// Tile gap at the resume of a partial render and on 16x16 tiles that load

// Opaque full-screen layers, each a draw of its own that writes neither alpha nor depth
TestScene opaque_layers(Context& c, const char* name, const dm::PassState& pass, uint16_t layers,
                        bool depth) {
  TestScene t;
  t.scene.name = name;
  t.scene.memory = dm::Memory(c.random.next() | 1);
  dm::SceneBuilder b(t.scene);
  const uint32_t w = pass.width, h = pass.height;
  b.pass_begin(pass);
  draw_layers(b, t, w, h, layers, [depth](dm::DrawState& state) { keep_loaded(state, depth); });
  b.pass_end();
  return t;
}

// One pass with the resolve recorder on its ports, from start to its end checks. The caller has
// run the model (SceneRun::prepare), so it can chain hooks of its own first.
void run_layers(SceneRun& run, ResolveTraffic& traffic, const dm::PassState& pass,
                uint16_t layers) {
  std::vector<uint16_t> draw_ids;
  for (uint16_t layer = 0; layer < layers; layer++) draw_ids.push_back(uint16_t(layer + 1));
  traffic.add_pass(0, pass, draw_ids);
  run.start();
  traffic.attach();
  run.run_to_idle();
  run.check();
  print_stats(run);
  expect_traffic(run);
}

// The resume scene has twelve layers loading colour and depth over 256x256 in 32x32 tiles. A job
// holds the header array, one 64-byte chunk per bin and a state record and two triangle records
// per layer, so a ring nine lines above the minimum holds four layers and the pass renders in
// three jobs.
constexpr uint16_t kResumeLayers = 12;
constexpr uint32_t kResumeRingExtra = 9 * 64;
constexpr unsigned kLinesPer32x32 = 64;  // of one 4-byte surface

// Consecutive groups at the port in one tile and buffer
struct TileVisit {
  uint32_t tx = 0;
  uint32_t ty = 0;
  unsigned buffer = 0;
  uint64_t first = 0;
  uint64_t last = 0;
};

void test_load_gap_resume(Context& c) {
  Env env(c.argc, c.argv, gap_config(c, kRasterShaderLatency));
  env.reset(8, true);
  const uint32_t w = kLayerSize, h = kLayerSize, tiles_x = w / 32;
  dm::PassState pass = rgba8_pass(c.random, 0, w, h);
  load_layers(pass, true);
  pass.ring_size = min_ring_size(w, h) + kResumeRingExtra;
  pass.partial_irq_en = true;
  TestScene t = opaque_layers(c, "load gap resume", pass, kResumeLayers, true);

  // The first ring line, which every job's header walk reads
  std::vector<uint64_t> header_reads;
  env.axi.on_address = [&](const AxiEvent& e) {
    if (!e.write && (e.addr & ~uint64_t(63)) == pass.ring_base) header_reads.push_back(e.cycle);
  };
  SceneRun run(env, t.scene, t.options);
  ResolveTraffic traffic(env);
  run.prepare();
  std::vector<TileVisit> visits;
  auto inner = env.shader.on_group;
  env.shader.on_group = [&](uint64_t cycle, uint64_t sequence, const GroupPins& group) {
    inner(cycle, sequence, group);
    const uint32_t tx = group.block_x / 4, ty = group.block_y / 4;
    if (visits.empty() || visits.back().tx != tx || visits.back().ty != ty ||
        visits.back().buffer != group.buffer) {
      visits.push_back({tx, ty, group.buffer, cycle, cycle});
    }
    visits.back().last = cycle;
  };
  run_layers(run, traffic, pass, kResumeLayers);
  env.axi.on_address = nullptr;
  check_loads_kept(env, t.scene.memory, pass);
  expect_counter(run, dm::CNT_PARTIAL, 2, "partial renders");

  // First and last tile with entries of each job, and the layers it lists, by the model
  struct JobTiles {
    int first = -1;
    int last = -1;
    std::set<uint16_t> layers;
  };
  std::vector<JobTiles> jobs;
  if (!run.expected().passes.empty()) {
    for (const dm::JobLists& job : run.expected().passes[0].jobs) {
      JobTiles tiles;
      for (const dm::BinList& bin : job.bins) {
        if (bin.header.entry_count == 0) continue;
        const int index = int(bin.by * tiles_x + bin.bx);
        if (tiles.first < 0) tiles.first = index;
        tiles.last = index;
        for (const dm::ListEntry& entry : bin.entries) {
          if (entry.triangle < 0) continue;
          tiles.layers.insert(run.expected().triangles[size_t(entry.triangle)].id.draw_id);
        }
      }
      jobs.push_back(tiles);
    }
  }
  std::string layers_per_job;
  for (const JobTiles& job : jobs) layers_per_job += strprintf(" %zu", job.layers.size());
  Errors::note("load gap resume: the model renders the pass in %zu jobs, listing%s layers",
               jobs.size(), layers_per_job.c_str());

  // Within a job the tiles come in row-major order, so a resume is a visit to a tile that does
  // not follow the one before it
  auto index_of = [&](const TileVisit& v) { return int(v.ty * tiles_x + v.tx); };
  std::vector<size_t> resumes;
  uint64_t inner_max = 0, inner_sum = 0, inner_changes = 0;
  size_t inner_worst = 0;
  for (size_t k = 1; k < visits.size(); k++) {
    const uint64_t gap = visits[k].first - visits[k - 1].last - 1;
    if (index_of(visits[k]) <= index_of(visits[k - 1])) {
      resumes.push_back(k);
      continue;
    }
    if (gap > inner_max || inner_worst == 0) inner_worst = k;
    inner_max = std::max(inner_max, gap);
    inner_sum += gap;
    inner_changes++;
  }
  if (jobs.size() < 3 || resumes.size() + 1 != jobs.size()) {
    Errors::report("the scene does not reach its case: the model renders the pass in %zu jobs "
                   "and the group port resumes %zu times, at least two were planned",
                   jobs.size(), resumes.size());
  }
  const size_t load_lines = jobs.size() * (w / 32) * (h / 32) * 2 * kLinesPer32x32;
  if (traffic.loads().size() != load_lines) {
    Errors::report("the scene does not reach its case: %zu load lines, every tile of every job "
                   "loads colour and depth in %zu",
                   traffic.loads().size(), load_lines);
  }

  const uint64_t depth_end = kDepthBase + uint64_t(h) * pass.depth.pitch;
  uint64_t max_gap = 0, gap_sum = 0;
  double to_ack = 0, to_load = 0, to_group = 0;
  for (size_t r = 0; r < resumes.size(); r++) {
    const size_t k = resumes[r];
    const TileVisit& a = visits[k - 1];
    const TileVisit& b = visits[k];
    const uint64_t gap = b.first - a.last - 1;
    max_gap = std::max(max_gap, gap);
    gap_sum += gap;
    if (r + 1 < jobs.size() && (index_of(a) != jobs[r].last || index_of(b) != jobs[r + 1].first)) {
      Errors::report("resume %zu: the port goes from tile (%u,%u) to (%u,%u), the model's job %zu "
                     "ends with tile %d and job %zu starts with tile %d",
                     r + 1, a.tx, a.ty, b.tx, b.ty, r, jobs[r].last, r + 1, jobs[r + 1].first);
    }

    // B's loads for this job come after its previous visit. Every store of the jobs before is
    // issued before B's own stores, which follow its last group.
    uint64_t b_before = 0;
    for (size_t n = k - 1; n-- > 0;) {
      if (visits[n].tx == b.tx && visits[n].ty == b.ty) {
        b_before = visits[n].last;
        break;
      }
    }
    const uint64_t key_a = (uint64_t(a.ty) << 16) | a.tx, key_b = (uint64_t(b.ty) << 16) | b.tx;
    unsigned colour_lines = 0, depth_lines = 0;
    uint64_t load_first = kNever;
    for (const ResolveTraffic::Line& line : traffic.loads()) {
      if (line.tile != key_b || line.requested <= b_before || line.requested > b.last) continue;
      (line.addr >= kDepthBase && line.addr < depth_end ? depth_lines : colour_lines)++;
      load_first = std::min(load_first, line.requested);
    }
    uint64_t b_store_first = kNever;
    for (const ResolveTraffic::Line& line : traffic.stores()) {
      if (line.tile == key_b && line.issued > b.first) {
        b_store_first = std::min(b_store_first, line.issued);
      }
    }
    unsigned a_stores = 0;
    uint64_t last_ack = 0;
    for (const ResolveTraffic::Line& line : traffic.stores()) {
      if (line.issued >= b_store_first) continue;
      last_ack = std::max(last_ack, line.done);
      if (line.tile == key_a && line.issued > a.first) a_stores++;
    }
    if (colour_lines != kLinesPer32x32 || depth_lines != kLinesPer32x32 ||
        a_stores != 2 * kLinesPer32x32 || last_ack == kNever) {
      Errors::report("resume %zu: the scene does not reach its case: tile (%u,%u) loads %u colour "
                     "and %u depth lines, tile (%u,%u) stores %u lines, and the stores before "
                     "are %s acknowledged",
                     r + 1, b.tx, b.ty, colour_lines, depth_lines, a.tx, a.ty, a_stores,
                     last_ack == kNever ? "not all" : "all");
      continue;
    }
    const long long ack = (long long)last_ack - (long long)a.last;
    const long long load = (long long)load_first - (long long)last_ack;
    const long long group = (long long)b.first - (long long)load_first;
    to_ack += double(ack);
    to_load += double(load);
    to_group += double(group);
    std::string header = "not timed";
    if (header_reads.size() == jobs.size()) {
      header = strprintf("%lld", (long long)header_reads[r + 1] - (long long)a.last);
    }
    Errors::note("load gap resume %zu: tile (%u,%u) of job %zu to tile (%u,%u) of job %zu, gap "
                 "%llu cycles. From the last group of the job before, its last store response "
                 "comes after %lld cycles, the first load request of the resumed tile %lld later "
                 "and its first group %lld after that. The resumed job's header read comes %s "
                 "cycles after that last group",
                 r + 1, a.tx, a.ty, r, b.tx, b.ty, r + 1, (unsigned long long)gap, ack, load,
                 group, header.c_str());
  }

  const GroupStats& g = run.groups();
  const double cycles = double(g.last_cycle - g.first_cycle + 1);
  const double mean = resumes.empty() ? 0.0 : double(gap_sum) / double(resumes.size());
  const bool met = !resumes.empty() && max_gap <= kTileGapTarget;
  if (!resumes.empty()) {
    const double n = double(resumes.size());
    Errors::note("perf: tile gap at the resume of a partial render, loading colour and depth at "
                 "shader latency %u: means over %zu resumes, the last store response of the job "
                 "before %.1f cycles after its last group, the resumed tile's first load request "
                 "%.1f after that and its first group %.1f after the request",
                 kRasterShaderLatency, resumes.size(), to_ack / n, to_load / n, to_group / n);
  }
  if (inner_worst > 0) {
    const TileVisit& to = visits[inner_worst];
    const size_t job = size_t(std::upper_bound(resumes.begin(), resumes.end(), inner_worst) -
                              resumes.begin());
    Errors::note("perf: tile gap between tiles of one job: at most %llu (to tile (%u,%u) of job "
                 "%zu), mean %.1f over %llu changes (not judged here); %.2f pixels per clock "
                 "over the pass",
                 (unsigned long long)inner_max, to.tx, to.ty, job,
                 inner_changes ? double(inner_sum) / double(inner_changes) : 0.0,
                 (unsigned long long)inner_changes, double(g.pixels) / cycles);
  }
  Errors::note("perf: tile gap at the resume of a partial render, target at most %llu cycles:"
               "\n  colour and depth at shader latency %3u: max %4llu, mean %6.1f over %zu "
               "resumes, %s",
               (unsigned long long)kTileGapTarget, kRasterShaderLatency,
               (unsigned long long)max_gap, mean, resumes.size(), met ? "met" : "missed");
  if (!met) Errors::report("perf: targets missed: tile gap at the resume of a partial render");
}

// The small-tile scene has three layers over 256x256 in 16x16 tiles, 48 raster clocks a tile,
// with one RGBA8 target loaded
constexpr uint16_t kSmallLayers = 3;
constexpr unsigned kLinesPer16x16 = 16;

GroupStats measure_small_gap(Context& c, unsigned memory_latency) {
  EnvConfig config = gap_config(c, kRasterShaderLatency);
  config.axi.latency = memory_latency;
  Env env(c.argc, c.argv, config);
  env.reset(8, true);
  const uint32_t w = kLayerSize, h = kLayerSize;
  dm::PassState pass = rgba8_pass(c.random, 0, w, h);
  pass.tile_size = dm::TILE_16X16;
  load_layers(pass, false);
  TestScene t = opaque_layers(c, "load gap small", pass, kSmallLayers, false);
  SceneRun run(env, t.scene, t.options);
  ResolveTraffic traffic(env);
  run.prepare();
  run_layers(run, traffic, pass, kSmallLayers);
  check_loads_kept(env, t.scene.memory, pass);
  const GroupStats& g = run.groups();

  const size_t tiles = size_t(w / 16) * (h / 16);
  size_t loaded = 0;
  for (const auto& entry : traffic.tiles()) {
    const ResolveTraffic::Tile& tile = entry.second;
    if (tile.loads.size() == kLinesPer16x16 && tile.group_first != kNever) loaded++;
  }
  if (loaded != tiles || traffic.loads().size() != tiles * kLinesPer16x16 ||
      g.tile_changes + 1 < tiles) {
    Errors::report("the scene does not reach its case: %zu of %zu tiles load their %u lines and "
                   "have groups (%zu load lines in all), %llu tile changes",
                   loaded, tiles, kLinesPer16x16, traffic.loads().size(),
                   (unsigned long long)g.tile_changes);
  }

  // Each tile against the tile two before it in its buffer, whose hand-off lets its walk start
  const auto order = traffic.tiles_by_first_group();
  const auto previous = traffic.previous_in_buffer(order);
  std::map<const ResolveTraffic::Tile*, size_t> position;
  for (size_t k = 0; k < order.size(); k++) position[order[k]] = k;
  double after_drain = 0, to_group = 0, after_landed = 0, after_previous = 0, after_store = 0;
  unsigned timed = 0;
  for (size_t k = 0; k < order.size(); k++) {
    if (!previous[k] || order[k]->loads.empty() || previous[k]->stores.empty()) continue;
    const ResolveTraffic::Tile* before = previous[position[previous[k]]];
    if (!before) continue;
    uint64_t load_first = kNever, landed = 0, store_first = kNever;
    for (const size_t n : order[k]->loads) {
      load_first = std::min(load_first, traffic.loads()[n].requested);
      landed = std::max(landed, traffic.loads()[n].done);
    }
    for (const size_t n : previous[k]->stores) {
      store_first = std::min(store_first, traffic.stores()[n].issued);
    }
    const double group = double(order[k]->group_first);
    after_drain += double(load_first) - double(before->group_last);
    to_group += group - double(load_first);
    after_landed += group - double(landed);
    after_previous += group - double(previous[k]->group_last);
    after_store += group - double(store_first);
    timed++;
  }
  const double cycles = double(g.last_cycle - g.first_cycle + 1);
  Errors::note("perf: tile gap on 16x16 tiles loading colour, memory at %u cycles: at most %llu "
               "cycles between non-empty tiles, mean %.1f over %llu changes, %llu above 16; "
               "%.1f cycles a tile, %.2f pixels per clock",
               memory_latency, (unsigned long long)g.max_tile_gap,
               g.tile_changes ? double(g.gap_sum) / double(g.tile_changes) : 0.0,
               (unsigned long long)g.tile_changes, (unsigned long long)g.gaps_over_16,
               cycles / double(tiles), double(g.pixels) / cycles);
  const TilesInFlight flight = tiles_in_flight(traffic);
  Errors::note("perf: tile gap on 16x16 tiles loading colour, memory at %u cycles: tiles in "
               "flight over %u tiles, from the first load request to the last store response at "
               "most %u and %.2f on average, from the first load line landed to the last store "
               "line written at most %u and %.2f on average",
               memory_latency, flight.tiles, flight.max, flight.mean, flight.held_max,
               flight.held_mean);
  if (timed > 0) {
    Errors::note("perf: tile gap on 16x16 tiles loading colour, memory at %u cycles: means over "
                 "%u tiles, the first load request comes %.1f cycles after the last group of the "
                 "tile two before it in its buffer, and the first group %.1f cycles after that "
                 "request and %.1f after the last load beat. The first group comes %.1f cycles "
                 "after the last group of the previous tile of its buffer and %.1f after that "
                 "tile's first store request",
                 memory_latency, timed, after_drain / timed, to_group / timed,
                 after_landed / timed, after_previous / timed, after_store / timed);
  }
  return g;
}

void test_load_gap_small(Context& c) {
  std::string missed;
  std::string summary;
  for (const unsigned latency : {190u, 150u}) {
    const GroupStats g = measure_small_gap(c, latency);
    const double mean = g.tile_changes ? double(g.gap_sum) / double(g.tile_changes) : 0.0;
    const bool met = g.tile_changes > 0 && g.max_tile_gap <= kTileGapTarget;
    summary += strprintf("\n  colour, memory at %3u cycles: max %4llu, mean %6.1f, %s", latency,
                         (unsigned long long)g.max_tile_gap, mean, met ? "met" : "missed");
    if (!met) {
      missed += strprintf("%stile gap on 16x16 tiles with memory at %u cycles",
                          missed.empty() ? "" : ", ", latency);
    }
  }
  Errors::note("perf: tile gap on 16x16 tiles that load, shader latency %u, target at most %llu "
               "cycles:%s",
               kRasterShaderLatency, (unsigned long long)kTileGapTarget, summary.c_str());
  if (!missed.empty()) Errors::report("perf: targets missed: %s", missed.c_str());
}

// Tile loads against the stores and tiles around them

// Lines of the resolve unit's load line RAM
constexpr uint64_t kLoadLines = 192;

uint64_t first_issued(const ResolveTraffic& traffic, const std::vector<size_t>& lines,
                      bool load) {
  uint64_t first = kNever;
  for (const size_t k : lines) {
    first = std::min(first, (load ? traffic.loads() : traffic.stores())[k].issued);
  }
  return first;
}

uint64_t last_issued(const ResolveTraffic& traffic, const std::vector<size_t>& lines) {
  uint64_t last = 0;
  for (const size_t k : lines) last = std::max(last, traffic.stores()[k].issued);
  return last;
}

void test_load_ahead(Context& c) {
  EnvConfig config = gap_config(c, kRasterShaderLatency);
  config.axi.latency = 190;
  LayerScene layers(
      c, config, "load ahead", [](dm::PassState& pass) { load_layers(pass, true); },
      [](dm::DrawState& state) { keep_loaded(state, true); });
  SceneRun run(layers.env, layers.test.scene, layers.test.options);
  ResolveTraffic traffic(layers.env);
  run_recorded(run, traffic);
  check_loads_kept(layers.env, layers.test.scene.memory, layers.pass);

  // Tiles whose first load read comes before the last store request of the buffer's previous
  // tile, and before its last group
  const auto order = traffic.tiles_by_first_group();
  const auto previous = traffic.previous_in_buffer(order);
  unsigned followers = 0, before_store = 0, before_group = 0;
  double lead = 0;
  for (size_t k = 0; k < order.size(); k++) {
    if (!previous[k] || order[k]->loads.empty() || previous[k]->stores.empty()) continue;
    followers++;
    const uint64_t load = first_issued(traffic, order[k]->loads, true);
    const uint64_t store = last_issued(traffic, previous[k]->stores);
    if (load < store) {
      before_store++;
      lead += double(store - load);
    }
    if (load < previous[k]->group_last) before_group++;
  }
  const GroupStats& g = run.groups();
  Errors::note("load ahead: of %u tiles after another in their buffer, %u read their first load "
               "line before the last store request of that tile (by %.1f cycles on average) and "
               "%u before its last group; tile gap at most %llu, mean %.1f (not judged here)",
               followers, before_store, before_store ? lead / before_store : 0.0, before_group,
               (unsigned long long)g.max_tile_gap,
               g.tile_changes ? double(g.gap_sum) / double(g.tile_changes) : 0.0);
  if (before_store == 0) {
    Errors::report("the scene does not reach its case: no tile reads its load before the "
                   "previous tile of its buffer has finished storing");
  }
}

// Lines landed while the store of their block pair in the buffer's previous tile was not yet
// written, at the worst cycle. This stands in for the load line RAM's contents, and counts high
// by the pairs that the store has read out but not yet written.
uint64_t peak_waiting_lines(const ResolveTraffic& traffic, uint64_t* at) {
  const auto order = traffic.tiles_by_first_group();
  const auto previous = traffic.previous_in_buffer(order);
  std::vector<std::pair<uint64_t, int>> events;
  for (size_t k = 0; k < order.size(); k++) {
    if (!previous[k]) continue;
    for (const size_t n : order[k]->loads) {
      const ResolveTraffic::Line& line = traffic.loads()[n];
      if (line.done == kNever) continue;
      const uint64_t written = traffic.pair_written(*previous[k], line.pair);
      if (written <= line.done) continue;
      events.push_back({line.done, 1});
      if (written != kNever) events.push_back({written, -1});
    }
  }
  std::sort(events.begin(), events.end());
  uint64_t peak = 0;
  int64_t waiting = 0;
  for (const auto& event : events) {
    waiting += event.second;
    if (uint64_t(waiting) > peak) {
      peak = uint64_t(waiting);
      *at = event.first;
    }
  }
  return peak;
}

void test_load_slow_write(Context& c) {
  EnvConfig config = gap_config(c, kRasterShaderLatency);
  config.axi.write_stall_period = 4000;
  config.axi.write_stall = 1500 + c.random.below(1000);
  LayerScene layers(
      c, config, "load slow write", [](dm::PassState& pass) { load_layers(pass, true); },
      [](dm::DrawState& state) { keep_loaded(state, true); });
  SceneRun run(layers.env, layers.test.scene, layers.test.options);
  ResolveTraffic traffic(layers.env);
  run_recorded(run, traffic);
  check_loads_kept(layers.env, layers.test.scene.memory, layers.pass);

  uint64_t at = 0;
  const uint64_t peak = peak_waiting_lines(traffic, &at);
  Errors::note("load slow write: W and B stall for %u of every %u cycles; at most %llu load lines "
               "landed ahead of the writes of their pairs in the previous tile of the buffer "
               "(cycle %llu), the line RAM holds %llu",
               config.axi.write_stall, config.axi.write_stall_period, (unsigned long long)peak,
               (unsigned long long)at, (unsigned long long)kLoadLines);
  if (peak < kLoadLines) {
    Errors::report("the scene does not reach its case: the load line RAM never fills behind a "
                   "stalled store");
  }
}

// A line's first read after its store must follow the store's B response, and every store
// issued before that store must have its response as well, because the job that reads the line
// comes after the job that stored it
void check_load_after_store(const ResolveTraffic& traffic, uint64_t* reloaded) {
  const auto& stores = traffic.stores();
  std::vector<uint64_t> acknowledged(stores.size());
  std::map<uint64_t, std::vector<size_t>> stores_of_line;
  uint64_t latest = 0;
  for (size_t k = 0; k < stores.size(); k++) {
    latest = stores[k].done == kNever ? kNever : std::max(latest, stores[k].done);
    acknowledged[k] = latest;
    stores_of_line[stores[k].addr].push_back(k);
  }
  uint64_t line_margin = kNever, job_margin = kNever;
  unsigned errors = 0;
  *reloaded = 0;
  for (const ResolveTraffic::Line& load : traffic.loads()) {
    const auto found = stores_of_line.find(load.addr);
    if (found == stores_of_line.end()) continue;
    size_t store = stores.size();
    for (const size_t k : found->second) {
      if (stores[k].issued < load.requested) store = k;
    }
    if (store == stores.size()) continue;
    (*reloaded)++;
    const ResolveTraffic::Line& stored = stores[store];
    if (stored.done == kNever || stored.done >= load.requested) {
      if (++errors <= 5) {
        Errors::report("load of line 0x%010llx requested at cycle %llu, before the B response "
                       "of its store (AW at %llu, B at %lld)",
                       (unsigned long long)load.addr, (unsigned long long)load.requested,
                       (unsigned long long)stored.issued,
                       stored.done == kNever ? -1ll : (long long)stored.done);
      }
      continue;
    }
    if (acknowledged[store] >= load.requested) {
      size_t late = 0;
      while (stores[late].done != kNever && stores[late].done < load.requested) late++;
      if (++errors <= 5) {
        Errors::report("load of line 0x%010llx requested at cycle %llu while the store of line "
                       "0x%010llx, issued before the load's own store, has no B response yet "
                       "(AW at %llu, B at %lld)",
                       (unsigned long long)load.addr, (unsigned long long)load.requested,
                       (unsigned long long)stores[late].addr,
                       (unsigned long long)stores[late].issued,
                       stores[late].done == kNever ? -1ll : (long long)stores[late].done);
      }
      continue;
    }
    line_margin = std::min(line_margin, load.requested - stored.done);
    job_margin = std::min(job_margin, load.requested - acknowledged[store]);
  }
  Errors::note("%llu load lines read after a store of that line; closest cycles from the B "
               "response to the read request: %lld for the line's own store, %lld for every "
               "earlier store",
               (unsigned long long)*reloaded, line_margin == kNever ? -1ll : (long long)line_margin,
               job_margin == kNever ? -1ll : (long long)job_margin);
}

void test_load_job_boundary(Context& c) {
  c.config.axi.write_stall_period = 3000;
  c.config.axi.write_stall = 400 + c.random.below(800);
  Env env(c.argc, c.argv, c.config);
  env.reset(8, true);
  TestScene t = scene_load_job_boundary(c.random);
  SceneRun run(env, t.scene, t.options);
  ResolveTraffic traffic(env);
  run_recorded(run, traffic);
  expect_counter(run, dm::CNT_PARTIAL, 2, "partial renders");
  uint64_t reloaded = 0;
  check_load_after_store(traffic, &reloaded);
  if (reloaded == 0) {
    Errors::report("the scene does not reach its case: no line is loaded after a store of it");
  }
}

void test_load_sizes(Context& c) {
  Env env(c.argc, c.argv, c.config);
  env.reset(8, true);
  TestScene t = scene_load_sizes(c.random);
  SceneRun run(env, t.scene, t.options);
  ResolveTraffic traffic(env);
  run_recorded(run, traffic);

  // Consecutive tiles of one buffer with different sizes, by the group stream
  const auto order = traffic.tiles_by_first_group();
  const auto previous = traffic.previous_in_buffer(order);
  unsigned to_smaller = 0, to_larger = 0;
  for (size_t k = 0; k < order.size(); k++) {
    if (!previous[k] || previous[k]->tile_size == order[k]->tile_size) continue;
    if (order[k]->loads.empty()) continue;
    const bool smaller = order[k]->tile_size > previous[k]->tile_size;
    (smaller ? to_smaller : to_larger)++;
    const uint64_t load = first_issued(traffic, order[k]->loads, true);
    const uint64_t store = last_issued(traffic, previous[k]->stores);
    Errors::note("buffer %d: tile size %u after %u, first load read %lld cycles after the last "
                 "store request of the tile before, first group %llu cycles after its last group",
                 order[k]->buffer, order[k]->tile_size, previous[k]->tile_size,
                 (long long)load - (long long)store,
                 (unsigned long long)(order[k]->group_first - previous[k]->group_last));
  }
  if (to_smaller == 0 || to_larger == 0) {
    Errors::report("the scene does not reach its case: %u loaded tiles follow a larger tile and "
                   "%u a smaller one in their buffer",
                   to_smaller, to_larger);
  }
}

// Reset together with the memory, vertex source and shader while tiles load: with reads in
// flight, then with load lines landed behind a stalled store. A full loaded frame follows.
void test_reset_load(Context& c) {
  Env env(c.argc, c.argv, c.config);
  for (unsigned round = 0; round < 2; round++) {
    env.reset(8, true);
    dm::PassState pass;
    TestScene first = layer_scene(
        c, "interrupted load", &pass, [](dm::PassState& p) { load_layers(p, true); },
        [](dm::DrawState& state) { keep_loaded(state, true); });
    auto interrupted = std::make_unique<SceneRun>(env, first.scene, first.options);
    auto traffic = std::make_unique<ResolveTraffic>(env);
    interrupted->prepare();
    traffic->add_pass(0, pass, {1, 2, 3, 4});
    const unsigned period = 4000, stall = 3000;
    if (round == 1) {
      env.axi.config().write_stall_period = period;
      env.axi.config().write_stall = stall;
    }
    interrupted->start();
    traffic->attach();

    const uint64_t landed = 64 * (1 + c.random.below(24));
    uint64_t landed_in_stall = 0, stall_start = kNever;
    env.wait_until(
        [&] {
          if (traffic->loads_landed() < landed) return false;
          if (round == 0) return traffic->loads_in_flight() >= 8;
          const uint64_t phase = env.cycle() % period;
          if (phase == 0) stall_start = traffic->loads_landed();
          if (stall_start == kNever) return false;
          landed_in_stall = traffic->loads_landed() - stall_start;
          return phase > stall / 2 && phase < stall && landed_in_stall >= 32;
        },
        400000, "loads before the reset");
    const size_t in_flight = traffic->loads_in_flight();
    Errors::note("reset together with %zu load reads in flight, %llu load lines landed, %llu of "
                 "them while the write path stalled, %zu AXI transactions and %zu groups in "
                 "flight",
                 in_flight, (unsigned long long)traffic->loads_landed(),
                 (unsigned long long)landed_in_stall, env.axi.in_flight(), env.shader.pending());
    if (round == 0 && in_flight == 0) {
      Errors::report("the scene does not reach its case: no load read in flight at the reset");
    }
    if (round == 1 && landed_in_stall < 32) {
      Errors::report("the scene does not reach its case: no load line landed behind the "
                     "stalled store before the reset");
    }
    traffic.reset();
    interrupted.reset();
    env.axi.config().write_stall_period = 0;
    env.axi.config().write_stall = 0;
    const uint64_t hold = 3 + c.random.below(5);
    dm::PassState next_pass;
    TestScene next = layer_scene(
        c, "frame after reset", &next_pass, [](dm::PassState& p) { load_layers(p, true); },
        [](dm::DrawState& state) { keep_loaded(state, true); });
    run_after_reset(env, true, hold, next, [&](SceneRun& run) {
      expect_traffic(run);
      check_loads_kept(env, next.scene.memory, next_pass);
    });
    if (Errors::count()) break;
  }
}

// Loads and stores at job and pass boundaries, line by line

// One load or store of a line, in the order in which the jobs make them by the decision tables
// of the specification. A load is a tile load or a streamed resolve read.
struct LineStep {
  unsigned job = 0;  // counted over the passes of the scene
  bool load = false;
  bool streamed = false;
};

struct SurfaceLayout {
  uint64_t base = 0;
  uint64_t row = 0;  // bytes from one pixel row to the next
  uint32_t pixel = 0;
};

// Steps of one kind that follow a store of an earlier job, and how many of them belong to a job
// whose first header line had landed before that store's B response
struct OrderCase {
  unsigned steps = 0;
  unsigned in_flight = 0;
};

struct PassCases {
  OrderCase resumed_loads;   // after a store of an earlier job of the pass
  OrderCase streamed_reads;  // the same, by a streamed resolve
  OrderCase pass_loads;      // after a store of an earlier pass
  OrderCase pass_stores;     // after a store of an earlier pass, with no load between
  unsigned fresh_stores = 0;  // first stores of a line by a job that resumes a pass
};

class LineOrder {
 public:
  explicit LineOrder(const dm::RunResult& expected);
  ~LineOrder();
  // Times the first header line of every job; call after ResolveTraffic::attach
  void attach(Env& env);
  // Every line's loads and stores against its steps
  void check(const ResolveTraffic& traffic);
  const PassCases& cases(unsigned pass) const { return cases_[pass]; }

 private:
  struct Job {
    unsigned pass = 0;
    unsigned number = 0;  // within the pass
  };

  void add(unsigned job, const SurfaceLayout& surface, const dm::PassState& pass, uint32_t tx,
           uint32_t ty, bool load, bool streamed);

  Env* env_ = nullptr;
  std::vector<Job> jobs_;
  std::vector<PassCases> cases_;
  std::map<uint64_t, std::vector<LineStep>> steps_;
  std::map<uint64_t, unsigned> pass_of_ring_;
  std::map<uint32_t, unsigned> header_read_;  // pass by port << 11 | AXI ID
  std::vector<std::vector<uint64_t>> header_landed_;
};

LineOrder::LineOrder(const dm::RunResult& expected) {
  cases_.resize(expected.passes.size());
  header_landed_.resize(expected.passes.size());
  for (unsigned p = 0; p < expected.passes.size(); p++) {
    const dm::PassResult& result = expected.passes[p];
    if (!result.valid) {
      Errors::report("line order: pass %u is refused by the model, so its steps are unknown", p);
      continue;
    }
    const dm::PassState& pass = result.state;
    pass_of_ring_[pass.ring_base] = p;
    uint32_t tile_w = 32, tile_h = 32;
    tile_extent(pass.tile_size, &tile_w, &tile_h);
    const uint32_t per_bin_x = 32 / tile_w, per_bin_y = 32 / tile_h;
    const uint32_t tiles_x = (pass.width + tile_w - 1) / tile_w;
    const uint32_t tiles_y = (pass.height + tile_h - 1) / tile_h;
    std::set<uint32_t> touched;
    for (unsigned k = 0; k < result.jobs.size(); k++) {
      const dm::JobLists& job = result.jobs[k];
      const unsigned g = unsigned(jobs_.size());
      jobs_.push_back({p, k});
      std::set<uint32_t> listed;
      for (const dm::BinList& bin : job.bins) {
        if (bin.header.entry_count == 0) continue;
        for (uint32_t j = 0; j < per_bin_y; j++) {
          for (uint32_t i = 0; i < per_bin_x; i++) {
            const uint32_t tx = bin.bx * per_bin_x + i, ty = bin.by * per_bin_y + j;
            if (tx < tiles_x && ty < tiles_y) listed.insert((ty << 16) | tx);
          }
        }
      }

      for (uint32_t ty = 0; ty < tiles_y; ty++) {
        for (uint32_t tx = 0; tx < tiles_x; tx++) {
          const uint32_t key = (ty << 16) | tx;
          const bool rendered = listed.count(key) != 0, was_touched = touched.count(key) != 0;
          const bool last = !job.partial;

          // Colour targets
          for (const dm::TargetConfig& target : pass.target) {
            if (!target.enable) continue;
            const uint32_t bytes = dm::format_bytes(target.format);
            const SurfaceLayout single{target.base, target.pitch, bytes};
            const SurfaceLayout samples{target.ms_base, 4ull * target.pitch, 4 * bytes};
            const SurfaceLayout& kept = pass.msaa4 ? samples : single;
            const bool resolves = pass.msaa4 && (target.store_op == dm::STORE_RESOLVE ||
                                                 target.store_op == dm::STORE_BOTH);
            auto store_op = [&](bool streamed) {
              if (target.store_op == dm::STORE_RESOLVE || target.store_op == dm::STORE_BOTH) {
                add(g, single, pass, tx, ty, false, streamed);
              }
              if (target.store_op == dm::STORE_SAMPLES ||
                  (target.store_op == dm::STORE_BOTH && pass.msaa4)) {
                add(g, kept, pass, tx, ty, false, streamed);
              }
            };
            if (rendered) {
              if (was_touched || target.load_op == dm::LOAD_LOAD) {
                add(g, kept, pass, tx, ty, true, false);
              }
              if (!last) {
                add(g, kept, pass, tx, ty, false, false);
              } else {
                store_op(false);
              }
            } else if (last && (was_touched || target.load_op == dm::LOAD_LOAD)) {
              if (resolves) {
                add(g, samples, pass, tx, ty, true, true);
                add(g, single, pass, tx, ty, false, true);
              }
            } else if (last && target.load_op == dm::LOAD_CLEAR) {
              store_op(true);
            }
          }

          // Depth and stencil
          const dm::DepthConfig& depth = pass.depth;
          if (!depth.enable) continue;
          const SurfaceLayout surface = pass.msaa4
                                            ? SurfaceLayout{depth.ms_base, 4ull * depth.pitch, 16}
                                            : SurfaceLayout{depth.base, depth.pitch, 4};
          const bool stored = !last || depth.store_op == dm::DEPTH_STORE_STORE;
          if (rendered) {
            if (was_touched || depth.load_op == dm::LOAD_LOAD) {
              add(g, surface, pass, tx, ty, true, false);
            }
            if (stored) add(g, surface, pass, tx, ty, false, false);
          } else if (last && !was_touched && depth.load_op == dm::LOAD_CLEAR && stored) {
            add(g, surface, pass, tx, ty, false, true);
          }
        }
      }
      touched.insert(listed.begin(), listed.end());
    }
  }
}

LineOrder::~LineOrder() {
  if (env_) env_->axi.on_address = nullptr;
}

void LineOrder::add(unsigned job, const SurfaceLayout& surface, const dm::PassState& pass,
                    uint32_t tx, uint32_t ty, bool load, bool streamed) {
  uint32_t tile_w = 32, tile_h = 32;
  tile_extent(pass.tile_size, &tile_w, &tile_h);
  const uint32_t x0 = tx * tile_w, x1 = std::min(x0 + tile_w, pass.width);
  const uint32_t y0 = ty * tile_h, y1 = std::min(y0 + tile_h, pass.height);
  for (uint32_t y = y0; y < y1; y++) {
    const uint64_t row = surface.base + y * surface.row;
    const uint64_t first = (row + uint64_t(x0) * surface.pixel) / 64;
    const uint64_t last = (row + uint64_t(x1) * surface.pixel - 1) / 64;
    for (uint64_t line = first; line <= last; line++) {
      steps_[line * 64].push_back({job, load, streamed});
    }
  }
}

void LineOrder::attach(Env& env) {
  env_ = &env;
  env.axi.on_address = [this](const AxiEvent& e) {
    if (e.write || e.client != dm::CLIENT_FETCH) return;
    const auto found = pass_of_ring_.find(e.addr);
    if (found == pass_of_ring_.end()) return;
    header_read_[(e.port << 11) | (uint32_t(e.client) << 8) | e.tag] = found->second;
  };
  auto inner = env.on_cycle;
  env.on_cycle = [this, inner] {
    if (inner) inner();
    for (unsigned p = 0; p < kAxiPorts; p++) {
      const AxiSubordinatePins& in = env_->axi_in[p];
      if (!in.rvalid || !env_->axi_out[p].rready || !in.rlast) continue;
      const auto found = header_read_.find((p << 11) | in.rid);
      if (found == header_read_.end()) continue;
      header_landed_[found->second].push_back(env_->cycle());
      header_read_.erase(found);
    }
  };
}

void LineOrder::check(const ResolveTraffic& traffic) {
  using Line = ResolveTraffic::Line;
  std::map<uint64_t, std::vector<const Line*>> loads, stores;
  for (const Line& line : traffic.loads()) loads[line.addr].push_back(&line);
  for (const Line& line : traffic.stores()) stores[line.addr].push_back(&line);
  auto by_request = [](const Line* a, const Line* b) { return a->requested < b->requested; };
  for (auto& entry : loads) std::sort(entry.second.begin(), entry.second.end(), by_request);
  for (auto& entry : stores) std::sort(entry.second.begin(), entry.second.end(), by_request);

  // A job's commands reach the resolve unit only after its headers have landed
  std::vector<uint64_t> landed(jobs_.size(), kNever);
  for (unsigned g = 0; g < jobs_.size(); g++) {
    const std::vector<uint64_t>& times = header_landed_[jobs_[g].pass];
    if (jobs_[g].number < times.size()) landed[g] = times[jobs_[g].number];
  }
  for (unsigned p = 0; p < header_landed_.size(); p++) {
    unsigned jobs = 0;
    for (const Job& job : jobs_) jobs += job.pass == p ? 1 : 0;
    if (header_landed_[p].size() != jobs) {
      Errors::report("line order: %zu reads of the first header line of pass %u landed, the "
                     "model renders the pass in %u jobs",
                     header_landed_[p].size(), p, jobs);
    }
  }

  unsigned errors = 0;
  auto fail = [&errors](const std::string& message) {
    if (++errors <= 8) Errors::report("line order: %s", message.c_str());
  };
  auto cycle = [](uint64_t value) { return value == kNever ? -1ll : (long long)value; };
  for (const auto& entry : loads) {
    if (!steps_.count(entry.first)) {
      fail(strprintf("line 0x%010llx is read %zu times, and no job loads it",
                     (unsigned long long)entry.first, entry.second.size()));
    }
  }
  for (const auto& entry : stores) {
    if (!steps_.count(entry.first)) {
      fail(strprintf("line 0x%010llx is written %zu times, and no job stores it",
                     (unsigned long long)entry.first, entry.second.size()));
    }
  }

  unsigned lines = 0;
  for (const auto& entry : steps_) {
    const uint64_t addr = entry.first;
    const std::vector<LineStep>& steps = entry.second;
    const size_t want_loads = size_t(std::count_if(steps.begin(), steps.end(),
                                                   [](const LineStep& s) { return s.load; }));
    const std::vector<const Line*>& seen_loads = loads[addr];
    const std::vector<const Line*>& seen_stores = stores[addr];
    if (seen_loads.size() != want_loads || seen_stores.size() != steps.size() - want_loads) {
      fail(strprintf("line 0x%010llx is read %zu and written %zu times, the jobs load it %zu and "
                     "store it %zu times",
                     (unsigned long long)addr, seen_loads.size(), seen_stores.size(), want_loads,
                     steps.size() - want_loads));
      continue;
    }
    lines++;

    size_t next_load = 0, next_store = 0;
    const Line* last_store = nullptr;
    const Line* last_load = nullptr;
    unsigned store_job = 0, load_job = 0;
    for (const LineStep& step : steps) {
      const Job& job = jobs_[step.job];
      const Line& line = step.load ? *seen_loads[next_load++] : *seen_stores[next_store++];
      const char* what = step.load ? "read" : "write";
      if (last_store && (last_store->done == kNever || last_store->done >= line.requested)) {
        fail(strprintf("line 0x%010llx: the %s of pass %u job %u is requested at cycle %llu, "
                       "and the store of job %u before it has its B response at %lld (AW at %lld)",
                       (unsigned long long)addr, what, job.pass, job.number,
                       (unsigned long long)line.requested, jobs_[store_job].number,
                       cycle(last_store->done), cycle(last_store->issued)));
      }
      if (!step.load && last_load && load_job == step.job &&
          (last_load->done == kNever || last_load->done >= line.requested)) {
        fail(strprintf("line 0x%010llx: the store of pass %u job %u is requested at cycle %llu, "
                       "before its own load has landed (%lld)",
                       (unsigned long long)addr, job.pass, job.number,
                       (unsigned long long)line.requested, cycle(last_load->done)));
      }

      PassCases& cases = cases_[job.pass];
      const bool after_store = last_store && store_job != step.job;
      const bool same_pass = after_store && jobs_[store_job].pass == job.pass;
      OrderCase* counted = nullptr;
      if (step.load && after_store) {
        counted = !same_pass ? &cases.pass_loads
                             : (step.streamed ? &cases.streamed_reads : &cases.resumed_loads);
      } else if (!step.load && after_store && !same_pass && !(last_load && load_job == step.job)) {
        counted = &cases.pass_stores;
      } else if (!step.load && !last_store && !last_load && job.number > 0) {
        cases.fresh_stores++;
      }
      if (counted) {
        counted->steps++;
        if (landed[step.job] < last_store->done) counted->in_flight++;
      }
      if (step.load) {
        last_load = &line;
        load_job = step.job;
      } else {
        last_store = &line;
        store_job = step.job;
      }
    }
  }
  if (errors > 8) Errors::report("line order: %u more failures", errors - 8);

  Errors::note("line order: %u lines checked against %zu jobs", lines, jobs_.size());
  for (unsigned p = 0; p < cases_.size(); p++) {
    const PassCases& c = cases_[p];
    Errors::note("line order, pass %u: loads after a store of the pass %u (%u with their job's "
                 "headers landed before that store's B), streamed resolve reads %u (%u), loads "
                 "after a store of an earlier pass %u (%u), stores after one without a load %u "
                 "(%u), first stores in a resumed job %u",
                 p, c.resumed_loads.steps, c.resumed_loads.in_flight, c.streamed_reads.steps,
                 c.streamed_reads.in_flight, c.pass_loads.steps, c.pass_loads.in_flight,
                 c.pass_stores.steps, c.pass_stores.in_flight, c.fresh_stores);
  }
}

// The memory of these scenes answers at the latest latency that the load line RAM is sized for
constexpr unsigned kOrderMemoryLatency = 190;

using OrderJudge =
    std::function<void(const SceneRun&, const LineOrder&, const ResolveTraffic&)>;
// Chains further hooks onto the environment once the scene has started
using OrderSetup = std::function<void(Env&, const dm::RunResult&)>;

void run_ordered(Context& c, const TestScene& t, const OrderJudge& judge,
                 const OrderSetup& setup = nullptr) {
  c.config.axi.latency = kOrderMemoryLatency;
  Env env(c.argc, c.argv, c.config);
  env.reset(8, true);
  SceneRun run(env, t.scene, t.options);
  ResolveTraffic traffic(env);
  run.prepare();
  std::map<unsigned, std::vector<uint16_t>> draws;
  for (const dm::TriangleResult& triangle : run.expected().triangles) {
    draws[triangle.id.pass].push_back(triangle.id.draw_id);
  }
  for (size_t n = 0; n < run.expected().passes.size(); n++) {
    traffic.add_pass(unsigned(n), run.expected().passes[n].state, draws[unsigned(n)]);
  }
  LineOrder order(run.expected());
  run.start();
  traffic.attach();
  order.attach(env);
  if (setup) setup(env, run.expected());
  run.run_to_idle();
  run.check();
  print_stats(run);
  expect_traffic(run);
  order.check(traffic);
  judge(run, order, traffic);
}

void expect_case(const OrderCase& seen, unsigned pass, const char* what) {
  if (seen.in_flight == 0) {
    Errors::report("the scene does not reach its case: pass %u has %u %s, none of them by a job "
                   "whose headers landed before the store it follows was acknowledged",
                   pass, seen.steps, what);
  }
}

void test_order_resume_small(Context& c) {
  const OrderJudge judge = [](const SceneRun& run, const LineOrder& order, const ResolveTraffic&) {
    expect_counter(run, dm::CNT_PARTIAL, 4, "partial renders");
    for (unsigned pass = 0; pass < 2; pass++) {
      expect_case(order.cases(pass).resumed_loads, pass, "loads after a store of the pass");
    }
  };
  run_ordered(c, scene_resume_small(c.random), judge);
}

void test_order_untouched(Context& c) {
  const OrderJudge judge = [](const SceneRun& run, const LineOrder& order, const ResolveTraffic&) {
    expect_counter(run, dm::CNT_PARTIAL, 2, "partial renders");
    if (order.cases(0).fresh_stores == 0 || order.cases(0).resumed_loads.steps == 0) {
      Errors::report("the scene does not reach its case: the resumed jobs store %u lines that no "
                     "job of the pass stored before and load %u that one did",
                     order.cases(0).fresh_stores, order.cases(0).resumed_loads.steps);
    }
    expect_case(order.cases(1).pass_stores, 1, "stores after a store of the pass before");
  };
  run_ordered(c, scene_resume_untouched(c.random), judge);
}

void test_order_pass_sizes(Context& c) {
  const OrderJudge judge = [](const SceneRun&, const LineOrder& order, const ResolveTraffic&) {
    expect_case(order.cases(1).pass_loads, 1, "loads after a store of the pass before");
  };
  run_ordered(c, scene_pass_sizes(c.random), judge);
}

// The slow write path keeps the 512 sample lines of each stored tile in flight for longer. The
// scene runs with an RGBA8 and then an RGBA16F target.
void test_order_resume_msaa(Context& c) {
  c.config.axi.write_stall_period = 3000;
  c.config.axi.write_stall = 400 + c.random.below(800);
  const OrderJudge judge = [](const SceneRun& run, const LineOrder& order, const ResolveTraffic&) {
    expect_counter(run, dm::CNT_PARTIAL, 1, "partial renders");
    expect_case(order.cases(0).streamed_reads, 0, "streamed resolve reads after a store");
    if (order.cases(0).resumed_loads.steps == 0) {
      Errors::report("the scene does not reach its case: no tile of the second job loads");
    }
    expect_case(order.cases(1).pass_loads, 1, "loads after a store of the pass before");
  };
  for (const uint8_t format : {dm::FMT_RGBA8, dm::FMT_RGBA16F}) {
    run_ordered(c, scene_resume_msaa(c.random, format), judge);
    if (Errors::count()) break;
  }
}

// Most tiles whose stores had writes without a B response at one time
unsigned peak_storing_tiles(const ResolveTraffic& traffic) {
  std::vector<std::tuple<uint64_t, int, uint64_t>> events;
  for (const ResolveTraffic::Line& line : traffic.stores()) {
    if (line.tile == kNever || line.done == kNever) continue;
    events.emplace_back(line.issued, 1, line.tile);
    events.emplace_back(line.done, -1, line.tile);
  }
  std::sort(events.begin(), events.end());
  std::map<uint64_t, int> writes;
  unsigned storing = 0, peak = 0;
  for (const auto& event : events) {
    int& count = writes[std::get<2>(event)];
    if (count == 0) storing++;
    count += std::get<1>(event);
    if (count == 0) storing--;
    peak = std::max(peak, storing);
  }
  return peak;
}

// As many tiles with store writes in flight as the order table has entries, so that the table is
// filled by stores alone. One-line tiles of the 512x1 pass keep many stores short.
constexpr unsigned kOrderEntries = 24;

// Write path stalls from the first header read of every resumed job
struct HeaderStalls {
  unsigned first = 0;
  unsigned gap = 0;
  unsigned second = 0;
};

// W and B stall from the first header read of every resumed job, so that its headers land while
// the last stores of the job before it wait for their responses. We do not stall on a fixed period
// because, with eight slots, the earlier job's stores and the list writes of the resumed job are
// then answered at the end of the same stall, before the resumed job's headers are read.
//
// The first stall only lets a few stores past AW. When it ends, the stores written before it are
// answered at once and free their entries, while the held ones are written. The gap is shorter
// than the write latency, so none of these is answered before the second stall, and the commands
// taken into the freed entries load and reach AW behind it.
void stall_at_headers(Env& env, const dm::RunResult& expected, const HeaderStalls& stalls) {
  const uint64_t ring = expected.passes[0].state.ring_base;
  auto first_read = std::make_shared<uint64_t>(kNever);
  auto header_reads = std::make_shared<unsigned>(0);
  auto inner_address = env.axi.on_address;
  env.axi.on_address = [=](const AxiEvent& e) {
    if (inner_address) inner_address(e);
    if (e.write || e.client != dm::CLIENT_FETCH || e.addr != ring) return;
    if (++*header_reads > 1) *first_read = e.cycle;
  };

  // A period of one with one stalled cycle holds the whole write path
  auto inner_cycle = env.on_cycle;
  env.on_cycle = [=, &env] {
    if (inner_cycle) inner_cycle();
    bool stalled = false;
    if (*first_read != kNever) {
      const uint64_t since = env.cycle() - *first_read;
      const uint64_t reopened = stalls.first + stalls.gap;
      stalled = since < stalls.first || (since >= reopened && since < reopened + stalls.second);
    }
    env.axi.config().write_stall_period = stalled ? 1 : 0;
    env.axi.config().write_stall = stalled ? 1 : 0;
  };
}

void test_order_small_tiles(Context& c) {
  HeaderStalls stalls;
  stalls.first = 1500 + c.random.below(1000);
  stalls.gap = 60 + c.random.below(40);
  stalls.second = 900 + c.random.below(300);
  const OrderJudge judge = [stalls](const SceneRun& run, const LineOrder& order,
                                    const ResolveTraffic& traffic) {
    expect_counter(run, dm::CNT_PARTIAL, 2, "partial renders");
    expect_case(order.cases(0).resumed_loads, 0, "loads after a store of the pass");
    const unsigned peak = peak_storing_tiles(traffic);
    Errors::note("order small tiles: W and B stall for %u cycles from the header read of each "
                 "resumed job and again for %u cycles %u cycles later; at most %u tiles had store "
                 "writes without a response at one time",
                 stalls.first, stalls.second, stalls.gap, peak);
    if (peak < kOrderEntries) {
      Errors::report("the scene does not reach its case: at most %u tiles had writes in flight "
                     "at one time, the %u entries of the order table were planned",
                     peak, kOrderEntries);
    }
  };
  const OrderSetup setup = [stalls](Env& env, const dm::RunResult& expected) {
    stall_at_headers(env, expected, stalls);
  };
  run_ordered(c, scene_resume_small_tiles(c.random), judge, setup);
}

// Random runs

void test_random(Context& c, unsigned size, unsigned scenes) {
  // The watchdog counts over the whole run, and a large random scene can take 800,000 cycles
  c.config.cycle_budget = std::max<uint64_t>(c.config.cycle_budget, uint64_t{scenes} * 1000000);
  Env env(c.argc, c.argv, c.config);
  for (unsigned k = 0; k < scenes; k++) {
    env.reset(8, true);
    TestScene t = scene_random(c.random, size);
    SceneRun run(env, t.scene, t.options);
    run.run();
    print_stats(run);
    expect_traffic(run);
    if (Errors::count()) break;
  }
}

// Tests with several scenes draw them from a generator of their own
Random independent_random(Context& c) { return Random(c.random.next()); }

// Every tile size, single-sample and 4x, with two to four targets where the tile holds them,
// the first target and depth loaded and the other targets loaded, cleared or left
void test_tile_targets(Context& c) {
  Random random = independent_random(c);
  Env env(c.argc, c.argv, c.config);
  for (uint8_t size = dm::TILE_32X32; size <= dm::TILE_16X16; size++) {
    for (int msaa4 = 0; msaa4 < 2; msaa4++) {
      RandomShape shape;
      shape.tile_size = size;
      shape.msaa4 = msaa4;
      shape.targets = 2 + random.below(3);
      shape.load = true;
      env.reset(8, true);
      TestScene t = scene_random(random, 0, shape);
      SceneRun run(env, t.scene, t.options);
      run.prepare();
      for (const dm::PassResult& pass : run.expected().passes) {
        std::string loads;
        for (const dm::TargetConfig& target : pass.state.target) {
          if (target.enable) loads += strprintf(" %u", target.load_op);
        }
        Errors::note("pass of tile size %u, %s, target load operations%s, valid %u",
                     pass.state.tile_size, pass.state.msaa4 ? "4x" : "1x", loads.c_str(),
                     pass.valid ? 1 : 0);
        if (!pass.valid) Errors::report("the model refuses a pass of the scene");
      }
      run.run();
      print_stats(run);
      expect_traffic(run);
      if (Errors::count()) return;
    }
  }
}

// Groups in the first block of every tile come back from the shader long after the rest, and
// the others youngest first, so that the next tile of a buffer is ready to draw into block 0
// while the store of that buffer's previous tile still waits for it
constexpr unsigned kFirstBlockHold = 600;

void test_handoff(Context& c) {
  c.config.shader.youngest_first = true;
  Random random = independent_random(c);
  Env env(c.argc, c.argv, c.config);
  for (uint8_t size = dm::TILE_32X32; size <= dm::TILE_16X16; size++) {
    env.reset(8, true);
    TestScene t = scene_handoff(random, size);
    uint32_t tile_w = 32, tile_h = 32;
    tile_extent(size, &tile_w, &tile_h);
    const uint64_t held_before = env.shader.held;
    env.shader.hold = [&](const GroupPins& g) {
      const bool first_block = g.block_x % (tile_w / 8) == 0 && g.block_y % (tile_h / 8) == 0;
      return first_block ? kFirstBlockHold : 0u;
    };
    SceneRun run(env, t.scene, t.options);
    run.prepare();

    // Tiles whose first group reached the port while the buffer's previous tile still had
    // groups at the shader
    uint64_t tile_of_buffer[2] = {~uint64_t(0), ~uint64_t(0)};
    std::map<uint64_t, uint64_t> tile_of_group;
    std::map<uint64_t, unsigned> at_shader;
    unsigned early = 0;
    auto inner = env.shader.on_group;
    env.shader.on_group = [&](uint64_t cycle, uint64_t sequence, const GroupPins& g) {
      inner(cycle, sequence, g);
      const uint64_t tile = (uint64_t(g.buffer) << 32) | ((g.block_y * 8u / tile_h) << 16) |
                            (g.block_x * 8u / tile_w);
      uint64_t& current = tile_of_buffer[g.buffer & 1];
      if (tile != current) {
        if (current != ~uint64_t(0) && at_shader[current] > 0) early++;
        current = tile;
      }
      tile_of_group[sequence] = tile;
      at_shader[tile]++;
    };
    env.shader.on_return = [&](uint64_t, uint64_t sequence) {
      const auto found = tile_of_group.find(sequence);
      if (found == tile_of_group.end()) return;
      at_shader[found->second]--;
      tile_of_group.erase(found);
    };
    run.start();
    run.run_to_idle();
    run.check();
    env.shader.hold = nullptr;
    env.shader.on_return = nullptr;
    print_stats(run);
    expect_traffic(run);
    const uint64_t held = env.shader.held - held_before;
    Errors::note("tile size %u: %llu groups held %u cycles, %u tiles started while the previous "
                 "tile of their buffer had groups at the shader",
                 size, (unsigned long long)held, kFirstBlockHold, early);
    if (held == 0) Errors::report("the scene does not reach its case: no group was held back");
    if (Errors::count()) return;
  }
}

void backpressure(EnvConfig& config) {
  config.axi.ready = 0.3;
  config.axi.response = 0.3;
  config.axi.latency = 200;
  config.shader.ready = 0.3;
  config.shader.mean_latency = 300;
  config.vertex_gap = 0.7;
}

}  // namespace

int main(int argc, char** argv) {
  // Plusargs are read from a context of their own; each Env makes the one it simulates in
  auto verilated = std::make_unique<VerilatedContext>();
  verilated->commandArgs(argc, argv);

  Context c;
  c.argc = argc;
  c.argv = argv;
  std::string name;
  const char* test_arg = verilated->commandArgsPlusMatch("test=");
  if (test_arg && std::strlen(test_arg) > 6) name = test_arg + 6;
  const char* seed_arg = verilated->commandArgsPlusMatch("seed=");
  if (seed_arg && std::strlen(seed_arg) > 6) c.seed = std::strtoull(seed_arg + 6, nullptr, 10);
  // Seeds are mixed first, so neighbouring seeds give unrelated scenes
  c.random.seed(Random(c.seed * 0x9E3779B97F4A7C15ull + 0x5EED).next());
  c.config.seed = c.seed;

  const std::map<std::string, std::function<void(Context&)>> tests = {
      {"triangle", [](Context& c) { run_scene(c, scene_triangle(c.random)); }},
      {"quad", [](Context& c) { run_scene(c, scene_quad(c.random)); }},
      {"mesh", [](Context& c) { run_scene(c, scene_mesh(c.random)); }},
      {"strips", [](Context& c) { run_scene(c, scene_strips(c.random)); }},
      {"draws", [](Context& c) { run_scene(c, scene_draws(c.random)); }},
      {"orders", [](Context& c) { run_scene(c, scene_orders(c.random)); }},
      {"hd", [](Context& c) { run_scene(c, scene_hd(c.random)); }},
      {"uhd", [](Context& c) { run_scene(c, scene_uhd(c.random)); }},
      {"slivers",
       [](Context& c) {
         run_scene(c, scene_slivers(c.random), [](SceneRun& run) {
           // The pair on x = 32 must draw on both sides of the tile edge
           const TriangleReach reach = triangle_reach(run, 1, kAnyVertex);
           std::set<uint32_t> columns;
           for (const uint32_t tile : reach.tiles) columns.insert(tile & 0xFFFF);
           if (columns != std::set<uint32_t>{0, 1}) {
             Errors::report("the scene does not reach its case: the pair on the tile edge x = 32 "
                            "covers samples in %zu tile columns, not in columns 0 and 1",
                            columns.size());
           }
         });
       }},
      {"discard_order", test_discard_order},
      {"blend_order", test_blend_order},
      {"w_zero",
       [](Context& c) {
         run_scene(c, scene_w_zero(c.random), [](SceneRun& run) {
           expect_counter(run, dm::CNT_TRI_HOMOG, 1, "homogeneous-path triangles");
           const TriangleReach reach = triangle_reach(run, 1, kWZeroVertex);
           Errors::note("the triangle with w = 0 covers %llu samples in %zu tiles",
                        (unsigned long long)reach.samples, reach.tiles.size());
           if (!reach.found || !reach.homogeneous || reach.samples == 0) {
             Errors::report("the scene does not reach its case: the triangle with w = 0 is not "
                            "rasterized on the homogeneous path");
           }
         });
       }},
      {"behind_eye",
       [](Context& c) {
         run_scene(c, scene_behind_eye(c.random), [](SceneRun& run) {
           expect_counter(run, dm::CNT_TRI_HOMOG, 1, "homogeneous-path triangles");
           const TriangleReach reach = triangle_reach(run, 1, kBehindEyeVertex);
           Errors::note("the triangle with a vertex behind the eye covers %llu samples in %zu "
                        "tiles",
                        (unsigned long long)reach.samples, reach.tiles.size());
           if (!reach.found || !reach.homogeneous || reach.tiles.size() < kBehindEyeTiles) {
             Errors::report("the scene does not reach its case: the triangle with a vertex "
                            "behind the eye does not reach all %u tiles",
                            kBehindEyeTiles);
           }
         });
       }},
      {"err_opcode", [](Context& c) { test_command_error(c, dm::CMD_ERR_OPCODE); }},
      {"err_length", [](Context& c) { test_command_error(c, dm::CMD_ERR_LENGTH); }},
      {"err_sequence", [](Context& c) { test_command_error(c, dm::CMD_ERR_SEQUENCE); }},
      {"err_config", test_config_errors},
      {"err_nan",
       [](Context& c) {
         run_scene(c, scene_nan(c.random), [](SceneRun& run) {
           expect_counter(run, dm::CNT_TRI_NAN, 4, "NaN or infinite triangles");
         });
       }},
      {"err_memory", test_memory_errors},
      {"err_tag", test_tag_error},
      {"err_in_pass", test_err_in_pass},
      {"stop_in_pass", test_stop_in_pass},
      {"invalid_pass_state", test_invalid_pass_state},
      {"store_tag_held", test_store_tag_held},
      {"read_tag_held", test_read_tag_held},
      {"registers", test_registers},
      {"ring_exhausted",
       [](Context& c) {
         run_scene(c, scene_ring_exhausted(c.random, false), [](SceneRun& run) {
           expect_counter(run, dm::CNT_PARTIAL, 2, "partial renders");
         });
       }},
      {"msaa", [](Context& c) { run_scene(c, scene_msaa(c.random)); }},
      {"depth_extremes", test_depth_extremes},
      {"ring_exhausted_msaa",
       [](Context& c) {
         run_scene(c, scene_ring_exhausted(c.random, true), [](SceneRun& run) {
           expect_counter(run, dm::CNT_PARTIAL, 2, "partial renders");
         });
       }},
      {"reset_together", test_reset_together},
      {"reset_quiesce", test_reset_quiesce},
      {"reset_random", test_reset_random},
      {"rand_init", [](Context& c) { test_random(c, 0, 2); }},
      {"backpressure",
       [](Context& c) {
         backpressure(c.config);
         test_random(c, 0, 3);
       }},
      {"reorder",
       [](Context& c) {
         c.config.shader.youngest_first = true;
         test_random(c, 0, 3);
       }},
      {"perf_front_bins", test_perf_front_bins},
      {"perf_front_mesh", test_perf_front_mesh},
      {"perf_front_scattered", test_perf_front_scattered},
      {"perf_raster_40", [](Context& c) { test_perf_raster(c, kRasterShaderLatency); }},
      {"perf_raster_120", [](Context& c) { test_perf_raster(c, kSlowShaderLatency); }},
      {"perf_small", test_perf_small},
      {"perf_small_tiles", test_perf_small_tiles},
      {"load_gap", test_load_gap},
      {"load_gap_resume", test_load_gap_resume},
      {"load_gap_small", test_load_gap_small},
      {"slot_two_layer",
       [](Context& c) { test_slot_two_layer(c.argc, c.argv, c.config, c.random); }},
      {"slot_store_bound",
       [](Context& c) { test_slot_store_bound(c.argc, c.argv, c.config, c.random); }},
      {"load_ahead", test_load_ahead},
      {"load_slow_write", test_load_slow_write},
      {"load_job_boundary", test_load_job_boundary},
      {"load_sizes", test_load_sizes},
      {"reset_load", test_reset_load},
      {"order_resume_small", test_order_resume_small},
      {"order_untouched", test_order_untouched},
      {"order_pass_sizes", test_order_pass_sizes},
      {"order_resume_msaa", test_order_resume_msaa},
      {"order_small_tiles", test_order_small_tiles},
      {"tile_targets", test_tile_targets},
      {"handoff", test_handoff},
      {"held_groups", test_held_groups},
      {"slot_layers", test_slot_layers},
      {"slot_clears", test_slot_clears},
      {"slot_layouts", test_slot_layouts},
      {"slot_resume", test_slot_resume},
      {"slot_reset", test_slot_reset},
      {"long_random", [](Context& c) { test_random(c, 2, 12); }},
      {"long_reorder",
       [](Context& c) {
         backpressure(c.config);
         c.config.shader.youngest_first = true;
         test_random(c, 1, 4);
       }},
      {"long_backpressure",
       [](Context& c) {
         backpressure(c.config);
         test_random(c, 2, 6);
       }},
  };

  const auto test = tests.find(name);
  if (test == tests.end()) {
    std::printf("FAIL: unknown test '%s'; +test= takes one of:", name.c_str());
    for (const auto& entry : tests) std::printf(" %s", entry.first.c_str());
    std::printf("\n");
    return 1;
  }
  std::printf("top_%s seed %llu\n", name.c_str(), (unsigned long long)c.seed);
  test->second(c);
  if (Errors::count()) {
    std::printf("top_%s: %u errors, FAIL\n", name.c_str(), Errors::count());
    return 1;
  }
  std::printf("top_%s: PASS\n", name.c_str());
  return 0;
}
