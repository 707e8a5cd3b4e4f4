// Small-triangle rate and tile gap scenes
#pragma once

#include "tb_tests.h"

namespace tb {

// One-pixel triangles over 128x128, then triangles of one 8x8 block each over 128x64, opaque,
// blended and with a partial write mask
void test_perf_small(Context& c);

}  // namespace tb
