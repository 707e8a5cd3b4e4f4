// Interpolator depth: the depth plane evaluated exactly in fixed point at each pixel centre and
// rounded once to FP32.
//
// Each FP32 coefficient becomes a signed 25-bit significand and a left shift into a frame with
// 72 fraction bits; bits below 2^-72 are truncated and magnitudes of 2^32 and up saturate. We
// multiply each slope once by the offset of the block's first column (or row) and add the small
// multiple for the column of each quad half, so the per-pixel sums need no selection. All stages
// move together on en_i.

`include "dm_assert.svh"

module dm_interp_depth
  import dm_tbr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic en_i,
    input logic valid_i,

    // Only the fields this stage needs are read
    /* verilator lint_off UNUSEDSIGNAL */
    input group_t group_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [PIXELS_PER_GROUP-1:0][FP32_W-1:0] depth_o
);

  localparam int unsigned FixW = 132;
  localparam int unsigned OffW = 26;
  localparam int unsigned SigW = 25;
  localparam int unsigned SatShift = DEPTH_FIX_FRAC + 32;
  localparam int unsigned ProdW = SigW + OffW;
  localparam int unsigned ProdLowW = 26;
  localparam int unsigned ProdHighW = ProdW - ProdLowW;
  localparam int unsigned Quads = QUADS_PER_GROUP;

  typedef logic signed [FixW-1:0] fix_t;
  typedef logic signed [OffW-1:0] off_t;
  typedef logic signed [SigW-1:0] sig_t;
  typedef logic signed [SigW+3:0] mult_t;
  typedef logic signed [ProdW-1:0] prod_t;

  typedef struct packed {
    prod_t sum;
    prod_t cry;
  } pair_t;

  function automatic pair_t compress(prod_t a, prod_t b, prod_t c);
    pair_t result;
    result.sum = a ^ b ^ c;
    result.cry = ((a & b) | (a & c) | (b & c)) <<< 1;
    return result;
  endfunction

  // Coefficient as sig * 2^(shift - 72), or saturated
  typedef struct packed {
    logic sat;
    logic neg;
    sig_t sig;
    logic [6:0] shift;
  } coef_t;

  // Two's complement of a magnitude: a bit flips when any bit below it is set. The prefix OR is
  // written out in log depth, because synthesis builds a negation as a ripple chain and this one
  // follows the exponent's shift in stage 1.
  function automatic sig_t negate(logic [SigW-1:0] magnitude);
    logic [SigW-1:0] below;
    below = magnitude << 1;
    for (int span = 1; span < SigW; span = span * 2) begin
      below = below | (below << span);
    end
    return magnitude ^ below;
  endfunction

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
    d.sig = c[31] ? negate({1'b0, mant}) : sig_t'({1'b0, mant});
    return d;
  endfunction

  // Stage 1: coefficients, offsets of column 0 and row 0 from the reference vertex
  coef_t s1_x_q;
  coef_t s1_y_q;
  coef_t s1_z_q;
  logic s1_clamp_q;
  off_t s1_dx_q;
  off_t s1_dy_q;
  logic [Quads-1:0][1:0] s1_qx_q;
  logic [Quads-1:0][1:0] s1_qy_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s1_x_q <= decode(group_i.plane.dzdx);
      s1_y_q <= decode(group_i.plane.dzdy);
      s1_z_q <= decode(group_i.plane.z_ref);
      s1_clamp_q <= group_i.plane.clamp;
      s1_dx_q <= off_t'({group_i.block_x, 11'd0}) + off_t'(128) - off_t'($signed(
          group_i.plane.x_ref
      ));
      s1_dy_q <= off_t'({group_i.block_y, 11'd0}) + off_t'(128) - off_t'($signed(
          group_i.plane.y_ref
      ));
      for (int q = 0; q < Quads; q++) begin
        s1_qx_q[q] <= group_i.quad[q].qx;
        s1_qy_q[q] <= group_i.quad[q].qy;
      end
    end
  end

  // Stage 2: each slope times its base offset as a carry-save pair, and the column and row
  // multiples of the slopes. Every term is kept per quad and half (column 2 * qx + k, row
  // 2 * qy + k), so the pixel sums later need no selection.
  //
  // The product is one row of the significand per offset bit. The offset's sign bit weighs
  // -2^25, so its row is the complement plus a separate one. Rows are taken three at a time in
  // the order they come, which gives a tree about seven adders deep. We leave the carry to
  // stage 3 on purpose: synthesis builds a product's final add as a ripple chain, and that chain
  // missed the clock in the whole design.
  localparam int unsigned Rows = OffW + 1;
  localparam int unsigned Terms = 3 * Rows - 4;

  coef_t s2_x_q;
  coef_t s2_y_q;
  coef_t s2_z_q;
  logic s2_clamp_q;
  pair_t s2_px_q;
  pair_t s2_py_q;
  mult_t s2_mx_q[Quads][2];
  mult_t s2_my_q[Quads][2];
  off_t s2_dx_q[Quads][2];
  off_t s2_dy_q[Quads][2];

  function automatic pair_t base_product(sig_t s, off_t d);
    prod_t wide;
    prod_t term [Terms];
    pair_t pair;
    wide = prod_t'(s);

    // Rows
    for (int j = 0; j < OffW - 1; j++) begin
      term[j] = d[j] ? wide <<< j : '0;
    end
    term[OffW-1] = d[OffW-1] ? ~(wide <<< (OffW - 1)) : '0;
    term[OffW]   = prod_t'(d[OffW-1]);

    // Compression
    for (int k = 0; k < Rows - 2; k++) begin
      pair = compress(term[3*k], term[3*k+1], term[3*k+2]);
      term[Rows+2*k] = pair.sum;
      term[Rows+2*k+1] = pair.cry;
    end
    return pair;
  endfunction

  function automatic mult_t mul_index(sig_t s, logic [2:0] index);
    return mult_t'(s) * mult_t'({1'b0, index});
  endfunction

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s2_x_q <= s1_x_q;
      s2_y_q <= s1_y_q;
      s2_z_q <= s1_z_q;
      s2_clamp_q <= s1_clamp_q;
      s2_px_q <= base_product(s1_x_q.sig, s1_dx_q);
      s2_py_q <= base_product(s1_y_q.sig, s1_dy_q);
      for (int q = 0; q < Quads; q++) begin
        for (int k = 0; k < 2; k++) begin
          s2_mx_q[q][k] <= mul_index(s1_x_q.sig, {s1_qx_q[q], 1'(k)});
          s2_my_q[q][k] <= mul_index(s1_y_q.sig, {s1_qy_q[q], 1'(k)});
          s2_dx_q[q][k] <= s1_dx_q + off_t'({s1_qx_q[q], 1'(k), 8'd0});
          s2_dy_q[q][k] <= s1_dy_q + off_t'({s1_qy_q[q], 1'(k), 8'd0});
        end
      end
    end
  end

  // Stage 3: the product pair plus 256 times the index multiple, compressed to two, and the low
  // part of their sum. The high part is added in the next stage, ahead of the shift.
  typedef struct packed {
    logic [ProdHighW-1:0] sum;
    logic [ProdHighW-1:0] cry;
    logic carry;
    logic [ProdLowW-1:0] low;
  } split_t;

  function automatic split_t slope_product(pair_t base, mult_t index_term);
    logic [ProdW-1:0] sum;
    logic [ProdW-1:0] cry;
    logic [ProdLowW:0] low_sum;
    split_t split;
    {sum, cry} = compress(base.sum, base.cry, prod_t'(index_term) <<< 8);
    low_sum = (ProdLowW + 1)'(sum[ProdLowW-1:0]) + (ProdLowW + 1)'(cry[ProdLowW-1:0]);
    split.sum = sum[ProdW-1:ProdLowW];
    split.cry = cry[ProdW-1:ProdLowW];
    split.carry = low_sum[ProdLowW];
    split.low = low_sum[ProdLowW-1:0];
    return split;
  endfunction

  // The slope significands are used up by the products
  /* verilator lint_off UNUSEDSIGNAL */
  coef_t s3_x_q;
  coef_t s3_y_q;
  /* verilator lint_on UNUSEDSIGNAL */
  coef_t s3_z_q;
  logic s3_clamp_q;
  off_t s3_dx_q[Quads][2];
  off_t s3_dy_q[Quads][2];
  split_t s3_px_q[Quads][2];
  split_t s3_py_q[Quads][2];

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s3_x_q <= s2_x_q;
      s3_y_q <= s2_y_q;
      s3_z_q <= s2_z_q;
      s3_clamp_q <= s2_clamp_q;
      for (int q = 0; q < Quads; q++) begin
        for (int k = 0; k < 2; k++) begin
          s3_dx_q[q][k] <= s2_dx_q[q][k];
          s3_dy_q[q][k] <= s2_dy_q[q][k];
          s3_px_q[q][k] <= slope_product(s2_px_q, s2_mx_q[q][k]);
          s3_py_q[q][k] <= slope_product(s2_py_q, s2_my_q[q][k]);
        end
      end
    end
  end

  // Stage 4: products, terms in the fixed-point frame
  function automatic fix_t slope_term(logic sat, logic neg, logic [6:0] shift, split_t split,
                                      off_t offset);
    logic signed [OffW:0] signed_offset;
    prod_t product;
    signed_offset = neg ? -(OffW + 1)'(offset) : (OffW + 1)'(offset);
    product = {split.sum + split.cry + ProdHighW'(split.carry), split.low};
    if (sat) return (fix_t'(signed_offset) <<< SatShift) - fix_t'(signed_offset);
    return fix_t'(product) <<< shift;
  endfunction

  fix_t s4_z_q;
  fix_t s4_xt_q[Quads][2];
  fix_t s4_yt_q[Quads][2];
  logic s4_clamp_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s4_clamp_q <= s3_clamp_q;
      if (s3_z_q.sat) begin
        s4_z_q <= s3_z_q.neg ? -((fix_t'(1) <<< SatShift) - 1) : (fix_t'(1) <<< SatShift) - 1;
      end else begin
        s4_z_q <= fix_t'(s3_z_q.sig) <<< s3_z_q.shift;
      end
      for (int q = 0; q < Quads; q++) begin
        for (int k = 0; k < 2; k++) begin
          s4_xt_q[q][k] <= slope_term(
              s3_x_q.sat, s3_x_q.neg, s3_x_q.shift, s3_px_q[q][k], s3_dx_q[q][k]
          );
          s4_yt_q[q][k] <= slope_term(
              s3_y_q.sat, s3_y_q.neg, s3_y_q.shift, s3_py_q[q][k], s3_dy_q[q][k]
          );
        end
      end
    end
  end

  // The pixel sums are carry-save added and then resolved in four carry-propagate slices, one
  // per stage. Synthesis builds every carry-propagate adder as a ripple chain, so a slice is
  // kept to about 33 bits.
  localparam int unsigned SliceW = FixW / 4;

  // Stage 5: carry-save sum of the constant, column and row terms, first slice
  logic [SliceW-1:0] s5_low_q[PIXELS_PER_GROUP];
  logic s5_carry_q[PIXELS_PER_GROUP];
  logic [FixW-SliceW-1:0] s5_sum_q[PIXELS_PER_GROUP];
  logic [FixW-SliceW-1:0] s5_cry_q[PIXELS_PER_GROUP];
  logic s5_clamp_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s5_clamp_q <= s4_clamp_q;
      for (int px = 0; px < PIXELS_PER_GROUP; px++) begin
        logic [FixW-1:0] column;
        logic [FixW-1:0] row;
        logic [FixW-1:0] sum;
        logic [FixW-1:0] cry;
        logic [SliceW:0] slice;
        column = s4_xt_q[px/4][px%2];
        row = s4_yt_q[px/4][(px%4)/2];
        sum = s4_z_q ^ column ^ row;
        cry = ((s4_z_q & column) | (s4_z_q & row) | (column & row)) << 1;
        slice = (SliceW + 1)'(sum[SliceW-1:0]) + (SliceW + 1)'(cry[SliceW-1:0]);
        s5_low_q[px]   <= slice[SliceW-1:0];
        s5_carry_q[px] <= slice[SliceW];
        s5_sum_q[px]   <= sum[FixW-1:SliceW];
        s5_cry_q[px]   <= cry[FixW-1:SliceW];
      end
    end
  end

  // Stage 6: second slice
  logic [2*SliceW-1:0] s6_low_q[PIXELS_PER_GROUP];
  logic s6_carry_q[PIXELS_PER_GROUP];
  logic [FixW-2*SliceW-1:0] s6_sum_q[PIXELS_PER_GROUP];
  logic [FixW-2*SliceW-1:0] s6_cry_q[PIXELS_PER_GROUP];
  logic s6_clamp_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s6_clamp_q <= s5_clamp_q;
      for (int px = 0; px < PIXELS_PER_GROUP; px++) begin
        logic [SliceW:0] slice;
        slice = (SliceW + 1)'(s5_sum_q[px][SliceW-1:0]) + (SliceW + 1)'(s5_cry_q[px][SliceW-1:0]) +
            (SliceW + 1)'(s5_carry_q[px]);
        s6_low_q[px]   <= {slice[SliceW-1:0], s5_low_q[px]};
        s6_carry_q[px] <= slice[SliceW];
        s6_sum_q[px]   <= s5_sum_q[px][FixW-SliceW-1:SliceW];
        s6_cry_q[px]   <= s5_cry_q[px][FixW-SliceW-1:SliceW];
      end
    end
  end

  // Stage 7: third slice
  logic [3*SliceW-1:0] s7_low_q[PIXELS_PER_GROUP];
  logic s7_carry_q[PIXELS_PER_GROUP];
  logic [SliceW-1:0] s7_sum_q[PIXELS_PER_GROUP];
  logic [SliceW-1:0] s7_cry_q[PIXELS_PER_GROUP];
  logic s7_clamp_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s7_clamp_q <= s6_clamp_q;
      for (int px = 0; px < PIXELS_PER_GROUP; px++) begin
        logic [SliceW:0] slice;
        slice = (SliceW + 1)'(s6_sum_q[px][SliceW-1:0]) + (SliceW + 1)'(s6_cry_q[px][SliceW-1:0]) +
            (SliceW + 1)'(s6_carry_q[px]);
        s7_low_q[px]   <= {slice[SliceW-1:0], s6_low_q[px]};
        s7_carry_q[px] <= slice[SliceW];
        s7_sum_q[px]   <= s6_sum_q[px][2*SliceW-1:SliceW];
        s7_cry_q[px]   <= s6_cry_q[px][2*SliceW-1:SliceW];
      end
    end
  end

  // Stage 8: last slice, value at each pixel
  logic [FixW-1:0] s8_value_q[PIXELS_PER_GROUP];
  logic s8_clamp_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s8_clamp_q <= s7_clamp_q;
      for (int px = 0; px < PIXELS_PER_GROUP; px++) begin
        s8_value_q[px] <= {s7_sum_q[px] + s7_cry_q[px] + SliceW'(s7_carry_q[px]), s7_low_q[px]};
      end
    end
  end

  // Stage 9: leading sign bits, counted in groups of 12. We never negate the value: a negative
  // value v is normalized as its complement ~v = |v| - 1 with ones shifted in, and the missing
  // one is added back when rounding, which saves a 132-bit carry chain. The count compares
  // neighbouring bits, so the sign bit does not fan out to every bit.
  localparam int unsigned GroupW = 12;
  localparam int unsigned Groups = FixW / GroupW;

  function automatic logic [3:0] group_zeros(logic [GroupW-1:0] x);
    logic [3:0] n;
    n = 4'(GroupW);
    for (int i = 0; i < GroupW; i++) begin
      if (x[i]) n = 4'(GroupW - 1 - i);
    end
    return n;
  endfunction

  logic s9_sign_q[PIXELS_PER_GROUP];
  logic s9_zero_q[PIXELS_PER_GROUP];
  logic [FixW-1:0] s9_value_q[PIXELS_PER_GROUP];
  logic [Groups-1:0] s9_group_any_q[PIXELS_PER_GROUP];
  logic [3:0] s9_group_zeros_q[PIXELS_PER_GROUP][Groups];
  logic s9_clamp_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s9_clamp_q <= s8_clamp_q;
      for (int px = 0; px < PIXELS_PER_GROUP; px++) begin
        logic [FixW-1:0] change;
        change = {1'b0, s8_value_q[px][FixW-1:1] ^ s8_value_q[px][FixW-2:0]};
        s9_sign_q[px]  <= s8_value_q[px][FixW-1];
        s9_zero_q[px]  <= (s8_value_q[px] == '0);
        s9_value_q[px] <= s8_value_q[px];
        for (int g = 0; g < Groups; g++) begin
          s9_group_any_q[px][g]   <= |change[FixW-1-g*GroupW-:GroupW];
          s9_group_zeros_q[px][g] <= group_zeros(change[FixW-1-g*GroupW-:GroupW]);
        end
      end
    end
  end

  // Stage 10: normalization; for a negative value this is ~|v| shifted with ones coming in
  logic s10_sign_q[PIXELS_PER_GROUP];
  logic s10_zero_q[PIXELS_PER_GROUP];
  logic [FixW-1:0] s10_norm_q[PIXELS_PER_GROUP];
  logic [7:0] s10_exp_q[PIXELS_PER_GROUP];
  logic s10_clamp_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s10_clamp_q <= s9_clamp_q;
      for (int px = 0; px < PIXELS_PER_GROUP; px++) begin
        logic [7:0] lz;
        lz = 8'(FixW);
        for (int g = Groups - 1; g >= 0; g--) begin
          if (s9_group_any_q[px][g]) lz = 8'(g * GroupW) + 8'(s9_group_zeros_q[px][g]);
        end
        s10_sign_q[px] <= s9_sign_q[px];
        s10_zero_q[px] <= s9_zero_q[px];
        s10_norm_q[px] <= (s9_value_q[px] << lz) ^ {FixW{s9_sign_q[px]}};
        s10_exp_q[px]  <= 8'(127 + FixW - 1 - DEPTH_FIX_FRAC) - lz;
      end
    end
  end

  // Stage 11: round to nearest even, clamp. For a negative value the magnitude is norm + 1: the
  // one carries out of the low bits only when they are all ones, then through the guard bit.
  localparam logic [FP32_W-1:0] One = 32'h3F80_0000;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      for (int px = 0; px < PIXELS_PER_GROUP; px++) begin
        logic [24:0] mant;
        logic low_ones;
        logic low_any;
        logic low_carry;
        logic guard;
        logic guard_carry;
        logic sticky;
        logic [7:0] exp;
        logic [FP32_W-1:0] value;
        low_ones = &s10_norm_q[px][FixW-26:0];
        low_any = |s10_norm_q[px][FixW-26:0];
        low_carry = s10_sign_q[px] && low_ones;
        guard = s10_norm_q[px][FixW-25] ^ low_carry;
        guard_carry = s10_norm_q[px][FixW-25] && low_carry;
        sticky = s10_sign_q[px] ? !low_ones : low_any;
        mant = {1'b0, s10_norm_q[px][FixW-1-:24]};
        mant = mant + 25'(guard_carry || (guard && (sticky || mant[0])));
        exp = s10_exp_q[px] + 8'(mant[24]);
        value = s10_zero_q[px] ? '0 : {s10_sign_q[px], exp, mant[24] ? 23'd0 : mant[22:0]};
        if (s10_clamp_q && value[31]) begin
          value = '0;
        end else if (s10_clamp_q && (value > One)) begin
          value = One;
        end
        depth_o[px] <= value;
      end
    end
  end

  // Valid bits of the eleven stages and the last clamp flag, which only the checks read
  localparam int unsigned Stages = 11;

  logic [Stages:1] valid_q;
  logic s11_clamp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (en_i) begin
      valid_q <= {valid_q[Stages-1:1], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s11_clamp_q <= s10_clamp_q;
    end
  end

  // Checks
  `DM_ASSERT_KNOWN(a_ctrl_known, {en_i, valid_i})

  // An unsaturated coefficient times an offset product must stay inside the frame
  localparam logic [6:0] ShiftMax = 7'(FixW - ProdW - 1);

  logic [2:0] shift_fits;

  assign shift_fits[0] = s1_x_q.sat || (s1_x_q.shift <= ShiftMax);
  assign shift_fits[1] = s1_y_q.sat || (s1_y_q.shift <= ShiftMax);
  assign shift_fits[2] = s1_z_q.sat || (s1_z_q.shift <= ShiftMax);

  `DM_ASSERT_IMPL(a_shift_range, valid_q[1], &shift_fits)

  for (genvar px = 0; px < PIXELS_PER_GROUP; px++) begin : gen_checks
    `DM_ASSERT_IMPL(a_normalized, valid_q[10] && !s10_zero_q[px], s10_norm_q[px][FixW-1])
    `DM_ASSERT_IMPL(a_finite, valid_q[Stages], depth_o[px][30:23] != 8'hFF)
    `DM_ASSERT_IMPL(a_clamped, valid_q[Stages] && s11_clamp_q,
                    !depth_o[px][31] && (depth_o[px] <= One))
  end

endmodule
