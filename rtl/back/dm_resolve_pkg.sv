// Resolve unit internals: surface kinds, line descriptors and the map from a surface line's
// lanes to tile buffer words.
package dm_resolve_pkg;
  import dm_tbr_pkg::*;

  // Attachment slots: 2t the target's own surface, 2t + 1 its resolve, 8 depth-stencil
  localparam int unsigned SLOTS = 2 * MAX_TARGETS + 1;
  localparam int unsigned ATTACH_W = 4;
  localparam int unsigned DEPTH_SLOT = 2 * MAX_TARGETS;
  localparam int unsigned LINE_LANES = LINE_W / TB_LANE_W;

  // Clocks from samples to result of an FP16 channel resolve
  localparam int unsigned RESOLVE_HALF_LATENCY = 11;

  typedef enum logic [2:0] {
    SURF_COLOR,
    SURF_SAMPLES,
    SURF_RESOLVE,
    SURF_DEPTH,
    SURF_DEPTH_SAMPLES
  } surface_e;

  typedef enum logic [1:0] {
    LINE_STORE,
    LINE_CLEAR,
    LINE_LOAD,
    LINE_STREAM
  } line_kind_e;

  // One 64-byte line of a surface inside a tile; a streamed resolve line also names the first of
  // the four multisample lines it is resolved from
  typedef struct packed {
    line_kind_e kind;
    surface_e surface;
    logic [TARGET_IDX_W-1:0] target;
    logic half;
    logic rgb10;
    logic [TARGET_IDX_W+1:0] layer_base;
    logic [SLOT_W-1:0] slot;
    slot_layout_t layout;
    logic [PIX_W-1:0] tile_x;
    logic [PIX_W-1:0] tile_y;
    logic [PIX_W-1:0] x;
    logic [PIX_W-1:0] y;
    logic [LINE_ADDR_W-1:0] line;
    logic [LINE_ADDR_W-1:0] source;
    logic [LINE_BYTES-1:0] strobe;
    logic [COLOR_W-1:0] clear;
    logic last;
  } line_t;

  // Where one lane of a line lives in the tile buffer
  typedef struct packed {
    logic [1:0] bank;
    logic [TB_COLOR_ADDR_W-1:0] addr;
    logic [3:0] lane;
    logic [PIX_W-2:0] quad_x;
    logic layer_step;
  } source_t;

  // Bytes per pixel as a power of two
  function automatic int unsigned pixel_shift(surface_e surface, logic half);
    unique case (surface)
      SURF_SAMPLES:       return half ? 5 : 4;
      SURF_DEPTH:         return 2;
      SURF_DEPTH_SAMPLES: return 4;
      default:            return half ? 3 : 2;
    endcase
  endfunction

  function automatic int unsigned tile_width(tile_size_e size);
    return (size == TILE_16X16) ? 16 : 32;
  endfunction

  function automatic int unsigned tile_height(tile_size_e size);
    return (size == TILE_32X32) ? 32 : 16;
  endfunction

  // Slot layout of a tile, from the pass's tile size, sample count and targets it carries
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic slot_layout_t tile_layout(tile_t tile);
    return slot_layout(tile.tile_size, tile.msaa4, tile.targets, tile.formats);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Pixel, sample and half of a line lane
  function automatic void lane_pixel(surface_e surface, logic half, int unsigned lane,
                                     output int unsigned pixel, output int unsigned sample,
                                     output int unsigned upper);
    pixel  = lane;
    sample = 0;
    upper  = 0;
    unique case (surface)
      SURF_SAMPLES: begin
        if (half) begin
          pixel  = lane >> 3;
          sample = (lane & 7) >> 1;
          upper  = lane & 1;
        end else begin
          pixel  = lane >> 2;
          sample = lane & 3;
        end
      end
      SURF_DEPTH_SAMPLES: begin
        pixel  = lane >> 2;
        sample = lane & 3;
      end
      SURF_DEPTH: ;
      default: begin
        if (half) begin
          pixel = lane >> 1;
          upper = lane & 1;
        end
      end
    endcase
  endfunction

  // Tile buffer word and lane of sample `sample` (upper half `upper`) of a pixel; only the
  // descriptor's position fields are read. The tile's block is moved to its block of the buffer,
  // which puts the slot's own words under every address below.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic source_t locate(line_t line, int unsigned x, int unsigned sample,
                                     int unsigned upper);
    source_t src;
    int unsigned lx;
    int unsigned ly;
    int unsigned block;
    int unsigned qx;
    int unsigned qy;
    int unsigned p;
    int unsigned quad;
    int unsigned layer;
    lx = x - 32'(line.tile_x);
    ly = 32'(line.y) - 32'(line.tile_y);
    block = ((ly >> 3) << ((line.layout.tile_size == TILE_16X16) ? 1 : 2)) + (lx >> 3);
    block = 32'(slot_block(line.layout, line.slot, BLOCK_IN_TILE_W'(block)));
    qx = (lx & 7) >> 1;
    qy = (ly & 7) >> 1;
    p = ((ly & 1) << 1) | (lx & 1);
    quad = (block << 2) | ((qy >> 1) << 1) | (qx >> 1);
    src.bank = 2'(((qy & 1) << 1) | (qx & 1));
    src.quad_x = (PIX_W - 1)'(x >> 1);
    src.layer_step = 1'b0;
    if (line.surface == SURF_DEPTH || line.surface == SURF_DEPTH_SAMPLES) begin
      src.addr = TB_COLOR_ADDR_W'(quad);
      src.lane = 4'(4 * p + sample);
      return src;
    end
    if (line.surface == SURF_COLOR) begin
      layer = 32'(line.target);
      src.lane = 4'(4 * p + upper);
    end else if (line.half) begin
      layer = 32'(line.layer_base) + (sample >> 1);
      src.layer_step = 1'(sample >> 1);
      src.lane = 4'(4 * p + 2 * (sample & 1) + upper);
    end else begin
      layer = 32'(line.layer_base);
      src.lane = 4'(4 * p + sample);
    end
    src.addr = {
      2'(layer), 1'(quad >> 5) | 1'(layer >> 2), 1'(quad >> 4) | 1'(layer >> 3), 4'(quad)
    };
    return src;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Load read tags, one per line of the load line RAM; the 16 tags from LOAD_TAGS up belong to
  // streamed resolves
  localparam int unsigned LOAD_TAGS = 192;
  localparam int unsigned LOAD_TAG_W = $clog2(LOAD_TAGS);

  // Store assembly slots, enough for two bank-row reads of four lines each
  localparam int unsigned ASSEMBLY_SLOTS = 8;

  // Store lines held between the tile buffer and memory. The read-out runs at up to 64 B/clk
  // while memory takes about 32 B/clk in a busy scene, so the staging holds what a tile's
  // drained block pairs give beyond that.
  localparam int unsigned STORE_STAGING_LINES = 40;
  localparam int unsigned ASSEMBLY_W = $clog2(ASSEMBLY_SLOTS);

  // RGBA16F resolve lanes and the tag that travels with their results
  localparam int unsigned HALF_LANES = 4;

  typedef struct packed {
    logic [HALF_LANES-1:0] valid;
    logic stream;
    logic [ASSEMBLY_W-1:0] slot;
    logic [1:0] part;
  } half_tag_t;

  // Attachment selection. The helpers take whole commands, passes and line descriptors and read
  // a few fields.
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

  // Colour layers of a 4x pass, up to the last enabled target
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

  // Tile buffer steps of a line, and whether a lane source belongs to a step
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

  // Box resolve of four normalized samples
  function automatic logic [TB_LANE_W-1:0] resolve_unorm(logic [3:0][TB_LANE_W-1:0] samples,
                                                         logic rgb10);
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

  /* verilator lint_on UNUSEDSIGNAL */

  // Order table: commands whose stores are not all acknowledged, and the write counts it keeps.
  // The unit holds up to 16 commands before their stores are done (command, prepare and store
  // queues), and about eight more tiles of a few lines each can wait for write responses.
  localparam int unsigned ORDER_ENTRIES = 24;
  localparam int unsigned ORDER_W = $clog2(ORDER_ENTRIES);
  localparam int unsigned WRITE_COUNT_W = MEM_TAG_W + 2;

  typedef struct packed {
    logic [TILE_COORD_W-1:0] tx;
    logic [TILE_COORD_W-1:0] ty;
  } tile_key_t;

endpackage
