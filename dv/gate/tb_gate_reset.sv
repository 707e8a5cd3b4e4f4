// Reset from unknown state: every control output of dm_tbr must be known in and after reset

module tb_gate_reset;
  import dm_tbr_pkg::*;

  localparam int unsigned ResetCycles = 16;
  localparam int unsigned SettleCycles = 4;
  localparam int unsigned CheckCycles = 200;

  localparam int unsigned VertexLanesW = VTX_PER_BEAT;
  localparam int unsigned VertexIndexW = VTX_PER_BEAT * VTX_INDEX_W;
  localparam int unsigned VertexWordW = VTX_PER_BEAT * FP32_W;
  localparam int unsigned QuadW = QUADS_PER_GROUP;
  localparam int unsigned QuadPositionW = QUADS_PER_GROUP * 2;
  localparam int unsigned CoverageW = QUADS_PER_GROUP * SAMPLES_PER_QUAD;
  localparam int unsigned PixelWordW = PIXELS_PER_GROUP * FP32_W;
  localparam int unsigned GroupIndexW = 3 * VTX_INDEX_W;
  localparam int unsigned ColorW = PIXELS_PER_GROUP * COLOR_W;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // APB
  logic [APB_ADDR_W-1:0] apb_paddr;
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [APB_DATA_W-1:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic [2:0] apb_pprot;
  logic [APB_DATA_W-1:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;

  // AXI manager ports
  logic [1:0] axi_awvalid;
  logic [1:0][AXI_ID_W-1:0] axi_awid;
  logic [1:0][AXI_ADDR_W-1:0] axi_awaddr;
  logic [1:0][AXI_LEN_W-1:0] axi_awlen;
  logic [1:0][2:0] axi_awsize;
  logic [1:0][1:0] axi_awburst;
  logic [1:0][3:0] axi_awcache;
  logic [1:0][2:0] axi_awprot;
  logic [1:0] axi_wvalid;
  logic [1:0][AXI_DATA_W-1:0] axi_wdata;
  logic [1:0][AXI_STRB_W-1:0] axi_wstrb;
  logic [1:0] axi_wlast;
  logic [1:0] axi_bready;
  logic [1:0] axi_arvalid;
  logic [1:0][AXI_ID_W-1:0] axi_arid;
  logic [1:0][AXI_ADDR_W-1:0] axi_araddr;
  logic [1:0][AXI_LEN_W-1:0] axi_arlen;
  logic [1:0][2:0] axi_arsize;
  logic [1:0][1:0] axi_arburst;
  logic [1:0][3:0] axi_arcache;
  logic [1:0][2:0] axi_arprot;
  logic [1:0] axi_rready;
  logic axi_ready;

  // Vertex, group and return ports
  logic vtx_ready;
  logic grp_valid;
  logic [TAG_W-1:0] grp_tag;
  logic grp_buffer;
  logic [BLOCK_COORD_W-1:0] grp_block_x;
  logic [BLOCK_COORD_W-1:0] grp_block_y;
  logic [QuadW-1:0] grp_quad_valid;
  logic [QuadPositionW-1:0] grp_quad_x;
  logic [QuadPositionW-1:0] grp_quad_y;
  logic [CoverageW-1:0] grp_coverage;
  logic [PixelWordW-1:0] grp_b1;
  logic [PixelWordW-1:0] grp_b2;
  logic [PixelWordW-1:0] grp_depth;
  logic [GroupIndexW-1:0] grp_index;
  logic [DRAW_ID_W-1:0] grp_draw_id;
  logic grp_front_facing;
  logic grp_may_discard;
  logic [TARGET_IDX_W:0] grp_targets;
  logic ret_ready;
  logic irq;

  dm_tbr u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .apb_paddr_i       (apb_paddr),
      .apb_psel_i        (apb_psel),
      .apb_penable_i     (apb_penable),
      .apb_pwrite_i      (apb_pwrite),
      .apb_pwdata_i      (apb_pwdata),
      .apb_pstrb_i       (apb_pstrb),
      .apb_pprot_i       (apb_pprot),
      .apb_prdata_o      (apb_prdata),
      .apb_pready_o      (apb_pready),
      .apb_pslverr_o     (apb_pslverr),
      .m0_axi_awvalid_o  (axi_awvalid[0]),
      .m0_axi_awready_i  (axi_ready),
      .m0_axi_awid_o     (axi_awid[0]),
      .m0_axi_awaddr_o   (axi_awaddr[0]),
      .m0_axi_awlen_o    (axi_awlen[0]),
      .m0_axi_awsize_o   (axi_awsize[0]),
      .m0_axi_awburst_o  (axi_awburst[0]),
      .m0_axi_awcache_o  (axi_awcache[0]),
      .m0_axi_awprot_o   (axi_awprot[0]),
      .m0_axi_wvalid_o   (axi_wvalid[0]),
      .m0_axi_wready_i   (axi_ready),
      .m0_axi_wdata_o    (axi_wdata[0]),
      .m0_axi_wstrb_o    (axi_wstrb[0]),
      .m0_axi_wlast_o    (axi_wlast[0]),
      .m0_axi_bvalid_i   (1'b0),
      .m0_axi_bready_o   (axi_bready[0]),
      .m0_axi_bid_i      ('0),
      .m0_axi_bresp_i    ('0),
      .m0_axi_arvalid_o  (axi_arvalid[0]),
      .m0_axi_arready_i  (axi_ready),
      .m0_axi_arid_o     (axi_arid[0]),
      .m0_axi_araddr_o   (axi_araddr[0]),
      .m0_axi_arlen_o    (axi_arlen[0]),
      .m0_axi_arsize_o   (axi_arsize[0]),
      .m0_axi_arburst_o  (axi_arburst[0]),
      .m0_axi_arcache_o  (axi_arcache[0]),
      .m0_axi_arprot_o   (axi_arprot[0]),
      .m0_axi_rvalid_i   (1'b0),
      .m0_axi_rready_o   (axi_rready[0]),
      .m0_axi_rid_i      ('0),
      .m0_axi_rdata_i    ('0),
      .m0_axi_rresp_i    ('0),
      .m0_axi_rlast_i    (1'b0),
      .m1_axi_awvalid_o  (axi_awvalid[1]),
      .m1_axi_awready_i  (axi_ready),
      .m1_axi_awid_o     (axi_awid[1]),
      .m1_axi_awaddr_o   (axi_awaddr[1]),
      .m1_axi_awlen_o    (axi_awlen[1]),
      .m1_axi_awsize_o   (axi_awsize[1]),
      .m1_axi_awburst_o  (axi_awburst[1]),
      .m1_axi_awcache_o  (axi_awcache[1]),
      .m1_axi_awprot_o   (axi_awprot[1]),
      .m1_axi_wvalid_o   (axi_wvalid[1]),
      .m1_axi_wready_i   (axi_ready),
      .m1_axi_wdata_o    (axi_wdata[1]),
      .m1_axi_wstrb_o    (axi_wstrb[1]),
      .m1_axi_wlast_o    (axi_wlast[1]),
      .m1_axi_bvalid_i   (1'b0),
      .m1_axi_bready_o   (axi_bready[1]),
      .m1_axi_bid_i      ('0),
      .m1_axi_bresp_i    ('0),
      .m1_axi_arvalid_o  (axi_arvalid[1]),
      .m1_axi_arready_i  (axi_ready),
      .m1_axi_arid_o     (axi_arid[1]),
      .m1_axi_araddr_o   (axi_araddr[1]),
      .m1_axi_arlen_o    (axi_arlen[1]),
      .m1_axi_arsize_o   (axi_arsize[1]),
      .m1_axi_arburst_o  (axi_arburst[1]),
      .m1_axi_arcache_o  (axi_arcache[1]),
      .m1_axi_arprot_o   (axi_arprot[1]),
      .m1_axi_rvalid_i   (1'b0),
      .m1_axi_rready_o   (axi_rready[1]),
      .m1_axi_rid_i      ('0),
      .m1_axi_rdata_i    ('0),
      .m1_axi_rresp_i    ('0),
      .m1_axi_rlast_i    (1'b0),
      .vtx_valid_i       (1'b0),
      .vtx_ready_o       (vtx_ready),
      .vtx_lane_valid_i  (VertexLanesW'(0)),
      .vtx_index_i       (VertexIndexW'(0)),
      .vtx_x_i           (VertexWordW'(0)),
      .vtx_y_i           (VertexWordW'(0)),
      .vtx_z_i           (VertexWordW'(0)),
      .vtx_w_i           (VertexWordW'(0)),
      .grp_valid_o       (grp_valid),
      .grp_ready_i       (1'b1),
      .grp_tag_o         (grp_tag),
      .grp_buffer_o      (grp_buffer),
      .grp_block_x_o     (grp_block_x),
      .grp_block_y_o     (grp_block_y),
      .grp_quad_valid_o  (grp_quad_valid),
      .grp_quad_x_o      (grp_quad_x),
      .grp_quad_y_o      (grp_quad_y),
      .grp_coverage_o    (grp_coverage),
      .grp_b1_o          (grp_b1),
      .grp_b2_o          (grp_b2),
      .grp_depth_o       (grp_depth),
      .grp_index_o       (grp_index),
      .grp_draw_id_o     (grp_draw_id),
      .grp_front_facing_o(grp_front_facing),
      .grp_may_discard_o (grp_may_discard),
      .grp_targets_o     (grp_targets),
      .ret_valid_i       (1'b0),
      .ret_ready_o       (ret_ready),
      .ret_tag_i         (TAG_W'(0)),
      .ret_target_i      (TARGET_IDX_W'(0)),
      .ret_color_i       (ColorW'(0)),
      .ret_discard_i     (PIXELS_PER_GROUP'(0)),
      .irq_o             (irq)
  );

  // Control outputs
  logic [15:0] control;
  assign control = {
    apb_pready,
    apb_pslverr,
    axi_awvalid,
    axi_wvalid,
    axi_bready,
    axi_arvalid,
    axi_rready,
    vtx_ready,
    grp_valid,
    ret_ready,
    irq
  };

  task automatic expect_known(input string phase, input int unsigned cycle);
    if ($isunknown(control)) begin
      $error("%s, cycle %0d: control outputs unknown (apb ready %b slverr %b, aw %b w %b b %b ar %b r %b, vtx ready %b, grp valid %b, ret ready %b, irq %b)",
             phase, cycle, apb_pready, apb_pslverr, axi_awvalid, axi_wvalid, axi_bready, axi_arvalid,
             axi_rready, vtx_ready, grp_valid, ret_ready, irq);
    end
  endtask

  initial begin
    rst_n = 1'b0;
    apb_paddr = '0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    apb_pprot = '0;
    axi_ready = 1'b1;

    // Outputs are checked from the second clock of reset, once the synchronizer has asserted
    repeat (2) @(negedge clk);
    for (int unsigned cycle = 2; cycle < ResetCycles; cycle++) begin
      expect_known("in reset", cycle);
      @(negedge clk);
    end
    rst_n = 1'b1;

    // Idle inputs after release, with every AXI channel ready
    for (int unsigned cycle = 0; cycle < SettleCycles + CheckCycles; cycle++) begin
      @(negedge clk);
      expect_known("after reset", cycle);
    end

    $display("gate reset check done after %0d cycles", ResetCycles + SettleCycles + CheckCycles);
    $finish;
  end

endmodule
