// Interpolator edge values: the exact edge value at each pixel centre of a group, rounded to FP32.
//
// A pixel's value is the block value plus a column and a row step, added in carry-save form and
// resolved over two stages. The rounding to nearest even takes three more: leading sign bits,
// normalization, rounding. All stages move together on en_i.

`include "dm_assert.svh"

module dm_interp_edge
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

    output logic [PIXELS_PER_GROUP-1:0][2:0][FP32_W-1:0] value_o
);

  // Edge values take the full group width, which the reduced homogeneous edges need
  localparam int unsigned EdgeW = EDGE_E_W;
  localparam int unsigned AbW = EDGE_AB_W;
  localparam int unsigned Cols = BLOCK_PX;
  localparam int unsigned HalfW = 29;

  typedef logic signed [EdgeW-1:0] edge_t;
  localparam int unsigned StepW = AbW + 4;

  typedef logic signed [StepW-1:0] step_t;

  // Pixel column and row inside the block
  logic [PIXELS_PER_GROUP-1:0][2:0] in_col;
  logic [PIXELS_PER_GROUP-1:0][2:0] in_row;

  for (genvar px = 0; px < PIXELS_PER_GROUP; px++) begin : gen_pos
    assign in_col[px] = {group_i.quad[px/4].qx, 1'(px % 2)};
    assign in_row[px] = {group_i.quad[px/4].qy, 1'((px % 4) / 2)};
  end

  // Stage 1: block value, column and row multiples
  edge_t s1_edge_q[3];
  step_t s1_col_q[3][Cols];
  step_t s1_row_q[3][Cols];
  logic [PIXELS_PER_GROUP-1:0][2:0] s1_col_idx_q;
  logic [PIXELS_PER_GROUP-1:0][2:0] s1_row_idx_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s1_col_idx_q <= in_col;
      s1_row_idx_q <= in_row;
      for (int e = 0; e < 3; e++) begin
        s1_edge_q[e] <= edge_t'(group_i.edge_at_block[e]);
        for (int c = 0; c < Cols; c++) begin
          s1_col_q[e][c] <= step_t'($signed(group_i.edge_a[e])) * step_t'(c);
          s1_row_q[e][c] <= step_t'($signed(group_i.edge_b[e])) * step_t'(c);
        end
      end
    end
  end

  // A step of one pixel is 256 in edge units
  function automatic logic [EdgeW-1:0] step_at(step_t step);
    return {{(EdgeW - StepW - 8) {step[StepW-1]}}, step, 8'd0};
  endfunction

  // Stage 2: carry-save sum of the block value and the two steps, low half. Synthesis builds
  // carry-propagate adders as ripple chains, so the 58-bit sum is resolved over two stages.
  logic [HalfW-1:0] s2_low_q[PIXELS_PER_GROUP][3];
  logic s2_carry_q[PIXELS_PER_GROUP][3];
  logic [EdgeW-HalfW-1:0] s2_sum_q[PIXELS_PER_GROUP][3];
  logic [EdgeW-HalfW-1:0] s2_cry_q[PIXELS_PER_GROUP][3];

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      for (int px = 0; px < PIXELS_PER_GROUP; px++) begin
        for (int e = 0; e < 3; e++) begin
          logic [EdgeW-1:0] column;
          logic [EdgeW-1:0] row;
          logic [EdgeW-1:0] sum;
          logic [EdgeW-1:0] cry;
          logic [  HalfW:0] low;
          column = step_at(s1_col_q[e][s1_col_idx_q[px]]);
          row = step_at(s1_row_q[e][s1_row_idx_q[px]]);
          sum = s1_edge_q[e] ^ column ^ row;
          cry = ((s1_edge_q[e] & column) | (s1_edge_q[e] & row) | (column & row)) << 1;
          low = (HalfW + 1)'(sum[HalfW-1:0]) + (HalfW + 1)'(cry[HalfW-1:0]);
          s2_low_q[px][e]   <= low[HalfW-1:0];
          s2_carry_q[px][e] <= low[HalfW];
          s2_sum_q[px][e]   <= sum[EdgeW-1:HalfW];
          s2_cry_q[px][e]   <= cry[EdgeW-1:HalfW];
        end
      end
    end
  end

  // Stage 3: high half, value at each pixel
  logic [EdgeW-1:0] s3_value_q[PIXELS_PER_GROUP][3];

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      for (int px = 0; px < PIXELS_PER_GROUP; px++) begin
        for (int e = 0; e < 3; e++) begin
          s3_value_q[px][e] <= {
            s2_sum_q[px][e] + s2_cry_q[px][e] + (EdgeW - HalfW)'(s2_carry_q[px][e]), s2_low_q[px][e]
          };
        end
      end
    end
  end

  // Stage 4: leading sign bits. A negative value v is normalized as ~v = |v| - 1 with ones
  // shifted in, and the missing one is added back when rounding, so no negation is needed.
  function automatic logic [5:0] leading_zeros(logic [EdgeW-1:0] x);
    logic [5:0] n;
    n = 6'(EdgeW);
    for (int i = 0; i < EdgeW; i++) begin
      if (x[i]) n = 6'(EdgeW - 1 - i);
    end
    return n;
  endfunction

  logic s4_sign_q[PIXELS_PER_GROUP][3];
  logic s4_zero_q[PIXELS_PER_GROUP][3];
  logic [EdgeW-1:0] s4_value_q[PIXELS_PER_GROUP][3];
  logic [5:0] s4_lz_q[PIXELS_PER_GROUP][3];

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      for (int px = 0; px < PIXELS_PER_GROUP; px++) begin
        for (int e = 0; e < 3; e++) begin
          logic sign;
          sign = s3_value_q[px][e][EdgeW-1];
          s4_sign_q[px][e] <= sign;
          s4_zero_q[px][e] <= (s3_value_q[px][e] == '0);
          s4_value_q[px][e] <= s3_value_q[px][e];
          s4_lz_q[px][e] <= leading_zeros(s3_value_q[px][e] ^ {EdgeW{sign}});
        end
      end
    end
  end

  // Stage 5: normalization
  logic s5_sign_q[PIXELS_PER_GROUP][3];
  logic s5_zero_q[PIXELS_PER_GROUP][3];
  logic [EdgeW-1:0] s5_norm_q[PIXELS_PER_GROUP][3];
  logic [7:0] s5_exp_q[PIXELS_PER_GROUP][3];

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      for (int px = 0; px < PIXELS_PER_GROUP; px++) begin
        for (int e = 0; e < 3; e++) begin
          s5_sign_q[px][e] <= s4_sign_q[px][e];
          s5_zero_q[px][e] <= s4_zero_q[px][e];
          s5_norm_q[px][e] <= (s4_value_q[px][e] << s4_lz_q[px][e]) ^ {EdgeW{s4_sign_q[px][e]}};
          s5_exp_q[px][e]  <= 8'(127 + EdgeW - 1) - 8'(s4_lz_q[px][e]);
        end
      end
    end
  end

  // Stage 6: round to nearest even; a negative magnitude is norm + 1
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      for (int px = 0; px < PIXELS_PER_GROUP; px++) begin
        for (int e = 0; e < 3; e++) begin
          logic [24:0] mant;
          logic low_ones;
          logic low_any;
          logic low_carry;
          logic guard;
          logic guard_carry;
          logic sticky;
          logic [7:0] exp;
          low_ones = &s5_norm_q[px][e][EdgeW-26:0];
          low_any = |s5_norm_q[px][e][EdgeW-26:0];
          low_carry = s5_sign_q[px][e] && low_ones;
          guard = s5_norm_q[px][e][EdgeW-25] ^ low_carry;
          guard_carry = s5_norm_q[px][e][EdgeW-25] && low_carry;
          sticky = s5_sign_q[px][e] ? !low_ones : low_any;
          mant = {1'b0, s5_norm_q[px][e][EdgeW-1-:24]};
          mant = mant + 25'(guard_carry || (guard && (sticky || mant[0])));
          exp = s5_exp_q[px][e] + 8'(mant[24]);
          if (s5_zero_q[px][e]) begin
            value_o[px][e] <= '0;
          end else begin
            value_o[px][e] <= {s5_sign_q[px][e], exp, mant[24] ? 23'd0 : mant[22:0]};
          end
        end
      end
    end
  end

  // Valid bits of the six stages, which only the checks read
  localparam int unsigned Stages = 6;

  logic [Stages:1] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (en_i) begin
      valid_q <= {valid_q[Stages-1:1], valid_i};
    end
  end

  // Checks
  `DM_ASSERT_KNOWN(a_ctrl_known, {en_i, valid_i})

  // Every value is an integer below 2^57 in magnitude. Only 0 and -1 have no bit that differs
  // from the sign.
  localparam logic [7:0] ExpLow = 8'd127;
  localparam logic [7:0] ExpHigh = 8'(127 + EdgeW - 1);

  for (genvar px = 0; px < PIXELS_PER_GROUP; px++) begin : gen_checks
    for (genvar e = 0; e < 3; e++) begin : gen_edge
      `DM_ASSERT_IMPL(a_count_range, valid_q[4] && (s4_lz_q[px][e] >= 6'(EdgeW)),
                      (s4_lz_q[px][e] == 6'(EdgeW)) && (s4_zero_q[px][e] || (&s4_value_q[px][e])))
      `DM_ASSERT_IMPL(a_normalized, valid_q[5] && !s5_zero_q[px][e], s5_norm_q[px][e][EdgeW-1])
      `DM_ASSERT_IMPL(a_value_range, valid_q[Stages] && (value_o[px][e] != '0),
                      (value_o[px][e][30:23] >= ExpLow) && (value_o[px][e][30:23] <= ExpHigh))
    end
  end

endmodule
