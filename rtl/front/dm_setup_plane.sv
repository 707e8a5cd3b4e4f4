// FP32 half of setup: barycentric scales, depth at each vertex and the depth plane slopes.
//
// The operations run in the fixed order of the depth plane definition, each through one of the
// shared FP32 units. All units move together on en_i, so operands that meet at a unit are lined
// up with delay lines sized from the unit latencies.

`include "dm_assert.svh"

module dm_setup_plane
  import dm_tbr_pkg::*;
#(
    parameter int unsigned RECIP_LATENCY = 4,
    parameter int unsigned MUL_LATENCY = 3,
    parameter int unsigned ADD_LATENCY = 3,
    parameter int unsigned DELTA_STAGE = 4,
    parameter int unsigned DET_STAGE = 10,
    parameter int unsigned OUT_STAGE = 22
) (
    input logic clk_i,
    input logic rst_ni,
    input logic en_i,

    // Stage 0
    input logic valid_i,
    input logic [2:0][FP32_W-1:0] z_i,
    input logic [2:0][FP32_W-1:0] w_i,
    // Stage DELTA_STAGE: x1 - x0, y1 - y0, x2 - x0, y2 - y0
    input logic [3:0][FP32_W-1:0] deltas_i,
    // Stage DET_STAGE
    input logic [FP32_W-1:0] detf_i,

    // Stage OUT_STAGE
    output logic [2:0][FP32_W-1:0] bary_scale_o,
    output logic [FP32_W-1:0] z_ref_o,
    output logic [FP32_W-1:0] dzdx_o,
    output logic [FP32_W-1:0] dzdy_o
);

  localparam int unsigned ScaleStage = RECIP_LATENCY;
  localparam int unsigned DepthStage = ScaleStage + MUL_LATENCY;
  localparam int unsigned DiffStage = DepthStage + ADD_LATENCY;
  localparam int unsigned ProductStage = DiffStage + MUL_LATENCY;
  localparam int unsigned NumerStage = ProductStage + ADD_LATENCY;
  localparam int unsigned RdetStage = DET_STAGE + RECIP_LATENCY;
  localparam int unsigned SlopeStage = (NumerStage > RdetStage) ? NumerStage : RdetStage;

  `DM_STATIC_ASSERT(gen_out_stage_check, OUT_STAGE == SlopeStage + MUL_LATENCY)
  `DM_STATIC_ASSERT(gen_delta_stage_check, DELTA_STAGE <= DiffStage)

  localparam logic [FP32_W-1:0] SignBit = 32'h8000_0000;

  // Token valid at each unit's input
  logic valid_scale;
  logic valid_diff;
  logic valid_numer;
  logic valid_slope;
  logic valid_out;
  logic valid_depth;
  logic valid_product;
  logic valid_rdet;
  logic valid_det;

  dm_setup_delay #(
      .T    (logic),
      .RESET(1'b1),
      .DEPTH(ScaleStage)
  ) u_valid_scale (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (en_i),
      .data_i(valid_i),
      .data_o(valid_scale)
  );

  dm_setup_delay #(
      .T    (logic),
      .RESET(1'b1),
      .DEPTH(DepthStage - ScaleStage)
  ) u_valid_depth (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (en_i),
      .data_i(valid_scale),
      .data_o(valid_depth)
  );

  dm_setup_delay #(
      .T    (logic),
      .RESET(1'b1),
      .DEPTH(DiffStage - DepthStage)
  ) u_valid_diff (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (en_i),
      .data_i(valid_depth),
      .data_o(valid_diff)
  );

  dm_setup_delay #(
      .T    (logic),
      .RESET(1'b1),
      .DEPTH(ProductStage - DiffStage)
  ) u_valid_product (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (en_i),
      .data_i(valid_diff),
      .data_o(valid_product)
  );

  dm_setup_delay #(
      .T    (logic),
      .RESET(1'b1),
      .DEPTH(NumerStage - ProductStage)
  ) u_valid_numer (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (en_i),
      .data_i(valid_product),
      .data_o(valid_numer)
  );

  dm_setup_delay #(
      .T    (logic),
      .RESET(1'b1),
      .DEPTH(SlopeStage - NumerStage)
  ) u_valid_slope (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (en_i),
      .data_i(valid_numer),
      .data_o(valid_slope)
  );

  dm_setup_delay #(
      .T    (logic),
      .RESET(1'b1),
      .DEPTH(MUL_LATENCY)
  ) u_valid_out (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (en_i),
      .data_i(valid_slope),
      .data_o(valid_out)
  );

  dm_setup_delay #(
      .T    (logic),
      .RESET(1'b1),
      .DEPTH(DET_STAGE)
  ) u_valid_det (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (en_i),
      .data_i(valid_i),
      .data_o(valid_det)
  );

  dm_setup_delay #(
      .T    (logic),
      .RESET(1'b1),
      .DEPTH(RECIP_LATENCY)
  ) u_valid_rdet (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (en_i),
      .data_i(valid_det),
      .data_o(valid_rdet)
  );

  // ---------------------------------------------------------------------------------------------
  // r_i = recip(w_i), d_i = z_i * r_i
  // ---------------------------------------------------------------------------------------------

  logic [2:0][FP32_W-1:0] scale;
  logic [2:0][FP32_W-1:0] z_scale;
  logic [2:0][FP32_W-1:0] depth;
  logic [2:0] scale_valid;
  logic [2:0] depth_valid;

  dm_setup_delay #(
      .T    (logic [3*FP32_W-1:0]),
      .DEPTH(ScaleStage)
  ) u_z_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (en_i),
      .data_i(z_i),
      .data_o(z_scale)
  );

  for (genvar i = 0; i < 3; i++) begin : gen_vertex
    dm_fp32_recip u_recip (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (en_i),
        .valid_i (valid_i),
        .a_i     (w_i[i]),
        .valid_o (scale_valid[i]),
        .result_o(scale[i])
    );

    dm_fp32_mul u_depth (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (en_i),
        .valid_i (valid_scale),
        .a_i     (z_scale[i]),
        .b_i     (scale[i]),
        .valid_o (depth_valid[i]),
        .result_o(depth[i])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // dd1 = d1 - d0, dd2 = d2 - d0
  // ---------------------------------------------------------------------------------------------

  logic [1:0][FP32_W-1:0] depth_diff;
  logic [1:0] diff_valid;

  for (genvar i = 0; i < 2; i++) begin : gen_diff
    dm_fp32_add u_diff (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (en_i),
        .valid_i (valid_depth),
        .a_i     (depth[i+1]),
        .b_i     (depth[0] ^ SignBit),
        .valid_o (diff_valid[i]),
        .result_o(depth_diff[i])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // p1 = dd1 * ey2, p2 = dd2 * ey1, p3 = dd2 * ex1, p4 = dd1 * ex2
  // ---------------------------------------------------------------------------------------------

  logic [3:0][FP32_W-1:0] deltas;
  logic [3:0][FP32_W-1:0] product;
  logic [3:0][FP32_W-1:0] product_a;
  logic [3:0][FP32_W-1:0] product_b;
  logic [3:0] product_valid;

  dm_setup_delay #(
      .T    (logic [4*FP32_W-1:0]),
      .DEPTH(DiffStage - DELTA_STAGE)
  ) u_delta_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (en_i),
      .data_i(deltas_i),
      .data_o(deltas)
  );

  // Deltas are ex1 (0), ey1 (1), ex2 (2), ey2 (3)
  assign product_a[0] = depth_diff[0];
  assign product_b[0] = deltas[3];
  assign product_a[1] = depth_diff[1];
  assign product_b[1] = deltas[1];
  assign product_a[2] = depth_diff[1];
  assign product_b[2] = deltas[0];
  assign product_a[3] = depth_diff[0];
  assign product_b[3] = deltas[2];

  for (genvar i = 0; i < 4; i++) begin : gen_product
    dm_fp32_mul u_product (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (en_i),
        .valid_i (valid_diff),
        .a_i     (product_a[i]),
        .b_i     (product_b[i]),
        .valid_o (product_valid[i]),
        .result_o(product[i])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // q1 = p1 - p2, q2 = p3 - p4
  // ---------------------------------------------------------------------------------------------

  logic [1:0][FP32_W-1:0] numer;
  logic [1:0] numer_valid;

  for (genvar i = 0; i < 2; i++) begin : gen_numer
    dm_fp32_add u_numer (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (en_i),
        .valid_i (valid_product),
        .a_i     (product[2*i]),
        .b_i     (product[2*i+1] ^ SignBit),
        .valid_o (numer_valid[i]),
        .result_o(numer[i])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // rdet = recip(detf), slopes = q * rdet
  // ---------------------------------------------------------------------------------------------

  logic [FP32_W-1:0] rdet;
  logic rdet_valid;
  logic [FP32_W-1:0] rdet_slope;
  logic [1:0][FP32_W-1:0] numer_slope;
  logic [1:0][FP32_W-1:0] slope;
  logic [1:0] slope_valid;

  dm_fp32_recip u_rdet (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (en_i),
      .valid_i (valid_det),
      .a_i     (detf_i),
      .valid_o (rdet_valid),
      .result_o(rdet)
  );

  dm_setup_delay #(
      .T    (logic [FP32_W-1:0]),
      .DEPTH(SlopeStage - RdetStage)
  ) u_rdet_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (en_i),
      .data_i(rdet),
      .data_o(rdet_slope)
  );

  dm_setup_delay #(
      .T    (logic [2*FP32_W-1:0]),
      .DEPTH(SlopeStage - NumerStage)
  ) u_numer_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (en_i),
      .data_i(numer),
      .data_o(numer_slope)
  );

  for (genvar i = 0; i < 2; i++) begin : gen_slope
    dm_fp32_mul u_slope (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (en_i),
        .valid_i (valid_slope),
        .a_i     (numer_slope[i]),
        .b_i     (rdet_slope),
        .valid_o (slope_valid[i]),
        .result_o(slope[i])
    );
  end

  assign dzdx_o = slope[0];
  assign dzdy_o = slope[1];

  // ---------------------------------------------------------------------------------------------
  // Scales and vertex-0 depth to the output stage
  // ---------------------------------------------------------------------------------------------

  dm_setup_delay #(
      .T    (logic [3*FP32_W-1:0]),
      .DEPTH(OUT_STAGE - ScaleStage)
  ) u_scale_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (en_i),
      .data_i(scale),
      .data_o(bary_scale_o)
  );

  dm_setup_delay #(
      .T    (logic [FP32_W-1:0]),
      .DEPTH(OUT_STAGE - DepthStage)
  ) u_z_ref_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (en_i),
      .data_i(depth[0]),
      .data_o(z_ref_o)
  );

  // Unit latencies must match the stage plan above
  `DM_ASSERT(a_scale_latency, scale_valid == {3{valid_scale}})
  `DM_ASSERT(a_depth_latency, depth_valid == {3{valid_depth}})
  `DM_ASSERT(a_diff_latency, diff_valid == {2{valid_diff}})
  `DM_ASSERT(a_product_latency, product_valid == {4{valid_product}})
  `DM_ASSERT(a_numer_latency, numer_valid == {2{valid_numer}})
  `DM_ASSERT(a_rdet_latency, rdet_valid == valid_rdet)
  `DM_ASSERT(a_slope_latency, slope_valid == {2{valid_out}})
  `DM_ASSERT_KNOWN(a_en_known, en_i)

endmodule
