// Exact depth plane evaluation at the 64 sample positions of a group, in a fixed pipeline.
//
// The FP32 plane is converted to fixed point with DEPTH_FIX_FRAC fraction bits, the block's
// anchor value is formed once per group, and every pixel and sample then adds precomputed
// multiples of the slopes. From stage five on every wide sum runs in 40-bit slices, one slice
// per stage, and the last stages turn the in-range depth into D24. Eleven stages, never stalls.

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
  localparam int signed SatExp = 142;

  // Wide values are rounded up to whole slices. Slice s of a sliced sum is registered s stages
  // after slice zero, so the slices of consecutive sums line up without realignment.
  localparam int unsigned SliceW = 40;
  localparam int unsigned Slices = 3;
  localparam int unsigned ZW = SliceW * Slices;

  typedef logic signed [FixW-1:0] fix_t;
  typedef logic signed [ZW-1:0] z_t;
  typedef logic [SliceW-1:0] slice_t;
  typedef slice_t [Slices-1:0] sliced_t;

  typedef struct packed {
    z_t   first;
    z_t   second;
    logic carry;
  } terms_t;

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
        guard = 1'(significand >> (-shift - 1));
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
    terms[OffsetW]   = ZW'(offset[OffsetW-1]);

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

  // Valid bits of the eleven stages
  localparam int unsigned Stages = 11;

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
    clamp_q4 <= clamp_q3;
    anchor_sum_q4 <= anchor_whole.sum;
    anchor_carry_q4 <= anchor_whole.carry;
    dx_q4 <= dx_q3;
    dy_q4 <= dy_q3;
    qx_q4 <= qx_q3;
    qy_q4 <= qy_q3;
  end

  // Nan and clamp flags wait for the range test of stage eleven
  logic [10:5] nan_q;
  logic [10:5] clamp_q;

  always_ff @(posedge clk_i) begin
    nan_q   <= {nan_q[9:5], nan_q4};
    clamp_q <= {clamp_q[9:5], clamp_q4};
  end

  // Stage-four values as each slice of the multiples sees them, one stage later per slice
  z_t   anchor_sum_q5;
  z_t   anchor_sum_q6;
  z_t   anchor_carry_q5;
  z_t   anchor_carry_q6;
  fix_t dx_q5;
  fix_t dx_q6;
  fix_t dy_q5;
  fix_t dy_q6;

  always_ff @(posedge clk_i) begin
    anchor_sum_q5 <= anchor_sum_q4;
    anchor_sum_q6 <= anchor_sum_q5;
    anchor_carry_q5 <= anchor_carry_q4;
    anchor_carry_q6 <= anchor_carry_q5;
    dx_q5 <= dx_q4;
    dx_q6 <= dx_q5;
    dy_q5 <= dy_q4;
    dy_q6 <= dy_q5;
  end

  z_t anchor_sum_at[Slices];
  z_t anchor_carry_at[Slices];
  fix_t dx_at[Slices];
  fix_t dy_at[Slices];

  always_comb begin
    anchor_sum_at   = '{anchor_sum_q4, anchor_sum_q5, anchor_sum_q6};
    anchor_carry_at = '{anchor_carry_q4, anchor_carry_q5, anchor_carry_q6};
    dx_at           = '{dx_q4, dx_q5, dx_q6};
    dy_at           = '{dy_q4, dy_q5, dy_q6};
  end

  // Stages five to seven: anchor value and the per-column, per-row and per-sample multiples.
  // Each multiple of a slope is one sum or difference of two shifted copies: 256 c for the
  // columns and rows, and 32 times the sample offsets (+-1 and +-3).
  function automatic terms_t column_terms(fix_t value, int unsigned c);
    terms_t terms;
    z_t wide;
    wide = ZW'(value);
    terms.first = '0;
    terms.second = '0;
    terms.carry = 1'b0;
    unique case (c)
      0: ;
      1: terms.first = wide <<< 8;
      2: terms.first = wide <<< 9;
      3: begin
        terms.first  = wide <<< 9;
        terms.second = wide <<< 8;
      end
      4: terms.first = wide <<< 10;
      5: begin
        terms.first  = wide <<< 10;
        terms.second = wide <<< 8;
      end
      6: begin
        terms.first  = wide <<< 10;
        terms.second = wide <<< 9;
      end
      default: begin
        terms.first  = wide <<< 11;
        terms.second = ~(wide <<< 8);
        terms.carry  = 1'b1;
      end
    endcase
    return terms;
  endfunction

  function automatic terms_t offset_terms(fix_t value, int signed offset);
    terms_t terms;
    z_t wide;
    wide = ZW'(value);
    terms.first = '0;
    terms.second = '0;
    terms.carry = 1'b0;
    unique case (offset)
      1: terms.first = wide <<< 5;
      -1: begin
        terms.second = ~(wide <<< 5);
        terms.carry  = 1'b1;
      end
      3: begin
        terms.first  = wide <<< 7;
        terms.second = ~(wide <<< 5);
        terms.carry  = 1'b1;
      end
      default: begin
        terms.first  = wide <<< 5;
        terms.second = ~(wide <<< 7);
        terms.carry  = 1'b1;
      end
    endcase
    return terms;
  endfunction

  sliced_t anchor;
  sliced_t [7:0] column;
  sliced_t [7:0] row;
  sliced_t [SAMPLES_PER_PIXEL-1:0] sample_x;
  sliced_t [SAMPLES_PER_PIXEL-1:0] sample_y;

  sliced_t anchor_first;
  sliced_t anchor_second;

  always_comb begin
    for (int unsigned s = 0; s < Slices; s++) begin
      anchor_first[s]  = anchor_sum_at[s][s*SliceW+:SliceW];
      anchor_second[s] = anchor_carry_at[s][s*SliceW+:SliceW];
    end
  end

  dm_depth_sum #(
      .SliceW(SliceW),
      .Slices(Slices)
  ) u_anchor (
      .clk_i  (clk_i),
      .a_i    (anchor_first),
      .b_i    (anchor_second),
      .carry_i(1'b0),
      .sum_o  (anchor)
  );

  for (genvar c = 0; c < 8; c++) begin : gen_column
    sliced_t column_first;
    sliced_t column_second;
    sliced_t row_first;
    sliced_t row_second;
    logic column_carry;
    logic row_carry;

    always_comb begin
      column_carry = 1'b0;
      row_carry = 1'b0;
      for (int unsigned s = 0; s < Slices; s++) begin
        terms_t column_at;
        terms_t row_at;
        column_at = column_terms(dx_at[s], c);
        row_at = column_terms(dy_at[s], c);
        if (s == 0) begin
          column_carry = column_at.carry;
          row_carry = row_at.carry;
        end
        column_first[s] = column_at.first[s*SliceW+:SliceW];
        column_second[s] = column_at.second[s*SliceW+:SliceW];
        row_first[s] = row_at.first[s*SliceW+:SliceW];
        row_second[s] = row_at.second[s*SliceW+:SliceW];
      end
    end

    dm_depth_sum #(
        .SliceW(SliceW),
        .Slices(Slices)
    ) u_column (
        .clk_i  (clk_i),
        .a_i    (column_first),
        .b_i    (column_second),
        .carry_i(column_carry),
        .sum_o  (column[c])
    );

    dm_depth_sum #(
        .SliceW(SliceW),
        .Slices(Slices)
    ) u_row (
        .clk_i  (clk_i),
        .a_i    (row_first),
        .b_i    (row_second),
        .carry_i(row_carry),
        .sum_o  (row[c])
    );
  end

  // The sample offsets are zero without 4x sampling. The mode gates the slopes rather than the
  // offset sums, which have far more loads, and it does so ahead of the stage-four registers, so
  // the offset adders see registered slopes only.
  fix_t dx_sample_q[Slices];
  fix_t dy_sample_q[Slices];

  always_ff @(posedge clk_i) begin
    dx_sample_q[0] <= dx_q3 & {FixW{msaa4_q3}};
    dy_sample_q[0] <= dy_q3 & {FixW{msaa4_q3}};
    for (int unsigned s = 1; s < Slices; s++) begin
      dx_sample_q[s] <= dx_sample_q[s-1];
      dy_sample_q[s] <= dy_sample_q[s-1];
    end
  end

  for (genvar i = 0; i < SAMPLES_PER_PIXEL; i++) begin : gen_sample_offset
    sliced_t x_first;
    sliced_t x_second;
    sliced_t y_first;
    sliced_t y_second;
    logic x_carry;
    logic y_carry;

    always_comb begin
      x_carry = 1'b0;
      y_carry = 1'b0;
      for (int unsigned s = 0; s < Slices; s++) begin
        terms_t x_at;
        terms_t y_at;
        x_at = offset_terms(dx_sample_q[s], OffX[i]);
        y_at = offset_terms(dy_sample_q[s], OffY[i]);
        if (s == 0) begin
          x_carry = x_at.carry;
          y_carry = y_at.carry;
        end
        x_first[s]  = x_at.first[s*SliceW+:SliceW];
        x_second[s] = x_at.second[s*SliceW+:SliceW];
        y_first[s]  = y_at.first[s*SliceW+:SliceW];
        y_second[s] = y_at.second[s*SliceW+:SliceW];
      end
    end

    dm_depth_sum #(
        .SliceW(SliceW),
        .Slices(Slices)
    ) u_x (
        .clk_i  (clk_i),
        .a_i    (x_first),
        .b_i    (x_second),
        .carry_i(x_carry),
        .sum_o  (sample_x[i])
    );

    dm_depth_sum #(
        .SliceW(SliceW),
        .Slices(Slices)
    ) u_y (
        .clk_i  (clk_i),
        .a_i    (y_first),
        .b_i    (y_second),
        .carry_i(y_carry),
        .sum_o  (sample_y[i])
    );
  end

  // Synthesis merges the quad position registers with the item pipeline, where they fan out
  // widely, so the selects are decoded into one-hot registers of their own, one per slice.
  logic [Slices-1:0][QUADS_PER_GROUP-1:0][3:0] column_select_q;
  logic [Slices-1:0][QUADS_PER_GROUP-1:0][3:0] row_select_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < QUADS_PER_GROUP; k++) begin
      column_select_q[0][k] <= 4'b0001 << qx_q4[k];
      row_select_q[0][k] <= 4'b0001 << qy_q4[k];
    end
    for (int unsigned s = 1; s < Slices; s++) begin
      column_select_q[s] <= column_select_q[s-1];
      row_select_q[s] <= row_select_q[s-1];
    end
  end

  // Stages six to eight: anchor, column and row of each pixel as a carry-save pair, and whole
  // sample offsets. The carry vector is shifted up one bit, so each slice hands its top carry
  // bit to the next slice through a register, like a sum's carry.
  function automatic slice_t pick(sliced_t [7:0] values, int unsigned s, logic [3:0] select,
                                  logic low);
    slice_t result;
    result = '0;
    for (int unsigned i = 0; i < 4; i++) begin
      result |= values[2*i+int'(low)][s] & {SliceW{select[i]}};
    end
    return result;
  endfunction

  sliced_t [QUADS_PER_GROUP-1:0][PIXELS_PER_QUAD-1:0] pixel_sum;
  sliced_t [QUADS_PER_GROUP-1:0][PIXELS_PER_QUAD-1:0] pixel_carry;
  sliced_t [SAMPLES_PER_PIXEL-1:0] sample;

  for (genvar k = 0; k < QUADS_PER_GROUP; k++) begin : gen_quad
    for (genvar p = 0; p < PIXELS_PER_QUAD; p++) begin : gen_pixel
      logic [Slices-2:0] top_q;

      for (genvar s = 0; s < Slices; s++) begin : gen_slice
        slice_t column_pick;
        slice_t row_pick;
        slice_t majority;
        logic   carry_in;

        assign column_pick = pick(column, s, column_select_q[s][k], p[0]);
        assign row_pick = pick(row, s, row_select_q[s][k], p[1]);
        assign majority = (anchor[s] & column_pick) | (anchor[s] & row_pick)
            | (column_pick & row_pick);

        if (s == 0) begin : gen_first
          assign carry_in = 1'b0;
        end else begin : gen_next
          assign carry_in = top_q[s-1];
        end

        always_ff @(posedge clk_i) begin
          pixel_sum[k][p][s]   <= anchor[s] ^ column_pick ^ row_pick;
          pixel_carry[k][p][s] <= {majority[SliceW-2:0], carry_in};
        end

        if (s + 1 < Slices) begin : gen_top
          always_ff @(posedge clk_i) begin
            top_q[s] <= majority[SliceW-1];
          end
        end else begin : gen_unused
          logic unused_top;
          assign unused_top = majority[SliceW-1];
        end
      end
    end
  end

  for (genvar i = 0; i < SAMPLES_PER_PIXEL; i++) begin : gen_sample
    dm_depth_sum #(
        .SliceW(SliceW),
        .Slices(Slices)
    ) u_sample (
        .clk_i  (clk_i),
        .a_i    (sample_x[i]),
        .b_i    (sample_y[i]),
        .carry_i(1'b0),
        .sum_o  (sample[i])
    );
  end

  sliced_t [QUADS_PER_GROUP-1:0][SAMPLES_PER_QUAD-1:0] value;

  // Stages seven to nine: pixel values. Each pixel sum is registered once for each of its
  // samples, and the sample offsets once for each quad, so that no register feeds more than four
  // of the value adders. Synthesis of the whole design built these adders far slower behind the
  // shared registers than the unit alone.
  sliced_t [QUADS_PER_GROUP-1:0][PIXELS_PER_QUAD-1:0][SAMPLES_PER_PIXEL-1:0] pixel;

  for (genvar k = 0; k < QUADS_PER_GROUP; k++) begin : gen_pixel_quad
    (* dont_touch = "true" *) sliced_t [SAMPLES_PER_PIXEL-1:0] sample_q;

    always_ff @(posedge clk_i) begin
      sample_q <= sample;
    end

    for (genvar p = 0; p < PIXELS_PER_QUAD; p++) begin : gen_pixel
      dm_depth_sum #(
          .SliceW(SliceW),
          .Slices(Slices),
          .COPIES(SAMPLES_PER_PIXEL)
      ) u_pixel (
          .clk_i  (clk_i),
          .a_i    (pixel_sum[k][p]),
          .b_i    (pixel_carry[k][p]),
          .carry_i(1'b0),
          .sum_o  (pixel[k][p])
      );

      // Stages eight to ten: sample values
      for (genvar i = 0; i < SAMPLES_PER_PIXEL; i++) begin : gen_value
        dm_depth_sum #(
            .SliceW(SliceW),
            .Slices(Slices)
        ) u_value (
            .clk_i  (clk_i),
            .a_i    (pixel[k][p][i]),
            .b_i    (sample_q[i]),
            .carry_i(1'b0),
            .sum_o  (value[k][4*p+i])
        );
      end
    end
  end

  // Stages nine to eleven: range test, clamp and D24 = floor(Z * (2^24 - 1) + 1/2).
  //
  // Z is in range for 0 <= Z <= 1, which needs only the sign, the bits from 73 up and whether Z
  // has a fraction beside bit 72. In range we take d = Z - 1/2, so the sum becomes
  // D24 = floor((d * 2^24 - d) / 2^72) + 2^23 with no rounding constant, and the 2^23 is a flip of
  // the top bit. The scaling runs in the same slices as Z, and only its carries and result bits
  // are kept.
  localparam int unsigned ScaleShift = DEPTH_W;
  localparam int unsigned MidBit = Frac - SliceW;
  localparam int unsigned ResultMidW = 2 * SliceW - Frac;
  localparam int unsigned ResultHighW = DEPTH_W - ResultMidW;

  logic [QUADS_PER_GROUP-1:0][SAMPLES_PER_QUAD-1:0] range_q;
  logic [QUADS_PER_GROUP-1:0][SAMPLES_PER_QUAD-1:0][DEPTH_W-1:0] depth_q;

  for (genvar k = 0; k < QUADS_PER_GROUP; k++) begin : gen_scale_quad
    for (genvar l = 0; l < SAMPLES_PER_QUAD; l++) begin : gen_scale
      slice_t low;
      slice_t mid;
      slice_t high;
      logic [1:0] half_top;
      slice_t shifted_mid;
      slice_t inverted_mid;
      /* verilator lint_off UNUSEDSIGNAL */
      logic [SliceW:0] scaled_low;
      logic [SliceW:0] scaled_mid;
      /* verilator lint_on UNUSEDSIGNAL */
      logic [ResultHighW-1:0] scaled_high;
      logic below_zero;
      logic above_one;

      assign low  = value[k][l][0];
      assign mid  = value[k][l][1];
      assign high = value[k][l][2];

      // Slice zero: carry of d * 2^24 - d below bit 40
      logic [ScaleShift-1:0] shift_low_q;
      logic scale_carry_low_q;
      logic fraction_low_q;

      assign scaled_low = {1'b0, low[SliceW-1-ScaleShift:0], ScaleShift'(0)} + {1'b0, ~low}
          + (SliceW + 1)'(1);

      always_ff @(posedge clk_i) begin
        shift_low_q <= low[SliceW-1:SliceW-ScaleShift];
        scale_carry_low_q <= scaled_low[SliceW];
        fraction_low_q <= |low;
      end

      // Slice one: bits 72 to 79 of the scaled sum; d differs from Z in bits 71 and 72 only
      logic [ResultMidW-1:0] result_mid_q;
      logic scale_carry_mid_q;
      logic [ResultHighW-1:0] shift_mid_q;
      logic half_sign_q;
      logic fraction_q;
      logic one_bit_q;
      logic over_mid_q;

      assign half_top = mid[MidBit:MidBit-1] - 2'd1;
      assign shifted_mid = {mid[SliceW-ScaleShift-1:0], shift_low_q};
      assign inverted_mid = ~{{(SliceW - 1 - MidBit) {half_top[1]}}, half_top, mid[MidBit-2:0]};
      assign scaled_mid = {1'b0, shifted_mid} + {1'b0, inverted_mid}
          + (SliceW + 1)'(scale_carry_low_q);

      always_ff @(posedge clk_i) begin
        result_mid_q <= scaled_mid[SliceW-1:MidBit];
        scale_carry_mid_q <= scaled_mid[SliceW];
        shift_mid_q <= {half_top[0], mid[MidBit-2:SliceW-ScaleShift]};
        half_sign_q <= half_top[1];
        fraction_q <= fraction_low_q || (|mid[MidBit-1:0]);
        one_bit_q <= mid[MidBit];
        over_mid_q <= |mid[SliceW-1:MidBit+1];
      end

      // Slice two: bits 80 to 95 of the scaled sum, range and clamp
      assign scaled_high = ResultHighW'(shift_mid_q) + {ResultHighW{!half_sign_q}}
          + ResultHighW'(scale_carry_mid_q);
      assign below_zero = high[SliceW-1];
      assign above_one = !below_zero
          && (over_mid_q || (|high[SliceW-2:0]) || (one_bit_q && fraction_q));

      always_ff @(posedge clk_i) begin
        if (below_zero) begin
          range_q[k][l] <= clamp_q[10] && !nan_q[10];
          depth_q[k][l] <= '0;
        end else if (above_one) begin
          range_q[k][l] <= clamp_q[10] && !nan_q[10];
          depth_q[k][l] <= '1;
        end else begin
          range_q[k][l] <= !nan_q[10];
          depth_q[k][l] <= {
            !scaled_high[ResultHighW-1], scaled_high[ResultHighW-2:0], result_mid_q
          };
        end
      end
    end
  end

  assign valid_o = valid_q[Stages];
  assign in_range_o = range_q;
  assign depth_o = depth_q;

  // Checks
  `DM_ASSERT_KNOWN(a_valid_known, valid_i)
  `DM_ASSERT_IMPL(a_result_known, valid_o, !$isunknown({in_range_o, depth_o}))
  `DM_STATIC_ASSERT(gen_width_check, ZW >= FixW + OffsetW + 2)
  `DM_STATIC_ASSERT(
      gen_scale_check,
      Slices == 3 && Frac > SliceW && Frac + DEPTH_W > 2 * SliceW && ScaleShift < SliceW)

endmodule
