// Replay buffer and issue stage of the list writer.
//
// Admitted beats stay in the buffer until the allocation stage has finished them. Issue walks the
// buffer one beat per clock, routes each hit to its parity bank with its table address and
// combining slot, and starts again from the oldest beat when a partial render cut it short.

`include "dm_assert.svh"

module dm_lw_issue
  import dm_tbr_pkg::*;
  import dm_lw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic     push_i,
    input  lw_beat_t beat_i,
    output logic     space_o,
    output logic     empty_o,

    input logic                 enable_i,
    input logic [LW_GRID_W-1:0] bins_x_i,
    input logic [LW_GRID_W-1:0] bins_y_i,
    input logic [LW_GRID_W-2:0] half_x_i,

    input logic       complete_i,
    input logic       fail_i,
    input logic [3:0] keep_i,

    // The beat that issue_o will carry in the next cycle, unless a fail squashes it
    output lw_issue_t issue_next_o,
    output lw_issue_t issue_o
);

  localparam int unsigned BufCountWidth = LW_BUF_PTR_W + 1;

  lw_beat_t buf_q[LW_BUF_DEPTH];
  logic [BufCountWidth-1:0] head_q;
  logic [BufCountWidth-1:0] issue_ptr_q;
  logic [BufCountWidth-1:0] tail_q;

  assign space_o = (BufCountWidth'(tail_q - head_q) < BufCountWidth'(LW_BUF_DEPTH));
  assign empty_o = (tail_q == head_q);

  logic issue_fire;
  lw_beat_t issue_beat;
  lw_issue_t issue_d;
  lw_issue_t issue_q;
  logic issue_valid_q;

  assign issue_beat = buf_q[issue_ptr_q[LW_BUF_PTR_W-1:0]];
  assign issue_fire = enable_i && (issue_ptr_q != tail_q);

  always_comb begin
    logic [3:0] use_hit;
    logic [1:0] parity[4];
    logic [BIN_COORD_W-2:0] xh;
    logic [BIN_COORD_W-2:0] yh;

    issue_d          = '0;
    issue_d.valid    = issue_fire;
    issue_d.kind     = issue_beat.kind;
    issue_d.first    = issue_beat.first;
    issue_d.last     = issue_beat.last;
    issue_d.rec_kind = issue_beat.rec_kind;

    for (int unsigned i = 0; i < 4; i++) begin
      use_hit[i] = issue_beat.hit[i].valid && (issue_beat.kind == FE_TRI) &&
                   (LW_GRID_W'(issue_beat.hit[i].bx) < bins_x_i) &&
                   (LW_GRID_W'(issue_beat.hit[i].by) < bins_y_i);
      parity[i] = {issue_beat.hit[i].by[0], issue_beat.hit[i].bx[0]};
    end

    // Hits of one 2x2 step have distinct parities; the lowest index wins otherwise
    for (int b = LW_BANKS - 1; b >= 0; b--) begin
      for (int i = 3; i >= 0; i--) begin
        xh = issue_beat.hit[i].bx[BIN_COORD_W-1:1];
        yh = issue_beat.hit[i].by[BIN_COORD_W-1:1];
        if (use_hit[i] && parity[i] == 2'(b)) begin
          issue_d.bank[b].valid = 1'b1;
          issue_d.bank[b].order = 2'(i);
          issue_d.bank[b].addr = LW_TABLE_ADDR_W'(yh * half_x_i) + LW_TABLE_ADDR_W'(xh);
          issue_d.bank[b].slot  = LW_SLOT_W'(xh) + LW_SLOT_W'({yh, 3'd0}) +
                                  LW_SLOT_W'({yh, 2'd0}) + LW_SLOT_W'(yh);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q <= 1'b0;
    end else begin
      issue_valid_q <= issue_fire && !fail_i;
    end
  end

  always_ff @(posedge clk_i) begin
    issue_q <= issue_d;
  end

  always_comb begin
    issue_o       = issue_q;
    issue_o.valid = issue_valid_q;
  end

  assign issue_next_o = issue_d;

  // Buffer pointers and contents
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q      <= '0;
      issue_ptr_q <= '0;
      tail_q      <= '0;
    end else begin
      if (push_i) begin
        tail_q <= tail_q + 1'b1;
      end
      if (fail_i) begin
        issue_ptr_q <= head_q;
      end else if (issue_fire) begin
        issue_ptr_q <= issue_ptr_q + 1'b1;
      end
      if (complete_i) begin
        head_q <= head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      buf_q[tail_q[LW_BUF_PTR_W-1:0]] <= beat_i;
    end
    if (fail_i) begin
      for (int unsigned i = 0; i < 4; i++) begin
        buf_q[head_q[LW_BUF_PTR_W-1:0]].hit[i].valid <= keep_i[i];
      end
    end
  end

  // Hits of one beat come from one 2x2 step
  logic parity_clash;
  always_comb begin
    parity_clash = 1'b0;
    for (int unsigned i = 0; i < 4; i++) begin
      for (int unsigned j = i + 1; j < 4; j++) begin
        if (beat_i.hit[i].valid && beat_i.hit[j].valid &&
            (beat_i.hit[i].bx[0] == beat_i.hit[j].bx[0]) &&
            (beat_i.hit[i].by[0] == beat_i.hit[j].by[0])) begin
          parity_clash = 1'b1;
        end
      end
    end
  end

  // Checks
  `DM_ASSERT_NEVER(a_hit_parity, push_i && (beat_i.kind == FE_TRI) && parity_clash)
  `DM_ASSERT(a_buffer_bound, BufCountWidth'(tail_q - head_q) <= BufCountWidth'(LW_BUF_DEPTH))
  `DM_ASSERT_IMPL(a_push_room, push_i, space_o)
  `DM_ASSERT_IMPL(a_complete_head, complete_i, head_q != tail_q)
  `DM_ASSERT_NEVER(a_complete_and_fail, complete_i && fail_i)
  `DM_COVER(c_replay, fail_i && (tail_q != head_q + 1'b1))

endmodule
