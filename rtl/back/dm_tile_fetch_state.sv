// State stage of the tile fetcher: finds each primitive's state record in a sixteen-line cache.
//
// S0 takes the next complete item from the slot buffer and reads the state line that its record
// names from the side RAM. S1 checks the line against the ring, looks it up, and on a miss claims
// an unreferenced line and sends its fill without waiting for it. Each cache line counts the
// items that will still read it, and a new job starts a new generation so that no line of an
// earlier job can hit.

`include "dm_assert.svh"

module dm_tile_fetch_state
  import dm_tbr_pkg::*;
  import dm_tile_fetch_pkg::*;
#(
    // Fewer lines and slots only for proofs at reduced size
    parameter  int unsigned Lines = STATE_LINES,
    parameter  int unsigned Slots = REC_SLOTS,
    localparam int unsigned LineW = $clog2(Lines),
    localparam int unsigned SlotW = $clog2(Slots)
) (
    input logic clk_i,
    input logic rst_ni,

    input job_t  [            1:0] job_table_i,
    input tile_t [FETCH_TILES-1:0] tile_info_i,

    input  logic                  slot_valid_i,
    input  rec_meta_t             slot_meta_i,
    input  logic      [SlotW-1:0] slot_i,
    input  logic                  slot_error_i,
    input  logic                  slot_side_lane_i,
    output logic                  slot_take_o,

    input logic [AXI_PORTS-1:0]                  side_wr_i,
    input logic [AXI_PORTS-1:0][      SlotW-1:0] side_wr_slot_i,
    input logic [AXI_PORTS-1:0][RING_LINE_W-1:0] side_wr_mask_i,
    input logic [AXI_PORTS-1:0][RING_LINE_W-1:0] side_wr_data_i,

    output logic             ann_valid_o,
    output logic [SlotW-1:0] ann_slot_o,
    output logic             ann_pair_o,
    output logic             ann_ref_o,
    output logic             ann_serr_o,
    output logic [LineW-1:0] ann_line_o,

    output logic        sreq_valid_o,
    input  logic        sreq_ready_i,
    output mem_rd_req_t sreq_o,
    output logic        sreq_job_o,

    input  logic        [AXI_PORTS-1:0] rsp_valid_i,
    input  mem_rd_rsp_t [AXI_PORTS-1:0] rsp_i,
    output logic        [AXI_PORTS-1:0] rsp_state_o,
    output logic        [AXI_PORTS-1:0] rsp_job_o,

    output logic [Lines-1:0] line_pending_o,
    output logic [Lines-1:0] line_error_o,

    input  logic                  state_rd_i,
    input  logic      [LineW-1:0] state_rd_line_i,
    output be_state_t             state_o,

    input logic             release_i,
    input logic [LineW-1:0] release_line_i,

    output logic           sperr_valid_o,
    input  logic           sperr_ready_i,
    output fetch_ptr_err_t sperr_o,

    output logic job_end_o,
    output logic job_end_slot_o
);

  localparam int unsigned StateW = $bits(be_state_t);
  localparam int unsigned StateHighW = StateW - AXI_DATA_W;
  localparam int unsigned RefW = SlotW + 1;
  localparam int unsigned GenW = 2;
  localparam int unsigned LowW = RING_LINE_W / 2;
  localparam int unsigned HighW = RING_LINE_W - LowW;
  localparam int unsigned TopW = LINE_ADDR_W - RING_LINE_W;
  localparam logic [7:0] TagStateBase = 8'(TAG_STATE_BASE);

  typedef logic [SlotW-1:0] slot_t;
  typedef logic [LineW-1:0] line_idx_t;
  typedef logic [RING_LINE_W-1:0] ring_line_t;
  typedef logic [LINE_ADDR_W-1:0] line_addr_t;

  `DM_STATIC_ASSERT(gen_state_fit, StateW > AXI_DATA_W && StateW <= LINE_W)

  // ---------------------------------------------------------------------------------------------
  // Cache lines
  // ---------------------------------------------------------------------------------------------

  ring_line_t                             line_tag_q     [Lines];
  logic       [     GenW-1:0]             line_gen_q     [Lines];
  logic       [     RefW-1:0]             line_gained_q  [Lines];
  logic       [     RefW-1:0]             line_lost_q    [Lines];
  logic       [    Lines-1:0]             line_free;
  logic       [    Lines-1:0]             line_valid_q;
  logic       [    Lines-1:0]             line_pending_q;
  logic       [    Lines-1:0]             line_err_q;
  logic       [    Lines-1:0]             line_job_q;
  logic       [    Lines-1:0]             line_beat0_q;
  logic       [    Lines-1:0]             line_beat1_q;
  logic       [    Lines-1:0]             line_lane_q;
  logic       [     GenW-1:0]             gen_q;
  logic                                   new_job_q;
  logic       [AXI_PORTS-1:0]             rsp_error;
  line_idx_t  [AXI_PORTS-1:0]             rsp_line;
  logic       [AXI_PORTS-1:0][StateW-1:0] state_rd_data;
  logic                                   state_lane_q;

  for (genvar p = 0; p < AXI_PORTS; p++) begin : gen_rsp
    assign rsp_state_o[p] = rsp_valid_i[p] && (rsp_i[p].tag >= TagStateBase);
    assign rsp_line[p] = line_idx_t'(rsp_i[p].tag - TagStateBase);
    assign rsp_error[p] = (rsp_i[p].resp != AXI_OKAY) && (rsp_i[p].resp != AXI_EXOKAY);
    assign rsp_job_o[p] = line_job_q[rsp_line[p]];

    `DM_ASSERT_NEVER(a_state_unexpected, rsp_state_o[p] && !line_pending_q[rsp_line[p]])
  end

  assign line_pending_o = line_pending_q;
  assign line_error_o   = line_err_q;

  // ---------------------------------------------------------------------------------------------
  // S0: side RAM read of the item's state line
  // ---------------------------------------------------------------------------------------------

  logic                                            s1_valid_q;
  slot_t                                           s1_slot_q;
  // Only some fields are used here
  /* verilator lint_off UNUSEDSIGNAL */
  rec_meta_t                                       s1_meta_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                            s1_rec_err_q;
  logic                                            s1_first_q;
  ring_line_t                                      s1_sl_q;
  ring_line_t                                      s1_sl;
  logic           [AXI_PORTS-1:0][RING_LINE_W-1:0] side_rd_data;
  logic                                            s1_side_lane_q;
  logic                                            s1_done;
  logic                                            s1_lookup;
  logic                                            s1_bad;
  logic                                            s1_past_end;
  line_addr_t                                      s1_line;
  // Only some fields are used here
  /* verilator lint_off UNUSEDSIGNAL */
  pass_state_t                                     s1_pass;
  tile_t                                           s1_tile;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [    Lines-1:0]                  s1_hit_vec;
  logic                                            s1_hit;
  line_idx_t                                       s1_hit_line;
  logic                                            s1_victim_ok;
  line_idx_t                                       s1_victim;
  logic                                            s1_miss_go;
  logic                                            s1_job_end;
  logic                                            sreq_valid_q;
  mem_rd_req_t                                     sreq_q;
  logic                                            sreq_job_q;
  logic                                            sperr_valid_q;
  fetch_ptr_err_t                                  sperr_q;

  assign slot_take_o = slot_valid_i && (!s1_valid_q || s1_done);

  for (genvar p = 0; p < AXI_PORTS; p++) begin : gen_side_bank
    dm_ram_1r1w #(
        .DEPTH(Slots),
        .WIDTH(RING_LINE_W),
        .LANE (1)
    ) u_side_ram (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .wr_en_i     (side_wr_i[p]),
        .wr_addr_i   (side_wr_slot_i[p]),
        .wr_lane_en_i(side_wr_mask_i[p]),
        .wr_data_i   (side_wr_data_i[p]),
        .rd_en_i     (slot_take_o),
        .rd_addr_i   (slot_i),
        .rd_data_o   (side_rd_data[p])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // S1: ring check, lookup and fill
  // ---------------------------------------------------------------------------------------------

  assign s1_sl = s1_first_q ? side_rd_data[s1_side_lane_q] : s1_sl_q;
  assign s1_tile = tile_info_i[s1_meta_q.tile];
  assign s1_pass = job_table_i[s1_tile.job_slot].pass;
  assign s1_lookup = s1_valid_q && (s1_meta_q.kind == ITEM_PRIM) && !s1_rec_err_q;
  assign s1_bad = s1_lookup && s1_past_end;

  // Synthesis builds ripple-carry adders and comparators, and the state line comes late out of the
  // side RAM. We split the ring check and the line address at the middle of the line number. The
  // high half of the address is added for either carry, and the base bits above the line number
  // only take the carry out.
  always_comb begin
    ring_line_t size_lines;
    logic size_whole;
    logic low_above;
    logic low_equal;
    logic high_above;
    logic high_equal;
    line_addr_t base;
    logic [LowW:0] low;
    logic [HighW:0] high_carry0;
    logic [HighW:0] high_carry1;
    logic [HighW:0] high;
    logic [TopW-1:0] top_next;

    // Ring check. The line starts at or past the end of the ring when it lies above the ring's
    // whole lines, or equals their count and the ring ends on a line boundary.
    size_lines = s1_pass.ring_size[RING_OFFSET_W-1:LINE_SHIFT];
    size_whole = (s1_pass.ring_size[LINE_SHIFT-1:0] == '0);
    low_above = (s1_sl[LowW-1:0] > size_lines[LowW-1:0]);
    low_equal = (s1_sl[LowW-1:0] == size_lines[LowW-1:0]);
    high_above = (s1_sl[RING_LINE_W-1:LowW] > size_lines[RING_LINE_W-1:LowW]);
    high_equal = (s1_sl[RING_LINE_W-1:LowW] == size_lines[RING_LINE_W-1:LowW]);
    s1_past_end = high_above || (high_equal && (low_above || (low_equal && size_whole)));

    // Line address
    base = s1_pass.ring_base[ADDR_W-1:LINE_SHIFT];
    low = (LowW + 1)'(base[LowW-1:0]) + (LowW + 1)'(s1_sl[LowW-1:0]);
    high_carry0 = (HighW + 1)'(base[RING_LINE_W-1:LowW]) + (HighW + 1)'(s1_sl[RING_LINE_W-1:LowW]);
    high_carry1 = (HighW + 1)'(base[RING_LINE_W-1:LowW]) + (HighW + 1)'(s1_sl[RING_LINE_W-1:LowW]) +
        1'b1;
    high = low[LowW] ? high_carry1 : high_carry0;
    top_next = base[LINE_ADDR_W-1:RING_LINE_W] + 1'b1;
    s1_line = {
      high[HighW] ? top_next : base[LINE_ADDR_W-1:RING_LINE_W], high[HighW-1:0], low[LowW-1:0]
    };
  end

  always_comb begin
    for (int unsigned l = 0; l < Lines; l++) begin
      s1_hit_vec[l] = (line_tag_q[l] == s1_sl) && (line_gen_q[l] == gen_q) &&
          (line_valid_q[l] || line_pending_q[l]) && !line_err_q[l];
    end
    s1_hit = |s1_hit_vec;
    s1_hit_line = '0;
    for (int l = Lines - 1; l >= 0; l--) begin
      if (s1_hit_vec[l]) begin
        s1_hit_line = line_idx_t'(l);
      end
    end
    // Victim: an unreferenced line, one of an old job first
    s1_victim_ok = 1'b0;
    s1_victim = '0;
    for (int l = Lines - 1; l >= 0; l--) begin
      if (line_free[l] && !line_pending_q[l]) begin
        s1_victim_ok = 1'b1;
        s1_victim = line_idx_t'(l);
      end
    end
    for (int l = Lines - 1; l >= 0; l--) begin
      if (line_free[l] && !line_pending_q[l] &&
          !(line_valid_q[l] && (line_gen_q[l] == gen_q))) begin
        s1_victim = line_idx_t'(l);
      end
    end
  end

  assign s1_miss_go = s1_lookup && !s1_bad && !s1_hit && s1_victim_ok &&
      (!sreq_valid_q || sreq_ready_i);

  always_comb begin
    s1_done = 1'b0;
    if (s1_valid_q) begin
      if (!s1_lookup) begin
        s1_done = 1'b1;
      end else if (s1_bad) begin
        s1_done = !sperr_valid_q || sperr_ready_i;
      end else if (s1_hit) begin
        s1_done = 1'b1;
      end else begin
        s1_done = s1_miss_go;
      end
    end
  end

  assign ann_valid_o = s1_done;
  assign ann_slot_o = s1_slot_q;
  assign ann_pair_o = (s1_meta_q.kind == ITEM_PRIM) && s1_meta_q.homog;
  assign ann_ref_o = s1_lookup && !s1_bad;
  assign ann_serr_o = s1_bad;
  assign ann_line_o = s1_hit ? s1_hit_line : s1_victim;

  assign s1_job_end = s1_done && ((s1_meta_q.kind == ITEM_MARKER) ||
      ((s1_meta_q.kind == ITEM_END) && s1_tile.last_of_job));
  assign job_end_o = s1_job_end;
  assign job_end_slot_o = s1_tile.job_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q     <= 1'b0;
      s1_first_q     <= 1'b0;
      s1_slot_q      <= '0;
      s1_meta_q      <= '0;
      s1_rec_err_q   <= 1'b0;
      s1_sl_q        <= '0;
      s1_side_lane_q <= 1'b0;
      sreq_valid_q   <= 1'b0;
      sperr_valid_q  <= 1'b0;
      gen_q          <= '0;
      new_job_q      <= 1'b1;
    end else begin
      if (slot_take_o) begin
        s1_valid_q     <= 1'b1;
        s1_first_q     <= 1'b1;
        s1_slot_q      <= slot_i;
        s1_meta_q      <= slot_meta_i;
        s1_rec_err_q   <= slot_error_i;
        s1_side_lane_q <= slot_side_lane_i;
      end else begin
        if (s1_done) begin
          s1_valid_q <= 1'b0;
        end
        s1_first_q <= 1'b0;
      end
      if (s1_first_q) begin
        s1_sl_q <= s1_sl;
      end
      if (s1_miss_go) begin
        sreq_valid_q <= 1'b1;
      end else if (sreq_ready_i) begin
        sreq_valid_q <= 1'b0;
      end
      if (s1_bad && s1_done) begin
        sperr_valid_q <= 1'b1;
      end else if (sperr_ready_i) begin
        sperr_valid_q <= 1'b0;
      end
      // A new job starts with a new cache generation
      if (s1_done && (s1_meta_q.kind == ITEM_BEGIN) && new_job_q) begin
        gen_q     <= gen_q + 1'b1;
        new_job_q <= 1'b0;
      end
      if (s1_job_end) begin
        new_job_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_miss_go) begin
      sreq_q.line <= s1_line;
      sreq_q.tag  <= TagStateBase + 8'(s1_victim);
      sreq_job_q  <= s1_tile.job_slot;
    end
    if (s1_bad && s1_done) begin
      sperr_q.tile <= s1_meta_q.tile;
      sperr_q.addr <= {s1_line, s1_pass.ring_base[LINE_SHIFT-1:0]};
    end
  end

  assign sreq_valid_o = sreq_valid_q;
  assign sreq_o = sreq_q;
  assign sreq_job_o = sreq_job_q;
  assign sperr_valid_o = sperr_valid_q;
  assign sperr_o = sperr_q;

  // ---------------------------------------------------------------------------------------------
  // Line state
  // ---------------------------------------------------------------------------------------------

  // A line gains a reference from the item that hits or fills it and loses one at each release,
  // and it is free while both counts are equal. The lookup comes late out of the side RAM, so a
  // hit is taken from the hit vector rather than the encoded line, and it only enables a count.
  // A single count stepped up or down was built as one adder with the lookup at its carry in.
  logic [Lines-1:0] ref_gain;
  logic [Lines-1:0] ref_lose;

  for (genvar l = 0; l < Lines; l++) begin : gen_ref
    assign ref_gain[l] = (s1_lookup && !s1_bad && s1_hit_vec[l])
        || (s1_miss_go && (s1_victim == line_idx_t'(l)));
    assign ref_lose[l] = release_i && (release_line_i == line_idx_t'(l));
    assign line_free[l] = (line_gained_q[l] == line_lost_q[l]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_lane_q    <= '0;
      line_valid_q   <= '0;
      line_pending_q <= '0;
      line_err_q     <= '0;
      line_job_q     <= '0;
      line_beat0_q   <= '0;
      line_beat1_q   <= '0;
      for (int unsigned l = 0; l < Lines; l++) begin
        line_tag_q[l] <= '0;
        line_gen_q[l] <= '0;
        line_gained_q[l] <= '0;
        line_lost_q[l] <= '0;
      end
    end else begin
      if (s1_done && (s1_meta_q.kind == ITEM_BEGIN) && new_job_q) begin
        line_valid_q <= '0;
      end
      if (s1_miss_go) begin
        line_tag_q[s1_victim]     <= s1_sl;
        line_gen_q[s1_victim]     <= gen_q;
        line_valid_q[s1_victim]   <= 1'b0;
        line_pending_q[s1_victim] <= 1'b1;
        line_err_q[s1_victim]     <= 1'b0;
        line_job_q[s1_victim]     <= s1_tile.job_slot;
        line_beat0_q[s1_victim]   <= 1'b0;
        line_beat1_q[s1_victim]   <= 1'b0;
      end
      for (int unsigned p = 0; p < AXI_PORTS; p++) begin
        if (rsp_state_o[p]) begin
          line_lane_q[rsp_line[p]] <= 1'(p);
          if (rsp_i[p].last) begin
            line_beat1_q[rsp_line[p]] <= 1'b1;
          end else begin
            line_beat0_q[rsp_line[p]] <= 1'b1;
          end
          if (rsp_error[p]) begin
            line_err_q[rsp_line[p]] <= 1'b1;
          end
          if (rsp_i[p].last ? line_beat0_q[rsp_line[p]] : line_beat1_q[rsp_line[p]]) begin
            line_pending_q[rsp_line[p]] <= 1'b0;
            line_valid_q[rsp_line[p]] <= (line_gen_q[rsp_line[p]] == gen_q) && !rsp_error[p] &&
                !line_err_q[rsp_line[p]];
          end
        end
      end
      for (int unsigned l = 0; l < Lines; l++) begin
        if (ref_gain[l]) begin
          line_gained_q[l] <= line_gained_q[l] + 1'b1;
        end
        if (ref_lose[l]) begin
          line_lost_q[l] <= line_lost_q[l] + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // State record lines, a bank per lane
  // ---------------------------------------------------------------------------------------------

  // The RAM keeps the draw state only, not the reserved rest of the line. The first beat fills
  // the low AXI_DATA_W bits and the second beat the rest, so the write mask is per bit.
  for (genvar p = 0; p < AXI_PORTS; p++) begin : gen_state_bank
    dm_ram_1r1w #(
        .DEPTH(Lines),
        .WIDTH(StateW),
        .LANE (1)
    ) u_state_ram (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .wr_en_i     (rsp_state_o[p]),
        .wr_addr_i   (rsp_line[p]),
        .wr_lane_en_i({{StateHighW{rsp_i[p].last}}, {AXI_DATA_W{!rsp_i[p].last}}}),
        .wr_data_i   ({rsp_i[p].data[StateHighW-1:0], rsp_i[p].data}),
        .rd_en_i     (state_rd_i),
        .rd_addr_i   (state_rd_line_i),
        .rd_data_o   (state_rd_data[p])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_lane_q <= 1'b0;
    end else if (state_rd_i) begin
      state_lane_q <= line_lane_q[state_rd_line_i];
    end
  end

  assign state_o = be_state_t'(state_rd_data[state_lane_q]);

  // ---------------------------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------------------------

  `DM_ASSERT_STABLE_HS(a_sreq_stable, sreq_valid_o, sreq_ready_i, sreq_o)
  `DM_ASSERT_STABLE_HS(a_sperr_stable, sperr_valid_o, sperr_ready_i, sperr_o)
  `DM_ASSERT_NEVER(a_release_unreferenced, release_i && line_free[release_line_i])
  `DM_ASSERT_NEVER(a_hit_twice, $countones(s1_hit_vec) > 1)

endmodule
