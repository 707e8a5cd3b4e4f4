// Integer half of setup: normalized edge equations with tie bits, the clamped pixel box, the
// vertex deltas as FP32 and the determinant rounded to FP32.
//
// Every result leaves at a fixed stage after its input and all stages move together on en_i.
// The edges are normalized by swapping subtraction operands when the determinant is negative,
// so no wide negation is needed, and the sum of the normalized constant terms is then |det|.

`include "dm_assert.svh"

module dm_setup_edges
  import dm_tbr_pkg::*;
#(
    localparam int unsigned EdgeStage = 5,
    localparam int unsigned DetStage  = 10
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

    // Stage 5
    output edge_t [2:0] edges_o,
    output bbox_t bbox_o,
    // Stage 4: x1 - x0, y1 - y0, x2 - x0, y2 - y0
    output logic [3:0][FP32_W-1:0] deltas_o,
    // Stage 10
    output logic [FP32_W-1:0] detf_o
);

  localparam int unsigned AbW = COORD_W + 1;
  localparam int unsigned ProductW = 2 * COORD_W;
  localparam int unsigned HalfW = 32;
  localparam int unsigned PixW = COORD_W - SUBPIX_BITS + 1;
  localparam int unsigned LimitW = PIX_W + 1;

  // Leading zeros of a magnitude
  function automatic logic [5:0] leading_zeros48(logic [ProductW-1:0] value);
    logic [5:0] count;
    count = 6'(ProductW);
    for (int i = 0; i < ProductW; i++) begin
      if (value[i]) count = 6'(ProductW - 1 - i);
    end
    return count;
  endfunction

  function automatic logic [4:0] leading_zeros24(logic [COORD_W-1:0] value);
    logic [4:0] count;
    count = 5'(COORD_W);
    for (int i = 0; i < COORD_W; i++) begin
      if (value[i]) count = 5'(COORD_W - 1 - i);
    end
    return count;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Stage 1: a, b, deltas, first extent compare
  // ---------------------------------------------------------------------------------------------

  logic signed [COORD_W-1:0] x[3];
  logic signed [COORD_W-1:0] y[3];
  logic signed [AbW-1:0] a_q[3];
  logic signed [AbW-1:0] b_q[3];
  logic signed [COORD_W-1:0] delta_q[4];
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
      delta_q[0] <= x[1] - x[0];
      delta_q[1] <= y[1] - y[0];
      delta_q[2] <= x[2] - x[0];
      delta_q[3] <= y[2] - y[0];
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

  // Constant-term products; operands swap with the orientation
  logic [2:0][ProductW-1:0] plus_product;
  logic [2:0][ProductW-1:0] minus_product;

  for (genvar i = 0; i < 3; i++) begin : gen_products
    localparam int J = (i + 1) % 3;
    localparam int K = (i + 2) % 3;

    dm_setup_imul u_plus (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .en_i     (en_i),
        .a_i      (det_positive_i ? x[J] : x[K]),
        .b_i      (det_positive_i ? y[K] : y[J]),
        .product_o(plus_product[i])
    );

    dm_setup_imul u_minus (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .en_i     (en_i),
        .a_i      (det_positive_i ? x[K] : x[J]),
        .b_i      (det_positive_i ? y[J] : y[K]),
        .product_o(minus_product[i])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 2: tie bits, extents, delta magnitudes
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
  logic [3:0] delta_sign_q;
  logic [3:0][COORD_W-1:0] delta_mag_q;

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
      for (int i = 0; i < 4; i++) begin
        delta_sign_q[i] <= delta_q[i][COORD_W-1];
        delta_mag_q[i]  <= delta_q[i][COORD_W-1] ? COORD_W'(-delta_q[i]) : COORD_W'(delta_q[i]);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 3: pixel range, delta leading zeros
  // ---------------------------------------------------------------------------------------------

  logic signed [PixW-1:0] px_low_q;
  logic signed [PixW-1:0] px_high_q;
  logic signed [PixW-1:0] py_low_q;
  logic signed [PixW-1:0] py_high_q;
  logic signed [LimitW-1:0] width_last3_q;
  logic signed [LimitW-1:0] height_last3_q;
  logic [3:0] delta_sign3_q;
  logic [3:0][COORD_W-1:0] delta_mag3_q;
  logic [3:0][4:0] delta_zeros_q;

  // ceil((min - 128 - m) / 256) and floor((max - 128 + m) / 256)
  logic signed [COORD_W:0] low_x_sum;
  logic signed [COORD_W:0] high_x_sum;
  logic signed [COORD_W:0] low_y_sum;
  logic signed [COORD_W:0] high_y_sum;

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
      delta_sign3_q <= delta_sign_q;
      delta_mag3_q <= delta_mag_q;
      for (int i = 0; i < 4; i++) begin
        delta_zeros_q[i] <= leading_zeros24(delta_mag_q[i]);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 4: clamp, low half of c, deltas packed as FP32
  // ---------------------------------------------------------------------------------------------

  logic signed [PixW-1:0] box_x0_q;
  logic signed [PixW-1:0] box_x1_q;
  logic signed [PixW-1:0] box_y0_q;
  logic signed [PixW-1:0] box_y1_q;
  logic [2:0][HalfW:0] c_low_q;
  logic [2:0][ProductW-HalfW-1:0] plus_high_q;
  logic [2:0][ProductW-HalfW-1:0] minus_high_q;
  logic [3:0][FP32_W-1:0] deltas_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      box_x0_q <= (px_low_q < 0) ? '0 : px_low_q;
      box_y0_q <= (py_low_q < 0) ? '0 : py_low_q;
      box_x1_q <= (px_high_q > PixW'(width_last3_q)) ? PixW'(width_last3_q) : px_high_q;
      box_y1_q <= (py_high_q > PixW'(height_last3_q)) ? PixW'(height_last3_q) : py_high_q;
      for (int i = 0; i < 3; i++) begin
        c_low_q[i] <= {1'b0, plus_product[i][HalfW-1:0]} - {1'b0, minus_product[i][HalfW-1:0]};
        plus_high_q[i] <= plus_product[i][ProductW-1:HalfW];
        minus_high_q[i] <= minus_product[i][ProductW-1:HalfW];
      end
      for (int i = 0; i < 4; i++) begin
        if (delta_mag3_q[i] == '0) begin
          deltas_q[i] <= '0;
        end else begin
          deltas_q[i][31] <= delta_sign3_q[i];
          deltas_q[i][30:23] <= 8'(127 + COORD_W - 1) - 8'(delta_zeros_q[i]);
          deltas_q[i][22:0] <= 23'(delta_mag3_q[i] << delta_zeros_q[i]);
        end
      end
    end
  end

  assign deltas_o = deltas_q;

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

  // ---------------------------------------------------------------------------------------------
  // Stages 6 and 7: |det| as the sum of the normalized constant terms
  // ---------------------------------------------------------------------------------------------

  logic [HalfW+1:0] det_low_q;
  logic [2:0][ProductW-HalfW-1:0] c_high6_q;
  logic [ProductW-1:0] det_mag_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      det_low_q <= (HalfW + 2)'(c_q[0][HalfW-1:0]) + (HalfW + 2)'(c_q[1][HalfW-1:0]) +
          (HalfW + 2)'(c_q[2][HalfW-1:0]);
      for (int i = 0; i < 3; i++) begin
        c_high6_q[i] <= c_q[i][ProductW-1:HalfW];
      end
      det_mag_q <= {
        c_high6_q[0] + c_high6_q[1] + c_high6_q[2] + (ProductW - HalfW)'(det_low_q[HalfW+1:HalfW]),
        det_low_q[HalfW-1:0]
      };
    end
  end

  // Orientation travels beside the magnitude
  logic det_negative;

  dm_setup_delay #(
      .T    (logic),
      .DEPTH(DetStage - 1)
  ) u_sign_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (en_i),
      .data_i(!det_positive_i),
      .data_o(det_negative)
  );

  // ---------------------------------------------------------------------------------------------
  // Stages 8 to 10: round |det| to FP32
  // ---------------------------------------------------------------------------------------------

  logic [ProductW-1:0] det_mag8_q;
  logic [5:0] det_zeros_q;
  logic [ProductW-1:0] det_norm_q;
  logic [5:0] det_zeros9_q;
  logic [FP32_W-1:0] detf_q;
  logic round_up;

  assign round_up = det_norm_q[ProductW-25] &&
      (det_norm_q[ProductW-24] || (det_norm_q[ProductW-26:0] != '0));

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      det_mag8_q <= det_mag_q;
      det_zeros_q <= leading_zeros48(det_mag_q);
      det_norm_q <= det_mag8_q << det_zeros_q;
      det_zeros9_q <= det_zeros_q;
      detf_q[31] <= det_negative;
      // The carry out of the fraction moves into the exponent
      detf_q[30:0] <= {8'(127 + ProductW - 1) - 8'(det_zeros9_q), det_norm_q[ProductW-2-:23]} +
          31'(round_up);
    end
  end

  assign detf_o = detf_q;

  `DM_ASSERT_KNOWN(a_en_known, en_i)

endmodule
