// One parity bank of the list writer's tail table, read and written in groups of macros.
//
// The bank is split into groups of at most eight macros, and every group keeps its own
// registered copies of the read enable and address and of the write enable, address and data.
// Callers give both accesses a clock ahead, so no gate drives the pins of more than one group.
// Read data leaves one clock after the read, as from the RAM.

`include "dm_assert.svh"

module dm_lw_table
  import dm_lw_pkg::*;
#(
    parameter int unsigned TableWords = LW_TABLE_DEPTH,
    parameter int unsigned Width = $bits(lw_tail_t)
) (
    input logic clk_i,
    input logic rst_ni,

    // Read in the next clock
    input  logic                       rd_next_i,
    input  logic [LW_TABLE_ADDR_W-1:0] rd_addr_next_i,
    output logic [          Width-1:0] rd_data_o,

    // Write in the next clock, of zero when cleared
    input logic                       wr_next_i,
    input logic                       wr_clear_next_i,
    input logic [LW_TABLE_ADDR_W-1:0] wr_addr_next_i,
    input logic [          Width-1:0] wr_data_next_i
);

  localparam int unsigned TableAddrW = $clog2(TableWords);
  localparam int unsigned GroupWords = (TableWords < LW_GROUP_WORDS) ? TableWords : LW_GROUP_WORDS;
  localparam int unsigned GroupAddrW = $clog2(GroupWords);
  localparam int unsigned Groups = TableWords / GroupWords;
  localparam int unsigned GroupW = (Groups > 1) ? $clog2(Groups) : 1;

  logic [GroupW-1:0] rd_group_next;
  logic [GroupW-1:0] wr_group_next;
  logic [GroupW-1:0] rd_group_q;
  logic [GroupW-1:0] data_group_q;
  logic rd_any_q;

  if (Groups > 1) begin : gen_group_index
    assign rd_group_next = rd_addr_next_i[TableAddrW-1:GroupAddrW];
    assign wr_group_next = wr_addr_next_i[TableAddrW-1:GroupAddrW];
  end else begin : gen_one_group
    assign rd_group_next = '0;
    assign wr_group_next = '0;
  end

  // Group of the read, then of its data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_any_q     <= 1'b0;
      rd_group_q   <= '0;
      data_group_q <= '0;
    end else begin
      rd_any_q <= rd_next_i;
      if (rd_next_i) begin
        rd_group_q <= rd_group_next;
      end
      if (rd_any_q) begin
        data_group_q <= rd_group_q;
      end
    end
  end

  logic [Width-1:0] group_data[Groups];

  for (genvar g = 0; g < Groups; g++) begin : gen_group
    // Per-group copies, which synthesis must keep apart
    (* dont_touch = "true" *) logic rd_en_q;
    (* dont_touch = "true" *) logic [GroupAddrW-1:0] rd_addr_q;
    (* dont_touch = "true" *) logic wr_en_q;
    (* dont_touch = "true" *) logic [GroupAddrW-1:0] wr_addr_q;
    (* dont_touch = "true" *) logic wr_clear_q;
    (* dont_touch = "true" *) logic [Width-1:0] wr_data_q;
    logic [Width-1:0] wr_data;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_en_q <= 1'b0;
        wr_en_q <= 1'b0;
      end else begin
        rd_en_q <= rd_next_i && (rd_group_next == GroupW'(g));
        wr_en_q <= wr_next_i && (wr_group_next == GroupW'(g));
      end
    end

    always_ff @(posedge clk_i) begin
      rd_addr_q  <= rd_addr_next_i[GroupAddrW-1:0];
      wr_addr_q  <= wr_addr_next_i[GroupAddrW-1:0];
      wr_clear_q <= wr_clear_next_i;
      wr_data_q  <= wr_data_next_i;
    end

    // Clears are zeroed behind the data register, so the clear select drives one flag per
    // group instead of every data bit of the bank
    assign wr_data = wr_clear_q ? '0 : wr_data_q;

    dm_ram_1r1w #(
        .DEPTH(GroupWords),
        .WIDTH(Width)
    ) u_ram (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .wr_en_i     (wr_en_q),
        .wr_addr_i   (wr_addr_q),
        .wr_lane_en_i(1'b1),
        .wr_data_i   (wr_data),
        .rd_en_i     (rd_en_q),
        .rd_addr_i   (rd_addr_q),
        .rd_data_o   (group_data[g])
    );
  end

  if (Groups > 1) begin : gen_data_select
    assign rd_data_o = group_data[data_group_q];
  end else begin : gen_data_one
    assign rd_data_o = group_data[0];
  end

  // Checks
  `DM_STATIC_ASSERT(gen_group_check,
                    (1 << TableAddrW) == TableWords && Groups * GroupWords == TableWords)
  `DM_ASSERT_KNOWN(a_ctrl_known, {rd_next_i, wr_next_i})
  `DM_ASSERT_IMPL(a_rd_known, rd_next_i, !$isunknown(rd_addr_next_i[TableAddrW-1:0]))
  `DM_ASSERT_IMPL(a_wr_known, wr_next_i, !$isunknown(wr_addr_next_i[TableAddrW-1:0]))
  `DM_COVER(c_read_group_change, rd_next_i && rd_any_q && (rd_group_next != rd_group_q))

endmodule
