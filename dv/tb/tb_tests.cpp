// Helpers shared by the top-level test files
#include "tb_tests.h"

#include <map>
#include <vector>

namespace tb {

void print_stats(const SceneRun& run) {
  const GroupStats& g = run.groups();
  Errors::note("scene done in %llu cycles: %llu groups, %llu covered pixels, %llu triangles at "
               "the group port, max barycentric error %.3g over %llu pixels",
               (unsigned long long)(run.end_cycle - run.start_cycle), (unsigned long long)g.groups,
               (unsigned long long)g.pixels, (unsigned long long)g.triangles, g.max_bary_error,
               (unsigned long long)g.bary_pixels);
}

void expect_counter(const SceneRun& run, unsigned counter, uint32_t at_least, const char* what) {
  if (run.expected().counters[counter] < at_least) {
    Errors::report("the scene does not reach its case: the model counts %u %s",
                   run.expected().counters[counter], what);
  }
}

void expect_traffic(const SceneRun& run) {
  expect_counter(run, dm::CNT_GROUPS, 1, "groups");
  expect_counter(run, dm::CNT_TILES, 1, "tiles");
  if (run.groups().groups == 0) Errors::report("no group reached the shader");
  if (run.groups().groups != run.groups_matched()) {
    Errors::report("%llu of %llu groups at the port match the model's group stream",
                   (unsigned long long)run.groups_matched(),
                   (unsigned long long)run.groups().groups);
  }
  if (run.status_probes() == 0) Errors::report("STATUS was never read in traffic");
  Errors::note("%llu STATUS reads in traffic, bits seen 0x%08x",
               (unsigned long long)run.status_probes(), run.status_bits_seen());
}

void accesses_after_reset(Env& env) {
  const uint64_t released = env.cycle();
  bool done = false;
  uint64_t finished = 0;
  uint32_t id = 0;
  ApbTransfer read;
  read.addr = reg::kId;
  read.done = [&](uint32_t value, bool) {
    id = value;
    done = true;
    finished = env.cycle();
  };
  env.apb.push(read);
  env.apb.start_now(env.apb_in);
  env.vertices.offer_now(env.vertex_in);
  env.drive_inputs();
  env.wait_until([&] { return done; }, 100, "the APB read after reset");
  if (id != 0x444D5442u) Errors::report("ID read right after reset gives 0x%08x", id);
  if (finished < released + 2) {
    Errors::report("the APB read after reset completed %llu cycles after rst_ni rose",
                   (unsigned long long)(finished - released));
  }
}

void run_after_reset(Env& env, bool models, uint64_t hold, TestScene& next,
                     const std::function<void(SceneRun&)>& after) {
  env.assert_reset(models);
  env.run(hold);
  next.scene.memory = env.memory;
  SceneRun run(env, next.scene, next.options);
  run.prepare();
  env.release_reset();
  accesses_after_reset(env);
  run.start();
  run.run_to_idle();
  run.check();
  print_stats(run);
  if (after) after(run);
}

void run_recorded(SceneRun& run, ResolveTraffic& traffic) {
  run.prepare();
  for (const dm::PassResult& pass : run.expected().passes) {
    if (!pass.valid) Errors::report("the model refuses a pass of the scene");
  }
  std::map<unsigned, std::vector<uint16_t>> draws;
  for (const dm::TriangleResult& triangle : run.expected().triangles) {
    draws[triangle.id.pass].push_back(triangle.id.draw_id);
  }
  for (size_t n = 0; n < run.expected().passes.size(); n++) {
    traffic.add_pass(unsigned(n), run.expected().passes[n].state, draws[unsigned(n)]);
  }
  run.start();
  traffic.attach();
  run.run_to_idle();
  run.check();
  print_stats(run);
  expect_traffic(run);
}

}  // namespace tb
