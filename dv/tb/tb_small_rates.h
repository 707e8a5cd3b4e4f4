// Small-triangle rate and tile gap scenes
#pragma once

#include "tb_tests.h"

namespace tb {

// One-pixel triangles over 128x128, then triangles of one 8x8 block each over 128x64, opaque,
// blended, with a partial write mask and with a random blend state, and the block scene depth
// tested opaque and blended, with the depth discarded or stored, stencil tested, and depth
// tested in a deep 4x layout of 32x16 tiles
void test_perf_small(Context& c);

}  // namespace tb
