// Record stage of the tile fetcher: record reads, state lookup and the primitive stream.
//
// Every item from the list reader takes record buffer slots in list order, and each record read
// takes a tag from a free list that maps it back to its slot. The state stage then finds each
// record's state line in the cache, and the output stage delivers the items in slot order.
// Responses arrive on one lane per memory port, and every buffer written by responses has a bank
// per lane, so each slot and cache line remembers the lane that filled it.

`include "dm_assert.svh"

module dm_tile_fetch_rec
  import dm_tbr_pkg::*;
  import dm_tile_fetch_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic        item_valid_i,
    output logic        item_ready_o,
    input  fetch_item_t item_i,

    input  job_t  [            1:0] job_table_i,
    input  tile_t [FETCH_TILES-1:0] tile_info_i,
    output logic                    tile_free_o,

    output logic        rreq_valid_o,
    input  logic        rreq_ready_i,
    output mem_rd_req_t rreq_o,
    output logic        rreq_job_o,

    output logic        sreq_valid_o,
    input  logic        sreq_ready_i,
    output mem_rd_req_t sreq_o,
    output logic        sreq_job_o,

    input  logic        [AXI_PORTS-1:0] rsp_valid_i,
    input  mem_rd_rsp_t [AXI_PORTS-1:0] rsp_i,
    output logic        [AXI_PORTS-1:0] rsp_done_o,
    output logic        [AXI_PORTS-1:0] rsp_job_o,

    output logic     prim_valid_o,
    input  logic     prim_ready_i,
    output bk_prim_t prim_o,

    output logic           rperr_valid_o,
    input  logic           rperr_ready_i,
    output fetch_ptr_err_t rperr_o,
    output logic           sperr_valid_o,
    input  logic           sperr_ready_i,
    output fetch_ptr_err_t sperr_o,

    output logic job_end_o,
    output logic job_end_slot_o,

    output logic [$clog2(REC_SLOTS+1)-1:0] used_o,
    output logic                           busy_o
);

  typedef logic [REC_SLOT_W-1:0] slot_t;
  typedef logic [RING_LINE_W-1:0] ring_line_t;

  function automatic slot_t slot_dec(slot_t s);
    return (s == '0) ? slot_t'(REC_SLOTS - 1) : s - 1'b1;
  endfunction

  // Bits of state_line carried by each beat of a record
  localparam screen_record_t ScreenBeat0 = screen_record_t'({256'd0, {256{1'b1}}});
  localparam screen_record_t ScreenBeat1 = screen_record_t'({{256{1'b1}}, 256'd0});
  localparam homog_record_t HomogBeat0 = homog_record_t'({768'd0, {256{1'b1}}});
  localparam homog_record_t HomogBeat1 = homog_record_t'({512'd0, {256{1'b1}}, 256'd0});
  localparam homog_record_t HomogBeat2 = homog_record_t'({256'd0, {256{1'b1}}, 512'd0});
  localparam homog_record_t HomogBeat3 = homog_record_t'({{256{1'b1}}, 768'd0});

  // Whether a beat carries bits of the state line
  function automatic logic side_beat(input logic homog, input logic second, input logic last);
    if (!homog) begin
      return ((last ? ScreenBeat1.state_line : ScreenBeat0.state_line) != '0);
    end
    unique case ({
      second, last
    })
      2'd0: return (HomogBeat0.state_line != '0);
      2'd1: return (HomogBeat1.state_line != '0);
      2'd2: return (HomogBeat2.state_line != '0);
      default: return (HomogBeat3.state_line != '0);
    endcase
  endfunction

  typedef struct packed {
    slot_t slot;
    slot_t side_slot;
    logic  homog;
    logic  second;
    logic  job;
  } rec_tag_info_t;

  // ---------------------------------------------------------------------------------------------
  // Record stage: one slot per clock
  // ---------------------------------------------------------------------------------------------

  logic                          rs_second_q;
  logic                          rs_slot_free;
  slot_t                         alloc_slot;
  logic                          rs_homog;
  logic                          rs_prim;
  logic                          rs_take_slot;
  logic                          rs_read;
  logic                          rs_bad;
  logic                          rs_item_done;
  ring_line_t                    rs_line;
  // Only some fields are used here
  /* verilator lint_off UNUSEDSIGNAL */
  pass_state_t                   rs_pass;
  /* verilator lint_on UNUSEDSIGNAL */
  // Only some fields are used here
  /* verilator lint_off UNUSEDSIGNAL */
  tile_t                         rs_tile;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [RING_OFFSET_W:0] rs_offset;
  rec_meta_t                     rs_meta;
  // Record tags: free list and what each tag's beats write
  localparam int unsigned TagCountW = $clog2(REC_TAGS + 1);
  typedef logic [$clog2(REC_TAGS)-1:0] rec_tag_t;
  rec_tag_t                      free_tag_q    [REC_TAGS];
  rec_tag_t                      free_head_q;
  rec_tag_t                      free_tail_q;
  logic          [TagCountW-1:0] free_count_q;
  rec_tag_info_t                 tag_info_q    [REC_TAGS];
  rec_tag_t                      take_tag;
  logic          [AXI_PORTS-1:0] tag_release;
  rec_tag_t      [AXI_PORTS-1:0] release_tag;
  logic          [AXI_PORTS-1:0] tag_release_q;
  rec_tag_t      [AXI_PORTS-1:0] release_tag_q;

  function automatic rec_tag_t tag_inc(rec_tag_t t);
    return (t == rec_tag_t'(REC_TAGS - 1)) ? '0 : t + 1'b1;
  endfunction


  logic           rreq_valid_q;
  mem_rd_req_t    rreq_q;
  logic           rreq_job_q;
  logic           rreq_free;
  logic           rperr_valid_q;
  fetch_ptr_err_t rperr_q;

  assign rs_tile = tile_info_i[item_i.tile];
  assign rs_pass = job_table_i[rs_tile.job_slot].pass;
  assign rs_prim = (item_i.kind == ITEM_PRIM);
  assign rs_homog = rs_prim && (item_i.entry.kind == REC_HOMOGENEOUS);
  assign rs_line = item_i.entry.record_line + ring_line_t'(rs_second_q);
  assign rs_offset = {1'b0, rs_line, LINE_SHIFT'(0)};
  assign rs_bad = rs_prim && (rs_offset >= {1'b0, rs_pass.ring_size});
  assign rreq_free = !rreq_valid_q || rreq_ready_i;

  // A bad line waits for the error register, a good one for the request register
  always_comb begin
    rs_take_slot = 1'b0;
    rs_read = 1'b0;
    if (item_valid_i && rs_slot_free) begin
      if (!rs_prim) begin
        rs_take_slot = 1'b1;
      end else if (rs_bad) begin
        rs_take_slot = !rperr_valid_q || rperr_ready_i;
      end else begin
        rs_take_slot = rreq_free && (free_count_q != '0);
        rs_read = rs_take_slot;
      end
    end
  end

  assign rs_item_done = rs_take_slot && (!rs_homog || rs_second_q);
  assign item_ready_o = rs_item_done;

  always_comb begin
    rs_meta = '0;
    rs_meta.kind = item_i.kind;
    rs_meta.tile = item_i.tile;
    rs_meta.homog = rs_homog;
    rs_meta.second = rs_second_q;
    rs_meta.job = rs_tile.job_slot;
    rs_meta.end_error = item_i.error;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rs_second_q   <= 1'b0;
      rreq_valid_q  <= 1'b0;
      rperr_valid_q <= 1'b0;
    end else begin
      if (rs_take_slot) begin
        rs_second_q <= rs_homog && !rs_second_q;
      end
      if (rs_read) begin
        rreq_valid_q <= 1'b1;
      end else if (rreq_ready_i) begin
        rreq_valid_q <= 1'b0;
      end
      if (rs_take_slot && rs_bad) begin
        rperr_valid_q <= 1'b1;
      end else if (rperr_ready_i) begin
        rperr_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rs_read) begin
      rreq_q.line <= rs_pass.ring_base[ADDR_W-1:LINE_SHIFT] + LINE_ADDR_W'(rs_line);
      rreq_q.tag  <= 8'(TAG_REC_BASE) + 8'(take_tag);
      rreq_job_q  <= rs_tile.job_slot;
    end
    if (rs_take_slot && rs_bad) begin
      rperr_q.tile <= item_i.tile;
      rperr_q.addr <= rs_pass.ring_base + ADDR_W'(rs_offset);
    end
  end

  assign rreq_valid_o = rreq_valid_q;
  assign rreq_o = rreq_q;
  assign rreq_job_o = rreq_job_q;
  assign rperr_valid_o = rperr_valid_q;
  assign rperr_o = rperr_q;

  // ---------------------------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------------------------

  logic          [AXI_PORTS-1:0]                  rsp_valid_q;
  mem_rd_rsp_t   [AXI_PORTS-1:0]                  rsp_q;
  rec_tag_info_t [AXI_PORTS-1:0]                  rsp_info_q;
  logic          [AXI_PORTS-1:0]                  rsp_rec;
  logic          [AXI_PORTS-1:0]                  rsp_rec_q;
  logic          [AXI_PORTS-1:0]                  side_wr_q;
  logic          [AXI_PORTS-1:0]                  rsp_state;
  logic          [AXI_PORTS-1:0]                  rsp_state_job;
  logic          [AXI_PORTS-1:0]                  rsp_final;
  logic          [AXI_PORTS-1:0]                  side_wr;
  slot_t         [AXI_PORTS-1:0]                  rsp_slot;
  (* dont_touch = "true" *) slot_t [AXI_PORTS-1:0] rsp_final_slot_q;
  logic          [AXI_PORTS-1:0]                  rsp_error;
  logic          [AXI_PORTS-1:0][RING_LINE_W-1:0] side_wr_data;
  logic          [AXI_PORTS-1:0][RING_LINE_W-1:0] side_wr_mask;
  slot_t         [AXI_PORTS-1:0]                  side_wr_addr;

  dm_span_read #(
      .T          (rec_tag_t),
      .ENTRIES    (REC_TAGS),
      .INDEX_WIDTH($bits(rec_tag_t))
  ) u_free_read (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .read_i   (1'b1),
      .entries_i(free_tag_q),
      .index_i  (free_head_q),
      .entry_o  (take_tag)
  );

  for (genvar p = 0; p < AXI_PORTS; p++) begin : gen_rsp
    rec_tag_info_t info;
    logic          rec;

    assign rec = rsp_valid_i[p] && (rsp_i[p].tag < 8'(TAG_REC_BASE + REC_TAGS));

    dm_span_read #(
        .T          (rec_tag_info_t),
        .ENTRIES    (REC_TAGS),
        .INDEX_WIDTH($bits(rec_tag_t))
    ) u_info_read (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .read_i   (rec),
        .entries_i(tag_info_q),
        .index_i  (rec_tag_t'(rsp_i[p].tag - 8'(TAG_REC_BASE))),
        .entry_o  (info)
    );

    // Response register
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rsp_valid_q[p] <= 1'b0;
        rsp_rec_q[p]   <= 1'b0;
        side_wr_q[p]   <= 1'b0;
      end else begin
        rsp_valid_q[p] <= rsp_valid_i[p];
        rsp_rec_q[p]   <= rec;
        side_wr_q[p]   <= rec && side_beat(info.homog, info.second, rsp_i[p].last);
      end
    end

    // Look the tag up a clock ahead of the buffer writes to keep the tag table off the RAM write
    // path. Every response waits this clock, so the buffers and beat flags keep arrival order.
    // The beat flag read that frees the tag takes a slot copy of its own, because the slot
    // register also decodes the flag, lane and side writes of all 320 slots.
    always_ff @(posedge clk_i) begin
      if (rsp_valid_i[p]) begin
        rsp_q[p]            <= rsp_i[p];
        rsp_info_q[p]       <= info;
        rsp_final_slot_q[p] <= info.slot;
      end
    end

    assign rsp_rec[p] = rsp_rec_q[p];
    assign release_tag[p] = rec_tag_t'(rsp_q[p].tag - 8'(TAG_REC_BASE));
    assign rsp_slot[p] = rsp_info_q[p].slot;
    assign tag_release[p] = rsp_rec[p] && rsp_final[p];
    assign rsp_error[p] = (rsp_q[p].resp != AXI_OKAY) && (rsp_q[p].resp != AXI_EXOKAY);

    // State line of a record, kept per record in its first slot
    always_comb begin
      // Only the state line of each record is used here
      /* verilator lint_off UNUSEDSIGNAL */
      screen_record_t screen;
      homog_record_t homog;
      /* verilator lint_on UNUSEDSIGNAL */
      logic [1:0] position;
      position = {rsp_info_q[p].second, rsp_q[p].last};
      screen = screen_record_t'({rsp_q[p].data, rsp_q[p].data});
      homog = homog_record_t'({rsp_q[p].data, rsp_q[p].data, rsp_q[p].data, rsp_q[p].data});
      side_wr_addr[p] = rsp_info_q[p].side_slot;
      if (rsp_info_q[p].homog) begin
        side_wr_data[p] = homog.state_line;
        unique case (position)
          2'd0: side_wr_mask[p] = HomogBeat0.state_line;
          2'd1: side_wr_mask[p] = HomogBeat1.state_line;
          2'd2: side_wr_mask[p] = HomogBeat2.state_line;
          default: side_wr_mask[p] = HomogBeat3.state_line;
        endcase
      end else begin
        side_wr_data[p] = screen.state_line;
        side_wr_mask[p] = rsp_q[p].last ? ScreenBeat1.state_line : ScreenBeat0.state_line;
      end
    end

    assign side_wr[p] = side_wr_q[p];

    `DM_ASSERT(a_side_write, side_wr[p] == (rsp_rec[p] && (side_wr_mask[p] != '0)))
    assign rsp_done_o[p] = rsp_rec[p] || rsp_state[p];
    assign rsp_job_o[p]  = rsp_state[p] ? rsp_state_job[p] : rsp_info_q[p].job;
  end

  // A state record lies within one line, so one lane writes it
  `DM_ASSERT_NEVER(a_side_one_lane, (side_wr == '1) && (side_wr_addr[0] == side_wr_addr[1]))

  // ---------------------------------------------------------------------------------------------
  // Record tags
  // ---------------------------------------------------------------------------------------------

  // Full after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_head_q   <= '0;
      free_tail_q   <= '0;
      free_count_q  <= TagCountW'(REC_TAGS);
      tag_release_q <= '0;
      release_tag_q <= '0;
      for (int unsigned t = 0; t < REC_TAGS; t++) begin
        free_tag_q[t] <= rec_tag_t'(t);
      end
    end else begin
      if (rs_read) begin
        free_head_q <= tag_inc(free_head_q);
      end
      // A tag returns to the list a clock after its last beat, which keeps the beat flag lookup
      // off the list write. Lane 1's tag goes behind lane 0's when both lanes release one.
      tag_release_q <= tag_release;
      release_tag_q <= release_tag;
      if (tag_release_q[0]) begin
        free_tag_q[free_tail_q] <= release_tag_q[0];
      end
      if (tag_release_q[1]) begin
        free_tag_q[tag_release_q[0]?tag_inc(free_tail_q) : free_tail_q] <= release_tag_q[1];
      end
      free_tail_q <= (tag_release_q == 2'b11) ? tag_inc(
          tag_inc(free_tail_q)
      ) : ((tag_release_q != '0) ? tag_inc(
          free_tail_q
      ) : free_tail_q);
      free_count_q <= free_count_q + TagCountW'(tag_release_q[0]) + TagCountW'(tag_release_q[1])
          - TagCountW'(rs_read);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rs_read) begin
      tag_info_q[take_tag].slot      <= alloc_slot;
      tag_info_q[take_tag].side_slot <= rs_second_q ? slot_dec(alloc_slot) : alloc_slot;
      tag_info_q[take_tag].homog     <= rs_homog;
      tag_info_q[take_tag].second    <= rs_second_q;
      tag_info_q[take_tag].job       <= rs_tile.job_slot;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Slot buffer, state stage and output stage
  // ---------------------------------------------------------------------------------------------

  logic                             state_valid;
  rec_meta_t                        state_meta;
  slot_t                            state_slot;
  logic                             state_error;
  logic                             state_side_lane;
  logic                             state_take;
  logic                             ann_valid;
  slot_t                            ann_slot;
  logic                             ann_pair;
  logic                             ann_ref;
  logic                             ann_serr;
  logic      [STATE_LINE_IDX_W-1:0] ann_line;
  logic                             head_valid;
  rec_meta_t                        head_meta;
  slot_t                            head_slot;
  logic                             head_error;
  logic                             head_serr;
  logic                             head_ref;
  logic      [STATE_LINE_IDX_W-1:0] head_line;
  logic                             head_rec_lane;
  logic                             head_take;
  logic      [     STATE_LINES-1:0] line_pending;
  logic      [     STATE_LINES-1:0] line_error;
  logic                             state_rd;
  logic      [STATE_LINE_IDX_W-1:0] state_rd_line;
  be_state_t                        state;
  logic                             release_ref;
  logic      [STATE_LINE_IDX_W-1:0] release_line;
  logic                             slots_busy;

  dm_tile_fetch_slots u_slots (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_i          (rs_take_slot),
      .alloc_ahead_i    (item_i.ahead),
      .alloc_hole_i     (item_i.hole),
      .alloc_room_i     (item_i.room),
      .alloc_read_i     (rs_read),
      .alloc_error_i    (rs_bad),
      .alloc_meta_i     (rs_meta),
      .alloc_room_o     (rs_slot_free),
      .alloc_slot_o     (alloc_slot),
      .alloc_used_o     (used_o),
      .rsp_rec_i        (rsp_rec),
      .rsp_slot_i       (rsp_slot),
      .rsp_final_slot_i (rsp_final_slot_q),
      .rsp_last_i       ({rsp_q[1].last, rsp_q[0].last}),
      .rsp_error_i      (rsp_error),
      .side_wr_i        (side_wr),
      .side_slot_i      (side_wr_addr),
      .rsp_final_o      (rsp_final),
      .state_valid_o    (state_valid),
      .state_meta_o     (state_meta),
      .state_slot_o     (state_slot),
      .state_error_o    (state_error),
      .state_side_lane_o(state_side_lane),
      .state_take_i     (state_take),
      .ann_valid_i      (ann_valid),
      .ann_slot_i       (ann_slot),
      .ann_pair_i       (ann_pair),
      .ann_ref_i        (ann_ref),
      .ann_serr_i       (ann_serr),
      .ann_line_i       (ann_line),
      .head_valid_o     (head_valid),
      .head_meta_o      (head_meta),
      .head_slot_o      (head_slot),
      .head_error_o     (head_error),
      .head_serr_o      (head_serr),
      .head_ref_o       (head_ref),
      .head_line_o      (head_line),
      .head_rec_lane_o  (head_rec_lane),
      .head_take_i      (head_take),
      .busy_o           (slots_busy)
  );

  dm_tile_fetch_state u_state (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .job_table_i     (job_table_i),
      .tile_info_i     (tile_info_i),
      .slot_valid_i    (state_valid),
      .slot_meta_i     (state_meta),
      .slot_i          (state_slot),
      .slot_error_i    (state_error),
      .slot_side_lane_i(state_side_lane),
      .slot_take_o     (state_take),
      .side_wr_i       (side_wr),
      .side_wr_slot_i  (side_wr_addr),
      .side_wr_mask_i  (side_wr_mask),
      .side_wr_data_i  (side_wr_data),
      .ann_valid_o     (ann_valid),
      .ann_slot_o      (ann_slot),
      .ann_pair_o      (ann_pair),
      .ann_ref_o       (ann_ref),
      .ann_serr_o      (ann_serr),
      .ann_line_o      (ann_line),
      .sreq_valid_o    (sreq_valid_o),
      .sreq_ready_i    (sreq_ready_i),
      .sreq_o          (sreq_o),
      .sreq_job_o      (sreq_job_o),
      .rsp_valid_i     (rsp_valid_q),
      .rsp_i           (rsp_q),
      .rsp_state_o     (rsp_state),
      .rsp_job_o       (rsp_state_job),
      .line_pending_o  (line_pending),
      .line_error_o    (line_error),
      .state_rd_i      (state_rd),
      .state_rd_line_i (state_rd_line),
      .state_o         (state),
      .release_i       (release_ref),
      .release_line_i  (release_line),
      .sperr_valid_o   (sperr_valid_o),
      .sperr_ready_i   (sperr_ready_i),
      .sperr_o         (sperr_o),
      .job_end_o       (job_end_o),
      .job_end_slot_o  (job_end_slot_o)
  );

  dm_tile_fetch_out u_out (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tile_info_i    (tile_info_i),
      .head_valid_i   (head_valid),
      .head_meta_i    (head_meta),
      .head_slot_i    (head_slot),
      .head_error_i   (head_error),
      .head_serr_i    (head_serr),
      .head_ref_i     (head_ref),
      .head_line_i    (head_line),
      .head_rec_lane_i(head_rec_lane),
      .head_take_o    (head_take),
      .line_pending_i (line_pending),
      .line_error_i   (line_error),
      .state_rd_o     (state_rd),
      .state_rd_line_o(state_rd_line),
      .state_i        (state),
      .release_o      (release_ref),
      .release_line_o (release_line),
      .rsp_rec_i      (rsp_rec),
      .rsp_slot_i     (rsp_slot),
      .rsp_i          (rsp_q),
      .rperr_valid_i  (rperr_valid_q),
      .rperr_tile_i   (rperr_q.tile),
      .sperr_valid_i  (sperr_valid_o),
      .sperr_tile_i   (sperr_o.tile),
      .prim_valid_o   (prim_valid_o),
      .prim_ready_i   (prim_ready_i),
      .prim_o         (prim_o),
      .tile_free_o    (tile_free_o)
  );

  assign busy_o = slots_busy || sreq_valid_o || rreq_valid_q || (rsp_valid_q != '0);

  // ---------------------------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------------------------

  `DM_ASSERT_STABLE_HS(a_item_stable, item_valid_i, item_ready_o, item_i)
  `DM_ASSERT_STABLE_HS(a_rreq_stable, rreq_valid_o, rreq_ready_i, rreq_o)
  `DM_ASSERT_STABLE_HS(a_rperr_stable, rperr_valid_o, rperr_ready_i, rperr_o)
  `DM_ASSERT(a_free_bound, free_count_q <= TagCountW'(REC_TAGS))
  `DM_ASSERT(a_free_tail_range, free_tail_q < rec_tag_t'(REC_TAGS))
  `DM_ASSERT_IMPL(a_take_tag_range, rs_read, take_tag < rec_tag_t'(REC_TAGS))
  `DM_ASSERT_NEVER(a_tag_underflow, rs_read && (free_count_q == '0))

  `DM_STATIC_ASSERT(gen_ports_check, AXI_PORTS == 2)

endmodule
