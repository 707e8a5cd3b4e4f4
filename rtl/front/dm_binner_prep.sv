// Per-token preparation for the bin walk: the bin range of the box and, per edge, the edge value
// at the first bin's test corner in units of 8192 (one bin step), with the tie rule folded in.
//
// Bin corners are 8192 apart, so E at any corner is 8192 * H + L with L fixed per edge. The walk
// then only tracks H, which fits in 46 bits even for the reduced edges of the homogeneous path,
// and a bin is excluded by an edge when H < 0. An edge without the tie bit has one taken off R
// up front, so that an exact zero (L = 0) already comes out below zero.

`include "dm_assert.svh"

module dm_binner_prep
  import dm_tbr_pkg::*;
#(
    localparam int unsigned AbW = 33,
    localparam int unsigned HW  = 46
) (
    input logic clk_i,
    input logic rst_ni,
    input logic en_i,

    input logic       valid_i,
    input setup_tri_t token_i,

    output logic valid_o,
    output fe_kind_e kind_o,
    output fe_area_t area_o,
    output record_kind_e rec_kind_o,
    output logic [1023:0] record_o,
    output logic walk_o,
    output logic [BIN_COORD_W-1:0] bx_o,
    output logic [BIN_COORD_W-1:0] by_o,
    output logic [BIN_COORD_W-2:0] columns_o,
    output logic [BIN_COORD_W-2:0] rows_o,
    output logic odd_width_o,
    output logic odd_height_o,
    output logic [2:0][HW-1:0] corner_o,
    output logic [2:0][AbW-1:0] a_o,
    output logic [2:0][AbW-1:0] b_o,
    output logic [2:0][AbW-1:0] ab_o,
    output logic busy_o
);

  localparam int unsigned CW = EDGE_C_W;
  localparam int unsigned HalfW = 32;
  localparam int unsigned RW = CW + 1;
  localparam int unsigned StepShift = BIN_SHIFT + SUBPIX_BITS;

  typedef struct packed {
    fe_kind_e kind;
    fe_area_t area;
    record_kind_e rec_kind;
    logic [1023:0] record;
  } token_t;

  // ---------------------------------------------------------------------------------------------
  // Stage 1: bin range, magnitudes
  // ---------------------------------------------------------------------------------------------

  logic valid1_q;
  token_t token1_q;
  logic walk1_q;
  logic [BIN_COORD_W-1:0] bx_low1_q;
  logic [BIN_COORD_W-1:0] bx_high1_q;
  logic [BIN_COORD_W-1:0] by_low1_q;
  logic [BIN_COORD_W-1:0] by_high1_q;
  logic msaa1_q;
  logic signed [AbW-1:0] a1_q[3];
  logic signed [AbW-1:0] b1_q[3];
  logic [AbW-1:0] a_mag1_q[3];
  logic [AbW-1:0] b_mag1_q[3];
  logic signed [CW-1:0] c1_q[3];
  logic [2:0] tie1_q;

  logic signed [AbW-1:0] a_in[3];
  logic signed [AbW-1:0] b_in[3];

  for (genvar i = 0; i < 3; i++) begin : gen_in
    assign a_in[i] = AbW'(token_i.edges[i].a);
    assign b_in[i] = AbW'(token_i.edges[i].b);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
    end else if (en_i) begin
      valid1_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      token1_q <= '{
          kind: token_i.kind,
          area: token_i.area,
          rec_kind: token_i.rec_kind,
          record: token_i.record
      };
      walk1_q <= (token_i.kind == FE_TRI) && (token_i.bbox.x0 <= token_i.bbox.x1) &&
          (token_i.bbox.y0 <= token_i.bbox.y1);
      bx_low1_q <= token_i.bbox.x0[PIX_W-2:BIN_SHIFT];
      bx_high1_q <= token_i.bbox.x1[PIX_W-2:BIN_SHIFT];
      by_low1_q <= token_i.bbox.y0[PIX_W-2:BIN_SHIFT];
      by_high1_q <= token_i.bbox.y1[PIX_W-2:BIN_SHIFT];
      msaa1_q <= token_i.area.msaa4;
      for (int i = 0; i < 3; i++) begin
        a1_q[i] <= a_in[i];
        b1_q[i] <= b_in[i];
        a_mag1_q[i] <= a_in[i][AbW-1] ? AbW'(-a_in[i]) : AbW'(a_in[i]);
        b_mag1_q[i] <= b_in[i][AbW-1] ? AbW'(-b_in[i]) : AbW'(b_in[i]);
        c1_q[i] <= CW'(token_i.edges[i].c);
        tie1_q[i] <= token_i.edges[i].tie;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 2: step counts, sums of magnitudes, first-bin H in carry-save form
  // ---------------------------------------------------------------------------------------------

  logic valid2_q;
  token_t token2_q;
  logic walk2_q;
  logic [BIN_COORD_W-1:0] bx2_q;
  logic [BIN_COORD_W-1:0] by2_q;
  logic [BIN_COORD_W-2:0] columns2_q;
  logic [BIN_COORD_W-2:0] rows2_q;
  logic odd_width2_q;
  logic odd_height2_q;
  logic msaa2_q;
  logic signed [AbW-1:0] a2_q[3];
  logic signed [AbW-1:0] b2_q[3];
  logic signed [AbW-1:0] ab2_q[3];
  logic [AbW:0] mag_sum2_q[3];
  logic [HW-1:0] h_sum2_q[3];
  logic [HW-1:0] h_carry2_q[3];
  logic signed [CW-1:0] c2_q[3];
  logic [2:0] tie2_q;

  logic [BIN_COORD_W-1:0] bin_width;
  logic [BIN_COORD_W-1:0] bin_height;

  assign bin_width  = bx_high1_q - bx_low1_q;
  assign bin_height = by_high1_q - by_low1_q;

  // H at the first bin corner before the R term: a * bx + b * by + max(a, 0) + max(b, 0). The
  // shifted operands of both products and the two positive parts are reduced to two vectors by
  // carry-save adders, because a multiplier's own final adder did not fit in the stage.
  localparam int unsigned Terms = 2 * BIN_COORD_W + 2;

  function automatic logic [HW-1:0] widen(logic signed [AbW-1:0] value);
    return {{(HW - AbW) {value[AbW-1]}}, value};
  endfunction

  function automatic logic [2*HW-1:0] first_corner(
      logic signed [AbW-1:0] a, logic signed [AbW-1:0] b, logic [BIN_COORD_W-1:0] bx,
      logic [BIN_COORD_W-1:0] by);
    logic [HW-1:0] terms[Terms];
    logic [HW-1:0] next[Terms];
    int unsigned count;
    int unsigned groups;
    for (int k = 0; k < BIN_COORD_W; k++) begin
      terms[k] = bx[k] ? widen(a) << k : '0;
      terms[BIN_COORD_W+k] = by[k] ? widen(b) << k : '0;
    end
    terms[2*BIN_COORD_W] = (a > 0) ? widen(a) : '0;
    terms[2*BIN_COORD_W+1] = (b > 0) ? widen(b) : '0;
    count = Terms;
    while (count > 2) begin
      groups = count / 3;
      for (int i = 0; i < Terms; i++) begin
        next[i] = '0;
      end
      for (int g = 0; g < Terms / 3; g++) begin
        if (g < groups) begin
          next[2*g] = terms[3*g] ^ terms[3*g+1] ^ terms[3*g+2];
          next[2*g+1] = ((terms[3*g] & terms[3*g+1]) | (terms[3*g] & terms[3*g+2]) |
                         (terms[3*g+1] & terms[3*g+2])) << 1;
        end
      end
      for (int r = 0; r < 2; r++) begin
        if (r < count - 3 * groups) begin
          next[2*groups+r] = terms[3*groups+r];
        end
      end
      count = 2 * groups + count - 3 * groups;
      terms = next;
    end
    return {terms[1], terms[0]};
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid2_q <= 1'b0;
    end else if (en_i) begin
      valid2_q <= valid1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      token2_q <= token1_q;
      walk2_q <= walk1_q;
      bx2_q <= bx_low1_q;
      by2_q <= by_low1_q;
      columns2_q <= bin_width[BIN_COORD_W-1:1];
      rows2_q <= bin_height[BIN_COORD_W-1:1];
      odd_width2_q <= bin_width[0];
      odd_height2_q <= bin_height[0];
      msaa2_q <= msaa1_q;
      for (int i = 0; i < 3; i++) begin
        a2_q[i] <= a1_q[i];
        b2_q[i] <= b1_q[i];
        ab2_q[i] <= a1_q[i] + b1_q[i];
        mag_sum2_q[i] <= (AbW + 1)'(a_mag1_q[i]) + (AbW + 1)'(b_mag1_q[i]);
        {h_carry2_q[i], h_sum2_q[i]} <= first_corner(a1_q[i], b1_q[i], bx_low1_q, by_low1_q);
        c2_q[i] <= c1_q[i];
        tie2_q[i] <= tie1_q[i];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 3: R = c - s * (|a| + |b|) - !tie, low half and both high halves
  // ---------------------------------------------------------------------------------------------

  logic valid3_q;
  token_t token3_q;
  logic walk3_q;
  logic [BIN_COORD_W-1:0] bx3_q;
  logic [BIN_COORD_W-1:0] by3_q;
  logic [BIN_COORD_W-2:0] columns3_q;
  logic [BIN_COORD_W-2:0] rows3_q;
  logic odd_width3_q;
  logic odd_height3_q;
  logic signed [AbW-1:0] a3_q[3];
  logic signed [AbW-1:0] b3_q[3];
  logic signed [AbW-1:0] ab3_q[3];
  logic [HalfW:0] r_low3_q[3];
  logic [RW-HalfW-1:0] r_high3_q[3];
  logic [RW-HalfW-1:0] r_high_borrow3_q[3];
  logic [HW-1:0] h_sum3_q[3];
  logic [HW-1:0] h_carry3_q[3];

  // s = 128 - m: 128 at one sample, 32 at four. The low half takes the tie bit as its carry in,
  // which is c - offset - !tie, and the high half is ready for either borrow out of it.
  logic [RW-1:0] offset[3];
  logic [RW-1:0] c_extended[3];

  for (genvar i = 0; i < 3; i++) begin : gen_offset
    assign c_extended[i] = RW'(c2_q[i]);
    assign offset[i] = msaa2_q ? RW'({mag_sum2_q[i], 5'b0}) : RW'({mag_sum2_q[i], 7'b0});
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid3_q <= 1'b0;
    end else if (en_i) begin
      valid3_q <= valid2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      token3_q <= token2_q;
      walk3_q <= walk2_q;
      bx3_q <= bx2_q;
      by3_q <= by2_q;
      columns3_q <= columns2_q;
      rows3_q <= rows2_q;
      odd_width3_q <= odd_width2_q;
      odd_height3_q <= odd_height2_q;
      for (int i = 0; i < 3; i++) begin
        a3_q[i] <= a2_q[i];
        b3_q[i] <= b2_q[i];
        ab3_q[i] <= ab2_q[i];
        r_low3_q[i] <= {1'b0, c2_q[i][HalfW-1:0]} + ~{1'b0, offset[i][HalfW-1:0]} +
            (HalfW + 1)'(tie2_q[i]);
        r_high3_q[i] <= c_extended[i][RW-1:HalfW] - offset[i][RW-1:HalfW];
        r_high_borrow3_q[i] <= c_extended[i][RW-1:HalfW] - offset[i][RW-1:HalfW] - 1'b1;
        h_sum3_q[i] <= h_sum2_q[i];
        h_carry3_q[i] <= h_carry2_q[i];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 4: carry-save row of H and R, low half of the first corner
  // ---------------------------------------------------------------------------------------------

  // H in carry-save form and the R step meet in one carry-save row. We split the carry-propagate
  // add at bit Split between this stage and the next, so that each holds half a carry chain.
  localparam int unsigned Split = HW / 2;

  logic valid4_q;
  token_t token4_q;
  logic walk4_q;
  logic [BIN_COORD_W-1:0] bx4_q;
  logic [BIN_COORD_W-1:0] by4_q;
  logic [BIN_COORD_W-2:0] columns4_q;
  logic [BIN_COORD_W-2:0] rows4_q;
  logic odd_width4_q;
  logic odd_height4_q;
  logic signed [AbW-1:0] a4_q[3];
  logic signed [AbW-1:0] b4_q[3];
  logic signed [AbW-1:0] ab4_q[3];
  logic [Split-1:0] corner_low4_q[3];
  logic corner_low_carry4_q[3];
  logic [HW-Split-1:0] sum_high4_q[3];
  logic [HW-Split-1:0] carry_high4_q[3];

  logic [1:0][HW-1:0] corner_rows[3];

  for (genvar i = 0; i < 3; i++) begin : gen_corner_rows
    logic signed [RW-1:0] r;
    logic [HW-1:0] fraction_step;

    assign r = {r_low3_q[i][HalfW] ? r_high_borrow3_q[i] : r_high3_q[i], r_low3_q[i][HalfW-1:0]};
    assign fraction_step = HW'(r >>> StepShift);

    dm_row_add #(
        .WIDTH  (HW),
        .ROWS   (3),
        .RESULTS(2)
    ) u_corner_rows (
        .rows_i({fraction_step, h_carry3_q[i], h_sum3_q[i]}),
        .sum_o (corner_rows[i])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid4_q <= 1'b0;
    end else if (en_i) begin
      valid4_q <= valid3_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      token4_q <= token3_q;
      walk4_q <= walk3_q;
      bx4_q <= bx3_q;
      by4_q <= by3_q;
      columns4_q <= columns3_q;
      rows4_q <= rows3_q;
      odd_width4_q <= odd_width3_q;
      odd_height4_q <= odd_height3_q;
      for (int i = 0; i < 3; i++) begin
        a4_q[i] <= a3_q[i];
        b4_q[i] <= b3_q[i];
        ab4_q[i] <= ab3_q[i];
        {corner_low_carry4_q[i], corner_low4_q[i]} <= (Split + 1)'(corner_rows[i][0][Split-1:0]) +
            (Split + 1)'(corner_rows[i][1][Split-1:0]);
        sum_high4_q[i] <= corner_rows[i][0][HW-1:Split];
        carry_high4_q[i] <= corner_rows[i][1][HW-1:Split];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 5: high half of the first corner
  // ---------------------------------------------------------------------------------------------

  logic valid5_q;
  token_t token5_q;
  logic walk5_q;
  logic [BIN_COORD_W-1:0] bx5_q;
  logic [BIN_COORD_W-1:0] by5_q;
  logic [BIN_COORD_W-2:0] columns5_q;
  logic [BIN_COORD_W-2:0] rows5_q;
  logic odd_width5_q;
  logic odd_height5_q;
  logic [2:0][AbW-1:0] a5_q;
  logic [2:0][AbW-1:0] b5_q;
  logic [2:0][AbW-1:0] ab5_q;
  logic [2:0][HW-1:0] corner5_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid5_q <= 1'b0;
    end else if (en_i) begin
      valid5_q <= valid4_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      token5_q <= token4_q;
      walk5_q <= walk4_q;
      bx5_q <= bx4_q;
      by5_q <= by4_q;
      columns5_q <= columns4_q;
      rows5_q <= rows4_q;
      odd_width5_q <= odd_width4_q;
      odd_height5_q <= odd_height4_q;
      for (int i = 0; i < 3; i++) begin
        a5_q[i] <= a4_q[i];
        b5_q[i] <= b4_q[i];
        ab5_q[i] <= ab4_q[i];
        corner5_q[i] <= {
          sum_high4_q[i] + carry_high4_q[i] + (HW - Split)'(corner_low_carry4_q[i]),
          corner_low4_q[i]
        };
      end
    end
  end

  assign valid_o = valid5_q;
  assign busy_o = valid1_q || valid2_q || valid3_q || valid4_q || valid5_q;
  assign kind_o = token5_q.kind;
  assign area_o = token5_q.area;
  assign rec_kind_o = token5_q.rec_kind;
  assign record_o = token5_q.record;
  assign walk_o = walk5_q;
  assign bx_o = bx5_q;
  assign by_o = by5_q;
  assign columns_o = columns5_q;
  assign rows_o = rows5_q;
  assign odd_width_o = odd_width5_q;
  assign odd_height_o = odd_height5_q;
  assign corner_o = corner5_q;
  assign a_o = a5_q;
  assign b_o = b5_q;
  assign ab_o = ab5_q;

  `DM_ASSERT_KNOWN(a_en_known, en_i)
  `DM_ASSERT_KNOWN(a_valid_known, valid_i)

endmodule
