// Tile-slot word check, bound into dm_tbr: no two tiles in flight address one tile-buffer word
`include "dm_assert.svh"

// Each group that passes the block gate into the depth unit touches one depth word and up to
// eight colour words per quad. We record the slot that last touched every word, and a group of
// another slot may touch it only once that slot's tile has been freed. A hand-out forgets the
// words its slot's previous tile touched, so that a later layout can reuse them. Only the
// group's slot, block, quads and layer fields are read.
/* verilator lint_off UNUSEDSIGNAL */
module dm_slot_words_sva
  import dm_tbr_pkg::*;
(
    input logic                                                      clk_i,
    input logic                                                      rst_ni,
    input logic                                                      group_take_i,
    input group_t                                                    group_i,
    input logic      [NUM_TILE_SLOTS-1:0]                            tile_loaded_i,
    input logic      [NUM_TILE_SLOTS-1:0]                            slot_free_i
);

  localparam int unsigned ColorWords = 1 << TB_COLOR_ADDR_W;
  localparam int unsigned DepthWords = 1 << TB_DEPTH_ADDR_W;
  localparam int unsigned MaxLayers = 8;

  logic [NUM_TILE_SLOTS-1:0] live_q;
  logic [NUM_TILE_BUFFERS-1:0][TB_BANKS-1:0][ColorWords-1:0] color_known_q;
  logic [NUM_TILE_BUFFERS-1:0][TB_BANKS-1:0][ColorWords-1:0][SLOT_W-1:0] color_owner_q;
  logic [NUM_TILE_BUFFERS-1:0][TB_BANKS-1:0][DepthWords-1:0] depth_known_q;
  logic [NUM_TILE_BUFFERS-1:0][TB_BANKS-1:0][DepthWords-1:0][SLOT_W-1:0] depth_owner_q;
  logic clash_q;

  function automatic logic [TB_COLOR_ADDR_W-1:0] color_word(logic [5:0] index, int unsigned layer);
    logic [3:0] l;
    l = 4'(layer);
    return {l[1:0], index[5] | l[2], index[4] | l[3], index[3:0]};
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
      color_known_q <= '0;
      depth_known_q <= '0;
      color_owner_q <= '0;
      depth_owner_q <= '0;
      clash_q <= 1'b0;
    end else begin
      clash_q <= 1'b0;

      // Hand-outs and frees
      for (int unsigned s = 0; s < NUM_TILE_SLOTS; s++) begin
        if (tile_loaded_i[s]) begin
          live_q[s] <= 1'b1;
          for (int unsigned k = 0; k < TB_BANKS; k++) begin
            for (int unsigned w = 0; w < ColorWords; w++) begin
              if (color_owner_q[s[0]][k][w] == SLOT_W'(s)) color_known_q[s[0]][k][w] <= 1'b0;
            end
            for (int unsigned w = 0; w < DepthWords; w++) begin
              if (depth_owner_q[s[0]][k][w] == SLOT_W'(s)) depth_known_q[s[0]][k][w] <= 1'b0;
            end
          end
        end else if (slot_free_i[s]) begin
          live_q[s] <= 1'b0;
        end
      end

      // Words of a group
      if (group_take_i && !group_i.tile_last) begin
        logic buffer;
        logic [3:0] layers;
        buffer = group_i.slot[0];
        layers = tile_layers(group_i.msaa4, group_i.targets, group_i.formats);
        for (int unsigned k = 0; k < TB_BANKS; k++) begin
          if (group_i.quad[k].valid) begin
            logic [5:0] index;
            logic [SLOT_W-1:0] owner;
            index = {group_i.block_in_tile, group_i.quad[k].qy[1], group_i.quad[k].qx[1]};
            owner = depth_owner_q[buffer][k][index];
            if (depth_known_q[buffer][k][index] && owner != group_i.slot && live_q[owner]) begin
              clash_q <= 1'b1;
            end
            depth_known_q[buffer][k][index] <= 1'b1;
            depth_owner_q[buffer][k][index] <= group_i.slot;
            for (int unsigned l = 0; l < MaxLayers; l++) begin
              if (l < 32'(layers)) begin
                logic [TB_COLOR_ADDR_W-1:0] word;
                word = color_word(index, l);
                owner = color_owner_q[buffer][k][word];
                if (color_known_q[buffer][k][word] && owner != group_i.slot && live_q[owner]) begin
                  clash_q <= 1'b1;
                end
                color_known_q[buffer][k][word] <= 1'b1;
                color_owner_q[buffer][k][word] <= group_i.slot;
              end
            end
          end
        end
      end
    end
  end

  `DM_ASSERT_NEVER(a_slot_words_disjoint, clash_q)

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind dm_tbr dm_slot_words_sva u_dm_slot_words_sva (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .group_take_i (raster_valid && raster_ready),
    .group_i      (raster_group),
    .tile_loaded_i(tile_loaded),
    .slot_free_i  (slot_free)
);
