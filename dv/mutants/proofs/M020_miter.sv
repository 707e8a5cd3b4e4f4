// Clean and mutated hit pipeline of the list writer side by side, from reset

module M020_miter
  import dm_tbr_pkg::*;
  import dm_lw_pkg::*;
#(
    localparam int unsigned TableWords = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input lw_issue_t issue_i,
    input lw_issue_t issue_next_i,

    input logic                   ring_reset_i,
    input logic                   ring_drop_i,
    input logic [RING_LINE_W-1:0] hdr_lines_i,
    input logic [RING_LINE_W-1:0] end_line_i,

    input logic                       ext_wr_next_i,
    input logic [       LW_BANKS-1:0] ext_wr_mask_next_i,
    input logic [LW_TABLE_ADDR_W-1:0] ext_addr_next_i,
    input logic                       ext_rd_next_i,
    input logic [                1:0] ext_rd_bank_next_i,

    input logic                 flush_next_i,
    input logic [LW_SLOT_W-1:0] flush_slot_next_i
);

  typedef struct packed {
    lw_tail_t                   ext_rd_data;
    lw_comb_op_t [LW_BANKS-1:0] comb_op;
    logic [LW_BANKS-1:0][LW_SLOT_W-1:0] comb_slot_next;
    logic [LW_BANKS-1:0][LW_LANE_W-1:0] comb_lane_next;
    logic                       rec_info_valid;
    lw_rec_info_t               rec_info;
    logic                       complete;
    logic                       pass_end;
    logic                       fail;
    logic [3:0]                 fail_keep;
    logic                       ring_error;
    logic                       busy;
  } outputs_t;

  outputs_t clean, mutant;

  // Reset in the first clock
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_n = rst_ni && started_q;

  // Beats only after a ring reset, which M020_lemma.sv proves of the whole list writer
  logic seen_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= 1'b0;
    end else if (ring_reset_i) begin
      seen_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!issue_i.valid || seen_q);
    end
  end

  // Both copies
  dm_lw_hits #(
      .TableWords(TableWords)
  ) u_clean (
      .clk_i,
      .rst_ni           (rst_n),
      .issue_i,
      .issue_next_i,
      .ring_reset_i,
      .ring_drop_i,
      .hdr_lines_i,
      .end_line_i,
      .ext_wr_next_i,
      .ext_wr_mask_next_i,
      .ext_addr_next_i,
      .ext_rd_next_i,
      .ext_rd_bank_next_i,
      .ext_rd_data_o    (clean.ext_rd_data),
      .flush_next_i,
      .flush_slot_next_i,
      .comb_op_o        (clean.comb_op),
      .comb_slot_next_o (clean.comb_slot_next),
      .comb_lane_next_o (clean.comb_lane_next),
      .rec_info_valid_o (clean.rec_info_valid),
      .rec_info_o       (clean.rec_info),
      .complete_o       (clean.complete),
      .pass_end_o       (clean.pass_end),
      .fail_o           (clean.fail),
      .fail_keep_o      (clean.fail_keep),
      .ring_error_o     (clean.ring_error),
      .busy_o           (clean.busy)
  );

  dm_lw_hits #(
      .TableWords(TableWords)
  ) u_mutant (
      .clk_i,
      .rst_ni           (rst_n),
      .issue_i,
      .issue_next_i,
      .ring_reset_i,
      .ring_drop_i,
      .hdr_lines_i,
      .end_line_i,
      .ext_wr_next_i,
      .ext_wr_mask_next_i,
      .ext_addr_next_i,
      .ext_rd_next_i,
      .ext_rd_bank_next_i,
      .ext_rd_data_o    (mutant.ext_rd_data),
      .flush_next_i,
      .flush_slot_next_i,
      .comb_op_o        (mutant.comb_op),
      .comb_slot_next_o (mutant.comb_slot_next),
      .comb_lane_next_o (mutant.comb_lane_next),
      .rec_info_valid_o (mutant.rec_info_valid),
      .rec_info_o       (mutant.rec_info),
      .complete_o       (mutant.complete),
      .pass_end_o       (mutant.pass_end),
      .fail_o           (mutant.fail),
      .fail_keep_o      (mutant.fail_keep),
      .ring_error_o     (mutant.ring_error),
      .busy_o           (mutant.busy)
  );

  // Both copies hold the same state but for the faulty flag, which may differ only until the
  // first ring reset. No beat is in the pipeline before it.
  logic state_same;
  logic [LW_BANKS-1:0] bank_same;

  for (genvar b = 0; b < LW_BANKS; b++) begin : gen_bank
    assign bank_same[b] =
        (u_clean.w1_addr_q[b] == u_mutant.w1_addr_q[b]) &&
        (u_clean.w1_data_q[b] == u_mutant.w1_data_q[b]) &&
        (u_clean.w2_data_q[b] == u_mutant.w2_data_q[b]) &&
        ({u_clean.gen_bank[b].u_table.rd_any_q, u_clean.gen_bank[b].u_table.rd_group_q,
          u_clean.gen_bank[b].u_table.data_group_q,
          u_clean.gen_bank[b].u_table.gen_group[0].rd_en_q,
          u_clean.gen_bank[b].u_table.gen_group[0].rd_addr_q,
          u_clean.gen_bank[b].u_table.gen_group[0].wr_en_q,
          u_clean.gen_bank[b].u_table.gen_group[0].wr_addr_q,
          u_clean.gen_bank[b].u_table.gen_group[0].wr_clear_q,
          u_clean.gen_bank[b].u_table.gen_group[0].wr_data_q} ==
         {u_mutant.gen_bank[b].u_table.rd_any_q, u_mutant.gen_bank[b].u_table.rd_group_q,
          u_mutant.gen_bank[b].u_table.data_group_q,
          u_mutant.gen_bank[b].u_table.gen_group[0].rd_en_q,
          u_mutant.gen_bank[b].u_table.gen_group[0].rd_addr_q,
          u_mutant.gen_bank[b].u_table.gen_group[0].wr_en_q,
          u_mutant.gen_bank[b].u_table.gen_group[0].wr_addr_q,
          u_mutant.gen_bank[b].u_table.gen_group[0].wr_clear_q,
          u_mutant.gen_bank[b].u_table.gen_group[0].wr_data_q}) &&
        (u_clean.gen_bank[b].u_table.gen_group[0].u_ram.gen_flops.mem_q ==
         u_mutant.gen_bank[b].u_table.gen_group[0].u_ram.gen_flops.mem_q) &&
        (u_clean.gen_bank[b].u_table.gen_group[0].u_ram.gen_flops.rd_data_q ==
         u_mutant.gen_bank[b].u_table.gen_group[0].u_ram.gen_flops.rd_data_q);
  end

  assign state_same = (&bank_same) &&
      ({u_clean.alloc_q, u_clean.room_q, u_clean.state_valid_q, u_clean.state_line_q,
        u_clean.tri_rec_q, u_clean.rec_line_q, u_clean.rec_kind_q, u_clean.other_prim_q,
        u_clean.drop_q, u_clean.s3_valid_q, u_clean.s4_valid_q, u_clean.s3_data_q,
        u_clean.s4_data_q, u_clean.s4_dec_q, u_clean.s4_total_q, u_clean.w1_valid_q,
        u_clean.w2_hit_q, u_clean.ext_wr_q, u_clean.ext_rd_q, u_clean.ext_rd_bank_q,
        u_clean.ext_bank_q, u_clean.op_valid_q, u_clean.op_q} ==
       {u_mutant.alloc_q, u_mutant.room_q, u_mutant.state_valid_q, u_mutant.state_line_q,
        u_mutant.tri_rec_q, u_mutant.rec_line_q, u_mutant.rec_kind_q,
        u_mutant.other_prim_q, u_mutant.drop_q, u_mutant.s3_valid_q, u_mutant.s4_valid_q,
        u_mutant.s3_data_q, u_mutant.s4_data_q, u_mutant.s4_dec_q, u_mutant.s4_total_q,
        u_mutant.w1_valid_q, u_mutant.w2_hit_q, u_mutant.ext_wr_q, u_mutant.ext_rd_q,
        u_mutant.ext_rd_bank_q, u_mutant.ext_bank_q, u_mutant.op_valid_q, u_mutant.op_q});

  // The faulty flag is read only beside a beat in the allocation stage
  always_comb begin
    if (started_q) begin
      assert (clean == mutant);
      assert (state_same);
      assert (!seen_q || (u_clean.job_has_rec_q == u_mutant.job_has_rec_q));
      assert (seen_q || !(u_clean.s3_valid_q || u_clean.s4_valid_q));
      cover (rst_n && u_clean.s4_valid_q);
    end
  end

endmodule

config M020_config;
  design work.M020_miter;
  default liblist work;
  instance M020_miter.u_mutant liblist mutant work;
endconfig
