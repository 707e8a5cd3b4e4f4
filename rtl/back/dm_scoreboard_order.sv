// Per-location issue order of the groups in flight.
//
// Each quad location keeps a count of groups in flight and the tag of the youngest one. A new
// group that finds an older group at one of its locations links itself behind it and waits on
// that location. When a group starts its retire, it releases each of its locations, which
// decrements the count and clears the wait of the group linked behind it. Locations are split
// into four tables by quad parity, so a group touches each table at most once per clock. The
// locations of a release are read a clock ahead, from the one-hot pick that names it, because
// the read by tag and the count update behind it do not fit one clock.

`include "dm_assert.svh"

module dm_scoreboard_order
  import dm_tbr_pkg::*;
#(
    // Sizes below the package values are for proofs only
    parameter int unsigned TAGS = NUM_TAGS,
    parameter int unsigned BLOCK_W = BLOCK_IN_TILE_W
) (
    input logic clk_i,
    input logic rst_ni,

    // Issue of a group that is not a marker
    input logic                            issue_valid_i,
    input logic [          TAG_W-1:0]      issue_tag_i,
    input logic                            issue_buffer_i,
    input logic [BLOCK_IN_TILE_W-1:0]      issue_block_i,
    input logic [QUADS_PER_GROUP-1:0]      issue_quad_valid_i,
    input logic [QUADS_PER_GROUP-1:0][1:0] issue_qx_i,
    input logic [QUADS_PER_GROUP-1:0][1:0] issue_qy_i,

    // Start of a retire, and the pick that becomes the next clock's release
    input logic             pick_valid_i,
    input logic [ TAGS-1:0] pick_grant_i,
    input logic             release_valid_i,
    input logic [TAG_W-1:0] release_tag_i,

    // Tags still behind an older group at some location
    output logic [TAGS-1:0] waiting_o
);

  localparam int unsigned LocWidth = 1 + BLOCK_W + 2;
  localparam int unsigned Locs = 1 << LocWidth;
  localparam int unsigned CountWidth = $clog2(TAGS + 1);

  typedef logic [LocWidth-1:0] loc_t;

  // Location tables, one per parity class
  logic [CountWidth-1:0] count_q[QUADS_PER_GROUP][Locs];
  logic [TAG_W-1:0] tail_q[QUADS_PER_GROUP][Locs];

  // Per-tag state
  logic [QUADS_PER_GROUP-1:0] wait_q[TAGS];
  logic [QUADS_PER_GROUP-1:0] has_loc_q[TAGS];
  loc_t loc_q[TAGS][QUADS_PER_GROUP];
  logic [QUADS_PER_GROUP-1:0] next_valid_q[TAGS];
  logic [TAG_W-1:0] next_q[TAGS][QUADS_PER_GROUP];

  loc_t issue_loc[QUADS_PER_GROUP];
  logic [QUADS_PER_GROUP-1:0] issue_at;
  logic [QUADS_PER_GROUP-1:0] issue_waits;
  logic [QUADS_PER_GROUP-1:0] release_at;
  logic [QUADS_PER_GROUP-1:0] release_same;
  logic [QUADS_PER_GROUP-1:0] release_next;
  loc_t release_loc[QUADS_PER_GROUP];
  logic [TAG_W-1:0] release_next_tag[QUADS_PER_GROUP];
  logic [TAG_W-1:0] issue_prev_tag[QUADS_PER_GROUP];
  logic [CountWidth-1:0] issue_count[QUADS_PER_GROUP];

  // Locations of the next release, with the issue of the same tag in this clock passed through
  logic [QUADS_PER_GROUP-1:0] release_has_loc_q;
  loc_t release_loc_q[QUADS_PER_GROUP];
  logic pick_issued;
  logic [QUADS_PER_GROUP-1:0] pick_has_loc;
  loc_t pick_loc[QUADS_PER_GROUP];

  assign pick_issued = issue_valid_i && pick_grant_i[issue_tag_i];

  always_comb begin
    pick_has_loc = '0;
    for (int unsigned q = 0; q < QUADS_PER_GROUP; q++) begin
      pick_loc[q] = '0;
    end
    for (int unsigned t = 0; t < TAGS; t++) begin
      pick_has_loc |= has_loc_q[t] & {QUADS_PER_GROUP{pick_grant_i[t]}};
      for (int unsigned q = 0; q < QUADS_PER_GROUP; q++) begin
        pick_loc[q] |= loc_q[t][q] & {LocWidth{pick_grant_i[t]}};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_has_loc_q <= '0;
    end else if (pick_valid_i) begin
      release_has_loc_q <= pick_issued ? issue_at : pick_has_loc;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_valid_i) begin
      for (int unsigned q = 0; q < QUADS_PER_GROUP; q++) begin
        release_loc_q[q] <= (pick_issued && issue_at[q]) ? issue_loc[q] : pick_loc[q];
      end
    end
  end

  // Lookups
  for (genvar q = 0; q < QUADS_PER_GROUP; q++) begin : gen_lookup
    assign issue_loc[q] = {
      issue_buffer_i, issue_block_i[BLOCK_W-1:0], issue_qy_i[q][1], issue_qx_i[q][1]
    };
    assign issue_at[q] = issue_valid_i && issue_quad_valid_i[q];
    assign release_at[q] = release_valid_i && release_has_loc_q[q];
    assign release_loc[q] = release_loc_q[q];
    assign release_next[q] = release_at[q] && next_valid_q[release_tag_i][q];
    assign release_next_tag[q] = next_q[release_tag_i][q];
    assign release_same[q] = release_at[q] && (release_loc[q] == issue_loc[q]);
    assign issue_count[q] = count_q[q][issue_loc[q]];
    assign issue_prev_tag[q] = tail_q[q][issue_loc[q]];

    // A group releasing the same location in this clock no longer counts as older
    assign issue_waits[q] = issue_at[q] &&
        (issue_count[q] != (release_same[q] ? CountWidth'(1) : CountWidth'(0)));
  end

  // Location tables. Each count steps by its own decoded issue and release, so no count is read
  // through the release location.
  for (genvar q = 0; q < QUADS_PER_GROUP; q++) begin : gen_table
    for (genvar l = 0; l < Locs; l++) begin : gen_count
      logic issue_here;
      logic release_here;

      assign issue_here = issue_at[q] && (issue_loc[q] == loc_t'(l));
      assign release_here = release_at[q] && (release_loc[q] == loc_t'(l));

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          count_q[q][l] <= '0;
        end else if (issue_here && !release_here) begin
          count_q[q][l] <= count_q[q][l] + 1'b1;
        end else if (release_here && !issue_here) begin
          count_q[q][l] <= count_q[q][l] - 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (issue_at[q]) begin
        tail_q[q][issue_loc[q]] <= issue_tag_i;
      end
    end
  end

  // Per-tag waits and links
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned t = 0; t < TAGS; t++) begin
        wait_q[t]       <= '0;
        has_loc_q[t]    <= '0;
        next_valid_q[t] <= '0;
      end
    end else begin
      if (issue_valid_i) begin
        wait_q[issue_tag_i]       <= issue_waits;
        has_loc_q[issue_tag_i]    <= issue_at;
        next_valid_q[issue_tag_i] <= '0;
      end
      for (int unsigned q = 0; q < QUADS_PER_GROUP; q++) begin
        if (issue_waits[q]) begin
          next_valid_q[issue_prev_tag[q]][q] <= 1'b1;
        end
        if (release_next[q]) begin
          wait_q[release_next_tag[q]][q] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned q = 0; q < QUADS_PER_GROUP; q++) begin
      if (issue_at[q]) begin
        loc_q[issue_tag_i][q] <= issue_loc[q];
      end
      if (issue_waits[q]) begin
        next_q[issue_prev_tag[q]][q] <= issue_tag_i;
      end
    end
  end

  for (genvar t = 0; t < TAGS; t++) begin : gen_waiting
    assign waiting_o[t] = |wait_q[t];
  end

  // Checks
  for (genvar q = 0; q < QUADS_PER_GROUP; q++) begin : gen_checks
    `DM_ASSERT_NEVER(a_count_overflow, issue_at[q] && (issue_count[q] == CountWidth'(TAGS)))
    `DM_ASSERT_NEVER(a_count_underflow, release_at[q] && (count_q[q][release_loc[q]] == '0))
    `DM_ASSERT_NEVER(a_link_self, issue_waits[q] && (issue_prev_tag[q] == issue_tag_i))
    `DM_ASSERT_NEVER(a_release_issue_clash,
                     release_next[q] && issue_valid_i && (release_next_tag[q] == issue_tag_i))
    `DM_ASSERT_NEVER(a_release_waiting, release_valid_i && wait_q[release_tag_i][q])
  end
  `DM_ASSERT_KNOWN(a_ctrl_known, {issue_valid_i, pick_valid_i, release_valid_i})
  `DM_ASSERT_IMPL(a_release_picked, release_valid_i,
                  $past(pick_valid_i) && ($past(pick_grant_i) == (TAGS'(1) << release_tag_i)))

endmodule
