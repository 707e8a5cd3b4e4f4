// Resolve: tile loads and fast clears before rendering, block-pair stores after it, and the
// clear stores and streamed resolves of empty tiles.
//
// Commands pass a load stage, which walks the tile's load while the previous tile of its slot
// still renders, a prepare stage, which hands the tile its slot once the slot is free, clears it
// and reports the tile loaded, and then the store stage, which stores each pair of blocks once
// both have drained. A slot is freed at its tile's marker, once the tile before it has been read
// out, so the next tile takes the slot while the old one still drains: its clear marks each block
// once the store has read the block out, its load lands there after that, and the rasterizer
// holds the groups of blocks that are not ready. A tile of another layout waits until its buffer
// is read out and every slot of it free, and is then cleared whole. Loads and stores of a job
// that continues a pass wait only for the earlier job's stores of their own tile, and those of a
// job that starts a pass for every store of the earlier jobs. The order table keeps each command
// until its writes are acknowledged and reports a job stored as the job's last command leaves
// it.

`include "dm_assert.svh"

module dm_resolve
  import dm_tbr_pkg::*;
  import dm_resolve_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Tile commands and job state
    input  logic                                                      tcmd_valid_i,
    output logic                                                      tcmd_ready_o,
    input  tile_cmd_t                                                 tcmd_i,
    input  job_t      [                 1:0]                          job_table_i,
    input  logic      [NUM_TILE_BUFFERS-1:0][BLOCKS_PER_TILE_MAX-1:0] block_busy_i,
    input  logic      [  NUM_TILE_SLOTS-1:0]                          tile_issued_i,
    output logic      [  NUM_TILE_SLOTS-1:0]                          tile_issued_clear_o,

    // The pair of blocks of its buffer that the rasterizer's next group waits for
    input logic                       gate_wait_i,
    input logic                       gate_buffer_i,
    input logic [BLOCK_IN_TILE_W-2:0] gate_pair_i,

    // Tile buffer side ports
    output logic       [TB_BANKS-1:0]                crd_valid_o,
    input  logic       [TB_BANKS-1:0]                crd_gnt_i,
    output tb_rd_req_t [TB_BANKS-1:0]                crd_o,
    input  logic       [TB_BANKS-1:0][TB_WORD_W-1:0] crd_data_i,
    output logic       [TB_BANKS-1:0]                cwr_valid_o,
    input  logic       [TB_BANKS-1:0]                cwr_gnt_i,
    output tb_wr_req_t [TB_BANKS-1:0]                cwr_o,
    output logic       [TB_BANKS-1:0]                drd_valid_o,
    input  logic       [TB_BANKS-1:0]                drd_gnt_i,
    output tb_rd_req_t [TB_BANKS-1:0]                drd_o,
    input  logic       [TB_BANKS-1:0][TB_WORD_W-1:0] drd_data_i,
    output logic       [TB_BANKS-1:0]                dwr_valid_o,
    input  logic       [TB_BANKS-1:0]                dwr_gnt_i,
    output tb_wr_req_t [TB_BANKS-1:0]                dwr_o,

    // Fast clear
    output logic                                clear_set_valid_o,
    output logic      [             SLOT_W-1:0] clear_set_slot_o,
    output logic      [          MAX_TARGETS:0] clear_set_mask_o,
    output tb_clear_t                           clear_set_o,
    output logic                                clear_mark_valid_o,
    output logic      [             SLOT_W-1:0] clear_mark_slot_o,
    output logic      [BLOCKS_PER_TILE_MAX-1:0] clear_mark_blocks_o,

    // Memory client 3 (loads) and 4 (stores)
    output logic        rd_req_valid_o,
    input  logic        rd_req_ready_i,
    output mem_rd_req_t rd_req_o,
    input  logic        rd_rsp_valid_i,
    input  mem_rd_rsp_t rd_rsp_i,
    output logic        wr_req_valid_o,
    input  logic        wr_req_ready_i,
    output mem_wr_req_t wr_req_o,
    input  logic        wr_rsp_valid_i,
    input  mem_wr_rsp_t wr_rsp_i,

    // Tile and job events
    output logic [  NUM_TILE_SLOTS-1:0]                          tile_loaded_o,
    output logic [NUM_TILE_BUFFERS-1:0][BLOCKS_PER_TILE_MAX-1:0] block_ready_o,
    output logic [  NUM_TILE_SLOTS-1:0]                          slot_free_o,
    output logic                                                 job_stored_o,
    output logic                                                 job_stored_slot_o,
    output logic                                                 busy_o
);

  // Queues: two commands on entry, four walked ahead of their slot's hand-over, and in front of
  // the store two per tile slot, the tile whose slot was freed at its marker and the one that
  // took it, and two empty tiles between them
  localparam int unsigned SeqW = 2;
  localparam int unsigned CmdDepth = 2;
  localparam int unsigned PrepDepth = 4;
  localparam int unsigned StoreDepth = 2 * NUM_TILE_SLOTS + 2;

  logic front_valid;
  logic front_pop;
  tile_cmd_t front;
  logic cmd_room;
  logic order_room;

  // Fill level is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(CmdDepth+1)-1:0] cmd_count;
  /* verilator lint_on UNUSEDSIGNAL */

  dm_fifo #(
      .T    (tile_cmd_t),
      .DEPTH(CmdDepth)
  ) u_cmd_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (tcmd_valid_i && order_room),
      .in_ready_o (cmd_room),
      .in_data_i  (tcmd_i),
      .out_valid_o(front_valid),
      .out_ready_i(front_pop),
      .out_data_o (front),
      .count_o    (cmd_count)
  );

  assign tcmd_ready_o = cmd_room && order_room;

  // Load stage. A tile's walk starts once the walk before it has ended, the previous tile of its
  // slot has been handed the slot and the order table holds no store it must follow. Every
  // render takes the next generation bit of its slot, so that the lines of the tile walked ahead
  // are told apart from those of the tile that owns the slot. A render whose slot layout differs
  // from the last one of its buffer waits here until the buffer is read out, its slots are free
  // and no load of it is left, because the blocks of its slot overlap those of the old slots and
  // the load's per-block counts must not mix the two.
  logic [SeqW-1:0] front_seq_q;
  logic front_wait;
  pass_state_t front_pass;
  logic front_render;
  logic front_loads;
  logic front_go;
  logic prep_room;
  logic [SLOT_W-1:0] front_slot;
  logic front_buffer;
  slot_layout_t front_layout;
  logic front_change;
  slot_layout_t [NUM_TILE_BUFFERS-1:0] front_layout_q;
  logic [NUM_TILE_BUFFERS-1:0] buffer_idle;
  logic [NUM_TILE_SLOTS-1:0] waiting_q;
  logic [NUM_TILE_SLOTS-1:0] front_gen_q;
  logic [NUM_TILE_SLOTS-1:0] owner_gen_q;
  logic walk_start_q;
  tile_cmd_t walk_cmd_q;
  logic walk_gen_q;
  pass_state_t walk_pass;
  logic load_walked;
  logic [NUM_TILE_BUFFERS-1:0] load_busy;
  logic prep_go;
  logic prep_valid;
  logic prep_pop;
  tile_cmd_t prep_cmd;
  logic [NUM_TILE_SLOTS-1:0] free_q;
  logic [NUM_TILE_BUFFERS-1:0][BLOCKS_PER_TILE_MAX-1:0] held;
  logic [NUM_TILE_SLOTS-1:0][BLOCKS_PER_TILE_MAX-1:0] want_q;
  logic [NUM_TILE_SLOTS-1:0][BLOCKS_PER_TILE_MAX-1:0] owner_blocks_q;
  logic [NUM_TILE_SLOTS-1:0] settled;

  assign front_pass   = job_table_i[front.tile.job_slot].pass;
  assign front_render = (front.kind == TCMD_RENDER);
  assign front_loads  = front_render && (load_slots(front, front_pass) != '0);
  assign front_slot   = front.tile.slot;
  assign front_buffer = front_slot[0];
  assign front_layout = tile_layout(front.tile);
  assign front_change = (front_layout != front_layout_q[front_buffer]);

  for (genvar b = 0; b < NUM_TILE_BUFFERS; b++) begin : gen_buffer_idle
    logic [NUM_TILE_SLOTS-1:0] own_slots;
    logic [NUM_TILE_SLOTS-1:0] slots_wanting;
    for (genvar s = 0; s < NUM_TILE_SLOTS; s++) begin : gen_slot
      assign own_slots[s] = (s % NUM_TILE_BUFFERS == b);
      assign slots_wanting[s] = (want_q[s] != '0);
    end
    assign buffer_idle[b] = ((waiting_q | ~free_q | slots_wanting) & own_slots) == '0
        && held[b] == '0 && !load_busy[b];
  end

  assign front_go = front_valid && prep_room
      && (!front_render || (!waiting_q[front_slot] && (!front_change || buffer_idle[front_buffer])))
      && (!front_loads || (load_walked && !walk_start_q && !front_wait));
  assign front_pop = front_go;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_seq_q <= '0;
      waiting_q <= '0;
      front_gen_q <= '0;
      front_layout_q <= '0;
      walk_start_q <= 1'b0;
      walk_gen_q <= 1'b0;
    end else begin
      walk_start_q <= front_go && front_loads;
      if (front_go && front.tile.last_of_job) front_seq_q <= front_seq_q + 1'b1;
      for (int unsigned s = 0; s < NUM_TILE_SLOTS; s++) begin
        if (front_go && front_render && front_slot == SLOT_W'(s)) begin
          waiting_q[s]   <= 1'b1;
          front_gen_q[s] <= !front_gen_q[s];
        end else if (prep_go && prep_cmd.tile.slot == SLOT_W'(s)) begin
          waiting_q[s] <= 1'b0;
        end
      end
      if (front_go && front_render) front_layout_q[front_buffer] <= front_layout;
      if (front_go && front_loads) walk_gen_q <= front_gen_q[front_slot];
    end
  end

  always_ff @(posedge clk_i) begin
    if (front_go && front_loads) walk_cmd_q <= front;
  end

  assign walk_pass = job_table_i[walk_cmd_q.tile.job_slot].pass;

  // Commands wait here, their loads under way, until their slot is free

  // Fill level is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(PrepDepth+1)-1:0] prep_count;
  /* verilator lint_on UNUSEDSIGNAL */

  dm_fifo #(
      .T    (tile_cmd_t),
      .DEPTH(PrepDepth)
  ) u_prep_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (front_go),
      .in_ready_o (prep_room),
      .in_data_i  (front),
      .out_valid_o(prep_valid),
      .out_ready_i(prep_pop),
      .out_data_o (prep_cmd),
      .count_o    (prep_count)
  );

  typedef enum logic [1:0] {
    PREP_IDLE,
    PREP_LOADED,
    PREP_HAND
  } prep_e;

  prep_e prep_q;
  tile_cmd_t cmd;
  pass_state_t cmd_pass;
  logic load_idle;
  logic [NUM_TILE_BUFFERS-1:0][BLOCKS_PER_TILE_MAX-1:0] load_owed;
  logic store_queue_ready;
  logic store_queue_push;
  logic [SLOT_W-1:0] cmd_slot;
  logic cmd_buffer;
  slot_layout_t cmd_layout;
  logic [BLOCKS_PER_TILE_MAX-1:0] cmd_blocks;
  logic [BLOCKS_PER_TILE_MAX-1:0] cmd_held;
  logic [NUM_TILE_BUFFERS-1:0][BLOCKS_PER_TILE_MAX-1:0] block_gen_q;

  assign cmd = prep_cmd;
  assign cmd_pass = job_table_i[cmd.tile.job_slot].pass;
  assign cmd_slot = cmd.tile.slot;
  assign cmd_buffer = cmd_slot[0];
  assign cmd_layout = tile_layout(cmd.tile);
  assign cmd_blocks = slot_blocks(cmd_layout, cmd_slot);
  assign cmd_held = held[cmd_buffer] & cmd_blocks;

  // A render is handed its slot once the slot has been freed since its previous tile. The free
  // flag is registered, which costs a clock only on a path that the tiles in the other slots
  // cover. In the layout of the buffer's last hand-out, the slot's blocks are those of its
  // previous tile, and the blocks still held are cleared as the store releases them. A render of
  // another layout has waited in the load stage until its buffer was read out and free, so it
  // is cleared whole.
  assign prep_go = (prep_q == PREP_IDLE) && prep_valid && (cmd.kind == TCMD_RENDER)
      && free_q[cmd_slot];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prep_q <= PREP_IDLE;
      free_q <= '1;
      owner_gen_q <= '1;
      owner_blocks_q <= '0;
      block_gen_q <= '1;
      clear_set_valid_o <= 1'b0;
      tile_loaded_o <= '0;
    end else begin
      clear_set_valid_o <= 1'b0;
      tile_loaded_o <= '0;

      for (int unsigned s = 0; s < NUM_TILE_SLOTS; s++) begin
        if (prep_go && cmd_slot == SLOT_W'(s)) free_q[s] <= 1'b0;
        else if (slot_free_o[s]) free_q[s] <= 1'b1;
      end
      if (prep_go) begin
        owner_gen_q[cmd_slot] <= !owner_gen_q[cmd_slot];
        owner_blocks_q[cmd_slot] <= cmd_blocks;
        for (int unsigned k = 0; k < BLOCKS_PER_TILE_MAX; k++) begin
          if (cmd_blocks[k]) block_gen_q[cmd_buffer][k] <= !owner_gen_q[cmd_slot];
        end
      end

      unique case (prep_q)
        PREP_IDLE: begin
          if (prep_go) begin
            clear_set_valid_o <= 1'b1;
            prep_q <= PREP_LOADED;
          end else if (prep_valid && cmd.kind != TCMD_RENDER) begin
            prep_q <= PREP_HAND;
          end
        end
        // The tile is reported before its command joins the store queue, which may still hold
        // the store of the slot's previous tile. Its groups wait block by block for the load.
        PREP_LOADED: begin
          tile_loaded_o[cmd_slot] <= 1'b1;
          prep_q <= PREP_HAND;
        end
        PREP_HAND: begin
          if (store_queue_ready) prep_q <= PREP_IDLE;
        end
        default: prep_q <= PREP_IDLE;
      endcase
    end
  end

  assign store_queue_push = (prep_q == PREP_HAND) && store_queue_ready;
  assign prep_pop = store_queue_push;

  // Clear values and the attachments that start cleared. The tile buffer keeps a clear value per
  // colour part, the top three bits of a word address, which are {layer[1:0], bit 5}. Bit 5 is
  // layer bit 2 only in a deep layout. Elsewhere it is a quad or slot bit or zero, so parts 2l
  // and 2l + 1 both hold layer l.
  always_ff @(posedge clk_i) begin
    if (prep_go) begin
      clear_set_slot_o <= cmd_slot;
      clear_set_o.layout <= cmd_layout;
      clear_set_o.later_blocks <= cmd_held;
      for (int unsigned t = 0; t < MAX_TARGETS; t++) begin
        clear_set_mask_o[t]   <= cmd_pass.target[t].enable && !loads_target(cmd, cmd_pass, t);
        clear_set_o.color[t]  <= cmd_pass.target[t].clear_color;
        clear_set_o.format[t] <= cmd_pass.target[t].format;
      end
      for (int unsigned part = 0; part < TB_CLEAR_PARTS; part++) begin
        int unsigned layer;
        int unsigned base;
        logic [TARGET_IDX_W-1:0] owner;
        layer = part >> 1;
        if (cmd_layout.deep) layer = layer | ((part & 1) << 2);
        owner = TARGET_IDX_W'(layer);
        base  = 0;
        if (cmd.tile.msaa4) begin
          for (int unsigned t = 0; t < MAX_TARGETS; t++) begin
            if (layer >= base) owner = TARGET_IDX_W'(t);
            base += (cmd_pass.target[t].format == FMT_RGBA16F) ? 2 : 1;
          end
        end else begin
          base = MAX_TARGETS;
        end
        clear_set_o.part_used[part]   <= (layer < base);
        clear_set_o.part_target[part] <= owner;
      end
      clear_set_mask_o[MAX_TARGETS] <= !loads_depth(cmd, cmd_pass);
      clear_set_o.depth <= cmd_pass.depth.clear_depth;
      clear_set_o.stencil <= cmd_pass.depth.clear_stencil;
    end
  end

  // Blocks still held when their tile was cleared are marked once the store releases them, one
  // slot per clock and never in the clock of a clear
  logic [NUM_TILE_SLOTS-1:0][BLOCKS_PER_TILE_MAX-1:0] markable;
  logic mark_any;
  logic [SLOT_W-1:0] mark_slot;

  for (genvar s = 0; s < NUM_TILE_SLOTS; s++) begin : gen_markable
    assign markable[s] = want_q[s] & ~held[s%NUM_TILE_BUFFERS];
  end

  always_comb begin
    mark_any  = 1'b0;
    mark_slot = '0;
    for (int signed s = NUM_TILE_SLOTS - 1; s >= 0; s--) begin
      if (markable[s] != '0) begin
        mark_any  = 1'b1;
        mark_slot = SLOT_W'(s);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      want_q <= '0;
      clear_mark_valid_o <= 1'b0;
      clear_mark_slot_o <= '0;
      clear_mark_blocks_o <= '0;
    end else begin
      clear_mark_valid_o <= 1'b0;
      if (prep_go) begin
        want_q[cmd_slot] <= cmd_held;
      end else if (mark_any) begin
        clear_mark_valid_o  <= 1'b1;
        clear_mark_slot_o   <= mark_slot;
        clear_mark_blocks_o <= markable[mark_slot];
        want_q[mark_slot]   <= want_q[mark_slot] & ~markable[mark_slot];
      end
    end
  end

  // A block is prepared once it is read out and marked, and ready for the rasterizer once its
  // load has landed as well
  logic [NUM_TILE_BUFFERS-1:0][BLOCKS_PER_TILE_MAX-1:0] prepared;
  logic [NUM_TILE_BUFFERS-1:0][BLOCKS_PER_TILE_MAX-1:0] wanted;
  logic [NUM_TILE_BUFFERS-1:0][BLOCKS_PER_TILE_MAX-1:0] marking;

  always_comb begin
    wanted  = '0;
    marking = '0;
    for (int unsigned s = 0; s < NUM_TILE_SLOTS; s++) begin
      wanted[s%NUM_TILE_BUFFERS] = wanted[s%NUM_TILE_BUFFERS] | want_q[s];
    end
    if (clear_mark_valid_o) marking[clear_mark_slot_o[0]] = clear_mark_blocks_o;
  end

  for (genvar b = 0; b < NUM_TILE_BUFFERS; b++) begin : gen_block_ready
    assign prepared[b] = ~(held[b] | wanted[b] | marking[b]);
    assign block_ready_o[b] = prepared[b] & ~load_owed[b];
  end

  // A slot's tile is settled, and may hand the slot on at its marker, once its clear has marked
  // every block and its loads have landed. The load's counts follow the owner's generation, so
  // they must be zero before the next tile takes the slot.
  for (genvar s = 0; s < NUM_TILE_SLOTS; s++) begin : gen_settled
    assign settled[s] = !free_q[s] && want_q[s] == '0
        && !(clear_mark_valid_o && clear_mark_slot_o == SLOT_W'(s))
        && (load_owed[s%NUM_TILE_BUFFERS] & owner_blocks_q[s]) == '0;
  end

  // Loads
  logic stream_free;
  logic stream_issue;
  logic [MEM_TAG_W-1:0] stream_tag;
  logic [LINE_ADDR_W-1:0] stream_read_line;

  dm_resolve_load u_load (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (walk_start_q),
      .slots_i       (load_slots(walk_cmd_q, walk_pass)),
      .tile_i        (walk_cmd_q.tile),
      .pass_i        (walk_pass),
      .gen_i         (walk_gen_q),
      .walked_o      (load_walked),
      .idle_o        (load_idle),
      .owner_gen_i   (owner_gen_q),
      .block_gen_i   (block_gen_q),
      .prepared_i    (prepared),
      .loading_o     (load_busy),
      .owed_o        (load_owed),
      .cwr_valid_o   (cwr_valid_o),
      .cwr_gnt_i     (cwr_gnt_i),
      .cwr_o         (cwr_o),
      .dwr_valid_o   (dwr_valid_o),
      .dwr_gnt_i     (dwr_gnt_i),
      .dwr_o         (dwr_o),
      .stream_free_o (stream_free),
      .stream_issue_i(stream_issue),
      .stream_tag_i  (stream_tag),
      .stream_line_i (stream_read_line),
      .rd_req_valid_o(rd_req_valid_o),
      .rd_req_ready_i(rd_req_ready_i),
      .rd_req_o      (rd_req_o),
      .rd_rsp_valid_i(rd_rsp_valid_i),
      .rd_rsp_i      (rd_rsp_i)
  );

  // The rasterizer's wait is registered before it steers the store's choice of pair
  logic gate_wait_q;
  logic gate_buffer_q;
  logic [BLOCK_IN_TILE_W-2:0] gate_pair_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gate_wait_q   <= 1'b0;
      gate_buffer_q <= 1'b0;
      gate_pair_q   <= '0;
    end else begin
      gate_wait_q   <= gate_wait_i;
      gate_buffer_q <= gate_buffer_i;
      gate_pair_q   <= gate_pair_i;
    end
  end

  // Store sequencing
  logic store_busy;
  logic store_line_valid;
  logic store_line_ready;
  line_t store_line;
  logic store_lines_busy;
  logic reader_idle;
  logic line_done;
  logic writes_done;
  logic [MEM_TAG_W-1:0] oldest_tag;
  tile_key_t store_head_key;
  logic store_head_slot;
  logic [SeqW-1:0] store_head_seq;
  logic store_wait;
  logic store_done;

  dm_resolve_store #(
      .SEQ_W(SeqW),
      .DEPTH(StoreDepth)
  ) u_store (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cmd_valid_i        (store_queue_push),
      .cmd_ready_o        (store_queue_ready),
      .cmd_i              (cmd),
      .job_table_i        (job_table_i),
      .block_busy_i       (block_busy_i),
      .tile_issued_i      (tile_issued_i),
      .settled_i          (settled),
      .owner_blocks_i     (owner_blocks_q),
      .tile_issued_clear_o(tile_issued_clear_o),
      .slot_free_o        (slot_free_o),
      .head_key_o         (store_head_key),
      .head_slot_o        (store_head_slot),
      .head_seq_o         (store_head_seq),
      .head_wait_i        (store_wait),
      .done_o             (store_done),
      .line_valid_o       (store_line_valid),
      .line_ready_i       (store_line_ready),
      .line_o             (store_line),
      .lines_busy_o       (store_lines_busy),
      .reader_idle_i      (reader_idle),
      .line_done_i        (line_done),
      .held_o             (held),
      .wait_valid_i       (gate_wait_q),
      .wait_buffer_i      (gate_buffer_q),
      .wait_pair_i        (gate_pair_q),
      .busy_o             (store_busy)
  );

  // Store reads, clear lines and writes
  logic stream_push;
  logic stream_room;
  logic stream_idle;
  logic stream_write_valid;
  logic stream_write_ready;
  mem_wr_req_t stream_write;
  logic [HALF_LANES-1:0] stream_half_valid;
  logic [HALF_LANES-1:0][3:0][COLOR_W-1:0] stream_half_samples;
  logic [1:0] stream_half_part;
  half_tag_t half_out;
  logic [HALF_LANES-1:0][COLOR_W-1:0] half_result;
  logic half_stream_busy;

  dm_resolve_read u_read (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .line_valid_i         (store_line_valid),
      .line_ready_o         (store_line_ready),
      .line_i               (store_line),
      .lines_busy_i         (store_lines_busy),
      .crd_valid_o          (crd_valid_o),
      .crd_gnt_i            (crd_gnt_i),
      .crd_o                (crd_o),
      .crd_data_i           (crd_data_i),
      .drd_valid_o          (drd_valid_o),
      .drd_gnt_i            (drd_gnt_i),
      .drd_o                (drd_o),
      .drd_data_i           (drd_data_i),
      .stream_push_o        (stream_push),
      .stream_room_i        (stream_room),
      .stream_idle_i        (stream_idle),
      .stream_write_valid_i (stream_write_valid),
      .stream_write_ready_o (stream_write_ready),
      .stream_write_i       (stream_write),
      .stream_half_valid_i  (stream_half_valid),
      .stream_half_samples_i(stream_half_samples),
      .stream_half_part_i   (stream_half_part),
      .half_out_o           (half_out),
      .half_result_o        (half_result),
      .half_stream_busy_o   (half_stream_busy),
      .wr_req_valid_o       (wr_req_valid_o),
      .wr_req_ready_i       (wr_req_ready_i),
      .wr_req_o             (wr_req_o),
      .wr_rsp_valid_i       (wr_rsp_valid_i),
      .wr_rsp_i             (wr_rsp_i),
      .oldest_tag_i         (oldest_tag),
      .idle_o               (reader_idle),
      .line_done_o          (line_done),
      .writes_done_o        (writes_done)
  );

  // Streamed resolves of empty tiles
  dm_resolve_stream u_stream (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .push_i        (stream_push),
      .line_i        (store_line),
      .room_o        (stream_room),
      .idle_o        (stream_idle),
      .read_free_i   (stream_free),
      .issue_o       (stream_issue),
      .tag_o         (stream_tag),
      .read_line_o   (stream_read_line),
      .rd_rsp_valid_i(rd_rsp_valid_i),
      .rd_rsp_i      (rd_rsp_i),
      .write_valid_o (stream_write_valid),
      .write_ready_i (stream_write_ready),
      .write_o       (stream_write),
      .half_valid_o  (stream_half_valid),
      .half_samples_o(stream_half_samples),
      .half_part_o   (stream_half_part),
      .half_out_i    (half_out),
      .half_result_i (half_result),
      .half_busy_i   (half_stream_busy)
  );

  // Order of loads and stores across jobs. A write enters the reader's queue as a completed
  // stored line, as a clear line in the clock it is taken, or as a streamed resolve.
  logic write_push;
  logic order_busy;
  tile_key_t [1:0] query_key;
  logic [1:0][SeqW-1:0] query_seq;
  logic [1:0] query_first;
  logic [1:0] query_wait;

  assign write_push = line_done
      || (store_line_valid && store_line_ready && store_line.kind == LINE_CLEAR)
      || (stream_write_valid && stream_write_ready);

  assign query_key[0] = '{tx: front.tile.tx, ty: front.tile.ty};
  assign query_seq[0] = front_seq_q;
  assign query_first[0] = job_table_i[front.tile.job_slot].first_of_pass;
  assign query_key[1] = store_head_key;
  assign query_seq[1] = store_head_seq;
  assign query_first[1] = job_table_i[store_head_slot].first_of_pass;
  assign front_wait = query_wait[0];
  assign store_wait = query_wait[1];

  dm_resolve_order #(
      .SEQ_W  (SeqW),
      .QUERIES(2)
  ) u_order (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_i          (tcmd_valid_i && tcmd_ready_o),
      .alloc_key_i      ('{tx: tcmd_i.tile.tx, ty: tcmd_i.tile.ty}),
      .alloc_slot_i     (tcmd_i.tile.job_slot),
      .alloc_last_i     (tcmd_i.tile.last_of_job),
      .room_o           (order_room),
      .query_key_i      (query_key),
      .query_seq_i      (query_seq),
      .query_first_i    (query_first),
      .query_wait_o     (query_wait),
      .done_i           (store_done),
      .push_i           (write_push),
      .issue_i          (wr_req_valid_o && wr_req_ready_i),
      .issue_tag_i      (wr_req_o.tag),
      .ack_i            (wr_rsp_valid_i),
      .ack_tag_i        (wr_rsp_i.tag),
      .oldest_tag_o     (oldest_tag),
      .job_stored_o     (job_stored_o),
      .job_stored_slot_o(job_stored_slot_o),
      .busy_o           (order_busy)
  );

  assign busy_o = front_valid || prep_valid || walk_start_q || (prep_q != PREP_IDLE) || store_busy
      || !load_idle || !reader_idle
      || !writes_done || (want_q != '0) || clear_mark_valid_o || (load_owed != '0) || order_busy;

  // Checks
  `DM_ASSERT_NEVER(a_clear_and_mark, clear_set_valid_o && clear_mark_valid_o)
  `DM_ASSERT_NEVER(a_clear_over_wants, prep_go && want_q[cmd_slot] != '0)
  `DM_ASSERT_NEVER(a_clear_over_mark,
                   prep_go && clear_mark_valid_o && clear_mark_slot_o == cmd_slot)
  `DM_ASSERT_IMPL(a_slot_in_layout, prep_go, cmd_slot <= last_slot(cmd_layout))
  for (genvar s = 0; s < NUM_TILE_SLOTS; s++) begin : gen_slot_checks
    `DM_ASSERT_IMPL(a_free_marked, slot_free_o[s], want_q[s] == '0)
    `DM_ASSERT_NEVER(a_free_while_free, slot_free_o[s] && free_q[s])
    `DM_ASSERT_IMPL(a_hand_waiting, prep_go && cmd_slot == SLOT_W'(s), waiting_q[s])
    `DM_ASSERT_IMPL(a_want_apart, prep_go && cmd_slot != SLOT_W'(s) && cmd_buffer == 1'(s % 2),
                    (want_q[s] & cmd_blocks) == '0)
  end
  `DM_ASSERT_KNOWN(a_ctrl_known, {tcmd_valid_i, rd_rsp_valid_i, wr_rsp_valid_i})
  `DM_ASSERT_NEVER(a_one_push, line_done
                   && ((store_line_valid && store_line_ready && store_line.kind == LINE_CLEAR)
                       || (stream_write_valid && stream_write_ready)))
  `DM_ASSERT_NEVER(
      a_layers_fit_tile,
      prep_q == PREP_IDLE && prep_valid && cmd.kind == TCMD_RENDER && cmd.tile.msaa4 && layers_used(
      cmd_pass) > ((cmd.tile.tile_size == TILE_32X32) ? 4 : TB_CLEAR_PARTS))

`ifndef SYNTHESIS
  // A render of another layout than its buffer's last hand-out finds the buffer read out and
  // every slot of it free
  slot_layout_t [NUM_TILE_BUFFERS-1:0] hand_layout_q;
  logic [NUM_TILE_BUFFERS-1:0] buffer_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) hand_layout_q <= '0;
    else if (prep_go) hand_layout_q[cmd_buffer] <= cmd_layout;
  end

  for (genvar b = 0; b < NUM_TILE_BUFFERS; b++) begin : gen_buffer_free
    logic [NUM_TILE_SLOTS-1:0] own_slots;
    for (genvar s = 0; s < NUM_TILE_SLOTS; s++) begin : gen_slot
      assign own_slots[s] = (s % NUM_TILE_BUFFERS == b);
    end
    assign buffer_free[b] = ((~free_q & own_slots) == '0) && held[b] == '0;
  end

  `DM_ASSERT_IMPL(a_change_read_out, prep_go && cmd_layout != hand_layout_q[cmd_buffer],
                  buffer_free[cmd_buffer] && cmd_held == '0)
`endif

endmodule
