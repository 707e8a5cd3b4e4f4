// FP32 reciprocal, correctly rounded to nearest even, subnormals read and
// written as zero.
//
// A 128-entry seed table gives 1/x to about 8 bits for the significand x in
// [1, 2). Two Newton-Raphson steps, each of the form y + y * (1 - x * y), refine
// it to a truncated 25-bit quotient c that is exactly floor(2^48 / X) or one
// less (X is the 24-bit significand). The remainder 2^48 - c * X, needed only
// modulo 2^27, decides between the two and therefore the rounding. An exact
// power of two bypasses the iteration. en_i low freezes the pipeline.

`include "dm_assert.svh"

module dm_fp32_recip (
    input logic clk_i,
    input logic rst_ni,
    input logic en_i,

    input logic        valid_i,
    input logic [31:0] a_i,

    output logic        valid_o,
    output logic [31:0] result_o
);

  localparam int unsigned LATENCY = 11;
  localparam int unsigned SeedIndexBits = 7;
  localparam int unsigned SeedFracBits = 10;
  localparam int unsigned SeedEntries = 1 << SeedIndexBits;
  localparam logic [31:0] QuietNan = 32'h7FC0_0000;

  // Seed for the interval [lo, hi): 2 / (lo + hi) rounded to SeedFracBits
  typedef logic [SeedFracBits-1:0] seed_t;

  function automatic seed_t seed_value(int unsigned index);
    longint unsigned numerator;
    longint unsigned denominator;
    numerator   = 64'd1 << (SeedFracBits + SeedIndexBits + 1);
    denominator = 64'((2 << SeedIndexBits) + 2 * index + 1);
    return seed_t'((2 * numerator + denominator) / (2 * denominator));
  endfunction

  // Pipeline payload that rides along with the arithmetic; inf_result and zero
  // force the result
  typedef struct packed {
    logic       sign;
    logic       nan;
    logic       inf_result;
    logic       zero;
    logic       exact;
    logic [7:0] exp;
  } side_t;

  logic [LATENCY-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (en_i) begin
      valid_q <= {valid_q[LATENCY-2:0], valid_i};
    end
  end

  assign valid_o = valid_q[LATENCY-1];

  // Stage 1: unpack, result exponent and seed lookup
  logic in_zero;
  logic in_inf;
  logic in_nan;
  logic in_exact;
  logic [8:0] exact_exp;
  logic [8:0] inexact_exp;
  seed_t seed;
  side_t s1_side;
  logic [23:0] s1_x;
  seed_t s1_y0;

  assign in_zero     = (a_i[30:23] == 8'd0);
  assign in_inf      = (a_i[30:23] == 8'hFF) && (a_i[22:0] == '0);
  assign in_nan      = (a_i[30:23] == 8'hFF) && (a_i[22:0] != '0);
  assign in_exact    = (a_i[22:0] == '0);
  assign exact_exp   = 9'd254 - 9'(a_i[30:23]);
  assign inexact_exp = 9'd253 - 9'(a_i[30:23]);

  always_comb begin
    seed = '0;
    for (int unsigned i = 0; i < SeedEntries; i++) begin
      if (a_i[22:23-SeedIndexBits] == SeedIndexBits'(i)) begin
        seed = seed_value(i);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i && valid_i) begin
      s1_side.sign <= a_i[31];
      s1_side.nan <= in_nan;
      s1_side.inf_result <= in_zero;
      s1_side.zero <= in_inf || (in_exact ? (exact_exp[8] || exact_exp == '0)
                                          : (inexact_exp[8] || inexact_exp == '0));
      s1_side.exact <= in_exact;
      s1_side.exp <= in_exact ? exact_exp[7:0] : inexact_exp[7:0];
      s1_x <= {1'b1, a_i[22:0]};
      s1_y0 <= seed;
    end
  end

  // Stage 2: p1 = x * y0 with x cut to 16 bits
  side_t s2_side;
  logic [23:0] s2_x;
  seed_t s2_y0;
  logic [25:0] s2_p1;

  always_ff @(posedge clk_i) begin
    if (en_i && valid_q[0]) begin
      s2_side <= s1_side;
      s2_x <= s1_x;
      s2_y0 <= s1_y0;
      s2_p1 <= s1_x[23:8] * s1_y0;
    end
  end

  // Stage 3: t1 = y0 * (1 - p1); the complement stands in for the negation
  // Only bits 18:3 of the complement carry the error term; the bits above
  // are sign copies and the bits below are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic [25:0] p1_inv;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [15:0] e1;
  side_t s3_side;
  logic [23:0] s3_x;
  seed_t s3_y0;
  logic signed [25:0] s3_t1;

  assign p1_inv = ~s2_p1;
  assign e1 = signed'(p1_inv[18:3]);

  always_ff @(posedge clk_i) begin
    if (en_i && valid_q[1]) begin
      s3_side <= s2_side;
      s3_x <= s2_x;
      s3_y0 <= s2_y0;
      s3_t1 <= $signed({1'b0, s2_y0}) * e1;
    end
  end

  // Stage 4: y1 = y0 + t1 with 16 fraction bits
  side_t s4_side;
  logic [23:0] s4_x;
  logic [15:0] s4_y1;

  always_ff @(posedge clk_i) begin
    if (en_i && valid_q[2]) begin
      s4_side <= s3_side;
      s4_x <= s3_x;
      s4_y1 <= {s3_y0, 6'd0} + 16'(s3_t1 >>> 16);
    end
  end

  // Stage 5: partial products of x * y1
  side_t s5_side;
  logic [23:0] s5_x;
  logic [15:0] s5_y1;
  logic [23:0] s5_ph;
  logic [23:0] s5_pl;

  always_ff @(posedge clk_i) begin
    if (en_i && valid_q[3]) begin
      s5_side <= s4_side;
      s5_x <= s4_x;
      s5_y1 <= s4_y1;
      s5_ph <= s4_x[23:16] * s4_y1;
      s5_pl <= 24'((32'(s4_x[15:0]) * 32'(s4_y1)) >> 8);
    end
  end

  // Stage 6: p2 = x * y1 with 31 fraction bits
  side_t s6_side;
  logic [23:0] s6_x;
  logic [15:0] s6_y1;
  logic [31:0] s6_p2;

  always_ff @(posedge clk_i) begin
    if (en_i && valid_q[4]) begin
      s6_side <= s5_side;
      s6_x <= s5_x;
      s6_y1 <= s5_y1;
      s6_p2 <= {s5_ph, 8'd0} + 32'(s5_pl);
    end
  end

  // Stage 7: t2 = y1 * (1 - p2)
  // Bits 17:2 of the complement hold the error term, as in stage 3
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] p2_inv;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [15:0] e2;
  side_t s7_side;
  logic [23:0] s7_x;
  logic [15:0] s7_y1;
  logic signed [31:0] s7_t2;

  assign p2_inv = ~s6_p2;
  assign e2 = signed'(p2_inv[17:2]);

  always_ff @(posedge clk_i) begin
    if (en_i && valid_q[5]) begin
      s7_side <= s6_side;
      s7_x <= s6_x;
      s7_y1 <= s6_y1;
      s7_t2 <= $signed({1'b0, s6_y1}) * e2;
    end
  end

  // Stage 8: quotient estimate c = y1 + t2 with 25 fraction bits
  side_t s8_side;
  logic [23:0] s8_x;
  logic [24:0] s8_c;

  always_ff @(posedge clk_i) begin
    if (en_i && valid_q[6]) begin
      s8_side <= s7_side;
      s8_x <= s7_x;
      s8_c <= {s7_y1, 9'd0} + 25'(s7_t2 >>> 20);
    end
  end

  // Stage 9: partial products of c * x, low 27 bits only
  side_t s9_side;
  logic [23:0] s9_x;
  logic [24:0] s9_c;
  logic [26:0] s9_low;
  logic [10:0] s9_cross_a;
  logic [10:0] s9_cross_b;
  // The cross products matter only modulo 2^11
  /* verilator lint_off UNUSEDSIGNAL */
  logic [24:0] cx_ha;
  logic [23:0] cx_hb;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cx_ha = s8_c[24:16] * s8_x[15:0];
  assign cx_hb = s8_c[15:0] * s8_x[23:16];

  always_ff @(posedge clk_i) begin
    if (en_i && valid_q[7]) begin
      s9_side <= s8_side;
      s9_x <= s8_x;
      s9_c <= s8_c;
      s9_low <= 27'(s8_c[15:0]) * 27'(s8_x[15:0]);
      s9_cross_a <= cx_ha[10:0];
      s9_cross_b <= cx_hb[10:0];
    end
  end

  // Stage 10: cross terms and low part plus x
  side_t s10_side;
  logic [24:0] s10_c;
  logic [10:0] s10_cross;
  logic [26:0] s10_low_x;

  always_ff @(posedge clk_i) begin
    if (en_i && valid_q[8]) begin
      s10_side <= s9_side;
      s10_c <= s9_c;
      s10_cross <= s9_cross_a + s9_cross_b;
      s10_low_x <= s9_low + 27'(s9_x);
    end
  end

  // Stage 11: c * x + x - 2^48 is negative exactly when c is one short. It is
  // never zero, since X would then divide 2^48. Bit 0 of the corrected
  // quotient says on which side of the midpoint 1/x lies.
  // The result takes only the sign of the excess and the fraction bits of the
  // significand; the assertions read the rest
  /* verilator lint_off UNUSEDSIGNAL */
  logic [26:0] excess;
  logic [23:0] sig;
  /* verilator lint_on UNUSEDSIGNAL */
  logic c_short;
  logic [23:0] sig_down;
  logic [23:0] sig_up;
  logic [31:0] result_d;
  logic [31:0] result_q;

  assign excess   = s10_low_x + {s10_cross, 16'd0};
  assign c_short  = excess[26];
  assign sig_down = s10_c[24:1];
  assign sig_up   = s10_c[24:1] + 24'd1;
  assign sig      = (c_short || s10_c[0]) ? sig_up : sig_down;

  always_comb begin
    if (s10_side.nan) begin
      result_d = QuietNan;
    end else if (s10_side.inf_result) begin
      result_d = {s10_side.sign, 8'hFF, 23'd0};
    end else if (s10_side.zero) begin
      result_d = {s10_side.sign, 31'd0};
    end else if (s10_side.exact) begin
      result_d = {s10_side.sign, s10_side.exp, 23'd0};
    end else begin
      result_d = {s10_side.sign, s10_side.exp, sig[22:0]};
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i && valid_q[9]) begin
      result_q <= result_d;
    end
  end

  assign result_o = result_q;

  // Checks
  `DM_ASSERT_KNOWN(a_ctrl_known, {en_i, valid_i})
  `DM_ASSERT_IMPL(a_in_known, en_i && valid_i, !$isunknown(a_i))
  `DM_ASSERT_IMPL(a_excess_nonzero, valid_q[9] && !s10_side.exact, excess != '0)
  `DM_ASSERT_IMPL(
      a_sig_hidden,
      valid_q[9] && !s10_side.exact && !s10_side.nan && !s10_side.inf_result && !s10_side.zero,
      sig[23])

endmodule
