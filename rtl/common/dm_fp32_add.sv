// FP32 adder, round to nearest even, subnormals read and written as zero.
//
// The operands are ordered by magnitude, the smaller one is aligned with guard,
// round and sticky bits and added or subtracted. A leading-zero count and the
// normalizing shift take one stage each, and rounding takes the last. Because
// every input is a multiple of the smallest subnormal, a sum below the smallest
// normal is exact and is flushed to zero. en_i low freezes the pipeline.

`include "dm_assert.svh"

module dm_fp32_add (
    input logic clk_i,
    input logic rst_ni,
    input logic en_i,

    input logic        valid_i,
    input logic [31:0] a_i,
    input logic [31:0] b_i,

    output logic        valid_o,
    output logic [31:0] result_o
);

  localparam int unsigned LATENCY = 6;
  localparam int unsigned ExpWidth = 10;
  localparam int unsigned SumWidth = 28;
  localparam int unsigned AlignMax = 27;
  localparam logic [31:0] QuietNan = 32'h7FC0_0000;

  typedef logic signed [ExpWidth-1:0] exp_t;

  // Special results and signs, decided in the first stage
  typedef struct packed {
    logic nan;
    logic inf_result;
    logic sign;
    logic zero_sign;
  } special_t;

  logic [LATENCY-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (en_i) begin
      valid_q <= {valid_q[LATENCY-2:0], valid_i};
    end
  end

  assign valid_o = valid_q[LATENCY-1];

  // Stage 1: unpack and order by magnitude
  logic a_zero;
  logic b_zero;
  logic a_inf;
  logic b_inf;
  logic a_nan;
  logic b_nan;
  logic [30:0] a_mag;
  logic [30:0] b_mag;
  logic a_larger;
  logic effective_sub;
  logic [7:0] diff_ab;
  logic [7:0] diff_ba;
  special_t s1_special;
  logic s1_sub;
  logic [7:0] s1_exp;
  logic [7:0] s1_diff;
  logic [23:0] s1_big_sig;
  logic [23:0] s1_small_sig;

  assign a_zero = (a_i[30:23] == 8'd0);
  assign b_zero = (b_i[30:23] == 8'd0);
  assign a_inf = (a_i[30:23] == 8'hFF) && (a_i[22:0] == '0);
  assign b_inf = (b_i[30:23] == 8'hFF) && (b_i[22:0] == '0);
  assign a_nan = (a_i[30:23] == 8'hFF) && (a_i[22:0] != '0);
  assign b_nan = (b_i[30:23] == 8'hFF) && (b_i[22:0] != '0);
  assign a_mag = a_zero ? '0 : a_i[30:0];
  assign b_mag = b_zero ? '0 : b_i[30:0];
  assign a_larger = (a_mag >= b_mag);
  assign effective_sub = a_i[31] ^ b_i[31];
  assign diff_ab = a_i[30:23] - b_i[30:23];
  assign diff_ba = b_i[30:23] - a_i[30:23];

  always_ff @(posedge clk_i) begin
    if (en_i && valid_i) begin
      s1_special.nan <= a_nan || b_nan || (a_inf && b_inf && effective_sub);
      s1_special.inf_result <= a_inf || b_inf;
      s1_special.sign <= (a_inf || (a_larger && !b_inf)) ? a_i[31] : b_i[31];
      s1_special.zero_sign <= a_i[31] && b_i[31];
      s1_sub <= effective_sub;
      s1_exp <= a_larger ? a_i[30:23] : b_i[30:23];
      s1_diff <= (a_zero || b_zero) ? 8'(AlignMax) : (a_larger ? diff_ab : diff_ba);
      s1_big_sig <= a_larger ? {!a_zero, a_mag[22:0]} : {!b_zero, b_mag[22:0]};
      s1_small_sig <= a_larger ? {!b_zero, b_mag[22:0]} : {!a_zero, a_mag[22:0]};
    end
  end

  // Stage 2: align the smaller operand; bits shifted out collapse into sticky
  logic [4:0] shift;
  logic [26:0] small_ext;
  logic [26:0] small_shifted;
  logic [26:0] lost_mask;
  special_t s2_special;
  logic s2_sub;
  logic [7:0] s2_exp;
  logic [23:0] s2_big_sig;
  logic [26:0] s2_small;

  assign shift = (s1_diff > 8'(AlignMax)) ? 5'(AlignMax) : s1_diff[4:0];
  assign small_ext = {s1_small_sig, 3'b000};
  assign small_shifted = small_ext >> shift;
  assign lost_mask = ~('1 << shift);

  always_ff @(posedge clk_i) begin
    if (en_i && valid_q[0]) begin
      s2_special <= s1_special;
      s2_sub <= s1_sub;
      s2_exp <= s1_exp;
      s2_big_sig <= s1_big_sig;
      s2_small <= {small_shifted[26:1], small_shifted[0] || ((small_ext & lost_mask) != '0)};
    end
  end

  // Stage 3: add or subtract; the larger magnitude comes first
  special_t s3_special;
  logic [7:0] s3_exp;
  logic [SumWidth-1:0] s3_sum;
  logic [SumWidth-1:0] big_ext;

  assign big_ext = {1'b0, s2_big_sig, 3'b000};

  always_ff @(posedge clk_i) begin
    if (en_i && valid_q[1]) begin
      s3_special <= s2_special;
      s3_exp <= s2_exp;
      s3_sum <= s2_sub ? big_ext - SumWidth'(s2_small) : big_ext + SumWidth'(s2_small);
    end
  end

  // Stage 4: leading zeros below the carry bit
  logic [4:0] lead_zeros;
  special_t s4_special;
  logic [7:0] s4_exp;
  logic [SumWidth-1:0] s4_sum;
  logic [4:0] s4_lead_zeros;

  always_comb begin
    lead_zeros = 5'(SumWidth - 1);
    for (int i = 0; i < SumWidth - 1; i++) begin
      if (s3_sum[i]) begin
        lead_zeros = 5'(SumWidth - 2 - i);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i && valid_q[2]) begin
      s4_special <= s3_special;
      s4_exp <= s3_exp;
      s4_sum <= s3_sum;
      s4_lead_zeros <= lead_zeros;
    end
  end

  // Stage 5: normalize
  logic [SumWidth-2:0] norm_shifted;
  special_t s5_special;
  logic s5_zero;
  exp_t s5_exp;
  exp_t s5_exp_inc;
  logic [23:0] s5_sig;
  logic s5_guard;
  logic s5_sticky;

  assign norm_shifted = s4_sum[SumWidth-2:0] << s4_lead_zeros;

  always_ff @(posedge clk_i) begin
    if (en_i && valid_q[3]) begin
      s5_special <= s4_special;
      s5_zero <= (s4_sum == '0);
      if (s4_sum[SumWidth-1]) begin
        s5_exp <= exp_t'(s4_exp) + exp_t'(1);
        s5_exp_inc <= exp_t'(s4_exp) + exp_t'(2);
        s5_sig <= s4_sum[27:4];
        s5_guard <= s4_sum[3];
        s5_sticky <= (s4_sum[2:0] != '0);
      end else begin
        s5_exp <= exp_t'(s4_exp) - exp_t'(s4_lead_zeros);
        s5_exp_inc <= exp_t'(s4_exp) - exp_t'(s4_lead_zeros) + exp_t'(1);
        s5_sig <= norm_shifted[26:3];
        s5_guard <= norm_shifted[2];
        s5_sticky <= (norm_shifted[1:0] != '0);
      end
    end
  end

  // Stage 6: round and pack
  logic round_up;
  // The hidden bit of the rounded significand is only checked by an assertion
  /* verilator lint_off UNUSEDSIGNAL */
  logic [24:0] rounded;
  /* verilator lint_on UNUSEDSIGNAL */
  logic carry;
  exp_t final_exp;
  logic [31:0] result_d;
  logic [31:0] result_q;

  assign round_up  = s5_guard && (s5_sticky || s5_sig[0]);
  assign rounded   = 25'(s5_sig) + 25'(round_up);
  assign carry     = rounded[24];
  assign final_exp = carry ? s5_exp_inc : s5_exp;

  always_comb begin
    if (s5_special.nan) begin
      result_d = QuietNan;
    end else if (s5_special.inf_result) begin
      result_d = {s5_special.sign, 8'hFF, 23'd0};
    end else if (s5_zero) begin
      result_d = {s5_special.zero_sign, 31'd0};
    end else if (final_exp >= exp_t'(255)) begin
      result_d = {s5_special.sign, 8'hFF, 23'd0};
    end else if (s5_exp <= exp_t'(0)) begin
      result_d = {s5_special.sign, 31'd0};
    end else begin
      result_d = {s5_special.sign, final_exp[7:0], rounded[22:0]};
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i && valid_q[4]) begin
      result_q <= result_d;
    end
  end

  assign result_o = result_q;

  // Checks
  `DM_ASSERT_KNOWN(a_ctrl_known, {en_i, valid_i})
  `DM_ASSERT_IMPL(a_in_known, en_i && valid_i, !$isunknown({a_i, b_i}))
  `DM_ASSERT_IMPL(
      a_round_hidden,
      valid_q[4] && !carry && !s5_zero && !s5_special.inf_result && !s5_special.nan && s5_exp > exp_t'(0),
      rounded[23])
  `DM_ASSERT_IMPL(
      a_tiny_exact,
      valid_q[4] && !s5_zero && !s5_special.inf_result && !s5_special.nan && s5_exp <= exp_t'(0),
      !s5_guard && !s5_sticky)

endmodule
