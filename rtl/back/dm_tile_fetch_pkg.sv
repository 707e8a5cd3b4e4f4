// Sizes, tag map and internal stream types of the tile fetcher

package dm_tile_fetch_pkg;

  import dm_tbr_pkg::*;

  // Buffers
  localparam int unsigned FETCH_CONTEXTS = 8;
  localparam int unsigned FETCH_CTX_W = 3;
  localparam int unsigned FETCH_TILES = 16;
  localparam int unsigned FETCH_TILE_W = 4;
  localparam int unsigned REC_SLOTS = 320;
  localparam int unsigned REC_SLOT_W = 9;
  localparam int unsigned REC_TAGS = 176;
  localparam int unsigned CHUNK_SLOTS = 48;
  localparam int unsigned CHUNK_SLOT_W = 6;
  localparam int unsigned HDR_TAGS = 16;
  localparam int unsigned STATE_LINES = 16;
  localparam int unsigned STATE_LINE_IDX_W = 4;

  // Tag map on client 2
  localparam int unsigned TAG_REC_BASE = 0;
  localparam int unsigned TAG_CHUNK_BASE = TAG_REC_BASE + REC_TAGS;
  localparam int unsigned TAG_HDR_BASE = TAG_CHUNK_BASE + CHUNK_SLOTS;
  localparam int unsigned TAG_STATE_BASE = TAG_HDR_BASE + HDR_TAGS;
  localparam int unsigned TAG_END = TAG_STATE_BASE + STATE_LINES;

  // Chunk geometry
  localparam int unsigned ENTRIES_PER_LINE = 16;
  localparam int unsigned MAX_CHUNK_LOG2 = 4;

  typedef enum logic [1:0] {
    ITEM_BEGIN  = 2'd0,
    ITEM_PRIM   = 2'd1,
    ITEM_END    = 2'd2,
    ITEM_MARKER = 2'd3
  } item_kind_e;

  // Width of the record slot counts that go with a next tile's first line handed on early
  localparam int unsigned AHEAD_W = 8;

  // List reader to record stage: one per tile start, list entry, tile end or job-end marker.
  // Items of a next tile's first line sent early carry ahead, the slots to leave free for the
  // current tile's last lines (hole) and the slots of the hole and the early items together (room).
  typedef struct packed {
    item_kind_e kind;
    logic [FETCH_TILE_W-1:0] tile;
    list_entry_t entry;
    logic error;
    logic ahead;
    logic [AHEAD_W-1:0] hole;
    logic [AHEAD_W-1:0] room;
  } fetch_item_t;

  // What a record buffer slot knows of its item
  typedef struct packed {
    item_kind_e kind;
    logic [FETCH_TILE_W-1:0] tile;
    logic homog;
    logic second;
    logic job;
    logic end_error;
  } rec_meta_t;

  // Pointer error found by one of the fetch stages
  typedef struct packed {
    logic [FETCH_TILE_W-1:0] tile;
    logic [ADDR_W-1:0] addr;
  } fetch_ptr_err_t;

endpackage
