// Vertex deltas as exact FP32 values and the determinant rounded to FP32 for the depth plane.
//
// The two cross products take their operands in swapped order for a negative determinant, so
// their difference is |det| and the sign comes from the orientation bit. Every result leaves at
// a fixed stage after its input, and all stages move together on en_i.

`include "dm_assert.svh"

module dm_setup_det
  import dm_tbr_pkg::*;
#(
    localparam int unsigned DetStage = 9
) (
    input logic clk_i,
    input logic rst_ni,
    input logic en_i,

    input logic [2:0][COORD_W-1:0] x_i,
    input logic [2:0][COORD_W-1:0] y_i,
    input logic det_positive_i,

    // Stage 4: x1 - x0, y1 - y0, x2 - x0, y2 - y0
    output logic [3:0][FP32_W-1:0] deltas_o,
    // Stage DetStage
    output logic [FP32_W-1:0] detf_o
);

  localparam int unsigned ProductW = 2 * COORD_W;
  localparam int unsigned HalfW = 32;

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
  // Stage 1: deltas
  // ---------------------------------------------------------------------------------------------

  logic signed [COORD_W-1:0] x[3];
  logic signed [COORD_W-1:0] y[3];
  logic signed [COORD_W-1:0] delta[4];
  logic signed [COORD_W-1:0] delta_q[4];
  logic signed [COORD_W-1:0] plus_a_q;
  logic signed [COORD_W-1:0] plus_b_q;
  logic signed [COORD_W-1:0] minus_a_q;
  logic signed [COORD_W-1:0] minus_b_q;
  logic det_positive_q;

  for (genvar i = 0; i < 3; i++) begin : gen_vertices
    assign x[i] = x_i[i];
    assign y[i] = y_i[i];
  end

  assign delta[0] = x[1] - x[0];
  assign delta[1] = y[1] - y[0];
  assign delta[2] = x[2] - x[0];
  assign delta[3] = y[2] - y[0];

  // The cross-product operands are swapped here, so the orientation bit drives no multiplier
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      delta_q <= delta;
      det_positive_q <= det_positive_i;
      plus_a_q <= det_positive_i ? delta[0] : delta[2];
      plus_b_q <= det_positive_i ? delta[3] : delta[1];
      minus_a_q <= det_positive_i ? delta[2] : delta[0];
      minus_b_q <= det_positive_i ? delta[1] : delta[3];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stages 2 to 4: cross products; deltas to FP32
  // ---------------------------------------------------------------------------------------------

  logic [ProductW-1:0] plus_product;
  logic [ProductW-1:0] minus_product;

  dm_setup_imul u_plus (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .en_i     (en_i),
      .a_i      (plus_a_q),
      .b_i      (plus_b_q),
      .product_o(plus_product)
  );

  dm_setup_imul u_minus (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .en_i     (en_i),
      .a_i      (minus_a_q),
      .b_i      (minus_b_q),
      .product_o(minus_product)
  );

  logic [3:0] delta_sign_q;
  logic [3:0][COORD_W-1:0] delta_mag_q;
  logic [3:0] delta_sign3_q;
  logic [3:0][COORD_W-1:0] delta_mag3_q;
  logic [3:0][4:0] delta_zeros_q;
  logic [3:0][FP32_W-1:0] deltas_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      for (int i = 0; i < 4; i++) begin
        delta_sign_q[i] <= delta_q[i][COORD_W-1];
        delta_mag_q[i]  <= delta_q[i][COORD_W-1] ? COORD_W'(-delta_q[i]) : COORD_W'(delta_q[i]);
      end
      delta_sign3_q <= delta_sign_q;
      delta_mag3_q  <= delta_mag_q;
      for (int i = 0; i < 4; i++) begin
        delta_zeros_q[i] <= leading_zeros24(delta_mag_q[i]);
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
  // Stages 5 and 6: |det| as the difference of the cross products
  // ---------------------------------------------------------------------------------------------

  logic [HalfW:0] det_low_q;
  logic [ProductW-HalfW-1:0] plus_high_q;
  logic [ProductW-HalfW-1:0] minus_high_q;
  logic [ProductW-1:0] det_mag_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      det_low_q <= {1'b0, plus_product[HalfW-1:0]} - {1'b0, minus_product[HalfW-1:0]};
      plus_high_q <= plus_product[ProductW-1:HalfW];
      minus_high_q <= minus_product[ProductW-1:HalfW];
      det_mag_q <= {
        plus_high_q - minus_high_q - (ProductW - HalfW)'(det_low_q[HalfW]), det_low_q[HalfW-1:0]
      };
    end
  end

  // Orientation travels beside the magnitude
  logic det_negative;

  dm_setup_delay #(
      .T    (logic),
      .DEPTH(DetStage - 2)
  ) u_sign_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (en_i),
      .data_i(!det_positive_q),
      .data_o(det_negative)
  );

  // ---------------------------------------------------------------------------------------------
  // Stages 7 to 9: round |det| to FP32
  // ---------------------------------------------------------------------------------------------

  logic [ProductW-1:0] det_mag7_q;
  logic [5:0] det_zeros_q;
  logic [ProductW-1:0] det_norm_q;
  logic [5:0] det_zeros8_q;
  logic [FP32_W-1:0] detf_q;
  logic round_up;

  assign round_up = det_norm_q[ProductW-25] &&
      (det_norm_q[ProductW-24] || (det_norm_q[ProductW-26:0] != '0));

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      det_mag7_q <= det_mag_q;
      det_zeros_q <= leading_zeros48(det_mag_q);
      det_norm_q <= det_mag7_q << det_zeros_q;
      det_zeros8_q <= det_zeros_q;
      detf_q[31] <= det_negative;
      // The carry out of the fraction moves into the exponent
      detf_q[30:0] <= {8'(127 + ProductW - 1) - 8'(det_zeros8_q), det_norm_q[ProductW-2-:23]} +
          31'(round_up);
    end
  end

  assign detf_o = detf_q;

  `DM_ASSERT_KNOWN(a_en_known, en_i)

endmodule
