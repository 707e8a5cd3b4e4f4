// Normalized-format blend of one 32-bit sample: RGBA8 or RGB10A2, seven pipeline stages.
//
// Stages one and two quantize the FP16 source and constant to the channel's maximum M and unpack
// the stored value. Stages three to five pick the factors, take the products and form
// S*Fs OP D*Fd exactly, clamped to [0, M^2]. Stages six and seven divide by M with rounding (a
// multiply by a constant made of shifted adds) and apply the write mask. The pipeline never
// stalls.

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

  // FP16 to an integer in [0, M], floor(clamp(c) * M + 1/2), as a product and then a rounded
  // shift
  typedef struct packed {
    logic zero;
    logic full;
    logic [4:0] shift;
    logic [20:0] product;
  } scaled_t;

  function automatic scaled_t scale(logic [FP16_W-1:0] value, chan_t max);
    scaled_t s;
    logic [4:0] exponent;
    exponent = value[14:10];
    s.zero = value[15] || (exponent == 5'd31 && value[9:0] != '0);
    s.full = exponent >= 5'd15;
    s.shift = 5'd25 - ((exponent == '0) ? 5'd1 : exponent);
    s.product = 21'({exponent != '0, value[9:0]}) * 21'(max);
    return s;
  endfunction

  function automatic chan_t quantize(scaled_t s, chan_t max);
    logic [26:0] rounded;
    if (s.zero) return '0;
    if (s.full) return max;
    rounded = 27'(s.product) + (27'(1) << (s.shift - 5'd1));
    return chan_t'(rounded >> s.shift);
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

  // Valid bits of the seven stages
  localparam int unsigned Stages = 7;

  logic [Stages-1:1] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:1], en_i};
    end
  end

  // Stage one: products of the FP16 source and constant with the channel maximum
  logic rgb10_q1;
  blend_target_t state_q1;
  scaled_t [Channels-1:0] src_q1;
  scaled_t [Channels-1:0] con_q1;
  scaled_t src_alpha_q1;
  scaled_t con_alpha_q1;
  logic [TB_LANE_W-1:0] stored_q1;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      rgb10_q1 <= rgb10_i;
      state_q1 <= state_i;
      for (int unsigned c = 0; c < Channels; c++) begin
        src_q1[c] <= scale(source_i[FP16_W*c+:FP16_W], max_of(rgb10_i, c));
        con_q1[c] <= scale(constant_i[FP16_W*c+:FP16_W], max_of(rgb10_i, c));
      end
      src_alpha_q1 <= scale(source_i[FP16_W*3+:FP16_W], max_of(rgb10_i, 0));
      con_alpha_q1 <= scale(constant_i[FP16_W*3+:FP16_W], max_of(rgb10_i, 0));
      stored_q1 <= stored_i;
    end
  end

  // Stage two: quantized source, constant and stored channels
  logic rgb10_q2;
  blend_target_t state_q2;
  quad_chan_t src_q2;
  quad_chan_t con_q2;
  quad_chan_t dst_q2;
  chan_t src_alpha_q2;
  chan_t con_alpha_q2;
  chan_t dst_alpha_q2;

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      rgb10_q2 <= rgb10_q1;
      state_q2 <= state_q1;
      for (int unsigned c = 0; c < Channels; c++) begin
        src_q2[c] <= quantize(src_q1[c], max_of(rgb10_q1, c));
        con_q2[c] <= quantize(con_q1[c], max_of(rgb10_q1, c));
      end
      dst_q2 <= unpack(stored_q1, rgb10_q1);
      src_alpha_q2 <= quantize(src_alpha_q1, max_of(rgb10_q1, 0));
      con_alpha_q2 <= quantize(con_alpha_q1, max_of(rgb10_q1, 0));
      dst_alpha_q2 <= rgb10_q1 ? chan_t'(stored_q1[31:30] * 10'd341) : chan_t'(stored_q1[31:24]);
    end
  end

  // Stage three: factors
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

  logic rgb10_q3;
  blend_target_t state_q3;
  quad_chan_t src_q3;
  quad_chan_t dst_q3;
  quad_chan_t src_factor_q3;
  quad_chan_t dst_factor_q3;

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      rgb10_q3 <= rgb10_q2;
      state_q3 <= state_q2;
      src_q3   <= src_q2;
      dst_q3   <= dst_q2;
      for (int unsigned c = 0; c < Channels; c++) begin
        chan_t max;
        chan_t src_a;
        chan_t dst_a;
        chan_t con_a;
        blend_factor_e src_code;
        blend_factor_e dst_code;
        max = max_of(rgb10_q2, c);
        src_a = (c == 3) ? src_q2[3] : src_alpha_q2;
        con_a = (c == 3) ? con_q2[3] : con_alpha_q2;
        dst_a = (c == 3) ? dst_q2[3] : dst_alpha_q2;
        src_code = (c == 3) ? state_q2.src_alpha : state_q2.src_rgb;
        dst_code = (c == 3) ? state_q2.dst_alpha : state_q2.dst_rgb;
        src_factor_q3[c] <= factor(
            src_code, c, max, src_q2[c], dst_q2[c], con_q2[c], src_a, dst_a, con_a
        );
        dst_factor_q3[c] <= factor(
            dst_code, c, max, src_q2[c], dst_q2[c], con_q2[c], src_a, dst_a, con_a
        );
      end
    end
  end

  // Stage four: products, and the values that bypass them
  logic rgb10_q4;
  blend_target_t state_q4;
  quad_chan_t dst_q4;
  logic [Channels-1:0][ProdW-1:0] src_product_q4;
  logic [Channels-1:0][ProdW-1:0] dst_product_q4;
  logic [Channels-1:0] direct_q4;
  quad_chan_t direct_value_q4;

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      rgb10_q4 <= rgb10_q3;
      state_q4 <= state_q3;
      dst_q4   <= dst_q3;
      for (int unsigned c = 0; c < Channels; c++) begin
        blend_eq_e eq;
        eq = (c == 3) ? state_q3.eq_alpha : state_q3.eq_rgb;
        src_product_q4[c] <= ProdW'(src_q3[c] * src_factor_q3[c]);
        dst_product_q4[c] <= ProdW'(dst_q3[c] * dst_factor_q3[c]);
        direct_q4[c] <= !state_q3.enable || eq == BEQ_MIN || eq == BEQ_MAX;
        if (!state_q3.enable) begin
          direct_value_q4[c] <= src_q3[c];
        end else if (eq == BEQ_MIN) begin
          direct_value_q4[c] <= (src_q3[c] < dst_q3[c]) ? src_q3[c] : dst_q3[c];
        end else begin
          direct_value_q4[c] <= (src_q3[c] > dst_q3[c]) ? src_q3[c] : dst_q3[c];
        end
      end
    end
  end

  // Stage five: the equation, clamped to [0, M^2]
  logic rgb10_q5;
  logic [3:0] write_mask_q5;
  quad_chan_t dst_q5;
  logic [Channels-1:0] direct_q5;
  quad_chan_t direct_value_q5;
  logic [Channels-1:0][ProdW-1:0] sum_q5;

  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      rgb10_q5 <= rgb10_q4;
      write_mask_q5 <= state_q4.write_mask;
      dst_q5 <= dst_q4;
      direct_q5 <= direct_q4;
      direct_value_q5 <= direct_value_q4;
      for (int unsigned c = 0; c < Channels; c++) begin
        blend_eq_e eq;
        chan_t max;
        logic signed [ProdW:0] product_s;
        logic signed [ProdW:0] product_d;
        logic signed [ProdW:0] total;
        eq = (c == 3) ? state_q4.eq_alpha : state_q4.eq_rgb;
        max = max_of(rgb10_q4, c);
        product_s = $signed({1'b0, src_product_q4[c]});
        product_d = $signed({1'b0, dst_product_q4[c]});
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
        sum_q5[c] <= ProdW'(total);
      end
    end
  end

  // Stage six: 2T + M, the numerator of round(T / M)
  logic rgb10_q6;
  logic [3:0] write_mask_q6;
  quad_chan_t dst_q6;
  logic [Channels-1:0] direct_q6;
  quad_chan_t direct_value_q6;
  logic [Channels-1:0][ProdW+1:0] numerator_q6;

  always_ff @(posedge clk_i) begin
    if (valid_q[5]) begin
      rgb10_q6 <= rgb10_q5;
      write_mask_q6 <= write_mask_q5;
      dst_q6 <= dst_q5;
      direct_q6 <= direct_q5;
      direct_value_q6 <= direct_value_q5;
      for (int unsigned c = 0; c < Channels; c++) begin
        numerator_q6[c] <= (ProdW + 2)'(sum_q5[c]) * 2 + (ProdW + 2)'(max_of(rgb10_q5, c));
      end
    end
  end

  // Stage seven: round(T / M) as ((2T + M) * K) >> s with K a sum of four powers of two
  function automatic chan_t divide(logic [ProdW+1:0] numerator, logic rgb10, int unsigned c);
    logic [47:0] n;
    logic [47:0] scaled;
    n = 48'(numerator);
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

  logic [TB_LANE_W-1:0] result_q7;

  always_ff @(posedge clk_i) begin
    if (valid_q[6]) begin
      quad_chan_t channels;
      for (int unsigned c = 0; c < Channels; c++) begin
        if (!write_mask_q6[c]) begin
          channels[c] = dst_q6[c];
        end else if (direct_q6[c]) begin
          channels[c] = direct_value_q6[c];
        end else begin
          channels[c] = divide(numerator_q6[c], rgb10_q6, c);
        end
      end
      result_q7 <= pack(channels, rgb10_q6);
    end
  end

  assign result_o = result_q7;

  // Stage four's copy of the state is read only for its equations and write mask
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_state;
  assign unused_state = ^state_q4;
  /* verilator lint_on UNUSEDSIGNAL */

  // Checks
  `DM_ASSERT_KNOWN(a_en_known, en_i)

endmodule
