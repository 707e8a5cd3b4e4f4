// Proof harness of the order tables at a small size, with every input free

module fv_scoreboard_order
  import dm_tbr_pkg::*;
#(
    parameter int unsigned TAGS = 4,
    parameter int unsigned BLOCK_W = 1,
    parameter bit LEMMAS = 1'b1,
    parameter bit ONE_BLOCK = 1'b0
) (
    input logic                            clk_i,
    input logic                            issue_valid_i,
    input logic [          TAG_W-1:0]      issue_tag_i,
    input logic                            issue_buffer_i,
    input logic [BLOCK_IN_TILE_W-1:0]      issue_block_i,
    input logic [QUADS_PER_GROUP-1:0]      issue_quad_valid_i,
    input logic [QUADS_PER_GROUP-1:0][1:0] issue_qx_i,
    input logic [QUADS_PER_GROUP-1:0][1:0] issue_qy_i,
    input logic                            pick_valid_i,
    input logic [          TAG_W-1:0]      pick_tag_i
);

  logic init_q = 1'b1;
  logic rst_n;
  logic [TAGS-1:0] waiting;

  // Reset in the first cycle only
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  assign rst_n = !init_q;

  // A pick becomes the next clock's release, as in the scoreboard
  logic release_valid_q;
  logic [TAG_W-1:0] release_tag_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      release_valid_q <= 1'b0;
    end else begin
      release_valid_q <= pick_valid_i;
    end
    if (pick_valid_i) begin
      release_tag_q <= pick_tag_i;
    end
  end

  dm_scoreboard_order #(
      .TAGS   (TAGS),
      .BLOCK_W(BLOCK_W)
  ) u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .issue_valid_i     (issue_valid_i),
      .issue_tag_i       (issue_tag_i),
      .issue_buffer_i    (issue_buffer_i),
      .issue_block_i     (issue_block_i),
      .issue_quad_valid_i(issue_quad_valid_i),
      .issue_qx_i        (issue_qx_i),
      .issue_qy_i        (issue_qy_i),
      .pick_valid_i      (pick_valid_i),
      .pick_grant_i      (TAGS'(1) << pick_tag_i),
      .release_valid_i   (release_valid_q),
      .release_tag_i     (release_tag_q),
      .waiting_o         (waiting)
  );

  fv_scoreboard_order_check #(
      .TAGS   (TAGS),
      .BLOCK_W(BLOCK_W)
  ) u_check (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .issue_valid_i     (issue_valid_i),
      .issue_tag_i       (issue_tag_i),
      .issue_buffer_i    (issue_buffer_i),
      .issue_block_i     (issue_block_i),
      .issue_quad_valid_i(issue_quad_valid_i),
      .issue_qx_i        (issue_qx_i),
      .issue_qy_i        (issue_qy_i),
      .release_valid_i   (release_valid_q),
      .release_tag_i     (release_tag_q),
      .waiting_o         (waiting)
  );

  // -------------------------------------------------------------------------------------------
  // Lemmas for the induction: the tables hold exactly what the groups in flight imply
  // -------------------------------------------------------------------------------------------

  localparam int unsigned LocWidth = 1 + BLOCK_W + 2;
  localparam int unsigned Locs = 1 << LocWidth;

  typedef logic [LocWidth-1:0] loc_t;

  function automatic loc_t loc_of(logic [BLOCK_IN_TILE_W+2:0] where);
    return {where[BLOCK_IN_TILE_W+2], where[BLOCK_W+1:0]};
  endfunction

  logic [QUADS_PER_GROUP-1:0] bad_count;
  logic [QUADS_PER_GROUP-1:0] bad_tail;
  logic [QUADS_PER_GROUP-1:0] bad_group;
  logic [TAGS-1:0] bad_age;
  logic bad_release;

  // Issue order among the groups in flight, and the blockers it implies
  always_comb begin
    for (int unsigned t = 0; t < TAGS; t++) begin
      logic [TAGS-1:0] blockers;
      bad_age[t] = 1'b0;
      for (int unsigned a = 0; a < TAGS; a++) begin
        logic shared;
        shared = 1'b0;
        for (int unsigned q = 0; q < QUADS_PER_GROUP; q++) begin
          shared = shared || (u_check.at_q[t][q] && u_check.at_q[a][q] &&
                              (loc_of(u_check.where_q[t][q]) == loc_of(u_check.where_q[a][q])));
        end
        blockers[a] = u_check.older_q[t][a] && shared;
        if (u_check.inflight_q[t]) begin
          bad_age[t] = bad_age[t] || (u_check.older_q[t][a] && !u_check.inflight_q[a]) ||
              ((a != t) && u_check.inflight_q[a] &&
               (u_check.older_q[t][a] == u_check.older_q[a][t])) ||
              ((a == t) && u_check.older_q[t][a]);
          for (int unsigned w = 0; w < TAGS; w++) begin
            bad_age[t] = bad_age[t] ||
                (u_check.older_q[t][a] && u_check.older_q[a][w] && !u_check.older_q[t][w]);
          end
        end
      end
      bad_age[t] = bad_age[t] || (u_check.inflight_q[t] && (u_check.blocker_q[t] != blockers));
      for (int unsigned q = 0; q < QUADS_PER_GROUP; q++) begin
        bad_age[t] = bad_age[t] || (u_check.inflight_q[t] &&
                                    ((u_check.where_q[t][q][BLOCK_IN_TILE_W+1:2] >> BLOCK_W) != '0));
      end
    end
  end

  always_comb begin
    bad_count = '0;
    bad_tail  = '0;
    bad_group = '0;
    for (int unsigned q = 0; q < QUADS_PER_GROUP; q++) begin
      // Count and youngest group of every location
      for (int unsigned l = 0; l < Locs; l++) begin
        logic [TAGS-1:0] here;
        int unsigned number;
        for (int unsigned t = 0; t < TAGS; t++) begin
          here[t] = u_check.inflight_q[t] && u_check.at_q[t][q] &&
              (loc_of(u_check.where_q[t][q]) == loc_t'(l));
        end
        number = $countones(here);
        bad_count[q] = bad_count[q] || (32'(u_dut.count_q[q][l]) != number);
        for (int unsigned t = 0; t < TAGS; t++) begin
          logic youngest;
          youngest = here[t];
          for (int unsigned a = 0; a < TAGS; a++) begin
            youngest = youngest && !(here[a] && u_check.older_q[a][t]);
          end
          bad_tail[q] = bad_tail[q] || (youngest && (u_dut.tail_q[q][l] != TAG_W'(t)));
        end
      end

      // Location, wait and link of every group in flight
      for (int unsigned t = 0; t < TAGS; t++) begin
        logic [TAGS-1:0] same;
        logic [TAG_W-1:0] next_tag;
        logic ahead;
        logic behind;
        for (int unsigned a = 0; a < TAGS; a++) begin
          same[a] = u_check.inflight_q[a] && u_check.at_q[a][q] &&
              (loc_of(u_check.where_q[a][q]) == loc_of(u_check.where_q[t][q])) && (a != t);
        end
        ahead = 1'b0;
        behind = 1'b0;
        next_tag = '0;
        for (int unsigned a = 0; a < TAGS; a++) begin
          logic between;
          ahead = ahead || (same[a] && u_check.older_q[t][a]);
          behind = behind || (same[a] && u_check.older_q[a][t]);
          between = 1'b0;
          for (int unsigned w = 0; w < TAGS; w++) begin
            between = between || (same[w] && u_check.older_q[w][t] && u_check.older_q[a][w]);
          end
          if (same[a] && u_check.older_q[a][t] && !between) begin
            next_tag = TAG_W'(a);
          end
        end
        if (u_check.inflight_q[t]) begin
          bad_group[q] = bad_group[q] ||
              (u_dut.has_loc_q[t][q] != u_check.at_q[t][q]) ||
              (u_check.at_q[t][q] && (u_dut.loc_q[t][q] != loc_of(u_check.where_q[t][q]))) ||
              (u_dut.wait_q[t][q] != (u_check.at_q[t][q] && ahead)) ||
              (u_check.at_q[t][q] && (u_dut.next_valid_q[t][q] != behind)) ||
              (u_check.at_q[t][q] && behind && (u_dut.next_q[t][q] != next_tag));
        end
      end
    end
  end

  // The release's locations were read a clock ahead and still match the tables
  always_comb begin
    bad_release = 1'b0;
    if (release_valid_q) begin
      for (int unsigned t = 0; t < TAGS; t++) begin
        if (release_tag_q == TAG_W'(t)) begin
          bad_release = u_dut.release_has_loc_q != u_dut.has_loc_q[t];
          for (int unsigned q = 0; q < QUADS_PER_GROUP; q++) begin
            bad_release = bad_release || (u_dut.release_loc_q[q] != u_dut.loc_q[t][q]);
          end
        end
      end
    end
  end

  // The lemmas are immediate so that they hold of the present state. Clocked assertions are
  // sampled through a register in the proof, which would cost the induction a step.
  if (LEMMAS) begin : gen_lemmas
    always_comb begin
      if (rst_n) begin
        l_ages: assert (bad_age == '0);
        l_counts: assert (bad_count == '0);
        l_tails: assert (bad_tail == '0);
        l_groups: assert (bad_group == '0);
        l_release: assert (!bad_release);
      end
    end
  end

  if (ONE_BLOCK) begin : gen_one_block
    m_one_block: assume property (@(posedge clk_i) issue_block_i == '0);
  end

endmodule
