// Dormouse-TBR top level: front end, back end, memory switch and registers.

`include "dm_assert.svh"

module dm_tbr
  import dm_tbr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4 register slave
    input  logic [APB_ADDR_W-1:0] apb_paddr_i,
    input  logic                  apb_psel_i,
    input  logic                  apb_penable_i,
    input  logic                  apb_pwrite_i,
    input  logic [APB_DATA_W-1:0] apb_pwdata_i,
    input  logic [           3:0] apb_pstrb_i,
    input  logic [           2:0] apb_pprot_i,
    output logic [APB_DATA_W-1:0] apb_prdata_o,
    output logic                  apb_pready_o,
    output logic                  apb_pslverr_o,

    // AXI4 manager port 0
    output logic                  m0_axi_awvalid_o,
    input  logic                  m0_axi_awready_i,
    output logic [  AXI_ID_W-1:0] m0_axi_awid_o,
    output logic [AXI_ADDR_W-1:0] m0_axi_awaddr_o,
    output logic [ AXI_LEN_W-1:0] m0_axi_awlen_o,
    output logic [           2:0] m0_axi_awsize_o,
    output logic [           1:0] m0_axi_awburst_o,
    output logic [           3:0] m0_axi_awcache_o,
    output logic [           2:0] m0_axi_awprot_o,
    output logic                  m0_axi_wvalid_o,
    input  logic                  m0_axi_wready_i,
    output logic [AXI_DATA_W-1:0] m0_axi_wdata_o,
    output logic [AXI_STRB_W-1:0] m0_axi_wstrb_o,
    output logic                  m0_axi_wlast_o,
    input  logic                  m0_axi_bvalid_i,
    output logic                  m0_axi_bready_o,
    input  logic [  AXI_ID_W-1:0] m0_axi_bid_i,
    input  logic [           1:0] m0_axi_bresp_i,
    output logic                  m0_axi_arvalid_o,
    input  logic                  m0_axi_arready_i,
    output logic [  AXI_ID_W-1:0] m0_axi_arid_o,
    output logic [AXI_ADDR_W-1:0] m0_axi_araddr_o,
    output logic [ AXI_LEN_W-1:0] m0_axi_arlen_o,
    output logic [           2:0] m0_axi_arsize_o,
    output logic [           1:0] m0_axi_arburst_o,
    output logic [           3:0] m0_axi_arcache_o,
    output logic [           2:0] m0_axi_arprot_o,
    input  logic                  m0_axi_rvalid_i,
    output logic                  m0_axi_rready_o,
    input  logic [  AXI_ID_W-1:0] m0_axi_rid_i,
    input  logic [AXI_DATA_W-1:0] m0_axi_rdata_i,
    input  logic [           1:0] m0_axi_rresp_i,
    input  logic                  m0_axi_rlast_i,

    // AXI4 manager port 1
    output logic                  m1_axi_awvalid_o,
    input  logic                  m1_axi_awready_i,
    output logic [  AXI_ID_W-1:0] m1_axi_awid_o,
    output logic [AXI_ADDR_W-1:0] m1_axi_awaddr_o,
    output logic [ AXI_LEN_W-1:0] m1_axi_awlen_o,
    output logic [           2:0] m1_axi_awsize_o,
    output logic [           1:0] m1_axi_awburst_o,
    output logic [           3:0] m1_axi_awcache_o,
    output logic [           2:0] m1_axi_awprot_o,
    output logic                  m1_axi_wvalid_o,
    input  logic                  m1_axi_wready_i,
    output logic [AXI_DATA_W-1:0] m1_axi_wdata_o,
    output logic [AXI_STRB_W-1:0] m1_axi_wstrb_o,
    output logic                  m1_axi_wlast_o,
    input  logic                  m1_axi_bvalid_i,
    output logic                  m1_axi_bready_o,
    input  logic [  AXI_ID_W-1:0] m1_axi_bid_i,
    input  logic [           1:0] m1_axi_bresp_i,
    output logic                  m1_axi_arvalid_o,
    input  logic                  m1_axi_arready_i,
    output logic [  AXI_ID_W-1:0] m1_axi_arid_o,
    output logic [AXI_ADDR_W-1:0] m1_axi_araddr_o,
    output logic [ AXI_LEN_W-1:0] m1_axi_arlen_o,
    output logic [           2:0] m1_axi_arsize_o,
    output logic [           1:0] m1_axi_arburst_o,
    output logic [           3:0] m1_axi_arcache_o,
    output logic [           2:0] m1_axi_arprot_o,
    input  logic                  m1_axi_rvalid_i,
    output logic                  m1_axi_rready_o,
    input  logic [  AXI_ID_W-1:0] m1_axi_rid_i,
    input  logic [AXI_DATA_W-1:0] m1_axi_rdata_i,
    input  logic [           1:0] m1_axi_rresp_i,
    input  logic                  m1_axi_rlast_i,

    // Post-transform vertices, up to two per beat, lane 0 first
    input  logic                                     vtx_valid_i,
    output logic                                     vtx_ready_o,
    input  logic [VTX_PER_BEAT-1:0]                  vtx_lane_valid_i,
    input  logic [VTX_PER_BEAT-1:0][VTX_INDEX_W-1:0] vtx_index_i,
    input  logic [VTX_PER_BEAT-1:0][     FP32_W-1:0] vtx_x_i,
    input  logic [VTX_PER_BEAT-1:0][     FP32_W-1:0] vtx_y_i,
    input  logic [VTX_PER_BEAT-1:0][     FP32_W-1:0] vtx_z_i,
    input  logic [VTX_PER_BEAT-1:0][     FP32_W-1:0] vtx_w_i,

    // Groups of up to four quads to the fragment shader
    output logic                                              grp_valid_o,
    input  logic                                              grp_ready_i,
    output logic [           TAG_W-1:0]                       grp_tag_o,
    output logic                                              grp_buffer_o,
    output logic [   BLOCK_COORD_W-1:0]                       grp_block_x_o,
    output logic [   BLOCK_COORD_W-1:0]                       grp_block_y_o,
    output logic [ QUADS_PER_GROUP-1:0]                       grp_quad_valid_o,
    output logic [ QUADS_PER_GROUP-1:0][                 1:0] grp_quad_x_o,
    output logic [ QUADS_PER_GROUP-1:0][                 1:0] grp_quad_y_o,
    output logic [ QUADS_PER_GROUP-1:0][SAMPLES_PER_QUAD-1:0] grp_coverage_o,
    output logic [PIXELS_PER_GROUP-1:0][          FP32_W-1:0] grp_b1_o,
    output logic [PIXELS_PER_GROUP-1:0][          FP32_W-1:0] grp_b2_o,
    output logic [PIXELS_PER_GROUP-1:0][          FP32_W-1:0] grp_depth_o,
    output logic [                 2:0][     VTX_INDEX_W-1:0] grp_index_o,
    output logic [       DRAW_ID_W-1:0]                       grp_draw_id_o,
    output logic                                              grp_front_facing_o,
    output logic                                              grp_may_discard_o,
    output logic [      TARGET_IDX_W:0]                       grp_targets_o,

    // Shaded colours back from the fragment shader, one beat per render target
    input  logic                                     ret_valid_i,
    output logic                                     ret_ready_o,
    input  logic [           TAG_W-1:0]              ret_tag_i,
    input  logic [    TARGET_IDX_W-1:0]              ret_target_i,
    input  logic [PIXELS_PER_GROUP-1:0][COLOR_W-1:0] ret_color_i,
    input  logic [PIXELS_PER_GROUP-1:0]              ret_discard_i,

    output logic irq_o
);

  // Reset
  logic rst_n;

  dm_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Registers and status
  reg_cfg_t reg_cfg;
  logic [RING_OFFSET_W-1:0] cmd_rptr;
  busy_t busy;
  logic busy_cmd;
  logic busy_pa;
  logic busy_setup;
  logic busy_binner;
  logic busy_list_writer;
  logic busy_sched;
  logic busy_fetch;
  logic busy_raster;
  logic busy_depth;
  logic busy_interp;
  logic busy_scoreboard;
  logic busy_blend;
  logic busy_resolve;
  logic busy_switch;

  // Errors and events
  logic cmd_error_valid;
  cmd_error_t cmd_error;
  logic cfg_error_valid;
  cfg_error_e cfg_error;
  logic axi_error_valid;
  axi_error_t axi_error;
  logic ptr_error_valid;
  axi_error_t ptr_error;
  logic tag_error_valid;
  logic [TAG_W-1:0] tag_error;
  logic partial;
  logic partial_irq;
  logic ring_error;
  logic pass_done;
  logic pass_started;
  pa_stat_t pa_stat;
  logic tri_binned;
  logic [2:0] bin_hits;
  logic tile_started;
  logic group_issued;

  // Memory clients
  logic cmd_rd_req_valid;
  logic cmd_rd_req_ready;
  mem_rd_req_t cmd_rd_req;
  logic cmd_rd_rsp_valid;
  mem_rd_rsp_t cmd_rd_rsp;
  logic list_wr_req_valid;
  logic list_wr_req_ready;
  mem_wr_req_t list_wr_req;
  logic list_wr_rsp_valid;
  mem_wr_rsp_t list_wr_rsp;
  logic fetch_rd_req_valid;
  logic fetch_rd_req_ready;
  mem_rd_req_t fetch_rd_req;
  logic [AXI_PORTS-1:0] fetch_rd_rsp_valid;
  mem_rd_rsp_t [AXI_PORTS-1:0] fetch_rd_rsp;
  logic load_rd_req_valid;
  logic load_rd_req_ready;
  mem_rd_req_t load_rd_req;
  logic load_rd_rsp_valid;
  mem_rd_rsp_t load_rd_rsp;
  logic store_wr_req_valid;
  logic store_wr_req_ready;
  mem_wr_req_t store_wr_req;
  logic store_wr_rsp_valid;
  mem_wr_rsp_t store_wr_rsp;

  // AXI ports
  logic [AXI_PORTS-1:0] axi_aw_valid;
  logic [AXI_PORTS-1:0] axi_aw_ready;
  axi_ax_t [AXI_PORTS-1:0] axi_aw;
  logic [AXI_PORTS-1:0] axi_w_valid;
  logic [AXI_PORTS-1:0] axi_w_ready;
  axi_w_t [AXI_PORTS-1:0] axi_w;
  logic [AXI_PORTS-1:0] axi_b_valid;
  logic [AXI_PORTS-1:0] axi_b_ready;
  axi_b_t [AXI_PORTS-1:0] axi_b;
  logic [AXI_PORTS-1:0] axi_ar_valid;
  logic [AXI_PORTS-1:0] axi_ar_ready;
  axi_ax_t [AXI_PORTS-1:0] axi_ar;
  logic [AXI_PORTS-1:0] axi_r_valid;
  logic [AXI_PORTS-1:0] axi_r_ready;
  axi_r_t [AXI_PORTS-1:0] axi_r;

  // Front end
  logic pa_cmd_valid;
  logic pa_cmd_ready;
  pa_cmd_t pa_cmd;
  logic pass_valid;
  logic pass_ready;
  pass_state_t pass;
  logic state_valid;
  logic state_ready;
  be_state_t state;
  vertex_t [VTX_PER_BEAT-1:0] vtx;
  logic pa_tri_valid;
  logic pa_tri_ready;
  pa_tri_t pa_tri;
  logic setup_valid;
  logic setup_ready;
  setup_tri_t setup_tri;
  logic bin_valid;
  logic bin_ready;
  bin_beat_t bin_beat;
  logic job_valid;
  logic job_ready;
  job_t job;
  logic job_reads_done;

  // Back end
  logic hdr_req_valid;
  logic hdr_req_ready;
  mem_rd_req_t hdr_req;
  logic hdr_rsp_valid;
  mem_rd_rsp_t hdr_rsp;
  logic tile_valid;
  logic tile_ready;
  tile_t tile;
  logic tcmd_valid;
  logic tcmd_ready;
  tile_cmd_t tcmd;
  job_t [1:0] job_table;
  logic [NUM_TILE_SLOTS-1:0] slot_free;
  logic [NUM_TILE_SLOTS-1:0] tile_loaded;
  logic job_stored;
  logic job_stored_slot;
  logic prim_valid;
  logic prim_ready;
  bk_prim_t prim;
  logic raster_valid;
  logic raster_ready;
  group_t raster_group;
  logic tag_avail;
  logic [TAG_W-1:0] tag_next;
  logic [HOLD_SLOT_W:0] slots_free;
  logic tag_take;
  logic [TARGET_IDX_W:0] tag_take_targets;
  logic tag_free_valid;
  tag_free_t tag_free;
  logic issue_valid;
  group_t issue_group;
  logic early_valid;
  logic early_ready;
  group_t early_group;
  // The group port shows part of the group; the rest only feeds the interpolator's pipeline
  /* verilator lint_off UNUSEDSIGNAL */
  group_t out_group;
  /* verilator lint_on UNUSEDSIGNAL */
  pixel_attr_t [PIXELS_PER_GROUP-1:0] out_attr;
  logic retire_valid;
  logic retire_ready;
  retire_t retire;
  logic blend_valid;
  logic blend_ready;
  retire_t blend_beat;
  logic commit_valid;
  block_commit_t commit;
  logic [NUM_TILE_BUFFERS-1:0][BLOCKS_PER_TILE_MAX-1:0] block_busy;
  logic [NUM_TILE_SLOTS-1:0] tile_issued;
  logic [NUM_TILE_SLOTS-1:0] tile_issued_clear;
  shaded_t ret;

  // Tile buffer ports
  logic [TB_BANKS-1:0] dp_rd_valid;
  tb_rd_req_t [TB_BANKS-1:0] dp_rd;
  logic [TB_BANKS-1:0][TB_WORD_W-1:0] dp_rd_data;
  logic [TB_BANKS-1:0] dp_wr_valid;
  tb_wr_req_t [TB_BANKS-1:0] dp_wr;
  logic [TB_BANKS-1:0] bl_rd_valid;
  tb_rd_req_t [TB_BANKS-1:0] bl_rd;
  logic [TB_BANKS-1:0][TB_WORD_W-1:0] bl_rd_data;
  logic [TB_BANKS-1:0] bl_wr_valid;
  tb_wr_req_t [TB_BANKS-1:0] bl_wr;
  logic [TB_BANKS-1:0] rs_crd_valid;
  logic [TB_BANKS-1:0] rs_crd_gnt;
  tb_rd_req_t [TB_BANKS-1:0] rs_crd;
  logic [TB_BANKS-1:0][TB_WORD_W-1:0] rs_crd_data;
  logic [TB_BANKS-1:0] rs_cwr_valid;
  logic [TB_BANKS-1:0] rs_cwr_gnt;
  tb_wr_req_t [TB_BANKS-1:0] rs_cwr;
  logic [TB_BANKS-1:0] rs_drd_valid;
  logic [TB_BANKS-1:0] rs_drd_gnt;
  tb_rd_req_t [TB_BANKS-1:0] rs_drd;
  logic [TB_BANKS-1:0][TB_WORD_W-1:0] rs_drd_data;
  logic [TB_BANKS-1:0] rs_dwr_valid;
  logic [TB_BANKS-1:0] rs_dwr_gnt;
  tb_wr_req_t [TB_BANKS-1:0] rs_dwr;
  logic clear_set_valid;
  logic [SLOT_W-1:0] clear_set_slot;
  logic [MAX_TARGETS:0] clear_set_mask;
  logic clear_mark_valid;
  logic [SLOT_W-1:0] clear_mark_slot;
  logic [BLOCKS_PER_TILE_MAX-1:0] clear_mark_blocks;
  logic [NUM_TILE_BUFFERS-1:0][BLOCKS_PER_TILE_MAX-1:0] block_ready;
  logic [NUM_TILE_SLOTS-1:0] slot_gen_q;
  tb_clear_t clear_set;

  // Status gathering
  assign busy.cmd = busy_cmd;
  assign busy.front = busy_pa | busy_setup | busy_binner;
  assign busy.list_writer = busy_list_writer;
  assign busy.back = busy_sched | busy_fetch | busy_raster | busy_depth | busy_interp
                   | busy_blend | busy_resolve;
  assign busy.shader = busy_scoreboard;
  assign busy.memory = busy_switch;

  dm_regs u_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .paddr_i          (apb_paddr_i),
      .psel_i           (apb_psel_i),
      .penable_i        (apb_penable_i),
      .pwrite_i         (apb_pwrite_i),
      .pwdata_i         (apb_pwdata_i),
      .pstrb_i          (apb_pstrb_i),
      .pprot_i          (apb_pprot_i),
      .prdata_o         (apb_prdata_o),
      .pready_o         (apb_pready_o),
      .pslverr_o        (apb_pslverr_o),
      .cfg_o            (reg_cfg),
      .cmd_rptr_i       (cmd_rptr),
      .busy_i           (busy),
      .cmd_error_valid_i(cmd_error_valid),
      .cmd_error_i      (cmd_error),
      .cfg_error_valid_i(cfg_error_valid),
      .cfg_error_i      (cfg_error),
      .axi_error_valid_i(axi_error_valid),
      .axi_error_i      (axi_error),
      .ptr_error_valid_i(ptr_error_valid),
      .ptr_error_i      (ptr_error),
      .tag_error_valid_i(tag_error_valid),
      .tag_error_i      (tag_error),
      .partial_i        (partial),
      .partial_irq_i    (partial_irq),
      .ring_error_i     (ring_error),
      .pass_started_i   (pass_started),
      .pass_done_i      (pass_done),
      .pa_stat_i        (pa_stat),
      .tri_binned_i     (tri_binned),
      .bin_hits_i       (bin_hits),
      .tile_started_i   (tile_started),
      .group_issued_i   (group_issued),
      .irq_o            (irq_o)
  );

  // Front end
  dm_cmd u_cmd (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .cfg_i            (reg_cfg),
      .rptr_o           (cmd_rptr),
      .rd_req_valid_o   (cmd_rd_req_valid),
      .rd_req_ready_i   (cmd_rd_req_ready),
      .rd_req_o         (cmd_rd_req),
      .rd_rsp_valid_i   (cmd_rd_rsp_valid),
      .rd_rsp_i         (cmd_rd_rsp),
      .pa_valid_o       (pa_cmd_valid),
      .pa_ready_i       (pa_cmd_ready),
      .pa_o             (pa_cmd),
      .pass_valid_o     (pass_valid),
      .pass_ready_i     (pass_ready),
      .pass_o           (pass),
      .state_valid_o    (state_valid),
      .state_ready_i    (state_ready),
      .state_o          (state),
      .cmd_error_valid_o(cmd_error_valid),
      .cmd_error_o      (cmd_error),
      .cfg_error_valid_o(cfg_error_valid),
      .cfg_error_o      (cfg_error),
      .pass_started_o   (pass_started),
      .busy_o           (busy_cmd)
  );

  for (genvar lane = 0; lane < VTX_PER_BEAT; lane++) begin : g_vtx
    assign vtx[lane].index = vtx_index_i[lane];
    assign vtx[lane].x = vtx_x_i[lane];
    assign vtx[lane].y = vtx_y_i[lane];
    assign vtx[lane].z = vtx_z_i[lane];
    assign vtx[lane].w = vtx_w_i[lane];
  end

  dm_pa u_pa (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .cmd_valid_i     (pa_cmd_valid),
      .cmd_ready_o     (pa_cmd_ready),
      .cmd_i           (pa_cmd),
      .vtx_valid_i     (vtx_valid_i),
      .vtx_ready_o     (vtx_ready_o),
      .vtx_lane_valid_i(vtx_lane_valid_i),
      .vtx_i           (vtx),
      .tri_valid_o     (pa_tri_valid),
      .tri_ready_i     (pa_tri_ready),
      .tri_o           (pa_tri),
      .stat_o          (pa_stat),
      .busy_o          (busy_pa)
  );

  dm_setup u_setup (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .tri_valid_i(pa_tri_valid),
      .tri_ready_o(pa_tri_ready),
      .tri_i      (pa_tri),
      .out_valid_o(setup_valid),
      .out_ready_i(setup_ready),
      .out_o      (setup_tri),
      .busy_o     (busy_setup)
  );

  dm_binner u_binner (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .in_valid_i  (setup_valid),
      .in_ready_o  (setup_ready),
      .in_i        (setup_tri),
      .out_valid_o (bin_valid),
      .out_ready_i (bin_ready),
      .out_o       (bin_beat),
      .bin_hits_o  (bin_hits),
      .tri_binned_o(tri_binned),
      .busy_o      (busy_binner)
  );

  dm_list_writer u_list_writer (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .beat_valid_i    (bin_valid),
      .beat_ready_o    (bin_ready),
      .beat_i          (bin_beat),
      .pass_valid_i    (pass_valid),
      .pass_ready_o    (pass_ready),
      .pass_i          (pass),
      .state_valid_i   (state_valid),
      .state_ready_o   (state_ready),
      .state_i         (state),
      .wr_req_valid_o  (list_wr_req_valid),
      .wr_req_ready_i  (list_wr_req_ready),
      .wr_req_o        (list_wr_req),
      .wr_rsp_valid_i  (list_wr_rsp_valid),
      .wr_rsp_i        (list_wr_rsp),
      .job_valid_o     (job_valid),
      .job_ready_i     (job_ready),
      .job_o           (job),
      .job_reads_done_i(job_reads_done),
      .partial_o       (partial),
      .partial_irq_o   (partial_irq),
      .ring_error_o    (ring_error),
      .busy_o          (busy_list_writer)
  );

  // Back end
  dm_tile_sched u_tile_sched (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .job_valid_i      (job_valid),
      .job_ready_o      (job_ready),
      .job_i            (job),
      .hdr_req_valid_o  (hdr_req_valid),
      .hdr_req_ready_i  (hdr_req_ready),
      .hdr_req_o        (hdr_req),
      .hdr_rsp_valid_i  (hdr_rsp_valid),
      .hdr_rsp_i        (hdr_rsp),
      .tile_valid_o     (tile_valid),
      .tile_ready_i     (tile_ready),
      .tile_o           (tile),
      .tcmd_valid_o     (tcmd_valid),
      .tcmd_ready_i     (tcmd_ready),
      .tcmd_o           (tcmd),
      .job_table_o      (job_table),
      .job_stored_i     (job_stored),
      .job_stored_slot_i(job_stored_slot),
      .tile_started_o   (tile_started),
      .pass_done_o      (pass_done),
      .busy_o           (busy_sched)
  );

  dm_tile_fetch u_tile_fetch (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .tile_valid_i     (tile_valid),
      .tile_ready_o     (tile_ready),
      .tile_i           (tile),
      .job_table_i      (job_table),
      .hdr_req_valid_i  (hdr_req_valid),
      .hdr_req_ready_o  (hdr_req_ready),
      .hdr_req_i        (hdr_req),
      .hdr_rsp_valid_o  (hdr_rsp_valid),
      .hdr_rsp_o        (hdr_rsp),
      .rd_req_valid_o   (fetch_rd_req_valid),
      .rd_req_ready_i   (fetch_rd_req_ready),
      .rd_req_o         (fetch_rd_req),
      .rd_rsp_valid_i   (fetch_rd_rsp_valid),
      .rd_rsp_i         (fetch_rd_rsp),
      .prim_valid_o     (prim_valid),
      .prim_ready_i     (prim_ready),
      .prim_o           (prim),
      .job_reads_done_o (job_reads_done),
      .ptr_error_valid_o(ptr_error_valid),
      .ptr_error_o      (ptr_error),
      .busy_o           (busy_fetch)
  );

  dm_raster u_raster (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .prim_valid_i (prim_valid),
      .prim_ready_o (prim_ready),
      .prim_i       (prim),
      .tile_loaded_i(tile_loaded),
      .grp_valid_o  (raster_valid),
      .grp_ready_i  (raster_ready),
      .grp_o        (raster_group),
      .busy_o       (busy_raster)
  );

  // A tile may start while the previous tile of its slot is still being stored, and no group
  // waits here for its block. A group that tests depth or stencil in a block that the resolve unit
  // has not yet reported read out, cleared and loaded for the group's own tile is sent on late, so
  // that it first reads the block in its late test after retire, and the scoreboard holds every
  // such group until the report. A tile may start one tile ahead of its slot's hand-over, so the
  // report counts only once the slot's last loaded tile is the group's own. Each slot's
  // generation flips with each tile_loaded pulse, and a group's generation with each marker of its
  // slot that has passed here. The slot's generation flips two clocks after the pulse, so a group
  // of a tile that started ahead passes no earlier after the pulse than a group of a tile that
  // waited for it, whose first group leaves the rasterizer two clocks after the pulse.
  logic [NUM_TILE_SLOTS-1:0] tile_loaded_q;
  logic [NUM_TILE_SLOTS-1:0] gate_gen_q;
  logic   raster_gen;
  logic   raster_tests_depth;
  logic   raster_unready;
  logic   raster_late;
  logic   raster_late_q;
  group_t depth_group;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      tile_loaded_q <= '0;
      slot_gen_q <= '1;
      gate_gen_q <= '0;
    end else begin
      tile_loaded_q <= tile_loaded;
      slot_gen_q <= slot_gen_q ^ tile_loaded_q;
      if (raster_valid && raster_ready && raster_group.tile_last) begin
        gate_gen_q[raster_group.slot] <= !gate_gen_q[raster_group.slot];
      end
    end
  end

  assign raster_gen = gate_gen_q[raster_group.slot];
  assign raster_tests_depth = raster_group.state.depth_test || raster_group.state.stencil_enable;
  assign raster_unready = !raster_group.tile_last
      && !(block_ready[raster_group.slot[0]][raster_group.block_in_tile]
           && slot_gen_q[raster_group.slot] == raster_gen);

  // The block may become ready while the group waits at the depth unit's input, so its late bit
  // is kept until the group is taken, as the handshake needs the group to stay unchanged
  assign raster_late = raster_tests_depth && (raster_unready || raster_late_q);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      raster_late_q <= 1'b0;
    end else begin
      raster_late_q <= raster_valid && !raster_ready && raster_late;
    end
  end

  always_comb begin
    depth_group = raster_group;
    depth_group.late = raster_late;
  end

  dm_depth u_depth (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .grp_valid_i        (raster_valid),
      .grp_ready_o        (raster_ready),
      .grp_i              (depth_group),
      .tag_avail_i        (tag_avail),
      .tag_i              (tag_next),
      .slots_free_i       (slots_free),
      .tag_take_o         (tag_take),
      .tag_take_targets_o (tag_take_targets),
      .tag_free_valid_o   (tag_free_valid),
      .tag_free_o         (tag_free),
      .issue_valid_o      (issue_valid),
      .issue_o            (issue_group),
      .out_valid_o        (early_valid),
      .out_ready_i        (early_ready),
      .out_o              (early_group),
      .late_valid_i       (retire_valid),
      .late_ready_o       (retire_ready),
      .late_i             (retire),
      .blend_valid_o      (blend_valid),
      .blend_ready_i      (blend_ready),
      .blend_o            (blend_beat),
      .tb_rd_valid_o      (dp_rd_valid),
      .tb_rd_o            (dp_rd),
      .tb_rd_data_i       (dp_rd_data),
      .tb_wr_valid_o      (dp_wr_valid),
      .tb_wr_o            (dp_wr),
      .clear_set_valid_i  (clear_set_valid),
      .clear_set_slot_i   (clear_set_slot),
      .clear_set_layout_i (clear_set.layout),
      .clear_set_later_i  (clear_set.later_blocks),
      .clear_mark_valid_i (clear_mark_valid),
      .clear_mark_slot_i  (clear_mark_slot),
      .clear_mark_blocks_i(clear_mark_blocks),
      .busy_o             (busy_depth)
  );

  dm_interp u_interp (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .in_valid_i (early_valid),
      .in_ready_o (early_ready),
      .in_i       (early_group),
      .out_valid_o(grp_valid_o),
      .out_ready_i(grp_ready_i),
      .out_o      (out_group),
      .attr_o     (out_attr),
      .busy_o     (busy_interp)
  );

  // Group port fields
  assign grp_tag_o = out_group.tag;
  assign grp_buffer_o = out_group.slot[0];
  assign grp_block_x_o = out_group.block_x;
  assign grp_block_y_o = out_group.block_y;
  assign grp_index_o = out_group.index;
  assign grp_draw_id_o = out_group.state.draw_id;
  assign grp_front_facing_o = out_group.front_facing;
  assign grp_may_discard_o = out_group.state.may_discard;
  assign grp_targets_o = out_group.targets;
  for (genvar q = 0; q < QUADS_PER_GROUP; q++) begin : g_quad
    assign grp_quad_valid_o[q] = out_group.quad[q].valid;
    assign grp_quad_x_o[q] = out_group.quad[q].qx;
    assign grp_quad_y_o[q] = out_group.quad[q].qy;
    assign grp_coverage_o[q] = out_group.quad[q].coverage;
  end
  for (genvar p = 0; p < PIXELS_PER_GROUP; p++) begin : g_pixel
    assign grp_b1_o[p] = out_attr[p].b1;
    assign grp_b2_o[p] = out_attr[p].b2;
    assign grp_depth_o[p] = out_attr[p].depth;
  end

  assign ret.tag = ret_tag_i;
  assign ret.target = ret_target_i;
  assign ret.color = ret_color_i;
  assign ret.discard = ret_discard_i;

  dm_scoreboard u_scoreboard (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .tag_avail_o        (tag_avail),
      .tag_o              (tag_next),
      .slots_free_o       (slots_free),
      .tag_take_i         (tag_take),
      .tag_take_targets_i (tag_take_targets),
      .tag_free_valid_i   (tag_free_valid),
      .tag_free_i         (tag_free),
      .issue_valid_i      (issue_valid),
      .issue_i            (issue_group),
      .ret_valid_i        (ret_valid_i),
      .ret_ready_o        (ret_ready_o),
      .ret_i              (ret),
      .retire_valid_o     (retire_valid),
      .retire_ready_i     (retire_ready),
      .retire_o           (retire),
      .commit_valid_i     (commit_valid),
      .commit_i           (commit),
      .block_busy_o       (block_busy),
      .block_ready_i      (block_ready),
      .slot_gen_i         (slot_gen_q),
      .tile_issued_o      (tile_issued),
      .tile_issued_clear_i(tile_issued_clear),
      .tag_error_valid_o  (tag_error_valid),
      .tag_error_o        (tag_error),
      .group_issued_o     (group_issued),
      .busy_o             (busy_scoreboard)
  );

  dm_blend u_blend (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .in_valid_i    (blend_valid),
      .in_ready_o    (blend_ready),
      .in_i          (blend_beat),
      .tb_rd_valid_o (bl_rd_valid),
      .tb_rd_o       (bl_rd),
      .tb_rd_data_i  (bl_rd_data),
      .tb_wr_valid_o (bl_wr_valid),
      .tb_wr_o       (bl_wr),
      .commit_valid_o(commit_valid),
      .commit_o      (commit),
      .busy_o        (busy_blend)
  );

  dm_tile_buffer u_tile_buffer (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .dp_rd_valid_i     (dp_rd_valid),
      .dp_rd_i           (dp_rd),
      .dp_rd_data_o      (dp_rd_data),
      .dp_wr_valid_i     (dp_wr_valid),
      .dp_wr_i           (dp_wr),
      .bl_rd_valid_i     (bl_rd_valid),
      .bl_rd_i           (bl_rd),
      .bl_rd_data_o      (bl_rd_data),
      .bl_wr_valid_i     (bl_wr_valid),
      .bl_wr_i           (bl_wr),
      .rs_crd_valid_i    (rs_crd_valid),
      .rs_crd_gnt_o      (rs_crd_gnt),
      .rs_crd_i          (rs_crd),
      .rs_crd_data_o     (rs_crd_data),
      .rs_cwr_valid_i    (rs_cwr_valid),
      .rs_cwr_gnt_o      (rs_cwr_gnt),
      .rs_cwr_i          (rs_cwr),
      .rs_drd_valid_i    (rs_drd_valid),
      .rs_drd_gnt_o      (rs_drd_gnt),
      .rs_drd_i          (rs_drd),
      .rs_drd_data_o     (rs_drd_data),
      .rs_dwr_valid_i    (rs_dwr_valid),
      .rs_dwr_gnt_o      (rs_dwr_gnt),
      .rs_dwr_i          (rs_dwr),
      .clear_set_valid_i (clear_set_valid),
      .clear_set_slot_i  (clear_set_slot),
      .clear_set_mask_i  (clear_set_mask),
      .clear_set_i       (clear_set),
      .clear_mark_valid_i (clear_mark_valid),
      .clear_mark_slot_i  (clear_mark_slot),
      .clear_mark_blocks_i(clear_mark_blocks)
  );

  dm_resolve u_resolve (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .tcmd_valid_i       (tcmd_valid),
      .tcmd_ready_o       (tcmd_ready),
      .tcmd_i             (tcmd),
      .job_table_i        (job_table),
      .block_busy_i       (block_busy),
      .tile_issued_i      (tile_issued),
      .tile_issued_clear_o(tile_issued_clear),
      .gate_wait_i        (raster_valid && raster_unready),
      .gate_buffer_i      (raster_group.slot[0]),
      .gate_pair_i        (raster_group.block_in_tile[BLOCK_IN_TILE_W-1:1]),
      .crd_valid_o        (rs_crd_valid),
      .crd_gnt_i          (rs_crd_gnt),
      .crd_o              (rs_crd),
      .crd_data_i         (rs_crd_data),
      .cwr_valid_o        (rs_cwr_valid),
      .cwr_gnt_i          (rs_cwr_gnt),
      .cwr_o              (rs_cwr),
      .drd_valid_o        (rs_drd_valid),
      .drd_gnt_i          (rs_drd_gnt),
      .drd_o              (rs_drd),
      .drd_data_i         (rs_drd_data),
      .dwr_valid_o        (rs_dwr_valid),
      .dwr_gnt_i          (rs_dwr_gnt),
      .dwr_o              (rs_dwr),
      .clear_set_valid_o  (clear_set_valid),
      .clear_set_slot_o   (clear_set_slot),
      .clear_set_mask_o   (clear_set_mask),
      .clear_set_o        (clear_set),
      .clear_mark_valid_o (clear_mark_valid),
      .clear_mark_slot_o  (clear_mark_slot),
      .clear_mark_blocks_o(clear_mark_blocks),
      .rd_req_valid_o     (load_rd_req_valid),
      .rd_req_ready_i     (load_rd_req_ready),
      .rd_req_o           (load_rd_req),
      .rd_rsp_valid_i     (load_rd_rsp_valid),
      .rd_rsp_i           (load_rd_rsp),
      .wr_req_valid_o     (store_wr_req_valid),
      .wr_req_ready_i     (store_wr_req_ready),
      .wr_req_o           (store_wr_req),
      .wr_rsp_valid_i     (store_wr_rsp_valid),
      .wr_rsp_i           (store_wr_rsp),
      .tile_loaded_o      (tile_loaded),
      .block_ready_o      (block_ready),
      .slot_free_o        (slot_free),
      .job_stored_o       (job_stored),
      .job_stored_slot_o  (job_stored_slot),
      .busy_o             (busy_resolve)
  );

  // Memory switch
  dm_mem_switch u_mem_switch (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .cfg_i               (reg_cfg),
      .cmd_rd_req_valid_i  (cmd_rd_req_valid),
      .cmd_rd_req_ready_o  (cmd_rd_req_ready),
      .cmd_rd_req_i        (cmd_rd_req),
      .cmd_rd_rsp_valid_o  (cmd_rd_rsp_valid),
      .cmd_rd_rsp_o        (cmd_rd_rsp),
      .list_wr_req_valid_i (list_wr_req_valid),
      .list_wr_req_ready_o (list_wr_req_ready),
      .list_wr_req_i       (list_wr_req),
      .list_wr_rsp_valid_o (list_wr_rsp_valid),
      .list_wr_rsp_o       (list_wr_rsp),
      .fetch_rd_req_valid_i(fetch_rd_req_valid),
      .fetch_rd_req_ready_o(fetch_rd_req_ready),
      .fetch_rd_req_i      (fetch_rd_req),
      .fetch_rd_rsp_valid_o(fetch_rd_rsp_valid),
      .fetch_rd_rsp_o      (fetch_rd_rsp),
      .load_rd_req_valid_i (load_rd_req_valid),
      .load_rd_req_ready_o (load_rd_req_ready),
      .load_rd_req_i       (load_rd_req),
      .load_rd_rsp_valid_o (load_rd_rsp_valid),
      .load_rd_rsp_o       (load_rd_rsp),
      .store_wr_req_valid_i(store_wr_req_valid),
      .store_wr_req_ready_o(store_wr_req_ready),
      .store_wr_req_i      (store_wr_req),
      .store_wr_rsp_valid_o(store_wr_rsp_valid),
      .store_wr_rsp_o      (store_wr_rsp),
      .aw_valid_o          (axi_aw_valid),
      .aw_ready_i          (axi_aw_ready),
      .aw_o                (axi_aw),
      .w_valid_o           (axi_w_valid),
      .w_ready_i           (axi_w_ready),
      .w_o                 (axi_w),
      .b_valid_i           (axi_b_valid),
      .b_ready_o           (axi_b_ready),
      .b_i                 (axi_b),
      .ar_valid_o          (axi_ar_valid),
      .ar_ready_i          (axi_ar_ready),
      .ar_o                (axi_ar),
      .r_valid_i           (axi_r_valid),
      .r_ready_o           (axi_r_ready),
      .r_i                 (axi_r),
      .axi_error_valid_o   (axi_error_valid),
      .axi_error_o         (axi_error),
      .busy_o              (busy_switch)
  );

  // AXI port 0
  assign m0_axi_awvalid_o = axi_aw_valid[0];
  assign axi_aw_ready[0] = m0_axi_awready_i;
  assign m0_axi_awid_o = axi_aw[0].id;
  assign m0_axi_awaddr_o = axi_aw[0].addr;
  assign m0_axi_awlen_o = axi_aw[0].len;
  assign m0_axi_awsize_o = axi_aw[0].size;
  assign m0_axi_awburst_o = axi_aw[0].burst;
  assign m0_axi_awcache_o = axi_aw[0].cache;
  assign m0_axi_awprot_o = axi_aw[0].prot;
  assign m0_axi_wvalid_o = axi_w_valid[0];
  assign axi_w_ready[0] = m0_axi_wready_i;
  assign m0_axi_wdata_o = axi_w[0].data;
  assign m0_axi_wstrb_o = axi_w[0].strb;
  assign m0_axi_wlast_o = axi_w[0].last;
  assign axi_b_valid[0] = m0_axi_bvalid_i;
  assign m0_axi_bready_o = axi_b_ready[0];
  assign axi_b[0].id = m0_axi_bid_i;
  assign axi_b[0].resp = axi_resp_e'(m0_axi_bresp_i);
  assign m0_axi_arvalid_o = axi_ar_valid[0];
  assign axi_ar_ready[0] = m0_axi_arready_i;
  assign m0_axi_arid_o = axi_ar[0].id;
  assign m0_axi_araddr_o = axi_ar[0].addr;
  assign m0_axi_arlen_o = axi_ar[0].len;
  assign m0_axi_arsize_o = axi_ar[0].size;
  assign m0_axi_arburst_o = axi_ar[0].burst;
  assign m0_axi_arcache_o = axi_ar[0].cache;
  assign m0_axi_arprot_o = axi_ar[0].prot;
  assign axi_r_valid[0] = m0_axi_rvalid_i;
  assign m0_axi_rready_o = axi_r_ready[0];
  assign axi_r[0].id = m0_axi_rid_i;
  assign axi_r[0].data = m0_axi_rdata_i;
  assign axi_r[0].resp = axi_resp_e'(m0_axi_rresp_i);
  assign axi_r[0].last = m0_axi_rlast_i;

  // AXI port 1
  assign m1_axi_awvalid_o = axi_aw_valid[1];
  assign axi_aw_ready[1] = m1_axi_awready_i;
  assign m1_axi_awid_o = axi_aw[1].id;
  assign m1_axi_awaddr_o = axi_aw[1].addr;
  assign m1_axi_awlen_o = axi_aw[1].len;
  assign m1_axi_awsize_o = axi_aw[1].size;
  assign m1_axi_awburst_o = axi_aw[1].burst;
  assign m1_axi_awcache_o = axi_aw[1].cache;
  assign m1_axi_awprot_o = axi_aw[1].prot;
  assign m1_axi_wvalid_o = axi_w_valid[1];
  assign axi_w_ready[1] = m1_axi_wready_i;
  assign m1_axi_wdata_o = axi_w[1].data;
  assign m1_axi_wstrb_o = axi_w[1].strb;
  assign m1_axi_wlast_o = axi_w[1].last;
  assign axi_b_valid[1] = m1_axi_bvalid_i;
  assign m1_axi_bready_o = axi_b_ready[1];
  assign axi_b[1].id = m1_axi_bid_i;
  assign axi_b[1].resp = axi_resp_e'(m1_axi_bresp_i);
  assign m1_axi_arvalid_o = axi_ar_valid[1];
  assign axi_ar_ready[1] = m1_axi_arready_i;
  assign m1_axi_arid_o = axi_ar[1].id;
  assign m1_axi_araddr_o = axi_ar[1].addr;
  assign m1_axi_arlen_o = axi_ar[1].len;
  assign m1_axi_arsize_o = axi_ar[1].size;
  assign m1_axi_arburst_o = axi_ar[1].burst;
  assign m1_axi_arcache_o = axi_ar[1].cache;
  assign m1_axi_arprot_o = axi_ar[1].prot;
  assign axi_r_valid[1] = m1_axi_rvalid_i;
  assign m1_axi_rready_o = axi_r_ready[1];
  assign axi_r[1].id = m1_axi_rid_i;
  assign axi_r[1].data = m1_axi_rdata_i;
  assign axi_r[1].resp = axi_resp_e'(m1_axi_rresp_i);
  assign axi_r[1].last = m1_axi_rlast_i;

  // Checks

  // Handshakes between units
  `DM_ASSERT_STABLE_HS(a_pa_cmd_stable, pa_cmd_valid, pa_cmd_ready, pa_cmd)
  `DM_ASSERT_STABLE_HS(a_pass_stable, pass_valid, pass_ready, pass)
  `DM_ASSERT_STABLE_HS(a_state_stable, state_valid, state_ready, state)
  `DM_ASSERT_STABLE_HS(a_pa_tri_stable, pa_tri_valid, pa_tri_ready, pa_tri)
  `DM_ASSERT_STABLE_HS(a_setup_stable, setup_valid, setup_ready, setup_tri)
  `DM_ASSERT_STABLE_HS(a_bin_stable, bin_valid, bin_ready, bin_beat)
  `DM_ASSERT_STABLE_HS(a_job_stable, job_valid, job_ready, job)
  `DM_ASSERT_STABLE_HS(a_hdr_req_stable, hdr_req_valid, hdr_req_ready, hdr_req)
  `DM_ASSERT_STABLE_HS(a_tile_stable, tile_valid, tile_ready, tile)
  `DM_ASSERT_STABLE_HS(a_tcmd_stable, tcmd_valid, tcmd_ready, tcmd)
  `DM_ASSERT_STABLE_HS(a_prim_stable, prim_valid, prim_ready, prim)
  `DM_ASSERT_STABLE_HS(a_raster_stable, raster_valid, raster_ready, raster_group)
  `DM_ASSERT_STABLE_HS(a_early_stable, early_valid, early_ready, early_group)
  `DM_ASSERT_STABLE_HS(a_retire_stable, retire_valid, retire_ready, retire)
  `DM_ASSERT_STABLE_HS(a_blend_stable, blend_valid, blend_ready, blend_beat)
  `DM_ASSERT_STABLE_HS(a_cmd_rd_stable, cmd_rd_req_valid, cmd_rd_req_ready, cmd_rd_req)
  `DM_ASSERT_STABLE_HS(a_list_wr_stable, list_wr_req_valid, list_wr_req_ready, list_wr_req)
  `DM_ASSERT_STABLE_HS(a_fetch_rd_stable, fetch_rd_req_valid, fetch_rd_req_ready, fetch_rd_req)
  `DM_ASSERT_STABLE_HS(a_load_rd_stable, load_rd_req_valid, load_rd_req_ready, load_rd_req)
  `DM_ASSERT_STABLE_HS(a_store_wr_stable, store_wr_req_valid, store_wr_req_ready, store_wr_req)
  `DM_ASSERT_KNOWN(a_back_end_known, {tcmd_valid, tile_valid, prim_valid, raster_valid,
                                      early_valid, retire_valid, blend_valid, commit_valid,
                                      tile_loaded, slot_free, job_stored, clear_set_valid,
                                      clear_mark_valid})

  // Slot hand-off. A slot is freed at its tile's marker, and the scoreboard's marker count is
  // lowered in the same clock.
  for (genvar s = 0; s < NUM_TILE_SLOTS; s++) begin : gen_slot_checks
    `DM_ASSERT_IMPL(a_free_after_issue, slot_free[s], tile_issued[s] && tile_issued_clear[s])
    `DM_ASSERT_IMPL(a_issued_clear_with_free, tile_issued_clear[s], slot_free[s])
  end

  // A group tested early reads its block only while the block is ready for its tile, and a block
  // is never marked while a group of the tile before is in flight in it
  `DM_ASSERT_IMPL(a_early_block_ready, issue_valid && !issue_group.tile_last && !issue_group.late
                  && (issue_group.state.depth_test || issue_group.state.stencil_enable),
                  block_ready[issue_group.slot[0]][issue_group.block_in_tile])
  `DM_ASSERT_NEVER(a_mark_busy_block, clear_mark_valid
                   && (block_busy[clear_mark_slot[0]] & clear_mark_blocks) != '0)

  `DM_COVER(c_group_passes_unready, raster_valid && raster_ready && raster_unready)
  `DM_COVER(c_depth_group_goes_late, raster_valid && raster_ready && raster_unready
            && raster_tests_depth)

`ifndef SYNTHESIS
  // A slot counts from its load report until its marker reaches the scoreboard
  logic [NUM_TILE_SLOTS-1:0] slot_rendering_q;
  logic buffer_pair;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) slot_rendering_q <= '0;
    else slot_rendering_q <= tile_loaded | (slot_rendering_q & ~tile_issued);
  end

  always_comb begin
    buffer_pair = 1'b0;
    for (int unsigned s = 0; s < NUM_TILE_SLOTS; s++) begin
      for (int unsigned other = 0; other < NUM_TILE_SLOTS; other++) begin
        if ((other != s) && (other % NUM_TILE_BUFFERS == s % NUM_TILE_BUFFERS)
            && tile_loaded[s] && slot_rendering_q[other]) begin
          buffer_pair = 1'b1;
        end
      end
    end
  end

  `DM_COVER(c_buffer_two_tiles, buffer_pair)
`endif

endmodule
