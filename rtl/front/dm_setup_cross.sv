// Exact homogeneous edge and determinant: the cross product of the triples of vertices j and k
// gives edge i's coefficients after 5 clocks, and its dot product with vertex i's triple gives the
// determinant after 11.

`include "dm_assert.svh"

module dm_setup_cross
  import dm_tbr_pkg::*;
#(
    localparam int unsigned CROSS_W = 84,
    localparam int unsigned DET_W = 128,
    localparam int unsigned EDGE_LATENCY = 2 + (CROSS_W + 31) / 32
) (
    input logic clk_i,
    input logic rst_ni,
    input logic en_i,

    // Triples as [0] X, [1] Y, [2] W
    input logic [2:0][HCOORD_W-1:0] vertex_i_i,
    input logic [2:0][HCOORD_W-1:0] vertex_j_i,
    input logic [2:0][HCOORD_W-1:0] vertex_k_i,

    output logic [CROSS_W-1:0] a_o,
    output logic [CROSS_W-1:0] b_o,
    output logic [CROSS_W-1:0] c_o,
    output logic [  DET_W-1:0] det_o
);

  localparam int unsigned X = 0;
  localparam int unsigned Y = 1;
  localparam int unsigned W = 2;

  // a = Yj Wk - Yk Wj
  dm_setup_sop #(
      .N     (2),
      .A_W   (HCOORD_W),
      .B_W   (HCOORD_W),
      .OUT_W (CROSS_W),
      .NEGATE(2'b10)
  ) u_a (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (en_i),
      .a_i     ({vertex_k_i[Y], vertex_j_i[Y]}),
      .b_i     ({vertex_j_i[W], vertex_k_i[W]}),
      .addend_i('0),
      .sum_o   (a_o)
  );

  // b = Xk Wj - Xj Wk
  dm_setup_sop #(
      .N     (2),
      .A_W   (HCOORD_W),
      .B_W   (HCOORD_W),
      .OUT_W (CROSS_W),
      .NEGATE(2'b10)
  ) u_b (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (en_i),
      .a_i     ({vertex_j_i[X], vertex_k_i[X]}),
      .b_i     ({vertex_k_i[W], vertex_j_i[W]}),
      .addend_i('0),
      .sum_o   (b_o)
  );

  // c = Xj Yk - Xk Yj
  dm_setup_sop #(
      .N     (2),
      .A_W   (HCOORD_W),
      .B_W   (HCOORD_W),
      .OUT_W (CROSS_W),
      .NEGATE(2'b10)
  ) u_c (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (en_i),
      .a_i     ({vertex_k_i[X], vertex_j_i[X]}),
      .b_i     ({vertex_j_i[Y], vertex_k_i[Y]}),
      .addend_i('0),
      .sum_o   (c_o)
  );

  // det = Xi a + Yi b + Wi c
  logic [2:0][HCOORD_W-1:0] vertex_i_late;

  // One clock early, since the sum of products registers its own copies
  dm_setup_delay #(
      .T    (logic [2:0][HCOORD_W-1:0]),
      .DEPTH(EDGE_LATENCY - 1)
  ) u_vertex_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (en_i),
      .data_i(vertex_i_i),
      .data_o(vertex_i_late)
  );

  dm_setup_sop #(
      .N      (3),
      .A_W    (HCOORD_W),
      .B_W    (CROSS_W),
      .OUT_W  (DET_W),
      .EARLY_A(1'b1)
  ) u_det (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (en_i),
      .a_i     ({vertex_i_late[W], vertex_i_late[Y], vertex_i_late[X]}),
      .b_i     ({c_o, b_o, a_o}),
      .addend_i('0),
      .sum_o   (det_o)
  );

endmodule
