// Order table: each command the resolve unit has taken, in command order, until every write of its
// store has been acknowledged. A load or store of a job that continues a pass waits while the job
// before still has an entry for the same tile, and one of a job that starts a pass while that job
// has any entry. An entry is finished with the count of writes in the reader's queue once its last
// line is there, and since the queue issues in order with consecutive tags, it retires from the
// head once every tag below that count has been acknowledged.

`include "dm_assert.svh"

module dm_resolve_order
  import dm_tbr_pkg::*;
  import dm_resolve_pkg::*;
#(
    parameter int unsigned SEQ_W   = 2,
    parameter int unsigned QUERIES = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Commands taken
    input  logic      alloc_i,
    input  tile_key_t alloc_key_i,
    input  logic      alloc_slot_i,
    input  logic      alloc_last_i,
    output logic      room_o,

    // Commands about to touch memory
    input  tile_key_t [QUERIES-1:0]            query_key_i,
    input  logic      [QUERIES-1:0][SEQ_W-1:0] query_seq_i,
    input  logic      [QUERIES-1:0]            query_first_i,
    output logic      [QUERIES-1:0]            query_wait_o,

    // Store progress and the write path
    input  logic                 done_i,
    input  logic                 push_i,
    input  logic                 issue_i,
    input  logic [MEM_TAG_W-1:0] issue_tag_i,
    input  logic                 ack_i,
    input  logic [MEM_TAG_W-1:0] ack_tag_i,
    output logic [MEM_TAG_W-1:0] oldest_tag_o,

    output logic job_stored_o,
    output logic job_stored_slot_o,
    output logic busy_o
);

  localparam int unsigned Tags = 1 << MEM_TAG_W;
  localparam int unsigned CountW = WRITE_COUNT_W;
  localparam int unsigned LevelW = $clog2(ORDER_ENTRIES + 1);

  logic [ORDER_ENTRIES-1:0] valid_q;
  logic [ORDER_ENTRIES-1:0] finished_q;
  tile_key_t [ORDER_ENTRIES-1:0] key_q;
  logic [ORDER_ENTRIES-1:0][SEQ_W-1:0] seq_q;
  logic [ORDER_ENTRIES-1:0] slot_q;
  logic [ORDER_ENTRIES-1:0] last_q;
  logic [ORDER_ENTRIES-1:0][CountW-1:0] end_q;

  logic [ORDER_W-1:0] head_q;
  logic [ORDER_W-1:0] tail_q;
  logic [ORDER_W-1:0] open_q;
  logic [LevelW-1:0] level_q;
  logic [SEQ_W-1:0] alloc_seq_q;

  // Write counts: pushed into the queue, issued, and acknowledged in issue order
  logic [CountW-1:0] pushed_q;
  logic [CountW-1:0] issued_q;
  logic [CountW-1:0] acked_q;
  logic [Tags-1:0] answered_q;
  logic step_acked;
  logic [CountW-1:0] head_margin;
  logic retire;

  // The entry count need not be a power of two, so the pointers wrap by compare
  function automatic logic [ORDER_W-1:0] next_entry(logic [ORDER_W-1:0] entry);
    return (entry == ORDER_W'(ORDER_ENTRIES - 1)) ? '0 : entry + 1'b1;
  endfunction

  // Head entry, read through a span because the entry count need not be a power of two
  typedef struct packed {
    logic valid;
    logic finished;
    logic last;
    logic slot;
    logic [CountW-1:0] write_end;
  } head_view_t;

  head_view_t entry_view[ORDER_ENTRIES];
  head_view_t head;

  for (genvar e = 0; e < ORDER_ENTRIES; e++) begin : gen_view
    assign entry_view[e] = '{
        valid: valid_q[e],
        finished: finished_q[e],
        last: last_q[e],
        slot: slot_q[e],
        write_end: end_q[e]
    };
  end

  dm_span_read #(
      .T          (head_view_t),
      .ENTRIES    (ORDER_ENTRIES),
      .INDEX_WIDTH(ORDER_W)
  ) u_head_read (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .read_i   (1'b1),
      .entries_i(entry_view),
      .index_i  (head_q),
      .entry_o  (head)
  );

  assign step_acked = answered_q[acked_q[MEM_TAG_W-1:0]];
  assign head_margin = acked_q - head.write_end;
  assign retire = head.valid && head.finished && !head_margin[CountW-1];
  assign room_o = (level_q != LevelW'(ORDER_ENTRIES));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushed_q <= '0;
      issued_q <= '0;
      acked_q <= '0;
      answered_q <= '0;
    end else begin
      pushed_q <= pushed_q + CountW'(push_i);
      issued_q <= issued_q + CountW'(issue_i);
      acked_q  <= acked_q + CountW'(step_acked);
      if (step_acked) answered_q[acked_q[MEM_TAG_W-1:0]] <= 1'b0;
      if (ack_i) answered_q[ack_tag_i] <= 1'b1;
    end
  end

  // Entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      finished_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      open_q <= '0;
      level_q <= '0;
      alloc_seq_q <= '0;
      job_stored_o <= 1'b0;
      job_stored_slot_o <= 1'b0;
    end else begin
      job_stored_o <= 1'b0;
      level_q <= level_q + LevelW'(alloc_i) - LevelW'(retire);

      if (alloc_i) begin
        valid_q[tail_q] <= 1'b1;
        finished_q[tail_q] <= 1'b0;
        tail_q <= next_entry(tail_q);
        if (alloc_last_i) alloc_seq_q <= alloc_seq_q + 1'b1;
      end

      if (done_i) begin
        finished_q[open_q] <= 1'b1;
        open_q <= next_entry(open_q);
      end

      if (retire) begin
        valid_q[head_q] <= 1'b0;
        finished_q[head_q] <= 1'b0;
        head_q <= next_entry(head_q);
        job_stored_o <= head.last;
        job_stored_slot_o <= head.slot;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      key_q[tail_q]  <= alloc_key_i;
      seq_q[tail_q]  <= alloc_seq_q;
      slot_q[tail_q] <= alloc_slot_i;
      last_q[tail_q] <= alloc_last_i;
    end
    if (done_i) end_q[open_q] <= pushed_q;
  end

  // A command compares the entries of the job before its own, which are all older than it
  for (genvar q = 0; q < QUERIES; q++) begin : gen_query
    logic [ORDER_ENTRIES-1:0] hit;
    for (genvar i = 0; i < ORDER_ENTRIES; i++) begin : gen_entry
      assign hit[i] = valid_q[i] && (seq_q[i] == query_seq_i[q] - 1'b1)
          && (query_first_i[q] || key_q[i] == query_key_i[q]);
    end
    assign query_wait_o[q] = (hit != '0);
  end

  assign busy_o = (level_q != '0) || (issued_q != acked_q);
  assign oldest_tag_o = acked_q[MEM_TAG_W-1:0];

  // Checks
  logic [CountW-1:0] in_flight;
  logic [MEM_TAG_W-1:0] ack_offset;

  assign in_flight  = issued_q - acked_q;
  assign ack_offset = ack_tag_i - acked_q[MEM_TAG_W-1:0];

  `DM_ASSERT_NEVER(a_alloc_full, alloc_i && !room_o)
  `DM_ASSERT_IMPL(a_done_open, done_i, valid_q[open_q] && !finished_q[open_q])
  `DM_ASSERT(a_head_in_table, head_q < ORDER_W'(ORDER_ENTRIES))
  `DM_ASSERT(a_tail_in_table, tail_q < ORDER_W'(ORDER_ENTRIES))
  `DM_ASSERT(a_open_in_table, open_q < ORDER_W'(ORDER_ENTRIES))
  `DM_ASSERT(a_level_count, level_q == LevelW'($countones(valid_q)))
  `DM_ASSERT_IMPL(a_issue_in_order, issue_i, issue_tag_i == issued_q[MEM_TAG_W-1:0])
  `DM_ASSERT_IMPL(a_tag_passed, issue_i, in_flight < CountW'(Tags) && !answered_q[issue_tag_i])
  `DM_ASSERT_NEVER(a_issue_before_push, issue_i && issued_q == pushed_q)
  `DM_ASSERT_IMPL(a_ack_in_flight, ack_i, CountW'(ack_offset) < in_flight && !answered_q[ack_tag_i])
  `DM_ASSERT(a_tags_in_window, in_flight <= CountW'(Tags) && pushed_q - issued_q <= CountW'(Tags))
  `DM_ASSERT_IMPL(a_two_jobs, alloc_i, valid_q == '0 || seq_q[head_q] != alloc_seq_q - SEQ_W'(2))
  for (genvar i = 0; i < ORDER_ENTRIES; i++) begin : gen_entry_checks
    `DM_ASSERT_IMPL(a_finished_valid, finished_q[i], valid_q[i])
  end
  `DM_COVER(c_tile_wait, (query_wait_o & ~query_first_i) != '0)
  `DM_COVER(c_pass_wait, (query_wait_o & query_first_i) != '0)
  `DM_COVER(c_full, !room_o)

endmodule
