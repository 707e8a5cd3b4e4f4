// Port checks of dm_tbr: handshakes, reset and APB, bound to every instance of the top
`include "dm_assert.svh"

// The checker takes every port of the top so that the bind connects them all by name, and
// most data ports are only looked at as part of a payload or not at all.
/* verilator lint_off UNUSEDSIGNAL */
module dm_tbr_sva
  import dm_tbr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [APB_ADDR_W-1:0] apb_paddr_i,
    input logic                  apb_psel_i,
    input logic                  apb_penable_i,
    input logic                  apb_pwrite_i,
    input logic [APB_DATA_W-1:0] apb_pwdata_i,
    input logic [           3:0] apb_pstrb_i,
    input logic [           2:0] apb_pprot_i,
    input logic [APB_DATA_W-1:0] apb_prdata_o,
    input logic                  apb_pready_o,
    input logic                  apb_pslverr_o,

    input logic                  m0_axi_awvalid_o,
    input logic                  m0_axi_awready_i,
    input logic [  AXI_ID_W-1:0] m0_axi_awid_o,
    input logic [AXI_ADDR_W-1:0] m0_axi_awaddr_o,
    input logic [ AXI_LEN_W-1:0] m0_axi_awlen_o,
    input logic [           2:0] m0_axi_awsize_o,
    input logic [           1:0] m0_axi_awburst_o,
    input logic [           3:0] m0_axi_awcache_o,
    input logic [           2:0] m0_axi_awprot_o,
    input logic                  m0_axi_wvalid_o,
    input logic                  m0_axi_wready_i,
    input logic [AXI_DATA_W-1:0] m0_axi_wdata_o,
    input logic [AXI_STRB_W-1:0] m0_axi_wstrb_o,
    input logic                  m0_axi_wlast_o,
    input logic                  m0_axi_bvalid_i,
    input logic                  m0_axi_bready_o,
    input logic [  AXI_ID_W-1:0] m0_axi_bid_i,
    input logic [           1:0] m0_axi_bresp_i,
    input logic                  m0_axi_arvalid_o,
    input logic                  m0_axi_arready_i,
    input logic [  AXI_ID_W-1:0] m0_axi_arid_o,
    input logic [AXI_ADDR_W-1:0] m0_axi_araddr_o,
    input logic [ AXI_LEN_W-1:0] m0_axi_arlen_o,
    input logic [           2:0] m0_axi_arsize_o,
    input logic [           1:0] m0_axi_arburst_o,
    input logic [           3:0] m0_axi_arcache_o,
    input logic [           2:0] m0_axi_arprot_o,
    input logic                  m0_axi_rvalid_i,
    input logic                  m0_axi_rready_o,
    input logic [  AXI_ID_W-1:0] m0_axi_rid_i,
    input logic [AXI_DATA_W-1:0] m0_axi_rdata_i,
    input logic [           1:0] m0_axi_rresp_i,
    input logic                  m0_axi_rlast_i,

    input logic                  m1_axi_awvalid_o,
    input logic                  m1_axi_awready_i,
    input logic [  AXI_ID_W-1:0] m1_axi_awid_o,
    input logic [AXI_ADDR_W-1:0] m1_axi_awaddr_o,
    input logic [ AXI_LEN_W-1:0] m1_axi_awlen_o,
    input logic [           2:0] m1_axi_awsize_o,
    input logic [           1:0] m1_axi_awburst_o,
    input logic [           3:0] m1_axi_awcache_o,
    input logic [           2:0] m1_axi_awprot_o,
    input logic                  m1_axi_wvalid_o,
    input logic                  m1_axi_wready_i,
    input logic [AXI_DATA_W-1:0] m1_axi_wdata_o,
    input logic [AXI_STRB_W-1:0] m1_axi_wstrb_o,
    input logic                  m1_axi_wlast_o,
    input logic                  m1_axi_bvalid_i,
    input logic                  m1_axi_bready_o,
    input logic [  AXI_ID_W-1:0] m1_axi_bid_i,
    input logic [           1:0] m1_axi_bresp_i,
    input logic                  m1_axi_arvalid_o,
    input logic                  m1_axi_arready_i,
    input logic [  AXI_ID_W-1:0] m1_axi_arid_o,
    input logic [AXI_ADDR_W-1:0] m1_axi_araddr_o,
    input logic [ AXI_LEN_W-1:0] m1_axi_arlen_o,
    input logic [           2:0] m1_axi_arsize_o,
    input logic [           1:0] m1_axi_arburst_o,
    input logic [           3:0] m1_axi_arcache_o,
    input logic [           2:0] m1_axi_arprot_o,
    input logic                  m1_axi_rvalid_i,
    input logic                  m1_axi_rready_o,
    input logic [  AXI_ID_W-1:0] m1_axi_rid_i,
    input logic [AXI_DATA_W-1:0] m1_axi_rdata_i,
    input logic [           1:0] m1_axi_rresp_i,
    input logic                  m1_axi_rlast_i,

    input logic                                     vtx_valid_i,
    input logic                                     vtx_ready_o,
    input logic [VTX_PER_BEAT-1:0]                  vtx_lane_valid_i,
    input logic [VTX_PER_BEAT-1:0][VTX_INDEX_W-1:0] vtx_index_i,
    input logic [VTX_PER_BEAT-1:0][     FP32_W-1:0] vtx_x_i,
    input logic [VTX_PER_BEAT-1:0][     FP32_W-1:0] vtx_y_i,
    input logic [VTX_PER_BEAT-1:0][     FP32_W-1:0] vtx_z_i,
    input logic [VTX_PER_BEAT-1:0][     FP32_W-1:0] vtx_w_i,

    input logic                                              grp_valid_o,
    input logic                                              grp_ready_i,
    input logic [           TAG_W-1:0]                       grp_tag_o,
    input logic                                              grp_buffer_o,
    input logic [   BLOCK_COORD_W-1:0]                       grp_block_x_o,
    input logic [   BLOCK_COORD_W-1:0]                       grp_block_y_o,
    input logic [ QUADS_PER_GROUP-1:0]                       grp_quad_valid_o,
    input logic [ QUADS_PER_GROUP-1:0][                 1:0] grp_quad_x_o,
    input logic [ QUADS_PER_GROUP-1:0][                 1:0] grp_quad_y_o,
    input logic [ QUADS_PER_GROUP-1:0][SAMPLES_PER_QUAD-1:0] grp_coverage_o,
    input logic [PIXELS_PER_GROUP-1:0][          FP32_W-1:0] grp_b1_o,
    input logic [PIXELS_PER_GROUP-1:0][          FP32_W-1:0] grp_b2_o,
    input logic [PIXELS_PER_GROUP-1:0][          FP32_W-1:0] grp_depth_o,
    input logic [                 2:0][     VTX_INDEX_W-1:0] grp_index_o,
    input logic [       DRAW_ID_W-1:0]                       grp_draw_id_o,
    input logic                                              grp_front_facing_o,
    input logic                                              grp_may_discard_o,
    input logic [      TARGET_IDX_W:0]                       grp_targets_o,

    input logic                                     ret_valid_i,
    input logic                                     ret_ready_o,
    input logic [           TAG_W-1:0]              ret_tag_i,
    input logic [    TARGET_IDX_W-1:0]              ret_target_i,
    input logic [PIXELS_PER_GROUP-1:0][COLOR_W-1:0] ret_color_i,
    input logic [PIXELS_PER_GROUP-1:0]              ret_discard_i,

    input logic irq_o
);

  // The block leaves reset at the second rising edge after rst_ni rises
  logic [1:0] edges_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edges_q <= '0;
    end else if (edges_q != 2'd2) begin
      edges_q <= edges_q + 2'd1;
    end
  end

  logic in_reset;
  assign in_reset = !rst_ni || (edges_q != 2'd2);

  // At power-up the flops only see the asynchronous reset at their first edge in simulation, so
  // the reset checks start after one edge. This checker is testbench code and may be initialized.
  logic powered_q;

  initial powered_q = 1'b0;

  always @(posedge clk_i) begin
    powered_q <= 1'b1;
  end

  // The switch raises rready and bready at the first edge after the block leaves reset
  logic responses_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      responses_q <= 1'b0;
    end else begin
      responses_q <= !in_reset;
    end
  end

  // Nothing offered or accepted in reset
  logic any_handshake_output;
  assign any_handshake_output =
      m0_axi_awvalid_o || m0_axi_wvalid_o || m0_axi_arvalid_o || m0_axi_bready_o ||
      m0_axi_rready_o || m1_axi_awvalid_o || m1_axi_wvalid_o || m1_axi_arvalid_o ||
      m1_axi_bready_o || m1_axi_rready_o || vtx_ready_o || grp_valid_o || ret_ready_o ||
      apb_pready_o || irq_o;

  // verilator lint_off SYNCASYNCNET
  QuietInReset :
  assert property (@(posedge clk_i) (powered_q && in_reset) |-> !any_handshake_output)
  else $error("%m: a valid, ready or irq output is high while the block is in reset");

  // R and B are never back-pressured
  ResponsesAccepted :
  assert property (@(posedge clk_i) responses_q |->
                   (m0_axi_bready_o && m0_axi_rready_o && m1_axi_bready_o && m1_axi_rready_o))
  else $error("%m: rready or bready low out of reset");

  // APB transfers complete in their first access cycle, with pslverr only there
  ApbReadyInAccess :
  assert property (@(posedge clk_i) (!in_reset && apb_psel_i && apb_penable_i) |-> apb_pready_o)
  else $error("%m: APB access phase without pready");

  ApbErrorWithTransfer :
  assert property (@(posedge clk_i) (powered_q && apb_pslverr_o) |->
                   (apb_psel_i && apb_penable_i && apb_pready_o))
  else $error("%m: pslverr outside the completing cycle of a transfer");
  // verilator lint_on SYNCASYNCNET

  // Valid held and payload stable until ready
  `DM_ASSERT_STABLE_HS(M0AwStable, m0_axi_awvalid_o, m0_axi_awready_i, {
                       m0_axi_awid_o, m0_axi_awaddr_o, m0_axi_awlen_o, m0_axi_awsize_o,
                       m0_axi_awburst_o, m0_axi_awcache_o, m0_axi_awprot_o})
  `DM_ASSERT_STABLE_HS(M0WStable, m0_axi_wvalid_o, m0_axi_wready_i, {
                       m0_axi_wdata_o, m0_axi_wstrb_o, m0_axi_wlast_o})
  `DM_ASSERT_STABLE_HS(M0ArStable, m0_axi_arvalid_o, m0_axi_arready_i, {
                       m0_axi_arid_o, m0_axi_araddr_o, m0_axi_arlen_o, m0_axi_arsize_o,
                       m0_axi_arburst_o, m0_axi_arcache_o, m0_axi_arprot_o})
  `DM_ASSERT_STABLE_HS(M1AwStable, m1_axi_awvalid_o, m1_axi_awready_i, {
                       m1_axi_awid_o, m1_axi_awaddr_o, m1_axi_awlen_o, m1_axi_awsize_o,
                       m1_axi_awburst_o, m1_axi_awcache_o, m1_axi_awprot_o})
  `DM_ASSERT_STABLE_HS(M1WStable, m1_axi_wvalid_o, m1_axi_wready_i, {
                       m1_axi_wdata_o, m1_axi_wstrb_o, m1_axi_wlast_o})
  `DM_ASSERT_STABLE_HS(M1ArStable, m1_axi_arvalid_o, m1_axi_arready_i, {
                       m1_axi_arid_o, m1_axi_araddr_o, m1_axi_arlen_o, m1_axi_arsize_o,
                       m1_axi_arburst_o, m1_axi_arcache_o, m1_axi_arprot_o})
  `DM_ASSERT_STABLE_HS(GroupStable, grp_valid_o, grp_ready_i, {
                       grp_tag_o, grp_buffer_o, grp_block_x_o, grp_block_y_o, grp_quad_valid_o,
                       grp_quad_x_o, grp_quad_y_o, grp_coverage_o, grp_b1_o, grp_b2_o, grp_depth_o,
                       grp_index_o, grp_draw_id_o, grp_front_facing_o, grp_may_discard_o,
                       grp_targets_o})

  // Every transaction is one aligned two-beat INCR burst of 32-byte beats
  `DM_ASSERT_IMPL(
      M0AwShape, m0_axi_awvalid_o,
      m0_axi_awlen_o == 8'd1 && m0_axi_awsize_o == 3'd5 && m0_axi_awburst_o == 2'b01 && m0_axi_awaddr_o[5:0] == '0)
  `DM_ASSERT_IMPL(
      M0ArShape, m0_axi_arvalid_o,
      m0_axi_arlen_o == 8'd1 && m0_axi_arsize_o == 3'd5 && m0_axi_arburst_o == 2'b01 && m0_axi_araddr_o[5:0] == '0)
  `DM_ASSERT_IMPL(
      M1AwShape, m1_axi_awvalid_o,
      m1_axi_awlen_o == 8'd1 && m1_axi_awsize_o == 3'd5 && m1_axi_awburst_o == 2'b01 && m1_axi_awaddr_o[5:0] == '0)
  `DM_ASSERT_IMPL(
      M1ArShape, m1_axi_arvalid_o,
      m1_axi_arlen_o == 8'd1 && m1_axi_arsize_o == 3'd5 && m1_axi_arburst_o == 2'b01 && m1_axi_araddr_o[5:0] == '0)

  // A vertex beat holds lane 0 or both lanes
  `DM_ASSERT_IMPL(VertexLanes, vtx_valid_i && vtx_ready_o, vtx_lane_valid_i inside {2'b01, 2'b11})

  // A group carries at least one quad and one to four targets
  `DM_ASSERT_IMPL(GroupShape, grp_valid_o,
                  grp_quad_valid_o != '0 && grp_targets_o >= 3'd1 && grp_targets_o <= 3'd4)

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind dm_tbr dm_tbr_sva u_dm_tbr_sva (.*);
