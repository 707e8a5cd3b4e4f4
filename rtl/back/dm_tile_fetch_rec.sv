// Record stage of the tile fetcher: record reads, state lookup and the primitive stream.
//
// Every item from the list reader takes record buffer slots in list order (two for a
// homogeneous record, one for anything else), and each record read takes a tag from a free list
// that maps it back to its slot. Once a record has arrived, the state stage looks its state line
// up in a sixteen-line cache and starts a fill on a miss without blocking later records. The
// output stage reads slots in order and drops the rest of a tile after the first primitive that
// failed. Responses arrive on one lane per memory port, and every buffer written by responses has
// a bank per lane, so each slot and cache line remembers the lane that filled it.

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

    output logic busy_o
);

  localparam int unsigned CountW = $clog2(REC_SLOTS + 1);
  localparam int unsigned StateW = $bits(be_state_t);
  localparam int unsigned RefW = REC_SLOT_W + 1;
  localparam int unsigned GenW = 2;
  localparam logic [7:0] TagStateBase = 8'(TAG_STATE_BASE);

  typedef logic [REC_SLOT_W-1:0] slot_t;
  typedef logic [STATE_LINE_IDX_W-1:0] line_idx_t;
  typedef logic [RING_LINE_W-1:0] ring_line_t;

  typedef struct packed {
    item_kind_e kind;
    logic [FETCH_TILE_W-1:0] tile;
    // Only some fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    logic homog;
    /* verilator lint_on UNUSEDSIGNAL */
    logic second;
    logic job;
    logic end_error;
  } rec_meta_t;

  function automatic slot_t slot_inc(slot_t s);
    return (s == slot_t'(REC_SLOTS - 1)) ? '0 : s + 1'b1;
  endfunction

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

  // ---------------------------------------------------------------------------------------------
  // Slots
  // ---------------------------------------------------------------------------------------------

  rec_meta_t                 meta_q        [REC_SLOTS];
  logic      [REC_SLOTS-1:0] beat0_q;
  logic      [REC_SLOTS-1:0] beat1_q;
  logic      [REC_SLOTS-1:0] noread_q;
  logic      [REC_SLOTS-1:0] err_q;
  logic      [REC_SLOTS-1:0] rec_lane_q;
  logic      [REC_SLOTS-1:0] side_lane_q;
  line_idx_t                 ann_line_q    [REC_SLOTS];
  logic      [REC_SLOTS-1:0] ann_ref_q;
  logic      [REC_SLOTS-1:0] ann_serr_q;
  slot_t                     alloc_ptr_q;
  slot_t                     state_ptr_q;
  slot_t                     out_ptr_q;
  logic      [   CountW-1:0] alloc_count_q;
  logic      [   CountW-1:0] state_count_q;
  logic      [   CountW-1:0] ann_count_q;

  typedef struct packed {
    slot_t slot;
    slot_t side_slot;
    logic  homog;
    logic  second;
    logic  job;
  } rec_tag_info_t;

  function automatic logic slot_complete(input logic b0, input logic b1, input logic nr);
    return (b0 && b1) || nr;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Record stage: one slot per clock
  // ---------------------------------------------------------------------------------------------

  logic                          rs_second_q;
  logic                          rs_slot_free;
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
  rec_tag_t                      free_tag_q   [REC_TAGS];
  rec_tag_t                      free_head_q;
  rec_tag_t                      free_tail_q;
  logic          [TagCountW-1:0] free_count_q;
  rec_tag_info_t                 tag_info_q   [REC_TAGS];
  rec_tag_t                      take_tag;
  logic          [AXI_PORTS-1:0] tag_release;
  rec_tag_t      [AXI_PORTS-1:0] release_tag;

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
  assign rs_slot_free = (alloc_count_q != CountW'(REC_SLOTS));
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
  logic          [AXI_PORTS-1:0]                  rsp_state;
  slot_t         [AXI_PORTS-1:0]                  rsp_slot;
  logic          [AXI_PORTS-1:0]                  rsp_error;
  logic          [AXI_PORTS-1:0][RING_LINE_W-1:0] side_wr_data;
  logic          [AXI_PORTS-1:0][RING_LINE_W-1:0] side_wr_mask;
  slot_t         [AXI_PORTS-1:0]                  side_wr_addr;
  line_idx_t     [AXI_PORTS-1:0]                  rsp_line;

  assign take_tag = free_tag_q[free_head_q];

  for (genvar p = 0; p < AXI_PORTS; p++) begin : gen_rsp
    // Response register
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rsp_valid_q[p] <= 1'b0;
      end else begin
        rsp_valid_q[p] <= rsp_valid_i[p];
      end
    end

    // Look the tag up a clock ahead of the buffer writes to keep the tag table off the RAM write
    // path. Every response waits this clock, so the buffers and beat flags keep arrival order.
    always_ff @(posedge clk_i) begin
      if (rsp_valid_i[p]) begin
        rsp_q[p]      <= rsp_i[p];
        rsp_info_q[p] <= tag_info_q[rec_tag_t'(rsp_i[p].tag-8'(TAG_REC_BASE))];
      end
    end

    assign rsp_rec[p] = rsp_valid_q[p] && (rsp_q[p].tag < 8'(TAG_REC_BASE + REC_TAGS));
    assign rsp_state[p] = rsp_valid_q[p] && (rsp_q[p].tag >= TagStateBase);
    assign release_tag[p] = rec_tag_t'(rsp_q[p].tag - 8'(TAG_REC_BASE));
    assign rsp_slot[p] = rsp_info_q[p].slot;
    assign tag_release[p] = rsp_rec[p] &&
        (rsp_q[p].last ? beat0_q[rsp_slot[p]] : beat1_q[rsp_slot[p]]);
    assign rsp_line[p] = line_idx_t'(rsp_q[p].tag - TagStateBase);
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

    assign rsp_done_o[p] = rsp_rec[p] || rsp_state[p];

    `DM_ASSERT_NEVER(a_rec_unexpected, rsp_rec[p] && noread_q[rsp_slot[p]])
  end

  // A state record lies within one line, so one lane writes it
  `DM_ASSERT_NEVER(
      a_side_one_lane,
      (rsp_rec == '1) && (side_wr_mask[0] != '0) && (side_wr_mask[1] != '0) && (side_wr_addr[0] == side_wr_addr[1]))

  // ---------------------------------------------------------------------------------------------
  // State cache
  // ---------------------------------------------------------------------------------------------

  ring_line_t                               line_tag_q     [STATE_LINES];
  logic       [       GenW-1:0]             line_gen_q     [STATE_LINES];
  logic       [       RefW-1:0]             line_ref_q     [STATE_LINES];
  logic       [STATE_LINES-1:0]             line_valid_q;
  logic       [STATE_LINES-1:0]             line_pending_q;
  logic       [STATE_LINES-1:0]             line_err_q;
  logic       [STATE_LINES-1:0]             line_job_q;
  logic       [STATE_LINES-1:0]             line_beat0_q;
  logic       [STATE_LINES-1:0]             line_beat1_q;
  // Upper part of a state record line is reserved
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [  AXI_PORTS-1:0][LINE_W-1:0] state_rd_data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [STATE_LINES-1:0]             line_lane_q;
  logic       [       GenW-1:0]             gen_q;
  logic                                     new_job_q;

  for (genvar p = 0; p < AXI_PORTS; p++) begin : gen_rsp_job
    assign rsp_job_o[p] = rsp_state[p] ? line_job_q[rsp_line[p]] : rsp_info_q[p].job;

    `DM_ASSERT_NEVER(a_state_unexpected, rsp_state[p] && !line_pending_q[rsp_line[p]])
  end


  // ---------------------------------------------------------------------------------------------
  // State stage: S0 picks the next complete item and reads its state line, S1 looks it up
  // ---------------------------------------------------------------------------------------------

  rec_meta_t                                         s0_meta;
  logic                                              s0_ready_item;
  logic                                              s0_fire;
  logic                                              s0_rec_err;
  slot_t                                             s0_next;
  logic                                              s1_valid_q;
  slot_t                                             s1_slot_q;
  // Only some fields are used here
  /* verilator lint_off UNUSEDSIGNAL */
  rec_meta_t                                         s1_meta_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                              s1_rec_err_q;
  logic                                              s1_first_q;
  ring_line_t                                        s1_sl_q;
  ring_line_t                                        s1_sl;
  logic           [  AXI_PORTS-1:0][RING_LINE_W-1:0] side_rd_data;
  logic                                              s1_side_lane_q;
  logic                                              s1_done;
  logic                                              s1_lookup;
  logic                                              s1_bad;
  logic           [RING_OFFSET_W:0]                  s1_offset;
  // Only some fields are used here
  /* verilator lint_off UNUSEDSIGNAL */
  pass_state_t                                       s1_pass;
  /* verilator lint_on UNUSEDSIGNAL */
  // Only some fields are used here
  /* verilator lint_off UNUSEDSIGNAL */
  tile_t                                             s1_tile;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [STATE_LINES-1:0]                  s1_hit_vec;
  logic                                              s1_hit;
  line_idx_t                                         s1_hit_line;
  logic                                              s1_victim_ok;
  line_idx_t                                         s1_victim;
  logic                                              s1_miss_go;
  logic                                              s1_job_end;
  logic                                              sreq_valid_q;
  mem_rd_req_t                                       sreq_q;
  logic                                              sreq_job_q;
  logic                                              sperr_valid_q;
  fetch_ptr_err_t                                    sperr_q;

  assign s0_meta = meta_q[state_ptr_q];
  assign s0_next = slot_inc(state_ptr_q);
  always_comb begin
    s0_ready_item = 1'b0;
    s0_rec_err = err_q[state_ptr_q];
    if (state_count_q != '0) begin
      if (s0_meta.kind != ITEM_PRIM) begin
        s0_ready_item = 1'b1;
      end else if (!s0_meta.homog) begin
        s0_ready_item =
            slot_complete(beat0_q[state_ptr_q], beat1_q[state_ptr_q], noread_q[state_ptr_q]);
      end else begin
        s0_ready_item = (state_count_q >= CountW'(2)) &&
            slot_complete(beat0_q[state_ptr_q], beat1_q[state_ptr_q], noread_q[state_ptr_q]) &&
            slot_complete(beat0_q[s0_next], beat1_q[s0_next], noread_q[s0_next]);
        s0_rec_err = err_q[state_ptr_q] || err_q[s0_next];
      end
    end
  end

  assign s0_fire = s0_ready_item && (!s1_valid_q || s1_done);

  for (genvar p = 0; p < AXI_PORTS; p++) begin : gen_side_bank
    dm_ram_1r1w #(
        .DEPTH(REC_SLOTS),
        .WIDTH(RING_LINE_W),
        .LANE (1)
    ) u_side_ram (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .wr_en_i     (rsp_rec[p] && (side_wr_mask[p] != '0)),
        .wr_addr_i   (side_wr_addr[p]),
        .wr_lane_en_i(side_wr_mask[p]),
        .wr_data_i   (side_wr_data[p]),
        .rd_en_i     (s0_fire),
        .rd_addr_i   (state_ptr_q),
        .rd_data_o   (side_rd_data[p])
    );
  end

  assign s1_sl = s1_first_q ? side_rd_data[s1_side_lane_q] : s1_sl_q;
  assign s1_tile = tile_info_i[s1_meta_q.tile];
  assign s1_pass = job_table_i[s1_tile.job_slot].pass;
  assign s1_offset = {1'b0, s1_sl, LINE_SHIFT'(0)};
  assign s1_lookup = s1_valid_q && (s1_meta_q.kind == ITEM_PRIM) && !s1_rec_err_q;
  assign s1_bad = s1_lookup && (s1_offset >= {1'b0, s1_pass.ring_size});

  always_comb begin
    for (int unsigned l = 0; l < STATE_LINES; l++) begin
      s1_hit_vec[l] = (line_tag_q[l] == s1_sl) && (line_gen_q[l] == gen_q) &&
          (line_valid_q[l] || line_pending_q[l]) && !line_err_q[l];
    end
    s1_hit = |s1_hit_vec;
    s1_hit_line = '0;
    for (int l = STATE_LINES - 1; l >= 0; l--) begin
      if (s1_hit_vec[l]) begin
        s1_hit_line = line_idx_t'(l);
      end
    end
    // Victim: an unreferenced line, one of an old job first
    s1_victim_ok = 1'b0;
    s1_victim = '0;
    for (int l = STATE_LINES - 1; l >= 0; l--) begin
      if ((line_ref_q[l] == '0) && !line_pending_q[l]) begin
        s1_victim_ok = 1'b1;
        s1_victim = line_idx_t'(l);
      end
    end
    for (int l = STATE_LINES - 1; l >= 0; l--) begin
      if ((line_ref_q[l] == '0) && !line_pending_q[l] &&
          !(line_valid_q[l] && (line_gen_q[l] == gen_q))) begin
        s1_victim = line_idx_t'(l);
      end
    end
  end

  assign s1_miss_go = s1_lookup && !s1_bad && !s1_hit && s1_victim_ok &&
      (!sreq_valid_q || sreq_ready_i);

  always_comb begin
    s1_done = 1'b0;
    if (s1_valid_q) begin
      if (!s1_lookup) begin
        s1_done = 1'b1;
      end else if (s1_bad) begin
        s1_done = !sperr_valid_q || sperr_ready_i;
      end else if (s1_hit) begin
        s1_done = 1'b1;
      end else begin
        s1_done = s1_miss_go;
      end
    end
  end

  assign s1_job_end = s1_done && ((s1_meta_q.kind == ITEM_MARKER) ||
      ((s1_meta_q.kind == ITEM_END) && s1_tile.last_of_job));
  assign job_end_o = s1_job_end;
  assign job_end_slot_o = s1_tile.job_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q     <= 1'b0;
      s1_first_q     <= 1'b0;
      s1_slot_q      <= '0;
      s1_meta_q      <= '0;
      s1_rec_err_q   <= 1'b0;
      s1_sl_q        <= '0;
      s1_side_lane_q <= 1'b0;
      sreq_valid_q   <= 1'b0;
      sperr_valid_q  <= 1'b0;
      gen_q          <= '0;
      new_job_q      <= 1'b1;
    end else begin
      if (s0_fire) begin
        s1_valid_q   <= 1'b1;
        s1_first_q   <= 1'b1;
        s1_slot_q    <= state_ptr_q;
        s1_meta_q    <= s0_meta;
        s1_rec_err_q <= s0_rec_err;
        s1_side_lane_q <= side_lane_q[state_ptr_q];
      end else begin
        if (s1_done) begin
          s1_valid_q <= 1'b0;
        end
        s1_first_q <= 1'b0;
      end
      if (s1_first_q) begin
        s1_sl_q <= s1_sl;
      end
      if (s1_miss_go) begin
        sreq_valid_q <= 1'b1;
      end else if (sreq_ready_i) begin
        sreq_valid_q <= 1'b0;
      end
      if (s1_bad && s1_done) begin
        sperr_valid_q <= 1'b1;
      end else if (sperr_ready_i) begin
        sperr_valid_q <= 1'b0;
      end
      // A new job starts with a new cache generation
      if (s1_done && (s1_meta_q.kind == ITEM_BEGIN) && new_job_q) begin
        gen_q     <= gen_q + 1'b1;
        new_job_q <= 1'b0;
      end
      if (s1_job_end) begin
        new_job_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_miss_go) begin
      sreq_q.line <= s1_pass.ring_base[ADDR_W-1:LINE_SHIFT] + LINE_ADDR_W'(s1_sl);
      sreq_q.tag  <= TagStateBase + 8'(s1_victim);
      sreq_job_q  <= s1_tile.job_slot;
    end
    if (s1_bad && s1_done) begin
      sperr_q.tile <= s1_meta_q.tile;
      sperr_q.addr <= s1_pass.ring_base + ADDR_W'(s1_offset);
    end
  end

  assign sreq_valid_o = sreq_valid_q;
  assign sreq_o = sreq_q;
  assign sreq_job_o = sreq_job_q;
  assign sperr_valid_o = sperr_valid_q;
  assign sperr_o = sperr_q;

  // ---------------------------------------------------------------------------------------------
  // Output stage: O0 reads the record buffer, O1 builds the primitive
  // ---------------------------------------------------------------------------------------------

  rec_meta_t                             o0_meta;
  logic                                  o0_ready_item;
  logic                                  o0_fire;
  logic                                  o0_credit;
  logic                                  o0_state_ready;
  logic                                  o0_report_wait;
  logic                                  o0_second_q;
  logic                                  o1_valid_q;
  // Only some fields are used here
  /* verilator lint_off UNUSEDSIGNAL */
  rec_meta_t                             o1_meta_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                  o1_second_q;
  logic                                  o1_err_q;
  logic                                  o1_ref_q;
  line_idx_t                             o1_line_q;
  logic                                  o1_push;
  logic                                  o1_last_part;
  logic      [AXI_PORTS-1:0][LINE_W-1:0] rec_bank_rd_data;
  logic      [   LINE_W-1:0]             rec_rd_data;
  logic                                  o1_rec_lane_q;
  logic                                  o1_state_lane_q;
  line_idx_t                             o0_state_addr;
  logic      [   LINE_W-1:0]             hold_q;
  logic                                  dead_q;
  logic                                  fifo_in_valid;
  logic                                  fifo_in_ready;
  bk_prim_t                              fifo_in;
  logic      [          1:0]             fifo_count;
  logic                                  fifo_pop;
  line_idx_t                             o0_line;

  assign o0_meta = meta_q[out_ptr_q];
  assign o0_line = ann_line_q[out_ptr_q];
  assign o0_state_ready = (o0_meta.kind != ITEM_PRIM) || o0_second_q || !ann_ref_q[out_ptr_q] ||
      !line_pending_q[o0_line];
  // A tile end waits until the tile's pointer error report has left, so that the report never
  // names a tile that has gone
  assign o0_report_wait = (o0_meta.kind == ITEM_END) &&
      ((rperr_valid_q && (rperr_q.tile == o0_meta.tile)) ||
       (sperr_valid_q && (sperr_q.tile == o0_meta.tile)));
  assign o0_ready_item = (ann_count_q != '0) && o0_state_ready && !o0_report_wait;
  assign fifo_pop = prim_valid_o && prim_ready_i;
  assign o1_push = o1_valid_q && fifo_in_valid;
  assign o0_credit = (2'(fifo_count) + 2'(o1_push) - 2'(fifo_pop)) <= 2'd1;
  assign o0_fire = o0_ready_item && o0_credit;

  for (genvar p = 0; p < AXI_PORTS; p++) begin : gen_rec_bank
    dm_ram_1r1w #(
        .DEPTH(REC_SLOTS),
        .WIDTH(LINE_W),
        .LANE (AXI_DATA_W)
    ) u_rec_ram (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .wr_en_i     (rsp_rec[p]),
        .wr_addr_i   (rsp_slot[p]),
        .wr_lane_en_i({rsp_q[p].last, !rsp_q[p].last}),
        .wr_data_i   ({rsp_q[p].data, rsp_q[p].data}),
        .rd_en_i     (o0_fire),
        .rd_addr_i   (out_ptr_q),
        .rd_data_o   (rec_bank_rd_data[p])
    );
  end

  assign rec_rd_data   = rec_bank_rd_data[o1_rec_lane_q];
  assign o0_state_addr = o0_second_q ? o1_line_q : o0_line;

  assign o1_last_part  = !o1_meta_q.homog || o1_second_q;

  always_comb begin
    fifo_in = '0;
    fifo_in.tile = tile_info_i[o1_meta_q.tile];
    fifo_in_valid = 1'b0;
    unique case (o1_meta_q.kind)
      ITEM_BEGIN: begin
        fifo_in.kind  = BK_TILE_BEGIN;
        fifo_in_valid = 1'b1;
      end
      ITEM_PRIM: begin
        fifo_in.kind = BK_PRIM;
        fifo_in.rec_kind = o1_meta_q.homog ? REC_HOMOGENEOUS : REC_SCREEN;
        fifo_in.record = o1_meta_q.homog ? {rec_rd_data, hold_q} : {{LINE_W{1'b0}}, rec_rd_data};
        fifo_in.state = be_state_t'(state_rd_data[o1_state_lane_q][StateW-1:0]);
        fifo_in_valid = o1_last_part && !dead_q && !o1_err_q &&
            !(o1_ref_q && line_err_q[o1_line_q]);
      end
      ITEM_END: begin
        fifo_in.kind = BK_TILE_END;
        fifo_in.read_error = dead_q || o1_meta_q.end_error;
        fifo_in_valid = 1'b1;
      end
      default: begin
        fifo_in_valid = 1'b0;
      end
    endcase
  end

  dm_fifo #(
      .T    (bk_prim_t),
      .DEPTH(2)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (o1_push),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (fifo_in),
      .out_valid_o(prim_valid_o),
      .out_ready_i(prim_ready_i),
      .out_data_o (prim_o),
      .count_o    (fifo_count)
  );

  assign tile_free_o = o1_valid_q && ((o1_meta_q.kind == ITEM_END) ||
      (o1_meta_q.kind == ITEM_MARKER));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      o0_second_q     <= 1'b0;
      o1_valid_q      <= 1'b0;
      o1_meta_q       <= '0;
      o1_second_q     <= 1'b0;
      o1_err_q        <= 1'b0;
      o1_ref_q        <= 1'b0;
      o1_line_q       <= '0;
      o1_rec_lane_q   <= 1'b0;
      o1_state_lane_q <= 1'b0;
      dead_q          <= 1'b0;
    end else begin
      o1_valid_q <= o0_fire;
      if (o0_fire) begin
        o1_rec_lane_q <= rec_lane_q[out_ptr_q];
        o1_state_lane_q <= line_lane_q[o0_state_addr];
        o0_second_q <= o0_meta.homog && !o0_second_q;
        o1_meta_q <= o0_meta;
        o1_second_q <= o0_second_q;
        if (o0_second_q) begin
          o1_err_q <= o1_err_q || err_q[out_ptr_q];
        end else begin
          o1_err_q  <= err_q[out_ptr_q] || ann_serr_q[out_ptr_q];
          o1_ref_q  <= ann_ref_q[out_ptr_q];
          o1_line_q <= o0_line;
        end
      end
      if (o1_valid_q) begin
        unique case (o1_meta_q.kind)
          ITEM_BEGIN: dead_q <= 1'b0;
          ITEM_PRIM: begin
            if (o1_last_part && (o1_err_q || (o1_ref_q && line_err_q[o1_line_q]))) begin
              dead_q <= 1'b1;
            end
          end
          default: ;
        endcase
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (o1_valid_q && o1_meta_q.homog && !o1_second_q) begin
      hold_q <= rec_rd_data;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Slot and cache state
  // ---------------------------------------------------------------------------------------------

  logic [CountW-1:0] s0_step;
  assign s0_step = (s0_meta.kind == ITEM_PRIM && s0_meta.homog) ? CountW'(2) : CountW'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_ptr_q    <= '0;
      state_ptr_q    <= '0;
      out_ptr_q      <= '0;
      alloc_count_q  <= '0;
      state_count_q  <= '0;
      ann_count_q    <= '0;
      beat0_q        <= '0;
      beat1_q        <= '0;
      noread_q       <= '0;
      err_q          <= '0;
      rec_lane_q     <= '0;
      side_lane_q    <= '0;
      line_lane_q    <= '0;
      ann_ref_q      <= '0;
      ann_serr_q     <= '0;
      line_valid_q   <= '0;
      line_pending_q <= '0;
      line_err_q     <= '0;
      line_job_q     <= '0;
      line_beat0_q   <= '0;
      line_beat1_q   <= '0;
      for (int unsigned l = 0; l < STATE_LINES; l++) begin
        line_tag_q[l] <= '0;
        line_gen_q[l] <= '0;
        line_ref_q[l] <= '0;
      end
    end else begin
      // Allocation
      if (rs_take_slot) begin
        alloc_ptr_q           <= slot_inc(alloc_ptr_q);
        beat0_q[alloc_ptr_q]  <= 1'b0;
        beat1_q[alloc_ptr_q]  <= 1'b0;
        noread_q[alloc_ptr_q] <= !rs_read;
        err_q[alloc_ptr_q]    <= rs_bad;
      end

      // Record responses
      for (int unsigned p = 0; p < AXI_PORTS; p++) begin
        if (rsp_rec[p]) begin
          rec_lane_q[rsp_slot[p]] <= 1'(p);
          if (side_wr_mask[p] != '0) begin
            side_lane_q[side_wr_addr[p]] <= 1'(p);
          end
          if (rsp_q[p].last) begin
            beat1_q[rsp_slot[p]] <= 1'b1;
          end else begin
            beat0_q[rsp_slot[p]] <= 1'b1;
          end
          if (rsp_error[p]) begin
            err_q[rsp_slot[p]] <= 1'b1;
          end
        end
      end

      // State stage
      if (s0_fire) begin
        state_ptr_q <= (s0_step == CountW'(2)) ? slot_inc(s0_next) : s0_next;
      end
      if (s1_done) begin
        ann_ref_q[s1_slot_q]  <= s1_lookup && !s1_bad;
        ann_serr_q[s1_slot_q] <= s1_bad;
        ann_line_q[s1_slot_q] <= s1_hit ? s1_hit_line : s1_victim;
      end

      // Cache lines
      if (s1_done && (s1_meta_q.kind == ITEM_BEGIN) && new_job_q) begin
        line_valid_q <= '0;
      end
      if (s1_miss_go) begin
        line_tag_q[s1_victim]     <= s1_sl;
        line_gen_q[s1_victim]     <= gen_q;
        line_valid_q[s1_victim]   <= 1'b0;
        line_pending_q[s1_victim] <= 1'b1;
        line_err_q[s1_victim]     <= 1'b0;
        line_job_q[s1_victim]     <= s1_tile.job_slot;
        line_beat0_q[s1_victim]   <= 1'b0;
        line_beat1_q[s1_victim]   <= 1'b0;
      end
      for (int unsigned p = 0; p < AXI_PORTS; p++) begin
        if (rsp_state[p]) begin
          line_lane_q[rsp_line[p]] <= 1'(p);
          if (rsp_q[p].last) begin
            line_beat1_q[rsp_line[p]] <= 1'b1;
          end else begin
            line_beat0_q[rsp_line[p]] <= 1'b1;
          end
          if (rsp_error[p]) begin
            line_err_q[rsp_line[p]] <= 1'b1;
          end
          if (rsp_q[p].last ? line_beat0_q[rsp_line[p]] : line_beat1_q[rsp_line[p]]) begin
            line_pending_q[rsp_line[p]] <= 1'b0;
            line_valid_q[rsp_line[p]] <= (line_gen_q[rsp_line[p]] == gen_q) && !rsp_error[p] &&
                !line_err_q[rsp_line[p]];
          end
        end
      end
      for (int unsigned l = 0; l < STATE_LINES; l++) begin
        line_ref_q[l] <= line_ref_q[l]
            + RefW'(s1_done && s1_lookup && !s1_bad &&
                    ((s1_hit ? s1_hit_line : s1_victim) == line_idx_t'(l)))
            - RefW'(o1_valid_q && o1_last_part && o1_ref_q && (o1_line_q == line_idx_t'(l)));
      end

      // Output
      if (o0_fire) begin
        out_ptr_q <= slot_inc(out_ptr_q);
      end

      alloc_count_q <= alloc_count_q + CountW'(rs_take_slot) - CountW'(o0_fire);
      state_count_q <= state_count_q + CountW'(rs_take_slot) - (s0_fire ? s0_step : '0);
      ann_count_q <= ann_count_q + (s1_done ? ((s1_meta_q.kind == ITEM_PRIM && s1_meta_q.homog) ?
          CountW'(2) : CountW'(1)) : '0) - CountW'(o0_fire);
    end
  end

  // Tag free list, full after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_head_q  <= '0;
      free_tail_q  <= '0;
      free_count_q <= TagCountW'(REC_TAGS);
      for (int unsigned t = 0; t < REC_TAGS; t++) begin
        free_tag_q[t] <= rec_tag_t'(t);
      end
    end else begin
      if (rs_read) begin
        free_head_q <= tag_inc(free_head_q);
      end
      // Lane 1's tag goes behind lane 0's when both lanes release one
      if (tag_release[0]) begin
        free_tag_q[free_tail_q] <= release_tag[0];
      end
      if (tag_release[1]) begin
        free_tag_q[tag_release[0]?tag_inc(free_tail_q) : free_tail_q] <= release_tag[1];
      end
      free_tail_q <= (tag_release == 2'b11) ? tag_inc(
          tag_inc(free_tail_q)
      ) : ((tag_release != '0) ? tag_inc(
          free_tail_q
      ) : free_tail_q);
      free_count_q <= free_count_q + TagCountW'(tag_release[0]) + TagCountW'(tag_release[1])
          - TagCountW'(rs_read);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rs_read) begin
      tag_info_q[take_tag].slot      <= alloc_ptr_q;
      tag_info_q[take_tag].side_slot <= rs_second_q ? slot_dec(alloc_ptr_q) : alloc_ptr_q;
      tag_info_q[take_tag].homog     <= rs_homog;
      tag_info_q[take_tag].second    <= rs_second_q;
      tag_info_q[take_tag].job       <= rs_tile.job_slot;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rs_take_slot) begin
      meta_q[alloc_ptr_q] <= rs_meta;
    end
  end

  // State record lines of the cache, a bank per lane
  for (genvar p = 0; p < AXI_PORTS; p++) begin : gen_state_bank
    dm_ram_1r1w #(
        .DEPTH(STATE_LINES),
        .WIDTH(LINE_W),
        .LANE (AXI_DATA_W)
    ) u_state_ram (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .wr_en_i     (rsp_state[p]),
        .wr_addr_i   (rsp_line[p]),
        .wr_lane_en_i({rsp_q[p].last, !rsp_q[p].last}),
        .wr_data_i   ({rsp_q[p].data, rsp_q[p].data}),
        .rd_en_i     (o0_fire),
        .rd_addr_i   (o0_state_addr),
        .rd_data_o   (state_rd_data[p])
    );
  end

  assign busy_o = (alloc_count_q != '0) || sreq_valid_q || rreq_valid_q || (rsp_valid_q != '0);

  // ---------------------------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------------------------

  `DM_ASSERT(a_count_order, (ann_count_q <= alloc_count_q) && (state_count_q <= alloc_count_q))
  `DM_ASSERT_IMPL(a_push_room, o1_push, fifo_in_ready)
  `DM_ASSERT_STABLE_HS(a_rreq_stable, rreq_valid_o, rreq_ready_i, rreq_o)
  `DM_ASSERT_STABLE_HS(a_sreq_stable, sreq_valid_o, sreq_ready_i, sreq_o)
  `DM_ASSERT_STABLE_HS(a_prim_stable, prim_valid_o, prim_ready_i, prim_o)
  `DM_ASSERT(a_free_bound, free_count_q <= TagCountW'(REC_TAGS))
  `DM_ASSERT_IMPL(a_homog_pair, o0_fire && o0_second_q, o0_meta.second)

  `DM_STATIC_ASSERT(gen_ports_check, AXI_PORTS == 2)

endmodule
