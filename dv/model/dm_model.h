// Transaction-level reference model of Dormouse-TBR
#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

#include "dm_memory.h"
#include "dm_packets.h"
#include "dm_scene.h"

namespace dm {

// A triangle after setup. Coordinates are in 1/256 pixel, edges are normalized so that the
// interior is positive (and reduced on the homogeneous path), and FP32 values are bit patterns.
// x and y hold the snapped vertices of a screen-path triangle only.
struct TriangleGeometry {
  bool homogeneous = false;
  int32_t x[3] = {0, 0, 0};
  int32_t y[3] = {0, 0, 0};
  bool det_positive = false;
  bool front_facing = false;
  int64_t a[3] = {0, 0, 0};
  int64_t b[3] = {0, 0, 0};
  int64_t c[3] = {0, 0, 0};
  bool tie[3] = {false, false, false};
  uint32_t z_ref = 0;
  uint32_t dzdx = 0;
  uint32_t dzdy = 0;
  int32_t x_ref = 0;
  int32_t y_ref = 0;
  bool clamp = false;
  uint32_t bary_scale[3] = {0, 0, 0};
  uint32_t index[3] = {0, 0, 0};

  int64_t edge(unsigned i, int64_t sx, int64_t sy) const { return a[i] * sx + b[i] * sy + c[i]; }
  bool inside(int64_t sx, int64_t sy) const;
};

// Edges, tie bits and orientation from snapped vertices (the record's vx, vy, det_positive)
TriangleGeometry geometry_from_record(const ScreenRecord& record);
// The homogeneous record's own edges and plane
TriangleGeometry geometry_from_homog(const HomogRecord& record);

// Which triangle: pass number (every PASS_BEGIN counts), draw number within the pass, triangle
// number within the draw (as built by assembly, rejected ones included), and the group fields
struct TriangleId {
  uint32_t pass = 0;
  uint32_t draw = 0;
  uint32_t prim = 0;
  uint16_t draw_id = 0;
  uint32_t index[3] = {0, 0, 0};
};

// Coverage of one 8x8 block, quad[qy * 4 + qx] with bit 4p + s for sample s of pixel p
struct BlockCoverage {
  uint16_t block_x = 0;
  uint16_t block_y = 0;
  uint16_t quad[16] = {};
};

struct TriangleResult {
  TriangleId id;
  TriangleGeometry geometry;
  // Samples inside the triangle, its tiles and the render area, in the bins that list it
  std::vector<BlockCoverage> raster;
  // Samples that passed depth range, discard, stencil and depth and were blended
  std::vector<BlockCoverage> blended;
};

// One list entry with what it points to: record for REC_SCREEN, homog for REC_HOMOGENEOUS
struct ListEntry {
  uint32_t record_line = 0;
  uint8_t kind = REC_SCREEN;
  ScreenRecord record;
  HomogRecord homog;
  BeState state;
  int32_t triangle = -1;  // index into RunResult::triangles; -1 when decoded from memory
};

// One group at the group port, as the rasterizer forms it and the depth unit passes it on.
// A group goes early with the coverage that survived its test, or late with the coverage inside
// the depth range. Groups of may_discard draws are always late. A group that tests depth or
// stencil in a tile that loads, or whose slot's words an earlier tile held, may go either way,
// and so may a group behind a group that can be late at one of its quads. The counts of both
// ways are kept.
struct ExpectedGroup {
  int32_t triangle = -1;  // index into RunResult::triangles
  uint32_t tile_x = 0;
  uint32_t tile_y = 0;
  uint8_t slot = 0;
  uint8_t buffer = 0;
  uint16_t block_x = 0;
  uint16_t block_y = 0;
  int8_t quad[4] = {-1, -1, -1, -1};  // qy * 4 + qx per slot, or -1
  uint16_t early[4] = {};
  uint16_t late[4] = {};
  bool can_be_early = true;
  bool can_be_late = false;
  uint16_t draw_id = 0;
  uint32_t index[3] = {0, 0, 0};
  bool front_facing = false;
  bool may_discard = false;
  uint8_t targets = 0;

  bool issued_early() const { return (early[0] | early[1] | early[2] | early[3]) != 0; }
  bool issued_late() const { return (late[0] | late[1] | late[2] | late[3]) != 0; }
  // Reaches the shader whichever way it goes
  bool certain() const {
    return (!can_be_early || issued_early()) && (!can_be_late || issued_late());
  }
  bool possible() const {
    return (can_be_early && issued_early()) || (can_be_late && issued_late());
  }
};

struct BinList {
  uint32_t bx = 0;
  uint32_t by = 0;
  BinHeader header;
  std::vector<ListEntry> entries;
};

// The lists of one job: every bin of the pass in header order, empty bins included
struct JobLists {
  uint32_t job_id = 0;
  bool first_of_pass = false;
  bool partial = false;
  bool last_of_pass = false;
  bool error = false;
  std::vector<BinList> bins;
};

struct PassResult {
  PassState state;
  uint32_t ring_offset = 0;  // of the PASS_BEGIN header
  bool valid = false;
  uint8_t cfg_error = CFG_ERR_NONE;
  bool ended = false;  // by its PASS_END or a command error
  uint32_t draws = 0;
  uint32_t partial_renders = 0;
  std::vector<JobLists> jobs;
};

struct AxiErrorRecord {
  uint8_t client = 0;
  uint8_t resp = 0;
  uint64_t addr = 0;
  bool pointer = false;
};

struct RunResult {
  std::vector<PassResult> passes;
  std::vector<TriangleResult> triangles;
  // Every group the back end forms, reaching the shader or not, in group port order
  std::vector<ExpectedGroup> groups;

  // Counters at the end. counters_max differs from counters only where the value depends on
  // timing (CNT_GROUPS, when a group can be early or late).
  uint32_t counters[kNumCounters] = {};
  uint32_t counters_max[kNumCounters] = {};

  // Command processor
  uint8_t cmd_error = CMD_ERR_NONE;
  uint32_t cmd_error_offset = 0;
  uint32_t cmd_rptr = 0;
  bool halted = false;
  bool waiting_for_packet = false;  // the last packet is not covered by the write pointer
  size_t vertices_consumed = 0;

  uint8_t cfg_error = CFG_ERR_NONE;

  // Every memory error the run meets, in program order. AXI_ERROR records the first one to
  // arrive, which is one of these.
  std::vector<AxiErrorRecord> axi_errors;
  // Failed reads that the tile fetcher may meet when it reads ahead of the end of a list. Any
  // of them can be recorded first as well.
  std::vector<AxiErrorRecord> axi_errors_possible;

  // IRQ_STATUS with nothing cleared by software, without IRQ_TAG_ERROR
  uint32_t irq_status = 0;

  // Expected value of a register after the run (offset as in the register map). False for a
  // register whose value the model does not predict (STATUS busy bits, TAG_ERROR, AXI_ERROR
  // when several errors can come first).
  bool expected_register(uint32_t offset, uint32_t* value) const;

  std::vector<std::string> notes;
};

class Model {
 public:
  explicit Model(Memory& mem) : mem_(mem) {}

  // Runs the scene in program order. mem is first set to the scene's initial image with the
  // command ring written, then holds every byte the block writes: lists in the pass rings and
  // every surface.
  RunResult run(const Scene& scene);

  // Per-triangle coverage costs memory on very large scenes
  bool keep_coverage = true;

 private:
  Memory& mem_;
};

// Barycentrics of the pixel centre (px, py) in double precision from the exact edge values and
// the FP32 barycentric scales. Returns the allowed error (2^-14) when the bound applies (centre
// inside, every E_i >= 0 and every W_i a normal FP32 number), or -1 when no bound is given.
double bary_reference(const TriangleGeometry& geometry, uint32_t px, uint32_t py, double* b1,
                      double* b2);

// Depth z/w of the pixel centre (px, py) as the group port shows it (FP32 bits)
uint32_t group_depth(const TriangleGeometry& geometry, uint32_t px, uint32_t py);

// The groups of one block in group order: slot i of group k holds the quad index (qy * 4 + qx)
// of the k-th covered quad of parity class i, or -1
std::vector<std::array<int, 4>> groups_of_block(const uint16_t quad[16]);

// Decodes the lists of a pass ring as the block left them after a job: headers, chunks,
// records and state records. Job flags are left at their defaults. Returns false with a reason
// when a pointer leaves the ring or a count cannot be right.
bool decode_lists(const Memory& mem, const PassState& pass, JobLists* out, std::string* error);

// Compares the lists bin by bin; describes the first difference
bool compare_lists(const JobLists& expected, const JobLists& seen, std::string* diff);

}  // namespace dm
