// Proof harness of the scoreboard at a small size, with every input free

module fv_scoreboard
  import dm_tbr_pkg::*;
#(
    parameter int unsigned TAGS = 4,
    parameter int unsigned SLOTS = 4,
    parameter int unsigned BLOCK_W = 1
) (
    input logic                               clk_i,
    input logic                               tag_take_i,
    input logic          [    TARGET_IDX_W:0] tag_take_targets_i,
    input logic                               tag_free_valid_i,
    input tag_free_t                          tag_free_i,
    input logic                               issue_valid_i,
    input group_t                             issue_i,
    input logic                               ret_valid_i,
    input shaded_t                            ret_i,
    input logic                               retire_ready_i,
    input logic                               commit_valid_i,
    input block_commit_t                      commit_i,
    input logic          [NUM_TILE_SLOTS-1:0] tile_issued_clear_i
);

  logic init_q = 1'b1;
  logic rst_n;

  logic tag_avail;
  logic [TAG_W-1:0] tag;
  logic [HOLD_SLOT_W:0] slots_free;
  logic ret_ready;
  logic retire_valid;
  retire_t retire;
  logic [NUM_TILE_BUFFERS-1:0][BLOCKS_PER_TILE_MAX-1:0] block_busy;
  logic [NUM_TILE_SLOTS-1:0] tile_issued;
  logic tag_error_valid;
  logic [TAG_W-1:0] tag_error;
  logic group_issued;
  logic busy;

  // Reset in the first cycle only
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  assign rst_n = !init_q;

  // Block reports are tied high and each slot's generation is driven to that of the next group
  // the scoreboard issues in the slot, so no group is ever held. The hold by block report and by
  // generation, the held counts, block_busy_o and tile_issued_o are therefore not proved here.
  logic marker_q;
  logic [SLOT_W-1:0] marker_slot_q;
  logic [NUM_TILE_SLOTS-1:0] issue_gen_q;
  logic [NUM_TILE_SLOTS-1:0] slot_gen;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      marker_q    <= 1'b0;
      issue_gen_q <= '0;
    end else begin
      marker_q <= issue_valid_i && issue_i.tile_last;
      if (issue_valid_i) begin
        marker_slot_q <= issue_i.slot;
      end
      if (marker_q) begin
        issue_gen_q[marker_slot_q] <= !issue_gen_q[marker_slot_q];
      end
    end
  end

  always_comb begin
    slot_gen = issue_gen_q;
    if (marker_q) begin
      slot_gen[marker_slot_q] = !issue_gen_q[marker_slot_q];
    end
  end

  dm_scoreboard #(
      .TAGS   (TAGS),
      .SLOTS  (SLOTS),
      .BLOCK_W(BLOCK_W)
  ) u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .tag_avail_o        (tag_avail),
      .tag_o              (tag),
      .slots_free_o       (slots_free),
      .tag_take_i         (tag_take_i),
      .tag_take_targets_i (tag_take_targets_i),
      .tag_free_valid_i   (tag_free_valid_i),
      .tag_free_i         (tag_free_i),
      .issue_valid_i      (issue_valid_i),
      .issue_i            (issue_i),
      .ret_valid_i        (ret_valid_i),
      .ret_ready_o        (ret_ready),
      .ret_i              (ret_i),
      .retire_valid_o     (retire_valid),
      .retire_ready_i     (retire_ready_i),
      .retire_o           (retire),
      .commit_valid_i     (commit_valid_i),
      .commit_i           (commit_i),
      .block_busy_o       (block_busy),
      .block_ready_i      ('1),
      .slot_gen_i         (slot_gen),
      .tile_issued_o      (tile_issued),
      .tile_issued_clear_i(tile_issued_clear_i),
      .tag_error_valid_o  (tag_error_valid),
      .tag_error_o        (tag_error),
      .group_issued_o     (group_issued),
      .busy_o             (busy)
  );

  fv_scoreboard_check #(
      .TAGS   (TAGS),
      .SLOTS  (SLOTS),
      .BLOCK_W(BLOCK_W)
  ) u_check (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .tag_avail_o       (tag_avail),
      .tag_o             (tag),
      .slots_free_o      (slots_free),
      .tag_take_i        (tag_take_i),
      .tag_take_targets_i(tag_take_targets_i),
      .tag_free_valid_i  (tag_free_valid_i),
      .tag_free_i        (tag_free_i),
      .issue_valid_i     (issue_valid_i),
      .issue_i           (issue_i),
      .ret_valid_i       (ret_valid_i),
      .ret_ready_o       (ret_ready),
      .ret_i             (ret_i),
      .retire_valid_o    (retire_valid),
      .retire_ready_i    (retire_ready_i),
      .retire_o          (retire),
      .tag_error_valid_o (tag_error_valid),
      .tag_error_o       (tag_error)
  );

endmodule
