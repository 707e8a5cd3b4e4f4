// Tile scheduler testbench: the scheduler and fetcher together behind a 150-cycle memory, with
// resolve and rasterizer models; commands, touched bits, tile slots and primitive streams checked
// against a reference walk of the passes, and the gap between non-empty tiles measured

module tb_tile_sched;

  import dm_tbr_pkg::*;
  import tb_tile_pkg::*;

  localparam int unsigned RegionBytes = 1 << 20;
  localparam logic [ADDR_W-1:0] RegionBase = 40'h30_0000_0000;
  localparam longint Watchdog = 3_000_000;

  logic clk = 0;
  logic rst_n = 0;
  always #1 clk = !clk;

  // ---------------------------------------------------------------------------------------------
  // DUT: scheduler and fetcher
  // ---------------------------------------------------------------------------------------------

  logic job_valid;
  logic job_ready;
  job_t job;
  logic hdr_req_valid;
  logic hdr_req_ready;
  mem_rd_req_t hdr_req;
  logic hdr_rsp_valid;
  mem_rd_rsp_t hdr_rsp;
  logic tile_valid;
  logic tile_ready;
  tile_t tile;
  logic tcmd_valid;
  logic tcmd_ready;
  tile_cmd_t tcmd;
  job_t [1:0] job_table;
  logic [NUM_TILE_SLOTS-1:0] slot_free;
  logic job_stored;
  logic job_stored_slot;
  logic tile_started;
  logic pass_done;
  logic busy_sched;
  logic rd_req_valid;
  logic rd_req_ready;
  mem_rd_req_t rd_req;
  logic [AXI_PORTS-1:0] rd_rsp_valid;
  mem_rd_rsp_t [AXI_PORTS-1:0] rd_rsp;
  logic prim_valid;
  logic prim_ready;
  bk_prim_t prim;
  logic job_reads_done;
  logic ptr_error_valid;
  axi_error_t ptr_error;
  logic busy_fetch;

  dm_tile_sched u_sched (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .job_valid_i      (job_valid),
      .job_ready_o      (job_ready),
      .job_i            (job),
      .hdr_req_valid_o  (hdr_req_valid),
      .hdr_req_ready_i  (hdr_req_ready),
      .hdr_req_o        (hdr_req),
      .hdr_rsp_valid_i  (hdr_rsp_valid),
      .hdr_rsp_i        (hdr_rsp),
      .tile_valid_o     (tile_valid),
      .tile_ready_i     (tile_ready),
      .tile_o           (tile),
      .tcmd_valid_o     (tcmd_valid),
      .tcmd_ready_i     (tcmd_ready),
      .tcmd_o           (tcmd),
      .job_table_o      (job_table),
      .job_stored_i     (job_stored),
      .job_stored_slot_i(job_stored_slot),
      .tile_started_o   (tile_started),
      .pass_done_o      (pass_done),
      .busy_o           (busy_sched)
  );

  dm_tile_fetch u_fetch (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .tile_valid_i     (tile_valid),
      .tile_ready_o     (tile_ready),
      .tile_i           (tile),
      .job_table_i      (job_table),
      .hdr_req_valid_i  (hdr_req_valid),
      .hdr_req_ready_o  (hdr_req_ready),
      .hdr_req_i        (hdr_req),
      .hdr_rsp_valid_o  (hdr_rsp_valid),
      .hdr_rsp_o        (hdr_rsp),
      .rd_req_valid_o   (rd_req_valid),
      .rd_req_ready_i   (rd_req_ready),
      .rd_req_o         (rd_req),
      .rd_rsp_valid_i   (rd_rsp_valid),
      .rd_rsp_i         (rd_rsp),
      .prim_valid_o     (prim_valid),
      .prim_ready_i     (prim_ready),
      .prim_o           (prim),
      .job_reads_done_o (job_reads_done),
      .ptr_error_valid_o(ptr_error_valid),
      .ptr_error_o      (ptr_error),
      .busy_o           (busy_fetch)
  );

  tb_tile_mem u_mem (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_valid_i(rd_req_valid),
      .req_ready_o(rd_req_ready),
      .req_i      (rd_req),
      .rsp_valid_o(rd_rsp_valid),
      .rsp_o      (rd_rsp)
  );

  // ---------------------------------------------------------------------------------------------
  // Reference of one pass
  // ---------------------------------------------------------------------------------------------

  int errors = 0;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string msg);
    $display("ERROR at cycle %0d: %s", cycle, msg);
    errors++;
  endfunction

  typedef struct {
    int unsigned bx;
    int unsigned by;
  } coord_t;

  // Bins of an area in header order
  function automatic void bin_order(tile_order_e order, int unsigned bins_x, int unsigned bins_y,
                                    ref coord_t bin_list[$]);
    coord_t c;
    bin_list.delete();
    if (order == ORDER_MORTON) begin
      for (int unsigned sy = 0; sy < (bins_y + 3) / 4; sy++) begin
        for (int unsigned sx = 0; sx < (bins_x + 3) / 4; sx++) begin
          for (int unsigned k = 0; k < 16; k++) begin
            c.bx = 4 * sx + 2 * k[2] + k[0];
            c.by = 4 * sy + 2 * k[3] + k[1];
            if (c.bx < bins_x && c.by < bins_y) bin_list.push_back(c);
          end
        end
      end
    end else begin
      for (int unsigned n = 0; n < bins_x * bins_y; n++) begin
        c.by = n / bins_x;
        c.bx = n % bins_x;
        if (order == ORDER_SERPENTINE && c.by % 2 == 1) c.bx = bins_x - 1 - c.bx;
        bin_list.push_back(c);
      end
    end
  endfunction

  typedef struct {
    tile_cmd_t cmd;
    int bin;
  } exp_cmd_t;

  exp_cmd_t exp_cmds[$];
  tile_t exp_tiles[$];
  int exp_tile_bin[$];
  ring_builder exp_tile_rb[$];
  logic touched_model[int unsigned];
  int last_slot_model;
  int last_layout_model;
  int jobs_given;
  int jobs_stored;
  int reads_done_count;
  int pass_done_expected;
  int pass_done_seen;
  int started_seen;
  int renders_expected;

  typedef struct {
    int unsigned width;
    int unsigned height;
    tile_size_e tile_size;
    tile_order_e order;
    logic msaa4;
    logic [1:0] load_op;
    logic [1:0] store_op;
    logic [1:0] depth_load;
    logic depth_store;
    int unsigned targets;
    logic [MAX_TARGETS-1:0] wide;
    int unsigned fill_pct;
    int unsigned max_count;
    logic header_error;
  } pass_spec_t;

  function automatic color_format_e target_format(pass_spec_t spec, int t);
    if (spec.wide[t]) return FMT_RGBA16F;
    return (t % 2 == 1) ? FMT_RGB10A2 : FMT_RGBA8;
  endfunction

  // Slot layout of a tile as a number: tile size times two, plus one when it has more than four
  // colour layers (one per target at 1x, one per 32 bits of a sample at 4x)
  function automatic int tile_layout(tile_t d);
    int layers;
    layers = 0;
    for (int t = 0; t < int'(d.targets); t++)
      layers += (d.msaa4 && d.formats[t] == FMT_RGBA16F) ? 2 : 1;
    return 2 * int'(d.tile_size) + int'(layers > 4);
  endfunction

  // Slots of a layout over both buffers: a buffer holds 1024 quad words per layer group of four
  function automatic int layout_slots(int layout);
    int quads;
    int layers;
    quads  = (layout / 2 == 0) ? 256 : (layout / 2 == 1) ? 128 : 64;
    layers = (layout % 2 == 1) ? 8 : 4;
    return 2 * ((quads * layers >= 1024) ? 1 : 1024 / (quads * layers));
  endfunction

  // Slot of the next non-empty tile: the next in turn, and at a change of layout the first slot
  // of the buffer that the last tile did not use. A reset leaves no last tile.
  function automatic int model_slot(tile_t d);
    int layout;
    int slot;
    layout = tile_layout(d);
    if (last_slot_model < 0) slot = 0;
    else if (layout != last_layout_model) slot = (last_slot_model % 2 == 0) ? 1 : 0;
    else slot = (last_slot_model + 1) % layout_slots(layout);
    last_slot_model   = slot;
    last_layout_model = layout;
    return slot;
  endfunction

  function automatic pass_state_t make_pass(pass_spec_t spec, logic [ADDR_W-1:0] base);
    pass_state_t p;
    p = '0;
    p.width = PIX_W'(spec.width);
    p.height = PIX_W'(spec.height);
    p.tile_size = spec.tile_size;
    p.tile_order = spec.order;
    p.msaa4 = spec.msaa4;
    p.ring_base = base;
    p.ring_size = RegionBytes - 64 * 4096;
    for (int t = 0; t < MAX_TARGETS; t++) begin
      p.target[t].enable   = (t < spec.targets);
      p.target[t].format   = target_format(spec, t);
      p.target[t].load_op  = load_op_e'(spec.load_op);
      p.target[t].store_op = store_op_e'(spec.store_op);
    end
    p.depth.enable   = 1;
    p.depth.load_op  = load_op_e'(spec.depth_load);
    p.depth.store_op = spec.depth_store ? DEPTH_STORE_STORE : DEPTH_STORE_DISCARD;
    return p;
  endfunction

  // Builds a job's ring and appends the commands and descriptors it must produce
  function automatic job_t build_job(pass_spec_t spec, int job_number, logic first, logic partial,
                                     logic last, int unsigned only_bins[$]);
    ring_builder rb;
    coord_t bin_list[$];
    job_t j;
    int unsigned bins_x;
    int unsigned bins_y;
    int unsigned tile_w;
    int unsigned tile_h;
    logic [ADDR_W-1:0] base;
    logic clear_store;
    logic resolve_loaded;
    logic any_load;
    int unsigned counts[];
    int last_bin;
    int last_sub;

    bins_x = (spec.width + 31) / 32;
    bins_y = (spec.height + 31) / 32;
    bin_order(spec.order, bins_x, bins_y, bin_list);
    base = RegionBase + ADDR_W'(job_number * RegionBytes);
    j = '0;
    j.pass = make_pass(spec, base);
    j.job_id = job_number;
    j.first_of_pass = first;
    j.partial = partial;
    j.last_of_pass = last;

    // Regions come round again after a reset, so drop their old read errors
    foreach (mem_errors[l]) begin
      if (l >= base[ADDR_W-1:LINE_SHIFT] && l < base[ADDR_W-1:LINE_SHIFT] + RegionBytes / 64)
        mem_errors.delete(l);
    end

    // Lists
    rb = new(base, j.pass.ring_size, bin_list.size());
    counts = new[bin_list.size()];
    foreach (counts[b]) begin
      logic pick;
      pick = ($urandom_range(99) < spec.fill_pct);
      if (only_bins.size() != 0) begin
        pick = 0;
        foreach (only_bins[i]) if (only_bins[i] == b) pick = 1;
      end
      counts[b] = pick ? $urandom_range(1, spec.max_count) : 0;
    end
    rb.new_state();
    foreach (counts[b]) begin
      for (int unsigned i = 0; i < counts[b]; i++) begin
        int unsigned hit[$];
        hit.push_back(b);
        if (i % 16 == 15) rb.new_state();
        void'(rb.add_prim(($urandom_range(9) == 0) ? REC_HOMOGENEOUS : REC_SCREEN, hit));
      end
    end
    rb.write_out();

    // A header line that fails to read holds eight empty bins
    if (spec.header_error) begin
      int unsigned line;
      line = $urandom_range((bin_list.size() - 1) / 8);
      mem_errors[base[ADDR_W-1:LINE_SHIFT]+line_addr_t'(line)] = AXI_SLVERR;
      for (int unsigned b = 8 * line; b < 8 * line + 8 && b < bin_list.size(); b++) counts[b] = 0;
    end

    // Pass rules
    clear_store = 0;
    resolve_loaded = 0;
    any_load = 0;
    for (int t = 0; t < spec.targets; t++) begin
      if (spec.store_op != STORE_NONE && spec.load_op == LOAD_CLEAR) clear_store = 1;
      if (spec.msaa4 && spec.load_op == LOAD_LOAD &&
          (spec.store_op == STORE_RESOLVE || spec.store_op == STORE_BOTH))
        resolve_loaded = 1;
      if (spec.load_op == LOAD_LOAD) any_load = 1;
    end
    if (spec.depth_store && spec.depth_load == LOAD_CLEAR) clear_store = 1;
    if (spec.depth_load == LOAD_LOAD) any_load = 1;

    tile_w   = (spec.tile_size == TILE_16X16) ? 16 : 32;
    tile_h   = (spec.tile_size == TILE_32X32) ? 32 : 16;

    // Last tile inside the area
    last_bin = bin_list.size() - 1;
    last_sub = 0;
    for (int s = 0; s < 4; s++) begin
      int unsigned tx;
      int unsigned ty;
      if (sub_tile(
              spec.tile_size, bin_list[last_bin], s, tx, ty
          ) && tx * tile_w < spec.width && ty * tile_h < spec.height)
        last_sub = s;
    end

    if (first) touched_model.delete();
    foreach (bin_list[b]) begin
      for (int s = 0; s < 4; s++) begin
        int unsigned tx;
        int unsigned ty;
        int unsigned key;
        logic touched;
        logic nonempty;
        logic need;
        logic last_tile;
        tile_cmd_t c;
        if (!sub_tile(spec.tile_size, bin_list[b], s, tx, ty)) continue;
        if (tx * tile_w >= spec.width || ty * tile_h >= spec.height) continue;
        key = tx * 65536 + ty;
        touched = touched_model.exists(key) ? touched_model[key] : 0;
        nonempty = (counts[b] != 0);
        last_tile = (b == last_bin) && (s == last_sub);
        need = nonempty || (last && (touched || clear_store || resolve_loaded)) || last_tile;
        if (!need) continue;
        c = '0;
        c.kind = nonempty ? TCMD_RENDER : TCMD_EMPTY;
        c.touched = touched;
        c.tile.entry_count = counts[b];
        c.tile.head_chunk = (counts[b] != 0) ? rb.header(b).head_chunk : 0;
        c.tile.bx = BIN_COORD_W'(bin_list[b].bx);
        c.tile.by = BIN_COORD_W'(bin_list[b].by);
        c.tile.tx = TILE_COORD_W'(tx);
        c.tile.ty = TILE_COORD_W'(ty);
        c.tile.job_slot = 1'(job_number % 2);
        c.tile.load = nonempty ? (touched || any_load) : (last && (touched || resolve_loaded));
        c.tile.last_of_job = last_tile;
        c.tile.msaa4 = spec.msaa4;
        c.tile.tile_size = spec.tile_size;
        c.tile.targets = (TARGET_IDX_W + 1)'(spec.targets);
        for (int t = 0; t < MAX_TARGETS; t++) c.tile.formats[t] = target_format(spec, t);
        c.tile.width  = PIX_W'(spec.width);
        c.tile.height = PIX_W'(spec.height);
        c.tile.slot   = nonempty ? SLOT_W'(model_slot(c.tile)) : '0;
        exp_cmds.push_back('{cmd: c, bin: b});
        if (nonempty) begin
          renders_expected++;
          exp_tiles.push_back(c.tile);
          exp_tile_bin.push_back(b);
          exp_tile_rb.push_back(rb);
          if (partial) touched_model[key] = 1;
        end
      end
    end
    return j;
  endfunction

  function automatic logic sub_tile(tile_size_e size, coord_t bin, int s, output int unsigned tx,
                                    output int unsigned ty);
    tx = 0;
    ty = 0;
    unique case (size)
      TILE_32X32: begin
        tx = bin.bx;
        ty = bin.by;
        return s == 0;
      end
      TILE_32X16: begin
        tx = bin.bx;
        ty = 2 * bin.by + s;
        return s < 2;
      end
      default: begin
        tx = 2 * bin.bx + s % 2;
        ty = 2 * bin.by + s / 2;
        return 1;
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Job source
  // ---------------------------------------------------------------------------------------------

  job_t jobs_to_send[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid <= 1'b0;
    end else begin
      if (job_valid && job_ready) begin
        void'(jobs_to_send.pop_front());
        job_valid <= 1'b0;
      end
      if ((!job_valid || job_ready) && jobs_to_send.size() != 0 && $urandom_range(3) != 0) begin
        job_valid <= 1'b1;
        job <= jobs_to_send[0];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Resolve model: commands in order, renders held until their slot is free, loads, stores,
  // slot frees and job stores
  // ---------------------------------------------------------------------------------------------

  int tcmd_ready_pct = 80;

  // Slots seen per layout, wraps to slot 0 in one layout, and restarts at a layout change by
  // the slot they start at
  int seen_layout;
  int seen_slot;
  logic [NUM_TILE_SLOTS-1:0] slots_seen[6] = '{default: '0};
  int wraps_seen[6] = '{default: 0};
  int restarts_seen[2] = '{default: 0};

  // Renders leave in alternate buffers, and a slot lies inside its layout
  function automatic void check_render_slot(tile_t d);
    int layout;
    layout = tile_layout(d);
    if (int'(d.slot) >= layout_slots(layout))
      fail($sformatf("slot %0d outside layout %0d", d.slot, layout));
    if (seen_slot >= 0 && (int'(d.slot) % 2) == (seen_slot % 2))
      fail($sformatf("slot %0d after slot %0d in the same buffer", d.slot, seen_slot));
    if (seen_slot >= 0 && layout == seen_layout && d.slot == 0 &&
        seen_slot == layout_slots(layout) - 1)
      wraps_seen[layout]++;
    if (seen_slot >= 0 && layout != seen_layout && d.slot < 2) restarts_seen[d.slot]++;
    slots_seen[layout][d.slot] = 1'b1;
    seen_slot   = d.slot;
    seen_layout = layout;
  endfunction
  int load_delay = 8;
  int store_min = 20;
  int store_max = 120;
  longint loaded_at[$];
  int render_slot[$];
  longint free_at[NUM_TILE_SLOTS];
  logic free_pending[NUM_TILE_SLOTS];
  logic slot_held[NUM_TILE_SLOTS];
  int held_renders[$];
  int job_cmds_left[int];
  logic job_last_seen[int];
  int store_queue[$];
  longint empty_done_at[$];
  int empty_job[$];
  int cmd_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tcmd_ready  <= 1'b0;
      slot_free   <= '0;
      job_stored  <= 1'b0;
    end else begin
      tcmd_ready  <= ($urandom_range(99) < tcmd_ready_pct) && (held_renders.size() < 8);
      slot_free   <= '0;
      job_stored  <= 1'b0;
      if (tcmd_valid && tcmd_ready) begin
        int j;
        if (exp_cmds.size() == 0) begin
          fail("unexpected tile command");
        end else begin
          exp_cmd_t e;
          e = exp_cmds.pop_front();
          if (tcmd != e.cmd) begin
            fail($sformatf(
                 "command %0d differs: kind %0d/%0d tile (%0d,%0d)/(%0d,%0d) touched %0d/%0d load %0d/%0d last %0d/%0d slot %0d/%0d count %0d/%0d",
                 cmd_index,
                 tcmd.kind,
                 e.cmd.kind,
                 tcmd.tile.tx,
                 tcmd.tile.ty,
                 e.cmd.tile.tx,
                 e.cmd.tile.ty,
                 tcmd.touched,
                 e.cmd.touched,
                 tcmd.tile.load,
                 e.cmd.tile.load,
                 tcmd.tile.last_of_job,
                 e.cmd.tile.last_of_job,
                 tcmd.tile.slot,
                 e.cmd.tile.slot,
                 tcmd.tile.entry_count,
                 e.cmd.tile.entry_count
                 ));
          end
        end
        cmd_index++;
        j = tcmd.tile.job_slot;
        if (tcmd.kind == TCMD_RENDER) begin
          check_render_slot(tcmd.tile);
          held_renders.push_back(tcmd.tile.slot);
          render_slot.push_back(tcmd.tile.slot);
          job_cmds_left[j]++;
        end else begin
          empty_done_at.push_back(cycle + $urandom_range(store_min, store_max));
          empty_job.push_back(j);
          job_cmds_left[j]++;
        end
        if (tcmd.tile.last_of_job) begin
          if (job_last_seen.exists(j) && job_last_seen[j]) fail("second last_of_job in a job");
          job_last_seen[j] = 1;
          store_queue.push_back(j);
        end
      end
      // Empty tiles complete on their own
      if (empty_done_at.size() != 0 && empty_done_at[0] <= cycle) begin
        job_cmds_left[empty_job[0]]--;
        void'(empty_done_at.pop_front());
        void'(empty_job.pop_front());
      end
      // Slots come back after their store, and a held render takes its slot in order
      for (int s = 0; s < NUM_TILE_SLOTS; s++) begin
        if (free_pending[s] && free_at[s] <= cycle) begin
          slot_free[s] <= 1'b1;
          slot_held[s] = 0;
          free_pending[s] = 0;
        end
      end
      if (held_renders.size() != 0 && !slot_held[held_renders[0]]) begin
        slot_held[held_renders[0]] = 1;
        loaded_at.push_back(cycle + load_delay);
        void'(held_renders.pop_front());
      end
      // Jobs are stored in order once all their tiles are
      if (store_queue.size() != 0 && job_cmds_left[store_queue[0]] == 0) begin
        job_stored <= 1'b1;
        job_stored_slot <= 1'(store_queue[0]);
        job_last_seen[store_queue[0]] = 0;
        void'(store_queue.pop_front());
        jobs_stored++;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Rasterizer model: one primitive per two clocks, waits at a tile start for its load
  // ---------------------------------------------------------------------------------------------

  int gaps_over;
  int started_prims;
  int prims_total;
  logic raster_busy;
  int raster_pct = 100;
  int tile_index;
  int prim_index;
  exp_prim_t cur_prims[$];
  logic cur_err;
  tile_t cur_tile;
  longint last_prim_at;
  longint gap_max;
  longint gap_sum;
  int gap_count;
  logic measure_gap;
  logic have_prev_tile;
  longint first_prim_at;

  // Loads finish load_delay cycles after their command
  int loads_done;
  int begins_taken;
  logic ready_q;
  logic begin_ok;

  always @(posedge clk) begin
    if (loaded_at.size() != 0 && loaded_at[0] <= cycle) begin
      void'(loaded_at.pop_front());
      loads_done++;
    end
  end

  assign begin_ok   = (loads_done > begins_taken);
  assign prim_ready = ready_q && !(prim_valid && prim.kind == BK_TILE_BEGIN && !begin_ok);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q     <= 1'b0;
      raster_busy <= 1'b0;
    end else begin
      raster_busy <= prim_valid && prim_ready && prim.kind == BK_PRIM;
      ready_q <= !(prim_valid && prim_ready && prim.kind == BK_PRIM) && !raster_busy &&
          ($urandom_range(
          99
      ) < raster_pct);
      if (prim_valid && prim_ready) begin
        unique case (prim.kind)
          BK_TILE_BEGIN: begin
            if (exp_tiles.size() == 0) begin
              fail("tile start with no tile expected");
            end else begin
              ring_builder rb;
              logic oor;
              cur_tile = exp_tiles.pop_front();
              rb = exp_tile_rb.pop_front();
              rb.expect_bin(exp_tile_bin.pop_front(), cur_prims, cur_err, oor);
              if (prim.tile != cur_tile)
                fail($sformatf(
                     "tile start (%0d,%0d), expected (%0d,%0d)",
                     prim.tile.tx,
                     prim.tile.ty,
                     cur_tile.tx,
                     cur_tile.ty
                     ));
            end
            begins_taken++;
            tile_index++;
            started_prims = 0;
          end
          BK_PRIM: begin
            if (cur_prims.size() == 0) begin
              fail("primitive beyond the tile's list");
            end else begin
              exp_prim_t p;
              p = cur_prims.pop_front();
              if (prim.record != p.record || prim.state != p.state || prim.rec_kind != p.kind)
                fail("primitive differs");
            end
            if (measure_gap && started_prims == 0 && have_prev_tile) begin
              longint gap;
              gap = cycle - last_prim_at - 2;
              if (gap > gap_max) gap_max = gap;
              gap_sum += gap;
              gap_count++;
              if (gap > 16) gaps_over++;
            end
            if (measure_gap && first_prim_at < 0) first_prim_at = cycle;
            started_prims++;
            prims_total++;
            last_prim_at   = cycle;
            have_prev_tile = 1;
          end
          default: begin
            if (cur_prims.size() != 0) fail("tile ended early");
            if (prim.read_error != cur_err) fail("read_error differs");
            if (prim.tile != cur_tile) fail("tile end descriptor differs");
            free_at[render_slot[0]] = cycle + $urandom_range(store_min, store_max);
            free_pending[render_slot[0]] = 1;
            job_cmds_left[prim.tile.job_slot]--;
            void'(render_slot.pop_front());
          end
        endcase
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && $test$plusargs("trace")) begin
      if (tile_valid && tile_ready)
        $display(
            "%0d desc (%0d,%0d) count %0d last %0d slot %0d",
            cycle,
            tile.tx,
            tile.ty,
            tile.entry_count,
            tile.last_of_job,
            tile.job_slot
        );
      if (tcmd_valid && tcmd_ready)
        $display(
            "%0d cmd %0d (%0d,%0d) slot %0d last %0d",
            cycle,
            tcmd.kind,
            tcmd.tile.tx,
            tcmd.tile.ty,
            tcmd.tile.slot,
            tcmd.tile.last_of_job
        );
      if (prim_valid && prim_ready && prim.kind != BK_PRIM)
        $display("%0d out %0d (%0d,%0d)", cycle, prim.kind, prim.tile.tx, prim.tile.ty);
      if (job_valid && job_ready) $display("%0d job %0d", cycle, job.job_id);
      if (job_stored) $display("%0d stored %0d", cycle, job_stored_slot);
      if (|slot_free) $display("%0d free %b", cycle, slot_free);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (job_reads_done) reads_done_count++;
      if (pass_done) pass_done_seen++;
      if (tile_started) started_seen++;
      if (ptr_error_valid) fail("pointer error on clean lists");
      if (job_stored && job_table[job_stored_slot].last_of_pass) pass_done_expected++;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Sequences
  // ---------------------------------------------------------------------------------------------

  task automatic run_pass(pass_spec_t spec, int unsigned jobs, int unsigned only[$][$]);
    for (int unsigned k = 0; k < jobs; k++) begin
      job_t j;
      int unsigned bins_sel[$];
      if (only.size() > k) bins_sel = only[k];
      // Regions are not reused, so a job may be built while earlier ones run
      j = build_job(spec, jobs_given, k == 0, k + 1 < jobs, k + 1 == jobs, bins_sel);
      jobs_to_send.push_back(j);
      jobs_given++;
    end
  endtask

  task automatic wait_idle();
    longint started_at;
    started_at = cycle;
    while (!(exp_cmds.size() == 0 && exp_tiles.size() == 0 && jobs_to_send.size() == 0 &&
             !job_valid && jobs_stored == jobs_given && reads_done_count == jobs_given &&
             !busy_sched && !busy_fetch)) begin
      @(posedge clk);
      if (cycle - started_at > Watchdog) begin
        $display("ERROR: watchdog: %0d commands and %0d tiles expected, %0d/%0d jobs stored",
                 exp_cmds.size(), exp_tiles.size(), jobs_stored, jobs_given);
        $display(
            "  sched: order %0d slots %b issued %b line %0d hdr %0d cur %0d next %0d b %0d tcmd %0d held %p tile %0d jobv %0d",
            u_sched.order_count_q, u_sched.slot_valid_q, u_sched.issued_q, u_sched.iss_line_q,
            u_sched.hdr_count_q, u_sched.cur_valid_q, u_sched.next_valid_q, u_sched.b_valid_q,
            tcmd_valid, slot_held, tile_valid, job_valid);
        $display(
            "  raster: valid %0d kind %0d loaded %0d renders %0d free %p at %p head slot %0d cmd %0d",
            prim_valid, prim.kind, loaded_at.size(), render_slot.size(), free_pending, free_at,
            u_sched.cmd_head.tile.slot, u_sched.cmd_valid);
        $display(
            "  fetch: ctx %0d tid %0d alc %0d state %0d slots %0d rd %0d rec %0d st %0d s1 %0d o0rdy %0d mem %0d out %0d %0d",
            u_fetch.u_list.ctx_count_q, u_fetch.u_list.tid_count_q, u_fetch.u_list.alc_count_q,
            u_fetch.u_list.alc_state_q, u_fetch.u_list.slot_count_q, u_fetch.u_list.rd_state_q,
            u_fetch.u_rec.u_slots.alloc_count_q, u_fetch.u_rec.u_slots.state_count_q,
            u_fetch.u_rec.u_state.s1_valid_q,
            u_fetch.u_rec.u_out.o0_ready_item, u_mem.outstanding(),
            u_fetch.outstanding_q[0], u_fetch.outstanding_q[1]);
        $display("tile sched test FAIL");
        $finish;
      end
    end
    repeat (10) @(posedge clk);
    if (pass_done_seen != pass_done_expected)
      fail($sformatf("%0d pass_done pulses, expected %0d", pass_done_seen, pass_done_expected));
    if (started_seen != renders_expected)
      fail($sformatf("%0d tile_started pulses, expected %0d", started_seen, renders_expected));
  endtask

  task automatic do_reset();
    rst_n = 0;
    repeat (5) @(posedge clk);
    exp_cmds.delete();
    exp_tiles.delete();
    exp_tile_bin.delete();
    exp_tile_rb.delete();
    jobs_to_send.delete();
    touched_model.delete();
    loaded_at.delete();
    loads_done   = 0;
    begins_taken = 0;
    render_slot.delete();
    job_cmds_left.delete();
    job_last_seen.delete();
    store_queue.delete();
    empty_done_at.delete();
    empty_job.delete();
    for (int s = 0; s < NUM_TILE_SLOTS; s++) begin
      free_pending[s] = 0;
      slot_held[s] = 0;
    end
    held_renders.delete();
    last_slot_model = -1;
    last_layout_model = -1;
    seen_slot = -1;
    seen_layout = -1;
    jobs_given = 0;
    jobs_stored = 0;
    reads_done_count = 0;
    pass_done_expected = 0;
    pass_done_seen = 0;
    started_seen = 0;
    renders_expected = 0;
    cmd_index = 0;
    have_prev_tile = 0;
    @(negedge clk);
    rst_n = 1;
  endtask

  // A pass of full bins that clears and stores, for the slot sequences
  function automatic pass_spec_t slot_pass(tile_size_e tile_size, logic msaa4,
                                          int unsigned targets, logic [MAX_TARGETS-1:0] wide,
                                          int unsigned width, int unsigned height);
    pass_spec_t spec;
    spec.width = width;
    spec.height = height;
    spec.tile_size = tile_size;
    spec.order = ORDER_ROW_MAJOR;
    spec.msaa4 = msaa4;
    spec.load_op = LOAD_CLEAR;
    spec.store_op = STORE_RESOLVE;
    spec.depth_load = LOAD_CLEAR;
    spec.depth_store = 0;
    spec.targets = targets;
    spec.wide = wide;
    spec.fill_pct = 100;
    spec.max_count = 3;
    spec.header_error = 0;
    return spec;
  endfunction

  // Bytes a pixel of the tile takes over every target and sample, which the pass check limits
  function automatic int unsigned tile_bytes(pass_spec_t spec);
    int unsigned bytes;
    bytes = 0;
    for (int t = 0; t < spec.targets; t++) bytes += spec.wide[t] ? 8 : 4;
    return spec.msaa4 ? 4 * bytes : bytes;
  endfunction

  function automatic pass_spec_t random_pass();
    pass_spec_t spec;
    spec.width = $urandom_range(40, 400);
    spec.height = $urandom_range(40, 300);
    spec.tile_size = tile_size_e'($urandom_range(2));
    spec.order = tile_order_e'($urandom_range(2));
    spec.msaa4 = $urandom_range(1);
    spec.load_op = $urandom_range(2);
    spec.store_op = $urandom_range(3);
    spec.depth_load = $urandom_range(2);
    spec.depth_store = $urandom_range(1);
    spec.targets = $urandom_range(1, MAX_TARGETS);
    spec.wide = $urandom_range(15);
    while (tile_bytes(spec) > ((spec.tile_size == TILE_32X32) ? 64 :
        (spec.tile_size == TILE_32X16) ? 128 : 256)) begin
      spec.targets--;
    end
    spec.fill_pct = $urandom_range(0, 60);
    spec.max_count = $urandom_range(1, 50);
    spec.header_error = ($urandom_range(5) == 0);
    return spec;
  endfunction

  initial begin
    pass_spec_t spec;
    int unsigned only[$][$];
    int unsigned bins_a[$];
    int unsigned bins_b[$];
    int unsigned bins_c[$];
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    measure_gap   = 0;
    first_prim_at = -1;
    do_reset();

    // Partial, partial, last at 16x16: bin_list listed before, after, in between and never
    spec.width = 200;
    spec.height = 136;
    spec.tile_size = TILE_16X16;
    spec.order = ORDER_SERPENTINE;
    spec.msaa4 = 1;
    spec.load_op = LOAD_CLEAR;
    spec.store_op = STORE_RESOLVE;
    spec.depth_load = LOAD_CLEAR;
    spec.depth_store = 0;
    spec.targets = 2;
    spec.wide = '0;
    spec.fill_pct = 0;
    spec.max_count = 20;
    spec.header_error = 0;
    bins_a = '{0, 1, 5, 9, 20, 34};
    bins_b = '{1, 2, 9, 21, 34};
    bins_c = '{2, 3, 5, 22, 34};
    only = '{bins_a, bins_b, bins_c};
    run_pass(spec, 3, only);
    wait_idle();
    $display("partial/partial/last at 16x16: %0d commands checked", cmd_index);

    // The same with loads and resolve of loaded samples, Morton order, 32x16
    spec.tile_size = TILE_32X16;
    spec.order = ORDER_MORTON;
    spec.load_op = LOAD_LOAD;
    spec.store_op = STORE_BOTH;
    spec.depth_load = LOAD_DONT_CARE;
    spec.depth_store = 1;
    run_pass(spec, 3, only);
    wait_idle();

    // A pass with no draws and nothing to clear, then one that clears depth
    only.delete();
    spec.fill_pct = 0;
    spec.load_op = LOAD_DONT_CARE;
    spec.store_op = STORE_NONE;
    spec.depth_load = LOAD_DONT_CARE;
    spec.tile_size = TILE_32X32;
    spec.order = ORDER_ROW_MAJOR;
    run_pass(spec, 1, only);
    spec.depth_load  = LOAD_CLEAR;
    spec.depth_store = 1;
    run_pass(spec, 1, only);
    wait_idle();

    // Slots of every layout in turn: enough full tiles to wrap each one's slots, layout changes
    // that restart at either buffer, and passes of one layout that carry the order over. A
    // 32x32 pass is never deep, because its tile may hold 64 bytes a pixel.
    spec = slot_pass(TILE_16X16, 0, 2, '0, 100, 70);
    run_pass(spec, 1, only);
    run_pass(slot_pass(TILE_16X16, 0, 3, 4'b0011, 40, 32), 1, only);
    run_pass(slot_pass(TILE_16X16, 1, 3, 4'b0011, 60, 50), 1, only);
    run_pass(slot_pass(TILE_16X16, 1, 2, 4'b0011, 60, 50), 1, only);
    run_pass(slot_pass(TILE_32X16, 1, 2, 4'b0011, 100, 90), 1, only);
    run_pass(slot_pass(TILE_32X16, 1, 4, 4'b1111, 64, 80), 1, only);
    run_pass(slot_pass(TILE_32X16, 0, 4, 4'b1111, 96, 48), 1, only);
    run_pass(slot_pass(TILE_32X32, 0, 4, 4'b1111, 96, 64), 1, only);
    run_pass(slot_pass(TILE_32X32, 0, 1, '0, 64, 96), 1, only);
    run_pass(slot_pass(TILE_16X16, 1, 4, 4'b0001, 48, 32), 1, only);
    wait_idle();
    for (int layout = 0; layout < 6; layout++) begin
      logic [NUM_TILE_SLOTS-1:0] all;
      if (layout == 1) continue;
      all = NUM_TILE_SLOTS'((1 << layout_slots(layout)) - 1);
      if (slots_seen[layout] != all)
        fail($sformatf("layout %0d: slots %b seen, expected %b", layout, slots_seen[layout], all));
      if (wraps_seen[layout] == 0) fail($sformatf("layout %0d: slots never wrapped", layout));
    end
    if (restarts_seen[0] == 0 || restarts_seen[1] == 0)
      fail($sformatf("layout changes restarted at slot 0 %0d and slot 1 %0d times",
                     restarts_seen[0], restarts_seen[1]));
    $display("slot layouts: %0d commands checked, wraps %p, restarts at slots 0 and 1 %p",
             cmd_index, wraps_seen, restarts_seen);

    // Random passes of one to three jobs with random backpressure
    raster_pct = 70;
    for (int p = 0; p < 12; p++) run_pass(random_pass(), $urandom_range(1, 3), only);
    wait_idle();
    $display("random passes: %0d commands checked, %0d primitives", cmd_index, prims_total);

    // Reset in mid-traffic, then more passes
    for (int p = 0; p < 3; p++) run_pass(random_pass(), $urandom_range(1, 3), only);
    repeat ($urandom_range(500, 3000)) @(posedge clk);
    do_reset();
    for (int p = 0; p < 4; p++) run_pass(random_pass(), $urandom_range(1, 3), only);
    wait_idle();

    // Gap between non-empty tiles with many empty ones between, rasterizer at full rate. Resolve
    // answers at once in the measured run, so that the gap is the scheduler's and the fetcher's
    // own; a second run with short stores and loads is reported for information.
    if (!$value$plusargs("raster_pct=%d", raster_pct)) raster_pct = 100;
    tcmd_ready_pct = 100;
    spec.width = 1920;
    spec.height = 1080;
    spec.tile_size = TILE_32X32;
    spec.order = ORDER_ROW_MAJOR;
    spec.load_op = LOAD_DONT_CARE;
    spec.store_op = STORE_RESOLVE;
    spec.depth_load = LOAD_DONT_CARE;
    spec.depth_store = 0;
    spec.msaa4 = 0;
    spec.fill_pct = 8;
    spec.max_count = 40;
    spec.header_error = 0;
    for (int run = 0; run < 2; run++) begin
      store_min = (run == 0) ? 1 : 10;
      store_max = (run == 0) ? 1 : 20;
      load_delay = (run == 0) ? 1 : 8;
      gap_max = 0;
      gap_sum = 0;
      gap_count = 0;
      gaps_over = 0;
      have_prev_tile = 0;
      measure_gap = 1;
      run_pass(spec, 1, only);
      wait_idle();
      measure_gap = 0;
      $display(
          "gap between non-empty tiles (%0s): max %0d, mean %0.1f cycles over %0d tiles, %0d above 16",
          run == 0 ? "resolve at once" : "stores of 10-20 and loads of 8 cycles", gap_max,
          real'(gap_sum) / real'(gap_count), gap_count, gaps_over);
      if (run == 0 && gap_max > 16) fail("gap between non-empty tiles above 16 cycles");
    end
    if (u_mem.errors != 0) fail("memory model errors");
    $display("%0d clocks with a response beat on both lanes", u_mem.both_lanes);
    if (u_mem.both_lanes == 0) fail("no clock delivered a beat on both lanes");

    if (errors == 0) $display("tile sched test PASS");
    else $display("tile sched test FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
