// Store sequencing: takes each prepared tile command in order, waits for the tile's last group
// and walks its block pairs as they drain, or walks the clear and streamed resolve lines of an
// empty tile. It frees the buffer once the tile is read out and reports a job stored when its
// last command is done and every write of it is acknowledged.

`include "dm_assert.svh"

module dm_resolve_store
  import dm_tbr_pkg::*;
  import dm_resolve_pkg::*;
#(
    parameter int unsigned SEQ_W = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Prepared commands
    input  logic      cmd_valid_i,
    output logic      cmd_ready_o,
    input  tile_cmd_t cmd_i,

    // Tile and job state
    input  job_t      [                 1:0]                          job_table_i,
    input  logic      [NUM_TILE_BUFFERS-1:0][BLOCKS_PER_TILE_MAX-1:0] block_busy_i,
    input  logic      [NUM_TILE_BUFFERS-1:0]                          tile_issued_i,
    output logic      [NUM_TILE_BUFFERS-1:0]                          tile_issued_clear_o,
    output logic      [NUM_TILE_BUFFERS-1:0]                          buffer_free_o,
    output logic                                                      job_stored_o,
    output logic                                                      job_stored_slot_o,
    output logic      [           SEQ_W-1:0]                          stored_seq_o,

    // Lines to the reader
    output logic        line_valid_o,
    input  logic        line_ready_i,
    output line_t       line_o,
    output logic        lines_busy_o,
    output pass_state_t pass_o,
    input  logic        reader_idle_i,
    input  logic        writes_done_i,

    output logic busy_o
);

  logic store_valid;
  logic store_pop;
  tile_cmd_t store_cmd;
  logic [SEQ_W-1:0] stored_seq_q;

  // Fill level is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] store_count;
  /* verilator lint_on UNUSEDSIGNAL */

  dm_fifo #(
      .T    (tile_cmd_t),
      .DEPTH(2)
  ) u_store_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (cmd_valid_i),
      .in_ready_o (cmd_ready_o),
      .in_data_i  (cmd_i),
      .out_valid_o(store_valid),
      .out_ready_i(store_pop),
      .out_data_o (store_cmd),
      .count_o    (store_count)
  );

  typedef enum logic [2:0] {
    STORE_IDLE,
    STORE_ISSUED,
    STORE_PAIR,
    STORE_PAIR_RUN,
    STORE_DRAIN,
    STORE_EMPTY,
    STORE_STREAM,
    STORE_JOB
  } store_e;

  store_e store_q;
  logic [2:0] pair_q;
  pass_state_t store_pass;
  logic store_partial;
  logic [2:0] pairs;
  logic [BLOCK_IN_TILE_W-1:0] pair_block;
  logic pair_free;
  logic store_lines_busy;
  logic store_start;
  line_kind_e store_kind;
  logic [SLOTS-1:0] store_slots;
  logic [PIX_W-1:0] store_x;
  logic [PIX_W-1:0] store_y;
  logic [PIX_W-1:0] store_w;
  logic [PIX_W-1:0] store_h;

  assign store_pass = job_table_i[store_cmd.tile.job_slot].pass;
  assign store_partial = job_table_i[store_cmd.tile.job_slot].partial;
  always_comb begin
    unique case (store_cmd.tile.tile_size)
      TILE_32X32: pairs = 3'd7;
      TILE_32X16: pairs = 3'd3;
      default:    pairs = 3'd1;
    endcase
  end
  assign pair_block = {pair_q, 1'b0};
  assign pair_free = !block_busy_i[store_cmd.tile.buffer][pair_block]
      && !block_busy_i[store_cmd.tile.buffer][pair_block+1];

  always_comb begin
    logic [PIX_W-1:0] tile_x;
    logic [PIX_W-1:0] tile_y;
    logic narrow;
    tile_x = PIX_W'(32'(store_cmd.tile.tx) * tile_width(store_cmd.tile.tile_size));
    tile_y = PIX_W'(32'(store_cmd.tile.ty) * tile_height(store_cmd.tile.tile_size));
    narrow = (store_cmd.tile.tile_size == TILE_16X16);
    if (store_q == STORE_IDLE) begin
      store_kind = LINE_CLEAR;
      store_slots = empty_slots(store_cmd, store_pass, store_partial);
      store_x = tile_x;
      store_y = tile_y;
      store_w = PIX_W'(tile_width(store_cmd.tile.tile_size));
      store_h = PIX_W'(tile_height(store_cmd.tile.tile_size));
    end else if (store_q == STORE_EMPTY) begin
      store_kind = LINE_STREAM;
      store_slots = stream_slots(store_cmd, store_pass, store_partial);
      store_x = tile_x;
      store_y = tile_y;
      store_w = PIX_W'(tile_width(store_cmd.tile.tile_size));
      store_h = PIX_W'(tile_height(store_cmd.tile.tile_size));
    end else begin
      store_kind  = LINE_STORE;
      store_slots = stored_slots(store_pass, store_partial);
      if (narrow) begin
        store_x = tile_x + PIX_W'({pair_block[0], 3'b0});
        store_y = tile_y + PIX_W'({pair_block[BLOCK_IN_TILE_W-1:1], 3'b0});
      end else begin
        store_x = tile_x + PIX_W'({pair_block[1:0], 3'b0});
        store_y = tile_y + PIX_W'({pair_block[BLOCK_IN_TILE_W-1:2], 3'b0});
      end
      store_w = PIX_W'(16);
      store_h = PIX_W'(8);
    end
  end

  logic empty_cleared;
  assign empty_cleared = (store_q == STORE_EMPTY) && !store_lines_busy && reader_idle_i;
  assign store_start = (store_q == STORE_PAIR && pair_free)
      || (store_q == STORE_IDLE && store_valid && store_cmd.kind == TCMD_EMPTY)
      || (empty_cleared && store_slots != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_q <= STORE_IDLE;
      pair_q <= '0;
      stored_seq_q <= '0;
      tile_issued_clear_o <= '0;
      buffer_free_o <= '0;
      job_stored_o <= 1'b0;
      job_stored_slot_o <= 1'b0;
    end else begin
      tile_issued_clear_o <= '0;
      buffer_free_o <= '0;
      job_stored_o <= 1'b0;
      unique case (store_q)
        STORE_IDLE: begin
          pair_q <= '0;
          if (store_valid) begin
            store_q <= (store_cmd.kind == TCMD_RENDER) ? STORE_ISSUED : STORE_EMPTY;
          end
        end
        STORE_ISSUED: begin
          if (tile_issued_i[store_cmd.tile.buffer]) store_q <= STORE_PAIR;
        end
        STORE_PAIR: begin
          if (pair_free) store_q <= STORE_PAIR_RUN;
        end
        STORE_PAIR_RUN: begin
          if (!store_lines_busy) begin
            if (pair_q == pairs) begin
              store_q <= STORE_DRAIN;
            end else begin
              pair_q  <= pair_q + 1'b1;
              store_q <= STORE_PAIR;
            end
          end
        end
        STORE_DRAIN: begin
          if (reader_idle_i) begin
            tile_issued_clear_o[store_cmd.tile.buffer] <= 1'b1;
            buffer_free_o[store_cmd.tile.buffer] <= 1'b1;
            store_q <= STORE_JOB;
          end
        end
        STORE_EMPTY: begin
          if (empty_cleared) store_q <= (store_slots != '0) ? STORE_STREAM : STORE_JOB;
        end
        STORE_STREAM: begin
          if (!store_lines_busy && reader_idle_i) store_q <= STORE_JOB;
        end
        STORE_JOB: begin
          if (!store_cmd.tile.last_of_job) begin
            store_q <= STORE_IDLE;
          end else if (writes_done_i) begin
            job_stored_o <= 1'b1;
            job_stored_slot_o <= store_cmd.tile.job_slot;
            stored_seq_q <= stored_seq_q + 1'b1;
            store_q <= STORE_IDLE;
          end
        end
        default: store_q <= STORE_IDLE;
      endcase
    end
  end

  assign store_pop = (store_q == STORE_JOB)
      && (!store_cmd.tile.last_of_job || (writes_done_i));

  dm_resolve_lines u_store_lines (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (store_start),
      .kind_i      (store_kind),
      .slots_i     (store_slots),
      .x_i         (store_x),
      .y_i         (store_y),
      .width_i     (store_w),
      .height_i    (store_h),
      .tile_i      (store_cmd.tile),
      .pass_i      (store_pass),
      .line_valid_o(line_valid_o),
      .line_ready_i(line_ready_i),
      .line_o      (line_o),
      .busy_o      (store_lines_busy)
  );

  assign stored_seq_o = stored_seq_q;
  assign lines_busy_o = store_lines_busy;
  assign pass_o = store_pass;
  assign busy_o = store_valid || (store_q != STORE_IDLE);

endmodule
