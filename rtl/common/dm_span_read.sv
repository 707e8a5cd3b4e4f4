// Read of an array whose index can name more entries than the array holds

`include "dm_assert.svh"

module dm_span_read #(
    parameter type T = logic [7:0],
    parameter int unsigned ENTRIES = 3,
    parameter int unsigned INDEX_WIDTH = (ENTRIES > 1) ? $clog2(ENTRIES) : 1
) (
    // Only the range check uses the clock, reset and read_i
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk_i,
    input logic rst_ni,
    input logic read_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  T                       entries_i[ENTRIES],
    input  logic [INDEX_WIDTH-1:0] index_i,
    output T                       entry_o
);

  localparam int unsigned Span = 1 << INDEX_WIDTH;

  `DM_STATIC_ASSERT(gen_size_check, ENTRIES >= 1 && ENTRIES <= Span)

  // The array is padded to the whole range of the index with entries reading 0, so synthesis
  // sees no select that can pass the end. The index must still stay below ENTRIES.
  T span[Span];

  for (genvar e = 0; e < Span; e++) begin : gen_span
    if (e < ENTRIES) begin : gen_entry
      assign span[e] = entries_i[e];
    end else begin : gen_pad
      assign span[e] = '0;
    end
  end

  assign entry_o = span[index_i];

  // Checks
  if (ENTRIES != Span) begin : gen_range_check
    `DM_ASSERT_IMPL(a_index_range, read_i, index_i <= INDEX_WIDTH'(ENTRIES - 1))
  end

endmodule
