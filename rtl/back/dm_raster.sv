// Rasterizer: primitives of a tile in, groups of up to four covered quads of one 8x8 block out.
//
// Primitives go through setup and the block walk, every block is tested at all samples in one
// pass of the coverage pipeline, and the tested blocks queue in front of the group former, which
// sends one group per clock. The first block of a tile waits at the head of that queue for its
// tile slot's load pulse, or for the pulse of the slot's previous tile when that tile started in
// the same layout, so a tile may start one tile ahead of its slot's hand-over.

`include "dm_assert.svh"

module dm_raster
  import dm_tbr_pkg::*;
  import dm_raster_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic     prim_valid_i,
    output logic     prim_ready_o,
    input  bk_prim_t prim_i,

    input logic [NUM_TILE_SLOTS-1:0] tile_loaded_i,

    output logic   grp_valid_o,
    input  logic   grp_ready_i,
    output group_t grp_o,

    output logic busy_o
);

  localparam int unsigned BlockDepth = 16;
  localparam int unsigned PrimDepth = 16;
  localparam int unsigned LoadCountW = 3;

  // Input register
  logic     in_valid;
  logic     in_ready;
  bk_prim_t in_token;

  dm_skid #(
      .T(bk_prim_t)
  ) u_in_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (prim_valid_i),
      .in_ready_o (prim_ready_o),
      .in_data_i  (prim_i),
      .out_valid_o(in_valid),
      .out_ready_i(in_ready),
      .out_data_o (in_token)
  );

  // Tile starts carry nothing the walk needs, so they are dropped here
  logic is_begin;
  logic walk_ready;

  assign is_begin = (in_token.kind == BK_TILE_BEGIN);
  assign in_ready = is_begin || walk_ready;

  // Setup and walk
  logic credit;
  logic blk_valid;
  raster_block_t blk;
  logic prim_push;
  logic prim_room;
  raster_prim_t prim_fields;
  logic walk_busy;

  dm_raster_walk u_walk (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (in_valid && !is_begin),
      .in_ready_o  (walk_ready),
      .in_i        (in_token),
      .credit_i    (credit),
      .blk_valid_o (blk_valid),
      .blk_o       (blk),
      .prim_valid_o(prim_push),
      .prim_ready_i(prim_room),
      .prim_o      (prim_fields),
      .busy_o      (walk_busy)
  );

  // Coverage
  logic cov_valid;
  raster_cov_t cov;
  logic [2:0] cov_inflight;
  logic cov_keep;

  dm_raster_cover u_cover (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .blk_valid_i(blk_valid),
      .blk_i      (blk),
      .out_valid_o(cov_valid),
      .out_o      (cov),
      .inflight_o (cov_inflight)
  );

  // Blocks without coverage are dropped unless they end a primitive
  assign cov_keep = cov_valid && (cov.marker || cov.last || (|cov.coverage));

  logic q_valid;
  logic q_ready;
  logic q_in_ready;
  raster_cov_t q_cov;
  logic [$clog2(BlockDepth+1)-1:0] q_count;

  dm_fifo_ram #(
      .T    (raster_cov_t),
      .DEPTH(BlockDepth)
  ) u_block_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (cov_keep),
      .in_ready_o (q_in_ready),
      .in_data_i  (cov),
      .out_valid_o(q_valid),
      .out_ready_i(q_ready),
      .out_data_o (q_cov),
      .count_o    (q_count)
  );

  assign credit = (32'(q_count) + 32'(cov_inflight)) < BlockDepth;

  // Tile starts at the queue head wait for their slot's load pulse. A tile starts with its
  // first queued block and ends with its marker, which is the first block of a tile without
  // groups. The count per slot is pulses less tile starts, so it is -1 while a tile runs ahead of
  // its pulse. A tile may run ahead only behind a tile of its slot that started in the same
  // layout run, because only then do the two cover the same blocks and a generation bit tells
  // them apart downstream.
  logic signed [LoadCountW-1:0] loaded_q[NUM_TILE_SLOTS];
  slot_layout_t run_layout_q;
  logic [NUM_TILE_SLOTS-1:0] run_slots_q;
  logic tile_open_q;
  logic head_same_run;
  logic head_loaded;
  logic head_ahead;
  logic head_valid;
  logic head_take;
  logic begin_take;

  assign head_same_run = (q_cov.tile.layout == run_layout_q) && run_slots_q[q_cov.tile.slot];
  assign head_loaded = (loaded_q[q_cov.tile.slot] > 0);
  assign head_ahead = (loaded_q[q_cov.tile.slot] == 0) && head_same_run;
  assign head_valid = q_valid && (tile_open_q || head_loaded || head_ahead);
  assign head_take = head_valid && q_ready;
  assign begin_take = head_take && !tile_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tile_open_q  <= 1'b0;
      run_layout_q <= '0;
      run_slots_q  <= '0;
      for (int s = 0; s < NUM_TILE_SLOTS; s++) begin
        loaded_q[s] <= '0;
      end
    end else begin
      if (head_take) begin
        tile_open_q <= !q_cov.marker;
      end

      // Layout run
      if (begin_take) begin
        if (q_cov.tile.layout != run_layout_q) begin
          run_layout_q <= q_cov.tile.layout;
          run_slots_q  <= NUM_TILE_SLOTS'(1) << q_cov.tile.slot;
        end else begin
          run_slots_q[q_cov.tile.slot] <= 1'b1;
        end
      end

      for (int s = 0; s < NUM_TILE_SLOTS; s++) begin
        loaded_q[s] <= loaded_q[s] + LoadCountW'(tile_loaded_i[s]) -
            LoadCountW'(begin_take && (q_cov.tile.slot == SLOT_W'(s)));
      end
    end
  end

  logic p_valid;
  logic p_ready;
  raster_prim_t p_fields;
  logic [$clog2(PrimDepth+1)-1:0] p_count;

  dm_fifo_ram #(
      .T    (raster_prim_t),
      .DEPTH(PrimDepth)
  ) u_prim_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (prim_push),
      .in_ready_o (prim_room),
      .in_data_i  (prim_fields),
      .out_valid_o(p_valid),
      .out_ready_i(p_ready),
      .out_data_o (p_fields),
      .count_o    (p_count)
  );

  // Group forming and output register
  logic   form_valid;
  logic   form_ready;
  group_t form_group;

  dm_raster_group u_group (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cov_valid_i (head_valid),
      .cov_ready_o (q_ready),
      .cov_i       (q_cov),
      .prim_valid_i(p_valid),
      .prim_ready_o(p_ready),
      .prim_i      (p_fields),
      .out_valid_o (form_valid),
      .out_ready_i (form_ready),
      .out_o       (form_group)
  );

  dm_skid #(
      .T(group_t)
  ) u_out_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (form_valid),
      .in_ready_o (form_ready),
      .in_data_i  (form_group),
      .out_valid_o(grp_valid_o),
      .out_ready_i(grp_ready_i),
      .out_data_o (grp_o)
  );

  assign busy_o = in_valid || walk_busy || (cov_inflight != '0) || q_valid || p_valid ||
      grp_valid_o;

  // Checks
  `DM_ASSERT_NEVER(a_block_overflow, cov_keep && !q_in_ready)
  for (genvar s = 0; s < NUM_TILE_SLOTS; s++) begin : gen_load_checks
    `DM_ASSERT_NEVER(a_load_overflow, tile_loaded_i[s] && (loaded_q[s] == 3))
    `DM_ASSERT_NEVER(a_ahead_twice, loaded_q[s] < -1)
  end
  `DM_COVER(c_tile_ahead, begin_take && head_ahead)
  `DM_ASSERT_STABLE_HS(a_grp_stable, grp_valid_o, grp_ready_i, grp_o)
  `DM_ASSERT_KNOWN(a_ctrl_known, {prim_valid_i, grp_ready_i, tile_loaded_i})
  `DM_COVER(c_prim_fifo_deep, p_count > 8)

endmodule
