// Store sequencing: hands each slot on once its tile's marker is out, takes each prepared tile
// command in order and walks its block pairs in the order they drain, or walks the clear and
// streamed resolve lines of an empty tile. A slot goes to its next tile at the marker only once
// the tile before the current one is read out, so a slot never holds more than two tiles. The
// marker flag is taken over from the scoreboard at the hand-over, the handed tile's blocks are
// held from then until their pair is read out, and the next tile of the slot waits block by
// block. A command is reported done once every line of it is in the reader's write queue, and
// the order table takes it from there.

`include "dm_assert.svh"

module dm_resolve_store
  import dm_tbr_pkg::*;
  import dm_resolve_pkg::*;
#(
    parameter int unsigned SEQ_W = 2,
    parameter int unsigned DEPTH = 10
) (
    input logic clk_i,
    input logic rst_ni,

    // Prepared commands
    input  logic      cmd_valid_i,
    output logic      cmd_ready_o,
    input  tile_cmd_t cmd_i,

    // Tile and job state
    input  job_t [                 1:0]                          job_table_i,
    input  logic [NUM_TILE_BUFFERS-1:0][BLOCKS_PER_TILE_MAX-1:0] block_busy_i,
    input  logic [  NUM_TILE_SLOTS-1:0]                          tile_issued_i,
    input  logic [  NUM_TILE_SLOTS-1:0]                          settled_i,
    input  logic [  NUM_TILE_SLOTS-1:0][BLOCKS_PER_TILE_MAX-1:0] owner_blocks_i,
    output logic [  NUM_TILE_SLOTS-1:0]                          tile_issued_clear_o,
    output logic [  NUM_TILE_SLOTS-1:0]                          slot_free_o,

    // Order of the command at the head: its job number, whether it must wait, and done commands
    output tile_key_t             head_key_o,
    output logic                  head_slot_o,
    output logic      [SEQ_W-1:0] head_seq_o,
    input  logic                  head_wait_i,
    output logic                  done_o,

    // Lines to the reader
    output logic  line_valid_o,
    input  logic  line_ready_i,
    output line_t line_o,
    output logic  lines_busy_o,
    input  logic  reader_idle_i,
    input  logic  line_done_i,

    // Blocks of each buffer that still hold a stored tile's data, and the pair of the block that
    // the rasterizer waits for
    output logic [NUM_TILE_BUFFERS-1:0][BLOCKS_PER_TILE_MAX-1:0] held_o,
    input  logic                                                 wait_valid_i,
    input  logic                                                 wait_buffer_i,
    input  logic [ BLOCK_IN_TILE_W-2:0]                          wait_pair_i,

    output logic busy_o
);

  logic store_valid;
  logic store_pop;
  tile_cmd_t store_cmd;
  logic [SEQ_W-1:0] head_seq_q;

  // Fill level is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(DEPTH+1)-1:0] store_count;
  /* verilator lint_on UNUSEDSIGNAL */

  dm_fifo #(
      .T    (tile_cmd_t),
      .DEPTH(DEPTH)
  ) u_store_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (cmd_valid_i),
      .in_ready_o (cmd_ready_o),
      .in_data_i  (cmd_i),
      .out_valid_o(store_valid),
      .out_ready_i(store_pop),
      .out_data_o (store_cmd),
      .count_o    (store_count)
  );

  typedef enum logic [2:0] {
    STORE_IDLE,
    STORE_ISSUED,
    STORE_PAIRS,
    STORE_DRAIN,
    STORE_EMPTY,
    STORE_STREAM,
    STORE_DONE
  } store_e;

  localparam int unsigned Pairs = BLOCKS_PER_TILE_MAX / 2;
  localparam int unsigned PairW = $clog2(Pairs);

  store_e store_q;
  logic [SLOT_W-1:0] store_slot;
  logic store_buffer;
  slot_layout_t store_layout;
  logic [BLOCKS_PER_TILE_MAX-1:0] slot_mask;
  logic [Pairs-1:0][PairW-1:0] buffer_pair;
  logic [Pairs-1:0] pending_q;
  pass_state_t store_pass;
  logic store_partial;
  logic [Pairs-1:0] tile_pairs;
  logic [Pairs-1:0] pair_drained;
  logic [Pairs-1:0] pair_ready;
  logic pair_any;
  logic [PairW-1:0] pair;
  logic [BLOCK_IN_TILE_W-1:0] pair_block;
  logic store_lines_busy;
  logic walk_ready;
  logic last_step;
  logic store_emit;
  logic store_start;
  line_kind_e store_kind;
  logic [SLOTS-1:0] store_slots;
  logic [PIX_W-1:0] store_x;
  logic [PIX_W-1:0] store_y;
  logic [PIX_W-1:0] store_w;
  logic [PIX_W-1:0] store_h;

  assign store_pass = job_table_i[store_cmd.tile.job_slot].pass;
  assign store_slot = store_cmd.tile.slot;
  assign store_buffer = store_slot[0];
  assign store_layout = tile_layout(store_cmd.tile);
  assign slot_mask = slot_blocks(store_layout, store_slot);
  assign store_partial = job_table_i[store_cmd.tile.job_slot].partial;
  always_comb begin
    unique case (store_cmd.tile.tile_size)
      TILE_32X32: tile_pairs = Pairs'(8'hFF);
      TILE_32X16: tile_pairs = Pairs'(8'h0F);
      default:    tile_pairs = Pairs'(8'h03);
    endcase
  end

  // Pairs of the tile go in drain order: the pair the rasterizer waits for once it has drained,
  // or else the lowest pending pair whose two blocks of the buffer have drained
  logic [Pairs-1:0] pair_waited;

  for (genvar p = 0; p < Pairs; p++) begin : gen_pair_drained
    assign buffer_pair[p] = PairW'(slot_block(
        store_layout, store_slot, BLOCK_IN_TILE_W'(2 * p)
    ) >> 1);
    assign pair_drained[p] = !block_busy_i[store_buffer][{buffer_pair[p], 1'b0}]
        && !block_busy_i[store_buffer][{buffer_pair[p], 1'b1}];
    assign pair_waited[p] = wait_valid_i && wait_buffer_i == store_buffer
        && wait_pair_i == buffer_pair[p];
  end

  assign pair_ready = pending_q & pair_drained;

  always_comb begin
    pair_any = 1'b0;
    pair = '0;
    for (int signed p = Pairs - 1; p >= 0; p--) begin
      if (pair_ready[p]) begin
        pair_any = 1'b1;
        pair = PairW'(p);
      end
    end
    for (int unsigned p = 0; p < Pairs; p++) begin
      if (pair_ready[p] && pair_waited[p]) pair = PairW'(p);
    end
  end

  assign pair_block = {pair, 1'b0};

  always_comb begin
    logic [PIX_W-1:0] tile_x;
    logic [PIX_W-1:0] tile_y;
    logic narrow;
    tile_x = PIX_W'(32'(store_cmd.tile.tx) * tile_width(store_cmd.tile.tile_size));
    tile_y = PIX_W'(32'(store_cmd.tile.ty) * tile_height(store_cmd.tile.tile_size));
    narrow = (store_cmd.tile.tile_size == TILE_16X16);
    if (store_q == STORE_IDLE) begin
      store_kind = LINE_CLEAR;
      store_slots = empty_slots(store_cmd, store_pass, store_partial);
      store_x = tile_x;
      store_y = tile_y;
      store_w = PIX_W'(tile_width(store_cmd.tile.tile_size));
      store_h = PIX_W'(tile_height(store_cmd.tile.tile_size));
    end else if (store_q == STORE_EMPTY) begin
      store_kind = LINE_STREAM;
      store_slots = stream_slots(store_cmd, store_pass, store_partial);
      store_x = tile_x;
      store_y = tile_y;
      store_w = PIX_W'(tile_width(store_cmd.tile.tile_size));
      store_h = PIX_W'(tile_height(store_cmd.tile.tile_size));
    end else begin
      store_kind  = LINE_STORE;
      store_slots = stored_slots(store_pass, store_partial);
      if (narrow) begin
        store_x = tile_x + PIX_W'({pair_block[0], 3'b0});
        store_y = tile_y + PIX_W'({pair_block[BLOCK_IN_TILE_W-1:1], 3'b0});
      end else begin
        store_x = tile_x + PIX_W'({pair_block[1:0], 3'b0});
        store_y = tile_y + PIX_W'({pair_block[BLOCK_IN_TILE_W-1:2], 3'b0});
      end
      store_w = PIX_W'(16);
      store_h = PIX_W'(8);
    end
  end

  // A pair's walk starts in the clock the walk before it takes its last step, so the lines of
  // consecutive pairs reach the reader without a gap. A tile that stores nothing walks no lines.
  localparam int unsigned CountW = 8;

  // Releases name the pair of the buffer
  typedef struct packed {
    logic buffer;
    logic [PairW-1:0] pair;
    logic [CountW-1:0] lines;
    logic last;
  } release_t;

  logic walkless;
  logic pair_go;
  logic release_push;
  logic release_room;
  logic release_valid;
  logic release_pop;
  release_t release_in;
  release_t release_head;
  logic store_walk_q;
  logic walk_last_q;
  logic final_pair;
  logic [PairW-1:0] walk_pair_q;
  logic walk_buffer_q;
  logic [NUM_TILE_BUFFERS-1:0][BLOCKS_PER_TILE_MAX-1:0] held_d;
  logic store_take;
  logic [CountW-1:0] emitted_q;
  logic [CountW-1:0] emitted_next;
  logic [CountW-1:0] completed_q;
  logic [CountW-1:0] completed_lag;
  logic [NUM_TILE_BUFFERS-1:0][BLOCKS_PER_TILE_MAX-1:0] held_q;
  logic [NUM_TILE_SLOTS-1:0] hand;
  logic [NUM_TILE_SLOTS-1:0] issued_q;

  // A pair without lines waits for the walker to stop and for room among the releases, because
  // a tile that stores nothing can follow a stored tile whose releases still wait for the reader
  assign walk_ready = !store_lines_busy || last_step;
  assign walkless = (store_slots == '0);
  assign pair_go = (store_q == STORE_PAIRS) && pair_any
      && (walkless ? (!store_lines_busy && release_room) : walk_ready);
  assign final_pair = (pending_q == (Pairs'(1) << pair));

  logic empty_cleared;
  assign empty_cleared = (store_q == STORE_EMPTY) && !store_lines_busy && reader_idle_i;
  // An empty tile's clear walk waits for the walker like a pair does
  logic empty_go;
  assign empty_go = (store_q == STORE_IDLE) && store_valid && (store_cmd.kind != TCMD_RENDER)
      && walk_ready && !head_wait_i;
  assign store_start = (pair_go && !walkless) || empty_go || (empty_cleared && store_slots != '0);

  // Lines walked for pairs and lines the reader has completed. Lines complete in walk order as
  // far as their reads go, so a pair is read out once the completed count reaches the count at
  // the end of its walk.
  assign emitted_next = emitted_q + CountW'(store_emit && store_walk_q);
  assign release_push = (last_step && store_walk_q) || (pair_go && walkless);
  assign release_in.buffer = (pair_go && walkless) ? store_buffer : walk_buffer_q;
  assign release_in.pair = (pair_go && walkless) ? buffer_pair[pair] : walk_pair_q;
  assign release_in.lines = emitted_next;
  assign release_in.last = (pair_go && walkless) ? final_pair : walk_last_q;
  assign completed_lag = completed_q - release_head.lines;
  assign release_pop = release_valid && !completed_lag[CountW-1];

  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(Pairs+1)-1:0] release_count;
  /* verilator lint_on UNUSEDSIGNAL */

  dm_fifo #(
      .T    (release_t),
      .DEPTH(Pairs)
  ) u_release_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (release_push),
      .in_ready_o (release_room),
      .in_data_i  (release_in),
      .out_valid_o(release_valid),
      .out_ready_i(release_pop),
      .out_data_o (release_head),
      .count_o    (release_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_walk_q <= 1'b0;
      walk_last_q <= 1'b0;
      walk_pair_q <= '0;
      walk_buffer_q <= 1'b0;
      emitted_q <= '0;
      completed_q <= '0;
    end else begin
      emitted_q   <= emitted_next;
      completed_q <= completed_q + CountW'(line_done_i);
      if (store_start) begin
        store_walk_q  <= (store_q == STORE_PAIRS);
        walk_last_q   <= final_pair;
        walk_pair_q   <= buffer_pair[pair];
        walk_buffer_q <= store_buffer;
      end
    end
  end

  // Hand-over at the marker. A slot passes to its next tile once its tile's marker is out, its
  // clear marks and loads have landed, and the tile before it has left every block. The flag is
  // dropped in the scoreboard, since the next tile's marker may follow within a few clocks, and
  // kept here until the store takes the tile.
  for (genvar s = 0; s < NUM_TILE_SLOTS; s++) begin : gen_hand
    assign hand[s] = settled_i[s] && tile_issued_i[s] && !slot_free_o[s]
        && (held_q[s%NUM_TILE_BUFFERS] & owner_blocks_i[s]) == '0;
  end

  assign store_take = (store_q == STORE_IDLE || store_q == STORE_ISSUED) && store_valid
      && store_cmd.kind == TCMD_RENDER && issued_q[store_slot] && !head_wait_i;

  // The handed tile's blocks are held until their pair is read out. The blocks of other slots of
  // the buffer may be released meanwhile, so the held bits are set and cleared by block.
  always_comb begin
    held_d = held_q;
    if (release_pop) begin
      held_d[release_head.buffer][{release_head.pair, 1'b0}] = 1'b0;
      held_d[release_head.buffer][{release_head.pair, 1'b1}] = 1'b0;
    end
    for (int unsigned s = 0; s < NUM_TILE_SLOTS; s++) begin
      if (hand[s]) begin
        held_d[s%NUM_TILE_BUFFERS] = held_d[s%NUM_TILE_BUFFERS] | owner_blocks_i[s];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_q <= STORE_IDLE;
      pending_q <= '0;
      held_q <= '0;
      issued_q <= '0;
      head_seq_q <= '0;
      tile_issued_clear_o <= '0;
      slot_free_o <= '0;
    end else begin
      tile_issued_clear_o <= '0;
      slot_free_o <= '0;
      held_q <= held_d;
      if (store_pop && store_cmd.tile.last_of_job) head_seq_q <= head_seq_q + 1'b1;

      tile_issued_clear_o <= hand;
      slot_free_o <= hand;
      for (int unsigned s = 0; s < NUM_TILE_SLOTS; s++) begin
        if (hand[s]) issued_q[s] <= 1'b1;
        else if (store_take && store_slot == SLOT_W'(s)) issued_q[s] <= 1'b0;
      end

      unique case (store_q)
        // A tile's store starts once its slot has been handed on, which found the tile's
        // blocks cleared and loaded. A command also waits while the order table holds a store
        // that it must follow.
        STORE_IDLE, STORE_ISSUED: begin
          if (empty_go) begin
            store_q <= STORE_EMPTY;
          end else if (store_valid && store_cmd.kind != TCMD_RENDER) begin
            store_q <= STORE_IDLE;
          end else if (store_take) begin
            pending_q <= tile_pairs;
            store_q   <= STORE_PAIRS;
          end else if (store_valid) begin
            store_q <= STORE_ISSUED;
          end
        end
        STORE_PAIRS: begin
          if (pair_go) begin
            pending_q[pair] <= 1'b0;
            if (final_pair) store_q <= STORE_DRAIN;
          end
        end
        // The next tile may start its walks while the reader still holds lines of this one
        STORE_DRAIN: store_q <= STORE_IDLE;
        STORE_EMPTY: begin
          if (empty_cleared) store_q <= (store_slots != '0) ? STORE_STREAM : STORE_DONE;
        end
        STORE_STREAM: begin
          if (!store_lines_busy && reader_idle_i) store_q <= STORE_DONE;
        end
        STORE_DONE: begin
          if (!release_valid) store_q <= STORE_IDLE;
        end
        default: store_q <= STORE_IDLE;
      endcase
    end
  end

  // A rendered tile is done when the release of its last pair finds every line of the tile
  // completed, which in a partial render's store order means written into the queue. An empty
  // tile is done once the reader is idle and the releases before it have gone, so that commands
  // are done in order.
  assign store_pop = ((store_q == STORE_DONE) && !release_valid) || (store_q == STORE_DRAIN);
  assign done_o = (release_pop && release_head.last) || ((store_q == STORE_DONE) && !release_valid);

  // The store counts its lines by pair and needs no copy of the emitted line
  /* verilator lint_off UNUSEDSIGNAL */
  line_t store_emit_line;
  /* verilator lint_on UNUSEDSIGNAL */

  dm_resolve_lines u_store_lines (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (store_start),
      .kind_i      (store_kind),
      .slots_i     (store_slots),
      .x_i         (store_x),
      .y_i         (store_y),
      .width_i     (store_w),
      .height_i    (store_h),
      .tile_i      (store_cmd.tile),
      .pass_i      (store_pass),
      .line_valid_o(line_valid_o),
      .line_ready_i(line_ready_i),
      .line_o      (line_o),
      .emit_o      (store_emit),
      .emit_line_o (store_emit_line),
      .last_step_o (last_step),
      .busy_o      (store_lines_busy)
  );

  assign head_key_o = '{tx: store_cmd.tile.tx, ty: store_cmd.tile.ty};
  assign head_slot_o = store_cmd.tile.job_slot;
  assign head_seq_o = head_seq_q;
  assign lines_busy_o = store_lines_busy;
  assign held_o = held_q;
  assign busy_o = store_valid || (store_q != STORE_IDLE) || release_valid || (held_q != '0);

  // Checks
  `DM_ASSERT_IMPL(a_pair_pending, pair_go, pending_q[pair])
  `DM_ASSERT_NEVER(a_release_overflow, release_push && !release_room)
  `DM_ASSERT_IMPL(a_release_held, release_pop, held_q[release_head.buffer][{release_head.pair, 1'b0
                  }])
  `DM_ASSERT_IMPL(a_pair_held, pair_go, held_q[store_buffer][{buffer_pair[pair], 1'b0}])
  `DM_ASSERT_IMPL(a_take_held, store_take, (held_q[store_buffer] & slot_mask) == slot_mask)
  `DM_ASSERT_IMPL(a_pair_in_slot, pair_go, slot_mask[{buffer_pair[pair], 1'b0}])
  `DM_ASSERT_NEVER(a_completed_ahead, line_done_i && completed_q == emitted_q)
  `DM_ASSERT_NEVER(a_pairs_outside_tile, (pending_q & ~tile_pairs) != '0)
  `DM_ASSERT_NEVER(a_release_twice, (last_step && store_walk_q) && (pair_go && walkless))
  for (genvar s = 0; s < NUM_TILE_SLOTS; s++) begin : gen_slot_checks
    `DM_ASSERT_NEVER(a_hand_untaken, hand[s] && issued_q[s])
  end

endmodule
