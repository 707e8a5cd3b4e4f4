// Tile fetcher: turns tile descriptors into the rasterizer's primitive stream (memory client 2).
//
// The list walker follows the chains of up to eight tiles at once and hands their entries on in
// list order. The record stage reads records and state records into reorder buffers and delivers
// primitives in list order. This level shares the client port between the two stages and the
// scheduler's header reads, counts each job's reads and reports pointer errors. Read data comes
// back on one lane per memory port, and header beats queue per lane on their way to the
// scheduler, which takes one per clock.

`include "dm_assert.svh"

module dm_tile_fetch
  import dm_tbr_pkg::*;
  import dm_tile_fetch_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic  tile_valid_i,
    output logic  tile_ready_o,
    input  tile_t tile_i,

    input job_t [1:0] job_table_i,

    input  logic        hdr_req_valid_i,
    output logic        hdr_req_ready_o,
    input  mem_rd_req_t hdr_req_i,
    output logic        hdr_rsp_valid_o,
    output mem_rd_rsp_t hdr_rsp_o,

    output logic                        rd_req_valid_o,
    input  logic                        rd_req_ready_i,
    output mem_rd_req_t                 rd_req_o,
    input  logic        [AXI_PORTS-1:0] rd_rsp_valid_i,
    input  mem_rd_rsp_t [AXI_PORTS-1:0] rd_rsp_i,

    output logic     prim_valid_o,
    input  logic     prim_ready_i,
    output bk_prim_t prim_o,

    output logic job_reads_done_o,

    output logic       ptr_error_valid_o,
    output axi_error_t ptr_error_o,

    output logic busy_o
);

  localparam int unsigned OutstandingW = 10;
  localparam logic [7:0] TagHdrBase = 8'(TAG_HDR_BASE);

  tile_t [FETCH_TILES-1:0] tile_info;
  logic                    tile_free;

  // ---------------------------------------------------------------------------------------------
  // Response registers and header queues
  // ---------------------------------------------------------------------------------------------

  localparam int unsigned HdrBeats = 2 * HDR_TAGS;
  localparam int unsigned HdrCountW = $clog2(HdrBeats + 1);

  logic        [AXI_PORTS-1:0]                rsp_valid_q;
  mem_rd_rsp_t [AXI_PORTS-1:0]                rsp_q;
  logic        [AXI_PORTS-1:0]                rsp_hdr;
  logic        [AXI_PORTS-1:0]                hdr_head_valid;
  mem_rd_rsp_t [AXI_PORTS-1:0]                hdr_head;
  logic        [AXI_PORTS-1:0]                hdr_pop;
  logic        [AXI_PORTS-1:0][HdrCountW-1:0] hdr_count;
  logic                                       hdr_turn_q;
  logic                                       hdr_rsp_valid_q;
  mem_rd_rsp_t                                hdr_rsp_q;

  for (genvar p = 0; p < AXI_PORTS; p++) begin : gen_lane
    mem_rd_rsp_t hdr_beat;
    logic        hdr_push_ready;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rsp_valid_q[p] <= 1'b0;
      end else begin
        rsp_valid_q[p] <= rd_rsp_valid_i[p];
      end
    end

    always_ff @(posedge clk_i) begin
      if (rd_rsp_valid_i[p]) begin
        rsp_q[p] <= rd_rsp_i[p];
      end
    end

    assign rsp_hdr[p] = rsp_valid_q[p] && (rsp_q[p].tag >= TagHdrBase) &&
        (rsp_q[p].tag < TagHdrBase + 8'(HDR_TAGS));

    always_comb begin
      hdr_beat = rsp_q[p];
      hdr_beat.tag = rsp_q[p].tag - TagHdrBase;
    end

    // Room for every header beat in flight
    dm_fifo_ram #(
        .T    (mem_rd_rsp_t),
        .DEPTH(HdrBeats)
    ) u_hdr_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (rsp_hdr[p]),
        .in_ready_o (hdr_push_ready),
        .in_data_i  (hdr_beat),
        .out_valid_o(hdr_head_valid[p]),
        .out_ready_i(hdr_pop[p]),
        .out_data_o (hdr_head[p]),
        .count_o    (hdr_count[p])
    );

    `DM_ASSERT_IMPL(a_hdr_room, rsp_hdr[p], hdr_push_ready)
  end

  // Lanes take turns when both hold a header beat
  always_comb begin
    hdr_pop = '0;
    if (hdr_head_valid[1] && (hdr_turn_q || !hdr_head_valid[0])) begin
      hdr_pop[1] = 1'b1;
    end else if (hdr_head_valid[0]) begin
      hdr_pop[0] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_turn_q      <= 1'b0;
      hdr_rsp_valid_q <= 1'b0;
    end else begin
      if (hdr_pop != '0) begin
        hdr_turn_q <= hdr_pop[0];
      end
      hdr_rsp_valid_q <= (hdr_pop != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (hdr_pop != '0) begin
      hdr_rsp_q <= hdr_pop[1] ? hdr_head[1] : hdr_head[0];
    end
  end

  assign hdr_rsp_valid_o = hdr_rsp_valid_q;
  assign hdr_rsp_o = hdr_rsp_q;

  // ---------------------------------------------------------------------------------------------
  // Stages
  // ---------------------------------------------------------------------------------------------

  logic                           creq_valid;
  logic                           creq_ready;
  mem_rd_req_t                    creq;
  logic                           creq_job;
  logic           [AXI_PORTS-1:0] crsp_done;
  logic           [AXI_PORTS-1:0] crsp_job;
  logic                           item_valid;
  logic                           item_ready;
  fetch_item_t                    item;
  logic                           cperr_valid;
  logic                           cperr_ready;
  fetch_ptr_err_t                 cperr;
  logic                           list_busy;

  logic                           rreq_valid;
  logic                           rreq_ready;
  mem_rd_req_t                    rreq;
  logic                           rreq_job;
  logic                           sreq_valid;
  logic                           sreq_ready;
  mem_rd_req_t                    sreq;
  logic                           sreq_job;
  logic           [AXI_PORTS-1:0] rrsp_done;
  logic           [AXI_PORTS-1:0] rrsp_job;
  logic                           rperr_valid;
  logic                           rperr_ready;
  fetch_ptr_err_t                 rperr;
  logic                           sperr_valid;
  logic                           sperr_ready;
  fetch_ptr_err_t                 sperr;
  logic                           job_end;
  logic                           job_end_slot;
  logic                           rec_busy;
  logic [$clog2(REC_SLOTS+1)-1:0] rec_used;

  dm_tile_fetch_list u_list (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .tile_valid_i(tile_valid_i),
      .tile_ready_o(tile_ready_o),
      .tile_i      (tile_i),
      .job_table_i (job_table_i),
      .tile_info_o (tile_info),
      .tile_free_i (tile_free),
      .req_valid_o (creq_valid),
      .req_ready_i (creq_ready),
      .req_o       (creq),
      .req_job_o   (creq_job),
      .rsp_valid_i (rsp_valid_q),
      .rsp_i       (rsp_q),
      .rsp_done_o  (crsp_done),
      .rsp_job_o   (crsp_job),
      .item_valid_o(item_valid),
      .item_ready_i(item_ready),
      .item_o      (item),
      .perr_valid_o(cperr_valid),
      .perr_ready_i(cperr_ready),
      .perr_o      (cperr),
      .rec_used_i  (rec_used),
      .busy_o      (list_busy)
  );

  dm_tile_fetch_rec u_rec (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .item_valid_i  (item_valid),
      .item_ready_o  (item_ready),
      .item_i        (item),
      .job_table_i   (job_table_i),
      .tile_info_i   (tile_info),
      .tile_free_o   (tile_free),
      .rreq_valid_o  (rreq_valid),
      .rreq_ready_i  (rreq_ready),
      .rreq_o        (rreq),
      .rreq_job_o    (rreq_job),
      .sreq_valid_o  (sreq_valid),
      .sreq_ready_i  (sreq_ready),
      .sreq_o        (sreq),
      .sreq_job_o    (sreq_job),
      .rsp_valid_i   (rsp_valid_q),
      .rsp_i         (rsp_q),
      .rsp_done_o    (rrsp_done),
      .rsp_job_o     (rrsp_job),
      .prim_valid_o  (prim_valid_o),
      .prim_ready_i  (prim_ready_i),
      .prim_o        (prim_o),
      .rperr_valid_o (rperr_valid),
      .rperr_ready_i (rperr_ready),
      .rperr_o       (rperr),
      .sperr_valid_o (sperr_valid),
      .sperr_ready_i (sperr_ready),
      .sperr_o       (sperr),
      .job_end_o     (job_end),
      .job_end_slot_o(job_end_slot),
      .used_o        (rec_used),
      .busy_o        (rec_busy)
  );

  // ---------------------------------------------------------------------------------------------
  // Client port: state fills, chunk lines, headers, records, in that priority
  // ---------------------------------------------------------------------------------------------

  logic              hdr_valid;
  logic              hdr_ready;
  mem_rd_req_t       hdr_req;
  logic              out_ready;
  logic              out_valid;
  mem_rd_req_t       out_req;
  logic        [1:0] out_count;
  logic              grant_job;
  logic              grant_counted;

  dm_skid #(
      .T(mem_rd_req_t)
  ) u_hdr_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (hdr_req_valid_i),
      .in_ready_o (hdr_req_ready_o),
      .in_data_i  (hdr_req_i),
      .out_valid_o(hdr_valid),
      .out_ready_i(hdr_ready),
      .out_data_o (hdr_req)
  );

  always_comb begin
    sreq_ready    = 1'b0;
    creq_ready    = 1'b0;
    hdr_ready     = 1'b0;
    rreq_ready    = 1'b0;
    out_valid     = 1'b0;
    out_req       = rreq;
    grant_job     = rreq_job;
    grant_counted = 1'b0;
    if (out_ready) begin
      if (sreq_valid) begin
        sreq_ready    = 1'b1;
        out_valid     = 1'b1;
        out_req       = sreq;
        grant_job     = sreq_job;
        grant_counted = 1'b1;
      end else if (creq_valid) begin
        creq_ready    = 1'b1;
        out_valid     = 1'b1;
        out_req       = creq;
        grant_job     = creq_job;
        grant_counted = 1'b1;
      end else if (hdr_valid) begin
        hdr_ready   = 1'b1;
        out_valid   = 1'b1;
        out_req     = hdr_req;
        out_req.tag = hdr_req.tag + TagHdrBase;
      end else if (rreq_valid) begin
        rreq_ready    = 1'b1;
        out_valid     = 1'b1;
        grant_counted = 1'b1;
      end
    end
  end

  dm_fifo #(
      .T    (mem_rd_req_t),
      .DEPTH(2)
  ) u_req_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (out_valid),
      .in_ready_o (out_ready),
      .in_data_i  (out_req),
      .out_valid_o(rd_req_valid_o),
      .out_ready_i(rd_req_ready_i),
      .out_data_o (rd_req_o),
      .count_o    (out_count)
  );

  // ---------------------------------------------------------------------------------------------
  // Reads in flight per job slot, two beats each
  // ---------------------------------------------------------------------------------------------

  logic [OutstandingW-1:0] outstanding_q[2];
  logic [OutstandingW-1:0] beats_back[2];

  // The record stage registers its responses, so its beats come back a clock after the list
  // stage's and a lane can return one of each in the same clock
  always_comb begin
    for (int unsigned j = 0; j < 2; j++) begin
      beats_back[j] = '0;
      for (int unsigned p = 0; p < AXI_PORTS; p++) begin
        beats_back[j] = beats_back[j] + OutstandingW'(crsp_done[p] && (crsp_job[p] == 1'(j)))
            + OutstandingW'(rrsp_done[p] && (rrsp_job[p] == 1'(j)));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q[0] <= '0;
      outstanding_q[1] <= '0;
    end else begin
      for (int unsigned j = 0; j < 2; j++) begin
        outstanding_q[j] <= outstanding_q[j]
            + ((grant_counted && (grant_job == 1'(j))) ? OutstandingW'(2) : '0)
            - beats_back[j];
      end
    end
  end

  // Jobs whose last read has been issued, in job order
  logic [1:0] end_valid_q;
  logic [1:0] end_slot_q;
  logic       end_head_done;
  logic       end_pop;
  logic       done_q;

  assign end_head_done = end_valid_q[0] && (outstanding_q[end_slot_q[0]] == '0) &&
      !(rreq_valid && (rreq_job == end_slot_q[0])) &&
      !(sreq_valid && (sreq_job == end_slot_q[0])) &&
      !(creq_valid && (creq_job == end_slot_q[0]));
  assign end_pop = end_head_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_valid_q <= '0;
      end_slot_q  <= '0;
      done_q      <= 1'b0;
    end else begin
      done_q <= end_pop;
      unique case ({
        job_end, end_pop
      })
        2'b10: begin
          if (!end_valid_q[0]) begin
            end_valid_q[0] <= 1'b1;
            end_slot_q[0]  <= job_end_slot;
          end else begin
            end_valid_q[1] <= 1'b1;
            end_slot_q[1]  <= job_end_slot;
          end
        end
        2'b01: begin
          end_valid_q <= {1'b0, end_valid_q[1]};
          end_slot_q  <= {1'b0, end_slot_q[1]};
        end
        2'b11: begin
          if (end_valid_q[1]) begin
            end_valid_q <= 2'b11;
            end_slot_q  <= {job_end_slot, end_slot_q[1]};
          end else begin
            end_valid_q <= 2'b01;
            end_slot_q  <= {1'b0, job_end_slot};
          end
        end
        default: ;
      endcase
    end
  end

  assign job_reads_done_o = done_q;

  // ---------------------------------------------------------------------------------------------
  // Pointer errors: one report per tile
  // ---------------------------------------------------------------------------------------------

  // Tiles are freed in arrival order
  logic [FETCH_TILE_W-1:0] tile_head_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tile_head_q <= '0;
    end else if (tile_free) begin
      tile_head_q <= tile_head_q + 1'b1;
    end
  end

  logic           [FETCH_TILES-1:0] reported_q;
  logic                             perr_take;
  fetch_ptr_err_t                   perr_sel;
  logic                             perr_valid_q;
  axi_error_t                       perr_q;

  always_comb begin
    cperr_ready = 1'b0;
    rperr_ready = 1'b0;
    sperr_ready = 1'b0;
    perr_take   = 1'b0;
    perr_sel    = cperr;
    if (cperr_valid) begin
      cperr_ready = 1'b1;
      perr_take   = 1'b1;
    end else if (rperr_valid) begin
      rperr_ready = 1'b1;
      perr_take   = 1'b1;
      perr_sel    = rperr;
    end else if (sperr_valid) begin
      sperr_ready = 1'b1;
      perr_take   = 1'b1;
      perr_sel    = sperr;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reported_q   <= '0;
      perr_valid_q <= 1'b0;
      perr_q       <= '0;
    end else begin
      perr_valid_q <= perr_take && !reported_q[perr_sel.tile];
      if (perr_take) begin
        perr_q.client <= CLIENT_FETCH;
        perr_q.resp   <= AXI_DECERR;
        perr_q.addr   <= perr_sel.addr;
      end
      for (int unsigned c = 0; c < FETCH_TILES; c++) begin
        if (tile_free && (tile_head_q == FETCH_TILE_W'(c))) begin
          reported_q[c] <= 1'b0;
        end else if (perr_take && (perr_sel.tile == FETCH_TILE_W'(c))) begin
          reported_q[c] <= 1'b1;
        end
      end
    end
  end

  assign ptr_error_valid_o = perr_valid_q;
  assign ptr_error_o = perr_q;

  assign busy_o = list_busy || rec_busy || hdr_valid || (out_count != '0) ||
      (hdr_count[0] != '0) || (hdr_count[1] != '0) || hdr_rsp_valid_q ||
      (outstanding_q[0] != '0) || (outstanding_q[1] != '0) || (end_valid_q != '0) || done_q;

  // ---------------------------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------------------------

  `DM_ASSERT_STABLE_HS(a_rd_req_stable, rd_req_valid_o, rd_req_ready_i, rd_req_o)
  `DM_ASSERT_STABLE_HS(a_tile_stable, tile_valid_i, tile_ready_o, tile_i)
  `DM_ASSERT_NEVER(a_end_overflow, job_end && !end_pop && (end_valid_q == 2'b11))
  `DM_ASSERT_NEVER(a_tag_range, rd_req_valid_o && (32'(rd_req_o.tag) >= TAG_END))
  `DM_ASSERT_NEVER(a_hdr_tag_range, hdr_req_valid_i && (32'(hdr_req_i.tag) >= HDR_TAGS))
  `DM_ASSERT_NEVER(a_outstanding_underflow,
                   (outstanding_q[0] < beats_back[0]) || (outstanding_q[1] < beats_back[1]))
  `DM_STATIC_ASSERT(gen_ports_check, AXI_PORTS == 2)

endmodule
