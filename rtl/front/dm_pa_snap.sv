// FP32 screen coordinate to 1/256 pixel, rounded to nearest even, with the guard-band test.
//
// The first stage shifts the significand right so that 8 fraction bits remain, keeping the
// round and sticky bits. The second rounds, applies the sign and checks the range. Values of
// 2^13 and above can only land inside the band at exactly -8192, so the shift never goes left.

`include "dm_assert.svh"

module dm_pa_snap
  import dm_tbr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic en_i,

    input logic [FP32_W-1:0] value_i,

    output logic signed [COORD_W-1:0] coord_o,
    output logic                      in_band_o
);

  localparam int unsigned ExpW = 8;
  localparam int unsigned SigW = 24;
  localparam int unsigned ShiftW = 5;
  // Exponent at which one unit of the significand's last place is 1/256
  localparam int unsigned ExpUnit = 127 + 23 - SUBPIX_BITS;
  // Largest exponent that can still be inside the band
  localparam int unsigned ExpBandMax = ExpUnit - 2;
  localparam int unsigned ShiftMax = SigW + 2;

  // Stage 1: align
  logic [ExpW-1:0] exponent;
  logic [SigW-1:0] significand;
  logic [ShiftW-1:0] shift;
  logic [2*SigW-1:0] wide;
  logic [2*SigW-1:0] aligned;

  logic s1_sign_q;
  logic s1_zero_q;
  logic s1_out_q;
  logic [SigW-1:0] s1_int_q;
  logic s1_round_q;
  logic s1_sticky_q;

  assign exponent = value_i[30:23];
  assign significand = {1'b1, value_i[22:0]};
  assign shift = (exponent <= ExpW'(ExpUnit - ShiftMax)) ? ShiftW'(ShiftMax)
                                                          : ShiftW'(ExpW'(ExpUnit) - exponent);
  assign wide = {significand, {SigW{1'b0}}};
  assign aligned = wide >> shift;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_sign_q   <= 1'b0;
      s1_zero_q   <= 1'b1;
      s1_out_q    <= 1'b0;
      s1_int_q    <= '0;
      s1_round_q  <= 1'b0;
      s1_sticky_q <= 1'b0;
    end else if (en_i) begin
      s1_sign_q   <= value_i[31];
      s1_zero_q   <= (exponent == '0);
      s1_out_q    <= (exponent > ExpW'(ExpBandMax));
      s1_int_q    <= aligned[2*SigW-1:SigW];
      s1_round_q  <= aligned[SigW-1];
      s1_sticky_q <= |aligned[SigW-2:0];
    end
  end

  // Stage 2: round, sign and range. The range test compares before the rounding increment and
  // the negation folds into the same adder, so the stage holds one carry chain.
  localparam logic [SigW-1:0] LimitNegative = SigW'(-GUARD_BAND_MIN);
  localparam logic [SigW-1:0] LimitPositive = SigW'(GUARD_BAND_MAX);

  logic round_up;
  logic [SigW-1:0] limit;
  logic in_band;
  logic [COORD_W-1:0] operand;
  logic carry;

  assign round_up = s1_round_q && (s1_sticky_q || s1_int_q[0]);
  assign limit = s1_sign_q ? LimitNegative : LimitPositive;
  assign in_band = s1_zero_q
                || (!s1_out_q && ((s1_int_q < limit) || ((s1_int_q == limit) && !round_up)));
  assign operand = s1_sign_q ? ~COORD_W'(s1_int_q) : COORD_W'(s1_int_q);
  assign carry = s1_sign_q ? !round_up : round_up;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coord_o   <= '0;
      in_band_o <= 1'b0;
    end else if (en_i) begin
      in_band_o <= in_band;
      if (s1_zero_q || !in_band) begin
        coord_o <= '0;
      end else begin
        coord_o <= operand + COORD_W'(carry);
      end
    end
  end

endmodule
