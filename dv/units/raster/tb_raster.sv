// Rasterizer testbench: random tiles and triangles against the C++ coverage and group model,
// shared-edge checks, tile slots and their load pulses, tiles that start ahead of their slot,
// reset in traffic and rate measurements

module tb_raster;
  import dm_tbr_pkg::*;

  import "DPI-C" function void ref_reset();
  import "DPI-C" function void ref_tile(
    int tx,
    int ty,
    int tile_size,
    int msaa4,
    int width,
    int height
  );
  import "DPI-C" function void ref_tile_end();
  import "DPI-C" function void ref_prim(
    int id,
    int x0,
    int y0,
    int x1,
    int y1,
    int x2,
    int y2,
    int det_positive
  );
  import "DPI-C" function void ref_prim_edges(
    int id,
    input longint a[3],
    input longint b[3],
    input longint c[3],
    int x0,
    int y0,
    int x1,
    int y1
  );
  import "DPI-C" function void raster_homog_seed(int seed);
  import "DPI-C" function int raster_homog_make(
    int mode,
    int tx,
    int ty,
    int tw,
    int th,
    int width,
    int height,
    int msaa4,
    output longint a[3],
    output longint b[3],
    output longint c[3],
    output int box[4],
    output int plane[6],
    output int bary[3],
    output int flags[2]
  );
  import "DPI-C" function int raster_homog_pair(
    int tx,
    int ty,
    int tw,
    int th,
    int width,
    int height,
    int msaa4,
    output int sx[3],
    output int sy[3],
    output int screen_positive,
    output longint a[3],
    output longint b[3],
    output longint c[3],
    output int box[4],
    output int plane[6],
    output int bary[3],
    output int flags[2]
  );
  import "DPI-C" function int raster_homog_finish();
  import "DPI-C" function int ref_count();
  import "DPI-C" function int ref_pop(
    output int prim_id,
    output int tile_last,
    output int block_x,
    output int block_y,
    output int block_in_tile,
    output int quad_valid,
    output int quad_pos,
    output longint coverage,
    output longint e0,
    output longint e1,
    output longint e2,
    output longint a0,
    output longint a1,
    output longint a2,
    output longint b0,
    output longint b1,
    output longint b2
  );

  localparam int unsigned Watchdog = 2000000;
  localparam int unsigned ErrorLimit = 20;
  localparam real LargeTarget = 0.9 * 16.0;
  localparam real SmallTarget = 2.0;
  localparam int StartTarget = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1 clk = !clk;

  logic prim_valid;
  logic prim_ready;
  bk_prim_t prim;
  logic [NUM_TILE_SLOTS-1:0] tile_loaded;
  logic grp_valid;
  logic grp_ready;
  group_t grp;
  logic busy;

  dm_raster u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .prim_valid_i (prim_valid),
      .prim_ready_o (prim_ready),
      .prim_i       (prim),
      .tile_loaded_i(tile_loaded),
      .grp_valid_o  (grp_valid),
      .grp_ready_i  (grp_ready),
      .grp_o        (grp),
      .busy_o       (busy)
  );

  int errors = 0;
  longint cycle = 0;

  // Stimulus state
  bk_prim_t tokens[$];
  bk_prim_t prims[int];
  int pair_of[int];
  bit pair_cov[longint];
  int next_prim = 0;
  int next_pair = 0;
  int tile_count = 0;
  int valid_rate = 70;
  int ready_rate = 70;
  int loaded_delay = 20;
  int pulses_ahead = 2;
  int loaded_due[NUM_TILE_SLOTS];
  int pulses_sent[NUM_TILE_SLOTS];
  int begins_queued[NUM_TILE_SLOTS];
  int pulses_seen[NUM_TILE_SLOTS];
  int tiles_out[NUM_TILE_SLOTS];
  int tile_slots[$];
  int tile_layouts[$];
  int entries_through[$];
  int groups_matched = 0;
  int pulses_total = 0;
  bit tile_open = 0;
  int tiles_ended = 0;
  bit late_pulses = 0;
  int late_due = 0;
  bit auto_pulses = 1;
  logic [NUM_TILE_SLOTS-1:0] manual_pulse = '0;
  int pulse_wait = 24;
  // Buffer blocks seen per tile size, deep flag and slot
  bit [15:0] blocks_seen[3][2][NUM_TILE_SLOTS] = '{default: '0};
  longint pulse_cycle = 0;
  longint start_latency_max = 0;
  int ahead_starts = 0;
  bit ahead_expected = 0;
  int ahead_missed = 0;
  // Layout run of the start rule, as seen at the output
  int run_layout = -1;
  bit [NUM_TILE_SLOTS-1:0] run_slots = '0;
  longint pixels_out = 0;
  longint groups_out = 0;
  longint first_out = -1;
  longint last_out = 0;
  longint first_in;
  int homog_prims = 0;

  // ---------------------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------------------

  function automatic int rand_range(int lo, int hi);
    return lo + int'($urandom_range(0, hi - lo));
  endfunction

  typedef struct {
    int tx;
    int ty;
    int size;
    int tw;
    int th;
    int msaa4;
    int width;
    int height;
    int slot;
    tile_t desc;
  } tile_info_t;

  // Colour layers of a tile: one per target at 1x, and at 4x one per 32 bits of a sample
  function automatic int tile_layer_count(tile_t d);
    int layers;
    if (!d.msaa4) return int'(d.targets);
    layers = 0;
    for (int i = 0; i < int'(d.targets); i++) layers += (d.formats[i] == FMT_RGBA16F) ? 2 : 1;
    return layers;
  endfunction

  function automatic bit tile_deep(tile_t d);
    return tile_layer_count(d) > 4;
  endfunction

  function automatic int tile_layout(tile_t d);
    return 2 * int'(d.tile_size) + int'(tile_deep(d));
  endfunction

  // A tile starts on a pulse of its own, or on none when the previous tile of its slot started
  // in the same layout run and that tile's pulse is in
  function automatic bit may_start(int pulses_less_starts, bit same_run);
    return (pulses_less_starts > 0) || (pulses_less_starts == 0 && same_run);
  endfunction

  // Slots of a layout over both buffers: a buffer holds 1024 quad words of a layer's share
  function automatic int slot_count(tile_t d);
    int quads;
    int layers;
    quads  = (d.tile_size == TILE_32X32) ? 256 : (d.tile_size == TILE_32X16) ? 128 : 64;
    layers = tile_deep(d) ? 8 : 4;
    return 2 * ((quads * layers >= 1024) ? 1 : 1024 / (quads * layers));
  endfunction

  // Block of the buffer: the slot's number inside its buffer counts in units of a tile's blocks
  function automatic int expected_block(tile_t d, int block);
    int in_buffer;
    int per_buffer;
    in_buffer  = int'(d.slot) / 2;
    per_buffer = slot_count(d) / 2;
    if (d.tile_size == TILE_32X32) return block;
    if (d.tile_size == TILE_32X16) return block + 8 * (in_buffer % per_buffer);
    return block + 4 * (in_buffer % per_buffer);
  endfunction

  function automatic tile_info_t set_slot(tile_info_t t, int slot);
    t.slot = slot;
    t.desc.slot = SLOT_W'(slot);
    return t;
  endfunction

  // Bytes a pixel of the tile takes over every target and sample, which the pass check limits
  function automatic int pixel_bytes(tile_t d);
    int bytes;
    bytes = 0;
    for (int i = 0; i < int'(d.targets); i++) bytes += (d.formats[i] == FMT_RGBA16F) ? 8 : 4;
    return d.msaa4 ? 4 * bytes : bytes;
  endfunction

  function automatic tile_info_t new_tile(int size, int msaa4, int fixed_tx, int fixed_ty,
                                          int width, int height);
    tile_info_t t;
    t.size = size;
    t.tw = (size == 2) ? 16 : 32;
    t.th = (size == 0) ? 32 : 16;
    t.msaa4 = msaa4;
    if (fixed_tx >= 0) begin
      t.tx = fixed_tx;
      t.ty = fixed_ty;
      t.width = width;
      t.height = height;
    end else begin
      t.tx = rand_range(0, 4096 / t.tw - 1);
      t.ty = rand_range(0, 4096 / t.th - 1);
      t.width = t.tx * t.tw + rand_range(1, t.tw + 24);
      t.height = t.ty * t.th + rand_range(1, t.th + 24);
      if (t.width > 4096) t.width = 4096;
      if (t.height > 4096) t.height = 4096;
    end
    t.desc = '0;
    t.desc.tx = TILE_COORD_W'(t.tx);
    t.desc.ty = TILE_COORD_W'(t.ty);
    t.desc.bx = BIN_COORD_W'(t.tx * t.tw / 32);
    t.desc.by = BIN_COORD_W'(t.ty * t.th / 32);
    t.desc.msaa4 = 1'(msaa4);
    t.desc.tile_size = tile_size_e'(size);
    t.desc.targets = (TARGET_IDX_W + 1)'(rand_range(1, 4));
    for (int i = 0; i < MAX_TARGETS; i++) t.desc.formats[i] = color_format_e'(rand_range(0, 2));
    while (pixel_bytes(t.desc) > ((size == 0) ? 64 : (size == 1) ? 128 : 256)) begin
      t.desc.targets--;
    end
    t.desc.width = PIX_W'(t.width);
    t.desc.height = PIX_W'(t.height);
    t.desc.entry_count = 32'($urandom);
    t = set_slot(t, rand_range(0, slot_count(t.desc) - 1));
    return t;
  endfunction

  task automatic begin_tile(tile_info_t t);
    bk_prim_t tok;
    tok = '0;
    tok.kind = BK_TILE_BEGIN;
    tok.tile = t.desc;
    tokens.push_back(tok);
    begins_queued[t.slot]++;
    tile_slots.push_back(t.slot);
    tile_layouts.push_back(tile_layout(t.desc));
    ref_tile(t.tx, t.ty, t.size, t.msaa4, t.width, t.height);
    tile_count++;
  endtask

  task automatic end_tile(tile_info_t t);
    bk_prim_t tok;
    tok = '0;
    tok.kind = BK_TILE_END;
    tok.tile = t.desc;
    tokens.push_back(tok);
    ref_tile_end();
    entries_through.push_back(groups_matched + ref_count());
  endtask

  // Adds one triangle; returns 0 when it is degenerate and was not added
  function automatic int add_prim(tile_info_t t, int x[3], int y[3], int pair);
    bk_prim_t tok;
    screen_record_t rec;
    logic [$bits(screen_record_t)+31:0] bits;
    logic [$bits(be_state_t)+31:0] state_bits;
    longint det;
    det = (longint'(x[1]) - x[0]) * (longint'(y[2]) - y[0]) -
        (longint'(x[2]) - x[0]) * (longint'(y[1]) - y[0]);
    if (det == 0) return 0;
    for (int i = 0; i < $bits(screen_record_t); i += 32) bits[i+:32] = $urandom;
    rec = screen_record_t'(bits[$bits(screen_record_t)-1:0]);
    for (int i = 0; i < 3; i++) begin
      rec.vx[i] = COORD_W'(x[i]);
      rec.vy[i] = COORD_W'(y[i]);
    end
    rec.det_positive = (det > 0);
    rec.kind = REC_SCREEN;
    tok = '0;
    tok.kind = BK_PRIM;
    tok.tile = t.desc;
    tok.rec_kind = REC_SCREEN;
    tok.record[$bits(screen_record_t)-1:0] = rec;
    for (int i = 0; i < $bits(be_state_t); i += 32) state_bits[i+:32] = $urandom;
    tok.state = be_state_t'(state_bits[$bits(be_state_t)-1:0]);
    tokens.push_back(tok);
    prims[next_prim]   = tok;
    pair_of[next_prim] = pair;
    ref_prim(next_prim, x[0], y[0], x[1], y[1], x[2], y[2], int'(det > 0));
    next_prim++;
    return 1;
  endfunction

  // Homogeneous record from the C++ assembly and setup models
  function automatic void add_homog(tile_info_t t, longint a[3], longint b[3], longint c[3],
                                    int box[4], int plane[6], int bary[3], int flags[2], int pair);
    bk_prim_t tok;
    homog_record_t rec;
    logic [$bits(be_state_t)+31:0] state_bits;
    rec = '0;
    for (int i = 0; i < 3; i++) begin
      rec.edges[i].a = EDGE_AB_W'(a[i]);
      rec.edges[i].b = EDGE_AB_W'(b[i]);
      rec.edges[i].c = EDGE_C_W'(c[i]);
      rec.edges[i].tie = (a[i] > 0) || (a[i] == 0 && b[i] > 0);
      rec.bary_scale[i] = 32'(bary[i]);
      rec.index[i] = $urandom;
    end
    rec.bbox.x0 = PIX_W'(box[0]);
    rec.bbox.y0 = PIX_W'(box[1]);
    rec.bbox.x1 = PIX_W'(box[2]);
    rec.bbox.y1 = PIX_W'(box[3]);
    rec.plane.z_ref = 32'(plane[0]);
    rec.plane.dzdx = 32'(plane[1]);
    rec.plane.dzdy = 32'(plane[2]);
    rec.plane.x_ref = COORD_W'(plane[3]);
    rec.plane.y_ref = COORD_W'(plane[4]);
    rec.plane.clamp = plane[5][0];
    rec.det_positive = flags[0][0];
    rec.front_facing = flags[1][0];
    rec.state_line = RING_LINE_W'($urandom);
    rec.kind = REC_HOMOGENEOUS;
    tok = '0;
    tok.kind = BK_PRIM;
    tok.tile = t.desc;
    tok.rec_kind = REC_HOMOGENEOUS;
    tok.record = rec;
    for (int i = 0; i < $bits(be_state_t); i += 32) state_bits[i+:32] = $urandom;
    tok.state = be_state_t'(state_bits[$bits(be_state_t)-1:0]);
    tokens.push_back(tok);
    prims[next_prim]   = tok;
    pair_of[next_prim] = pair;
    ref_prim_edges(next_prim, a, b, c, box[0], box[1], box[2], box[3]);
    next_prim++;
    homog_prims++;
  endfunction

  // Tiles of a full-HD area with homogeneous triangles and screen/homogeneous pairs
  task automatic homog_tiles(int count);
    for (int i = 0; i < count; i++) begin
      tile_info_t t;
      int size;
      int tw;
      int th;
      size = rand_range(0, 2);
      tw = (size == 2) ? 16 : 32;
      th = (size == 0) ? 32 : 16;
      t = new_tile(
          size,
          rand_range(
              0, 1
          ),
          rand_range(
              0, 1920 / tw - 1
          ),
          rand_range(
              0, 1080 / th - 1
          ),
          1920,
          1080
      );
      begin_tile(t);
      for (int k = 0; k < 6; k++) begin
        longint a[3], b[3], c[3];
        int box[4], plane[6], bary[3], flags[2], sx[3], sy[3], positive;
        if (k < 3) begin
          while (raster_homog_make(
              k, t.tx, t.ty, t.tw, t.th, 1920, 1080, t.msaa4, a, b, c, box, plane, bary, flags
          ) == 0) begin
          end
          add_homog(t, a, b, c, box, plane, bary, flags, -1);
        end else begin
          while (raster_homog_pair(
              t.tx,
              t.ty,
              t.tw,
              t.th,
              1920,
              1080,
              t.msaa4,
              sx,
              sy,
              positive,
              a,
              b,
              c,
              box,
              plane,
              bary,
              flags
          ) == 0) begin
          end
          void'(add_prim(t, sx, sy, next_pair));
          add_homog(t, a, b, c, box, plane, bary, flags, next_pair);
          next_pair++;
        end
      end
      end_tile(t);
    end
  endtask

  // Vertex in 1/256 pixel around the tile; grid snaps to multiples of 32 for exact ties
  function automatic int coord(int base_px, int span_px, int grid);
    int v;
    v = base_px * 256 + rand_range(0, span_px * 256);
    if (grid) v = v - (v % 32 + 32) % 32;
    return v;
  endfunction

  task automatic random_prim(tile_info_t t);
    int x[3];
    int y[3];
    int mode;
    int grid;
    int ox;
    int oy;
    mode = rand_range(0, 5);
    grid = rand_range(0, 2) == 0;
    ox   = t.tx * t.tw;
    oy   = t.ty * t.th;
    case (mode)
      0: begin
        int bx;
        int by;
        bx = ox + rand_range(-2, t.tw - 6);
        by = oy + rand_range(-2, t.th - 6);
        for (int i = 0; i < 3; i++) begin
          x[i] = coord(bx, 8, grid);
          y[i] = coord(by, 8, grid);
        end
      end
      1, 2: begin
        for (int i = 0; i < 3; i++) begin
          x[i] = coord(ox - 12, t.tw + 24, grid);
          y[i] = coord(oy - 12, t.th + 24, grid);
        end
      end
      3: begin
        for (int i = 0; i < 3; i++) begin
          x[i] = coord(ox - 2500, 5000 + t.tw, grid);
          y[i] = coord(oy - 2500, 5000 + t.th, grid);
        end
      end
      default: begin
        // Sliver along a block or tile edge, vertical or horizontal
        int line;
        int vertical;
        vertical = rand_range(0, 1);
        line = (vertical ? ox : oy) * 256 + 8 * 256 * rand_range(0, 4) + rand_range(-2, 2) +
            (rand_range(0, 3) == 0 ? 128 : 0);
        for (int i = 0; i < 3; i++) begin
          int along;
          int across;
          along  = coord((vertical ? oy : ox) - 20, (vertical ? t.th : t.tw) + 40, 0);
          across = line + rand_range(-3, 3);
          x[i]   = vertical ? across : along;
          y[i]   = vertical ? along : across;
        end
      end
    endcase
    void'(add_prim(t, x, y, -1));
  endtask

  // Two triangles on opposite sides of one shared edge
  task automatic random_pair(tile_info_t t);
    int px[4];
    int py[4];
    int x[3];
    int y[3];
    int r;
    int grid;
    longint side2;
    longint side3;
    grid = rand_range(0, 1);
    r = rand_range(2, 40);
    do begin
      for (int i = 0; i < 4; i++) begin
        px[i] = coord(t.tx * t.tw - r / 2, t.tw + r, grid);
        py[i] = coord(t.ty * t.th - r / 2, t.th + r, grid);
      end
      side2 = (longint'(px[1]) - px[0]) * (longint'(py[2]) - py[0]) -
          (longint'(px[2]) - px[0]) * (longint'(py[1]) - py[0]);
      side3 = (longint'(px[1]) - px[0]) * (longint'(py[3]) - py[0]) -
          (longint'(px[3]) - px[0]) * (longint'(py[1]) - py[0]);
    end while (!((side2 > 0 && side3 < 0) || (side2 < 0 && side3 > 0)));
    x = '{px[0], px[1], px[2]};
    y = '{py[0], py[1], py[2]};
    void'(add_prim(t, x, y, next_pair));
    x = '{px[1], px[0], px[3]};
    y = '{py[1], py[0], py[3]};
    void'(add_prim(t, x, y, next_pair));
    next_pair++;
  endtask

  // ---------------------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------------------

  bit stalled;

  always @(posedge clk) begin
    stalled = prim_valid && !prim_ready;
    if (rst_n && prim_valid && prim_ready) begin
      if (first_in < 0) first_in = cycle;
      void'(tokens.pop_front());
    end
    #0.2;
    if (rst_n) begin
      if (!stalled) begin
        prim_valid <= 1'b0;
        if (tokens.size() > 0 && $urandom_range(0, 99) < valid_rate) begin
          prim_valid <= 1'b1;
          prim <= tokens[0];
        end
      end
      grp_ready   <= ($urandom_range(0, 99) < ready_rate);

      // Load pulses in tile order per slot, at most pulses_ahead ahead of the slot's tiles whose
      // groups have started. With late pulses, a tile's pulse comes a fixed time after every
      // earlier tile has ended, as when the resolve unit frees a slot late.
      tile_loaded <= '0;
      if (!auto_pulses) begin
        tile_loaded <= manual_pulse;
        for (int s = 0; s < NUM_TILE_SLOTS; s++) begin
          if (manual_pulse[s]) begin
            pulses_sent[s]++;
            pulses_total++;
          end
        end
        manual_pulse = '0;
      end else if (late_pulses) begin
        if (pulses_total < tile_slots.size() && pulses_total == tiles_ended) begin
          if (late_due <= 0) begin
            tile_loaded[tile_slots[pulses_total]] <= 1'b1;
            pulses_sent[tile_slots[pulses_total]]++;
            pulses_total++;
            late_due = pulse_wait;
          end else begin
            late_due--;
          end
        end
      end else begin
        for (int s = 0; s < NUM_TILE_SLOTS; s++) begin
          if (pulses_sent[s] < begins_queued[s] &&
              pulses_sent[s] < tiles_out[s] + pulses_ahead) begin
            if (loaded_due[s] <= 0) begin
              tile_loaded[s] <= 1'b1;
              pulses_sent[s]++;
              pulses_total++;
              loaded_due[s] = rand_range(0, loaded_delay);
            end else begin
              loaded_due[s]--;
            end
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    #0.1 cycle++;
  end

  // ---------------------------------------------------------------------------------------
  // Checker
  // ---------------------------------------------------------------------------------------

  task automatic check_group();
    int id;
    int last;
    int bx;
    int by;
    int bit_index;
    int qvalid;
    int qpos;
    longint cov;
    longint e[3];
    longint a[3];
    longint b[3];
    bk_prim_t src;
    screen_record_t rec;
    homog_record_t hrec;
    if (ref_pop(
            id,
            last,
            bx,
            by,
            bit_index,
            qvalid,
            qpos,
            cov,
            e[0],
            e[1],
            e[2],
            a[0],
            a[1],
            a[2],
            b[0],
            b[1],
            b[2]
        ) == 0) begin
      $display("ERROR: group with no expected group (block %0d,%0d)", grp.block_x, grp.block_y);
      errors++;
      return;
    end
    groups_matched++;
    groups_out++;
    if (grp.tile_last != 1'(last) || grp.late || grp.tag != '0) begin
      $display("ERROR: tile_last %0b late %0b tag %0d, expected tile_last %0d", grp.tile_last,
               grp.late, grp.tag, last);
      errors++;
      return;
    end
    if (last) begin
      if (grp.block_x != '0 || grp.block_y != '0 || grp.block_in_tile != '0 || grp.quad != '0 ||
          grp.edge_at_block != '0 || grp.index != '0) begin
        $display("ERROR: marker group with non-zero fields");
        errors++;
      end
      return;
    end
    src  = prims[id];
    rec  = screen_record_t'(src.record[$bits(screen_record_t)-1:0]);
    hrec = homog_record_t'(src.record);
    if (int'(grp.block_x) != bx || int'(grp.block_y) != by ||
        int'(grp.block_in_tile) != expected_block(src.tile, bit_index)) begin
      $display("ERROR: prim %0d: block %0d,%0d (%0d), expected %0d,%0d (%0d, slot %0d)", id,
               grp.block_x, grp.block_y, grp.block_in_tile, bx, by,
               expected_block(src.tile, bit_index), src.tile.slot);
      errors++;
    end
    blocks_seen[src.tile.tile_size][tile_deep(src.tile)][src.tile.slot][grp.block_in_tile] = 1'b1;
    for (int q = 0; q < QUADS_PER_GROUP; q++) begin
      logic [15:0] exp_cov;
      exp_cov = 16'(cov >> (16 * q));
      if (grp.quad[q].valid != qvalid[q] || grp.quad[q].coverage != exp_cov ||
          (qvalid[q] && ({grp.quad[q].qy, grp.quad[q].qx} != 4'(qpos >> (4 * q))))) begin
        $display(
            "ERROR: prim %0d block %0d,%0d slot %0d: valid %0b q %0d,%0d cov %h, expected %0d %h cov %h",
            id, bx, by, q, grp.quad[q].valid, grp.quad[q].qx, grp.quad[q].qy, grp.quad[q].coverage,
            qvalid[q], 4'(qpos >> (4 * q)), exp_cov);
        errors++;
      end
      if (!grp.quad[q].valid && (grp.quad[q].qx != '0 || grp.quad[q].qy != '0)) begin
        $display("ERROR: empty slot with a position");
        errors++;
      end
      if (grp.quad[q].valid) begin
        for (int p = 0; p < PIXELS_PER_QUAD; p++) begin
          pixels_out += (grp.quad[q].coverage[4*p+:4] != '0);
          for (int s = 0; s < SAMPLES_PER_PIXEL; s++) begin
            if (grp.quad[q].coverage[4*p+s] && pair_of[id] >= 0) begin
              longint key;
              key = (longint'(pair_of[id]) << 32) |
                  (longint'(8 * bx + 2 * grp.quad[q].qx + p % 2) << 16) |
                  (longint'(8 * by + 2 * grp.quad[q].qy + p / 2) << 2) | longint'(s);
              if (pair_cov.exists(key)) begin
                $display("ERROR: shared edge: sample covered twice (pair %0d)", pair_of[id]);
                errors++;
              end
              pair_cov[key] = 1'b1;
            end
          end
        end
      end
    end
    for (int i = 0; i < 3; i++) begin
      if (grp.edge_at_block[i] != EDGE_E_W'(e[i]) || grp.edge_a[i] != EDGE_AB_W'(a[i]) ||
          grp.edge_b[i] != EDGE_AB_W'(b[i])) begin
        $display("ERROR: prim %0d edge %0d: E %0d a %0d b %0d, expected %0d %0d %0d", id, i,
                 $signed(grp.edge_at_block[i]), $signed(grp.edge_a[i]), $signed(grp.edge_b[i]),
                 e[i], a[i], b[i]);
        errors++;
      end
    end
    if (src.rec_kind == REC_HOMOGENEOUS) begin
      if (grp.slot != src.tile.slot || grp.msaa4 != src.tile.msaa4 ||
          grp.targets != src.tile.targets || grp.formats != src.tile.formats ||
          grp.plane != hrec.plane || grp.bary_scale != hrec.bary_scale ||
          grp.index != hrec.index || grp.front_facing != hrec.front_facing ||
          grp.state != src.state) begin
        $display("ERROR: prim %0d: copied homogeneous fields differ", id);
        errors++;
      end
    end else if (grp.slot != src.tile.slot || grp.msaa4 != src.tile.msaa4 ||
        grp.targets != src.tile.targets || grp.formats != src.tile.formats ||
        grp.plane.z_ref != rec.z_ref || grp.plane.dzdx != rec.dzdx ||
        grp.plane.dzdy != rec.dzdy || grp.plane.clamp != rec.clamp ||
        grp.plane.x_ref != rec.vx[0] || grp.plane.y_ref != rec.vy[0] ||
        grp.bary_scale != rec.bary_scale || grp.index != rec.index ||
        grp.front_facing != rec.front_facing || grp.state != src.state) begin
      $display("ERROR: prim %0d: copied fields differ", id);
      errors++;
    end
  endtask

  // Pulses the rasterizer has sampled before this clock edge
  always @(posedge clk) begin
    #0.05;
    if (rst_n) begin
      for (int s = 0; s < NUM_TILE_SLOTS; s++) begin
        if (tile_loaded[s]) begin
          pulses_seen[s]++;
          pulse_cycle = cycle;
        end
      end
    end
  end

  // Every group and marker carries its tile's slot, and a tile's first group, or its marker
  // when it has none, leaves only once the start rule lets the tile start. The pulses counted
  // here may include some that came after the start, which never makes a start look early.
  task automatic check_tile_start();
    int slot;
    int layout;
    int pulses_less_starts;
    bit same_run;
    if (tiles_ended >= tile_slots.size()) begin
      $display("ERROR: group beyond the tiles sent");
      errors++;
      return;
    end
    slot = tile_slots[tiles_ended];
    if (int'(grp.slot) != slot) begin
      $display("ERROR: tile %0d: group of slot %0d, expected %0d", tiles_ended, grp.slot, slot);
      errors++;
    end
    if (!tile_open) begin
      layout = tile_layouts[tiles_ended];
      pulses_less_starts = pulses_seen[slot] - tiles_out[slot];
      same_run = (layout == run_layout) && run_slots[slot];
      if (!may_start(pulses_less_starts, same_run)) begin
        $display(
            "ERROR: tile %0d (slot %0d, layout %0d, %0s) starts with %0d pulses for %0d earlier tiles of its slot",
            tiles_ended, slot, layout, same_run ? "in its slot's run" : "new in the run",
            pulses_seen[slot], tiles_out[slot]);
        errors++;
      end
      if (pulses_less_starts == 0) ahead_starts++;
      if (ahead_expected && same_run && pulses_less_starts > 0) ahead_missed++;

      // Only a tile that must wait for its own pulse shows the start latency
      if (late_pulses && !same_run && cycle - pulse_cycle > start_latency_max) begin
        start_latency_max = cycle - pulse_cycle;
      end

      tiles_out[slot]++;
      if (layout != run_layout) run_slots = '0;
      run_layout = layout;
      run_slots[slot] = 1'b1;
    end
    tile_open = !grp.tile_last;
    if (grp.tile_last) tiles_ended++;
  endtask

  longint groups_accepted = 0;

  always @(posedge clk) begin
    if (rst_n && grp_valid && grp_ready) begin
      groups_accepted++;
      if (first_out < 0) first_out = cycle;
      last_out = cycle;
      check_tile_start();
      check_group();
    end
  end

  // ---------------------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------------------

  task automatic clear_state();
    tokens.delete();
    ref_reset();
    for (int s = 0; s < NUM_TILE_SLOTS; s++) begin
      loaded_due[s] = 0;
      pulses_sent[s] = 0;
      begins_queued[s] = 0;
      pulses_seen[s] = 0;
      tiles_out[s] = 0;
    end
    tile_slots.delete();
    tile_layouts.delete();
    entries_through.delete();
    groups_matched = 0;
    run_layout = -1;
    run_slots = '0;
    pulses_total = 0;
    late_due = 0;
    manual_pulse = '0;
    tile_open = 0;
    tiles_ended = 0;
  endtask

  // Tokens and pulses set up between the two halves are seen in the first clock after reset
  task automatic reset_enter();
    #0.1 rst_n <= 1'b0;
    prim_valid  <= 1'b0;
    grp_ready   <= 1'b0;
    tile_loaded <= '0;
    repeat (3) @(posedge clk);
    clear_state();
  endtask

  task automatic reset_leave();
    #0.5 rst_n <= 1'b1;
  endtask

  task automatic do_reset();
    reset_enter();
    reset_leave();
  endtask

  task automatic wait_done(int limit, string what);
    int n;
    n = 0;
    while ((tokens.size() > 0 || ref_count() > 0 || busy) && n < limit) begin
      @(posedge clk);
      n++;
    end
    if (n >= limit) begin
      $display("ERROR: %s: %0d tokens and %0d groups left after %0d cycles", what, tokens.size(),
               ref_count(), limit);
      errors++;
    end
  endtask

  task automatic random_tiles(int count, int max_prims);
    for (int i = 0; i < count; i++) begin
      tile_info_t t;
      int n;
      t = new_tile(rand_range(0, 2), rand_range(0, 1), -1, 0, 0, 0);
      begin_tile(t);
      n = rand_range(0, max_prims);
      for (int k = 0; k < n; k++) begin
        if (rand_range(0, 4) == 0) random_pair(t);
        else random_prim(t);
      end
      end_tile(t);
    end
  endtask

  // Runs of tiles in one layout, with random slots
  task automatic layout_runs(int runs, int max_prims);
    for (int r = 0; r < runs; r++) begin
      tile_info_t first;
      first = new_tile(rand_range(0, 2), rand_range(0, 1), -1, 0, 0, 0);
      for (int i = rand_range(1, 8); i > 0; i--) begin
        tile_info_t t;
        int n;
        t = new_tile(first.size, first.msaa4, -1, 0, 0, 0);
        t.desc.targets = first.desc.targets;
        t.desc.formats = first.desc.formats;
        t = set_slot(t, rand_range(0, slot_count(t.desc) - 1));
        begin_tile(t);
        n = rand_range(0, max_prims);
        for (int k = 0; k < n; k++) random_prim(t);
        end_tile(t);
      end
    end
  endtask

  // One tile covered whole by a large triangle
  task automatic covered_tile(tile_info_t t);
    int x[3];
    int y[3];
    begin_tile(t);
    x = '{-2100 * 256, 6200 * 256, -100 * 256};
    y = '{-100 * 256, -100 * 256, 6200 * 256};
    void'(add_prim(t, x, y, -1));
    end_tile(t);
  endtask

  // Every slot of every tile size with 1x, 4x of four layers and 4x of five and eight layers.
  // A 32x32 tile holds at most 64 bytes a pixel, so it has no deep pass.
  task automatic slot_tiles();
    color_format_e formats[4][MAX_TARGETS];
    int targets[4];
    targets = '{2, 2, 3, 4};
    formats[0] = '{FMT_RGBA16F, FMT_RGBA16F, FMT_RGBA8, FMT_RGBA8};
    formats[1] = '{FMT_RGBA16F, FMT_RGBA16F, FMT_RGBA8, FMT_RGBA8};
    formats[2] = '{FMT_RGBA16F, FMT_RGB10A2, FMT_RGBA16F, FMT_RGBA8};
    formats[3] = '{FMT_RGBA16F, FMT_RGBA16F, FMT_RGBA16F, FMT_RGBA16F};
    for (int size = 0; size < 3; size++) begin
      for (int kind = 0; kind < ((size == 0) ? 2 : 4); kind++) begin
        tile_info_t t;
        t = new_tile(size, kind != 0, 0, 0, 2048, 2048);
        t.desc.targets = (TARGET_IDX_W + 1)'(targets[kind]);
        for (int i = 0; i < MAX_TARGETS; i++) t.desc.formats[i] = formats[kind][i];
        if (tile_deep(t.desc) != (kind >= 2)) begin
          $display("ERROR: slot tiles: layer count %0d of kind %0d", tile_layer_count(t.desc),
                   kind);
          errors++;
        end
        for (int slot = 0; slot < slot_count(t.desc); slot++) begin
          tile_info_t u;
          u = new_tile(size, kind != 0, rand_range(0, 7), rand_range(0, 7), 2048, 2048);
          u.desc.targets = t.desc.targets;
          u.desc.formats = t.desc.formats;
          covered_tile(set_slot(u, slot));
        end
      end
    end
  endtask

  // Buffer blocks seen in every slot of every layout: exactly the slot's own
  task automatic check_slot_blocks();
    for (int size = 0; size < 3; size++) begin
      for (int deep = 0; deep < ((size == 0) ? 1 : 2); deep++) begin
        tile_t d;
        int blocks;
        d = '0;
        d.tile_size = tile_size_e'(size);
        d.msaa4 = 1'b1;
        d.targets = deep ? 3'd4 : 3'd1;
        d.formats = {4{FMT_RGBA16F}};
        blocks = (size == 0) ? 16 : (size == 1) ? 8 : 4;
        for (int slot = 0; slot < NUM_TILE_SLOTS; slot++) begin
          bit [15:0] mask;
          mask = '0;
          d.slot = SLOT_W'(slot);
          if (slot < slot_count(d)) begin
            for (int k = 0; k < blocks; k++) mask[expected_block(d, k)] = 1'b1;
          end
          if (blocks_seen[size][deep][slot] != mask) begin
            $display("ERROR: size %0d deep %0d slot %0d: blocks %h, expected %h", size, deep,
                     slot, blocks_seen[size][deep][slot], mask);
            errors++;
          end
        end
      end
    end
  endtask

  // Tiles queue behind one whose slot has no pulse yet, while the pulses of every other slot,
  // in both buffers, are in
  task automatic own_pulse_wait();
    longint groups_before;
    auto_pulses = 0;
    for (int i = 0; i < NUM_TILE_SLOTS; i++) begin
      tile_info_t t;
      t = new_tile(2, 0, 3 + i, 5, 2048, 2048);
      t.desc.targets = 3'd2;
      covered_tile(set_slot(t, (2 + i) % NUM_TILE_SLOTS));
    end
    groups_before = groups_accepted;
    repeat (40) @(posedge clk);
    manual_pulse = ~NUM_TILE_SLOTS'(1 << 2);
    repeat (200) @(posedge clk);
    if (groups_accepted != groups_before) begin
      $display("ERROR: %0d groups left before their slot's load pulse",
               groups_accepted - groups_before);
      errors++;
    end
    manual_pulse[2] = 1'b1;
    wait_done(20000, "own slot pulse");
    if (groups_accepted == groups_before) begin
      $display("ERROR: no group after the slot's load pulse");
      errors++;
    end
    auto_pulses = 1;
  endtask

  // Tile of a fixed layout: 1x with two targets, or deep at 4x with three FP16 targets (six
  // layers), which a 32x32 tile cannot hold
  function automatic tile_info_t layout_tile(int size, int deep, int slot);
    tile_info_t t;
    t = new_tile(size, deep, rand_range(0, 15), rand_range(0, 15), 2048, 2048);
    t.desc.targets = deep ? 3'd3 : 3'd2;
    for (int i = 0; i < MAX_TARGETS; i++) t.desc.formats[i] = deep ? FMT_RGBA16F : FMT_RGBA8;
    return set_slot(t, slot);
  endfunction

  // Groups and marker, or the marker alone
  task automatic directed_tile(int size, int deep, int slot, bit has_groups);
    tile_info_t t;
    t = layout_tile(size, deep, slot);
    if (has_groups) begin
      covered_tile(t);
    end else begin
      begin_tile(t);
      end_tile(t);
    end
  endtask

  task automatic send_pulse(int slot);
    manual_pulse[slot] = 1'b1;
    repeat (2) @(posedge clk);
  endtask

  // The first token is taken in the first clock after reset
  task automatic leave_with_start();
    int queued;
    queued = tokens.size();
    prim_valid = 1'b1;
    prim = tokens[0];
    reset_leave();
    @(posedge clk);
    #0.15;
    if (tokens.size() != queued - 1) begin
      $display("ERROR: tile start not taken in the first clock after reset");
      errors++;
    end
  endtask

  // After the traffic settles, exactly the first `started` tiles since reset have started and
  // every group and marker of theirs is out, and the start rule lets the next tile wait
  task automatic expect_started(int started, string what);
    int next_slot;
    int expected_groups;
    repeat (400) @(posedge clk);
    if (tiles_ended != started || tile_open) begin
      $display("ERROR: %s: %0d tiles ended (one more open %0b), expected %0d", what, tiles_ended,
               tile_open, started);
      errors++;
    end
    expected_groups = (started == 0) ? 0 : entries_through[started-1];
    if (groups_matched != expected_groups) begin
      $display("ERROR: %s: %0d groups and markers out, expected %0d", what, groups_matched,
               expected_groups);
      errors++;
    end
    if (tiles_ended < tile_slots.size()) begin
      next_slot = tile_slots[tiles_ended];
      if (may_start(
              pulses_seen[next_slot] - tiles_out[next_slot],
              tile_layouts[tiles_ended] == run_layout && run_slots[next_slot]
          )) begin
        $display("ERROR: %s: tile %0d of slot %0d may start and has not", what, tiles_ended,
                 next_slot);
        errors++;
      end
    end
  endtask

  // Tile starts with pulses withheld or early, across changes of layout and resets
  task automatic ahead_tiles();
    int groups_before;
    auto_pulses = 0;
    do_reset();

    // First tile of a slot waits for its own pulse, the second starts on the first's
    directed_tile(2, 0, 0, 1);
    directed_tile(2, 0, 0, 1);
    directed_tile(2, 0, 0, 0);
    directed_tile(2, 0, 1, 1);
    expect_started(0, "first tile after reset without its pulse");
    send_pulse(1);
    expect_started(0, "pulse of a later tile's slot");
    send_pulse(0);
    expect_started(2, "second tile of a slot ahead of its pulse");
    send_pulse(0);
    expect_started(4, "third tile of a slot on the second's pulse");

    // Deep flag changes, first in another slot, with the slot's count at zero
    send_pulse(0);
    send_pulse(1);
    directed_tile(2, 1, 1, 1);
    directed_tile(2, 1, 0, 1);
    directed_tile(2, 1, 0, 1);
    expect_started(5, "first tile of a slot after a deep-flag change");
    send_pulse(0);
    expect_started(7, "tile ahead after a deep-flag change");
    send_pulse(0);

    // Tile size changes and back, so the slot's last tile has this layout but another run
    directed_tile(1, 0, 1, 1);
    directed_tile(2, 1, 0, 1);
    expect_started(7, "first tile of a slot after a tile-size change");
    send_pulse(1);
    expect_started(8, "first tile of a slot in a new run of an earlier layout");
    send_pulse(0);
    expect_started(9, "tile of a new run on its own pulse");

    // Three pulses ahead of their tiles, then one tile more starts ahead
    send_pulse(2);
    send_pulse(2);
    send_pulse(2);
    for (int i = 0; i < 5; i++) directed_tile(2, 1, 2, i != 2);
    expect_started(13, "three early pulses");
    send_pulse(2);
    expect_started(14, "tile ahead after early pulses");

    // Reset while a tile that started ahead sends its groups, with a tile of the same layout
    // and slot in the first clock after reset
    groups_before = groups_matched;
    directed_tile(2, 1, 2, 1);
    send_pulse(2);
    while (groups_matched == groups_before) @(posedge clk);
    reset_enter();
    directed_tile(2, 1, 2, 1);
    directed_tile(2, 1, 2, 1);
    leave_with_start();
    expect_started(0, "first tile after a reset in a layout run");
    send_pulse(2);
    expect_started(2, "tile ahead after reset");

    // Reset with a tile and its pulse in the first clock after it
    reset_enter();
    for (int i = 0; i < 3; i++) directed_tile(2, 0, 3, 1);
    tile_loaded[3] = 1'b1;
    pulses_sent[3]++;
    pulses_total++;
    leave_with_start();
    expect_started(2, "pulse in the first clock after reset");
    send_pulse(3);
    expect_started(3, "last tile after reset");

    auto_pulses = 1;
  endtask

  initial begin
    int seed;
    longint small_tris;
    real rate;
    int late_ahead;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    prim_valid = 1'b0;
    prim = '0;
    grp_ready = 1'b0;
    tile_loaded = '0;
    do_reset();

    // Random tiles, then a reset in mid-traffic, then random tiles again
    random_tiles(150, 12);
    repeat (1500) @(posedge clk);
    do_reset();
    random_tiles(250, 12);
    wait_done(400000, "random tiles");

    // Layout runs with each pulse late and at most one ahead of the tiles out, so that tiles
    // often start ahead, with a reset in traffic
    pulses_ahead = 1;
    loaded_delay = 60;
    layout_runs(30, 6);
    repeat (1000) @(posedge clk);
    do_reset();
    layout_runs(30, 6);
    wait_done(400000, "layout runs");
    pulses_ahead = 2;
    loaded_delay = 20;
    $display("layout runs: %0d tile starts on the previous tile's pulse", ahead_starts);
    if (ahead_starts == 0) begin
      $display("ERROR: no tile started ahead of its pulse in the layout runs");
      errors++;
    end

    // Homogeneous records mixed with screen-path pairs
    raster_homog_seed(seed);
    homog_tiles(60);
    wait_done(400000, "homogeneous tiles");

    // Slot blocks of every layout, then a tile waiting for its own slot's pulse
    slot_tiles();
    wait_done(400000, "slot tiles");
    check_slot_blocks();
    own_pulse_wait();
    $display("slot tiles: buffer blocks of every slot in five layouts, and a start on its own pulse");

    // Start rule with pulses given by hand
    ahead_tiles();
    wait_done(20000, "tiles ahead");
    $display("tiles ahead: %0d tile starts on the previous tile's pulse in all", ahead_starts);

    // Large triangles: one triangle over every tile, 32x32 single sample, no back-pressure
    valid_rate   = 100;
    ready_rate   = 100;
    loaded_delay = 0;
    repeat (10) @(posedge clk);
    pixels_out = 0;
    first_out  = -1;
    for (int i = 0; i < 64; i++) begin
      tile_info_t t;
      int x[3];
      int y[3];
      t = new_tile(0, 0, i % 16, i / 16, 2048, 2048);
      begin_tile(t);
      x = '{-2100 * 256, 6200 * 256, -100 * 256};
      y = '{-100 * 256, -100 * 256, 6200 * 256};
      void'(add_prim(t, x, y, -1));
      end_tile(t);
    end
    wait_done(100000, "large triangles");
    rate = real'(pixels_out) / real'(last_out - first_out + 1);
    $display("large triangles: %0d pixels in %0d clocks, %.2f pixels per clock (target %.1f)",
             pixels_out, last_out - first_out + 1, rate, LargeTarget);
    if (rate < LargeTarget) begin
      $display("ERROR: large-triangle rate below target");
      errors++;
    end

    // Late pulses, each a fixed time after every earlier tile has ended. In one layout every
    // tile starts ahead of its pulse, because the slot's previous tile has had its own. Then the
    // layout changes at every tile, so each tile waits for its pulse, and its setup and walk
    // must be done by the time the pulse comes.
    late_pulses = 1;
    late_due = pulse_wait;
    ahead_expected = 1;
    ahead_missed = 0;
    late_ahead = ahead_starts;
    for (int i = 0; i < 16; i++) covered_tile(new_tile(0, 0, i % 16, 0, 2048, 2048));
    wait_done(100000, "late pulses in one layout");
    ahead_expected = 0;
    late_ahead = ahead_starts - late_ahead;
    start_latency_max = 0;
    for (int i = 0; i < 16; i++) covered_tile(new_tile(i % 2, 0, i % 16, 0, 2048, 2048));
    wait_done(100000, "late pulses in changing layouts");
    late_pulses = 0;
    $display(
        "late pulses: %0d of 16 tiles in one layout started ahead, and after a change of layout the first group came at most %0d clocks after the load pulse (target %0d)",
        late_ahead, start_latency_max, StartTarget);
    if (ahead_missed != 0) begin
      $display("ERROR: %0d tiles waited for their own pulse behind a loaded tile of their slot",
               ahead_missed);
      errors++;
    end
    if (start_latency_max > StartTarget) begin
      $display("ERROR: tile start too slow after a late load pulse");
      errors++;
    end

    // Small triangles inside one 4x4-pixel square each (one group), then larger ones inside one
    // block (up to two groups), 40 to a tile
    for (int size = 4; size <= 6; size += 2) begin
      repeat (10) @(posedge clk);
      first_in   = -1;
      small_tris = 0;
      groups_out = 0;
      for (int i = 0; i < 50; i++) begin
        tile_info_t t;
        t = new_tile(0, 0, i % 16, i / 16, 2048, 2048);
        begin_tile(t);
        for (int k = 0; k < 40; k++) begin
          int x  [3];
          int y  [3];
          int bx;
          int by;
          bx = t.tx * 32 + 8 * rand_range(0, 3) + ((size == 4) ? 2 * rand_range(0, 2) : 1);
          by = t.ty * 32 + 8 * rand_range(0, 3) + ((size == 4) ? 2 * rand_range(0, 2) : 1);
          x  = '{bx * 256 + 20, (bx + size) * 256 - 20, bx * 256 + rand_range(20, size * 256 - 20)};
          y  = '{by * 256 + 20, by * 256 + rand_range(20, size * 256 - 20), (by + size) * 256 - 20};
          small_tris += add_prim(t, x, y, -1);
        end
        end_tile(t);
      end
      wait_done(100000, "small triangles");
      rate = real'(last_out - first_in + 1) / real'(small_tris);
      $display(
          "%0dx%0d-pixel triangles: %0d in %0d clocks, %.2f clocks per triangle, %.2f groups per triangle (target %.1f clocks for one group)",
          size, size, small_tris, last_out - first_in + 1, rate,
          real'(groups_out - 50) / real'(small_tris), SmallTarget);
      if (size == 4 && rate > SmallTarget) begin
        $display("ERROR: small-triangle rate below target");
        errors++;
      end
    end

    $display(
        "raster: %0d tiles, %0d primitives (%0d homogeneous), %0d groups checked, %0d shared-edge pairs",
        tile_count, next_prim, homog_prims, groups_out, next_pair);
    errors += raster_homog_finish();
    if (errors == 0) begin
      $display("tb_raster: PASS");
      $finish;
    end else begin
      $display("tb_raster: %0d errors FAIL", errors);
      $fatal(1);
    end
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $display("tb_raster: watchdog expired FAIL");
    $fatal(1);
  end

  // A run with this many mismatches has failed, so it stops rather than checking on
  always @(posedge clk) begin
    if (errors >= ErrorLimit) begin
      $display("tb_raster: %0d errors FAIL", errors);
      $fatal(1);
    end
  end

endmodule
