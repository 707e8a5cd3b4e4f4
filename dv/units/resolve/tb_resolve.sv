// Resolve testbench: jobs of tile commands in tile slots, a renderer writing the tile buffer,
// and a memory with 150-cycle latency and 70% ready; memory is compared with the C++ reference
// model

module tb_resolve;
  import dm_tbr_pkg::*;

  localparam int unsigned Latency = 150;
  localparam int unsigned ReadyRate = 70;
  localparam longint unsigned Hash = 64'd2654435761;

  import "DPI-C" function void resolve_model_reset();
  import "DPI-C" function void resolve_model_pass(input int cfg[48]);
  import "DPI-C" function int resolve_model_command(
    int empty,
    int touched,
    int partial,
    int tx,
    int ty
  );
  import "DPI-C" function void resolve_model_sample(
    int command,
    int slot,
    int x,
    int y,
    int s,
    longint value
  );
  import "DPI-C" function void resolve_model_run();
  import "DPI-C" function int resolve_model_byte(longint addr);

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // DUT and tile buffer wiring
  logic tcmd_valid;
  logic tcmd_ready;
  tile_cmd_t tcmd;
  job_t [1:0] job_table;
  logic [NUM_TILE_BUFFERS-1:0][BLOCKS_PER_TILE_MAX-1:0] block_busy;
  logic [NUM_TILE_SLOTS-1:0] tile_issued;
  logic [NUM_TILE_SLOTS-1:0] tile_issued_clear;
  logic [TB_BANKS-1:0] crd_valid;
  logic [TB_BANKS-1:0] crd_gnt;
  tb_rd_req_t [TB_BANKS-1:0] crd;
  logic [TB_BANKS-1:0][TB_WORD_W-1:0] crd_data;
  logic [TB_BANKS-1:0] cwr_valid;
  logic [TB_BANKS-1:0] cwr_gnt;
  tb_wr_req_t [TB_BANKS-1:0] cwr;
  logic [TB_BANKS-1:0] drd_valid;
  logic [TB_BANKS-1:0] drd_gnt;
  tb_rd_req_t [TB_BANKS-1:0] drd;
  logic [TB_BANKS-1:0][TB_WORD_W-1:0] drd_data;
  logic [TB_BANKS-1:0] dwr_valid;
  logic [TB_BANKS-1:0] dwr_gnt;
  tb_wr_req_t [TB_BANKS-1:0] dwr;
  logic clear_valid;
  logic [SLOT_W-1:0] clear_slot;
  logic [MAX_TARGETS:0] clear_mask;
  tb_clear_t clear;
  logic mark_valid;
  logic [SLOT_W-1:0] mark_slot;
  logic [BLOCKS_PER_TILE_MAX-1:0] mark_blocks;
  logic [NUM_TILE_BUFFERS-1:0][BLOCKS_PER_TILE_MAX-1:0] block_ready;
  logic rd_req_valid;
  logic rd_req_ready;
  mem_rd_req_t rd_req;
  logic rd_rsp_valid;
  mem_rd_rsp_t rd_rsp;
  logic wr_req_valid;
  logic wr_req_ready;
  mem_wr_req_t wr_req;
  logic wr_rsp_valid;
  mem_wr_rsp_t wr_rsp;
  logic [NUM_TILE_SLOTS-1:0] tile_loaded;
  logic [NUM_TILE_SLOTS-1:0] slot_free;
  logic job_stored;
  logic job_stored_slot;
  logic busy;

  logic [TB_BANKS-1:0] bl_wr_valid;
  tb_wr_req_t [TB_BANKS-1:0] bl_wr;
  logic [TB_BANKS-1:0] dp_wr_valid;
  tb_wr_req_t [TB_BANKS-1:0] dp_wr;
  logic [TB_BANKS-1:0] bl_rd_valid;
  tb_rd_req_t [TB_BANKS-1:0] bl_rd;
  logic [TB_BANKS-1:0] dp_rd_valid;
  tb_rd_req_t [TB_BANKS-1:0] dp_rd;
  logic [TB_BANKS-1:0][TB_WORD_W-1:0] unused_bl_data;
  logic [TB_BANKS-1:0][TB_WORD_W-1:0] unused_dp_data;

  // A renderer's group waiting at the block gate, so that the store's choice of pair follows the
  // wait. The block steps through both buffers every eight clocks from a counter rather than from
  // the random stream, which the scenes' own choices draw on.
  logic [7:0] gate_count;
  logic gate_wait;
  logic gate_buffer;
  logic [BLOCK_IN_TILE_W-1:0] gate_block;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) gate_count <= '0;
    else gate_count <= gate_count + 1'b1;
  end

  assign gate_buffer = gate_count[3];
  assign gate_block  = gate_count[7:4];
  assign gate_wait   = !block_ready[gate_buffer][gate_block];

  dm_resolve dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .tcmd_valid_i       (tcmd_valid),
      .tcmd_ready_o       (tcmd_ready),
      .tcmd_i             (tcmd),
      .job_table_i        (job_table),
      .block_busy_i       (block_busy),
      .tile_issued_i      (tile_issued),
      .tile_issued_clear_o(tile_issued_clear),
      .gate_wait_i        (gate_wait),
      .gate_buffer_i      (gate_buffer),
      .gate_pair_i        (gate_block[BLOCK_IN_TILE_W-1:1]),
      .crd_valid_o        (crd_valid),
      .crd_gnt_i          (crd_gnt),
      .crd_o              (crd),
      .crd_data_i         (crd_data),
      .cwr_valid_o        (cwr_valid),
      .cwr_gnt_i          (cwr_gnt),
      .cwr_o              (cwr),
      .drd_valid_o        (drd_valid),
      .drd_gnt_i          (drd_gnt),
      .drd_o              (drd),
      .drd_data_i         (drd_data),
      .dwr_valid_o        (dwr_valid),
      .dwr_gnt_i          (dwr_gnt),
      .dwr_o              (dwr),
      .clear_set_valid_o  (clear_valid),
      .clear_set_slot_o   (clear_slot),
      .clear_set_mask_o   (clear_mask),
      .clear_set_o        (clear),
      .clear_mark_valid_o (mark_valid),
      .clear_mark_slot_o  (mark_slot),
      .clear_mark_blocks_o(mark_blocks),
      .rd_req_valid_o     (rd_req_valid),
      .rd_req_ready_i     (rd_req_ready),
      .rd_req_o           (rd_req),
      .rd_rsp_valid_i     (rd_rsp_valid),
      .rd_rsp_i           (rd_rsp),
      .wr_req_valid_o     (wr_req_valid),
      .wr_req_ready_i     (wr_req_ready),
      .wr_req_o           (wr_req),
      .wr_rsp_valid_i     (wr_rsp_valid),
      .wr_rsp_i           (wr_rsp),
      .tile_loaded_o      (tile_loaded),
      .block_ready_o      (block_ready),
      .slot_free_o        (slot_free),
      .job_stored_o       (job_stored),
      .job_stored_slot_o  (job_stored_slot),
      .busy_o             (busy)
  );

  dm_tile_buffer u_buffer (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .dp_rd_valid_i     (dp_rd_valid),
      .dp_rd_i           (dp_rd),
      .dp_rd_data_o      (unused_dp_data),
      .dp_wr_valid_i     (dp_wr_valid),
      .dp_wr_i           (dp_wr),
      .bl_rd_valid_i     (bl_rd_valid),
      .bl_rd_i           (bl_rd),
      .bl_rd_data_o      (unused_bl_data),
      .bl_wr_valid_i     (bl_wr_valid),
      .bl_wr_i           (bl_wr),
      .rs_crd_valid_i    (crd_valid),
      .rs_crd_gnt_o      (crd_gnt),
      .rs_crd_i          (crd),
      .rs_crd_data_o     (crd_data),
      .rs_cwr_valid_i    (cwr_valid),
      .rs_cwr_gnt_o      (cwr_gnt),
      .rs_cwr_i          (cwr),
      .rs_drd_valid_i    (drd_valid),
      .rs_drd_gnt_o      (drd_gnt),
      .rs_drd_i          (drd),
      .rs_drd_data_o     (drd_data),
      .rs_dwr_valid_i    (dwr_valid),
      .rs_dwr_gnt_o      (dwr_gnt),
      .rs_dwr_i          (dwr),
      .clear_set_valid_i (clear_valid),
      .clear_set_slot_i  (clear_slot),
      .clear_set_mask_i  (clear_mask),
      .clear_set_i       (clear),
      .clear_mark_valid_i (mark_valid),
      .clear_mark_slot_i  (mark_slot),
      .clear_mark_blocks_i(mark_blocks)
  );

  int unsigned misses;
  int unsigned cycle;

  // The first mismatch ends the run, because what follows it only takes time, and a mutant that
  // breaks the unit must fail fast
  task automatic fail(string message);
    $display("ERROR cycle %0d: %s", cycle, message);
    $display("tb_resolve FAIL (stopped at the first mismatch)");
    $fatal(1);
  endtask

  // A rate below its target is reported and the run goes on, so that every rate is printed
  task automatic miss(string message);
    misses++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  // -----------------------------------------------------------------------------------------
  // Memory: reads take their data when accepted, writes land when acknowledged
  // -----------------------------------------------------------------------------------------

  // Passes of a scenario, each with its own surfaces, and the one being built
  typedef struct {
    pass_state_t pass;
    int tile_w;
    int tile_h;
  } pass_info_t;
  pass_info_t chain[$];
  pass_state_t pass;
  int tile_w;
  int tile_h;
  int tiles_x;
  int tiles_y;

  logic [7:0] written[longint];

  function automatic logic [7:0] memory_byte(longint addr);
    if (written.exists(addr)) return written[addr];
    return 8'((longint'(addr) * Hash) >> 13);
  endfunction

  typedef struct {
    int due;
    logic [MEM_TAG_W-1:0] tag;
    logic [LINE_W-1:0] data;
    bit second;
    int tile;
    bit held;
  } read_t;
  typedef struct {
    int due;
    mem_wr_req_t req;
    bit held;
  } write_t;
  // Rate measurement per tile of a rate pass: its returned load beats and its store requests
  bit rate_mode;
  bit force_wide;
  bit early_scene;
  int unsigned span_first[2][4];
  int unsigned span_last[2][4];
  int unsigned span_lines[2][4];
  int load_tile;
  int unsigned beat_first[4];
  int unsigned beat_last[4];
  int unsigned beats[4];
  int unsigned loaded_at[4];
  int unsigned tiles_loaded;

  // Hand-off scenes: one job in which every tile is rendered and cleared, the first tile writes
  // many samples and the others a few, and writes are taken and answered slowly. The next
  // tiles of a buffer then take it and drain while the store of its previous tile still waits
  // for the write path. Scene 1 stores every attachment, scene 2 stores none and scene 3 has
  // one 1x RGBA8 target in 16x16 tiles, so a tile has few lines to store.
  int handoff_scene;
  bit fast_reads;

  // Order scenes: passes of one to nine tiles rendered in two or three jobs behind a slow write
  // path. A resumed job loads what the job before stored, so each load of a tile must wait for
  // that tile's store, and a load of another tile must go while the stores are in flight. Scene
  // 3 renders an untouched tile of the last job over the partial job's store of it, and scene 5
  // stores one line per tile, so that more tiles have writes in flight than the order table holds.
  int order_scene;
  int unsigned order_passes;
  int unsigned order_resumes;
  int unsigned loads_after_store;
  int unsigned resumes_early;
  bit first_read_seen;
  int writes_to[int];
  int unsigned last_answer[int];
  int handoff_passes;
  int timed_clears;

  // Held scenes: twelve 32x32 RGBA8 tiles cleared (scene 1) or loaded (scene 2) and stored, with
  // memory answering in 10 clocks except for the scene's first write (scene 1) or first read
  // (scene 2), which is answered HeldClocks after it was taken. A tag must not be issued again
  // while that response is outstanding, however many others come back meanwhile.
  localparam int unsigned HeldClocks = 8000;
  int held_scene;
  bit held_taken;
  bit held_out;
  int unsigned held_passed;

  // Chain scenes: passes of different slot layouts and clear values sent back to back, one job
  // each, with few samples a tile, so that the tiles of two passes share a buffer
  typedef enum {
    CHAIN_16,
    CHAIN_16_DEEP,
    CHAIN_32X16,
    CHAIN_32X16_DEEP,
    CHAIN_32X32
  } chain_kind_e;
  bit chain_scene;
  chain_kind_e chain_kind;
  chain_kind_e chain_plan[$];
  int unsigned chain_passes;

  task automatic rate_note(int kind, longint addr);
    longint offset;
    longint row_bytes;
    int x;
    int y;
    int tile;
    if (!rate_mode) return;
    if (kind == 0 && pass.msaa4) begin
      offset = addr - longint'(pass.target[0].ms_base);
      row_bytes = 4 * longint'(pass.target[0].pitch);
      x = int'((offset % row_bytes) / 16);
    end else begin
      offset = addr - longint'(pass.target[0].base);
      row_bytes = longint'(pass.target[0].pitch);
      x = int'((offset % row_bytes) / 4);
    end
    y = int'(offset / row_bytes);
    tile = (y / 32) * 2 + x / 32;
    if (kind == 1 && span_lines[kind][tile] == 0) span_first[kind][tile] = cycle;
    span_last[kind][tile] = cycle;
    span_lines[kind][tile]++;
    if (kind == 0) load_tile = tile;
  endtask

  // Pass, surface and tile of a line, as the surface layouts place them, or -1 outside every
  // surface
  function automatic int surface_tile(longint addr);
    foreach (chain[i]) begin
      pass_state_t p;
      longint base[10];
      longint row[10];
      int bytes[10];
      p = chain[i].pass;
      for (int t = 0; t < MAX_TARGETS; t++) begin
        base[2*t] = longint'(p.target[t].base);
        row[2*t] = longint'(p.target[t].pitch);
        bytes[2*t] = size_of(p.target[t].format);
        base[2*t+1] = longint'(p.target[t].ms_base);
        row[2*t+1] = 4 * longint'(p.target[t].pitch);
        bytes[2*t+1] = 4 * size_of(p.target[t].format);
      end
      base[8] = longint'(p.depth.base);
      row[8] = longint'(p.depth.pitch);
      bytes[8] = 4;
      base[9] = longint'(p.depth.ms_base);
      row[9] = 4 * longint'(p.depth.pitch);
      bytes[9] = 16;
      for (int k = 0; k < 10; k++) begin
        longint offset;
        int x;
        int y;
        offset = addr - base[k];
        if (row[k] == 0 || offset < 0 || offset >= row[k] * (longint'(p.height) + 2)) continue;
        y = int'(offset / row[k]);
        x = int'((offset % row[k]) / bytes[k]);
        return ((i * 16 + k) * 256 + y / chain[i].tile_h) * 256 + x / chain[i].tile_w;
      end
    end
    return -1;
  endfunction

  read_t reads[$];
  write_t writes[$];
  int unsigned lines_read;
  int unsigned lines_written;
  int unsigned streamed_touched;
  int unsigned streamed_loaded;
  int unsigned wide_passes;
  int unsigned streamed_passes;
  int unsigned half_resolves;
  int unsigned half_streams;

  task automatic memory_edge();
    if (rd_req_valid && rd_req_ready) begin
      read_t  r;
      longint base;
      base = longint'(rd_req.line) << LINE_SHIFT;
      r.due = cycle + Latency + $urandom_range(0, 40);
      if (fast_reads) r.due = cycle + 1 + $urandom_range(0, 4);
      r.held = 0;
      if (held_scene != 0) r.due = cycle + 10;
      if (held_scene == 2 && !held_taken) begin
        r.due = cycle + HeldClocks;
        r.held = 1;
        held_taken = 1;
        held_out = 1;
      end
      r.tag = rd_req.tag;
      r.second = 0;
      for (int b = 0; b < LINE_BYTES; b++) r.data[8*b+:8] = memory_byte(base + b);
      foreach (reads[i]) if (reads[i].tag == r.tag) fail("read tag reused while in flight");
      begin
        int where;
        where = surface_tile(base);
        if (writes_to.exists(where) && writes_to[where] != 0) begin
          fail($sformatf("line %h read while a store of its tile is not acknowledged", base));
        end
        if (last_answer.exists(where) && cycle - last_answer[where] < 64) loads_after_store++;
        if (order_scene == 2 && !first_read_seen) begin
          first_read_seen = 1;
          if (writes.size() != 0) resumes_early++;
        end
      end
      rate_note(0, base);
      r.tile = load_tile;
      reads.push_back(r);
      lines_read++;
    end
    if (wr_req_valid && wr_req_ready) begin
      write_t w;
      w.due = cycle + Latency + $urandom_range(0, 40);
      if (handoff_scene != 0) w.due += 400;
      w.req = wr_req;
      if (order_scene != 0) w.due += (order_scene == 5) ? 1400 : 400;
      w.held = 0;
      if (held_scene != 0) w.due = cycle + 10;
      if (held_scene == 1 && !held_taken) begin
        w.due = cycle + HeldClocks;
        w.held = 1;
        held_taken = 1;
        held_out = 1;
      end
      foreach (writes[i]) begin
        if (writes[i].req.line == wr_req.line) begin
          fail("line written again before its write was acknowledged");
        end
        if (writes[i].req.tag == wr_req.tag) begin
          fail($sformatf("write tag %0d reused while in flight", wr_req.tag));
        end
      end
      begin
        int where;
        where = surface_tile(longint'(wr_req.line) << LINE_SHIFT);
        if (!writes_to.exists(where)) writes_to[where] = 0;
        writes_to[where]++;
      end
      writes.push_back(w);
      lines_written++;
      rate_note(1, longint'(wr_req.line) << LINE_SHIFT);
    end
  endtask

  task automatic memory_drive();
    rd_rsp_valid = 1'b0;
    rd_rsp = '0;
    wr_rsp_valid = 1'b0;
    wr_rsp = '0;
    rd_req_ready = rate_mode || ($urandom_range(0, 99) < ReadyRate);
    wr_req_ready = rate_mode
        || ($urandom_range(0, 99) < ((handoff_scene != 0 || early_scene) ? 8 : ReadyRate));
    // One read beat per cycle, any due tag
    for (int i = 0; i < reads.size(); i++) begin
      if (reads[i].due <= int'(cycle) && (rate_mode || $urandom_range(0, 3) != 0)) begin
        rd_rsp_valid = 1'b1;
        rd_rsp.tag = reads[i].tag;
        rd_rsp.resp = AXI_OKAY;
        if (handoff_scene == 4 && $urandom_range(0, 31) == 0) rd_rsp.resp = AXI_SLVERR;
        rd_rsp.last = reads[i].second;
        rd_rsp.data = reads[i].second ? reads[i].data[LINE_W-1:AXI_DATA_W]
                                      : reads[i].data[AXI_DATA_W-1:0];
        if (rate_mode) begin
          if (beats[reads[i].tile] == 0) beat_first[reads[i].tile] = cycle;
          beat_last[reads[i].tile] = cycle;
          beats[reads[i].tile]++;
        end
        if (reads[i].second && reads[i].held) held_out = 0;
        else if (reads[i].second && held_out && held_scene == 2) held_passed++;
        if (reads[i].second) reads.delete(i);
        else reads[i].second = 1;
        break;
      end
    end
    for (int i = 0; i < writes.size(); i++) begin
      if (writes[i].due <= int'(cycle) && (rate_mode || $urandom_range(0, 3) != 0)) begin
        longint base;
        base = longint'(writes[i].req.line) << LINE_SHIFT;
        for (int b = 0; b < LINE_BYTES; b++) begin
          if (writes[i].req.strb[b]) written[base+b] = writes[i].req.data[8*b+:8];
        end
        wr_rsp_valid = 1'b1;
        wr_rsp.tag   = writes[i].req.tag;
        wr_rsp.resp  = AXI_OKAY;
        if (writes[i].held) held_out = 0;
        else if (held_out && held_scene == 1) held_passed++;
        begin
          int where;
          where = surface_tile(base);
          writes_to[where]--;
          if (writes_to[where] == 0) last_answer[where] = cycle;
        end
        writes.delete(i);
        break;
      end
    end
  endtask

  // -----------------------------------------------------------------------------------------
  // Scenario
  // -----------------------------------------------------------------------------------------

  typedef struct {
    tile_cmd_t cmd;
    int model;
    int job;
    int pass;
    bit partial;
    bit first;
  } entry_t;
  entry_t entries[$];
  int next_entry;
  int jobs;
  int jobs_stored;
  int renders_out[NUM_TILE_SLOTS];
  int render_queue[NUM_TILE_SLOTS][$];

  // Slots handed out as the scheduler does: in turn within a slot layout, a buffer's slots
  // taking the upper block numbers, and at a change of layout the other buffer's first slot
  int sent_slot;
  int last_layout;
  int layout_of[NUM_TILE_SLOTS];
  int pass_of[NUM_TILE_SLOTS];
  int changes_down;
  int changes_up;
  int clears_apart;
  int most_in_buffer[3];

  function automatic bit deep_pass(pass_state_t p);
    int base;
    int used;
    base = 0;
    used = 0;
    if (!p.msaa4) return 0;
    for (int t = 0; t < MAX_TARGETS; t++) begin
      base += (p.target[t].format == FMT_RGBA16F) ? 2 : 1;
      if (p.target[t].enable) used = base;
    end
    return used > 4;
  endfunction

  function automatic int layout_key(pass_state_t p);
    return 2 * int'(p.tile_size) + int'(deep_pass(p));
  endfunction

  function automatic int slots_per_buffer(int layout);
    tile_size_e size;
    bit deep;
    size = tile_size_e'(layout / 2);
    deep = layout[0];
    if (size == TILE_16X16) return deep ? 2 : 4;
    if (size == TILE_32X16) return deep ? 1 : 2;
    return 1;
  endfunction

  function automatic int take_slot(int layout);
    if (layout != last_layout) return (sent_slot % 2 == 0) ? 1 : 0;
    return (sent_slot + 1) % (2 * slots_per_buffer(layout));
  endfunction

  // Block of the buffer: a slot's tile takes the run of blocks after those of the slots below it
  // in its buffer
  function automatic int buffer_block(int layout, int slot, int width, int height, int block);
    if (slots_per_buffer(layout) == 1) return block;
    return block + (slot / 2) * (width / 8) * (height / 8);
  endfunction

  function automatic logic [BLOCKS_PER_TILE_MAX-1:0] slot_mask(int layout, int slot, int width,
                                                               int height);
    logic [BLOCKS_PER_TILE_MAX-1:0] mask;
    mask = '0;
    for (int k = 0; k < (width / 8) * (height / 8); k++) begin
      mask[buffer_block(layout, slot, width, height, k)] = 1'b1;
    end
    return mask;
  endfunction

  function automatic int size_of(color_format_e format);
    return (format == FMT_RGBA16F) ? 8 : 4;
  endfunction

  // FP16 values with a fair share of small, huge, infinite and NaN ones
  function automatic logic [15:0] half_value();
    logic [15:0] v;
    unique case ($urandom_range(0, 7))
      0: v = 16'($urandom_range(0, 16'h07FF));
      1: v = 16'h7C00 | 16'($urandom_range(0, 3));
      2: v = 16'h7800 | 16'($urandom_range(0, 16'h03FF));
      default: v = 16'h3800 | 16'($urandom_range(0, 16'h07FF));
    endcase
    v[15] = ($urandom_range(0, 3) == 0);
    return v;
  endfunction

  // Colour layers of a 4x pass up to its last enabled target
  function automatic int layers_used();
    int base;
    int used;
    base = 0;
    used = 0;
    for (int t = 0; t < MAX_TARGETS; t++) begin
      base += (pass.target[t].format == FMT_RGBA16F) ? 2 : 1;
      if (pass.target[t].enable) used = base;
    end
    return used;
  endfunction

  // A streamed pass is 4x with a loaded, resolved first target, so that its empty tiles are
  // resolved from memory. A wide pass is 4x with more than four colour layers.
  task automatic make_pass(bit streamed, int rate_case);
    int cfg[48];
    int bytes;
    bit wide;
    pass = '0;
    pass.msaa4 = streamed || force_wide || 1'($urandom);
    wide = pass.msaa4 && !streamed && (force_wide || $urandom_range(0, 1) == 0);
    pass.tile_size = streamed ? TILE_16X16 : tile_size_e'($urandom_range(0, 2));
    if (wide) pass.tile_size = tile_size_e'($urandom_range(1, 2));
    pass.width = 13'($urandom_range(streamed ? 60 : 20, 90));
    pass.height = 13'($urandom_range(streamed ? 40 : 10, 70));
    // The early scene renders at least four tiles behind a slow write path, so that tiles take
    // their buffer while the store still reads the previous tile out
    if (early_scene) begin
      if (pass.width < 64) pass.width = 13'(64);
      if (pass.height < 40) pass.height = 13'(40);
    end
    tile_w = (pass.tile_size == TILE_16X16) ? 16 : 32;
    tile_h = (pass.tile_size == TILE_32X32) ? 32 : 16;
    tiles_x = (int'(pass.width) + tile_w - 1) / tile_w;
    tiles_y = (int'(pass.height) + tile_h - 1) / tile_h;
    bytes = 0;
    for (int t = 0; t < MAX_TARGETS; t++) begin
      target_cfg_t c;
      c = '0;
      c.enable = (t == 0) || ($urandom_range(0, 1) == 0) || wide;
      c.format = color_format_e'($urandom_range(0, 2));
      if (wide && t == MAX_TARGETS - 1) c.format = FMT_RGBA16F;
      c.load_op  = load_op_e'($urandom_range(0, 2));
      c.store_op = store_op_e'($urandom_range(0, 3));
      if (streamed && t == 0) begin
        c.format = color_format_e'($urandom_range(0, 1));
        if (streamed_passes % 2 == 1) c.format = FMT_RGBA16F;
        c.load_op  = LOAD_LOAD;
        c.store_op = ($urandom_range(0, 1) == 0) ? STORE_RESOLVE : STORE_BOTH;
      end
      c.base = 40'(32'h0010_0000 * (t + 1));
      c.ms_base = 40'(32'h0100_0000 * (t + 1));
      c.pitch =
          20'(((int'(pass.width) * size_of(c.format) + 63) / 64) * 64 + 64 * $urandom_range(0, 1));
      c.clear_color = {$urandom, $urandom};
      if (c.format == FMT_RGBA16F && $urandom_range(0, 3) == 0) begin
        for (int k = 0; k < 4; k++) c.clear_color[16*k+:16] = half_value();
      end
      pass.target[t] = c;
    end
    // The tile must hold the pass's layers: drop targets from the top until it does
    if (pass.msaa4) begin
      for (int t = MAX_TARGETS - 1; t > 0; t--) begin
        if (layers_used() > ((pass.tile_size == TILE_32X32) ? 4 : 8)) pass.target[t].enable = 1'b0;
      end
    end
    // The early scene stores its first target
    if (early_scene) pass.target[0].store_op = STORE_SAMPLES;
    // A rate pass has one RGBA8 target. Cases 1 and 2 load it and store nothing, at 1x and 4x,
    // and cases 3 and 4 clear it and store its samples (1x) or its resolve (4x), so that each
    // measured direction runs without waiting for the other.
    if (rate_case != 0) begin
      pass.msaa4 = (rate_case % 2 == 0);
      pass.tile_size = TILE_32X32;
      pass.width = 13'(64);
      pass.height = 13'(64);
      tile_w = 32;
      tile_h = 32;
      tiles_x = 2;
      tiles_y = 2;
      for (int t = 0; t < MAX_TARGETS; t++) pass.target[t].enable = (t == 0);
      pass.target[0].format = FMT_RGBA8;
      pass.target[0].load_op = (rate_case <= 2) ? LOAD_LOAD : LOAD_CLEAR;
      pass.target[0].store_op = (rate_case <= 2) ? STORE_NONE
                              : (pass.msaa4 ? STORE_RESOLVE : STORE_SAMPLES);
      pass.target[0].pitch = 20'(256);
    end
    // A held pass has one RGBA8 target in 32x32 tiles, so that every tile has many short lines
    if (held_scene != 0) begin
      pass.msaa4 = 1'b0;
      pass.tile_size = TILE_32X32;
      pass.width = 13'(128);
      pass.height = 13'(96);
      tile_w = 32;
      tile_h = 32;
      tiles_x = 4;
      tiles_y = 3;
      for (int t = 0; t < MAX_TARGETS; t++) pass.target[t].enable = (t == 0);
      pass.target[0].format = FMT_RGBA8;
      pass.target[0].load_op = (held_scene == 1) ? LOAD_CLEAR : LOAD_LOAD;
      pass.target[0].store_op = STORE_SAMPLES;
      pass.target[0].pitch = 20'(512);
    end
    // A busy scene loads and stores every target, so that scatter steps and store reads meet the
    // main port
    if (main_busy) begin
      for (int t = 0; t < MAX_TARGETS; t++) begin
        pass.target[t].load_op = LOAD_LOAD;
        if (pass.target[t].store_op == STORE_NONE) pass.target[t].store_op = STORE_SAMPLES;
      end
    end
    // The bottom tile row reaches at most four lines into the area, so that its lower blocks hold
    // no pixel inside it
    if (handoff_scene == 3) begin
      pass.msaa4 = 1'b0;
      pass.tile_size = TILE_16X16;
      tile_w = 16;
      tile_h = 16;
      tiles_x = (int'(pass.width) + tile_w - 1) / tile_w;
      for (int t = 0; t < MAX_TARGETS; t++) pass.target[t].enable = (t == 0);
      pass.target[0].format = FMT_RGBA8;
      pass.target[0].pitch = 20'(((int'(pass.width) * 4 + 63) / 64) * 64);
    end
    if (handoff_scene != 0) begin
      pass.height = 13'(tile_h * $urandom_range(1, 3) + $urandom_range(1, 4));
      tiles_y = (int'(pass.height) + tile_h - 1) / tile_h;
      for (int t = 0; t < MAX_TARGETS; t++) begin
        pass.target[t].load_op = (handoff_scene == 4) ? LOAD_LOAD : LOAD_CLEAR;
        if (handoff_scene == 2) pass.target[t].store_op = STORE_NONE;
        else if (pass.target[t].store_op == STORE_NONE) pass.target[t].store_op = STORE_SAMPLES;
      end
      handoff_passes++;
    end
    // Order scenes: one tile in three jobs, nine tiles in two, and two tiles in two or three,
    // scene 3 with every attachment cleared so that its untouched tile stores clear values
    if (order_scene == 5) begin
      pass.msaa4 = 1'b0;
      pass.tile_size = TILE_16X16;
      tile_w = 16;
      tile_h = 16;
      for (int t = 0; t < MAX_TARGETS; t++) pass.target[t].enable = (t == 0);
      pass.target[0].format = FMT_RGBA8;
      if (pass.target[0].store_op == STORE_NONE) pass.target[0].store_op = STORE_SAMPLES;
    end
    if (order_scene != 0) begin
      int columns;
      int rows;
      columns = (order_scene == 2) ? 3 : ((order_scene == 1) ? 1 : ((order_scene == 5) ? 40 : 2));
      rows = (order_scene == 2) ? 3 : 1;
      pass.width = 13'(tile_w * (columns - 1) + $urandom_range(1, tile_w));
      pass.height = 13'(tile_h * (rows - 1) + $urandom_range(1, tile_h));
      if (order_scene == 5) pass.height = 13'(1);
      tiles_x = columns;
      tiles_y = rows;
      for (int t = 0; t < MAX_TARGETS; t++) begin
        if (order_scene == 2 || order_scene == 3) pass.target[t].load_op = LOAD_CLEAR;
        pass.target[t].pitch = 20'(((int'(pass.width) * size_of(pass.target[t].format) + 63) / 64)
                                   * 64 + 64 * $urandom_range(0, 1));
      end
      if (order_scene == 3) pass.target[0].store_op = STORE_SAMPLES;
      order_passes++;
    end
    writes_to.delete();
    last_answer.delete();
    first_read_seen = 0;
    held_taken = 0;
    held_out = 0;
    if (wide && layers_used() > 4) wide_passes++;
    if (streamed) streamed_passes++;
    for (int t = 0; t < MAX_TARGETS; t++) begin
      if (pass.msaa4 && pass.target[t].enable && pass.target[t].format == FMT_RGBA16F
          && (pass.target[t].store_op == STORE_RESOLVE || pass.target[t].store_op == STORE_BOTH))
      begin
        half_resolves++;
        if (streamed && t == 0) half_streams++;
      end
    end
    pass.depth.enable = (rate_case == 0) && (handoff_scene != 3) && (order_scene != 5)
        && (held_scene == 0) && 1'($urandom);
    pass.depth.load_op = main_busy ? LOAD_LOAD : load_op_e'($urandom_range(0, 2));
    pass.depth.store_op = depth_store_e'($urandom_range(0, 1));
    if (handoff_scene != 0) begin
      pass.depth.load_op  = (handoff_scene == 4) ? LOAD_LOAD : LOAD_CLEAR;
      pass.depth.store_op = (handoff_scene == 2) ? DEPTH_STORE_DISCARD : DEPTH_STORE_STORE;
    end
    pass.depth.clear_depth = 24'($urandom);
    pass.depth.clear_stencil = 8'($urandom);
    pass.depth.base = 40'h80_0000;
    pass.depth.ms_base = 40'h800_0000;
    pass.depth.pitch = 20'(((int'(pass.width) * 4 + 63) / 64) * 64);
    if (order_scene == 2 || order_scene == 3) pass.depth.load_op = LOAD_CLEAR;
    // A chain pass has the slot layout its kind names, clears every attachment and stores it,
    // and takes surfaces of its own
    if (chain_scene) begin
      bit deep;
      longint offset;
      deep = (chain_kind == CHAIN_16_DEEP || chain_kind == CHAIN_32X16_DEEP);
      unique case (chain_kind)
        CHAIN_32X32: pass.tile_size = TILE_32X32;
        CHAIN_32X16, CHAIN_32X16_DEEP: pass.tile_size = TILE_32X16;
        default: pass.tile_size = TILE_16X16;
      endcase
      if (deep) begin
        pass.msaa4 = 1'b1;
        for (int t = 0; t < MAX_TARGETS; t++) pass.target[t].enable = 1'b1;
        pass.target[MAX_TARGETS-1].format = FMT_RGBA16F;
      end else if (pass.msaa4) begin
        for (int t = MAX_TARGETS - 1; t > 0; t--) begin
          if (layers_used() > 4) pass.target[t].enable = 1'b0;
        end
      end
      tile_w = (pass.tile_size == TILE_16X16) ? 16 : 32;
      tile_h = (pass.tile_size == TILE_32X32) ? 32 : 16;
      tiles_x = (int'(pass.width) + tile_w - 1) / tile_w;
      tiles_y = (int'(pass.height) + tile_h - 1) / tile_h;
      offset = longint'(chain.size()) * 64'h1000_0000;
      for (int t = 0; t < MAX_TARGETS; t++) begin
        pass.target[t].load_op = LOAD_CLEAR;
        if (pass.target[t].store_op == STORE_NONE) pass.target[t].store_op = STORE_SAMPLES;
        pass.target[t].pitch = 20'(((int'(pass.width) * size_of(pass.target[t].format) + 63) / 64)
                                   * 64);
        pass.target[t].base = pass.target[t].base + 40'(offset);
        pass.target[t].ms_base = pass.target[t].ms_base + 40'(offset);
      end
      pass.depth.load_op = LOAD_CLEAR;
      pass.depth.store_op = DEPTH_STORE_STORE;
      pass.depth.base = pass.depth.base + 40'(offset);
      pass.depth.ms_base = pass.depth.ms_base + 40'(offset);
    end
    cfg[0] = int'(pass.msaa4);
    cfg[1] = tile_w;
    cfg[2] = tile_h;
    cfg[3] = int'(pass.width);
    cfg[4] = int'(pass.height);
    for (int t = 0; t < 4; t++) begin
      cfg[5+9*t+0] = int'(pass.target[t].enable);
      cfg[5+9*t+1] = int'(pass.target[t].format);
      cfg[5+9*t+2] = int'(pass.target[t].load_op);
      cfg[5+9*t+3] = int'(pass.target[t].store_op);
      cfg[5+9*t+4] = int'(pass.target[t].base);
      cfg[5+9*t+5] = int'(pass.target[t].ms_base);
      cfg[5+9*t+6] = int'(pass.target[t].pitch);
      cfg[5+9*t+7] = int'(pass.target[t].clear_color[31:0]);
      cfg[5+9*t+8] = int'(pass.target[t].clear_color[63:32]);
    end
    cfg[41] = int'(pass.depth.enable);
    cfg[42] = int'(pass.depth.load_op);
    cfg[43] = int'(pass.depth.store_op);
    cfg[44] = int'({pass.depth.clear_stencil, pass.depth.clear_depth});
    cfg[45] = int'(pass.depth.base);
    cfg[46] = int'(pass.depth.ms_base);
    cfg[47] = int'(pass.depth.pitch);
    resolve_model_pass(cfg);
    chain.push_back('{pass: pass, tile_w: tile_w, tile_h: tile_h});
  endtask

  // An empty tile of the last render needs work for cleared, stored attachments, and at 4x for a
  // resolve store of samples that memory holds
  function automatic bit empty_needs_command(bit touched);
    for (int t = 0; t < MAX_TARGETS; t++) begin
      if (pass.msaa4 && pass.target[t].enable && (touched || pass.target[t].load_op == LOAD_LOAD)
          && (pass.target[t].store_op == STORE_RESOLVE || pass.target[t].store_op == STORE_BOTH))
        return 1;
    end
    if (touched) return 0;
    for (int t = 0; t < MAX_TARGETS; t++) begin
      if (pass.target[t].enable && pass.target[t].load_op == LOAD_CLEAR
          && pass.target[t].store_op != STORE_NONE)
        return 1;
    end
    return pass.depth.enable && pass.depth.load_op == LOAD_CLEAR
        && pass.depth.store_op == DEPTH_STORE_STORE;
  endfunction

  // Jobs of the last pass made, numbered on from the jobs before; each job ends with a rendered
  // tile
  task automatic make_jobs(bit streamed);
    bit touched[int];
    int count;
    int pass_jobs;
    int last_layers;
    pass_jobs = streamed ? 2 : ((rate_mode || handoff_scene != 0 || early_scene || chain_scene
                                 || held_scene != 0) ? 1 : $urandom_range(1, 3));
    if (handoff_scene == 4) pass_jobs = $urandom_range(1, 2);
    if (order_scene == 1) pass_jobs = 3;
    else if (order_scene == 4) pass_jobs = $urandom_range(2, 3);
    else if (order_scene != 0) pass_jobs = 2;
    last_layers = 0;
    for (int t = 0; t < MAX_TARGETS; t++) if (pass.target[t].enable) last_layers = t + 1;
    for (int j = 0; j < pass_jobs; j++) begin
      bit partial;
      int last_tile;
      partial   = (j != pass_jobs - 1);
      last_tile = tiles_x * tiles_y - 1;
      for (int n = 0; n <= last_tile; n++) begin
        int tx;
        int ty;
        bit render;
        bit tile_touched;
        entry_t e;
        tx = n % tiles_x;
        ty = n / tiles_x;
        render = (n == last_tile) || rate_mode || (handoff_scene != 0) || early_scene
            || (held_scene != 0) || ($urandom_range(0, streamed ? 1 : 2) != 0);
        if (order_scene == 2 && j == 0) render = 1;
        tile_touched = touched.exists(n);
        if (order_scene == 3 && !partial && n == 0) tile_touched = 0;
        if (!render) begin
          if (partial || !empty_needs_command(tile_touched)) continue;
          if (pass.msaa4 && pass.target[0].enable && (pass.target[0].store_op == STORE_RESOLVE
                                                      || pass.target[0].store_op == STORE_BOTH)) begin
            if (tile_touched) streamed_touched++;
            else if (pass.target[0].load_op == LOAD_LOAD) streamed_loaded++;
          end
        end
        e.cmd = '0;
        e.cmd.kind = render ? TCMD_RENDER : TCMD_EMPTY;
        e.cmd.touched = tile_touched;
        e.cmd.tile.tx = 8'(tx);
        e.cmd.tile.ty = 8'(ty);
        e.cmd.tile.job_slot = 1'(jobs + j);
        e.cmd.tile.last_of_job = (n == last_tile);
        e.cmd.tile.msaa4 = pass.msaa4;
        e.cmd.tile.tile_size = pass.tile_size;
        e.cmd.tile.targets = (TARGET_IDX_W + 1)'(last_layers);
        for (int t = 0; t < MAX_TARGETS; t++) e.cmd.tile.formats[t] = pass.target[t].format;
        e.cmd.tile.width = pass.width;
        e.cmd.tile.height = pass.height;
        e.job = jobs + j;
        e.pass = chain.size() - 1;
        e.partial = partial;
        e.first = (j == 0);
        e.model = resolve_model_command(int'(!render), int'(tile_touched), int'(partial), tx, ty);
        entries.push_back(e);
        if (render && partial) touched[n] = 1;
      end
    end
    jobs += pass_jobs;
  endtask

  // -----------------------------------------------------------------------------------------
  // Renderer: writes random samples into a loaded tile, then lets its blocks drain while the next
  // tile of the slot starts
  // -----------------------------------------------------------------------------------------

  typedef struct {
    int slot;
    int x;
    int y;
    int s;
    logic [63:0] value;
  } sample_t;

  typedef enum {
    R_IDLE,
    R_WRITE,
    R_ISSUED
  } render_e;
  render_e render_state[NUM_TILE_SLOTS];
  int render_entry[NUM_TILE_SLOTS];
  int render_tx[NUM_TILE_SLOTS];
  int render_ty[NUM_TILE_SLOTS];
  pass_info_t render_info[NUM_TILE_SLOTS];
  bit fast_drain[NUM_TILE_SLOTS];
  sample_t render_samples[NUM_TILE_SLOTS][$];
  logic [NUM_TILE_SLOTS-1:0][BLOCKS_PER_TILE_MAX-1:0] slot_busy;
  logic [NUM_TILE_SLOTS-1:0][BLOCKS_PER_TILE_MAX-1:0] drain_busy;
  bit in_flight[NUM_TILE_SLOTS];

  // Tile buffer position of a sample of attachment `att` (4 for depth) in tile slot `tile_slot`,
  // as the pixel specification lays it out
  task automatic locate(pass_info_t info, int tile_slot, int att, int x, int y, int s, int upper,
                        output int bank, output int addr, output int lane);
    int lx;
    int ly;
    int block;
    int qx;
    int qy;
    int p;
    int q;
    int layer;
    lx = x % info.tile_w;
    ly = y % info.tile_h;
    block = (ly / 8) * (info.tile_w / 8) + lx / 8;
    block = buffer_block(layout_key(info.pass), tile_slot, info.tile_w, info.tile_h, block);
    qx = (lx % 8) / 2;
    qy = (ly % 8) / 2;
    p = (ly % 2) * 2 + lx % 2;
    q = block * 4 + (qy / 2) * 2 + qx / 2;
    bank = (qy % 2) * 2 + qx % 2;
    if (att == 4) begin
      addr = q;
      lane = 4 * p + s;
      return;
    end
    if (!info.pass.msaa4) begin
      layer = att;
      lane  = 4 * p + upper;
    end else begin
      layer = 0;
      for (int u = 0; u < att; u++) layer += (info.pass.target[u].format == FMT_RGBA16F) ? 2 : 1;
      if (info.pass.target[att].format == FMT_RGBA16F) begin
        layer += s / 2;
        lane = 4 * p + 2 * (s % 2) + upper;
      end else begin
        lane = 4 * p + s;
      end
    end
    addr = ((layer % 4) << 6) | ((((q >> 5) & 1) | ((layer >> 2) & 1)) << 5)
         | ((((q >> 4) & 1) | ((layer >> 3) & 1)) << 4) | (q & 15);
  endtask

  task automatic start_render(int b);
    entry_t e;
    pass_info_t info;
    int count;
    e = entries[render_queue[b].pop_front()];
    info = chain[e.pass];
    render_entry[b] = e.model;
    render_info[b] = info;
    render_tx[b] = int'(e.cmd.tile.tx);
    fast_drain[b] = 1'($urandom);
    render_ty[b] = int'(e.cmd.tile.ty);
    render_samples[b].delete();
    count = rate_mode ? 0 : $urandom_range(0, 200);
    if (order_scene == 5) count = $urandom_range(0, 3);
    if (handoff_scene != 0) begin
      count = (e.cmd.tile.tx == 0 && e.cmd.tile.ty == 0) ? 200
            : $urandom_range(0, (handoff_scene == 3) ? 24 : ((handoff_scene == 4) ? 60 : 3));
    end
    if (chain_scene) count = $urandom_range(0, 12);
    for (int i = 0; i < count; i++) begin
      sample_t smp;
      smp.slot = $urandom_range(0, 4);
      if (smp.slot == 4 && !info.pass.depth.enable) continue;
      if (smp.slot < 4 && !info.pass.target[smp.slot].enable) continue;
      smp.x = int'(e.cmd.tile.tx) * info.tile_w + $urandom_range(0, info.tile_w - 1);
      smp.y = int'(e.cmd.tile.ty) * info.tile_h + $urandom_range(0, info.tile_h - 1);
      smp.s = info.pass.msaa4 ? $urandom_range(0, 3) : 0;
      smp.value = {$urandom, $urandom};
      if (smp.slot < 4 && info.pass.target[smp.slot].format == FMT_RGBA16F
          && $urandom_range(0, 1) == 0) begin
        for (int k = 0; k < 4; k++) smp.value[16*k+:16] = half_value();
      end
      if (smp.slot == 4 || info.pass.target[smp.slot].format != FMT_RGBA16F) smp.value[63:32] = '0;
      render_samples[b].push_back(smp);
      resolve_model_sample(e.model, smp.slot, smp.x, smp.y, smp.s, longint'(smp.value));
    end
    slot_busy[b] = '0;
    render_state[b] = R_WRITE;
  endtask

  // One sample per cycle through the main ports. A sample may be written once the resolve unit
  // reports its block of the buffer ready, which a tile that takes its slot during the previous
  // tile's drain and store waits for. The block is busy from then until the tile drains.
  function automatic int sample_block(int b, sample_t smp);
    int lx;
    int ly;
    int block;
    lx = smp.x - render_tx[b] * render_info[b].tile_w;
    ly = smp.y - render_ty[b] * render_info[b].tile_h;
    block = (ly / 8) * (render_info[b].tile_w / 8) + lx / 8;
    return buffer_block(layout_key(render_info[b].pass), b, render_info[b].tile_w,
                        render_info[b].tile_h, block);
  endfunction

  task automatic render_drive();
    bl_wr_valid = '0;
    dp_wr_valid = '0;
    for (int b = 0; b < NUM_TILE_SLOTS; b++) begin
      // Old tiles drain after their marker, half of them at once
      if (fast_drain[b] || rate_mode) drain_busy[b] = '0;
      if (drain_busy[b] != '0 && $urandom_range(0, 3) == 0) begin
        drain_busy[b][$urandom_range(0, BLOCKS_PER_TILE_MAX - 1)] = 1'b0;
      end
      if (render_state[b] == R_WRITE) begin
        logic [BLOCKS_PER_TILE_MAX-1:0] mask;
        int k;
        // Groups without samples make ready blocks busy as well
        mask = slot_mask(layout_key(render_info[b].pass), b, render_info[b].tile_w,
                         render_info[b].tile_h);
        k = $urandom_range(0, BLOCKS_PER_TILE_MAX - 1);
        if (mask[k] && block_ready[b%2][k] && $urandom_range(0, 3) == 0) slot_busy[b][k] = 1'b1;
        if (render_samples[b].size() == 0) begin
          if (tile_issued[b]) fail("marker of a tile while the slot's last marker is still set");
          tile_issued[b]  = 1'b1;
          render_state[b] = R_ISSUED;
          drain_busy[b]   = drain_busy[b] | slot_busy[b];
          slot_busy[b]    = '0;
        end else if (!(bl_wr_valid != '0 || dp_wr_valid != '0) && $urandom_range(0, 1) == 0
                     && block_ready[b%2][sample_block(b, render_samples[b][0])]) begin
          sample_t smp;
          int bank;
          int addr;
          int lane;
          tb_wr_req_t w;
          smp = render_samples[b].pop_front();
          slot_busy[b][sample_block(b, smp)] = 1'b1;
          w = '0;
          w.buffer = 1'(b % 2);
          for (int h = 0; h < 2; h++) begin
            if (h == 1 && (smp.slot == 4 || render_info[b].pass.target[smp.slot].format
                                            != FMT_RGBA16F)) break;
            locate(render_info[b], b, smp.slot, smp.x, smp.y, smp.s, h, bank, addr, lane);
            w.addr = 8'(addr);
            w.lane_en[lane] = 1'b1;
            w.data[32*lane+:32] = smp.value[32*h+:32];
          end
          if (smp.slot == 4) begin
            dp_wr_valid[bank] = 1'b1;
            dp_wr[bank] = w;
          end else begin
            bl_wr_valid[bank] = 1'b1;
            bl_wr[bank] = w;
          end
        end
      end else if (render_state[b] == R_ISSUED) begin
        if (!tile_issued[b]) render_state[b] = R_IDLE;
      end
    end
    block_busy = '0;
    for (int b = 0; b < NUM_TILE_SLOTS; b++) begin
      block_busy[b%2] = block_busy[b%2] | slot_busy[b] | drain_busy[b];
    end
  endtask

  // Main port traffic of a busy scene: reads of either buffer and writes that enable no lane, in
  // the banks the renderer leaves free. A write without lanes keeps every word's value, because a
  // fast-cleared word is filled with the value it reads as, so the memory image stays the
  // model's while the resolve unit loses grants. Clear cycles are left alone, as in the design.
  bit main_busy;
  int unsigned scatter_held;
  int unsigned reads_held;

  task automatic main_drive();
    bl_rd_valid = '0;
    dp_rd_valid = '0;
    if (!main_busy) return;
    for (int k = 0; k < TB_BANKS; k++) begin
      logic buffer;
      buffer = 1'($urandom);
      if (clear_valid && clear_slot[0] == buffer) continue;
      if (mark_valid && mark_slot[0] == buffer) continue;
      if (!bl_wr_valid[k] && $urandom_range(0, 1) == 0) begin
        bl_wr_valid[k] = 1'b1;
        bl_wr[k] = '0;
        bl_wr[k].buffer = buffer;
        bl_wr[k].addr = 8'($urandom);
        bl_wr[k].data = {16{$urandom}};
      end
      if (!dp_wr_valid[k] && $urandom_range(0, 1) == 0) begin
        dp_wr_valid[k] = 1'b1;
        dp_wr[k] = '0;
        dp_wr[k].buffer = buffer;
        dp_wr[k].addr = 8'($urandom_range(0, 63));
        dp_wr[k].data = {16{$urandom}};
      end
      if ($urandom_range(0, 1) == 0) begin
        bl_rd_valid[k] = 1'b1;
        bl_rd[k].buffer = buffer;
        bl_rd[k].addr = 8'($urandom);
      end
      if ($urandom_range(0, 1) == 0) begin
        dp_rd_valid[k] = 1'b1;
        dp_rd[k].buffer = buffer;
        dp_rd[k].addr = 8'($urandom_range(0, 63));
      end
    end
  endtask

  // Grants held back from the resolve unit
  task automatic count_held();
    if ((cwr_valid & ~cwr_gnt) != '0 || (dwr_valid & ~dwr_gnt) != '0) scatter_held++;
    if ((crd_valid & ~crd_gnt) != '0 || (drd_valid & ~drd_gnt) != '0) reads_held++;
  endtask

  // -----------------------------------------------------------------------------------------
  // Command sender and cycle loop
  // -----------------------------------------------------------------------------------------

  bit cmd_taken;
  int unsigned early_tiles;
  int unsigned order_full;
  bit all_ready_seen[NUM_TILE_SLOTS];
  bit landing[NUM_TILE_SLOTS];

  task automatic edge_events();
    cmd_taken = tcmd_valid && tcmd_ready;
    memory_edge();
    if (!rst_n) return;
    // The testbench looks into the prepare stage to see a tile take its slot while the store
    // still holds blocks of the slot's previous tile
    if (dut.prep_go && dut.cmd_held != '0) early_tiles++;
    if (!dut.u_order.room_o) order_full++;
    if (cmd_taken) next_entry++;
    // The store reads a block out only once every group of its tile has drained
    for (int k = 0; k < TB_BANKS; k++) begin
      if (drd_valid[k] && drd_gnt[k] && block_busy[drd[k].buffer][drd[k].addr[5:2]]) begin
        fail("depth read out of a block still in flight");
      end
    end
    for (int b = 0; b < NUM_TILE_SLOTS; b++) begin
      logic [BLOCKS_PER_TILE_MAX-1:0] mask;
      if (tile_loaded[b]) begin
        if (rate_mode) landing[b] = 1;
        if (tile_issued[b]) fail("tile loaded while the slot's last marker is still issued");
        if (render_state[b] != R_IDLE) fail("tile loaded while the slot's last tile renders");
        if (render_queue[b].size() == 0) fail("tile loaded without a command");
        else start_render(b);
        in_flight[b] = 1;
      end
      mask = slot_mask(layout_key(render_info[b].pass), b, render_info[b].tile_w,
                       render_info[b].tile_h);
      if (landing[b] && (block_ready[b%2] & mask) == mask) begin
        landing[b] = 0;
        if (tiles_loaded < 4) loaded_at[tiles_loaded++] = cycle;
      end
      // The store takes a tile, and so frees its slot, only once every block of it is ready
      if ((block_ready[b%2] & mask) == mask) all_ready_seen[b] = 1;
      if (slot_free[b]) begin
        if (!all_ready_seen[b]) fail("slot freed before every block of it was ready");
        if (!tile_issued[b] || !tile_issued_clear[b]) fail("slot freed without its marker");
        all_ready_seen[b] = 0;
        in_flight[b] = 0;
        if (renders_out[b] == 0) fail("slot freed twice");
        else renders_out[b]--;
      end
      if (tile_issued_clear[b]) begin
        if (!slot_free[b]) fail("marker flag dropped without the slot's free");
        tile_issued[b] = 1'b0;
      end
    end
    // Slots of one buffer holding tiles at once, by tile size
    for (int buffer = 0; buffer < NUM_TILE_BUFFERS; buffer++) begin
      int held;
      held = 0;
      for (int b = buffer; b < NUM_TILE_SLOTS; b += 2) held += int'(in_flight[b]);
      for (int b = buffer; b < NUM_TILE_SLOTS; b += 2) begin
        if (in_flight[b]) begin
          int size;
          size = int'(render_info[b].pass.tile_size);
          if (held > most_in_buffer[size]) most_in_buffer[size] = held;
        end
      end
    end
    if (job_stored) begin
      if (int'(job_stored_slot) != jobs_stored % 2) fail("job stored out of order");
      jobs_stored++;
    end
  endtask

  // The testbench looks into the store only to time its commands
  function automatic bit last_release(int b);
    logic [BLOCKS_PER_TILE_MAX-1:0] pair_blocks;
    if (!dut.u_store.release_pop || dut.u_store.release_head.buffer != 1'(b)) return 0;
    pair_blocks = BLOCKS_PER_TILE_MAX'(2'b11) << (2 * dut.u_store.release_head.pair);
    return dut.held[b] == pair_blocks;
  endfunction

  task automatic command_drive();
    if (tcmd_valid && !cmd_taken) return;
    tcmd_valid = 1'b0;
    if (next_entry >= entries.size()) return;
    begin
      entry_t e;
      pass_state_t p;
      int layout;
      int slot;
      e = entries[next_entry];
      p = chain[e.pass].pass;
      layout = layout_key(p);
      slot = take_slot(layout);
      // A job's slot is reused only after the job two back was stored
      if (e.job >= 2 && jobs_stored < e.job - 1) return;
      // Renders go ahead of their slot's free, as the scheduler sends them, except in the
      // hand-off scenes, which time each render to its slot's free
      if (e.cmd.kind == TCMD_RENDER && renders_out[slot] != 0 && handoff_scene != 0) return;
      if (handoff_scene != 0 && e.cmd.kind == TCMD_RENDER) begin
        // Hold the command while the other buffer is still read out and send it in the clock
        // that releases its last pair. The new tile's clear then meets the read-out and the
        // store's take of the other buffer's next tile.
        if (!last_release(1 - slot % 2)) begin
          if (dut.held[1-slot%2] != '0) return;
          if ($urandom_range(0, 3) == 0) return;
        end else begin
          timed_clears++;
        end
      end else if (!rate_mode && $urandom_range(0, 3) == 0) begin
        return;
      end
      job_table[e.job%2].pass = p;
      job_table[e.job%2].partial = e.partial;
      job_table[e.job%2].first_of_pass = e.first;
      job_table[e.job%2].job_id = 32'(e.job);
      if (e.cmd.kind == TCMD_RENDER) begin
        int older;
        older = 0;
        for (int b = 0; b < NUM_TILE_SLOTS; b++) older += renders_out[b];
        if (layout != last_layout && older != 0 && last_layout >= 0) begin
          if (slots_per_buffer(layout) < slots_per_buffer(last_layout)) changes_down++;
          else changes_up++;
        end
        // Another slot of the buffer still holds a tile of a pass with other clear values
        for (int b = slot % 2; b < NUM_TILE_SLOTS; b += 2) begin
          if (b != slot && renders_out[b] != 0 && pass_of[b] != e.pass
              && layout_of[b] == layout
              && chain[pass_of[b]].pass.target[0].clear_color != p.target[0].clear_color) begin
            clears_apart++;
            break;
          end
        end
        e.cmd.tile.slot = SLOT_W'(slot);
        sent_slot = slot;
        last_layout = layout;
        layout_of[slot] = layout;
        pass_of[slot] = e.pass;
        renders_out[slot]++;
        render_queue[slot].push_back(next_entry);
      end
      tcmd_valid = 1'b1;
      tcmd = e.cmd;
    end
  endtask

  // A scenario is one pass, or the passes of chain_plan back to back
  task automatic run_scenario(bit reset_midway, bit streamed, int rate_case);
    int limit;
    chain.delete();
    entries.delete();
    next_entry = 0;
    jobs = 0;
    jobs_stored = 0;
    renders_out = '{default: 0};
    for (int b = 0; b < NUM_TILE_SLOTS; b++) render_queue[b].delete();
    written.delete();
    resolve_model_reset();
    chain_scene = (chain_plan.size() != 0);
    if (chain_scene) begin
      foreach (chain_plan[i]) begin
        chain_kind = chain_plan[i];
        make_pass(0, 0);
        make_jobs(0);
      end
      chain_passes += chain_plan.size();
    end else begin
      make_pass(streamed, rate_case);
      make_jobs(streamed);
    end
    limit = cycle + 400000;
    while ((jobs_stored < jobs || busy) && int'(cycle) < limit) begin
      @(posedge clk);
      count_held();
      edge_events();
      cycle++;
      @(negedge clk);
      memory_drive();
      if (rst_n) begin
        render_drive();
        main_drive();
        command_drive();
      end
      if (reset_midway && jobs_stored == 0 && next_entry > entries.size() / 2) begin
        // Reset together with the memory side: in-flight transfers are dropped
        rst_n = 1'b0;
        reads.delete();
        writes.delete();
        writes_to.delete();
        last_answer.delete();
        rd_rsp_valid = 1'b0;
        wr_rsp_valid = 1'b0;
        tcmd_valid   = 1'b0;
        bl_rd_valid  = '0;
        dp_rd_valid  = '0;
        tile_issued  = '0;
        block_busy   = '0;
        slot_busy    = '0;
        drain_busy   = '0;
        in_flight    = '{default: 0};
        render_state = '{default: R_IDLE};
        sent_slot    = 1;
        last_layout  = -1;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        if (order_scene == 2) order_resumes += first_read_seen;
        return;
      end
    end
    if (order_scene == 2) order_resumes += first_read_seen;
    if (int'(cycle) >= limit) fail("scenario did not finish");
    repeat (20) @(negedge clk);
    resolve_model_run();
    check_memory();
  endtask

  // Each rate pass is four 32x32 tiles of one RGBA8 target, loaded or stored back to back with
  // a memory that is always ready and returns one beat per clock. The rates are taken in steady
  // state, from the first event of tile 1 to the last event of tile 3, so that a gap between
  // tiles counts: returned load beats, which stop when the unit runs out of tags, and store
  // requests. Loads must run at 32 B/clk at 1x and 4x, and stores of RGBA8 samples and of their
  // resolve at 44 B/clk. The clocks from a tile's first returned beat to the clock in which every block
  // of it is ready are printed as the load latency.
  localparam real StoreRowRate = 44.0;

  task automatic run_rates();
    string names[5] = '{"", "1x RGBA8 load", "4x RGBA8 load", "1x RGBA8 store", "4x RGBA8 resolve store"};
    real rate[5];
    for (int rate_case = 1; rate_case <= 4; rate_case++) begin
      int unsigned lines;
      int unsigned clocks;
      span_lines = '{default: 0};
      beats = '{default: 0};
      tiles_loaded = 0;
      run_scenario(0, 0, rate_case);
      rate[rate_case] = 0.0;
      if (rate_case <= 2) begin
        int unsigned tile_clocks;
        if (tiles_loaded != 4 || beats[1] == 0 || beats[3] == 0) begin
          fail($sformatf("%s: the pass did not load four tiles", names[rate_case]));
          continue;
        end
        lines = (beats[1] + beats[2] + beats[3]) / 2;
        clocks = beat_last[3] - beat_first[1] + 1;
        tile_clocks = 0;
        for (int tile = 0; tile < 4; tile++) tile_clocks += loaded_at[tile] - beat_first[tile] + 1;
        rate[rate_case] = 64.0 * real'(lines) / real'(clocks);
        $display("resolve rate: %s %0.1f B/clk (%0d lines in %0d clocks), latency %0d clocks %s",
                 names[rate_case], rate[rate_case], lines, clocks, tile_clocks / 4,
                 "a tile from first beat to every block ready");
      end else begin
        if (span_lines[1][1] == 0 || span_lines[1][3] == 0) begin
          fail($sformatf("%s: the pass did not store four tiles", names[rate_case]));
          continue;
        end
        lines = span_lines[1][1] + span_lines[1][2] + span_lines[1][3];
        clocks = span_last[1][3] - span_first[1][1] + 1;
        rate[rate_case] = 64.0 * real'(lines) / real'(clocks);
        $display("resolve rate: %s %0.1f B/clk (%0d lines in %0d clocks)", names[rate_case],
                 rate[rate_case], lines, clocks);
      end
      if (rate[rate_case] < 32.0) begin
        miss($sformatf("%s at %0.1f B/clk, below 32 B/clk", names[rate_case], rate[rate_case]));
      end
      // Stores read whole bank rows, four lines a port cycle, so with memory always ready they
      // must beat the 32 B/clk of reading a quad pair per clock
      if (rate_case >= 3 && rate[rate_case] < StoreRowRate) begin
        miss($sformatf("%s at %0.1f B/clk, below the %0.1f B/clk of bank-row reads",
                       names[rate_case], rate[rate_case], StoreRowRate));
      end
    end
  endtask

  // Chains that change the slot layout to fewer slots a buffer and back, and pairs of passes of
  // one layout with other clear values
  task automatic run_chains(int count);
    for (int i = 0; i < count; i++) begin
      chain_kind_e fewer;
      fewer = chain_kind_e'((i % 3 == 0) ? CHAIN_32X32 : ((i % 3 == 1) ? CHAIN_16_DEEP
                                                                       : CHAIN_32X16_DEEP));
      chain_plan = '{CHAIN_16, CHAIN_16, fewer, CHAIN_32X16, CHAIN_32X16, CHAIN_16};
      run_scenario(0, 0, 0);
    end
    chain_plan.delete();
  endtask

  task automatic check_region(string surface, longint base, longint pitch, int rows);
    for (int y = 0; y < rows; y++) begin
      for (longint b = 0; b < pitch; b++) begin
        longint addr;
        logic [7:0] want;
        addr = base + longint'(y) * pitch + b;
        want = 8'(resolve_model_byte(addr));
        if (memory_byte(addr) !== want) begin
          $display("  pass: msaa4 %0d tile %s area %0dx%0d", pass.msaa4, pass.tile_size.name(),
                   pass.width, pass.height);
          for (int t = 0; t < MAX_TARGETS; t++) begin
            $display("  target %0d: enable %0d %s %s %s", t, pass.target[t].enable,
                     pass.target[t].format.name(), pass.target[t].load_op.name(),
                     pass.target[t].store_op.name());
          end
          fail($sformatf("%s, row %0d byte %0d: memory %h is %h, want %h", surface, y, b, addr,
                         memory_byte(addr), want));
        end
      end
    end
  endtask

  task automatic check_memory();
    foreach (chain[i]) begin
      pass = chain[i].pass;
      check_pass();
    end
  endtask

  task automatic check_pass();
    int rows;
    rows = int'(pass.height) + 2;
    for (int t = 0; t < MAX_TARGETS; t++) begin
      check_region($sformatf("target %0d", t), longint'(pass.target[t].base),
                   longint'(pass.target[t].pitch), rows);
      if (pass.msaa4) begin
        check_region($sformatf("target %0d samples", t), longint'(pass.target[t].ms_base),
                     4 * longint'(pass.target[t].pitch), rows);
      end
    end
    if (pass.msaa4) begin
      check_region("depth samples", longint'(pass.depth.ms_base), 4 * longint'(pass.depth.pitch),
                   rows);
    end else begin
      check_region("depth", longint'(pass.depth.base), longint'(pass.depth.pitch), rows);
    end
  endtask

  initial begin
    int seed;
    int scenarios;
    misses = 0;
    cycle = 0;
    lines_read = 0;
    lines_written = 0;
    streamed_touched = 0;
    streamed_loaded = 0;
    wide_passes = 0;
    streamed_passes = 0;
    half_resolves = 0;
    half_streams = 0;
    early_tiles = 0;
    order_full = 0;
    fast_reads = 0;
    rst_n = 1'b0;
    tcmd_valid = 1'b0;
    tcmd = '0;
    job_table = '0;
    block_busy = '0;
    tile_issued = '0;
    bl_wr_valid = '0;
    bl_wr = '0;
    dp_wr_valid = '0;
    dp_wr = '0;
    bl_rd_valid = '0;
    bl_rd = '0;
    dp_rd_valid = '0;
    dp_rd = '0;
    main_busy = 0;
    scatter_held = 0;
    reads_held = 0;
    rd_req_ready = 1'b0;
    wr_req_ready = 1'b0;
    rd_rsp_valid = 1'b0;
    rd_rsp = '0;
    wr_rsp_valid = 1'b0;
    wr_rsp = '0;
    render_state = '{default: R_IDLE};
    slot_busy = '0;
    drain_busy = '0;
    in_flight = '{default: 0};
    render_info = '{default: '{pass: '0, tile_w: 32, tile_h: 32}};
    sent_slot = 1;
    last_layout = -1;
    changes_down = 0;
    changes_up = 0;
    clears_apart = 0;
    most_in_buffer = '{default: 0};
    chain_passes = 0;
    chain_scene = 0;
    held_scene = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    rate_mode = $test$plusargs("rate");
    if (rate_mode) begin
      run_rates();
    end else if ($test$plusargs("handoff_load")) begin
      for (int i = 0; i < 12; i++) begin
        handoff_scene = 4;
        fast_reads = (i % 2 == 1);
        run_scenario(i % 4 == 3, 0, 0);
      end
      handoff_scene = 0;
      fast_reads = 0;
    end else if ($test$plusargs("order")) begin
      for (int i = 0; i < 20; i++) begin
        order_scene = (i % 5) + 1;
        run_scenario(i == 11, 0, 0);
      end
      order_scene = 0;
    end else if ($test$plusargs("chain")) begin
      run_chains(12);
    end else if ($test$plusargs("handoff")) begin
      for (int i = 0; i < 12; i++) begin
        handoff_scene = (i % 3) + 1;
        run_scenario(0, 0, 0);
      end
      handoff_scene = 0;
    end else begin
      scenarios = 12;
      for (int i = 0; i < scenarios; i++) begin
        force_wide  = (i == 1);
        early_scene = (i == 3);
        run_scenario(i == 2, i >= scenarios - 2, 0);
      end
      force_wide  = 0;
      early_scene = 0;
      main_busy  = 1;
      for (int i = 0; i < 2; i++) run_scenario(0, 0, 0);
      main_busy = 0;
      run_chains(6);
      // Past the held response, more stores must come back than half the tag range and more
      // loads than there are load tags, so that tags handed out by a count would come round
      for (int i = 1; i <= 2; i++) begin
        string name;
        int unsigned reach;
        if (i == 1) begin
          name  = "store write";
          reach = (1 << MEM_TAG_W) / 2;
        end else begin
          name  = "load read";
          reach = dm_resolve_pkg::LOAD_TAGS;
        end
        held_scene = i;
        held_passed = 0;
        run_scenario(0, 0, 0);
        if (held_passed <= reach) begin
          fail($sformatf("held %s: %0d responses came back past it, want more than %0d", name,
                         held_passed, reach));
        end
        $display("resolve: held %s, %0d responses came back past it", name, held_passed);
      end
      held_scene = 0;
    end
    if ((lines_read == 0 && handoff_passes == 0 && !$test$plusargs("chain")) || lines_written == 0)
    begin
      fail("no load or no store seen");
    end
    if (order_passes != 0) begin
      if (order_passes != 20) fail("order scenes not run");
      if (order_full == 0) fail("the order table was never full");
      if (loads_after_store == 0) fail("no load waited for the store of its tile");
      if (order_resumes == 0) fail("no resumed job loaded in the nine-tile scenes");
      if (resumes_early != order_resumes) begin
        fail($sformatf("%0d of %0d resumed jobs loaded only once every store was acknowledged",
                       order_resumes - resumes_early, order_resumes));
      end
      $display("resolve: %0d loads went within 64 clocks of their tile's last store response",
               loads_after_store);
      $display("resolve: %0d of %0d resumed jobs loaded while the job before still stored",
               resumes_early, order_resumes);
    end else if (handoff_passes != 0) begin
      if (handoff_passes != 12) fail("hand-off scenes not run");
      if (timed_clears == 0) fail("no clear sent in the clock of a buffer's last release");
      $display("resolve: %0d clears sent in the clock of a buffer's last release", timed_clears);
      if (early_tiles == 0) fail("no tile took its buffer before the previous store read it out");
    end else if (!rate_mode) begin
      if (!$test$plusargs("chain")) begin
        if (streamed_touched == 0 || streamed_loaded == 0) begin
          fail("no empty tile resolved from memory");
        end
        if (wide_passes == 0) fail("no 4x pass with more than four colour layers");
        if (half_resolves == 0 || half_streams == 0) begin
          fail("no RGBA16F resolve stored or streamed");
        end
        if (scatter_held == 0 || reads_held == 0) fail("no scatter write or buffer read held back");
        if (early_tiles == 0) fail("no tile took its slot before the previous store read it out");
      end
      if (most_in_buffer[TILE_16X16] < 3 || most_in_buffer[TILE_32X16] < 2) begin
        fail("too few slots of one buffer held tiles at once");
      end
      if (changes_down == 0 || changes_up == 0) fail("no change of slot layout with tiles held");
      if (clears_apart == 0) fail("no slots of one buffer with different clear values at once");
      $display("resolve: at most %0d 16x16, %0d 32x16 and %0d 32x32 tiles in one buffer at once",
               most_in_buffer[TILE_16X16], most_in_buffer[TILE_32X16], most_in_buffer[TILE_32X32]);
      $display("resolve: %0d changes to fewer and %0d to more slots a buffer with tiles held",
               changes_down, changes_up);
      $display("resolve: %0d tiles sent with another pass's clear values in their buffer",
               clears_apart);
    end
    $display("resolve: %0d lines read, %0d lines written", lines_read, lines_written);
    $display("resolve: empty tiles resolved from memory, %0d touched and %0d loaded",
             streamed_touched, streamed_loaded);
    $display("resolve: %0d passes at 4x with more than four colour layers", wide_passes);
    $display("resolve: %0d RGBA16F targets resolved, %0d of them streamed", half_resolves,
             half_streams);
    $display("resolve: grants held back in %0d scatter and %0d read cycles", scatter_held,
             reads_held);
    $display("resolve: %0d tiles took their buffer before it was read out", early_tiles);
    $display("resolve: order table full in %0d cycles", order_full);
    if (misses == 0) begin
      $display("tb_resolve PASS");
      $finish;
    end else begin
      $display("tb_resolve FAIL (%0d rates below their target)", misses);
      $fatal(1);
    end
  end

  initial begin
    #40000000;
    $display("tb_resolve FAIL (watchdog)");
    $finish(1);
  end

endmodule
