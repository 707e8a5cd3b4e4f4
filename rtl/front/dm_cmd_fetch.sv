// Command ring fetch: keeps up to sixteen line reads in flight and hands the ring's dwords
// to the parser in ring order.
//
// Each read owns one slot of a line buffer, taken in ring order when the read is issued, so
// a response always has room and the tag is the slot number. A read covers the dwords from
// the fetch offset to the end of the line or to the write pointer, whichever comes first,
// so a line is read again once the write pointer moves on inside it. The reader walks the
// slots in order and waits at a slot until both of its beats are back.

`include "dm_assert.svh"

module dm_cmd_fetch
  import dm_tbr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                     enable_i,
    input logic                     stop_i,
    input logic                     halt_i,
    // The ring base is line aligned, so its low bits are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [       ADDR_W-1:0] ring_base_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [RING_OFFSET_W-1:0] ring_size_i,
    input logic [RING_OFFSET_W-1:0] wptr_i,

    output logic        rd_req_valid_o,
    input  logic        rd_req_ready_i,
    output mem_rd_req_t rd_req_o,
    input  logic        rd_rsp_valid_i,
    input  mem_rd_rsp_t rd_rsp_i,

    output logic                     dword_valid_o,
    input  logic                     dword_ready_i,
    output logic [             31:0] dword_o,
    output logic [RING_OFFSET_W-1:0] dword_offset_o,
    output logic                     dword_error_o,

    output logic outstanding_o,
    output logic buffered_o
);

  localparam int unsigned NumSlots = 16;
  localparam int unsigned SlotW = $clog2(NumSlots);
  localparam int unsigned CountW = SlotW + 1;
  localparam int unsigned LineDwords = LINE_BYTES / 4;
  localparam int unsigned DwordW = $clog2(LineDwords);
  localparam int unsigned BeatDwords = AXI_DATA_W / 32;
  localparam int unsigned BeatSelW = $clog2(BeatDwords);
  localparam int unsigned RowW = SlotW + 1;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);

  typedef struct packed {
    logic [31:0] data;
    logic [RING_OFFSET_W-1:0] offset;
    logic error;
  } dword_t;

  // Slot table
  logic [NumSlots-1:0][DwordW-1:0] slot_start_q;
  logic [NumSlots-1:0][DwordW:0] slot_end_q;
  logic [NumSlots-1:0][1:0] slot_beats_q;
  logic [NumSlots-1:0] slot_error_q;
  logic [SlotW-1:0] alloc_q;
  logic [SlotW-1:0] head_q;
  logic [CountW-1:0] used_q;
  logic [CountW-1:0] outstanding_q;

  // Fetch position and request register
  logic [RING_OFFSET_W-1:0] fetch_offset_q;
  logic req_valid_q;
  mem_rd_req_t req_q;

  logic issue;
  logic line_same;
  logic [RING_OFFSET_W-1:0] line_offset;
  logic [RING_OFFSET_W-1:0] line_next;
  logic [DwordW:0] issue_end;
  logic [RING_OFFSET_W-1:0] fetch_offset_d;
  logic [LINE_ADDR_W-1:0] issue_line;

  assign line_offset = {fetch_offset_q[RING_OFFSET_W-1:LINE_SHIFT], {LINE_SHIFT{1'b0}}};
  assign line_next = line_offset + RING_OFFSET_W'(LINE_BYTES);
  assign line_same = (wptr_i[RING_OFFSET_W-1:LINE_SHIFT] == fetch_offset_q[RING_OFFSET_W-1:LINE_SHIFT])
                   && (wptr_i > fetch_offset_q);
  assign issue_end = line_same ? {1'b0, wptr_i[LINE_SHIFT-1:2]} : (DwordW + 1)'(LineDwords);
  assign fetch_offset_d = line_same ? wptr_i : ((line_next == ring_size_i) ? '0 : line_next);
  assign issue_line = ring_base_i[ADDR_W-1:LINE_SHIFT]
                    + LINE_ADDR_W'(fetch_offset_q[RING_OFFSET_W-1:LINE_SHIFT]);

  assign issue = (!req_valid_q || rd_req_ready_i)
              && enable_i && !stop_i && !halt_i
              && (fetch_offset_q != wptr_i)
              && (used_q < CountW'(NumSlots));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q    <= 1'b0;
      req_q          <= '0;
      fetch_offset_q <= '0;
    end else begin
      if (issue) begin
        req_valid_q    <= 1'b1;
        req_q.line     <= issue_line;
        req_q.tag      <= MEM_TAG_W'(alloc_q);
        fetch_offset_q <= fetch_offset_d;
      end else if (rd_req_ready_i) begin
        req_valid_q <= 1'b0;
      end
    end
  end

  assign rd_req_valid_o = req_valid_q;
  assign rd_req_o = req_q;

  // Responses
  logic [SlotW-1:0] rsp_slot;
  logic rsp_done;

  assign rsp_slot = rd_rsp_i.tag[SlotW-1:0];
  assign rsp_done = rd_rsp_valid_i && rd_rsp_i.last;

  // Reader
  logic [DwordW-1:0] read_dword_q;
  logic read_at_start_q;
  logic [DwordW-1:0] read_dword;
  logic [RING_OFFSET_W-1:0] read_offset_q;
  logic [RING_OFFSET_W-1:0] read_offset_next;
  logic head_ready;
  logic head_last;
  logic read;
  logic pipe_valid_q;
  logic [BeatSelW-1:0] pipe_sel_q;
  logic [RING_OFFSET_W-1:0] pipe_offset_q;
  logic pipe_error_q;
  logic [OutCountW-1:0] out_count;
  logic out_push_ready;

  assign read_dword = read_at_start_q ? slot_start_q[head_q] : read_dword_q;
  assign head_ready = (used_q != '0) && (slot_beats_q[head_q] == 2'b11);
  assign head_last = ((DwordW + 1)'(read_dword) + 1'b1) == slot_end_q[head_q];
  assign read_offset_next = (read_offset_q + 32'd4 == ring_size_i) ? '0 : read_offset_q + 32'd4;

  // Room in the output FIFO for this read and the one already in the RAM pipe
  assign read = head_ready && !halt_i
             && ((OutCountW + 1)'(out_count) + (OutCountW + 1)'(pipe_valid_q) < (OutCountW + 1)'(OutDepth));

  logic slot_alloc;
  logic slot_free;
  assign slot_alloc = issue;
  assign slot_free  = read && head_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_start_q    <= '0;
      slot_end_q      <= '0;
      slot_beats_q    <= '0;
      slot_error_q    <= '0;
      alloc_q         <= '0;
      head_q          <= '0;
      used_q          <= '0;
      outstanding_q   <= '0;
      read_dword_q    <= '0;
      read_at_start_q <= 1'b1;
      read_offset_q   <= '0;
    end else begin
      if (slot_alloc) begin
        slot_start_q[alloc_q] <= fetch_offset_q[LINE_SHIFT-1:2];
        slot_end_q[alloc_q]   <= issue_end;
        slot_beats_q[alloc_q] <= 2'b00;
        slot_error_q[alloc_q] <= 1'b0;
        alloc_q               <= alloc_q + 1'b1;
      end
      if (rd_rsp_valid_i) begin
        slot_beats_q[rsp_slot][rd_rsp_i.last] <= 1'b1;
        if (rd_rsp_i.resp inside {AXI_SLVERR, AXI_DECERR}) begin
          slot_error_q[rsp_slot] <= 1'b1;
        end
      end
      used_q <= used_q + CountW'(slot_alloc) - CountW'(slot_free);
      outstanding_q <= outstanding_q + CountW'(slot_alloc) - CountW'(rsp_done);
      if (read) begin
        read_offset_q <= read_offset_next;
        if (head_last) begin
          head_q          <= head_q + 1'b1;
          read_at_start_q <= 1'b1;
        end else begin
          read_dword_q    <= read_dword + 1'b1;
          read_at_start_q <= 1'b0;
        end
      end
    end
  end

  // Line buffer: two beats per slot
  logic [AXI_DATA_W-1:0] row_data;

  dm_ram_1r1w #(
      .DEPTH(2 * NumSlots),
      .WIDTH(AXI_DATA_W)
  ) u_lines (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .wr_en_i     (rd_rsp_valid_i),
      .wr_addr_i   ({rsp_slot, rd_rsp_i.last}),
      .wr_lane_en_i(1'b1),
      .wr_data_i   (rd_rsp_i.data),
      .rd_en_i     (read),
      .rd_addr_i   (RowW'({head_q, read_dword[DwordW-1]})),
      .rd_data_o   (row_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q  <= 1'b0;
      pipe_sel_q    <= '0;
      pipe_offset_q <= '0;
      pipe_error_q  <= 1'b0;
    end else begin
      pipe_valid_q <= read;
      if (read) begin
        pipe_sel_q    <= read_dword[BeatSelW-1:0];
        pipe_offset_q <= read_offset_q;
        pipe_error_q  <= slot_error_q[head_q];
      end
    end
  end

  // Dword queue to the parser
  dword_t pipe_dword;
  dword_t out_dword;

  assign pipe_dword.data   = row_data[32*pipe_sel_q+:32];
  assign pipe_dword.offset = pipe_offset_q;
  assign pipe_dword.error  = pipe_error_q;

  dm_fifo #(
      .T    (dword_t),
      .DEPTH(OutDepth)
  ) u_dwords (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (pipe_valid_q),
      .in_ready_o (out_push_ready),
      .in_data_i  (pipe_dword),
      .out_valid_o(dword_valid_o),
      .out_ready_i(dword_ready_i),
      .out_data_o (out_dword),
      .count_o    (out_count)
  );

  assign dword_o = out_dword.data;
  assign dword_offset_o = out_dword.offset;
  assign dword_error_o = out_dword.error;

  assign outstanding_o = req_valid_q || (outstanding_q != '0);
  assign buffered_o = (used_q != '0) || pipe_valid_q || (out_count != '0);

  // Checks
  `DM_ASSERT_STABLE_HS(a_req_stable, rd_req_valid_o, rd_req_ready_i, rd_req_o)
  `DM_ASSERT_IMPL(a_pipe_has_room, pipe_valid_q, out_push_ready)
  `DM_ASSERT(a_used_bound, used_q <= CountW'(NumSlots))
  `DM_ASSERT(a_outstanding_bound, outstanding_q <= used_q)
  `DM_ASSERT_IMPL(a_rsp_tag_in_range, rd_rsp_valid_i, rd_rsp_i.tag < MEM_TAG_W'(NumSlots))
  `DM_ASSERT_IMPL(a_rsp_slot_waiting, rd_rsp_valid_i,
                  !slot_beats_q[rsp_slot][rd_rsp_i.last] && (outstanding_q != '0))
  `DM_ASSERT_IMPL(a_dword_in_range, head_ready, (DwordW + 1)'(read_dword) < slot_end_q[head_q])
  `DM_COVER(c_all_slots_used, used_q == CountW'(NumSlots))
  `DM_COVER(c_partial_line, issue && line_same)

endmodule
