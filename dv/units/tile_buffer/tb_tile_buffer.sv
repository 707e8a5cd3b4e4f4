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
  logic                                      clear_buffer;
  logic       [MAX_TARGETS:0]                clear_mask;
  tb_clear_t                                 clear;
  logic                                      mark_valid;
  logic                                      mark_buffer;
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
      .clear_set_buffer_i(clear_buffer),
      .clear_set_mask_i  (clear_mask),
      .clear_set_i       (clear),
      .clear_mark_valid_i (mark_valid),
      .clear_mark_buffer_i(mark_buffer),
      .clear_mark_blocks_i(mark_blocks)
  );

  // Model state
  logic [TB_WORD_W-1:0] mem[Kinds][NUM_TILE_BUFFERS][TB_BANKS][256];
  bit marked[Kinds][NUM_TILE_BUFFERS][TB_BANKS][256];
  bit word_set[Kinds][NUM_TILE_BUFFERS][TB_BANKS][256];
  tb_clear_t values[NUM_TILE_BUFFERS][2];

  // Each clear writes the value set its buffer's previous clear did not use, and later marks
  // follow that clear's slots, depth flag and tile size
  bit cur_set[NUM_TILE_BUFFERS];
  bit [7:0] last_slots[NUM_TILE_BUFFERS];
  bit last_depth[NUM_TILE_BUFFERS];
  tile_size_e last_size[NUM_TILE_BUFFERS];

  typedef struct {
    int unsigned due;
    int kind;
    int bank;
    bit side;
    logic [TB_WORD_W-1:0] data;
  } expect_t;
  expect_t pending[$];

  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned side_grants = 0;
  int unsigned side_refusals = 0;
  int unsigned cleared_slots = 0;
  int unsigned marks = 0;
  int unsigned cycle = 0;

  function automatic int words_of(int kind);
    return (kind == 0) ? 256 : 64;
  endfunction

  // Colour clear values per slot (the word address bits 7:5), as the target that owns the slot
  // gave them
  logic [63:0] slot_values[NUM_TILE_BUFFERS][2][8];
  color_format_e slot_formats[NUM_TILE_BUFFERS][2][8];

  function automatic logic [TB_WORD_W-1:0] fill_of(int kind, int buffer, int set, int addr);
    int slot;
    if (kind == 1) return {TB_LANES{values[buffer][set].stencil, values[buffer][set].depth}};
    slot = addr >> 5;
    if (slot_formats[buffer][set][slot] == FMT_RGBA16F) begin
      return {(TB_WORD_W / 64) {slot_values[buffer][set][slot]}};
    end
    return {TB_LANES{slot_values[buffer][set][slot][31:0]}};
  endfunction

  function automatic logic [TB_WORD_W-1:0] read_model(int kind, int buffer, int bank, int addr);
    if (marked[kind][buffer][bank][addr]) begin
      return fill_of(kind, buffer, int'(word_set[kind][buffer][bank][addr]), addr);
    end
    return mem[kind][buffer][bank][addr];
  endfunction

  // Block of a word: the quad's block, whose upper bits are layer bits in colour words of tiles
  // below 32x32
  function automatic int block_of(int kind, int addr, tile_size_e size);
    int block;
    block = (addr >> 2) & 15;
    if (kind == 0 && size == TILE_32X16) block = block & 7;
    if (kind == 0 && size == TILE_16X16) block = block & 3;
    return block;
  endfunction

  task automatic mark_model(int buffer, bit [7:0] slots, bit depth, tile_size_e size,
                            logic [BLOCKS_PER_TILE_MAX-1:0] blocks);
    for (int bank = 0; bank < TB_BANKS; bank++) begin
      for (int addr = 0; addr < 256; addr++) begin
        if (slots[addr>>5] && blocks[block_of(0, addr, size)]) begin
          marked[0][buffer][bank][addr]   = 1;
          word_set[0][buffer][bank][addr] = cur_set[buffer];
        end
        if (depth && addr < 64 && blocks[block_of(1, addr, size)]) begin
          marked[1][buffer][bank][addr]   = 1;
          word_set[1][buffer][bank][addr] = cur_set[buffer];
        end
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

  // One cycle of random traffic, driven at the falling edge and modelled at the rising edge
  task automatic drive_cycle();
    bit clear_now;
    bit mark_now;
    int clear_buf;
    idle_inputs();
    clear_now = ($urandom_range(0, 199) == 0);
    mark_now  = !clear_now && ($urandom_range(0, 49) == 0);
    clear_buf = $urandom_range(0, 1);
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
    if (clear_now) begin
      clear_valid  = 1'b1;
      clear_buffer = 1'(clear_buf);
      clear_mask   = 5'($urandom);
      for (int t = 0; t < MAX_TARGETS; t++) begin
        clear.color[t]  = {$urandom, $urandom};
        clear.format[t] = color_format_e'($urandom_range(0, 2));
      end
      // Owners as a 4x pass of up to eight layers lays them out (layer l in slot
      // {l[1:0], l[2]}), or any owners at all
      for (int j = 0; j < 8; j++) begin
        clear.slot_used[j]   = ($urandom_range(0, 7) != 0);
        clear.slot_target[j] = 2'($urandom);
      end
      if ($urandom_range(0, 1) == 0) begin
        logic [2:0] layer;
        layer = '0;
        clear.slot_used = '0;
        for (int t = 0; t < MAX_TARGETS; t++) begin
          for (int h = 0; h < ((clear.format[t] == FMT_RGBA16F) ? 2 : 1); h++) begin
            clear.slot_used[{layer[1:0], layer[2]}]   = 1'b1;
            clear.slot_target[{layer[1:0], layer[2]}] = 2'(t);
            layer++;
          end
        end
      end
      clear.depth     = 24'($urandom);
      clear.stencil   = 8'($urandom);
      clear.tile_size = tile_size_e'($urandom_range(0, 2));
      clear.later_blocks = ($urandom_range(0, 1) == 0) ? '0 : 16'($urandom);
    end
    if (mark_now) begin
      mark_valid  = 1'b1;
      mark_buffer = 1'(clear_buf);
      mark_blocks = 16'($urandom);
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
          pending.push_back(e);
        end
        if (side_rd_valid[kind][bank] && side_rd_gnt[kind][bank]) begin
          e.due  = cycle + TB_RD_LATENCY;
          e.kind = kind;
          e.bank = bank;
          e.side = 1;
          e.data = read_model(kind, side_rd[kind][bank].buffer, bank, side_rd[kind][bank].addr);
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
      cur_set[clear_buffer] = !cur_set[clear_buffer];
      last_slots[clear_buffer] = '0;
      for (int j = 0; j < 8; j++) begin
        int t;
        t = int'(clear.slot_target[j]);
        if (clear.slot_used[j] && clear_mask[t]) begin
          slot_values[clear_buffer][cur_set[clear_buffer]][j]  = clear.color[t];
          slot_formats[clear_buffer][cur_set[clear_buffer]][j] = clear.format[t];
          last_slots[clear_buffer][j] = 1'b1;
          cleared_slots++;
        end
      end
      last_depth[clear_buffer] = clear_mask[MAX_TARGETS];
      last_size[clear_buffer]  = clear.tile_size;
      if (clear_mask[MAX_TARGETS]) begin
        values[clear_buffer][cur_set[clear_buffer]].depth   = clear.depth;
        values[clear_buffer][cur_set[clear_buffer]].stencil = clear.stencil;
      end
      mark_model(clear_buffer, last_slots[clear_buffer], last_depth[clear_buffer],
                 last_size[clear_buffer], ~clear.later_blocks);
    end
    if (mark_valid) begin
      marks++;
      mark_model(mark_buffer, last_slots[mark_buffer], last_depth[mark_buffer],
                 last_size[mark_buffer], mark_blocks);
    end
  endtask

  task automatic reset_values();
    for (int b = 0; b < NUM_TILE_BUFFERS; b++) begin
      cur_set[b] = 0;
      last_slots[b] = '0;
      last_depth[b] = 0;
      last_size[b] = TILE_32X32;
      for (int g = 0; g < 2; g++) begin
        values[b][g] = '0;
        for (int j = 0; j < 8; j++) begin
          slot_values[b][g][j]  = '0;
          slot_formats[b][g][j] = FMT_RGBA16F;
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
      if (got !== e.data) begin
        errors++;
        if (errors < 10) begin
          $display("ERROR cycle %0d: %s read kind %0d bank %0d\n  got  %h\n  want %h", cycle,
                   e.side ? "side" : "main", e.kind, e.bank, got, e.data);
        end
      end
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
    @(negedge clk);
    idle_inputs();
    repeat (4) @(posedge clk);
    if (checks < 1000 || side_grants == 0 || side_refusals == 0 || cleared_slots < 100
        || marks < 100) begin
      $display("ERROR: too little coverage (checks %0d grants %0d refusals %0d slots %0d marks %0d)",
               checks, side_grants, side_refusals, cleared_slots, marks);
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
