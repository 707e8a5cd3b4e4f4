// Memory switch: joins the five memory clients to the two AXI4 manager ports.
//
// Each request is queued in a VOQ chosen by the hash of its line address, and two weighted iSLIP
// matchers, one for reads and one for writes, move VOQ heads into per-port AR, AW and W queues.
// Responses are queued per port in arrival order and routed back by the client bits of the ID,
// with room for every read and write in flight reserved at match time so that R and B are never
// stalled. Error responses look up the failing request's address in a per-client tag table.

`include "dm_assert.svh"

module dm_mem_switch
  import dm_tbr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input reg_cfg_t cfg_i,

    input  logic        cmd_rd_req_valid_i,
    output logic        cmd_rd_req_ready_o,
    input  mem_rd_req_t cmd_rd_req_i,
    output logic        cmd_rd_rsp_valid_o,
    output mem_rd_rsp_t cmd_rd_rsp_o,

    input  logic        list_wr_req_valid_i,
    output logic        list_wr_req_ready_o,
    input  mem_wr_req_t list_wr_req_i,
    output logic        list_wr_rsp_valid_o,
    output mem_wr_rsp_t list_wr_rsp_o,

    input  logic                        fetch_rd_req_valid_i,
    output logic                        fetch_rd_req_ready_o,
    input  mem_rd_req_t                 fetch_rd_req_i,
    output logic        [AXI_PORTS-1:0] fetch_rd_rsp_valid_o,
    output mem_rd_rsp_t [AXI_PORTS-1:0] fetch_rd_rsp_o,

    input  logic        load_rd_req_valid_i,
    output logic        load_rd_req_ready_o,
    input  mem_rd_req_t load_rd_req_i,
    output logic        load_rd_rsp_valid_o,
    output mem_rd_rsp_t load_rd_rsp_o,

    input  logic        store_wr_req_valid_i,
    output logic        store_wr_req_ready_o,
    input  mem_wr_req_t store_wr_req_i,
    output logic        store_wr_rsp_valid_o,
    output mem_wr_rsp_t store_wr_rsp_o,

    output logic    [AXI_PORTS-1:0] aw_valid_o,
    input  logic    [AXI_PORTS-1:0] aw_ready_i,
    output axi_ax_t [AXI_PORTS-1:0] aw_o,
    output logic    [AXI_PORTS-1:0] w_valid_o,
    input  logic    [AXI_PORTS-1:0] w_ready_i,
    output axi_w_t  [AXI_PORTS-1:0] w_o,
    input  logic    [AXI_PORTS-1:0] b_valid_i,
    output logic    [AXI_PORTS-1:0] b_ready_o,
    input  axi_b_t  [AXI_PORTS-1:0] b_i,
    output logic    [AXI_PORTS-1:0] ar_valid_o,
    input  logic    [AXI_PORTS-1:0] ar_ready_i,
    output axi_ax_t [AXI_PORTS-1:0] ar_o,
    input  logic    [AXI_PORTS-1:0] r_valid_i,
    output logic    [AXI_PORTS-1:0] r_ready_o,
    input  axi_r_t  [AXI_PORTS-1:0] r_i,

    output logic       axi_error_valid_o,
    output axi_error_t axi_error_o,

    output logic busy_o
);

  localparam int unsigned Ports = AXI_PORTS;
  localparam int unsigned RdClients = 3;
  localparam int unsigned WrClients = 2;
  localparam int unsigned VoqDepth = 4;
  localparam int unsigned VoqCountW = $clog2(VoqDepth + 1);
  localparam int unsigned QueueDepth = 6;
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam int unsigned QueueRoom = QueueDepth - 3;
  localparam int unsigned RdInflightMax = 80;
  localparam int unsigned WrInflightMax = 80;
  localparam int unsigned InflightMax = (RdInflightMax > WrInflightMax) ? RdInflightMax :
      WrInflightMax;
  localparam int unsigned InflightW = $clog2(InflightMax + 1);
  localparam int unsigned RdInflightRoom = RdInflightMax - 3;
  localparam int unsigned WrInflightRoom = WrInflightMax - 3;
  localparam int unsigned RBeats = 2 * RdInflightMax;
  localparam int unsigned RCountW = $clog2(RBeats + 1);
  localparam int unsigned BCountW = $clog2(WrInflightMax + 1);
  localparam int unsigned AwOpenW = 4;
  localparam int unsigned IdClients = 1 << CLIENT_W;

  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [2:0] Size32 = 3'd5;
  localparam logic [NUM_CLIENTS-1:0] ReadMask = NUM_CLIENTS'(
      (1 << CLIENT_CMD) | (1 << CLIENT_FETCH) | (1 << CLIENT_LOAD));
  localparam logic [NUM_CLIENTS-1:0] WriteMask = NUM_CLIENTS'(
      (1 << CLIENT_LIST) | (1 << CLIENT_STORE));
  localparam logic [NUM_CLIENTS-1:0] LaneMask = NUM_CLIENTS'(1 << CLIENT_FETCH);

  // Local client order of each matcher
  localparam client_e RdClient[RdClients] = '{CLIENT_CMD, CLIENT_FETCH, CLIENT_LOAD};
  localparam client_e WrClient[WrClients] = '{CLIENT_LIST, CLIENT_STORE};

  typedef struct packed {
    logic [LINE_W-1:0]     data;
    logic [LINE_BYTES-1:0] strb;
  } wline_t;

  function automatic logic port_of(logic [LINE_ADDR_W-1:0] line);
    logic port;
    port = 1'b0;
    for (int unsigned b = 0; b < LINE_ADDR_W; b += 6) begin
      port = port ^ line[b];
    end
    return port;
  endfunction

  // The client field of an ID can name clients past the last one, which belong to no mask
  function automatic logic in_mask(logic [NUM_CLIENTS-1:0] mask, logic [CLIENT_W-1:0] client);
    logic [IdClients-1:0] wide;
    wide = IdClients'(mask);
    return wide[client];
  endfunction

  // Only the shares and AXI attributes are used here
  /* verilator lint_off UNUSEDSIGNAL */
  reg_cfg_t cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  assign cfg = cfg_i;

  // Out of reset
  logic live_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // Client requests in local order
  logic [RdClients-1:0] rd_valid;
  logic [RdClients-1:0] rd_ready;
  mem_rd_req_t [RdClients-1:0] rd_req;
  logic [WrClients-1:0] wr_valid;
  logic [WrClients-1:0] wr_ready;
  mem_wr_req_t [WrClients-1:0] wr_req;

  assign rd_valid = {load_rd_req_valid_i, fetch_rd_req_valid_i, cmd_rd_req_valid_i};
  assign rd_req = {load_rd_req_i, fetch_rd_req_i, cmd_rd_req_i};
  assign cmd_rd_req_ready_o = rd_ready[0];
  assign fetch_rd_req_ready_o = rd_ready[1];
  assign load_rd_req_ready_o = rd_ready[2];
  assign wr_valid = {store_wr_req_valid_i, list_wr_req_valid_i};
  assign wr_req = {store_wr_req_i, list_wr_req_i};
  assign list_wr_req_ready_o = wr_ready[0];
  assign store_wr_req_ready_o = wr_ready[1];

  // Schedule slots
  logic [SCHEDULE_SLOTS-1:0][NUM_CLIENTS-1:0] owner;
  logic [SCHEDULE_SLOTS-1:0][  RdClients-1:0] rd_owner;
  logic [SCHEDULE_SLOTS-1:0][  WrClients-1:0] wr_owner;

  dm_ms_slots u_slots (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .share_i(cfg.share),
      .owner_o(owner)
  );

  always_comb begin
    for (int unsigned k = 0; k < SCHEDULE_SLOTS; k++) begin
      for (int unsigned c = 0; c < RdClients; c++) begin
        rd_owner[k][c] = owner[k][RdClient[c]];
      end
      for (int unsigned c = 0; c < WrClients; c++) begin
        wr_owner[k][c] = owner[k][WrClient[c]];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Read VOQs and matcher
  // ---------------------------------------------------------------------------------------------

  logic [RdClients-1:0][Ports-1:0] rd_voq_ready;
  logic [RdClients-1:0][Ports-1:0] rd_voq_valid;
  logic [RdClients-1:0][Ports-1:0] rd_voq_pop;
  mem_rd_req_t [RdClients-1:0][Ports-1:0] rd_voq_head;
  logic [RdClients-1:0][Ports-1:0][VoqCountW-1:0] rd_voq_count;
  logic [Ports-1:0] rd_xfer;
  logic [Ports-1:0][1:0] rd_xfer_client;
  logic [Ports-1:0] rd_room;
  // Wait observation, read by the testbench
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RdClients-1:0][Ports-1:0] rd_wait_open;
  logic [RdClients-1:0][Ports-1:0] rd_claim;
  /* verilator lint_on UNUSEDSIGNAL */
  logic rd_sched_busy;

  // Head line and client number of each read VOQ, by port
  typedef struct packed {
    logic [CLIENT_W-1:0] client;
    mem_rd_req_t line;
  } rd_head_t;

  rd_head_t rd_heads[Ports][RdClients];

  for (genvar p = 0; p < Ports; p++) begin : gen_rd_heads
    for (genvar c = 0; c < RdClients; c++) begin : gen_client
      assign rd_heads[p][c] = '{client: RdClient[c], line: rd_voq_head[c][p]};
    end
  end

  // A client's ready looks only at the VOQ of the port its line hashes to, so a full VOQ on one
  // port never holds back lines for the other. Every client drives its request from flops, so
  // the hash adds no loop through ready. An idle client's line may never have been written, so
  // ready stays high without a request and stays known from reset.
  for (genvar c = 0; c < RdClients; c++) begin : gen_rd_client
    logic port;
    assign port = port_of(rd_req[c].line);
    assign rd_ready[c] = live_q && (!rd_valid[c] || rd_voq_ready[c][port]);

    for (genvar p = 0; p < Ports; p++) begin : gen_port
      assign rd_voq_pop[c][p] = rd_xfer[p] && (rd_xfer_client[p] == 2'(c));

      dm_fifo #(
          .T    (mem_rd_req_t),
          .DEPTH(VoqDepth)
      ) u_voq (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .flush_i    (1'b0),
          .in_valid_i (rd_valid[c] && rd_ready[c] && (port == 1'(p))),
          .in_ready_o (rd_voq_ready[c][p]),
          .in_data_i  (rd_req[c]),
          .out_valid_o(rd_voq_valid[c][p]),
          .out_ready_i(rd_voq_pop[c][p]),
          .out_data_o (rd_voq_head[c][p]),
          .count_o    (rd_voq_count[c][p])
      );

      `DM_ASSERT_IMPL(a_pop_valid, rd_voq_pop[c][p], rd_voq_valid[c][p])
    end

    `DM_ASSERT_STABLE_HS(a_req_stable, rd_valid[c], rd_ready[c], rd_req[c])
  end

  dm_ms_sched #(
      .CLIENTS(RdClients),
      .COUNT_W(VoqCountW)
  ) u_rd_sched (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .owner_i      (rd_owner),
      .count_i      (rd_voq_count),
      .room_i       (rd_room),
      .xfer_valid_o (rd_xfer),
      .xfer_client_o(rd_xfer_client),
      .wait_open_o  (rd_wait_open),
      .claim_o      (rd_claim),
      .busy_o       (rd_sched_busy)
  );

  // ---------------------------------------------------------------------------------------------
  // Write VOQs and matcher
  // ---------------------------------------------------------------------------------------------

  logic [WrClients-1:0][Ports-1:0] wr_voq_ready;
  logic [WrClients-1:0][Ports-1:0] wr_voq_valid;
  logic [WrClients-1:0][Ports-1:0] wr_voq_pop;
  mem_wr_req_t [WrClients-1:0][Ports-1:0] wr_voq_head;
  logic [WrClients-1:0][Ports-1:0][VoqCountW-1:0] wr_voq_count;
  logic [Ports-1:0] wr_xfer;
  logic [Ports-1:0] wr_xfer_client;
  logic [Ports-1:0] wr_room;
  // Wait observation, read by the testbench
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WrClients-1:0][Ports-1:0] wr_wait_open;
  logic [WrClients-1:0][Ports-1:0] wr_claim;
  /* verilator lint_on UNUSEDSIGNAL */
  logic wr_sched_busy;

  for (genvar c = 0; c < WrClients; c++) begin : gen_wr_client
    logic port;
    assign port = port_of(wr_req[c].line);
    assign wr_ready[c] = live_q && (!wr_valid[c] || wr_voq_ready[c][port]);

    for (genvar p = 0; p < Ports; p++) begin : gen_port
      assign wr_voq_pop[c][p] = wr_xfer[p] && (wr_xfer_client[p] == 1'(c));

      dm_fifo #(
          .T    (mem_wr_req_t),
          .DEPTH(VoqDepth)
      ) u_voq (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .flush_i    (1'b0),
          .in_valid_i (wr_valid[c] && wr_ready[c] && (port == 1'(p))),
          .in_ready_o (wr_voq_ready[c][p]),
          .in_data_i  (wr_req[c]),
          .out_valid_o(wr_voq_valid[c][p]),
          .out_ready_i(wr_voq_pop[c][p]),
          .out_data_o (wr_voq_head[c][p]),
          .count_o    (wr_voq_count[c][p])
      );

      `DM_ASSERT_IMPL(a_pop_valid, wr_voq_pop[c][p], wr_voq_valid[c][p])
    end

    `DM_ASSERT_STABLE_HS(a_req_stable, wr_valid[c], wr_ready[c], wr_req[c])
  end

  dm_ms_sched #(
      .CLIENTS(WrClients),
      .COUNT_W(VoqCountW)
  ) u_wr_sched (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .owner_i      (wr_owner),
      .count_i      (wr_voq_count),
      .room_i       (wr_room),
      .xfer_valid_o (wr_xfer),
      .xfer_client_o(wr_xfer_client),
      .wait_open_o  (wr_wait_open),
      .claim_o      (wr_claim),
      .busy_o       (wr_sched_busy)
  );

  // ---------------------------------------------------------------------------------------------
  // Port queues and in-flight counts
  // ---------------------------------------------------------------------------------------------

  logic [Ports-1:0] ar_push_ready;
  logic [Ports-1:0][QueueCountW-1:0] ar_count;
  logic [Ports-1:0] aw_push_ready;
  logic [Ports-1:0][QueueCountW-1:0] aw_count;
  logic [Ports-1:0] w_push_ready;
  logic [Ports-1:0][QueueCountW-1:0] w_count;
  logic [Ports-1:0] w_head_valid;
  wline_t [Ports-1:0] w_head;
  logic [Ports-1:0] w_pop;
  logic [Ports-1:0] w_beat_q;
  logic [Ports-1:0][AwOpenW-1:0] aw_open_q;
  logic [Ports-1:0][InflightW-1:0] rd_inflight_q;
  logic [Ports-1:0][InflightW-1:0] wr_inflight_q;
  logic [Ports-1:0] r_pop;
  logic [Ports-1:0] b_pop;
  axi_r_t [Ports-1:0] r_head;
  logic [Ports-1:0] r_head_valid;
  axi_b_t [Ports-1:0] b_head;
  logic [Ports-1:0] b_head_valid;
  logic [Ports-1:0][RCountW-1:0] r_count;
  logic [Ports-1:0][BCountW-1:0] b_count;

  for (genvar p = 0; p < Ports; p++) begin : gen_port
    rd_head_t rd_match;
    mem_rd_req_t rd_line;
    mem_wr_req_t wr_line;
    axi_ax_t ar;
    axi_ax_t aw;
    logic r_push_ready;
    logic b_push_ready;
    logic aw_fire;
    logic w_fire;

    // Matched read into the AR queue
    dm_span_read #(
        .T          (rd_head_t),
        .ENTRIES    (RdClients),
        .INDEX_WIDTH($bits(rd_xfer_client[p]))
    ) u_match_read (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .read_i   (rd_xfer[p]),
        .entries_i(rd_heads[p]),
        .index_i  (rd_xfer_client[p]),
        .entry_o  (rd_match)
    );

    assign rd_line = rd_match.line;
    always_comb begin
      ar.id    = {rd_match.client, rd_line.tag};
      ar.addr  = {rd_line.line, LINE_SHIFT'(0)};
      ar.len   = AXI_LEN_W'(BEATS_PER_LINE - 1);
      ar.size  = Size32;
      ar.burst = BurstIncr;
      ar.cache = cfg.arcache;
      ar.prot  = cfg.axprot;
    end

    dm_fifo #(
        .T    (axi_ax_t),
        .DEPTH(QueueDepth)
    ) u_ar_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (rd_xfer[p]),
        .in_ready_o (ar_push_ready[p]),
        .in_data_i  (ar),
        .out_valid_o(ar_valid_o[p]),
        .out_ready_i(ar_ready_i[p]),
        .out_data_o (ar_o[p]),
        .count_o    (ar_count[p])
    );

    // Matched write into the AW and W queues
    assign wr_line = wr_voq_head[wr_xfer_client[p]][p];
    always_comb begin
      aw.id    = {WrClient[wr_xfer_client[p]], wr_line.tag};
      aw.addr  = {wr_line.line, LINE_SHIFT'(0)};
      aw.len   = AXI_LEN_W'(BEATS_PER_LINE - 1);
      aw.size  = Size32;
      aw.burst = BurstIncr;
      aw.cache = cfg.awcache;
      aw.prot  = cfg.axprot;
    end

    dm_fifo #(
        .T    (axi_ax_t),
        .DEPTH(QueueDepth)
    ) u_aw_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (wr_xfer[p]),
        .in_ready_o (aw_push_ready[p]),
        .in_data_i  (aw),
        .out_valid_o(aw_valid_o[p]),
        .out_ready_i(aw_ready_i[p]),
        .out_data_o (aw_o[p]),
        .count_o    (aw_count[p])
    );

    dm_fifo #(
        .T    (wline_t),
        .DEPTH(QueueDepth)
    ) u_w_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (wr_xfer[p]),
        .in_ready_o (w_push_ready[p]),
        .in_data_i  ('{data: wr_line.data, strb: wr_line.strb}),
        .out_valid_o(w_head_valid[p]),
        .out_ready_i(w_pop[p]),
        .out_data_o (w_head[p]),
        .count_o    (w_count[p])
    );

    // W beats wait for their AW handshake
    assign aw_fire = aw_valid_o[p] && aw_ready_i[p];
    assign w_valid_o[p] = w_head_valid[p] && (aw_open_q[p] != '0);
    assign w_fire = w_valid_o[p] && w_ready_i[p];
    assign w_pop[p] = w_fire && w_beat_q[p];
    assign w_o[p].data = w_beat_q[p] ? w_head[p].data[LINE_W-1:AXI_DATA_W] :
        w_head[p].data[AXI_DATA_W-1:0];
    assign w_o[p].strb = w_beat_q[p] ? w_head[p].strb[LINE_BYTES-1:AXI_STRB_W] :
        w_head[p].strb[AXI_STRB_W-1:0];
    assign w_o[p].last = w_beat_q[p];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        w_beat_q[p]  <= 1'b0;
        aw_open_q[p] <= '0;
      end else begin
        if (w_fire) begin
          w_beat_q[p] <= !w_beat_q[p];
        end
        aw_open_q[p] <= aw_open_q[p] + AwOpenW'(aw_fire) - AwOpenW'(w_pop[p]);
      end
    end

    // Response queues
    dm_fifo_ram #(
        .T    (axi_r_t),
        .DEPTH(RBeats)
    ) u_r_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (r_valid_i[p] && live_q),
        .in_ready_o (r_push_ready),
        .in_data_i  (r_i[p]),
        .out_valid_o(r_head_valid[p]),
        .out_ready_i(r_pop[p]),
        .out_data_o (r_head[p]),
        .count_o    (r_count[p])
    );

    dm_fifo_ram #(
        .T    (axi_b_t),
        .DEPTH(WrInflightMax)
    ) u_b_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (b_valid_i[p] && live_q),
        .in_ready_o (b_push_ready),
        .in_data_i  (b_i[p]),
        .out_valid_o(b_head_valid[p]),
        .out_ready_i(b_pop[p]),
        .out_data_o (b_head[p]),
        .count_o    (b_count[p])
    );

    assign r_ready_o[p] = live_q;
    assign b_ready_o[p] = live_q;

    // Reads and writes in flight, from match to the response handed over. A dropped response
    // whose ID names no client of its kind retires nothing, or the counts would wrap.
    logic r_head_known;
    logic b_head_known;
    logic rd_retire;
    logic wr_retire;
    assign r_head_known = in_mask(ReadMask, r_head[p].id[AXI_ID_W-1:MEM_TAG_W]);
    assign b_head_known = in_mask(WriteMask, b_head[p].id[AXI_ID_W-1:MEM_TAG_W]);
    assign rd_retire = r_pop[p] && r_head[p].last && r_head_known;
    assign wr_retire = b_pop[p] && b_head_known;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_inflight_q[p] <= '0;
        wr_inflight_q[p] <= '0;
      end else begin
        rd_inflight_q[p] <= rd_inflight_q[p] + InflightW'(rd_xfer[p]) - InflightW'(rd_retire);
        wr_inflight_q[p] <= wr_inflight_q[p] + InflightW'(wr_xfer[p]) - InflightW'(wr_retire);
      end
    end

    assign rd_room[p] = (ar_count[p] <= QueueCountW'(QueueRoom)) &&
        (rd_inflight_q[p] <= InflightW'(RdInflightRoom));
    assign wr_room[p] = (aw_count[p] <= QueueCountW'(QueueRoom)) &&
        (w_count[p] <= QueueCountW'(QueueRoom)) && (wr_inflight_q[p] <= InflightW'(WrInflightRoom));

    `DM_ASSERT_IMPL(a_ar_room, rd_xfer[p], ar_push_ready[p])
    `DM_ASSERT_IMPL(a_aw_room, wr_xfer[p], aw_push_ready[p] && w_push_ready[p])
    `DM_ASSERT_IMPL(a_r_room, r_valid_i[p], r_push_ready)
    `DM_ASSERT_IMPL(a_b_room, b_valid_i[p], b_push_ready)
    `DM_ASSERT(a_rd_inflight, rd_inflight_q[p] <= InflightW'(RdInflightMax))
    `DM_ASSERT(a_wr_inflight, wr_inflight_q[p] <= InflightW'(WrInflightMax))
    `DM_ASSERT(a_aw_open, aw_open_q[p] <= AwOpenW'(QueueDepth))
    `DM_ASSERT_STABLE_HS(a_ar_stable, ar_valid_o[p], ar_ready_i[p], ar_o[p])
    `DM_ASSERT_STABLE_HS(a_aw_stable, aw_valid_o[p], aw_ready_i[p], aw_o[p])
    `DM_ASSERT_STABLE_HS(a_w_stable, w_valid_o[p], w_ready_i[p], w_o[p])
    `DM_ASSERT_KNOWN(a_axi_in_known, {
                     aw_ready_i[p], w_ready_i[p], ar_ready_i[p], r_valid_i[p], b_valid_i[p]})
  end

  // ---------------------------------------------------------------------------------------------
  // Response routing
  // ---------------------------------------------------------------------------------------------

  logic [Ports-1:0][CLIENT_W-1:0] r_client;
  logic [Ports-1:0][CLIENT_W-1:0] b_client;
  // Outputs of the other direction's clients and the idle lanes are tied to zero
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_CLIENTS-1:0][Ports-1:0] r_out_valid;
  logic [NUM_CLIENTS-1:0][Ports-1:0] b_out_valid;
  axi_r_t [NUM_CLIENTS-1:0][Ports-1:0] r_out;
  axi_b_t [NUM_CLIENTS-1:0][Ports-1:0] b_out;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar p = 0; p < Ports; p++) begin : gen_rsp_client
    assign r_client[p] = r_head[p].id[AXI_ID_W-1:MEM_TAG_W];
    assign b_client[p] = b_head[p].id[AXI_ID_W-1:MEM_TAG_W];
  end

  dm_ms_route #(
      .T          (axi_r_t),
      .CLIENT_MASK(ReadMask),
      .LANE_MASK  (LaneMask)
  ) u_r_route (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .head_valid_i (r_head_valid),
      .head_client_i(r_client),
      .head_i       (r_head),
      .pop_o        (r_pop),
      .out_valid_o  (r_out_valid),
      .out_o        (r_out)
  );

  dm_ms_route #(
      .T          (axi_b_t),
      .CLIENT_MASK(WriteMask)
  ) u_b_route (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .head_valid_i (b_head_valid),
      .head_client_i(b_client),
      .head_i       (b_head),
      .pop_o        (b_pop),
      .out_valid_o  (b_out_valid),
      .out_o        (b_out)
  );

  function automatic mem_rd_rsp_t rd_rsp(axi_r_t beat);
    mem_rd_rsp_t rsp;
    rsp.tag  = beat.id[MEM_TAG_W-1:0];
    rsp.last = beat.last;
    rsp.resp = beat.resp;
    rsp.data = beat.data;
    return rsp;
  endfunction

  function automatic mem_wr_rsp_t wr_rsp(axi_b_t b);
    mem_wr_rsp_t rsp;
    rsp.tag  = b.id[MEM_TAG_W-1:0];
    rsp.resp = b.resp;
    return rsp;
  endfunction

  assign cmd_rd_rsp_valid_o = r_out_valid[CLIENT_CMD][0];
  assign cmd_rd_rsp_o = rd_rsp(r_out[CLIENT_CMD][0]);
  assign load_rd_rsp_valid_o = r_out_valid[CLIENT_LOAD][0];
  assign load_rd_rsp_o = rd_rsp(r_out[CLIENT_LOAD][0]);
  assign list_wr_rsp_valid_o = b_out_valid[CLIENT_LIST][0];
  assign list_wr_rsp_o = wr_rsp(b_out[CLIENT_LIST][0]);
  assign store_wr_rsp_valid_o = b_out_valid[CLIENT_STORE][0];
  assign store_wr_rsp_o = wr_rsp(b_out[CLIENT_STORE][0]);

  // The fetcher takes a beat from each port per clock, port p's on lane p
  for (genvar p = 0; p < Ports; p++) begin : gen_fetch_lane
    assign fetch_rd_rsp_valid_o[p] = r_out_valid[CLIENT_FETCH][p];
    assign fetch_rd_rsp_o[p] = rd_rsp(r_out[CLIENT_FETCH][p]);
  end

  // ---------------------------------------------------------------------------------------------
  // Error capture
  // ---------------------------------------------------------------------------------------------

  logic [NUM_CLIENTS-1:0] table_write;
  logic [NUM_CLIENTS-1:0][MEM_TAG_W-1:0] table_tag;
  logic [NUM_CLIENTS-1:0][LINE_ADDR_W-1:0] table_line;
  logic [LINE_ADDR_W-1:0] table_rd_line[NUM_CLIENTS];
  logic [LINE_ADDR_W-1:0] error_line;

  always_comb begin
    table_write = '0;
    table_tag   = '0;
    table_line  = '0;
    for (int unsigned c = 0; c < RdClients; c++) begin
      table_write[RdClient[c]] = rd_valid[c] && rd_ready[c];
      table_tag[RdClient[c]]   = rd_req[c].tag;
      table_line[RdClient[c]]  = rd_req[c].line;
    end
    for (int unsigned c = 0; c < WrClients; c++) begin
      table_write[WrClient[c]] = wr_valid[c] && wr_ready[c];
      table_tag[WrClient[c]]   = wr_req[c].tag;
      table_line[WrClient[c]]  = wr_req[c].line;
    end
  end

  // Error picked in the order R0, B0, R1, B1
  logic err_valid;
  logic [AXI_ID_W-1:0] err_id;
  axi_resp_e err_resp;
  logic [Ports-1:0] r_in_known;
  logic [Ports-1:0] b_in_known;

  for (genvar p = 0; p < Ports; p++) begin : gen_error_known
    assign r_in_known[p] = in_mask(ReadMask, r_i[p].id[AXI_ID_W-1:MEM_TAG_W]);
    assign b_in_known[p] = in_mask(WriteMask, b_i[p].id[AXI_ID_W-1:MEM_TAG_W]);
  end

  always_comb begin
    err_valid = 1'b0;
    err_id    = '0;
    err_resp  = AXI_OKAY;
    for (int p = Ports - 1; p >= 0; p--) begin
      if (live_q && b_valid_i[p] && b_i[p].resp[1] && b_in_known[p]) begin
        err_valid = 1'b1;
        err_id    = b_i[p].id;
        err_resp  = b_i[p].resp;
      end
      if (live_q && r_valid_i[p] && r_i[p].resp[1] && r_in_known[p]) begin
        err_valid = 1'b1;
        err_id    = r_i[p].id;
        err_resp  = r_i[p].resp;
      end
    end
  end

  logic e1_valid_q;
  logic [AXI_ID_W-1:0] e1_id_q;
  axi_resp_e e1_resp_q;
  logic e2_valid_q;
  logic [CLIENT_W-1:0] e2_client_q;
  axi_resp_e e2_resp_q;
  logic error_valid_q;
  axi_error_t error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e1_valid_q    <= 1'b0;
      e2_valid_q    <= 1'b0;
      error_valid_q <= 1'b0;
    end else begin
      e1_valid_q    <= err_valid;
      e2_valid_q    <= e1_valid_q;
      error_valid_q <= e2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (err_valid) begin
      e1_id_q   <= err_id;
      e1_resp_q <= err_resp;
    end
    if (e1_valid_q) begin
      e2_client_q <= e1_id_q[AXI_ID_W-1:MEM_TAG_W];
      e2_resp_q   <= e1_resp_q;
    end
    if (e2_valid_q) begin
      error_q.client <= client_e'(e2_client_q);
      error_q.resp   <= e2_resp_q;
      error_q.addr   <= {error_line, LINE_SHIFT'(0)};
    end
  end

  // Line of every request in flight, by client and tag
  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : gen_table
    dm_ram_1r1w #(
        .DEPTH(1 << MEM_TAG_W),
        .WIDTH(LINE_ADDR_W)
    ) u_lines (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .wr_en_i     (table_write[c]),
        .wr_addr_i   (table_tag[c]),
        .wr_lane_en_i(1'b1),
        .wr_data_i   (table_line[c]),
        .rd_en_i     (e1_valid_q && (e1_id_q[AXI_ID_W-1:MEM_TAG_W] == CLIENT_W'(c))),
        .rd_addr_i   (e1_id_q[MEM_TAG_W-1:0]),
        .rd_data_o   (table_rd_line[c])
    );
  end

  dm_span_read #(
      .T          (logic [LINE_ADDR_W-1:0]),
      .ENTRIES    (NUM_CLIENTS),
      .INDEX_WIDTH(CLIENT_W)
  ) u_error_line_read (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .read_i   (e2_valid_q),
      .entries_i(table_rd_line),
      .index_i  (e2_client_q),
      .entry_o  (error_line)
  );

  assign axi_error_valid_o = error_valid_q;
  assign axi_error_o = error_q;

  // ---------------------------------------------------------------------------------------------
  // Busy
  // ---------------------------------------------------------------------------------------------

  logic busy_d;
  logic busy_q;

  always_comb begin
    busy_d = rd_sched_busy || wr_sched_busy || e1_valid_q || e2_valid_q || error_valid_q ||
        (r_out_valid != '0) || (b_out_valid != '0);
    for (int unsigned p = 0; p < Ports; p++) begin
      busy_d = busy_d || (ar_count[p] != '0) || (aw_count[p] != '0) || (w_count[p] != '0) ||
          (rd_inflight_q[p] != '0) || (wr_inflight_q[p] != '0) || (r_count[p] != '0) ||
          (b_count[p] != '0);
      for (int unsigned c = 0; c < RdClients; c++) begin
        busy_d = busy_d || (rd_voq_count[c][p] != '0);
      end
      for (int unsigned c = 0; c < WrClients; c++) begin
        busy_d = busy_d || (wr_voq_count[c][p] != '0);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= busy_d;
    end
  end

  assign busy_o = busy_q;

  // Checks
  `DM_ASSERT_NEVER(a_r_ready_low, live_q && (r_ready_o != '1))
  `DM_ASSERT_KNOWN(a_outputs_known, {aw_valid_o, w_valid_o, ar_valid_o, axi_error_valid_o,
                                     r_out_valid, b_out_valid})

endmodule
