// Signed 24x24 multiply in three stages of 16x16 partial products

`include "dm_assert.svh"

module dm_setup_imul #(
    localparam int unsigned InW  = 24,
    localparam int unsigned OutW = 2 * InW
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   en_i,
    input  logic signed [ InW-1:0] a_i,
    input  logic signed [ InW-1:0] b_i,
    output logic signed [OutW-1:0] product_o
);

  localparam int unsigned LowW = 16;
  localparam int unsigned HighW = InW - LowW;

  // Partial products: low halves unsigned, high halves signed
  logic        [  2*LowW-1:0] low_low_q;
  logic signed [LowW+HighW:0] low_high_q;
  logic signed [LowW+HighW:0] high_low_q;
  logic signed [ 2*HighW-1:0] high_high_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      low_low_q   <= a_i[LowW-1:0] * b_i[LowW-1:0];
      low_high_q  <= $signed({1'b0, a_i[LowW-1:0]}) * $signed(b_i[InW-1:LowW]);
      high_low_q  <= $signed(a_i[InW-1:LowW]) * $signed({1'b0, b_i[LowW-1:0]});
      high_high_q <= $signed(a_i[InW-1:LowW]) * $signed(b_i[InW-1:LowW]);
    end
  end

  // Cross terms
  localparam int unsigned UpperW = OutW - LowW;

  logic signed [LowW+HighW+1:0] cross_q;
  logic        [      LowW-1:0] low_low_top_q;
  logic        [      LowW-1:0] low_low_bottom_q;
  logic signed [   2*HighW-1:0] high_high_d_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      cross_q          <= (LowW + HighW + 2)'(low_high_q) + (LowW + HighW + 2)'(high_low_q);
      low_low_top_q    <= low_low_q[2*LowW-1:LowW];
      low_low_bottom_q <= low_low_q[LowW-1:0];
      high_high_d_q    <= high_high_q;
    end
  end

  // Final sum above the low 16 bits
  logic signed [UpperW-1:0] upper;

  assign upper = UpperW'({high_high_d_q, LowW'(0)}) + UpperW'(cross_q) +
      UpperW'({1'b0, low_low_top_q});

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      product_o <= {upper, low_low_bottom_q};
    end
  end

  `DM_ASSERT_KNOWN(a_en_known, en_i)

endmodule
