// Interpolator depth: the depth plane evaluated exactly in fixed point at each pixel centre and
// rounded once to FP32.
//
// Each FP32 coefficient becomes a signed 25-bit significand and a left shift into a frame with
// 72 fraction bits; bits below 2^-72 are truncated and magnitudes of 2^32 and up saturate. The
// slope terms are formed per column and per row of the block and summed per pixel. All stages
// move together on en_i.

`include "dm_assert.svh"

module dm_interp_depth
  import dm_tbr_pkg::*;
(
    input logic clk_i,
    input logic en_i,

    // Only the fields this stage needs are read
    /* verilator lint_off UNUSEDSIGNAL */
    input group_t group_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [PIXELS_PER_GROUP-1:0][FP32_W-1:0] depth_o
);

  localparam int unsigned FixW = 132;
  localparam int unsigned OffW = 26;
  localparam int unsigned HalfW = 13;
  localparam int unsigned SigW = 25;
  localparam int unsigned SatShift = DEPTH_FIX_FRAC + 32;
  localparam int unsigned Cols = BLOCK_PX;

  typedef logic signed [FixW-1:0] fix_t;
  typedef logic signed [OffW-1:0] off_t;
  typedef logic signed [SigW-1:0] sig_t;
  typedef logic signed [SigW+HalfW:0] part_t;
  typedef logic signed [SigW+OffW-1:0] prod_t;

  // Coefficient as sig * 2^(shift - 72), or saturated
  typedef struct packed {
    logic sat;
    logic neg;
    sig_t sig;
    logic [6:0] shift;
  } coef_t;

  function automatic coef_t decode(logic [FP32_W-1:0] c);
    coef_t d;
    logic [7:0] exp;
    logic [23:0] mant;
    int k;
    exp = c[30:23];
    mant = {1'b1, c[22:0]};
    d.neg = c[31];
    d.sat = (exp >= 8'd159);
    k = int'(exp) - 78;
    d.shift = 7'((k > 0) ? k : 0);
    if (exp == '0) begin
      mant = '0;
    end else if (k < 0) begin
      mant = (k <= -24) ? '0 : mant >> (-k);
    end
    d.sig = c[31] ? -sig_t'({1'b0, mant}) : sig_t'({1'b0, mant});
    return d;
  endfunction

  // Pixel column and row inside the block
  logic [PIXELS_PER_GROUP-1:0][2:0] in_col;
  logic [PIXELS_PER_GROUP-1:0][2:0] in_row;

  for (genvar px = 0; px < PIXELS_PER_GROUP; px++) begin : gen_pos
    assign in_col[px] = {group_i.quad[px/4].qx, 1'(px % 2)};
    assign in_row[px] = {group_i.quad[px/4].qy, 1'((px % 4) / 2)};
  end

  // Stage 1: coefficients, offsets of the block's columns and rows from the reference vertex
  coef_t s1_x_q;
  coef_t s1_y_q;
  coef_t s1_z_q;
  logic s1_clamp_q;
  off_t s1_dx_q[Cols];
  off_t s1_dy_q[Cols];
  logic [PIXELS_PER_GROUP-1:0][2:0] s1_col_idx_q;
  logic [PIXELS_PER_GROUP-1:0][2:0] s1_row_idx_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s1_x_q       <= decode(group_i.plane.dzdx);
      s1_y_q       <= decode(group_i.plane.dzdy);
      s1_z_q       <= decode(group_i.plane.z_ref);
      s1_clamp_q   <= group_i.plane.clamp;
      s1_col_idx_q <= in_col;
      s1_row_idx_q <= in_row;
      for (int c = 0; c < Cols; c++) begin
        s1_dx_q[c] <= off_t'({group_i.block_x, 11'd0}) + off_t'(256 * c + 128) - off_t'($signed(
            group_i.plane.x_ref
        ));
        s1_dy_q[c] <= off_t'({group_i.block_y, 11'd0}) + off_t'(256 * c + 128) - off_t'($signed(
            group_i.plane.y_ref
        ));
      end
    end
  end

  // Stage 2: partial products
  coef_t s2_x_q;
  coef_t s2_y_q;
  coef_t s2_z_q;
  logic s2_clamp_q;
  off_t s2_dx_q[Cols];
  off_t s2_dy_q[Cols];
  part_t s2_px_hi_q[Cols];
  part_t s2_px_lo_q[Cols];
  part_t s2_py_hi_q[Cols];
  part_t s2_py_lo_q[Cols];
  logic [PIXELS_PER_GROUP-1:0][2:0] s2_col_idx_q;
  logic [PIXELS_PER_GROUP-1:0][2:0] s2_row_idx_q;

  function automatic part_t mul_lo(sig_t s, logic [HalfW-1:0] d);
    return part_t'(s) * part_t'({1'b0, d});
  endfunction

  function automatic part_t mul_hi(sig_t s, logic signed [OffW-HalfW-1:0] d);
    return part_t'(s) * part_t'(d);
  endfunction

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s2_x_q       <= s1_x_q;
      s2_y_q       <= s1_y_q;
      s2_z_q       <= s1_z_q;
      s2_clamp_q   <= s1_clamp_q;
      s2_col_idx_q <= s1_col_idx_q;
      s2_row_idx_q <= s1_row_idx_q;
      for (int c = 0; c < Cols; c++) begin
        s2_dx_q[c]    <= s1_dx_q[c];
        s2_dy_q[c]    <= s1_dy_q[c];
        s2_px_hi_q[c] <= mul_hi(s1_x_q.sig, s1_dx_q[c][OffW-1:HalfW]);
        s2_px_lo_q[c] <= mul_lo(s1_x_q.sig, s1_dx_q[c][HalfW-1:0]);
        s2_py_hi_q[c] <= mul_hi(s1_y_q.sig, s1_dy_q[c][OffW-1:HalfW]);
        s2_py_lo_q[c] <= mul_lo(s1_y_q.sig, s1_dy_q[c][HalfW-1:0]);
      end
    end
  end

  // Stage 3: products
  // The slope significands are used up by the products
  /* verilator lint_off UNUSEDSIGNAL */
  coef_t s3_x_q;
  coef_t s3_y_q;
  /* verilator lint_on UNUSEDSIGNAL */
  coef_t s3_z_q;
  logic s3_clamp_q;
  off_t s3_dx_q[Cols];
  off_t s3_dy_q[Cols];
  prod_t s3_px_q[Cols];
  prod_t s3_py_q[Cols];
  logic [PIXELS_PER_GROUP-1:0][2:0] s3_col_idx_q;
  logic [PIXELS_PER_GROUP-1:0][2:0] s3_row_idx_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s3_x_q       <= s2_x_q;
      s3_y_q       <= s2_y_q;
      s3_z_q       <= s2_z_q;
      s3_clamp_q   <= s2_clamp_q;
      s3_col_idx_q <= s2_col_idx_q;
      s3_row_idx_q <= s2_row_idx_q;
      for (int c = 0; c < Cols; c++) begin
        s3_dx_q[c] <= s2_dx_q[c];
        s3_dy_q[c] <= s2_dy_q[c];
        s3_px_q[c] <= (prod_t'(s2_px_hi_q[c]) <<< HalfW) + prod_t'(s2_px_lo_q[c]);
        s3_py_q[c] <= (prod_t'(s2_py_hi_q[c]) <<< HalfW) + prod_t'(s2_py_lo_q[c]);
      end
    end
  end

  // Stage 4: terms in the fixed-point frame
  function automatic fix_t slope_term(logic sat, logic neg, logic [6:0] shift, prod_t product,
                                      off_t offset);
    fix_t saturated;
    saturated = (fix_t'(offset) <<< SatShift) - fix_t'(offset);
    if (sat) return neg ? -saturated : saturated;
    return fix_t'(product) <<< shift;
  endfunction

  fix_t s4_z_q;
  fix_t s4_xt_q[Cols];
  fix_t s4_yt_q[Cols];
  logic s4_clamp_q;
  logic [PIXELS_PER_GROUP-1:0][2:0] s4_col_idx_q;
  logic [PIXELS_PER_GROUP-1:0][2:0] s4_row_idx_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s4_clamp_q   <= s3_clamp_q;
      s4_col_idx_q <= s3_col_idx_q;
      s4_row_idx_q <= s3_row_idx_q;
      if (s3_z_q.sat) begin
        s4_z_q <= s3_z_q.neg ? -((fix_t'(1) <<< SatShift) - 1) : (fix_t'(1) <<< SatShift) - 1;
      end else begin
        s4_z_q <= fix_t'(s3_z_q.sig) <<< s3_z_q.shift;
      end
      for (int c = 0; c < Cols; c++) begin
        s4_xt_q[c] <= slope_term(s3_x_q.sat, s3_x_q.neg, s3_x_q.shift, s3_px_q[c], s3_dx_q[c]);
        s4_yt_q[c] <= slope_term(s3_y_q.sat, s3_y_q.neg, s3_y_q.shift, s3_py_q[c], s3_dy_q[c]);
      end
    end
  end

  // Stage 5: constant plus column term
  fix_t s5_col_q[Cols];
  fix_t s5_yt_q[Cols];
  logic s5_clamp_q;
  logic [PIXELS_PER_GROUP-1:0][2:0] s5_col_idx_q;
  logic [PIXELS_PER_GROUP-1:0][2:0] s5_row_idx_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s5_clamp_q   <= s4_clamp_q;
      s5_col_idx_q <= s4_col_idx_q;
      s5_row_idx_q <= s4_row_idx_q;
      for (int c = 0; c < Cols; c++) begin
        s5_col_q[c] <= s4_z_q + s4_xt_q[c];
        s5_yt_q[c]  <= s4_yt_q[c];
      end
    end
  end

  // Stage 6: value at each pixel
  fix_t s6_value_q [PIXELS_PER_GROUP];
  logic s6_clamp_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s6_clamp_q <= s5_clamp_q;
      for (int px = 0; px < PIXELS_PER_GROUP; px++) begin
        s6_value_q[px] <= s5_col_q[s5_col_idx_q[px]] + s5_yt_q[s5_row_idx_q[px]];
      end
    end
  end

  // Stage 7: sign and magnitude
  logic s7_sign_q[PIXELS_PER_GROUP];
  logic [FixW-1:0] s7_mag_q[PIXELS_PER_GROUP];
  logic s7_clamp_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s7_clamp_q <= s6_clamp_q;
      for (int px = 0; px < PIXELS_PER_GROUP; px++) begin
        s7_sign_q[px] <= s6_value_q[px][FixW-1];
        s7_mag_q[px]  <= s6_value_q[px][FixW-1] ? FixW'(-s6_value_q[px]) : FixW'(s6_value_q[px]);
      end
    end
  end

  // Stage 8: normalization
  function automatic logic [7:0] leading_zeros(logic [FixW-1:0] x);
    logic [7:0] n;
    n = 8'(FixW);
    for (int i = 0; i < FixW; i++) begin
      if (x[i]) n = 8'(FixW - 1 - i);
    end
    return n;
  endfunction

  logic s8_sign_q[PIXELS_PER_GROUP];
  logic s8_zero_q[PIXELS_PER_GROUP];
  logic [FixW-1:0] s8_norm_q[PIXELS_PER_GROUP];
  logic [7:0] s8_exp_q[PIXELS_PER_GROUP];
  logic s8_clamp_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s8_clamp_q <= s7_clamp_q;
      for (int px = 0; px < PIXELS_PER_GROUP; px++) begin
        logic [7:0] lz;
        lz = leading_zeros(s7_mag_q[px]);
        s8_sign_q[px] <= s7_sign_q[px];
        s8_zero_q[px] <= (s7_mag_q[px] == '0);
        s8_norm_q[px] <= s7_mag_q[px] << lz;
        s8_exp_q[px]  <= 8'(127 + FixW - 1 - DEPTH_FIX_FRAC) - lz;
      end
    end
  end

  // Stage 9: round to nearest even, clamp
  localparam logic [FP32_W-1:0] One = 32'h3F80_0000;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      for (int px = 0; px < PIXELS_PER_GROUP; px++) begin
        logic [24:0] mant;
        logic guard;
        logic sticky;
        logic [7:0] exp;
        logic [FP32_W-1:0] value;
        mant   = {1'b0, s8_norm_q[px][FixW-1-:24]};
        guard  = s8_norm_q[px][FixW-25];
        sticky = |s8_norm_q[px][FixW-26:0];
        mant   = mant + 25'(guard && (sticky || mant[0]));
        exp    = s8_exp_q[px] + 8'(mant[24]);
        value  = s8_zero_q[px] ? '0 : {s8_sign_q[px], exp, mant[24] ? 23'd0 : mant[22:0]};
        if (s8_clamp_q && value[31]) begin
          value = '0;
        end else if (s8_clamp_q && (value > One)) begin
          value = One;
        end
        depth_o[px] <= value;
      end
    end
  end

endmodule
