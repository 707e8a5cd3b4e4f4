// Output stage of the tile fetcher: turns annotated slots into the rasterizer's primitive stream.
//
// O0 takes the head slot once its state line is in and reads the record and state RAMs. O1 builds
// the item into a two-entry output FIFO, joining the two halves of a homogeneous record. After the
// first primitive of a tile that failed, the rest of the tile is dropped and its end item carries
// the error.

`include "dm_assert.svh"

module dm_tile_fetch_out
  import dm_tbr_pkg::*;
  import dm_tile_fetch_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input tile_t [FETCH_TILES-1:0] tile_info_i,

    input  logic                             head_valid_i,
    input  rec_meta_t                        head_meta_i,
    input  logic      [      REC_SLOT_W-1:0] head_slot_i,
    input  logic                             head_error_i,
    input  logic                             head_serr_i,
    input  logic                             head_ref_i,
    input  logic      [STATE_LINE_IDX_W-1:0] head_line_i,
    input  logic                             head_rec_lane_i,
    output logic                             head_take_o,

    input logic [STATE_LINES-1:0] line_pending_i,
    input logic [STATE_LINES-1:0] line_error_i,

    output logic                             state_rd_o,
    output logic      [STATE_LINE_IDX_W-1:0] state_rd_line_o,
    input  be_state_t                        state_i,

    output logic                        release_o,
    output logic [STATE_LINE_IDX_W-1:0] release_line_o,

    input logic        [AXI_PORTS-1:0]                 rsp_rec_i,
    input logic        [AXI_PORTS-1:0][REC_SLOT_W-1:0] rsp_slot_i,
    input mem_rd_rsp_t [AXI_PORTS-1:0]                 rsp_i,

    input logic                    rperr_valid_i,
    input logic [FETCH_TILE_W-1:0] rperr_tile_i,
    input logic                    sperr_valid_i,
    input logic [FETCH_TILE_W-1:0] sperr_tile_i,

    output logic     prim_valid_o,
    input  logic     prim_ready_i,
    output bk_prim_t prim_o,

    output logic tile_free_o
);

  typedef logic [STATE_LINE_IDX_W-1:0] line_idx_t;

  logic                                  o0_ready_item;
  logic                                  o0_fire;
  logic                                  o0_credit;
  logic                                  o0_state_ready;
  logic                                  o0_report_wait;
  logic                                  o0_second_q;
  logic                                  o1_valid_q;
  // Only some fields are used here
  /* verilator lint_off UNUSEDSIGNAL */
  rec_meta_t                             o1_meta_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                  o1_second_q;
  logic                                  o1_err_q;
  logic                                  o1_ref_q;
  line_idx_t                             o1_line_q;
  logic                                  o1_push;
  logic                                  o1_last_part;
  logic      [AXI_PORTS-1:0][LINE_W-1:0] rec_bank_rd_data;
  logic      [   LINE_W-1:0]             rec_rd_data;
  logic                                  o1_rec_lane_q;
  logic      [   LINE_W-1:0]             hold_q;
  logic                                  dead_q;
  logic                                  fifo_in_valid;
  logic                                  fifo_in_ready;
  bk_prim_t                              fifo_in;
  logic      [          1:0]             fifo_count;
  logic                                  fifo_pop;

  // ---------------------------------------------------------------------------------------------
  // O0: head slot
  // ---------------------------------------------------------------------------------------------

  assign o0_state_ready = (head_meta_i.kind != ITEM_PRIM) || o0_second_q || !head_ref_i ||
      !line_pending_i[head_line_i];
  // A tile end waits until the tile's pointer error report has left, so that the report never
  // names a tile that has gone
  assign o0_report_wait = (head_meta_i.kind == ITEM_END) &&
      ((rperr_valid_i && (rperr_tile_i == head_meta_i.tile)) ||
       (sperr_valid_i && (sperr_tile_i == head_meta_i.tile)));
  assign o0_ready_item = head_valid_i && o0_state_ready && !o0_report_wait;
  assign fifo_pop = prim_valid_o && prim_ready_i;
  assign o1_push = o1_valid_q && fifo_in_valid;
  assign o0_credit = (2'(fifo_count) + 2'(o1_push) - 2'(fifo_pop)) <= 2'd1;
  assign o0_fire = o0_ready_item && o0_credit;
  assign head_take_o = o0_fire;

  for (genvar p = 0; p < AXI_PORTS; p++) begin : gen_rec_bank
    dm_ram_1r1w #(
        .DEPTH(REC_SLOTS),
        .WIDTH(LINE_W),
        .LANE (AXI_DATA_W)
    ) u_rec_ram (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .wr_en_i     (rsp_rec_i[p]),
        .wr_addr_i   (rsp_slot_i[p]),
        .wr_lane_en_i({rsp_i[p].last, !rsp_i[p].last}),
        .wr_data_i   ({rsp_i[p].data, rsp_i[p].data}),
        .rd_en_i     (o0_fire),
        .rd_addr_i   (head_slot_i),
        .rd_data_o   (rec_bank_rd_data[p])
    );
  end

  assign state_rd_o      = o0_fire;
  assign state_rd_line_o = o0_second_q ? o1_line_q : head_line_i;

  // ---------------------------------------------------------------------------------------------
  // O1: item build
  // ---------------------------------------------------------------------------------------------

  assign rec_rd_data     = rec_bank_rd_data[o1_rec_lane_q];
  assign o1_last_part    = !o1_meta_q.homog || o1_second_q;

  always_comb begin
    fifo_in = '0;
    fifo_in.tile = tile_info_i[o1_meta_q.tile];
    fifo_in_valid = 1'b0;
    unique case (o1_meta_q.kind)
      ITEM_BEGIN: begin
        fifo_in.kind  = BK_TILE_BEGIN;
        fifo_in_valid = 1'b1;
      end
      ITEM_PRIM: begin
        fifo_in.kind = BK_PRIM;
        fifo_in.rec_kind = o1_meta_q.homog ? REC_HOMOGENEOUS : REC_SCREEN;
        fifo_in.record = o1_meta_q.homog ? {rec_rd_data, hold_q} : {{LINE_W{1'b0}}, rec_rd_data};
        fifo_in.state = state_i;
        fifo_in_valid = o1_last_part && !dead_q && !o1_err_q &&
            !(o1_ref_q && line_error_i[o1_line_q]);
      end
      ITEM_END: begin
        fifo_in.kind = BK_TILE_END;
        fifo_in.read_error = dead_q || o1_meta_q.end_error;
        fifo_in_valid = 1'b1;
      end
      default: begin
        fifo_in_valid = 1'b0;
      end
    endcase
  end

  dm_fifo #(
      .T    (bk_prim_t),
      .DEPTH(2)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (o1_push),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (fifo_in),
      .out_valid_o(prim_valid_o),
      .out_ready_i(prim_ready_i),
      .out_data_o (prim_o),
      .count_o    (fifo_count)
  );

  assign tile_free_o = o1_valid_q && ((o1_meta_q.kind == ITEM_END) ||
      (o1_meta_q.kind == ITEM_MARKER));
  assign release_o = o1_valid_q && o1_last_part && o1_ref_q;
  assign release_line_o = o1_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      o0_second_q   <= 1'b0;
      o1_valid_q    <= 1'b0;
      o1_meta_q     <= '0;
      o1_second_q   <= 1'b0;
      o1_err_q      <= 1'b0;
      o1_ref_q      <= 1'b0;
      o1_line_q     <= '0;
      o1_rec_lane_q <= 1'b0;
      dead_q        <= 1'b0;
    end else begin
      o1_valid_q <= o0_fire;
      if (o0_fire) begin
        o1_rec_lane_q <= head_rec_lane_i;
        o0_second_q <= head_meta_i.homog && !o0_second_q;
        o1_meta_q <= head_meta_i;
        o1_second_q <= o0_second_q;
        if (o0_second_q) begin
          o1_err_q <= o1_err_q || head_error_i;
        end else begin
          o1_err_q  <= head_error_i || head_serr_i;
          o1_ref_q  <= head_ref_i;
          o1_line_q <= head_line_i;
        end
      end
      if (o1_valid_q) begin
        unique case (o1_meta_q.kind)
          ITEM_BEGIN: dead_q <= 1'b0;
          ITEM_PRIM: begin
            if (o1_last_part && (o1_err_q || (o1_ref_q && line_error_i[o1_line_q]))) begin
              dead_q <= 1'b1;
            end
          end
          default: ;
        endcase
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (o1_valid_q && o1_meta_q.homog && !o1_second_q) begin
      hold_q <= rec_rd_data;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------------------------

  `DM_ASSERT_IMPL(a_push_room, o1_push, fifo_in_ready)
  `DM_ASSERT_STABLE_HS(a_prim_stable, prim_valid_o, prim_ready_i, prim_o)
  `DM_ASSERT_IMPL(a_homog_pair, o0_fire && o0_second_q, head_meta_i.second)

endmodule
