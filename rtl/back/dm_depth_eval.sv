// Exact depth plane evaluation at the 64 sample positions of a group, in a fixed pipeline.
//
// The FP32 plane is converted to fixed point with DEPTH_FIX_FRAC fraction bits, the block's
// anchor value is formed once per group, and every pixel and sample then adds precomputed
// multiples of the slopes. The last stage turns the in-range depth into D24. Nine stages, each
// with at most one wide carry chain, never stalls.

`include "dm_assert.svh"

module dm_depth_eval
  import dm_tbr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                                    valid_i,
    input depth_plane_t                            plane_i,
    input logic         [  BLOCK_COORD_W-1:0]      block_x_i,
    input logic         [  BLOCK_COORD_W-1:0]      block_y_i,
    input logic         [QUADS_PER_GROUP-1:0][1:0] qx_i,
    input logic         [QUADS_PER_GROUP-1:0][1:0] qy_i,
    input logic                                    msaa4_i,

    output logic                                                          valid_o,
    output logic [QUADS_PER_GROUP-1:0][SAMPLES_PER_QUAD-1:0]              in_range_o,
    output logic [QUADS_PER_GROUP-1:0][SAMPLES_PER_QUAD-1:0][DEPTH_W-1:0] depth_o
);

  // Fixed-point widths: slopes saturate at 2^15, offsets stay below 2^26
  localparam int unsigned Frac = DEPTH_FIX_FRAC;
  localparam int unsigned FixW = Frac + 17;
  localparam int unsigned OffsetW = 27;
  localparam int unsigned ZW = FixW + OffsetW + 2;
  localparam int signed SatExp = 142;

  typedef logic signed [FixW-1:0] fix_t;
  typedef logic signed [ZW-1:0] z_t;

  typedef struct packed {
    z_t sum;
    z_t carry;
  } carry_save_t;

  function automatic carry_save_t compress(z_t a, z_t b, z_t c);
    carry_save_t result;
    result.sum   = a ^ b ^ c;
    result.carry = ((a & b) | (a & c) | (b & c)) <<< 1;
    return result;
  endfunction

  // 4x sample offsets in 1/256 pixel divided by 32
  localparam int signed OffX[SAMPLES_PER_PIXEL] = '{-1, 3, -3, 1};
  localparam int signed OffY[SAMPLES_PER_PIXEL] = '{-3, -1, 1, 3};

  function automatic logic is_nan(logic [FP32_W-2:0] magnitude);
    return magnitude[30:23] == 8'hFF && magnitude[22:0] != '0;
  endfunction

  // FP32 to fixed point, round to nearest even below 2^-72, saturated at 2^15. Stage one shifts
  // and takes the ones' complement of a negative value, so stage two only adds the carry:
  // -(m + r) is ~m + !r.
  typedef struct packed {
    logic carry;
    logic [FixW-1:0] value;
  } unrounded_t;

  function automatic unrounded_t to_unrounded(logic [FP32_W-1:0] v);
    unrounded_t result;
    logic [FixW-1:0] magnitude;
    logic round_up;
    logic [23:0] significand;
    int signed exponent;
    int signed shift;
    logic guard;
    logic sticky;
    magnitude = '0;
    round_up  = 1'b0;
    exponent  = int'(v[30:23]);
    if (exponent >= SatExp) begin
      magnitude = FixW'(1) << (Frac + 15);
    end else begin
      significand = {exponent != 0, v[22:0]};
      if (exponent == 0) exponent = 1;
      shift = exponent - 150 + int'(Frac);
      if (shift >= 0) begin
        magnitude = FixW'(significand) << shift;
      end else if (shift >= -24) begin
        magnitude = FixW'(significand >> (-shift));
        guard = significand[-shift-1];
        sticky = |(significand & ((24'(1) << (-shift - 1)) - 1));
        round_up = guard && (sticky || magnitude[0]);
      end
    end
    result.value = magnitude ^ {FixW{v[31]}};
    result.carry = v[31] ^ round_up;
    return result;
  endfunction

  // The carry into the upper half is taken from the lower bits directly, so that both halves
  // increment side by side. Synthesis builds one increment of this width as a chain that
  // misses the clock.
  localparam int unsigned FixLow = FixW / 2;

  function automatic fix_t to_fix(unrounded_t u);
    logic [FixLow-1:0] low;
    logic [FixW-FixLow-1:0] high;
    logic wrap;
    low  = u.value[FixLow-1:0] + FixLow'(u.carry);
    wrap = u.carry && (&u.value[FixLow-1:0]);
    high = u.value[FixW-1:FixLow] + (FixW - FixLow)'(wrap);
    return $signed({high, low});
  endfunction

  // Slope times anchor offset as a carry-save pair. There is one partial product per offset bit,
  // the sign bit's row enters inverted with a one beside it, and the rows are compressed three to
  // two in the order they appear, which keeps the tree about seven adders deep.
  localparam int unsigned Rows = OffsetW + 1;
  localparam int unsigned Terms = 3 * Rows - 4;

  function automatic carry_save_t product(fix_t value, logic [OffsetW-1:0] offset);
    z_t wide;
    z_t terms[Terms];
    carry_save_t step;
    wide = ZW'(value);

    // Partial products
    for (int unsigned j = 0; j < OffsetW - 1; j++) begin
      terms[j] = offset[j] ? wide <<< j : '0;
    end
    terms[OffsetW-1] = offset[OffsetW-1] ? ~(wide <<< (OffsetW - 1)) : '0;
    terms[OffsetW] = ZW'(offset[OffsetW-1]);

    // Reduction
    for (int unsigned k = 0; k < Rows - 2; k++) begin
      step = compress(terms[3*k], terms[3*k+1], terms[3*k+2]);
      terms[Rows+2*k] = step.sum;
      terms[Rows+2*k+1] = step.carry;
    end
    step.sum   = terms[Terms-2];
    step.carry = terms[Terms-1];
    return step;
  endfunction

  // Valid bits of the nine stages
  localparam int unsigned Stages = 9;

  logic [Stages:1] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-1:1], valid_i};
    end
  end

  // The data registers load every clock. A held input settles the pipeline within its length,
  // and without the enables the valid bits do not drive thousands of flops.

  // Stage one: unrounded plane and anchor offsets
  logic nan_q1;
  logic msaa4_q1;
  logic clamp_q1;
  unrounded_t z_q1;
  unrounded_t dx_q1;
  unrounded_t dy_q1;
  logic signed [OffsetW-1:0] off_x_q1;
  logic signed [OffsetW-1:0] off_y_q1;
  logic [QUADS_PER_GROUP-1:0][1:0] qx_q1;
  logic [QUADS_PER_GROUP-1:0][1:0] qy_q1;

  always_ff @(posedge clk_i) begin
    nan_q1 <= is_nan(
        plane_i.z_ref[30:0]
    ) || is_nan(
        plane_i.dzdx[30:0]
    ) || is_nan(
        plane_i.dzdy[30:0]
    );
    msaa4_q1 <= msaa4_i;
    clamp_q1 <= plane_i.clamp;
    z_q1 <= to_unrounded(plane_i.z_ref);
    dx_q1 <= to_unrounded(plane_i.dzdx);
    dy_q1 <= to_unrounded(plane_i.dzdy);
    off_x_q1 <= $signed(OffsetW'({block_x_i, 11'd128})) - OffsetW'(plane_i.x_ref);
    off_y_q1 <= $signed(OffsetW'({block_y_i, 11'd128})) - OffsetW'(plane_i.y_ref);
    qx_q1 <= qx_i;
    qy_q1 <= qy_i;
  end

  // Stage two: rounded fixed-point plane
  logic nan_q2;
  logic msaa4_q2;
  logic clamp_q2;
  fix_t z_q2;
  fix_t dx_q2;
  fix_t dy_q2;
  logic signed [OffsetW-1:0] off_x_q2;
  logic signed [OffsetW-1:0] off_y_q2;
  logic [QUADS_PER_GROUP-1:0][1:0] qx_q2;
  logic [QUADS_PER_GROUP-1:0][1:0] qy_q2;

  always_ff @(posedge clk_i) begin
    nan_q2 <= nan_q1;
    msaa4_q2 <= msaa4_q1;
    clamp_q2 <= clamp_q1;
    z_q2 <= to_fix(z_q1);
    dx_q2 <= to_fix(dx_q1);
    dy_q2 <= to_fix(dy_q1);
    off_x_q2 <= off_x_q1;
    off_y_q2 <= off_y_q1;
    qx_q2 <= qx_q1;
    qy_q2 <= qy_q1;
  end

  // Stage three: slope products with the anchor offsets
  logic nan_q3;
  logic msaa4_q3;
  logic clamp_q3;
  z_t z_q3;
  fix_t dx_q3;
  fix_t dy_q3;
  carry_save_t px_q3;
  carry_save_t py_q3;
  logic [QUADS_PER_GROUP-1:0][1:0] qx_q3;
  logic [QUADS_PER_GROUP-1:0][1:0] qy_q3;

  always_ff @(posedge clk_i) begin
    nan_q3 <= nan_q2;
    msaa4_q3 <= msaa4_q2;
    clamp_q3 <= clamp_q2;
    z_q3 <= ZW'(z_q2);
    dx_q3 <= dx_q2;
    dy_q3 <= dy_q2;
    px_q3 <= product(dx_q2, off_x_q2);
    py_q3 <= product(dy_q2, off_y_q2);
    qx_q3 <= qx_q2;
    qy_q3 <= qy_q2;
  end

  // Stage four: anchor value of the five partial terms, kept in carry-save form so that the
  // stage has no carry chain
  logic nan_q4;
  logic msaa4_q4;
  logic clamp_q4;
  z_t anchor_sum_q4;
  z_t anchor_carry_q4;
  fix_t dx_q4;
  fix_t dy_q4;
  logic [QUADS_PER_GROUP-1:0][1:0] qx_q4;
  logic [QUADS_PER_GROUP-1:0][1:0] qy_q4;

  carry_save_t anchor_low;
  carry_save_t anchor_high;
  carry_save_t anchor_whole;

  always_comb begin
    anchor_low   = compress(z_q3, px_q3.sum, px_q3.carry);
    anchor_high  = compress(anchor_low.sum, py_q3.sum, py_q3.carry);
    anchor_whole = compress(anchor_high.sum, anchor_high.carry, anchor_low.carry);
  end

  always_ff @(posedge clk_i) begin
    nan_q4 <= nan_q3;
    msaa4_q4 <= msaa4_q3;
    clamp_q4 <= clamp_q3;
    anchor_sum_q4 <= anchor_whole.sum;
    anchor_carry_q4 <= anchor_whole.carry;
    dx_q4 <= dx_q3;
    dy_q4 <= dy_q3;
    qx_q4 <= qx_q3;
    qy_q4 <= qy_q3;
  end

  // Stage five: anchor value and the per-column, per-row and per-sample multiples
  logic nan_q5;
  logic clamp_q5;
  z_t anchor_q5;
  z_t [7:0] column_q5;
  z_t [7:0] row_q5;
  z_t [SAMPLES_PER_PIXEL-1:0] sample_x_q5;
  z_t [SAMPLES_PER_PIXEL-1:0] sample_y_q5;
  logic [QUADS_PER_GROUP-1:0][3:0] column_select_q5;
  logic [QUADS_PER_GROUP-1:0][3:0] row_select_q5;

  // Multiples of a slope as one sum or difference of two shifted copies: 256 c for the columns
  // and rows, and 32 times the sample offsets (+-1 and +-3)
  function automatic z_t column_multiple(fix_t value, int unsigned c);
    z_t wide;
    wide = ZW'(value);
    unique case (c)
      0: return '0;
      1: return wide <<< 8;
      2: return wide <<< 9;
      3: return (wide <<< 9) + (wide <<< 8);
      4: return wide <<< 10;
      5: return (wide <<< 10) + (wide <<< 8);
      6: return (wide <<< 10) + (wide <<< 9);
      default: return (wide <<< 11) - (wide <<< 8);
    endcase
  endfunction

  function automatic z_t offset_multiple(fix_t value, int signed offset);
    z_t wide;
    wide = ZW'(value);
    unique case (offset)
      1: return wide <<< 5;
      -1: return -(wide <<< 5);
      3: return (wide <<< 7) - (wide <<< 5);
      default: return (wide <<< 5) - (wide <<< 7);
    endcase
  endfunction

  // The sample offsets are zero without 4x sampling. The mode gates the slopes here, where it
  // drives some 180 loads, and not the four offset sums, where it drove over 400 and shares its
  // register with the item pipeline.
  fix_t sample_dx;
  fix_t sample_dy;

  assign sample_dx = dx_q4 & {FixW{msaa4_q4}};
  assign sample_dy = dy_q4 & {FixW{msaa4_q4}};

  always_ff @(posedge clk_i) begin
    nan_q5 <= nan_q4;
    clamp_q5 <= clamp_q4;
    anchor_q5 <= anchor_sum_q4 + anchor_carry_q4;
    for (int c = 0; c < 8; c++) begin
      column_q5[c] <= column_multiple(dx_q4, 32'(c));
      row_q5[c] <= column_multiple(dy_q4, 32'(c));
    end
    for (int unsigned s = 0; s < SAMPLES_PER_PIXEL; s++) begin
      sample_x_q5[s] <= offset_multiple(sample_dx, OffX[s]);
      sample_y_q5[s] <= offset_multiple(sample_dy, OffY[s]);
    end
    // Synthesis merges the quad position registers with the item pipeline, where they fan out
    // widely, so the selects are decoded into one-hot registers of their own here.
    for (int unsigned k = 0; k < QUADS_PER_GROUP; k++) begin
      column_select_q5[k] <= 4'b0001 << qx_q4[k];
      row_select_q5[k] <= 4'b0001 << qy_q4[k];
    end
  end

  // Stage six: anchor, column and row of each pixel as a carry-save pair, and whole sample offsets
  function automatic z_t pick(z_t [7:0] values, logic [3:0] select, logic low);
    z_t result;
    result = '0;
    for (int unsigned i = 0; i < 4; i++) begin
      result |= values[2*i+int'(low)] & {ZW{select[i]}};
    end
    return result;
  endfunction

  logic nan_q6;
  logic clamp_q6;
  z_t [QUADS_PER_GROUP-1:0][PIXELS_PER_QUAD-1:0] pixel_sum_q6;
  z_t [QUADS_PER_GROUP-1:0][PIXELS_PER_QUAD-1:0] pixel_carry_q6;
  z_t [SAMPLES_PER_PIXEL-1:0] sample_q6;

  always_ff @(posedge clk_i) begin
    nan_q6   <= nan_q5;
    clamp_q6 <= clamp_q5;
    for (int unsigned k = 0; k < QUADS_PER_GROUP; k++) begin
      for (int unsigned p = 0; p < PIXELS_PER_QUAD; p++) begin
        carry_save_t pixel;
        pixel = compress(anchor_q5, pick(column_q5, column_select_q5[k], p[0]),
                         pick(row_q5, row_select_q5[k], p[1]));
        pixel_sum_q6[k][p] <= pixel.sum;
        pixel_carry_q6[k][p] <= pixel.carry;
      end
    end
    for (int unsigned s = 0; s < SAMPLES_PER_PIXEL; s++) begin
      sample_q6[s] <= sample_x_q5[s] + sample_y_q5[s];
    end
  end

  // Stage seven: pixel values
  logic nan_q7;
  logic clamp_q7;
  z_t [QUADS_PER_GROUP-1:0][PIXELS_PER_QUAD-1:0] pixel_q7;
  z_t [SAMPLES_PER_PIXEL-1:0] sample_q7;

  always_ff @(posedge clk_i) begin
    nan_q7 <= nan_q6;
    clamp_q7 <= clamp_q6;
    sample_q7 <= sample_q6;
    for (int unsigned k = 0; k < QUADS_PER_GROUP; k++) begin
      for (int unsigned p = 0; p < PIXELS_PER_QUAD; p++) begin
        pixel_q7[k][p] <= pixel_sum_q6[k][p] + pixel_carry_q6[k][p];
      end
    end
  end

  // Stage eight: sample values, range test and clamp; Z > 1 is the sign of Z - 1 - 2^-72, formed
  // beside Z as a three-input sum, so the test needs no second carry chain
  localparam z_t One = z_t'(1) <<< Frac;
  localparam z_t AboveOne = -(One + z_t'(1));

  logic [QUADS_PER_GROUP-1:0][SAMPLES_PER_QUAD-1:0] range_q8;
  logic [QUADS_PER_GROUP-1:0][SAMPLES_PER_QUAD-1:0][Frac:0] clamped_q8;

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < QUADS_PER_GROUP; k++) begin
      for (int unsigned p = 0; p < PIXELS_PER_QUAD; p++) begin
        for (int unsigned s = 0; s < SAMPLES_PER_PIXEL; s++) begin
          z_t value;
          z_t excess;
          value  = pixel_q7[k][p] + sample_q7[s];
          excess = pixel_q7[k][p] + sample_q7[s] + AboveOne;
          if (value < 0) begin
            range_q8[k][4*p+s]   <= clamp_q7 && !nan_q7;
            clamped_q8[k][4*p+s] <= '0;
          end else if (excess >= 0) begin
            range_q8[k][4*p+s]   <= clamp_q7 && !nan_q7;
            clamped_q8[k][4*p+s] <= (Frac + 1)'(One);
          end else begin
            range_q8[k][4*p+s]   <= !nan_q7;
            clamped_q8[k][4*p+s] <= (Frac + 1)'(value);
          end
        end
      end
    end
  end

  // Stage nine: D24 = floor(Z * (2^24 - 1) + 1/2)
  logic [QUADS_PER_GROUP-1:0][SAMPLES_PER_QUAD-1:0] range_q9;
  logic [QUADS_PER_GROUP-1:0][SAMPLES_PER_QUAD-1:0][DEPTH_W-1:0] depth_q9;

  always_ff @(posedge clk_i) begin
    range_q9 <= range_q8;
    for (int unsigned k = 0; k < QUADS_PER_GROUP; k++) begin
      for (int unsigned l = 0; l < SAMPLES_PER_QUAD; l++) begin
        logic [Frac+DEPTH_W:0] scaled;
        scaled = ((Frac + DEPTH_W + 1)'(clamped_q8[k][l]) << DEPTH_W)
               - (Frac + DEPTH_W + 1)'(clamped_q8[k][l])
               + ((Frac + DEPTH_W + 1)'(1) << (Frac - 1));
        depth_q9[k][l] <= DEPTH_W'(scaled >> Frac);
      end
    end
  end

  assign valid_o = valid_q[Stages];
  assign in_range_o = range_q9;
  assign depth_o = depth_q9;

  // Checks
  `DM_ASSERT_KNOWN(a_valid_known, valid_i)
  `DM_ASSERT_IMPL(a_result_known, valid_o, !$isunknown({in_range_o, depth_o}))

endmodule
