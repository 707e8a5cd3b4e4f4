// Switch busy test: busy_o against the work the switch holds, and every error report against the
// request it names, in sparse directed traffic.

module tb_ms_busy;
  import dm_tbr_pkg::*;

  // Once the switch holds nothing, busy_o must fall within this many clocks
  localparam int unsigned IdleLimit = 16;
  localparam int unsigned Requests = 400;
  localparam longint Watchdog = 400000;

  logic clk;
  logic rst_n;

  always #5 clk = ~clk;

  // Design under test
  reg_cfg_t cfg;

  logic rd_valid;
  logic rd_ready;
  mem_rd_req_t rd_req;
  logic rd_rsp_valid;
  mem_rd_rsp_t rd_rsp;
  logic wr_valid;
  logic wr_ready;
  mem_wr_req_t wr_req;
  logic wr_rsp_valid;
  mem_wr_rsp_t wr_rsp;

  logic [AXI_PORTS-1:0] aw_valid;
  logic [AXI_PORTS-1:0] aw_ready;
  axi_ax_t [AXI_PORTS-1:0] aw;
  logic [AXI_PORTS-1:0] w_valid;
  logic [AXI_PORTS-1:0] w_ready;
  axi_w_t [AXI_PORTS-1:0] w;
  logic [AXI_PORTS-1:0] b_valid;
  logic [AXI_PORTS-1:0] b_ready;
  axi_b_t [AXI_PORTS-1:0] b;
  logic [AXI_PORTS-1:0] ar_valid;
  logic [AXI_PORTS-1:0] ar_ready;
  axi_ax_t [AXI_PORTS-1:0] ar;
  logic [AXI_PORTS-1:0] r_valid;
  logic [AXI_PORTS-1:0] r_ready;
  axi_r_t [AXI_PORTS-1:0] r;

  logic axi_error_valid;
  axi_error_t axi_error;
  logic busy;

  // Clients this test leaves idle
  logic [AXI_PORTS-1:0] fetch_rsp_valid;
  mem_rd_rsp_t [AXI_PORTS-1:0] fetch_rsp;
  logic idle_ready[3];
  logic idle_rsp_valid[3];
  mem_rd_rsp_t load_rsp;
  mem_wr_rsp_t store_rsp;

  dm_mem_switch u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .cfg_i               (cfg),
      .cmd_rd_req_valid_i  (rd_valid),
      .cmd_rd_req_ready_o  (rd_ready),
      .cmd_rd_req_i        (rd_req),
      .cmd_rd_rsp_valid_o  (rd_rsp_valid),
      .cmd_rd_rsp_o        (rd_rsp),
      .list_wr_req_valid_i (wr_valid),
      .list_wr_req_ready_o (wr_ready),
      .list_wr_req_i       (wr_req),
      .list_wr_rsp_valid_o (wr_rsp_valid),
      .list_wr_rsp_o       (wr_rsp),
      .fetch_rd_req_valid_i(1'b0),
      .fetch_rd_req_ready_o(idle_ready[0]),
      .fetch_rd_req_i      ('0),
      .fetch_rd_rsp_valid_o(fetch_rsp_valid),
      .fetch_rd_rsp_o      (fetch_rsp),
      .load_rd_req_valid_i (1'b0),
      .load_rd_req_ready_o (idle_ready[1]),
      .load_rd_req_i       ('0),
      .load_rd_rsp_valid_o (idle_rsp_valid[0]),
      .load_rd_rsp_o       (load_rsp),
      .store_wr_req_valid_i(1'b0),
      .store_wr_req_ready_o(idle_ready[2]),
      .store_wr_req_i      ('0),
      .store_wr_rsp_valid_o(idle_rsp_valid[1]),
      .store_wr_rsp_o      (store_rsp),
      .aw_valid_o          (aw_valid),
      .aw_ready_i          (aw_ready),
      .aw_o                (aw),
      .w_valid_o           (w_valid),
      .w_ready_i           (w_ready),
      .w_o                 (w),
      .b_valid_i           (b_valid),
      .b_ready_o           (b_ready),
      .b_i                 (b),
      .ar_valid_o          (ar_valid),
      .ar_ready_i          (ar_ready),
      .ar_o                (ar),
      .r_valid_i           (r_valid),
      .r_ready_o           (r_ready),
      .r_i                 (r),
      .axi_error_valid_o   (axi_error_valid),
      .axi_error_o         (axi_error),
      .busy_o              (busy)
  );

  int errors;
  longint cycle;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, what);
  endtask

  // -------------------------------------------------------------------------------------------
  // Memory behind the two ports
  // -------------------------------------------------------------------------------------------

  // Each burst answers after a random delay, with the response this test chose for the
  // request. Reads carry the chosen response on their last beat only. Once a request has been
  // taken, its port keeps the tag and gets a new line, which no table of the switch may take.
  axi_resp_e planned_resp;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    int beats;
    axi_resp_e resp;
    longint due;
  } burst_t;

  burst_t reads[AXI_PORTS][$];
  burst_t writes[AXI_PORTS][$];
  int data_done[AXI_PORTS];
  int r_beat[AXI_PORTS];

  function automatic longint delay();
    return longint'($urandom_range(1, 12));
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      r_valid <= '0;
      b_valid <= '0;
      for (int p = 0; p < AXI_PORTS; p++) begin
        reads[p].delete();
        writes[p].delete();
        data_done[p] = 0;
        r_beat[p] = 0;
      end
    end else begin
      for (int p = 0; p < AXI_PORTS; p++) begin
        burst_t next;

        // Requests
        if (ar_valid[p] && ar_ready[p]) begin
          next.id = ar[p].id;
          next.beats = int'(ar[p].len) + 1;
          next.resp = planned_resp;
          next.due = cycle + delay();
          reads[p].push_back(next);
        end
        if (aw_valid[p] && aw_ready[p]) begin
          next.id = aw[p].id;
          next.beats = int'(aw[p].len) + 1;
          next.resp = planned_resp;
          next.due = 0;
          writes[p].push_back(next);
        end
        if (w_valid[p] && w_ready[p]) begin
          if (w[p].last) begin
            if (data_done[p] >= writes[p].size()) fail("write data ahead of its address");
            else writes[p][data_done[p]].due = cycle + delay();
            data_done[p]++;
          end
        end

        // Read beats
        if (r_valid[p] && r_ready[p]) begin
          r_beat[p]++;
          if (r[p].last) begin
            void'(reads[p].pop_front());
            r_beat[p] = 0;
          end
        end
        if (!(r_valid[p] && !r_ready[p])) begin
          r_valid[p] <= 1'b0;
          if (reads[p].size() != 0 && reads[p][0].due <= cycle) begin
            r_valid[p] <= 1'b1;
            r[p].id <= reads[p][0].id;
            r[p].data <= {8{$urandom()}};
            r[p].last <= r_beat[p] == reads[p][0].beats - 1;
            r[p].resp <= (r_beat[p] == reads[p][0].beats - 1) ? reads[p][0].resp : AXI_OKAY;
          end
        end

        // Write responses
        if (b_valid[p] && b_ready[p]) begin
          void'(writes[p].pop_front());
          data_done[p]--;
        end
        if (!(b_valid[p] && !b_ready[p])) begin
          b_valid[p] <= 1'b0;
          if (data_done[p] > 0 && writes[p][0].due <= cycle) begin
            b_valid[p] <= 1'b1;
            b[p].id <= writes[p][0].id;
            b[p].resp <= writes[p][0].resp;
          end
        end
      end
    end
  end

  assign ar_ready = '1;
  assign aw_ready = '1;
  assign w_ready  = '1;

  // -------------------------------------------------------------------------------------------
  // Work held by the switch, from its ports
  // -------------------------------------------------------------------------------------------

  // A request stays until its last response beat has reached the client, and a clock with an
  // error response taken from memory stays until the switch has reported it. The register on busy_o is allowed
  // for by checking only when the switch has held work for two clocks in a row.
  typedef struct packed {
    client_e client;
    axi_resp_e resp;
    logic [ADDR_W-1:0] addr;
  } report_t;

  logic [LINE_ADDR_W-1:0] line_of[NUM_CLIENTS][1 << MEM_TAG_W];
  report_t reports[$];

  function automatic report_t report_of(logic [AXI_ID_W-1:0] id, axi_resp_e resp);
    report_t e;
    e.client = client_e'(id[AXI_ID_W-1:MEM_TAG_W]);
    e.resp = resp;
    e.addr = {line_of[id[AXI_ID_W-1:MEM_TAG_W]][id[MEM_TAG_W-1:0]], LINE_SHIFT'(0)};
    return e;
  endfunction

  longint reads_in;
  longint reads_out;
  longint writes_in;
  longint writes_out;
  longint errors_taken;
  longint errors_reported;
  longint busy_cycles;
  int idle_run;
  bit holding;
  bit held_before;

  assign holding = (reads_in != reads_out) || (writes_in != writes_out) ||
      (errors_taken > errors_reported);

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      held_before = 0;
    end else begin
      if (holding && held_before && !busy) begin
        fail($sformatf(
             "busy low while the switch holds work: reads %0d/%0d, writes %0d/%0d, error reports %0d/%0d",
             reads_out,
             reads_in,
             writes_out,
             writes_in,
             errors_reported,
             errors_taken
             ));
      end
      held_before = holding;
      if (busy) busy_cycles++;
      idle_run = holding ? 0 : idle_run + 1;
      if (idle_run > IdleLimit && busy) fail("busy high with nothing held");

      if (rd_valid && rd_ready) begin
        reads_in++;
        line_of[CLIENT_CMD][rd_req.tag] = rd_req.line;
      end
      if (rd_rsp_valid && rd_rsp.last) reads_out++;
      if (wr_valid && wr_ready) begin
        writes_in++;
        line_of[CLIENT_LIST][wr_req.tag] = wr_req.line;
      end
      if (wr_rsp_valid) writes_out++;

      // The switch reports at most one error per clock, the first of R0, B0, R1 and B1
      begin
        bit found;
        found = 0;
        for (int p = 0; p < AXI_PORTS; p++) begin
          if (!found && r_valid[p] && r_ready[p] && r[p].resp[1]) begin
            reports.push_back(report_of(r[p].id, r[p].resp));
            found = 1;
          end
          if (!found && b_valid[p] && b_ready[p] && b[p].resp[1]) begin
            reports.push_back(report_of(b[p].id, b[p].resp));
            found = 1;
          end
        end
        if (found) errors_taken++;
      end
      if (axi_error_valid) begin
        errors_reported++;
        if (reports.size() == 0) begin
          fail("error report with no error response");
        end else begin
          report_t want;
          want = reports.pop_front();
          if (axi_error != want) begin
            fail($sformatf("error report client %0d resp %0d address %h, want %0d %0d %h",
                           axi_error.client, axi_error.resp, axi_error.addr, want.client,
                           want.resp, want.addr));
          end
        end
      end
      if (reads_out > reads_in || writes_out > writes_in) fail("more responses than requests");
      if (errors_reported > errors_taken) fail("more error reports than error responses");
    end
  end

  // -------------------------------------------------------------------------------------------
  // Stimulus
  // -------------------------------------------------------------------------------------------

  logic [MEM_TAG_W-1:0] next_tag;

  task automatic send_read();
    @(negedge clk);
    rd_req.line = LINE_ADDR_W'({$urandom(), $urandom()});
    rd_req.tag = next_tag++;
    rd_valid = 1;
    do @(posedge clk); while (!rd_ready);
    @(negedge clk);
    rd_valid = 0;
    rd_req.line = LINE_ADDR_W'({$urandom(), $urandom()});
  endtask

  task automatic send_write();
    @(negedge clk);
    wr_req.line = LINE_ADDR_W'({$urandom(), $urandom()});
    wr_req.tag = next_tag++;
    for (int i = 0; i < LINE_W / 32; i++) wr_req.data[32*i+:32] = $urandom();
    wr_req.strb = '1;
    wr_valid = 1;
    do @(posedge clk); while (!wr_ready);
    @(negedge clk);
    wr_valid = 0;
    wr_req.line = LINE_ADDR_W'({$urandom(), $urandom()});
  endtask

  task automatic wait_idle();
    int waited;
    waited = 0;
    while (holding || busy) begin
      @(negedge clk);
      if (++waited > 2000) begin
        fail("the switch did not finish");
        break;
      end
    end
  endtask

  initial begin
    int overlap;
    longint planned;
    clk = 0;
    cycle = 0;
    errors = 0;
    reads_in = 0;
    reads_out = 0;
    writes_in = 0;
    writes_out = 0;
    errors_taken = 0;
    errors_reported = 0;
    busy_cycles = 0;
    idle_run = 0;
    next_tag = '0;
    planned = 0;
    planned_resp = AXI_OKAY;
    rd_valid = 0;
    wr_valid = 0;
    rd_req = '0;
    wr_req = '0;
    cfg = '0;
    for (int c = 0; c < NUM_CLIENTS; c++) cfg.share[c] = SHARE_W'(4);
    rst_n = 0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1;
    repeat (4) @(negedge clk);

    // One request at a time, then short overlaps, each with an OKAY or an error response
    for (int i = 0; i < Requests; i++) begin
      planned_resp = ($urandom_range(0, 1) == 0) ? AXI_OKAY : AXI_SLVERR;
      overlap = (i < Requests / 2) ? 1 : int'($urandom_range(1, 3));
      planned += longint'(overlap);
      for (int k = 0; k < overlap; k++) begin
        if ($urandom_range(0, 1) == 0) send_read();
        else send_write();
      end
      wait_idle();
      repeat ($urandom_range(0, 3)) @(negedge clk);
    end
    repeat (IdleLimit + 4) @(negedge clk);

    if (reads_in + writes_in != planned) fail($sformatf("%0d requests taken, %0d sent", reads_in + writes_in, planned));
    if (errors_taken == 0 || errors_reported != errors_taken) begin
      fail($sformatf("error reports %0d for %0d clocks with errors", errors_reported, errors_taken));
    end
    if (busy_cycles == 0) fail("busy never rose");
    if (busy) fail("busy still high at the end");
    $display("switch busy: %0d reads, %0d writes, %0d clocks with errors, %0d busy clocks",
             reads_in, writes_in, errors_taken, busy_cycles);
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

  initial begin
    #(Watchdog * 10);
    $display("FAIL: watchdog at cycle %0d", cycle);
    $finish;
  end

endmodule
