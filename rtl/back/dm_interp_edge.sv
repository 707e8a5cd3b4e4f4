// Interpolator edge values: the exact edge value at each pixel centre of a group, rounded to FP32.
//
// A pixel's value is the block value plus a column and a row term, so the column sums are shared
// by the pixels of a column. The rounding to nearest even takes three stages: magnitude,
// normalization, rounding. All stages move together on en_i.

`include "dm_assert.svh"

module dm_interp_edge
  import dm_tbr_pkg::*;
(
    input logic clk_i,
    input logic en_i,

    // Only the fields this stage needs are read
    /* verilator lint_off UNUSEDSIGNAL */
    input group_t group_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [PIXELS_PER_GROUP-1:0][2:0][FP32_W-1:0] value_o
);

  // Edge values take the full group width, which the reduced homogeneous edges need
  localparam int unsigned EdgeW = EDGE_E_W;
  localparam int unsigned AbW = EDGE_AB_W;
  localparam int unsigned Cols = BLOCK_PX;

  typedef logic signed [EdgeW-1:0] edge_t;

  // Pixel column and row inside the block
  logic [PIXELS_PER_GROUP-1:0][2:0] in_col;
  logic [PIXELS_PER_GROUP-1:0][2:0] in_row;

  for (genvar px = 0; px < PIXELS_PER_GROUP; px++) begin : gen_pos
    assign in_col[px] = {group_i.quad[px/4].qx, 1'(px % 2)};
    assign in_row[px] = {group_i.quad[px/4].qy, 1'((px % 4) / 2)};
  end

  // Explicit sign extension of the packed group fields
  function automatic edge_t widen_ab(logic [AbW-1:0] value);
    return {{(EdgeW - AbW) {value[AbW-1]}}, value};
  endfunction

  // Stage 1: block value, column and row multiples
  edge_t s1_edge_q[3];
  edge_t s1_col_q[3][Cols];
  edge_t s1_row_q[3][Cols];
  logic [PIXELS_PER_GROUP-1:0][2:0] s1_col_idx_q;
  logic [PIXELS_PER_GROUP-1:0][2:0] s1_row_idx_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s1_col_idx_q <= in_col;
      s1_row_idx_q <= in_row;
      for (int e = 0; e < 3; e++) begin
        s1_edge_q[e] <= edge_t'(group_i.edge_at_block[e]);
        for (int c = 0; c < Cols; c++) begin
          s1_col_q[e][c] <= widen_ab(group_i.edge_a[e]) * edge_t'(c);
          s1_row_q[e][c] <= widen_ab(group_i.edge_b[e]) * edge_t'(c);
        end
      end
    end
  end

  // Stage 2: value at each column
  edge_t s2_col_q[3][Cols];
  edge_t s2_row_q[3][Cols];
  logic [PIXELS_PER_GROUP-1:0][2:0] s2_col_idx_q;
  logic [PIXELS_PER_GROUP-1:0][2:0] s2_row_idx_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s2_col_idx_q <= s1_col_idx_q;
      s2_row_idx_q <= s1_row_idx_q;
      for (int e = 0; e < 3; e++) begin
        for (int c = 0; c < Cols; c++) begin
          s2_col_q[e][c] <= s1_edge_q[e] + (s1_col_q[e][c] <<< 8);
          s2_row_q[e][c] <= s1_row_q[e][c] <<< 8;
        end
      end
    end
  end

  // Stage 3: value at each pixel
  edge_t s3_value_q[PIXELS_PER_GROUP][3];

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      for (int px = 0; px < PIXELS_PER_GROUP; px++) begin
        for (int e = 0; e < 3; e++) begin
          s3_value_q[px][e] <= s2_col_q[e][s2_col_idx_q[px]] + s2_row_q[e][s2_row_idx_q[px]];
        end
      end
    end
  end

  // Stage 4: sign and magnitude
  logic s4_sign_q[PIXELS_PER_GROUP][3];
  logic [EdgeW-1:0] s4_mag_q[PIXELS_PER_GROUP][3];

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      for (int px = 0; px < PIXELS_PER_GROUP; px++) begin
        for (int e = 0; e < 3; e++) begin
          s4_sign_q[px][e] <= s3_value_q[px][e][EdgeW-1];
          s4_mag_q[px][e]  <= s3_value_q[px][e][EdgeW-1] ? EdgeW'(-s3_value_q[px][e]) :
                                                             EdgeW'(s3_value_q[px][e]);
        end
      end
    end
  end

  // Stage 5: normalization
  function automatic logic [5:0] leading_zeros(logic [EdgeW-1:0] x);
    logic [5:0] n;
    n = 6'(EdgeW);
    for (int i = 0; i < EdgeW; i++) begin
      if (x[i]) n = 6'(EdgeW - 1 - i);
    end
    return n;
  endfunction

  logic s5_sign_q[PIXELS_PER_GROUP][3];
  logic s5_zero_q[PIXELS_PER_GROUP][3];
  logic [EdgeW-1:0] s5_norm_q[PIXELS_PER_GROUP][3];
  logic [7:0] s5_exp_q[PIXELS_PER_GROUP][3];

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      for (int px = 0; px < PIXELS_PER_GROUP; px++) begin
        for (int e = 0; e < 3; e++) begin
          logic [5:0] lz;
          lz = leading_zeros(s4_mag_q[px][e]);
          s5_sign_q[px][e] <= s4_sign_q[px][e];
          s5_zero_q[px][e] <= (s4_mag_q[px][e] == '0);
          s5_norm_q[px][e] <= s4_mag_q[px][e] << lz;
          s5_exp_q[px][e]  <= 8'(127 + EdgeW - 1) - 8'(lz);
        end
      end
    end
  end

  // Stage 6: round to nearest even
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      for (int px = 0; px < PIXELS_PER_GROUP; px++) begin
        for (int e = 0; e < 3; e++) begin
          logic [24:0] mant;
          logic guard;
          logic sticky;
          logic [7:0] exp;
          mant   = {1'b0, s5_norm_q[px][e][EdgeW-1-:24]};
          guard  = s5_norm_q[px][e][EdgeW-25];
          sticky = |s5_norm_q[px][e][EdgeW-26:0];
          mant   = mant + 25'(guard && (sticky || mant[0]));
          exp    = s5_exp_q[px][e] + 8'(mant[24]);
          if (s5_zero_q[px][e]) begin
            value_o[px][e] <= '0;
          end else begin
            value_o[px][e] <= {s5_sign_q[px][e], exp, mant[24] ? 23'd0 : mant[22:0]};
          end
        end
      end
    end
  end

endmodule
