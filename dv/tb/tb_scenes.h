// Scenes for the top-level tests, built with the model's scene builder
#pragma once

#include <cstdint>
#include <vector>

#include "dm_scene.h"
#include "tb_run.h"
#include "tb_util.h"

namespace tb {

struct TestScene {
  dm::Scene scene;
  CheckOptions options;
};

// Address plan: pass n renders to kTargetBase + n * kTargetStride and lists into kRingBase +
// n * kRingStride, so every pass keeps its own surfaces and ring
constexpr uint64_t kTargetBase = 0x10000000ull;
constexpr uint64_t kTargetStride = 0x04000000ull;
constexpr uint64_t kDepthBase = 0x60000000ull;
constexpr uint64_t kRingBase = 0x80000000ull;
constexpr uint64_t kRingStride = 0x01000000ull;

uint32_t min_ring_size(uint32_t width, uint32_t height);

// Single-sample RGBA8 pass cleared to a random colour and stored resolved
dm::PassState rgba8_pass(Random& random, unsigned n, uint32_t width, uint32_t height);
// Depth and stencil cleared and stored, on the depth surfaces of pass n
void add_depth(dm::PassState& p, unsigned n, uint32_t clear_depth = 0xFFFFFF);
// Random colour target in slot k of pass n, with its own surfaces
void random_target(Random& random, dm::PassState& pass, unsigned n, unsigned k);
// Opaque draw state with the viewport of the area, no culling, blending off
dm::DrawState plain_state(uint32_t width, uint32_t height, uint16_t draw_id);
// A random blend, write mask and depth setting for one target slot
void random_blend(Random& random, dm::DrawState& state, bool depth, unsigned target = 0);
// Vertex at pixel position (x, y), y down, with clip w; exact when the area is a power of two
dm::Vertex vertex_at(uint32_t index, double x, double y, uint32_t width, uint32_t height,
                     float z = 0.5f, float w = 1.0f);

// Closed mesh over [0, width) x [0, height) from a jittered grid, as a triangle list
std::vector<dm::Vertex> grid_mesh(Random& random, uint32_t width, uint32_t height,
                                  unsigned cells_x, unsigned cells_y, uint32_t first_index,
                                  float z = 0.5f);
// Random triangles of sizes from a few pixels to max_size, as a triangle list
std::vector<dm::Vertex> random_triangles(Random& random, uint32_t width, uint32_t height,
                                         unsigned count, double max_size, uint32_t first_index);

TestScene scene_triangle(Random& random);
TestScene scene_quad(Random& random);
TestScene scene_mesh(Random& random);
TestScene scene_strips(Random& random);
TestScene scene_draws(Random& random);
TestScene scene_orders(Random& random);
TestScene scene_hd(Random& random);
TestScene scene_uhd(Random& random);
TestScene scene_slivers(Random& random);
TestScene scene_discard_order(Random& random);
// Two overlapping triangles of one draw blended over a cleared target
TestScene scene_blend_order(Random& random);
// The vertex with w = 0 of scene_w_zero, and the vertex behind the eye of scene_behind_eye,
// whose triangle spans all 64 tiles of the area
constexpr uint32_t kWZeroVertex = 5;
constexpr uint32_t kBehindEyeVertex = 2;
constexpr unsigned kBehindEyeTiles = 64;
TestScene scene_w_zero(Random& random);
TestScene scene_behind_eye(Random& random);
TestScene scene_nan(Random& random);
TestScene scene_ring_exhausted(Random& random, bool msaa4);
// 4x MSAA with resolved and sample surfaces stored, cleared and loaded
TestScene scene_msaa(Random& random);
// Pass settings that a random scene takes as given instead of drawing them
struct RandomShape {
  int tile_size = -1;
  int msaa4 = -1;
  unsigned targets = 0;  // one or two when zero, at most as many as fit the tile
  bool load = false;     // the first target and depth loaded, the other targets at random
};

// Random passes, tile sizes and orders, targets, draws, blend, depth and stencil states and
// topologies, each pass with at least one visible blended draw; size 0 small to 2 large
TestScene scene_random(Random& random, unsigned size, const RandomShape& shape = RandomShape());
// Each tile draws into its first block before and after a full-area mesh, so that with those
// groups held back at the shader the next tile of a buffer reaches block 0 early
TestScene scene_handoff(Random& random, uint8_t tile_size);
// Two loaded passes on one set of surfaces, partial renders in the first, so that every job
// loads what the job before it stored
TestScene scene_load_job_boundary(Random& random);
// Four loaded passes of 128x64 in 32x32, 32x16 and 16x16 tiles (the two smaller sizes in random
// order), then 32x32 again, each on surfaces of its own
TestScene scene_load_sizes(Random& random);

// Loads and stores at job and pass boundaries. Each scene's rings are sized with the model so
// that its passes break into the jobs given here.
//
// A one-tile and a two-tile pass, each in three jobs that all draw blended layers over the whole
// pass, so that every resumed tile loads colour and depth that the job before stored
TestScene scene_resume_small(Random& random);
// A 128x64 pass in three jobs whose second job draws into tiles the first did not, so that they
// are stored without a load, then a pass of 32x16 tiles in another order that clears and stores
// the same surfaces without loading them
TestScene scene_resume_untouched(Random& random);
// A 32x32 pass in serpentine order drawing most into its last bins, then a pass of 16x16 tiles in
// row-major order that loads what the first stored there
TestScene scene_pass_sizes(Random& random);
// A 4x pass in two jobs, the second drawing into one tile column only, so that the other touched
// tiles are resolved by streaming the samples that the first job stored, then a single-sample
// pass of 16x16 tiles that loads the resolved target, in RGBA8 or RGBA16F
TestScene scene_resume_msaa(Random& random, uint8_t format);
// A 512x1 pass of 16x16 tiles with one RGBA8 target in three jobs, each drawing blended layers
// over the whole pass, so that many one-line stores are in flight at each resume
TestScene scene_resume_small_tiles(Random& random);

}  // namespace tb
