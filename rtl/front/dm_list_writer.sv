// List and parameter writer: bins' beats become records, chunked lists and headers in the ring.
//
// Beats wait in a small replay buffer and are issued one per clock into the hit pipeline, which
// allocates records and chunks and feeds the write-combining banks. At the end of a pass, or
// when an allocation does not fit, the writer drains, flushes the open lines, dumps the headers,
// waits for every B response and queues the job. A partial job is followed by a wait for the
// back end's reads and a replay of the beats from the one that did not fit.

`include "dm_assert.svh"

module dm_list_writer
  import dm_tbr_pkg::*;
  import dm_lw_pkg::*;
#(
    // Words of each tail table bank. A layout of the unit alone may set fewer, so that the router
    // fits in memory; the bins above then share the words of the bins below.
    parameter int unsigned TableWords = LW_TABLE_DEPTH
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic      beat_valid_i,
    output logic      beat_ready_o,
    input  bin_beat_t beat_i,

    input  logic        pass_valid_i,
    output logic        pass_ready_o,
    input  pass_state_t pass_i,

    input  logic      state_valid_i,
    output logic      state_ready_o,
    input  be_state_t state_i,

    output logic        wr_req_valid_o,
    input  logic        wr_req_ready_i,
    output mem_wr_req_t wr_req_o,
    input  logic        wr_rsp_valid_i,
    input  mem_wr_rsp_t wr_rsp_i,

    output logic job_valid_o,
    input  logic job_ready_i,
    output job_t job_o,
    input  logic job_reads_done_i,

    output logic partial_o,
    output logic partial_irq_o,
    output logic ring_error_o,
    output logic busy_o
);

  localparam int unsigned OutDepth = 16;
  localparam int unsigned OutReserve = 8;
  localparam int unsigned RecDepth = 16;
  localparam int unsigned InfoDepth = 16;
  localparam int unsigned InfoReserve = 6;
  localparam int unsigned SweepWidth = LW_TABLE_ADDR_W;
  localparam int unsigned JobsWidth = 4;

  typedef lw_comb_out_t [LW_BANKS-1:0] comb_group_t;

  typedef enum logic [3:0] {
    PhIdle,
    PhSetup,
    PhClear,
    PhRun,
    PhDrain,
    PhFlush,
    PhDump,
    PhWait,
    PhPush,
    PhReads
  } phase_e;

  phase_e phase_q;

  // ---------------------------------------------------------------------------------------------
  // Input registers
  // ---------------------------------------------------------------------------------------------

  logic beat_in_ready;
  logic beat_v;
  logic beat_take;
  // The area travels for the units before; the pass side port brings it here
  /* verilator lint_off UNUSEDSIGNAL */
  bin_beat_t beat;
  /* verilator lint_on UNUSEDSIGNAL */
  logic pass_in_ready;
  logic pass_v;
  logic pass_take;
  pass_state_t pass_head;
  logic state_in_ready;
  logic state_v;
  logic state_take;
  be_state_t state_head;

  // Inputs open one clock after reset, so that no ready is high in reset
  logic started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  assign beat_ready_o  = beat_in_ready && started_q;
  assign pass_ready_o  = pass_in_ready && started_q;
  assign state_ready_o = state_in_ready && started_q;

  dm_skid #(
      .T(bin_beat_t)
  ) u_beat_in (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (beat_valid_i && started_q),
      .in_ready_o (beat_in_ready),
      .in_data_i  (beat_i),
      .out_valid_o(beat_v),
      .out_ready_i(beat_take),
      .out_data_o (beat)
  );

  dm_skid #(
      .T(pass_state_t)
  ) u_pass_in (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (pass_valid_i && started_q),
      .in_ready_o (pass_in_ready),
      .in_data_i  (pass_i),
      .out_valid_o(pass_v),
      .out_ready_i(pass_take),
      .out_data_o (pass_head)
  );

  dm_skid #(
      .T(be_state_t)
  ) u_state_in (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (state_valid_i && started_q),
      .in_ready_o (state_in_ready),
      .in_data_i  (state_i),
      .out_valid_o(state_v),
      .out_ready_i(state_take),
      .out_data_o (state_head)
  );

  // ---------------------------------------------------------------------------------------------
  // Pass registers
  // ---------------------------------------------------------------------------------------------

  pass_state_t pass_q;
  logic in_pass_q;
  logic end_seen_q;
  logic [LW_GRID_W-1:0] bins_x_q;
  logic [LW_GRID_W-1:0] bins_y_q;
  logic [LW_GRID_W-2:0] half_x_q;
  logic [LW_GRID_W-2:0] half_y_q;
  logic [2*LW_GRID_W-1:0] bins_q;
  logic [2*LW_GRID_W-3:0] grid_entries_q;
  logic [RING_LINE_W-1:0] hdr_lines_q;
  logic [RING_LINE_W-1:0] end_line;
  logic hdr_fits_q;
  logic [1:0] setup_step_q;
  be_state_t cur_state_q;

  assign end_line = pass_q.ring_size[RING_OFFSET_W-1:LINE_SHIFT];

  // ---------------------------------------------------------------------------------------------
  // Replay buffer
  // ---------------------------------------------------------------------------------------------

  logic buf_space;
  logic buf_push;
  lw_beat_t buf_in;
  logic rec_data_ready;
  logic rec_data_push;


  // Admission
  always_comb begin
    beat_take     = 1'b0;
    pass_take     = 1'b0;
    state_take    = 1'b0;
    buf_push      = 1'b0;
    rec_data_push = 1'b0;
    if (beat_v) begin
      if (in_pass_q && !end_seen_q) begin
        unique case (beat.kind)
          FE_TRI: begin
            if (buf_space && (!beat.first || rec_data_ready)) begin
              beat_take     = 1'b1;
              buf_push      = 1'b1;
              rec_data_push = beat.first;
            end
          end
          FE_STATE: begin
            if (buf_space && state_v) begin
              beat_take  = 1'b1;
              state_take = 1'b1;
              buf_push   = 1'b1;
            end
          end
          FE_PASS_END: begin
            if (buf_space) begin
              beat_take = 1'b1;
              buf_push  = 1'b1;
            end
          end
          default: begin
            // A pass cannot begin inside a pass; keep the side port aligned
            if (pass_v) begin
              beat_take = 1'b1;
              pass_take = 1'b1;
            end
          end
        endcase
      end else if (!in_pass_q && phase_q == PhIdle) begin
        unique case (beat.kind)
          FE_PASS_BEGIN: begin
            if (pass_v) begin
              beat_take = 1'b1;
              pass_take = 1'b1;
            end
          end
          FE_STATE: begin
            if (state_v) begin
              beat_take  = 1'b1;
              state_take = 1'b1;
            end
          end
          default: begin
            beat_take = 1'b1;
          end
        endcase
      end
    end
  end

  assign buf_in.kind     = beat.kind;
  assign buf_in.first    = beat.first;
  assign buf_in.last     = beat.last;
  assign buf_in.rec_kind = beat.rec_kind;
  assign buf_in.hit      = beat.hit;

  // ---------------------------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------------------------

  logic credit_ok_q;
  lw_issue_t issue_next;
  lw_issue_t issue_out;
  logic buf_empty;

  logic hits_complete;
  logic hits_pass_end;
  logic hits_fail;
  logic [3:0] hits_keep;
  logic hits_ring_error;
  logic hits_busy;

  dm_lw_issue u_issue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (buf_push),
      .beat_i      (buf_in),
      .space_o     (buf_space),
      .empty_o     (buf_empty),
      .enable_i    ((phase_q == PhRun) && credit_ok_q),
      .bins_x_i    (bins_x_q),
      .bins_y_i    (bins_y_q),
      .half_x_i    (half_x_q),
      .complete_i  (hits_complete),
      .fail_i      (hits_fail),
      .keep_i      (hits_keep),
      .issue_next_o(issue_next),
      .issue_o     (issue_out)
  );

  // ---------------------------------------------------------------------------------------------
  // Hit pipeline
  // ---------------------------------------------------------------------------------------------

  logic ring_reset;
  logic ring_drop;
  logic ext_wr_next;
  logic [LW_BANKS-1:0] ext_wr_mask_next;
  logic [LW_TABLE_ADDR_W-1:0] ext_addr_next;
  logic ext_rd_next;
  logic [1:0] ext_rd_bank_next;
  lw_tail_t ext_rd_data;
  lw_comb_op_t [LW_BANKS-1:0] hits_op;
  logic [LW_BANKS-1:0][LW_SLOT_W-1:0] comb_slot_next;
  logic [LW_BANKS-1:0][LW_LANE_W-1:0] comb_lane_next;
  logic flush_next;
  logic [LW_SLOT_W-1:0] flush_slot_next;
  logic rec_info_valid;
  lw_rec_info_t rec_info;

  dm_lw_hits #(
      .TableWords(TableWords)
  ) u_hits (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .issue_i           (issue_out),
      .issue_next_i      (issue_next),
      .ring_reset_i      (ring_reset),
      .ring_drop_i       (ring_drop),
      .hdr_lines_i       (hdr_lines_q),
      .end_line_i        (end_line),
      .ext_wr_next_i     (ext_wr_next),
      .ext_wr_mask_next_i(ext_wr_mask_next),
      .ext_addr_next_i   (ext_addr_next),
      .ext_rd_next_i     (ext_rd_next),
      .ext_rd_bank_next_i(ext_rd_bank_next),
      .ext_rd_data_o     (ext_rd_data),
      .flush_next_i      (flush_next),
      .flush_slot_next_i (flush_slot_next),
      .comb_op_o         (hits_op),
      .comb_slot_next_o  (comb_slot_next),
      .comb_lane_next_o  (comb_lane_next),
      .rec_info_valid_o  (rec_info_valid),
      .rec_info_o        (rec_info),
      .complete_o        (hits_complete),
      .pass_end_o        (hits_pass_end),
      .fail_o            (hits_fail),
      .fail_keep_o       (hits_keep),
      .ring_error_o      (hits_ring_error),
      .busy_o            (hits_busy)
  );

  // ---------------------------------------------------------------------------------------------
  // Write combining
  // ---------------------------------------------------------------------------------------------

  logic [LW_SLOT_W:0] flush_idx_q;
  logic flush_fire;
  logic flush_enter;
  logic flush_leave;
  logic pipe_idle;
  lw_comb_op_t [LW_BANKS-1:0] comb_op;
  logic [LW_BANKS-1:0] comb_out_valid;
  comb_group_t comb_out;
  logic [LW_BANKS-1:0] comb_open;

  assign flush_fire  = (phase_q == PhFlush) && credit_ok_q && !flush_idx_q[LW_SLOT_W];
  assign flush_enter = (phase_q == PhDrain) && pipe_idle;
  assign flush_leave = (phase_q == PhFlush) && flush_idx_q[LW_SLOT_W];

  // Each bank has its own copy of the flush phase, decoded a clock early, because a shared
  // decode of phase_q was too slow for the fan-out. The copies must not be merged by synthesis.
  (* dont_touch = "true" *) logic [LW_BANKS-1:0] flush_sel_q;

  assign flush_next      = flush_enter || (flush_sel_q[0] && !flush_leave);
  assign flush_slot_next = flush_enter ? '0 : flush_idx_q[LW_SLOT_W-1:0] + LW_SLOT_W'(flush_fire);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_sel_q <= '0;
    end else if (flush_enter) begin
      flush_sel_q <= '1;
    end else if (flush_leave) begin
      flush_sel_q <= '0;
    end
  end

  // The hit pipeline is empty while we flush and already holds the flush slot, so a flush only
  // takes over the valid and flush fields of each bank. The other fields keep their last values,
  // which a flush never uses.
  always_comb begin
    for (int unsigned b = 0; b < LW_BANKS; b++) begin
      comb_op[b] = hits_op[b];
      comb_op[b].valid = hits_op[b].valid
          || (flush_sel_q[b] && credit_ok_q && !flush_idx_q[LW_SLOT_W]);
      comb_op[b].flush = flush_sel_q[b];
    end
  end

  for (genvar b = 0; b < LW_BANKS; b++) begin : gen_combine
    dm_lw_combine u_combine (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .op_i       (comb_op[b]),
        .slot_next_i(comb_slot_next[b]),
        .lane_next_i(comb_lane_next[b]),
        .out_valid_o(comb_out_valid[b]),
        .out_o      (comb_out[b]),
        .open_o     (comb_open[b])
    );
  end

  logic [LW_BANKS-1:0] out_fifo_ready;
  logic [LW_BANKS-1:0] out_fifo_valid;
  logic [LW_BANKS-1:0] out_fifo_pop;
  comb_group_t out_fifo_data;
  logic [$clog2(OutDepth+1)-1:0] out_fifo_count[LW_BANKS];
  logic [LW_BANKS-1:0] out_fifo_room;
  logic [LW_BANKS-1:0] out_fifo_empty;

  for (genvar b = 0; b < LW_BANKS; b++) begin : gen_out_fifo
    dm_fifo_ram #(
        .T    (lw_comb_out_t),
        .DEPTH(OutDepth)
    ) u_out_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (comb_out_valid[b]),
        .in_ready_o (out_fifo_ready[b]),
        .in_data_i  (comb_out[b]),
        .out_valid_o(out_fifo_valid[b]),
        .out_ready_i(out_fifo_pop[b]),
        .out_data_o (out_fifo_data[b]),
        .count_o    (out_fifo_count[b])
    );

    assign out_fifo_room[b]  = (out_fifo_count[b] <= 5'(OutDepth - OutReserve));
    assign out_fifo_empty[b] = (out_fifo_count[b] == '0);
  end

  // ---------------------------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------------------------

  lw_rec_data_t rec_data;
  logic [$clog2(InfoDepth+1)-1:0] info_count;
  logic rec_out_valid;
  logic rec_out_ready;
  lw_line_t rec_out;
  logic rec_idle;
  logic rec_data_empty;

  assign rec_data.state  = cur_state_q;
  assign rec_data.record = beat.record;

  dm_lw_records #(
      .DATA_DEPTH(RecDepth),
      .INFO_DEPTH(InfoDepth)
  ) u_records (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .data_valid_i(rec_data_push),
      .data_ready_o(rec_data_ready),
      .data_i      (rec_data),
      .info_valid_i(rec_info_valid),
      .info_i      (rec_info),
      .info_count_o(info_count),
      .out_valid_o (rec_out_valid),
      .out_ready_i (rec_out_ready),
      .out_o       (rec_out),
      .idle_o      (rec_idle),
      .data_empty_o(rec_data_empty)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_ok_q <= 1'b0;
    end else begin
      credit_ok_q <= (&out_fifo_room) && (info_count <= 5'(InfoDepth - InfoReserve));
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Header dump
  // ---------------------------------------------------------------------------------------------

  logic dump_start;
  logic dump_rd_next;
  logic [1:0] dump_rd_bank_next;
  logic [LW_TABLE_ADDR_W-1:0] dump_rd_addr_next;
  logic hdr_valid;
  logic hdr_ready;
  lw_hdr_line_t hdr_line;
  logic dump_busy;

  dm_lw_dump u_dump (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (dump_start),
      .bins_x_i      (bins_x_q),
      .bins_y_i      (bins_y_q),
      .half_x_i      (half_x_q),
      .order_i       (pass_q.tile_order),
      .rd_next_o     (dump_rd_next),
      .rd_bank_next_o(dump_rd_bank_next),
      .rd_addr_next_o(dump_rd_addr_next),
      .rd_data_i     (ext_rd_data),
      .out_valid_o   (hdr_valid),
      .out_ready_i   (hdr_ready),
      .out_o         (hdr_line),
      .busy_o        (dump_busy)
  );

  // Table clearing and dump clears
  //
  // Entries below clean_q hold zero or an entry of the current job, because every dump clears
  // what it reads. After reset we clear upward from zero in every cycle in which neither the
  // hits nor the dump use the table, and a pass that needs more of it waits in PhClear. A pass
  // never touches entries at or above the mark, so clearing them during a pass is safe. The
  // table takes its addresses a clock ahead, so a sweep write is chosen in the cycle before it
  // lands, and clean_q moves past it in the cycle it lands.
  logic [SweepWidth:0] clean_q;
  logic [SweepWidth:0] clean_next;
  logic sweep_q;
  logic sweep_next;
  logic table_ready;

  assign clean_next = clean_q + (SweepWidth + 1)'(sweep_q);
  assign sweep_next  = !clean_next[SweepWidth] && !dump_rd_next && !issue_next.valid &&
                       !issue_out.valid && !hits_busy;
  assign table_ready = clean_q[SweepWidth] || ((2 * LW_GRID_W - 2)'(clean_q) >= grid_entries_q);

  // A sweep never meets a dump read, so the address is chosen by the dump's register alone
  assign ext_rd_next = dump_rd_next;
  assign ext_rd_bank_next = dump_rd_bank_next;
  assign ext_addr_next = dump_rd_next ? dump_rd_addr_next : clean_next[SweepWidth-1:0];
  assign ext_wr_next = sweep_next || dump_rd_next;
  assign ext_wr_mask_next = sweep_next ? '1 : (LW_BANKS'(dump_rd_next) << dump_rd_bank_next);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q <= 1'b0;
    end else begin
      sweep_q <= sweep_next;
    end
  end

  logic issue_dirty;

  always_comb begin
    issue_dirty = 1'b0;
    for (int unsigned b = 0; b < LW_BANKS; b++) begin
      if (issue_out.valid && issue_out.bank[b].valid &&
          ({1'b0, issue_out.bank[b].addr} >= clean_q)) begin
        issue_dirty = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Write port
  // ---------------------------------------------------------------------------------------------

  logic out_idle;
  logic b_error;

  dm_lw_out u_out (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ring_base_line_i(pass_q.ring_base[ADDR_W-1:LINE_SHIFT]),
      .comb_valid_i    (out_fifo_valid),
      .comb_ready_o    (out_fifo_pop),
      .comb_i          (out_fifo_data),
      .rec_valid_i     (rec_out_valid),
      .rec_ready_o     (rec_out_ready),
      .rec_i           (rec_out),
      .hdr_valid_i     (hdr_valid),
      .hdr_ready_o     (hdr_ready),
      .hdr_i           (hdr_line),
      .wr_req_valid_o  (wr_req_valid_o),
      .wr_req_ready_i  (wr_req_ready_i),
      .wr_req_o        (wr_req_o),
      .wr_rsp_valid_i  (wr_rsp_valid_i),
      .wr_rsp_i        (wr_rsp_i),
      .idle_o          (out_idle),
      .error_o         (b_error)
  );

  // ---------------------------------------------------------------------------------------------
  // Jobs
  // ---------------------------------------------------------------------------------------------

  logic partial_q;
  logic first_job_q;
  logic job_error_q;
  logic [31:0] job_id_q;
  logic [JobsWidth-1:0] jobs_out_q;
  logic job_push;
  logic job_in_ready;
  job_t job_in;
  logic [1:0] job_count;

  assign job_in.pass          = pass_q;
  assign job_in.job_id        = job_id_q;
  assign job_in.first_of_pass = first_job_q;
  assign job_in.partial       = partial_q;
  assign job_in.last_of_pass  = !partial_q;
  assign job_in.error         = job_error_q;

  assign job_push             = (phase_q == PhPush) && job_in_ready;

  dm_fifo #(
      .T    (job_t),
      .DEPTH(2)
  ) u_jobs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (job_push),
      .in_ready_o (job_in_ready),
      .in_data_i  (job_in),
      .out_valid_o(job_valid_o),
      .out_ready_i(job_ready_i),
      .out_data_o (job_o),
      .count_o    (job_count)
  );

  // ---------------------------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------------------------

  logic all_written;
  logic setup_error;

  assign pipe_idle = !hits_busy && !(|comb_out_valid);
  assign all_written = pipe_idle && (&out_fifo_empty) && rec_idle && !dump_busy && out_idle;
  assign setup_error = (phase_q == PhSetup) && (setup_step_q == 2'd3) && (end_line < hdr_lines_q);
  assign ring_reset  = ((phase_q == PhSetup) && (setup_step_q == 2'd3)) ||
                       ((phase_q == PhReads) && (jobs_out_q == '0));
  assign ring_drop = setup_error;
  assign dump_start = (phase_q == PhFlush) && flush_idx_q[LW_SLOT_W] && hdr_fits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q        <= PhIdle;
      clean_q        <= '0;
      in_pass_q      <= 1'b0;
      end_seen_q     <= 1'b0;
      pass_q         <= '0;
      bins_x_q       <= '0;
      bins_y_q       <= '0;
      half_x_q       <= '0;
      half_y_q       <= '0;
      bins_q         <= '0;
      grid_entries_q <= '0;
      hdr_lines_q    <= '0;
      hdr_fits_q     <= 1'b0;
      setup_step_q   <= '0;
      cur_state_q    <= '0;
      flush_idx_q    <= '0;
      partial_q      <= 1'b0;
      first_job_q    <= 1'b0;
      job_error_q    <= 1'b0;
      job_id_q       <= '0;
      jobs_out_q     <= '0;
    end else begin
      if (state_take) begin
        cur_state_q <= state_head;
      end
      if (sweep_q) begin
        clean_q <= clean_q + 1'b1;
      end
      if (beat_take && beat.kind == FE_PASS_END && in_pass_q) begin
        end_seen_q <= 1'b1;
      end
      jobs_out_q <= jobs_out_q + JobsWidth'(job_push) - JobsWidth'(job_reads_done_i);
      if (hits_ring_error || setup_error || b_error) begin
        job_error_q <= 1'b1;
      end

      unique case (phase_q)
        PhIdle: begin
          if (pass_take) begin
            pass_q       <= pass_head;
            in_pass_q    <= 1'b1;
            end_seen_q   <= 1'b0;
            first_job_q  <= 1'b1;
            setup_step_q <= '0;
            phase_q      <= PhSetup;
          end
        end
        PhSetup: begin
          setup_step_q <= setup_step_q + 1'b1;
          unique case (setup_step_q)
            2'd0: begin
              bins_x_q <= LW_GRID_W'((pass_q.width + 13'(BIN_PX - 1)) >> BIN_SHIFT);
              bins_y_q <= LW_GRID_W'((pass_q.height + 13'(BIN_PX - 1)) >> BIN_SHIFT);
              half_x_q <= (LW_GRID_W - 1)'((pass_q.width + 13'(2 * BIN_PX - 1)) >> (BIN_SHIFT + 1));
              half_y_q <= (LW_GRID_W - 1)'((pass_q.height + 13'(2 * BIN_PX - 1)) >> (BIN_SHIFT + 1));
            end
            2'd1: begin
              bins_q         <= bins_x_q * bins_y_q;
              grid_entries_q <= half_x_q * half_y_q;
            end
            2'd2: begin
              hdr_lines_q <= RING_LINE_W'((RING_LINE_W'(bins_q) + RING_LINE_W'(7)) >> 3);
            end
            default: begin
              hdr_fits_q <= !(end_line < hdr_lines_q);
              phase_q    <= table_ready ? PhRun : PhClear;
            end
          endcase
        end
        PhClear: begin
          if (table_ready) begin
            phase_q <= PhRun;
          end
        end
        PhRun: begin
          if (hits_fail) begin
            partial_q <= 1'b1;
            phase_q   <= PhDrain;
          end else if (hits_pass_end) begin
            partial_q <= 1'b0;
            phase_q   <= PhDrain;
          end
        end
        PhDrain: begin
          if (pipe_idle) begin
            flush_idx_q <= '0;
            phase_q     <= PhFlush;
          end
        end
        PhFlush: begin
          if (flush_fire) begin
            flush_idx_q <= flush_idx_q + 1'b1;
          end
          if (flush_idx_q[LW_SLOT_W]) begin
            phase_q <= PhDump;
          end
        end
        PhDump: begin
          if (!dump_busy && !dump_start) begin
            phase_q <= PhWait;
          end
        end
        PhWait: begin
          if (all_written) begin
            phase_q <= PhPush;
          end
        end
        PhPush: begin
          if (job_push) begin
            job_id_q    <= job_id_q + 1'b1;
            first_job_q <= 1'b0;
            job_error_q <= 1'b0;
            if (partial_q) begin
              phase_q <= PhReads;
            end else begin
              in_pass_q  <= 1'b0;
              end_seen_q <= 1'b0;
              phase_q    <= PhIdle;
            end
          end
        end
        PhReads: begin
          if (jobs_out_q == '0) begin
            phase_q <= PhRun;
          end
        end
        default: begin
          phase_q <= PhIdle;
        end
      endcase
    end
  end

  // Pulses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      partial_o     <= 1'b0;
      partial_irq_o <= 1'b0;
      ring_error_o  <= 1'b0;
    end else begin
      partial_o     <= job_push && partial_q;
      partial_irq_o <= job_push && partial_q && pass_q.partial_irq_en;
      ring_error_o  <= hits_ring_error || setup_error;
    end
  end

  // Busy only with work that goes on without further input. An open pass that waits for beats,
  // with nothing in its pipeline and its combining lines still open, is not busy, so that the
  // block can be idle at a stop inside a pass.
  logic phase_busy;
  logic pipe_busy;

  assign phase_busy = !(phase_q inside {PhIdle, PhRun}) || !clean_q[SweepWidth];
  assign pipe_busy  = beat_v || pass_v || state_v || !buf_empty || hits_busy || (|comb_out_valid);
  assign busy_o = phase_busy || pipe_busy || !(&out_fifo_empty) || !rec_idle || !rec_data_empty ||
                  !out_idle || (job_count != '0);

  // Checks
  `DM_ASSERT_STABLE_HS(a_beat_stable, beat_valid_i, beat_ready_o, beat_i)
  `DM_ASSERT_STABLE_HS(a_pass_stable, pass_valid_i, pass_ready_o, pass_i)
  `DM_ASSERT_STABLE_HS(a_state_stable, state_valid_i, state_ready_o, state_i)
  `DM_ASSERT_STABLE_HS(a_job_stable, job_valid_o, job_ready_i, job_o)
  `DM_ASSERT_STABLE_HS(a_req_stable, wr_req_valid_o, wr_req_ready_i, wr_req_o)
  `DM_ASSERT(a_out_fifo_room, (comb_out_valid & ~out_fifo_ready) == '0)
  `DM_ASSERT_IMPL(a_rec_data_room, rec_data_push, rec_data_ready)
  `DM_ASSERT_NEVER(a_reads_done_extra, job_reads_done_i && (jobs_out_q == '0) && !job_push)
  `DM_ASSERT_IMPL(a_fail_in_run, hits_fail, phase_q == PhRun)
  `DM_ASSERT_IMPL(a_pass_end_in_run, hits_pass_end, phase_q == PhRun)
  `DM_ASSERT(a_flush_sel, flush_sel_q == {LW_BANKS{phase_q == PhFlush}})
  `DM_ASSERT_NEVER(a_flush_quiet, flush_sel_q[0] && hits_busy)
  for (genvar b = 0; b < LW_BANKS; b++) begin : gen_flush_checks
    `DM_ASSERT_IMPL(a_flush_slot, flush_sel_q[b],
                    hits_op[b].slot == flush_idx_q[LW_SLOT_W-1:0] || flush_idx_q[LW_SLOT_W])
  end
  `DM_ASSERT_NEVER(a_sweep_dump, sweep_next && dump_rd_next)
  `DM_ASSERT_NEVER(a_dump_clean, dump_rd_next && ({1'b0, dump_rd_addr_next} >= clean_q))
  `DM_ASSERT_NEVER(a_sweep_range, sweep_q && clean_q[SweepWidth])
  `DM_ASSERT_NEVER(a_issue_clean, issue_dirty)
  `DM_ASSERT_IMPL(a_lines_closed_out_of_pass, (phase_q == PhIdle) && !in_pass_q, comb_open == '0)
  `DM_COVER(c_partial_push, job_push && partial_q)
  `DM_COVER(c_idle_in_pass, in_pass_q && (|comb_open) && !busy_o)

endmodule
