// FP32 multiplier, round to nearest even, subnormals read and written as zero.
//
// The 24x24 significand product is built from four partial products of at most
// 16x16 bits, summed over two stages. The product is then normalized by at
// most one place and rounded in the last stage. en_i low freezes the pipeline.

`include "dm_assert.svh"

module dm_fp32_mul (
    input logic clk_i,
    input logic rst_ni,
    input logic en_i,

    input logic        valid_i,
    input logic [31:0] a_i,
    input logic [31:0] b_i,

    output logic        valid_o,
    output logic [31:0] result_o
);

  localparam int unsigned LATENCY = 5;
  localparam int unsigned ExpWidth = 10;
  localparam logic [31:0] QuietNan = 32'h7FC0_0000;

  typedef logic signed [ExpWidth-1:0] exp_t;

  // Special results, decided in the first stage
  typedef struct packed {
    logic nan;
    logic inf_result;
    logic zero;
    logic sign;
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

  // Stage 1: unpack and partial products
  logic a_zero;
  logic b_zero;
  logic a_inf;
  logic b_inf;
  logic a_nan;
  logic b_nan;
  logic [23:0] a_sig;
  logic [23:0] b_sig;
  special_t s1_special;
  exp_t s1_exp;
  logic [31:0] s1_ll;
  logic [23:0] s1_lh;
  logic [23:0] s1_hl;
  logic [15:0] s1_hh;

  assign a_zero = (a_i[30:23] == 8'd0);
  assign b_zero = (b_i[30:23] == 8'd0);
  assign a_inf  = (a_i[30:23] == 8'hFF) && (a_i[22:0] == '0);
  assign b_inf  = (b_i[30:23] == 8'hFF) && (b_i[22:0] == '0);
  assign a_nan  = (a_i[30:23] == 8'hFF) && (a_i[22:0] != '0);
  assign b_nan  = (b_i[30:23] == 8'hFF) && (b_i[22:0] != '0);
  // A zero operand forces the result in the last stage, so its significand is not cleared here,
  // which keeps the zero test off the multiplier inputs
  assign a_sig  = {1'b1, a_i[22:0]};
  assign b_sig  = {1'b1, b_i[22:0]};

  always_ff @(posedge clk_i) begin
    if (en_i && valid_i) begin
      s1_special.nan <= a_nan || b_nan || (a_inf && b_zero) || (b_inf && a_zero);
      s1_special.inf_result <= a_inf || b_inf;
      s1_special.zero <= a_zero || b_zero;
      s1_special.sign <= a_i[31] ^ b_i[31];
      s1_exp <= exp_t'(a_i[30:23]) + exp_t'(b_i[30:23]) - exp_t'(127);
      s1_ll <= a_sig[15:0] * b_sig[15:0];
      s1_lh <= a_sig[15:0] * b_sig[23:16];
      s1_hl <= a_sig[23:16] * b_sig[15:0];
      s1_hh <= a_sig[23:16] * b_sig[23:16];
    end
  end

  // Stage 2: middle partial products
  special_t s2_special;
  exp_t s2_exp;
  logic [31:0] s2_ll;
  logic [15:0] s2_hh;
  logic [24:0] s2_mid;

  always_ff @(posedge clk_i) begin
    if (en_i && valid_q[0]) begin
      s2_special <= s1_special;
      s2_exp <= s1_exp;
      s2_ll <= s1_ll;
      s2_hh <= s1_hh;
      s2_mid <= 25'(s1_lh) + 25'(s1_hl);
    end
  end

  // Stage 3: full product; the low 16 bits pass through
  special_t s3_special;
  exp_t s3_exp;
  logic [47:0] s3_prod;

  always_ff @(posedge clk_i) begin
    if (en_i && valid_q[1]) begin
      s3_special <= s2_special;
      s3_exp <= s2_exp;
      s3_prod <= {{s2_hh, s2_ll[31:16]} + 32'(s2_mid), s2_ll[15:0]};
    end
  end

  // Stage 4: normalize by at most one place
  logic s3_top;
  logic [23:0] norm_sig;
  special_t s4_special;
  exp_t s4_exp;
  exp_t s4_exp_inc;
  logic [23:0] s4_sig;
  logic s4_guard;
  logic s4_sticky;

  assign s3_top   = s3_prod[47];
  assign norm_sig = s3_top ? s3_prod[47:24] : s3_prod[46:23];

  always_ff @(posedge clk_i) begin
    if (en_i && valid_q[2]) begin
      s4_special <= s3_special;
      s4_exp <= s3_exp + exp_t'(s3_top);
      s4_exp_inc <= s3_exp + exp_t'(s3_top) + exp_t'(1);
      s4_sig <= norm_sig;
      s4_guard <= s3_top ? s3_prod[23] : s3_prod[22];
      s4_sticky <= s3_top ? (s3_prod[22:0] != '0) : (s3_prod[21:0] != '0);
    end
  end

  // Stage 5: round and pack
  logic round_up;
  // The hidden bit of the rounded significand is only checked by an assertion
  /* verilator lint_off UNUSEDSIGNAL */
  logic [24:0] rounded;
  /* verilator lint_on UNUSEDSIGNAL */
  logic carry;
  exp_t final_exp;
  logic [31:0] result_d;
  logic [31:0] result_q;

  assign round_up  = s4_guard && (s4_sticky || s4_sig[0]);
  assign rounded   = 25'(s4_sig) + 25'(round_up);
  assign carry     = rounded[24];
  assign final_exp = carry ? s4_exp_inc : s4_exp;

  // A product just below the smallest normal that would round up to it on
  // the subnormal grid gives the smallest normal, as gradual underflow would.
  always_comb begin
    if (s4_special.nan) begin
      result_d = QuietNan;
    end else if (s4_special.inf_result) begin
      result_d = {s4_special.sign, 8'hFF, 23'd0};
    end else if (s4_special.zero) begin
      result_d = {s4_special.sign, 31'd0};
    end else if (final_exp >= exp_t'(255)) begin
      result_d = {s4_special.sign, 8'hFF, 23'd0};
    end else if (s4_exp <= exp_t'(0)) begin
      if (s4_exp == exp_t'(0) && s4_sig == '1) begin
        result_d = {s4_special.sign, 8'd1, 23'd0};
      end else begin
        result_d = {s4_special.sign, 31'd0};
      end
    end else begin
      result_d = {s4_special.sign, final_exp[7:0], rounded[22:0]};
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i && valid_q[3]) begin
      result_q <= result_d;
    end
  end

  assign result_o = result_q;

  // Checks
  `DM_ASSERT_KNOWN(a_ctrl_known, {en_i, valid_i})
  `DM_ASSERT_IMPL(a_in_known, en_i && valid_i, !$isunknown({a_i, b_i}))
  `DM_ASSERT_IMPL(a_norm_top,
                  valid_q[2] && !s3_special.zero && !s3_special.inf_result && !s3_special.nan,
                  s3_prod[47] || s3_prod[46])
  `DM_ASSERT_IMPL(
      a_round_hidden,
      valid_q[3] && !carry && !s4_special.zero && !s4_special.inf_result && !s4_special.nan,
      rounded[23])

endmodule
