// Two-operand sum cut into slices, one slice per stage with the carry registered in between.
//
// Slice s of the operands must arrive s cycles after slice zero, and slice s of the sum leaves
// one cycle after its operands, so sums chained one after another keep the same skew. The carry
// out of the top slice is dropped. COPIES registers of the sum are kept apart for a caller that
// spreads its readers over them.

`include "dm_assert.svh"

module dm_depth_sum #(
    parameter int unsigned SliceW = 40,
    parameter int unsigned Slices = 3,
    parameter int unsigned COPIES = 1
) (
    input logic clk_i,

    input  logic [Slices-1:0][SliceW-1:0] a_i,
    input  logic [Slices-1:0][SliceW-1:0] b_i,
    input  logic                          carry_i,
    output logic [COPIES-1:0][Slices-1:0][SliceW-1:0] sum_o
);

  logic [Slices-2:0] carry_q;

  for (genvar s = 0; s < Slices; s++) begin : gen_slice
    logic carry_in;
    logic [SliceW:0] total;

    if (s == 0) begin : gen_first
      assign carry_in = carry_i;
    end else begin : gen_next
      assign carry_in = carry_q[s-1];
    end

    // Prefix add, because synthesis of the whole design built these slices as ripple chains
    dm_row_add #(
        .WIDTH  (SliceW + 1),
        .ROWS   (3),
        .RESULTS(1)
    ) u_add (
        .rows_i({{1'b0, a_i[s]}, {1'b0, b_i[s]}, (SliceW + 1)'(carry_in)}),
        .sum_o (total)
    );

    if (COPIES == 1) begin : gen_one
      always_ff @(posedge clk_i) begin
        sum_o[0][s] <= total[SliceW-1:0];
      end
    end else begin : gen_copies
      for (genvar c = 0; c < COPIES; c++) begin : gen_copy
        (* dont_touch = "true" *) logic [SliceW-1:0] sum_q;

        always_ff @(posedge clk_i) begin
          sum_q <= total[SliceW-1:0];
        end

        assign sum_o[c][s] = sum_q;
      end
    end

    if (s + 1 < Slices) begin : gen_carry
      always_ff @(posedge clk_i) begin
        carry_q[s] <= total[SliceW];
      end
    end else begin : gen_top
      logic unused_carry;
      assign unused_carry = total[SliceW];
    end
  end

  `DM_STATIC_ASSERT(gen_slices_check, Slices >= 2 && COPIES >= 1)

endmodule
