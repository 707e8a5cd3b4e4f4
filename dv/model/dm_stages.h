// Stages of the reference model, shared between its source files
#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "dm_memory.h"
#include "dm_model.h"
#include "dm_packets.h"
#include "dm_scene.h"

namespace dm {

// Sample offsets of a 4x pass in 1/256 pixel
extern const int kSampleOffsetX[4];
extern const int kSampleOffsetY[4];

inline int64_t floor_div(int64_t a, int64_t b) {
  const int64_t q = a / b;
  return (a % b != 0 && ((a < 0) != (b < 0))) ? q - 1 : q;
}
inline int64_t ceil_div(int64_t a, int64_t b) { return -floor_div(-a, b); }

struct PixelBox {
  int64_t x0 = 1;
  int64_t y0 = 1;
  int64_t x1 = 0;
  int64_t y1 = 0;
  bool empty() const { return x0 > x1 || y0 > y1; }
};

// Pixels that can hold a covered sample, before any clamp
PixelBox pixel_box(const int32_t vx[3], const int32_t vy[3], bool msaa4);
PixelBox intersect(const PixelBox& box, int64_t x0, int64_t y0, int64_t x1, int64_t y1);

// Primitive assembly: the screen-path snap and the homogeneous triple of one vertex
struct TransformedVertex {
  Vertex clip;
  bool finite = false;
  bool snapped = false;
  uint32_t xh = 0;  // homogeneous screen coordinates, FP32
  uint32_t yh = 0;
  int64_t X = 0;  // triple: (X, Y, 1) when snapped
  int64_t Y = 0;
  int64_t W = 1;
  int k = 0;  // scale_exp - 96
};

TransformedVertex transform_vertex(const Vertex& vertex, const FeState& fe);

enum class TriangleFate { kNan, kFrustum, kZeroArea, kCulled, kSetup };

struct AssembledTriangle {
  TransformedVertex v[3];
  TriangleFate fate = TriangleFate::kSetup;
  bool homogeneous = false;
  __int128 det = 0;
  bool front_facing = false;
};

AssembledTriangle classify_triangle(const TransformedVertex& v0, const TransformedVertex& v1,
                                    const TransformedVertex& v2, const FeState& fe);

// Builds the triangles of one draw in assembly order
std::vector<std::array<size_t, 3>> assemble(const DrawCmd& draw, const std::vector<Vertex>& vertices);

// Setup
struct PrimitiveRecord {
  uint8_t kind = REC_SCREEN;
  ScreenRecord screen;
  HomogRecord homog;
};

struct SetupTriangle {
  TriangleGeometry geometry;
  PrimitiveRecord record;
  PixelBox box;  // clamped to the render area, empty encoding 1, 1, 0, 0
};

SetupTriangle setup_triangle(const AssembledTriangle& tri, uint32_t width, uint32_t height,
                             bool msaa4);

// Binner: one beat per 2x2 step with a listed bin
struct BinHit {
  bool valid = false;
  uint32_t bx = 0;
  uint32_t by = 0;
};
using BinBeat = std::array<BinHit, 4>;

bool bin_listed(const TriangleGeometry& geometry, uint32_t bx, uint32_t by, bool msaa4);
std::vector<BinBeat> bin_triangle(const SetupTriangle& tri, bool msaa4);

// Bin grid and header order
struct BinGrid {
  uint32_t bins_x = 0;
  uint32_t bins_y = 0;
  uint32_t header_bytes = 0;
  std::vector<std::pair<uint32_t, uint32_t>> order;  // (bx, by) of header i
};

BinGrid bin_grid(const PassState& pass);

// List writer: allocation, records, chunks, headers and jobs of one pass ring
class ListWriter {
 public:
  using JobSink = std::function<void(JobLists& job)>;

  ListWriter(Memory& mem, const Scene& scene, std::vector<AxiErrorRecord>& errors, JobSink sink)
      : mem_(mem), scene_(scene), errors_(errors), sink_(std::move(sink)) {}

  void begin_pass(const PassState& pass);
  void state_change(const BeState& state);
  // A triangle's beats; triangle is its index in RunResult::triangles
  void triangle(const PrimitiveRecord& record, const std::vector<BinBeat>& beats,
                int32_t triangle);
  void end_pass();
  uint32_t partial_renders() const { return partial_renders_; }
  bool ring_error() const { return ring_error_; }

 private:
  struct BinState {
    bool has_chunk = false;
    uint32_t chunk_index = 0;   // k of the current chunk
    uint32_t chunk_offset = 0;  // ring offset of the current chunk
    uint32_t chunk_used = 0;    // entries in the current chunk
    uint32_t head_chunk = 0;
    uint32_t entry_count = 0;
    std::vector<ListEntry> entries;
  };

  bool allocate(uint32_t bytes, uint32_t* offset);
  void start_job();
  void finish_job(bool partial);
  void write_bytes(uint32_t offset, const uint8_t* bytes, size_t n);
  void write_dword(uint32_t offset, uint32_t value);
  bool job_holds_other_records(int32_t triangle) const;
  void beat(const std::vector<BinHit>& hits, const PrimitiveRecord& record, int32_t triangle);

  Memory& mem_;
  const Scene& scene_;
  std::vector<AxiErrorRecord>& errors_;
  JobSink sink_;

  PassState pass_;
  BinGrid grid_;
  std::map<std::pair<uint32_t, uint32_t>, uint32_t> bin_index_;
  bool in_pass_ = false;
  bool first_job_of_pass_ = true;
  bool dead_ = false;  // a ring error stopped every allocation until the pass ends
  bool job_error_ = false;
  bool ring_error_ = false;

  BeState current_state_;
  bool state_present_ = false;
  uint32_t state_line_ = 0;

  uint32_t alloc_ = 0;
  std::vector<BinState> bins_;
  bool records_in_job_ = false;  // the current triangle's records are in this job
  uint32_t record_line_ = 0;
  int32_t last_record_triangle_ = -1;
  uint32_t triangles_with_records_ = 0;
  uint32_t job_id_ = 0;
  uint32_t partial_renders_ = 0;
};

// Tile fetch of one bin's list: records and state records in list order
struct FetchedPrimitive {
  uint32_t record_line = 0;
  uint8_t kind = REC_SCREEN;
  ScreenRecord record;
  HomogRecord homog;
  BeState state;
};

struct FetchOutcome {
  std::vector<FetchedPrimitive> primitives;
  bool read_error = false;     // the list ended early on a failed read
  bool pointer_error = false;  // the list ended early on a pointer outside the ring
  std::vector<AxiErrorRecord> errors;
  // Failures on lines past the end that the fetcher may read ahead, addresses known
  std::vector<AxiErrorRecord> possible_errors;
  std::string reason;
};

// Walks a list as the fetcher does. scene may be null (no faults).
FetchOutcome fetch_list(const Memory& mem, const PassState& pass, const BinHeader& header,
                        const Scene* scene);

// Depth plane of the pixel section in fixed point with 72 fraction bits
struct DepthPlane {
  bool nan = false;
  __int128 z_ref = 0;
  __int128 dzdx = 0;
  __int128 dzdy = 0;
  int64_t x_ref = 0;
  int64_t y_ref = 0;
  bool clamp = false;
};

DepthPlane depth_plane(uint32_t z_ref, uint32_t dzdx, uint32_t dzdy, int64_t x_ref, int64_t y_ref,
                       bool clamp);
DepthPlane depth_plane(const ScreenRecord& record);
// D24 of a sample, or false when the depth range (or a NaN in the plane) removes the sample
bool sample_depth(const DepthPlane& plane, int64_t sx, int64_t sy, uint32_t* d24);

bool compare_passes(uint8_t func, uint32_t incoming, uint32_t stored);
uint8_t stencil_apply(uint8_t op, uint8_t stored, uint8_t ref_value);

// Colour formats
uint64_t blend_color(uint8_t format, const BlendTarget& blend, uint64_t blend_constant,
                     uint64_t source, uint64_t stored);
uint64_t resolve_color(uint8_t format, const uint64_t samples[4]);
uint64_t resolve_clear(uint8_t format, uint64_t clear);

// Back end: renders a job into memory
struct BackEndStats {
  uint32_t tiles = 0;
  uint32_t groups_min = 0;
  uint32_t groups_max = 0;
};

class BackEnd {
 public:
  BackEnd(Memory& mem, const Scene& scene, std::vector<AxiErrorRecord>& errors)
      : mem_(mem), scene_(scene), errors_(errors) {}

  void begin_pass(const PassState& pass);
  void render_job(const JobLists& job);
  // Coverage gathered per triangle, sorted by block row and column
  void export_coverage(std::vector<TriangleResult>& triangles);
  // Groups in port order, moved out
  std::vector<ExpectedGroup> take_groups() { return std::move(groups_); }

  bool keep_coverage = true;
  BackEndStats stats;
  // Fetch failures that read-ahead may meet besides those in the error list
  std::vector<AxiErrorRecord> possible_errors;

 private:
  struct TileBuffer {
    int64_t x0 = 0;  // first pixel of the tile
    int64_t y0 = 0;
    int64_t width = 0;  // tile size
    int64_t height = 0;
    uint32_t tx = 0;
    uint32_t ty = 0;
    uint8_t slot = 0;
    uint8_t buffer = 0;
    // Its blocks may not be ready when its first groups arrive, so its depth and stencil tests
    // may be late
    bool may_wait = false;
    int64_t x_end = 0;  // end of the tile within the render area
    int64_t y_end = 0;
    unsigned samples = 1;
    std::vector<uint64_t> color[kMaxTargets];
    std::vector<uint32_t> depth_stencil;
    std::vector<uint8_t> may_be_late;  // per quad location, row-major over the tile
    size_t at(int64_t x, int64_t y, unsigned s) const {
      return size_t(((y - y0) * width + (x - x0)) * samples + s);
    }
  };

  TileBuffer make_tile(uint32_t tx, uint32_t ty) const;
  void render_tile(const JobLists& job, size_t bin, const BinHeader& header, TileBuffer& tile,
                   bool touched);
  void empty_tile(TileBuffer& tile, bool touched);
  void take_slot(TileBuffer& tile, bool touched);
  void prepare(TileBuffer& tile, bool touched);
  void rasterize(TileBuffer& tile, const FetchedPrimitive& prim, int32_t triangle);
  void store(const TileBuffer& tile, bool partial);

  // Surface access with fault bookkeeping
  uint64_t color_address(unsigned slot, int64_t x, int64_t y) const;
  uint64_t color_ms_address(unsigned slot, int64_t x, int64_t y, unsigned s) const;
  uint64_t depth_address(int64_t x, int64_t y, unsigned s) const;
  uint64_t load(uint64_t addr, unsigned bytes);
  void store_bytes(uint64_t addr, uint64_t value, unsigned bytes);
  void note_error(uint8_t client, uint64_t addr, bool write);

  Memory& mem_;
  const Scene& scene_;
  std::vector<AxiErrorRecord>& errors_;
  PassState pass_;
  BinGrid grid_;
  unsigned targets_ = 0;  // enabled colour targets, so return beats per group
  bool deep_ = false;     // more than four colour layers
  // Slot order from reset, and the blocks of each buffer that a tile has held, counting the
  // words of layers 4 to 7 of a deep tile as those of blocks 8 to 15
  bool slot_taken_ = false;
  uint8_t slot_ = 0;
  uint8_t layout_ = 0;
  uint16_t held_blocks_[2] = {0, 0};
  std::vector<uint8_t> touched_;
  std::map<int32_t, std::map<uint32_t, BlockCoverage>> raster_coverage_;
  std::map<int32_t, std::map<uint32_t, BlockCoverage>> blended_coverage_;
  std::vector<ExpectedGroup> groups_;
  std::map<std::pair<uint8_t, uint64_t>, bool> noted_errors_;
  std::set<std::pair<uint64_t, bool>> noted_possible_;
};

}  // namespace dm
