// Hierarchical Z: a conservative depth range per 8x8 block of each tile buffer, used to drop
// early groups that cannot pass the depth test before they read the buffer.
//
// The range of a block is known once every one of its 16 quad words has been seen written; it
// is then the union of the depth of every word written since the tile started. Written words
// are reduced over a few stages after the write, so a block with a depth writer between the
// check and the end of that reduction is never rejected. A block's range is dropped when the
// tile buffer clears the block for its next tile, at the slot's clear for the blocks cleared at
// once and at a later mark for the others. A block is cleared only after the old tile's groups
// in it have drained and it has been read out, so no old write lands after the reset, while the
// old tile may still write the blocks that the new tile has not reached.

`include "dm_assert.svh"

module dm_depth_hiz
  import dm_tbr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Check, in the cycle an item enters the read-modify-write
    input  logic                                                               check_valid_i,
    input  logic                                                               check_early_i,
    input  logic                                                               check_rmw_i,
    input  logic                                                               check_buffer_i,
    input  logic      [BLOCK_IN_TILE_W-1:0]                                    check_block_i,
    input  logic      [QUADS_PER_GROUP-1:0][SAMPLES_PER_QUAD-1:0]              check_coverage_i,
    input  logic      [QUADS_PER_GROUP-1:0][SAMPLES_PER_QUAD-1:0][DEPTH_W-1:0] check_depth_i,
    input  be_state_t                                                          check_state_i,
    output logic                                                               reject_o,
    output logic                                                               writer_o,

    // Depth words written, with the item that wrote them
    input logic                             write_done_i,
    input logic                             write_writer_i,
    input logic                             write_buffer_i,
    input logic       [BLOCK_IN_TILE_W-1:0] write_block_i,
    input logic                             write_msaa4_i,
    input logic       [       TB_BANKS-1:0] write_valid_i,
    input tb_wr_req_t [       TB_BANKS-1:0] write_i,

    // Blocks cleared for their next tile
    input logic                                   clear_set_valid_i,
    input logic         [             SLOT_W-1:0] clear_set_slot_i,
    input slot_layout_t                           clear_set_layout_i,
    input logic         [BLOCKS_PER_TILE_MAX-1:0] clear_set_later_i,
    input logic                                   clear_mark_valid_i,
    input logic         [             SLOT_W-1:0] clear_mark_slot_i,
    input logic         [BLOCKS_PER_TILE_MAX-1:0] clear_mark_blocks_i
);

  localparam int unsigned Blocks = BLOCKS_PER_TILE_MAX;
  localparam int unsigned QuadsPerBlock = 16;
  localparam int unsigned PendingW = 5;
  localparam int unsigned Partial = 4;

  typedef logic [DEPTH_W-1:0] depth_t;

  // Block state
  logic [NUM_TILE_BUFFERS-1:0][Blocks-1:0][QuadsPerBlock-1:0] seen_q;
  logic [NUM_TILE_BUFFERS-1:0][Blocks-1:0] ranged_q;
  depth_t [NUM_TILE_BUFFERS-1:0][Blocks-1:0] low_q;
  depth_t [NUM_TILE_BUFFERS-1:0][Blocks-1:0] high_q;
  logic [NUM_TILE_BUFFERS-1:0][Blocks-1:0][PendingW-1:0] pending_q;
  logic [NUM_TILE_BUFFERS-1:0][Blocks-1:0] cleared;
  logic [NUM_TILE_BUFFERS-1:0][Blocks-1:0] cleared_q;

  // Check
  logic stencil_writes;
  logic known;
  depth_t low;
  depth_t high;
  logic [QUADS_PER_GROUP-1:0][SAMPLES_PER_QUAD-1:0] may_pass;
  logic covered;

  // Only the two operations that act on failing samples matter here
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic keeps(stencil_face_t face);
    return face.fail_op == SOP_KEEP && face.zfail_op == SOP_KEEP;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign stencil_writes = check_state_i.stencil_enable && !(keeps(
      check_state_i.stencil_front
  ) && keeps(
      check_state_i.stencil_back
  ));
  assign known = (&seen_q[check_buffer_i][check_block_i])
      && (pending_q[check_buffer_i][check_block_i] == '0);
  assign low = low_q[check_buffer_i][check_block_i];
  assign high = high_q[check_buffer_i][check_block_i];
  assign covered = |check_coverage_i;

  always_comb begin
    for (int unsigned k = 0; k < QUADS_PER_GROUP; k++) begin
      for (int unsigned l = 0; l < SAMPLES_PER_QUAD; l++) begin
        depth_t z;
        z = check_depth_i[k][l];
        unique case (check_state_i.depth_func)
          CMP_NEVER:    may_pass[k][l] = 1'b0;
          CMP_LESS:     may_pass[k][l] = z < high;
          CMP_EQUAL:    may_pass[k][l] = z >= low && z <= high;
          CMP_LEQUAL:   may_pass[k][l] = z <= high;
          CMP_GREATER:  may_pass[k][l] = z > low;
          CMP_NOTEQUAL: may_pass[k][l] = z != low || low != high;
          CMP_GEQUAL:   may_pass[k][l] = z >= low;
          default:      may_pass[k][l] = 1'b1;
        endcase
      end
    end
  end

  assign reject_o = check_valid_i && check_early_i && check_state_i.depth_test && !stencil_writes
      && known && covered && !(|(check_coverage_i & may_pass));
  assign writer_o = check_valid_i && check_rmw_i && check_state_i.depth_test
      && check_state_i.depth_write && covered && !reject_o;

  // Reduction of written words: lanes to partial ranges, then per bank, then per group
  logic [2:0] obs_valid_q;
  logic [2:0] obs_writer_q;
  logic [2:0] obs_buffer_q;
  logic [2:0][BLOCK_IN_TILE_W-1:0] obs_block_q;
  logic [2:0][QuadsPerBlock-1:0] obs_seen_q;
  depth_t [TB_BANKS-1:0][Partial-1:0] part_low_q;
  depth_t [TB_BANKS-1:0][Partial-1:0] part_high_q;
  depth_t [TB_BANKS-1:0] bank_low_q;
  depth_t [TB_BANKS-1:0] bank_high_q;
  depth_t group_low_q;
  depth_t group_high_q;

  function automatic depth_t min2(depth_t a, depth_t b);
    return (a < b) ? a : b;
  endfunction

  function automatic depth_t max2(depth_t a, depth_t b);
    return (a > b) ? a : b;
  endfunction

  // Least and greatest of four from the six pairwise compares in parallel, so the select waits
  // for one compare and not for a tree of them. A tie goes to the lower index.
  function automatic depth_t min4(depth_t [3:0] v);
    logic [3:0] pick;
    depth_t result;
    pick = '1;
    for (int unsigned i = 0; i < 4; i++) begin
      for (int unsigned j = i + 1; j < 4; j++) begin
        if (v[j] < v[i]) pick[i] = 1'b0;
        else pick[j] = 1'b0;
      end
    end
    result = '0;
    for (int unsigned i = 0; i < 4; i++) begin
      result |= v[i] & {DEPTH_W{pick[i]}};
    end
    return result;
  endfunction

  function automatic depth_t max4(depth_t [3:0] v);
    logic [3:0] pick;
    depth_t result;
    pick = '1;
    for (int unsigned i = 0; i < 4; i++) begin
      for (int unsigned j = i + 1; j < 4; j++) begin
        if (v[j] > v[i]) pick[i] = 1'b0;
        else pick[j] = 1'b0;
      end
    end
    result = '0;
    for (int unsigned i = 0; i < 4; i++) begin
      result |= v[i] & {DEPTH_W{pick[i]}};
    end
    return result;
  endfunction

  // Unused lanes and banks count as an empty range
  logic [QuadsPerBlock-1:0] write_seen;
  depth_t [TB_BANKS-1:0][Partial-1:0] part_low;
  depth_t [TB_BANKS-1:0][Partial-1:0] part_high;

  always_comb begin
    write_seen = '0;
    for (int unsigned k = 0; k < TB_BANKS; k++) begin
      if (write_valid_i[k]) write_seen[{write_i[k].addr[1:0], 2'(k)}] = 1'b1;
      for (int unsigned p = 0; p < Partial; p++) begin
        depth_t [SAMPLES_PER_PIXEL-1:0] low_in;
        depth_t [SAMPLES_PER_PIXEL-1:0] high_in;
        for (int unsigned s = 0; s < SAMPLES_PER_PIXEL; s++) begin
          depth_t z;
          z = write_i[k].data[TB_LANE_W*(4*p+s)+:DEPTH_W];
          low_in[s] = '1;
          high_in[s] = '0;
          if (write_valid_i[k] && (write_msaa4_i || s == 0)) begin
            low_in[s]  = z;
            high_in[s] = z;
          end
        end
        part_low[k][p]  = min4(low_in);
        part_high[k][p] = max4(high_in);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      obs_valid_q <= '0;
    end else begin
      obs_valid_q <= {obs_valid_q[1:0], write_done_i};
    end
  end

  always_ff @(posedge clk_i) begin
    obs_writer_q <= {obs_writer_q[1:0], write_writer_i};
    obs_buffer_q <= {obs_buffer_q[1:0], write_buffer_i};
    obs_block_q  <= {obs_block_q[1:0], write_block_i};
    obs_seen_q   <= {obs_seen_q[1:0], write_seen};
    part_low_q   <= part_low;
    part_high_q  <= part_high;
    for (int unsigned k = 0; k < TB_BANKS; k++) begin
      bank_low_q[k]  <= min4(part_low_q[k]);
      bank_high_q[k] <= max4(part_high_q[k]);
    end
    group_low_q  <= min4(bank_low_q);
    group_high_q <= max4(bank_high_q);
  end

  // Block state updates
  logic update;
  logic update_buffer;
  logic [BLOCK_IN_TILE_W-1:0] update_block;
  logic update_any;

  assign update = obs_valid_q[2];
  assign update_buffer = obs_buffer_q[2];
  assign update_block = obs_block_q[2];
  assign update_any = |obs_seen_q[2];

  // Cleared blocks, registered once. A group of the new tile reaches the check many clocks after
  // the rasterizer learns of the clear, so the extra clock costs nothing.
  always_comb begin
    cleared = '0;
    if (clear_set_valid_i) begin
      cleared[clear_set_slot_i[0]] =
          slot_blocks(clear_set_layout_i, clear_set_slot_i) & ~clear_set_later_i;
    end
    if (clear_mark_valid_i) begin
      cleared[clear_mark_slot_i[0]] = cleared[clear_mark_slot_i[0]] | clear_mark_blocks_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= '0;
      ranged_q <= '0;
      pending_q <= '0;
      cleared_q <= '0;
    end else begin
      cleared_q <= cleared;
      for (int unsigned b = 0; b < NUM_TILE_BUFFERS; b++) begin
        for (int unsigned n = 0; n < Blocks; n++) begin
          logic up;
          logic down;
          up = writer_o && check_buffer_i == 1'(b) && check_block_i == BLOCK_IN_TILE_W'(n);
          down = update && obs_writer_q[2] && update_buffer == 1'(b)
              && update_block == BLOCK_IN_TILE_W'(n);
          if (up && !down) pending_q[b][n] <= pending_q[b][n] + 1'b1;
          else if (down && !up) pending_q[b][n] <= pending_q[b][n] - 1'b1;
          if (cleared_q[b][n]) begin
            seen_q[b][n]   <= '0;
            ranged_q[b][n] <= 1'b0;
          end else if (update && update_any && update_buffer == 1'(b)
                       && update_block == BLOCK_IN_TILE_W'(n)) begin
            seen_q[b][n]   <= seen_q[b][n] | obs_seen_q[2];
            ranged_q[b][n] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (update && update_any) begin
      if (ranged_q[update_buffer][update_block]) begin
        low_q[update_buffer][update_block] <= min2(low_q[update_buffer][update_block], group_low_q);
        high_q[update_buffer][update_block] <= max2(
            high_q[update_buffer][update_block], group_high_q
        );
      end else begin
        low_q[update_buffer][update_block]  <= group_low_q;
        high_q[update_buffer][update_block] <= group_high_q;
      end
    end
  end

  // Only the depth and stencil fields of the state, the word positions and a mark's buffer are
  // used
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{check_state_i, write_i, clear_mark_slot_i};
  /* verilator lint_on UNUSEDSIGNAL */

  // Checks
  `DM_ASSERT_KNOWN(a_check_known, check_valid_i)
  `DM_ASSERT_NEVER(a_pending_overflow, writer_o && pending_q[check_buffer_i][check_block_i] == '1)
  `DM_ASSERT_NEVER(a_pending_underflow,
                   update && obs_writer_q[2] && pending_q[update_buffer][update_block] == '0)
  `DM_ASSERT_NEVER(a_reject_late, reject_o && !check_early_i)
  `DM_ASSERT_IMPL(a_writer_tests, writer_o, check_rmw_i && check_state_i.depth_write)
  `DM_ASSERT_IMPL(a_range_ordered, check_valid_i && known, low <= high)
  for (genvar b = 0; b < NUM_TILE_BUFFERS; b++) begin : gen_clear_checks
    for (genvar n = 0; n < Blocks; n++) begin : gen_block
      `DM_ASSERT_IMPL(a_clear_drained, cleared_q[b][n], pending_q[b][n] == '0)
      `DM_ASSERT_NEVER(a_clear_and_write,
                       cleared_q[b][n] && update && update_any
                       && update_buffer == 1'(b) && update_block == BLOCK_IN_TILE_W'(n))
    end
  end

endmodule
