// Test context and helpers shared by the top-level test files
#pragma once

#include <cstdint>
#include <functional>

#include "tb_env.h"
#include "tb_run.h"
#include "tb_scenes.h"
#include "tb_util.h"

namespace tb {

struct Context {
  int argc = 0;
  char** argv = nullptr;
  uint64_t seed = 1;
  Random random;
  EnvConfig config;
};

void print_stats(const SceneRun& run);
void expect_counter(const SceneRun& run, unsigned counter, uint32_t at_least, const char* what);
// A random scene must reach the shader and store tiles, and its STATUS probes must have run
void expect_traffic(const SceneRun& run);
// Drives an APB read of ID and the next vertex beat in the first cycle after rst_ni rises
void accesses_after_reset(Env& env);
// The scene after a reset in traffic. rst_ni falls, with the AXI memory, vertex source and
// shader when models is set, and stays low for hold cycles. The next scene starts on the memory
// as the reset left it, with an APB read and a vertex beat in the first cycle out of reset, and
// runs to its checks.
void run_after_reset(Env& env, bool models, uint64_t hold, TestScene& next,
                     const std::function<void(SceneRun&)>& after = nullptr);
// One scene with the recorder on its ports, from start to its end checks
void run_recorded(SceneRun& run, ResolveTraffic& traffic);

}  // namespace tb
