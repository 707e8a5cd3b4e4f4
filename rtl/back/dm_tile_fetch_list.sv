// List chain walker of the tile fetcher.
//
// Each tile descriptor takes one of eight contexts until its list has been read, and keeps one of
// sixteen descriptor slots until its tile end leaves the fetcher. An allocator reserves chunk
// buffer slots for the lines of each tile's list in list order, so slots are consumed in order
// while contexts issue their line reads independently, each waiting only for its own next-chunk
// pointer. A reader turns completed lines back into a stream of tile starts, list entries and
// tile ends. Responses arrive on one lane per memory port, and each lane writes a chunk buffer
// bank of its own, so a slot remembers the lane that filled it.

`include "dm_assert.svh"

module dm_tile_fetch_list
  import dm_tbr_pkg::*;
  import dm_tile_fetch_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic  tile_valid_i,
    output logic  tile_ready_o,
    input  tile_t tile_i,

    input  job_t  [            1:0] job_table_i,
    output tile_t [FETCH_TILES-1:0] tile_info_o,
    input  logic                    tile_free_i,

    output logic        req_valid_o,
    input  logic        req_ready_i,
    output mem_rd_req_t req_o,
    output logic        req_job_o,

    input logic        [AXI_PORTS-1:0] rsp_valid_i,
    input mem_rd_rsp_t [AXI_PORTS-1:0] rsp_i,

    output logic [AXI_PORTS-1:0] rsp_done_o,
    output logic [AXI_PORTS-1:0] rsp_job_o,

    output logic        item_valid_o,
    input  logic        item_ready_i,
    output fetch_item_t item_o,

    output logic           perr_valid_o,
    input  logic           perr_ready_i,
    output fetch_ptr_err_t perr_o,

    input logic [$clog2(REC_SLOTS+1)-1:0] rec_used_i,

    output logic busy_o
);

  localparam int unsigned CtxCountW = $clog2(FETCH_CONTEXTS + 1);
  localparam int unsigned ChunkCountW = $clog2(CHUNK_SLOTS + 1);
  localparam int unsigned EntryCountW = $clog2(ENTRIES_PER_LINE + 1);
  localparam int unsigned LineInChunkW = 4;
  localparam int unsigned ChunkLogW = 3;
  localparam int unsigned ChunkLinesW = 5;
  localparam logic [7:0] TagChunkBase = 8'(TAG_CHUNK_BASE);

  typedef logic [CHUNK_SLOT_W-1:0] slot_t;
  typedef logic [FETCH_CTX_W-1:0] ctx_t;
  typedef logic [RING_LINE_W-1:0] ring_line_t;

  typedef struct packed {
    ctx_t ctx;
    logic job;
    logic [LineInChunkW-1:0] line;
    logic first_of_chunk;
    logic chunk0;
    logic ptr_line;
    logic [EntryCountW-1:0] entries;
    logic first_of_tile;
    logic last_of_tile;
    logic marker;
  } chunk_meta_t;

  localparam int unsigned MetaW = $bits(chunk_meta_t);

  function automatic slot_t slot_inc(slot_t s);
    return (s == slot_t'(CHUNK_SLOTS - 1)) ? '0 : s + 1'b1;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Contexts
  // ---------------------------------------------------------------------------------------------

  tile_t      [FETCH_CONTEXTS-1:0] ctx_tile_q;
  logic       [FETCH_CONTEXTS-1:0] ctx_valid_q;
  logic       [FETCH_CONTEXTS-1:0] dead_q;
  logic       [FETCH_CONTEXTS-1:0] next_valid_q;
  ring_line_t                      base_q       [FETCH_CONTEXTS];
  ring_line_t                      next_q       [FETCH_CONTEXTS];
  slot_t                           iss_slot_q   [FETCH_CONTEXTS];
  logic       [   ChunkCountW-1:0] pend_q       [FETCH_CONTEXTS];
  ctx_t                            ctx_head_q;
  ctx_t                            ctx_tail_q;
  logic       [     CtxCountW-1:0] ctx_count_q;
  logic                            tile_take;

  // Tile descriptors stay until their tile end leaves the fetcher, contexts only until the
  // list has been read
  localparam int unsigned TileCountW = $clog2(FETCH_TILES + 1);
  typedef logic [FETCH_TILE_W-1:0] tile_id_t;
  tile_t    [FETCH_TILES-1:0] tile_info_q;
  tile_id_t                   ctx_tid_q   [FETCH_CONTEXTS];
  tile_id_t                   tid_head_q;
  tile_id_t                   tid_tail_q;
  logic     [ TileCountW-1:0] tid_count_q;
  logic                       ctx_release;

  assign tile_ready_o = (ctx_count_q != CtxCountW'(FETCH_CONTEXTS)) &&
      (tid_count_q != TileCountW'(FETCH_TILES));
  assign tile_take = tile_valid_i && tile_ready_o;
  assign tile_info_o = tile_info_q;

  // ---------------------------------------------------------------------------------------------
  // Chunk buffer slots
  // ---------------------------------------------------------------------------------------------

  chunk_meta_t                   meta_q       [CHUNK_SLOTS];
  logic        [CHUNK_SLOTS-1:0] beat0_q;
  logic        [CHUNK_SLOTS-1:0] beat1_q;
  logic        [CHUNK_SLOTS-1:0] noread_q;
  logic        [CHUNK_SLOTS-1:0] err_q;
  logic        [CHUNK_SLOTS-1:0] lane_q;
  // Homogeneous entries of each beat of a line, counted at fill
  logic        [            3:0] homog0_q    [CHUNK_SLOTS];
  logic        [            3:0] homog1_q    [CHUNK_SLOTS];
  slot_t                         alloc_ptr_q;
  slot_t                         read_ptr_q;
  logic        [ChunkCountW-1:0] slot_count_q;

  // Everything the reader takes from a slot
  typedef struct packed {
    chunk_meta_t meta;
    logic beat0;
    logic beat1;
    logic noread;
    logic err;
    logic lane;
  } slot_view_t;

  slot_view_t slot_view[CHUNK_SLOTS];

  for (genvar s = 0; s < CHUNK_SLOTS; s++) begin : gen_slot_view
    assign slot_view[s] = '{
            meta: meta_q[s],
            beat0: beat0_q[s],
            beat1: beat1_q[s],
            noread: noread_q[s],
            err: err_q[s],
            lane: lane_q[s]
        };
  end

  // ---------------------------------------------------------------------------------------------
  // Allocator: one chunk per step, then one line per clock
  // ---------------------------------------------------------------------------------------------

  typedef enum logic [1:0] {
    ALC_START,
    ALC_CHUNK,
    ALC_LINE,
    ALC_MARKER
  } alc_state_e;

  alc_state_e                     alc_state_q;
  ctx_t                           alc_ctx_q;
  logic        [   CtxCountW-1:0] alc_count_q;
  logic        [            31:0] rem_q;
  logic        [   ChunkLogW-1:0] chunk_log_q;
  logic        [ ChunkLinesW-1:0] lines_q;
  logic        [LineInChunkW-1:0] line_q;
  logic                           has_next_q;
  logic                           chunk0_q;
  logic        [ EntryCountW-1:0] last_count_q;
  logic                           alloc_line;
  logic                           alloc_marker;
  logic                           alloc_done;
  logic                           slot_free;
  chunk_meta_t                    alloc_meta;
  // Only some fields are used here
  /* verilator lint_off UNUSEDSIGNAL */
  tile_t                          alc_tile;
  /* verilator lint_on UNUSEDSIGNAL */

  // Chunk k holds min(16 * 2^k, 256) - 1 entries
  logic        [            31:0] chunk_cap;
  logic                           chunk_more;
  logic        [ ChunkLinesW-1:0] chunk_lines;
  logic        [ EntryCountW-1:0] chunk_last_count;
  logic        [             7:0] rem_low;

  assign alc_tile  = ctx_tile_q[alc_ctx_q];
  assign slot_free = (slot_count_q != ChunkCountW'(CHUNK_SLOTS));

  always_comb begin
    chunk_cap = (32'(ENTRIES_PER_LINE) << chunk_log_q) - 32'd1;
    chunk_more = (rem_q > chunk_cap);
    rem_low = rem_q[7:0];
    if (chunk_more) begin
      chunk_lines      = ChunkLinesW'(1) << chunk_log_q;
      chunk_last_count = EntryCountW'(ENTRIES_PER_LINE - 1);
    end else begin
      chunk_lines      = ChunkLinesW'(({1'b0, rem_low} + 9'd15) >> 4);
      chunk_last_count = EntryCountW'({1'b0, rem_low[3:0] - 4'd1}) + EntryCountW'(1);
    end
  end

  assign alloc_line = (alc_state_q == ALC_LINE) && slot_free;
  assign alloc_marker = (alc_state_q == ALC_MARKER) && slot_free;
  assign alloc_done = alloc_marker ||
      (alloc_line && (ChunkLinesW'(line_q) == lines_q - 1'b1) && !has_next_q);

  always_comb begin
    alloc_meta = '0;
    alloc_meta.ctx = alc_ctx_q;
    alloc_meta.job = alc_tile.job_slot;
    if (alc_state_q == ALC_MARKER) begin
      alloc_meta.first_of_tile = 1'b1;
      alloc_meta.last_of_tile  = 1'b1;
      alloc_meta.marker        = 1'b1;
    end else begin
      alloc_meta.line = line_q;
      alloc_meta.first_of_chunk = (line_q == '0);
      alloc_meta.chunk0 = chunk0_q;
      alloc_meta.first_of_tile = chunk0_q && (line_q == '0);
      if (ChunkLinesW'(line_q) == lines_q - 1'b1) begin
        alloc_meta.ptr_line     = has_next_q;
        alloc_meta.last_of_tile = !has_next_q;
        alloc_meta.entries      = last_count_q;
      end else begin
        alloc_meta.entries = EntryCountW'(ENTRIES_PER_LINE);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alc_state_q  <= ALC_START;
      alc_ctx_q    <= '0;
      rem_q        <= '0;
      chunk_log_q  <= '0;
      lines_q      <= '0;
      line_q       <= '0;
      has_next_q   <= 1'b0;
      chunk0_q     <= 1'b0;
      last_count_q <= '0;
    end else begin
      unique case (alc_state_q)
        ALC_START: begin
          if (alc_count_q != '0) begin
            rem_q       <= alc_tile.entry_count;
            chunk_log_q <= '0;
            chunk0_q    <= 1'b1;
            alc_state_q <= (alc_tile.entry_count == '0) ? ALC_MARKER : ALC_CHUNK;
          end
        end
        ALC_CHUNK: begin
          lines_q      <= chunk_lines;
          has_next_q   <= chunk_more;
          last_count_q <= chunk_last_count;
          line_q       <= '0;
          rem_q        <= chunk_more ? rem_q - chunk_cap : '0;
          alc_state_q  <= ALC_LINE;
        end
        ALC_LINE: begin
          if (alloc_line) begin
            line_q <= line_q + 1'b1;
            if (ChunkLinesW'(line_q) == lines_q - 1'b1) begin
              chunk0_q <= 1'b0;
              if (chunk_log_q != ChunkLogW'(MAX_CHUNK_LOG2)) begin
                chunk_log_q <= chunk_log_q + 1'b1;
              end
              alc_state_q <= has_next_q ? ALC_CHUNK : ALC_START;
            end
          end
        end
        default: begin
          if (alloc_marker) begin
            alc_state_q <= ALC_START;
          end
        end
      endcase
      if (alloc_done) begin
        alc_ctx_q <= alc_ctx_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Issue, stage 1: oldest context with a line ready
  // ---------------------------------------------------------------------------------------------

  logic        [FETCH_CONTEXTS-1:0] elig;
  logic        [FETCH_CONTEXTS-1:0] elig_high;
  logic        [FETCH_CONTEXTS-1:0] head_mask;
  logic        [FETCH_CONTEXTS-1:0] pick;
  logic        [FETCH_CONTEXTS-1:0] issue;
  logic        [FETCH_CONTEXTS-1:0] take_next;
  logic        [FETCH_CONTEXTS-1:0] ctx_noread;
  logic        [FETCH_CONTEXTS-1:0] ctx_needs_next;
  ring_line_t                       ctx_line         [FETCH_CONTEXTS];
  chunk_meta_t                      ctx_meta_q       [FETCH_CONTEXTS];
  chunk_meta_t                      ctx_meta_step    [FETCH_CONTEXTS];
  slot_t                            iss_next_slot    [FETCH_CONTEXTS];
  chunk_meta_t                      iss_next_meta    [FETCH_CONTEXTS];
  logic        [   ChunkCountW-1:0] pend_add         [FETCH_CONTEXTS];
  logic                             sel_valid;
  ctx_t                             sel_ctx;
  slot_t                            sel_slot;
  // Only some fields are used here
  /* verilator lint_off UNUSEDSIGNAL */
  chunk_meta_t                      sel_meta;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             sel_noread;
  logic                             sel_issue;
  ring_line_t                       sel_line;
  logic                             alloc_write;

  // Deferred no-read write
  logic                             noread_wr_q;
  slot_t                            noread_wr_slot_q;
  logic                             noread_wr_err_q;

  // Stage 2 request register
  logic                             creq_valid_q;
  slot_t                            creq_slot_q;
  ctx_t                             creq_ctx_q;
  ring_line_t                       creq_line_q;
  logic                             creq_ptr_line_q;
  logic                             creq_job_q;
  logic                             creq_bad;
  logic                             creq_leave;
  logic                             creq_load;
  logic                             creq_error_done;

  function automatic logic [FETCH_CONTEXTS-1:0] first_set(logic [FETCH_CONTEXTS-1:0] bits);
    logic [FETCH_CONTEXTS-1:0] first;
    logic seen;
    seen = 1'b0;
    for (int unsigned c = 0; c < FETCH_CONTEXTS; c++) begin
      first[c] = bits[c] && !seen;
      seen = seen || bits[c];
    end
    return first;
  endfunction

  assign alloc_write = alloc_line || alloc_marker;

  // Each context keeps a copy of the metadata of the slot it issues next, so that the pick starts
  // from flops. On an issue the copy steps to the following slot, and takes the allocator's
  // metadata instead when that slot is written in the same clock.
  for (genvar c = 0; c < FETCH_CONTEXTS; c++) begin : gen_iss_meta
    assign iss_next_slot[c] = slot_inc(iss_slot_q[c]);

    dm_span_read #(
        .T          (chunk_meta_t),
        .ENTRIES    (CHUNK_SLOTS),
        .INDEX_WIDTH(CHUNK_SLOT_W)
    ) u_meta_read (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .read_i   (1'b1),
        .entries_i(meta_q),
        .index_i  (iss_next_slot[c]),
        .entry_o  (iss_next_meta[c])
    );

    assign ctx_meta_step[c] = (alloc_write && (alloc_ptr_q == iss_next_slot[c])) ?
        alloc_meta : iss_next_meta[c];
    assign pend_add[c] = pend_q[c] + ChunkCountW'(alloc_write && (alc_ctx_q == ctx_t'(c)));
  end

  always_comb begin
    for (int unsigned c = 0; c < FETCH_CONTEXTS; c++) begin
      ctx_needs_next[c] = ctx_meta_q[c].first_of_chunk && !ctx_meta_q[c].chunk0;
      ctx_noread[c] = ctx_meta_q[c].marker || dead_q[c];
      elig[c] = ctx_valid_q[c] && (pend_q[c] != '0) &&
          (ctx_noread[c] || !ctx_needs_next[c] || next_valid_q[c]);
      ctx_line[c] = (ctx_needs_next[c] ? next_q[c] : base_q[c]) + ring_line_t'(ctx_meta_q[c].line);
      head_mask[c] = (ctx_t'(c) >= ctx_head_q);
    end
  end

  // Oldest first: contexts from the head upwards, then those that wrapped below it
  assign elig_high = elig & head_mask;
  assign pick = (elig_high != '0) ? first_set(elig_high) : first_set(elig);
  assign sel_valid = (elig != '0);
  assign sel_noread = |(pick & ctx_noread);

  always_comb begin
    sel_ctx  = '0;
    sel_slot = '0;
    sel_meta = '0;
    sel_line = '0;
    for (int unsigned c = 0; c < FETCH_CONTEXTS; c++) begin
      sel_ctx  = sel_ctx | ({FETCH_CTX_W{pick[c]}} & ctx_t'(c));
      sel_slot = sel_slot | ({CHUNK_SLOT_W{pick[c]}} & iss_slot_q[c]);
      sel_meta = sel_meta | ({MetaW{pick[c]}} & ctx_meta_q[c]);
      sel_line = sel_line | ({RING_LINE_W{pick[c]}} & ctx_line[c]);
    end
  end

  assign creq_leave = creq_valid_q && (creq_bad ? perr_ready_i : req_ready_i);
  assign creq_load = !creq_valid_q || creq_leave;

  // Issue enables per context, so that no write waits for the context number
  assign issue = pick & (ctx_noread | {FETCH_CONTEXTS{creq_load}});
  assign take_next = pick & ~ctx_noread & ctx_needs_next & {FETCH_CONTEXTS{creq_load}};
  assign sel_issue = (issue != '0);

  // ---------------------------------------------------------------------------------------------
  // Issue, stage 2: range check and request
  // ---------------------------------------------------------------------------------------------

  // Only some fields are used here
  /* verilator lint_off UNUSEDSIGNAL */
  pass_state_t creq_pass;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RING_OFFSET_W:0] creq_offset;

  assign creq_pass = job_table_i[creq_job_q].pass;
  assign creq_offset = {1'b0, creq_line_q, LINE_SHIFT'(0)};
  assign creq_bad = (creq_offset >= {1'b0, creq_pass.ring_size});
  assign creq_error_done = creq_valid_q && creq_bad && perr_ready_i;

  assign req_valid_o = creq_valid_q && !creq_bad;
  assign req_o.line = creq_pass.ring_base[ADDR_W-1:LINE_SHIFT] + LINE_ADDR_W'(creq_line_q);
  assign req_o.tag = TagChunkBase + 8'(creq_slot_q);
  assign req_job_o = creq_job_q;

  assign perr_valid_o = creq_valid_q && creq_bad;
  assign perr_o.tile = ctx_tid_q[creq_ctx_q];
  assign perr_o.addr = creq_pass.ring_base + ADDR_W'(creq_offset);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      creq_valid_q <= 1'b0;
    end else if (creq_load) begin
      creq_valid_q <= sel_valid && !sel_noread;
    end
  end

  always_ff @(posedge clk_i) begin
    if (creq_load) begin
      creq_slot_q     <= sel_slot;
      creq_ctx_q      <= sel_ctx;
      creq_line_q     <= sel_line;
      creq_ptr_line_q <= sel_meta.ptr_line;
      creq_job_q      <= sel_meta.job;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------------------------

  logic        [AXI_PORTS-1:0] rsp_mine;
  slot_t       [AXI_PORTS-1:0] rsp_slot;
  // Only some fields are used here
  /* verilator lint_off UNUSEDSIGNAL */
  chunk_meta_t [AXI_PORTS-1:0] rsp_meta;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [AXI_PORTS-1:0] rsp_ptr;
  logic        [AXI_PORTS-1:0] rsp_error;

  for (genvar p = 0; p < AXI_PORTS; p++) begin : gen_rsp
    assign rsp_mine[p] = rsp_valid_i[p] && (rsp_i[p].tag >= TagChunkBase) &&
        (rsp_i[p].tag < TagChunkBase + 8'(CHUNK_SLOTS));
    assign rsp_slot[p] = slot_t'(rsp_i[p].tag - TagChunkBase);

    dm_span_read #(
        .T          (chunk_meta_t),
        .ENTRIES    (CHUNK_SLOTS),
        .INDEX_WIDTH(CHUNK_SLOT_W)
    ) u_meta_read (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .read_i   (rsp_mine[p]),
        .entries_i(meta_q),
        .index_i  (rsp_slot[p]),
        .entry_o  (rsp_meta[p])
    );

    assign rsp_error[p] = (rsp_i[p].resp != AXI_OKAY) && (rsp_i[p].resp != AXI_EXOKAY);
    assign rsp_ptr[p] = rsp_mine[p] && rsp_i[p].last && rsp_meta[p].ptr_line;
    assign rsp_done_o[p] = rsp_mine[p];
    assign rsp_job_o[p] = rsp_meta[p].job;

    `DM_ASSERT_NEVER(a_rsp_unexpected, rsp_mine[p] && (slot_count_q == '0))
    `DM_ASSERT_NEVER(a_noread_rsp, noread_wr_q && rsp_mine[p] && (rsp_slot[p] == noread_wr_slot_q))
  end

  // Both lanes never fill one slot in the same clock
  `DM_ASSERT_NEVER(a_rsp_same_slot, (rsp_mine == '1) && (rsp_slot[0] == rsp_slot[1]))

  // ---------------------------------------------------------------------------------------------
  // Reader
  // ---------------------------------------------------------------------------------------------

  typedef enum logic [2:0] {
    RD_IDLE,
    RD_LOAD,
    RD_EMIT,
    RD_AHEAD_LOAD,
    RD_AHEAD
  } rd_state_e;

  // The chunk buffer keeps each list entry without its reserved bits
  typedef struct packed {
    record_kind_e kind;
    ring_line_t   record_line;
  } kept_entry_t;

  localparam int unsigned EntryW = $bits(list_entry_t);
  localparam int unsigned KeptEntryW = $bits(kept_entry_t);
  localparam int unsigned BeatEntries = AXI_DATA_W / EntryW;
  localparam int unsigned KeptBeatW = BeatEntries * KeptEntryW;
  localparam int unsigned KeptLineW = ENTRIES_PER_LINE * KeptEntryW;

  `DM_STATIC_ASSERT(
      gen_entry_fit,
      BeatEntries * EntryW == AXI_DATA_W && ENTRIES_PER_LINE == BEATS_PER_LINE * BeatEntries)

  function automatic logic [KeptBeatW-1:0] keep_beat(logic [AXI_DATA_W-1:0] beat);
    // The reserved bits are dropped
    /* verilator lint_off UNUSEDSIGNAL */
    list_entry_t entry;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [KeptBeatW-1:0] kept;
    for (int unsigned e = 0; e < BeatEntries; e++) begin
      entry = list_entry_t'(beat[e*EntryW+:EntryW]);
      kept[e*KeptEntryW+:KeptEntryW] = {entry.kind, entry.record_line};
    end
    return kept;
  endfunction

  function automatic logic [3:0] beat_homog(logic [AXI_DATA_W-1:0] beat, logic second,
                                            logic [EntryCountW-1:0] entries);
    // Only the kind is counted
    /* verilator lint_off UNUSEDSIGNAL */
    list_entry_t entry;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [3:0] count;
    count = '0;
    for (int unsigned e = 0; e < BeatEntries; e++) begin
      entry = list_entry_t'(beat[e*EntryW+:EntryW]);
      if ((EntryCountW'({second, 3'(e)}) < entries) && (entry.kind == REC_HOMOGENEOUS)) begin
        count = count + 1'b1;
      end
    end
    return count;
  endfunction

  rd_state_e                                    rd_state_q;
  // Only some fields are used here
  /* verilator lint_off UNUSEDSIGNAL */
  chunk_meta_t                                  rd_meta_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                         rd_err_q;
  logic        [  KeptLineW-1:0]                lbuf_q;
  logic        [EntryCountW-1:0]                rd_index_q;
  logic                                         rd_begin_q;
  logic                                         rd_dead_q;
  slot_view_t                                   read_slot;
  slot_view_t                                   read_view;
  logic                                         read_noread_hit;
  logic                                         rd_slot_ready;
  logic                                         rd_start;
  logic                                         rd_release;
  logic        [  AXI_PORTS-1:0][KeptLineW-1:0] ram_rd_data;
  logic                                         rd_lane_q;
  logic                                         item_in_valid;
  logic                                         item_in_ready;
  kept_entry_t                                  item_kept;
  fetch_item_t                                  item_in;
  logic                                         rd_entries_left;
  // Fill level is not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [            1:0]                item_count;
  /* verilator lint_on UNUSEDSIGNAL */

  dm_span_read #(
      .T          (slot_view_t),
      .ENTRIES    (CHUNK_SLOTS),
      .INDEX_WIDTH(CHUNK_SLOT_W)
  ) u_read_slot (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .read_i   (1'b1),
      .entries_i(slot_view),
      .index_i  (read_ptr_q),
      .entry_o  (read_slot)
  );

  // The issue stage sets a slot's no-read flag one clock after its decision, so the reader takes
  // the flag and its error from that pending write until the slot holds them
  assign read_noread_hit = noread_wr_q && (noread_wr_slot_q == read_ptr_q);

  always_comb begin
    read_view = read_slot;
    read_view.noread = read_slot.noread || read_noread_hit;
    read_view.err = read_slot.err || (read_noread_hit && noread_wr_err_q);
  end

  assign rd_slot_ready = (slot_count_q != '0) &&
      ((read_view.beat0 && read_view.beat1) || read_view.noread);
  // Next tile's first line ahead of the current tile's last lines
  //
  // When the reader is about to start one of the last AheadLines lines of a tile, and those lines
  // and the next tile's first line are all in, it hands on that first line at once, with the
  // record slots that the rest of the current tile takes. The current tile's lines follow as
  // usual, and the first line is skipped when the reader reaches it. The next tile's first
  // records are then read up to AheadLines lines earlier, which covers slow record reads at the
  // tile change. The reader goes ahead only when the record slots have room for the whole
  // reservation at once, because waiting for that room would hold back the current tile's reads.
  localparam int unsigned AheadLines = 4;
  localparam int unsigned LookDistW = 2;
  localparam int unsigned RecCountW = $clog2(REC_SLOTS + 1);

  // The window looks at the line the reader starts next, in two register stages, so that its
  // result is ready by the time the reader is idle again, at the earliest two clocks after it
  // started a line. A line's beats, flags and metadata do not change while it waits in the
  // buffer, so results that are two clocks old still hold.
  slot_t                        look_ptr_q;
  logic        [ LookDistW-1:0] look_dist_q;
  slot_t                        win_ptr      [AheadLines+1];
  slot_view_t                   win_view     [AheadLines+1];

  // Stage 1: the lines of the window
  logic                         line_fresh_q;
  logic        [  AheadLines:0] line_plain_q;
  logic        [  AheadLines:0] line_first_q;
  logic        [  AheadLines:0] line_last_q;
  logic        [  AheadLines:0] line_same_q;
  logic        [  AheadLines:0] line_job_q;
  logic        [    AHEAD_W-1:0] line_slots_q [AheadLines+1];
  ctx_t                         line_ctx_q   [AheadLines+1];
  logic        [EntryCountW-1:0] line_entries_q[AheadLines+1];
  logic        [  AheadLines:0] line_lane_q;

  // Stage 2: the walk to the current tile's last line
  logic                         win_ok;
  logic        [    AHEAD_W-1:0] win_hole;
  logic        [    AHEAD_W-1:0] win_room;
  logic        [            2:0] win_lines;
  logic                         win_ok_q;
  logic        [    AHEAD_W-1:0] win_hole_q;
  logic        [    AHEAD_W-1:0] win_room_q;
  logic        [            2:0] win_lines_q;
  slot_t                        win_slot_q;
  ctx_t                         win_ctx_q;
  logic        [EntryCountW-1:0] win_entries_q;
  logic                         win_lane_q;

  logic                         ahead_start;
  logic                         ahead_room_ok;
  logic                         ahead_last;
  logic        [            2:0] lines_left_q;
  logic                         skip_q;
  logic                         rd_skip;
  ctx_t                         ahead_ctx_q;
  logic        [EntryCountW-1:0] ahead_entries_q;
  logic                         ahead_lane_q;
  logic        [    AHEAD_W-1:0] ahead_hole_q;
  logic        [    AHEAD_W-1:0] ahead_room_q;
  logic        [   KeptLineW-1:0] abuf_q;
  logic        [EntryCountW-1:0] ahead_index_q;
  logic                         ahead_begin_q;
  kept_entry_t                  ahead_kept;

  logic        [            3:0] win_homog0   [AheadLines+1];
  logic        [            3:0] win_homog1   [AheadLines+1];

  for (genvar k = 0; k <= AheadLines; k++) begin : gen_window
    assign win_ptr[k] = slot_t'((32'(look_ptr_q) + k) % CHUNK_SLOTS);

    dm_span_read #(
        .T          (logic [3:0]),
        .ENTRIES    (CHUNK_SLOTS),
        .INDEX_WIDTH(CHUNK_SLOT_W)
    ) u_homog0_read (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .read_i   (1'b1),
        .entries_i(homog0_q),
        .index_i  (win_ptr[k]),
        .entry_o  (win_homog0[k])
    );

    dm_span_read #(
        .T          (logic [3:0]),
        .ENTRIES    (CHUNK_SLOTS),
        .INDEX_WIDTH(CHUNK_SLOT_W)
    ) u_homog1_read (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .read_i   (1'b1),
        .entries_i(homog1_q),
        .index_i  (win_ptr[k]),
        .entry_o  (win_homog1[k])
    );

    dm_span_read #(
        .T          (slot_view_t),
        .ENTRIES    (CHUNK_SLOTS),
        .INDEX_WIDTH(CHUNK_SLOT_W)
    ) u_win_read (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .read_i   (1'b1),
        .entries_i(slot_view),
        .index_i  (win_ptr[k]),
        .entry_o  (win_view[k])
    );

    // A line in the buffer whose beats are in, with entries only. No-read lines never get beats.
    always_ff @(posedge clk_i) begin
      line_plain_q[k] <= (slot_count_q > ChunkCountW'(k) + ChunkCountW'(look_dist_q)) &&
          win_view[k].beat0 && win_view[k].beat1 && !win_view[k].noread && !win_view[k].err &&
          !win_view[k].meta.marker;
      line_first_q[k] <= win_view[k].meta.first_of_tile;
      line_last_q[k] <= win_view[k].meta.last_of_tile;
      line_same_q[k] <= (win_view[k].meta.ctx == win_view[0].meta.ctx);
      line_job_q[k] <= (win_view[k].meta.job == win_view[0].meta.job);
      line_slots_q[k] <= AHEAD_W'(win_view[k].meta.entries) + AHEAD_W'(win_homog0[k]) +
          AHEAD_W'(win_homog1[k]);
      line_ctx_q[k] <= win_view[k].meta.ctx;
      line_entries_q[k] <= win_view[k].meta.entries;
      line_lane_q[k] <= win_view[k].lane;
    end
  end

  // The hole starts at one slot for the tile end
  always_comb begin
    logic found;
    logic [AHEAD_W-1:0] hole;
    win_ok    = 1'b0;
    win_hole  = '0;
    win_room  = '0;
    win_lines = '0;
    found     = 1'b0;
    hole      = AHEAD_W'(1);
    for (int unsigned k = 0; k < AheadLines; k++) begin
      if (!found) begin
        if (!line_plain_q[k] || line_first_q[k] || !line_same_q[k]) begin
          found = 1'b1;
        end else begin
          hole = hole + line_slots_q[k];
          if (line_last_q[k]) begin
            found = 1'b1;
            win_ok = line_plain_q[k+1] && line_first_q[k+1] && !line_last_q[k+1] &&
                line_job_q[k+1];
            win_hole = hole;
            win_room = hole + line_slots_q[k+1] + 1'b1;
            win_lines = 3'(k + 1);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_fresh_q <= 1'b0;
      win_ok_q     <= 1'b0;
    end else begin
      line_fresh_q <= !rd_start;
      win_ok_q     <= win_ok && line_fresh_q && !rd_start;
    end
  end

  // The next tile's first line, at most AheadLines lines on
  ctx_t                         win_ctx;
  logic        [EntryCountW-1:0] win_entries;
  logic                         win_lane;

  always_comb begin
    win_ctx     = line_ctx_q[0];
    win_entries = line_entries_q[0];
    win_lane    = line_lane_q[0];
    for (int unsigned k = 1; k <= AheadLines; k++) begin
      if (win_lines == 3'(k)) begin
        win_ctx     = line_ctx_q[k];
        win_entries = line_entries_q[k];
        win_lane    = line_lane_q[k];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    win_hole_q    <= win_hole;
    win_room_q    <= win_room;
    win_lines_q   <= win_lines;
    win_slot_q    <= slot_t'((32'(look_ptr_q) + 32'(win_lines)) % CHUNK_SLOTS);
    win_ctx_q     <= win_ctx;
    win_entries_q <= win_entries;
    win_lane_q    <= win_lane;
  end

  assign ahead_room_ok = (RecCountW'(rec_used_i) + RecCountW'(win_room_q)) <=
      RecCountW'(REC_SLOTS);
  assign ahead_start = (rd_state_q == RD_IDLE) && rd_slot_ready && win_ok_q && ahead_room_ok &&
      !rd_dead_q && !skip_q && (lines_left_q == '0);
  assign rd_start = (rd_state_q == RD_IDLE) && rd_slot_ready && !skip_q && !ahead_start;
  assign rd_skip = (rd_state_q == RD_IDLE) && rd_slot_ready && skip_q;
  assign rd_entries_left = (rd_index_q != rd_meta_q.entries) && !rd_dead_q && !rd_err_q;

  // One chunk buffer bank per lane
  for (genvar p = 0; p < AXI_PORTS; p++) begin : gen_bank
    dm_ram_1r1w #(
        .DEPTH(CHUNK_SLOTS),
        .WIDTH(KeptLineW),
        .LANE (KeptBeatW)
    ) u_chunk_ram (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .wr_en_i     (rsp_mine[p]),
        .wr_addr_i   (rsp_slot[p]),
        .wr_lane_en_i({rsp_i[p].last, !rsp_i[p].last}),
        .wr_data_i   ({keep_beat(rsp_i[p].data), keep_beat(rsp_i[p].data)}),
        .rd_en_i     (rd_start || ahead_start),
        .rd_addr_i   (ahead_start ? win_slot_q : read_ptr_q),
        .rd_data_o   (ram_rd_data[p])
    );
  end

  assign item_kept = lbuf_q[KeptEntryW*rd_index_q[3:0]+:KeptEntryW];
  assign ahead_kept = abuf_q[KeptEntryW*ahead_index_q[3:0]+:KeptEntryW];
  assign ahead_last = !ahead_begin_q && ((ahead_index_q == ahead_entries_q) ||
      (item_in_ready && (ahead_index_q + 1'b1 == ahead_entries_q)));

  // One item per clock: tile start, entries, tile end
  always_comb begin
    item_in_valid = 1'b0;
    item_in = '0;
    item_in.tile = ctx_tid_q[rd_meta_q.ctx];
    rd_release = 1'b0;
    if (rd_skip) begin
      rd_release = 1'b1;
    end
    if (rd_state_q == RD_AHEAD) begin
      item_in.tile  = ctx_tid_q[ahead_ctx_q];
      item_in.ahead = 1'b1;
      item_in.hole  = ahead_hole_q;
      item_in.room  = ahead_room_q;
      if (ahead_begin_q) begin
        item_in_valid = 1'b1;
        item_in.kind  = ITEM_BEGIN;
      end else if (ahead_index_q != ahead_entries_q) begin
        item_in_valid = 1'b1;
        item_in.kind = ITEM_PRIM;
        item_in.entry.kind = ahead_kept.kind;
        item_in.entry.record_line = ahead_kept.record_line;
      end
    end
    if (rd_state_q == RD_EMIT) begin
      if (rd_meta_q.marker) begin
        item_in_valid = 1'b1;
        item_in.kind = ITEM_MARKER;
        rd_release = item_in_ready;
      end else if (rd_begin_q) begin
        item_in_valid = 1'b1;
        item_in.kind  = ITEM_BEGIN;
      end else if (rd_entries_left) begin
        item_in_valid = 1'b1;
        item_in.kind = ITEM_PRIM;
        item_in.entry.kind = item_kept.kind;
        item_in.entry.record_line = item_kept.record_line;
      end else if (rd_meta_q.last_of_tile) begin
        item_in_valid = 1'b1;
        item_in.kind = ITEM_END;
        item_in.error = rd_dead_q || rd_err_q;
        rd_release = item_in_ready;
      end else begin
        rd_release = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_state_q   <= RD_IDLE;
      lines_left_q <= '0;
      skip_q       <= 1'b0;
      look_ptr_q   <= '0;
      look_dist_q  <= '0;
      rd_index_q <= '0;
      rd_begin_q <= 1'b0;
      rd_dead_q  <= 1'b0;
      rd_err_q   <= 1'b0;
      rd_meta_q  <= '0;
      rd_lane_q  <= 1'b0;
    end else begin
      unique case (rd_state_q)
        RD_IDLE: begin
          // The line after the current tile's last line was handed on ahead
          if (rd_start) begin
            rd_meta_q   <= read_view.meta;
            rd_err_q    <= read_view.err;
            rd_lane_q   <= read_view.lane;
            rd_state_q  <= RD_LOAD;
            look_ptr_q  <= (lines_left_q == 3'd1) ? slot_inc(slot_inc(read_ptr_q)) :
                slot_inc(read_ptr_q);
            look_dist_q <= (lines_left_q == 3'd1) ? LookDistW'(2) : LookDistW'(1);
          end
          if (ahead_start) begin
            ahead_ctx_q     <= win_ctx_q;
            ahead_entries_q <= win_entries_q;
            ahead_lane_q    <= win_lane_q;
            ahead_hole_q    <= win_hole_q;
            ahead_room_q    <= win_room_q;
            ahead_index_q   <= '0;
            ahead_begin_q   <= 1'b1;
            lines_left_q    <= win_lines_q;
            rd_state_q      <= RD_AHEAD_LOAD;
          end
          if (rd_skip) begin
            skip_q      <= 1'b0;
            rd_dead_q   <= 1'b0;
            look_dist_q <= look_dist_q - 1'b1;
          end
        end
        RD_AHEAD_LOAD: begin
          rd_state_q <= RD_AHEAD;
        end
        RD_AHEAD: begin
          if (item_in_valid && item_in_ready) begin
            if (item_in.kind == ITEM_BEGIN) begin
              ahead_begin_q <= 1'b0;
            end else begin
              ahead_index_q <= ahead_index_q + 1'b1;
            end
          end
          if (ahead_last) begin
            rd_state_q <= RD_IDLE;
          end
        end
        RD_LOAD: begin
          rd_index_q <= '0;
          rd_begin_q <= rd_meta_q.first_of_tile && !rd_meta_q.marker;
          if (rd_meta_q.first_of_tile) begin
            rd_dead_q <= 1'b0;
          end
          rd_state_q <= RD_EMIT;
        end
        default: begin
          if (item_in_valid && item_in_ready) begin
            if (item_in.kind == ITEM_BEGIN) begin
              rd_begin_q <= 1'b0;
            end else if (item_in.kind == ITEM_PRIM) begin
              rd_index_q <= rd_index_q + 1'b1;
            end
          end
          if (rd_release) begin
            rd_state_q  <= RD_IDLE;
            look_dist_q <= look_dist_q - 1'b1;
            if (lines_left_q != '0) begin
              lines_left_q <= lines_left_q - 1'b1;
              skip_q <= (lines_left_q == 3'd1);
            end
            if (rd_err_q) begin
              rd_dead_q <= !rd_meta_q.last_of_tile;
            end
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_state_q == RD_LOAD) begin
      lbuf_q <= ram_rd_data[rd_lane_q];
    end
    if (rd_state_q == RD_AHEAD_LOAD) begin
      abuf_q <= ram_rd_data[ahead_lane_q];
    end
  end

  dm_fifo #(
      .T    (fetch_item_t),
      .DEPTH(2)
  ) u_item_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (item_in_valid),
      .in_ready_o (item_in_ready),
      .in_data_i  (item_in),
      .out_valid_o(item_valid_o),
      .out_ready_i(item_ready_i),
      .out_data_o (item_o),
      .count_o    (item_count)
  );

  // ---------------------------------------------------------------------------------------------
  // State updates
  // ---------------------------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_valid_q  <= '0;
      tid_head_q   <= '0;
      tid_tail_q   <= '0;
      tid_count_q  <= '0;
      dead_q       <= '0;
      next_valid_q <= '0;
      ctx_head_q   <= '0;
      ctx_tail_q   <= '0;
      ctx_count_q  <= '0;
      alc_count_q  <= '0;
      alloc_ptr_q  <= '0;
      read_ptr_q   <= '0;
      slot_count_q <= '0;
      beat0_q      <= '0;
      beat1_q      <= '0;
      noread_q     <= '0;
      err_q        <= '0;
      lane_q       <= '0;
      noread_wr_q  <= 1'b0;
      for (int unsigned k = 0; k < CHUNK_SLOTS; k++) begin
        homog0_q[k] <= '0;
        homog1_q[k] <= '0;
      end
      for (int unsigned c = 0; c < FETCH_CONTEXTS; c++) begin
        pend_q[c]     <= '0;
        iss_slot_q[c] <= '0;
        ctx_meta_q[c] <= '0;
        base_q[c]     <= '0;
        next_q[c]     <= '0;
      end
    end else begin
      // Context ring
      if (tile_take) begin
        ctx_valid_q[ctx_tail_q]  <= 1'b1;
        dead_q[ctx_tail_q]       <= 1'b0;
        next_valid_q[ctx_tail_q] <= 1'b0;
        base_q[ctx_tail_q]       <= tile_i.head_chunk[RING_OFFSET_W-1:LINE_SHIFT];
        ctx_tail_q               <= ctx_tail_q + 1'b1;
      end
      if (ctx_release) begin
        ctx_valid_q[ctx_head_q] <= 1'b0;
        ctx_head_q <= ctx_head_q + 1'b1;
      end
      ctx_count_q <= ctx_count_q + CtxCountW'(tile_take) - CtxCountW'(ctx_release);
      if (tile_take) begin
        tid_tail_q <= tid_tail_q + 1'b1;
      end
      if (tile_free_i) begin
        tid_head_q <= tid_head_q + 1'b1;
      end
      tid_count_q <= tid_count_q + TileCountW'(tile_take) - TileCountW'(tile_free_i);
      alc_count_q <= alc_count_q + CtxCountW'(tile_take) - CtxCountW'(alloc_done);

      // Allocation
      if ((alc_state_q == ALC_START) && (alc_count_q != '0)) begin
        iss_slot_q[alc_ctx_q] <= alloc_ptr_q;
      end
      if (alloc_write) begin
        beat0_q[alloc_ptr_q]  <= 1'b0;
        beat1_q[alloc_ptr_q]  <= 1'b0;
        noread_q[alloc_ptr_q] <= 1'b0;
        err_q[alloc_ptr_q]    <= 1'b0;
        alloc_ptr_q           <= slot_inc(alloc_ptr_q);
      end

      // Issue
      for (int unsigned c = 0; c < FETCH_CONTEXTS; c++) begin
        pend_q[c] <= issue[c] ? pend_add[c] - 1'b1 : pend_add[c];
        if (issue[c]) begin
          iss_slot_q[c] <= iss_next_slot[c];
          ctx_meta_q[c] <= ctx_meta_step[c];
        end else if (alloc_write && (alloc_ptr_q == iss_slot_q[c])) begin
          ctx_meta_q[c] <= alloc_meta;
        end
        if (take_next[c]) begin
          base_q[c]       <= next_q[c];
          next_valid_q[c] <= 1'b0;
        end
      end
      noread_wr_q <= sel_noread;
      if (noread_wr_q) begin
        noread_q[noread_wr_slot_q] <= 1'b1;
        err_q[noread_wr_slot_q]    <= noread_wr_err_q;
      end
      if (creq_error_done) begin
        noread_q[creq_slot_q] <= 1'b1;
        err_q[creq_slot_q]    <= 1'b1;
        if (creq_ptr_line_q) begin
          dead_q[creq_ctx_q] <= 1'b1;
        end
      end

      // Responses
      for (int unsigned p = 0; p < AXI_PORTS; p++) begin
        if (rsp_mine[p]) begin
          lane_q[rsp_slot[p]] <= 1'(p);
          if (rsp_i[p].last) begin
            beat1_q[rsp_slot[p]]  <= 1'b1;
            homog1_q[rsp_slot[p]] <= beat_homog(rsp_i[p].data, 1'b1, rsp_meta[p].entries);
          end else begin
            beat0_q[rsp_slot[p]]  <= 1'b1;
            homog0_q[rsp_slot[p]] <= beat_homog(rsp_i[p].data, 1'b0, rsp_meta[p].entries);
          end
          if (rsp_error[p]) begin
            err_q[rsp_slot[p]] <= 1'b1;
          end
        end
        if (rsp_ptr[p]) begin
          if (rsp_error[p]) begin
            dead_q[rsp_meta[p].ctx] <= 1'b1;
          end else begin
            next_q[rsp_meta[p].ctx] <= rsp_i[p].data[AXI_DATA_W-1-:RING_LINE_W];
            next_valid_q[rsp_meta[p].ctx] <= 1'b1;
          end
        end
      end

      // Reader
      if (rd_release) begin
        read_ptr_q <= slot_inc(read_ptr_q);
      end
      slot_count_q <= slot_count_q + ChunkCountW'(alloc_write) - ChunkCountW'(rd_release);
    end
  end

  always_ff @(posedge clk_i) begin
    if (tile_take) begin
      ctx_tile_q[ctx_tail_q]  <= tile_i;
      ctx_tid_q[ctx_tail_q]   <= tid_tail_q;
      tile_info_q[tid_tail_q] <= tile_i;
    end
    if (alloc_write) begin
      meta_q[alloc_ptr_q] <= alloc_meta;
    end
    if (sel_noread) begin
      noread_wr_slot_q <= sel_slot;
      noread_wr_err_q  <= !sel_meta.marker;
    end
  end

  assign ctx_release = rd_release && !rd_skip && rd_meta_q.last_of_tile;
  assign busy_o = (ctx_count_q != '0) || (tid_count_q != '0);

  // ---------------------------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------------------------

  `DM_ASSERT_NEVER(a_free_empty, tile_free_i && (tid_count_q == '0))
  `DM_ASSERT_NEVER(a_release_empty, ctx_release && (ctx_count_q == '0))
  `DM_ASSERT(a_slot_bound, slot_count_q <= ChunkCountW'(CHUNK_SLOTS))
  `DM_ASSERT_IMPL(a_ahead_look, ahead_start, (look_ptr_q == read_ptr_q) && (look_dist_q == '0))
  `DM_ASSERT_IMPL(a_look_dist, rd_state_q == RD_IDLE,
                  look_ptr_q == slot_t'((32'(read_ptr_q) + 32'(look_dist_q)) % CHUNK_SLOTS))
  `DM_ASSERT(a_alloc_ptr_range, alloc_ptr_q < slot_t'(CHUNK_SLOTS))
  `DM_ASSERT(a_alloc_bound, alc_count_q <= ctx_count_q)
  `DM_ASSERT_IMPL(a_issue_pending, sel_issue, pend_q[sel_ctx] != '0)
  `DM_ASSERT_IMPL(a_pick_taken, sel_valid, $onehot(pick) && ((pick & ~elig) == '0))

  // Each context's metadata copy matches its slot whenever it has a line to issue
  for (genvar c = 0; c < FETCH_CONTEXTS; c++) begin : gen_meta_check
    `DM_ASSERT_IMPL(a_meta_copy, pend_q[c] != '0, ctx_meta_q[c] == meta_q[iss_slot_q[c]])
  end

  // The deferred no-read write meets a fresh slot that no other write touches in its clock
  `DM_ASSERT_IMPL(a_noread_fresh, noread_wr_q,
                  !noread_q[noread_wr_slot_q] && !err_q[noread_wr_slot_q])
  `DM_ASSERT_NEVER(a_noread_alloc, noread_wr_q && alloc_write && (alloc_ptr_q == noread_wr_slot_q))
  `DM_ASSERT_NEVER(a_noread_error,
                   noread_wr_q && creq_error_done && (creq_slot_q == noread_wr_slot_q))
  `DM_ASSERT_STABLE_HS(a_req_stable, req_valid_o, req_ready_i, req_o)
  `DM_ASSERT_STABLE_HS(a_perr_stable, perr_valid_o, perr_ready_i, perr_o)
  `DM_ASSERT_NEVER(a_tile_unknown, tile_valid_i && $isunknown(tile_i.entry_count))

  `DM_STATIC_ASSERT(gen_ports_check, AXI_PORTS == 2)

`ifndef SYNTHESIS
  // Age from the head, so no eligible context is older than the pick
  logic [FETCH_CONTEXTS-1:0] elig_older;

  always_comb begin
    for (int unsigned c = 0; c < FETCH_CONTEXTS; c++) begin
      elig_older[c] = elig[c] && (ctx_t'(ctx_t'(c) - ctx_head_q) < ctx_t'(sel_ctx - ctx_head_q));
    end
  end

  `DM_ASSERT_NEVER(a_pick_oldest, sel_valid && (elig_older != '0))
`endif

endmodule
