// Top-level tests of tile-slot layouts: tile sizes, layer counts, clears, layout changes, resumes
// and reset on small tiles
#pragma once

#include "tb_tests.h"

namespace tb {

void test_slot_layers(Context& c);
void test_slot_clears(Context& c);
void test_slot_layouts(Context& c);
void test_slot_resume(Context& c);
void test_slot_reset(Context& c);

}  // namespace tb
