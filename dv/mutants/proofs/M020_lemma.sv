// No beat enters the list writer's hit pipeline before a ring reset

module M020_lemma
  import dm_tbr_pkg::*;
  import dm_lw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic        beat_valid_i,
    input bin_beat_t   beat_i,
    input logic        pass_valid_i,
    input pass_state_t pass_i,
    input logic        state_valid_i,
    input be_state_t   state_i,
    input logic        wr_req_ready_i,
    input logic        wr_rsp_valid_i,
    input mem_wr_rsp_t wr_rsp_i,
    input logic        job_ready_i,
    input logic        job_reads_done_i
);

  // Reset in the first clock
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_n = rst_ni && started_q;

  dm_list_writer u_clean (
      .clk_i,
      .rst_ni        (rst_n),
      .beat_valid_i,
      .beat_ready_o  (),
      .beat_i,
      .pass_valid_i,
      .pass_ready_o  (),
      .pass_i,
      .state_valid_i,
      .state_ready_o (),
      .state_i,
      .wr_req_valid_o(),
      .wr_req_ready_i,
      .wr_req_o      (),
      .wr_rsp_valid_i,
      .wr_rsp_i,
      .job_valid_o   (),
      .job_ready_i,
      .job_o         (),
      .job_reads_done_i,
      .partial_o     (),
      .partial_irq_o (),
      .ring_error_o  (),
      .busy_o        ()
  );

  // Ring reset since reset
  logic seen_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= 1'b0;
    end else if (u_clean.ring_reset) begin
      seen_q <= 1'b1;
    end
  end

  // Beats are issued only in the run phase, and both ways into it reset the ring
  always_comb begin
    if (rst_n) begin
      assert (!u_clean.u_hits.issue_i.valid || seen_q);
    end
  end

endmodule
