// Single-port RAM wrapper.
//
// Up to 4096 bits the array is built from flops. Larger arrays are tiled from
// the PDK's single-port SRAM macros, choosing the shape with the least total
// footprint. The macros have no write mask, so a write always stores the whole
// word. Contents are not reset and are unknown after power-up.

`include "dm_assert.svh"

module dm_ram_sp #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk_i,
    // Only the assertions use the reset
    /* verilator lint_off UNUSEDSIGNAL */
    input logic rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */

    // A write cycle returns the old word on rd_data_o
    input  logic                 en_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    WIDTH-1:0] wr_data_i,
    output logic [    WIDTH-1:0] rd_data_o
);

  localparam int unsigned FlopLimit = 4096;
  localparam int unsigned NumShapes = 15;

  // Macro shapes in order: fakeram7_256x256, fakeram7_64x256, fakeram7_128x64, fakeram7_256x32, fakeram7_256x34, fakeram7_2048x39, fakeram7_64x21, fakeram7_64x25, fakeram7_64x28, fakeram_256x128, fakeram_256x64, fakeram_512x8, fakeram_64x20, fakeram_64x22, fakeram_32x46
  localparam int unsigned ShapeDepth[NumShapes] = '{
      256,
      64,
      128,
      256,
      256,
      2048,
      64,
      64,
      64,
      256,
      256,
      512,
      64,
      64,
      32
  };
  localparam int unsigned ShapeWidth[NumShapes] = '{
      256,
      256,
      64,
      32,
      34,
      39,
      21,
      25,
      28,
      128,
      64,
      8,
      20,
      22,
      46
  };
  // Footprint with a 2 um placement halo on every side, in um^2 x 1000
  localparam longint unsigned ShapeArea[NumShapes] = '{
      3278000,
      1892300,
      530432,
      568560,
      594780,
      4150698,
      144552,
      171100,
      186300,
      1823360,
      953120,
      376280,
      141664,
      150328,
      153216
  };

  function automatic int unsigned pick_shape();
    longint unsigned best_area;
    longint unsigned area;
    int unsigned rows;
    int unsigned cols;
    int unsigned best;
    best      = 0;
    best_area = '1;
    for (int unsigned s = 0; s < NumShapes; s++) begin
      rows = (DEPTH + ShapeDepth[s] - 1) / ShapeDepth[s];
      cols = (WIDTH + ShapeWidth[s] - 1) / ShapeWidth[s];
      area = 64'(rows) * 64'(cols) * ShapeArea[s];
      if (area < best_area) begin
        best      = s;
        best_area = area;
      end
    end
    return best;
  endfunction

  `DM_STATIC_ASSERT(gen_size_check, DEPTH >= 1 && WIDTH >= 1)

  if (DEPTH * WIDTH <= FlopLimit) begin : gen_flops

    localparam int unsigned AddrSpan = 1 << AddrWidth;

    logic [WIDTH-1:0] mem_q   [   DEPTH];
    logic [WIDTH-1:0] mem_span[AddrSpan];
    logic [WIDTH-1:0] rd_data_q;

`ifndef SYNTHESIS
    initial begin
      logic [WIDTH-1:0] fill;
      for (int unsigned i = 0; i < DEPTH; i++) begin
        // One draw per 32 bits keeps the unrolled start-up code small
        for (int unsigned b = 0; b < WIDTH; b += 32) begin
          fill = WIDTH'({fill, 32'($urandom)});
        end
        mem_q[i] = fill;
      end
    end
`endif

    // When DEPTH is not a power of two, words are written by compare and the read side is padded
    // to the range of the address, as in the 1R1W wrapper. Plain always, so the simulation-only
    // initial block may also write the array.
    if (AddrSpan == DEPTH) begin : gen_write_index
      always @(posedge clk_i) begin
        if (en_i && we_i) begin
          mem_q[addr_i] <= wr_data_i;
        end
      end
    end else begin : gen_write_compare
      always @(posedge clk_i) begin
        for (int unsigned a = 0; a < DEPTH; a++) begin
          if (en_i && we_i && (addr_i == AddrWidth'(a))) begin
            mem_q[a] <= wr_data_i;
          end
        end
      end
    end

    for (genvar a = 0; a < AddrSpan; a++) begin : gen_span
      if (a < DEPTH) begin : gen_word
        assign mem_span[a] = mem_q[a];
      end else begin : gen_pad
        assign mem_span[a] = '0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        rd_data_q <= mem_span[addr_i];
      end
    end

    assign rd_data_o = rd_data_q;

  end else begin : gen_macros

    localparam int unsigned Shape = pick_shape();
    localparam int unsigned MacroDepth = ShapeDepth[Shape];
    localparam int unsigned MacroWidth = ShapeWidth[Shape];
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
    localparam int unsigned Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (WIDTH + MacroWidth - 1) / MacroWidth;
    localparam int unsigned PadWidth = Cols * MacroWidth;

    logic [      PadWidth-1:0] wr_data_pad;
    logic [MacroAddrWidth-1:0] macro_addr;
    logic [          Rows-1:0] row_sel;
    // Pad bits of the last column are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [      PadWidth-1:0] rd_data_rows[Rows];
    logic [      PadWidth-1:0] rd_data_row;
    /* verilator lint_on UNUSEDSIGNAL */

    assign wr_data_pad = PadWidth'(wr_data_i);

    // Address split and row select
    if (Rows > 1) begin : gen_rows

      localparam int unsigned RowWidth = $clog2(Rows);
      localparam int unsigned RowSpan = 1 << RowWidth;

      logic [RowWidth-1:0] row;
      logic [RowWidth-1:0] rd_row_q;
      // Read-out rows padded to the span of the row number, the rows past the last tied off
      logic [PadWidth-1:0] rd_data_span[RowSpan];

      assign macro_addr = addr_i[MacroAddrWidth-1:0];
      assign row = RowWidth'(addr_i >> MacroAddrWidth);

      for (genvar r = 0; r < Rows; r++) begin : gen_sel
        assign row_sel[r] = (row == RowWidth'(r));
      end

      always_ff @(posedge clk_i) begin
        if (en_i) begin
          rd_row_q <= row;
        end
      end

      for (genvar r = 0; r < RowSpan; r++) begin : gen_span
        if (r < Rows) begin : gen_used
          assign rd_data_span[r] = rd_data_rows[r];
        end else begin : gen_pad
          assign rd_data_span[r] = '0;
        end
      end

      assign rd_data_row = rd_data_span[rd_row_q];

      if (RowSpan != Rows) begin : gen_row_checks
        `DM_ASSERT_IMPL(a_row_range, en_i, row <= RowWidth'(Rows - 1))
      end

    end else begin : gen_one_row

      assign macro_addr = MacroAddrWidth'(addr_i);
      assign row_sel = 1'b1;
      assign rd_data_row = rd_data_rows[0];

    end

    for (genvar r = 0; r < Rows; r++) begin : gen_row
      logic row_ce;
      assign row_ce = en_i && row_sel[r];

      for (genvar c = 0; c < Cols; c++) begin : gen_col
        if (Shape == 0) begin : gen_fakeram7_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wr_data_pad[c*MacroWidth+:MacroWidth]),
              .rd_out (rd_data_rows[r][c*MacroWidth+:MacroWidth])
          );
        end else if (Shape == 1) begin : gen_fakeram7_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wr_data_pad[c*MacroWidth+:MacroWidth]),
              .rd_out (rd_data_rows[r][c*MacroWidth+:MacroWidth])
          );
        end else if (Shape == 2) begin : gen_fakeram7_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wr_data_pad[c*MacroWidth+:MacroWidth]),
              .rd_out (rd_data_rows[r][c*MacroWidth+:MacroWidth])
          );
        end else if (Shape == 3) begin : gen_fakeram7_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wr_data_pad[c*MacroWidth+:MacroWidth]),
              .rd_out (rd_data_rows[r][c*MacroWidth+:MacroWidth])
          );
        end else if (Shape == 4) begin : gen_fakeram7_256x34
          fakeram7_256x34 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wr_data_pad[c*MacroWidth+:MacroWidth]),
              .rd_out (rd_data_rows[r][c*MacroWidth+:MacroWidth])
          );
        end else if (Shape == 5) begin : gen_fakeram7_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wr_data_pad[c*MacroWidth+:MacroWidth]),
              .rd_out (rd_data_rows[r][c*MacroWidth+:MacroWidth])
          );
        end else if (Shape == 6) begin : gen_fakeram7_64x21
          fakeram7_64x21 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wr_data_pad[c*MacroWidth+:MacroWidth]),
              .rd_out (rd_data_rows[r][c*MacroWidth+:MacroWidth])
          );
        end else if (Shape == 7) begin : gen_fakeram7_64x25
          fakeram7_64x25 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wr_data_pad[c*MacroWidth+:MacroWidth]),
              .rd_out (rd_data_rows[r][c*MacroWidth+:MacroWidth])
          );
        end else if (Shape == 8) begin : gen_fakeram7_64x28
          fakeram7_64x28 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wr_data_pad[c*MacroWidth+:MacroWidth]),
              .rd_out (rd_data_rows[r][c*MacroWidth+:MacroWidth])
          );
        end else if (Shape == 9) begin : gen_fakeram_256x128
          fakeram_256x128 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wr_data_pad[c*MacroWidth+:MacroWidth]),
              .rd_out (rd_data_rows[r][c*MacroWidth+:MacroWidth])
          );
        end else if (Shape == 10) begin : gen_fakeram_256x64
          fakeram_256x64 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wr_data_pad[c*MacroWidth+:MacroWidth]),
              .rd_out (rd_data_rows[r][c*MacroWidth+:MacroWidth])
          );
        end else if (Shape == 11) begin : gen_fakeram_512x8
          fakeram_512x8 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wr_data_pad[c*MacroWidth+:MacroWidth]),
              .rd_out (rd_data_rows[r][c*MacroWidth+:MacroWidth])
          );
        end else if (Shape == 12) begin : gen_fakeram_64x20
          fakeram_64x20 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wr_data_pad[c*MacroWidth+:MacroWidth]),
              .rd_out (rd_data_rows[r][c*MacroWidth+:MacroWidth])
          );
        end else if (Shape == 13) begin : gen_fakeram_64x22
          fakeram_64x22 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wr_data_pad[c*MacroWidth+:MacroWidth]),
              .rd_out (rd_data_rows[r][c*MacroWidth+:MacroWidth])
          );
        end else begin : gen_fakeram_32x46
          fakeram_32x46 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wr_data_pad[c*MacroWidth+:MacroWidth]),
              .rd_out (rd_data_rows[r][c*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    assign rd_data_o = rd_data_row[WIDTH-1:0];

  end

  // Checks
  `DM_ASSERT_KNOWN(a_ctrl_known, en_i)
  `DM_ASSERT_IMPL(a_known, en_i, !$isunknown({we_i, addr_i}))
  if ((1 << AddrWidth) != DEPTH) begin : gen_range_checks
    `DM_ASSERT_IMPL(a_addr_range, en_i, addr_i <= AddrWidth'(DEPTH - 1))
  end

endmodule
