// One parity bank of both tile buffers: a RAM per buffer, port arbitration and fast clear.
//
// The main port (depth or blend) always wins the port of the buffer it names; the side port
// (resolve) is granted when the main port leaves that buffer's port free. A word's fast-clear
// bit selects the fill value of its clear part (the top three address bits) from the value set
// that the word names, on a read and merged into the lanes a write leaves out. A word names its
// set by the tile slot that marked it and that slot's set bit. A mark sets the bits of the words
// of the named parts and blocks. A read in the cycle of a write to the same word sees the old
// word.
//
// Writes are registered and reach the RAM one clock after their request, which keeps the port
// select and the fast-clear lookup off the macro's write mask. A read in that clock takes the
// registered word instead of the RAM's, so every read returns what it did with a direct write.
// Note that a write requested in the clock before reset is asserted is dropped.

`include "dm_assert.svh"

module dm_tile_buffer_bank
  import dm_tbr_pkg::*;
#(
    parameter int unsigned WORD_ADDR_W = TB_COLOR_ADDR_W,
    // Width of a fill value, repeated across the word
    parameter int unsigned FILL_W = COLOR_W,
    // Column groups of each RAM, each with a read address of its own
    parameter int unsigned READ_GROUPS = 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                       main_rd_valid_i,
    input  tb_rd_req_t                 main_rd_i,
    output logic       [TB_WORD_W-1:0] main_rd_data_o,
    input  logic                       main_wr_valid_i,
    input  tb_wr_req_t                 main_wr_i,

    input  logic                       side_rd_valid_i,
    output logic                       side_rd_gnt_o,
    input  tb_rd_req_t                 side_rd_i,
    output logic       [TB_WORD_W-1:0] side_rd_data_o,
    input  logic                       side_wr_valid_i,
    output logic                       side_wr_gnt_o,
    input  tb_wr_req_t                 side_wr_i,

    input logic                           mark_valid_i,
    input logic [             SLOT_W-1:0] mark_slot_i,
    input logic                           mark_set_i,
    input logic [     TB_CLEAR_PARTS-1:0] mark_parts_i,
    input logic                           mark_deep_i,
    input logic [BLOCKS_PER_TILE_MAX-1:0] mark_blocks_i,

    // Fill values of every slot and set
    input logic [NUM_TILE_SLOTS-1:0][1:0][TB_CLEAR_PARTS-1:0][FILL_W-1:0] fill_i
);

  localparam int unsigned Words = 1 << WORD_ADDR_W;
  localparam int unsigned PartW = $clog2(TB_CLEAR_PARTS);
  localparam int unsigned GroupWidth = TB_WORD_W / READ_GROUPS;
  localparam int unsigned GroupLanes = GroupWidth / TB_LANE_W;
  localparam int unsigned FillRepeat = TB_WORD_W / FILL_W;

  // Value set a marked word names: its slot within the buffer, then that slot's set bit
  typedef logic [SLOT_W-1:0] word_set_t;
  typedef logic [PartW-1:0] part_t;

  function automatic part_t part_of(logic [WORD_ADDR_W-1:0] addr);
    return PartW'(addr >> (WORD_ADDR_W - PartW));
  endfunction

  function automatic logic addr_fits(logic [TB_COLOR_ADDR_W-1:0] addr);
    return (32'(addr) >> WORD_ADDR_W) == 0;
  endfunction

  // Block of the buffer that holds a word. Depth words hold the block and quad alone. In colour
  // words of a deep layout, address bit 5 is layer bit 2, and the block has no bit 3.
  function automatic logic [BLOCK_IN_TILE_W-1:0] block_of(logic [WORD_ADDR_W-1:0] addr, logic deep);
    logic [BLOCK_IN_TILE_W-1:0] block;
    block = BLOCK_IN_TILE_W'(addr >> 2);
    if (WORD_ADDR_W > TB_DEPTH_ADDR_W && deep) block[3] = 1'b0;
    return block;
  endfunction

  function automatic logic mark_hits(logic [WORD_ADDR_W-1:0] addr);
    return mark_parts_i[part_of(addr)] && mark_blocks_i[block_of(addr, mark_deep_i)];
  endfunction

  // Fast-clear bits and the value set of each marked word
  logic [NUM_TILE_BUFFERS-1:0][Words-1:0] marked_q;
  word_set_t [NUM_TILE_BUFFERS-1:0][Words-1:0] set_q;

  // Port ownership
  logic [NUM_TILE_BUFFERS-1:0] rd_en;
  logic [NUM_TILE_BUFFERS-1:0][WORD_ADDR_W-1:0] rd_addr;
  logic [NUM_TILE_BUFFERS-1:0][TB_WORD_W-1:0] rd_data;
  logic [NUM_TILE_BUFFERS-1:0] wr_en;
  logic [NUM_TILE_BUFFERS-1:0][TB_LANES-1:0] wr_lanes;
  logic [NUM_TILE_BUFFERS-1:0][TB_WORD_W-1:0] wr_data;

  logic main_rd_addr_ok;
  logic side_rd_addr_ok;
  logic [WORD_ADDR_W-1:0] main_rd_addr;
  logic [WORD_ADDR_W-1:0] side_rd_addr;
  logic [WORD_ADDR_W-1:0] main_wr_addr;
  logic [WORD_ADDR_W-1:0] side_wr_addr;

  assign main_rd_addr = main_rd_i.addr[WORD_ADDR_W-1:0];
  assign side_rd_addr = side_rd_i.addr[WORD_ADDR_W-1:0];
  assign main_wr_addr = main_wr_i.addr[WORD_ADDR_W-1:0];
  assign side_wr_addr = side_wr_i.addr[WORD_ADDR_W-1:0];
  assign main_rd_addr_ok = addr_fits(main_rd_i.addr);
  assign side_rd_addr_ok = addr_fits(side_rd_i.addr);

  assign side_rd_gnt_o = side_rd_valid_i
      && !(main_rd_valid_i && (main_rd_i.buffer == side_rd_i.buffer));
  assign side_wr_gnt_o = side_wr_valid_i
      && !(main_wr_valid_i && (main_wr_i.buffer == side_wr_i.buffer));

  // Fast-clear bits at both write addresses, looked up before the port select
  logic [NUM_TILE_BUFFERS-1:0] main_wr_marked;
  logic [NUM_TILE_BUFFERS-1:0] side_wr_marked;
  word_set_t [NUM_TILE_BUFFERS-1:0] main_wr_set;
  word_set_t [NUM_TILE_BUFFERS-1:0] side_wr_set;

  for (genvar b = 0; b < NUM_TILE_BUFFERS; b++) begin : gen_wr_marked
    assign main_wr_marked[b] = marked_q[b][main_wr_addr];
    assign side_wr_marked[b] = marked_q[b][side_wr_addr];
    assign main_wr_set[b] = set_q[b][main_wr_addr];
    assign side_wr_set[b] = set_q[b][side_wr_addr];
  end

  // Registered writes
  logic [NUM_TILE_BUFFERS-1:0] wr_valid_q;
  logic [NUM_TILE_BUFFERS-1:0][WORD_ADDR_W-1:0] wr_addr_q;
  logic [NUM_TILE_BUFFERS-1:0][TB_LANES-1:0] wr_lanes_q;
  logic [NUM_TILE_BUFFERS-1:0][TB_WORD_W-1:0] wr_data_q;
  logic [NUM_TILE_BUFFERS-1:0] wr_marked_q;
  word_set_t [NUM_TILE_BUFFERS-1:0] wr_set_q;
  logic [NUM_TILE_BUFFERS-1:0][TB_LANES-1:0] last_lanes_q;
  logic [NUM_TILE_BUFFERS-1:0][TB_WORD_W-1:0] last_data_q;

  for (genvar b = 0; b < NUM_TILE_BUFFERS; b++) begin : gen_buffer
    logic main_rd_here;
    logic side_rd_here;
    logic main_wr_here;
    logic side_wr_here;
    logic [TB_WORD_W-1:0] wr_fill;

    assign main_rd_here = main_rd_valid_i && (main_rd_i.buffer == 1'(b));
    assign side_rd_here = side_rd_gnt_o && (side_rd_i.buffer == 1'(b));
    assign main_wr_here = main_wr_valid_i && (main_wr_i.buffer == 1'(b));
    assign side_wr_here = side_wr_gnt_o && (side_wr_i.buffer == 1'(b));

    assign rd_en[b]   = main_rd_here || side_rd_here;
    assign rd_addr[b] = main_rd_here ? main_rd_addr : side_rd_addr;

    // Write request
    logic req_en;
    logic [WORD_ADDR_W-1:0] req_addr;

    assign req_en   = main_wr_here || side_wr_here;
    assign req_addr = main_wr_here ? main_wr_addr : side_wr_addr;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_valid_q[b] <= 1'b0;
      end else begin
        wr_valid_q[b] <= req_en;
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_en) begin
        wr_addr_q[b]   <= req_addr;
        wr_lanes_q[b]  <= main_wr_here ? main_wr_i.lane_en : side_wr_i.lane_en;
        wr_data_q[b]   <= main_wr_here ? main_wr_i.data : side_wr_i.data;
        wr_marked_q[b] <= main_wr_here ? main_wr_marked[b] : side_wr_marked[b];
        wr_set_q[b]    <= main_wr_here ? main_wr_set[b] : side_wr_set[b];
      end
    end

    // RAM write with the clear value merged into the lanes left out
    assign wr_en[b] = wr_valid_q[b];
    assign wr_fill  = {
      FillRepeat{fill_i[{wr_set_q[b][SLOT_W-1:1], 1'(b)}][wr_set_q[b][0]][part_of(wr_addr_q[b])]}
    };

    always_comb begin
      wr_lanes[b] = wr_lanes_q[b];
      wr_data[b]  = wr_data_q[b];
      if (wr_marked_q[b]) begin
        wr_lanes[b] = '1;
        for (int unsigned l = 0; l < TB_LANES; l++) begin
          if (!wr_lanes_q[b][l]) begin
            wr_data[b][l*TB_LANE_W+:TB_LANE_W] = wr_fill[l*TB_LANE_W+:TB_LANE_W];
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (wr_valid_q[b]) begin
        last_lanes_q[b] <= wr_lanes[b];
        last_data_q[b]  <= wr_data[b];
      end
    end

    // The fast-clear bit goes at the request, so reads and writes after it see the word as
    // written
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        marked_q[b] <= '0;
      end else begin
        if (req_en) begin
          marked_q[b][req_addr] <= 1'b0;
        end
        if (mark_valid_i && (mark_slot_i[0] == 1'(b))) begin
          for (int unsigned a = 0; a < Words; a++) begin
            if (mark_hits(WORD_ADDR_W'(a))) begin
              marked_q[b][a] <= 1'b1;
            end
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (mark_valid_i && (mark_slot_i[0] == 1'(b))) begin
        for (int unsigned a = 0; a < Words; a++) begin
          if (mark_hits(WORD_ADDR_W'(a))) set_q[b][a] <= {mark_slot_i[SLOT_W-1:1], mark_set_i};
        end
      end
    end

    // The read port select and the write address register are repeated for every column group,
    // so that each drives the address pins of a few macros only. The write address register
    // above then drives no macro pin, which keeps the macros' load off the fill value select.
    // Synthesis must not join the copies.
    for (genvar g = 0; g < READ_GROUPS; g++) begin : gen_group
      (* dont_touch = "true" *) logic [WORD_ADDR_W-1:0] group_rd_addr;
      (* dont_touch = "true" *) logic [WORD_ADDR_W-1:0] group_wr_addr_q;

      assign group_rd_addr = main_rd_here ? main_rd_addr : side_rd_addr;

      always_ff @(posedge clk_i) begin
        if (req_en) begin
          group_wr_addr_q <= req_addr;
        end
      end

      dm_ram_1r1w #(
          .DEPTH(Words),
          .WIDTH(GroupWidth),
          .LANE (TB_LANE_W)
      ) u_ram (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .wr_en_i     (wr_en[b]),
          .wr_addr_i   (group_wr_addr_q),
          .wr_lane_en_i(wr_lanes[b][g*GroupLanes+:GroupLanes]),
          .wr_data_i   (wr_data[b][g*GroupWidth+:GroupWidth]),
          .rd_en_i     (rd_en[b]),
          .rd_addr_i   (group_rd_addr),
          .rd_data_o   (rd_data[b][g*GroupWidth+:GroupWidth])
      );
    end
  end

  // Read pipeline: RAM cycle, then the clear merge into the output register
  logic main_valid_q;
  logic main_buffer_q;
  logic main_marked_q;
  word_set_t main_set_q;
  part_t main_part_q;
  logic side_valid_q;
  logic side_buffer_q;
  logic side_marked_q;
  word_set_t side_set_q;
  part_t side_part_q;
  logic main_forward_q;
  logic side_forward_q;
  logic [TB_WORD_W-1:0] main_data_q;
  logic [TB_WORD_W-1:0] side_data_q;
  logic main_forward;
  logic side_forward;
  logic [TB_WORD_W-1:0] main_merged;
  logic [TB_WORD_W-1:0] side_merged;

  // A read of the word whose write is in the register
  assign main_forward = wr_valid_q[main_rd_i.buffer]
      && (wr_addr_q[main_rd_i.buffer] == main_rd_addr);
  assign side_forward = wr_valid_q[side_rd_i.buffer]
      && (wr_addr_q[side_rd_i.buffer] == side_rd_addr);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_valid_q <= 1'b0;
      side_valid_q <= 1'b0;
    end else begin
      main_valid_q <= main_rd_valid_i;
      side_valid_q <= side_rd_gnt_o;
    end
  end

  // A forwarded read sees the old RAM word in the lanes the write left alone
  always_comb begin
    main_merged = rd_data[main_buffer_q];
    side_merged = rd_data[side_buffer_q];
    for (int unsigned l = 0; l < TB_LANES; l++) begin
      if (last_lanes_q[main_buffer_q][l]) begin
        main_merged[l*TB_LANE_W+:TB_LANE_W] = last_data_q[main_buffer_q][l*TB_LANE_W+:TB_LANE_W];
      end
      if (last_lanes_q[side_buffer_q][l]) begin
        side_merged[l*TB_LANE_W+:TB_LANE_W] = last_data_q[side_buffer_q][l*TB_LANE_W+:TB_LANE_W];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (main_rd_valid_i) begin
      main_buffer_q  <= main_rd_i.buffer;
      main_marked_q  <= marked_q[main_rd_i.buffer][main_rd_addr];
      main_set_q     <= set_q[main_rd_i.buffer][main_rd_addr];
      main_part_q    <= part_of(main_rd_addr);
      main_forward_q <= main_forward;
    end
    if (side_rd_gnt_o) begin
      side_buffer_q  <= side_rd_i.buffer;
      side_marked_q  <= marked_q[side_rd_i.buffer][side_rd_addr];
      side_set_q     <= set_q[side_rd_i.buffer][side_rd_addr];
      side_part_q    <= part_of(side_rd_addr);
      side_forward_q <= side_forward;
    end
    if (main_valid_q) begin
      if (main_marked_q) begin
        main_data_q <= {
          FillRepeat{fill_i[{main_set_q[SLOT_W-1:1], main_buffer_q}][main_set_q[0]][main_part_q]}
        };
      end else if (main_forward_q) begin
        main_data_q <= main_merged;
      end else begin
        main_data_q <= rd_data[main_buffer_q];
      end
    end
    if (side_valid_q) begin
      if (side_marked_q) begin
        side_data_q <= {
          FillRepeat{fill_i[{side_set_q[SLOT_W-1:1], side_buffer_q}][side_set_q[0]][side_part_q]}
        };
      end else if (side_forward_q) begin
        side_data_q <= side_merged;
      end else begin
        side_data_q <= rd_data[side_buffer_q];
      end
    end
  end

  assign main_rd_data_o = main_data_q;
  assign side_rd_data_o = side_data_q;

  // Checks
  `DM_ASSERT_KNOWN(a_valid_known, {main_rd_valid_i, main_wr_valid_i, side_rd_valid_i,
                                   side_wr_valid_i, mark_valid_i})
  `DM_ASSERT_IMPL(a_main_rd_addr, main_rd_valid_i, main_rd_addr_ok)
  `DM_ASSERT_IMPL(a_side_rd_addr, side_rd_valid_i, side_rd_addr_ok)
  `DM_ASSERT_IMPL(a_main_wr_addr, main_wr_valid_i, addr_fits(main_wr_i.addr))
  `DM_ASSERT_IMPL(a_side_wr_addr, side_wr_valid_i, addr_fits(side_wr_i.addr))
  `DM_ASSERT_NEVER(a_mark_during_write, mark_valid_i && (
                   (main_wr_valid_i && (main_wr_i.buffer == mark_slot_i[0])
                    && mark_hits(main_wr_addr))
                   || (side_wr_gnt_o && (side_wr_i.buffer == mark_slot_i[0])
                       && mark_hits(side_wr_addr))))
  `DM_ASSERT_NEVER(a_forward_not_marked, main_valid_q && main_forward_q && main_marked_q)
  `DM_ASSERT_NEVER(a_mark_during_read, mark_valid_i && rd_en[mark_slot_i[0]]
                   && mark_hits(rd_addr[mark_slot_i[0]]))
  `DM_STATIC_ASSERT(gen_groups_check,
                   READ_GROUPS >= 1 && GroupLanes * TB_LANE_W * READ_GROUPS == TB_WORD_W)
  `DM_STATIC_ASSERT(gen_fill_check, FillRepeat * FILL_W == TB_WORD_W && SLOT_W >= 2)
  `DM_ASSERT_IMPL(a_side_rd_only_free, side_rd_gnt_o,
                  !(main_rd_valid_i && main_rd_i.buffer == side_rd_i.buffer))

endmodule
