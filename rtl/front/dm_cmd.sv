// Command processor: fetches the command ring through memory client 0, parses one dword per
// clock and issues passes, draw state and draws to the front end.
//
// The fetcher keeps up to sixteen line reads in flight, the parser checks packet headers and
// halts on the first command error, ending an open pass there, and the pass stage validates
// each pass and drops the draws of an invalid one.

`include "dm_assert.svh"

module dm_cmd
  import dm_tbr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  reg_cfg_t                     cfg_i,
    output logic     [RING_OFFSET_W-1:0] rptr_o,

    output logic        rd_req_valid_o,
    input  logic        rd_req_ready_i,
    output mem_rd_req_t rd_req_o,
    input  logic        rd_rsp_valid_i,
    input  mem_rd_rsp_t rd_rsp_i,

    output logic    pa_valid_o,
    input  logic    pa_ready_i,
    output pa_cmd_t pa_o,

    output logic        pass_valid_o,
    input  logic        pass_ready_i,
    output pass_state_t pass_o,

    output logic      state_valid_o,
    input  logic      state_ready_i,
    output be_state_t state_o,

    output logic       cmd_error_valid_o,
    output cmd_error_t cmd_error_o,
    output logic       cfg_error_valid_o,
    output cfg_error_e cfg_error_o,
    output logic       pass_started_o,
    output logic       busy_o
);

  localparam int unsigned PayloadW = PASS_DWORDS * 32;

  logic halted;
  logic dword_valid;
  logic dword_ready;
  logic [31:0] dword;
  logic [RING_OFFSET_W-1:0] dword_offset;
  logic dword_error;
  logic fetch_outstanding;
  logic fetch_buffered;
  logic pkt_valid;
  logic pkt_ready;
  cmd_opcode_e pkt_opcode;
  logic [PayloadW-1:0] pkt_payload;
  logic parse_busy;
  logic in_packet;
  logic fetch_stop;
  logic pass_busy;

  // A stop lets the packet under way be fetched to its end
  assign fetch_stop = cfg_i.stop_request && !in_packet;

  dm_cmd_fetch u_fetch (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_i      (cfg_i.enable),
      .stop_i        (fetch_stop),
      .halt_i        (halted),
      .ring_base_i   (cfg_i.cmd_ring_base),
      .ring_size_i   (cfg_i.cmd_ring_size),
      .wptr_i        (cfg_i.cmd_wptr),
      .rd_req_valid_o(rd_req_valid_o),
      .rd_req_ready_i(rd_req_ready_i),
      .rd_req_o      (rd_req_o),
      .rd_rsp_valid_i(rd_rsp_valid_i),
      .rd_rsp_i      (rd_rsp_i),
      .dword_valid_o (dword_valid),
      .dword_ready_i (dword_ready),
      .dword_o       (dword),
      .dword_offset_o(dword_offset),
      .dword_error_o (dword_error),
      .outstanding_o (fetch_outstanding),
      .buffered_o    (fetch_buffered)
  );

  dm_cmd_parse u_parse (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .stop_i           (cfg_i.stop_request),
      .ring_size_i      (cfg_i.cmd_ring_size),
      .dword_valid_i    (dword_valid),
      .dword_ready_o    (dword_ready),
      .dword_i          (dword),
      .dword_offset_i   (dword_offset),
      .dword_error_i    (dword_error),
      .pkt_valid_o      (pkt_valid),
      .pkt_ready_i      (pkt_ready),
      .pkt_opcode_o     (pkt_opcode),
      .pkt_payload_o    (pkt_payload),
      .cmd_error_valid_o(cmd_error_valid_o),
      .cmd_error_o      (cmd_error_o),
      .halted_o         (halted),
      .rptr_o           (rptr_o),
      .in_packet_o      (in_packet),
      .busy_o           (parse_busy)
  );

  dm_cmd_pass u_pass (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .pkt_valid_i      (pkt_valid),
      .pkt_ready_o      (pkt_ready),
      .pkt_opcode_i     (pkt_opcode),
      .pkt_payload_i    (pkt_payload),
      .pa_valid_o       (pa_valid_o),
      .pa_ready_i       (pa_ready_i),
      .pa_o             (pa_o),
      .pass_valid_o     (pass_valid_o),
      .pass_ready_i     (pass_ready_i),
      .pass_o           (pass_o),
      .state_valid_o    (state_valid_o),
      .state_ready_i    (state_ready_i),
      .state_o          (state_o),
      .cfg_error_valid_o(cfg_error_valid_o),
      .cfg_error_o      (cfg_error_o),
      .pass_started_o   (pass_started_o),
      .busy_o           (pass_busy)
  );

  // Busy while reads are out, a packet is under way, or the ring or buffer holds work that a
  // running processor will take
  logic work_waiting;
  assign work_waiting = !cfg_i.stop_request && !halted
                      && (fetch_buffered || (cfg_i.enable && (rptr_o != cfg_i.cmd_wptr)));
  assign busy_o = fetch_outstanding || parse_busy || pass_busy || work_waiting;

  // Switch settings are not used here
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_cfg = ^{cfg_i.share, cfg_i.arcache, cfg_i.awcache, cfg_i.axprot};

  // Checks
  `DM_ASSERT_KNOWN(a_ctrl_known, {rd_rsp_valid_i, pa_ready_i, pass_ready_i, state_ready_i})

endmodule
