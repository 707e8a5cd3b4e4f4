// Tile loads: a line walker cuts the tile into surface lines, one row of blocks at a time, which
// are read with tags, land in a line RAM and are scattered into the tile buffer a quad pair per
// step. Colour and depth lines go through their own write ports, and each kind has two engines,
// one for the rows on banks 0 and 1 and one for the rows on banks 2 and 3, so the four engines
// together can write a whole bank row per clock. The two rows of a quad are read as a pair of
// tags, so both are written in the same steps.
// A load is walked while the previous tile of its slot still renders. Each line slot is taken
// at issue and freed at scatter, each engine scatters in issue order, and a line waits until its
// own tile owns the slot (the generation bit) and its block pair is prepared. A block is
// loaded once its row has been walked and none of its lines is left. Lines name blocks of the
// buffer, so the per-block state below serves every slot of a buffer. The read port is shared
// with the streamed resolves, which take the clocks that loads leave.

`include "dm_assert.svh"

module dm_resolve_load
  import dm_tbr_pkg::*;
  import dm_resolve_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Load of one tile
    input  logic                    start_i,
    input  logic        [SLOTS-1:0] slots_i,
    input  tile_t                   tile_i,
    input  pass_state_t             pass_i,
    input  logic                    gen_i,
    output logic                    walked_o,
    output logic                    idle_o,

    // Generation of the tile that owns each slot and each block of a buffer, blocks read out
    // and cleared for it, and blocks whose load has not landed
    input  logic [  NUM_TILE_SLOTS-1:0]                          owner_gen_i,
    input  logic [NUM_TILE_BUFFERS-1:0][BLOCKS_PER_TILE_MAX-1:0] block_gen_i,
    input  logic [NUM_TILE_BUFFERS-1:0][BLOCKS_PER_TILE_MAX-1:0] prepared_i,
    output logic [NUM_TILE_BUFFERS-1:0][BLOCKS_PER_TILE_MAX-1:0] owed_o,
    output logic [NUM_TILE_BUFFERS-1:0]                          loading_o,

    // Tile buffer write ports
    output logic       [TB_BANKS-1:0] cwr_valid_o,
    input  logic       [TB_BANKS-1:0] cwr_gnt_i,
    output tb_wr_req_t [TB_BANKS-1:0] cwr_o,
    output logic       [TB_BANKS-1:0] dwr_valid_o,
    input  logic       [TB_BANKS-1:0] dwr_gnt_i,
    output tb_wr_req_t [TB_BANKS-1:0] dwr_o,

    // Streamed resolve reads
    output logic                   stream_free_o,
    input  logic                   stream_issue_i,
    input  logic [  MEM_TAG_W-1:0] stream_tag_i,
    input  logic [LINE_ADDR_W-1:0] stream_line_i,

    // Memory client 3
    output logic        rd_req_valid_o,
    input  logic        rd_req_ready_i,
    output mem_rd_req_t rd_req_o,
    input  logic        rd_rsp_valid_i,
    input  mem_rd_rsp_t rd_rsp_i
);

  localparam int unsigned LoadTags = LOAD_TAGS;
  localparam int unsigned LoadTagW = LOAD_TAG_W;

  logic  load_line_valid;
  logic  load_lines_busy;
  logic  load_idle;

  logic  load_line_ready;
  line_t load_line;
  logic  load_emit;
  line_t load_emit_line;
  logic  load_last_step;

  // Block rows are walked one after the other, the next starting in the last step of the one
  // before, so that lines come in the order in which the store reads the previous tile out
  localparam int unsigned Rows = BLOCKS_PER_TILE_MAX / 4;
  localparam int unsigned RowW = $clog2(Rows);

  logic walk_start;
  logic more_q;
  logic [RowW-1:0] next_row_q;
  logic [RowW-1:0] walk_row_q;
  logic [SLOT_W-1:0] walk_slot_q;
  slot_layout_t walk_layout_q;
  logic walk_gen_q;
  logic [RowW-1:0] start_row;
  logic [RowW-1:0] last_row;

  assign last_row   = (tile_i.tile_size == TILE_32X32) ? RowW'(Rows - 1) : RowW'(1);
  assign walk_start = start_i || (more_q && (!load_lines_busy || load_last_step));
  assign start_row  = start_i ? '0 : next_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      more_q <= 1'b0;
      next_row_q <= '0;
      walk_row_q <= '0;
      walk_slot_q <= '0;
      walk_layout_q <= '0;
      walk_gen_q <= 1'b0;
    end else begin
      if (start_i) begin
        more_q <= (last_row != '0);
        next_row_q <= RowW'(1);
      end else if (walk_start) begin
        more_q <= (next_row_q != last_row);
        next_row_q <= next_row_q + 1'b1;
      end
      if (walk_start) begin
        walk_row_q <= start_row;
        walk_slot_q <= tile_i.slot;
        walk_layout_q <= tile_layout(tile_i);
      end
      if (start_i) walk_gen_q <= gen_i;
    end
  end

  dm_resolve_lines #(
      .ROW_PAIRS(1'b1)
  ) u_load_lines (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (walk_start),
      .kind_i      (LINE_LOAD),
      .slots_i     (slots_i),
      .x_i         (PIX_W'(32'(tile_i.tx) * tile_width(tile_i.tile_size))),
      .y_i         (PIX_W'(32'(tile_i.ty) * tile_height(tile_i.tile_size) + 8 * 32'(start_row))),
      .width_i     (PIX_W'(tile_width(tile_i.tile_size))),
      .height_i    (PIX_W'(8)),
      .tile_i      (tile_i),
      .pass_i      (pass_i),
      .line_valid_o(load_line_valid),
      .line_ready_i(load_line_ready),
      .line_o      (load_line),
      .emit_o      (load_emit),
      .emit_line_o (load_emit_line),
      .last_step_o (load_last_step),
      .busy_o      (load_lines_busy)
  );

  // Consecutive load lines share a pair of tags, {pair, 0} and {pair, 1}, and a pair is scattered
  // once both its lines are in. The walker sends the row below a quad's top row right after it,
  // so the two rows of a quad meet whatever order memory returns them in. A walk that ends on
  // the first line of a pair closes that pair alone. A pair joins its engine's queue when it is
  // closed, so each engine takes its pairs in issue order.
  localparam int unsigned Pairs = LoadTags / 2;
  localparam int unsigned PairW = LoadTagW - 1;
  localparam int unsigned ScatterSteps = 4;

  typedef struct packed {
    logic [2:0] steps;
    logic depth;
    logic [SLOT_W-1:0] slot;
    logic [RowW:0] pair;
    logic [1:0] halves;
    logic [LINE_LANES-1:0] owned;
    logic [LINE_LANES-1:0][1:0] step;
    logic [LINE_LANES-1:0][1:0] bank;
    logic [LINE_LANES-1:0][3:0] word_lane;
    logic [ScatterSteps-1:0][TB_BANKS-1:0] step_banks;
    logic [ScatterSteps-1:0][TB_BANKS-1:0][TB_COLOR_ADDR_W-1:0] step_addr;
  } scatter_map_t;

  // Engine {depth, row bit 1}: colour rows on banks 0 and 1, colour rows on banks 2 and 3, and
  // the same for depth
  localparam int unsigned Engines = 4;
  localparam int unsigned ClassW = 2;

  logic [Pairs-1:0] pair_busy_q;
  logic [Pairs-1:0] pair_second_q;
  logic [Pairs-1:0][1:0] pair_arrived_q;
  // Arrival counts are read through a span padded to the range of a pair number
  localparam int unsigned PairSpan = 1 << PairW;
  logic [PairSpan-1:0][1:0] pair_arrived_span;
  assign pair_arrived_span = (2 * PairSpan)'(pair_arrived_q);
  logic [LoadTags-1:0] tag_half_q;
  logic open_q;
  logic [ClassW-1:0] open_class_q;
  logic [PairW-1:0] open_pair_q;
  logic [PairW-1:0] free_pair;
  logic pair_free_any;
  logic tag_alloc;
  logic [LoadTagW-1:0] alloc_tag;
  logic end_close;


  logic [Engines-1:0] pair_release;
  logic [Engines-1:0][PairW-1:0] release_pair;

  always_comb begin
    free_pair = '0;
    pair_free_any = 1'b0;
    for (int signed i = Pairs - 1; i >= 0; i--) begin
      if (!pair_busy_q[i]) begin
        free_pair = PairW'(i);
        pair_free_any = 1'b1;
      end
    end
  end

  // Load beats are registered on entry, because the switch drives the response from its route
  // register and the pair bookkeeping behind it would not fit in the same clock. The switch never
  // stalls a response, so the register takes a beat in every clock and needs no ready.
  logic [LoadTagW-1:0] rsp_tag;
  logic [PairW-1:0] rsp_pair;
  logic load_rsp;
  logic line_in;
  logic rsp_valid_q;
  logic [LoadTagW-1:0] rsp_tag_q;
  logic rsp_last_q;
  logic [AXI_DATA_W-1:0] rsp_data_q;
  logic rsp_enter;

  // Tags from LoadTags up belong to streamed resolves, and errors are recorded by the memory
  // switch
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_response;
  assign unused_response = ^rd_rsp_i.resp;
  /* verilator lint_on UNUSEDSIGNAL */
  assign rsp_enter = rd_rsp_valid_i && (32'(rd_rsp_i.tag) < LoadTags);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rsp_valid_q <= 1'b0;
    else rsp_valid_q <= rsp_enter;
  end

  always_ff @(posedge clk_i) begin
    if (rsp_enter) begin
      rsp_tag_q  <= LoadTagW'(rd_rsp_i.tag);
      rsp_last_q <= rd_rsp_i.last;
      rsp_data_q <= rd_rsp_i.data;
    end
  end

  assign rsp_tag  = rsp_tag_q;
  assign rsp_pair = rsp_tag[LoadTagW-1:1];
  assign load_rsp = rsp_valid_q;
  assign line_in  = load_rsp && rsp_last_q;

  // Colour lines go to engines 0 and 1 and depth lines to engines 2 and 3, by the parity of the
  // quad row, and the two lines of a tag pair always go to the same engine. A line of another
  // class closes the open pair first, which happens only where a walk leaves out the row below a
  // line at the edge of the render area.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [ClassW-1:0] line_class(line_t line);
    return {(line.surface == SURF_DEPTH) || (line.surface == SURF_DEPTH_SAMPLES), line.y[1]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic class_break;

  // Loads take the read port first; streamed resolves use the cycles they leave
  assign class_break = open_q && load_line_valid && (line_class(load_line) != open_class_q);
  assign load_line_ready = (open_q ? !class_break : pair_free_any)
      && (!rd_req_valid_o || rd_req_ready_i);
  assign tag_alloc = load_line_valid && load_line_ready;
  assign alloc_tag = open_q ? {open_pair_q, 1'b1} : {free_pair, 1'b0};

  // The end of a walk, or a line of the other class, closes an open pair alone. Queue entries
  // are {generation, pair, second line}.
  localparam int unsigned EntryW = PairW + 2;

  logic walk_end;
  logic pair_close;
  logic [EntryW-1:0] close_entry;

  assign walk_end = !more_q && !load_lines_busy && !load_line_valid;
  assign end_close = open_q && (class_break || walk_end);
  assign pair_close = (tag_alloc && open_q) || end_close;
  assign close_entry = {walk_gen_q, open_pair_q, !end_close};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_req_valid_o <= 1'b0;
      pair_busy_q <= '0;
      pair_second_q <= '0;
      pair_arrived_q <= '0;
      tag_half_q <= '0;
      open_q <= 1'b0;
      open_class_q <= '0;
      open_pair_q <= '0;
    end else begin
      if (tag_alloc || stream_issue_i) rd_req_valid_o <= 1'b1;
      else if (rd_req_ready_i) rd_req_valid_o <= 1'b0;

      if (tag_alloc && open_q) begin
        pair_second_q[open_pair_q] <= 1'b1;
        open_q <= 1'b0;
      end else if (tag_alloc) begin
        pair_busy_q[free_pair] <= 1'b1;
        pair_second_q[free_pair] <= 1'b0;
        pair_arrived_q[free_pair] <= '0;
        open_q <= 1'b1;
        open_class_q <= line_class(load_line);
        open_pair_q <= free_pair;
      end
      if (end_close) open_q <= 1'b0;
      if (line_in) pair_arrived_q[rsp_pair] <= pair_arrived_span[rsp_pair] + 1'b1;
      for (int unsigned e = 0; e < Engines; e++) begin
        if (pair_release[e]) pair_busy_q[release_pair[e]] <= 1'b0;
      end
      if (load_rsp) tag_half_q[rsp_tag] <= !rsp_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tag_alloc) begin
      rd_req_o.line <= load_line.line;
      rd_req_o.tag  <= MEM_TAG_W'(alloc_tag);
    end else if (stream_issue_i) begin
      rd_req_o.line <= stream_line_i;
      rd_req_o.tag  <= stream_tag_i;
    end
  end

  // Descriptors and data of the lines in flight, one RAM of each for either line of a pair. A
  // line is complete with its last beat.
  logic [Engines-1:0] engine_read;
  // The read choice is kept as a net of its own, so that the register copies of it below share
  // its logic
  (* keep = "true" *) logic [Engines-1:0] read_next;
  (* keep = "true" *) logic [PairW-1:0] read_pair_next;
  logic [Engines-1:0] done_valid;
  logic [Engines-1:0] done_ready;
  logic [Engines-1:0] done_in_ready;
  logic [Engines-1:0][EntryW-1:0] done_entry;
  logic [Engines-1:0] done_landed;
  logic [Engines-1:0] done_valid_next;
  logic [Engines-1:0][PairW-1:0] done_pair_next;
  logic [Engines-1:0] done_landed_next;
  logic [Engines-1:0] done_ready_next;
  line_t [1:0] tag_line;
  logic [1:0][LINE_W-1:0] line_ram_data;

  localparam int unsigned GroupW = AXI_DATA_W / 2;
  localparam int unsigned LineGroups = LINE_W / GroupW;
  localparam int unsigned BeatGroups = AXI_DATA_W / GroupW;

  for (genvar h = 0; h < 2; h++) begin : gen_pair_half
    // Each RAM has its own copies of the read enable and pair, which synthesis must keep apart
    (* dont_touch = "true" *) logic tag_read_q;
    (* dont_touch = "true" *) logic [PairW-1:0] tag_read_pair_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) tag_read_q <= 1'b0;
      else tag_read_q <= read_next != '0;
    end

    always_ff @(posedge clk_i) begin
      if (read_next != '0) tag_read_pair_q <= read_pair_next;
    end

    dm_ram_1r1w #(
        .DEPTH(Pairs),
        .WIDTH($bits(line_t))
    ) u_tag_line_ram (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .wr_en_i     (tag_alloc && alloc_tag[0] == 1'(h)),
        .wr_addr_i   (alloc_tag[LoadTagW-1:1]),
        .wr_lane_en_i(1'b1),
        .wr_data_i   (load_line),
        .rd_en_i     (tag_read_q),
        .rd_addr_i   (tag_read_pair_q),
        .rd_data_o   (tag_line[h])
    );

    // The line RAM is cut into groups of four macros, and each group takes its write and read
    // controls from registers of its own, so that no register drives the pins of more than one
    // group. A line's first beat fills the lower groups and its last beat the upper ones.
    for (genvar g = 0; g < LineGroups; g++) begin : gen_line_group
      logic group_write;
      (* dont_touch = "true" *) logic write_q;
      (* dont_touch = "true" *) logic [PairW-1:0] write_pair_q;
      (* dont_touch = "true" *) logic read_q;
      (* dont_touch = "true" *) logic [PairW-1:0] read_pair_q;

      assign group_write = rsp_enter && rd_rsp_i.tag[0] == 1'(h)
          && rd_rsp_i.last == (g >= BeatGroups);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          write_q <= 1'b0;
          read_q  <= 1'b0;
        end else begin
          write_q <= group_write;
          read_q  <= read_next != '0;
        end
      end

      always_ff @(posedge clk_i) begin
        if (group_write) write_pair_q <= rd_rsp_i.tag[LoadTagW-1:1];
        if (read_next != '0) read_pair_q <= read_pair_next;
      end

      dm_ram_1r1w #(
          .DEPTH(Pairs),
          .WIDTH(GroupW)
      ) u_line_ram (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .wr_en_i     (write_q),
          .wr_addr_i   (write_pair_q),
          .wr_lane_en_i(1'b1),
          .wr_data_i   (rsp_data_q[(g%BeatGroups)*GroupW+:GroupW]),
          .rd_en_i     (read_q),
          .rd_addr_i   (read_pair_q),
          .rd_data_o   (line_ram_data[h][g*GroupW+:GroupW])
      );

      `DM_ASSERT(a_write_copy,
                 write_q == (load_rsp && rsp_tag[0] == 1'(h) && rsp_last_q == (g >= BeatGroups)))
      `DM_ASSERT_IMPL(a_write_pair_copy, write_q, write_pair_q == rsp_pair)
      `DM_ASSERT(a_read_copy, read_q == tag_read_q)
      `DM_ASSERT_IMPL(a_read_pair_copy, read_q, read_pair_q == tag_read_pair_q)
    end
  end

  // Closed pairs wait in one queue per engine, in issue order, and the head is read once both its
  // lines are in. A line of a later tile therefore never stands in front of a line of an earlier
  // tile. Each queue is a head register in front of a RAM FIFO, and the head register also keeps
  // whether its pair has landed, so that no arrival count is looked up on the way from the head
  // to the line RAMs' read enables.
  function automatic logic pair_landed(logic [1:0] arrived, logic arriving, logic second);
    return 2'(arrived + 2'(arriving)) == (second ? 2'd2 : 2'd1);
  endfunction

  logic [1:0] rsp_arrived;
  logic [1:0] close_arrived;

  assign rsp_arrived   = pair_arrived_span[rsp_pair];
  assign close_arrived = pair_arrived_span[open_pair_q];

  for (genvar e = 0; e < Engines; e++) begin : gen_done
    logic [$clog2(Pairs+1)-1:0] done_count;
    logic push;
    logic head_load;
    logic bypass;
    logic queue_valid;
    logic [EntryW-1:0] queue_entry;
    logic [PairW-1:0] queue_pair;
    logic head_valid_q;
    logic [EntryW-1:0] head_entry_q;
    logic head_landed_q;
    logic [PairW-1:0] head_pair;
    logic head_valid_next;
    logic [EntryW-1:0] head_entry_next;
    logic head_landed_next;

    // A pair closed while the FIFO is empty and the head is free goes straight to the head, in
    // the clock in which the FIFO alone would have shown it
    assign push      = pair_close && open_class_q == ClassW'(e);
    assign head_load = !head_valid_q || engine_read[e];
    assign bypass    = head_load && done_count == '0;

    dm_fifo_ram #(
        .T    (logic [EntryW-1:0]),
        .DEPTH(Pairs)
    ) u_done_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (push && !bypass),
        .in_ready_o (done_in_ready[e]),
        .in_data_i  (close_entry),
        .out_valid_o(queue_valid),
        .out_ready_i(head_load),
        .out_data_o (queue_entry),
        .count_o    (done_count)
    );

    assign queue_pair = queue_entry[PairW:1];
    assign head_pair  = head_entry_q[PairW:1];

    // A pair that stays at the head has landed once its last line comes in
    always_comb begin
      head_valid_next = 1'b1;
      head_entry_next = head_entry_q;
      head_landed_next = head_landed_q ||
          (line_in && rsp_pair == head_pair && pair_landed(rsp_arrived, 1'b1, head_entry_q[0]));
      if (head_load && queue_valid) begin
        head_entry_next = queue_entry;
        head_landed_next = pair_landed(pair_arrived_span[queue_pair],
                                       line_in && rsp_pair == queue_pair, queue_entry[0]);
      end else if (head_load) begin
        head_valid_next = push;
        head_entry_next = close_entry;
        head_landed_next =
            pair_landed(close_arrived, line_in && rsp_pair == open_pair_q, close_entry[0]);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_valid_q  <= 1'b0;
        head_landed_q <= 1'b0;
      end else begin
        head_valid_q  <= head_valid_next;
        head_landed_q <= head_landed_next;
      end
    end

    always_ff @(posedge clk_i) begin
      if (head_load) head_entry_q <= head_entry_next;
    end

    assign done_valid[e] = head_valid_q;
    assign done_entry[e] = head_entry_q;
    assign done_landed[e] = head_landed_q;
    assign done_valid_next[e] = head_valid_next;
    assign done_pair_next[e] = head_entry_next[PairW:1];
    assign done_landed_next[e] = head_landed_next;

    `DM_ASSERT_IMPL(a_head_pair_range, head_valid_q, head_pair < PairW'(Pairs))
    `DM_ASSERT_IMPL(a_queue_shown, done_count != '0, queue_valid)
    `DM_ASSERT_IMPL(
        a_head_landed, head_valid_q,
        head_landed_q == (pair_arrived_span[head_pair] == (head_entry_q[0] ? 2'd2 : 2'd1)))
  end

  // The engines share the line RAMs' read port. The depth engines read first, and no engine reads
  // again before its waiting register has moved on, so each gets a read every few clocks. The
  // read is chosen a clock ahead from the next state of the heads and engines, so that the RAMs
  // take their read enables and pairs from registers.
  always_comb begin
    read_next = '0;
    read_pair_next = '0;
    for (int signed e = Engines - 1; e >= 0; e--) begin
      if (done_valid_next[e] && done_landed_next[e] && done_ready_next[e] && read_next == '0) begin
        read_next[e]   = 1'b1;
        read_pair_next = done_pair_next[e];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) engine_read <= '0;
    else engine_read <= read_next;
  end

`ifndef SYNTHESIS
  // The read chosen ahead is the one that the heads and engines pick in its own clock
  logic [Engines-1:0] read_choice;
  logic [  PairW-1:0] read_choice_pair;

  always_comb begin
    read_choice = '0;
    read_choice_pair = '0;
    for (int signed e = Engines - 1; e >= 0; e--) begin
      if (done_valid[e] && done_landed[e] && done_ready[e] && read_choice == '0) begin
        read_choice[e]   = 1'b1;
        read_choice_pair = done_entry[e][PairW:1];
      end
    end
  end

  `DM_ASSERT(a_read_ahead, engine_read == read_choice)
  for (genvar h = 0; h < 2; h++) begin : gen_read_copies
    `DM_ASSERT(a_read_enable, gen_pair_half[h].tag_read_q == (read_choice != '0))
    `DM_ASSERT_IMPL(a_read_pair, read_choice != '0,
                    gen_pair_half[h].tag_read_pair_q == read_choice_pair)
  end
`endif

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic pair_below(line_t top, line_t below);
    return !top.half && !top.y[0] && below.surface == top.surface && below.target == top.target
        && below.slot == top.slot && below.x == top.x && below.y == top.y + 1'b1;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Block row of a line in its tile, and its block pair in the buffer. Tiles start on a multiple
  // of their own size, and a line never crosses a 16-pixel boundary.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [RowW-1:0] line_row(line_t line);
    return (line.layout.tile_size == TILE_32X32) ? line.y[4:3] : {1'b0, line.y[3]};
  endfunction

  function automatic logic [RowW:0] line_pair(line_t line);
    logic [RowW:0] pair;
    logic [BLOCK_IN_TILE_W-1:0] block;
    pair = (line.layout.tile_size == TILE_16X16) ?
        {1'b0, line_row(line)} : {line_row(line), line.x[4]};
    block = slot_block(line.layout, line.slot, {pair, 1'b0});
    return block[BLOCK_IN_TILE_W-1:1];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Blocks of its pair that a line holds pixels of: both for a line of 16 pixels, else the one
  // that x[3] names
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [1:0] line_halves(line_t line);
    if (pixel_shift(line.surface, line.half) == 2) return 2'b11;
    return line.x[3] ? 2'b10 : 2'b01;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic pair_prepared(logic [BLOCKS_PER_TILE_MAX-1:0] prepared,
                                         logic [RowW:0] pair);
    return prepared[{pair, 1'b0}] && prepared[{pair, 1'b1}];
  endfunction

  // Where each lane of a waiting line goes, worked out before the line reaches the scatter
  // stage, so that a step only compares its number and selects lanes
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic scatter_map_t scatter_map(line_t line);
    scatter_map_t map;
    map = '0;
    map.steps = 3'(line_steps(line));
    map.depth = (line.surface == SURF_DEPTH) || (line.surface == SURF_DEPTH_SAMPLES);
    map.slot = line.slot;
    map.pair = line_pair(line);
    map.halves = line_halves(line);
    for (int unsigned l = 0; l < LINE_LANES; l++) begin
      int unsigned pixel;
      int unsigned sample;
      int unsigned upper;
      source_t src;
      lane_pixel(line.surface, line.half, l, pixel, sample, upper);
      src = locate(line, 32'(line.x) + pixel, sample, upper);
      map.bank[l] = src.bank;
      map.word_lane[l] = src.lane;
      for (int unsigned step = 0; step < ScatterSteps; step++) begin
        if (step_owns(line, src, step)) begin
          map.owned[l] = 1'b1;
          map.step[l] = 2'(step);
          map.step_banks[step][src.bank] = 1'b1;
          map.step_addr[step][src.bank] = src.addr;
        end
      end
    end
    return map;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Scatter engines, colour and depth. In each, a completed pair is read from the line RAMs into
  // a waiting register while the pair before it is still being written, and one step writes the
  // lanes of up to two quads of one layer. The two rows of a quad are written in the same steps,
  // because the row below sits eight word lanes further on; the lines of any other pair are
  // written one after the other.
  logic [Engines-1:0][TB_BANKS-1:0] engine_valid;
  tb_wr_req_t [Engines-1:0][TB_BANKS-1:0] engine_wr;
  logic [Engines-1:0][TB_BANKS-1:0] engine_gnt;
  logic [Engines-1:0] engine_writes;
  logic [Engines-1:0][RowW:0] engine_pair;
  logic [Engines-1:0] engine_idle;
  logic [Engines-1:0] line_end;
  logic [Engines-1:0] line_end_merged;
  logic [Engines-1:0][SLOT_W-1:0] line_end_slot;
  logic [Engines-1:0] line_end_buffer;
  logic [Engines-1:0] line_end_gen;
  logic [Engines-1:0][BLOCKS_PER_TILE_MAX-1:0] line_end_blocks;

  // The two engines of a kind write disjoint banks, so each port takes its request from the
  // engine that drives that bank
  assign engine_gnt[0] = cwr_gnt_i;
  assign engine_gnt[1] = cwr_gnt_i;
  assign engine_gnt[2] = dwr_gnt_i;
  assign engine_gnt[3] = dwr_gnt_i;
  assign cwr_valid_o   = engine_valid[0] | engine_valid[1];
  assign dwr_valid_o   = engine_valid[2] | engine_valid[3];
  for (genvar k = 0; k < TB_BANKS; k++) begin : gen_port_select
    assign cwr_o[k] = engine_valid[1][k] ? engine_wr[1][k] : engine_wr[0][k];
    assign dwr_o[k] = engine_valid[3][k] ? engine_wr[3][k] : engine_wr[2][k];
  end

  for (genvar e = 0; e < Engines; e++) begin : gen_engine
    logic read_pending_q;
    logic [EntryW-1:0] read_entry_q;
    logic ahead_valid_q;
    logic [EntryW-1:0] ahead_entry_q;
    logic ahead_owner;
    line_t [1:0] ahead_line_q;
    logic [1:0][LINE_W-1:0] ahead_data_q;
    logic ahead_prepared;
    logic ahead_merge;
    logic ahead_move;
    scatter_map_t [1:0] ahead_map;
    logic scatter_valid_q;
    logic scatter_merge_q;
    logic scatter_second_q;
    logic [PairW-1:0] scatter_pair_q;
    logic scatter_gen_q;
    scatter_map_t scatter_map_q;
    scatter_map_t scatter_next_map_q;
    logic [LINE_W-1:0] scatter_data_q;
    logic [LINE_W-1:0] scatter_next_data_q;
    logic scatter_line_end;
    logic scatter_last;
    logic [3:0] scatter_step_q;
    logic [TB_BANKS-1:0] scatter_done_q;
    logic [3:0] scatter_steps;
    logic [TB_BANKS-1:0] scatter_banks;
    tb_wr_req_t [TB_BANKS-1:0] scatter_wr;
    logic scatter_step_done;
    logic [LINE_LANES-1:0] scatter_hit;

    // A waiting pair of lines moves on only once its tile owns the slot, the previous tile's
    // store has read out and the new tile's clear has marked the blocks of both its lines
    assign ahead_owner = owner_gen_i[ahead_line_q[0].slot] == ahead_entry_q[EntryW-1];
    assign ahead_prepared = ahead_owner && pair_prepared(
        prepared_i[ahead_line_q[0].slot[0]], line_pair(ahead_line_q[0])
    ) && (!ahead_entry_q[0] || pair_prepared(
        prepared_i[ahead_line_q[1].slot[0]], line_pair(ahead_line_q[1])
    ));
    assign ahead_merge = ahead_entry_q[0] && pair_below(ahead_line_q[0], ahead_line_q[1]);
    assign ahead_move = ahead_valid_q && ahead_prepared && (!scatter_valid_q || scatter_last);
    assign done_ready[e] = !read_pending_q && !ahead_valid_q;
    assign done_ready_next[e] = !engine_read[e] && !read_pending_q && (!ahead_valid_q || ahead_move);

    assign ahead_map[0] = scatter_map(ahead_line_q[0]);
    assign ahead_map[1] = scatter_map(ahead_line_q[1]);

    assign scatter_steps = 4'(scatter_map_q.steps);
    assign scatter_banks = scatter_map_q.step_banks[scatter_step_q[1:0]];

    // Each word lane has at most one source, so the selects are ORed rather than prioritised
    for (genvar l = 0; l < LINE_LANES; l++) begin : gen_scatter_hit
      assign scatter_hit[l] = scatter_map_q.owned[l]
          && (scatter_map_q.step[l] == scatter_step_q[1:0]);
    end

    always_comb begin
      scatter_wr = '0;
      for (int unsigned k = 0; k < TB_BANKS; k++) begin
        scatter_wr[k].buffer = scatter_map_q.slot[0];
        scatter_wr[k].addr   = scatter_map_q.step_addr[scatter_step_q[1:0]][k];
        for (int unsigned w = 0; w < TB_LANES; w++) begin
          for (int unsigned l = 0; l < LINE_LANES; l++) begin
            logic here;
            logic below;
            here = scatter_hit[l] && (32'(scatter_map_q.bank[l]) == k);
            below = here && scatter_merge_q && (32'(scatter_map_q.word_lane[l] | 4'd8) == w);
            here = here && (32'(scatter_map_q.word_lane[l]) == w);
            scatter_wr[k].lane_en[w] = scatter_wr[k].lane_en[w] | here | below;
            scatter_wr[k].data[TB_LANE_W*w+:TB_LANE_W] =
                scatter_wr[k].data[TB_LANE_W*w+:TB_LANE_W]
                | ({TB_LANE_W{here}} & scatter_data_q[TB_LANE_W*l+:TB_LANE_W])
                | ({TB_LANE_W{below}} & scatter_next_data_q[TB_LANE_W*l+:TB_LANE_W]);
          end
        end
      end
    end

    for (genvar k = 0; k < TB_BANKS; k++) begin : gen_scatter_port
      assign engine_valid[e][k] = scatter_valid_q && scatter_banks[k] && !scatter_done_q[k];
    end
    assign engine_wr[e] = scatter_wr;

    assign scatter_step_done =
        ((scatter_done_q | (engine_gnt[e] & engine_valid[e])) & scatter_banks) == scatter_banks;

    assign scatter_line_end = scatter_valid_q && scatter_step_done
        && (scatter_step_q + 1'b1 >= scatter_steps);
    assign scatter_last = scatter_line_end && !scatter_second_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_pending_q <= 1'b0;
        ahead_valid_q <= 1'b0;
        scatter_valid_q <= 1'b0;
        scatter_merge_q <= 1'b0;
        scatter_second_q <= 1'b0;
        scatter_step_q <= '0;
        scatter_done_q <= '0;
      end else begin
        read_pending_q <= engine_read[e];
        if (read_pending_q) ahead_valid_q <= 1'b1;
        else if (ahead_move) ahead_valid_q <= 1'b0;

        if (ahead_move) begin
          scatter_valid_q  <= 1'b1;
          scatter_merge_q  <= ahead_merge;
          scatter_second_q <= ahead_entry_q[0] && !ahead_merge;
          scatter_step_q   <= '0;
          scatter_done_q   <= '0;
        end else if (scatter_last) begin
          scatter_valid_q <= 1'b0;
        end else if (scatter_line_end) begin
          scatter_second_q <= 1'b0;
          scatter_step_q   <= '0;
          scatter_done_q   <= '0;
        end else if (scatter_valid_q) begin
          if (scatter_step_done) begin
            scatter_done_q <= '0;
            scatter_step_q <= scatter_step_q + 1'b1;
          end else begin
            scatter_done_q <= scatter_done_q | (engine_gnt[e] & engine_valid[e]);
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (engine_read[e]) read_entry_q <= done_entry[e];
      if (read_pending_q) begin
        ahead_entry_q <= read_entry_q;
        ahead_data_q  <= line_ram_data;
        ahead_line_q  <= tag_line;
      end
      if (ahead_move) begin
        scatter_pair_q      <= ahead_entry_q[PairW:1];
        scatter_gen_q       <= ahead_entry_q[EntryW-1];
        scatter_map_q       <= ahead_map[0];
        scatter_data_q      <= ahead_data_q[0];
        scatter_next_map_q  <= ahead_map[1];
        scatter_next_data_q <= ahead_data_q[1];
      end else if (scatter_line_end) begin
        scatter_map_q  <= scatter_next_map_q;
        scatter_data_q <= scatter_next_data_q;
      end
    end

    assign pair_release[e] = scatter_last;
    assign release_pair[e] = scatter_pair_q;
    assign engine_idle[e] = !read_pending_q && !ahead_valid_q && !scatter_valid_q;
    assign engine_writes[e] = engine_valid[e] != '0;
    assign engine_pair[e] = scatter_map_q.pair;
    assign line_end[e] = scatter_line_end;
    assign line_end_merged[e] = scatter_merge_q;
    assign line_end_slot[e] = scatter_map_q.slot;
    assign line_end_buffer[e] = scatter_map_q.slot[0];
    assign line_end_gen[e] = scatter_gen_q;
    assign line_end_blocks[e] = block_mask(scatter_map_q.pair, scatter_map_q.halves);

    `DM_ASSERT_IMPL(a_engine_class, scatter_valid_q, scatter_map_q.depth == 1'(e >> 1))
    `DM_ASSERT_IMPL(
        a_engine_banks, scatter_valid_q,
        (scatter_banks & ((e % 2 == 1) ? TB_BANKS'(4'b0011) : TB_BANKS'(4'b1100))) == '0)
  end

  assign load_idle = (pair_busy_q == '0) && !open_q && (engine_idle == '1) && !rd_req_valid_o;

  // Lines of each block of a buffer between their walk and the end of their scatter, kept for
  // both generations, the tile that owns the block's slot and the one walked ahead of it. The
  // slots of one layout never share a block, and a tile of another layout is walked only once
  // its buffer has no load left, so a block's counts belong to one tile of each generation. A
  // block is loaded once the walk of its row has ended and none of its lines is left. A merged
  // pair ends both of its lines in one step.
  localparam int unsigned Blocks = BLOCKS_PER_TILE_MAX;
  localparam int unsigned CountW = LoadTagW + 2;

  function automatic logic [Blocks-1:0] block_mask(logic [RowW:0] pair, logic [1:0] halves);
    logic [Blocks-1:0] mask;
    mask = '0;
    mask[{pair, 1'b0}] = halves[0];
    mask[{pair, 1'b1}] = halves[1];
    return mask;
  endfunction

  // Blocks of the buffer in block row `row` of a slot's tile: four to a row in tiles 32 pixels
  // wide, two in 16x16 tiles
  function automatic logic [Blocks-1:0] row_blocks(slot_layout_t layout, logic [SLOT_W-1:0] slot,
                                                   logic [RowW-1:0] row);
    logic [Blocks-1:0] mask;
    logic wide;
    mask = '0;
    wide = (layout.tile_size != TILE_16X16);
    for (int unsigned i = 0; i < 4; i++) begin
      logic [BLOCK_IN_TILE_W-1:0] block;
      block = wide ? BLOCK_IN_TILE_W'(4 * 32'(row) + i) : BLOCK_IN_TILE_W'(2 * 32'(row) + i);
      if (wide || i < 2) mask[slot_block(layout, slot, block)] = 1'b1;
    end
    return mask;
  endfunction

  logic [Blocks-1:0] emit_blocks;
  logic [NUM_TILE_BUFFERS-1:0][1:0][Blocks-1:0][CountW-1:0] block_lines_q;
  logic [NUM_TILE_BUFFERS-1:0][1:0][Blocks-1:0] walked_q;
  logic [NUM_TILE_BUFFERS-1:0][1:0][Blocks-1:0] owed_q;
  logic [Blocks-1:0] tile_blocks;
  logic walk_buffer;

  assign emit_blocks = block_mask(line_pair(load_emit_line), line_halves(load_emit_line));
  assign tile_blocks = slot_blocks(tile_layout(tile_i), tile_i.slot);
  assign walk_buffer = walk_slot_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_lines_q <= '0;
      walked_q <= '0;
      owed_q <= '0;
    end else begin
      for (int unsigned b = 0; b < NUM_TILE_BUFFERS; b++) begin
        for (int unsigned g = 0; g < 2; g++) begin
          for (int unsigned k = 0; k < Blocks; k++) begin
            logic emitted;
            logic [CountW-1:0] ended;
            emitted = load_emit && emit_blocks[k] && (walk_buffer == 1'(b))
                && (walk_gen_q == 1'(g));
            ended = '0;
            for (int unsigned e = 0; e < Engines; e++) begin
              if (line_end[e] && line_end_blocks[e][k] && line_end_buffer[e] == 1'(b)
                  && line_end_gen[e] == 1'(g)) begin
                ended = ended + (line_end_merged[e] ? CountW'(2) : CountW'(1));
              end
            end
            block_lines_q[b][g][k] <= block_lines_q[b][g][k] + CountW'(emitted) - ended;
            if (owed_q[b][g][k] && walked_q[b][g][k] && block_lines_q[b][g][k] == '0) begin
              owed_q[b][g][k] <= 1'b0;
            end
          end
        end
      end
      if (load_last_step) begin
        walked_q[walk_buffer][walk_gen_q] <= walked_q[walk_buffer][walk_gen_q] |
            row_blocks(walk_layout_q, walk_slot_q, walk_row_q);
      end
      if (start_i) begin
        owed_q[tile_i.slot[0]][gen_i]   <= owed_q[tile_i.slot[0]][gen_i] | tile_blocks;
        walked_q[tile_i.slot[0]][gen_i] <= walked_q[tile_i.slot[0]][gen_i] & ~tile_blocks;
      end
    end
  end

  // A block owes the load of the tile whose generation owns it
  for (genvar b = 0; b < NUM_TILE_BUFFERS; b++) begin : gen_owed
    for (genvar k = 0; k < Blocks; k++) begin : gen_block
      assign owed_o[b][k] = owed_q[b][block_gen_i[b][k]][k];
    end
    assign loading_o[b] = (owed_q[b] != '0);
  end

  assign walked_o = walk_end && !open_q;
  assign idle_o = load_idle && walked_o;
  assign stream_free_o = !tag_alloc && (!rd_req_valid_o || rd_req_ready_i);

  // Checks
  `DM_ASSERT_NEVER(a_pair_overrun,
                   line_in && pair_arrived_q[rsp_pair] > 2'(pair_second_q[rsp_pair]))
  for (genvar e = 0; e < Engines; e++) begin : gen_release_checks
    `DM_ASSERT_IMPL(a_pair_release_busy, pair_release[e], pair_busy_q[release_pair[e]])
  end
  for (genvar e = 0; e < Engines; e++) begin : gen_release_pairs
    for (genvar f = e + 1; f < Engines; f++) begin : gen_other
      `DM_ASSERT_NEVER(a_release_same_pair,
                       pair_release[e] && pair_release[f] && release_pair[e] == release_pair[f])
    end
  end
  `DM_ASSERT_NEVER(
      a_ports_shared,
      (engine_valid[0] & engine_valid[1]) != '0 || (engine_valid[2] & engine_valid[3]) != '0)
  `DM_ASSERT_STABLE_HS(a_rd_stable, rd_req_valid_o, rd_req_ready_i, rd_req_o)
  `DM_ASSERT_NEVER(a_done_overflow, pair_close && !done_in_ready[open_class_q])
  `DM_ASSERT_IMPL(a_pair_class, tag_alloc && open_q, line_class(load_line) == open_class_q)
  `DM_ASSERT_IMPL(a_rsp_tag_busy, load_rsp,
                  pair_busy_q[rsp_pair] && (!rsp_tag[0] || pair_second_q[rsp_pair]))
  `DM_ASSERT_IMPL(a_rsp_beat_order, line_in, tag_half_q[rsp_tag])
  `DM_ASSERT_IMPL(a_rsp_pair_range, load_rsp, rsp_pair < PairW'(Pairs))
  `DM_ASSERT_IMPL(a_start_idle, start_i,
                  walked_o && (owed_q[tile_i.slot[0]][gen_i] & tile_blocks) == '0)
  `DM_ASSERT_IMPL(a_start_not_owner, start_i, owner_gen_i[tile_i.slot] != gen_i)

  // A load never writes a block that the previous tile's store has not read out, nor a block of
  // a tile that does not own the slot, nor a block that was reported loaded and may already
  // hold the tile's groups
  for (genvar e = 0; e < Engines; e++) begin : gen_scatter_checks
    `DM_ASSERT_IMPL(a_scatter_prepared, engine_writes[e], pair_prepared(
                    prepared_i[line_end_buffer[e]], engine_pair[e]))
    `DM_ASSERT_IMPL(a_scatter_owner, engine_writes[e],
                    owner_gen_i[line_end_slot[e]] == line_end_gen[e])
    `DM_ASSERT_IMPL(
        a_scatter_owed, engine_writes[e],
        (owed_q[line_end_buffer[e]][line_end_gen[e]] & line_end_blocks[e]) == line_end_blocks[e])
  end
  for (genvar b = 0; b < NUM_TILE_BUFFERS; b++) begin : gen_count_checks
    for (genvar g = 0; g < 2; g++) begin : gen_gen
      for (genvar k = 0; k < Blocks; k++) begin : gen_block
        `DM_ASSERT_NEVER(a_block_lines_wrap, block_lines_q[b][g][k] == '1)
      end
    end
  end

endmodule
