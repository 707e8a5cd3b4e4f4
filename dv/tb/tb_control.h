// Top-level tests of the command processor's control: stops and command errors inside a pass,
// draw state across a dropped pass, and AXI IDs behind a response held back
#pragma once

#include "tb_tests.h"

namespace tb {

void test_stop_in_pass(Context& c);
void test_err_in_pass(Context& c);
void test_invalid_pass_state(Context& c);
void test_store_tag_held(Context& c);
void test_read_tag_held(Context& c);

}  // namespace tb
