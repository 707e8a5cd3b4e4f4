// Exact depth plane evaluation at the 64 sample positions of a group, in a fixed pipeline.
//
// The FP32 plane is converted to fixed point with DEPTH_FIX_FRAC fraction bits, the block's
// anchor value is formed once per group, and every pixel and sample then adds precomputed
// multiples of the slopes. The last stage turns the in-range depth into D24. Six stages, never
// stalls.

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

  // 4x sample offsets in 1/256 pixel divided by 32
  localparam int signed OffX[SAMPLES_PER_PIXEL] = '{-1, 3, -3, 1};
  localparam int signed OffY[SAMPLES_PER_PIXEL] = '{-3, -1, 1, 3};

  function automatic logic is_nan(logic [FP32_W-2:0] magnitude);
    return magnitude[30:23] == 8'hFF && magnitude[22:0] != '0;
  endfunction

  // FP32 to fixed point, round to nearest even below 2^-72, saturated at 2^15
  function automatic fix_t to_fix(logic [FP32_W-1:0] v);
    logic [23:0] significand;
    int signed exponent;
    int signed shift;
    logic [FixW-1:0] magnitude;
    logic [23:0] remainder;
    logic [23:0] half;
    exponent = int'(v[30:23]);
    if (exponent >= SatExp) begin
      magnitude = FixW'(1) << (Frac + 15);
    end else begin
      significand = {exponent != 0, v[22:0]};
      if (exponent == 0) exponent = 1;
      shift = exponent - 150 + int'(Frac);
      if (shift >= 0) begin
        magnitude = FixW'(significand) << shift;
      end else if (shift < -24) begin
        magnitude = '0;
      end else begin
        magnitude = FixW'(significand >> (-shift));
        remainder = significand & ((24'(1) << (-shift)) - 1);
        half = 24'(1) << (-shift - 1);
        if (remainder > half || (remainder == half && magnitude[0])) begin
          magnitude = magnitude + 1;
        end
      end
    end
    return v[31] ? -$signed(magnitude) : $signed(magnitude);
  endfunction

  // Stage one: fixed-point plane and anchor offsets
  logic valid_q1;
  logic nan_q1;
  logic msaa4_q1;
  fix_t z_q1;
  fix_t dx_q1;
  fix_t dy_q1;
  logic signed [OffsetW-1:0] off_x_q1;
  logic signed [OffsetW-1:0] off_y_q1;
  logic [QUADS_PER_GROUP-1:0][1:0] qx_q1;
  logic [QUADS_PER_GROUP-1:0][1:0] qy_q1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q1 <= 1'b0;
    end else begin
      valid_q1 <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      nan_q1 <= is_nan(
          plane_i.z_ref[30:0]
      ) || is_nan(
          plane_i.dzdx[30:0]
      ) || is_nan(
          plane_i.dzdy[30:0]
      );
      msaa4_q1 <= msaa4_i;
      z_q1 <= to_fix(plane_i.z_ref);
      dx_q1 <= to_fix(plane_i.dzdx);
      dy_q1 <= to_fix(plane_i.dzdy);
      off_x_q1 <= $signed(OffsetW'({block_x_i, 11'd128})) - OffsetW'(plane_i.x_ref);
      off_y_q1 <= $signed(OffsetW'({block_y_i, 11'd128})) - OffsetW'(plane_i.y_ref);
      qx_q1 <= qx_i;
      qy_q1 <= qy_i;
    end
  end

  // Stage two: slope products at the block anchor
  logic valid_q2;
  logic nan_q2;
  logic msaa4_q2;
  z_t z_q2;
  z_t px_q2;
  z_t py_q2;
  fix_t dx_q2;
  fix_t dy_q2;
  logic [QUADS_PER_GROUP-1:0][1:0] qx_q2;
  logic [QUADS_PER_GROUP-1:0][1:0] qy_q2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q2 <= 1'b0;
    end else begin
      valid_q2 <= valid_q1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q1) begin
      nan_q2 <= nan_q1;
      msaa4_q2 <= msaa4_q1;
      z_q2 <= ZW'(z_q1);
      px_q2 <= ZW'(dx_q1) * ZW'(off_x_q1);
      py_q2 <= ZW'(dy_q1) * ZW'(off_y_q1);
      dx_q2 <= dx_q1;
      dy_q2 <= dy_q1;
      qx_q2 <= qx_q1;
      qy_q2 <= qy_q1;
    end
  end

  // Stage three: anchor value and the per-column, per-row and per-sample multiples
  logic valid_q3;
  logic nan_q3;
  z_t anchor_q3;
  z_t [7:0] column_q3;
  z_t [7:0] row_q3;
  z_t [SAMPLES_PER_PIXEL-1:0] sample_q3;
  logic [QUADS_PER_GROUP-1:0][1:0] qx_q3;
  logic [QUADS_PER_GROUP-1:0][1:0] qy_q3;

  function automatic z_t times(fix_t value, int signed factor);
    z_t wide;
    z_t sum;
    int unsigned magnitude;
    wide = ZW'(value);
    sum = '0;
    magnitude = (factor < 0) ? -factor : factor;
    for (int unsigned b = 0; b < 12; b++) begin
      if (magnitude[b]) sum = sum + (wide <<< b);
    end
    return (factor < 0) ? -sum : sum;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q3 <= 1'b0;
    end else begin
      valid_q3 <= valid_q2;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q2) begin
      nan_q3 <= nan_q2;
      anchor_q3 <= z_q2 + px_q2 + py_q2;
      for (int c = 0; c < 8; c++) begin
        column_q3[c] <= times(dx_q2, 256 * c);
        row_q3[c] <= times(dy_q2, 256 * c);
      end
      for (int unsigned s = 0; s < SAMPLES_PER_PIXEL; s++) begin
        sample_q3[s] <= msaa4_q2 ? times(dx_q2, 32 * OffX[s]) + times(dy_q2, 32 * OffY[s]) : '0;
      end
      qx_q3 <= qx_q2;
      qy_q3 <= qy_q2;
    end
  end

  // Stage four: pixel values
  logic valid_q4;
  logic nan_q4;
  z_t [QUADS_PER_GROUP-1:0][PIXELS_PER_QUAD-1:0] pixel_q4;
  z_t [SAMPLES_PER_PIXEL-1:0] sample_q4;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q4 <= 1'b0;
    end else begin
      valid_q4 <= valid_q3;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q3) begin
      nan_q4 <= nan_q3;
      sample_q4 <= sample_q3;
      for (int unsigned k = 0; k < QUADS_PER_GROUP; k++) begin
        for (int unsigned p = 0; p < PIXELS_PER_QUAD; p++) begin
          logic [2:0] column;
          logic [2:0] row;
          column = {qx_q3[k], p[0]};
          row = {qy_q3[k], p[1]};
          pixel_q4[k][p] <= anchor_q3 + column_q3[column] + row_q3[row];
        end
      end
    end
  end

  // Stage five: sample values, range test and clamp
  localparam z_t One = z_t'(1) <<< Frac;

  logic valid_q5;
  logic [QUADS_PER_GROUP-1:0][SAMPLES_PER_QUAD-1:0] range_q5;
  logic [QUADS_PER_GROUP-1:0][SAMPLES_PER_QUAD-1:0][Frac:0] clamped_q5;
  logic clamp_q1;
  logic clamp_q2;
  logic clamp_q3;
  logic clamp_q4;

  always_ff @(posedge clk_i) begin
    if (valid_i) clamp_q1 <= plane_i.clamp;
    if (valid_q1) clamp_q2 <= clamp_q1;
    if (valid_q2) clamp_q3 <= clamp_q2;
    if (valid_q3) clamp_q4 <= clamp_q3;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q5 <= 1'b0;
    end else begin
      valid_q5 <= valid_q4;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q4) begin
      for (int unsigned k = 0; k < QUADS_PER_GROUP; k++) begin
        for (int unsigned p = 0; p < PIXELS_PER_QUAD; p++) begin
          for (int unsigned s = 0; s < SAMPLES_PER_PIXEL; s++) begin
            z_t value;
            value = pixel_q4[k][p] + sample_q4[s];
            if (value < 0) begin
              range_q5[k][4*p+s]   <= clamp_q4 && !nan_q4;
              clamped_q5[k][4*p+s] <= '0;
            end else if (value > One) begin
              range_q5[k][4*p+s]   <= clamp_q4 && !nan_q4;
              clamped_q5[k][4*p+s] <= (Frac + 1)'(One);
            end else begin
              range_q5[k][4*p+s]   <= !nan_q4;
              clamped_q5[k][4*p+s] <= (Frac + 1)'(value);
            end
          end
        end
      end
    end
  end

  // Stage six: D24 = floor(Z * (2^24 - 1) + 1/2)
  logic valid_q6;
  logic [QUADS_PER_GROUP-1:0][SAMPLES_PER_QUAD-1:0] range_q6;
  logic [QUADS_PER_GROUP-1:0][SAMPLES_PER_QUAD-1:0][DEPTH_W-1:0] depth_q6;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q6 <= 1'b0;
    end else begin
      valid_q6 <= valid_q5;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q5) begin
      range_q6 <= range_q5;
      for (int unsigned k = 0; k < QUADS_PER_GROUP; k++) begin
        for (int unsigned l = 0; l < SAMPLES_PER_QUAD; l++) begin
          logic [Frac+DEPTH_W:0] scaled;
          scaled = ((Frac + DEPTH_W + 1)'(clamped_q5[k][l]) << DEPTH_W)
                 - (Frac + DEPTH_W + 1)'(clamped_q5[k][l])
                 + ((Frac + DEPTH_W + 1)'(1) << (Frac - 1));
          depth_q6[k][l] <= DEPTH_W'(scaled >> Frac);
        end
      end
    end
  end

  assign valid_o = valid_q6;
  assign in_range_o = range_q6;
  assign depth_o = depth_q6;

  // Checks
  `DM_ASSERT_KNOWN(a_valid_known, valid_i)

endmodule
