// Tile scheduler: walks each job's bins in header order and hands out tiles.
//
// Header lines are read well ahead into a small reorder buffer whose slot is the read's tag. A
// bin stage takes one bin per clock, reads the touched bits of its tiles, and then spends one
// clock per tile that needs a command. Every non-empty tile takes the next tile slot of its pass's
// slot layout. Non-empty tiles go to the fetcher at once, while the resolve commands wait in
// order for the slot each render was given.

`include "dm_assert.svh"

module dm_tile_sched
  import dm_tbr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic job_valid_i,
    output logic job_ready_o,
    input  job_t job_i,

    output logic        hdr_req_valid_o,
    input  logic        hdr_req_ready_i,
    output mem_rd_req_t hdr_req_o,
    input  logic        hdr_rsp_valid_i,
    input  mem_rd_rsp_t hdr_rsp_i,

    output logic  tile_valid_o,
    input  logic  tile_ready_i,
    output tile_t tile_o,

    output logic      tcmd_valid_o,
    input  logic      tcmd_ready_i,
    output tile_cmd_t tcmd_o,

    output job_t [1:0] job_table_o,

    input logic job_stored_i,
    input logic job_stored_slot_i,

    output logic tile_started_o,
    output logic pass_done_o,
    output logic busy_o
);

  localparam int unsigned HdrSlots = 16;
  localparam int unsigned HdrSlotW = $clog2(HdrSlots);
  localparam int unsigned HdrCountW = $clog2(HdrSlots + 1);
  localparam int unsigned BinNumW = 14;
  localparam int unsigned HdrLineW = BinNumW - 3;
  localparam int unsigned HeadersPerLine = LINE_BYTES / 8;
  localparam int unsigned TouchedWords = 512;
  localparam int unsigned TouchedWordW = 9;
  localparam int unsigned TilesPerBinMax = 4;
  localparam int unsigned TouchedW = TilesPerBinMax * 16;
  localparam int unsigned DescDepth = 4;
  // The resolve unit takes commands as they come and holds those of every busy slot itself, so
  // this queue only lets the walk run ahead and never caps the tiles in flight
  localparam int unsigned CmdDepth = 16;

  typedef logic [HdrSlotW-1:0] hdr_slot_t;

  // Per-job values worked out when the job is taken
  typedef struct packed {
    logic [BIN_COORD_W:0] bins_x;
    logic [BIN_COORD_W:0] bins_y;
    logic [BinNumW-1:0] bin_count;
    logic [HdrLineW-1:0] lines;
    logic clear_store;
    logic resolve_loaded;
    logic any_load;
    logic [TARGET_IDX_W:0] targets;
    slot_layout_t layout;
  } job_info_t;

  // Only the pass fields that decide the walk are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic job_info_t job_info(job_t job);
    job_info_t info;
    color_format_e [MAX_TARGETS-1:0] formats;
    info = '0;
    info.bins_x = (BIN_COORD_W + 1)'((14'(job.pass.width) + 14'd31) >> BIN_SHIFT);
    info.bins_y = (BIN_COORD_W + 1)'((14'(job.pass.height) + 14'd31) >> BIN_SHIFT);
    info.bin_count = BinNumW'(info.bins_x * info.bins_y);
    info.lines = HdrLineW'((info.bin_count + BinNumW'(HeadersPerLine - 1)) >> 3);
    for (int unsigned t = 0; t < MAX_TARGETS; t++) begin
      target_cfg_t target;
      target = job.pass.target[t];
      if (target.enable) begin
        info.targets = info.targets + 1'b1;
        if ((target.store_op != STORE_NONE) && (target.load_op == LOAD_CLEAR)) begin
          info.clear_store = 1'b1;
        end
        if (job.pass.msaa4 && (target.load_op == LOAD_LOAD) &&
            ((target.store_op == STORE_RESOLVE) || (target.store_op == STORE_BOTH))) begin
          info.resolve_loaded = 1'b1;
        end
        if (target.load_op == LOAD_LOAD) begin
          info.any_load = 1'b1;
        end
      end
    end
    for (int unsigned t = 0; t < MAX_TARGETS; t++) begin
      formats[t] = job.pass.target[t].format;
    end
    info.layout = slot_layout(job.pass.tile_size, job.pass.msaa4, info.targets, formats);
    if (job.pass.depth.enable) begin
      if ((job.pass.depth.store_op == DEPTH_STORE_STORE) &&
          (job.pass.depth.load_op == LOAD_CLEAR)) begin
        info.clear_store = 1'b1;
      end
      if (job.pass.depth.load_op == LOAD_LOAD) begin
        info.any_load = 1'b1;
      end
    end
    return info;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------------------------
  // Job table and job order
  // ---------------------------------------------------------------------------------------------

  job_t      [1:0] table_q;
  job_info_t [1:0] info_q;
  logic      [1:0] slot_valid_q;
  logic      [1:0] order_q;
  logic      [1:0] order_next;
  logic      [1:0] order_count_q;
  logic            job_take;
  logic            walk_pop;
  logic            pass_done_q;

  // Job numbers count up from zero after reset, so the next job's slot is known from flops
  logic            next_slot_q;

  assign job_ready_o = !slot_valid_q[next_slot_q] && (order_count_q != 2'd2);
  assign job_take = job_valid_i && job_ready_o;
  assign job_table_o = table_q;

  // Walk order after this clock's take and pop
  always_comb begin
    order_next = order_q;
    unique case ({
      job_take, walk_pop
    })
      2'b10: order_next[order_count_q[0]] = job_i.job_id[0];
      2'b01: order_next[0] = order_q[1];
      2'b11: begin
        if (order_count_q == 2'd2) begin
          order_next = {job_i.job_id[0], order_q[1]};
        end else begin
          order_next[0] = job_i.job_id[0];
        end
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q  <= '0;
      next_slot_q   <= 1'b0;
      order_q       <= '0;
      order_count_q <= '0;
      pass_done_q   <= 1'b0;
    end else begin
      if (job_take) begin
        slot_valid_q[job_i.job_id[0]] <= 1'b1;
        next_slot_q <= !next_slot_q;
      end
      if (job_stored_i) begin
        slot_valid_q[job_stored_slot_i] <= 1'b0;
      end
      pass_done_q <= job_stored_i && table_q[job_stored_slot_i].last_of_pass;
      order_q <= order_next;
      unique case ({
        job_take, walk_pop
      })
        2'b10:   order_count_q <= order_count_q + 1'b1;
        2'b01:   order_count_q <= order_count_q - 1'b1;
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_take) begin
      table_q[job_i.job_id[0]] <= job_i;
      info_q[job_i.job_id[0]]  <= job_info(job_i);
    end
  end

  assign pass_done_o = pass_done_q;

  // ---------------------------------------------------------------------------------------------
  // Header reads, up to HdrSlots lines ahead and across two jobs
  // ---------------------------------------------------------------------------------------------

  logic        [            1:0] issued_q;
  logic        [            1:0] issued_next;
  logic                          iss_pos;
  logic        [   HdrLineW-1:0] iss_line_q;
  hdr_slot_t                     iss_slot_q;
  // Issuing job kept in a flop, because its select of the job table fans out to the header address
  // adder and a select through the walk order was too slow
  logic                          iss_job_q;
  logic                          iss_active;
  logic                          iss_go;
  logic                          iss_bad;
  logic                          iss_last;
  logic        [RING_OFFSET_W:0] iss_offset;
  logic                          hreq_valid_q;
  mem_rd_req_t                   hreq_q;
  logic        [  HdrCountW-1:0] hdr_count_q;
  logic        [   HdrSlots-1:0] hbeat0_q;
  logic        [   HdrSlots-1:0] hbeat1_q;
  logic        [   HdrSlots-1:0] hnoread_q;
  logic        [   HdrSlots-1:0] herr_q;

  function automatic hdr_slot_t hdr_inc(hdr_slot_t s);
    return (s == hdr_slot_t'(HdrSlots - 1)) ? '0 : s + 1'b1;
  endfunction

  // Reads go to the oldest job in walk order whose header lines are not all issued
  assign iss_pos = issued_q[0];
  assign iss_active = (order_count_q > {1'b0, iss_pos}) && !issued_q[iss_pos];
  assign iss_offset = {1'b0, RING_OFFSET_W'(iss_line_q) << LINE_SHIFT};
  assign iss_bad = (iss_offset >= {1'b0, table_q[iss_job_q].pass.ring_size});
  assign iss_last = (iss_line_q == info_q[iss_job_q].lines - 1'b1);
  assign iss_go = iss_active && (hdr_count_q != HdrCountW'(HdrSlots)) &&
      (iss_bad || !hreq_valid_q || hdr_req_ready_i);

  always_comb begin
    issued_next = issued_q;
    if (iss_go && iss_last) begin
      issued_next[iss_pos] = 1'b1;
    end
    if (walk_pop) begin
      issued_next = {1'b0, issued_next[1]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q     <= '0;
      iss_job_q    <= 1'b0;
      iss_line_q   <= '0;
      iss_slot_q   <= '0;
      hreq_valid_q <= 1'b0;
    end else begin
      issued_q <= issued_next;
      iss_job_q <= order_next[issued_next[0]];
      if (iss_go && !iss_bad) begin
        hreq_valid_q <= 1'b1;
      end else if (hdr_req_ready_i) begin
        hreq_valid_q <= 1'b0;
      end
      if (iss_go) begin
        iss_slot_q <= hdr_inc(iss_slot_q);
        iss_line_q <= iss_last ? '0 : iss_line_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (iss_go && !iss_bad) begin
      hreq_q.line <= table_q[iss_job_q].pass.ring_base[ADDR_W-1:LINE_SHIFT]
          + LINE_ADDR_W'(iss_line_q);
      hreq_q.tag <= 8'(iss_slot_q);
    end
  end

  assign hdr_req_valid_o = hreq_valid_q;
  assign hdr_req_o = hreq_q;

  // ---------------------------------------------------------------------------------------------
  // Header lines back into order
  // ---------------------------------------------------------------------------------------------

  hdr_slot_t              cons_slot_q;
  logic                   cons_ready;
  logic                   cons_read;
  logic                   cons_read_q;
  logic                   cons_err_q;
  logic      [LINE_W-1:0] hram_rd_data;
  logic                   next_valid_q;
  logic      [LINE_W-1:0] next_line_q;
  logic                   cur_valid_q;
  logic      [LINE_W-1:0] cur_line_q;
  logic      [       2:0] cur_index_q;
  logic                   cur_load;
  logic                   hrsp_error;
  hdr_slot_t              hrsp_slot;

  assign hrsp_slot = hdr_slot_t'(hdr_rsp_i.tag);
  assign hrsp_error = (hdr_rsp_i.resp != AXI_OKAY) && (hdr_rsp_i.resp != AXI_EXOKAY);
  assign cons_ready = (hdr_count_q != '0) &&
      ((hbeat0_q[cons_slot_q] && hbeat1_q[cons_slot_q]) || hnoread_q[cons_slot_q]);
  // Read the next line only once the line buffer is empty, not in the clock that empties it. This
  // keeps the bin stages off the header count, and a line of eight bins still arrives in time.
  assign cons_read = cons_ready && !cons_read_q && !next_valid_q;

  dm_ram_1r1w #(
      .DEPTH(HdrSlots),
      .WIDTH(LINE_W),
      .LANE (AXI_DATA_W)
  ) u_hdr_ram (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .wr_en_i     (hdr_rsp_valid_i),
      .wr_addr_i   (hrsp_slot),
      .wr_lane_en_i({hdr_rsp_i.last, !hdr_rsp_i.last}),
      .wr_data_i   ({hdr_rsp_i.data, hdr_rsp_i.data}),
      .rd_en_i     (cons_read),
      .rd_addr_i   (cons_slot_q),
      .rd_data_o   (hram_rd_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_count_q  <= '0;
      hbeat0_q     <= '0;
      hbeat1_q     <= '0;
      hnoread_q    <= '0;
      herr_q       <= '0;
      cons_slot_q  <= '0;
      cons_read_q  <= 1'b0;
      cons_err_q   <= 1'b0;
      next_valid_q <= 1'b0;
    end else begin
      if (iss_go) begin
        hbeat0_q[iss_slot_q]  <= 1'b0;
        hbeat1_q[iss_slot_q]  <= 1'b0;
        hnoread_q[iss_slot_q] <= iss_bad;
        herr_q[iss_slot_q]    <= iss_bad;
      end
      if (hdr_rsp_valid_i) begin
        if (hdr_rsp_i.last) begin
          hbeat1_q[hrsp_slot] <= 1'b1;
        end else begin
          hbeat0_q[hrsp_slot] <= 1'b1;
        end
        if (hrsp_error) begin
          herr_q[hrsp_slot] <= 1'b1;
        end
      end
      hdr_count_q <= hdr_count_q + HdrCountW'(iss_go) - HdrCountW'(cons_read);
      cons_read_q <= cons_read;
      if (cons_read) begin
        cons_slot_q <= hdr_inc(cons_slot_q);
        cons_err_q  <= herr_q[cons_slot_q];
      end
      if (cons_read_q) begin
        next_valid_q <= 1'b1;
      end else if (cur_load) begin
        next_valid_q <= 1'b0;
      end
    end
  end

  // A failed or skipped header line reads as eight empty bins
  always_ff @(posedge clk_i) begin
    if (cons_read_q) begin
      next_line_q <= cons_err_q ? '0 : hram_rd_data;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Bin stage A: next bin in header order
  // ---------------------------------------------------------------------------------------------

  logic                          walk_job;
  // Only some fields are used here
  /* verilator lint_off UNUSEDSIGNAL */
  job_info_t                     walk_info;
  /* verilator lint_on UNUSEDSIGNAL */
  // Only some fields are used here
  /* verilator lint_off UNUSEDSIGNAL */
  job_t                          walk_table;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [    BinNumW-1:0] bin_q;
  logic        [BIN_COORD_W-1:0] walk_bx;
  logic        [BIN_COORD_W-1:0] walk_by;
  bin_header_t                   a_header;
  logic                          a_valid;
  logic                          a_last;
  logic                          a_move;
  logic                          b_valid_q;
  logic                          b_done;

  assign walk_job = order_q[0];
  assign walk_info = info_q[walk_job];
  assign walk_table = table_q[walk_job];
  assign a_header = bin_header_t'(cur_line_q[64*cur_index_q+:64]);
  assign a_valid = cur_valid_q && (order_count_q != '0);
  assign a_last = (bin_q == walk_info.bin_count - 1'b1);
  assign a_move = a_valid && (!b_valid_q || b_done);
  assign walk_pop = a_move && a_last;
  assign cur_load = next_valid_q && (!cur_valid_q ||
      (a_move && (a_last || (cur_index_q == 3'(HeadersPerLine - 1)))));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      cur_index_q <= '0;
      bin_q       <= '0;
    end else begin
      if (cur_load) begin
        cur_valid_q <= 1'b1;
        cur_index_q <= '0;
      end else if (a_move) begin
        if (a_last || (cur_index_q == 3'(HeadersPerLine - 1))) begin
          cur_valid_q <= 1'b0;
        end
        cur_index_q <= cur_index_q + 1'b1;
      end
      if (a_move) begin
        bin_q <= a_last ? '0 : bin_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cur_load) begin
      cur_line_q <= next_line_q;
    end
  end

  dm_tile_sched_walk u_walk (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .restart_i(walk_pop),
      .advance_i(a_move && !a_last),
      .order_i  (walk_table.pass.tile_order),
      .bins_x_i (walk_info.bins_x),
      .bins_y_i (walk_info.bins_y),
      .bx_o     (walk_bx),
      .by_o     (walk_by)
  );

  // ---------------------------------------------------------------------------------------------
  // Bin stage B: touched bits and one command per clock
  // ---------------------------------------------------------------------------------------------

  logic                             b_first_q;
  bin_header_t                      b_header_q;
  logic        [       BinNumW-1:0] b_bin_q;
  logic        [   BIN_COORD_W-1:0] b_bx_q;
  logic        [   BIN_COORD_W-1:0] b_by_q;
  logic                             b_job_q;
  logic                             b_last_q;
  logic        [TilesPerBinMax-1:0] b_touched_q;
  logic        [TilesPerBinMax-1:0] b_sent_q;
  logic                             b_fwd_q;
  logic        [TilesPerBinMax-1:0] b_fwd_data_q;
  // One-hot copy of b_bin_q[3:0] that picks the bin's touched bits. A decode of b_bin_q is shared
  // with the write lanes and is too slow in front of the command decision.
  logic        [              15:0] b_lane_q;
  logic        [      TouchedW-1:0] touched_rd_data;
  logic        [TilesPerBinMax-1:0] b_touched;
  logic        [TilesPerBinMax-1:0] b_inside;
  logic        [TilesPerBinMax-1:0] b_need;
  logic        [TilesPerBinMax-1:0] b_forced;
  logic        [TilesPerBinMax-1:0] b_todo;
  logic        [               1:0] b_sub;
  logic        [               1:0] b_last_sub;
  logic                             b_nonempty;
  logic                             b_emit;
  logic                             b_emit_desc;
  logic                             b_is_last_tile;
  // Only some fields are used here
  /* verilator lint_off UNUSEDSIGNAL */
  job_t                             b_job;
  /* verilator lint_on UNUSEDSIGNAL */
  // Only some fields are used here
  /* verilator lint_off UNUSEDSIGNAL */
  job_info_t                        b_info;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             b_touched_wr;
  logic        [TilesPerBinMax-1:0] b_touched_new;
  tile_t                            b_tile;
  tile_cmd_t                        b_cmd;
  logic                             desc_in_ready;
  logic                             cmd_in_ready;

  assign b_job = table_q[b_job_q];
  assign b_info = info_q[b_job_q];
  assign b_nonempty = (b_header_q.entry_count != '0);

  always_comb begin
    logic [3:0] nibble;
    nibble = '0;
    for (int unsigned l = 0; l < 16; l++) begin
      nibble |= touched_rd_data[4*l+:4] & {4{b_lane_q[l]}};
    end
    if (b_job.first_of_pass) begin
      b_touched = '0;
    end else if (!b_first_q) begin
      b_touched = b_touched_q;
    end else if (b_fwd_q) begin
      b_touched = b_fwd_data_q;
    end else begin
      b_touched = nibble;
    end
  end

  // Tiles of the bin inside the render area
  always_comb begin
    logic right_in;
    logic lower_in;
    right_in = ({1'b0, b_bx_q, 5'b10000} < b_job.pass.width);
    lower_in = ({1'b0, b_by_q, 5'b10000} < b_job.pass.height);
    unique case (b_job.pass.tile_size)
      TILE_32X16: b_inside = {2'b00, lower_in, 1'b1};
      TILE_16X16: b_inside = {right_in && lower_in, lower_in, right_in, 1'b1};
      default: b_inside = 4'b0001;
    endcase
    b_last_sub = 2'd0;
    for (int unsigned s = 1; s < TilesPerBinMax; s++) begin
      if (b_inside[s]) begin
        b_last_sub = 2'(s);
      end
    end
  end

  always_comb begin
    if (b_nonempty) begin
      b_need = b_inside;
    end else if (b_job.last_of_pass) begin
      b_need = b_inside & (b_touched | {TilesPerBinMax{b_info.clear_store || b_info.resolve_loaded}});
    end else begin
      b_need = '0;
    end
    b_forced = '0;
    b_forced[b_last_sub] = b_last_q;
    b_todo = (b_need | b_forced) & ~b_sent_q;
    b_sub = '0;
    for (int s = TilesPerBinMax - 1; s >= 0; s--) begin
      if (b_todo[s]) begin
        b_sub = 2'(s);
      end
    end
  end

  assign b_is_last_tile = b_last_q && (b_sub == b_last_sub);

  // Slot of the last non-empty tile
  slot_layout_t last_layout_q;
  logic [SLOT_W-1:0] last_slot_q;
  logic [SLOT_W-1:0] b_slot;

  assign b_slot = next_slot(last_layout_q, b_info.layout, last_slot_q);

  assign b_emit_desc = b_nonempty || b_is_last_tile;
  assign b_emit = b_valid_q && (b_todo != '0) && cmd_in_ready && (!b_emit_desc || desc_in_ready);
  assign b_done = b_valid_q && ((b_todo == '0) || (b_emit && ((b_todo & ~(4'b1 << b_sub)) == '0)));

  // Tile fields
  always_comb begin
    b_tile = '0;
    b_tile.entry_count = b_header_q.entry_count;
    b_tile.head_chunk = b_header_q.head_chunk;
    b_tile.bx = b_bx_q;
    b_tile.by = b_by_q;
    unique case (b_job.pass.tile_size)
      TILE_32X16: begin
        b_tile.tx = TILE_COORD_W'(b_bx_q);
        b_tile.ty = {b_by_q, b_sub[0]};
      end
      TILE_16X16: begin
        b_tile.tx = {b_bx_q, b_sub[0]};
        b_tile.ty = {b_by_q, b_sub[1]};
      end
      default: begin
        b_tile.tx = TILE_COORD_W'(b_bx_q);
        b_tile.ty = TILE_COORD_W'(b_by_q);
      end
    endcase
    b_tile.slot     = b_nonempty ? b_slot : '0;
    b_tile.job_slot = b_job_q;
    if (b_nonempty) begin
      b_tile.load = b_touched[b_sub] || b_info.any_load;
    end else begin
      b_tile.load = b_job.last_of_pass && (b_touched[b_sub] || b_info.resolve_loaded);
    end
    b_tile.last_of_job = b_is_last_tile;
    b_tile.msaa4 = b_job.pass.msaa4;
    b_tile.tile_size = b_job.pass.tile_size;
    b_tile.targets = b_info.targets;
    for (int unsigned t = 0; t < MAX_TARGETS; t++) begin
      b_tile.formats[t] = b_job.pass.target[t].format;
    end
    b_tile.width = b_job.pass.width;
    b_tile.height = b_job.pass.height;

    b_cmd = '0;
    b_cmd.kind = b_nonempty ? TCMD_RENDER : TCMD_EMPTY;
    b_cmd.tile = b_tile;
    b_cmd.touched = b_touched[b_sub];
  end

  // Touched bits: a first job rewrites them, a partial job sets those it stores
  assign b_touched_wr  = b_done && (b_job.first_of_pass || (b_job.partial && b_nonempty));
  assign b_touched_new = b_touched | ((b_job.partial && b_nonempty) ? b_inside : '0);

  dm_ram_1r1w #(
      .DEPTH(TouchedWords),
      .WIDTH(TouchedW),
      .LANE (TilesPerBinMax)
  ) u_touched_ram (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .wr_en_i     (b_touched_wr),
      .wr_addr_i   (TouchedWordW'(b_bin_q >> 4)),
      .wr_lane_en_i(16'b1 << b_bin_q[3:0]),
      .wr_data_i   ({16{b_touched_new}}),
      .rd_en_i     (a_move),
      .rd_addr_i   (TouchedWordW'(bin_q >> 4)),
      .rd_data_o   (touched_rd_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q     <= 1'b0;
      b_first_q     <= 1'b0;
      b_sent_q      <= '0;
      b_touched_q   <= '0;
      b_fwd_q       <= 1'b0;
      b_fwd_data_q  <= '0;
      b_header_q    <= '0;
      b_bin_q       <= '0;
      b_lane_q      <= 16'd1;
      b_bx_q        <= '0;
      b_by_q        <= '0;
      b_job_q       <= 1'b0;
      b_last_q      <= 1'b0;
      last_layout_q <= '0;
      // Slot 7 ahead of the first tile gives it slot 0 in any layout
      last_slot_q   <= '1;
    end else begin
      if (a_move) begin
        b_valid_q    <= 1'b1;
        b_first_q    <= 1'b1;
        b_sent_q     <= '0;
        b_header_q   <= a_header;
        b_bin_q      <= bin_q;
        b_lane_q     <= 16'b1 << bin_q[3:0];
        b_bx_q       <= walk_bx;
        b_by_q       <= walk_by;
        b_job_q      <= walk_job;
        b_last_q     <= a_last;
        b_fwd_q      <= b_touched_wr && (b_bin_q == bin_q);
        b_fwd_data_q <= b_touched_new;
      end else begin
        if (b_done) begin
          b_valid_q <= 1'b0;
        end
        b_first_q <= 1'b0;
        if (b_emit) begin
          b_sent_q[b_sub] <= 1'b1;
        end
      end
      if (b_first_q) begin
        b_touched_q <= b_touched;
      end
      if (b_emit && b_nonempty) begin
        last_layout_q <= b_info.layout;
        last_slot_q   <= b_slot;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------------

  // Fill level of the descriptor FIFO is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [$clog2(DescDepth+1)-1:0] desc_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [ $clog2(CmdDepth+1)-1:0] cmd_count;
  logic                                cmd_valid;
  logic                                cmd_ready;
  tile_cmd_t                           cmd_head;
  logic                                cmd_go;
  logic                                started_q;

  dm_fifo #(
      .T    (tile_t),
      .DEPTH(DescDepth)
  ) u_desc_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (b_emit && b_emit_desc),
      .in_ready_o (desc_in_ready),
      .in_data_i  (b_tile),
      .out_valid_o(tile_valid_o),
      .out_ready_i(tile_ready_i),
      .out_data_o (tile_o),
      .count_o    (desc_count)
  );

  dm_fifo #(
      .T    (tile_cmd_t),
      .DEPTH(CmdDepth)
  ) u_cmd_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (b_emit),
      .in_ready_o (cmd_in_ready),
      .in_data_i  (b_cmd),
      .out_valid_o(cmd_valid),
      .out_ready_i(cmd_ready),
      .out_data_o (cmd_head),
      .count_o    (cmd_count)
  );

  // Commands leave as soon as the resolve unit takes them, renders too, so that a tile's load
  // can run while the previous tile of its slot renders. The resolve unit waits for the slot.
  assign tcmd_valid_o = cmd_valid;
  assign cmd_ready = tcmd_valid_o && tcmd_ready_i;
  assign tcmd_o = cmd_head;
  assign cmd_go = cmd_ready && (cmd_head.kind == TCMD_RENDER);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else begin
      started_q <= cmd_go;
    end
  end

  assign tile_started_o = started_q;

  assign busy_o = (slot_valid_q != '0) || b_valid_q || cur_valid_q || next_valid_q ||
      (hdr_count_q != '0) || hreq_valid_q || tile_valid_o || (cmd_count != '0);

  // ---------------------------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------------------------

  `DM_ASSERT_STABLE_HS(a_hdr_req_stable, hdr_req_valid_o, hdr_req_ready_i, hdr_req_o)
  `DM_ASSERT_STABLE_HS(a_tcmd_stable, tcmd_valid_o, tcmd_ready_i, tcmd_o)
  `DM_ASSERT_STABLE_HS(a_tile_stable, tile_valid_o, tile_ready_i, tile_o)
  `DM_ASSERT_STABLE_HS(a_job_stable, job_valid_i, job_ready_o, job_i)
  `DM_ASSERT_IMPL(a_job_order, job_valid_i, job_i.job_id[0] == next_slot_q)
  `DM_ASSERT(a_hdr_count, hdr_count_q <= HdrCountW'(HdrSlots))
  `DM_ASSERT_NEVER(a_hdr_rsp_unexpected, hdr_rsp_valid_i && (hdr_count_q == '0))
  `DM_ASSERT_NEVER(a_stored_idle, job_stored_i && !slot_valid_q[job_stored_slot_i])
  `DM_ASSERT_IMPL(a_walk_job, a_valid, slot_valid_q[walk_job])
  `DM_ASSERT(a_iss_job, iss_job_q == order_q[iss_pos])
  `DM_ASSERT(a_touched_lane, b_lane_q == (16'b1 << b_bin_q[3:0]))
  `DM_ASSERT_IMPL(a_slot_range, b_emit && b_nonempty, b_slot <= last_slot(b_info.layout))
  `DM_ASSERT_IMPL(a_empty_slot, tile_valid_o && (tile_o.entry_count == '0), tile_o.slot == '0)

`ifndef SYNTHESIS
  // Slot hand-outs
  logic b_render;
  logic rendered_q;

  assign b_render = b_emit && b_nonempty;

  // The layout register holds its reset value until the first render, so a change of layout is
  // counted only after one
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rendered_q <= 1'b0;
    else if (b_render) rendered_q <= 1'b1;
  end

  `DM_COVER(c_render_one_slot, b_render && (slot_bits(b_info.layout) == 2'd0))
  `DM_COVER(c_render_two_slots, b_render && (slot_bits(b_info.layout) == 2'd1))
  `DM_COVER(c_render_four_slots, b_render && (slot_bits(b_info.layout) == 2'd2))
  `DM_COVER(c_layout_change, b_render && rendered_q && (b_info.layout != last_layout_q))
`endif

endmodule
