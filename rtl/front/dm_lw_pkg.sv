// List writer internal types
package dm_lw_pkg;

  import dm_tbr_pkg::*;

  localparam int unsigned LW_BANKS = BIN_BANKS;
  localparam int unsigned LW_TABLE_DEPTH = BIN_BANK_ENTRIES;
  localparam int unsigned LW_TABLE_ADDR_W = BIN_BANK_ADDR_W;
  localparam int unsigned LW_GROUP_WORDS = 256;
  localparam int unsigned LW_DWORD_W = RING_OFFSET_W - 2;
  localparam int unsigned LW_COUNT_W = RING_OFFSET_W - 2;
  localparam int unsigned LW_CHUNK_K_W = 3;
  localparam int unsigned LW_CHUNK_K_MAX = 4;
  localparam int unsigned LW_ROOM_W = 8;
  localparam int unsigned LW_LANES = LINE_BYTES / 4;
  localparam int unsigned LW_LANE_W = 4;
  localparam int unsigned LW_SLOTS = 32;
  localparam int unsigned LW_SLOT_W = 5;
  localparam int unsigned LW_SIZE_W = 5;
  localparam int unsigned LW_PREFIX_W = 7;
  localparam int unsigned LW_BUF_DEPTH = 8;
  localparam int unsigned LW_BUF_PTR_W = 3;
  localparam int unsigned LW_GRID_W = BIN_COORD_W + 1;
  localparam int unsigned LW_HDR_LINE_W = 11;

  // Tail table entry of one bin; count zero means the bin has no chunk in this job
  typedef struct packed {
    logic [RING_LINE_W-1:0]  head;
    logic [LW_COUNT_W-1:0]   count;
    logic [LW_CHUNK_K_W-1:0] k;
    logic [LW_ROOM_W-1:0]    room;
    logic [LW_DWORD_W-1:0]   slot;
  } lw_tail_t;

  // Beat kept in the replay buffer until its allocation stage has finished with it
  typedef struct packed {
    fe_kind_e       kind;
    logic           first;
    logic           last;
    record_kind_e   rec_kind;
    bin_hit_t [3:0] hit;
  } lw_beat_t;

  // One bank's share of an issued beat
  typedef struct packed {
    logic                       valid;
    logic [LW_TABLE_ADDR_W-1:0] addr;
    logic [LW_SLOT_W-1:0]       slot;
    logic [1:0]                 order;
  } lw_bank_hit_t;

  typedef struct packed {
    logic                        valid;
    fe_kind_e                    kind;
    logic                        first;
    logic                        last;
    record_kind_e                rec_kind;
    lw_bank_hit_t [LW_BANKS-1:0] bank;
  } lw_issue_t;

  // Combining operation of one bank: an entry, optionally closing the previous chunk
  typedef struct packed {
    logic                   valid;
    logic                   flush;
    logic [LW_SLOT_W-1:0]   slot;
    logic [RING_LINE_W-1:0] line;
    logic [LW_LANE_W-1:0]   lane;
    logic [31:0]            value;
    logic                   link;
    logic [RING_LINE_W-1:0] link_line;
    logic [31:0]            link_value;
  } lw_comb_op_t;

  // Line writes produced by one bank in one cycle
  typedef struct packed {
    logic                   evict;
    logic [RING_LINE_W-1:0] evict_line;
    logic [LINE_W-1:0]      evict_data;
    logic [LW_LANES-1:0]    evict_mask;
    logic                   link;
    logic [RING_LINE_W-1:0] link_line;
    logic [31:0]            link_value;
  } lw_comb_out_t;

  // Record write order from the allocation stage
  typedef struct packed {
    logic                   write;
    logic                   state_write;
    logic [RING_LINE_W-1:0] state_line;
    logic [RING_LINE_W-1:0] rec_line;
    record_kind_e           rec_kind;
    logic                   pop;
  } lw_rec_info_t;

  // Record data taken at a primitive's first beat
  typedef struct packed {
    be_state_t     state;
    logic [1023:0] record;
  } lw_rec_data_t;

  // One line toward memory, line relative to the ring
  typedef struct packed {
    logic [RING_LINE_W-1:0] line;
    logic [LINE_W-1:0]      data;
    logic [LINE_BYTES-1:0]  strb;
  } lw_line_t;

  typedef struct packed {
    logic [LW_HDR_LINE_W-1:0] line;
    logic [LINE_W-1:0]        data;
  } lw_hdr_line_t;

  // Entries a chunk of index k holds, minus one
  function automatic logic [LW_ROOM_W-1:0] lw_room_after_first(logic [LW_CHUNK_K_W-1:0] k);
    return LW_ROOM_W'((16 << k) - 2);
  endfunction

endpackage
