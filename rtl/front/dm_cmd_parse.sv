// Command packet parser: takes one ring dword per clock, checks each header and gathers the
// payload into a packet for the pass checker.
//
// A header is taken only while no stop is requested, so a stop always lands on a packet
// boundary. The first command error halts the parser until reset and leaves the read pointer
// at the start of the failing packet. An error inside a pass also ends the pass there: the
// parser sends a PASS_END packet of its own in place of the failing one.

`include "dm_assert.svh"

module dm_cmd_parse
  import dm_tbr_pkg::*;
#(
    localparam int unsigned PayloadW = PASS_DWORDS * 32
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                     stop_i,
    input logic [RING_OFFSET_W-1:0] ring_size_i,

    input  logic                     dword_valid_i,
    output logic                     dword_ready_o,
    input  logic [             31:0] dword_i,
    input  logic [RING_OFFSET_W-1:0] dword_offset_i,
    input  logic                     dword_error_i,

    output logic                       pkt_valid_o,
    input  logic                       pkt_ready_i,
    output cmd_opcode_e                pkt_opcode_o,
    output logic        [PayloadW-1:0] pkt_payload_o,

    output logic                           cmd_error_valid_o,
    output cmd_error_t                     cmd_error_o,
    output logic                           halted_o,
    output logic       [RING_OFFSET_W-1:0] rptr_o,
    output logic                           in_packet_o,
    output logic                           busy_o
);

  localparam int unsigned LengthW = 16;
  localparam int unsigned IndexW = $clog2(PASS_DWORDS + 1);

  // Parser state
  logic in_packet_q;
  logic in_pass_q;
  logic halted_q;
  cmd_opcode_e opcode_q;
  logic [LengthW-1:0] remaining_q;
  logic [IndexW-1:0] index_q;
  logic [PayloadW-1:0] payload_q;
  logic [RING_OFFSET_W-1:0] rptr_q;

  // Packet register
  logic pkt_valid_q;
  cmd_opcode_e pkt_opcode_q;
  logic [PayloadW-1:0] pkt_payload_q;

  logic error_valid_q;
  cmd_error_t error_q;

  logic out_free;
  logic take;
  // The header's reserved byte is ignored
  /* verilator lint_off UNUSEDSIGNAL */
  cmd_header_t header;
  /* verilator lint_on UNUSEDSIGNAL */

  assign header = cmd_header_t'(dword_i);
  assign out_free = !pkt_valid_q || pkt_ready_i;
  assign dword_ready_o = !halted_q && out_free && (in_packet_q || !stop_i);
  assign take = dword_valid_i && dword_ready_o;

  // Header checks
  logic known;
  logic length_ok;
  logic sequence_ok;
  cmd_error_e header_code;

  always_comb begin
    known = 1'b1;
    length_ok = 1'b1;
    sequence_ok = 1'b1;
    unique case (header.opcode)
      OP_NOP:  ;
      OP_PASS_BEGIN: begin
        length_ok   = (header.length == LengthW'(PASS_DWORDS));
        sequence_ok = !in_pass_q;
      end
      OP_DRAW_STATE: begin
        length_ok   = (header.length == LengthW'(DRAW_STATE_DWORDS));
        sequence_ok = in_pass_q;
      end
      OP_DRAW: begin
        length_ok   = (header.length == LengthW'(DRAW_DWORDS));
        sequence_ok = in_pass_q;
      end
      OP_PASS_END: begin
        length_ok   = (header.length == '0);
        sequence_ok = in_pass_q;
      end
      default: known = 1'b0;
    endcase

    if (dword_error_i) begin
      header_code = CMD_ERR_READ;
    end else if (!known) begin
      header_code = CMD_ERR_OPCODE;
    end else if (!length_ok) begin
      header_code = CMD_ERR_LENGTH;
    end else if (!sequence_ok) begin
      header_code = CMD_ERR_SEQUENCE;
    end else begin
      header_code = CMD_ERR_NONE;
    end
  end

  // Dword outcome
  logic fail;
  logic finish;
  logic emit;
  cmd_opcode_e finish_opcode;
  cmd_error_e fail_code;
  logic [RING_OFFSET_W-1:0] offset_next;

  assign offset_next = (dword_offset_i + 32'd4 == ring_size_i) ? '0 : dword_offset_i + 32'd4;

  always_comb begin
    fail = 1'b0;
    finish = 1'b0;
    fail_code = CMD_ERR_NONE;
    finish_opcode = opcode_q;
    if (take) begin
      if (in_packet_q) begin
        fail = dword_error_i;
        fail_code = CMD_ERR_READ;
        finish = !dword_error_i && (remaining_q == LengthW'(1));
      end else begin
        fail = (header_code != CMD_ERR_NONE);
        fail_code = header_code;
        finish = !fail && (header.length == '0);
        finish_opcode = header.opcode;
      end
    end
    emit = finish && (finish_opcode != OP_NOP);
  end

  // A failing PASS_BEGIN payload has not opened its pass, so only an earlier pass is ended
  logic end_pass;
  assign end_pass = fail && in_pass_q && !(in_packet_q && (opcode_q == OP_PASS_BEGIN));

  // Payload gathering
  logic [PayloadW-1:0] payload_next;

  always_comb begin
    payload_next = payload_q;
    for (int unsigned k = 0; k < PASS_DWORDS; k++) begin
      if (in_packet_q && (index_q == IndexW'(k))) begin
        payload_next[32*k+:32] = dword_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take && in_packet_q) begin
      payload_q <= payload_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_packet_q <= 1'b0;
      in_pass_q   <= 1'b0;
      halted_q    <= 1'b0;
      opcode_q    <= OP_NOP;
      remaining_q <= '0;
      index_q     <= '0;
      rptr_q      <= '0;
    end else if (take) begin
      if (fail) begin
        halted_q  <= 1'b1;
        in_pass_q <= 1'b0;
      end else if (!in_packet_q) begin
        opcode_q    <= header.opcode;
        remaining_q <= header.length;
        index_q     <= '0;
        in_packet_q <= (header.length != '0);
        if (header.opcode == OP_PASS_BEGIN) begin
          in_pass_q <= 1'b1;
        end
        if (header.opcode == OP_PASS_END) begin
          in_pass_q <= 1'b0;
        end
      end else begin
        remaining_q <= remaining_q - 1'b1;
        if (index_q != IndexW'(PASS_DWORDS)) begin
          index_q <= index_q + 1'b1;
        end
        if (finish) begin
          in_packet_q <= 1'b0;
        end
      end
      if (finish) begin
        rptr_q <= offset_next;
      end
    end
  end

  // Packet out
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pkt_valid_q  <= 1'b0;
      pkt_opcode_q <= OP_NOP;
    end else if (out_free) begin
      pkt_valid_q <= emit || end_pass;
      if (emit) begin
        pkt_opcode_q <= finish_opcode;
      end else if (end_pass) begin
        pkt_opcode_q <= OP_PASS_END;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_free && emit) begin
      pkt_payload_q <= payload_next;
    end
  end

  // Error report
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_valid_q <= 1'b0;
      error_q       <= '0;
    end else begin
      error_valid_q <= fail;
      if (fail) begin
        error_q.code   <= fail_code;
        error_q.offset <= dword_offset_i;
      end
    end
  end

  assign pkt_valid_o = pkt_valid_q;
  assign pkt_opcode_o = pkt_opcode_q;
  assign pkt_payload_o = pkt_payload_q;
  assign cmd_error_valid_o = error_valid_q;
  assign cmd_error_o = error_q;
  assign halted_o = halted_q;
  assign rptr_o = rptr_q;
  assign in_packet_o = in_packet_q;
  assign busy_o = (in_packet_q && !halted_q) || pkt_valid_q || error_valid_q;

  // Checks
  `DM_ASSERT_STABLE_HS(a_pkt_stable, pkt_valid_o, pkt_ready_i, {pkt_opcode_o, pkt_payload_o})
  `DM_ASSERT_NEVER(a_take_after_halt, halted_q && take)
  `DM_ASSERT_IMPL(a_error_once, error_valid_q, halted_q)
  `DM_ASSERT_IMPL(a_nop_never_out, pkt_valid_q, pkt_opcode_q != OP_NOP)
  `DM_ASSERT_NEVER(a_end_and_emit, end_pass && emit)
  `DM_COVER(c_error_ends_pass, end_pass)
  `DM_COVER(c_long_nop,
            in_packet_q && (opcode_q == OP_NOP) && (remaining_q > LengthW'(PASS_DWORDS)))

endmodule
