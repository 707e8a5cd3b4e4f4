// Tile buffer testbench: random traffic on every port against an array model

module tb_tile_buffer;
  import dm_tbr_pkg::*;

  localparam int unsigned Cycles = 40000;
  localparam int unsigned Kinds = 2;  // 0 colour, 1 depth

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  logic       [ TB_BANKS-1:0]                main_rd_valid[Kinds];
  tb_rd_req_t [ TB_BANKS-1:0]                main_rd      [Kinds];
  logic       [ TB_BANKS-1:0][TB_WORD_W-1:0] main_rd_data [Kinds];
  logic       [ TB_BANKS-1:0]                main_wr_valid[Kinds];
  tb_wr_req_t [ TB_BANKS-1:0]                main_wr      [Kinds];
  logic       [ TB_BANKS-1:0]                side_rd_valid[Kinds];
  logic       [ TB_BANKS-1:0]                side_rd_gnt  [Kinds];
  tb_rd_req_t [ TB_BANKS-1:0]                side_rd      [Kinds];
  logic       [ TB_BANKS-1:0][TB_WORD_W-1:0] side_rd_data [Kinds];
  logic       [ TB_BANKS-1:0]                side_wr_valid[Kinds];
  logic       [ TB_BANKS-1:0]                side_wr_gnt  [Kinds];
  tb_wr_req_t [ TB_BANKS-1:0]                side_wr      [Kinds];
  logic                                      clear_valid;
  logic       [   SLOT_W-1:0]                clear_slot;
  logic       [MAX_TARGETS:0]                clear_mask;
  tb_clear_t                                 clear;
  logic                                      mark_valid;
  logic       [   SLOT_W-1:0]                mark_slot;
  logic       [BLOCKS_PER_TILE_MAX-1:0]      mark_blocks;

  dm_tile_buffer dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .dp_rd_valid_i     (main_rd_valid[1]),
      .dp_rd_i           (main_rd[1]),
      .dp_rd_data_o      (main_rd_data[1]),
      .dp_wr_valid_i     (main_wr_valid[1]),
      .dp_wr_i           (main_wr[1]),
      .bl_rd_valid_i     (main_rd_valid[0]),
      .bl_rd_i           (main_rd[0]),
      .bl_rd_data_o      (main_rd_data[0]),
      .bl_wr_valid_i     (main_wr_valid[0]),
      .bl_wr_i           (main_wr[0]),
      .rs_crd_valid_i    (side_rd_valid[0]),
      .rs_crd_gnt_o      (side_rd_gnt[0]),
      .rs_crd_i          (side_rd[0]),
      .rs_crd_data_o     (side_rd_data[0]),
      .rs_cwr_valid_i    (side_wr_valid[0]),
      .rs_cwr_gnt_o      (side_wr_gnt[0]),
      .rs_cwr_i          (side_wr[0]),
      .rs_drd_valid_i    (side_rd_valid[1]),
      .rs_drd_gnt_o      (side_rd_gnt[1]),
      .rs_drd_i          (side_rd[1]),
      .rs_drd_data_o     (side_rd_data[1]),
      .rs_dwr_valid_i    (side_wr_valid[1]),
      .rs_dwr_gnt_o      (side_wr_gnt[1]),
      .rs_dwr_i          (side_wr[1]),
      .clear_set_valid_i (clear_valid),
      .clear_set_slot_i  (clear_slot),
      .clear_set_mask_i  (clear_mask),
      .clear_set_i       (clear),
      .clear_mark_valid_i (mark_valid),
      .clear_mark_slot_i  (mark_slot),
      .clear_mark_blocks_i(mark_blocks)
  );

  // Model state. A marked word remembers the slot and set whose values it reads.
  logic [TB_WORD_W-1:0] mem[Kinds][NUM_TILE_BUFFERS][TB_BANKS][256];
  bit marked[Kinds][NUM_TILE_BUFFERS][TB_BANKS][256];
  int word_slot[Kinds][NUM_TILE_BUFFERS][TB_BANKS][256];
  bit word_set[Kinds][NUM_TILE_BUFFERS][TB_BANKS][256];
  tb_clear_t values[NUM_TILE_SLOTS][2];

  // Each clear writes the value set its slot's previous clear did not use, and later marks
  // follow that clear's parts, depth flag and layout
  bit cur_set[NUM_TILE_SLOTS];
  bit [7:0] last_parts[NUM_TILE_SLOTS];
  bit last_depth[NUM_TILE_SLOTS];
  slot_layout_t last_layout[NUM_TILE_SLOTS];

  typedef struct {
    int unsigned due;
    int kind;
    int bank;
    bit side;
    int fill_slot;
    logic [TB_WORD_W-1:0] data;
  } expect_t;
  expect_t pending[$];

  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned side_grants = 0;
  int unsigned side_refusals = 0;
  int unsigned cleared_parts = 0;
  int unsigned marks = 0;
  int unsigned cycle = 0;
  int unsigned fill_reads[NUM_TILE_SLOTS];

  function automatic int words_of(int kind);
    return (kind == 0) ? 256 : 64;
  endfunction

  // Colour clear values per part (the word address bits 7:5), as the target that owns the part
  // gave them
  logic [63:0] part_values[NUM_TILE_SLOTS][2][8];
  color_format_e part_formats[NUM_TILE_SLOTS][2][8];

  function automatic logic [TB_WORD_W-1:0] fill_of(int kind, int slot, int set, int addr);
    int part;
    if (kind == 1) return {TB_LANES{values[slot][set].stencil, values[slot][set].depth}};
    part = addr >> 5;
    if (part_formats[slot][set][part] == FMT_RGBA16F) begin
      return {(TB_WORD_W / 64) {part_values[slot][set][part]}};
    end
    return {TB_LANES{part_values[slot][set][part][31:0]}};
  endfunction

  function automatic logic [TB_WORD_W-1:0] read_model(int kind, int buffer, int bank, int addr);
    if (marked[kind][buffer][bank][addr]) begin
      return fill_of(kind, word_slot[kind][buffer][bank][addr],
                     int'(word_set[kind][buffer][bank][addr]), addr);
    end
    return mem[kind][buffer][bank][addr];
  endfunction

  function automatic int read_slot(int kind, int buffer, int bank, int addr);
    return marked[kind][buffer][bank][addr] ? word_slot[kind][buffer][bank][addr] : -1;
  endfunction

  // Blocks of the buffer that a slot's tile takes: the tile's own blocks, with the slot's
  // in-buffer bits written over the block bits that the tile and its layers leave free
  function automatic logic [15:0] slot_cover(slot_layout_t layout, int slot);
    int tile_blocks;
    logic [15:0] blocks;
    tile_blocks = (layout.tile_size == TILE_32X32) ? 16 : (layout.tile_size == TILE_32X16) ? 8 : 4;
    blocks = '0;
    for (int k = 0; k < tile_blocks; k++) begin
      int block;
      block = k;
      if (layout.tile_size == TILE_32X16 && !layout.deep) block = k | (((slot >> 1) & 1) << 3);
      if (layout.tile_size == TILE_16X16 && !layout.deep) block = k | (((slot >> 1) & 3) << 2);
      if (layout.tile_size == TILE_16X16 && layout.deep) block = k | (((slot >> 1) & 1) << 2);
      blocks[block] = 1'b1;
    end
    return blocks;
  endfunction

  // Block of a word. A colour address is {layer[1:0], quad index bit 5 or layer bit 2, quad
  // index bits 4:0}, and the quad index is {block, qy[1], qx[1]}.
  function automatic int block_of(int kind, int addr, bit deep);
    if (kind == 0 && deep) return (addr >> 2) & 7;
    return (addr >> 2) & 15;
  endfunction

  task automatic mark_model(int slot, bit [7:0] parts, bit depth, slot_layout_t layout,
                            logic [BLOCKS_PER_TILE_MAX-1:0] blocks);
    int buffer;
    buffer = slot & 1;
    blocks = blocks & slot_cover(layout, slot);
    for (int bank = 0; bank < TB_BANKS; bank++) begin
      for (int addr = 0; addr < 256; addr++) begin
        if (parts[addr>>5] && blocks[block_of(0, addr, layout.deep)]) begin
          marked[0][buffer][bank][addr]    = 1;
          word_slot[0][buffer][bank][addr] = slot;
          word_set[0][buffer][bank][addr]  = cur_set[slot];
        end
        if (depth && addr < 64 && blocks[block_of(1, addr, layout.deep)]) begin
          marked[1][buffer][bank][addr]    = 1;
          word_slot[1][buffer][bank][addr] = slot;
          word_set[1][buffer][bank][addr]  = cur_set[slot];
        end
      end
    end
  endtask

  function automatic slot_layout_t random_layout();
    slot_layout_t layout;
    layout.tile_size = tile_size_e'($urandom_range(0, 2));
    layout.deep = (layout.tile_size != TILE_32X32) && ($urandom_range(0, 1) == 0);
    return layout;
  endfunction

  // Part owners as the layout places layers: layer l in part {l[1:0], l[2]} when deep, else in
  // parts 2l and 2l + 1
  task automatic layout_parts(slot_layout_t layout);
    logic [2:0] layer;
    layer = '0;
    clear.part_used = '0;
    clear.part_target = '0;
    for (int t = 0; t < MAX_TARGETS; t++) begin
      for (int h = 0; h < ((clear.format[t] == FMT_RGBA16F) ? 2 : 1); h++) begin
        if (layout.deep) begin
          clear.part_used[{layer[1:0], layer[2]}]   = 1'b1;
          clear.part_target[{layer[1:0], layer[2]}] = 2'(t);
        end else if (layer < 4) begin
          clear.part_used[{layer[1:0], 1'b0}]   = 1'b1;
          clear.part_target[{layer[1:0], 1'b0}] = 2'(t);
          clear.part_used[{layer[1:0], 1'b1}]   = 1'b1;
          clear.part_target[{layer[1:0], 1'b1}] = 2'(t);
        end
        layer++;
      end
    end
  endtask

  task automatic write_model(int kind, int buffer, int bank, int addr, logic [TB_LANES-1:0] lanes,
                             logic [TB_WORD_W-1:0] data);
    logic [TB_WORD_W-1:0] word;
    word = read_model(kind, buffer, bank, addr);
    for (int l = 0; l < TB_LANES; l++) begin
      if (lanes[l]) word[32*l+:32] = data[32*l+:32];
    end
    mem[kind][buffer][bank][addr] = word;
    marked[kind][buffer][bank][addr] = 0;
  endtask

  function automatic logic [TB_WORD_W-1:0] random_word();
    logic [TB_WORD_W-1:0] word;
    for (int i = 0; i < TB_WORD_W / 32; i++) word[32*i+:32] = $urandom;
    return word;
  endfunction

  task automatic idle_inputs();
    for (int kind = 0; kind < Kinds; kind++) begin
      main_rd_valid[kind] = '0;
      main_wr_valid[kind] = '0;
      side_rd_valid[kind] = '0;
      side_wr_valid[kind] = '0;
    end
    clear_valid = 1'b0;
    mark_valid  = 1'b0;
  endtask

  // Fill every word once so that the model knows the RAM contents
  task automatic initialize();
    for (int kind = 0; kind < Kinds; kind++) begin
      for (int buffer = 0; buffer < NUM_TILE_BUFFERS; buffer++) begin
        for (int addr = 0; addr < words_of(kind); addr++) begin
          @(negedge clk);
          idle_inputs();
          for (int bank = 0; bank < TB_BANKS; bank++) begin
            main_wr_valid[kind][bank] = 1'b1;
            main_wr[kind][bank].buffer = 1'(buffer);
            main_wr[kind][bank].addr = 8'(addr);
            main_wr[kind][bank].lane_en = '1;
            main_wr[kind][bank].data = random_word();
            mem[kind][buffer][bank][addr] = main_wr[kind][bank].data;
            marked[kind][buffer][bank][addr] = 0;
          end
        end
      end
    end
    @(negedge clk);
    idle_inputs();
  endtask

  int unsigned main_rate;
  int unsigned side_rate;

  // Clear values at random, and part owners as a layout places them or any owners at all
  task automatic random_clear(int slot, slot_layout_t layout);
    clear_valid = 1'b1;
    clear_slot  = SLOT_W'(slot);
    clear_mask  = 5'($urandom);
    for (int t = 0; t < MAX_TARGETS; t++) begin
      clear.color[t]  = {$urandom, $urandom};
      clear.format[t] = color_format_e'($urandom_range(0, 2));
    end
    for (int j = 0; j < 8; j++) begin
      clear.part_used[j]   = ($urandom_range(0, 7) != 0);
      clear.part_target[j] = 2'($urandom);
    end
    if ($urandom_range(0, 1) == 0) layout_parts(layout);
    clear.depth = 24'($urandom);
    clear.stencil = 8'($urandom);
    clear.layout = layout;
    clear.later_blocks = ($urandom_range(0, 1) == 0) ? '0 : 16'($urandom);
  endtask

  // One cycle of random traffic, driven at the falling edge and modelled at the rising edge
  task automatic drive_cycle();
    bit clear_now;
    bit mark_now;
    int slot;
    int clear_buf;
    idle_inputs();
    clear_now = ($urandom_range(0, 199) == 0);
    mark_now  = !clear_now && ($urandom_range(0, 49) == 0);
    slot = $urandom_range(0, NUM_TILE_SLOTS - 1);
    clear_buf = slot & 1;
    for (int kind = 0; kind < Kinds; kind++) begin
      for (int bank = 0; bank < TB_BANKS; bank++) begin
        main_rd_valid[kind][bank] = ($urandom_range(0, 99) < main_rate);
        main_rd[kind][bank].buffer = 1'($urandom);
        main_rd[kind][bank].addr = 8'($urandom_range(0, words_of(kind) - 1));
        main_wr_valid[kind][bank] = ($urandom_range(0, 99) < main_rate);
        main_wr[kind][bank].buffer = 1'($urandom);
        main_wr[kind][bank].addr = 8'($urandom_range(0, words_of(kind) - 1));
        main_wr[kind][bank].lane_en = 16'($urandom);
        main_wr[kind][bank].data = random_word();
        side_rd_valid[kind][bank] = ($urandom_range(0, 99) < side_rate);
        side_rd[kind][bank].buffer = 1'($urandom);
        side_rd[kind][bank].addr = 8'($urandom_range(0, words_of(kind) - 1));
        side_wr_valid[kind][bank] = ($urandom_range(0, 99) < side_rate);
        side_wr[kind][bank].buffer = 1'($urandom);
        side_wr[kind][bank].addr = 8'($urandom_range(0, words_of(kind) - 1));
        side_wr[kind][bank].lane_en = 16'($urandom);
        side_wr[kind][bank].data = random_word();
        // No access touches a buffer in the cycle it is cleared or marked
        if ((clear_now || mark_now) && main_rd[kind][bank].buffer == 1'(clear_buf)) begin
          main_rd_valid[kind][bank] = 1'b0;
        end
        if ((clear_now || mark_now) && side_rd[kind][bank].buffer == 1'(clear_buf)) begin
          side_rd_valid[kind][bank] = 1'b0;
        end
        if ((clear_now || mark_now) && main_wr[kind][bank].buffer == 1'(clear_buf)) begin
          main_wr_valid[kind][bank] = 1'b0;
        end
        if ((clear_now || mark_now) && side_wr[kind][bank].buffer == 1'(clear_buf)) begin
          side_wr_valid[kind][bank] = 1'b0;
        end
      end
    end
    if (clear_now) random_clear(slot, random_layout());
    if (mark_now) begin
      mark_valid  = 1'b1;
      mark_slot   = SLOT_W'(slot);
      mark_blocks = 16'($urandom) & slot_cover(last_layout[slot], slot);
    end
  endtask

  task automatic model_cycle();
    // Reads see the state before this cycle's writes
    for (int kind = 0; kind < Kinds; kind++) begin
      for (int bank = 0; bank < TB_BANKS; bank++) begin
        bit expect_gnt;
        expect_t e;
        expect_gnt = side_rd_valid[kind][bank]
            && !(main_rd_valid[kind][bank]
                 && main_rd[kind][bank].buffer == side_rd[kind][bank].buffer);
        if (side_rd_gnt[kind][bank] !== expect_gnt) begin
          $display("ERROR cycle %0d: read grant kind %0d bank %0d is %b", cycle, kind, bank,
                   side_rd_gnt[kind][bank]);
          errors++;
        end
        expect_gnt = side_wr_valid[kind][bank]
            && !(main_wr_valid[kind][bank]
                 && main_wr[kind][bank].buffer == side_wr[kind][bank].buffer);
        if (side_wr_gnt[kind][bank] !== expect_gnt) begin
          $display("ERROR cycle %0d: write grant kind %0d bank %0d is %b", cycle, kind, bank,
                   side_wr_gnt[kind][bank]);
          errors++;
        end
        if (side_rd_valid[kind][bank]) begin
          if (side_rd_gnt[kind][bank]) side_grants++;
          else side_refusals++;
        end
        if (main_rd_valid[kind][bank]) begin
          e.due  = cycle + TB_RD_LATENCY;
          e.kind = kind;
          e.bank = bank;
          e.side = 0;
          e.data = read_model(kind, main_rd[kind][bank].buffer, bank, main_rd[kind][bank].addr);
          e.fill_slot = read_slot(kind, main_rd[kind][bank].buffer, bank,
                                  main_rd[kind][bank].addr);
          pending.push_back(e);
        end
        if (side_rd_valid[kind][bank] && side_rd_gnt[kind][bank]) begin
          e.due  = cycle + TB_RD_LATENCY;
          e.kind = kind;
          e.bank = bank;
          e.side = 1;
          e.data = read_model(kind, side_rd[kind][bank].buffer, bank, side_rd[kind][bank].addr);
          e.fill_slot = read_slot(kind, side_rd[kind][bank].buffer, bank,
                                  side_rd[kind][bank].addr);
          pending.push_back(e);
        end
      end
    end
    for (int kind = 0; kind < Kinds; kind++) begin
      for (int bank = 0; bank < TB_BANKS; bank++) begin
        if (main_wr_valid[kind][bank]) begin
          write_model(kind, main_wr[kind][bank].buffer, bank, main_wr[kind][bank].addr,
                      main_wr[kind][bank].lane_en, main_wr[kind][bank].data);
        end
        if (side_wr_valid[kind][bank] && side_wr_gnt[kind][bank]) begin
          write_model(kind, side_wr[kind][bank].buffer, bank, side_wr[kind][bank].addr,
                      side_wr[kind][bank].lane_en, side_wr[kind][bank].data);
        end
      end
    end
    if (clear_valid) begin
      cur_set[clear_slot] = !cur_set[clear_slot];
      last_parts[clear_slot] = '0;
      for (int j = 0; j < 8; j++) begin
        int t;
        t = int'(clear.part_target[j]);
        if (clear.part_used[j] && clear_mask[t]) begin
          part_values[clear_slot][cur_set[clear_slot]][j]  = clear.color[t];
          part_formats[clear_slot][cur_set[clear_slot]][j] = clear.format[t];
          last_parts[clear_slot][j] = 1'b1;
          cleared_parts++;
        end
      end
      last_depth[clear_slot]  = clear_mask[MAX_TARGETS];
      last_layout[clear_slot] = clear.layout;
      if (clear_mask[MAX_TARGETS]) begin
        values[clear_slot][cur_set[clear_slot]].depth   = clear.depth;
        values[clear_slot][cur_set[clear_slot]].stencil = clear.stencil;
      end
      mark_model(clear_slot, last_parts[clear_slot], last_depth[clear_slot],
                 last_layout[clear_slot], ~clear.later_blocks);
    end
    if (mark_valid) begin
      marks++;
      mark_model(mark_slot, last_parts[mark_slot], last_depth[mark_slot], last_layout[mark_slot],
                 mark_blocks);
    end
  endtask

  task automatic reset_values();
    for (int s = 0; s < NUM_TILE_SLOTS; s++) begin
      cur_set[s] = 0;
      last_parts[s] = '0;
      last_depth[s] = 0;
      last_layout[s] = '0;
      for (int g = 0; g < 2; g++) begin
        values[s][g] = '0;
        for (int j = 0; j < 8; j++) begin
          part_values[s][g][j]  = '0;
          part_formats[s][g][j] = FMT_RGBA16F;
        end
      end
    end
  endtask

  task automatic check_reads();
    while (pending.size() > 0 && pending[0].due <= cycle) begin
      expect_t e;
      logic [TB_WORD_W-1:0] got;
      e   = pending.pop_front();
      got = e.side ? side_rd_data[e.kind][e.bank] : main_rd_data[e.kind][e.bank];
      checks++;
      if (e.fill_slot >= 0) fill_reads[e.fill_slot]++;
      if (got !== e.data) begin
        errors++;
        if (errors < 10) begin
          $display("ERROR cycle %0d: %s read kind %0d bank %0d\n  got  %h\n  want %h", cycle,
                   e.side ? "side" : "main", e.kind, e.bank, got, e.data);
        end
      end
    end
  endtask

  // Directed steps, in the random loop's order of edges
  task automatic begin_cycle();
    @(negedge clk);
    check_reads();
    idle_inputs();
  endtask

  task automatic end_cycle();
    @(posedge clk);
    model_cycle();
    cycle++;
  endtask

  task automatic clear_slot_values(int slot, slot_layout_t layout, logic [15:0] later);
    begin_cycle();
    random_clear(slot, layout);
    clear_mask = '1;
    layout_parts(layout);
    clear.later_blocks = later;
    end_cycle();
  endtask

  task automatic mark_slot_blocks(int slot, logic [15:0] blocks);
    begin_cycle();
    mark_valid  = 1'b1;
    mark_slot   = SLOT_W'(slot);
    mark_blocks = blocks;
    end_cycle();
  endtask

  // Every word of a buffer through the main ports, checked against the model
  task automatic read_buffer(int buffer);
    for (int addr = 0; addr < 256; addr++) begin
      begin_cycle();
      for (int kind = 0; kind < Kinds; kind++) begin
        if (addr < words_of(kind)) begin
          for (int bank = 0; bank < TB_BANKS; bank++) begin
            main_rd_valid[kind][bank] = 1'b1;
            main_rd[kind][bank].buffer = 1'(buffer);
            main_rd[kind][bank].addr = 8'(addr);
          end
        end
      end
      end_cycle();
    end
    repeat (TB_RD_LATENCY + 1) begin
      begin_cycle();
      end_cycle();
    end
  endtask

  task automatic clear_fill_reads();
    for (int s = 0; s < NUM_TILE_SLOTS; s++) fill_reads[s] = 0;
  endtask

  task automatic expect_fill_reads(string what, int first, int last, int step);
    for (int s = first; s <= last; s += step) begin
      if (fill_reads[s] == 0) begin
        $display("ERROR: %s: no read returned a clear value of slot %0d", what, s);
        errors++;
      end
    end
  endtask

  // Two slots of buffer 0 with their own clear values, then the next tile of slot 0 cleared
  // while two of its blocks still hold the old tile
  task automatic two_slots();
    slot_layout_t layout;
    layout = '{tile_size: TILE_16X16, deep: 1'b0};
    clear_slot_values(0, layout, '0);
    clear_slot_values(2, layout, '0);
    if (fill_of(1, 0, cur_set[0], 0) == fill_of(1, 2, cur_set[2], 0)) begin
      $display("ERROR: slots 0 and 2 drew the same depth clear value");
      errors++;
    end
    clear_fill_reads();
    read_buffer(0);
    expect_fill_reads("two slots", 0, 2, 2);

    clear_slot_values(0, layout, 16'h000C);
    clear_fill_reads();
    read_buffer(0);
    expect_fill_reads("slot 0 held blocks", 0, 2, 2);
    mark_slot_blocks(0, 16'h0004);
    read_buffer(0);
    mark_slot_blocks(0, 16'h0008);
    read_buffer(0);
  endtask

  // Every layout: each slot cleared whole with its own values, then both buffers read
  task automatic every_layout();
    slot_layout_t layouts[5];
    layouts[0] = '{tile_size: TILE_32X32, deep: 1'b0};
    layouts[1] = '{tile_size: TILE_32X16, deep: 1'b0};
    layouts[2] = '{tile_size: TILE_32X16, deep: 1'b1};
    layouts[3] = '{tile_size: TILE_16X16, deep: 1'b0};
    layouts[4] = '{tile_size: TILE_16X16, deep: 1'b1};
    foreach (layouts[i]) begin
      int last;
      last = int'(last_slot(layouts[i]));
      for (int slot = 0; slot <= last; slot++) clear_slot_values(slot, layouts[i], '0);
      clear_fill_reads();
      read_buffer(0);
      read_buffer(1);
      expect_fill_reads($sformatf("layout %0d", i), 0, last, 1);
    end
  endtask

  initial begin
    int seed;
    rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    idle_inputs();
    reset_values();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    initialize();

    for (int phase = 0; phase < 3; phase++) begin
      main_rate = (phase == 1) ? 90 : 40;
      side_rate = (phase == 1) ? 90 : 60;
      for (int i = 0; i < Cycles / 3; i++) begin
        @(negedge clk);
        check_reads();
        drive_cycle();
        @(posedge clk);
        model_cycle();
        cycle++;
        // Reset in mid-traffic: fast-clear marks are lost, RAM contents stay
        if (phase == 1 && i == Cycles / 6) begin
          @(negedge clk);
          idle_inputs();
          // Writes reach the RAM a clock after their request, so the last one lands first
          @(negedge clk);
          rst_n = 1'b0;
          pending.delete();
          repeat (3) @(negedge clk);
          for (int k = 0; k < Kinds; k++)
          for (int b = 0; b < NUM_TILE_BUFFERS; b++)
          for (int bank = 0; bank < TB_BANKS; bank++)
          for (int a = 0; a < 256; a++) marked[k][b][bank][a] = 0;
          reset_values();
          rst_n = 1'b1;
        end
      end
    end
    two_slots();
    every_layout();
    @(negedge clk);
    idle_inputs();
    repeat (4) @(posedge clk);
    if (checks < 1000 || side_grants == 0 || side_refusals == 0 || cleared_parts < 100
        || marks < 100) begin
      $display("ERROR: too little coverage (checks %0d grants %0d refusals %0d parts %0d marks %0d)",
               checks, side_grants, side_refusals, cleared_parts, marks);
      errors++;
    end
    $display("tile_buffer: %0d reads checked, %0d side grants, %0d side refusals", checks,
             side_grants, side_refusals);
    if (errors == 0) $display("tb_tile_buffer PASS");
    else $display("tb_tile_buffer FAIL (%0d errors)", errors);
    $finish(errors != 0);
  end

  // Watchdog
  initial begin
    #(Cycles * 10 + 100000);
    $display("tb_tile_buffer FAIL (watchdog)");
    $finish(1);
  end

endmodule
