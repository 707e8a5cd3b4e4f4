// List writer testbench: generated beat streams, a memory model behind client 1, ring checks
// against the reference model at every job. Without +scenario the seed picks the scenario:
// (seed - 1) mod 5 gives random, partial, reset, perf, errors. Scenarios 5 (startup) and
// 6 (pause) are only chosen by +scenario.

module tb_list_writer;
  import dm_tbr_pkg::*;

  import "DPI-C" function void lw_init(
    int seed,
    int scenario,
    int passes,
    int state_bits,
    int lat_min,
    int lat_max,
    int screen_lsb,
    int homog_lsb
  );
  import "DPI-C" function int lw_peek_beat(
    output int kind,
    output int first,
    output int last,
    output int rec_kind,
    output bit [1023:0] record,
    output bit [63:0] hits
  );
  import "DPI-C" function void lw_pop_beat(longint cycle);
  import "DPI-C" function int lw_peek_pass(
    output int width,
    output int height,
    output longint base,
    output int size,
    output int order,
    output int irq_en
  );
  import "DPI-C" function void lw_pop_pass();
  import "DPI-C" function int lw_peek_state(output bit [319:0] state);
  import "DPI-C" function void lw_pop_state();
  import "DPI-C" function int lw_beat_paused();
  import "DPI-C" function void lw_resume();
  import "DPI-C" function void lw_mem_write(
    longint line,
    int tag,
    bit [511:0] data,
    bit [63:0] strb
  );
  import "DPI-C" function int lw_mem_tick(
    output int tag,
    output int resp
  );
  import "DPI-C" function int lw_outstanding();
  import "DPI-C" function void lw_job(
    longint base,
    int size,
    int width,
    int height,
    int order,
    int job_id,
    int first,
    int partial,
    int last,
    int err
  );
  import "DPI-C" function void lw_reset();
  import "DPI-C" function int lw_done();
  import "DPI-C" function int lw_final(
    int partials,
    int partial_irqs,
    int ring_errors,
    int resets
  );

  // A beat offered after reset must be taken by this clock
  localparam longint StartCycles = 3;
  // A writer that gets no input finishes its work within this many clocks
  localparam int PauseLimit = 10000;

  logic clk;
  // The testbench counts reset cycles on the clock that the design resets asynchronously
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n = 1'b0;
  /* verilator lint_on SYNCASYNCNET */
  int reset_hold = 4;

  logic beat_valid;
  logic beat_ready;
  bin_beat_t beat;
  logic pass_valid;
  logic pass_ready;
  pass_state_t pass;
  logic state_valid;
  logic state_ready;
  be_state_t state;
  logic wr_req_valid;
  logic wr_req_ready;
  mem_wr_req_t wr_req;
  logic wr_rsp_valid;
  mem_wr_rsp_t wr_rsp;
  logic job_valid;
  logic job_ready;
  job_t job;
  logic job_reads_done;
  logic partial;
  logic partial_irq;
  logic ring_error;
  logic busy;

  dm_list_writer u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .beat_valid_i    (beat_valid),
      .beat_ready_o    (beat_ready),
      .beat_i          (beat),
      .pass_valid_i    (pass_valid),
      .pass_ready_o    (pass_ready),
      .pass_i          (pass),
      .state_valid_i   (state_valid),
      .state_ready_o   (state_ready),
      .state_i         (state),
      .wr_req_valid_o  (wr_req_valid),
      .wr_req_ready_i  (wr_req_ready),
      .wr_req_o        (wr_req),
      .wr_rsp_valid_i  (wr_rsp_valid),
      .wr_rsp_i        (wr_rsp),
      .job_valid_o     (job_valid),
      .job_ready_i     (job_ready),
      .job_o           (job),
      .job_reads_done_i(job_reads_done),
      .partial_o       (partial),
      .partial_irq_o   (partial_irq),
      .ring_error_o    (ring_error),
      .busy_o          (busy)
  );

  // Settings
  int seed = 1;
  int scenario = 0;
  int passes = 10;
  int wr_ready_pct = 70;
  int gap_pct = 20;
  int job_ready_pct = 50;
  int lat_min = 1;
  int lat_max = 200;
  int reads_delay = 300;
  int reset_count = 0;
  int reset_min = 4000;
  int reset_spread = 8000;
  longint max_cycles = 2000000;

  // Counters
  longint cycle = 0;
  longint since_reset = 0;
  logic taken_since_reset = 1'b0;
  longint next_reset = 0;
  longint last_progress = 0;
  int resets_done = 0;
  int partials = 0;
  int partial_irqs = 0;
  int ring_errors = 0;
  int pauses = 0;
  int pause_cycles = 0;
  int quiet_cycles = 0;
  int pause_hold = 100;
  int tb_errors = 0;
  logic job_valid_q;
  longint reads_due[$];
  logic finished = 1'b0;

  function automatic int chance(int pct);
    return ($urandom_range(99) < pct) ? 1 : 0;
  endfunction

  function automatic int lsb_of_screen_state_line();
    screen_record_t r;
    r = '0;
    r.state_line = 1;
    for (int i = 0; i < 512; i++) begin
      if (r[i]) return i;
    end
    return -1;
  endfunction

  function automatic int lsb_of_homog_state_line();
    homog_record_t r;
    r = '0;
    r.state_line = 1;
    for (int i = 0; i < 1024; i++) begin
      if (r[i]) return i;
    end
    return -1;
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    void'($value$plusargs("seed=%d", seed));
    scenario = (seed - 1) % 5;
    void'($value$plusargs("scenario=%d", scenario));

    // Defaults of each scenario
    if (scenario == 2) reset_count = 3;
    if (scenario == 3) begin
      passes = 2;
      lat_min = 150;
      lat_max = 150;
      gap_pct = 0;
      job_ready_pct = 100;
    end
    // Resets land anywhere, also while a pass waits for the bin table to be cleared
    if (scenario == 5) begin
      reset_count = 4;
      reset_min = 20;
      reset_spread = 6000;
      gap_pct = 0;
    end

    void'($value$plusargs("passes=%d", passes));
    void'($value$plusargs("wr_ready_pct=%d", wr_ready_pct));
    void'($value$plusargs("gap_pct=%d", gap_pct));
    void'($value$plusargs("job_ready_pct=%d", job_ready_pct));
    void'($value$plusargs("lat_min=%d", lat_min));
    void'($value$plusargs("lat_max=%d", lat_max));
    void'($value$plusargs("reads_delay=%d", reads_delay));
    void'($value$plusargs("resets=%d", reset_count));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    // The measured scenario is one strip pass and one scattered pass
    if (scenario == 3) passes = 2;
    void'($urandom(seed));
    lw_init(seed, scenario, passes, $bits(be_state_t), lat_min, lat_max, lsb_of_screen_state_line(),
            lsb_of_homog_state_line());
  end

  task automatic drop_inputs();
    beat_valid <= 1'b0;
    pass_valid <= 1'b0;
    state_valid <= 1'b0;
    wr_req_ready <= 1'b0;
    wr_rsp_valid <= 1'b0;
    job_ready <= 1'b0;
    job_reads_done <= 1'b0;
  endtask

  always @(posedge clk) begin
    // DPI outputs are whole words of which only the low bits are used
    /* verilator lint_off UNUSEDSIGNAL */
    int kind, first, last, rec_kind, width, height, size, order, irq_en, tag, resp;
    bit [1023:0] record;
    bit [63:0] hits;
    bit [319:0] state_bits;
    longint base;
    /* verilator lint_on UNUSEDSIGNAL */
    logic beat_free, pass_free, state_free, handed;

    cycle++;
    if (reset_hold > 0) begin
      reset_hold--;
      rst_n <= 1'b0;
    end else begin
      rst_n <= 1'b1;
    end
    if (!rst_n) begin
      since_reset = 0;
      taken_since_reset = 1'b0;
      drop_inputs();
      // The first edge applies a reset that was low from time zero
      if (cycle > 1 && (wr_req_valid || job_valid || beat_ready || pass_ready || state_ready ||
                        partial || ring_error)) begin
        $display("ERROR: an output is active in reset");
        tb_errors++;
      end
    end else if (!finished) begin
      since_reset++;

      // Work that keeps the writer busy
      if (!busy && (lw_outstanding() != 0 || job_valid)) begin
        $display("ERROR: busy low with %0d writes in flight and job_valid %0b", lw_outstanding(),
                 job_valid);
        tb_errors++;
      end

      // Input right after reset
      if (!taken_since_reset && since_reset >= StartCycles && !beat_ready) begin
        $display("ERROR: beat_ready low %0d cycles after reset with no beat taken", since_reset);
        tb_errors++;
      end

      // Beats
      handed = (beat_valid && beat_ready) || (pass_valid && pass_ready) ||
               (state_valid && state_ready);
      beat_free = !beat_valid;
      if (beat_valid && beat_ready) begin
        if (!taken_since_reset && gap_pct == 0 && since_reset > StartCycles) begin
          $display("ERROR: first beat taken %0d cycles after reset", since_reset);
          tb_errors++;
        end
        taken_since_reset = 1'b1;
        lw_pop_beat(cycle);
        beat_free = 1'b1;
        last_progress = cycle;
      end
      // A pause holds the next beat back, as a stopped command processor would. The writer must
      // then finish its work and stay idle with the pass open until the stream resumes.
      if (beat_free && lw_beat_paused() != 0) begin
        beat_valid <= 1'b0;
        pause_cycles++;
        if (handed) begin
          quiet_cycles = 0;
        end else if (!busy) begin
          quiet_cycles++;
        end else if (quiet_cycles != 0) begin
          $display("ERROR: busy rose %0d cycles into a pause with no input", quiet_cycles);
          tb_errors++;
          quiet_cycles = 0;
        end
        if (quiet_cycles >= pause_hold || pause_cycles > PauseLimit) begin
          if (quiet_cycles == 0) begin
            $display("ERROR: busy still high %0d cycles into pause %0d with no input",
                     pause_cycles, pauses);
            tb_errors++;
          end
          pauses++;
          pause_cycles = 0;
          quiet_cycles = 0;
          pause_hold = $urandom_range(1, 300);
          last_progress = cycle;
          lw_resume();
        end
      end else if (beat_free) begin
        if (chance(
                gap_pct
            ) == 0 && lw_peek_beat(
                kind, first, last, rec_kind, record, hits
            ) != 0) begin
          beat_valid    <= 1'b1;
          beat.kind     <= fe_kind_e'(kind);
          beat.area     <= '0;
          beat.first    <= first[0];
          beat.last     <= last[0];
          beat.rec_kind <= record_kind_e'(rec_kind[0]);
          beat.record   <= record;
          beat.hit      <= hits[59:0];
        end else begin
          beat_valid <= 1'b0;
        end
      end

      // Pass side port
      pass_free = !pass_valid;
      if (pass_valid && pass_ready) begin
        lw_pop_pass();
        pass_free = 1'b1;
      end
      if (pass_free) begin
        if (chance(
                gap_pct
            ) == 0 && lw_peek_pass(
                width, height, base, size, order, irq_en
            ) != 0) begin
          pass_state_t p;
          p = '0;
          p.width = PIX_W'(width);
          p.height = PIX_W'(height);
          p.ring_base = ADDR_W'(base);
          p.ring_size = RING_OFFSET_W'(size);
          p.tile_order = tile_order_e'(order);
          p.partial_irq_en = irq_en[0];
          pass_valid <= 1'b1;
          pass <= p;
        end else begin
          pass_valid <= 1'b0;
        end
      end

      // State side port
      state_free = !state_valid;
      if (state_valid && state_ready) begin
        lw_pop_state();
        state_free = 1'b1;
      end
      if (state_free) begin
        if (chance(gap_pct) == 0 && lw_peek_state(state_bits) != 0) begin
          state_valid <= 1'b1;
          state <= be_state_t'(state_bits[$bits(be_state_t)-1:0]);
        end else begin
          state_valid <= 1'b0;
        end
      end

      // Memory
      if (wr_req_valid && wr_req_ready) begin
        lw_mem_write(longint'(wr_req.line), int'(wr_req.tag), wr_req.data, wr_req.strb);
        last_progress = cycle;
      end
      wr_req_ready <= chance(wr_ready_pct) != 0;
      if (lw_mem_tick(tag, resp) != 0) begin
        wr_rsp_valid <= 1'b1;
        wr_rsp.tag   <= MEM_TAG_W'(tag);
        wr_rsp.resp  <= axi_resp_e'(resp[1:0]);
      end else begin
        wr_rsp_valid <= 1'b0;
      end

      // Jobs
      if (job_valid && !job_valid_q && lw_outstanding() != 0) begin
        $display("ERROR: job %0d handed over with writes in flight", job.job_id);
        tb_errors++;
      end
      if (job_valid && job_ready) begin
        longint due;
        lw_job(longint'(job.pass.ring_base), int'(job.pass.ring_size), int'(job.pass.width),
               int'(job.pass.height), int'(job.pass.tile_order), int'(job.job_id),
               int'(job.first_of_pass), int'(job.partial), int'(job.last_of_pass), int'(job.error));
        due = cycle + 1 + longint'($urandom_range(reads_delay));
        if (reads_due.size() != 0 && due <= reads_due[$]) due = reads_due[$] + 1;
        reads_due.push_back(due);
        last_progress = cycle;
      end
      job_ready <= chance(job_ready_pct) != 0;
      if (reads_due.size() != 0 && reads_due[0] <= cycle) begin
        void'(reads_due.pop_front());
        job_reads_done <= 1'b1;
      end else begin
        job_reads_done <= 1'b0;
      end

      // Pulses
      partials += int'(partial);
      partial_irqs += int'(partial_irq);
      ring_errors += int'(ring_error);

      // Reset in traffic
      if (resets_done < reset_count && next_reset == 0) begin
        next_reset = cycle + longint'(reset_min) + longint'($urandom_range(reset_spread));
      end
      if (next_reset != 0 && cycle >= next_reset && busy && beat_valid) begin
        $display("reset in traffic at cycle %0d", cycle);
        rst_n <= 1'b0;
        reset_hold = 3;
        resets_done++;
        next_reset = 0;
        reads_due.delete();
        lw_reset();
        drop_inputs();
      end

      // End
      if (lw_done() != 0 && !busy && !job_valid && reads_due.size() == 0) begin
        int errors;
        finished = 1'b1;
        errors   = lw_final(partials, partial_irqs, ring_errors, resets_done) + tb_errors;
        if (resets_done < reset_count) begin
          $display("ERROR: %0d of %0d resets happened in traffic", resets_done, reset_count);
          errors++;
        end
        if (scenario == 6) begin
          $display("%0d pauses in open passes", pauses);
          if (pauses < passes) begin
            $display("ERROR: %0d pauses for %0d passes", pauses, passes);
            errors++;
          end
        end
        if (errors == 0) begin
          $display("list writer scenario %0d seed %0d: %0d cycles PASS", scenario, seed, cycle);
          $finish;
        end else begin
          $display("list writer scenario %0d seed %0d: %0d errors FAIL", scenario, seed, errors);
          $fatal(1);
        end
      end
      if (cycle > max_cycles || cycle - last_progress > 200000) begin
        finished = 1'b1;
        $display("list writer scenario %0d seed %0d: no progress at cycle %0d FAIL", scenario,
                 seed, cycle);
        void'(lw_final(partials, partial_irqs, ring_errors, resets_done));
        $fatal(1);
      end
    end
    job_valid_q <= job_valid;
  end

endmodule
