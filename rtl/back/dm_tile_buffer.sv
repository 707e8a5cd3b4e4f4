// Two tile buffers, each with four colour and four depth-stencil banks keyed by quad parity.
//
// Depth and blend own the read and write ports of whichever buffer their request names; the
// resolve unit is granted a port in the cycles that leave it free. Read data appears two cycles
// after the request. Every word has a fast-clear bit: a marked word reads as its attachment's
// clear value, and the first write to it fills the lanes it leaves out with that value.

`include "dm_assert.svh"

module dm_tile_buffer
  import dm_tbr_pkg::*;
(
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

    // Fast clear of a buffer's attachments
    input logic                      clear_set_valid_i,
    input logic                      clear_set_buffer_i,
    input logic      [MAX_TARGETS:0] clear_set_mask_i,
    input tb_clear_t                 clear_set_i
);

  localparam int unsigned ColorWords = 1 << TB_COLOR_ADDR_W;
  localparam int unsigned DepthWords = 1 << TB_DEPTH_ADDR_W;

  // Clear values
  tb_clear_t [NUM_TILE_BUFFERS-1:0] clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q <= '0;
    end else if (clear_set_valid_i) begin
      for (int unsigned t = 0; t < MAX_TARGETS; t++) begin
        if (clear_set_mask_i[t]) begin
          clear_q[clear_set_buffer_i].color[t]  <= clear_set_i.color[t];
          clear_q[clear_set_buffer_i].format[t] <= clear_set_i.format[t];
        end
      end
      if (clear_set_mask_i[MAX_TARGETS]) begin
        clear_q[clear_set_buffer_i].depth   <= clear_set_i.depth;
        clear_q[clear_set_buffer_i].stencil <= clear_set_i.stencil;
      end
    end
  end

  // Clear words, one per colour layer slot and one for depth
  logic [NUM_TILE_BUFFERS-1:0][MAX_TARGETS-1:0][TB_WORD_W-1:0] color_fill;
  logic [NUM_TILE_BUFFERS-1:0][TB_WORD_W-1:0] depth_fill;

  for (genvar b = 0; b < NUM_TILE_BUFFERS; b++) begin : gen_fill
    for (genvar t = 0; t < MAX_TARGETS; t++) begin : gen_target
      assign color_fill[b][t] = (clear_q[b].format[t] == FMT_RGBA16F)
          ? {(TB_WORD_W / COLOR_W) {clear_q[b].color[t]}}
          : {TB_LANES{clear_q[b].color[t][TB_LANE_W-1:0]}};
    end
    assign depth_fill[b] = {TB_LANES{clear_q[b].stencil, clear_q[b].depth}};
  end

  // Colour banks
  for (genvar k = 0; k < TB_BANKS; k++) begin : gen_color
    dm_tile_buffer_bank #(
        .WORD_ADDR_W(TB_COLOR_ADDR_W)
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
        .clear_valid_i  (clear_set_valid_i && (|clear_set_mask_i[MAX_TARGETS-1:0])),
        .clear_buffer_i (clear_set_buffer_i),
        .clear_slots_i  (clear_set_mask_i[MAX_TARGETS-1:0]),
        .fill_i         (color_fill)
    );
  end

  // Depth words all take the one depth fill, whatever slot their address decodes to
  logic [NUM_TILE_BUFFERS-1:0][MAX_TARGETS-1:0][TB_WORD_W-1:0] depth_fill_slots;
  for (genvar b = 0; b < NUM_TILE_BUFFERS; b++) begin : gen_depth_slots
    assign depth_fill_slots[b] = {MAX_TARGETS{depth_fill[b]}};
  end

  for (genvar k = 0; k < TB_BANKS; k++) begin : gen_depth
    dm_tile_buffer_bank #(
        .WORD_ADDR_W(TB_DEPTH_ADDR_W)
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
        .clear_valid_i  (clear_set_valid_i && clear_set_mask_i[MAX_TARGETS]),
        .clear_buffer_i (clear_set_buffer_i),
        .clear_slots_i  ({MAX_TARGETS{1'b1}}),
        .fill_i         (depth_fill_slots)
    );
  end

  // Checks
  `DM_ASSERT_KNOWN(a_clear_known, clear_set_valid_i)
  `DM_STATIC_ASSERT(gen_words_check, ColorWords == 256 && DepthWords == 64)

endmodule
