// One-write one-read RAM wrapper.
//
// Up to 4096 bits the array is built from flops. Larger arrays are tiled from
// the PDK's 1R1W register-file macros, choosing the shape with the least total
// footprint, and the macro write mask carries the lane enables. Contents are not
// reset and are unknown after power-up.

`include "dm_assert.svh"

module dm_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned LANE = WIDTH,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned Lanes = WIDTH / LANE
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                 wr_en_i,
    input logic [AddrWidth-1:0] wr_addr_i,
    input logic [    Lanes-1:0] wr_lane_en_i,
    input logic [    WIDTH-1:0] wr_data_i,

    // A read of the address written in the same cycle returns the old word
    input  logic                 rd_en_i,
    input  logic [AddrWidth-1:0] rd_addr_i,
    output logic [    WIDTH-1:0] rd_data_o
);

  localparam int unsigned FlopLimit = 4096;
  localparam int unsigned NumShapes = 2;

  // Macro shapes: fakeregfile_64x64, fakeregfile_32x46
  // We leave out fakeregfile_128x64 although it is the densest. The router
  // cannot reach its M4 pins without spacing faults, because its M4 power
  // straps run to within 0.024 um of the pin ends, so deep arrays are tiled
  // from 64x64 instead.
  localparam int unsigned ShapeDepth[NumShapes] = '{64, 32};
  localparam int unsigned ShapeWidth[NumShapes] = '{64, 46};
  // Footprint with a 2 um placement halo on every side, in um^2 x 1000
  localparam longint unsigned ShapeArea[NumShapes] = '{395520, 209664};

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

  `DM_STATIC_ASSERT(gen_lane_check, LANE >= 1 && WIDTH % LANE == 0)
  `DM_STATIC_ASSERT(gen_size_check, DEPTH >= 1 && WIDTH >= 1)

  if (DEPTH * WIDTH <= FlopLimit) begin : gen_flops

    logic [WIDTH-1:0] mem_q     [DEPTH];
    logic [WIDTH-1:0] rd_word;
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

    // When DEPTH is not a power of two, words are written by compare and read through a span
    // padded to the range of the address, so no address can index past the array. A power-of-two
    // array is written by index, because the compare costs the simulator a loop over every word
    // in every clock. Plain always, so the simulation-only initial block may also write the array.
    if ((1 << AddrWidth) == DEPTH) begin : gen_write_index
      always @(posedge clk_i) begin
        for (int unsigned l = 0; l < Lanes; l++) begin
          if (wr_en_i && wr_lane_en_i[l]) begin
            mem_q[wr_addr_i][l*LANE+:LANE] <= wr_data_i[l*LANE+:LANE];
          end
        end
      end
    end else begin : gen_write_compare
      always @(posedge clk_i) begin
        for (int unsigned a = 0; a < DEPTH; a++) begin
          if (wr_en_i && (wr_addr_i == AddrWidth'(a))) begin
            for (int unsigned l = 0; l < Lanes; l++) begin
              if (wr_lane_en_i[l]) begin
                mem_q[a][l*LANE+:LANE] <= wr_data_i[l*LANE+:LANE];
              end
            end
          end
        end
      end
    end

    dm_span_read #(
        .T          (logic [WIDTH-1:0]),
        .ENTRIES    (DEPTH),
        .INDEX_WIDTH(AddrWidth)
    ) u_word_read (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .read_i   (rd_en_i),
        .entries_i(mem_q),
        .index_i  (rd_addr_i),
        .entry_o  (rd_word)
    );

    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_data_q <= rd_word;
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
    logic [      PadWidth-1:0] wr_mask_pad;
    logic [MacroAddrWidth-1:0] wr_macro_addr;
    logic [MacroAddrWidth-1:0] rd_macro_addr;
    logic [          Rows-1:0] wr_row_sel;
    logic [          Rows-1:0] rd_row_sel;
    // Pad bits of the last column are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [      PadWidth-1:0] rd_data_rows  [Rows];
    logic [      PadWidth-1:0] rd_data_row;
    /* verilator lint_on UNUSEDSIGNAL */

    // Lane enables as a bit mask
    logic [         WIDTH-1:0] wr_bit_en;
    for (genvar l = 0; l < Lanes; l++) begin : gen_lane_mask
      assign wr_bit_en[l*LANE+:LANE] = {LANE{wr_lane_en_i[l]}};
    end

    assign wr_data_pad = PadWidth'(wr_data_i);
    assign wr_mask_pad = PadWidth'(wr_bit_en);

    // Address split and row select
    if (Rows > 1) begin : gen_rows

      localparam int unsigned RowWidth = $clog2(Rows);

      logic [RowWidth-1:0] wr_row;
      logic [RowWidth-1:0] rd_row;
      logic [RowWidth-1:0] rd_row_q;

      assign wr_macro_addr = wr_addr_i[MacroAddrWidth-1:0];
      assign rd_macro_addr = rd_addr_i[MacroAddrWidth-1:0];
      assign wr_row = RowWidth'(wr_addr_i >> MacroAddrWidth);
      assign rd_row = RowWidth'(rd_addr_i >> MacroAddrWidth);

      for (genvar r = 0; r < Rows; r++) begin : gen_sel
        assign wr_row_sel[r] = (wr_row == RowWidth'(r));
        assign rd_row_sel[r] = (rd_row == RowWidth'(r));
      end

      // The row register is reset, so the read-out's range check holds before the first read
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          rd_row_q <= '0;
        end else if (rd_en_i) begin
          rd_row_q <= rd_row;
        end
      end

      dm_span_read #(
          .T          (logic [PadWidth-1:0]),
          .ENTRIES    (Rows),
          .INDEX_WIDTH(RowWidth)
      ) u_row_read (
          .clk_i    (clk_i),
          .rst_ni   (rst_ni),
          .read_i   (1'b1),
          .entries_i(rd_data_rows),
          .index_i  (rd_row_q),
          .entry_o  (rd_data_row)
      );

      if ((1 << RowWidth) != Rows) begin : gen_row_checks
        `DM_ASSERT_IMPL(a_wr_row_range, wr_en_i, wr_row <= RowWidth'(Rows - 1))
      end

    end else begin : gen_one_row

      assign wr_macro_addr = MacroAddrWidth'(wr_addr_i);
      assign rd_macro_addr = MacroAddrWidth'(rd_addr_i);
      assign wr_row_sel = 1'b1;
      assign rd_row_sel = 1'b1;
      assign rd_data_row = rd_data_rows[0];

    end

    for (genvar r = 0; r < Rows; r++) begin : gen_row
      logic row_ren;
      assign row_ren = rd_en_i && rd_row_sel[r];

      for (genvar c = 0; c < Cols; c++) begin : gen_col
        logic [MacroWidth-1:0] col_mask;
        logic col_wen;
        assign col_mask = wr_mask_pad[c*MacroWidth+:MacroWidth];
        assign col_wen  = wr_en_i && wr_row_sel[r] && (|col_mask);

        if (Shape == 0) begin : gen_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (row_ren),
              .raddr_in (rd_macro_addr),
              .rdata_out(rd_data_rows[r][c*MacroWidth+:MacroWidth]),
              .wclk     (clk_i),
              .wen_in   (col_wen),
              .waddr_in (wr_macro_addr),
              .wdata_in (wr_data_pad[c*MacroWidth+:MacroWidth]),
              .wmask_in (col_mask)
          );
        end else begin : gen_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .ren_in   (row_ren),
              .raddr_in (rd_macro_addr),
              .rdata_out(rd_data_rows[r][c*MacroWidth+:MacroWidth]),
              .wclk     (clk_i),
              .wen_in   (col_wen),
              .waddr_in (wr_macro_addr),
              .wdata_in (wr_data_pad[c*MacroWidth+:MacroWidth]),
              .wmask_in (col_mask)
          );
        end
      end
    end

    assign rd_data_o = rd_data_row[WIDTH-1:0];

  end

  // Checks
  `DM_ASSERT_KNOWN(a_ctrl_known, {wr_en_i, rd_en_i})
  if ((1 << AddrWidth) != DEPTH) begin : gen_range_checks
    `DM_ASSERT_IMPL(a_wr_addr_range, wr_en_i, wr_addr_i <= AddrWidth'(DEPTH - 1))
    `DM_ASSERT_IMPL(a_rd_addr_range, rd_en_i, rd_addr_i <= AddrWidth'(DEPTH - 1))
  end
  `DM_ASSERT_IMPL(a_wr_known, wr_en_i, !$isunknown({wr_addr_i, wr_lane_en_i}))
  `DM_ASSERT_IMPL(a_rd_known, rd_en_i, !$isunknown(rd_addr_i))

endmodule
