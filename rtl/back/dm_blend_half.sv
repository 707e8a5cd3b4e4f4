// RGBA16F blend of one 64-bit sample in FP32 with round to nearest even, three pipeline stages.
//
// Stage one widens the FP16 operands and forms the factors (1 - X is an FP32 add), stage two
// takes the two products and stage three their sum or difference, rounds it to FP16 and applies
// the write mask. Operands come from FP16, so neither products nor sums can be subnormal in
// FP32 and no flush is needed.

`include "dm_assert.svh"

module dm_blend_half
  import dm_tbr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                        en_i,
    input blend_target_t               state_i,
    input logic          [COLOR_W-1:0] source_i,
    input logic          [COLOR_W-1:0] constant_i,
    input logic          [COLOR_W-1:0] stored_i,

    output logic [COLOR_W-1:0] result_o
);

  localparam int unsigned Channels = 4;
  localparam logic [FP32_W-1:0] FpOne = 32'h3F80_0000;
  localparam logic [FP16_W-1:0] HalfNan = 16'h7E00;

  typedef logic [FP32_W-1:0] fp32_t;
  typedef logic [FP16_W-1:0] fp16_t;

  function automatic logic is_nan(logic [FP32_W-2:0] magnitude);
    return magnitude[30:23] == 8'hFF && magnitude[22:0] != '0;
  endfunction

  function automatic logic is_inf(logic [FP32_W-2:0] magnitude);
    return magnitude[30:23] == 8'hFF && magnitude[22:0] == '0;
  endfunction

  // FP16 to FP32, exact
  function automatic fp32_t widen(fp16_t h);
    logic [4:0] exponent;
    logic [9:0] fraction;
    logic [7:0] wide_exp;
    exponent = h[14:10];
    fraction = h[9:0];
    if (exponent == 5'd31) return {h[15], 8'hFF, fraction, 13'd0};
    if (exponent != '0) return {h[15], 8'(exponent) + 8'd112, fraction, 13'd0};
    if (fraction == '0) return {h[15], 31'd0};
    wide_exp = 8'd113;
    for (int unsigned i = 0; i < 10; i++) begin
      if (!fraction[9]) begin
        fraction = fraction << 1;
        wide_exp = wide_exp - 8'd1;
      end
    end
    return {h[15], wide_exp - 8'd1, fraction[8:0], 14'd0};
  endfunction

  // FP32 to FP16 with round to nearest even, subnormals and overflow to infinity
  function automatic fp16_t narrow(fp32_t x);
    logic [36:0] significand;
    int signed exponent;
    int signed shift;
    logic [36:0] kept;
    logic sticky;
    logic guard;
    logic [11:0] rounded;
    if (is_nan(x[30:0])) return HalfNan;
    if (is_inf(x[30:0])) return {x[31], 5'd31, 10'd0};
    if (x[30:0] == '0) return {x[31], 15'd0};
    exponent = int'(x[30:23]) - 127 + 15;
    significand = {1'b1, x[22:0], 13'd0};
    // Shift so that the ten kept fraction bits sit above a 26-bit tail
    shift = (exponent >= 1) ? 0 : 1 - exponent;
    if (shift > 30) shift = 30;
    kept = significand >> shift;
    sticky = (significand & ((37'(1) << shift) - 1)) != '0;
    guard = kept[25];
    sticky = sticky || (kept[24:0] != '0);
    rounded = {1'b0, kept[36:26]} + 12'(guard && (sticky || kept[26]));
    if (exponent < 1) begin
      // Subnormal, or the smallest normal after rounding up
      return {x[31], 4'd0, rounded[10], rounded[9:0]};
    end
    if (rounded[11]) begin
      exponent = exponent + 1;
      rounded  = rounded >> 1;
    end
    if (exponent >= 31) return {x[31], 5'd31, 10'd0};
    return {x[31], 5'(exponent), rounded[9:0]};
  endfunction

  // FP32 product with round to nearest even; operands are normal or zero
  function automatic fp32_t multiply(fp32_t a, fp32_t b);
    logic sign;
    logic [47:0] product;
    int signed exponent;
    logic [23:0] kept;
    logic guard;
    logic sticky;
    logic [24:0] rounded;
    sign = a[31] ^ b[31];
    if (is_nan(a[30:0]) || is_nan(b[30:0])) return {1'b0, 8'hFF, 23'h40_0000};
    if (is_inf(a[30:0]) || is_inf(b[30:0])) begin
      if (a[30:0] == '0 || b[30:0] == '0) return {1'b0, 8'hFF, 23'h40_0000};
      return {sign, 8'hFF, 23'd0};
    end
    if (a[30:0] == '0 || b[30:0] == '0) return {sign, 31'd0};
    product  = {1'b1, a[22:0]} * {1'b1, b[22:0]};
    exponent = int'(a[30:23]) + int'(b[30:23]) - 127;
    if (product[47]) begin
      exponent = exponent + 1;
      kept = product[47:24];
      guard = product[23];
      sticky = product[22:0] != '0;
    end else begin
      kept   = product[46:23];
      guard  = product[22];
      sticky = product[21:0] != '0;
    end
    rounded = {1'b0, kept} + 25'(guard && (sticky || kept[0]));
    if (rounded[24]) begin
      exponent = exponent + 1;
      rounded  = rounded >> 1;
    end
    if (exponent >= 255) return {sign, 8'hFF, 23'd0};
    return {sign, 8'(exponent), rounded[22:0]};
  endfunction

  // FP32 sum with round to nearest even; results are never subnormal here
  function automatic fp32_t add(fp32_t a, fp32_t b);
    fp32_t major;
    fp32_t minor;
    int unsigned diff;
    logic [26:0] major_sig;
    logic [26:0] minor_sig;
    logic [27:0] total;
    logic sticky;
    int signed exponent;
    logic [24:0] rounded;
    if (is_nan(a[30:0]) || is_nan(b[30:0])) return {1'b0, 8'hFF, 23'h40_0000};
    if (is_inf(a[30:0]) && is_inf(b[30:0]) && a[31] != b[31]) return {1'b0, 8'hFF, 23'h40_0000};
    if (is_inf(a[30:0])) return a;
    if (is_inf(b[30:0])) return b;
    if (a[30:0] == '0 && b[30:0] == '0) return {a[31] & b[31], 31'd0};
    if (a[30:0] == '0) return b;
    if (b[30:0] == '0) return a;
    if (a[30:0] >= b[30:0]) begin
      major = a;
      minor = b;
    end else begin
      major = b;
      minor = a;
    end
    diff = 32'(major[30:23]) - 32'(minor[30:23]);
    major_sig = {1'b1, major[22:0], 3'd0};
    minor_sig = {1'b1, minor[22:0], 3'd0};
    if (diff >= 27) begin
      sticky = 1'b1;
      minor_sig = '0;
    end else begin
      sticky = (minor_sig & ((27'(1) << diff) - 1)) != '0;
      minor_sig = minor_sig >> diff;
    end
    minor_sig[0] = minor_sig[0] | sticky;
    exponent = int'(major[30:23]);
    if (major[31] == minor[31]) begin
      total = {1'b0, major_sig} + {1'b0, minor_sig};
      if (total[27]) begin
        total = {1'b0, total[27:2], total[1] | total[0]};
        exponent = exponent + 1;
      end
    end else begin
      total = {1'b0, major_sig} - {1'b0, minor_sig};
      if (total == '0) return 32'd0;
      for (int unsigned i = 0; i < 26; i++) begin
        if (!total[26]) begin
          total = total << 1;
          exponent = exponent - 1;
        end
      end
    end
    rounded = {1'b0, total[26:3]} + 25'(total[2] && (total[1] || total[0] || total[3]));
    if (rounded[24]) begin
      rounded  = rounded >> 1;
      exponent = exponent + 1;
    end
    if (exponent >= 255) return {major[31], 8'hFF, 23'd0};
    return {major[31], 8'(exponent), rounded[22:0]};
  endfunction

  function automatic logic less(fp32_t a, fp32_t b);
    if (is_nan(a[30:0]) || is_nan(b[30:0])) return 1'b0;
    if (a[30:0] == '0 && b[30:0] == '0) return 1'b0;
    if (a[31] != b[31]) return a[31];
    if (a[31]) return a[30:0] > b[30:0];
    return a[30:0] < b[30:0];
  endfunction

  function automatic fp32_t one_minus(fp32_t x);
    return add(FpOne, {~x[31], x[30:0]});
  endfunction

  // Operands and their complements; the alpha ones are channel 3
  fp32_t [Channels-1:0] src_w;
  fp32_t [Channels-1:0] dst_w;
  fp32_t [Channels-1:0] con_w;
  fp32_t [Channels-1:0] src_inv;
  fp32_t [Channels-1:0] dst_inv;
  fp32_t [Channels-1:0] con_inv;
  fp32_t saturate;

  always_comb begin
    for (int unsigned c = 0; c < Channels; c++) begin
      src_w[c]   = widen(source_i[FP16_W*c+:FP16_W]);
      dst_w[c]   = widen(stored_i[FP16_W*c+:FP16_W]);
      con_w[c]   = widen(constant_i[FP16_W*c+:FP16_W]);
      src_inv[c] = one_minus(src_w[c]);
      dst_inv[c] = one_minus(dst_w[c]);
      con_inv[c] = one_minus(con_w[c]);
    end
    saturate = less(src_w[3], dst_inv[3]) ? src_w[3] : dst_inv[3];
  end

  function automatic fp32_t factor(blend_factor_e code, int unsigned c, fp32_t [3:0] src,
                                   fp32_t [3:0] dst, fp32_t [3:0] con, fp32_t [3:0] s_inv,
                                   fp32_t [3:0] d_inv, fp32_t [3:0] c_inv, fp32_t sat);
    unique case (code)
      BF_ONE:                      return FpOne;
      BF_SRC_COLOR:                return src[c];
      BF_ONE_MINUS_SRC_COLOR:      return s_inv[c];
      BF_DST_COLOR:                return dst[c];
      BF_ONE_MINUS_DST_COLOR:      return d_inv[c];
      BF_SRC_ALPHA:                return src[3];
      BF_ONE_MINUS_SRC_ALPHA:      return s_inv[3];
      BF_DST_ALPHA:                return dst[3];
      BF_ONE_MINUS_DST_ALPHA:      return d_inv[3];
      BF_CONSTANT_COLOR:           return con[c];
      BF_ONE_MINUS_CONSTANT_COLOR: return c_inv[c];
      BF_CONSTANT_ALPHA:           return con[3];
      BF_ONE_MINUS_CONSTANT_ALPHA: return c_inv[3];
      BF_SRC_ALPHA_SATURATE:       return (c == 3) ? FpOne : sat;
      default:                     return '0;
    endcase
  endfunction

  // Stage one: widened operands and factors
  logic en_q1;
  blend_target_t state_q1;
  logic [COLOR_W-1:0] source_q1;
  logic [COLOR_W-1:0] stored_q1;
  fp32_t [Channels-1:0] src_q1;
  fp32_t [Channels-1:0] dst_q1;
  fp32_t [Channels-1:0] src_factor_q1;
  fp32_t [Channels-1:0] dst_factor_q1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      en_q1 <= 1'b0;
    end else begin
      en_q1 <= en_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      state_q1 <= state_i;
      source_q1 <= source_i;
      stored_q1 <= stored_i;
      src_q1 <= src_w;
      dst_q1 <= dst_w;
      for (int unsigned c = 0; c < Channels; c++) begin
        src_factor_q1[c] <= factor(
            (c == 3) ? state_i.src_alpha : state_i.src_rgb,
            c,
            src_w,
            dst_w,
            con_w,
            src_inv,
            dst_inv,
            con_inv,
            saturate
        );
        dst_factor_q1[c] <= factor(
            (c == 3) ? state_i.dst_alpha : state_i.dst_rgb,
            c,
            src_w,
            dst_w,
            con_w,
            src_inv,
            dst_inv,
            con_inv,
            saturate
        );
      end
    end
  end

  // Stage two: products
  logic en_q2;
  blend_target_t state_q2;
  logic [COLOR_W-1:0] source_q2;
  logic [COLOR_W-1:0] stored_q2;
  fp32_t [Channels-1:0] src_q2;
  fp32_t [Channels-1:0] dst_q2;
  fp32_t [Channels-1:0] src_product_q2;
  fp32_t [Channels-1:0] dst_product_q2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      en_q2 <= 1'b0;
    end else begin
      en_q2 <= en_q1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_q1) begin
      state_q2 <= state_q1;
      source_q2 <= source_q1;
      stored_q2 <= stored_q1;
      src_q2 <= src_q1;
      dst_q2 <= dst_q1;
      for (int unsigned c = 0; c < Channels; c++) begin
        src_product_q2[c] <= multiply(src_q1[c], src_factor_q1[c]);
        dst_product_q2[c] <= multiply(dst_q1[c], dst_factor_q1[c]);
      end
    end
  end

  // Stage three: equation, rounding to FP16 and write mask
  logic [COLOR_W-1:0] result_q3;

  always_ff @(posedge clk_i) begin
    if (en_q2) begin
      for (int unsigned c = 0; c < Channels; c++) begin
        blend_eq_e eq;
        fp32_t value;
        eq = (c == 3) ? state_q2.eq_alpha : state_q2.eq_rgb;
        unique case (eq)
          BEQ_SUBTRACT:
          value = add(src_product_q2[c], {~dst_product_q2[c][31], dst_product_q2[c][30:0]});
          BEQ_REVERSE_SUBTRACT:
          value = add(dst_product_q2[c], {~src_product_q2[c][31], src_product_q2[c][30:0]});
          BEQ_MIN: value = less(src_q2[c], dst_q2[c]) ? src_q2[c] : dst_q2[c];
          BEQ_MAX: value = less(dst_q2[c], src_q2[c]) ? src_q2[c] : dst_q2[c];
          default: value = add(src_product_q2[c], dst_product_q2[c]);
        endcase
        if (!state_q2.write_mask[c]) begin
          result_q3[FP16_W*c+:FP16_W] <= stored_q2[FP16_W*c+:FP16_W];
        end else if (!state_q2.enable) begin
          result_q3[FP16_W*c+:FP16_W] <= source_q2[FP16_W*c+:FP16_W];
        end else begin
          result_q3[FP16_W*c+:FP16_W] <= narrow(value);
        end
      end
    end
  end

  assign result_o = result_q3;

  // Only the blend fields of the state are used here
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_state;
  assign unused_state = ^state_q2;
  /* verilator lint_on UNUSEDSIGNAL */

  // Checks
  `DM_ASSERT_KNOWN(a_en_known, en_i)

endmodule
