// Blend testbench: random retired beats into blend and the tile buffer, checked against the
// C++ reference model

module tb_blend;
  import dm_tbr_pkg::*;

  localparam int unsigned BeatsPerPhase = 3000;
  localparam int unsigned Phases = 5;
  localparam int unsigned WordBeats = 600;

  // A pass that reads a word starts no sooner than seven clocks (ten in RGBA16F) after the last
  // earlier pass that writes one of its lanes there; a pass that does not read starts in the
  // clock after the pass before it
  localparam int unsigned ChainInterval = 7;
  localparam int unsigned HalfChainInterval = 10;

  import "DPI-C" function void blend_model_write(
    int buffer,
    int bank,
    int addr,
    input bit [TB_WORD_W-1:0] data
  );
  import "DPI-C" function void blend_model_read(
    int buffer,
    int bank,
    int addr,
    output bit [TB_WORD_W-1:0] data
  );
  import "DPI-C" function int blend_model_touched(int bank);
  import "DPI-C" function void blend_model_beat(
    int buffer,
    int block,
    int msaa4,
    int formats,
    int target,
    int quad_valid,
    int qx,
    int qy,
    input bit [63:0] coverage,
    int discard,
    int enable,
    int src_rgb,
    int dst_rgb,
    int eq_rgb,
    int src_alpha,
    int dst_alpha,
    int eq_alpha,
    int write_mask,
    longint constant,
    input bit [PIXELS_PER_GROUP*COLOR_W-1:0] color
  );

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  logic in_valid;
  logic in_ready;
  retire_t in_beat;
  logic [TB_BANKS-1:0] bl_rd_valid;
  tb_rd_req_t [TB_BANKS-1:0] bl_rd;
  logic [TB_BANKS-1:0][TB_WORD_W-1:0] bl_rd_data;
  logic [TB_BANKS-1:0] bl_wr_valid;
  tb_wr_req_t [TB_BANKS-1:0] bl_wr;
  logic commit_valid;
  block_commit_t commit;
  logic busy;

  logic [TB_BANKS-1:0] rs_crd_valid;
  logic [TB_BANKS-1:0] rs_crd_gnt;
  tb_rd_req_t [TB_BANKS-1:0] rs_crd;
  logic [TB_BANKS-1:0][TB_WORD_W-1:0] rs_crd_data;
  logic [TB_BANKS-1:0] rs_cwr_valid;
  logic [TB_BANKS-1:0] rs_cwr_gnt;
  tb_wr_req_t [TB_BANKS-1:0] rs_cwr;
  logic [TB_BANKS-1:0][TB_WORD_W-1:0] unused_depth_data;
  logic [TB_BANKS-1:0] unused_depth_gnt;
  logic [TB_BANKS-1:0] unused_depth_wgnt;
  logic [TB_BANKS-1:0][TB_WORD_W-1:0] unused_depth_rs_data;

  dm_blend dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .in_valid_i    (in_valid),
      .in_ready_o    (in_ready),
      .in_i          (in_beat),
      .tb_rd_valid_o (bl_rd_valid),
      .tb_rd_o       (bl_rd),
      .tb_rd_data_i  (bl_rd_data),
      .tb_wr_valid_o (bl_wr_valid),
      .tb_wr_o       (bl_wr),
      .commit_valid_o(commit_valid),
      .commit_o      (commit),
      .busy_o        (busy)
  );

  dm_tile_buffer u_buffer (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .dp_rd_valid_i     ('0),
      .dp_rd_i           ('0),
      .dp_rd_data_o      (unused_depth_data),
      .dp_wr_valid_i     ('0),
      .dp_wr_i           ('0),
      .bl_rd_valid_i     (bl_rd_valid),
      .bl_rd_i           (bl_rd),
      .bl_rd_data_o      (bl_rd_data),
      .bl_wr_valid_i     (bl_wr_valid),
      .bl_wr_i           (bl_wr),
      .rs_crd_valid_i    (rs_crd_valid),
      .rs_crd_gnt_o      (rs_crd_gnt),
      .rs_crd_i          (rs_crd),
      .rs_crd_data_o     (rs_crd_data),
      .rs_cwr_valid_i    (rs_cwr_valid),
      .rs_cwr_gnt_o      (rs_cwr_gnt),
      .rs_cwr_i          (rs_cwr),
      .rs_drd_valid_i    ('0),
      .rs_drd_gnt_o      (unused_depth_gnt),
      .rs_drd_i          ('0),
      .rs_drd_data_o     (unused_depth_rs_data),
      .rs_dwr_valid_i    ('0),
      .rs_dwr_gnt_o      (unused_depth_wgnt),
      .rs_dwr_i          ('0),
      .clear_set_valid_i (1'b0),
      .clear_set_slot_i  ('0),
      .clear_set_mask_i  ('0),
      .clear_set_i       ('0)
  );

  int unsigned   errors;
  int unsigned   commits_seen;
  int unsigned   beats_sent;
  int unsigned   stalls;
  int unsigned   cycle;
  block_commit_t expected_commits[$];

  // Writes the word scenario expects in each bank, as the model's word after each beat
  typedef struct {
    int addr;
    logic [TB_WORD_W-1:0] data;
  } word_write_t;

  bit            word_mode;
  int unsigned   word_writes;
  word_write_t   expected_writes[TB_BANKS][$];

  always @(posedge clk) cycle <= rst_n ? cycle + 1 : 0;

  function automatic logic [15:0] random_half();
    int unsigned pick;
    pick = $urandom_range(0, 99);
    if (pick < 55) return 16'($urandom_range(0, 16'h3C00));  // [0, 1]
    if (pick < 65) return 16'h3C00;
    if (pick < 72) return 16'h0000;
    if (pick < 80) return 16'($urandom) | 16'h8000;  // negative
    if (pick < 86) return 16'($urandom_range(16'h3C00, 16'h7BFF));  // above one
    if (pick < 89) return 16'h7C00;
    if (pick < 91) return 16'hFC00;
    if (pick < 93) return 16'h7E00 | 16'($urandom_range(1, 255));  // NaN
    if (pick < 96) return 16'($urandom_range(1, 1023));  // subnormal
    return 16'($urandom);
  endfunction

  function automatic blend_target_t random_blend();
    blend_target_t b;
    b = '0;
    b.enable = ($urandom_range(0, 9) != 0);
    b.src_rgb = blend_factor_e'($urandom_range(0, 15));
    b.dst_rgb = blend_factor_e'($urandom_range(0, 15));
    b.eq_rgb = blend_eq_e'($urandom_range(0, 7));
    b.src_alpha = blend_factor_e'($urandom_range(0, 15));
    b.dst_alpha = blend_factor_e'($urandom_range(0, 15));
    b.eq_alpha = blend_eq_e'($urandom_range(0, 7));
    b.write_mask = ($urandom_range(0, 3) != 0) ? 4'hF : 4'($urandom);
    return b;
  endfunction

  // Words of both buffers get known contents through the side port
  task automatic initialize();
    for (int buffer = 0; buffer < NUM_TILE_BUFFERS; buffer++) begin
      for (int addr = 0; addr < 256; addr++) begin
        @(negedge clk);
        for (int bank = 0; bank < TB_BANKS; bank++) begin
          logic [TB_WORD_W-1:0] data;
          for (int l = 0; l < TB_LANES; l++) data[32*l+:32] = $urandom;
          rs_cwr_valid[bank] = 1'b1;
          rs_cwr[bank].buffer = 1'(buffer);
          rs_cwr[bank].addr = 8'(addr);
          rs_cwr[bank].lane_en = '1;
          rs_cwr[bank].data = data;
          blend_model_write(buffer, bank, addr, data);
        end
      end
    end
    @(negedge clk);
    rs_cwr_valid = '0;
  endtask

  task automatic check_contents();
    for (int buffer = 0; buffer < NUM_TILE_BUFFERS; buffer++) begin
      for (int addr = 0; addr < 256; addr++) begin
        @(negedge clk);
        for (int bank = 0; bank < TB_BANKS; bank++) begin
          rs_crd_valid[bank]  = 1'b1;
          rs_crd[bank].buffer = 1'(buffer);
          rs_crd[bank].addr   = 8'(addr);
        end
        @(negedge clk);
        rs_crd_valid = '0;
        @(negedge clk);
        for (int bank = 0; bank < TB_BANKS; bank++) begin
          bit [TB_WORD_W-1:0] want;
          blend_model_read(buffer, bank, addr, want);
          if (rs_crd_data[bank] !== want) begin
            errors++;
            if (errors < 12) begin
              $display("ERROR buffer %0d bank %0d addr %0d\n  got  %h\n  want %h", buffer, bank,
                       addr, rs_crd_data[bank], want);
            end
          end
        end
      end
    end
  endtask

  // One group's beats
  task automatic make_group(int phase, output retire_t beats[$]);
    group_t g;
    int targets;
    int blocks;
    logic [PIXELS_PER_GROUP-1:0] discard;
    g = '0;
    for (int i = 0; i < $bits(group_t) / 32; i++) g[32*i+:32] = $urandom;
    g.tile_last = 1'b0;
    g.slot = SLOT_W'($urandom);
    g.msaa4 = (phase == 1 || phase == 2 || phase == 4);
    blocks = (phase == 2) ? 4 : ((phase == 0) ? 2 : 16);
    g.block_in_tile = 4'($urandom_range(0, blocks - 1));
    targets = $urandom_range(1, MAX_TARGETS);
    g.targets = 3'(targets);
    for (int t = 0; t < MAX_TARGETS; t++) begin
      if (phase == 1 || phase == 4) g.formats[t] = color_format_e'($urandom_range(0, 1));
      else g.formats[t] = color_format_e'($urandom_range(0, 2));
      g.state.blend[t] = random_blend();
    end
    for (int c = 0; c < 4; c++) g.state.blend_constant[16*c+:16] = random_half();
    for (int k = 0; k < QUADS_PER_GROUP; k++) begin
      g.quad[k].valid = ($urandom_range(0, 3) != 0);
      g.quad[k].qx = {1'($urandom), 1'(k)};
      g.quad[k].qy = {1'($urandom), 1'(k >> 1)};
      g.quad[k].coverage = 16'($urandom);
      if (!g.msaa4) g.quad[k].coverage &= 16'h1111;
    end
    discard = ($urandom_range(0, 3) == 0) ? 16'($urandom) : '0;
    beats.delete();
    for (int t = 0; t < targets; t++) begin
      retire_t beat;
      beat = '0;
      beat.group = g;
      beat.target = 2'(t);
      beat.first = (t == 0);
      beat.last = (t == targets - 1);
      beat.discard = discard;
      for (int p = 0; p < PIXELS_PER_GROUP; p++) begin
        for (int c = 0; c < 4; c++) beat.color[p][16*c+:16] = random_half();
      end
      beats.push_back(beat);
    end
  endtask

  task automatic model_beat(retire_t b);
    logic [7:0] formats;
    logic [7:0] qx;
    logic [7:0] qy;
    logic [3:0] quad_valid;
    logic [63:0] coverage;
    blend_target_t s;
    for (int k = 0; k < 4; k++) begin
      formats[2*k+:2] = b.group.formats[k];
      qx[2*k+:2] = b.group.quad[k].qx;
      qy[2*k+:2] = b.group.quad[k].qy;
      quad_valid[k] = b.group.quad[k].valid;
      coverage[16*k+:16] = b.group.quad[k].coverage;
    end
    s = b.group.state.blend[b.target];
    blend_model_beat(int'(b.group.slot[0]), int'(b.group.block_in_tile), int'(b.group.msaa4),
                     int'(formats), int'(b.target), int'(quad_valid), int'(qx), int'(qy), coverage,
                     int'(b.discard), int'(s.enable), int'(s.src_rgb), int'(s.dst_rgb),
                     int'(s.eq_rgb), int'(s.src_alpha), int'(s.dst_alpha), int'(s.eq_alpha),
                     int'(s.write_mask), longint'(b.group.state.blend_constant), b.color);
  endtask

  // Beats go in with random gaps; the model sees each at its handshake
  task automatic run_phase(int phase, bit reset_midway);
    retire_t beats[$];
    int sent;
    sent = 0;
    while (sent < BeatsPerPhase) begin
      make_group(phase, beats);
      foreach (beats[i]) begin
        @(negedge clk);
        while ($urandom_range(
            0, 99
        ) < 30) begin
          in_valid = 1'b0;
          @(negedge clk);
        end
        in_valid = 1'b1;
        in_beat  = beats[i];
        @(posedge clk);
        while (!in_ready) begin
          stalls++;
          @(posedge clk);
        end
        model_beat(beats[i]);
        if (beats[i].last) begin
          block_commit_t c;
          c.buffer = beats[i].group.slot[0];
          c.block_in_tile = beats[i].group.block_in_tile;
          expected_commits.push_back(c);
        end
        sent++;
        beats_sent++;
      end
      if (reset_midway && sent >= BeatsPerPhase / 2) begin
        @(negedge clk);
        in_valid = 1'b0;
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        expected_commits.delete();
        rst_n = 1'b1;
        initialize();
        reset_midway = 0;
      end
    end
    @(negedge clk);
    in_valid = 1'b0;
    repeat (20) @(negedge clk);
    if (busy) begin
      $display("ERROR: blend still busy after the phase");
      errors++;
    end
    if (expected_commits.size() != 0) begin
      $display("ERROR: %0d commits missing", expected_commits.size());
      errors++;
      expected_commits.delete();
    end
    check_contents();
  endtask

  // One word hammered by back-to-back 1x beats of one target, most of them blended, with the
  // input always valid. Each beat is a single pass and a beat's handshake falls in the clock its
  // predecessor starts, so the model gives the gap between every two handshakes.
  task automatic run_word(color_format_e format);
    retire_t beats[$];
    retire_t beat;
    logic [TB_BANKS-1:0] bank_en;
    logic [TB_BANKS-1:0][PIXELS_PER_QUAD-1:0] pixel_en;
    logic [TB_BANKS-1:0][PIXELS_PER_QUAD-1:0] written;
    logic reads;
    int unsigned last_write[TB_BANKS][PIXELS_PER_QUAD];
    int unsigned start[WordBeats];
    int unsigned previous_cycle;
    int unsigned blended;
    int unsigned late;
    int unsigned interval;

    interval = (format == FMT_RGBA16F) ? HalfChainInterval : ChainInterval;
    written = '0;
    blended = 0;
    late = 0;
    previous_cycle = 0;
    for (int i = 0; i < WordBeats; i++) begin
      make_group(0, beats);
      beat = beats[0];
      beat.group.msaa4 = 1'b0;
      beat.group.slot = {2'($urandom), 1'b1};
      beat.group.block_in_tile = 4'd1;
      beat.group.targets = 3'd1;
      beat.group.formats[0] = format;
      beat.target = '0;
      beat.first = 1'b1;
      beat.last = 1'b1;
      for (int k = 0; k < QUADS_PER_GROUP; k++) begin
        beat.group.quad[k].valid = ($urandom_range(0, 7) != 0);
        beat.group.quad[k].qx = {1'b1, 1'(k)};
        beat.group.quad[k].qy = {1'b0, 1'(k >> 1)};
        beat.group.quad[k].coverage = 16'($urandom) & 16'h1111;
      end
      if ($urandom_range(0, 4) == 0) begin
        beat.group.state.blend[0].enable = 1'b0;
        beat.group.state.blend[0].write_mask = 4'hF;
      end else begin
        beat.group.state.blend[0].enable = 1'b1;
      end

      // Banks the pass writes, and whether it reads them first
      reads = beat.group.state.blend[0].enable || beat.group.state.blend[0].write_mask != 4'hF;
      for (int k = 0; k < TB_BANKS; k++) begin
        bank_en[k] = 1'b0;
        for (int p = 0; p < PIXELS_PER_QUAD; p++) begin
          pixel_en[k][p] = 1'b0;
          if (beat.group.quad[k].valid && !beat.discard[4*k+p]
              && beat.group.quad[k].coverage[4*p]) begin
            bank_en[k] = beat.group.state.blend[0].write_mask != '0;
            pixel_en[k][p] = bank_en[k];
          end
        end
      end

      // Start clock of the pass in the rate model
      start[i] = (i == 0) ? 0 : start[i-1] + 1;
      for (int k = 0; k < TB_BANKS; k++) begin
        for (int p = 0; p < PIXELS_PER_QUAD; p++) begin
          if (reads && pixel_en[k][p] && written[k][p]
              && last_write[k][p] + interval > start[i]) begin
            start[i] = last_write[k][p] + interval;
          end
        end
      end
      for (int k = 0; k < TB_BANKS; k++) begin
        for (int p = 0; p < PIXELS_PER_QUAD; p++) begin
          if (pixel_en[k][p]) begin
            written[k][p] = 1'b1;
            last_write[k][p] = start[i];
          end
        end
      end
      if (reads && bank_en != '0) blended++;

      @(negedge clk);
      in_valid = 1'b1;
      in_beat  = beat;
      @(posedge clk);
      while (!in_ready) begin
        stalls++;
        @(posedge clk);
      end
      if (i >= 2 && cycle - previous_cycle != start[i-1] - start[i-2]) begin
        late++;
        if (late < 6) begin
          $display("ERROR: word beat %0d came %0d clocks after the one before, model %0d", i,
                   cycle - previous_cycle, start[i-1] - start[i-2]);
        end
      end
      previous_cycle = cycle;
      model_beat(beat);
      for (int k = 0; k < TB_BANKS; k++) begin
        word_write_t w;
        w.addr = blend_model_touched(k);
        if (w.addr >= 0) begin
          blend_model_read(1, k, w.addr, w.data);
          expected_writes[k].push_back(w);
        end
      end
      expected_commits.push_back('{buffer: beat.group.slot[0], block_in_tile: 4'd1});
      beats_sent++;
    end
    @(negedge clk);
    in_valid = 1'b0;
    repeat (40) @(negedge clk);
    if (late != 0) begin
      $display("ERROR: %0d word beats off the rate model", late);
      errors += late;
    end
    if (busy || expected_commits.size() != 0) begin
      $display("ERROR: blend busy or %0d commits missing after the word beats",
               expected_commits.size());
      errors++;
      expected_commits.delete();
    end
    for (int k = 0; k < TB_BANKS; k++) begin
      if (expected_writes[k].size() != 0) begin
        $display("ERROR: %0d word writes missing in bank %0d", expected_writes[k].size(), k);
        errors++;
        expected_writes[k].delete();
      end
    end
    $display("blend word %s: %0d beats, %0d blended, %0d clocks by the model", format.name(),
             WordBeats, blended, start[WordBeats-1]);
    check_contents();
  endtask

  // In the word scenario every write must match the model's word after its beat in the lanes
  // it writes, so a wrong value is caught even when a later beat covers it
  initial begin
    forever begin
      @(posedge clk);
      for (int k = 0; k < TB_BANKS; k++) begin
        if (word_mode && rst_n && bl_wr_valid[k]) begin
          if (expected_writes[k].size() == 0) begin
            $display("ERROR: unexpected write in bank %0d", k);
            errors++;
          end else begin
            word_write_t want;
            want = expected_writes[k].pop_front();
            word_writes++;
            for (int l = 0; l < TB_LANES; l++) begin
              if (bl_wr[k].lane_en[l] && (bl_wr[k].addr != 8'(want.addr)
                  || bl_wr[k].data[TB_LANE_W*l+:TB_LANE_W]
                  !== want.data[TB_LANE_W*l+:TB_LANE_W])) begin
                errors++;
                if (errors < 12) begin
                  $display("ERROR: bank %0d addr %0d lane %0d wrote %h, model %h at addr %0d", k,
                           bl_wr[k].addr, l, bl_wr[k].data[TB_LANE_W*l+:TB_LANE_W],
                           want.data[TB_LANE_W*l+:TB_LANE_W], want.addr);
                end
              end
            end
          end
        end
      end
    end
  end

  // Commit order follows the groups' last beats
  initial begin
    forever begin
      @(posedge clk);
      if (rst_n && commit_valid) begin
        commits_seen++;
        if (expected_commits.size() == 0) begin
          $display("ERROR: unexpected commit");
          errors++;
        end else begin
          block_commit_t want;
          want = expected_commits.pop_front();
          if (commit !== want) begin
            $display("ERROR: commit %p, want %p", commit, want);
            errors++;
          end
        end
      end
    end
  end

  initial begin
    int seed;
    errors = 0;
    commits_seen = 0;
    beats_sent = 0;
    stalls = 0;
    word_writes = 0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_beat = '0;
    rs_crd_valid = '0;
    rs_crd = '0;
    rs_cwr_valid = '0;
    rs_cwr = '0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    initialize();
    word_mode = $test$plusargs("word");
    if (word_mode) begin
      run_word(FMT_RGBA8);
      run_word(FMT_RGB10A2);
      run_word(FMT_RGBA16F);
    end else begin
      for (int phase = 0; phase < Phases; phase++) begin
        run_phase(phase, phase == 3);
      end
    end
    if (word_mode && word_writes == 0) begin
      $display("ERROR: no word write compared");
      errors++;
    end
    if (stalls == 0 || commits_seen == 0) begin
      $display("ERROR: no hazard stall or no commit seen");
      errors++;
    end
    $display("blend: %0d beats, %0d commits, %0d stall cycles, %0d word writes compared",
             beats_sent, commits_seen, stalls, word_writes);
    if (errors == 0) $display("tb_blend PASS");
    else $display("tb_blend FAIL (%0d errors)", errors);
    $finish(errors != 0);
  end

  initial begin
    #4000000;
    $display("tb_blend FAIL (watchdog)");
    $finish(1);
  end

endmodule
