// Tile fetcher testbench: random rings behind a 150-cycle memory, primitive stream checked
// against a reference walk of the lists, errors, reads-done order, reset and throughput

module tb_tile_fetch;

  import dm_tbr_pkg::*;
  import tb_tile_pkg::*;
  import dm_tile_fetch_pkg::*;

  localparam int unsigned RegionBytes = 1 << 20;
  localparam logic [ADDR_W-1:0] RegionBase = 40'h10_0000_0000;
  localparam longint Watchdog = 2_000_000;

  logic clk = 0;
  logic rst_n = 0;
  always #1 clk = !clk;

  // ---------------------------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------------------------

  logic tile_valid;
  logic tile_ready;
  tile_t tile;
  job_t [1:0] job_table;
  logic hdr_req_valid;
  logic hdr_req_ready;
  mem_rd_req_t hdr_req;
  logic hdr_rsp_valid;
  mem_rd_rsp_t hdr_rsp;
  logic rd_req_valid;
  logic rd_req_ready;
  mem_rd_req_t rd_req;
  logic [AXI_PORTS-1:0] rd_rsp_valid;
  mem_rd_rsp_t [AXI_PORTS-1:0] rd_rsp;
  logic prim_valid;
  logic prim_ready;
  bk_prim_t prim;
  logic job_reads_done;
  logic ptr_error_valid;
  axi_error_t ptr_error;
  logic busy;

  dm_tile_fetch u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .tile_valid_i     (tile_valid),
      .tile_ready_o     (tile_ready),
      .tile_i           (tile),
      .job_table_i      (job_table),
      .hdr_req_valid_i  (hdr_req_valid),
      .hdr_req_ready_o  (hdr_req_ready),
      .hdr_req_i        (hdr_req),
      .hdr_rsp_valid_o  (hdr_rsp_valid),
      .hdr_rsp_o        (hdr_rsp),
      .rd_req_valid_o   (rd_req_valid),
      .rd_req_ready_i   (rd_req_ready),
      .rd_req_o         (rd_req),
      .rd_rsp_valid_i   (rd_rsp_valid),
      .rd_rsp_i         (rd_rsp),
      .prim_valid_o     (prim_valid),
      .prim_ready_i     (prim_ready),
      .prim_o           (prim),
      .job_reads_done_o (job_reads_done),
      .ptr_error_valid_o(ptr_error_valid),
      .ptr_error_o      (ptr_error),
      .busy_o           (busy)
  );

  tb_tile_mem u_mem (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_valid_i(rd_req_valid),
      .req_ready_o(rd_req_ready),
      .req_i      (rd_req),
      .rsp_valid_o(rd_rsp_valid),
      .rsp_o      (rd_rsp)
  );

  // ---------------------------------------------------------------------------------------------
  // Scoreboard state
  // ---------------------------------------------------------------------------------------------

  typedef struct {
    bk_kind_e kind;
    tile_t tile;
    exp_prim_t prim;
    logic read_error;
    int job;
  } exp_item_t;

  exp_item_t expected[$];
  tile_t tiles_to_send[$];
  int errors = 0;
  longint cycle = 0;
  int jobs_started = 0;
  int jobs_read_done = 0;
  int items_left[int];
  logic region_open[2];

  // Pointer error bookkeeping per job and bin
  int reports[string];
  int descriptors[string];
  logic first_fail_oor[string];
  string bad_owner[logic [ADDR_W-1:0]];

  int ready_pct = 70;
  int tile_gap_pct = 20;

  // Throughput measurement
  longint first_prim_cycle;
  longint last_prim_cycle;
  int prims_seen = 0;
  longint tile_begin_cycle[$];
  longint tile_end_cycle[$];
  int tile_prims[$];
  longint cur_tile_prims;

  function automatic void fail(string msg);
    $display("ERROR at cycle %0d: %s", cycle, msg);
    errors++;
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------------------------
  // Tile driver with random gaps
  // ---------------------------------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_valid <= 1'b0;
    end else begin
      if (tile_valid && tile_ready) begin
        void'(tiles_to_send.pop_front());
        tile_valid <= 1'b0;
      end
      if ((!tile_valid || tile_ready) && tiles_to_send.size() > 0) begin
        if ($urandom_range(99) >= tile_gap_pct) begin
          tile_valid <= 1'b1;
          tile <= tiles_to_send[0];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Output checker
  // ---------------------------------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prim_ready <= 1'b0;
    end else begin
      prim_ready <= ($urandom_range(99) < ready_pct);
      if (prim_valid && prim_ready) begin
        exp_item_t e;
        if (expected.size() == 0) begin
          fail($sformatf("unexpected output kind %0d", prim.kind));
        end else begin
          e = expected.pop_front();
          items_left[e.job]--;
          if (prim.kind != e.kind)
            fail($sformatf(
                 "kind %0d, expected %0d (tile count %0d/%0d, prim %0d)",
                 prim.kind,
                 e.kind,
                 prim.tile.entry_count,
                 e.tile.entry_count,
                 cur_tile_prims
                 ));
          else if (prim.tile != e.tile)
            fail($sformatf(
                 "tile descriptor differs: count %0d/%0d head %h/%h",
                 prim.tile.entry_count,
                 e.tile.entry_count,
                 prim.tile.head_chunk,
                 e.tile.head_chunk
                 ));
          else if (e.kind == BK_PRIM) begin
            if (prim.rec_kind != e.prim.kind) fail("record kind differs");
            if (prim.record != e.prim.record) fail("record differs");
            if (prim.state != e.prim.state) fail("state differs");
            if (prim.read_error) fail("read_error set on a primitive");
          end else begin
            if (prim.read_error != e.read_error)
              fail($sformatf(
                   "read_error %0d, expected %0d (kind %0d)", prim.read_error, e.read_error, e.kind
                   ));
          end
        end
        if (prim.kind == BK_PRIM) begin
          if (prims_seen == 0) first_prim_cycle = cycle;
          last_prim_cycle = cycle;
          prims_seen++;
          cur_tile_prims++;
        end else if (prim.kind == BK_TILE_BEGIN) begin
          tile_begin_cycle.push_back(cycle);
          cur_tile_prims = 0;
        end else begin
          tile_end_cycle.push_back(cycle);
          tile_prims.push_back(int'(cur_tile_prims));
        end
      end
    end
  end

  // Reads done: in job order, nothing of the job outstanding, nothing of it requested later
  always @(posedge clk) begin
    if (rst_n && job_reads_done) begin
      int region;
      region = jobs_read_done % 2;
      if (jobs_read_done >= jobs_started) fail("job_reads_done for a job not started");
      else if (u_mem.outstanding_in(
              RegionBase[ADDR_W-1:LINE_SHIFT] + line_addr_t'(region * RegionBytes / 64),
              RegionBase[ADDR_W-1:LINE_SHIFT] + line_addr_t'((region + 1) * RegionBytes / 64)
          ) != 0)
        fail("job_reads_done with reads of the job outstanding");
      region_open[region] = 0;
      jobs_read_done++;
    end
    if (rst_n && rd_req_valid && rd_req_ready) begin
      longint region;
      region = longint'(rd_req.line - RegionBase[ADDR_W-1:LINE_SHIFT]) / (RegionBytes / 64);
      if (region >= 0 && region < 2 && !region_open[region])
        fail("read of a job after its job_reads_done");
    end
  end

  always @(posedge clk) begin
    if (rst_n && ptr_error_valid) begin
      if (ptr_error.client != CLIENT_FETCH || ptr_error.resp != AXI_DECERR)
        fail("pointer error with wrong client or response");
      if (!bad_owner.exists(ptr_error.addr))
        fail($sformatf("pointer error at unexpected address %h", ptr_error.addr));
      else reports[bad_owner[ptr_error.addr]]++;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Read-ahead cases reached, seen through the fetcher's list reader and record slots
  // ---------------------------------------------------------------------------------------------

  int ahead_taken = 0;
  int hole_homog = 0;
  int hole_bad_record = 0;
  int hole_failed_read = 0;
  int ahead_faults = 0;
  logic [3:0] last_item_tile;
  logic last_item_valid = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.u_list.ahead_start) ahead_taken++;
      if (u_dut.u_rec.u_slots.alloc_i && u_dut.u_rec.rs_prim) begin
        line_addr_t line;
        logic failed;
        line = u_dut.u_rec.rs_pass.ring_base[ADDR_W-1:LINE_SHIFT] +
            line_addr_t'(u_dut.u_rec.rs_line);
        failed = mem_errors.exists(line);
        if (u_dut.u_rec.u_slots.alloc_in_hole) begin
          if (u_dut.u_rec.rs_homog) hole_homog++;
          if (u_dut.u_rec.u_slots.alloc_error_i) hole_bad_record++;
          if (failed) hole_failed_read++;
        end
        if (u_dut.u_rec.u_slots.alloc_ahead_i && (u_dut.u_rec.u_slots.alloc_error_i || failed))
          ahead_faults++;
      end

      // Never ahead across a job's end: an early tile start comes while the tile started last
      // is still open, and belongs to the same job
      if (u_dut.item_valid && u_dut.item_ready) begin
        if (u_dut.item.kind == ITEM_BEGIN) begin
          if (u_dut.item.ahead && !last_item_valid)
            fail("next tile's first line went ahead with no tile in progress");
          else if (u_dut.item.ahead && u_dut.tile_info[u_dut.item.tile].job_slot !=
                   u_dut.tile_info[last_item_tile].job_slot)
            fail("next tile's first line went ahead across a job's end");
          last_item_tile  <= u_dut.item.tile;
          last_item_valid <= 1;
        end
        if (u_dut.item.kind == ITEM_END && u_dut.item.tile == last_item_tile) last_item_valid <= 0;
      end
    end else begin
      last_item_valid <= 0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Header forwarding: reads of a fixed region, checked on return
  // ---------------------------------------------------------------------------------------------

  localparam int unsigned HDR_TAGS_TB = 16;
  logic hdr_enable = 0;
  logic [HDR_TAGS_TB-1:0] hdr_busy;
  line_addr_t hdr_line[HDR_TAGS_TB];
  logic [1:0] hdr_beats[HDR_TAGS_TB];
  int hdr_returned = 0;
  localparam logic [ADDR_W-1:0] HdrBase = 40'h20_0000_0000;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_req_valid <= 1'b0;
      hdr_busy <= '0;
    end else begin
      if (hdr_req_valid && hdr_req_ready) hdr_req_valid <= 1'b0;
      if ((!hdr_req_valid || hdr_req_ready) && hdr_enable && $urandom_range(99) < 10) begin
        int t;
        t = $urandom_range(HDR_TAGS_TB - 1);
        if (!hdr_busy[t] && !(hdr_req_valid && !hdr_req_ready)) begin
          hdr_busy[t] <= 1'b1;
          hdr_line[t]  = HdrBase[ADDR_W-1:LINE_SHIFT] + line_addr_t'($urandom_range(63));
          hdr_beats[t] = 0;
          hdr_req_valid <= 1'b1;
          hdr_req.tag   <= 8'(t);
          hdr_req.line  <= hdr_line[t];
        end
      end
      if (hdr_rsp_valid) begin
        logic [LINE_W-1:0] data;
        if (hdr_rsp.tag >= HDR_TAGS_TB || !hdr_busy[hdr_rsp.tag]) begin
          fail($sformatf("header response with tag %0d not in flight", hdr_rsp.tag));
        end else begin
          data = mem_read(hdr_line[hdr_rsp.tag]);
          if (hdr_rsp.data != (hdr_rsp.last ? data[511:256] : data[255:0]))
            fail("header response data differs");
          hdr_beats[hdr_rsp.tag][hdr_rsp.last] = 1;
          if (hdr_beats[hdr_rsp.tag] == 2'b11) begin
            hdr_busy[hdr_rsp.tag] <= 1'b0;
            hdr_returned++;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Job construction
  // ---------------------------------------------------------------------------------------------

  typedef struct {
    int unsigned bin_total;
    int unsigned counts[];
    int unsigned homog_pct;
    int unsigned state_every;
    int unsigned tiles_per_bin;
    logic errors;
    logic marker;
    logic sequential;
    int unsigned tail_faults;
    int unsigned head_faults;
  } job_spec_t;

  function automatic tile_t make_tile(ring_builder rb, int unsigned b, int job, logic last);
    tile_t t;
    bin_header_t h;
    logic [255:0] r;
    h = rb.header(b);
    for (int i = 0; i < 8; i++) r[32*i+:32] = $urandom;
    t = tile_t'(r[$bits(tile_t)-1:0]);
    t.entry_count = h.entry_count;
    t.head_chunk = h.head_chunk;
    t.job_slot = 1'(job % 2);
    t.last_of_job = last;
    return t;
  endfunction

  // A record pointer outside the ring, a state pointer outside it, or a failed record read
  function automatic void fault(ring_builder rb, logic [ADDR_W-1:0] base, int unsigned idx,
                                record_kind_e kind);
    unique case ($urandom_range(3))
      0: rb.corrupt_record(idx);
      1: rb.corrupt_state(idx);
      2: mem_errors[base[ADDR_W-1:LINE_SHIFT]+line_addr_t'(rb.records[idx].line)] = AXI_SLVERR;
      default:
      mem_errors[base[ADDR_W-1:LINE_SHIFT] + line_addr_t'(rb.records[idx].line +
                    (kind == REC_HOMOGENEOUS ? 1 : 0))] = AXI_DECERR;
    endcase
  endfunction

  task automatic start_job(job_spec_t spec);
    ring_builder rb;
    int job;
    int region;
    logic [ADDR_W-1:0] base;
    int unsigned remaining[];
    int unsigned total;
    int unsigned live[$];
    tile_t descs[$];
    int unsigned desc_bin[$];
    job = jobs_started;
    region = job % 2;

    // The region and slot come back once the job two back is read and drained
    while ((jobs_read_done < job - 1) || (job >= 2 && items_left[job-2] != 0)) @(posedge clk);
    foreach (mem_errors[l]) begin
      if (l >= RegionBase[ADDR_W-1:LINE_SHIFT] + line_addr_t'(region * RegionBytes / 64) &&
          l < RegionBase[ADDR_W-1:LINE_SHIFT] + line_addr_t'((region + 1) * RegionBytes / 64))
        mem_errors.delete(l);
    end

    base = RegionBase + ADDR_W'(region * RegionBytes);
    rb = new(base, RegionBytes - 4096 * 64, spec.bin_total);
    remaining = new[spec.bin_total];
    total = 0;
    foreach (spec.counts[b]) begin
      remaining[b] = spec.counts[b];
      total += spec.counts[b];
    end
    rb.new_state();
    // Draws that sweep bin by bin: each primitive in one bin, states changing every few
    if (spec.sequential) begin
      int unsigned n;
      int unsigned idx;
      record_kind_e kind;
      n = 0;
      foreach (remaining[b]) begin
        while (remaining[b] != 0) begin
          int unsigned hit[$];
          hit.push_back(b);
          if (n % spec.state_every == spec.state_every - 1) rb.new_state();
          kind = REC_SCREEN;
          if (spec.homog_pct != 0 && $urandom_range(99) < spec.homog_pct) kind = REC_HOMOGENEOUS;
          idx = rb.add_prim(kind, hit);
          // Faults steered into a tile's last lines, where the next tile's first line can go
          // ahead of them, or into its first line, which is the one that goes ahead
          if ((spec.tail_faults != 0 && remaining[b] <= 24 &&
               $urandom_range(99) < spec.tail_faults) ||
              (spec.head_faults != 0 && spec.counts[b] - remaining[b] < 16 &&
               $urandom_range(99) < spec.head_faults))
            fault(rb, base, idx, kind);
          remaining[b]--;
          total--;
          n++;
        end
      end
    end
    while (total != 0) begin
      int unsigned  hits [$];
      int unsigned  n;
      int unsigned  idx;
      record_kind_e kind;
      live.delete();
      foreach (remaining[b]) if (remaining[b] != 0) live.push_back(b);
      n = $urandom_range(1, live.size() < 4 ? live.size() : 4);
      live.shuffle();
      for (int i = 0; i < n; i++) begin
        hits.push_back(live[i]);
        remaining[live[i]]--;
        total--;
      end
      if (spec.state_every != 0 && $urandom_range(spec.state_every - 1) == 0) rb.new_state();
      kind = ($urandom_range(99) < spec.homog_pct) ? REC_HOMOGENEOUS : REC_SCREEN;
      idx  = rb.add_prim(kind, hits);
      // Pointer and read faults on single-bin primitives
      if (spec.errors && n == 1 && $urandom_range(99) < 3) begin
        unique case ($urandom_range(
            4
        ))
          0: rb.corrupt_record(idx);
          1: rb.corrupt_state(idx);
          2: mem_errors[base[ADDR_W-1:LINE_SHIFT]+line_addr_t'(rb.records[idx].line)] = AXI_SLVERR;
          3:
          mem_errors[base[ADDR_W-1:LINE_SHIFT] + line_addr_t'(rb.records[idx].line +
                        (kind == REC_HOMOGENEOUS ? 1 : 0))] = AXI_DECERR;
          default: ;
        endcase
      end
    end
    if (spec.errors) begin
      foreach (remaining[b]) begin
        int unsigned pick;
        pick = $urandom_range(99);
        if (rb.chunks[b].size() >= 2 && pick < 8) rb.bad_next[b] = rb.bad_offset();
        else if (rb.chunks[b].size() >= 1 && pick < 12) rb.bad_head[b] = rb.bad_offset();
        else if (rb.chunks[b].size() >= 2 && pick < 16)
          mem_errors[base[ADDR_W-1:LINE_SHIFT]+line_addr_t'(rb.chunks[b][1]/64)] = AXI_SLVERR;
      end
    end
    rb.write_out();

    // Expected stream
    job_table[job%2] = '0;
    job_table[job%2].pass.ring_base = base;
    job_table[job%2].pass.ring_size = rb.size;
    job_table[job%2].job_id = job;
    region_open[region] = 1;
    items_left[job] = 0;
    for (int unsigned b = 0; b < spec.bin_total; b++) begin
      if (spec.counts[b] != 0) begin
        for (int unsigned t = 0; t < spec.tiles_per_bin; t++) begin
          descs.push_back(make_tile(rb, b, job, 0));
          desc_bin.push_back(b);
        end
      end
    end
    if (spec.marker || descs.size() == 0) begin
      descs.push_back(make_tile(rb, 0, job, 1));
      desc_bin.push_back(0);
      descs[$].entry_count = 0;
    end else begin
      descs[$].last_of_job = 1;
    end
    foreach (descs[d]) begin
      exp_item_t e;
      exp_prim_t prims[$];
      logic err;
      logic oor;
      logic [ADDR_W-1:0] bad[$];
      string key;
      int unsigned b;
      if (descs[d].entry_count == 0) continue;
      b = desc_bin[d];
      rb.expect_bin(b, prims, err, oor);
      key = $sformatf("%0d/%0d", job, b);
      descriptors[key]++;
      first_fail_oor[key] = oor;
      rb.bad_lines(b, bad);
      foreach (bad[i]) bad_owner[bad[i]] = key;
      e.job = job;
      e.tile = descs[d];
      e.kind = BK_TILE_BEGIN;
      e.read_error = 0;
      expected.push_back(e);
      foreach (prims[p]) begin
        e.kind = BK_PRIM;
        e.prim = prims[p];
        expected.push_back(e);
      end
      e.kind = BK_TILE_END;
      e.read_error = err;
      expected.push_back(e);
      items_left[job] += prims.size() + 2;
    end
    jobs_started++;
    foreach (descs[d]) tiles_to_send.push_back(descs[d]);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Sequences
  // ---------------------------------------------------------------------------------------------

  function automatic job_spec_t random_spec(logic with_errors);
    job_spec_t spec;
    spec.bin_total = $urandom_range(12, 40);
    spec.counts = new[spec.bin_total];
    foreach (spec.counts[b]) begin
      int unsigned pick;
      pick = $urandom_range(99);
      if (pick < 35) spec.counts[b] = 0;
      else if (pick < 65) spec.counts[b] = $urandom_range(1, 15);
      else if (pick < 90) spec.counts[b] = $urandom_range(16, 64);
      else if (pick < 97) spec.counts[b] = 40;
      else spec.counts[b] = $urandom_range(200, 300);
    end
    spec.homog_pct = 20;
    spec.state_every = $urandom_range(1, 8);
    spec.tiles_per_bin = $urandom_range(1, 4);
    spec.errors = with_errors;
    spec.marker = ($urandom_range(3) == 0);
    spec.sequential = 0;
    spec.tail_faults = 0;
    spec.head_faults = 0;
    return spec;
  endfunction

  task automatic wait_idle();
    longint started_at;
    started_at = cycle;
    while (!(expected.size() == 0 && tiles_to_send.size() == 0 && !tile_valid &&
             jobs_read_done == jobs_started && !busy)) begin
      @(posedge clk);
      if (cycle - started_at > Watchdog) begin
        $display("ERROR: watchdog, %0d items expected, %0d of %0d jobs read", expected.size(),
                 jobs_read_done, jobs_started);
        $display("tile fetch test FAIL");
        $finish;
      end
    end
    repeat (20) @(posedge clk);
  endtask

  task automatic do_reset();
    rst_n = 0;
    repeat (5) @(posedge clk);
    expected.delete();
    tiles_to_send.delete();
    items_left.delete();
    jobs_started   = 0;
    jobs_read_done = 0;
    region_open[0] = 0;
    region_open[1] = 0;
    reports.delete();
    descriptors.delete();
    first_fail_oor.delete();
    bad_owner.delete();
    @(negedge clk);
    rst_n = 1;
  endtask

  task automatic check_reports();
    foreach (descriptors[key]) begin
      int n;
      n = reports.exists(key) ? reports[key] : 0;
      if (n > descriptors[key])
        fail($sformatf("bin %s: %0d pointer errors for %0d tiles", key, n, descriptors[key]));
      if (first_fail_oor[key] && n != descriptors[key])
        fail($sformatf("bin %s: %0d pointer errors, expected %0d", key, n, descriptors[key]));
    end
    reports.delete();
    descriptors.delete();
    first_fail_oor.delete();
    bad_owner.delete();
  endtask

  int unsigned reads_at_start;

  task automatic measure_reset();
    reads_at_start = u_mem.reads;
    prims_seen = 0;
    tile_begin_cycle.delete();
    tile_end_cycle.delete();
    tile_prims.delete();
  endtask

  real rate_40;
  real rate_300;
  real rate_cold;
  real rate_scatter;
  real lines_per_prim;
  int  reset_jobs;

  task automatic functional();
    // Random lists with header traffic and backpressure
    hdr_enable = 1;
    for (int j = 0; j < 10; j++) begin
      start_job(random_spec(j >= 4));
    end
    wait_idle();
    check_reports();
    $display("functional: %0d jobs, %0d reads, %0d header lines forwarded", 10, u_mem.reads,
             hdr_returned);
    $display("functional: %0d clocks with a beat on both lanes", u_mem.both_lanes);
    if (u_mem.both_lanes == 0) fail("no clock delivered a beat on both lanes");

    // Reset in mid-traffic, then clean jobs
    start_job(random_spec(0));
    start_job(random_spec(0));
    repeat ($urandom_range(200, 1500)) @(posedge clk);
    do_reset();
    for (int j = 0; j < 3; j++) start_job(random_spec(1));
    wait_idle();
    check_reports();

    read_ahead();

    // Empty jobs, each a lone end marker reaching an idle fetcher, so the reader waits on the
    // marker's slot as it is issued
    for (int j = 0; j < 4; j++) begin
      job_spec_t spec;
      spec = random_spec(0);
      foreach (spec.counts[b]) spec.counts[b] = 0;
      start_job(spec);
      wait_idle();
    end
  endtask

  // Tiles of several list lines each, whose records are placed one bin after another, so that
  // the next tile's first line is in the chunk buffer while the current tile's last lines wait
  function automatic job_spec_t ahead_spec(int unsigned tail_faults, int unsigned head_faults,
                                           logic marker);
    job_spec_t spec;
    spec.bin_total = $urandom_range(16, 28);
    spec.counts = new[spec.bin_total];
    foreach (spec.counts[b]) begin
      spec.counts[b] = ($urandom_range(99) < 10) ? 0 : $urandom_range(17, 110);
    end
    spec.homog_pct = 30;
    spec.state_every = $urandom_range(4, 16);
    spec.tiles_per_bin = $urandom_range(1, 2);
    spec.errors = 0;
    spec.marker = marker;
    spec.sequential = 1;
    spec.tail_faults = tail_faults;
    spec.head_faults = head_faults;
    return spec;
  endfunction

  task automatic reached(string what, int count);
    $display("read-ahead: %0d %s", count, what);
    if (count == 0) fail($sformatf("read-ahead case not reached: %s", what));
  endtask

  task automatic read_ahead();
    int taken_before;
    int hole_waits;
    hdr_enable = 0;
    ready_pct = 100;
    tile_gap_pct = 0;

    // Clean tiles with homogeneous records
    taken_before = ahead_taken;
    for (int j = 0; j < 3; j++) start_job(ahead_spec(0, 0, 0));
    wait_idle();
    check_reports();
    reached("read-aheads on clean tiles", ahead_taken - taken_before);

    // Faults among the current tile's last entries and the next tile's first entries, and
    // chunk lines that fail or lie outside the ring
    for (int j = 0; j < 4; j++) begin
      job_spec_t spec;
      spec = ahead_spec(15, 6, 0);
      spec.errors = 1;
      start_job(spec);
    end
    wait_idle();
    check_reports();

    // A job whose last tile is empty, straight into the next job, and the other way round
    start_job(ahead_spec(0, 0, 1));
    start_job(ahead_spec(0, 0, 0));
    start_job(ahead_spec(5, 0, 1));
    wait_idle();
    check_reports();

    // The same with the rasterizer taking three items in four
    ready_pct = 75;
    for (int j = 0; j < 3; j++) start_job(ahead_spec(10, 4, j == 1));
    wait_idle();
    check_reports();
    reached("read-aheads in all", ahead_taken);
    reached("homogeneous records in the hole", hole_homog);
    reached("record pointers outside the ring in the hole", hole_bad_record);
    reached("failed record reads in the hole", hole_failed_read);
    reached("faults among early items of the next tile", ahead_faults);

    // Reset while a hole is open, then jobs with faults
    ready_pct = 100;
    start_job(ahead_spec(10, 0, 0));
    start_job(ahead_spec(10, 0, 0));
    hole_waits = 0;
    while (u_dut.u_rec.u_slots.hole_left_q == '0 && hole_waits < 200000) begin
      @(posedge clk);
      hole_waits++;
    end
    reached("resets with the hole open", int'(u_dut.u_rec.u_slots.hole_left_q != '0));
    do_reset();
    for (int j = 0; j < 2; j++) start_job(ahead_spec(10, 4, 0));
    wait_idle();
    check_reports();

    hdr_enable = 1;
    ready_pct = 70;
    tile_gap_pct = 20;
  endtask

  task automatic throughput();
    job_spec_t spec;
    // Throughput on 40-triangle tiles
    hdr_enable = 0;
    ready_pct = 100;
    tile_gap_pct = 0;
    spec.bin_total = 64;
    spec.counts = new[64];
    foreach (spec.counts[b]) spec.counts[b] = 40;
    spec.homog_pct = 0;
    spec.state_every = 16;
    spec.tiles_per_bin = 1;
    spec.errors = 0;
    spec.marker = 0;
    spec.sequential = 1;
    spec.tail_faults = 0;
    spec.head_faults = 0;
    measure_reset();
    start_job(spec);
    wait_idle();
    rate_40 = real'(prims_seen - 1) / real'(last_prim_cycle - first_prim_cycle);
    lines_per_prim = real'(u_mem.reads - reads_at_start) / real'(prims_seen);

    // The same tiles with primitives scattered over all bins (reported, not a target)
    spec.sequential = 0;
    measure_reset();
    start_job(spec);
    wait_idle();
    rate_scatter = real'(prims_seen - 1) / real'(last_prim_cycle - first_prim_cycle);
    spec.sequential = 1;

    // Throughput on a 300-triangle tile behind 40-triangle tiles
    spec.bin_total = 17;
    spec.counts = new[17];
    foreach (spec.counts[b]) spec.counts[b] = (b == 8) ? 300 : 40;
    measure_reset();
    start_job(spec);
    wait_idle();
    rate_300 = 300.0 / real'(tile_end_cycle[8] - tile_begin_cycle[8] - 1);

    // The same tile alone, from cold (reported, not a target)
    spec.bin_total = 1;
    spec.counts = new[1];
    spec.counts[0] = 300;
    measure_reset();
    start_job(spec);
    wait_idle();
    rate_cold = 300.0 / real'(tile_end_cycle[0] - tile_begin_cycle[0] - 1);

    $display("throughput: %0.3f primitives/clock on 40-triangle tiles", rate_40);
    $display(
        "throughput: %0.3f lines read per primitive there; one response beat per port and clock bounds the rate at %0.3f",
        lines_per_prim, 1.0 / lines_per_prim);
    $display("throughput: %0.3f primitives/clock on 40-triangle tiles of scattered primitives",
             rate_scatter);
    $display("throughput: %0.3f primitives/clock on a 300-triangle tile after 40-triangle tiles",
             rate_300);
    $display("throughput: %0.3f primitives/clock on a lone 300-triangle tile from its start",
             rate_cold);
    if (rate_40 < 0.5) fail("below 1 primitive per 2 clocks on 40-triangle tiles");
    if (rate_300 < 0.5) fail("below 1 primitive per 2 clocks on the 300-triangle tile");
  endtask

  // +throughput runs only the throughput measurement, which is its own test
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    job_table = '0;
    do_reset();
    if ($test$plusargs("throughput")) throughput();
    else functional();
    if (u_mem.errors != 0) fail("memory model errors");

    if (errors == 0) $display("tile fetch test PASS");
    else $display("tile fetch test FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
