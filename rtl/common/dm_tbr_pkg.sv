// Dormouse-TBR shared definitions: every width, enum and struct that crosses a unit boundary.
//
// Memory layouts (command packets, records, list chunks, bin headers) are the packed structs
// below, least significant field last: bit 0 of a struct is bit 0 of its first little-endian
// byte in memory.
// Each unit's build uses only part of the package, so unused parameters are expected here.
/* verilator lint_off UNUSEDPARAM */
package dm_tbr_pkg;

  // ---------------------------------------------------------------------------------------------
  // Basic widths
  // ---------------------------------------------------------------------------------------------

  localparam int unsigned FP32_W = 32;
  localparam int unsigned FP16_W = 16;
  localparam int unsigned VTX_INDEX_W = 32;
  localparam int unsigned DRAW_ID_W = 16;

  // Screen coordinates in 1/256 pixel, relative to the render-area origin
  localparam int unsigned SUBPIX_BITS = 8;
  localparam int unsigned COORD_W = 24;
  localparam int signed GUARD_BAND_PX = 8192;
  localparam int signed GUARD_BAND_MIN = -(GUARD_BAND_PX << SUBPIX_BITS);
  localparam int signed GUARD_BAND_MAX = (GUARD_BAND_PX << SUBPIX_BITS) - 1;

  // Homogeneous integer triples keep extra bits so that W stays precise outside the guard band
  localparam int unsigned HCOORD_W = 42;
  localparam int unsigned HSCALE_W = 8;

  // Render area and bins
  localparam int unsigned MAX_AREA_PX = 4096;
  localparam int unsigned PIX_W = 13;
  localparam int unsigned BIN_PX = 32;
  localparam int unsigned BIN_SHIFT = 5;
  localparam int unsigned BIN_COORD_W = 7;
  localparam int unsigned BIN_BANKS = 4;
  localparam int unsigned BIN_BANK_ENTRIES = 2048;
  localparam int unsigned BIN_BANK_ADDR_W = 11;
  localparam int unsigned MAX_BINS = BIN_BANKS * BIN_BANK_ENTRIES;
  localparam int unsigned TILE_COORD_W = 8;

  // Rasterizer blocks and quads
  localparam int unsigned BLOCK_PX = 8;
  localparam int unsigned BLOCK_COORD_W = 9;
  localparam int unsigned QUADS_PER_GROUP = 4;
  localparam int unsigned PIXELS_PER_QUAD = 4;
  localparam int unsigned SAMPLES_PER_PIXEL = 4;
  localparam int unsigned SAMPLES_PER_QUAD = PIXELS_PER_QUAD * SAMPLES_PER_PIXEL;
  localparam int unsigned PIXELS_PER_GROUP = QUADS_PER_GROUP * PIXELS_PER_QUAD;
  localparam int unsigned BLOCKS_PER_TILE_MAX = 16;
  localparam int unsigned BLOCK_IN_TILE_W = 4;

  // Edge equations E(x, y) = a*x + b*y + c with x, y in 1/256 pixel
  localparam int unsigned EDGE_AB_W = 32;
  localparam int unsigned EDGE_C_W = 56;
  localparam int unsigned EDGE_E_W = 58;

  // Depth plane evaluation: exact fixed point with this many fraction bits
  localparam int unsigned DEPTH_FIX_FRAC = 72;
  localparam int unsigned DEPTH_W = 24;
  localparam int unsigned STENCIL_W = 8;

  // Render targets
  localparam int unsigned MAX_TARGETS = 4;
  localparam int unsigned TARGET_IDX_W = 2;
  localparam int unsigned COLOR_W = 64;

  // Ordering scoreboard
  localparam int unsigned NUM_TAGS = 128;
  localparam int unsigned TAG_W = 7;
  localparam int unsigned HOLD_SLOTS = 128;
  localparam int unsigned HOLD_SLOT_W = 7;
  localparam int unsigned NUM_TILE_BUFFERS = 2;

  // Tile slots: slot s lives in buffer s[0] and takes the free upper bits of the buffer's block
  // index with s[2:1]
  localparam int unsigned NUM_TILE_SLOTS = 8;
  localparam int unsigned SLOT_W = 3;

  // Memory
  localparam int unsigned ADDR_W = 40;
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned LINE_SHIFT = 6;
  localparam int unsigned LINE_ADDR_W = ADDR_W - LINE_SHIFT;
  localparam int unsigned LINE_W = LINE_BYTES * 8;
  localparam int unsigned RING_OFFSET_W = 32;
  localparam int unsigned RING_LINE_W = RING_OFFSET_W - LINE_SHIFT;

  // AXI4 manager ports
  localparam int unsigned AXI_PORTS = 2;
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ADDR_W = ADDR_W;
  localparam int unsigned MEM_TAG_W = 8;
  localparam int unsigned CLIENT_W = 3;
  localparam int unsigned AXI_ID_W = CLIENT_W + MEM_TAG_W;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned BEATS_PER_LINE = LINE_W / AXI_DATA_W;
  localparam int unsigned NUM_CLIENTS = 5;
  localparam int unsigned SHARE_W = 5;
  localparam int unsigned SCHEDULE_SLOTS = 16;

  // APB register slave
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // Vertex port
  localparam int unsigned VTX_PER_BEAT = 2;

  // ---------------------------------------------------------------------------------------------
  // Enums
  // ---------------------------------------------------------------------------------------------

  typedef enum logic [2:0] {
    CLIENT_CMD   = 3'd0,
    CLIENT_LIST  = 3'd1,
    CLIENT_FETCH = 3'd2,
    CLIENT_LOAD  = 3'd3,
    CLIENT_STORE = 3'd4
  } client_e;

  typedef enum logic [1:0] {
    AXI_OKAY   = 2'b00,
    AXI_EXOKAY = 2'b01,
    AXI_SLVERR = 2'b10,
    AXI_DECERR = 2'b11
  } axi_resp_e;

  typedef enum logic [7:0] {
    OP_NOP        = 8'h00,
    OP_PASS_BEGIN = 8'h01,
    OP_DRAW_STATE = 8'h02,
    OP_DRAW       = 8'h03,
    OP_PASS_END   = 8'h04
  } cmd_opcode_e;

  typedef enum logic [1:0] {
    TOPO_TRI_LIST  = 2'd0,
    TOPO_TRI_STRIP = 2'd1,
    TOPO_TRI_FAN   = 2'd2
  } topology_e;

  typedef enum logic [1:0] {
    CULL_NONE  = 2'd0,
    CULL_FRONT = 2'd1,
    CULL_BACK  = 2'd2
  } cull_mode_e;

  // Clockwise as seen on screen (x right, y down) means a positive determinant
  typedef enum logic {
    FRONT_CW  = 1'b0,
    FRONT_CCW = 1'b1
  } front_face_e;

  typedef enum logic [1:0] {
    TILE_32X32 = 2'd0,
    TILE_32X16 = 2'd1,
    TILE_16X16 = 2'd2
  } tile_size_e;

  typedef enum logic [1:0] {
    ORDER_ROW_MAJOR  = 2'd0,
    ORDER_SERPENTINE = 2'd1,
    ORDER_MORTON     = 2'd2
  } tile_order_e;

  typedef enum logic [1:0] {
    FMT_RGBA8   = 2'd0,
    FMT_RGB10A2 = 2'd1,
    FMT_RGBA16F = 2'd2
  } color_format_e;

  typedef enum logic [1:0] {
    LOAD_DONT_CARE = 2'd0,
    LOAD_LOAD      = 2'd1,
    LOAD_CLEAR     = 2'd2
  } load_op_e;

  // Colour: resolved pixels go to the target surface, samples to the multisample surface
  typedef enum logic [1:0] {
    STORE_NONE    = 2'd0,
    STORE_RESOLVE = 2'd1,
    STORE_SAMPLES = 2'd2,
    STORE_BOTH    = 2'd3
  } store_op_e;

  typedef enum logic [2:0] {
    CMP_NEVER    = 3'd0,
    CMP_LESS     = 3'd1,
    CMP_EQUAL    = 3'd2,
    CMP_LEQUAL   = 3'd3,
    CMP_GREATER  = 3'd4,
    CMP_NOTEQUAL = 3'd5,
    CMP_GEQUAL   = 3'd6,
    CMP_ALWAYS   = 3'd7
  } compare_e;

  typedef enum logic [2:0] {
    SOP_KEEP      = 3'd0,
    SOP_ZERO      = 3'd1,
    SOP_REPLACE   = 3'd2,
    SOP_INCR_SAT  = 3'd3,
    SOP_DECR_SAT  = 3'd4,
    SOP_INVERT    = 3'd5,
    SOP_INCR_WRAP = 3'd6,
    SOP_DECR_WRAP = 3'd7
  } stencil_op_e;

  typedef enum logic [3:0] {
    BF_ZERO                     = 4'd0,
    BF_ONE                      = 4'd1,
    BF_SRC_COLOR                = 4'd2,
    BF_ONE_MINUS_SRC_COLOR      = 4'd3,
    BF_DST_COLOR                = 4'd4,
    BF_ONE_MINUS_DST_COLOR      = 4'd5,
    BF_SRC_ALPHA                = 4'd6,
    BF_ONE_MINUS_SRC_ALPHA      = 4'd7,
    BF_DST_ALPHA                = 4'd8,
    BF_ONE_MINUS_DST_ALPHA      = 4'd9,
    BF_CONSTANT_COLOR           = 4'd10,
    BF_ONE_MINUS_CONSTANT_COLOR = 4'd11,
    BF_CONSTANT_ALPHA           = 4'd12,
    BF_ONE_MINUS_CONSTANT_ALPHA = 4'd13,
    BF_SRC_ALPHA_SATURATE       = 4'd14
  } blend_factor_e;

  typedef enum logic [2:0] {
    BEQ_ADD              = 3'd0,
    BEQ_SUBTRACT         = 3'd1,
    BEQ_REVERSE_SUBTRACT = 3'd2,
    BEQ_MIN              = 3'd3,
    BEQ_MAX              = 3'd4
  } blend_eq_e;

  typedef enum logic [1:0] {
    DEPTH_STORE_STORE   = 2'd0,
    DEPTH_STORE_DISCARD = 2'd1
  } depth_store_e;

  // ---------------------------------------------------------------------------------------------
  // Command packets
  // ---------------------------------------------------------------------------------------------

  typedef struct packed {
    cmd_opcode_e opcode;
    logic [7:0]  reserved;
    logic [15:0] length;
  } cmd_header_t;

  typedef struct packed {
    logic [ADDR_W-1:0] ms_base;
    logic [COLOR_W-1:0] clear_color;
    logic [19:0] pitch;
    logic [ADDR_W-1:0] base;
    store_op_e store_op;
    load_op_e load_op;
    color_format_e format;
    logic enable;
    logic [4:0] reserved;
  } target_cfg_t;

  typedef struct packed {
    logic [ADDR_W-1:0] ms_base;
    logic [19:0] pitch;
    logic [ADDR_W-1:0] base;
    logic [STENCIL_W-1:0] clear_stencil;
    logic [DEPTH_W-1:0] clear_depth;
    depth_store_e store_op;
    load_op_e load_op;
    logic enable;
    logic [2:0] reserved;
  } depth_cfg_t;

  typedef struct packed {
    target_cfg_t [MAX_TARGETS-1:0] target;
    depth_cfg_t depth;
    logic [RING_OFFSET_W-1:0] ring_size;
    logic [ADDR_W-1:0] ring_base;
    logic [PIX_W-1:0] height;
    logic [PIX_W-1:0] width;
    tile_order_e tile_order;
    tile_size_e tile_size;
    logic msaa4;
    logic partial_irq_en;
    logic [5:0] reserved;
  } pass_state_t;

  typedef struct packed {
    compare_e func;
    stencil_op_e fail_op;
    stencil_op_e zfail_op;
    stencil_op_e zpass_op;
    logic [STENCIL_W-1:0] ref_value;
    logic [STENCIL_W-1:0] read_mask;
    logic [STENCIL_W-1:0] write_mask;
    logic [2:0] reserved;
  } stencil_face_t;

  typedef struct packed {
    logic enable;
    blend_factor_e src_rgb;
    blend_factor_e dst_rgb;
    blend_eq_e eq_rgb;
    blend_factor_e src_alpha;
    blend_factor_e dst_alpha;
    blend_eq_e eq_alpha;
    logic [3:0] write_mask;
    logic [2:0] reserved;
  } blend_target_t;

  // Back-end draw state, also the payload of a state record
  typedef struct packed {
    logic [4*FP16_W-1:0] blend_constant;
    blend_target_t [MAX_TARGETS-1:0] blend;
    stencil_face_t stencil_back;
    stencil_face_t stencil_front;
    logic stencil_enable;
    compare_e depth_func;
    logic depth_write;
    logic depth_test;
    logic may_discard;
    logic [DRAW_ID_W-1:0] draw_id;
    logic [5:0] reserved;
  } be_state_t;

  // Front-end draw state: viewport maps NDC to pixels relative to the render-area origin
  typedef struct packed {
    logic [FP32_W-1:0] vp_y_offset;
    logic [FP32_W-1:0] vp_y_scale;
    logic [FP32_W-1:0] vp_x_offset;
    logic [FP32_W-1:0] vp_x_scale;
    cull_mode_e cull_mode;
    front_face_e front_face;
    logic [4:0] reserved;
  } fe_state_t;

  typedef struct packed {
    be_state_t be;
    fe_state_t fe;
  } draw_state_t;

  typedef struct packed {
    logic [VTX_INDEX_W-1:0] restart_index;
    logic [VTX_INDEX_W-1:0] vertex_count;
    topology_e topology;
    logic restart_enable;
    logic [28:0] reserved;
  } draw_cmd_t;

  localparam int unsigned PASS_DWORDS = ($bits(pass_state_t) + 31) / 32;
  localparam int unsigned DRAW_STATE_DWORDS = ($bits(draw_state_t) + 31) / 32;
  localparam int unsigned DRAW_DWORDS = ($bits(draw_cmd_t) + 31) / 32;

  // ---------------------------------------------------------------------------------------------
  // Vertices and triangles in the front end
  // ---------------------------------------------------------------------------------------------

  typedef struct packed {
    logic [FP32_W-1:0] w;
    logic [FP32_W-1:0] z;
    logic [FP32_W-1:0] y;
    logic [FP32_W-1:0] x;
    logic [VTX_INDEX_W-1:0] index;
  } vertex_t;

  // Integer homogeneous triple; on the screen path x, y are in 1/256 pixel and w is one
  typedef struct packed {
    logic signed [HCOORD_W-1:0] x;
    logic signed [HCOORD_W-1:0] y;
    logic signed [HCOORD_W-1:0] w;
    logic [HSCALE_W-1:0] scale_exp;
    logic snapped;
    logic [FP32_W-1:0] clip_z;
    logic [FP32_W-1:0] clip_w;
    logic [VTX_INDEX_W-1:0] index;
  } pa_vertex_t;

  // Geometry-stream tokens; payloads of non-triangle tokens travel in side FIFOs from dm_cmd
  typedef enum logic [1:0] {
    FE_TRI        = 2'd0,
    FE_STATE      = 2'd1,
    FE_PASS_BEGIN = 2'd2,
    FE_PASS_END   = 2'd3
  } fe_kind_e;

  // Pass geometry that travels with FE_PASS_BEGIN tokens through the front end
  typedef struct packed {
    logic [PIX_W-1:0] width;
    logic [PIX_W-1:0] height;
    tile_size_e tile_size;
    logic msaa4;
  } fe_area_t;

  // Command processor to primitive assembly; drop consumes a draw's vertices and emits nothing
  typedef struct packed {
    fe_kind_e kind;
    draw_cmd_t draw;
    fe_state_t fe;
    fe_area_t area;
    logic drop;
  } pa_cmd_t;

  typedef struct packed {
    fe_kind_e kind;
    fe_area_t area;
    pa_vertex_t [2:0] v;
    logic homogeneous;
    logic det_positive;
    logic front_facing;
  } pa_tri_t;

  typedef struct packed {
    logic signed [EDGE_AB_W-1:0] a;
    logic signed [EDGE_AB_W-1:0] b;
    logic signed [EDGE_C_W-1:0] c;
    logic tie;
  } edge_t;

  typedef struct packed {
    logic [PIX_W-1:0] x0;
    logic [PIX_W-1:0] y0;
    logic [PIX_W-1:0] x1;
    logic [PIX_W-1:0] y1;
  } bbox_t;

  // z(x, y) = z_ref + dzdx * (x - x_ref) + dzdy * (y - y_ref), x and y in 1/256 pixel
  typedef struct packed {
    logic [FP32_W-1:0] z_ref;
    logic [FP32_W-1:0] dzdx;
    logic [FP32_W-1:0] dzdy;
    logic signed [COORD_W-1:0] x_ref;
    logic signed [COORD_W-1:0] y_ref;
    logic clamp;
  } depth_plane_t;

  // ---------------------------------------------------------------------------------------------
  // Parameter records and lists in memory
  // ---------------------------------------------------------------------------------------------

  typedef enum logic {
    REC_SCREEN      = 1'b0,
    REC_HOMOGENEOUS = 1'b1
  } record_kind_e;

  // 64-byte record of a screen-path triangle; edges are rebuilt from the vertices per tile
  typedef struct packed {
    logic [49:0] reserved;
    record_kind_e kind;
    logic front_facing;
    logic det_positive;
    logic [RING_LINE_W-1:0] state_line;
    logic [2:0][VTX_INDEX_W-1:0] index;
    logic [2:0][FP32_W-1:0] bary_scale;
    logic [FP32_W-1:0] dzdy;
    logic [FP32_W-1:0] dzdx;
    logic [FP32_W-1:0] z_ref;
    logic clamp;
    logic signed [2:0][COORD_W-1:0] vy;
    logic signed [2:0][COORD_W-1:0] vx;
  } screen_record_t;

  // 128-byte record of a homogeneous-path triangle; edges are reduced and normalized
  typedef struct packed {
    logic [242:0] reserved;
    record_kind_e kind;
    logic front_facing;
    logic det_positive;
    logic [RING_LINE_W-1:0] state_line;
    logic [2:0][VTX_INDEX_W-1:0] index;
    logic [2:0][FP32_W-1:0] bary_scale;
    depth_plane_t plane;
    bbox_t bbox;
    edge_t [2:0] edges;
  } homog_record_t;

  typedef struct packed {
    logic [LINE_W-$bits(be_state_t)-1:0] reserved;
    be_state_t state;
  } state_record_t;

  // List entry: ring line of the primitive's record
  typedef struct packed {
    logic [4:0] reserved;
    record_kind_e kind;
    logic [RING_LINE_W-1:0] record_line;
  } list_entry_t;

  localparam int unsigned LIST_ENTRY_W = $bits(list_entry_t);
  localparam int unsigned CHUNK_MIN_BYTES = 64;
  localparam int unsigned CHUNK_MAX_BYTES = 1024;

  // Bin header: the dump writes one per bin in the pass's bin order at ring offset zero
  typedef struct packed {
    logic [31:0] entry_count;
    logic [RING_OFFSET_W-1:0] head_chunk;
  } bin_header_t;

  // ---------------------------------------------------------------------------------------------
  // Setup, binner and list writer
  // ---------------------------------------------------------------------------------------------

  typedef struct packed {
    fe_kind_e kind;
    fe_area_t area;
    record_kind_e rec_kind;
    logic [1023:0] record;
    edge_t [2:0] edges;
    bbox_t bbox;
  } setup_tri_t;

  typedef struct packed {
    logic valid;
    logic [BIN_COORD_W-1:0] bx;
    logic [BIN_COORD_W-1:0] by;
  } bin_hit_t;

  // One binner beat: up to four bins of one primitive; the record rides on the first beat
  typedef struct packed {
    fe_kind_e kind;
    fe_area_t area;
    logic first;
    logic last;
    record_kind_e rec_kind;
    logic [1023:0] record;
    bin_hit_t [3:0] hit;
  } bin_beat_t;

  typedef struct packed {
    pass_state_t pass;
    logic [31:0] job_id;
    logic first_of_pass;
    logic partial;
    logic last_of_pass;
    logic error;
  } job_t;

  // ---------------------------------------------------------------------------------------------
  // Back end
  // ---------------------------------------------------------------------------------------------

  typedef struct packed {
    logic [31:0] entry_count;
    logic [RING_OFFSET_W-1:0] head_chunk;
    logic [BIN_COORD_W-1:0] bx;
    logic [BIN_COORD_W-1:0] by;
    logic [TILE_COORD_W-1:0] tx;
    logic [TILE_COORD_W-1:0] ty;
    logic [SLOT_W-1:0] slot;
    logic job_slot;
    logic load;
    logic last_of_job;
    logic msaa4;
    tile_size_e tile_size;
    logic [TARGET_IDX_W:0] targets;
    color_format_e [MAX_TARGETS-1:0] formats;
    logic [PIX_W-1:0] width;
    logic [PIX_W-1:0] height;
  } tile_t;

  // Slot layout of a pass. A deep pass has more than four layers, which take bit 5 of the colour
  // word address (and bit 4 beyond eight layers, which no pass reaches).
  typedef struct packed {
    tile_size_e tile_size;
    logic deep;
  } slot_layout_t;

  // Layers of colour words per quad: one per target at 1x, one per 32-bit sample part at 4x
  function automatic logic [3:0] tile_layers(logic msaa4, logic [TARGET_IDX_W:0] targets,
                                             color_format_e [MAX_TARGETS-1:0] formats);
    logic [3:0] layers;
    layers = 4'(targets);
    if (msaa4) begin
      layers = '0;
      for (int unsigned t = 0; t < MAX_TARGETS; t++) begin
        if (t < 32'(targets)) layers = layers + ((formats[t] == FMT_RGBA16F) ? 4'd2 : 4'd1);
      end
    end
    return layers;
  endfunction

  function automatic slot_layout_t slot_layout(tile_size_e tile_size, logic msaa4,
                                               logic [TARGET_IDX_W:0] targets,
                                               color_format_e [MAX_TARGETS-1:0] formats);
    slot_layout_t layout;
    layout.tile_size = tile_size;
    layout.deep = (tile_layers(msaa4, targets, formats) > 4'd4);
    return layout;
  endfunction

  // Slot bits a buffer holds: 32x32 none, 32x16 one, 16x16 two, each one fewer when deep
  function automatic logic [1:0] slot_bits(slot_layout_t layout);
    unique case (layout.tile_size)
      TILE_32X16: return layout.deep ? 2'd0 : 2'd1;
      TILE_16X16: return layout.deep ? 2'd1 : 2'd2;
      default:    return 2'd0;
    endcase
  endfunction

  // Last slot number of a layout; slots are handed out from 0 to this one in turn
  function automatic logic [SLOT_W-1:0] last_slot(slot_layout_t layout);
    return SLOT_W'((2 << slot_bits(layout)) - 1);
  endfunction

  // Block of the buffer for block k of a tile in the slot. The slot's bits go where the tile's
  // quads and the pass's layers leave the word address free, so no two slots of one layout share
  // a word. Bit 0 of a slot names its buffer and is not needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BLOCK_IN_TILE_W-1:0] slot_block(slot_layout_t layout,
                                                             logic [SLOT_W-1:0] slot,
                                                             logic [BLOCK_IN_TILE_W-1:0] block);
    logic [BLOCK_IN_TILE_W-1:0] placed;
    placed = block;
    unique case (layout.tile_size)
      TILE_32X16: if (!layout.deep) placed[3] = slot[1];
      TILE_16X16: begin
        if (layout.deep) placed[2] = slot[1];
        else placed[3:2] = slot[2:1];
      end
      default: ;
    endcase
    return placed;
  endfunction

  // Blocks of the buffer that a slot's tile covers
  function automatic logic [BLOCKS_PER_TILE_MAX-1:0] slot_blocks(slot_layout_t layout,
                                                                 logic [SLOT_W-1:0] slot);
    unique case (layout.tile_size)
      TILE_32X16: return layout.deep ? 16'h00FF : (16'h00FF << (8 * slot[1]));
      TILE_16X16: return layout.deep ? (16'h000F << (4 * slot[1])) : (16'h000F << (4 * slot[2:1]));
      default:    return 16'hFFFF;
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Slot of the next non-empty tile. A change of layout starts again at the other buffer's first
  // slot, so that buffers still alternate.
  function automatic logic [SLOT_W-1:0] next_slot(slot_layout_t last_layout, slot_layout_t layout,
                                                  logic [SLOT_W-1:0] last);
    if (layout != last_layout) return SLOT_W'(!last[0]);
    if (last == last_slot(layout)) return '0;
    return last + 1'b1;
  endfunction

  typedef enum logic {
    TCMD_RENDER = 1'b0,
    TCMD_EMPTY  = 1'b1
  } tile_cmd_kind_e;

  // Tile scheduler to resolve: prepare a buffer before raster, store it after, or serve an empty tile
  typedef struct packed {
    tile_cmd_kind_e kind;
    tile_t tile;
    logic touched;
  } tile_cmd_t;

  typedef enum logic [1:0] {
    BK_TILE_BEGIN = 2'd0,
    BK_PRIM       = 2'd1,
    BK_TILE_END   = 2'd2
  } bk_kind_e;

  // Primitive stream from the fetcher to the rasterizer, in list order
  typedef struct packed {
    bk_kind_e kind;
    tile_t tile;
    record_kind_e rec_kind;
    logic [1023:0] record;
    be_state_t state;
    logic read_error;
  } bk_prim_t;

  typedef struct packed {
    logic valid;
    logic [1:0] qx;
    logic [1:0] qy;
    logic [SAMPLES_PER_QUAD-1:0] coverage;
  } quad_t;

  // Up to four quads of one 8x8 block; quad i is the one whose {qy[0], qx[0]} equals i.
  // block_in_tile is the block of the slot's buffer (see slot_block), not of the tile alone.
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [BLOCK_COORD_W-1:0] block_x;
    logic [BLOCK_COORD_W-1:0] block_y;
    logic [BLOCK_IN_TILE_W-1:0] block_in_tile;
    logic tile_last;
    logic msaa4;
    logic [TARGET_IDX_W:0] targets;
    color_format_e [MAX_TARGETS-1:0] formats;
    quad_t [QUADS_PER_GROUP-1:0] quad;
    logic signed [2:0][EDGE_E_W-1:0] edge_at_block;
    logic signed [2:0][EDGE_AB_W-1:0] edge_a;
    logic signed [2:0][EDGE_AB_W-1:0] edge_b;
    depth_plane_t plane;
    logic [2:0][FP32_W-1:0] bary_scale;
    logic [2:0][VTX_INDEX_W-1:0] index;
    logic front_facing;
    be_state_t state;
    logic late;
    logic [TAG_W-1:0] tag;
  } group_t;

  typedef struct packed {
    logic [FP32_W-1:0] depth;
    logic [FP32_W-1:0] b2;
    logic [FP32_W-1:0] b1;
  } pixel_attr_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [TARGET_IDX_W-1:0] target;
    logic [PIXELS_PER_GROUP-1:0][COLOR_W-1:0] color;
    logic [PIXELS_PER_GROUP-1:0] discard;
  } shaded_t;

  // Tag and holding slots handed back for a group that lost all coverage before the shader
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [TARGET_IDX_W:0] targets;
  } tag_free_t;

  // One beat per render target of a retired group, in retire order
  typedef struct packed {
    group_t group;
    logic [TARGET_IDX_W-1:0] target;
    logic first;
    logic last;
    logic [PIXELS_PER_GROUP-1:0][COLOR_W-1:0] color;
    logic [PIXELS_PER_GROUP-1:0] discard;
  } retire_t;

  // Block-by-block store: counts of groups not yet committed per block of each buffer, indexed
  // by the block of the buffer
  typedef struct packed {
    logic buffer;
    logic [BLOCK_IN_TILE_W-1:0] block_in_tile;
  } block_commit_t;

  // ---------------------------------------------------------------------------------------------
  // Tile buffer bank ports: one bank per quad parity class, one word per quad and layer
  // ---------------------------------------------------------------------------------------------

  localparam int unsigned TB_BANKS = 4;
  localparam int unsigned TB_WORD_W = 512;
  localparam int unsigned TB_LANE_W = 32;
  localparam int unsigned TB_LANES = TB_WORD_W / TB_LANE_W;
  localparam int unsigned TB_COLOR_ADDR_W = 8;
  localparam int unsigned TB_DEPTH_ADDR_W = 6;

  typedef struct packed {
    logic buffer;
    logic [TB_COLOR_ADDR_W-1:0] addr;
  } tb_rd_req_t;

  typedef struct packed {
    logic buffer;
    logic [TB_COLOR_ADDR_W-1:0] addr;
    logic [TB_LANES-1:0] lane_en;
    logic [TB_WORD_W-1:0] data;
  } tb_wr_req_t;

  // Fast-clear values of one tile slot, latched when its tile starts. A colour word's clear part
  // is the top three bits of its address, and part_target names the target whose layer sits
  // there. The blocks of the buffer named in later_blocks are left for later marks and the slot's
  // other blocks cleared at once.
  localparam int unsigned TB_CLEAR_PARTS = 8;

  typedef struct packed {
    slot_layout_t layout;
    logic [BLOCKS_PER_TILE_MAX-1:0] later_blocks;
    logic [MAX_TARGETS-1:0][COLOR_W-1:0] color;
    color_format_e [MAX_TARGETS-1:0] format;
    logic [TB_CLEAR_PARTS-1:0] part_used;
    logic [TB_CLEAR_PARTS-1:0][TARGET_IDX_W-1:0] part_target;
    logic [DEPTH_W-1:0] depth;
    logic [STENCIL_W-1:0] stencil;
  } tb_clear_t;

  // ---------------------------------------------------------------------------------------------
  // AXI channels
  // ---------------------------------------------------------------------------------------------

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic [3:0] cache;
    logic [2:0] prot;
  } axi_ax_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic last;
  } axi_w_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    axi_resp_e resp;
  } axi_b_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [AXI_DATA_W-1:0] data;
    axi_resp_e resp;
    logic last;
  } axi_r_t;

  // ---------------------------------------------------------------------------------------------
  // Memory clients and switch
  // ---------------------------------------------------------------------------------------------

  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line;
    logic [MEM_TAG_W-1:0]   tag;
  } mem_rd_req_t;

  typedef struct packed {
    logic [MEM_TAG_W-1:0] tag;
    logic last;
    axi_resp_e resp;
    logic [AXI_DATA_W-1:0] data;
  } mem_rd_rsp_t;

  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line;
    logic [MEM_TAG_W-1:0] tag;
    logic [LINE_W-1:0] data;
    logic [LINE_BYTES-1:0] strb;
  } mem_wr_req_t;

  typedef struct packed {
    logic [MEM_TAG_W-1:0] tag;
    axi_resp_e resp;
  } mem_wr_rsp_t;

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------

  typedef struct packed {
    logic enable;
    logic stop_request;
    logic [ADDR_W-1:0] cmd_ring_base;
    logic [RING_OFFSET_W-1:0] cmd_ring_size;
    logic [RING_OFFSET_W-1:0] cmd_wptr;
    logic [NUM_CLIENTS-1:0][SHARE_W-1:0] share;
    logic [3:0] arcache;
    logic [3:0] awcache;
    logic [2:0] axprot;
  } reg_cfg_t;

  typedef enum logic [3:0] {
    IRQ_CMD_ERROR    = 4'd0,
    IRQ_CONFIG_ERROR = 4'd1,
    IRQ_AXI_ERROR    = 4'd2,
    IRQ_PARTIAL      = 4'd3,
    IRQ_TAG_ERROR    = 4'd4,
    IRQ_PASS_DONE    = 4'd5,
    IRQ_RING_ERROR   = 4'd6
  } irq_cause_e;

  localparam int unsigned NUM_IRQ = 7;

  typedef enum logic [3:0] {
    CNT_TRI_IN        = 4'd0,
    CNT_TRI_NAN       = 4'd1,
    CNT_TRI_FRUSTUM   = 4'd2,
    CNT_TRI_CULLED    = 4'd3,
    CNT_TRI_ZERO_AREA = 4'd4,
    CNT_TRI_HOMOG     = 4'd5,
    CNT_TRI_BINNED    = 4'd6,
    CNT_BIN_HITS      = 4'd7,
    CNT_PARTIAL       = 4'd8,
    CNT_TILES         = 4'd9,
    CNT_GROUPS        = 4'd10,
    CNT_PASSES        = 4'd11
  } counter_e;

  localparam int unsigned NUM_COUNTERS = 12;

  typedef enum logic [3:0] {
    CMD_ERR_NONE     = 4'd0,
    CMD_ERR_OPCODE   = 4'd1,
    CMD_ERR_LENGTH   = 4'd2,
    CMD_ERR_SEQUENCE = 4'd3,
    CMD_ERR_READ     = 4'd4
  } cmd_error_e;

  typedef enum logic [3:0] {
    CFG_ERR_NONE       = 4'd0,
    CFG_ERR_AREA       = 4'd1,
    CFG_ERR_BIN_BANKS  = 4'd2,
    CFG_ERR_TILE_BYTES = 4'd3,
    CFG_ERR_RING       = 4'd4,
    CFG_ERR_FORMAT     = 4'd5
  } cfg_error_e;

  typedef struct packed {
    cmd_error_e code;
    logic [RING_OFFSET_W-1:0] offset;
  } cmd_error_t;

  typedef struct packed {
    client_e client;
    axi_resp_e resp;
    logic [ADDR_W-1:0] addr;
  } axi_error_t;

  // Primitive assembly event pulses for the counters
  typedef struct packed {
    logic tri_in;
    logic nan;
    logic frustum;
    logic culled;
    logic zero_area;
    logic homogeneous;
  } pa_stat_t;

  localparam int unsigned TB_RD_LATENCY = 2;

  // Busy bits that make up the idle status
  typedef struct packed {
    logic cmd;
    logic front;
    logic list_writer;
    logic back;
    logic shader;
    logic memory;
  } busy_t;

endpackage
/* verilator lint_on UNUSEDPARAM */
