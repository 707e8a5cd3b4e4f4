// Header dump of the list writer.
//
// Walks the bin grid in the pass's bin order, one bin per clock, reads each bin's tail table
// entry and clears it in the same cycle, and packs eight headers per line. Bins with no entries
// get zero headers, and the bytes after the last header are zero. The table address is kept as
// a row base plus a column, both stepped by adds, and is handed out a clock before the read.

`include "dm_assert.svh"

module dm_lw_dump
  import dm_tbr_pkg::*;
  import dm_lw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                        start_i,
    input logic        [LW_GRID_W-1:0] bins_x_i,
    input logic        [LW_GRID_W-1:0] bins_y_i,
    input logic        [LW_GRID_W-2:0] half_x_i,
    input tile_order_e                 order_i,

    // Read and clear in the next cycle
    output logic                           rd_next_o,
    output logic     [                1:0] rd_bank_next_o,
    output logic     [LW_TABLE_ADDR_W-1:0] rd_addr_next_o,
    // Only the head and the count make a header
    /* verilator lint_off UNUSEDSIGNAL */
    input  lw_tail_t                       rd_data_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic         out_valid_o,
    input  logic         out_ready_i,
    output lw_hdr_line_t out_o,

    output logic busy_o
);

  localparam int unsigned OutDepth = 4;
  localparam int unsigned HeadersPerLine = LINE_BYTES / 8;
  localparam int unsigned IndexWidth = LW_HDR_LINE_W + 3;

  // Walk state
  logic walking_q;
  logic [LW_GRID_W-1:0] x_q;
  logic [LW_GRID_W-1:0] y_q;
  logic [3:0] morton_q;
  logic [LW_TABLE_ADDR_W-1:0] row_q;
  logic [LW_GRID_W-1:0] cand_x;
  logic [LW_GRID_W-1:0] cand_y;
  logic [LW_TABLE_ADDR_W-1:0] cand_row;
  logic [LW_TABLE_ADDR_W-1:0] cand_addr;
  logic walk_last;
  logic advance;
  logic [$clog2(OutDepth+1)-1:0] out_count;

  assign advance = walking_q && (out_count <= 3'(OutDepth - 2));

  // row_q is the table address of the first bin of row y_q, (y_q / 2) * half_x_i, so a
  // Morton candidate one row pair down adds half_x_i once more
  always_comb begin
    cand_row = row_q;
    unique case (order_i)
      ORDER_SERPENTINE: begin
        cand_x = y_q[0] ? (bins_x_i - 1'b1 - x_q) : x_q;
        cand_y = y_q;
      end
      ORDER_MORTON: begin
        cand_x = x_q + LW_GRID_W'({morton_q[2], morton_q[0]});
        cand_y = y_q + LW_GRID_W'({morton_q[3], morton_q[1]});
        if (morton_q[3]) begin
          cand_row = row_q + LW_TABLE_ADDR_W'(half_x_i);
        end
      end
      default: begin
        cand_x = x_q;
        cand_y = y_q;
      end
    endcase
    cand_addr = cand_row + LW_TABLE_ADDR_W'(cand_x[LW_GRID_W-1:1]);
  end

  always_comb begin
    if (order_i == ORDER_MORTON) begin
      walk_last = (morton_q == 4'hf) && (x_q + LW_GRID_W'(4) >= bins_x_i) && (y_q + LW_GRID_W'(4) >= bins_y_i);
    end else begin
      walk_last = (x_q == bins_x_i - 1'b1) && (y_q == bins_y_i - 1'b1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walking_q <= 1'b0;
      x_q       <= '0;
      y_q       <= '0;
      morton_q  <= '0;
      row_q     <= '0;
    end else if (start_i) begin
      walking_q <= 1'b1;
      x_q       <= '0;
      y_q       <= '0;
      morton_q  <= '0;
      row_q     <= '0;
    end else if (advance) begin
      if (walk_last) begin
        walking_q <= 1'b0;
      end
      if (order_i == ORDER_MORTON) begin
        morton_q <= morton_q + 1'b1;
        if (morton_q == 4'hf) begin
          if (x_q + LW_GRID_W'(4) >= bins_x_i) begin
            x_q   <= '0;
            y_q   <= y_q + LW_GRID_W'(4);
            row_q <= row_q + LW_TABLE_ADDR_W'({half_x_i, 1'b0});
          end else begin
            x_q <= x_q + LW_GRID_W'(4);
          end
        end
      end else if (x_q == bins_x_i - 1'b1) begin
        x_q <= '0;
        y_q <= y_q + 1'b1;
        if (y_q[0]) begin
          row_q <= row_q + LW_TABLE_ADDR_W'(half_x_i);
        end
      end else begin
        x_q <= x_q + 1'b1;
      end
    end
  end

  // Candidate bin with its table address, then the table read, then its data
  logic gen_valid_q;
  logic [1:0] gen_bank_q;
  logic [LW_TABLE_ADDR_W-1:0] gen_addr_q;
  logic table_rd_q;
  logic read_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_valid_q  <= 1'b0;
      table_rd_q   <= 1'b0;
      read_valid_q <= 1'b0;
    end else begin
      gen_valid_q  <= advance && (cand_x < bins_x_i) && (cand_y < bins_y_i);
      table_rd_q   <= gen_valid_q;
      read_valid_q <= table_rd_q;
    end
  end

  always_ff @(posedge clk_i) begin
    gen_bank_q <= {cand_y[0], cand_x[0]};
    gen_addr_q <= cand_addr;
  end

  assign rd_next_o      = gen_valid_q;
  assign rd_bank_next_o = gen_bank_q;
  assign rd_addr_next_o = gen_addr_q;

  // Header packing
  logic [IndexWidth-1:0] index_q;
  logic [LINE_W-1:0] line_q;
  bin_header_t header;
  logic [LINE_W-1:0] line_next;
  logic push_full;
  logic push_tail;
  logic tail_pending;
  logic out_in_valid;
  logic out_in_ready;
  lw_hdr_line_t out_in;

  always_comb begin
    header = '0;
    if (rd_data_i.count != '0) begin
      header.entry_count = 32'(rd_data_i.count);
      header.head_chunk  = {rd_data_i.head, 6'd0};
    end
    line_next = line_q;
    line_next[index_q[2:0]*64+:64] = header;
  end

  assign push_full    = read_valid_q && (index_q[2:0] == 3'(HeadersPerLine - 1));
  assign tail_pending = (index_q[2:0] != '0);
  assign push_tail    = !walking_q && !gen_valid_q && !table_rd_q && !read_valid_q && tail_pending;

  assign out_in_valid = push_full || push_tail;
  assign out_in.line  = LW_HDR_LINE_W'(index_q >> 3);
  assign out_in.data  = push_full ? line_next : line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
      line_q  <= '0;
    end else if (start_i) begin
      index_q <= '0;
      line_q  <= '0;
    end else if (read_valid_q) begin
      index_q <= index_q + 1'b1;
      line_q  <= push_full ? '0 : line_next;
    end else if (push_tail) begin
      // Round the index up so the tail line goes out once
      index_q <= {index_q[IndexWidth-1:3] + 1'b1, 3'd0};
      line_q  <= '0;
    end
  end

  dm_fifo #(
      .T    (lw_hdr_line_t),
      .DEPTH(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (out_in_valid),
      .in_ready_o (out_in_ready),
      .in_data_i  (out_in),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_o),
      .count_o    (out_count)
  );

  assign busy_o = walking_q || gen_valid_q || table_rd_q || read_valid_q || tail_pending ||
                  out_valid_o;

  // Checks
  `DM_ASSERT_IMPL(a_out_room, out_in_valid, out_in_ready)
  `DM_ASSERT_IMPL(a_row_base, walking_q, row_q == LW_TABLE_ADDR_W'(y_q[LW_GRID_W-1:1] * half_x_i))
  `DM_ASSERT_NEVER(a_start_busy, start_i && busy_o)
  `DM_COVER(c_tail_line, push_tail)

endmodule
