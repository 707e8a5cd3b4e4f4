// Small-triangle rate and tile gap scenes
#pragma once

#include "tb_tests.h"

namespace tb {

// One-pixel triangles over 128x128, then triangles of one 8x8 block each over 128x64, opaque,
// blended, with a partial write mask and with a random blend state, and the block scene depth
// tested opaque and blended, with the depth discarded or stored, stencil tested, and depth
// tested in a deep 4x layout of 32x16 tiles. Then dense and sparse tiles in turn over 256x128,
// in 32x32 tiles plain and depth tested, and in 16x16 tiles with one dense tile in eight.
void test_perf_small(Context& c);
void test_perf_small_tiles(Context& c);

}  // namespace tb
