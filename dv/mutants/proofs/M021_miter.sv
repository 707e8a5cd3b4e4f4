// Clean and mutated state stage of the tile fetcher at two lines and four slots, from reset

module M021_miter
  import dm_tbr_pkg::*;
  import dm_tile_fetch_pkg::*;
#(
    localparam int unsigned Lines = 2,
    localparam int unsigned Slots = 4,
    localparam int unsigned LineW = $clog2(Lines),
    localparam int unsigned SlotW = $clog2(Slots)
) (
    input logic clk_i,
    input logic rst_ni,

    input job_t  [            1:0] job_table_i,
    input tile_t [FETCH_TILES-1:0] tile_info_i,

    input logic             slot_valid_i,
    input rec_meta_t        slot_meta_i,
    input logic [SlotW-1:0] slot_i,
    input logic             slot_error_i,
    input logic             slot_side_lane_i,

    input logic [AXI_PORTS-1:0]                  side_wr_i,
    input logic [AXI_PORTS-1:0][      SlotW-1:0] side_wr_slot_i,
    input logic [AXI_PORTS-1:0][RING_LINE_W-1:0] side_wr_mask_i,
    input logic [AXI_PORTS-1:0][RING_LINE_W-1:0] side_wr_data_i,

    input logic                             sreq_ready_i,
    input logic        [AXI_PORTS-1:0]      rsp_valid_i,
    input mem_rd_rsp_t [AXI_PORTS-1:0]      rsp_i,
    input logic                             state_rd_i,
    input logic        [LineW-1:0]          state_rd_line_i,
    input logic                             release_i,
    input logic        [LineW-1:0]          release_line_i,
    input logic                             sperr_ready_i
);

  typedef struct packed {
    logic                        slot_take;
    logic                        ann_valid;
    logic [SlotW-1:0]            ann_slot;
    logic                        ann_pair;
    logic                        ann_ref;
    logic                        ann_serr;
    logic [LineW-1:0]            ann_line;
    logic                        sreq_valid;
    mem_rd_req_t                 sreq;
    logic                        sreq_job;
    logic [AXI_PORTS-1:0]        rsp_state;
    logic [AXI_PORTS-1:0]        rsp_job;
    logic [Lines-1:0]            line_pending;
    logic [Lines-1:0]            line_error;
    be_state_t                   state;
    logic                        sperr_valid;
    fetch_ptr_err_t              sperr;
    logic                        job_end;
    logic                        job_end_slot;
  } outputs_t;

  outputs_t clean, mutant;

  // Reset in the first clock
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_n = rst_ni && started_q;

  // Both copies
  dm_tile_fetch_state #(
      .Lines(Lines),
      .Slots(Slots)
  ) u_clean (
      .clk_i, .rst_ni(rst_n), .job_table_i, .tile_info_i,
      .slot_valid_i, .slot_meta_i, .slot_i, .slot_error_i, .slot_side_lane_i,
      .slot_take_o(clean.slot_take),
      .side_wr_i, .side_wr_slot_i, .side_wr_mask_i, .side_wr_data_i,
      .ann_valid_o(clean.ann_valid), .ann_slot_o(clean.ann_slot),
      .ann_pair_o(clean.ann_pair),
      .ann_ref_o(clean.ann_ref), .ann_serr_o(clean.ann_serr), .ann_line_o(clean.ann_line),
      .sreq_valid_o(clean.sreq_valid), .sreq_ready_i, .sreq_o(clean.sreq),
      .sreq_job_o(clean.sreq_job),
      .rsp_valid_i, .rsp_i, .rsp_state_o(clean.rsp_state), .rsp_job_o(clean.rsp_job),
      .line_pending_o(clean.line_pending), .line_error_o(clean.line_error),
      .state_rd_i, .state_rd_line_i, .state_o(clean.state),
      .release_i, .release_line_i,
      .sperr_valid_o(clean.sperr_valid), .sperr_ready_i, .sperr_o(clean.sperr),
      .job_end_o(clean.job_end), .job_end_slot_o(clean.job_end_slot)
  );

  dm_tile_fetch_state #(
      .Lines(Lines),
      .Slots(Slots)
  ) u_mutant (
      .clk_i, .rst_ni(rst_n), .job_table_i, .tile_info_i,
      .slot_valid_i, .slot_meta_i, .slot_i, .slot_error_i, .slot_side_lane_i,
      .slot_take_o(mutant.slot_take),
      .side_wr_i, .side_wr_slot_i, .side_wr_mask_i, .side_wr_data_i,
      .ann_valid_o(mutant.ann_valid), .ann_slot_o(mutant.ann_slot),
      .ann_pair_o(mutant.ann_pair),
      .ann_ref_o(mutant.ann_ref), .ann_serr_o(mutant.ann_serr), .ann_line_o(mutant.ann_line),
      .sreq_valid_o(mutant.sreq_valid), .sreq_ready_i, .sreq_o(mutant.sreq),
      .sreq_job_o(mutant.sreq_job),
      .rsp_valid_i, .rsp_i, .rsp_state_o(mutant.rsp_state), .rsp_job_o(mutant.rsp_job),
      .line_pending_o(mutant.line_pending), .line_error_o(mutant.line_error),
      .state_rd_i, .state_rd_line_i, .state_o(mutant.state),
      .release_i, .release_line_i,
      .sperr_valid_o(mutant.sperr_valid), .sperr_ready_i, .sperr_o(mutant.sperr),
      .job_end_o(mutant.job_end), .job_end_slot_o(mutant.job_end_slot)
  );

  // Legal memory responses
  M021_env u_env (
      .clk_i,
      .rst_ni      (rst_n),
      .sreq_valid_o(clean.sreq_valid),
      .sreq_ready_i,
      .sreq_o      (clean.sreq),
      .rsp_valid_i,
      .rsp_i
  );

  // A state response in a later generation than the first
  always_comb begin
    if (started_q) begin
      assert (clean == mutant);
      cover (rst_n && (u_clean.gen_q != '0) && (clean.rsp_state != '0));
    end
  end

endmodule

config M021_config;
  design work.M021_miter;
  default liblist work;
  instance M021_miter.u_mutant liblist mutant work;
endconfig
