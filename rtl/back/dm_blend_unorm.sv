// Normalized-format blend of one 32-bit sample: RGBA8 or RGB10A2, three pipeline stages.
//
// Stage one quantizes the FP16 source and constant to the channel's maximum M and unpacks the
// stored value, stage two forms S*Fs OP D*Fd exactly and clamps it to [0, M^2], and stage three
// divides by M with rounding (a multiply by a constant made of shifted adds) and applies the
// write mask. The pipeline never stalls.

`include "dm_assert.svh"

module dm_blend_unorm
  import dm_tbr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                          en_i,
    input logic                          rgb10_i,
    input blend_target_t                 state_i,
    input logic          [  COLOR_W-1:0] source_i,
    input logic          [  COLOR_W-1:0] constant_i,
    input logic          [TB_LANE_W-1:0] stored_i,

    output logic [TB_LANE_W-1:0] result_o
);

  localparam int unsigned Channels = 4;
  localparam int unsigned ChanW = 10;
  localparam int unsigned ProdW = 2 * ChanW + 2;

  typedef logic [ChanW-1:0] chan_t;
  typedef logic [Channels-1:0][ChanW-1:0] quad_chan_t;

  // Channel maximum
  function automatic chan_t max_of(logic rgb10, int unsigned c);
    if (!rgb10) return chan_t'(255);
    return (c == 3) ? chan_t'(3) : chan_t'(1023);
  endfunction

  // FP16 to an integer in [0, M], floor(clamp(c) * M + 1/2)
  function automatic chan_t quantize(logic [FP16_W-1:0] value, chan_t max);
    logic [4:0] exponent;
    logic [10:0] significand;
    logic [26:0] scaled;
    int unsigned shift;
    exponent = value[14:10];
    if (value[15] || (exponent == 5'd31 && value[9:0] != '0)) return '0;
    if (exponent >= 5'd15) return max;
    significand = {exponent != '0, value[9:0]};
    shift = 25 - ((exponent == '0) ? 1 : 32'(exponent));
    scaled = 27'(significand) * 27'(max);
    scaled = scaled + (27'(1) << (shift - 1));
    return chan_t'(scaled >> shift);
  endfunction

  function automatic quad_chan_t unpack(logic [TB_LANE_W-1:0] word, logic rgb10);
    quad_chan_t channels;
    if (rgb10) begin
      channels[0] = word[9:0];
      channels[1] = word[19:10];
      channels[2] = word[29:20];
      channels[3] = chan_t'(word[31:30]);
    end else begin
      for (int unsigned c = 0; c < Channels; c++) begin
        channels[c] = chan_t'(word[8*c+:8]);
      end
    end
    return channels;
  endfunction

  function automatic logic [TB_LANE_W-1:0] pack(quad_chan_t channels, logic rgb10);
    if (rgb10) begin
      return {channels[3][1:0], channels[2], channels[1], channels[0]};
    end
    return {channels[3][7:0], channels[2][7:0], channels[1][7:0], channels[0][7:0]};
  endfunction

  // Stage one: quantized source, constant and stored channels
  logic en_q1;
  logic rgb10_q1;
  blend_target_t state_q1;
  quad_chan_t src_q1;
  quad_chan_t con_q1;
  quad_chan_t dst_q1;
  chan_t src_alpha_q1;
  chan_t con_alpha_q1;
  chan_t dst_alpha_q1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      en_q1 <= 1'b0;
    end else begin
      en_q1 <= en_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      rgb10_q1 <= rgb10_i;
      state_q1 <= state_i;
      for (int unsigned c = 0; c < Channels; c++) begin
        src_q1[c] <= quantize(source_i[FP16_W*c+:FP16_W], max_of(rgb10_i, c));
        con_q1[c] <= quantize(constant_i[FP16_W*c+:FP16_W], max_of(rgb10_i, c));
      end
      dst_q1 <= unpack(stored_i, rgb10_i);
      src_alpha_q1 <= quantize(source_i[FP16_W*3+:FP16_W], max_of(rgb10_i, 0));
      con_alpha_q1 <= quantize(constant_i[FP16_W*3+:FP16_W], max_of(rgb10_i, 0));
      dst_alpha_q1 <= rgb10_i ? chan_t'(stored_i[31:30] * 10'd341) : chan_t'(stored_i[31:24]);
    end
  end

  // Stage two: factors, products and the clamped sum
  function automatic chan_t factor(blend_factor_e code, int unsigned c, chan_t max, chan_t src,
                                   chan_t dst, chan_t con, chan_t src_a, chan_t dst_a,
                                   chan_t con_a);
    unique case (code)
      BF_ONE:                      return max;
      BF_SRC_COLOR:                return src;
      BF_ONE_MINUS_SRC_COLOR:      return max - src;
      BF_DST_COLOR:                return dst;
      BF_ONE_MINUS_DST_COLOR:      return max - dst;
      BF_SRC_ALPHA:                return src_a;
      BF_ONE_MINUS_SRC_ALPHA:      return max - src_a;
      BF_DST_ALPHA:                return dst_a;
      BF_ONE_MINUS_DST_ALPHA:      return max - dst_a;
      BF_CONSTANT_COLOR:           return con;
      BF_ONE_MINUS_CONSTANT_COLOR: return max - con;
      BF_CONSTANT_ALPHA:           return con_a;
      BF_ONE_MINUS_CONSTANT_ALPHA: return max - con_a;
      BF_SRC_ALPHA_SATURATE: begin
        if (c == 3) return max;
        return (src_a < max - dst_a) ? src_a : max - dst_a;
      end
      default:                     return '0;
    endcase
  endfunction

  logic en_q2;
  logic rgb10_q2;
  logic [3:0] write_mask_q2;
  logic [Channels-1:0] direct_q2;
  quad_chan_t direct_value_q2;
  logic [Channels-1:0][ProdW-1:0] sum_q2;
  quad_chan_t dst_q2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      en_q2 <= 1'b0;
    end else begin
      en_q2 <= en_q1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_q1) begin
      rgb10_q2 <= rgb10_q1;
      write_mask_q2 <= state_q1.write_mask;
      dst_q2 <= dst_q1;
      for (int unsigned c = 0; c < Channels; c++) begin
        chan_t max;
        chan_t src_a;
        chan_t dst_a;
        chan_t con_a;
        chan_t fs;
        chan_t fd;
        blend_factor_e src_code;
        blend_factor_e dst_code;
        blend_eq_e eq;
        logic signed [ProdW:0] product_s;
        logic signed [ProdW:0] product_d;
        logic signed [ProdW:0] total;
        max = max_of(rgb10_q1, c);
        src_a = (c == 3) ? src_q1[3] : src_alpha_q1;
        con_a = (c == 3) ? con_q1[3] : con_alpha_q1;
        dst_a = (c == 3) ? dst_q1[3] : dst_alpha_q1;
        src_code = (c == 3) ? state_q1.src_alpha : state_q1.src_rgb;
        dst_code = (c == 3) ? state_q1.dst_alpha : state_q1.dst_rgb;
        eq = (c == 3) ? state_q1.eq_alpha : state_q1.eq_rgb;
        fs = factor(src_code, c, max, src_q1[c], dst_q1[c], con_q1[c], src_a, dst_a, con_a);
        fd = factor(dst_code, c, max, src_q1[c], dst_q1[c], con_q1[c], src_a, dst_a, con_a);
        product_s = $signed({1'b0, ProdW'(src_q1[c] * fs)});
        product_d = $signed({1'b0, ProdW'(dst_q1[c] * fd)});
        unique case (eq)
          BEQ_SUBTRACT:         total = product_s - product_d;
          BEQ_REVERSE_SUBTRACT: total = product_d - product_s;
          default:              total = product_s + product_d;
        endcase
        if (total < 0) begin
          total = '0;
        end else if (total > $signed({1'b0, ProdW'(max * max)})) begin
          total = $signed({1'b0, ProdW'(max * max)});
        end
        sum_q2[c] <= ProdW'(total);
        direct_q2[c] <= !state_q1.enable || eq == BEQ_MIN || eq == BEQ_MAX;
        if (!state_q1.enable) begin
          direct_value_q2[c] <= src_q1[c];
        end else if (eq == BEQ_MIN) begin
          direct_value_q2[c] <= (src_q1[c] < dst_q1[c]) ? src_q1[c] : dst_q1[c];
        end else begin
          direct_value_q2[c] <= (src_q1[c] > dst_q1[c]) ? src_q1[c] : dst_q1[c];
        end
      end
    end
  end

  // Stage three: round(T / M) as ((2T + M) * K) >> s with K a sum of four powers of two
  function automatic chan_t divide(logic [ProdW-1:0] total, logic rgb10, int unsigned c);
    logic [47:0] n;
    logic [47:0] scaled;
    n = 48'(total) * 2 + 48'(max_of(rgb10, c));
    if (!rgb10) begin
      scaled = (n << 17) + (n << 9) + (n << 1) + n;
      return chan_t'(scaled >> 26);
    end
    if (c == 3) begin
      scaled = (n << 5) + (n << 3) + (n << 1) + n;
      return chan_t'(scaled >> 8);
    end
    scaled = (n << 21) + (n << 11) + (n << 1) + n;
    return chan_t'(scaled >> 32);
  endfunction

  logic [TB_LANE_W-1:0] result_q3;

  always_ff @(posedge clk_i) begin
    if (en_q2) begin
      quad_chan_t channels;
      for (int unsigned c = 0; c < Channels; c++) begin
        if (!write_mask_q2[c]) begin
          channels[c] = dst_q2[c];
        end else if (direct_q2[c]) begin
          channels[c] = direct_value_q2[c];
        end else begin
          channels[c] = divide(sum_q2[c], rgb10_q2, c);
        end
      end
      result_q3 <= pack(channels, rgb10_q2);
    end
  end

  assign result_o = result_q3;

  // Reserved state bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_state;
  assign unused_state = ^state_q1.reserved;
  /* verilator lint_on UNUSEDSIGNAL */

  // Checks
  `DM_ASSERT_KNOWN(a_en_known, en_i)

endmodule
