// Two tile buffers, each with four colour and four depth-stencil banks keyed by quad parity.
//
// Depth and blend own the read and write ports of whichever buffer their request names; the
// resolve unit is granted a port in the cycles that leave it free. Read data appears two cycles
// after the request. Every word has a fast-clear bit: a marked word reads as its attachment's
// clear value, and the first write to it fills the lanes it leaves out with that value.
//
// Each tile slot keeps two sets of clear values, and every marked word names its slot and set,
// so the next tile of a slot can be cleared block by block while the store still reads the
// previous tile's blocks, whose marked words keep their own values. A clear or mark touches only
// its slot's blocks of the buffer.

`include "dm_assert.svh"

module dm_tile_buffer
  import dm_tbr_pkg::*;
#(
    // Parity banks of each kind that get their RAMs. A layout of the unit alone may set fewer,
    // so that the router fits in memory. The ports of the banks left out read as zero and never
    // grant.
    parameter int unsigned Banks = TB_BANKS
) (
    input logic clk_i,
    input logic rst_ni,

    // Depth-stencil test
    input  logic       [TB_BANKS-1:0]                dp_rd_valid_i,
    input  tb_rd_req_t [TB_BANKS-1:0]                dp_rd_i,
    output logic       [TB_BANKS-1:0][TB_WORD_W-1:0] dp_rd_data_o,
    input  logic       [TB_BANKS-1:0]                dp_wr_valid_i,
    input  tb_wr_req_t [TB_BANKS-1:0]                dp_wr_i,

    // Blend
    input  logic       [TB_BANKS-1:0]                bl_rd_valid_i,
    input  tb_rd_req_t [TB_BANKS-1:0]                bl_rd_i,
    output logic       [TB_BANKS-1:0][TB_WORD_W-1:0] bl_rd_data_o,
    input  logic       [TB_BANKS-1:0]                bl_wr_valid_i,
    input  tb_wr_req_t [TB_BANKS-1:0]                bl_wr_i,

    // Resolve colour
    input  logic       [TB_BANKS-1:0]                rs_crd_valid_i,
    output logic       [TB_BANKS-1:0]                rs_crd_gnt_o,
    input  tb_rd_req_t [TB_BANKS-1:0]                rs_crd_i,
    output logic       [TB_BANKS-1:0][TB_WORD_W-1:0] rs_crd_data_o,
    input  logic       [TB_BANKS-1:0]                rs_cwr_valid_i,
    output logic       [TB_BANKS-1:0]                rs_cwr_gnt_o,
    input  tb_wr_req_t [TB_BANKS-1:0]                rs_cwr_i,

    // Resolve depth-stencil
    input  logic       [TB_BANKS-1:0]                rs_drd_valid_i,
    output logic       [TB_BANKS-1:0]                rs_drd_gnt_o,
    input  tb_rd_req_t [TB_BANKS-1:0]                rs_drd_i,
    output logic       [TB_BANKS-1:0][TB_WORD_W-1:0] rs_drd_data_o,
    input  logic       [TB_BANKS-1:0]                rs_dwr_valid_i,
    output logic       [TB_BANKS-1:0]                rs_dwr_gnt_o,
    input  tb_wr_req_t [TB_BANKS-1:0]                rs_dwr_i,

    // Fast clear of a tile slot's attachments
    input logic                      clear_set_valid_i,
    input logic      [   SLOT_W-1:0] clear_set_slot_i,
    input logic      [MAX_TARGETS:0] clear_set_mask_i,
    input tb_clear_t                 clear_set_i,

    // Later fast clear of blocks of the buffer under the slot's last clear. Users that clear
    // whole slots leave these ports unconnected.
    input logic                           clear_mark_valid_i = 1'b0,
    input logic [             SLOT_W-1:0] clear_mark_slot_i = '0,
    input logic [BLOCKS_PER_TILE_MAX-1:0] clear_mark_blocks_i = '0
);

  localparam int unsigned ColorWords = 1 << TB_COLOR_ADDR_W;
  localparam int unsigned DepthWords = 1 << TB_DEPTH_ADDR_W;

  // A colour RAM is read in four column groups of 128 bits, so that each read address drives
  // eight macros rather than 32
  localparam int unsigned ColorReadGroups = 4;

  // Colour parts cleared by this request
  logic [MAX_TARGETS-1:0] targets_cleared;
  logic [TB_CLEAR_PARTS-1:0] parts_cleared;

  assign targets_cleared = clear_set_mask_i[MAX_TARGETS-1:0];
  for (genvar j = 0; j < TB_CLEAR_PARTS; j++) begin : gen_part_cleared
    assign parts_cleared[j] = clear_set_i.part_used[j]
        && targets_cleared[clear_set_i.part_target[j]];
  end

  // Clear values: a 64-bit pattern per colour part, which RGBA8 and RGB10A2 fill with two copies.
  // A clear writes the set that its slot's previous clear did not use.
  localparam int unsigned Sets = 2;
  localparam int unsigned DepthFillW = STENCIL_W + DEPTH_W;

  logic [NUM_TILE_SLOTS-1:0][Sets-1:0][TB_CLEAR_PARTS-1:0][COLOR_W-1:0] part_value_q;
  logic [NUM_TILE_SLOTS-1:0][Sets-1:0][DepthFillW-1:0] depth_value_q;
  logic [NUM_TILE_SLOTS-1:0] set_q;
  logic new_set;

  assign new_set = !set_q[clear_set_slot_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_value_q  <= '0;
      depth_value_q <= '0;
    end else if (clear_set_valid_i) begin
      for (int unsigned j = 0; j < TB_CLEAR_PARTS; j++) begin
        if (parts_cleared[j]) begin
          if (clear_set_i.format[clear_set_i.part_target[j]] == FMT_RGBA16F) begin
            part_value_q[clear_set_slot_i][new_set][j] <=
                clear_set_i.color[clear_set_i.part_target[j]];
          end else begin
            part_value_q[clear_set_slot_i][new_set][j] <= {
              2{clear_set_i.color[clear_set_i.part_target[j]][TB_LANE_W-1:0]}
            };
          end
        end
      end
      if (clear_set_mask_i[MAX_TARGETS]) begin
        depth_value_q[clear_set_slot_i][new_set] <= {clear_set_i.stencil, clear_set_i.depth};
      end
    end
  end

  // What a clear leaves for its later block marks
  logic [NUM_TILE_SLOTS-1:0][TB_CLEAR_PARTS-1:0] mark_parts_q;
  logic [NUM_TILE_SLOTS-1:0] mark_depth_q;
  slot_layout_t [NUM_TILE_SLOTS-1:0] mark_layout_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_q <= '0;
      mark_parts_q <= '0;
      mark_depth_q <= '0;
      mark_layout_q <= '0;
    end else if (clear_set_valid_i) begin
      set_q[clear_set_slot_i] <= new_set;
      mark_parts_q[clear_set_slot_i] <= parts_cleared;
      mark_depth_q[clear_set_slot_i] <= clear_set_mask_i[MAX_TARGETS];
      mark_layout_q[clear_set_slot_i] <= clear_set_i.layout;
    end
  end

  // Marks for the banks: the clear's own blocks, or a later mark under the slot's last clear.
  // Both stay inside the slot's blocks, so the other slots of the buffer keep their words.
  logic mark_valid;
  logic [SLOT_W-1:0] mark_slot;
  logic mark_set;
  logic [TB_CLEAR_PARTS-1:0] mark_parts;
  logic mark_depth;
  logic mark_deep;
  logic [BLOCKS_PER_TILE_MAX-1:0] mark_blocks;
  logic [BLOCKS_PER_TILE_MAX-1:0] later_slot_blocks;

  assign later_slot_blocks = slot_blocks(mark_layout_q[clear_mark_slot_i], clear_mark_slot_i);

  always_comb begin
    if (clear_set_valid_i) begin
      mark_valid  = 1'b1;
      mark_slot   = clear_set_slot_i;
      mark_set    = new_set;
      mark_parts  = parts_cleared;
      mark_depth  = clear_set_mask_i[MAX_TARGETS];
      mark_deep   = clear_set_i.layout.deep;
      mark_blocks = slot_blocks(clear_set_i.layout, clear_set_slot_i)
          & ~clear_set_i.later_blocks;
    end else begin
      mark_valid  = clear_mark_valid_i;
      mark_slot   = clear_mark_slot_i;
      mark_set    = set_q[clear_mark_slot_i];
      mark_parts  = mark_parts_q[clear_mark_slot_i];
      mark_depth  = mark_depth_q[clear_mark_slot_i];
      mark_deep   = mark_layout_q[clear_mark_slot_i].deep;
      mark_blocks = clear_mark_blocks_i & later_slot_blocks;
    end
  end

  // Fill values for the banks; depth has one value for every part
  logic [NUM_TILE_SLOTS-1:0][Sets-1:0][TB_CLEAR_PARTS-1:0][DepthFillW-1:0] depth_fill;

  for (genvar s = 0; s < NUM_TILE_SLOTS; s++) begin : gen_fill
    for (genvar g = 0; g < Sets; g++) begin : gen_set
      for (genvar j = 0; j < TB_CLEAR_PARTS; j++) begin : gen_part
        assign depth_fill[s][g][j] = depth_value_q[s][g];
      end
    end
  end

  // Colour banks
  for (genvar k = 0; k < Banks; k++) begin : gen_color
    dm_tile_buffer_bank #(
        .WORD_ADDR_W(TB_COLOR_ADDR_W),
        .READ_GROUPS(ColorReadGroups),
        .FILL_W     (COLOR_W)
    ) u_bank (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .main_rd_valid_i(bl_rd_valid_i[k]),
        .main_rd_i      (bl_rd_i[k]),
        .main_rd_data_o (bl_rd_data_o[k]),
        .main_wr_valid_i(bl_wr_valid_i[k]),
        .main_wr_i      (bl_wr_i[k]),
        .side_rd_valid_i(rs_crd_valid_i[k]),
        .side_rd_gnt_o  (rs_crd_gnt_o[k]),
        .side_rd_i      (rs_crd_i[k]),
        .side_rd_data_o (rs_crd_data_o[k]),
        .side_wr_valid_i(rs_cwr_valid_i[k]),
        .side_wr_gnt_o  (rs_cwr_gnt_o[k]),
        .side_wr_i      (rs_cwr_i[k]),
        .mark_valid_i   (mark_valid && (|mark_parts)),
        .mark_slot_i    (mark_slot),
        .mark_set_i     (mark_set),
        .mark_parts_i   (mark_parts),
        .mark_deep_i    (mark_deep),
        .mark_blocks_i  (mark_blocks),
        .fill_i         (part_value_q)
    );
  end

  for (genvar k = 0; k < Banks; k++) begin : gen_depth
    dm_tile_buffer_bank #(
        .WORD_ADDR_W(TB_DEPTH_ADDR_W),
        .FILL_W     (DepthFillW)
    ) u_bank (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .main_rd_valid_i(dp_rd_valid_i[k]),
        .main_rd_i      (dp_rd_i[k]),
        .main_rd_data_o (dp_rd_data_o[k]),
        .main_wr_valid_i(dp_wr_valid_i[k]),
        .main_wr_i      (dp_wr_i[k]),
        .side_rd_valid_i(rs_drd_valid_i[k]),
        .side_rd_gnt_o  (rs_drd_gnt_o[k]),
        .side_rd_i      (rs_drd_i[k]),
        .side_rd_data_o (rs_drd_data_o[k]),
        .side_wr_valid_i(rs_dwr_valid_i[k]),
        .side_wr_gnt_o  (rs_dwr_gnt_o[k]),
        .side_wr_i      (rs_dwr_i[k]),
        .mark_valid_i   (mark_valid && mark_depth),
        .mark_slot_i    (mark_slot),
        .mark_set_i     (mark_set),
        .mark_parts_i   ({TB_CLEAR_PARTS{1'b1}}),
        .mark_deep_i    (mark_deep),
        .mark_blocks_i  (mark_blocks),
        .fill_i         (depth_fill)
    );
  end

  // Banks left out
  for (genvar k = Banks; k < TB_BANKS; k++) begin : gen_absent
    assign bl_rd_data_o[k]  = '0;
    assign rs_crd_gnt_o[k]  = 1'b0;
    assign rs_crd_data_o[k] = '0;
    assign rs_cwr_gnt_o[k]  = 1'b0;
    assign dp_rd_data_o[k]  = '0;
    assign rs_drd_gnt_o[k]  = 1'b0;
    assign rs_drd_data_o[k] = '0;
    assign rs_dwr_gnt_o[k]  = 1'b0;
  end

  // Checks
  `DM_ASSERT_KNOWN(a_clear_known, {clear_set_valid_i, clear_mark_valid_i})
  `DM_ASSERT_NEVER(a_clear_and_mark, clear_set_valid_i && clear_mark_valid_i)
  `DM_STATIC_ASSERT(gen_words_check, ColorWords == 256 && DepthWords == 64)
  `DM_ASSERT_NEVER(a_mark_outside_slot,
                   clear_mark_valid_i && (|(clear_mark_blocks_i & ~later_slot_blocks)))
  `DM_ASSERT_NEVER(
      a_deep_whole_tile,
      clear_set_valid_i && clear_set_i.layout.deep && clear_set_i.layout.tile_size == TILE_32X32)
  `DM_STATIC_ASSERT(gen_parts_check, TB_CLEAR_PARTS == 8 && TB_WORD_W == 8 * COLOR_W)
  `DM_STATIC_ASSERT(gen_banks_check, Banks >= 1 && Banks <= TB_BANKS)

endmodule
