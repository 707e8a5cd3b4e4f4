// Write port of the list writer: list lines, records and headers onto memory client 1.
//
// The three sources share the port round-robin. Tags are handed out in order and a tag is
// reused only after its B response, so a tag still in flight holds the port. The count of
// writes in flight tells the writer when a job's writes are all acknowledged.

`include "dm_assert.svh"

module dm_lw_out
  import dm_tbr_pkg::*;
  import dm_lw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [LINE_ADDR_W-1:0] ring_base_line_i,

    // Combining evictions and next-chunk dwords of one cycle
    input  logic         [LW_BANKS-1:0] comb_valid_i,
    output logic         [LW_BANKS-1:0] comb_ready_o,
    input  lw_comb_out_t [LW_BANKS-1:0] comb_i,

    input  logic     rec_valid_i,
    output logic     rec_ready_o,
    input  lw_line_t rec_i,

    input  logic         hdr_valid_i,
    output logic         hdr_ready_o,
    input  lw_hdr_line_t hdr_i,

    output logic        wr_req_valid_o,
    input  logic        wr_req_ready_i,
    output mem_wr_req_t wr_req_o,
    input  logic        wr_rsp_valid_i,
    input  mem_wr_rsp_t wr_rsp_i,

    output logic idle_o,
    output logic error_o
);

  localparam int unsigned NumTags = 1 << MEM_TAG_W;
  localparam int unsigned Sources = 3;
  localparam int unsigned Pieces = 2 * LW_BANKS;
  localparam int unsigned OutstandingWidth = MEM_TAG_W + 1;

  // Serializer over the pieces of one combining entry
  logic [Pieces-1:0] sent_q;
  logic [Pieces-1:0] pieces;
  logic [Pieces-1:0] pending;
  logic [Pieces-1:0] pick;
  lw_line_t comb_line;

  // Piece 2b is bank b's eviction and piece 2b+1 its next-chunk dword
  always_comb begin
    for (int unsigned b = 0; b < LW_BANKS; b++) begin
      pieces[2*b]   = comb_valid_i[b] && comb_i[b].evict;
      pieces[2*b+1] = comb_valid_i[b] && comb_i[b].link;
    end
  end

  assign pending = pieces & ~sent_q;
  assign pick    = pending & (~pending + 1'b1);

  always_comb begin
    comb_line = '0;
    for (int unsigned b = 0; b < LW_BANKS; b++) begin
      if (pick[2*b]) begin
        comb_line.line = comb_i[b].evict_line;
        comb_line.data = comb_i[b].evict_data;
        for (int unsigned l = 0; l < LW_LANES; l++) begin
          comb_line.strb[l*4+:4] = {4{comb_i[b].evict_mask[l]}};
        end
      end
      if (pick[2*b+1]) begin
        comb_line.line = comb_i[b].link_line;
        comb_line.data[LINE_W-32+:32] = comb_i[b].link_value;
        comb_line.strb[LINE_BYTES-4+:4] = 4'hf;
      end
    end
  end

  // Source arbitration
  logic [Sources-1:0] req;
  logic [Sources-1:0] gnt;
  logic tag_free;
  logic chosen_ready;
  logic issue;
  lw_line_t chosen;

  assign req = {hdr_valid_i, rec_valid_i, |pending};

  dm_rr_arb #(
      .N(Sources)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req),
      .advance_i(issue),
      .gnt_o    (gnt)
  );

  always_comb begin
    chosen = comb_line;
    if (gnt[1]) begin
      chosen = rec_i;
    end else if (gnt[2]) begin
      chosen.line = RING_LINE_W'(hdr_i.line);
      chosen.data = hdr_i.data;
      chosen.strb = '1;
    end
  end

  assign issue = (|req) && tag_free && chosen_ready;
  always_comb begin
    for (int unsigned b = 0; b < LW_BANKS; b++) begin
      comb_ready_o[b] = issue && gnt[0] && (|pick[2*b+:2]) && (pending[2*b+:2] == pick[2*b+:2]);
    end
  end
  assign rec_ready_o = issue && gnt[1];
  assign hdr_ready_o = issue && gnt[2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
    end else if (issue && gnt[0]) begin
      for (int unsigned b = 0; b < LW_BANKS; b++) begin
        if (comb_ready_o[b]) begin
          sent_q[2*b+:2] <= 2'b00;
        end else if (|pick[2*b+:2]) begin
          sent_q[2*b+:2] <= sent_q[2*b+:2] | pick[2*b+:2];
        end
      end
    end
  end

  // Tags
  logic [NumTags-1:0] busy_q;
  logic [MEM_TAG_W-1:0] next_tag_q;
  logic [OutstandingWidth-1:0] outstanding_q;
  logic b_done;

  assign tag_free = !busy_q[next_tag_q];
  assign b_done   = wr_rsp_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q        <= '0;
      next_tag_q    <= '0;
      outstanding_q <= '0;
      error_o       <= 1'b0;
    end else begin
      if (issue) begin
        busy_q[next_tag_q] <= 1'b1;
        next_tag_q         <= next_tag_q + 1'b1;
      end
      if (b_done) begin
        busy_q[wr_rsp_i.tag] <= 1'b0;
      end
      outstanding_q <= outstanding_q + OutstandingWidth'(issue) - OutstandingWidth'(b_done);
      error_o       <= b_done && (wr_rsp_i.resp == AXI_SLVERR || wr_rsp_i.resp == AXI_DECERR);
    end
  end

  // Registered request
  //
  // The chosen line is registered with its tag before the ring base is added, because the
  // piece pick, the source mux and the address adder do not fit one clock together.
  typedef struct packed {
    logic [MEM_TAG_W-1:0] tag;
    lw_line_t             line;
  } tagged_line_t;

  tagged_line_t chosen_in;
  logic chosen_valid;
  logic req_ready;
  tagged_line_t chosen_out;
  mem_wr_req_t req_in;

  assign chosen_in.tag  = next_tag_q;
  assign chosen_in.line = chosen;

  dm_skid #(
      .T(tagged_line_t)
  ) u_chosen (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (issue),
      .in_ready_o (chosen_ready),
      .in_data_i  (chosen_in),
      .out_valid_o(chosen_valid),
      .out_ready_i(req_ready),
      .out_data_o (chosen_out)
  );

  assign req_in.line = ring_base_line_i + LINE_ADDR_W'(chosen_out.line.line);
  assign req_in.tag  = chosen_out.tag;
  assign req_in.data = chosen_out.line.data;
  assign req_in.strb = chosen_out.line.strb;

  dm_skid #(
      .T(mem_wr_req_t)
  ) u_req (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (chosen_valid),
      .in_ready_o (req_ready),
      .in_data_i  (req_in),
      .out_valid_o(wr_req_valid_o),
      .out_ready_i(wr_req_ready_i),
      .out_data_o (wr_req_o)
  );

  assign idle_o = (outstanding_q == '0) && !chosen_valid && !wr_req_valid_o;

  // Checks
  `DM_ASSERT_IMPL(a_b_in_flight, wr_rsp_valid_i, busy_q[wr_rsp_i.tag])
  for (genvar b = 0; b < LW_BANKS; b++) begin : gen_checks
    `DM_ASSERT_IMPL(a_comb_not_empty, comb_valid_i[b], comb_i[b].evict || comb_i[b].link)
  end
  `DM_ASSERT_IMPL(a_one_grant, |req, $onehot(gnt))
  `DM_ASSERT_NEVER(a_same_tag_twice, issue && b_done && (wr_rsp_i.tag == next_tag_q))
  `DM_COVER(c_tag_stall, (|req) && !tag_free)

endmodule
