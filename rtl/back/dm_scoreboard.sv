// Ordering scoreboard: sequence tags, holding slots for shaded beats, and in-order retire per
// quad location.
//
// The depth unit takes a tag and reserves holding slots when it admits a group, and reports the
// group at issue. Shaded beats come back in any order and are parked in a 1R1W holding RAM. A
// group whose beats are all back and that is the oldest at each of its quad locations is picked
// by a round-robin arbiter and sent out as one retire beat per target. A group issued into a
// block that is not yet ready for its tile is held from retire until the resolve unit reports the
// block ready and the slot's last loaded tile is the group's own, which generation bits tell.
// Otherwise retire depends on nothing but retire_ready_i, so late groups always drain even when
// every tag is taken.

`include "dm_assert.svh"

module dm_scoreboard
  import dm_tbr_pkg::*;
#(
    // Sizes below the package values are for proofs only
    parameter int unsigned TAGS = NUM_TAGS,
    parameter int unsigned SLOTS = HOLD_SLOTS,
    parameter int unsigned BLOCK_W = BLOCK_IN_TILE_W
) (
    input logic clk_i,
    input logic rst_ni,

    // Tags and holding slots
    output logic                       tag_avail_o,
    output logic      [     TAG_W-1:0] tag_o,
    output logic      [ HOLD_SLOT_W:0] slots_free_o,
    input  logic                       tag_take_i,
    input  logic      [TARGET_IDX_W:0] tag_take_targets_i,
    input  logic                       tag_free_valid_i,
    input  tag_free_t                  tag_free_i,

    // Issue from the depth unit
    input logic   issue_valid_i,
    input group_t issue_i,

    // Shaded returns
    input  logic    ret_valid_i,
    output logic    ret_ready_o,
    input  shaded_t ret_i,

    // Retired beats
    output logic    retire_valid_o,
    input  logic    retire_ready_i,
    output retire_t retire_o,

    // Blend commits and block state for resolve
    input  logic                                                          commit_valid_i,
    input  block_commit_t                                                 commit_i,
    output logic          [NUM_TILE_BUFFERS-1:0][BLOCKS_PER_TILE_MAX-1:0] block_busy_o,
    input  logic          [NUM_TILE_BUFFERS-1:0][BLOCKS_PER_TILE_MAX-1:0] block_ready_i,
    input  logic          [  NUM_TILE_SLOTS-1:0]                          slot_gen_i,
    output logic          [  NUM_TILE_SLOTS-1:0]                          tile_issued_o,
    input  logic          [  NUM_TILE_SLOTS-1:0]                          tile_issued_clear_i,

    // Status
    output logic             tag_error_valid_o,
    output logic [TAG_W-1:0] tag_error_o,
    output logic             group_issued_o,
    output logic             busy_o
);

  localparam int unsigned BlockCountWidth = 9;
  localparam int unsigned PickDepth = 4;
  localparam int unsigned ColorBits = PIXELS_PER_GROUP * COLOR_W;
  localparam int unsigned SlotLanes = MAX_TARGETS * HOLD_SLOT_W;

  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [HOLD_SLOT_W-1:0] slot_t;

  // -----------------------------------------------------------------------------------------
  // Issue stage
  // -----------------------------------------------------------------------------------------

  logic   iss_valid_q;
  group_t iss_q;
  logic   iss_group;
  logic   iss_marker;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iss_valid_q <= 1'b0;
    end else begin
      iss_valid_q <= issue_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_valid_i) begin
      iss_q <= issue_i;
    end
  end

  assign iss_marker = iss_valid_q && iss_q.tile_last;
  assign iss_group  = iss_valid_q && !iss_q.tile_last;

  // Block ready reports and the generation of each slot's last loaded tile, registered. A group's
  // generation counts the markers of its slot issued before it. A group issued into a block whose
  // report is low, or whose slot has not yet been loaded for the group's tile, is held.
  logic [NUM_TILE_BUFFERS-1:0][BLOCKS_PER_TILE_MAX-1:0] block_ready_q;
  logic [NUM_TILE_SLOTS-1:0] slot_gen_q;
  logic [NUM_TILE_SLOTS-1:0] issue_gen_q;
  logic iss_gen;
  logic iss_held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_ready_q <= '1;
      slot_gen_q    <= '1;
      issue_gen_q   <= '0;
    end else begin
      block_ready_q <= block_ready_i;
      slot_gen_q    <= slot_gen_i;
      if (iss_marker) issue_gen_q[iss_q.slot] <= !issue_gen_q[iss_q.slot];
    end
  end

  assign iss_gen  = issue_gen_q[iss_q.slot];
  assign iss_held = iss_group && !(block_ready_q[iss_q.slot[0]][iss_q.block_in_tile]
      && slot_gen_q[iss_q.slot] == iss_gen);

  // -----------------------------------------------------------------------------------------
  // Per-tag state
  // -----------------------------------------------------------------------------------------

  logic [TAGS-1:0] inflight_q;
  logic [TAGS-1:0] started_q;
  logic [TAGS-1:0] held_q;
  logic [TAGS-1:0] held_buffer_q;
  logic [BLOCK_IN_TILE_W-1:0] held_block_q[TAGS];
  logic [SLOT_W-1:0] held_slot_q[TAGS];
  logic [TAGS-1:0] held_gen_q;
  logic [TAGS-1:0] unheld;
  logic [TARGET_IDX_W:0] targets_q[TAGS];
  logic [MAX_TARGETS-1:0] returned_q[TAGS];
  logic [TAGS-1:0] waiting;
  logic [TAGS-1:0] complete;
  logic [TAGS-1:0] ready;

  function automatic logic [MAX_TARGETS-1:0] target_mask(logic [TARGET_IDX_W:0] targets);
    logic [MAX_TARGETS-1:0] mask;
    for (int unsigned i = 0; i < MAX_TARGETS; i++) begin
      mask[i] = (TARGET_IDX_W + 1)'(i) < targets;
    end
    return mask;
  endfunction

  for (genvar t = 0; t < TAGS; t++) begin : gen_ready
    assign complete[t] = (returned_q[t] == target_mask(targets_q[t]));
    assign unheld[t] = block_ready_q[held_buffer_q[t]][held_block_q[t]]
        && slot_gen_q[held_slot_q[t]] == held_gen_q[t];
    assign ready[t] = inflight_q[t] && !started_q[t] && !waiting[t] && !held_q[t] && complete[t];
  end

  // Held groups and the block they wait for
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      for (int unsigned t = 0; t < TAGS; t++) begin
        if (iss_group && iss_q.tag == TAG_W'(t)) begin
          held_q[t] <= iss_held;
        end else if (unheld[t]) begin
          held_q[t] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (iss_group) begin
      held_buffer_q[iss_q.tag] <= iss_q.slot[0];
      held_block_q[iss_q.tag]  <= iss_q.block_in_tile;
      held_slot_q[iss_q.tag]   <= iss_q.slot;
      held_gen_q[iss_q.tag]    <= iss_gen;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Free lists
  // -----------------------------------------------------------------------------------------

  logic  tag_list_avail;
  tag_t  tag_list_head;
  logic  tag_release;
  tag_t  tag_release_tag;
  logic  slot_pop;
  logic  slot_avail;
  slot_t slot_head;
  logic  slot_push;
  slot_t slot_push_slot;

  dm_scoreboard_freelist #(
      .N(TAGS)
  ) u_tag_list (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push0_i     (tag_release),
      .push0_data_i(tag_release_tag),
      .push1_i     (tag_free_valid_i),
      .push1_data_i(tag_free_i.tag),
      .pop_i       (tag_take_i),
      .avail_o     (tag_list_avail),
      .head_o      (tag_list_head)
  );

  dm_scoreboard_freelist #(
      .N(SLOTS)
  ) u_slot_list (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push0_i     (slot_push),
      .push0_data_i(slot_push_slot),
      .push1_i     (1'b0),
      .push1_data_i('0),
      .pop_i       (slot_pop),
      .avail_o     (slot_avail),
      .head_o      (slot_head)
  );

  assign tag_avail_o = tag_list_avail;
  assign tag_o       = tag_list_head;

  // Slot reservations
  logic [ HOLD_SLOT_W:0] slots_free_q;
  logic [TARGET_IDX_W:0] release_targets;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slots_free_q <= (HOLD_SLOT_W + 1)'(SLOTS);
    end else begin
      slots_free_q <= slots_free_q
          - (tag_take_i ? (HOLD_SLOT_W + 1)'(tag_take_targets_i) : '0)
          + (tag_free_valid_i ? (HOLD_SLOT_W + 1)'(tag_free_i.targets) : '0)
          + (tag_release ? (HOLD_SLOT_W + 1)'(release_targets) : '0);
    end
  end

  assign slots_free_o = slots_free_q;

  // -----------------------------------------------------------------------------------------
  // Returns
  // -----------------------------------------------------------------------------------------

  logic    ret_ready_q;
  logic    ret_valid_q;
  shaded_t ret_q;
  logic    ret_keep;
  logic    ret_first;
  logic    tag_error_valid_q;
  tag_t    tag_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_ready_q <= 1'b0;
      ret_valid_q <= 1'b0;
    end else begin
      ret_ready_q <= 1'b1;
      ret_valid_q <= ret_valid_i && ret_ready_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ret_valid_i && ret_ready_q) begin
      ret_q <= ret_i;
    end
  end

  assign ret_ready_o = ret_ready_q;
  assign ret_keep = ret_valid_q && inflight_q[ret_q.tag] && !started_q[ret_q.tag] &&
      ((TARGET_IDX_W + 1)'(ret_q.target) < targets_q[ret_q.tag]) &&
      !returned_q[ret_q.tag][ret_q.target];
  assign ret_first = (returned_q[ret_q.tag] == '0);
  assign slot_pop = ret_keep;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_error_valid_q <= 1'b0;
      tag_error_q       <= '0;
    end else begin
      tag_error_valid_q <= ret_valid_q && !ret_keep;
      if (ret_valid_q && !ret_keep) begin
        tag_error_q <= ret_q.tag;
      end
    end
  end

  assign tag_error_valid_o = tag_error_valid_q;
  assign tag_error_o       = tag_error_q;

  // -----------------------------------------------------------------------------------------
  // Order tables
  // -----------------------------------------------------------------------------------------

  logic pick_valid;
  logic [TAGS-1:0] grant;
  tag_t pick_tag;
  logic release_valid_q;
  tag_t release_tag_q;
  logic [QUADS_PER_GROUP-1:0] iss_quad_valid;
  logic [QUADS_PER_GROUP-1:0][1:0] iss_qx;
  logic [QUADS_PER_GROUP-1:0][1:0] iss_qy;

  for (genvar q = 0; q < QUADS_PER_GROUP; q++) begin : gen_iss_quads
    assign iss_quad_valid[q] = iss_q.quad[q].valid;
    assign iss_qx[q] = iss_q.quad[q].qx;
    assign iss_qy[q] = iss_q.quad[q].qy;
  end

  dm_scoreboard_order #(
      .TAGS   (TAGS),
      .BLOCK_W(BLOCK_W)
  ) u_order (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .issue_valid_i     (iss_group),
      .issue_tag_i       (iss_q.tag),
      .issue_buffer_i    (iss_q.slot[0]),
      .issue_block_i     (iss_q.block_in_tile),
      .issue_quad_valid_i(iss_quad_valid),
      .issue_qx_i        (iss_qx),
      .issue_qy_i        (iss_qy),
      .pick_valid_i      (pick_valid),
      .pick_grant_i      (grant),
      .release_valid_i   (release_valid_q),
      .release_tag_i     (release_tag_q),
      .waiting_o         (waiting)
  );

  // -----------------------------------------------------------------------------------------
  // Pick
  // -----------------------------------------------------------------------------------------

  logic pick_room;
  logic queue_valid;
  logic queue_ready;
  logic queue_in_ready;
  tag_t queue_tag;
  logic [$clog2(PickDepth + 1)-1:0] queue_count;

  assign pick_room = (32'(queue_count) + 32'(release_valid_q)) < PickDepth;

  dm_rr_arb #(
      .N(TAGS)
  ) u_pick_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (ready),
      .advance_i(pick_room),
      .gnt_o    (grant)
  );

  always_comb begin
    pick_tag = '0;
    for (int unsigned t = 0; t < TAGS; t++) begin
      if (grant[t]) begin
        pick_tag = pick_tag | TAG_W'(t);
      end
    end
  end

  assign pick_valid = pick_room && (|ready);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_q <= 1'b0;
      release_tag_q   <= '0;
    end else begin
      release_valid_q <= pick_valid;
      if (pick_valid) begin
        release_tag_q <= pick_tag;
      end
    end
  end

  dm_fifo #(
      .T    (tag_t),
      .DEPTH(PickDepth)
  ) u_pick_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (release_valid_q),
      .in_ready_o (queue_in_ready),
      .in_data_i  (release_tag_q),
      .out_valid_o(queue_valid),
      .out_ready_i(queue_ready),
      .out_data_o (queue_tag),
      .count_o    (queue_count)
  );

  // -----------------------------------------------------------------------------------------
  // Per-tag state updates
  // -----------------------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
      started_q  <= '0;
      for (int unsigned t = 0; t < TAGS; t++) begin
        returned_q[t] <= '0;
        targets_q[t]  <= '0;
      end
    end else begin
      if (tag_release) begin
        inflight_q[tag_release_tag] <= 1'b0;
        started_q[tag_release_tag]  <= 1'b0;
      end
      // Set from the one-hot grant rather than pick_tag, to keep the tag encoder and its
      // decoder off the arbiter's carry chain
      for (int unsigned t = 0; t < TAGS; t++) begin
        if (pick_room && grant[t]) begin
          started_q[t] <= 1'b1;
        end
      end
      if (ret_keep) begin
        returned_q[ret_q.tag][ret_q.target] <= 1'b1;
      end
      if (iss_group) begin
        inflight_q[iss_q.tag] <= 1'b1;
        started_q[iss_q.tag]  <= 1'b0;
        returned_q[iss_q.tag] <= '0;
        targets_q[iss_q.tag]  <= iss_q.targets;
      end
    end
  end

  // -----------------------------------------------------------------------------------------
  // RAMs: issued groups, holding slots, slot map, discard masks
  // -----------------------------------------------------------------------------------------

  logic                          advance;
  logic                          a_emit;
  logic   [       SlotLanes-1:0] slot_map_rd;
  group_t                        meta_rd;
  logic   [       ColorBits-1:0] hold_rd;
  logic   [PIXELS_PER_GROUP-1:0] discard_rd;
  logic                          b_valid_q;
  tag_t                          b_tag_q;
  logic   [    TARGET_IDX_W-1:0] b_target_q;
  logic                          b_first_q;
  logic                          b_last_q;
  logic   [      TARGET_IDX_W:0] b_targets_q;
  slot_t                         b_slot;
  logic                          c_valid_q;
  tag_t                          c_tag_q;
  logic   [    TARGET_IDX_W-1:0] c_target_q;
  logic                          c_first_q;
  logic                          c_last_q;
  logic   [      TARGET_IDX_W:0] c_targets_q;
  slot_t                         c_slot_q;
  logic   [     MAX_TARGETS-1:0] slot_map_lanes;

  dm_ram_1r1w #(
      .DEPTH(TAGS),
      .WIDTH($bits(group_t))
  ) u_meta_ram (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .wr_en_i     (iss_group),
      .wr_addr_i   (iss_q.tag),
      .wr_lane_en_i(1'b1),
      .wr_data_i   (iss_q),
      .rd_en_i     (advance && b_valid_q),
      .rd_addr_i   (b_tag_q),
      .rd_data_o   (meta_rd)
  );

  dm_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(ColorBits)
  ) u_hold_ram (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .wr_en_i     (ret_keep),
      .wr_addr_i   (slot_head),
      .wr_lane_en_i(1'b1),
      .wr_data_i   (ret_q.color),
      .rd_en_i     (advance && b_valid_q),
      .rd_addr_i   (b_slot),
      .rd_data_o   (hold_rd)
  );

  always_comb begin
    slot_map_lanes = '0;
    slot_map_lanes[ret_q.target] = 1'b1;
  end

  dm_ram_1r1w #(
      .DEPTH(TAGS),
      .WIDTH(SlotLanes),
      .LANE (HOLD_SLOT_W)
  ) u_slot_map_ram (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .wr_en_i     (ret_keep),
      .wr_addr_i   (ret_q.tag),
      .wr_lane_en_i(slot_map_lanes),
      .wr_data_i   ({MAX_TARGETS{slot_head}}),
      .rd_en_i     (advance && a_emit),
      .rd_addr_i   (queue_tag),
      .rd_data_o   (slot_map_rd)
  );

  dm_ram_1r1w #(
      .DEPTH(TAGS),
      .WIDTH(PIXELS_PER_GROUP)
  ) u_discard_ram (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .wr_en_i     (ret_keep && ret_first),
      .wr_addr_i   (ret_q.tag),
      .wr_lane_en_i(1'b1),
      .wr_data_i   (ret_q.discard),
      .rd_en_i     (advance && b_valid_q),
      .rd_addr_i   (b_tag_q),
      .rd_data_o   (discard_rd)
  );

  // -----------------------------------------------------------------------------------------
  // Retire beats: A (slot map read), B (holding and group read), C (output)
  // -----------------------------------------------------------------------------------------

  logic [TARGET_IDX_W-1:0] beat_q;
  logic [TARGET_IDX_W:0] a_targets;
  logic a_last;
  logic retire_hs;

  assign advance   = !c_valid_q || retire_ready_i;
  assign a_emit    = queue_valid;
  assign a_targets = targets_q[queue_tag];
  assign a_last    = ((TARGET_IDX_W + 1)'(beat_q) + 1'b1) == a_targets;
  // An empty queue's head tag is unwritten, so its ready must not read the target count
  assign queue_ready = advance && (a_last || !queue_valid);
  assign b_slot    = slot_map_rd[b_target_q*HOLD_SLOT_W+:HOLD_SLOT_W];
  assign retire_hs = c_valid_q && retire_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q    <= '0;
      b_valid_q <= 1'b0;
      c_valid_q <= 1'b0;
    end else if (advance) begin
      if (a_emit) begin
        beat_q <= a_last ? '0 : beat_q + 1'b1;
      end
      b_valid_q <= a_emit;
      c_valid_q <= b_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      b_tag_q     <= queue_tag;
      b_target_q  <= beat_q;
      b_first_q   <= (beat_q == '0);
      b_last_q    <= a_last;
      b_targets_q <= a_targets;
      c_tag_q     <= b_tag_q;
      c_target_q  <= b_target_q;
      c_first_q   <= b_first_q;
      c_last_q    <= b_last_q;
      c_targets_q <= b_targets_q;
      c_slot_q    <= b_slot;
    end
  end

  assign retire_valid_o   = c_valid_q;
  assign retire_o.group   = meta_rd;
  assign retire_o.target  = c_target_q;
  assign retire_o.first   = c_first_q;
  assign retire_o.last    = c_last_q;
  assign retire_o.color   = hold_rd;
  assign retire_o.discard = discard_rd;

  // Hand-over frees the slot, and the last beat frees the tag and the reservation
  assign slot_push        = retire_hs;
  assign slot_push_slot   = c_slot_q;
  assign tag_release      = retire_hs && c_last_q;
  assign tag_release_tag  = c_tag_q;
  assign release_targets  = c_targets_q;

  // -----------------------------------------------------------------------------------------
  // Block counts and tile state
  // -----------------------------------------------------------------------------------------

  // Held groups are counted per block and generation, those of the tile that owns the slot apart
  // from those of a tile that started ahead of it. Every held group of one generation in a block
  // is released together, so its count clears at once. The block's slot is that of its last
  // group, because held groups of two slots never share a block.
  logic [BlockCountWidth-1:0] block_count_q[NUM_TILE_BUFFERS][BLOCKS_PER_TILE_MAX];
  logic [BlockCountWidth-1:0] block_held_q[NUM_TILE_BUFFERS][BLOCKS_PER_TILE_MAX][2];
  logic [SLOT_W-1:0] block_slot_q[NUM_TILE_BUFFERS][BLOCKS_PER_TILE_MAX];
  logic [NUM_TILE_BUFFERS-1:0][BLOCKS_PER_TILE_MAX-1:0] block_busy_q;
  logic [1:0] markers_q[NUM_TILE_SLOTS];
  logic group_issued_q;
  logic busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned b = 0; b < NUM_TILE_BUFFERS; b++) begin
        for (int unsigned k = 0; k < BLOCKS_PER_TILE_MAX; k++) begin
          block_count_q[b][k]   <= '0;
          block_held_q[b][k][0] <= '0;
          block_held_q[b][k][1] <= '0;
          block_slot_q[b][k]    <= SLOT_W'(b);
        end
      end
      for (int unsigned s = 0; s < NUM_TILE_SLOTS; s++) begin
        markers_q[s] <= '0;
      end
      block_busy_q   <= '0;
      group_issued_q <= 1'b0;
      busy_q         <= 1'b0;
    end else begin
      for (int unsigned b = 0; b < NUM_TILE_BUFFERS; b++) begin
        for (int unsigned k = 0; k < BLOCKS_PER_TILE_MAX; k++) begin
          logic inc;
          logic dec;
          logic [SLOT_W-1:0] slot;
          logic [BlockCountWidth-1:0] next;
          logic [BlockCountWidth-1:0] held_next[2];
          logic [BlockCountWidth-1:0] held_seen;
          inc  = iss_group && (iss_q.slot[0] == 1'(b)) &&
                 (iss_q.block_in_tile == BLOCK_IN_TILE_W'(k));
          dec  = commit_valid_i && (commit_i.buffer == 1'(b)) &&
                 (commit_i.block_in_tile == BLOCK_IN_TILE_W'(k));
          slot = inc ? iss_q.slot : block_slot_q[b][k];
          next = block_count_q[b][k] + BlockCountWidth'(inc) - BlockCountWidth'(dec);
          held_seen = '0;
          for (int unsigned g = 0; g < 2; g++) begin
            held_next[g] = (block_ready_q[b][k] && slot_gen_q[slot] == 1'(g)) ? '0
                : block_held_q[b][k][g] + BlockCountWidth'(inc && iss_held && iss_gen == 1'(g));
            // The store of the tile before must not wait for held groups of a generation that
            // the block is not ready for. The current report is used, so that the groups count
            // from the clock their block is ready.
            if (!(block_ready_i[b][k] && slot_gen_i[slot] == 1'(g))) begin
              held_seen = held_seen + held_next[g];
            end
            block_held_q[b][k][g] <= held_next[g];
          end
          block_count_q[b][k] <= next;
          block_slot_q[b][k]  <= slot;
          block_busy_q[b][k]  <= (next != held_seen);
        end
      end

      // Issued markers per slot. The marker of a tile that started ahead may be issued before
      // resolve takes its previous tile's marker off at the hand-over, so two may be counted.
      for (int unsigned s = 0; s < NUM_TILE_SLOTS; s++) begin
        markers_q[s] <= markers_q[s] + 2'(iss_marker && (iss_q.slot == SLOT_W'(s)))
            - 2'(tile_issued_clear_i[s]);
      end
      group_issued_q <= iss_group;
      busy_q         <= (|inflight_q) || iss_valid_q || issue_valid_i;
    end
  end

  // A slot's oldest counted marker is reported only once the registered generation is that of its
  // tile. A tile that started ahead can have its marker issued before its load pulse, and its
  // hand-over must not come before its held groups can be released, which needs that generation.
  for (genvar s = 0; s < NUM_TILE_SLOTS; s++) begin : gen_tile_issued
    assign tile_issued_o[s] = (markers_q[s] != '0)
        && (slot_gen_q[s] == (issue_gen_q[s] ^ markers_q[s][0]));
  end

  assign block_busy_o   = block_busy_q;
  assign group_issued_o = group_issued_q;
  assign busy_o         = busy_q;

  // -----------------------------------------------------------------------------------------
  // Checks
  // -----------------------------------------------------------------------------------------

  `DM_ASSERT_NEVER(a_take_without_tag, tag_take_i && !tag_avail_o)
  `DM_ASSERT_NEVER(a_take_over_slots,
                   tag_take_i && ((HOLD_SLOT_W + 1)'(tag_take_targets_i) > slots_free_q))
  `DM_ASSERT_NEVER(a_issue_twice, iss_group && inflight_q[iss_q.tag])
  `DM_ASSERT_NEVER(a_issue_no_target, iss_group && (iss_q.targets == '0))
  `DM_ASSERT_NEVER(a_slot_underflow, slot_pop && !slot_avail)
  `DM_ASSERT(a_slots_bounded, slots_free_q <= (HOLD_SLOT_W + 1)'(SLOTS))
  `DM_ASSERT_IMPL(a_retire_in_flight, c_valid_q, inflight_q[c_tag_q] && started_q[c_tag_q])
  `DM_ASSERT_NEVER(a_pick_overflow, release_valid_q && !queue_in_ready)
  `DM_ASSERT_NEVER(a_issue_after_fall, iss_group && !iss_held
                   && !(block_ready_i[iss_q.slot[0]][iss_q.block_in_tile]
                        && slot_gen_i[iss_q.slot] == iss_gen))
  for (genvar s = 0; s < NUM_TILE_SLOTS; s++) begin : gen_marker_checks
    `DM_ASSERT_NEVER(a_marker_overflow, iss_marker && (iss_q.slot == SLOT_W'(s))
                     && (markers_q[s] == 2'd2) && !tile_issued_clear_i[s])
    `DM_ASSERT_NEVER(a_marker_underflow, tile_issued_clear_i[s] && (markers_q[s] == '0))
  end
  `DM_COVER(c_two_markers, markers_q[0] == 2'd2)
  `DM_COVER(c_group_held, iss_held)
  `DM_COVER(c_group_released, |(held_q & unheld))
  `DM_ASSERT_STABLE_HS(a_retire_stable, retire_valid_o, retire_ready_i, retire_o)
  `DM_ASSERT_KNOWN(a_ctrl_known, {tag_take_i, tag_free_valid_i, issue_valid_i, ret_valid_i,
                                  retire_ready_i, commit_valid_i, tile_issued_clear_i})
  for (genvar b = 0; b < NUM_TILE_BUFFERS; b++) begin : gen_block_checks
    for (genvar k = 0; k < BLOCKS_PER_TILE_MAX; k++) begin : gen_block
      `DM_ASSERT_NEVER(a_block_underflow,
                       commit_valid_i && (commit_i.buffer == 1'(b)) &&
                       (commit_i.block_in_tile == BLOCK_IN_TILE_W'(k)) &&
                       (block_count_q[b][k] == '0) &&
                       !(iss_group && (iss_q.slot[0] == 1'(b)) &&
                         (iss_q.block_in_tile == BLOCK_IN_TILE_W'(k))))
      `DM_ASSERT(a_held_counted, 32'(block_held_q[b][k][0]) + 32'(block_held_q[b][k][1])
                                 <= 32'(block_count_q[b][k]))
    end
  end

endmodule
