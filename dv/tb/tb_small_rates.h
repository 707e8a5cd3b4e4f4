// Small-triangle rate and tile gap scenes
#pragma once

#include "tb_tests.h"

namespace tb {

// One-pixel triangles over 128x128, then triangles of one 8x8 block each over 128x64, opaque,
// blended, with a partial write mask and with a random blend state, and last depth tested with
// its gap printed only
void test_perf_small(Context& c);

}  // namespace tb
