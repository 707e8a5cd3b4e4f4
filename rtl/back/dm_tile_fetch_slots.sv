// Record buffer slots of the tile fetcher: everything a slot holds besides its record data.
//
// Items take slots in list order at the allocation pointer, two for a homogeneous record and one
// for anything else. The state stage walks behind allocation and takes an item once its record
// beats are in, then annotates the item with its state line. The output stage walks behind the
// annotations. Three counts keep the pointers in that order.

`include "dm_assert.svh"

module dm_tile_fetch_slots
  import dm_tbr_pkg::*;
  import dm_tile_fetch_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                       alloc_i,
    input  logic                       alloc_ahead_i,
    input  logic      [   AHEAD_W-1:0] alloc_hole_i,
    input  logic      [   AHEAD_W-1:0] alloc_room_i,
    input  logic                       alloc_read_i,
    input  logic                       alloc_error_i,
    input  rec_meta_t                  alloc_meta_i,
    output logic                       alloc_room_o,
    output logic      [REC_SLOT_W-1:0] alloc_slot_o,
    output logic [$clog2(REC_SLOTS+1)-1:0] alloc_used_o,

    input  logic [AXI_PORTS-1:0]                 rsp_rec_i,
    input  logic [AXI_PORTS-1:0][REC_SLOT_W-1:0] rsp_slot_i,
    input  logic [AXI_PORTS-1:0][REC_SLOT_W-1:0] rsp_final_slot_i,
    input  logic [AXI_PORTS-1:0]                 rsp_last_i,
    input  logic [AXI_PORTS-1:0]                 rsp_error_i,
    input  logic [AXI_PORTS-1:0]                 side_wr_i,
    input  logic [AXI_PORTS-1:0][REC_SLOT_W-1:0] side_slot_i,
    output logic [AXI_PORTS-1:0]                 rsp_final_o,

    output logic                       state_valid_o,
    output rec_meta_t                  state_meta_o,
    output logic      [REC_SLOT_W-1:0] state_slot_o,
    output logic                       state_error_o,
    output logic                       state_side_lane_o,
    input  logic                       state_take_i,

    input logic                        ann_valid_i,
    input logic [      REC_SLOT_W-1:0] ann_slot_i,
    input logic                        ann_pair_i,
    input logic                        ann_ref_i,
    input logic                        ann_serr_i,
    input logic [STATE_LINE_IDX_W-1:0] ann_line_i,

    output logic                             head_valid_o,
    output rec_meta_t                        head_meta_o,
    output logic      [      REC_SLOT_W-1:0] head_slot_o,
    output logic                             head_error_o,
    output logic                             head_serr_o,
    output logic                             head_ref_o,
    output logic      [STATE_LINE_IDX_W-1:0] head_line_o,
    output logic                             head_rec_lane_o,
    input  logic                             head_take_i,

    output logic busy_o
);

  localparam int unsigned CountW = $clog2(REC_SLOTS + 1);

  typedef logic [REC_SLOT_W-1:0] slot_t;
  typedef logic [STATE_LINE_IDX_W-1:0] line_idx_t;

  function automatic slot_t slot_inc(slot_t s);
    return (s == slot_t'(REC_SLOTS - 1)) ? '0 : s + 1'b1;
  endfunction

  function automatic logic slot_complete(input logic b0, input logic b1, input logic nr);
    return (b0 && b1) || nr;
  endfunction

  rec_meta_t                 meta_q        [REC_SLOTS];
  logic      [REC_SLOTS-1:0] beat0_q;
  logic      [REC_SLOTS-1:0] beat1_q;
  logic      [REC_SLOTS-1:0] noread_q;
  logic      [REC_SLOTS-1:0] err_q;
  logic      [REC_SLOTS-1:0] rec_lane_q;
  logic      [REC_SLOTS-1:0] side_lane_q;
  line_idx_t                 ann_line_q    [REC_SLOTS];
  logic      [REC_SLOTS-1:0] ann_ref_q;
  logic      [REC_SLOTS-1:0] ann_serr_q;
  slot_t                     alloc_ptr_q;
  slot_t                     state_ptr_q;
  slot_t                     out_ptr_q;
  logic      [   CountW-1:0] alloc_count_q;
  logic      [   CountW-1:0] alloc_added_q;
  logic      [   CountW-1:0] alloc_count;
  logic      [   CountW-1:0] state_count_q;

  // Early items of the next tile go behind a hole that the current tile's last line fills
  // afterwards. The first early item reserves the hole and every early slot at once, so that
  // neither the early items nor the hole can wait for room that only the hole would free.
  function automatic slot_t slot_add(slot_t s, logic [AHEAD_W-1:0] n);
    logic [REC_SLOT_W:0] sum;
    sum = {1'b0, s} + (REC_SLOT_W + 1)'(n);
    return (sum >= (REC_SLOT_W + 1)'(REC_SLOTS)) ? slot_t'(sum - (REC_SLOT_W + 1)'(REC_SLOTS)) :
        slot_t'(sum);
  endfunction

  logic                 ahead_open_q;
  slot_t                hole_ptr_q;
  logic [  AHEAD_W-1:0] hole_left_q;
  logic [   CountW-1:0] ahead_count_q;
  logic                 ahead_release_q;
  logic                 alloc_first_ahead;
  logic                 alloc_in_hole;
  logic                 alloc_reserved;
  logic                 alloc_hole_done;
  slot_t                alloc_at;

  assign alloc_first_ahead = alloc_ahead_i && !ahead_open_q;
  assign alloc_in_hole = !alloc_ahead_i && (hole_left_q != '0);
  assign alloc_reserved = alloc_ahead_i || alloc_in_hole;
  assign alloc_hole_done = alloc_i && alloc_in_hole && (hole_left_q == AHEAD_W'(1));
  assign alloc_at = alloc_in_hole ? hole_ptr_q :
      (alloc_first_ahead ? slot_add(alloc_ptr_q, alloc_hole_i) : alloc_ptr_q);

  assign alloc_room_o = alloc_first_ahead ?
      ((32'(alloc_count) + 32'(alloc_room_i)) <= REC_SLOTS) :
      (alloc_reserved || (alloc_count != CountW'(REC_SLOTS)));
  assign alloc_slot_o = alloc_at;
  assign alloc_used_o = alloc_count;

  // What the state stage and the response lanes read of a slot by number
  typedef struct packed {
    rec_meta_t meta;
    logic      beat0;
    logic      beat1;
    logic      noread;
    logic      err;
    logic      side_lane;
  } fill_t;

  fill_t fill_view[REC_SLOTS];

  for (genvar s = 0; s < REC_SLOTS; s++) begin : gen_fill_view
    assign fill_view[s] = '{
            meta: meta_q[s],
            beat0: beat0_q[s],
            beat1: beat1_q[s],
            noread: noread_q[s],
            err: err_q[s],
            side_lane: side_lane_q[s]
        };
  end

  for (genvar p = 0; p < AXI_PORTS; p++) begin : gen_final
    // Only the beat flags are used here
    /* verilator lint_off UNUSEDSIGNAL */
    fill_t rsp_fill;
    /* verilator lint_on UNUSEDSIGNAL */

    dm_span_read #(
        .T          (fill_t),
        .ENTRIES    (REC_SLOTS),
        .INDEX_WIDTH(REC_SLOT_W)
    ) u_fill_read (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .read_i   (rsp_rec_i[p]),
        .entries_i(fill_view),
        .index_i  (rsp_final_slot_i[p]),
        .entry_o  (rsp_fill)
    );

    assign rsp_final_o[p] = rsp_last_i[p] ? rsp_fill.beat0 : rsp_fill.beat1;

    `DM_ASSERT_NEVER(a_rec_unexpected, rsp_rec_i[p] && noread_q[rsp_slot_i[p]])
    `DM_ASSERT_IMPL(a_final_slot, rsp_rec_i[p], rsp_final_slot_i[p] == rsp_slot_i[p])
  end

  // State stage head: a homogeneous record waits for both of its slots
  //
  // The take comes late out of the state stage's lookup, so it is not added into the count at
  // once. The slots taken are held for a clock and subtracted from the count register the clock
  // after, where the count is formed from registers alone.
  slot_t              state_next;
  fill_t              state_fill;
  // The second slot of a homogeneous record adds only its beats and error
  /* verilator lint_off UNUSEDSIGNAL */
  fill_t              next_fill;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [CountW-1:0] state_step;
  logic  [CountW-1:0] state_taken_q;
  logic  [CountW-1:0] state_count;

  assign state_next = slot_inc(state_ptr_q);

  dm_span_read #(
      .T          (fill_t),
      .ENTRIES    (REC_SLOTS),
      .INDEX_WIDTH(REC_SLOT_W)
  ) u_state_read (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .read_i   (1'b1),
      .entries_i(fill_view),
      .index_i  (state_ptr_q),
      .entry_o  (state_fill)
  );

  dm_span_read #(
      .T          (fill_t),
      .ENTRIES    (REC_SLOTS),
      .INDEX_WIDTH(REC_SLOT_W)
  ) u_next_read (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .read_i   (1'b1),
      .entries_i(fill_view),
      .index_i  (state_next),
      .entry_o  (next_fill)
  );

  assign state_meta_o = state_fill.meta;
  assign state_slot_o = state_ptr_q;
  assign state_side_lane_o = state_fill.side_lane;
  assign state_step = (state_meta_o.kind == ITEM_PRIM && state_meta_o.homog) ? CountW'(2) :
      CountW'(1);
  assign state_count = state_count_q - state_taken_q;

  always_comb begin
    state_valid_o = 1'b0;
    state_error_o = state_fill.err;
    if (state_count != '0) begin
      if (state_meta_o.kind != ITEM_PRIM) begin
        state_valid_o = 1'b1;
      end else if (!state_meta_o.homog) begin
        state_valid_o = slot_complete(state_fill.beat0, state_fill.beat1, state_fill.noread);
      end else begin
        state_valid_o = (state_count >= CountW'(2)) &&
            slot_complete(state_fill.beat0, state_fill.beat1, state_fill.noread) &&
            slot_complete(next_fill.beat0, next_fill.beat1, next_fill.noread);
        state_error_o = state_fill.err || next_fill.err;
      end
    end
  end

  // Output stage head
  //
  // The head slot's fields sit in registers loaded a clock ahead, from the next slot when the
  // head leaves and from the head itself otherwise, so the output stage decides from registers
  // alone. An annotation thus reaches the head registers a clock after it reaches the
  // slot, and the head count takes each annotation a clock late to match.
  typedef struct packed {
    rec_meta_t meta;
    logic      error;
    logic      state_error;
    logic      referenced;
    line_idx_t line;
    logic      rec_lane;
  } head_t;

  slot_t                 out_next_q;
  head_t                 head_q;
  head_t                 head_current;
  head_t                 head_following;
  logic                  ann_added_q;
  logic                  ann_added_pair_q;
  logic  [   CountW-1:0] head_count_q;

  // Both reads go through a one-hot copy of the output pointer, since a binary select would fan
  // out to every slot's read multiplexer
  logic  [REC_SLOTS-1:0] out_hot_q;
  logic  [REC_SLOTS-1:0] next_hot;
  head_t                 slot_view        [REC_SLOTS];

  assign next_hot = {out_hot_q[REC_SLOTS-2:0], out_hot_q[REC_SLOTS-1]};

  for (genvar s = 0; s < REC_SLOTS; s++) begin : gen_view
    assign slot_view[s] = '{
            meta: meta_q[s],
            error: err_q[s],
            state_error: ann_serr_q[s],
            referenced: ann_ref_q[s],
            line: ann_line_q[s],
            rec_lane: rec_lane_q[s]
        };
  end

  always_comb begin
    head_current   = '0;
    head_following = '0;
    for (int unsigned s = 0; s < REC_SLOTS; s++) begin
      head_current   = head_current | ({$bits(head_t) {out_hot_q[s]}} & slot_view[s]);
      head_following = head_following | ({$bits(head_t) {next_hot[s]}} & slot_view[s]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_ptr_q        <= '0;
      out_next_q       <= slot_t'(1);
      out_hot_q        <= REC_SLOTS'(1);
      head_q           <= '0;
      ann_added_q      <= 1'b0;
      ann_added_pair_q <= 1'b0;
      head_count_q     <= '0;
    end else begin
      if (head_take_i) begin
        out_ptr_q  <= out_next_q;
        out_next_q <= slot_inc(out_next_q);
        out_hot_q  <= next_hot;
      end
      head_q <= head_take_i ? head_following : head_current;
      ann_added_q <= ann_valid_i;
      ann_added_pair_q <= ann_pair_i;
      head_count_q <= head_count_q + (ann_added_q ? (ann_added_pair_q ? CountW'(2) : CountW'(1)) :
          '0) - CountW'(head_take_i);
    end
  end

  assign head_valid_o = (head_count_q != '0);
  assign head_meta_o = head_q.meta;
  assign head_slot_o = out_ptr_q;
  assign head_error_o = head_q.error;
  assign head_serr_o = head_q.state_error;
  assign head_ref_o = head_q.referenced;
  assign head_line_o = head_q.line;
  assign head_rec_lane_o = head_q.rec_lane;

  // The allocation comes late out of the record stage's range check, so the slots it takes are
  // held for a clock and added into the count then, as for the state stage's takes
  assign alloc_count = alloc_count_q + alloc_added_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_ptr_q   <= '0;
      ahead_open_q  <= 1'b0;
      hole_ptr_q    <= '0;
      hole_left_q   <= '0;
      ahead_count_q <= '0;
      ahead_release_q <= 1'b0;
      state_ptr_q   <= '0;
      alloc_count_q <= '0;
      alloc_added_q <= '0;
      state_count_q <= '0;
      state_taken_q <= '0;
      beat0_q       <= '0;
      beat1_q       <= '0;
      noread_q      <= '0;
      err_q         <= '0;
      rec_lane_q    <= '0;
      side_lane_q   <= '0;
      ann_ref_q     <= '0;
      ann_serr_q    <= '0;
    end else begin
      // Allocation
      if (alloc_i) begin
        if (alloc_in_hole) begin
          hole_ptr_q <= slot_inc(hole_ptr_q);
        end else begin
          alloc_ptr_q <= slot_inc(alloc_at);
        end
        beat0_q[alloc_at]  <= 1'b0;
        beat1_q[alloc_at]  <= 1'b0;
        noread_q[alloc_at] <= !alloc_read_i;
        err_q[alloc_at]    <= alloc_error_i;
      end
      if (alloc_i && alloc_first_ahead) begin
        hole_ptr_q  <= alloc_ptr_q;
        hole_left_q <= alloc_hole_i;
      end else if (alloc_i && alloc_in_hole) begin
        hole_left_q <= hole_left_q - 1'b1;
      end
      if (alloc_i) begin
        ahead_open_q <= alloc_ahead_i;
      end
      ahead_release_q <= alloc_hole_done;
      ahead_count_q <= (ahead_release_q ? '0 : ahead_count_q) + CountW'(alloc_i && alloc_ahead_i);

      // Record responses
      for (int unsigned p = 0; p < AXI_PORTS; p++) begin
        if (rsp_rec_i[p]) begin
          rec_lane_q[rsp_slot_i[p]] <= 1'(p);
          if (side_wr_i[p]) begin
            side_lane_q[side_slot_i[p]] <= 1'(p);
          end
          if (rsp_last_i[p]) begin
            beat1_q[rsp_slot_i[p]] <= 1'b1;
          end else begin
            beat0_q[rsp_slot_i[p]] <= 1'b1;
          end
          if (rsp_error_i[p]) begin
            err_q[rsp_slot_i[p]] <= 1'b1;
          end
        end
      end

      // State stage
      if (state_take_i) begin
        state_ptr_q <= (state_step == CountW'(2)) ? slot_inc(state_next) : state_next;
      end
      if (ann_valid_i) begin
        ann_ref_q[ann_slot_i]  <= ann_ref_i;
        ann_serr_q[ann_slot_i] <= ann_serr_i;
      end

      // The state stage sees the early slots a clock after the hole before them is filled, which
      // keeps the late allocation out of the wide add
      alloc_count_q <= alloc_count - CountW'(head_take_i);
      alloc_added_q <= !alloc_i ? '0 :
          (alloc_first_ahead ? CountW'(alloc_room_i) : CountW'(!alloc_reserved));
      state_count_q <= state_count + CountW'(alloc_i && !alloc_ahead_i) +
          (ahead_release_q ? ahead_count_q : '0);
      state_taken_q <= {
        {(CountW - 2) {1'b0}},
        state_take_i && (state_step == CountW'(2)),
        state_take_i && (state_step == CountW'(1))
      };
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      meta_q[alloc_at] <= alloc_meta_i;
    end
    if (ann_valid_i) begin
      ann_line_q[ann_slot_i] <= ann_line_i;
    end
  end

  assign busy_o = (alloc_count != '0);

  `DM_ASSERT(a_count_order, (head_count_q <= alloc_count) && (state_count <= alloc_count))
  `DM_ASSERT(a_taken_counted, state_taken_q <= state_count_q)
  `DM_ASSERT_IMPL(a_head_current, head_valid_o, head_q == head_current)
  `DM_ASSERT(a_out_hot, $onehot(out_hot_q) && out_hot_q[out_ptr_q])
  `DM_ASSERT(a_alloc_ptr_range, alloc_ptr_q < slot_t'(REC_SLOTS))
  `DM_ASSERT(a_out_ptr_range, out_ptr_q < slot_t'(REC_SLOTS))
  `DM_ASSERT_NEVER(a_alloc_overflow, alloc_i && !alloc_room_o)
  `DM_ASSERT_NEVER(a_ahead_in_hole, alloc_i && alloc_first_ahead && (hole_left_q != '0))
  `DM_ASSERT_IMPL(a_ahead_first_begin, alloc_i && alloc_first_ahead,
                  alloc_meta_i.kind == ITEM_BEGIN)
  `DM_ASSERT_NEVER(a_state_underflow, state_take_i && !state_valid_o)
  `DM_ASSERT_NEVER(a_head_underflow, head_take_i && !head_valid_o)

endmodule
