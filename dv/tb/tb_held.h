// Groups that wait for their block in the scoreboard, behind the previous tile of their slot
#pragma once

#include "tb_tests.h"

namespace tb {

// Small triangles in layouts of one slot a buffer: one layer, several targets, 4x, deep 32x16
// at 4x, loaded colour, discards, depth and stencil draws mixed with untested ones, the shader
// returning youngest first and the shader back-pressured
void test_held_groups(Context& c);

}  // namespace tb
