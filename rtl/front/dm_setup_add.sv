// Wide adder a + b + carry_in, one 32-bit piece per stage; the latency is ceil(WIDTH / 32).

`include "dm_assert.svh"

module dm_setup_add #(
    parameter int unsigned WIDTH = 84
) (
    input logic clk_i,
    input logic rst_ni,
    input logic en_i,

    input logic [WIDTH-1:0] a_i,
    input logic [WIDTH-1:0] b_i,
    input logic             carry_i,

    output logic [WIDTH-1:0] sum_o
);

  localparam int unsigned PieceW = 32;
  localparam int unsigned Pieces = (WIDTH + PieceW - 1) / PieceW;
  localparam int unsigned WideW = Pieces * PieceW;

  function automatic logic [PieceW:0] add_piece(logic [WideW-1:0] left, logic [WideW-1:0] right,
                                                logic carry, int unsigned index);
    return {1'b0, left[index*PieceW+:PieceW]} + {1'b0, right[index*PieceW+:PieceW]}
         + (PieceW + 1)'(carry);
  endfunction

  logic [WideW-1:0] left_q[Pieces];
  logic [WideW-1:0] right_q[Pieces];
  logic [WideW-1:0] result_q[Pieces];
  logic carry_q[Pieces];

  // Stage 0 adds the first piece straight from the inputs
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      for (int unsigned q = 0; q < Pieces; q++) begin
        logic [WideW-1:0] left;
        logic [WideW-1:0] right;
        logic [WideW-1:0] result;
        logic carry;
        logic [PieceW:0] piece;
        if (q == 0) begin
          left   = WideW'(a_i);
          right  = WideW'(b_i);
          result = '0;
          carry  = carry_i;
        end else begin
          left   = left_q[q-1];
          right  = right_q[q-1];
          result = result_q[q-1];
          carry  = carry_q[q-1];
        end
        piece = add_piece(left, right, carry, q);
        result[q*PieceW+:PieceW] = piece[PieceW-1:0];
        left_q[q]   <= left;
        right_q[q]  <= right;
        result_q[q] <= result;
        carry_q[q]  <= piece[PieceW];
      end
    end
  end

  assign sum_o = result_q[Pieces-1][WIDTH-1:0];

  // Only the sum's own bits are read at the end
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_bits;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_bits = ^{carry_q[Pieces-1], left_q[Pieces-1], right_q[Pieces-1],
                         result_q[Pieces-1]};

  `DM_ASSERT_KNOWN(a_en_known, en_i)

endmodule
