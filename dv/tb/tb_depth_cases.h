// Depth-plane corner scenes: plane coefficients at the ends of both fixed-point frames, reference
// vertices at the guard band, 4x sample positions and depth tests decided by one D24 step
#pragma once

#include "tb_tests.h"

namespace tb {

// The single-sample and 4x plane scenes and the far-corner scene, each from reset
void test_depth_extremes(Context& c);

}  // namespace tb
