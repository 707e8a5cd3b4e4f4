// Tile rate scenes for the tile slots, and port figures shared with the load gap tests
#include "tb_slot_rates.h"

#include <algorithm>
#include <array>
#include <string>
#include <utility>
#include <vector>

#include "tb_scenes.h"

namespace tb {

namespace {

constexpr unsigned kShaderLatency = 40;
constexpr uint64_t kGapTarget = 16;
constexpr double kRateTarget = 0.9 * 16.0;
constexpr double kStoreRate = 32.0;  // bytes per clock of the resolve unit's store

// The shader takes every group at once, so the figures are those of the block
EnvConfig rate_config(const EnvConfig& base) {
  EnvConfig config = base;
  config.shader.ready = 1.0;
  config.shader.mean_latency = kShaderLatency;
  return config;
}

// Opaque layers over the whole area, each a draw of its own, on a cleared RGBA8 target
TestScene layer_scene(Random& random, const char* name, uint32_t w, uint32_t h,
                      uint16_t layers) {
  TestScene t;
  t.scene.name = name;
  t.scene.memory = dm::Memory(random.next() | 1);
  dm::SceneBuilder b(t.scene);
  b.pass_begin(rgba8_pass(random, 0, w, h));
  for (uint16_t layer = 0; layer < layers; layer++) {
    const uint16_t id = uint16_t(layer + 1);
    b.draw_state(plain_state(w, h, id));
    const uint32_t base = 4 * layer;
    const dm::Vertex v0 = vertex_at(base, 0, 0, w, h), v1 = vertex_at(base + 1, w, 0, w, h);
    const dm::Vertex v2 = vertex_at(base + 2, 0, h, w, h), v3 = vertex_at(base + 3, w, h, w, h);
    b.draw(dm::TOPO_TRI_LIST, {v0, v1, v2, v2, v1, v3});
    t.options.meshes.push_back({id, w, h, 0, 0, w, h, 1});
  }
  b.pass_end();
  return t;
}

// One right triangle of 8 to 12 pixels a side inside every 32x32 tile, in row-major order. Each
// covers a few groups, so the tile's store is what sets its time.
TestScene tile_triangle_scene(Random& random, const char* name, uint32_t w, uint32_t h) {
  TestScene t;
  t.scene.name = name;
  t.scene.memory = dm::Memory(random.next() | 1);
  dm::SceneBuilder b(t.scene);
  b.pass_begin(rgba8_pass(random, 0, w, h));
  b.draw_state(plain_state(w, h, 1));
  std::vector<dm::Vertex> list;
  uint32_t index = 0;
  for (uint32_t ty = 0; ty < (h + 31) / 32; ty++) {
    for (uint32_t tx = 0; tx < (w + 31) / 32; tx++) {
      const uint32_t tile_w = std::min(32u, w - 32 * tx), tile_h = std::min(32u, h - 32 * ty);
      const double size = 8.0 + 4.0 * random.uniform();
      const double x = 32.0 * tx + 1.0 + random.uniform() * (tile_w - size - 2.0);
      const double y = 32.0 * ty + 1.0 + random.uniform() * (tile_h - size - 2.0);
      list.push_back(vertex_at(index++, x, y, w, h));
      list.push_back(vertex_at(index++, x + size, y, w, h));
      list.push_back(vertex_at(index++, x, y + size, w, h));
    }
  }
  b.draw(dm::TOPO_TRI_LIST, list);
  b.pass_end();
  return t;
}

struct RateFigures {
  GroupStats groups;
  double tiles = 0.0;
  double raster_per_tile = 0.0;  // model groups, one a raster clock
  double store_per_tile = 0.0;   // cycles at the store's rate
  double rate = 0.0;             // pixels per clock at the group port
  double period = 0.0;           // cycles a tile at the group port
  // Gaps above the target, as (tile x, tile y, cycles) of the tile after the gap
  std::vector<std::array<uint64_t, 3>> long_gaps;
};

double mean_gap(const GroupStats& g) {
  return g.tile_changes ? double(g.gap_sum) / double(g.tile_changes) : 0.0;
}

// One scene out of reset to its end checks. Every tile must render and store, or the figures
// would describe another scene.
RateFigures measure(int argc, char** argv, const EnvConfig& config, const TestScene& t,
                    const char* what) {
  Env env(argc, argv, config);
  env.reset(8, true);
  const uint64_t stores_before = env.axi.writes[dm::CLIENT_STORE];
  SceneRun run(env, t.scene, t.options);
  run.prepare();

  // Tiles in the order the port shows them, for the gaps above the target
  std::vector<std::array<uint64_t, 3>> long_gaps;
  uint64_t last_tile = kNever, last_cycle = 0;
  auto inner = env.shader.on_group;
  env.shader.on_group = [&](uint64_t cycle, uint64_t sequence, const GroupPins& group) {
    inner(cycle, sequence, group);
    const uint64_t tile = (uint64_t(group.block_y / 4) << 16) | (group.block_x / 4);
    if (last_tile != kNever && tile != last_tile && cycle - last_cycle - 1 > kGapTarget) {
      long_gaps.push_back({tile & 0xFFFF, tile >> 16, cycle - last_cycle - 1});
    }
    last_tile = tile;
    last_cycle = cycle;
  };
  run.start();
  run.run_to_idle();
  run.check();

  RateFigures f;
  f.groups = run.groups();
  const GroupStats& g = f.groups;
  f.tiles = double(run.expected().counters[dm::CNT_TILES]);
  if (f.tiles == 0 || g.groups == 0 || g.tile_changes + 1 < uint64_t(f.tiles)) {
    Errors::report("the scene does not reach its case: %.0f tiles, %llu groups and %llu tile "
                   "changes at the port",
                   f.tiles, (unsigned long long)g.groups, (unsigned long long)g.tile_changes);
    return f;
  }
  const double store_bytes =
      64.0 * double(env.axi.writes[dm::CLIENT_STORE] - stores_before) / f.tiles;
  const double cycles = double(g.last_cycle - g.first_cycle + 1);
  f.raster_per_tile = double(run.expected().groups.size()) / f.tiles;
  f.store_per_tile = store_bytes / kStoreRate;
  f.rate = double(g.pixels) / cycles;
  f.period = cycles / f.tiles;
  f.long_gaps = long_gaps;

  Errors::note("perf: %s: at most %llu cycles between non-empty tiles, mean %.1f over %llu "
               "changes, %llu above 16; %.2f pixels per clock over %.0f tiles in %.0f cycles",
               what, (unsigned long long)g.max_tile_gap, mean_gap(g),
               (unsigned long long)g.tile_changes, (unsigned long long)g.gaps_over_16, f.rate,
               f.tiles, cycles);
  Errors::note("perf: %s: %.0f B stored per tile take %.1f cycles at %.0f B/clk against %.1f "
               "raster cycles per tile (one group a clock), so the store alone holds a tile for "
               "%.1f cycles beyond its rendering. The port shows %.1f cycles a tile, %.1f of them "
               "in gaps between tiles",
               what, store_bytes, f.store_per_tile, kStoreRate, f.raster_per_tile,
               std::max(0.0, f.store_per_tile - f.raster_per_tile), f.period,
               double(g.gap_sum) / f.tiles);
  return f;
}

// Most and time-weighted mean of the intervals open at once, from the first start to the last end
void sweep(std::vector<std::pair<uint64_t, int>>& events, unsigned* most, double* mean) {
  if (events.empty()) return;
  std::sort(events.begin(), events.end());
  double weighted = 0.0;
  int count = 0;
  uint64_t since = events.front().first;
  for (const auto& event : events) {
    weighted += double(count) * double(event.first - since);
    since = event.first;
    count += event.second;
    *most = std::max(*most, unsigned(std::max(count, 0)));
  }
  const double span = double(events.back().first - events.front().first);
  if (span > 0) *mean = weighted / span;
}

}  // namespace

void test_slot_two_layer(int argc, char** argv, const EnvConfig& config, Random& random) {
  const uint32_t w = 256, h = 256;
  const TestScene t = layer_scene(random, "slot two layer", w, h, 2);
  const RateFigures f = measure(argc, argv, rate_config(config), t, "two cleared layers");
  const GroupStats& g = f.groups;
  const bool met = g.tile_changes > 0 && g.max_tile_gap <= kGapTarget;
  Errors::note("perf: tile gap on two cleared opaque layers in 32x32 tiles, shader latency %u, "
               "target at most %llu cycles: max %llu, mean %.1f, %s",
               kShaderLatency, (unsigned long long)kGapTarget, (unsigned long long)g.max_tile_gap,
               mean_gap(g), met ? "met" : "missed");
  Errors::note("perf: raster rate on two cleared opaque layers: %.2f pixels per clock (%.1f%% of "
               "16, %s against %.1f, not judged here)",
               f.rate, 100.0 * f.rate / 16.0, f.rate >= kRateTarget ? "above" : "below",
               kRateTarget);
  std::string listed;
  for (const auto& gap : f.long_gaps) {
    listed += strprintf(" (%llu,%llu) %llu,", (unsigned long long)gap[0],
                        (unsigned long long)gap[1], (unsigned long long)gap[2]);
  }
  if (!listed.empty()) {
    listed.pop_back();
    Errors::note("perf: gaps above %llu cycles, by the tile after the gap:%s",
                 (unsigned long long)kGapTarget, listed.c_str());
  }
  if (!met) Errors::report("perf: targets missed: tile gap on two cleared opaque layers");
}

void test_slot_store_bound(int argc, char** argv, const EnvConfig& config, Random& random) {
  const EnvConfig rates = rate_config(config);

  // One small triangle a tile over 1920x1080
  const TestScene small = tile_triangle_scene(random, "slot store bound small", 1920, 1080);
  const RateFigures s = measure(argc, argv, rates, small, "one small triangle a tile, 1920x1080");

  // One cleared opaque layer over 256x256
  const TestScene single = layer_scene(random, "slot store bound layer", 256, 256, 1);
  const RateFigures l = measure(argc, argv, rates, single, "one cleared opaque layer");

  Errors::note("perf: store-bound 32x32 tiles, shader latency %u, gaps printed and not judged:"
               "\n  one small triangle a tile:  max %4llu, mean %6.1f; store %5.1f against raster "
               "%5.1f cycles a tile, measured %5.1f"
               "\n  one cleared opaque layer:   max %4llu, mean %6.1f; store %5.1f against raster "
               "%5.1f cycles a tile, measured %5.1f",
               kShaderLatency, (unsigned long long)s.groups.max_tile_gap, mean_gap(s.groups),
               s.store_per_tile, s.raster_per_tile, s.period,
               (unsigned long long)l.groups.max_tile_gap, mean_gap(l.groups), l.store_per_tile,
               l.raster_per_tile, l.period);
}

ReadOutSpan read_out_span(const ResolveTraffic& traffic) {
  ReadOutSpan span;
  double sum = 0.0, sum_by_buffer[2] = {};
  for (const auto& entry : traffic.tiles()) {
    const ResolveTraffic::Tile& tile = entry.second;
    if (tile.stores.empty()) continue;
    uint64_t first = kNever, last = 0;
    for (const size_t k : tile.stores) {
      first = std::min(first, traffic.stores()[k].written);
      last = std::max(last, traffic.stores()[k].written);
    }
    if (last == kNever) continue;
    const uint64_t cycles = last - first;
    span.max = std::max(span.max, cycles);
    span.min = span.tiles == 0 ? cycles : std::min(span.min, cycles);
    sum += double(cycles);
    span.tiles++;
    if (tile.buffer >= 0) {
      sum_by_buffer[tile.buffer & 1] += double(cycles);
      span.tiles_by_buffer[tile.buffer & 1]++;
    }
  }
  if (span.tiles) span.mean = sum / span.tiles;
  for (unsigned b = 0; b < 2; b++) {
    if (span.tiles_by_buffer[b] == 0) continue;
    span.mean_by_buffer[b] = sum_by_buffer[b] / span.tiles_by_buffer[b];
  }
  return span;
}

TilesInFlight tiles_in_flight(const ResolveTraffic& traffic) {
  TilesInFlight flight;

  // Ends sort before starts in the same cycle, so a tile handing over at once is not counted
  // twice
  std::vector<std::pair<uint64_t, int>> open, held;
  for (const auto& entry : traffic.tiles()) {
    const ResolveTraffic::Tile& tile = entry.second;
    if (tile.loads.empty() || tile.stores.empty()) continue;
    uint64_t requested = kNever, landed = kNever, written = 0, done = 0;
    for (const size_t k : tile.loads) {
      requested = std::min(requested, traffic.loads()[k].issued);
      landed = std::min(landed, traffic.loads()[k].done);
    }
    for (const size_t k : tile.stores) {
      written = std::max(written, traffic.stores()[k].written);
      done = std::max(done, traffic.stores()[k].done);
    }
    if (landed == kNever || done == kNever) continue;
    open.push_back({requested, 1});
    open.push_back({done, -1});
    held.push_back({landed, 1});
    held.push_back({written, -1});
    flight.tiles++;
  }
  sweep(open, &flight.max, &flight.mean);
  sweep(held, &flight.held_max, &flight.held_mean);
  return flight;
}

}  // namespace tb
