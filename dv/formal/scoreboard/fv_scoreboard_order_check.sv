// Order table properties: a group waits exactly while an older group in flight shares a location

module fv_scoreboard_order_check
  import dm_tbr_pkg::*;
#(
    parameter int unsigned TAGS = NUM_TAGS,
    parameter int unsigned BLOCK_W = BLOCK_IN_TILE_W
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                            issue_valid_i,
    input logic [          TAG_W-1:0]      issue_tag_i,
    input logic                            issue_buffer_i,
    input logic [BLOCK_IN_TILE_W-1:0]      issue_block_i,
    input logic [QUADS_PER_GROUP-1:0]      issue_quad_valid_i,
    input logic [QUADS_PER_GROUP-1:0][1:0] issue_qx_i,
    input logic [QUADS_PER_GROUP-1:0][1:0] issue_qy_i,
    input logic                            release_valid_i,
    input logic [          TAG_W-1:0]      release_tag_i,
    input logic [           TAGS-1:0]      waiting_o
);

  // One location per quad slot, as the tables see it
  typedef logic [BLOCK_IN_TILE_W+2:0] where_t;

  logic   [TAGS-1:0]            inflight_q;
  logic   [QUADS_PER_GROUP-1:0] at_q         [TAGS];
  where_t [QUADS_PER_GROUP-1:0] where_q      [TAGS];
  logic   [TAGS-1:0]            blocker_q    [TAGS];
  logic   [TAGS-1:0]            older_q      [TAGS];

  where_t [QUADS_PER_GROUP-1:0] issue_where;
  logic   [TAGS-1:0]            older;
  logic   [TAGS-1:0]            is_issue;
  logic   [TAGS-1:0]            is_release;
  logic   [TAGS-1:0]            mismatch;
  logic                         sel_inflight_issue;
  logic                         sel_inflight_release;
  logic                         sel_blocked_release;

  always_comb begin
    for (int unsigned q = 0; q < QUADS_PER_GROUP; q++) begin
      issue_where[q] = {issue_buffer_i, issue_block_i, issue_qy_i[q][1], issue_qx_i[q][1]};
    end
    sel_inflight_issue   = 1'b0;
    sel_inflight_release = 1'b0;
    sel_blocked_release  = 1'b0;
    for (int unsigned t = 0; t < TAGS; t++) begin
      is_issue[t]   = issue_valid_i && (issue_tag_i == TAG_W'(t));
      is_release[t] = release_valid_i && (release_tag_i == TAG_W'(t));
      if (issue_tag_i == TAG_W'(t)) begin
        sel_inflight_issue = inflight_q[t];
      end
      if (release_tag_i == TAG_W'(t)) begin
        sel_inflight_release = inflight_q[t];
        sel_blocked_release  = blocker_q[t] != '0;
      end

      // Groups that stay in flight past this clock and share a location with the new one
      older[t] = 1'b0;
      for (int unsigned q = 0; q < QUADS_PER_GROUP; q++) begin
        older[t] = older[t] | (at_q[t][q] && issue_quad_valid_i[q] &&
                               (where_q[t][q] == issue_where[q]));
      end
      older[t] = older[t] && inflight_q[t] && !is_release[t];
      mismatch[t] = inflight_q[t] && (waiting_o[t] != (blocker_q[t] != '0));
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      inflight_q <= '0;
      for (int unsigned t = 0; t < TAGS; t++) begin
        at_q[t]      <= '0;
        where_q[t]   <= '0;
        blocker_q[t] <= '0;
        older_q[t]   <= '0;
      end
    end else begin
      for (int unsigned t = 0; t < TAGS; t++) begin
        if (is_release[t]) begin
          inflight_q[t] <= 1'b0;
        end
        if (is_issue[t]) begin
          inflight_q[t] <= 1'b1;
          at_q[t]       <= issue_quad_valid_i;
          where_q[t]    <= issue_where;
          blocker_q[t]  <= older;
          older_q[t]    <= inflight_q & ~is_release;
        end else begin
          blocker_q[t] <= blocker_q[t] & ~is_release;
          older_q[t]   <= older_q[t] & ~is_release;
        end
      end
    end
  end

  // The scoreboard issues free tags and releases groups that no longer wait
  m_issue: assume property (@(posedge clk_i) !rst_ni || !issue_valid_i ||
      ((32'(issue_tag_i) < TAGS) && !sel_inflight_issue &&
       ((issue_block_i >> BLOCK_W) == '0) &&
       !(release_valid_i && (release_tag_i == issue_tag_i))));

  m_release: assume property (@(posedge clk_i) !rst_ni || !release_valid_i ||
      ((32'(release_tag_i) < TAGS) && sel_inflight_release && !sel_blocked_release));

  a_waiting_exact: assert property (@(posedge clk_i) !rst_ni || (mismatch == '0));

  c_three_deep: cover property (@(posedge clk_i) rst_ni && issue_valid_i && ($countones(older) >= 2));

endmodule
