// Streamed resolves of empty tiles: a target line is resolved from the four multisample lines
// that hold its pixels. Up to four target lines are read at once into a small RAM and leave in
// order. Multisample lines with no pixel inside the render area are not read. RGBA16F lines go
// through the store reader's FP16 resolve lanes, which stores never use at the same time.

`include "dm_assert.svh"

module dm_resolve_stream
  import dm_tbr_pkg::*;
  import dm_resolve_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Lines from the store walker
    input  logic        push_i,
    input  line_t       line_i,
    output logic        room_o,
    output logic        idle_o,

    // Reads on memory client 3, in the clocks that loads leave
    input  logic                         read_free_i,
    output logic                         issue_o,
    output logic       [  MEM_TAG_W-1:0] tag_o,
    output logic       [LINE_ADDR_W-1:0] read_line_o,
    input  logic                         rd_rsp_valid_i,
    input  mem_rd_rsp_t                  rd_rsp_i,

    // Resolved lines
    output logic        write_valid_o,
    input  logic        write_ready_i,
    output mem_wr_req_t write_o,

    // FP16 resolve lanes
    output logic      [HALF_LANES-1:0]                   half_valid_o,
    output logic      [HALF_LANES-1:0][3:0][COLOR_W-1:0] half_samples_o,
    output logic      [           1:0]                   half_part_o,
    input  half_tag_t                                    half_out_i,
    input  logic      [HALF_LANES-1:0][COLOR_W-1:0]      half_result_i,
    input  logic                                         half_busy_i
);

  localparam int unsigned LoadTags = LOAD_TAGS;

  logic stream_rsp;
  logic stream_done;
  logic [LINE_W-1:0] stream_data_q;
  logic [1:0] stream_head_q;
  line_t stream_line_q[4];

  assign stream_rsp = rd_rsp_valid_i && (32'(rd_rsp_i.tag) >= LoadTags);

  // Only the tag bits of a stream entry and part are read, and errors are recorded by the memory
  // switch
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_fields;
  assign unused_fields = ^{rd_rsp_i.resp, rd_rsp_i.tag, half_out_i.slot};
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int unsigned StreamLines = 4;
  localparam int unsigned StreamParts = 4;
  localparam int unsigned PartBytes = LINE_BYTES / StreamParts;

  logic [StreamLines-1:0] stream_valid_q;
  logic [StreamLines-1:0] stream_issued_q;
  logic [StreamLines-1:0][3:0] stream_beats_q;
  logic [1:0] stream_tail_q;
  logic [1:0] stream_issue_q;
  logic [1:0] stream_part_q;
  logic stream_want;
  logic stream_part_needed;
  logic stream_advance;
  logic [1:0] stream_rsp_entry;
  logic [3:0] stream_needed_beats;
  logic stream_head_ready;

  assign room_o = !stream_valid_q[stream_tail_q];
  assign idle_o = (stream_valid_q == '0);
  assign stream_want = stream_valid_q[stream_issue_q] && !stream_issued_q[stream_issue_q];
  assign stream_part_needed = stream_line_q[stream_issue_q].strobe[PartBytes*stream_part_q];
  assign issue_o = stream_want && stream_part_needed && read_free_i;
  assign stream_advance = stream_want && (!stream_part_needed || issue_o);
  assign tag_o = MEM_TAG_W'(LoadTags + 32'({stream_issue_q, stream_part_q}));
  assign read_line_o = stream_line_q[stream_issue_q].source + LINE_ADDR_W'(stream_part_q);
  assign stream_rsp_entry = rd_rsp_i.tag[3:2];

  // Two beats for each part with a pixel inside the area; the parts inside form a prefix
  always_comb begin
    stream_needed_beats = '0;
    for (int unsigned k = 0; k < StreamParts; k++) begin
      if (stream_line_q[stream_head_q].strobe[PartBytes*k]) begin
        stream_needed_beats = stream_needed_beats + 4'd2;
      end
    end
  end

  assign stream_head_ready = stream_valid_q[stream_head_q]
      && stream_beats_q[stream_head_q] == stream_needed_beats;

  // Multisample lines land in the stream RAM at {entry, part}
  logic stream_read;
  logic [1:0] stream_read_part_q;
  logic stream_reading_q;
  logic stream_got_q;
  logic [1:0] stream_got_part_q;
  logic stream_full_q;
  logic [LINE_W-1:0] stream_ram_data;

  dm_ram_1r1w #(
      .DEPTH(StreamLines * StreamParts),
      .WIDTH(LINE_W),
      .LANE (AXI_DATA_W)
  ) u_stream_ram (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .wr_en_i     (stream_rsp),
      .wr_addr_i   (rd_rsp_i.tag[3:0]),
      .wr_lane_en_i({rd_rsp_i.last, !rd_rsp_i.last}),
      .wr_data_i   ({rd_rsp_i.data, rd_rsp_i.data}),
      .rd_en_i     (stream_read),
      .rd_addr_i   ({stream_head_q, stream_read_part_q}),
      .rd_data_o   (stream_ram_data)
  );

  assign stream_read = stream_reading_q
      || (stream_head_ready && !stream_full_q && !stream_got_q && !half_busy_i);
  assign stream_done = stream_full_q && write_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_valid_q <= '0;
      stream_issued_q <= '0;
      stream_beats_q <= '0;
      stream_tail_q <= '0;
      stream_issue_q <= '0;
      stream_part_q <= '0;
      stream_head_q <= '0;
      stream_read_part_q <= '0;
      stream_reading_q <= 1'b0;
      stream_got_q <= 1'b0;
      stream_got_part_q <= '0;
      stream_full_q <= 1'b0;
    end else begin
      if (push_i) begin
        stream_valid_q[stream_tail_q] <= 1'b1;
        stream_issued_q[stream_tail_q] <= 1'b0;
        stream_beats_q[stream_tail_q] <= '0;
        stream_tail_q <= stream_tail_q + 1'b1;
      end

      if (stream_advance) begin
        stream_part_q <= stream_part_q + 1'b1;
        if (stream_part_q == 2'(StreamParts - 1)) begin
          stream_issued_q[stream_issue_q] <= 1'b1;
          stream_issue_q <= stream_issue_q + 1'b1;
        end
      end

      if (stream_rsp) begin
        stream_beats_q[stream_rsp_entry] <= stream_beats_q[stream_rsp_entry] + 1'b1;
      end

      // Read the head's parts one per clock, then hand the line to the write queue
      if (stream_read) begin
        stream_reading_q   <= (stream_read_part_q != 2'(StreamParts - 1));
        stream_read_part_q <= stream_read_part_q + 1'b1;
      end
      stream_got_q <= stream_read;
      stream_got_part_q <= stream_read_part_q;
      if (stream_got_q && stream_got_part_q == 2'(StreamParts - 1)
          && !stream_line_q[stream_head_q].half) begin
        stream_full_q <= 1'b1;
      end
      if (half_out_i.stream && half_out_i.valid != '0 && half_out_i.part == 2'(StreamParts - 1)) begin
        stream_full_q <= 1'b1;
      end
      if (stream_done) begin
        stream_full_q <= 1'b0;
        stream_valid_q[stream_head_q] <= 1'b0;
        stream_head_q <= stream_head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) stream_line_q[stream_tail_q] <= line_i;
    if (half_out_i.stream) begin
      for (int unsigned j = 0; j < 2; j++) begin
        if (half_out_i.valid[j]) begin
          stream_data_q[COLOR_W*(2*32'(half_out_i.part)+j)+:COLOR_W] <= half_result_i[j];
        end
      end
    end
    if (stream_got_q && !stream_line_q[stream_head_q].half) begin
      for (int unsigned p = 0; p < StreamParts; p++) begin
        stream_data_q[TB_LANE_W*(4*32'(stream_got_part_q)+p)+:TB_LANE_W] <= resolve_unorm(
            stream_ram_data[4*TB_LANE_W*p+:4*TB_LANE_W],
            stream_line_q[stream_head_q].rgb10
        );
      end
    end
  end

  // FP16 lane inputs; a streamed part holds two pixels of four samples each
  always_comb begin
    half_valid_o = '0;
    half_samples_o = '0;
    for (int unsigned j = 0; j < 2; j++) begin
      half_valid_o[j] = stream_got_q && stream_line_q[stream_head_q].half;
      half_samples_o[j] = stream_ram_data[4*COLOR_W*j+:4*COLOR_W];
    end
  end

  assign half_part_o = stream_got_part_q;
  assign write_valid_o = stream_full_q;

  always_comb begin
    write_o = '0;
    write_o.line = stream_line_q[stream_head_q].line;
    write_o.data = stream_data_q;
    write_o.strb = stream_line_q[stream_head_q].strobe;
  end

  // Checks
  `DM_ASSERT_NEVER(a_stream_overflow, stream_rsp && stream_beats_q[stream_rsp_entry] == '1)

endmodule
