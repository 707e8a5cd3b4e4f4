// Memory switch testbench: five random clients, two random AXI slaves, a reference of every
// transaction and response, error reports, bandwidth shares, bounded wait and reset in traffic

module tb_mem_switch;

  import dm_tbr_pkg::*;

  localparam int unsigned Clients = NUM_CLIENTS;
  localparam int unsigned Ports = AXI_PORTS;
  localparam int unsigned Tags = 1 << MEM_TAG_W;
  localparam longint ErrorDelay = 3;
  localparam int Watchdog = 400_000;
  localparam real ShareTolerance = 0.05;
  localparam int ReadsPerPort = 80;
  localparam int WritesPerPort = 80;
  // AR handshake to the last R beat, and the share of R cycles that round trip must still fill
  localparam int RoundTrip = 150;
  localparam real FullRate = 0.98;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  // ---------------------------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------------------------

  reg_cfg_t cfg;
  logic [Clients-1:0] req_valid;
  logic [Clients-1:0] req_ready;
  logic [Clients-1:0][LINE_ADDR_W-1:0] req_line;
  logic [Clients-1:0][MEM_TAG_W-1:0] req_tag;
  logic [Clients-1:0][LINE_W-1:0] req_data;
  logic [Clients-1:0][LINE_BYTES-1:0] req_strb;
  logic [Clients-1:0] rsp_valid;
  mem_rd_rsp_t [Clients-1:0] rd_rsp;
  mem_wr_rsp_t [Clients-1:0] wr_rsp;
  logic [Ports-1:0] fetch_rsp_valid;
  mem_rd_rsp_t [Ports-1:0] fetch_rsp;

  logic [Ports-1:0] aw_valid;
  logic [Ports-1:0] aw_ready;
  axi_ax_t [Ports-1:0] aw;
  logic [Ports-1:0] w_valid;
  logic [Ports-1:0] w_ready;
  axi_w_t [Ports-1:0] w;
  logic [Ports-1:0] b_valid;
  logic [Ports-1:0] b_ready;
  axi_b_t [Ports-1:0] b;
  logic [Ports-1:0] ar_valid;
  logic [Ports-1:0] ar_ready;
  axi_ax_t [Ports-1:0] ar;
  logic [Ports-1:0] r_valid;
  logic [Ports-1:0] r_ready;
  axi_r_t [Ports-1:0] r;
  logic axi_error_valid;
  axi_error_t axi_error;
  logic busy;

  function automatic mem_rd_req_t rd_req_of(client_e c);
    mem_rd_req_t q;
    q.line = req_line[c];
    q.tag  = req_tag[c];
    return q;
  endfunction

  function automatic mem_wr_req_t wr_req_of(client_e c);
    mem_wr_req_t q;
    q.line = req_line[c];
    q.tag  = req_tag[c];
    q.data = req_data[c];
    q.strb = req_strb[c];
    return q;
  endfunction

  dm_mem_switch u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .cfg_i               (cfg),
      .cmd_rd_req_valid_i  (req_valid[CLIENT_CMD]),
      .cmd_rd_req_ready_o  (req_ready[CLIENT_CMD]),
      .cmd_rd_req_i        (rd_req_of(CLIENT_CMD)),
      .cmd_rd_rsp_valid_o  (rsp_valid[CLIENT_CMD]),
      .cmd_rd_rsp_o        (rd_rsp[CLIENT_CMD]),
      .list_wr_req_valid_i (req_valid[CLIENT_LIST]),
      .list_wr_req_ready_o (req_ready[CLIENT_LIST]),
      .list_wr_req_i       (wr_req_of(CLIENT_LIST)),
      .list_wr_rsp_valid_o (rsp_valid[CLIENT_LIST]),
      .list_wr_rsp_o       (wr_rsp[CLIENT_LIST]),
      .fetch_rd_req_valid_i(req_valid[CLIENT_FETCH]),
      .fetch_rd_req_ready_o(req_ready[CLIENT_FETCH]),
      .fetch_rd_req_i      (rd_req_of(CLIENT_FETCH)),
      .fetch_rd_rsp_valid_o(fetch_rsp_valid),
      .fetch_rd_rsp_o      (fetch_rsp),
      .load_rd_req_valid_i (req_valid[CLIENT_LOAD]),
      .load_rd_req_ready_o (req_ready[CLIENT_LOAD]),
      .load_rd_req_i       (rd_req_of(CLIENT_LOAD)),
      .load_rd_rsp_valid_o (rsp_valid[CLIENT_LOAD]),
      .load_rd_rsp_o       (rd_rsp[CLIENT_LOAD]),
      .store_wr_req_valid_i(req_valid[CLIENT_STORE]),
      .store_wr_req_ready_o(req_ready[CLIENT_STORE]),
      .store_wr_req_i      (wr_req_of(CLIENT_STORE)),
      .store_wr_rsp_valid_o(rsp_valid[CLIENT_STORE]),
      .store_wr_rsp_o      (wr_rsp[CLIENT_STORE]),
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

  // Write responses of the write clients are unused on the read outputs and vice versa
  // The fetcher's lanes are checked one by one
  assign rsp_valid[CLIENT_FETCH] = 1'b0;
  assign rd_rsp[CLIENT_FETCH] = '0;
  assign rd_rsp[CLIENT_LIST] = '0;
  assign rd_rsp[CLIENT_STORE] = '0;
  assign wr_rsp[CLIENT_CMD] = '0;
  assign wr_rsp[CLIENT_FETCH] = '0;
  assign wr_rsp[CLIENT_LOAD] = '0;

  // ---------------------------------------------------------------------------------------------
  // Reference state
  // ---------------------------------------------------------------------------------------------

  typedef struct {
    bit active;
    bit issued;
    int port;
    logic [LINE_ADDR_W-1:0] line;
    logic [LINE_W-1:0] data;
    logic [LINE_BYTES-1:0] strb;
    int sent;
    int got;
    logic [AXI_DATA_W-1:0] rdata[2];
    axi_resp_e rresp[2];
    bit b_sent;
    axi_resp_e bresp;
    longint accepted;
  } request_t;

  typedef struct {
    int client;
    int tag;
    longint due;
    int beats;
  } pending_t;

  typedef struct {
    client_e client;
    axi_resp_e resp;
    logic [ADDR_W-1:0] addr;
    longint due;
  } error_t;

  request_t req[Clients][Tags];
  int free_tags[Clients][$];
  int tag_limit[Clients];
  pending_t rd_pending[Ports][$];
  pending_t b_pending[Ports][$];
  int aw_order[Ports][$];
  int voq_order[Clients][Ports][$];
  int w_beat[Ports];
  error_t errors[$];

  // Stimulus knobs
  int issue_pct[Clients];
  int ar_ready_pct;
  int aw_ready_pct;
  int w_ready_pct;
  int r_valid_pct;
  int b_valid_pct;
  int latency_min;
  int latency_max;
  int error_pct;
  int addr_mode[Clients];
  logic [LINE_ADDR_W-1:0] stream_line[Clients];
  int target_port[Clients];
  bit fill_voq[Clients];
  int held_port;
  int stray_pct;
  bit stop_issue;

  // Results
  longint cycle;
  longint live_cycle;
  int failures;
  int requests_done;
  int reads_checked;
  int writes_checked;
  int beats_checked;
  int errors_reported;
  int first_error_checked;
  int resets_done;
  bit measure;
  longint issued_count[Clients];
  int rd_wait[3][Ports];
  int wr_wait[2][Ports];
  int max_rd_wait;
  int max_wr_wait;
  int max_rd_bound;
  int max_wr_bound;
  longint max_issue_delay;

  localparam int read_client[3] = '{0, 2, 3};
  localparam int write_client[2] = '{1, 4};

  function automatic bit is_read(int c);
    return (c == int'(CLIENT_CMD)) || (c == int'(CLIENT_FETCH)) || (c == int'(CLIENT_LOAD));
  endfunction

  function automatic bit is_write(int c);
    return (c == int'(CLIENT_LIST)) || (c == int'(CLIENT_STORE));
  endfunction

  // A response ID that names no client of its kind, from a misbehaving slave
  function automatic logic [AXI_ID_W-1:0] stray_id(bit read);
    int c;
    do c = int'($urandom_range((1 << CLIENT_W) - 1)); while (read ? is_read(c) : is_write(c));
    return {CLIENT_W'(c), MEM_TAG_W'($urandom())};
  endfunction

  // Port hash, as the specification gives it on the byte address
  function automatic int port_of(logic [LINE_ADDR_W-1:0] line);
    logic [ADDR_W-1:0] a;
    a = {line, 6'd0};
    return (a[6] ^ a[12] ^ a[18] ^ a[24] ^ a[30] ^ a[36]) ? 1 : 0;
  endfunction

  function automatic int rand_range(int lo, int hi);
    return lo + int'($urandom_range(hi - lo));
  endfunction

  function automatic bit chance(int pct);
    return ($urandom_range(99) < pct);
  endfunction

  function automatic logic [AXI_DATA_W-1:0] random_beat();
    logic [AXI_DATA_W-1:0] v;
    for (int i = 0; i < AXI_DATA_W / 32; i++) v[i*32+:32] = $urandom();
    return v;
  endfunction

  function automatic axi_resp_e random_resp();
    if (chance(error_pct)) return chance(50) ? AXI_SLVERR : AXI_DECERR;
    return chance(2) ? AXI_EXOKAY : AXI_OKAY;
  endfunction

  task automatic fail(string msg);
    failures++;
    if (failures <= 20) $display("[%0d] ERROR: %s", cycle, msg);
  endtask

  // Reads per port from the AR handshake until the client has the last beat
  int port_reads[Ports];
  int port_reads_peak;

  // Reads per port from the AR handshake until the last R beat, and R beats per port
  int axi_reads[Ports];
  int axi_reads_peak[Ports];
  longint r_beats[Ports];
  int fetch_both_lanes;
  int strays;

  // Writes per port from the AW handshake until the client has the response, and until B
  int port_writes[Ports];
  int axi_writes[Ports];
  int axi_writes_peak[Ports];
  longint w_beats[Ports];

  task automatic check_read_beat(int c, mem_rd_rsp_t beat);
    int t;
    int k;
    t = int'(beat.tag);
    k = req[c][t].got;
    if (!req[c][t].active || k >= req[c][t].sent) begin
      fail($sformatf("client %0d: read beat for tag %0d not sent", c, t));
    end else begin
      if (beat.data != req[c][t].rdata[k])
        fail($sformatf("client %0d tag %0d: beat %0d data", c, t, k));
      if (beat.resp != req[c][t].rresp[k])
        fail($sformatf("client %0d tag %0d: beat %0d resp", c, t, k));
      if (beat.last != (k == 1)) fail($sformatf("client %0d tag %0d: beat %0d last", c, t, k));
      req[c][t].got++;
      beats_checked++;
      if (k == 1) begin
        req[c][t].active = 1'b0;
        free_tags[c].push_back(t);
        reads_checked++;
        requests_done++;
        port_reads[req[c][t].port]--;
      end
    end
  endtask

  task automatic clear_model();
    for (int c = 0; c < Clients; c++) begin
      free_tags[c].delete();
      for (int t = 0; t < tag_limit[c]; t++) free_tags[c].push_back(t);
      free_tags[c].shuffle();
      for (int t = 0; t < Tags; t++) req[c][t].active = 1'b0;
    end
    for (int p = 0; p < Ports; p++) begin
      rd_pending[p].delete();
      b_pending[p].delete();
      aw_order[p].delete();
      w_beat[p] = 0;
      port_reads[p] = 0;
      axi_reads[p] = 0;
      port_writes[p] = 0;
      axi_writes[p] = 0;
    end
    errors.delete();
    for (int c = 0; c < Clients; c++) for (int p = 0; p < Ports; p++) voq_order[c][p].delete();
    for (int c = 0; c < 3; c++) for (int p = 0; p < Ports; p++) rd_wait[c][p] = 0;
    for (int c = 0; c < 2; c++) for (int p = 0; p < Ports; p++) wr_wait[c][p] = 0;
  endtask

  function automatic int outstanding();
    int n;
    n = 0;
    for (int c = 0; c < Clients; c++) n += tag_limit[c] - free_tags[c].size();
    return n;
  endfunction

  function automatic logic [LINE_ADDR_W-1:0] next_line(int c);
    logic [LINE_ADDR_W-1:0] line;
    case (addr_mode[c])
      0: line = LINE_ADDR_W'({$urandom(), $urandom()});
      1: begin
        line = stream_line[c];
        stream_line[c] = stream_line[c] + 1'b1;
      end
      2: line = LINE_ADDR_W'($urandom_range(7)) << ($urandom_range(5) * 6);
      default: begin
        line = LINE_ADDR_W'({$urandom(), $urandom()});
        if (port_of(line) != target_port[c]) line[0] = !line[0];
      end
    endcase
    return line;
  endfunction

  // Lines in the VOQ of a client for a port, seen inside the switch
  function automatic int voq_level(int c, int p);
    case (c)
      int'(CLIENT_CMD):   return int'(u_dut.rd_voq_count[0][p]);
      int'(CLIENT_FETCH): return int'(u_dut.rd_voq_count[1][p]);
      int'(CLIENT_LOAD):  return int'(u_dut.rd_voq_count[2][p]);
      int'(CLIENT_LIST):  return int'(u_dut.wr_voq_count[0][p]);
      default:            return int'(u_dut.wr_voq_count[1][p]);
    endcase
  endfunction

  // While a client fills a VOQ it offers a line only when the VOQ will have room for it in the
  // next cycle, even if nothing leaves, so no line is left waiting for a port that has stopped
  function automatic bit may_offer(int c);
    int level;
    if (!fill_voq[c]) return 1'b1;
    level = voq_level(c, target_port[c]) + int'(req_valid[c] && req_ready[c]);
    return level < int'(u_dut.VoqDepth);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Clocked model
  // ---------------------------------------------------------------------------------------------

  logic [Ports-1:0] ar_ready_d;
  logic [Ports-1:0] aw_ready_d;
  logic [Ports-1:0] w_ready_d;

  always @(posedge clk) begin
    bit err_found;
    cycle++;

    if (!rst_n) begin
      live_cycle = 0;
    end else begin
      live_cycle++;

      // No back-pressure on responses
      for (int p = 0; p < Ports; p++) begin
        if (live_cycle > 1 && (!r_ready[p] || !b_ready[p]))
          fail($sformatf("port %0d: rready or bready low", p));
      end

      // Client request handshakes
      for (int c = 0; c < Clients; c++) begin
        if (req_valid[c] && req_ready[c]) begin
          request_t e;
          int t;
          t = int'(req_tag[c]);
          if (req[c][t].active) fail($sformatf("client %0d reused tag %0d", c, t));
          e.issued = 1'b0;
          e.sent = 0;
          e.got = 0;
          e.b_sent = 1'b0;
          e.bresp = AXI_OKAY;
          e.rresp[0] = AXI_OKAY;
          e.rresp[1] = AXI_OKAY;
          e.rdata[0] = '0;
          e.rdata[1] = '0;
          e.active = 1'b1;
          e.line = req_line[c];
          e.port = port_of(req_line[c]);
          e.data = req_data[c];
          e.strb = req_strb[c];
          e.accepted = cycle;
          req[c][t] = e;
          voq_order[c][e.port].push_back(t);
        end
      end

      // AR handshakes
      for (int p = 0; p < Ports; p++) begin
        if (ar_valid[p] && ar_ready[p]) begin
          int c;
          int t;
          c = int'(ar[p].id[AXI_ID_W-1:MEM_TAG_W]);
          t = int'(ar[p].id[MEM_TAG_W-1:0]);
          if (c >= Clients || !is_read(c) || !req[c][t].active) begin
            fail($sformatf("port %0d: AR with unknown ID %h", p, ar[p].id));
          end else begin
            if (req[c][t].issued) fail($sformatf("client %0d tag %0d read issued twice", c, t));
            if (voq_order[c][p].size() == 0 || voq_order[c][p][0] != t) begin
              fail($sformatf("client %0d tag %0d: AR out of request order on port %0d", c, t, p));
            end else begin
              void'(voq_order[c][p].pop_front());
            end
            if (req[c][t].port != p)
              fail($sformatf("client %0d tag %0d read on port %0d", c, t, p));
            if (ar[p].addr != {req[c][t].line, 6'd0}) fail($sformatf("AR address %h", ar[p].addr));
            if (ar[p].len != 8'd1 || ar[p].size != 3'd5 || ar[p].burst != 2'b01)
              fail("AR len, size or burst");
            if (ar[p].cache != cfg.arcache || ar[p].prot != cfg.axprot) fail("AR cache or prot");
            req[c][t].issued = 1'b1;
            if (cycle - req[c][t].accepted > max_issue_delay)
              max_issue_delay = cycle - req[c][t].accepted;
            if (measure) issued_count[c]++;
            for (int k = 0; k < 2; k++) begin
              req[c][t].rdata[k] = random_beat();
              req[c][t].rresp[k] = random_resp();
            end
            rd_pending[p].push_back('{c, t, cycle + longint'(rand_range(latency_min, latency_max)),
                                    0});
            port_reads[p]++;
            if (port_reads[p] > ReadsPerPort)
              fail($sformatf("port %0d: %0d reads in flight", p, port_reads[p]));
            if (port_reads[p] > port_reads_peak) port_reads_peak = port_reads[p];
            axi_reads[p]++;
            if (axi_reads[p] > axi_reads_peak[p]) axi_reads_peak[p] = axi_reads[p];
          end
        end

        // AW handshakes
        if (aw_valid[p] && aw_ready[p]) begin
          int c;
          int t;
          c = int'(aw[p].id[AXI_ID_W-1:MEM_TAG_W]);
          t = int'(aw[p].id[MEM_TAG_W-1:0]);
          if (c >= Clients || is_read(c) || !req[c][t].active) begin
            fail($sformatf("port %0d: AW with unknown ID %h", p, aw[p].id));
          end else begin
            if (req[c][t].issued) fail($sformatf("client %0d tag %0d write issued twice", c, t));
            if (voq_order[c][p].size() == 0 || voq_order[c][p][0] != t) begin
              fail($sformatf("client %0d tag %0d: AW out of request order on port %0d", c, t, p));
            end else begin
              void'(voq_order[c][p].pop_front());
            end
            if (req[c][t].port != p)
              fail($sformatf("client %0d tag %0d write on port %0d", c, t, p));
            if (aw[p].addr != {req[c][t].line, 6'd0}) fail($sformatf("AW address %h", aw[p].addr));
            if (aw[p].len != 8'd1 || aw[p].size != 3'd5 || aw[p].burst != 2'b01)
              fail("AW len, size or burst");
            if (aw[p].cache != cfg.awcache || aw[p].prot != cfg.axprot) fail("AW cache or prot");
            req[c][t].issued = 1'b1;
            if (cycle - req[c][t].accepted > max_issue_delay)
              max_issue_delay = cycle - req[c][t].accepted;
            if (measure) issued_count[c]++;
            aw_order[p].push_back(c * Tags + t);
            port_writes[p]++;
            if (port_writes[p] > WritesPerPort)
              fail($sformatf("port %0d: %0d writes in flight", p, port_writes[p]));
            axi_writes[p]++;
            if (axi_writes[p] > axi_writes_peak[p]) axi_writes_peak[p] = axi_writes[p];
          end
        end

        // W beats in AW order
        if (w_valid[p] && w_ready[p]) begin
          w_beats[p]++;
          if (aw_order[p].size() == 0) begin
            fail($sformatf("port %0d: W beat without an AW before it", p));
          end else begin
            int c;
            int t;
            int k;
            c = aw_order[p][0] / Tags;
            t = aw_order[p][0] % Tags;
            k = w_beat[p];
            if (w[p].data != req[c][t].data[k*AXI_DATA_W+:AXI_DATA_W])
              fail($sformatf("port %0d: W data", p));
            if (w[p].strb != req[c][t].strb[k*AXI_STRB_W+:AXI_STRB_W])
              fail($sformatf("port %0d: W strobes", p));
            if (w[p].last != (k == 1)) fail($sformatf("port %0d: W last", p));
            if (k == 1) begin
              void'(aw_order[p].pop_front());
              w_beat[p] = 0;
              req[c][t].bresp = random_resp();
              b_pending[p].push_back('{c, t, cycle + longint'(rand_range(latency_min, latency_max)),
                                     0});
            end else begin
              w_beat[p] = 1;
            end
          end
        end
      end

      // R and B handshakes (ready is always high) and the expected error report
      err_found = 1'b0;
      for (int p = 0; p < Ports; p++) begin
        if (r_valid[p] && !is_read(int'(r[p].id[AXI_ID_W-1:MEM_TAG_W]))) begin
          strays++;
        end else if (r_valid[p]) begin
          int c;
          int t;
          c = int'(r[p].id[AXI_ID_W-1:MEM_TAG_W]);
          t = int'(r[p].id[MEM_TAG_W-1:0]);
          req[c][t].sent++;
          r_beats[p]++;
          if (r[p].last) axi_reads[p]--;
          if (r[p].resp[1] && !err_found) begin
            errors.push_back('{client_e'(c), r[p].resp, {req[c][t].line, 6'd0}, cycle + ErrorDelay
                             });
            err_found = 1'b1;
          end
        end
        if (b_valid[p] && !is_write(int'(b[p].id[AXI_ID_W-1:MEM_TAG_W]))) begin
          strays++;
        end else if (b_valid[p]) begin
          int c;
          int t;
          c = int'(b[p].id[AXI_ID_W-1:MEM_TAG_W]);
          t = int'(b[p].id[MEM_TAG_W-1:0]);
          req[c][t].b_sent = 1'b1;
          axi_writes[p]--;
          if (b[p].resp[1] && !err_found) begin
            errors.push_back('{client_e'(c), b[p].resp, {req[c][t].line, 6'd0}, cycle + ErrorDelay
                             });
            err_found = 1'b1;
          end
        end
      end

      // Responses at the clients, the fetcher's beat of port p on lane p
      for (int p = 0; p < Ports; p++) begin
        if (fetch_rsp_valid[p]) begin
          if (req[CLIENT_FETCH][fetch_rsp[p].tag].port != p)
            fail($sformatf("fetch tag %0d: beat on lane %0d", fetch_rsp[p].tag, p));
          check_read_beat(int'(CLIENT_FETCH), fetch_rsp[p]);
        end
      end
      if (fetch_rsp_valid == '1) fetch_both_lanes++;
      for (int c = 0; c < Clients; c++) begin
        if (rsp_valid[c]) begin
          int t;
          if (is_read(c)) begin
            check_read_beat(c, rd_rsp[c]);
          end else begin
            t = int'(wr_rsp[c].tag);
            if (!req[c][t].active || !req[c][t].b_sent) begin
              fail($sformatf("client %0d: write response for tag %0d not sent", c, t));
            end else begin
              if (wr_rsp[c].resp != req[c][t].bresp)
                fail($sformatf("client %0d tag %0d: write resp", c, t));
              req[c][t].active = 1'b0;
              free_tags[c].push_back(t);
              writes_checked++;
              port_writes[req[c][t].port]--;
              requests_done++;
            end
          end
        end
      end

      // Error reports, one per cycle at a fixed delay
      if (axi_error_valid) begin
        if (errors.size() == 0 || errors[0].due != cycle) begin
          fail("error report not expected in this cycle");
        end else begin
          if (axi_error.client != errors[0].client || axi_error.resp != errors[0].resp ||
              axi_error.addr != errors[0].addr) begin
            fail($sformatf(
                 "error report %0d/%0d/%h, expected %0d/%0d/%h",
                 axi_error.client,
                 axi_error.resp,
                 axi_error.addr,
                 errors[0].client,
                 errors[0].resp,
                 errors[0].addr
                 ));
          end
          if (first_error_checked == 0) begin
            $display("first error: client %0d resp %0d address %h", axi_error.client,
                     axi_error.resp, axi_error.addr);
          end
          first_error_checked++;
          errors_reported++;
          void'(errors.pop_front());
        end
      end
      if (errors.size() != 0 && errors[0].due < cycle) begin
        fail("error report missing");
        void'(errors.pop_front());
      end

      // Busy while a request taken two cycles ago is not finished
      begin
        bit old_request;
        old_request = 1'b0;
        for (int c = 0; c < Clients; c++) begin
          for (int t = 0; t < Tags; t++) begin
            if (req[c][t].active && req[c][t].accepted <= cycle - 2) old_request = 1'b1;
          end
        end
        if (old_request && !busy) fail("busy low with a request in flight");
      end

      // Bounded wait, counted as the specification states it: 2 * (16 - share) + clients with
      // a share, for a client with a share and an untaken line for a port with room
      begin
        int rd_holders;
        int wr_holders;
        rd_holders = int'(cfg.share[CLIENT_CMD] != 0) + int'(cfg.share[CLIENT_FETCH] != 0) +
            int'(cfg.share[CLIENT_LOAD] != 0);
        wr_holders = int'(cfg.share[CLIENT_LIST] != 0) + int'(cfg.share[CLIENT_STORE] != 0);
        for (int p = 0; p < Ports; p++) begin
          for (int c = 0; c < 3; c++) begin
            int bound;
            bound = 2 * (16 - int'(cfg.share[read_client[c]])) + rd_holders;
            if (u_dut.u_rd_sched.claim_o[c][p]) rd_wait[c][p] = 0;
            else if (u_dut.u_rd_sched.wait_open_o[c][p]) rd_wait[c][p]++;
            else if (u_dut.u_rd_sched.room_i[p]) rd_wait[c][p] = 0;
            if (rd_wait[c][p] > max_rd_wait) begin
              max_rd_wait  = rd_wait[c][p];
              max_rd_bound = bound;
            end
            if (rd_wait[c][p] > bound) begin
              fail($sformatf("read client %0d waits %0d on port %0d", c, rd_wait[c][p], p));
            end
          end
          for (int c = 0; c < 2; c++) begin
            int bound;
            bound = 2 * (16 - int'(cfg.share[write_client[c]])) + wr_holders;
            if (u_dut.u_wr_sched.claim_o[c][p]) wr_wait[c][p] = 0;
            else if (u_dut.u_wr_sched.wait_open_o[c][p]) wr_wait[c][p]++;
            else if (u_dut.u_wr_sched.room_i[p]) wr_wait[c][p] = 0;
            if (wr_wait[c][p] > max_wr_wait) begin
              max_wr_wait  = wr_wait[c][p];
              max_wr_bound = bound;
            end
            if (wr_wait[c][p] > bound) begin
              fail($sformatf("write client %0d waits %0d on port %0d", c, wr_wait[c][p], p));
            end
          end
        end
      end
    end

    // -------------------------------------------------------------------------------------------
    // Next stimulus
    // -------------------------------------------------------------------------------------------

    for (int c = 0; c < Clients; c++) begin
      if (!rst_n || (req_valid[c] && req_ready[c])) req_valid[c] <= 1'b0;
      if (rst_n && (!req_valid[c] || req_ready[c]) && !stop_issue && free_tags[c].size() != 0 &&
          may_offer(c) && chance(issue_pct[c])) begin
        int t;
        t = free_tags[c].pop_front();
        req_valid[c] <= 1'b1;
        req_tag[c]   <= MEM_TAG_W'(t);
        req_line[c]  <= next_line(c);
        for (int i = 0; i < LINE_W / 32; i++) req_data[c][i*32+:32] <= $urandom();
        req_strb[c] <= chance(50) ? '1 : {$urandom(), $urandom()};
      end
    end

    for (int p = 0; p < Ports; p++) begin
      ar_ready[p] <= rst_n && chance(ar_ready_pct);
      aw_ready[p] <= rst_n && chance(aw_ready_pct);
      w_ready[p]  <= rst_n && chance(w_ready_pct);

      // One R beat of a random ready read, so reads interleave and finish out of order. A held
      // port answers nothing.
      r_valid[p]  <= 1'b0;
      if (rst_n && p != held_port && chance(r_valid_pct)) begin
        automatic int pick[$];
        for (int i = 0; i < rd_pending[p].size(); i++)
        if (rd_pending[p][i].due <= cycle) pick.push_back(i);
        if (pick.size() != 0) begin
          int i;
          int c;
          int t;
          int k;
          i = pick[$urandom_range(pick.size()-1)];
          c = rd_pending[p][i].client;
          t = rd_pending[p][i].tag;
          k = rd_pending[p][i].beats;
          r_valid[p] <= 1'b1;
          r[p].id <= {CLIENT_W'(c), MEM_TAG_W'(t)};
          r[p].data <= req[c][t].rdata[k];
          r[p].resp <= req[c][t].rresp[k];
          r[p].last <= (k == 1);
          if (k == 1) rd_pending[p].delete(i);
          else rd_pending[p][i].beats = 1;
        end else if (stray_pct != 0 && chance(stray_pct)) begin
          r_valid[p] <= 1'b1;
          r[p].id <= stray_id(1'b1);
          r[p].data <= random_beat();
          r[p].resp <= axi_resp_e'($urandom_range(3));
          r[p].last <= 1'(chance(50));
        end
      end

      b_valid[p] <= 1'b0;
      if (rst_n && p != held_port && chance(b_valid_pct)) begin
        automatic int pick[$];
        for (int i = 0; i < b_pending[p].size(); i++)
        if (b_pending[p][i].due <= cycle) pick.push_back(i);
        if (pick.size() != 0) begin
          int i;
          int c;
          int t;
          i = pick[$urandom_range(pick.size()-1)];
          c = b_pending[p][i].client;
          t = b_pending[p][i].tag;
          b_valid[p] <= 1'b1;
          b[p].id <= {CLIENT_W'(c), MEM_TAG_W'(t)};
          b[p].resp <= req[c][t].bresp;
          b_pending[p].delete(i);
        end else if (stray_pct != 0 && chance(stray_pct)) begin
          b_valid[p] <= 1'b1;
          b[p].id <= stray_id(1'b0);
          b[p].resp <= axi_resp_e'($urandom_range(3));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------------------------

  task automatic set_shares(int s0, int s1, int s2, int s3, int s4);
    cfg.share[0] = SHARE_W'(s0);
    cfg.share[1] = SHARE_W'(s1);
    cfg.share[2] = SHARE_W'(s2);
    cfg.share[3] = SHARE_W'(s3);
    cfg.share[4] = SHARE_W'(s4);
  endtask

  task automatic random_shares();
    int left;
    left = 16;
    for (int c = 0; c < Clients; c++) begin
      int s;
      s = rand_range(1, left - (Clients - 1 - c) > 6 ? 6 : left - (Clients - 1 - c));
      cfg.share[c] = SHARE_W'(s);
      left -= s;
    end
  endtask

  task automatic random_traffic();
    for (int c = 0; c < Clients; c++) begin
      issue_pct[c]   = rand_range(20, 100);
      addr_mode[c]   = rand_range(0, 2);
      stream_line[c] = LINE_ADDR_W'({$urandom(), $urandom()});
    end
    ar_ready_pct = 70;
    aw_ready_pct = 70;
    w_ready_pct  = 70;
    r_valid_pct  = rand_range(60, 100);
    b_valid_pct  = rand_range(60, 100);
  endtask

  // Phase changes happen at the falling edge, away from the model's sampling
  task automatic run_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic drain(string name);
    longint start;
    stop_issue = 1'b1;
    start = cycle;
    while ((outstanding() != 0 || errors.size() != 0) && cycle - start < 50_000) @(negedge clk);
    if (outstanding() != 0) fail($sformatf("%s: %0d requests never finished", name, outstanding()));
    run_cycles(8);
    if (busy) fail($sformatf("%s: busy high after the drain", name));
    stop_issue = 1'b0;
  endtask

  task automatic widen_tags(int c, int n);
    for (int t = tag_limit[c]; t < n; t++) free_tags[c].push_back(t);
    if (n > tag_limit[c]) tag_limit[c] = n;
  endtask

  // Port 0 answers nothing while client c first fills its VOQ for port 0 and then offers lines
  // of port 1 only. Port 1 must keep its data channel busy all the same.
  task automatic held_port_scene(int c);
    int  closed;
    int  waited;
    real rate;
    for (int k = 0; k < Clients; k++) issue_pct[k] = 0;
    widen_tags(c, 200);
    ar_ready_pct = 100;
    aw_ready_pct = 100;
    w_ready_pct = 100;
    r_valid_pct = 100;
    b_valid_pct = 100;
    latency_min = 20;
    latency_max = 20;
    held_port = 0;
    target_port[c] = 0;
    addr_mode[c] = 3;
    fill_voq[c] = 1'b1;
    issue_pct[c] = 100;

    // Fill until the VOQ for port 0 stays full
    closed = 0;
    waited = 0;
    while (closed < 32 && waited < 3000) begin
      run_cycles(1);
      waited++;
      closed = (voq_level(c, 0) < int'(u_dut.VoqDepth)) ? 0 : closed + 1;
    end
    if (closed < 32) fail($sformatf("client %0d: VOQ for the held port never filled", c));
    $display("held port: client %0d, port 0 holds %0d reads and %0d writes on AXI", c,
             axi_reads[0], axi_writes[0]);
    if (is_read(c) && axi_reads[0] != ReadsPerPort)
      fail($sformatf("held port: %0d reads in flight on port 0", axi_reads[0]));
    if (!is_read(c) && axi_writes[0] != WritesPerPort)
      fail($sformatf("held port: %0d writes in flight on port 0", axi_writes[0]));

    // Lines of the free port only
    fill_voq[c] = 1'b0;
    target_port[c] = 1;
    run_cycles(200);
    r_beats[1] = 0;
    w_beats[1] = 0;
    run_cycles(2000);
    rate = real'(is_read(c) ? r_beats[1] : w_beats[1]) / 2000.0;
    $display("held port: client %0d, port 1 carries %.3f %s beats per cycle", c, rate,
             is_read(c) ? "R" : "W");
    if (rate < FullRate) begin
      fail($sformatf("held port: client %0d, port 1 at %.3f beats per cycle", c, rate));
    end

    issue_pct[c] = 0;
    addr_mode[c] = 0;
    held_port = -1;
    drain($sformatf("held port, client %0d", c));
  endtask

  function automatic bit at_limits(int p);
    return axi_reads_peak[p] == ReadsPerPort && axi_writes_peak[p] == WritesPerPort;
  endfunction

  task automatic do_reset(int hold);
    rst_n = 1'b0;
    run_cycles(hold);
    clear_model();
    rst_n = 1'b1;
    resets_done++;
  endtask

  initial begin
    int  seed;
    int  waited;
    real total;
    real rd_total;
    real wr_total;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    cfg = '0;
    set_shares(4, 3, 4, 2, 3);
    cfg.arcache = 4'hF;
    cfg.awcache = 4'h7;
    cfg.axprot  = 3'd2;
    for (int c = 0; c < Clients; c++) tag_limit[c] = 48;
    tag_limit[CLIENT_FETCH] = 200;
    tag_limit[CLIENT_STORE] = 120;
    latency_min = 1;
    latency_max = 200;
    error_pct = 3;
    held_port = -1;
    stray_pct = 0;
    for (int c = 0; c < Clients; c++) begin
      target_port[c] = 0;
      fill_voq[c] = 1'b0;
    end
    req_valid = '0;
    r_valid = '0;
    b_valid = '0;
    ar_ready = '0;
    aw_ready = '0;
    w_ready = '0;
    clear_model();
    random_traffic();

    run_cycles(3);
    rst_n = 1'b1;

    // Random traffic with a reset in the middle, then a drain
    for (int round = 0; round < 3; round++) begin
      random_shares();
      random_traffic();
      cfg.arcache = 4'($urandom());
      cfg.awcache = 4'($urandom());
      cfg.axprot  = 3'($urandom());
      run_cycles(6000);
      if (round == 1) begin
        do_reset(rand_range(1, 5));
        run_cycles(4000);
      end
      drain($sformatf("round %0d", round));
    end

    // Zero shares: the zero-share clients are served once the others stop
    set_shares(6, 0, 6, 0, 4);
    random_traffic();
    run_cycles(4000);
    drain("zero shares");

    // Bandwidth shares with every client saturated and the ports as the bottleneck
    set_shares(5, 4, 3, 2, 2);
    error_pct   = 0;
    latency_min = 20;
    latency_max = 100;
    for (int c = 0; c < Clients; c++) begin
      issue_pct[c] = 100;
      addr_mode[c] = 0;
    end
    ar_ready_pct = 30;
    aw_ready_pct = 25;
    w_ready_pct  = 90;
    r_valid_pct  = 100;
    b_valid_pct  = 100;
    run_cycles(2000);
    for (int c = 0; c < Clients; c++) issued_count[c] = 0;
    measure = 1'b1;
    run_cycles(20000);
    measure = 1'b0;
    rd_total = real'(issued_count[CLIENT_CMD] + issued_count[CLIENT_FETCH] + issued_count[CLIENT_LOAD]);
    wr_total = real'(issued_count[CLIENT_LIST] + issued_count[CLIENT_STORE]);
    for (int c = 0; c < Clients; c++) begin
      real got;
      real want;
      real share_sum;
      share_sum = is_read(c) ? real'(cfg.share[0] + cfg.share[2] + cfg.share[3]) :
          real'(cfg.share[1] + cfg.share[4]);
      total = is_read(c) ? rd_total : wr_total;
      got = real'(issued_count[c]) / total;
      want = real'(cfg.share[c]) / share_sum;
      $display("share: client %0d share %0d lines %0d fraction %.3f expected %.3f", c,
               cfg.share[c], issued_count[c], got, want);
      if (got < want - ShareTolerance || got > want + ShareTolerance) begin
        fail($sformatf("client %0d bandwidth fraction %.3f, expected %.3f", c, got, want));
      end
    end
    drain("shares");

    // The fetcher alone behind a long round trip fills both ports to the read limit
    for (int c = 0; c < Clients; c++) issue_pct[c] = 0;
    issue_pct[CLIENT_FETCH] = 100;
    addr_mode[CLIENT_FETCH] = 0;
    ar_ready_pct = 100;
    r_valid_pct = 100;
    latency_min = 300;
    latency_max = 320;
    port_reads_peak = 0;
    for (int p = 0; p < Ports; p++) axi_reads_peak[p] = 0;
    run_cycles(6000);
    drain("read limit");
    $display("reads in flight: peak %0d per port, limit %0d", port_reads_peak, ReadsPerPort);
    for (int p = 0; p < Ports; p++) begin
      $display("port %0d: peak of %0d reads between AR and the last R beat", p, axi_reads_peak[p]);
      if (axi_reads_peak[p] != ReadsPerPort)
        fail($sformatf("port %0d never had %0d reads in flight on AXI", p, ReadsPerPort));
    end

    // The fetcher streams consecutive lines, which alternate between the ports, so only the read
    // limit can leave R cycles idle at this round trip. The slave presents a read's first beat
    // one cycle after it is due, so the due time is two cycles short of the round trip.
    addr_mode[CLIENT_FETCH] = 1;
    latency_min = RoundTrip - 2;
    latency_max = RoundTrip - 2;
    run_cycles(1000);
    for (int p = 0; p < Ports; p++) r_beats[p] = 0;
    run_cycles(4000);
    for (int p = 0; p < Ports; p++) begin
      real rate;
      rate = real'(r_beats[p]) / 4000.0;
      $display("port %0d: %.3f R beats per cycle at a %0d-cycle round trip", p, rate, RoundTrip);
      if (rate < FullRate) fail($sformatf("port %0d: %.3f R beats per cycle", p, rate));
    end

    // The same round trip with random lines from the fetcher and the tile loads, for the record
    addr_mode[CLIENT_FETCH] = 0;
    issue_pct[CLIENT_LOAD] = 100;
    addr_mode[CLIENT_LOAD] = 0;
    run_cycles(1000);
    for (int p = 0; p < Ports; p++) r_beats[p] = 0;
    run_cycles(4000);
    for (int p = 0; p < Ports; p++) begin
      $display("port %0d: %.3f R beats per cycle at a %0d-cycle round trip with random lines", p,
               real'(r_beats[p]) / 4000.0, RoundTrip);
    end
    drain("round trip");

    // One port held while a client keeps sending lines of the other
    held_port_scene(int'(CLIENT_LIST));
    held_port_scene(int'(CLIENT_LOAD));

    // Both write clients behind a long round trip fill both ports to the write limit
    for (int c = 0; c < Clients; c++) issue_pct[c] = 0;
    widen_tags(int'(CLIENT_LIST), 200);
    widen_tags(int'(CLIENT_STORE), 200);
    issue_pct[CLIENT_LIST] = 100;
    issue_pct[CLIENT_STORE] = 100;
    addr_mode[CLIENT_LIST] = 0;
    addr_mode[CLIENT_STORE] = 0;
    aw_ready_pct = 100;
    w_ready_pct = 100;
    b_valid_pct = 100;
    latency_min = 300;
    latency_max = 320;
    for (int p = 0; p < Ports; p++) axi_writes_peak[p] = 0;
    run_cycles(3000);
    drain("write limit");
    for (int p = 0; p < Ports; p++) begin
      $display("port %0d: peak of %0d writes between AW and B", p, axi_writes_peak[p]);
      if (axi_writes_peak[p] != WritesPerPort)
        fail($sformatf("port %0d never had %0d writes in flight on AXI", p, WritesPerPort));
    end

    // Both write clients stream consecutive lines at the round trip from AW to B. The slave
    // answers B one cycle after it is due, and a write is due after its second W beat, which
    // comes two cycles after AW at the earliest.
    addr_mode[CLIENT_LIST] = 1;
    addr_mode[CLIENT_STORE] = 1;
    latency_min = RoundTrip - 3;
    latency_max = RoundTrip - 3;
    run_cycles(1000);
    for (int p = 0; p < Ports; p++) w_beats[p] = 0;
    run_cycles(4000);
    for (int p = 0; p < Ports; p++) begin
      real rate;
      rate = real'(w_beats[p]) / 4000.0;
      $display("port %0d: %.3f W beats per cycle at a %0d-cycle round trip", p, rate, RoundTrip);
      if (rate < FullRate) fail($sformatf("port %0d: %.3f W beats per cycle", p, rate));
    end
    drain("write round trip");

    // Responses whose IDs name no client of their kind, while reads and writes sit at their
    // limits. The switch drops them and must still keep every port at exactly its limits.
    issue_pct[CLIENT_FETCH] = 100;
    addr_mode[CLIENT_FETCH] = 0;
    addr_mode[CLIENT_LIST] = 0;
    addr_mode[CLIENT_STORE] = 0;
    latency_min = 300;
    latency_max = 320;
    stray_pct = 20;
    for (int p = 0; p < Ports; p++) begin
      axi_reads_peak[p]  = 0;
      axi_writes_peak[p] = 0;
    end

    // The last reads of a port's limit need matches for that port in consecutive cycles.
    // Lines that alternate between the ports stop one read short, and random lines do on some
    // seeds, so the phase opens with lines of port 0 only until it is at its limits, then of
    // port 1.
    waited = 0;
    for (int p = 0; p < Ports; p++) begin
      for (int c = 0; c < Clients; c++) begin
        addr_mode[c]   = 3;
        target_port[c] = p;
      end
      while (!at_limits(p) && waited < 2500) begin
        run_cycles(1);
        waited++;
      end
    end
    for (int c = 0; c < Clients; c++) addr_mode[c] = 0;
    run_cycles(3000 - waited);
    stray_pct = 0;
    drain("stray responses");
    $display("stray responses: %0d, lines of one port at a time for the first %0d cycles", strays,
             waited);
    if (strays == 0) fail("no stray response sent");
    for (int p = 0; p < Ports; p++) begin
      $display("port %0d: peak of %0d reads and %0d writes on AXI with stray responses", p,
               axi_reads_peak[p], axi_writes_peak[p]);
      if (axi_reads_peak[p] != ReadsPerPort || axi_writes_peak[p] != WritesPerPort)
        fail($sformatf("port %0d: limits not reached with stray responses", p));
    end
    latency_min = 1;
    latency_max = 200;

    // Reset in traffic once more, with errors
    error_pct   = 5;
    random_traffic();
    run_cycles(3000);
    do_reset(2);
    run_cycles(3000);
    drain("final");

    $display("requests %0d (reads %0d, writes %0d), read beats %0d, error reports %0d, resets %0d",
             requests_done, reads_checked, writes_checked, beats_checked, errors_reported,
             resets_done);
    $display(
        "longest wait: reads %0d (bound %0d), writes %0d (bound %0d); longest request to AXI handshake %0d cycles",
        max_rd_wait, max_rd_bound, max_wr_wait, max_wr_bound, max_issue_delay);
    $display("fetch beats on both lanes in %0d cycles", fetch_both_lanes);
    if (fetch_both_lanes == 0) fail("the fetcher never took two beats in one cycle");
    if (requests_done < 10000 || errors_reported == 0 || first_error_checked == 0) begin
      fail("too little traffic or no error seen");
    end
    if (failures == 0) begin
      $display("tb_mem_switch: PASS");
      $finish;
    end else begin
      $display("tb_mem_switch: FAIL (%0d errors)", failures);
      $fatal(1);
    end
  end

  initial begin
    run_cycles(Watchdog);
    $display("tb_mem_switch: FAIL (watchdog)");
    $fatal(1);
  end

endmodule
