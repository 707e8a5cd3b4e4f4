// Integer homogeneous triple of a vertex: 256 xh, 256 yh and w scaled by one power of two 2^k,
// chosen so the largest magnitude lands in [2^39, 2^40), and rounded to nearest even, in five
// stages.
//
// The largest component is always shifted left, so it stays exact. A smaller one may be shifted
// right, and then its value is below 2^24, so rounding and the sign are applied on 25 bits. A
// left-shifted value takes its sign before the shift, which keeps every adder narrow.

`include "dm_assert.svh"

module dm_pa_triple
  import dm_tbr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic en_i,

    input logic [FP32_W-1:0] xh_i,
    input logic [FP32_W-1:0] yh_i,
    input logic [FP32_W-1:0] w_i,

    output logic [2:0][HCOORD_W-1:0] triple_o,
    output logic [HSCALE_W-1:0] scale_exp_o,
    output logic finite_o
);

  localparam int unsigned ExpW = 10;
  localparam int unsigned SigW = 24;
  localparam int unsigned SignedSigW = SigW + 1;
  localparam int unsigned ShiftW = 6;
  // k = KTop - (largest biased exponent, with 8 added for x and y), held at KMax
  localparam int signed KTop = 39 + 127;
  localparam int signed KMax = 159;
  localparam int signed ScaleBias = 96;
  // Integer exponent of the significand's last place is e - 150 + k
  localparam int signed UnitExp = 150;
  localparam int unsigned RightLimit = SigW + 2;

  typedef logic signed [ExpW-1:0] exp_t;

  // Stage 1: exponents and the largest one
  logic [2:0][FP32_W-1:0] value;
  exp_t [2:0] exponent;
  logic [2:0] nonzero;
  exp_t largest;

  assign value = {w_i, yh_i, xh_i};

  always_comb begin
    largest = '0;
    for (int unsigned c = 0; c < 3; c++) begin
      nonzero[c]  = (value[c][30:23] != '0);
      exponent[c] = exp_t'({2'b00, value[c][30:23]}) + ((c < 2) ? exp_t'(SUBPIX_BITS) : exp_t'(0));
      if (nonzero[c] && (exponent[c] > largest)) begin
        largest = exponent[c];
      end
    end
  end

  logic [2:0][FP32_W-1:0] s1_value_q;
  exp_t [2:0] s1_exponent_q;
  logic [2:0] s1_nonzero_q;
  exp_t s1_largest_q;
  logic s1_finite_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s1_value_q    <= value;
      s1_exponent_q <= exponent;
      s1_nonzero_q  <= nonzero;
      s1_largest_q  <= largest;
      s1_finite_q   <= (xh_i[30:23] != '1) && (yh_i[30:23] != '1);
    end
  end

  // Stage 2: scale and per-component shift
  exp_t k;

  always_comb begin
    if (s1_nonzero_q == '0) begin
      k = '0;
    end else if (exp_t'(KTop) - s1_largest_q > exp_t'(KMax)) begin
      k = exp_t'(KMax);
    end else begin
      k = exp_t'(KTop) - s1_largest_q;
    end
  end

  logic [2:0] s2_left_q;
  logic [2:0][ShiftW-1:0] s2_shift_q;
  logic [2:0][SignedSigW-1:0] s2_signed_q;
  logic [2:0][SigW-1:0] s2_magnitude_q;
  logic [2:0] s2_sign_q;
  logic [HSCALE_W-1:0] s2_scale_q;
  logic s2_finite_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      for (int unsigned c = 0; c < 3; c++) begin
        exp_t place;
        logic [SigW-1:0] magnitude;
        place = s1_exponent_q[c] - exp_t'(UnitExp) + k;
        magnitude = s1_nonzero_q[c] ? {1'b1, s1_value_q[c][22:0]} : '0;
        s2_left_q[c] <= (place >= 0);
        if (place >= 0) begin
          s2_shift_q[c] <= ShiftW'(place);
        end else if (-place > exp_t'(RightLimit)) begin
          s2_shift_q[c] <= ShiftW'(RightLimit);
        end else begin
          s2_shift_q[c] <= ShiftW'(-place);
        end
        s2_signed_q[c] <= s1_value_q[c][31] ? -{1'b0, magnitude} : {1'b0, magnitude};
        s2_magnitude_q[c] <= magnitude;
        s2_sign_q[c] <= s1_value_q[c][31];
      end
      s2_scale_q  <= HSCALE_W'(k + exp_t'(ScaleBias));
      s2_finite_q <= s1_finite_q;
    end
  end

  // Stage 3: shift; a right shift keeps its round and sticky bits
  logic [2:0] s3_left_q;
  logic [2:0][HCOORD_W-1:0] s3_shifted_q;
  logic [2:0][SigW-1:0] s3_integer_q;
  logic [2:0] s3_round_q;
  logic [2:0] s3_sticky_q;
  logic [2:0] s3_sign_q;
  logic [HSCALE_W-1:0] s3_scale_q;
  logic s3_finite_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      for (int unsigned c = 0; c < 3; c++) begin
        logic [2*SigW+RightLimit-1:0] wide;
        wide = {s2_magnitude_q[c], {(SigW + RightLimit) {1'b0}}} >> s2_shift_q[c];
        s3_left_q[c] <= s2_left_q[c];
        s3_shifted_q[c] <= HCOORD_W'($signed(s2_signed_q[c])) <<< s2_shift_q[c];
        s3_integer_q[c] <= wide[SigW+RightLimit+:SigW];
        s3_round_q[c] <= wide[SigW+RightLimit-1];
        s3_sticky_q[c] <= (wide[SigW+RightLimit-2:0] != '0);
        s3_sign_q[c] <= s2_sign_q[c];
      end
      s3_scale_q  <= s2_scale_q;
      s3_finite_q <= s2_finite_q;
    end
  end

  // Stage 4: round to nearest even
  logic [2:0] s4_left_q;
  logic [2:0][HCOORD_W-1:0] s4_shifted_q;
  logic [2:0][SigW:0] s4_rounded_q;
  logic [2:0] s4_sign_q;
  logic [HSCALE_W-1:0] s4_scale_q;
  logic s4_finite_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      for (int unsigned c = 0; c < 3; c++) begin
        logic up;
        up = s3_round_q[c] && (s3_sticky_q[c] || s3_integer_q[c][0]);
        s4_left_q[c] <= s3_left_q[c];
        s4_shifted_q[c] <= s3_shifted_q[c];
        s4_rounded_q[c] <= {1'b0, s3_integer_q[c]} + (SigW + 1)'(up);
        s4_sign_q[c] <= s3_sign_q[c];
      end
      s4_scale_q  <= s3_scale_q;
      s4_finite_q <= s3_finite_q;
    end
  end

  // Stage 5: sign of a right-shifted value
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      for (int unsigned c = 0; c < 3; c++) begin
        if (s4_left_q[c]) begin
          triple_o[c] <= s4_shifted_q[c];
        end else if (s4_sign_q[c]) begin
          triple_o[c] <= HCOORD_W'($signed(-{1'b0, s4_rounded_q[c]}));
        end else begin
          triple_o[c] <= HCOORD_W'(s4_rounded_q[c]);
        end
      end
      scale_exp_o <= s4_scale_q;
      finite_o    <= s4_finite_q;
    end
  end

  `DM_ASSERT_KNOWN(a_en_known, en_i)

endmodule
