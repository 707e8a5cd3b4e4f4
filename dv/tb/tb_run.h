// One scene through the block: model run, register setup, run to idle and every check
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <string>
#include <tuple>
#include <unordered_map>
#include <vector>

#include "dm_model.h"
#include "dm_scene.h"
#include "tb_env.h"

namespace tb {

// Draw whose triangles form a closed mesh: every sample of the rectangle [x0, x1) x [y0, y1)
// is covered by exactly one of its triangles, and no sample by two
struct MeshCheck {
  uint16_t draw_id = 0;
  uint32_t width = 0;  // render area
  uint32_t height = 0;
  uint32_t x0 = 0, y0 = 0, x1 = 0, y1 = 0;
  unsigned samples = 1;
};

struct CheckOptions {
  bool image = true;
  bool lists = true;
  bool groups = true;
  bool registers = true;
  std::vector<MeshCheck> meshes;
  uint64_t max_cycles = 3000000;
  bool wait_for_idle = true;
};

// Figures gathered at the group port
struct GroupStats {
  uint64_t groups = 0;
  uint64_t pixels = 0;       // covered pixels
  uint64_t first_cycle = 0;  // of the first and last group
  uint64_t last_cycle = 0;
  uint64_t triangles = 0;    // distinct triangles seen
  double max_bary_error = 0.0;
  uint64_t bary_pixels = 0;  // pixels inside the bound's conditions
  uint64_t tile_changes = 0;
  uint64_t max_tile_gap = 0;
  uint64_t gap_sum = 0;
  uint64_t gaps_over_16 = 0;
};

class SceneRun {
 public:
  SceneRun(Env& env, const dm::Scene& scene, const CheckOptions& options);
  ~SceneRun();

  // Runs the model and loads memory and vertices (call before the block starts)
  void prepare();
  // Registers and CTRL.ENABLE, with CMD_WPTR past the whole stream or at wptr when given
  void start(int64_t wptr = -1);
  // Runs until the block is idle with the command ring consumed; false on a time-out
  bool run_to_idle();
  // Every end check
  void check();
  // All three
  bool run();

  const dm::RunResult& expected() const { return expected_; }
  const GroupStats& groups() const { return stats_; }
  uint64_t status_probes() const { return status_probes_; }
  uint32_t status_bits_seen() const { return status_bits_seen_; }
  uint64_t groups_matched() const { return stream_matched_; }
  uint64_t start_cycle = 0;
  uint64_t end_cycle = 0;

 private:
  using TriangleKey = std::tuple<uint16_t, uint32_t, uint32_t, uint32_t>;

  void on_group(uint64_t cycle, const GroupPins& group);
  void on_irq(uint32_t causes);
  void check_lists_now(size_t pass, size_t job, const char* when);
  void check_registers();
  void check_image();
  void describe_image_diff(const dm::SurfaceRange& range);
  void check_coverage();
  void match_group(const GroupPins& group);
  void check_group_stream_end();
  void check_resolve();
  void check_write_ranges();
  void probe_status();

  Env& env_;
  dm::Scene scene_;
  CheckOptions options_;
  dm::Memory model_memory_;
  dm::RunResult expected_;
  bool prepared_ = false;

  std::map<TriangleKey, int> triangle_of_;  // -2 when two triangles share the key
  std::unordered_map<uint16_t, dm::BeState> state_of_draw_;
  std::vector<std::unordered_map<uint32_t, std::array<uint16_t, 16>>> seen_coverage_;
  std::vector<bool> triangle_seen_;
  std::unordered_map<uint64_t, int> last_at_quad_;
  std::vector<std::vector<uint8_t>> mesh_counts_;
  std::vector<std::pair<size_t, size_t>> partial_jobs_;  // (pass, job) announced by IRQ_PARTIAL
  size_t partial_cursor_ = 0;
  uint64_t last_tile_key_ = ~uint64_t(0);
  uint64_t previous_group_cycle_ = 0;
  GroupStats stats_;
  unsigned group_errors_ = 0;
  size_t stream_cursor_ = 0;  // next model group not yet met at the port
  unsigned stream_errors_ = 0;
  uint64_t stream_matched_ = 0;
  uint64_t groups_at_start_ = 0;
  // Fewest groups with the shader and AXI transactions in flight since the last STATUS probe,
  // in all and per client, and whether a draw was part taken throughout
  size_t probe_shader_min_ = 0;
  size_t probe_axi_min_ = 0;
  size_t probe_client_min_[5] = {};
  bool probe_inside_draw_ = false;
  void probe_update();
  bool probing_ = false;
  unsigned status_errors_ = 0;
  uint64_t status_probes_ = 0;
  uint32_t status_bits_seen_ = 0;  // OR of every STATUS read in traffic
};

// Packets of a command stream decoded back, for the harness's own bookkeeping
std::unordered_map<uint16_t, dm::BeState> draw_states_of(const std::vector<uint32_t>& commands);

// Writes the scene's register settings in an order that keeps the shares at 16 or below
void write_shares(Env& env, const uint32_t share[5]);

// Width and height of a tile size in pixels
void tile_extent(uint8_t tile_size, uint32_t* width, uint32_t* height);

// Tile loads and stores as seen at the AXI ports and the group port

constexpr uint64_t kNever = ~uint64_t(0);

class ResolveTraffic {
 public:
  // One line of a load (client 3 read) or a store (client 4 write). For a load, issued is the
  // AR handshake and done the last R beat; for a store, issued is the AW handshake, written the
  // last W beat and done the B response. A transfer that never finished keeps kNever.
  struct Line {
    uint64_t addr = 0;
    uint64_t requested = kNever;  // first cycle of ARVALID or AWVALID
    uint64_t issued = kNever;
    uint64_t written = kNever;
    uint64_t done = kNever;
    uint64_t tile = kNever;
    unsigned pair = 0;
  };

  // Per tile, keyed by pass << 40 | ty << 16 | tx
  struct Tile {
    uint64_t key = 0;
    int buffer = -1;
    uint8_t tile_size = dm::TILE_32X32;
    uint64_t group_first = kNever;
    uint64_t group_last = 0;
    std::vector<size_t> loads;   // indices into loads()
    std::vector<size_t> stores;  // indices into stores()
  };

  explicit ResolveTraffic(Env& env) : env_(env) {}
  ~ResolveTraffic();

  // The surfaces and draws of pass n, so that lines and groups find their tile. Passes must
  // not share surface bytes.
  void add_pass(unsigned n, const dm::PassState& pass, const std::vector<uint16_t>& draw_ids);
  // Chains onto the AXI, cycle and group hooks; call after SceneRun::start
  void attach();
  void detach();

  const std::vector<Line>& loads() const { return loads_; }
  const std::vector<Line>& stores() const { return stores_; }
  const std::map<uint64_t, Tile>& tiles() const { return tiles_; }
  // Tiles with groups in the order of their first group
  std::vector<const Tile*> tiles_by_first_group() const;
  // For each of those tiles, the one before it in its buffer, or nullptr
  std::vector<const Tile*> previous_in_buffer(const std::vector<const Tile*>& order) const;
  // Load reads in flight and load lines landed so far
  size_t loads_in_flight() const { return loads_in_flight_; }
  uint64_t loads_landed() const { return loads_landed_; }

  // The last W beat of a pair's stores in a tile, kNever when it has none or one is unwritten
  uint64_t pair_written(const Tile& tile, unsigned pair) const;

 private:
  struct Surface {
    unsigned pass = 0;
    uint64_t base = 0;
    uint32_t pitch = 0;
    uint32_t bytes_per_pixel = 4;
    uint32_t height = 0;
    uint32_t tile_w = 32;
    uint32_t tile_h = 32;
  };
  struct Placement {
    uint64_t tile = kNever;
    unsigned pair = 0;
  };

  Placement place(uint64_t addr) const;
  Tile& tile_of(uint64_t key);
  void on_address(const AxiEvent& event);
  void on_cycle();
  void on_group(uint64_t cycle, const GroupPins& group);

  Env& env_;
  bool attached_ = false;
  std::vector<Surface> surfaces_;
  std::map<uint16_t, unsigned> pass_of_draw_;
  std::map<unsigned, dm::PassState> passes_;
  std::vector<Line> loads_;
  std::vector<Line> stores_;
  std::map<uint64_t, Tile> tiles_;
  std::map<uint32_t, size_t> read_of_id_;   // port << 11 | AXI ID
  std::map<uint32_t, size_t> write_of_id_;
  std::deque<int64_t> write_order_[kAxiPorts];  // store index, or -1 for another client
  unsigned write_beats_[kAxiPorts] = {};
  uint64_t ar_since_[kAxiPorts] = {kNever, kNever};
  uint64_t aw_since_[kAxiPorts] = {kNever, kNever};
  size_t loads_in_flight_ = 0;
  uint64_t loads_landed_ = 0;
};

}  // namespace tb
