// Assertion macros for modules with clk_i and rst_ni

`ifndef DM_ASSERT_SVH
`define DM_ASSERT_SVH

`ifndef SYNTHESIS

// The disable clause samples rst_ni on the clock, which the linter reports as
// mixed synchronous and asynchronous use of the reset, so each macro waives it.

`define DM_ASSERT(NAME, EXPR) \
  /* verilator lint_off SYNCASYNCNET */ \
  NAME: assert property (@(posedge clk_i) disable iff (!rst_ni) (EXPR)) \
    else $error("%m: assertion failed: %s", `"EXPR`"); \
  /* verilator lint_on SYNCASYNCNET */

`define DM_ASSERT_NEVER(NAME, EXPR) \
  /* verilator lint_off SYNCASYNCNET */ \
  NAME: assert property (@(posedge clk_i) disable iff (!rst_ni) !(EXPR)) \
    else $error("%m: forbidden condition: %s", `"EXPR`"); \
  /* verilator lint_on SYNCASYNCNET */

`define DM_ASSERT_KNOWN(NAME, EXPR) \
  /* verilator lint_off SYNCASYNCNET */ \
  NAME: assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(EXPR)) \
    else $error("%m: unknown value: %s", `"EXPR`"); \
  /* verilator lint_on SYNCASYNCNET */

`define DM_ASSERT_STABLE_HS(NAME, VALID, READY, DATA) \
  /* verilator lint_off SYNCASYNCNET */ \
  NAME: assert property (@(posedge clk_i) disable iff (!rst_ni) \
    ((VALID) && !(READY)) |=> ((VALID) && $stable(DATA))) \
    else $error("%m: %s dropped or changed before %s", `"VALID`", `"READY`"); \
  /* verilator lint_on SYNCASYNCNET */

`define DM_ASSERT_IMPL(NAME, ANT, CON) \
  /* verilator lint_off SYNCASYNCNET */ \
  NAME: assert property (@(posedge clk_i) disable iff (!rst_ni) (ANT) |-> (CON)) \
    else $error("%m: %s did not follow %s", `"CON`", `"ANT`"); \
  /* verilator lint_on SYNCASYNCNET */

`define DM_COVER(NAME, EXPR) \
  /* verilator lint_off SYNCASYNCNET */ \
  NAME: cover property (@(posedge clk_i) disable iff (!rst_ni) (EXPR)); \
  /* verilator lint_on SYNCASYNCNET */

// Elaboration-time parameter check, usable in any module scope
`define DM_STATIC_ASSERT(NAME, EXPR) \
  if (!(EXPR)) begin : NAME \
    $error("parameter check failed: %s", `"EXPR`"); \
  end

`else

`define DM_ASSERT(NAME, EXPR)
`define DM_ASSERT_NEVER(NAME, EXPR)
`define DM_ASSERT_KNOWN(NAME, EXPR)
`define DM_ASSERT_STABLE_HS(NAME, VALID, READY, DATA)
`define DM_ASSERT_IMPL(NAME, ANT, CON)
`define DM_COVER(NAME, EXPR)
`define DM_STATIC_ASSERT(NAME, EXPR)

`endif

`endif
