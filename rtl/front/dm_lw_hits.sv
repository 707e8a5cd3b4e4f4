// Bin hit pipeline of the list writer: tail table, chunk allocation and records.
//
// A beat's hits are read from the four parity banks of the tail table, decoded into "append" or
// "needs a chunk" with forwarding from the three younger table writes, and then allocated with one
// bump pointer in the order state record, parameter record, chunks by hit index. The allocation
// stage writes the table back and hands each hit to its combining bank as an entry and, when it
// closed a full chunk, a next-chunk dword. When an item does not fit it lists the hits in front
// of it and reports the rest, so that the writer can render partially and replay the beat.

`include "dm_assert.svh"

module dm_lw_hits
  import dm_tbr_pkg::*;
  import dm_lw_pkg::*;
#(
    // Words of each tail table bank. A layout of the unit alone may set fewer, so that the router
    // fits in memory. The bins above then share the words of the bins below.
    parameter int unsigned TableWords = LW_TABLE_DEPTH
) (
    input logic clk_i,
    input logic rst_ni,

    // Issued beat, table read in this cycle, and the beat issued for the next cycle. Only the
    // valid flags and table addresses of the next beat are used.
    input lw_issue_t issue_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input lw_issue_t issue_next_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Ring
    input logic                   ring_reset_i,
    input logic                   ring_drop_i,
    input logic [RING_LINE_W-1:0] hdr_lines_i,
    input logic [RING_LINE_W-1:0] end_line_i,

    // Table sweep and header dump, for the next cycle
    input  logic                           ext_wr_next_i,
    input  logic     [       LW_BANKS-1:0] ext_wr_mask_next_i,
    input  logic     [LW_TABLE_ADDR_W-1:0] ext_addr_next_i,
    input  logic                           ext_rd_next_i,
    input  logic     [                1:0] ext_rd_bank_next_i,
    output lw_tail_t                       ext_rd_data_o,

    // Combining slot flush, for the next clock
    input logic                 flush_next_i,
    input logic [LW_SLOT_W-1:0] flush_slot_next_i,

    // Results
    output lw_comb_op_t  [LW_BANKS-1:0] comb_op_o,
    output logic [LW_BANKS-1:0][LW_SLOT_W-1:0] comb_slot_next_o,
    output logic [LW_BANKS-1:0][LW_LANE_W-1:0] comb_lane_next_o,
    output logic                        rec_info_valid_o,
    output lw_rec_info_t                rec_info_o,
    output logic                        complete_o,
    output logic                        pass_end_o,
    output logic                        fail_o,
    output logic         [         3:0] fail_keep_o,
    output logic                        ring_error_o,
    output logic                        busy_o
);

  localparam int unsigned TailWidth = $bits(lw_tail_t);
  localparam int unsigned RemWidth = RING_LINE_W + 1;
  localparam int unsigned TableAddrW = $clog2(TableWords);

  // ---------------------------------------------------------------------------------------------
  // Stage registers
  // ---------------------------------------------------------------------------------------------

  typedef struct packed {
    logic                    need;
    logic                    empty;
    logic                    full;
    logic [LW_SIZE_W-1:0]    size;
    logic [LW_PREFIX_W-1:0]  prefix;
    logic [LW_COUNT_W-1:0]   count;
    logic [LW_CHUNK_K_W-1:0] k;
    logic [LW_ROOM_W-1:0]    room;
    logic [RING_LINE_W-1:0]  head;
    logic [LW_DWORD_W-1:0]   slot;
  } decode_t;

  // The beat fields of the decode stage only ride along to the allocation stage
  /* verilator lint_off UNUSEDSIGNAL */
  lw_issue_t s3_q;
  /* verilator lint_on UNUSEDSIGNAL */
  lw_issue_t s4_q;
  logic s3_valid_q;
  logic s4_valid_q;
  lw_issue_t s3_data_q;
  lw_issue_t s4_data_q;
  decode_t [LW_BANKS-1:0] s4_dec_q;
  logic [LW_PREFIX_W-1:0] s4_total_q;

  // Table write of each bank in this clock, and the one before it where the read in its clock
  // was of the same bin
  logic [LW_BANKS-1:0] w1_valid_q;
  logic [LW_TABLE_ADDR_W-1:0] w1_addr_q[LW_BANKS];
  lw_tail_t w1_data_q[LW_BANKS];
  logic [LW_BANKS-1:0] w2_hit_q;
  lw_tail_t w2_data_q[LW_BANKS];

  // ---------------------------------------------------------------------------------------------
  // Table banks
  // ---------------------------------------------------------------------------------------------

  logic ext_wr_q;
  logic ext_rd_q;
  logic [1:0] ext_rd_bank_q;
  logic [1:0] ext_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ext_wr_q      <= 1'b0;
      ext_rd_q      <= 1'b0;
      ext_rd_bank_q <= '0;
      ext_bank_q    <= '0;
    end else begin
      ext_wr_q      <= ext_wr_next_i;
      ext_rd_q      <= ext_rd_next_i;
      ext_rd_bank_q <= ext_rd_bank_next_i;
      if (ext_rd_q) begin
        ext_bank_q <= ext_rd_bank_q;
      end
    end
  end

  lw_tail_t tbl_rd_data[LW_BANKS];

  // Allocation stage writes, filled in below
  logic [LW_BANKS-1:0] s4_wr_en;
  lw_tail_t s4_wr_data[LW_BANKS];

  for (genvar b = 0; b < LW_BANKS; b++) begin : gen_bank
    logic rd_next;
    logic [LW_TABLE_ADDR_W-1:0] rd_addr_next;
    logic wr_next;
    logic [LW_TABLE_ADDR_W-1:0] wr_addr_next;
    logic [TailWidth-1:0] rd_raw;

    // Reads and writes a clock ahead. The allocation stage's write goes into the table in the
    // next clock, from the copies of each macro group, because its data would otherwise come
    // through the chunk allocation to every macro of the bank in one clock.
    always_comb begin
      if (ext_rd_next_i) begin
        rd_next      = (ext_rd_bank_next_i == 2'(b));
        rd_addr_next = ext_addr_next_i;
      end else begin
        rd_next      = issue_next_i.valid && issue_next_i.bank[b].valid;
        rd_addr_next = issue_next_i.bank[b].addr;
      end
      // Sweep and dump writes never meet a beat in the allocation stage
      if (ext_wr_next_i) begin
        wr_next      = ext_wr_mask_next_i[b];
        wr_addr_next = ext_addr_next_i;
      end else begin
        wr_next      = s4_wr_en[b];
        wr_addr_next = s4_q.bank[b].addr;
      end
    end

    dm_lw_table #(
        .TableWords(TableWords),
        .Width     (TailWidth)
    ) u_table (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .rd_next_i      (rd_next),
        .rd_addr_next_i (rd_addr_next),
        .rd_data_o      (rd_raw),
        .wr_next_i      (wr_next),
        .wr_clear_next_i(ext_wr_next_i),
        .wr_addr_next_i (wr_addr_next),
        .wr_data_next_i (s4_wr_data[b])
    );

    assign tbl_rd_data[b] = lw_tail_t'(rd_raw);
  end

  assign ext_rd_data_o = tbl_rd_data[ext_bank_q];

  logic fail;
  logic squash;
  assign squash = fail;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= issue_i.valid && !squash;
      s4_valid_q <= s3_valid_q && !squash;
    end
  end

  always_ff @(posedge clk_i) begin
    s3_data_q <= issue_i;
    s4_data_q <= s3_data_q;
  end

  always_comb begin
    s3_q       = s3_data_q;
    s3_q.valid = s3_valid_q;
    s4_q       = s4_data_q;
    s4_q.valid = s4_valid_q;
  end

  // ---------------------------------------------------------------------------------------------
  // Decode with forwarding
  // ---------------------------------------------------------------------------------------------

  decode_t [LW_BANKS-1:0] s3_dec;
  logic [LW_PREFIX_W-1:0] s3_total;

  always_comb begin
    for (int unsigned b = 0; b < LW_BANKS; b++) begin
      lw_tail_t entry;
      logic from_s4;
      logic from_w1;
      logic [LW_CHUNK_K_W-1:0] k_next;

      from_s4 = s4_q.valid && s4_q.bank[b].valid && (s4_q.bank[b].addr == s3_q.bank[b].addr);
      from_w1 = w1_valid_q[b] && (w1_addr_q[b] == s3_q.bank[b].addr);
      if (from_w1) begin
        entry = w1_data_q[b];
      end else if (w2_hit_q[b]) begin
        entry = w2_data_q[b];
      end else begin
        entry = tbl_rd_data[b];
      end

      // The younger write is still being allocated, so take its counts now and its
      // pointers from the write register in the next stage
      if (from_s4) begin
        entry.count = s4_dec_q[b].count;
        entry.k     = s4_dec_q[b].k;
        entry.room  = s4_dec_q[b].room;
      end

      s3_dec[b].empty = (entry.count == '0);
      s3_dec[b].full  = !s3_dec[b].empty && (entry.room == '0);
      s3_dec[b].need  = s3_dec[b].empty || s3_dec[b].full;

      if (s3_dec[b].empty) begin
        k_next = '0;
      end else if (s3_dec[b].full && (entry.k != LW_CHUNK_K_W'(LW_CHUNK_K_MAX))) begin
        k_next = entry.k + 1'b1;
      end else begin
        k_next = entry.k;
      end

      s3_dec[b].k     = k_next;
      s3_dec[b].size  = LW_SIZE_W'(1 << k_next);
      s3_dec[b].count = entry.count + 1'b1;
      s3_dec[b].room  = s3_dec[b].need ? lw_room_after_first(k_next) : entry.room - 1'b1;
      s3_dec[b].head  = entry.head;
      s3_dec[b].slot  = entry.slot;
    end

    // Chunk offsets in hit index order
    s3_total = '0;
    for (int unsigned b = 0; b < LW_BANKS; b++) begin
      s3_dec[b].prefix = '0;
      for (int unsigned o = 0; o < LW_BANKS; o++) begin
        if (o != b && s3_q.bank[o].valid && s3_dec[o].need &&
            (s3_q.bank[o].order < s3_q.bank[b].order)) begin
          s3_dec[b].prefix = s3_dec[b].prefix + LW_PREFIX_W'(s3_dec[o].size);
        end
      end
      if (s3_q.bank[b].valid && s3_dec[b].need) begin
        s3_total = s3_total + LW_PREFIX_W'(s3_dec[b].size);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    s4_dec_q   <= s3_dec;
    s4_total_q <= s3_total;
  end

  // ---------------------------------------------------------------------------------------------
  // Allocation
  // ---------------------------------------------------------------------------------------------

  logic [RING_LINE_W-1:0] alloc_q;
  logic [RemWidth-1:0] room_q;
  logic state_valid_q;
  logic [RING_LINE_W-1:0] state_line_q;
  logic tri_rec_q;
  logic [RING_LINE_W-1:0] rec_line_q;
  record_kind_e rec_kind_q;
  logic job_has_rec_q;
  logic other_prim_q;
  logic drop_q;

  logic is_tri;
  logic any_hit;
  logic tri_rec;
  record_kind_e rec_kind;
  logic need_rec;
  logic need_state;
  logic [1:0] rec_lines;
  logic rec_fit;
  logic [LW_BANKS-1:0] chunk_fit;
  logic [LW_BANKS-1:0] bank_fail;
  logic any_fail;
  logic [2:0] fail_order;
  logic [LW_BANKS-1:0] done;
  logic rec_alloc;
  logic other_prim;
  logic partial;
  logic ring_error;
  logic [RING_LINE_W-1:0] rec_line;
  logic [RING_LINE_W-1:0] chunk_line[LW_BANKS];
  logic [LW_PREFIX_W:0] used;

  assign is_tri   = s4_q.valid && (s4_q.kind == FE_TRI);
  assign tri_rec  = s4_q.first ? 1'b0 : tri_rec_q;
  assign rec_kind = s4_q.first ? s4_q.rec_kind : rec_kind_q;

  always_comb begin
    any_hit = 1'b0;
    for (int unsigned b = 0; b < LW_BANKS; b++) begin
      any_hit = any_hit || s4_q.bank[b].valid;
    end
  end

  assign need_rec = is_tri && any_hit && !tri_rec;
  assign need_state = need_rec && !state_valid_q;
  assign rec_lines  = need_rec ? (2'(need_state) + ((rec_kind == REC_HOMOGENEOUS) ? 2'd2 : 2'd1)) :
                                 2'd0;
  assign rec_fit = RemWidth'(rec_lines) <= room_q;

  always_comb begin
    for (int unsigned b = 0; b < LW_BANKS; b++) begin
      chunk_fit[b] = !s4_dec_q[b].need ||
          (RemWidth'(rec_lines) + RemWidth'(s4_dec_q[b].prefix) + RemWidth'(s4_dec_q[b].size)
           <= room_q);
      bank_fail[b] = s4_q.bank[b].valid && !chunk_fit[b];
    end
  end

  // First failing hit index; a failing record allocation fails every hit
  always_comb begin
    fail_order = 3'd4;
    for (int unsigned b = 0; b < LW_BANKS; b++) begin
      if (bank_fail[b] && ({1'b0, s4_q.bank[b].order} < fail_order)) begin
        fail_order = {1'b0, s4_q.bank[b].order};
      end
    end
    if (!rec_fit) begin
      fail_order = 3'd0;
    end
  end

  assign any_fail   = is_tri && !drop_q && (!rec_fit || (|bank_fail));
  assign rec_alloc  = need_rec && rec_fit && !drop_q;
  assign other_prim = (!rec_fit || rec_alloc) ? job_has_rec_q : other_prim_q;
  assign partial    = any_fail && other_prim;
  assign ring_error = any_fail && !other_prim;
  assign fail       = partial;

  always_comb begin
    for (int unsigned b = 0; b < LW_BANKS; b++) begin
      done[b] = is_tri && !drop_q && s4_q.bank[b].valid &&
                (!any_fail || ({1'b0, s4_q.bank[b].order} < fail_order));
      fail_keep_o[b] = 1'b0;
    end
    // Hits left for the replay, by hit index
    for (int unsigned b = 0; b < LW_BANKS; b++) begin
      if (s4_q.bank[b].valid && !done[b]) begin
        fail_keep_o[s4_q.bank[b].order] = 1'b1;
      end
    end
  end

  assign rec_line = rec_alloc ? (alloc_q + RING_LINE_W'(need_state)) : rec_line_q;
  assign used     = (LW_PREFIX_W + 1)'(rec_lines) + (LW_PREFIX_W + 1)'(s4_total_q);

  always_comb begin
    for (int unsigned b = 0; b < LW_BANKS; b++) begin
      chunk_line[b] = alloc_q + RING_LINE_W'(rec_lines) + RING_LINE_W'(s4_dec_q[b].prefix);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q       <= '0;
      room_q        <= '0;
      state_valid_q <= 1'b0;
      state_line_q  <= '0;
      tri_rec_q     <= 1'b0;
      rec_line_q    <= '0;
      rec_kind_q    <= REC_SCREEN;
      job_has_rec_q <= 1'b0;
      other_prim_q  <= 1'b0;
      drop_q        <= 1'b0;
    end else if (ring_reset_i) begin
      alloc_q       <= hdr_lines_i;
      room_q        <= RemWidth'(end_line_i) - RemWidth'(hdr_lines_i);
      state_valid_q <= 1'b0;
      tri_rec_q     <= 1'b0;
      job_has_rec_q <= 1'b0;
      other_prim_q  <= 1'b0;
      drop_q        <= ring_drop_i;
    end else if (s4_q.valid) begin
      if (s4_q.kind == FE_STATE) begin
        state_valid_q <= 1'b0;
      end
      if (is_tri) begin
        rec_kind_q <= rec_kind;
        if (s4_q.first) begin
          tri_rec_q <= 1'b0;
        end
      end
      if (rec_alloc) begin
        tri_rec_q     <= 1'b1;
        rec_line_q    <= rec_line;
        job_has_rec_q <= 1'b1;
        other_prim_q  <= job_has_rec_q;
        if (need_state) begin
          state_valid_q <= 1'b1;
          state_line_q  <= alloc_q;
        end
      end
      if (is_tri && !drop_q && !any_fail) begin
        alloc_q <= alloc_q + RING_LINE_W'(used);
        room_q  <= room_q - RemWidth'(used);
      end
      if (ring_error) begin
        drop_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Table write-back and combining operations
  // ---------------------------------------------------------------------------------------------

  lw_comb_op_t [LW_BANKS-1:0] op;

  always_comb begin
    for (int unsigned b = 0; b < LW_BANKS; b++) begin
      logic [RING_LINE_W-1:0] head;
      logic [LW_DWORD_W-1:0] slot;
      logic [LW_DWORD_W-1:0] pos;
      list_entry_t entry;

      // The write of the previous cycle is newer than what the decode saw
      if (w1_valid_q[b] && (w1_addr_q[b] == s4_q.bank[b].addr)) begin
        head = w1_data_q[b].head;
        slot = w1_data_q[b].slot;
      end else begin
        head = s4_dec_q[b].head;
        slot = s4_dec_q[b].slot;
      end

      pos                 = s4_dec_q[b].need ? {chunk_line[b], 4'd0} : slot;

      s4_wr_en[b]         = done[b];
      s4_wr_data[b].head  = s4_dec_q[b].empty ? chunk_line[b] : head;
      s4_wr_data[b].count = s4_dec_q[b].count;
      s4_wr_data[b].k     = s4_dec_q[b].k;
      s4_wr_data[b].room  = s4_dec_q[b].room;
      // A new chunk starts at dword 0, so its next slot needs no adder
      s4_wr_data[b].slot  = s4_dec_q[b].need ? {chunk_line[b], 4'd1} : slot + 1'b1;

      entry.reserved      = '0;
      entry.kind          = rec_kind;
      entry.record_line   = rec_line;

      op[b].valid         = done[b];
      op[b].flush         = 1'b0;
      op[b].slot          = s4_q.bank[b].slot;
      op[b].line          = pos[LW_DWORD_W-1:LW_LANE_W];
      op[b].lane          = pos[LW_LANE_W-1:0];
      op[b].value         = entry;
      op[b].link          = s4_dec_q[b].full;
      op[b].link_line     = slot[LW_DWORD_W-1:LW_LANE_W];
      op[b].link_value    = {chunk_line[b], 6'd0};
    end
  end

  logic [LW_BANKS-1:0] op_valid_q;
  lw_comb_op_t [LW_BANKS-1:0] op_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w1_valid_q <= '0;
      op_valid_q <= '0;
    end else begin
      for (int unsigned b = 0; b < LW_BANKS; b++) begin
        w1_valid_q[b] <= s4_wr_en[b] && !ext_wr_next_i;
        op_valid_q[b] <= op[b].valid;
      end
    end
  end

  // A read in the clock of a table write returns the old word, so the match of the beat being
  // read is taken here and the write kept for its decode
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w2_hit_q <= '0;
    end else begin
      for (int unsigned b = 0; b < LW_BANKS; b++) begin
        w2_hit_q[b] <= w1_valid_q[b] && (w1_addr_q[b] == issue_i.bank[b].addr);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < LW_BANKS; b++) begin
      w1_addr_q[b] <= s4_q.bank[b].addr;
      w1_data_q[b] <= s4_wr_data[b];
      w2_data_q[b] <= w1_data_q[b];
    end
    op_q <= op;
    for (int unsigned b = 0; b < LW_BANKS; b++) op_q[b].slot <= comb_slot_next_o[b];
  end

  // The flush slot is loaded with the operation so that the combining banks see a register on
  // their slot select. The banks also take the slot and lane a clock ahead for select registers
  // of their own.
  always_comb begin
    for (int unsigned b = 0; b < LW_BANKS; b++) begin
      comb_slot_next_o[b] = flush_next_i ? flush_slot_next_i : op[b].slot;
      comb_lane_next_o[b] = op[b].lane;
    end
  end

  always_comb begin
    comb_op_o = op_q;
    for (int unsigned b = 0; b < LW_BANKS; b++) begin
      comb_op_o[b].valid = op_valid_q[b];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Record orders and beat results
  // ---------------------------------------------------------------------------------------------

  logic complete;
  assign complete               = s4_q.valid && !partial;

  assign rec_info_valid_o       = rec_alloc || (complete && is_tri && s4_q.last);
  assign rec_info_o.write       = rec_alloc;
  assign rec_info_o.state_write = need_state;
  assign rec_info_o.state_line  = need_state ? alloc_q : state_line_q;
  assign rec_info_o.rec_line    = rec_line;
  assign rec_info_o.rec_kind    = rec_kind;
  assign rec_info_o.pop         = complete && is_tri && s4_q.last;

  assign complete_o             = complete;
  assign pass_end_o             = complete && (s4_q.kind == FE_PASS_END);
  assign fail_o                 = partial;
  assign ring_error_o           = ring_error;
  assign busy_o                 = s3_valid_q || s4_valid_q || (|w1_valid_q) || (|op_valid_q);

  // Checks
  `DM_STATIC_ASSERT(
      gen_table_check,
      TableWords >= 2 && TableWords <= LW_TABLE_DEPTH && (1 << TableAddrW) == TableWords)
  `DM_ASSERT_NEVER(a_ext_during_issue,
                   (ext_wr_q || ext_rd_q) && (issue_i.valid || s3_q.valid || s4_q.valid))
  `DM_ASSERT_NEVER(a_ext_read_during_write, ext_rd_q && (|w1_valid_q))
  `DM_ASSERT_NEVER(a_ext_read_next_issue, ext_rd_next_i && issue_next_i.valid)
  `DM_ASSERT_NEVER(a_ext_write_next_decode, ext_wr_next_i && (s3_valid_q || s4_valid_q))
  `DM_ASSERT_IMPL(a_ext_read_clears, ext_rd_next_i,
                  ext_wr_next_i && ext_wr_mask_next_i == (LW_BANKS'(1) << ext_rd_bank_next_i))
  `DM_ASSERT_IMPL(a_reset_idle, ring_reset_i, !s4_q.valid)
  `DM_ASSERT_IMPL(a_hits_in_tri, s4_q.valid && any_hit, s4_q.kind == FE_TRI)
  `DM_COVER(c_partial, partial)
  `DM_COVER(c_ring_error, ring_error)
  `DM_COVER(c_forward_w2, s3_q.valid && s3_q.bank[0].valid && w2_hit_q[0] &&
                           !(w1_valid_q[0] && (w1_addr_q[0] == s3_q.bank[0].addr)))
  `DM_COVER(
      c_forward_s4,
      s3_q.valid && s4_q.valid && s4_q.bank[0].valid && s3_q.bank[0].valid && (s4_q.bank[0].addr == s3_q.bank[0].addr))

endmodule
