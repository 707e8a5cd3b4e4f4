// Rasterizer-internal records passed between its setup, walk, coverage and group stages

package dm_raster_pkg;
  import dm_tbr_pkg::*;

  // Edge coefficients and edge values at the tile take the full record widths, which the
  // reduced homogeneous edges use
  localparam int unsigned RAS_AB_W = EDGE_AB_W;
  localparam int unsigned RAS_E_W = EDGE_E_W;
  localparam int unsigned RAS_QUADS = 16;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    slot_layout_t layout;
    logic msaa4;
    logic [TARGET_IDX_W:0] targets;
    color_format_e [MAX_TARGETS-1:0] formats;
  } raster_tile_t;

  // Fields that every group of a primitive shares
  typedef struct packed {
    logic signed [2:0][EDGE_AB_W-1:0] edge_a;
    logic signed [2:0][EDGE_AB_W-1:0] edge_b;
    depth_plane_t plane;
    logic [2:0][FP32_W-1:0] bary_scale;
    logic [2:0][VTX_INDEX_W-1:0] index;
    logic front_facing;
    be_state_t state;
  } raster_prim_t;

  // One block to test; markers carry only the tile
  typedef struct packed {
    logic marker;
    logic last;
    raster_tile_t tile;
    logic [BLOCK_COORD_W-1:0] block_x;
    logic [BLOCK_COORD_W-1:0] block_y;
    logic [BLOCK_IN_TILE_W-1:0] block_in_tile;
    logic [1:0] u;
    logic [1:0] v;
    logic [PIX_W-1:0] width;
    logic [PIX_W-1:0] height;
    logic [2:0] tie;
    logic signed [2:0][RAS_E_W-1:0] edge_tile;
    logic signed [2:0][RAS_AB_W-1:0] a;
    logic signed [2:0][RAS_AB_W-1:0] b;
  } raster_block_t;

  // A tested block: coverage per quad, quad index {qy, qx}
  typedef struct packed {
    logic marker;
    logic last;
    raster_tile_t tile;
    logic [BLOCK_COORD_W-1:0] block_x;
    logic [BLOCK_COORD_W-1:0] block_y;
    logic [BLOCK_IN_TILE_W-1:0] block_in_tile;
    logic [RAS_QUADS-1:0][SAMPLES_PER_QUAD-1:0] coverage;
    logic signed [2:0][EDGE_E_W-1:0] edge_at_block;
  } raster_cov_t;

endpackage
