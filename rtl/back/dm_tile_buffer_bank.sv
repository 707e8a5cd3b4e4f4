// One parity bank of both tile buffers: a RAM per buffer, port arbitration and fast clear.
//
// The main port (depth or blend) always wins the port of the buffer it names; the side port
// (resolve) is granted when the main port leaves that buffer's port free. A word's fast-clear
// bit selects the fill word of its slot (the top three address bits) on a read and merges it into
// the lanes a write leaves out. A read in the cycle of a write to the same word sees the old
// word.

`include "dm_assert.svh"

module dm_tile_buffer_bank
  import dm_tbr_pkg::*;
#(
    parameter int unsigned WORD_ADDR_W = TB_COLOR_ADDR_W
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

    input logic                                                        clear_valid_i,
    input logic                                                        clear_buffer_i,
    input logic [  TB_CLEAR_SLOTS-1:0]                                    clear_slots_i,
    input logic [NUM_TILE_BUFFERS-1:0][TB_CLEAR_SLOTS-1:0][TB_WORD_W-1:0] fill_i
);

  localparam int unsigned Words = 1 << WORD_ADDR_W;
  localparam int unsigned SlotW = $clog2(TB_CLEAR_SLOTS);

  function automatic logic [SlotW-1:0] slot_of(logic [WORD_ADDR_W-1:0] addr);
    return SlotW'(addr >> (WORD_ADDR_W - SlotW));
  endfunction

  function automatic logic addr_fits(logic [TB_COLOR_ADDR_W-1:0] addr);
    return (32'(addr) >> WORD_ADDR_W) == 0;
  endfunction

  // Fast-clear bits
  logic [NUM_TILE_BUFFERS-1:0][Words-1:0] marked_q;

  // Port ownership
  logic [NUM_TILE_BUFFERS-1:0] rd_en;
  logic [NUM_TILE_BUFFERS-1:0][WORD_ADDR_W-1:0] rd_addr;
  logic [NUM_TILE_BUFFERS-1:0][TB_WORD_W-1:0] rd_data;
  logic [NUM_TILE_BUFFERS-1:0] wr_en;
  logic [NUM_TILE_BUFFERS-1:0][WORD_ADDR_W-1:0] wr_addr;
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

  for (genvar b = 0; b < NUM_TILE_BUFFERS; b++) begin : gen_buffer
    logic main_rd_here;
    logic side_rd_here;
    logic main_wr_here;
    logic side_wr_here;
    logic [TB_LANES-1:0] lanes_in;
    logic [TB_WORD_W-1:0] data_in;
    logic [TB_WORD_W-1:0] fill_word;

    assign main_rd_here = main_rd_valid_i && (main_rd_i.buffer == 1'(b));
    assign side_rd_here = side_rd_gnt_o && (side_rd_i.buffer == 1'(b));
    assign main_wr_here = main_wr_valid_i && (main_wr_i.buffer == 1'(b));
    assign side_wr_here = side_wr_gnt_o && (side_wr_i.buffer == 1'(b));

    assign rd_en[b]   = main_rd_here || side_rd_here;
    assign rd_addr[b] = main_rd_here ? main_rd_addr : side_rd_addr;

    // Write with the clear value merged into the lanes left out
    assign wr_en[b]   = main_wr_here || side_wr_here;
    assign wr_addr[b] = main_wr_here ? main_wr_addr : side_wr_addr;
    assign lanes_in   = main_wr_here ? main_wr_i.lane_en : side_wr_i.lane_en;
    assign data_in    = main_wr_here ? main_wr_i.data : side_wr_i.data;
    assign fill_word  = fill_i[b][slot_of(wr_addr[b])];

    always_comb begin
      wr_lanes[b] = lanes_in;
      wr_data[b]  = data_in;
      if (marked_q[b][wr_addr[b]]) begin
        wr_lanes[b] = '1;
        for (int unsigned l = 0; l < TB_LANES; l++) begin
          if (!lanes_in[l]) begin
            wr_data[b][l*TB_LANE_W+:TB_LANE_W] = fill_word[l*TB_LANE_W+:TB_LANE_W];
          end
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        marked_q[b] <= '0;
      end else begin
        if (wr_en[b]) begin
          marked_q[b][wr_addr[b]] <= 1'b0;
        end
        if (clear_valid_i && (clear_buffer_i == 1'(b))) begin
          for (int unsigned a = 0; a < Words; a++) begin
            if (clear_slots_i[slot_of(WORD_ADDR_W'(a))]) begin
              marked_q[b][a] <= 1'b1;
            end
          end
        end
      end
    end

    dm_ram_1r1w #(
        .DEPTH(Words),
        .WIDTH(TB_WORD_W),
        .LANE (TB_LANE_W)
    ) u_ram (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .wr_en_i     (wr_en[b]),
        .wr_addr_i   (wr_addr[b]),
        .wr_lane_en_i(wr_lanes[b]),
        .wr_data_i   (wr_data[b]),
        .rd_en_i     (rd_en[b]),
        .rd_addr_i   (rd_addr[b]),
        .rd_data_o   (rd_data[b])
    );
  end

  // Read pipeline: RAM cycle, then the clear merge into the output register
  logic main_valid_q;
  logic main_buffer_q;
  logic main_marked_q;
  logic [SlotW-1:0] main_slot_q;
  logic side_valid_q;
  logic side_buffer_q;
  logic side_marked_q;
  logic [SlotW-1:0] side_slot_q;
  logic [TB_WORD_W-1:0] main_data_q;
  logic [TB_WORD_W-1:0] side_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_valid_q <= 1'b0;
      side_valid_q <= 1'b0;
    end else begin
      main_valid_q <= main_rd_valid_i;
      side_valid_q <= side_rd_gnt_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (main_rd_valid_i) begin
      main_buffer_q <= main_rd_i.buffer;
      main_marked_q <= marked_q[main_rd_i.buffer][main_rd_addr];
      main_slot_q   <= slot_of(main_rd_addr);
    end
    if (side_rd_gnt_o) begin
      side_buffer_q <= side_rd_i.buffer;
      side_marked_q <= marked_q[side_rd_i.buffer][side_rd_addr];
      side_slot_q   <= slot_of(side_rd_addr);
    end
    if (main_valid_q) begin
      main_data_q <= main_marked_q ? fill_i[main_buffer_q][main_slot_q] : rd_data[main_buffer_q];
    end
    if (side_valid_q) begin
      side_data_q <= side_marked_q ? fill_i[side_buffer_q][side_slot_q] : rd_data[side_buffer_q];
    end
  end

  assign main_rd_data_o = main_data_q;
  assign side_rd_data_o = side_data_q;

  // Checks
  `DM_ASSERT_KNOWN(a_valid_known, {main_rd_valid_i, main_wr_valid_i, side_rd_valid_i,
                                   side_wr_valid_i, clear_valid_i})
  `DM_ASSERT_IMPL(a_main_rd_addr, main_rd_valid_i, main_rd_addr_ok)
  `DM_ASSERT_IMPL(a_side_rd_addr, side_rd_valid_i, side_rd_addr_ok)
  `DM_ASSERT_IMPL(a_main_wr_addr, main_wr_valid_i, addr_fits(main_wr_i.addr))
  `DM_ASSERT_IMPL(a_side_wr_addr, side_wr_valid_i, addr_fits(side_wr_i.addr))
  `DM_ASSERT_NEVER(a_clear_during_write, clear_valid_i && wr_en[clear_buffer_i])
  `DM_ASSERT_NEVER(a_clear_during_read, clear_valid_i && rd_en[clear_buffer_i])
  `DM_ASSERT_IMPL(a_side_rd_only_free, side_rd_gnt_o,
                  !(main_rd_valid_i && main_rd_i.buffer == side_rd_i.buffer))

endmodule
