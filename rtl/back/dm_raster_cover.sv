// Rasterizer coverage test of one 8x8 block per clock.
//
// Each edge is evaluated exactly at every sample of the block as its value at the block's first
// pixel centre plus a column term and a row term. The tie rule is folded into the start value
// (E - 1 >= 0 stands for E > 0), and a start value far from zero is saturated, because the terms
// of one block are below 2^43 and cannot change its sign. The 46-bit sums of stages 4 to 6 are
// split in half, and each low half is added a stage ahead of its high half. The pipeline never
// stalls: the walker sends a block only when the block FIFO has room for it.

`include "dm_assert.svh"

module dm_raster_cover
  import dm_tbr_pkg::*;
  import dm_raster_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic          blk_valid_i,
    input raster_block_t blk_i,

    output logic        out_valid_o,
    output raster_cov_t out_o,

    // Blocks inside the pipeline
    output logic [2:0] inflight_o
);

  localparam int unsigned Stages = 6;
  localparam int unsigned TermW = 44;
  localparam int unsigned TestW = 46;
  localparam int unsigned LowW = RAS_E_W / 2;
  localparam int unsigned Split = TestW / 2;
  localparam int unsigned Cols = BLOCK_PX;
  localparam int unsigned Slots = SAMPLES_PER_PIXEL;
  localparam longint SatMax = (64'sd1 <<< (TestW - 3)) - 1;
  localparam longint SatMin = -(64'sd1 <<< (TestW - 3));

  typedef logic signed [RAS_AB_W-1:0] ab_t;
  typedef logic signed [RAS_E_W-1:0] edge_t;
  typedef logic signed [TermW-1:0] term_t;
  typedef logic signed [TestW-1:0] test_t;

  // Sample offsets in 1/32 pixel units of 8/256
  localparam int SampleX[Slots] = '{-1, 3, -3, 1};
  localparam int SampleY[Slots] = '{-3, -1, 1, 3};

  // Block fields that ride along
  typedef struct packed {
    logic marker;
    logic last;
    raster_tile_t tile;
    logic [BLOCK_COORD_W-1:0] block_x;
    logic [BLOCK_COORD_W-1:0] block_y;
    logic [BLOCK_IN_TILE_W-1:0] block_in_tile;
    logic [Cols-1:0] col_mask;
    logic [Cols-1:0] row_mask;
  } side_t;

  logic [Stages-1:0] valid_q;
  side_t side_q[Stages-1];

  // ---------------------------------------------------------------------------------------
  // Stage 1: small multiples, area masks
  // ---------------------------------------------------------------------------------------

  side_t in_side;
  logic [PIX_W+1:0] px0;
  logic [PIX_W+1:0] py0;

  assign px0 = (PIX_W + 2)'({blk_i.block_x, 3'd0});
  assign py0 = (PIX_W + 2)'({blk_i.block_y, 3'd0});

  always_comb begin
    in_side.marker = blk_i.marker;
    in_side.last = blk_i.last;
    in_side.tile = blk_i.tile;
    in_side.block_x = blk_i.block_x;
    in_side.block_y = blk_i.block_y;
    in_side.block_in_tile = blk_i.block_in_tile;
    for (int c = 0; c < Cols; c++) begin
      in_side.col_mask[c] = (px0 + (PIX_W + 2)'(c)) < (PIX_W + 2)'(blk_i.width);
      in_side.row_mask[c] = (py0 + (PIX_W + 2)'(c)) < (PIX_W + 2)'(blk_i.height);
    end
  end

  // Explicit sign extension of the packed block fields
  function automatic term_t widen_ab(logic [RAS_AB_W-1:0] value);
    return {{(TermW - RAS_AB_W) {value[RAS_AB_W-1]}}, value};
  endfunction

  edge_t s1_edge_q[3];
  term_t s1_au_q[3];
  term_t s1_bv_q[3];
  term_t s1_am_q[3][Cols];
  term_t s1_bm_q[3][Cols];
  term_t s1_a_q[3];
  term_t s1_b_q[3];
  term_t s1_a3_q[3];
  term_t s1_b3_q[3];
  logic [2:0] s1_tie_q;
  logic s1_msaa_q;

  always_ff @(posedge clk_i) begin
    s1_tie_q  <= blk_i.tie;
    s1_msaa_q <= blk_i.tile.msaa4;
    for (int e = 0; e < 3; e++) begin
      s1_edge_q[e] <= edge_t'(blk_i.edge_tile[e]);
      s1_au_q[e]   <= widen_ab(blk_i.a[e]) * term_t'({1'b0, blk_i.u});
      s1_bv_q[e]   <= widen_ab(blk_i.b[e]) * term_t'({1'b0, blk_i.v});
      s1_a_q[e]    <= widen_ab(blk_i.a[e]);
      s1_b_q[e]    <= widen_ab(blk_i.b[e]);
      s1_a3_q[e]   <= widen_ab(blk_i.a[e]) * term_t'(3);
      s1_b3_q[e]   <= widen_ab(blk_i.b[e]) * term_t'(3);
      for (int c = 0; c < Cols; c++) begin
        s1_am_q[e][c] <= widen_ab(blk_i.a[e]) * term_t'(c);
        s1_bm_q[e][c] <= widen_ab(blk_i.b[e]) * term_t'(c);
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 2: edge at the block as a carry-save pair with its low half resolved, once as it is
  // and once with the tie bias, sample terms
  // ---------------------------------------------------------------------------------------

  logic [LowW-1:0] s2_low_q[3];
  logic s2_carry_q[3];
  logic [RAS_E_W-LowW-1:0] s2_sum_q[3];
  logic [RAS_E_W-LowW-1:0] s2_cry_q[3];
  logic [LowW-1:0] s2_biased_low_q[3];
  logic s2_biased_carry_q[3];
  logic [RAS_E_W-LowW-1:0] s2_biased_sum_q[3];
  logic [RAS_E_W-LowW-1:0] s2_biased_cry_q[3];
  term_t s2_colbase_q[3][Cols];
  term_t s2_rowbase_q[3][Cols];
  term_t s2_sx_q[3][Slots];
  term_t s2_sy_q[3][Slots];

  function automatic term_t sample_term(term_t one, term_t three, int m, logic msaa);
    term_t t;
    case (m)
      -3: t = -three;
      -1: t = -one;
      1: t = one;
      default: t = three;
    endcase
    return msaa ? (t <<< 5) : '0;
  endfunction

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < 3; e++) begin
      edge_t column;
      edge_t row;
      edge_t sum;
      edge_t cry;
      edge_t bias;
      edge_t biased_sum;
      edge_t biased_cry;
      logic [LowW:0] low;
      logic [LowW:0] biased_low;
      column = edge_t'(s1_au_q[e]) <<< 11;
      row = edge_t'(s1_bv_q[e]) <<< 11;
      sum = s1_edge_q[e] ^ column ^ row;
      cry = ((s1_edge_q[e] & column) | (s1_edge_q[e] & row) | (column & row)) <<< 1;
      low = (LowW + 1)'(sum[LowW-1:0]) + (LowW + 1)'(cry[LowW-1:0]);
      s2_low_q[e]   <= low[LowW-1:0];
      s2_carry_q[e] <= low[LowW];
      s2_sum_q[e]   <= sum[RAS_E_W-1:LowW];
      s2_cry_q[e]   <= cry[RAS_E_W-1:LowW];

      // Minus one without the tie bit, as a third carry-save row of all ones
      bias = s1_tie_q[e] ? edge_t'(0) : edge_t'(-1);
      biased_sum = sum ^ cry ^ bias;
      biased_cry = ((sum & cry) | (sum & bias) | (cry & bias)) <<< 1;
      biased_low = (LowW + 1)'(biased_sum[LowW-1:0]) + (LowW + 1)'(biased_cry[LowW-1:0]);
      s2_biased_low_q[e]   <= biased_low[LowW-1:0];
      s2_biased_carry_q[e] <= biased_low[LowW];
      s2_biased_sum_q[e]   <= biased_sum[RAS_E_W-1:LowW];
      s2_biased_cry_q[e]   <= biased_cry[RAS_E_W-1:LowW];
      for (int c = 0; c < Cols; c++) begin
        s2_colbase_q[e][c] <= s1_am_q[e][c] <<< 8;
        s2_rowbase_q[e][c] <= s1_bm_q[e][c] <<< 8;
      end
      for (int s = 0; s < Slots; s++) begin
        s2_sx_q[e][s] <= sample_term(s1_a_q[e], s1_a3_q[e], SampleX[s], s1_msaa_q);
        s2_sy_q[e][s] <= sample_term(s1_b_q[e], s1_b3_q[e], SampleY[s], s1_msaa_q);
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 3: high half of the edge at the block, column and row terms per sample slot
  // ---------------------------------------------------------------------------------------

  edge_t s3_edge_q[3];
  edge_t s3_biased_q[3];
  term_t s3_col_q[3][Cols][Slots];
  term_t s3_row_q[3][Cols][Slots];

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < 3; e++) begin
      s3_edge_q[e] <= {s2_sum_q[e] + s2_cry_q[e] + (RAS_E_W - LowW)'(s2_carry_q[e]), s2_low_q[e]};
      s3_biased_q[e] <= {
        s2_biased_sum_q[e] + s2_biased_cry_q[e] + (RAS_E_W - LowW)'(s2_biased_carry_q[e]),
        s2_biased_low_q[e]
      };
      for (int c = 0; c < Cols; c++) begin
        for (int s = 0; s < Slots; s++) begin
          s3_col_q[e][c][s] <= s2_colbase_q[e][c] + s2_sx_q[e][s];
          s3_row_q[e][c][s] <= s2_rowbase_q[e][c] + s2_sy_q[e][s];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 4: saturation, low half of the edge at each column sample
  // ---------------------------------------------------------------------------------------

  edge_t s4_edge_q[3];
  logic [TestW-Split-1:0] s4_start_high_q[3];
  logic [Split-1:0] s4_col_low_q[3][Cols][Slots];
  logic s4_col_carry_q[3][Cols][Slots];
  logic [TermW-Split-1:0] s4_col_high_q[3][Cols][Slots];
  term_t s4_row_q[3][Cols][Slots];

  test_t start[3];
  for (genvar e = 0; e < 3; e++) begin : gen_start
    always_comb begin
      if (s3_biased_q[e] > edge_t'(SatMax)) begin
        start[e] = test_t'(SatMax);
      end else if (s3_biased_q[e] < edge_t'(SatMin)) begin
        start[e] = test_t'(SatMin);
      end else begin
        start[e] = test_t'(s3_biased_q[e]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < 3; e++) begin
      s4_edge_q[e] <= s3_edge_q[e];
      s4_start_high_q[e] <= start[e][TestW-1:Split];
      for (int c = 0; c < Cols; c++) begin
        for (int s = 0; s < Slots; s++) begin
          logic [Split:0] low;
          low = (Split + 1)'(start[e][Split-1:0]) + (Split + 1)'(s3_col_q[e][c][s][Split-1:0]);
          s4_col_low_q[e][c][s]   <= low[Split-1:0];
          s4_col_carry_q[e][c][s] <= low[Split];
          s4_col_high_q[e][c][s]  <= s3_col_q[e][c][s][TermW-1:Split];
        end
      end
      s4_row_q[e] <= s3_row_q[e];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 5: high half of the edge at each column sample, carry out of the low half of every
  // sample
  // ---------------------------------------------------------------------------------------

  edge_t s5_edge_q[3];
  logic [TestW-Split-1:0] s5_col_high_q[3][Cols][Slots];
  logic [TermW-Split-1:0] s5_row_high_q[3][Cols][Slots];
  logic [Cols-1:0][Cols-1:0][Slots-1:0] s5_carry_q[3];

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < 3; e++) begin
      s5_edge_q[e] <= s4_edge_q[e];
      for (int c = 0; c < Cols; c++) begin
        for (int s = 0; s < Slots; s++) begin
          logic [TestW-Split-1:0] col_high;
          col_high = {
            {(TestW - TermW) {s4_col_high_q[e][c][s][TermW-Split-1]}}, s4_col_high_q[e][c][s]
          };
          s5_col_high_q[e][c][s] <=
              s4_start_high_q[e] + col_high + (TestW - Split)'(s4_col_carry_q[e][c][s]);
          s5_row_high_q[e][c][s] <= s4_row_q[e][c][s][TermW-1:Split];
        end
      end
      for (int r = 0; r < Cols; r++) begin
        for (int c = 0; c < Cols; c++) begin
          for (int s = 0; s < Slots; s++) begin
            logic [Split:0] low;
            low = (Split + 1)'(s4_col_low_q[e][c][s]) + (Split + 1)'(s4_row_q[e][r][s][Split-1:0]);
            s5_carry_q[e][r][c][s] <= low[Split];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 6: sign of every sample, quad masks
  // ---------------------------------------------------------------------------------------

  logic [Cols-1:0][Cols-1:0][Slots-1:0] sample_in;
  side_t last_side;
  logic [RAS_QUADS-1:0][SAMPLES_PER_QUAD-1:0] coverage;

  assign last_side = side_q[Stages-2];

  always_comb begin
    for (int r = 0; r < Cols; r++) begin
      for (int c = 0; c < Cols; c++) begin
        for (int s = 0; s < Slots; s++) begin
          logic in_all;
          in_all = 1'b1;
          for (int e = 0; e < 3; e++) begin
            logic [TestW-Split-1:0] row_high;
            logic [TestW-Split-1:0] sum;
            row_high = {
              {(TestW - TermW) {s5_row_high_q[e][r][s][TermW-Split-1]}}, s5_row_high_q[e][r][s]
            };
            sum = s5_col_high_q[e][c][s] + row_high + (TestW - Split)'(s5_carry_q[e][r][c][s]);
            in_all = in_all && !sum[TestW-Split-1];
          end
          sample_in[r][c][s] = in_all && last_side.col_mask[c] && last_side.row_mask[r] &&
              (last_side.tile.msaa4 || (s == 0));
        end
      end
    end
    for (int q = 0; q < RAS_QUADS; q++) begin
      for (int p = 0; p < PIXELS_PER_QUAD; p++) begin
        for (int s = 0; s < Slots; s++) begin
          coverage[q][4*p+s] = sample_in[2*(q/4)+(p/2)][2*(q%4)+(p%2)][s] && !last_side.marker;
        end
      end
    end
  end

  raster_cov_t out_q;

  always_ff @(posedge clk_i) begin
    out_q.marker        <= last_side.marker;
    out_q.last          <= last_side.last;
    out_q.tile          <= last_side.tile;
    out_q.block_x       <= last_side.block_x;
    out_q.block_y       <= last_side.block_y;
    out_q.block_in_tile <= last_side.block_in_tile;
    out_q.coverage      <= coverage;
    for (int e = 0; e < 3; e++) begin
      out_q.edge_at_block[e] <= last_side.marker ? '0 : EDGE_E_W'(s5_edge_q[e]);
    end
  end

  // Valid bits and side fields
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], blk_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    side_q[0] <= in_side;
    for (int i = 1; i < Stages - 1; i++) begin
      side_q[i] <= side_q[i-1];
    end
  end

  assign out_valid_o = valid_q[Stages-1];
  assign out_o = out_q;
  assign inflight_o = 3'(valid_q[0]) + 3'(valid_q[1]) + 3'(valid_q[2]) + 3'(valid_q[3]) +
      3'(valid_q[4]) + 3'(valid_q[5]);

  // Checks
  `DM_ASSERT_KNOWN(a_valid_known, blk_valid_i)
  `DM_ASSERT(a_inflight_range, inflight_o <= 3'(Stages))

  // Only sample 0 of a pixel is tested without MSAA, and a marker covers nothing
  logic [RAS_QUADS-1:0][SAMPLES_PER_QUAD-1:0] single_sample;

  for (genvar i = 0; i < RAS_QUADS * SAMPLES_PER_QUAD; i++) begin : gen_single
    assign single_sample[i/SAMPLES_PER_QUAD][i%SAMPLES_PER_QUAD] = (i % Slots) == 0;
  end

  `DM_ASSERT_IMPL(a_single_sample, out_valid_o && !out_o.tile.msaa4,
                  (out_o.coverage & ~single_sample) == '0)
  `DM_ASSERT_IMPL(a_marker_empty, out_valid_o && out_o.marker, out_o.coverage == '0)

endmodule
