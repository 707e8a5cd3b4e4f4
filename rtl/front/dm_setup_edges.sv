// Normalized edge equations with tie bits, and the clamped pixel box.
//
// Both leave at a fixed stage after their input and all stages move together on en_i. The
// edges are normalized by swapping subtraction operands when the determinant is negative, so no
// wide negation is needed.

`include "dm_assert.svh"

module dm_setup_edges
  import dm_tbr_pkg::*;
#(
    localparam int unsigned EdgeStage = 5
) (
    input logic clk_i,
    input logic rst_ni,
    input logic en_i,

    input logic signed [2:0][COORD_W-1:0] x_i,
    input logic signed [2:0][COORD_W-1:0] y_i,
    input logic det_positive_i,
    input logic [PIX_W-1:0] width_i,
    input logic [PIX_W-1:0] height_i,
    input logic msaa4_i,

    // Stage EdgeStage
    output edge_t [2:0] edges_o,
    output bbox_t bbox_o
);

  localparam int unsigned AbW = COORD_W + 1;
  localparam int unsigned ProductW = 2 * COORD_W;
  localparam int unsigned HalfW = 32;
  localparam int unsigned PixW = COORD_W - SUBPIX_BITS + 1;
  localparam int unsigned LimitW = PIX_W + 1;

  // ---------------------------------------------------------------------------------------------
  // Stage 1: a, b, first extent compare
  // ---------------------------------------------------------------------------------------------

  logic signed [COORD_W-1:0] x[3];
  logic signed [COORD_W-1:0] y[3];
  logic signed [AbW-1:0] a_q[3];
  logic signed [AbW-1:0] b_q[3];
  logic signed [COORD_W-1:0] min_x01_q;
  logic signed [COORD_W-1:0] max_x01_q;
  logic signed [COORD_W-1:0] min_y01_q;
  logic signed [COORD_W-1:0] max_y01_q;
  logic signed [COORD_W-1:0] x2_q;
  logic signed [COORD_W-1:0] y2_q;
  logic signed [LimitW-1:0] width_last_q;
  logic signed [LimitW-1:0] height_last_q;
  logic [6:0] margin_q;

  for (genvar i = 0; i < 3; i++) begin : gen_vertices
    assign x[i] = x_i[i];
    assign y[i] = y_i[i];
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      for (int i = 0; i < 3; i++) begin
        if (det_positive_i) begin
          a_q[i] <= AbW'(y[(i+1)%3]) - AbW'(y[(i+2)%3]);
          b_q[i] <= AbW'(x[(i+2)%3]) - AbW'(x[(i+1)%3]);
        end else begin
          a_q[i] <= AbW'(y[(i+2)%3]) - AbW'(y[(i+1)%3]);
          b_q[i] <= AbW'(x[(i+1)%3]) - AbW'(x[(i+2)%3]);
        end
      end
      min_x01_q <= (x[0] < x[1]) ? x[0] : x[1];
      max_x01_q <= (x[0] < x[1]) ? x[1] : x[0];
      min_y01_q <= (y[0] < y[1]) ? y[0] : y[1];
      max_y01_q <= (y[0] < y[1]) ? y[1] : y[0];
      x2_q <= x[2];
      y2_q <= y[2];
      width_last_q <= $signed({1'b0, width_i}) - LimitW'(1);
      height_last_q <= $signed({1'b0, height_i}) - LimitW'(1);
      margin_q <= msaa4_i ? 7'd96 : 7'd0;
    end
  end

  // Constant-term products x[j] * y[k] and x[k] * y[j]. They swap with the orientation only
  // in stage 4, because the orientation bit has too many loads to select the operands ahead of
  // the multipliers.
  logic [2:0][ProductW-1:0] plus_product;
  logic [2:0][ProductW-1:0] minus_product;
  logic [2:0] det_positive_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      det_positive_q <= {det_positive_q[1:0], det_positive_i};
    end
  end

  for (genvar i = 0; i < 3; i++) begin : gen_products
    localparam int J = (i + 1) % 3;
    localparam int K = (i + 2) % 3;

    dm_setup_imul u_plus (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .en_i     (en_i),
        .a_i      (x[J]),
        .b_i      (y[K]),
        .product_o(plus_product[i])
    );

    dm_setup_imul u_minus (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .en_i     (en_i),
        .a_i      (x[K]),
        .b_i      (y[J]),
        .product_o(minus_product[i])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 2: tie bits, extents
  // ---------------------------------------------------------------------------------------------

  logic [2:0] tie_q;
  logic [2:0][AbW-1:0] a2_q;
  logic [2:0][AbW-1:0] b2_q;
  logic signed [COORD_W-1:0] min_x_q;
  logic signed [COORD_W-1:0] max_x_q;
  logic signed [COORD_W-1:0] min_y_q;
  logic signed [COORD_W-1:0] max_y_q;
  logic signed [LimitW-1:0] width_last2_q;
  logic signed [LimitW-1:0] height_last2_q;
  logic [6:0] margin2_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      for (int i = 0; i < 3; i++) begin
        tie_q[i] <= (a_q[i] > 0) || (a_q[i] == 0 && b_q[i] > 0);
      end
      for (int i = 0; i < 3; i++) begin
        a2_q[i] <= a_q[i];
        b2_q[i] <= b_q[i];
      end
      min_x_q <= (x2_q < min_x01_q) ? x2_q : min_x01_q;
      max_x_q <= (x2_q > max_x01_q) ? x2_q : max_x01_q;
      min_y_q <= (y2_q < min_y01_q) ? y2_q : min_y01_q;
      max_y_q <= (y2_q > max_y01_q) ? y2_q : max_y01_q;
      width_last2_q <= width_last_q;
      height_last2_q <= height_last_q;
      margin2_q <= margin_q;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 3: pixel range
  // ---------------------------------------------------------------------------------------------

  logic signed [  PixW-1:0] px_low_q;
  logic signed [  PixW-1:0] px_high_q;
  logic signed [  PixW-1:0] py_low_q;
  logic signed [  PixW-1:0] py_high_q;
  logic signed [LimitW-1:0] width_last3_q;
  logic signed [LimitW-1:0] height_last3_q;

  // ceil((min - 128 - m) / 256) and floor((max - 128 + m) / 256)
  logic signed [ COORD_W:0] low_x_sum;
  logic signed [ COORD_W:0] high_x_sum;
  logic signed [ COORD_W:0] low_y_sum;
  logic signed [ COORD_W:0] high_y_sum;

  assign low_x_sum  = (COORD_W + 1)'(min_x_q) + (COORD_W + 1)'(127) - (COORD_W + 1)'(margin2_q);
  assign high_x_sum = (COORD_W + 1)'(max_x_q) - (COORD_W + 1)'(128) + (COORD_W + 1)'(margin2_q);
  assign low_y_sum  = (COORD_W + 1)'(min_y_q) + (COORD_W + 1)'(127) - (COORD_W + 1)'(margin2_q);
  assign high_y_sum = (COORD_W + 1)'(max_y_q) - (COORD_W + 1)'(128) + (COORD_W + 1)'(margin2_q);

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      px_low_q <= PixW'(low_x_sum >>> SUBPIX_BITS);
      px_high_q <= PixW'(high_x_sum >>> SUBPIX_BITS);
      py_low_q <= PixW'(low_y_sum >>> SUBPIX_BITS);
      py_high_q <= PixW'(high_y_sum >>> SUBPIX_BITS);
      width_last3_q <= width_last2_q;
      height_last3_q <= height_last2_q;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 4: clamp, low half of c
  // ---------------------------------------------------------------------------------------------

  logic signed [PixW-1:0] box_x0_q;
  logic signed [PixW-1:0] box_x1_q;
  logic signed [PixW-1:0] box_y0_q;
  logic signed [PixW-1:0] box_y1_q;
  logic [2:0][HalfW:0] c_low_q;
  logic [2:0][ProductW-HalfW-1:0] plus_high_q;
  logic [2:0][ProductW-HalfW-1:0] minus_high_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      box_x0_q <= (px_low_q < 0) ? '0 : px_low_q;
      box_y0_q <= (py_low_q < 0) ? '0 : py_low_q;
      box_x1_q <= (px_high_q > PixW'(width_last3_q)) ? PixW'(width_last3_q) : px_high_q;
      box_y1_q <= (py_high_q > PixW'(height_last3_q)) ? PixW'(height_last3_q) : py_high_q;
      for (int i = 0; i < 3; i++) begin
        logic [HalfW:0] low_forward;
        logic [HalfW:0] low_reverse;
        low_forward = {1'b0, plus_product[i][HalfW-1:0]} - {1'b0, minus_product[i][HalfW-1:0]};
        low_reverse = {1'b0, minus_product[i][HalfW-1:0]} - {1'b0, plus_product[i][HalfW-1:0]};
        if (det_positive_q[2]) begin
          c_low_q[i] <= low_forward;
          plus_high_q[i] <= plus_product[i][ProductW-1:HalfW];
          minus_high_q[i] <= minus_product[i][ProductW-1:HalfW];
        end else begin
          c_low_q[i] <= low_reverse;
          plus_high_q[i] <= minus_product[i][ProductW-1:HalfW];
          minus_high_q[i] <= plus_product[i][ProductW-1:HalfW];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 5: high half of c, box encoding, edges out
  // ---------------------------------------------------------------------------------------------

  logic [2:0][ProductW-1:0] c_q;
  bbox_t bbox_q;
  logic [2:0][AbW-1:0] a5;
  logic [2:0][AbW-1:0] b5;
  logic [2:0] tie5;

  dm_setup_delay #(
      .T    (logic [2*3*AbW+2:0]),
      .DEPTH(EdgeStage - 2)
  ) u_ab_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (en_i),
      .data_i({a2_q, b2_q, tie_q}),
      .data_o({a5, b5, tie5})
  );

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      for (int i = 0; i < 3; i++) begin
        c_q[i] <= {
          plus_high_q[i] - minus_high_q[i] - (ProductW - HalfW)'(c_low_q[i][HalfW]),
          c_low_q[i][HalfW-1:0]
        };
      end
      if (box_x0_q > box_x1_q || box_y0_q > box_y1_q) begin
        bbox_q <= '{x0: PIX_W'(1), y0: PIX_W'(1), x1: '0, y1: '0};
      end else begin
        bbox_q <= '{
            x0: PIX_W'(box_x0_q),
            y0: PIX_W'(box_y0_q),
            x1: PIX_W'(box_x1_q),
            y1: PIX_W'(box_y1_q)
        };
      end
    end
  end

  for (genvar i = 0; i < 3; i++) begin : gen_edges
    assign edges_o[i].a   = EDGE_AB_W'($signed(a5[i]));
    assign edges_o[i].b   = EDGE_AB_W'($signed(b5[i]));
    assign edges_o[i].c   = EDGE_C_W'($signed(c_q[i]));
    assign edges_o[i].tie = tie5[i];
  end

  assign bbox_o = bbox_q;

  `DM_ASSERT_KNOWN(a_en_known, en_i)

endmodule
