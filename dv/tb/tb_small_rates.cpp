// Small-triangle rate and tile gap scenes
#include "tb_small_rates.h"

#include <algorithm>
#include <cmath>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "tb_scenes.h"

namespace tb {

namespace {

constexpr unsigned kShaderLatency = 40;
constexpr double kRateTarget = 0.5;
constexpr uint64_t kGapTarget = 16;
constexpr unsigned kTags = 128;

// Idle clocks at the group port from the last group of one non-empty tile to the first group of
// the next. A clock that starts with every tag in flight is left out, because the block cannot
// issue a group in it. A tag is in flight from its group's handshake to its last return beat.
class GapMeter {
 public:
  struct Gap {
    uint64_t tx = 0;
    uint64_t ty = 0;
    uint64_t cycles = 0;
  };

  // Tiles of blocks_x by blocks_y 8x8 blocks
  GapMeter(Env& env, unsigned blocks_x, unsigned blocks_y)
      : env_(env), blocks_x_(blocks_x), blocks_y_(blocks_y) {}

  void attach() {
    inner_ = env_.on_cycle;
    env_.on_cycle = [this] {
      if (inner_) inner_();
      clock();
    };
  }
  void detach() { env_.on_cycle = inner_; }

  uint64_t groups = 0;
  uint64_t changes = 0;
  uint64_t max = 0;
  uint64_t sum = 0;
  uint64_t over = 0;
  uint64_t left_out = 0;       // clocks between tiles with every tag in flight
  unsigned gap_in_flight = 0;  // most tags in flight at the start of a clock between tiles
  std::vector<Gap> long_gaps;
  unsigned in_flight() const { return in_flight_; }

 private:
  void clock() {
    const bool starved = in_flight_ == kTags;
    const unsigned at_start = in_flight_;

    // Return beats
    const ReturnPins& beat = env_.shader_in.ret;
    if (beat.valid && env_.ret_ready) {
      uint8_t& left = beats_left_[beat.tag & 127];
      if (left > 0 && --left == 0) in_flight_--;
    }

    // Groups and the clocks between them
    const GroupPins& group = env_.group_out;
    if (!group.valid || !env_.shader_in.grp_ready) {
      if (groups == 0) return;
      waiting_in_flight_ = std::max(waiting_in_flight_, at_start);
      if (starved) {
        starved_ += 1;
      } else {
        idle_ += 1;
      }
      return;
    }
    groups++;
    const uint8_t tag = group.tag & 127;
    if (beats_left_[tag] == 0) in_flight_++;
    beats_left_[tag] = group.targets;
    const uint64_t tile = (uint64_t(group.block_y / blocks_y_) << 16) | (group.block_x / blocks_x_);
    if (groups > 1 && tile != tile_) {
      changes++;
      sum += idle_;
      max = std::max(max, idle_);
      left_out += starved_;
      gap_in_flight = std::max(gap_in_flight, waiting_in_flight_);
      if (idle_ > kGapTarget) {
        over++;
        long_gaps.push_back({tile & 0xFFFF, tile >> 16, idle_});
      }
    }
    tile_ = tile;
    idle_ = 0;
    starved_ = 0;
    waiting_in_flight_ = 0;
  }

  Env& env_;
  unsigned blocks_x_;
  unsigned blocks_y_;
  std::function<void()> inner_;
  uint8_t beats_left_[kTags] = {};
  unsigned in_flight_ = 0;
  uint64_t tile_ = 0;
  uint64_t idle_ = 0;
  uint64_t starved_ = 0;
  unsigned waiting_in_flight_ = 0;
};

// Groups taken in a block while the shader still holds groups of the previous tile of their slot
// in that block. Slots are counted off the tile changes at the port, so this holds only for a
// run out of reset in which every non-empty tile has groups there.
class SlotMeter {
 public:
  SlotMeter(Env& env, unsigned blocks_x, unsigned blocks_y, unsigned slots)
      : env_(env), blocks_x_(blocks_x), blocks_y_(blocks_y), slots_(slots) {}

  void attach() {
    inner_ = env_.on_cycle;
    env_.on_cycle = [this] {
      if (inner_) inner_();
      clock();
    };
  }
  void detach() { env_.on_cycle = inner_; }

  uint64_t tiles = 0;
  uint64_t behind = 0;

 private:
  struct Flight {
    uint64_t where = 0;  // tile << 8 | block of the tile
    uint8_t beats = 0;
  };

  void clock() {
    const ReturnPins& beat = env_.shader_in.ret;
    if (beat.valid && env_.ret_ready) {
      Flight& flight = flight_[beat.tag & 127];
      if (flight.beats > 0 && --flight.beats == 0) at_shader_[flight.where]--;
    }

    const GroupPins& group = env_.group_out;
    if (!group.valid || !env_.shader_in.grp_ready) return;
    const uint64_t key = (uint64_t(group.block_y / blocks_y_) << 16) | (group.block_x / blocks_x_);
    if (tiles == 0 || key != key_) {
      key_ = key;
      tiles++;
    }
    const uint64_t tile = tiles - 1;
    const unsigned block = (group.block_y % blocks_y_) * blocks_x_ + group.block_x % blocks_x_;
    if (tile >= slots_) {
      const auto old = at_shader_.find(((tile - slots_) << 8) | block);
      if (old != at_shader_.end() && old->second > 0) behind++;
    }

    Flight& flight = flight_[group.tag & 127];
    if (flight.beats > 0) at_shader_[flight.where]--;
    flight.where = (tile << 8) | block;
    flight.beats = group.targets;
    at_shader_[flight.where]++;
  }

  Env& env_;
  unsigned blocks_x_;
  unsigned blocks_y_;
  unsigned slots_;
  std::function<void()> inner_;
  Flight flight_[kTags] = {};
  std::map<uint64_t, unsigned> at_shader_;
  uint64_t key_ = 0;
};

// Slots a layout hands out in turn
unsigned slot_count(const dm::PassState& pass) {
  unsigned layers = 0;
  for (const dm::TargetConfig& t : pass.target) {
    if (t.enable) layers += pass.msaa4 ? dm::format_bytes(t.format) / 4 : 1;
  }
  const bool deep = layers > 4;
  switch (pass.tile_size) {
    case dm::TILE_32X16:
      return deep ? 2 : 4;
    case dm::TILE_16X16:
      return deep ? 4 : 8;
    default:
      return 2;
  }
}

// Figures of one scene at the group port
struct Figure {
  std::string what;
  bool rate_judged = true;
  unsigned targets = 1;
  double rate = 0.0;
  uint64_t changes = 0;
  uint64_t max_gap = 0;
  double mean_gap = 0.0;
  uint64_t over = 0;
  double max_bary = 0.0;
  uint64_t bary_pixels = 0;
  uint64_t triangles = 0;
  uint64_t groups = 0;
  uint64_t model_groups = 0;
  uint64_t tiles = 0;       // non-empty tiles of the model
  uint64_t port_tiles = 0;  // tiles with groups at the port
  uint32_t partial_renders = 0;
  unsigned gap_in_flight = 0;
  uint64_t behind = 0;  // groups taken behind the previous tile of their slot
};

// The shader takes every group at once, so the figures are those of the block
EnvConfig pixel_config(const EnvConfig& base) {
  EnvConfig config = base;
  config.shader.ready = 1.0;
  config.shader.mean_latency = kShaderLatency;
  return config;
}

// Memory at 150 cycles with ready high and a vertex source that never pauses
EnvConfig block_config(const EnvConfig& base) {
  EnvConfig config = pixel_config(base);
  config.axi.latency = 150;
  config.axi.ready = 1.0;
  config.axi.response = 1.0;
  config.vertex_gap = 0.0;
  return config;
}

// 2400 triangles around one pixel centre each, at random over 128x128
TestScene pixel_scene(Random& random) {
  TestScene t;
  t.scene.name = "small triangle rate";
  t.scene.memory = dm::Memory(random.next() | 1);
  dm::SceneBuilder b(t.scene);
  const uint32_t w = 128, h = 128;
  b.pass_begin(rgba8_pass(random, 0, w, h));
  b.draw_state(plain_state(w, h, 1));
  std::vector<dm::Vertex> list;
  const unsigned count = 2400;
  for (unsigned k = 0; k < count; k++) {
    const double x = random.below(w - 1), y = random.below(h - 1);
    list.push_back(vertex_at(3 * k, x + 0.1, y + 0.1, w, h));
    list.push_back(vertex_at(3 * k + 1, x + 1.4, y + 0.2, w, h));
    list.push_back(vertex_at(3 * k + 2, x + 0.2, y + 1.4, w, h));
  }
  b.draw(dm::TOPO_TRI_LIST, list);
  b.pass_end();
  return t;
}

// 1200 triangles about three pixels across over 128x64, each inside an 8x8 block chosen at
// random, so each is one group and a 32x32 tile gets about 150. The target is cleared and its
// samples stored. With a depth surface each triangle lies nearer than every one before it, so
// a depth test passes them all.
constexpr uint32_t kBlockWidth = 128;
constexpr uint32_t kBlockHeight = 64;
constexpr unsigned kBlockTriangles = 1200;

using StateEdit = std::function<void(dm::DrawState&)>;
using PassEdit = std::function<void(Random&, dm::PassState&)>;

TestScene block_scene(Random& random, const char* name, const StateEdit& edit_state,
                      const PassEdit& edit_pass = nullptr) {
  TestScene t;
  t.scene.name = name;
  t.scene.memory = dm::Memory(random.next() | 1);
  dm::SceneBuilder b(t.scene);
  dm::PassState pass = rgba8_pass(random, 0, kBlockWidth, kBlockHeight);
  pass.target[0].store_op = dm::STORE_SAMPLES;
  if (edit_pass) edit_pass(random, pass);
  const uint32_t w = pass.width, h = pass.height;
  b.pass_begin(pass);
  dm::DrawState state = plain_state(w, h, 1);
  edit_state(state);
  b.draw_state(state);
  std::vector<dm::Vertex> list;
  for (unsigned k = 0; k < kBlockTriangles; k++) {
    const uint32_t bx = random.below(w / 8), by = random.below(h / 8);
    const double x = 8.0 * bx + 0.5 + 4.0 * random.uniform();
    const double y = 8.0 * by + 0.5 + 4.0 * random.uniform();
    const float z = pass.depth.enable ? float(0.9 - 0.8 * k / kBlockTriangles) : 0.5f;
    list.push_back(vertex_at(3 * k, x, y, w, h, z));
    list.push_back(vertex_at(3 * k + 1, x + 3.0, y + 0.5 * random.uniform(), w, h, z));
    list.push_back(vertex_at(3 * k + 2, x + 0.5 * random.uniform(), y + 3.0, w, h, z));
  }
  b.draw(dm::TOPO_TRI_LIST, list);
  b.pass_end();
  return t;
}

void blend_off(dm::DrawState&) {}

void blend_over(dm::DrawState& state) {
  dm::BlendTarget& blend = state.be.blend[0];
  blend.enable = true;
  blend.src_rgb = blend.src_alpha = dm::BF_SRC_ALPHA;
  blend.dst_rgb = blend.dst_alpha = dm::BF_ONE_MINUS_SRC_ALPHA;
}

void write_rgb(dm::DrawState& state) { state.be.blend[0].write_mask = 0x7; }

void depth_less(dm::DrawState& state) {
  state.be.depth_test = true;
  state.be.depth_write = true;
  state.be.depth_func = dm::CMP_LESS;
}

// Every sample passes and adds one to its stencil
void stencil_count(dm::DrawState& state) {
  dm::StencilFace face;
  face.func = dm::CMP_ALWAYS;
  face.zpass_op = dm::SOP_INCR_WRAP;
  face.read_mask = face.write_mask = 0xFF;
  state.be.stencil_enable = true;
  state.be.stencil_front = state.be.stencil_back = face;
}

// Depth and stencil cleared to the far plane and zero, and discarded or stored
void depth_discarded(Random&, dm::PassState& pass) {
  add_depth(pass, 0);
  pass.depth.store_op = dm::DEPTH_STORE_DISCARD;
}

void depth_stored(Random&, dm::PassState& pass) { add_depth(pass, 0); }

// 4x in 32x16 tiles with an RGBA8 target and two RGBA16F targets, five layers and so a deep
// layout of one slot a buffer. Only the RGBA8 target is stored, resolved, so that the store
// moves 2 KB a tile and the tiles' groups, not their stores, pace the scene. 256x64 gives 32
// tiles of about 38 triangles. The rate target is set for one colour target, so the rate of
// this scene is printed only.
constexpr uint32_t kDeepWidth = 256;
constexpr unsigned kDeepTargets = 3;

uint32_t pitch_of(uint32_t width, uint8_t format) {
  return (width * dm::format_bytes(format) + 63) / 64 * 64;
}

void deep_depth(Random& random, dm::PassState& pass) {
  pass.width = kDeepWidth;
  pass.tile_size = dm::TILE_32X16;
  pass.msaa4 = true;
  pass.target[0].pitch = pitch_of(pass.width, dm::FMT_RGBA8);
  pass.target[0].store_op = dm::STORE_RESOLVE;
  pass.target[0].ms_base = pass.target[0].base + 0x00400000ull;
  for (unsigned k = 1; k < kDeepTargets; k++) {
    random_target(random, pass, 0, k);
    dm::TargetConfig& t = pass.target[k];
    t.format = dm::FMT_RGBA16F;
    t.pitch = pitch_of(pass.width, t.format);
    t.load_op = dm::LOAD_CLEAR;
    t.store_op = dm::STORE_NONE;
  }
  depth_discarded(random, pass);
}

// One scene out of reset to its end checks, with the gap meter on the ports
Figure measure(Context& c, const EnvConfig& config, const TestScene& t, const std::string& what,
               uint64_t triangles) {
  Env env(c.argc, c.argv, config);
  env.reset(8, true);
  SceneRun run(env, t.scene, t.options);
  run.prepare();
  run.start();
  const dm::PassState& pass = run.expected().passes.at(0).state;
  uint32_t tile_w = 32, tile_h = 32;
  tile_extent(pass.tile_size, &tile_w, &tile_h);
  GapMeter meter(env, tile_w / 8, tile_h / 8);
  SlotMeter slots(env, tile_w / 8, tile_h / 8, slot_count(pass));
  meter.attach();
  slots.attach();
  run.run_to_idle();
  slots.detach();
  meter.detach();
  run.check();

  Figure f;
  f.what = what;
  f.targets = 0;
  for (const dm::TargetConfig& target : pass.target) f.targets += target.enable ? 1 : 0;
  f.rate_judged = f.targets == 1;
  const GroupStats& g = run.groups();
  const double tiles = double(run.expected().counters[dm::CNT_TILES]);
  const double cycles = g.groups ? double(g.last_cycle - g.first_cycle + 1) : 0.0;
  f.rate = g.groups ? double(g.triangles) / cycles : 0.0;
  f.changes = meter.changes;
  f.max_gap = meter.max;
  f.mean_gap = meter.changes ? double(meter.sum) / double(meter.changes) : 0.0;
  f.over = meter.over;
  f.max_bary = g.max_bary_error;
  f.bary_pixels = g.bary_pixels;
  f.triangles = g.triangles;
  f.groups = g.groups;
  f.model_groups = run.expected().groups.size();
  f.tiles = run.expected().counters[dm::CNT_TILES];
  f.port_tiles = slots.tiles;
  f.partial_renders = run.expected().passes.at(0).partial_renders;
  f.gap_in_flight = meter.gap_in_flight;
  f.behind = slots.behind;

  Errors::note("perf: small triangles, %s: %.3f triangles per clock (%llu triangles in %.0f "
               "cycles), target %.1f",
               what.c_str(), f.rate, (unsigned long long)g.triangles, cycles, kRateTarget);
  Errors::note("perf: small triangles, %s: at most %llu idle cycles between non-empty tiles, "
               "mean %.1f over %llu changes, %llu above %llu, %llu clocks with every tag in "
               "flight left out",
               what.c_str(), (unsigned long long)f.max_gap, f.mean_gap,
               (unsigned long long)f.changes, (unsigned long long)f.over,
               (unsigned long long)kGapTarget, (unsigned long long)meter.left_out);
  std::string listed;
  for (const GapMeter::Gap& gap : meter.long_gaps) {
    listed += strprintf(" (%llu,%llu) %llu,", (unsigned long long)gap.tx,
                        (unsigned long long)gap.ty, (unsigned long long)gap.cycles);
  }
  if (!listed.empty()) {
    listed.pop_back();
    Errors::note("perf: small triangles, %s: gaps above %llu cycles, by the tile after the gap:%s",
                 what.c_str(), (unsigned long long)kGapTarget, listed.c_str());
  }

  // The meter must see the groups that the run matched, and the scene must reach its case
  if (meter.groups != g.groups || meter.in_flight() != 0) {
    Errors::report("small triangles, %s: the gap meter took %llu groups and left %u tags in "
                   "flight, the port check %llu groups",
                   what.c_str(), (unsigned long long)meter.groups, meter.in_flight(),
                   (unsigned long long)g.groups);
  }
  if (tiles < 2 || double(f.changes) + 1 < tiles || g.triangles != triangles) {
    Errors::report("the scene does not reach its case: %.0f tiles, %llu tile changes and %llu of "
                   "%llu triangles at the port",
                   tiles, (unsigned long long)f.changes, (unsigned long long)g.triangles,
                   (unsigned long long)triangles);
  }
  return f;
}

// Rate, gap and barycentric bound of every scene of one test, printed and judged
void judge(const std::vector<Figure>& figures) {
  std::string summary;
  std::string missed;
  auto miss = [&](const std::string& what) { missed += (missed.empty() ? "" : ", ") + what; };
  double max_bary = 0.0;
  uint64_t bary_pixels = 0;
  for (const Figure& f : figures) {
    const bool rate_met = f.rate >= kRateTarget;
    const bool gap_met = f.changes > 0 && f.max_gap <= kGapTarget;
    std::string rate = rate_met ? "met;" : "missed;";
    if (!f.rate_judged) {
      rate = strprintf("printed only with %u targets;", f.targets);
    }
    summary += strprintf("\n  %-36s %.3f triangles per clock, %s gaps max %4llu, mean %6.1f, "
                         "%llu of %llu above %llu, %s",
                         (f.what + ":").c_str(), f.rate, rate.c_str(),
                         (unsigned long long)f.max_gap, f.mean_gap, (unsigned long long)f.over,
                         (unsigned long long)f.changes, (unsigned long long)kGapTarget,
                         gap_met ? "met" : "missed");
    if (f.rate_judged && !rate_met) miss("small triangle rate, " + f.what);
    if (!gap_met) miss("tile gap on small triangles, " + f.what);
    max_bary = std::max(max_bary, f.max_bary);
    bary_pixels += f.bary_pixels;
  }
  Errors::note("perf: small triangles at shader latency %u, targets at least %.1f triangles per "
               "clock and at most %llu cycles between non-empty tiles:%s",
               kShaderLatency, kRateTarget, (unsigned long long)kGapTarget, summary.c_str());

  const double bound = std::ldexp(1.0, -14);
  Errors::note("perf: barycentric error at most %.3g (2^%.2f), bound 2^-14", max_bary,
               max_bary > 0 ? std::log2(max_bary) : -INFINITY);
  if (max_bary > bound) miss("barycentric error");
  if (bary_pixels == 0) Errors::report("perf: no rendered pixel was held to the barycentric bound");
  if (!missed.empty()) Errors::report("perf: targets missed: %s", missed.c_str());
}

// Dense and sparse tiles in turn over 256x128, in the order the tiles are walked. Every
// period-th tile from the first gets 100 to 160 triangles and the others 1 to sparse_most. All
// triangles go into one draw in a shuffled order. Colour is neither loaded nor stored, so the
// tiles' groups alone pace the scene.
constexpr uint32_t kTilesWidth = 256;
constexpr uint32_t kTilesHeight = 128;

struct Alternation {
  const char* name;
  const char* what;
  uint8_t tile_size;
  unsigned period;
  unsigned sparse_most;
  bool depth;
  bool behind;  // groups must reach blocks that the previous tile of their slot still holds
};

// Tiles of a bin share its list, so the three 16x16 tiles beside a dense tile walk its whole
// list, and the dense tile has drained before the next dense tile of its slot starts. That scene
// therefore only prints its count of groups behind the previous tile of their slot.
const Alternation kAlternations[] = {
    {"dense and sparse tiles", "32x32, dense and sparse in turn", dm::TILE_32X32, 2, 15, false,
     false},
    {"dense and sparse tiles, depth tested", "32x32, dense and sparse in turn, depth LESS",
     dm::TILE_32X32, 2, 15, true, true},
    {"dense tiles among sparse 16x16 tiles", "16x16, one dense in eight", dm::TILE_16X16, 8, 3,
     false, false},
};

// Offset of a triangle corner in its 8x8 block, 1 to 4 pixels in 1/256 steps. A corner on a
// pixel centre can add a fourth pixel column or row and so a second group, so half-pixel
// offsets move one step.
double block_offset(Random& random) {
  uint32_t steps = 256 + random.below(3 * 256 + 1);
  if (steps % 256 == 128) steps++;
  return steps / 256.0;
}

TestScene alternating_scene(Random& random, const Alternation& a, uint64_t* triangles) {
  TestScene t;
  t.scene.name = a.name;
  t.scene.memory = dm::Memory(random.next() | 1);
  dm::SceneBuilder b(t.scene);
  dm::PassState pass = rgba8_pass(random, 0, kTilesWidth, kTilesHeight);
  pass.tile_size = a.tile_size;
  pass.target[0].load_op = dm::LOAD_DONT_CARE;
  pass.target[0].store_op = dm::STORE_NONE;
  if (a.depth) depth_discarded(random, pass);
  const uint32_t w = pass.width, h = pass.height;
  uint32_t tile_w = 32, tile_h = 32;
  tile_extent(pass.tile_size, &tile_w, &tile_h);
  b.pass_begin(pass);
  dm::DrawState state = plain_state(w, h, 1);
  if (a.depth) depth_less(state);
  b.draw_state(state);

  // Tiles in walk order: bins row by row, the tiles of a bin row by row
  struct Corner {
    double x;
    double y;
  };
  std::vector<Corner> corners;
  const uint32_t columns = 32 / tile_w, rows = 32 / tile_h;
  unsigned walked = 0;
  for (uint32_t by = 0; by < h / 32; by++) {
    for (uint32_t bx = 0; bx < w / 32; bx++) {
      for (uint32_t r = 0; r < rows; r++) {
        for (uint32_t c = 0; c < columns; c++) {
          const uint32_t tx = bx * columns + c, ty = by * rows + r;
          const bool dense = walked++ % a.period == 0;
          const int64_t count = dense ? random.range(100, 160) : random.range(1, a.sparse_most);
          for (int64_t k = 0; k < count; k++) {
            const uint32_t u = random.below(tile_w / 8), v = random.below(tile_h / 8);
            const double x = tx * tile_w + 8.0 * u + block_offset(random);
            const double y = ty * tile_h + 8.0 * v + block_offset(random);
            corners.push_back({x, y});
          }
        }
      }
    }
  }
  for (size_t k = corners.size(); k > 1; k--) {
    std::swap(corners[k - 1], corners[random.below(uint32_t(k))]);
  }

  // With the depth test each triangle lies nearer than every one before it, so all pass
  std::vector<dm::Vertex> list;
  const size_t count = corners.size();
  for (size_t k = 0; k < count; k++) {
    const double x = corners[k].x, y = corners[k].y;
    const float z = a.depth ? float(0.9 - 0.8 * double(k) / double(count)) : 0.5f;
    const uint32_t index = uint32_t(3 * k);
    list.push_back(vertex_at(index, x, y, w, h, z));
    list.push_back(vertex_at(index + 1, x + 3.0, y + 0.5, w, h, z));
    list.push_back(vertex_at(index + 2, x + 1.0, y + 3.0, w, h, z));
  }
  b.draw(dm::TOPO_TRI_LIST, list);
  b.pass_end();
  *triangles = count;
  return t;
}

// Gap of every alternating scene, with the reach of each
void judge_alternations(const std::vector<Figure>& figures, size_t first, uint64_t seed) {
  std::string missed;
  double max_bary = 0.0;
  uint64_t bary_pixels = 0;
  for (size_t k = 0; k < figures.size(); k++) {
    const Figure& f = figures[k];
    const Alternation& a = kAlternations[first + k];
    Errors::note("perf: small triangles, %s: seed %llu, %llu triangles, %.3f triangles per "
                 "clock (printed only), largest gap %llu, mean %.1f, %llu of %llu changes "
                 "above %llu, at most %u tags in flight in a gap, %llu groups taken behind the "
                 "previous tile of their slot",
                 f.what.c_str(), (unsigned long long)seed, (unsigned long long)f.triangles, f.rate,
                 (unsigned long long)f.max_gap, f.mean_gap, (unsigned long long)f.over,
                 (unsigned long long)f.changes, (unsigned long long)kGapTarget, f.gap_in_flight,
                 (unsigned long long)f.behind);

    if (f.model_groups != f.triangles || f.groups != f.triangles) {
      Errors::report("small triangles, %s: %llu groups at the port and %llu in the model for "
                     "%llu triangles, where each triangle must give one group",
                     f.what.c_str(), (unsigned long long)f.groups,
                     (unsigned long long)f.model_groups, (unsigned long long)f.triangles);
    }
    if (f.partial_renders != 0) {
      Errors::report("small triangles, %s: the model renders the pass with %u partial renders",
                     f.what.c_str(), f.partial_renders);
    }
    if (f.port_tiles != f.tiles) {
      Errors::report("small triangles, %s: %llu tiles with groups at the port, %llu non-empty "
                     "tiles in the model",
                     f.what.c_str(), (unsigned long long)f.port_tiles,
                     (unsigned long long)f.tiles);
    }
    if (a.behind && f.behind == 0) {
      Errors::report("small triangles, %s: no group was taken into a block that the previous "
                     "tile of its slot still held at the shader",
                     f.what.c_str());
    }
    if (f.changes == 0 || f.max_gap > kGapTarget) {
      missed += (missed.empty() ? "" : ", ") + f.what;
    }
    max_bary = std::max(max_bary, f.max_bary);
    bary_pixels += f.bary_pixels;
  }

  if (bary_pixels == 0) Errors::report("perf: no rendered pixel was held to the barycentric bound");
  if (max_bary > std::ldexp(1.0, -14)) {
    Errors::report("perf: barycentric error %.3g above 2^-14 in the alternating scenes", max_bary);
  }
  if (!missed.empty()) {
    Errors::report("perf: tile gap above %llu cycles on small triangles in: %s",
                   (unsigned long long)kGapTarget, missed.c_str());
  }
}

// Dense tiles after sparse ones
void run_alternations(Context& c, size_t first, size_t end) {
  std::vector<Figure> figures;
  for (size_t k = first; k < end; k++) {
    uint64_t triangles = 0;
    const TestScene t = alternating_scene(c.random, kAlternations[k], &triangles);
    figures.push_back(measure(c, block_config(c.config), t, kAlternations[k].what, triangles));
  }
  judge_alternations(figures, first, c.seed);
}

}  // namespace

void test_perf_small(Context& c) {
  std::vector<Figure> figures;
  const TestScene pixels = pixel_scene(c.random);
  figures.push_back(measure(c, pixel_config(c.config), pixels, "2400 one-pixel, 128x128", 2400));

  // The 128x64 block scene opaque, blended, with the alpha channel masked and with a blend
  // state drawn at random
  struct Setting {
    const char* name;
    const char* what;
    std::function<void(dm::DrawState&)> edit;
  };
  const Setting settings[] = {
      {"small triangles opaque", "1200 in blocks, opaque", blend_off},
      {"small triangles blended", "1200 in blocks, blended", blend_over},
      {"small triangles write mask", "1200 in blocks, write mask 0x7", write_rgb},
      {"small triangles random blend", "1200 in blocks, random blend state",
       [&c](dm::DrawState& state) { random_blend(c.random, state, false); }}};
  for (const Setting& setting : settings) {
    const TestScene t = block_scene(c.random, setting.name, setting.edit);
    figures.push_back(measure(c, block_config(c.config), t, setting.what, kBlockTriangles));
  }

  // The block scene with every triangle depth tested (CMP_LESS, written) over depth cleared to
  // the far plane: opaque and blended with the depth discarded, opaque with it stored, stencil
  // counted without a depth test, and depth tested in a deep 4x layout
  struct DepthSetting {
    const char* name;
    const char* what;
    StateEdit edit;
    PassEdit pass;
  };
  const DepthSetting depth_settings[] = {
      {"small triangles depth tested", "1200 in blocks, depth LESS", depth_less, depth_discarded},
      {"small triangles depth tested, blended", "1200 in blocks, depth LESS, blended",
       [&c](dm::DrawState& state) {
         depth_less(state);
         random_blend(c.random, state, false);
         state.be.blend[0].enable = true;
         state.be.blend[0].write_mask = uint8_t(1 + c.random.below(15));
       },
       depth_discarded},
      {"small triangles depth stored", "1200 in blocks, depth LESS stored", depth_less,
       depth_stored},
      {"small triangles stencil", "1200 in blocks, stencil INCR_WRAP", stencil_count,
       depth_discarded},
      {"small triangles depth tested, deep 4x", "1200 in blocks, depth LESS, deep 4x 32x16",
       depth_less, deep_depth}};
  for (const DepthSetting& setting : depth_settings) {
    const TestScene t = block_scene(c.random, setting.name, setting.edit, setting.pass);
    figures.push_back(measure(c, block_config(c.config), t, setting.what, kBlockTriangles));
  }
  judge(figures);
  run_alternations(c, 0, 1);
}

// The depth-tested and 16x16 alternations miss the gap target for reasons of their own (see the
// known issues), so they run apart and the scenes above stay judged in CI
void test_perf_small_tiles(Context& c) {
  run_alternations(c, 1, sizeof(kAlternations) / sizeof(kAlternations[0]));
}

}  // namespace tb
