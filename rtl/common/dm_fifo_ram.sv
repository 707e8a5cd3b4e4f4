// FIFO on a 1R1W RAM wrapper, for depths beyond the flop FIFO.
//
// Entries queue in the RAM and are read ahead into a two-entry flop FIFO that
// drives the outputs, so out_valid_o and out_data_o come from flops and the
// FIFO streams one entry per clock. A read is issued only when its data is
// sure to find room in the prefetch FIFO one cycle later. While the RAM and
// the read are idle, a push bypasses the RAM, which keeps the latency of an
// empty FIFO at one cycle. flush_i empties the FIFO and drops a push and any
// read in flight.

`include "dm_assert.svh"

module dm_fifo_ram #(
    parameter type T = logic [7:0],
    parameter int unsigned DEPTH = 256,
    localparam int unsigned CountWidth = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input  logic in_valid_i,
    output logic in_ready_o,
    input  T     in_data_i,

    output logic out_valid_o,
    input  logic out_ready_i,
    output T     out_data_o,

    output logic [CountWidth-1:0] count_o
);

  localparam int unsigned Width = $bits(T);
  localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned PrefetchDepth = 2;
  localparam int unsigned PrefetchCountWidth = $clog2(PrefetchDepth + 1);

  `DM_STATIC_ASSERT(gen_depth_check, DEPTH >= 2)

  logic                          push;
  logic                          pop;
  logic [        CountWidth-1:0] count_q;
  logic [        CountWidth-1:0] ram_count_q;
  logic [         AddrWidth-1:0] wr_ptr_q;
  logic [         AddrWidth-1:0] rd_ptr_q;
  logic                          read_pending_q;
  logic                          ram_empty;
  logic                          bypass;
  logic                          ram_write;
  logic                          ram_read;
  logic [PrefetchCountWidth-1:0] prefetch_count;
  logic [PrefetchCountWidth-1:0] prefetch_held;
  logic [        CountWidth-1:0] count_next;
  logic [        CountWidth-1:0] ram_count_next;
  logic                          prefetch_in_valid;
  logic                          prefetch_in_ready;
  T                              prefetch_in_data;
  logic [             Width-1:0] ram_rd_data;

  assign in_ready_o = (count_q < CountWidth'(DEPTH));
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;
  assign count_o = count_q;

  // Routing of the push and the read-ahead
  assign ram_empty = (ram_count_q == '0);
  assign bypass = push && ram_empty && !read_pending_q && prefetch_in_ready;
  assign ram_write = push && !bypass;

  // The pop comes from the consumer late in the clock, so it only selects between
  // read and count results worked out from registers and the push.
  assign prefetch_held = prefetch_count + PrefetchCountWidth'(read_pending_q || bypass);
  assign ram_read = !ram_empty && ((prefetch_held < PrefetchCountWidth'(PrefetchDepth)) ||
                                   (pop && (prefetch_held == PrefetchCountWidth'(PrefetchDepth))));

  always_comb begin
    case ({ram_write, ram_read})
      2'b10:   ram_count_next = ram_count_q + 1'b1;
      2'b01:   ram_count_next = ram_count_q - 1'b1;
      default: ram_count_next = ram_count_q;
    endcase
    case ({push, pop})
      2'b10:   count_next = count_q + 1'b1;
      2'b01:   count_next = count_q - 1'b1;
      default: count_next = count_q;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q        <= '0;
      ram_count_q    <= '0;
      wr_ptr_q       <= '0;
      rd_ptr_q       <= '0;
      read_pending_q <= 1'b0;
    end else if (flush_i) begin
      count_q        <= '0;
      ram_count_q    <= '0;
      wr_ptr_q       <= '0;
      rd_ptr_q       <= '0;
      read_pending_q <= 1'b0;
    end else begin
      count_q        <= count_next;
      ram_count_q    <= ram_count_next;
      read_pending_q <= ram_read;
      if (ram_write) begin
        wr_ptr_q <= (wr_ptr_q == AddrWidth'(DEPTH - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
      if (ram_read) begin
        rd_ptr_q <= (rd_ptr_q == AddrWidth'(DEPTH - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
    end
  end

  dm_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(Width)
  ) u_ram (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .wr_en_i     (ram_write),
      .wr_addr_i   (wr_ptr_q),
      .wr_lane_en_i(1'b1),
      .wr_data_i   (in_data_i),
      .rd_en_i     (ram_read),
      .rd_addr_i   (rd_ptr_q),
      .rd_data_o   (ram_rd_data)
  );

  assign prefetch_in_valid = read_pending_q || bypass;
  assign prefetch_in_data  = read_pending_q ? T'(ram_rd_data) : in_data_i;

  dm_fifo #(
      .T    (T),
      .DEPTH(PrefetchDepth)
  ) u_prefetch (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (prefetch_in_valid),
      .in_ready_o (prefetch_in_ready),
      .in_data_i  (prefetch_in_data),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data_o),
      .count_o    (prefetch_count)
  );

  // Checks
  `DM_ASSERT_IMPL(a_prefetch_room, read_pending_q, prefetch_in_ready)
  `DM_ASSERT(a_count_split,
             count_q == ram_count_q + CountWidth'(read_pending_q) + CountWidth'(prefetch_count))
  `DM_ASSERT_IMPL(a_in_stable, in_valid_i && !in_ready_o && !flush_i,
                  ##1 (flush_i || (in_valid_i && $stable(in_data_i))))
  `DM_COVER(c_full, count_q == CountWidth'(DEPTH))
  `DM_COVER(c_stream, push && pop && !ram_empty)

endmodule
