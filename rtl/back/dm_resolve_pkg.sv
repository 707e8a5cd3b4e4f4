// Resolve unit internals: surface kinds, line descriptors and the map from a surface line's
// lanes to tile buffer words.
package dm_resolve_pkg;
  import dm_tbr_pkg::*;

  // Attachment slots: 2t the target's own surface, 2t + 1 its resolve, 8 depth-stencil
  localparam int unsigned SLOTS = 2 * MAX_TARGETS + 1;
  localparam int unsigned SLOT_W = 4;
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
    logic [TARGET_IDX_W+1:0] layer_base;
    logic buffer;
    tile_size_e tile_size;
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
  // descriptor's position fields are read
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
    block = ((ly >> 3) << ((line.tile_size == TILE_16X16) ? 1 : 2)) + (lx >> 3);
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

endpackage
