// Scoreboard properties on a shadow of every tag, for the proof and the simulator

module fv_scoreboard_check
  import dm_tbr_pkg::*;
#(
    parameter int unsigned TAGS = NUM_TAGS,
    parameter int unsigned SLOTS = HOLD_SLOTS,
    parameter int unsigned BLOCK_W = BLOCK_IN_TILE_W,
    // Ready cycles an eligible group may wait for its first beat
    parameter int unsigned WAIT_BOUND = (TAGS - 1) * MAX_TARGETS + 6
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                                          tag_avail_o,
    input logic          [                                   TAG_W-1:0] tag_o,
    input logic          [                             HOLD_SLOT_W:0] slots_free_o,
    input logic                                                          tag_take_i,
    input logic          [                            TARGET_IDX_W:0] tag_take_targets_i,
    input logic                                                          tag_free_valid_i,
    input tag_free_t                                                     tag_free_i,
    input logic                                                          issue_valid_i,
    input group_t                                                        issue_i,
    input logic                                                          ret_valid_i,
    input logic                                                          ret_ready_o,
    input shaded_t                                                       ret_i,
    input logic                                                          retire_valid_o,
    input logic                                                          retire_ready_i,
    input retire_t                                                       retire_o,
    input logic                                                          tag_error_valid_o,
    input logic          [                                   TAG_W-1:0] tag_error_o
);

  localparam int unsigned WaitWidth = $clog2(WAIT_BOUND + 2);
  localparam int unsigned CountWidth = HOLD_SLOT_W + 1;

  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [1:0] sample_t;

  // What a retired beat must show of its group
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [BLOCK_IN_TILE_W-1:0] block;
    logic [QUADS_PER_GROUP-1:0] valid;
    logic [QUADS_PER_GROUP-1:0][1:0] qx;
    logic [QUADS_PER_GROUP-1:0][1:0] qy;
    logic [TARGET_IDX_W:0] targets;
  } shape_t;

  function automatic shape_t shape_of(group_t group);
    shape_t shape;
    shape.slot    = group.slot;
    shape.block   = group.block_in_tile;
    shape.targets = group.targets;
    for (int unsigned q = 0; q < QUADS_PER_GROUP; q++) begin
      shape.valid[q] = group.quad[q].valid;
      shape.qx[q]    = group.quad[q].qx;
      shape.qy[q]    = group.quad[q].qy;
    end
    return shape;
  endfunction

  // Quad slot q only holds quads of parity class q, so a shared location is a shared slot
  function automatic logic shares(shape_t a, shape_t b);
    logic any;
    any = 1'b0;
    for (int unsigned q = 0; q < QUADS_PER_GROUP; q++) begin
      any = any | (a.valid[q] && b.valid[q] && (a.slot[0] == b.slot[0]) && (a.block == b.block) &&
                   (a.qx[q] == b.qx[q]) && (a.qy[q] == b.qy[q]));
    end
    return any;
  endfunction

  function automatic logic [MAX_TARGETS-1:0] target_mask(logic [TARGET_IDX_W:0] targets);
    logic [MAX_TARGETS-1:0] mask;
    for (int unsigned i = 0; i < MAX_TARGETS; i++) begin
      mask[i] = (TARGET_IDX_W + 1)'(i) < targets;
    end
    return mask;
  endfunction

  // Two bits stand for the colour word, which the holding RAM stores as one
  function automatic sample_t sample(logic [PIXELS_PER_GROUP-1:0][COLOR_W-1:0] color);
    return {color[PIXELS_PER_GROUP-1][COLOR_W-1], color[0][0]};
  endfunction

  // Shadow state
  logic    [          TAGS-1:0] owned_q;
  logic    [          TAGS-1:0] issued_q;
  logic    [TARGET_IDX_W:0]     reserved_q  [TAGS];
  shape_t                       shape_q     [TAGS];
  logic    [   MAX_TARGETS-1:0] returned_q  [TAGS];
  sample_t [   MAX_TARGETS-1:0] color_q     [TAGS];
  logic    [PIXELS_PER_GROUP-1:0] discard_q [TAGS];
  logic    [  TARGET_IDX_W-1:0] beats_q     [TAGS];
  logic    [          TAGS-1:0] blocker_q   [TAGS];
  logic    [          TAGS-1:0] behind_q;
  logic    [     WaitWidth-1:0] wait_q      [TAGS];
  logic                         open_q;
  tag_t                         open_tag_q;
  logic                         starved_q;
  logic    [               1:0] error_q;
  tag_t    [               1:0] error_tag_q;

  // Events of this cycle
  logic issue;
  logic ret;
  logic keep;
  logic handshake;
  logic retire_last;
  tag_t retire_tag;
  shape_t issue_shape;
  logic retire_in_range;
  logic ret_in_range;
  logic issue_in_range;
  logic free_in_range;
  logic take_in_range;

  assign issue = issue_valid_i && !issue_i.tile_last;
  assign ret = ret_valid_i && ret_ready_o;
  assign handshake = retire_valid_o && retire_ready_i;
  assign retire_last = handshake && retire_o.last;
  assign retire_tag = retire_o.group.tag;
  assign issue_shape = shape_of(issue_i);
  assign retire_in_range = 32'(retire_tag) < TAGS;
  assign ret_in_range = 32'(ret_i.tag) < TAGS;
  assign issue_in_range = 32'(issue_i.tag) < TAGS;
  assign free_in_range = 32'(tag_free_i.tag) < TAGS;
  assign take_in_range = 32'(tag_o) < TAGS;

  // Per-tag views, built by loops so that no index leaves the arrays
  logic [TAGS-1:0] is_take;
  logic [TAGS-1:0] is_free;
  logic [TAGS-1:0] is_issue;
  logic [TAGS-1:0] is_ret;
  logic [TAGS-1:0] is_retire;
  logic [TAGS-1:0] is_error;
  logic [TAGS-1:0] eligible;
  logic [TAGS-1:0] over_bound;
  logic [TAGS-1:0] complete;
  logic [TAGS-1:0] issue_blocked_by;
  logic [CountWidth+TAG_W-1:0] reserved_sum;

  // Selected by tag
  logic sel_owned_take;
  logic sel_owned_free;
  logic sel_issued_free;
  logic [TARGET_IDX_W:0] sel_reserved_free;
  logic sel_owned_issue;
  logic sel_issued_issue;
  logic [TARGET_IDX_W:0] sel_reserved_issue;
  logic sel_keep;
  logic sel_issued_retire;
  logic [TARGET_IDX_W:0] sel_reserved_retire;
  logic [TARGET_IDX_W-1:0] sel_beats_retire;
  logic sel_complete_retire;
  sample_t sel_color_retire;
  logic [PIXELS_PER_GROUP-1:0] sel_discard_retire;
  shape_t sel_shape_retire;
  logic [TAGS-1:0] sel_blocker_retire;
  logic sel_behind_retire;

  always_comb begin
    sel_owned_take      = 1'b0;
    sel_owned_free      = 1'b0;
    sel_issued_free     = 1'b0;
    sel_reserved_free   = '0;
    sel_owned_issue     = 1'b0;
    sel_issued_issue    = 1'b0;
    sel_reserved_issue  = '0;
    sel_keep            = 1'b0;
    sel_issued_retire   = 1'b0;
    sel_reserved_retire = '0;
    sel_beats_retire    = '0;
    sel_complete_retire = 1'b0;
    sel_color_retire    = '0;
    sel_discard_retire  = '0;
    sel_shape_retire    = '0;
    sel_blocker_retire  = '0;
    sel_behind_retire   = 1'b0;
    reserved_sum        = '0;
    for (int unsigned t = 0; t < TAGS; t++) begin
      complete[t] = returned_q[t] == target_mask(reserved_q[t]);
      is_take[t] = tag_take_i && (tag_o == TAG_W'(t));
      is_free[t] = tag_free_valid_i && (tag_free_i.tag == TAG_W'(t));
      is_issue[t] = issue && (issue_i.tag == TAG_W'(t));
      is_ret[t] = ret && (ret_i.tag == TAG_W'(t));
      is_retire[t] = handshake && (retire_tag == TAG_W'(t));
      if (owned_q[t]) begin
        reserved_sum = reserved_sum + (CountWidth + TAG_W)'(reserved_q[t]);
      end
      if (tag_o == TAG_W'(t)) begin
        sel_owned_take = owned_q[t];
      end
      if (tag_free_i.tag == TAG_W'(t)) begin
        sel_owned_free    = owned_q[t];
        sel_issued_free   = issued_q[t];
        sel_reserved_free = reserved_q[t];
      end
      if (issue_i.tag == TAG_W'(t)) begin
        sel_owned_issue    = owned_q[t];
        sel_issued_issue   = issued_q[t];
        sel_reserved_issue = reserved_q[t];
      end
      if (ret_i.tag == TAG_W'(t)) begin
        sel_keep = issued_q[t] && ((TARGET_IDX_W + 1)'(ret_i.target) < reserved_q[t]) &&
            !returned_q[t][ret_i.target];
      end
      if (retire_tag == TAG_W'(t)) begin
        sel_issued_retire   = issued_q[t];
        sel_reserved_retire = reserved_q[t];
        sel_beats_retire    = beats_q[t];
        sel_complete_retire = complete[t];
        sel_color_retire    = color_q[t][retire_o.target];
        sel_discard_retire  = discard_q[t];
        sel_shape_retire    = shape_q[t];
        sel_blocker_retire  = blocker_q[t];
        sel_behind_retire   = behind_q[t];
      end
      // Older groups that will still hold a location of the group issued now
      issue_blocked_by[t] = issued_q[t] && !(retire_last && is_retire[t]) &&
          shares(shape_q[t], issue_shape);
      eligible[t] = issued_q[t] && (beats_q[t] == '0) && complete[t] && (blocker_q[t] == '0);
      over_bound[t] = wait_q[t] > WaitWidth'(WAIT_BOUND);
    end
    is_error = '0;
    for (int unsigned t = 0; t < TAGS; t++) begin
      is_error[t] = error_q[1] && (error_tag_q[1] == TAG_W'(t));
    end
  end

  assign keep = ret && ret_in_range && sel_keep;

  // Shadow updates
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      owned_q     <= '0;
      issued_q    <= '0;
      behind_q    <= '0;
      open_q      <= 1'b0;
      open_tag_q  <= '0;
      starved_q   <= 1'b0;
      error_q     <= '0;
      error_tag_q <= '0;
      for (int unsigned t = 0; t < TAGS; t++) begin
        reserved_q[t] <= '0;
        shape_q[t]    <= '0;
        returned_q[t] <= '0;
        color_q[t]    <= '0;
        discard_q[t]  <= '0;
        beats_q[t]    <= '0;
        blocker_q[t]  <= '0;
        wait_q[t]     <= '0;
      end
    end else begin
      for (int unsigned t = 0; t < TAGS; t++) begin
        // Tags
        if (is_take[t]) begin
          owned_q[t]    <= 1'b1;
          reserved_q[t] <= tag_take_targets_i;
        end
        if (is_free[t] || (retire_last && is_retire[t])) begin
          owned_q[t] <= 1'b0;
        end

        // Groups
        if (is_issue[t]) begin
          issued_q[t]   <= 1'b1;
          shape_q[t]    <= issue_shape;
          returned_q[t] <= '0;
          beats_q[t]    <= '0;
          blocker_q[t]  <= issue_blocked_by;
          behind_q[t]   <= issue_blocked_by != '0;
        end else begin
          for (int unsigned a = 0; a < TAGS; a++) begin
            if (retire_last && is_retire[a]) begin
              blocker_q[t][a] <= 1'b0;
            end
          end
        end
        if (is_retire[t]) begin
          beats_q[t] <= retire_o.last ? '0 : beats_q[t] + 1'b1;
          if (retire_o.last) begin
            issued_q[t] <= 1'b0;
          end
        end

        // Returns
        if (keep && is_ret[t]) begin
          returned_q[t][ret_i.target] <= 1'b1;
          color_q[t][ret_i.target]    <= sample(ret_i.color);
          if (returned_q[t] == '0) begin
            discard_q[t] <= ret_i.discard;
          end
        end

        // Wait of an eligible group, counted in cycles that retire could move
        if (!eligible[t] || is_retire[t]) begin
          wait_q[t] <= '0;
        end else if (retire_ready_i && !over_bound[t]) begin
          wait_q[t] <= wait_q[t] + 1'b1;
        end
      end

      if (handshake) begin
        open_q     <= !retire_o.last;
        open_tag_q <= retire_tag;
      end
      starved_q      <= (owned_q != '1) && !tag_avail_o;
      error_q        <= {error_q[0], ret && !keep};
      error_tag_q[0] <= ret_i.tag;
      error_tag_q[1] <= error_tag_q[0];
    end
  end

  // -------------------------------------------------------------------------------------------
  // Depth unit and shader
  // -------------------------------------------------------------------------------------------

  m_take: assume property (@(posedge clk_i) !rst_ni || !tag_take_i || (tag_avail_o &&
      (tag_take_targets_i != '0) && (tag_take_targets_i <= (TARGET_IDX_W + 1)'(MAX_TARGETS)) &&
      ((HOLD_SLOT_W + 1)'(tag_take_targets_i) <= slots_free_o)));

  m_free: assume property (@(posedge clk_i) !rst_ni || !tag_free_valid_i || (free_in_range &&
      sel_owned_free && !sel_issued_free && (tag_free_i.targets == sel_reserved_free) &&
      !(issue && (issue_i.tag == tag_free_i.tag))));

  m_issue: assume property (@(posedge clk_i) !rst_ni || !issue || (issue_in_range &&
      sel_owned_issue && !sel_issued_issue && (issue_i.targets == sel_reserved_issue)));

  // Blocks beyond the proof's location tables, and quads outside their parity slot, never come
  m_issue_shape: assume property (@(posedge clk_i) !rst_ni || !issue ||
      (((BLOCK_IN_TILE_W)'(issue_i.block_in_tile) >> BLOCK_W) == '0 &&
       (issue_i.quad[0].qx[0] == 1'b0) && (issue_i.quad[0].qy[0] == 1'b0) &&
       (issue_i.quad[1].qx[0] == 1'b1) && (issue_i.quad[1].qy[0] == 1'b0) &&
       (issue_i.quad[2].qx[0] == 1'b0) && (issue_i.quad[2].qy[0] == 1'b1) &&
       (issue_i.quad[3].qx[0] == 1'b1) && (issue_i.quad[3].qy[0] == 1'b1)));

  m_ret_tag: assume property (@(posedge clk_i) !rst_ni || !ret_valid_i || ret_in_range);

  // -------------------------------------------------------------------------------------------
  // Tags, reservations and returns
  // -------------------------------------------------------------------------------------------

  a_take_free_tag: assert property (@(posedge clk_i) !rst_ni || !tag_take_i ||
      (take_in_range && !sel_owned_take));

  // A released tag may need one clock to reach the head of the free list
  a_tag_offered: assert property (@(posedge clk_i) !rst_ni ||
      !(starved_q && (owned_q != '1) && !tag_avail_o));

  a_slots_counted: assert property (@(posedge clk_i) !rst_ni ||
      ((CountWidth + TAG_W)'(slots_free_o) + reserved_sum == (CountWidth + TAG_W)'(SLOTS)));

  a_tag_error: assert property (@(posedge clk_i) !rst_ni ||
      ((tag_error_valid_o == error_q[1]) && (!error_q[1] || (tag_error_o == error_tag_q[1]))));

  // -------------------------------------------------------------------------------------------
  // Retire
  // -------------------------------------------------------------------------------------------

  a_retire_issued: assert property (@(posedge clk_i) !rst_ni || !handshake ||
      (retire_in_range && sel_issued_retire && sel_complete_retire));

  a_retire_beat: assert property (@(posedge clk_i) !rst_ni || !handshake ||
      ((retire_o.target == sel_beats_retire) && (retire_o.first == (sel_beats_retire == '0)) &&
       (retire_o.last == ((TARGET_IDX_W + 1)'(sel_beats_retire) + 1'b1 == sel_reserved_retire))));

  a_retire_back_to_back: assert property (@(posedge clk_i) !rst_ni || !handshake || !open_q ||
      (retire_tag == open_tag_q));

  a_retire_data: assert property (@(posedge clk_i) !rst_ni || !handshake ||
      ((sample(retire_o.color) == sel_color_retire) && (retire_o.discard == sel_discard_retire)));

  a_retire_group: assert property (@(posedge clk_i) !rst_ni || !handshake ||
      (shape_of(retire_o.group) == sel_shape_retire));

  a_retire_order: assert property (@(posedge clk_i) !rst_ni || !handshake ||
      (sel_blocker_retire == '0));

  for (genvar t = 0; t < TAGS; t++) begin : gen_wait
    a_wait_bounded: assert property (@(posedge clk_i) !rst_ni || !over_bound[t]);
  end

  // -------------------------------------------------------------------------------------------
  // Reach
  // -------------------------------------------------------------------------------------------

  c_retire_after_wait: cover property (@(posedge clk_i) rst_ni && retire_last && sel_behind_retire);
  c_issue_behind_two: cover property (@(posedge clk_i) rst_ni && issue &&
      ($countones(issue_blocked_by) >= 2));
  c_all_tags_taken: cover property (@(posedge clk_i) rst_ni && (owned_q == '1));
  c_slots_exhausted: cover property (@(posedge clk_i) rst_ni && (slots_free_o == '0));
  c_tag_error: cover property (@(posedge clk_i) rst_ni && tag_error_valid_o);

endmodule
