// Rasterizer group forming.
//
// A tested block leaves as one group per clock until its covered quads are used up. Group k
// takes the k-th covered quad of each parity class, in row-major order inside the class, so
// its four slots always fall in different tile-buffer banks. A primitive's shared fields are
// popped after its last block, and a tile's marker leaves as a group with no quad.

`include "dm_assert.svh"

module dm_raster_group
  import dm_tbr_pkg::*;
  import dm_raster_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic        cov_valid_i,
    output logic        cov_ready_o,
    input  raster_cov_t cov_i,

    input  logic         prim_valid_i,
    output logic         prim_ready_o,
    input  raster_prim_t prim_i,

    output logic   out_valid_o,
    input  logic   out_ready_i,
    output group_t out_o
);

  logic [RAS_QUADS-1:0] remain_q;
  logic remain_loaded_q;
  logic [RAS_QUADS-1:0] covered;
  logic [RAS_QUADS-1:0] remain;
  logic [RAS_QUADS-1:0] picked;
  logic [QUADS_PER_GROUP-1:0] slot_valid;
  logic [QUADS_PER_GROUP-1:0][3:0] slot_quad;
  logic empty_block;
  logic emit;
  logic block_done;

  for (genvar q = 0; q < RAS_QUADS; q++) begin : gen_covered
    assign covered[q] = |cov_i.coverage[q];
  end

  assign remain = remain_loaded_q ? remain_q : covered;
  assign empty_block = !cov_i.marker && (remain == '0);

  // First remaining quad of each parity class
  always_comb begin
    picked = '0;
    slot_valid = '0;
    slot_quad = '0;
    for (int i = 0; i < QUADS_PER_GROUP; i++) begin
      for (int k = QUADS_PER_GROUP - 1; k >= 0; k--) begin
        logic [3:0] q;
        q = {1'(k >> 1), 1'(i >> 1), 1'(k), 1'(i)};
        if (remain[q]) begin
          slot_valid[i] = 1'b1;
          slot_quad[i]  = q;
        end
      end
      if (slot_valid[i]) begin
        picked[slot_quad[i]] = 1'b1;
      end
    end
  end

  assign emit = cov_valid_i && !empty_block && out_ready_i;
  assign block_done = cov_valid_i &&
      (empty_block || (emit && (cov_i.marker || ((remain & ~picked) == '0))));
  assign cov_ready_o = block_done;
  assign prim_ready_o = block_done && cov_i.last && !cov_i.marker;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remain_loaded_q <= 1'b0;
      remain_q        <= '0;
    end else if (block_done) begin
      remain_loaded_q <= 1'b0;
    end else if (emit) begin
      remain_loaded_q <= 1'b1;
      remain_q        <= remain & ~picked;
    end
  end

  // Group fields
  always_comb begin
    out_o = '0;
    out_o.slot = cov_i.tile.slot;
    out_o.msaa4 = cov_i.tile.msaa4;
    out_o.targets = cov_i.tile.targets;
    out_o.formats = cov_i.tile.formats;
    if (cov_i.marker) begin
      out_o.tile_last = 1'b1;
    end else begin
      out_o.block_x = cov_i.block_x;
      out_o.block_y = cov_i.block_y;
      out_o.block_in_tile = cov_i.block_in_tile;
      for (int i = 0; i < QUADS_PER_GROUP; i++) begin
        if (slot_valid[i]) begin
          out_o.quad[i].valid = 1'b1;
          out_o.quad[i].qx = slot_quad[i][1:0];
          out_o.quad[i].qy = slot_quad[i][3:2];
          out_o.quad[i].coverage = cov_i.coverage[slot_quad[i]];
        end
      end
      out_o.edge_at_block = cov_i.edge_at_block;
      out_o.edge_a = prim_i.edge_a;
      out_o.edge_b = prim_i.edge_b;
      out_o.plane = prim_i.plane;
      out_o.bary_scale = prim_i.bary_scale;
      out_o.index = prim_i.index;
      out_o.front_facing = prim_i.front_facing;
      out_o.state = prim_i.state;
    end
  end

  assign out_valid_o = cov_valid_i && !empty_block;

  // Checks
  `DM_ASSERT_IMPL(a_prim_present, cov_valid_i && !cov_i.marker, prim_valid_i)
  `DM_ASSERT_IMPL(a_marker_alone, cov_valid_i && cov_i.marker, !remain_loaded_q)
  `DM_ASSERT_IMPL(a_emit_slots, emit && !cov_i.marker, |slot_valid)
  `DM_ASSERT_KNOWN(a_ctrl_known, {cov_valid_i, prim_valid_i, out_ready_i})

  // Handshakes: both inputs are queue heads, and the output feeds a skid buffer
  `DM_ASSERT_STABLE_HS(a_cov_stable, cov_valid_i, cov_ready_o, cov_i)
  `DM_ASSERT_STABLE_HS(a_prim_stable, prim_valid_i, prim_ready_o, prim_i)
  `DM_ASSERT_STABLE_HS(a_out_stable, out_valid_o, out_ready_i, out_o)

  // Quad picking
  `DM_ASSERT_IMPL(a_picked_remaining, cov_valid_i, (picked & ~remain) == '0)
  `DM_ASSERT_IMPL(a_remain_left, remain_loaded_q, remain_q != '0)
  for (genvar i = 0; i < QUADS_PER_GROUP; i++) begin : gen_slot_checks
    `DM_ASSERT_IMPL(a_slot_class, slot_valid[i], {slot_quad[i][2], slot_quad[i][0]} == 2'(i))
  end

endmodule
