// Resolve: tile loads and fast clears before rendering, block-pair stores after it, and the
// clear stores of empty tiles.
//
// Commands pass a prepare stage, which clears and loads the tile buffer and reports the tile
// loaded, and then a store stage, which waits for the tile's last group and stores each pair of
// blocks once both have drained. Both stages cut their work into 64-byte surface lines. A job's
// loads and stores start only after every store of the earlier jobs has been acknowledged, and
// a job is reported stored once its last command is done and its writes are acknowledged.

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
    input  logic      [NUM_TILE_BUFFERS-1:0]                          tile_issued_i,
    output logic      [NUM_TILE_BUFFERS-1:0]                          tile_issued_clear_o,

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
    output logic                      clear_set_valid_o,
    output logic                      clear_set_buffer_o,
    output logic      [MAX_TARGETS:0] clear_set_mask_o,
    output tb_clear_t                 clear_set_o,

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
    output logic [NUM_TILE_BUFFERS-1:0] tile_loaded_o,
    output logic [NUM_TILE_BUFFERS-1:0] buffer_free_o,
    output logic                        job_stored_o,
    output logic                        job_stored_slot_o,
    output logic                        busy_o
);

  localparam int unsigned LoadTags = 128;
  localparam int unsigned LoadTagW = $clog2(LoadTags);
  localparam int unsigned WriteDepth = 6;
  localparam int unsigned WriteCountW = $clog2(WriteDepth + 1);
  localparam int unsigned MaxWrites = 128;
  localparam int unsigned SeqW = 2;

  // ---------------------------------------------------------------------------------------------
  // Attachment selection
  // ---------------------------------------------------------------------------------------------

  // The helpers below take whole commands, passes and line descriptors and read a few fields
  /* verilator lint_off UNUSEDSIGNAL */

  function automatic logic loads_target(tile_cmd_t cmd, pass_state_t pass, int unsigned t);
    return pass.target[t].enable && (cmd.touched || pass.target[t].load_op == LOAD_LOAD);
  endfunction

  function automatic logic loads_depth(tile_cmd_t cmd, pass_state_t pass);
    return pass.depth.enable && (cmd.touched || pass.depth.load_op == LOAD_LOAD);
  endfunction

  function automatic logic [SLOTS-1:0] load_slots(tile_cmd_t cmd, pass_state_t pass);
    logic [SLOTS-1:0] slots;
    slots = '0;
    for (int unsigned t = 0; t < MAX_TARGETS; t++) slots[2*t] = loads_target(cmd, pass, t);
    slots[DEPTH_SLOT] = loads_depth(cmd, pass);
    return slots;
  endfunction

  // Surfaces that the store operations name in the last render
  function automatic logic [SLOTS-1:0] stored_slots(pass_state_t pass, logic partial);
    logic [SLOTS-1:0] slots;
    slots = '0;
    for (int unsigned t = 0; t < MAX_TARGETS; t++) begin
      if (pass.target[t].enable) begin
        if (partial) begin
          slots[2*t] = 1'b1;
        end else if (!pass.msaa4) begin
          slots[2*t] = (pass.target[t].store_op != STORE_NONE);
        end else begin
          slots[2*t] = (pass.target[t].store_op == STORE_SAMPLES)
              || (pass.target[t].store_op == STORE_BOTH);
          slots[2*t+1] = (pass.target[t].store_op == STORE_RESOLVE)
              || (pass.target[t].store_op == STORE_BOTH);
        end
      end
    end
    slots[DEPTH_SLOT] = pass.depth.enable && (partial || pass.depth.store_op == DEPTH_STORE_STORE);
    return slots;
  endfunction

  // An empty untouched tile of the last render stores the clear value of each cleared attachment
  function automatic logic [SLOTS-1:0] empty_slots(tile_cmd_t cmd, pass_state_t pass,
                                                   logic partial);
    logic [SLOTS-1:0] slots;
    slots = stored_slots(pass, partial);
    if (partial || cmd.touched) return '0;
    for (int unsigned t = 0; t < MAX_TARGETS; t++) begin
      if (pass.target[t].load_op != LOAD_CLEAR) begin
        slots[2*t]   = 1'b0;
        slots[2*t+1] = 1'b0;
      end
    end
    if (pass.depth.load_op != LOAD_CLEAR) slots[DEPTH_SLOT] = 1'b0;
    return slots;
  endfunction

  // An empty tile of a 4x last render resolves, from memory to memory, each target with a resolve
  // store whose samples memory holds: the tile was stored whole by a partial render, or the
  // target loads
  function automatic logic [SLOTS-1:0] stream_slots(tile_cmd_t cmd, pass_state_t pass,
                                                    logic partial);
    logic [SLOTS-1:0] slots;
    slots = '0;
    if (partial || !pass.msaa4) return slots;
    for (int unsigned t = 0; t < MAX_TARGETS; t++) begin
      slots[2*t+1] = pass.target[t].enable
          && (pass.target[t].store_op == STORE_RESOLVE || pass.target[t].store_op == STORE_BOTH)
          && (cmd.touched || pass.target[t].load_op == LOAD_LOAD);
    end
    return slots;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Colour layers of a 4x pass, up to the last enabled target
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned layers_used(pass_state_t pass);
    int unsigned base;
    int unsigned used;
    base = 0;
    used = 0;
    for (int unsigned t = 0; t < MAX_TARGETS; t++) begin
      base += (pass.target[t].format == FMT_RGBA16F) ? 2 : 1;
      if (pass.target[t].enable) used = base;
    end
    return used;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------------------------
  // Command queue and prepare stage
  // ---------------------------------------------------------------------------------------------

  logic cmd_valid;
  logic cmd_pop;
  tile_cmd_t cmd;

  // Fill levels are not needed, and responses carry nothing the resolve unit acts on: errors
  // are recorded by the memory switch and store acknowledgements are only counted
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] cmd_count;
  logic [LoadTagW-1:0] done_count;
  logic [1:0] store_count;
  logic [WriteCountW-1:0] write_count;
  logic unused_responses;
  assign unused_responses = ^{rd_rsp_i.resp, wr_rsp_i, cmd_count, done_count, store_count,
                              write_count};
  /* verilator lint_on UNUSEDSIGNAL */

  dm_fifo #(
      .T    (tile_cmd_t),
      .DEPTH(2)
  ) u_cmd_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (tcmd_valid_i),
      .in_ready_o (tcmd_ready_o),
      .in_data_i  (tcmd_i),
      .out_valid_o(cmd_valid),
      .out_ready_i(cmd_pop),
      .out_data_o (cmd),
      .count_o    (cmd_count)
  );

  typedef enum logic [2:0] {
    PREP_IDLE,
    PREP_ORDER,
    PREP_LOAD,
    PREP_DRAIN,
    PREP_HAND
  } prep_e;

  prep_e prep_q;
  logic [SeqW-1:0] load_seq_q;
  logic [SeqW-1:0] stored_seq_q;
  pass_state_t cmd_pass;
  logic load_lines_busy;
  logic load_line_valid;
  logic load_idle;
  logic load_start;
  logic store_queue_ready;
  logic store_queue_push;

  assign cmd_pass = job_table_i[cmd.tile.job_slot].pass;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prep_q <= PREP_IDLE;
      load_seq_q <= '0;
      clear_set_valid_o <= 1'b0;
      tile_loaded_o <= '0;
    end else begin
      clear_set_valid_o <= 1'b0;
      tile_loaded_o <= '0;
      unique case (prep_q)
        PREP_IDLE: begin
          if (cmd_valid) begin
            if (cmd.kind == TCMD_RENDER) begin
              clear_set_valid_o <= 1'b1;
              prep_q <= PREP_ORDER;
            end else begin
              prep_q <= PREP_HAND;
            end
          end
        end
        PREP_ORDER: begin
          if (load_slots(cmd, cmd_pass) == '0) prep_q <= PREP_HAND;
          else if (load_seq_q == stored_seq_q) prep_q <= PREP_LOAD;
        end
        PREP_LOAD: prep_q <= PREP_DRAIN;
        PREP_DRAIN: begin
          if (!load_lines_busy && !load_line_valid && load_idle) prep_q <= PREP_HAND;
        end
        PREP_HAND: begin
          if (store_queue_ready) begin
            if (cmd.kind == TCMD_RENDER) tile_loaded_o[cmd.tile.buffer] <= 1'b1;
            if (cmd.tile.last_of_job) load_seq_q <= load_seq_q + 1'b1;
            prep_q <= PREP_IDLE;
          end
        end
        default:   prep_q <= PREP_IDLE;
      endcase
    end
  end

  assign load_start = (prep_q == PREP_LOAD);
  assign store_queue_push = (prep_q == PREP_HAND) && store_queue_ready;
  assign cmd_pop = store_queue_push;

  // Clear values and the attachments that start cleared. The tile buffer keeps a clear value per
  // colour slot, the top three bits of a word address, which are {layer[1:0], layer[2]} in tiles
  // up to 32x16. A 32x32 tile has quad bit 5 in place of layer bit 2, so its slots 2l and 2l + 1
  // both hold layer l.
  always_ff @(posedge clk_i) begin
    if (prep_q == PREP_IDLE && cmd_valid && cmd.kind == TCMD_RENDER) begin
      clear_set_buffer_o <= cmd.tile.buffer;
      for (int unsigned t = 0; t < MAX_TARGETS; t++) begin
        clear_set_mask_o[t] <= cmd_pass.target[t].enable && !loads_target(cmd, cmd_pass, t);
        clear_set_o.color[t] <= cmd_pass.target[t].clear_color;
        clear_set_o.format[t] <= cmd_pass.target[t].format;
      end
      for (int unsigned slot = 0; slot < TB_CLEAR_SLOTS; slot++) begin
        int unsigned layer;
        int unsigned base;
        logic [TARGET_IDX_W-1:0] owner;
        layer = slot >> 1;
        if (cmd.tile.tile_size != TILE_32X32) layer = layer | ((slot & 1) << 2);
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
        clear_set_o.slot_used[slot] <= (layer < base);
        clear_set_o.slot_target[slot] <= owner;
      end
      clear_set_mask_o[MAX_TARGETS] <= !loads_depth(cmd, cmd_pass);
      clear_set_o.depth <= cmd_pass.depth.clear_depth;
      clear_set_o.stencil <= cmd_pass.depth.clear_stencil;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Loads: lines are read with tags, land in a line RAM and are scattered into the buffer
  // ---------------------------------------------------------------------------------------------

  logic  load_line_ready;
  line_t load_line;

  dm_resolve_lines #(
      .ROW_PAIRS(1'b1)
  ) u_load_lines (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (load_start),
      .kind_i      (LINE_LOAD),
      .slots_i     (load_slots(cmd, cmd_pass)),
      .x_i         (PIX_W'(32'(cmd.tile.tx) * tile_width(cmd.tile.tile_size))),
      .y_i         (PIX_W'(32'(cmd.tile.ty) * tile_height(cmd.tile.tile_size))),
      .width_i     (PIX_W'(tile_width(cmd.tile.tile_size))),
      .height_i    (PIX_W'(tile_height(cmd.tile.tile_size))),
      .tile_i      (cmd.tile),
      .pass_i      (cmd_pass),
      .line_valid_o(load_line_valid),
      .line_ready_i(load_line_ready),
      .line_o      (load_line),
      .busy_o      (load_lines_busy)
  );

  // Consecutive load lines share a pair of tags, {pair, 0} and {pair, 1}, and a pair is scattered
  // once both its lines are in. The walker sends the row below a quad's top row right after it,
  // so the two rows of a quad meet whatever order memory returns them in. A walk that ends on
  // the first line of a pair closes that pair alone.
  localparam int unsigned Pairs = LoadTags / 2;
  localparam int unsigned PairW = LoadTagW - 1;
  localparam int unsigned ScatterSteps = 4;

  typedef struct packed {
    logic [2:0] steps;
    logic depth;
    logic buffer;
    logic [LINE_LANES-1:0] owned;
    logic [LINE_LANES-1:0][1:0] step;
    logic [LINE_LANES-1:0][1:0] bank;
    logic [LINE_LANES-1:0][3:0] word_lane;
    logic [ScatterSteps-1:0][TB_BANKS-1:0] step_banks;
    logic [ScatterSteps-1:0][TB_BANKS-1:0][TB_COLOR_ADDR_W-1:0] step_addr;
  } scatter_map_t;

  logic [Pairs-1:0] pair_busy_q;
  logic [Pairs-1:0] pair_closed_q;
  logic [Pairs-1:0] pair_second_q;
  logic [Pairs-1:0][1:0] pair_arrived_q;
  logic [LoadTags-1:0] tag_half_q;
  logic open_q;
  logic [PairW-1:0] open_pair_q;
  logic [PairW-1:0] free_pair;
  logic pair_free_any;
  logic tag_alloc;
  logic [LoadTagW-1:0] alloc_tag;
  logic end_close;
  logic pair_release;
  logic [PairW-1:0] release_pair;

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

  // Loads take the read port first; streamed resolves use the cycles they leave
  logic stream_issue;
  logic [MEM_TAG_W-1:0] stream_tag;
  logic [LINE_ADDR_W-1:0] stream_read_line;
  logic [LoadTagW-1:0] rsp_tag;
  logic [PairW-1:0] rsp_pair;
  logic load_rsp;
  logic stream_rsp;
  logic line_in;

  // Tags from LoadTags up belong to streamed resolves
  assign rsp_tag = LoadTagW'(rd_rsp_i.tag);
  assign rsp_pair = rsp_tag[LoadTagW-1:1];
  assign stream_rsp = rd_rsp_valid_i && rd_rsp_i.tag[LoadTagW];
  assign load_rsp = rd_rsp_valid_i && !rd_rsp_i.tag[LoadTagW];
  assign line_in = load_rsp && rd_rsp_i.last;

  assign load_line_ready = (open_q || pair_free_any) && (!rd_req_valid_o || rd_req_ready_i);
  assign tag_alloc = load_line_valid && load_line_ready;
  assign alloc_tag = open_q ? {open_pair_q, 1'b1} : {free_pair, 1'b0};

  // The end of a walk closes an open pair in a clock without a completed line, so that at most
  // one pair completes per clock
  assign end_close = open_q && !load_lines_busy && !load_line_valid && !line_in;

  logic pair_done;
  logic [PairW:0] pair_done_entry;

  always_comb begin
    pair_done = 1'b0;
    pair_done_entry = {rsp_pair, pair_second_q[rsp_pair]};
    if (line_in) begin
      pair_done = pair_closed_q[rsp_pair]
          && (pair_arrived_q[rsp_pair] == 2'(pair_second_q[rsp_pair]));
    end else if (end_close) begin
      pair_done = (pair_arrived_q[open_pair_q] == 2'd1);
      pair_done_entry = {open_pair_q, 1'b0};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_req_valid_o <= 1'b0;
      pair_busy_q <= '0;
      pair_closed_q <= '0;
      pair_second_q <= '0;
      pair_arrived_q <= '0;
      tag_half_q <= '0;
      open_q <= 1'b0;
      open_pair_q <= '0;
    end else begin
      if (tag_alloc || stream_issue) rd_req_valid_o <= 1'b1;
      else if (rd_req_ready_i) rd_req_valid_o <= 1'b0;

      if (tag_alloc && open_q) begin
        pair_second_q[open_pair_q] <= 1'b1;
        pair_closed_q[open_pair_q] <= 1'b1;
        open_q <= 1'b0;
      end else if (tag_alloc) begin
        pair_busy_q[free_pair] <= 1'b1;
        pair_closed_q[free_pair] <= 1'b0;
        pair_second_q[free_pair] <= 1'b0;
        pair_arrived_q[free_pair] <= '0;
        open_q <= 1'b1;
        open_pair_q <= free_pair;
      end
      if (end_close) begin
        pair_closed_q[open_pair_q] <= 1'b1;
        open_q <= 1'b0;
      end
      if (line_in) pair_arrived_q[rsp_pair] <= pair_arrived_q[rsp_pair] + 1'b1;
      if (pair_release) pair_busy_q[release_pair] <= 1'b0;
      if (load_rsp) tag_half_q[rsp_tag] <= !rd_rsp_i.last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tag_alloc) begin
      rd_req_o.line <= load_line.line;
      rd_req_o.tag  <= MEM_TAG_W'(alloc_tag);
    end else if (stream_issue) begin
      rd_req_o.line <= stream_read_line;
      rd_req_o.tag  <= stream_tag;
    end
  end

  // Descriptors and data of the lines in flight, one RAM of each for either line of a pair. A
  // line is complete with its last beat.
  logic scatter_read;
  logic done_valid;
  logic done_ready;
  logic [PairW:0] done_entry;
  line_t [1:0] tag_line;
  logic [1:0][LINE_W-1:0] line_ram_data;

  for (genvar h = 0; h < 2; h++) begin : gen_pair_half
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
        .rd_en_i     (scatter_read),
        .rd_addr_i   (done_entry[PairW:1]),
        .rd_data_o   (tag_line[h])
    );

    dm_ram_1r1w #(
        .DEPTH(Pairs),
        .WIDTH(LINE_W),
        .LANE (AXI_DATA_W)
    ) u_line_ram (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .wr_en_i     (load_rsp && rsp_tag[0] == 1'(h)),
        .wr_addr_i   (rsp_pair),
        .wr_lane_en_i({rd_rsp_i.last, !rd_rsp_i.last}),
        .wr_data_i   ({rd_rsp_i.data, rd_rsp_i.data}),
        .rd_en_i     (scatter_read),
        .rd_addr_i   (done_entry[PairW:1]),
        .rd_data_o   (line_ram_data[h])
    );
  end

  logic done_in_ready;
  dm_fifo_ram #(
      .T    (logic [PairW:0]),
      .DEPTH(Pairs)
  ) u_done_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (pair_done),
      .in_ready_o (done_in_ready),
      .in_data_i  (pair_done_entry),
      .out_valid_o(done_valid),
      .out_ready_i(done_ready),
      .out_data_o (done_entry),
      .count_o    (done_count)
  );

  // Scatter: one step writes the lanes of up to two quads of one layer. A completed pair is read
  // from the line RAMs into a waiting register while the pair before it is still being written.
  // The two rows of a quad are written in the same steps, because the row below sits eight word
  // lanes further on; the lines of any other pair are written one after the other.
  logic read_pending_q;
  logic [PairW:0] read_entry_q;
  logic ahead_valid_q;
  logic [PairW:0] ahead_entry_q;
  line_t [1:0] ahead_line_q;
  logic [1:0][LINE_W-1:0] ahead_data_q;
  logic ahead_merge;
  logic ahead_move;
  logic scatter_valid_q;
  logic scatter_merge_q;
  logic scatter_second_q;
  logic [PairW-1:0] scatter_pair_q;
  scatter_map_t scatter_map_q;
  scatter_map_t scatter_next_map_q;
  scatter_map_t [1:0] ahead_map;
  logic [LINE_W-1:0] scatter_data_q;
  logic [LINE_W-1:0] scatter_next_data_q;
  logic scatter_line_end;
  logic scatter_last;
  logic [3:0] scatter_step_q;
  logic [TB_BANKS-1:0] scatter_done_q;
  logic [3:0] scatter_steps;
  logic [TB_BANKS-1:0] scatter_banks;
  tb_wr_req_t [TB_BANKS-1:0] scatter_wr;
  logic [TB_BANKS-1:0] scatter_gnt;
  logic scatter_step_done;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic pair_below(line_t top, line_t below);
    return !top.half && !top.y[0] && below.surface == top.surface && below.target == top.target
        && below.buffer == top.buffer && below.x == top.x && below.y == top.y + 1'b1;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign ahead_merge  = ahead_entry_q[0] && pair_below(ahead_line_q[0], ahead_line_q[1]);
  assign ahead_move   = ahead_valid_q && (!scatter_valid_q || scatter_last);
  assign done_ready   = !read_pending_q && !ahead_valid_q;
  assign scatter_read = done_valid && done_ready;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned line_steps(line_t line);
    int unsigned pixels;
    int unsigned quads;
    int unsigned layer_log;
    pixels = LINE_BYTES >> pixel_shift(line.surface, line.half);
    quads  = (pixels < 2) ? 1 : pixels >> 1;
    if (line.x[0] && pixels == 2) quads = 2;
    layer_log = ((line.surface == SURF_SAMPLES || line.surface == SURF_RESOLVE) && line.half)
        ? 1 : 0;
    return ((quads + 1) >> 1) << layer_log;
  endfunction

  function automatic logic step_owns(line_t line, source_t src, int unsigned step);
    logic two_layers;
    int unsigned pair;
    int unsigned first;
    int unsigned offset;
    two_layers = (line.surface == SURF_SAMPLES || line.surface == SURF_RESOLVE) && line.half;
    pair = two_layers ? step >> 1 : step;
    first = 32'(line.x) >> 1;
    offset = 32'(src.quad_x) - first;
    return ((offset >> 1) == pair) && (src.layer_step == (two_layers && step[0]));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Where each lane of a waiting line goes, worked out before the line reaches the scatter
  // stage, so that a step only compares its number and selects lanes
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic scatter_map_t scatter_map(line_t line);
    scatter_map_t map;
    map = '0;
    map.steps  = 3'(line_steps(line));
    map.depth  = (line.surface == SURF_DEPTH) || (line.surface == SURF_DEPTH_SAMPLES);
    map.buffer = line.buffer;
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

  assign ahead_map[0] = scatter_map(ahead_line_q[0]);
  assign ahead_map[1] = scatter_map(ahead_line_q[1]);

  assign scatter_steps = 4'(scatter_map_q.steps);
  assign scatter_banks = scatter_map_q.step_banks[scatter_step_q[1:0]];

  // Each word lane has at most one source, so the selects are ORed rather than prioritised
  logic [LINE_LANES-1:0] scatter_hit;

  for (genvar l = 0; l < LINE_LANES; l++) begin : gen_scatter_hit
    assign scatter_hit[l] = scatter_map_q.owned[l]
        && (scatter_map_q.step[l] == scatter_step_q[1:0]);
  end

  always_comb begin
    scatter_wr = '0;
    for (int unsigned k = 0; k < TB_BANKS; k++) begin
      scatter_wr[k].buffer = scatter_map_q.buffer;
      scatter_wr[k].addr = scatter_map_q.step_addr[scatter_step_q[1:0]][k];
      for (int unsigned w = 0; w < TB_LANES; w++) begin
        for (int unsigned l = 0; l < LINE_LANES; l++) begin
          logic here;
          logic below;
          here = scatter_hit[l] && (32'(scatter_map_q.bank[l]) == k);
          below = here && scatter_merge_q && (32'(scatter_map_q.word_lane[l] | 4'd8) == w);
          here = here && (32'(scatter_map_q.word_lane[l]) == w);
          scatter_wr[k].lane_en[w] = scatter_wr[k].lane_en[w] | here | below;
          scatter_wr[k].data[TB_LANE_W*w+:TB_LANE_W] = scatter_wr[k].data[TB_LANE_W*w+:TB_LANE_W]
              | ({TB_LANE_W{here}} & scatter_data_q[TB_LANE_W*l+:TB_LANE_W])
              | ({TB_LANE_W{below}} & scatter_next_data_q[TB_LANE_W*l+:TB_LANE_W]);
        end
      end
    end
  end

  logic scatter_depth;
  assign scatter_depth = scatter_map_q.depth;

  for (genvar k = 0; k < TB_BANKS; k++) begin : gen_scatter_port
    assign cwr_valid_o[k] = scatter_valid_q && !scatter_depth && scatter_banks[k]
        && !scatter_done_q[k];
    assign dwr_valid_o[k] = scatter_valid_q && scatter_depth && scatter_banks[k]
        && !scatter_done_q[k];
    assign cwr_o[k] = scatter_wr[k];
    assign dwr_o[k] = scatter_wr[k];
    assign scatter_gnt[k] = scatter_depth ? dwr_gnt_i[k] : cwr_gnt_i[k];
  end

  assign scatter_step_done = ((scatter_done_q | (scatter_gnt & (cwr_valid_o | dwr_valid_o)))
                              & scatter_banks) == scatter_banks;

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
      read_pending_q <= scatter_read;
      if (read_pending_q) ahead_valid_q <= 1'b1;
      else if (ahead_move) ahead_valid_q <= 1'b0;

      if (ahead_move) begin
        scatter_valid_q <= 1'b1;
        scatter_merge_q <= ahead_merge;
        scatter_second_q <= ahead_entry_q[0] && !ahead_merge;
        scatter_step_q <= '0;
        scatter_done_q <= '0;
      end else if (scatter_last) begin
        scatter_valid_q <= 1'b0;
      end else if (scatter_line_end) begin
        scatter_second_q <= 1'b0;
        scatter_step_q <= '0;
        scatter_done_q <= '0;
      end else if (scatter_valid_q) begin
        if (scatter_step_done) begin
          scatter_done_q <= '0;
          scatter_step_q <= scatter_step_q + 1'b1;
        end else begin
          scatter_done_q <= scatter_done_q | (scatter_gnt & (cwr_valid_o | dwr_valid_o));
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (scatter_read) read_entry_q <= done_entry;
    if (read_pending_q) begin
      ahead_entry_q <= read_entry_q;
      ahead_data_q  <= line_ram_data;
      ahead_line_q  <= tag_line;
    end
    if (ahead_move) begin
      scatter_pair_q      <= ahead_entry_q[PairW:1];
      scatter_map_q       <= ahead_map[0];
      scatter_data_q      <= ahead_data_q[0];
      scatter_next_map_q  <= ahead_map[1];
      scatter_next_data_q <= ahead_data_q[1];
    end else if (scatter_line_end) begin
      scatter_map_q  <= scatter_next_map_q;
      scatter_data_q <= scatter_next_data_q;
    end
  end

  assign pair_release = scatter_last;
  assign release_pair = scatter_pair_q;
  assign load_idle = (pair_busy_q == '0) && !open_q && !read_pending_q && !ahead_valid_q
      && !scatter_valid_q && !rd_req_valid_o;

  `DM_ASSERT_NEVER(a_pair_overrun,
                   line_in && pair_arrived_q[rsp_pair] > 2'(pair_second_q[rsp_pair]))
  `DM_ASSERT_IMPL(a_pair_release_busy, pair_release, pair_busy_q[release_pair])

  // ---------------------------------------------------------------------------------------------
  // Store stage
  // ---------------------------------------------------------------------------------------------

  logic store_valid;
  logic store_pop;
  tile_cmd_t store_cmd;

  dm_fifo #(
      .T    (tile_cmd_t),
      .DEPTH(2)
  ) u_store_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (store_queue_push),
      .in_ready_o (store_queue_ready),
      .in_data_i  (cmd),
      .out_valid_o(store_valid),
      .out_ready_i(store_pop),
      .out_data_o (store_cmd),
      .count_o    (store_count)
  );

  typedef enum logic [2:0] {
    STORE_IDLE,
    STORE_ISSUED,
    STORE_PAIR,
    STORE_PAIR_RUN,
    STORE_DRAIN,
    STORE_EMPTY,
    STORE_STREAM,
    STORE_JOB
  } store_e;

  store_e store_q;
  logic [2:0] pair_q;
  pass_state_t store_pass;
  logic store_partial;
  logic [2:0] pairs;
  logic [BLOCK_IN_TILE_W-1:0] pair_block;
  logic pair_free;
  logic store_lines_busy;
  logic store_start;
  line_kind_e store_kind;
  logic [SLOTS-1:0] store_slots;
  logic [PIX_W-1:0] store_x;
  logic [PIX_W-1:0] store_y;
  logic [PIX_W-1:0] store_w;
  logic [PIX_W-1:0] store_h;
  logic reader_idle;
  logic [7:0] writes_q;
  logic write_fifo_empty;

  assign store_pass = job_table_i[store_cmd.tile.job_slot].pass;
  assign store_partial = job_table_i[store_cmd.tile.job_slot].partial;
  always_comb begin
    unique case (store_cmd.tile.tile_size)
      TILE_32X32: pairs = 3'd7;
      TILE_32X16: pairs = 3'd3;
      default:    pairs = 3'd1;
    endcase
  end
  assign pair_block = {pair_q, 1'b0};
  assign pair_free = !block_busy_i[store_cmd.tile.buffer][pair_block]
      && !block_busy_i[store_cmd.tile.buffer][pair_block+1];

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

  logic empty_cleared;
  assign empty_cleared = (store_q == STORE_EMPTY) && !store_lines_busy && reader_idle;
  assign store_start = (store_q == STORE_PAIR && pair_free)
      || (store_q == STORE_IDLE && store_valid && store_cmd.kind == TCMD_EMPTY)
      || (empty_cleared && store_slots != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_q <= STORE_IDLE;
      pair_q <= '0;
      stored_seq_q <= '0;
      tile_issued_clear_o <= '0;
      buffer_free_o <= '0;
      job_stored_o <= 1'b0;
      job_stored_slot_o <= 1'b0;
    end else begin
      tile_issued_clear_o <= '0;
      buffer_free_o <= '0;
      job_stored_o <= 1'b0;
      unique case (store_q)
        STORE_IDLE: begin
          pair_q <= '0;
          if (store_valid) begin
            store_q <= (store_cmd.kind == TCMD_RENDER) ? STORE_ISSUED : STORE_EMPTY;
          end
        end
        STORE_ISSUED: begin
          if (tile_issued_i[store_cmd.tile.buffer]) store_q <= STORE_PAIR;
        end
        STORE_PAIR: begin
          if (pair_free) store_q <= STORE_PAIR_RUN;
        end
        STORE_PAIR_RUN: begin
          if (!store_lines_busy) begin
            if (pair_q == pairs) begin
              store_q <= STORE_DRAIN;
            end else begin
              pair_q  <= pair_q + 1'b1;
              store_q <= STORE_PAIR;
            end
          end
        end
        STORE_DRAIN: begin
          if (reader_idle) begin
            tile_issued_clear_o[store_cmd.tile.buffer] <= 1'b1;
            buffer_free_o[store_cmd.tile.buffer] <= 1'b1;
            store_q <= STORE_JOB;
          end
        end
        STORE_EMPTY: begin
          if (empty_cleared) store_q <= (store_slots != '0) ? STORE_STREAM : STORE_JOB;
        end
        STORE_STREAM: begin
          if (!store_lines_busy && reader_idle) store_q <= STORE_JOB;
        end
        STORE_JOB: begin
          if (!store_cmd.tile.last_of_job) begin
            store_q <= STORE_IDLE;
          end else if (write_fifo_empty && writes_q == '0) begin
            job_stored_o <= 1'b1;
            job_stored_slot_o <= store_cmd.tile.job_slot;
            stored_seq_q <= stored_seq_q + 1'b1;
            store_q <= STORE_IDLE;
          end
        end
        default: store_q <= STORE_IDLE;
      endcase
    end
  end

  assign store_pop = (store_q == STORE_JOB)
      && (!store_cmd.tile.last_of_job || (write_fifo_empty && writes_q == '0));

  logic  store_line_valid;
  logic  store_line_ready;
  line_t store_line;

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
      .line_valid_o(store_line_valid),
      .line_ready_i(store_line_ready),
      .line_o      (store_line),
      .busy_o      (store_lines_busy)
  );

  // ---------------------------------------------------------------------------------------------
  // Store lines: clear lines are built directly, stored lines are read from the buffer into one
  // of four assembly slots
  // ---------------------------------------------------------------------------------------------

  localparam int unsigned Assembly = 6;
  localparam int unsigned AsmW = $clog2(Assembly);

  logic [WriteCountW-1:0] reserved_q;
  logic write_push;
  mem_wr_req_t write_in;
  logic write_in_ready;
  logic write_out_valid;
  mem_wr_req_t write_out;

  logic cur_valid_q;
  line_t cur_line_q;
  logic [AsmW-1:0] cur_slot_q;
  logic cur_twin_q;
  logic [AsmW-1:0] cur_twin_slot_q;
  logic [3:0] cur_step_q;
  logic [TB_BANKS-1:0] cur_done_q;
  logic next_valid_q;
  line_t next_line_q;
  logic [AsmW-1:0] next_slot_q;
  logic next_twin_q;
  logic [AsmW-1:0] next_twin_slot_q;
  logic [Assembly-1:0] asm_valid_q;
  logic [Assembly-1:0] asm_issued_q;
  logic [Assembly-1:0] asm_open_q;
  line_t asm_line_q[Assembly];
  logic [Assembly-1:0][LINE_W-1:0] asm_data_q;
  logic [Assembly-1:0][5:0] asm_pending_q;

  logic [1:0] free_count;
  logic [AsmW-1:0] free_slot;
  logic [AsmW-1:0] twin_slot;
  logic clear_line;
  logic stream_line;
  logic stream_room;
  logic stream_done;
  logic stream_idle;
  logic [LINE_W-1:0] stream_data_q;
  logic [1:0] stream_head_q;
  line_t stream_line_q[4];
  logic accept_line;

  assign clear_line = store_line.kind == LINE_CLEAR;
  assign stream_line = store_line.kind == LINE_STREAM;

  // The two lowest free slots
  always_comb begin
    free_count = '0;
    free_slot  = '0;
    twin_slot  = '0;
    for (int signed z = Assembly - 1; z >= 0; z--) begin
      if (!asm_valid_q[z]) begin
        twin_slot = free_slot;
        free_slot = AsmW'(z);
        if (free_count != 2'd2) free_count = free_count + 1'b1;
      end
    end
  end

  // A word read for a line in the top row of a quad also holds the row below. When the line
  // spans the whole stored width, the walker's next line is that row, so we open a second slot
  // for it and fill both from the same reads. The opened slot waits for the walker's line, which
  // claims it, and is closed unused when another line comes first.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic twinnable(line_t line);
    return !line.half && !line.y[0]
        && (line.surface == SURF_COLOR || line.surface == SURF_RESOLVE
            || line.surface == SURF_DEPTH);
  endfunction

  function automatic logic same_place(line_t a, line_t b);
    return a.surface == b.surface && a.target == b.target && a.buffer == b.buffer && a.x == b.x
        && a.y == b.y;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic read_line;
  logic claim_any;
  logic [AsmW-1:0] claim_slot;
  logic [Assembly-1:0] close_open;
  logic take_read;
  logic take_twin;
  logic [Assembly-1:0] slot_done;

  assign read_line = !clear_line && !stream_line;

  always_comb begin
    claim_any  = 1'b0;
    claim_slot = '0;
    for (int unsigned z = 0; z < Assembly; z++) begin
      if (asm_open_q[z] && same_place(asm_line_q[z], store_line)) begin
        claim_any  = read_line;
        claim_slot = AsmW'(z);
      end
    end
  end

  for (genvar z = 0; z < Assembly; z++) begin : gen_close
    assign close_open[z] = asm_open_q[z] && slot_done[z]
        && (store_line_valid ? !(read_line && same_place(asm_line_q[z], store_line))
                             : !store_lines_busy);
  end

  assign take_read = read_line && !claim_any && (!cur_valid_q || !next_valid_q)
      && (free_count != '0);
  assign take_twin = twinnable(store_line) && (free_count == 2'd2);

  // Slots with RGBA16F resolves in flight
  logic [Assembly-1:0] half_slot_busy;

  // A completed slot has priority for the write FIFO
  logic complete_any;
  logic [AsmW-1:0] complete_slot;

  for (genvar z = 0; z < Assembly; z++) begin : gen_slot_done
    assign slot_done[z] = asm_valid_q[z] && asm_issued_q[z] && asm_pending_q[z] == '0
        && !half_slot_busy[z];
  end

  always_comb begin
    complete_any  = 1'b0;
    complete_slot = '0;
    for (int signed z = Assembly - 1; z >= 0; z--) begin
      if (slot_done[z] && !asm_open_q[z]) begin
        complete_any  = 1'b1;
        complete_slot = AsmW'(z);
      end
    end
  end

  assign store_line_ready = (reserved_q < WriteCountW'(WriteDepth))
      && (clear_line ? !complete_any : (stream_line ? stream_room : (claim_any || take_read)));
  assign accept_line = store_line_valid && store_line_ready;

  // Clear line data
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [LINE_W-1:0] clear_data(line_t line);
    if (line.half) return {(LINE_W / COLOR_W) {line.clear}};
    return {LINE_LANES{line.clear[TB_LANE_W-1:0]}};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    write_push = 1'b0;
    write_in   = '0;
    if (complete_any) begin
      write_push = 1'b1;
      write_in.line = asm_line_q[complete_slot].line;
      write_in.data = asm_data_q[complete_slot];
      write_in.strb = asm_line_q[complete_slot].strobe;
    end else if (accept_line && clear_line) begin
      write_push = 1'b1;
      write_in.line = store_line.line;
      write_in.data = clear_data(store_line);
      write_in.strb = store_line.strobe;
    end else if (stream_done) begin
      write_push = 1'b1;
      write_in.line = stream_line_q[stream_head_q].line;
      write_in.data = stream_data_q;
      write_in.strb = stream_line_q[stream_head_q].strobe;
    end
  end

  // Reads of the current line's steps
  logic cur_depth;
  logic [TB_BANKS-1:0] cur_banks;
  tb_rd_req_t [TB_BANKS-1:0] cur_rd;
  logic [TB_BANKS-1:0] cur_gnt;
  logic [TB_BANKS-1:0] cur_granted;
  logic cur_step_done;
  logic [3:0] cur_steps;

  assign cur_depth = (cur_line_q.surface == SURF_DEPTH)
      || (cur_line_q.surface == SURF_DEPTH_SAMPLES);
  assign cur_steps = 4'(line_steps(cur_line_q));

  // Where each lane of the line comes from, worked out as the read is issued so that the return
  // path only selects lanes
  logic [TB_BANKS-1:0][LINE_LANES-1:0] cur_hit;
  logic [LINE_LANES-1:0][3:0] cur_word_lane;

  always_comb begin
    cur_banks = '0;
    cur_rd = '0;
    cur_hit = '0;
    cur_word_lane = '0;
    for (int unsigned k = 0; k < TB_BANKS; k++) cur_rd[k].buffer = cur_line_q.buffer;
    for (int unsigned l = 0; l < LINE_LANES; l++) begin
      int unsigned pixel;
      int unsigned sample;
      int unsigned upper;
      source_t src;
      lane_pixel(cur_line_q.surface, cur_line_q.half, l, pixel, sample, upper);
      if (cur_line_q.surface == SURF_RESOLVE && cur_line_q.half) sample = 2 * 32'(cur_step_q[0]);
      src = locate(cur_line_q, 32'(cur_line_q.x) + pixel, sample, upper);
      cur_word_lane[l] = src.lane;
      if (step_owns(cur_line_q, src, 32'(cur_step_q))) begin
        cur_banks[src.bank]   = 1'b1;
        cur_rd[src.bank].addr = src.addr;
        cur_hit[src.bank][l]  = !(cur_line_q.surface == SURF_RESOLVE && cur_line_q.half);
      end
    end
  end

  for (genvar k = 0; k < TB_BANKS; k++) begin : gen_read_port
    assign crd_valid_o[k] = cur_valid_q && !cur_depth && cur_banks[k] && !cur_done_q[k];
    assign drd_valid_o[k] = cur_valid_q && cur_depth && cur_banks[k] && !cur_done_q[k];
    assign crd_o[k] = cur_rd[k];
    assign drd_o[k] = cur_rd[k];
    assign cur_gnt[k] = cur_depth ? drd_gnt_i[k] : crd_gnt_i[k];
  end

  assign cur_granted   = cur_gnt & (crd_valid_o | drd_valid_o);
  assign cur_step_done = cur_valid_q && (((cur_done_q | cur_granted) & cur_banks) == cur_banks);

  // Returns two cycles after the grant
  typedef struct packed {
    logic valid;
    logic [AsmW-1:0] slot;
    logic twin;
    logic [AsmW-1:0] twin_slot;
    logic [3:0] step;
    logic depth;
    logic resolve;
    logic rgb10;
    logic [LINE_LANES-1:0] hit;
    logic [LINE_LANES-1:0][3:0] word_lane;
  } return_t;

  return_t [TB_RD_LATENCY-1:0][TB_BANKS-1:0] return_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      return_q <= '0;
    end else begin
      for (int unsigned k = 0; k < TB_BANKS; k++) begin
        return_q[0][k].valid <= cur_granted[k];
        return_q[0][k].slot  <= cur_slot_q;
        return_q[0][k].twin  <= cur_twin_q;
        return_q[0][k].twin_slot <= cur_twin_slot_q;
        return_q[0][k].step  <= cur_step_q;
        return_q[0][k].depth <= cur_depth;
        return_q[0][k].resolve <= (cur_line_q.surface == SURF_RESOLVE);
        return_q[0][k].rgb10 <= (store_pass.target[cur_line_q.target].format == FMT_RGB10A2);
        return_q[0][k].hit <= cur_hit[k];
        return_q[0][k].word_lane <= cur_word_lane;
      end
      for (int unsigned d = 1; d < TB_RD_LATENCY; d++) return_q[d] <= return_q[d-1];
    end
  end

  // Box resolve of four normalized samples
  function automatic logic [TB_LANE_W-1:0] resolve(logic [3:0][TB_LANE_W-1:0] samples, logic rgb10);
    logic [TB_LANE_W-1:0] result;
    logic [11:0] sum;
    if (rgb10) begin
      for (int unsigned c = 0; c < 3; c++) begin
        sum = '0;
        for (int unsigned s = 0; s < 4; s++) sum = sum + 12'(samples[s][10*c+:10]);
        result[10*c+:10] = 10'((sum + 12'd2) >> 2);
      end
      sum = '0;
      for (int unsigned s = 0; s < 4; s++) sum = sum + 12'(samples[s][31:30]);
      result[31:30] = 2'((sum + 12'd2) >> 2);
    end else begin
      for (int unsigned c = 0; c < 4; c++) begin
        sum = '0;
        for (int unsigned s = 0; s < 4; s++) sum = sum + 12'(samples[s][8*c+:8]);
        result[8*c+:8] = 8'((sum + 12'd2) >> 2);
      end
    end
    return result;
  endfunction

  // One lane of a stored line from a returned word
  function automatic logic [TB_LANE_W-1:0] capture_lane(logic resolved, logic rgb10,
                                                        logic [TB_WORD_W-1:0] word,
                                                        logic [3:0] lane);
    if (resolved) return resolve(word[TB_LANE_W*32'(lane)+:4*TB_LANE_W], rgb10);
    return word[TB_LANE_W*lane+:TB_LANE_W];
  endfunction

  // Capture of returned words into the assembly slots
  logic [Assembly-1:0][LINE_W-1:0] asm_data_capture;
  logic [Assembly-1:0][LINE_W-1:0] asm_data_next;
  logic [Assembly-1:0][5:0] asm_returns;

  always_comb begin
    asm_data_capture = asm_data_q;
    asm_returns   = '0;
    for (int unsigned k = 0; k < TB_BANKS; k++) begin
      // The step matters to RGBA16F lines only
      /* verilator lint_off UNUSEDSIGNAL */
      return_t ret;
      /* verilator lint_on UNUSEDSIGNAL */
      logic [TB_WORD_W-1:0] word;
      ret  = return_q[TB_RD_LATENCY-1][k];
      word = ret.depth ? drd_data_i[k] : crd_data_i[k];
      if (ret.valid) begin
        asm_returns[ret.slot] = asm_returns[ret.slot] + 1'b1;
        if (ret.twin) asm_returns[ret.twin_slot] = asm_returns[ret.twin_slot] + 1'b1;
      end
      // The row below sits two pixels, eight word lanes, further on
      for (int unsigned l = 0; l < LINE_LANES; l++) begin
        if (ret.valid && ret.hit[l]) begin
          asm_data_capture[ret.slot][TB_LANE_W*l+:TB_LANE_W] = capture_lane(
              ret.resolve, ret.rgb10, word, ret.word_lane[l]
          );
          if (ret.twin) begin
            asm_data_capture[ret.twin_slot][TB_LANE_W*l+:TB_LANE_W] = capture_lane(
                ret.resolve, ret.rgb10, word, ret.word_lane[l] + 4'd8
            );
          end
        end
      end
    end
  end

  // RGBA16F resolve. Layer 0 of a quad pair holds samples 0 and 1 and is read one step before
  // layer 1 with samples 2 and 3, so we keep the first half of each of the pair's four pixels and
  // start the resolve when the second arrives. Results enter the slot RESOLVE_HALF_LATENCY clocks
  // later, and the slot is not complete while any is in flight.
  localparam int unsigned HalfLanes = 4;
  localparam int unsigned HalfSampleW = 2 * COLOR_W;

  typedef struct packed {
    logic [HalfLanes-1:0] valid;
    logic stream;
    logic [AsmW-1:0] slot;
    logic [1:0] part;
  } half_tag_t;

  logic [HalfLanes-1:0][HalfSampleW-1:0] half_hold_q;
  logic [HalfLanes-1:0][HalfSampleW-1:0] half_hold_next;
  logic [HalfLanes-1:0] store_half_valid;
  logic [HalfLanes-1:0][3:0][COLOR_W-1:0] store_half_samples;
  logic [AsmW-1:0] store_half_slot;
  logic store_half_part;

  always_comb begin
    half_hold_next = half_hold_q;
    store_half_valid = '0;
    store_half_samples = '0;
    store_half_slot = '0;
    store_half_part = 1'b0;
    // The twin fields do not apply to RGBA16F lines
    /* verilator lint_off UNUSEDSIGNAL */
    for (int unsigned k = 0; k < TB_BANKS; k++) begin
      return_t ret;
      line_t line;
    /* verilator lint_on UNUSEDSIGNAL */
      ret  = return_q[TB_RD_LATENCY-1][k];
      line = asm_line_q[ret.slot];
      for (int unsigned i = 0; i < 2 * HalfLanes; i++) begin
        source_t src;
        src = locate(line, 32'(line.x) + i, 2 * 32'(ret.step[0]), 0);
        if (ret.valid && line.surface == SURF_RESOLVE && line.half && 32'(src.bank) == k
            && step_owns(line, src, 32'(ret.step))) begin
          if (!ret.step[0]) begin
            half_hold_next[i%HalfLanes] = crd_data_i[k][TB_LANE_W*src.lane+:HalfSampleW];
          end else begin
            store_half_valid[i%HalfLanes] = 1'b1;
            store_half_samples[i%HalfLanes] = {
              crd_data_i[k][TB_LANE_W*src.lane+:HalfSampleW], half_hold_q[i%HalfLanes]
            };
            store_half_slot = ret.slot;
            store_half_part = 1'(i / HalfLanes);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    half_hold_q <= half_hold_next;
  end

  // Resolve results as they leave the lanes
  logic [HalfLanes-1:0][COLOR_W-1:0] half_result;
  half_tag_t half_out;
  logic half_stream_busy;

  // A read line goes to the current slot's reader, or waits in the next one while it is busy
  logic cur_last;
  logic cur_load;

  assign cur_last = cur_step_done && (cur_step_q + 1'b1 >= cur_steps);
  assign cur_load = !cur_valid_q || cur_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      cur_twin_q <= 1'b0;
      cur_step_q <= '0;
      cur_done_q <= '0;
      next_valid_q <= 1'b0;
      next_twin_q <= 1'b0;
      asm_valid_q <= '0;
      asm_issued_q <= '0;
      asm_open_q <= '0;
      asm_pending_q <= '0;
      reserved_q <= '0;
    end else begin
      // Reservations cover every line between acceptance and the write FIFO's output
      reserved_q <= reserved_q + WriteCountW'(accept_line)
          - WriteCountW'(wr_req_valid_o && wr_req_ready_i);

      for (int unsigned z = 0; z < Assembly; z++) begin
        logic [5:0] pending;
        pending = asm_pending_q[z] - asm_returns[z];
        if (cur_valid_q && (cur_slot_q == AsmW'(z) || (cur_twin_q && cur_twin_slot_q == AsmW'(z))))
        begin
          pending = pending + 6'($countones(cur_granted));
        end
        asm_pending_q[z] <= pending;
      end

      if (complete_any) begin
        asm_valid_q[complete_slot]  <= 1'b0;
        asm_issued_q[complete_slot] <= 1'b0;
      end
      for (int unsigned z = 0; z < Assembly; z++) begin
        if (close_open[z]) begin
          asm_valid_q[z]  <= 1'b0;
          asm_issued_q[z] <= 1'b0;
          asm_open_q[z]   <= 1'b0;
        end
      end
      if (accept_line && claim_any) asm_open_q[claim_slot] <= 1'b0;

      // Steps of the current line
      if (cur_valid_q) begin
        if (cur_step_done) begin
          cur_done_q <= '0;
          if (cur_last) begin
            cur_valid_q <= 1'b0;
            asm_issued_q[cur_slot_q] <= 1'b1;
            if (cur_twin_q) asm_issued_q[cur_twin_slot_q] <= 1'b1;
          end else begin
            cur_step_q <= cur_step_q + 1'b1;
          end
        end else begin
          cur_done_q <= cur_done_q | cur_granted;
        end
      end

      // The waiting line moves up, and an accepted read line takes its slots
      if (cur_load && next_valid_q) begin
        cur_valid_q <= 1'b1;
        cur_twin_q <= next_twin_q;
        cur_step_q <= '0;
        cur_done_q <= '0;
        next_valid_q <= 1'b0;
      end
      if (accept_line && take_read) begin
        if (cur_load && !next_valid_q) begin
          cur_valid_q <= 1'b1;
          cur_twin_q <= take_twin;
          cur_step_q <= '0;
          cur_done_q <= '0;
        end else begin
          next_valid_q <= 1'b1;
          next_twin_q  <= take_twin;
        end
        asm_valid_q[free_slot] <= 1'b1;
        if (take_twin) begin
          asm_valid_q[twin_slot] <= 1'b1;
          asm_open_q[twin_slot]  <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    line_t below;
    below   = store_line;
    below.y = store_line.y + 1'b1;
    asm_data_q <= asm_data_next;
    if (cur_load && next_valid_q) begin
      cur_line_q <= next_line_q;
      cur_slot_q <= next_slot_q;
      cur_twin_slot_q <= next_twin_slot_q;
    end
    if (accept_line && take_read) begin
      if (cur_load && !next_valid_q) begin
        cur_line_q <= store_line;
        cur_slot_q <= free_slot;
        cur_twin_slot_q <= twin_slot;
      end else begin
        next_line_q <= store_line;
        next_slot_q <= free_slot;
        next_twin_slot_q <= twin_slot;
      end
      asm_line_q[free_slot] <= store_line;
      if (take_twin) asm_line_q[twin_slot] <= below;
    end
    if (accept_line && claim_any) asm_line_q[claim_slot] <= store_line;
  end

  assign reader_idle = !cur_valid_q && !next_valid_q && (asm_valid_q == '0) && !store_line_valid
      && stream_idle;

  // ---------------------------------------------------------------------------------------------
  // Streamed resolves of empty tiles: a target line is resolved from the four multisample lines
  // that hold its pixels. Up to four target lines are read at once into a small RAM and leave in
  // order. Multisample lines with no pixel inside the render area are not read.
  // ---------------------------------------------------------------------------------------------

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

  assign stream_room = !stream_valid_q[stream_tail_q];
  assign stream_idle = (stream_valid_q == '0);
  assign stream_want = stream_valid_q[stream_issue_q] && !stream_issued_q[stream_issue_q];
  assign stream_part_needed = stream_line_q[stream_issue_q].strobe[PartBytes*stream_part_q];
  assign stream_issue = stream_want && stream_part_needed && !tag_alloc
      && (!rd_req_valid_o || rd_req_ready_i);
  assign stream_advance = stream_want && (!stream_part_needed || stream_issue);
  assign stream_tag = MEM_TAG_W'(LoadTags + 32'({stream_issue_q, stream_part_q}));
  assign stream_read_line = stream_line_q[stream_issue_q].source + LINE_ADDR_W'(stream_part_q);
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
      || (stream_head_ready && !stream_full_q && !stream_got_q && !half_stream_busy);
  assign stream_done = stream_full_q && !complete_any && !(accept_line && clear_line);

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
      if (accept_line && stream_line) begin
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
      if (half_out.stream && half_out.valid != '0 && half_out.part == 2'(StreamParts - 1)) begin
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
    if (accept_line && stream_line) stream_line_q[stream_tail_q] <= store_line;
    if (half_out.stream) begin
      for (int unsigned j = 0; j < 2; j++) begin
        if (half_out.valid[j]) begin
          stream_data_q[COLOR_W*(2*32'(half_out.part)+j)+:COLOR_W] <= half_result[j];
        end
      end
    end
    if (stream_got_q && !stream_line_q[stream_head_q].half) begin
      for (int unsigned p = 0; p < StreamParts; p++) begin
        stream_data_q[TB_LANE_W*(4*32'(stream_got_part_q)+p)+:TB_LANE_W] <= resolve(
            stream_ram_data[4*TB_LANE_W*p+:4*TB_LANE_W],
            store_pass.target[stream_line_q[stream_head_q].target].format == FMT_RGB10A2
        );
      end
    end
  end

  // The RGBA16F resolve lanes, shared by stores and streamed resolves, which never overlap. A
  // streamed part holds two pixels of four samples each.
  logic [HalfLanes-1:0] stream_half_valid;
  logic [HalfLanes-1:0][3:0][COLOR_W-1:0] stream_half_samples;

  always_comb begin
    stream_half_valid = '0;
    stream_half_samples = '0;
    for (int unsigned j = 0; j < 2; j++) begin
      stream_half_valid[j] = stream_got_q && stream_line_q[stream_head_q].half;
      stream_half_samples[j] = stream_ram_data[4*COLOR_W*j+:4*COLOR_W];
    end
  end
  half_tag_t half_tag_in;
  half_tag_t [RESOLVE_HALF_LATENCY-1:0] half_tag_q;
  logic [HalfLanes-1:0] half_result_valid;

  always_comb begin
    half_tag_in = '0;
    if (store_half_valid != '0) begin
      half_tag_in.valid = store_half_valid;
      half_tag_in.slot  = store_half_slot;
      half_tag_in.part  = {1'b0, store_half_part};
    end else begin
      half_tag_in.valid  = stream_half_valid;
      half_tag_in.stream = 1'b1;
      half_tag_in.part   = stream_got_part_q;
    end
  end

  for (genvar j = 0; j < HalfLanes; j++) begin : gen_half
    dm_resolve_half u_resolve_half (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (half_tag_in.valid[j]),
        .samples_i(store_half_valid[j] ? store_half_samples[j] : stream_half_samples[j]),
        .valid_o  (half_result_valid[j]),
        .result_o (half_result[j])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_tag_q <= '0;
    end else begin
      half_tag_q <= {half_tag_q[RESOLVE_HALF_LATENCY-2:0], half_tag_in};
    end
  end

  assign half_out = half_tag_q[RESOLVE_HALF_LATENCY-1];

  always_comb begin
    half_slot_busy   = '0;
    half_stream_busy = 1'b0;
    for (int unsigned d = 0; d < RESOLVE_HALF_LATENCY; d++) begin
      if (half_tag_q[d].valid != '0) begin
        if (half_tag_q[d].stream) half_stream_busy = 1'b1;
        else half_slot_busy[half_tag_q[d].slot] = 1'b1;
      end
    end
  end

  // Store results into their slot
  always_comb begin
    asm_data_next = asm_data_capture;
    if (!half_out.stream) begin
      for (int unsigned j = 0; j < HalfLanes; j++) begin
        if (half_out.valid[j]) begin
          asm_data_next[half_out.slot][COLOR_W*(HalfLanes*32'(half_out.part[0])+j)+:COLOR_W] =
              half_result[j];
        end
      end
    end
  end

  // Write queue and acknowledgements
  dm_fifo #(
      .T    (mem_wr_req_t),
      .DEPTH(WriteDepth)
  ) u_write_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (write_push),
      .in_ready_o (write_in_ready),
      .in_data_i  (write_in),
      .out_valid_o(write_out_valid),
      .out_ready_i(wr_req_ready_i && writes_q < 8'(MaxWrites)),
      .out_data_o (write_out),
      .count_o    (write_count)
  );

  logic [MEM_TAG_W-1:0] write_tag_q;

  assign wr_req_valid_o = write_out_valid && (writes_q < 8'(MaxWrites));
  always_comb begin
    wr_req_o = write_out;
    wr_req_o.tag = write_tag_q;
  end
  assign write_fifo_empty = !write_out_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes_q <= '0;
      write_tag_q <= '0;
    end else begin
      writes_q <= writes_q + 8'(wr_req_valid_o && wr_req_ready_i) - 8'(wr_rsp_valid_i);
      if (wr_req_valid_o && wr_req_ready_i) write_tag_q <= write_tag_q + 1'b1;
    end
  end

  assign busy_o = cmd_valid || store_valid || (prep_q != PREP_IDLE) || (store_q != STORE_IDLE)
      || !load_idle || !reader_idle || write_out_valid || (writes_q != '0);

  // Checks
  `DM_ASSERT_KNOWN(a_ctrl_known, {tcmd_valid_i, rd_rsp_valid_i, wr_rsp_valid_i})
  `DM_ASSERT_NEVER(
      a_layers_fit_tile,
      prep_q == PREP_IDLE && cmd_valid && cmd.kind == TCMD_RENDER && cmd.tile.msaa4 && layers_used(
      cmd_pass) > ((cmd.tile.tile_size == TILE_32X32) ? 4 : TB_CLEAR_SLOTS))
  `DM_ASSERT_STABLE_HS(a_rd_stable, rd_req_valid_o, rd_req_ready_i, rd_req_o)
  `DM_ASSERT_STABLE_HS(a_wr_stable, wr_req_valid_o, wr_req_ready_i, wr_req_o)
  `DM_ASSERT_NEVER(a_write_overflow, write_push && !write_in_ready)
  `DM_ASSERT_NEVER(a_done_overflow, pair_done && !done_in_ready)
  `DM_ASSERT_IMPL(a_rsp_tag_busy, load_rsp,
                  pair_busy_q[rsp_pair] && (!rsp_tag[0] || pair_second_q[rsp_pair]))
  `DM_ASSERT_IMPL(a_rsp_beat_order, load_rsp && rd_rsp_i.last, tag_half_q[rsp_tag])
  `DM_ASSERT_NEVER(a_stream_overflow, stream_rsp && stream_beats_q[stream_rsp_entry] == '1)
  `DM_ASSERT_NEVER(a_wr_rsp_unexpected, wr_rsp_valid_i && writes_q == '0)
  `DM_ASSERT_NEVER(a_half_lanes_shared, store_half_valid != '0 && stream_half_valid != '0)
  `DM_ASSERT(a_half_lanes_in_step, half_result_valid == half_out.valid)

endmodule
