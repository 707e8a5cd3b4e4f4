// Store reader: takes the store walker's lines and turns each into a write. A stored line is read
// from the tile buffer into an assembly slot, a quad pair per step, and where it can the step
// reads the whole bank row, which fills the slots of the three rows below as well. Finished lines
// wait in a staging RAM until memory takes them, so the read-out can run ahead of the writes.
// Clear lines are written directly and streamed resolve lines are handed to the stream, which
// returns them resolved for the write queue.

`include "dm_assert.svh"

module dm_resolve_read
  import dm_tbr_pkg::*;
  import dm_resolve_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Lines from the store walker
    input  logic        line_valid_i,
    output logic        line_ready_o,
    input  line_t       line_i,
    input  logic        lines_busy_i,

    // Tile buffer read ports
    output logic       [TB_BANKS-1:0]                crd_valid_o,
    input  logic       [TB_BANKS-1:0]                crd_gnt_i,
    output tb_rd_req_t [TB_BANKS-1:0]                crd_o,
    input  logic       [TB_BANKS-1:0][TB_WORD_W-1:0] crd_data_i,
    output logic       [TB_BANKS-1:0]                drd_valid_o,
    input  logic       [TB_BANKS-1:0]                drd_gnt_i,
    output tb_rd_req_t [TB_BANKS-1:0]                drd_o,
    input  logic       [TB_BANKS-1:0][TB_WORD_W-1:0] drd_data_i,

    // Streamed resolves
    output logic                                         stream_push_o,
    input  logic                                         stream_room_i,
    input  logic                                         stream_idle_i,
    input  logic                                         stream_write_valid_i,
    output logic                                         stream_write_ready_o,
    input  mem_wr_req_t                                  stream_write_i,
    input  logic        [HALF_LANES-1:0]                 stream_half_valid_i,
    input  logic        [HALF_LANES-1:0][3:0][COLOR_W-1:0] stream_half_samples_i,
    input  logic        [           1:0]                 stream_half_part_i,
    output half_tag_t                                    half_out_o,
    output logic        [HALF_LANES-1:0][COLOR_W-1:0]      half_result_o,
    output logic                                         half_stream_busy_o,

    // Memory client 4
    output logic                        wr_req_valid_o,
    input  logic                        wr_req_ready_i,
    output mem_wr_req_t                 wr_req_o,
    input  logic                        wr_rsp_valid_i,
    input  mem_wr_rsp_t                 wr_rsp_i,
    input  logic        [MEM_TAG_W-1:0] oldest_tag_i,

    output logic idle_o,
    output logic line_done_o,
    output logic writes_done_o
);

  localparam int unsigned WriteDepth = STORE_STAGING_LINES;
  localparam int unsigned WriteCountW = $clog2(WriteDepth + 1);
  localparam int unsigned MaxWrites = (1 << MEM_TAG_W) - 1;
  localparam int unsigned Assembly = ASSEMBLY_SLOTS;
  localparam int unsigned AsmW = ASSEMBLY_W;
  localparam int unsigned HalfLanes = HALF_LANES;

  logic reader_idle;
  logic [7:0] writes_q;
  logic write_fifo_empty;

  // Store acknowledgements are only counted and the write FIFO's fill level is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WriteCountW-1:0] write_count;
  logic unused_fields;
  assign unused_fields = ^{wr_rsp_i, write_count};
  /* verilator lint_on UNUSEDSIGNAL */

  logic [WriteCountW-1:0] reserved_q;
  logic write_push;
  mem_wr_req_t write_in;
  logic write_in_ready;
  logic write_out_valid;
  mem_wr_req_t write_out;

  logic cur_valid_q;
  line_t cur_line_q;
  logic [AsmW-1:0] cur_slot_q;
  logic cur_twin_q;
  logic [AsmW-1:0] cur_twin_slot_q;
  logic cur_quad_q;
  logic [1:0][AsmW-1:0] cur_lower_slot_q;
  logic [3:0] cur_step_q;
  logic [TB_BANKS-1:0] cur_done_q;
  logic next_valid_q;
  line_t next_line_q;
  logic [AsmW-1:0] next_slot_q;
  logic next_twin_q;
  logic [AsmW-1:0] next_twin_slot_q;
  logic next_quad_q;
  logic [1:0][AsmW-1:0] next_lower_slot_q;
  logic [Assembly-1:0] asm_valid_q;
  logic [Assembly-1:0] asm_issued_q;
  logic [Assembly-1:0] asm_open_q;
  line_t asm_line_q[Assembly];
  logic [Assembly-1:0][LINE_W-1:0] asm_data_q;
  logic [Assembly-1:0][5:0] asm_pending_q;

  // Slots are read by number through spans padded to the range of a slot number, the slots past
  // the last reading 0
  localparam int unsigned AsmSpan = 1 << AsmW;
  line_t asm_line_span[AsmSpan];
  logic [AsmSpan-1:0][LINE_W-1:0] asm_data_span;

  for (genvar z = 0; z < AsmSpan; z++) begin : gen_asm_span
    if (z < Assembly) begin : gen_used
      assign asm_line_span[z] = asm_line_q[z];
      assign asm_data_span[z] = asm_data_q[z];
    end else begin : gen_pad
      assign asm_line_span[z] = '0;
      assign asm_data_span[z] = '0;
    end
  end

  logic [2:0] free_count;
  logic [3:0][AsmW-1:0] free_slots;
  logic [AsmW-1:0] free_slot;
  logic [AsmW-1:0] twin_slot;
  logic [1:0][AsmW-1:0] lower_slot;
  logic clear_line;
  logic stream_line;
  logic accept_line;

  assign clear_line = line_i.kind == LINE_CLEAR;
  assign stream_line = line_i.kind == LINE_STREAM;

  // The four lowest free slots
  always_comb begin
    free_count = '0;
    free_slots = '0;
    for (int signed z = Assembly - 1; z >= 0; z--) begin
      if (!asm_valid_q[z]) begin
        free_slots = {free_slots[2:0], AsmW'(z)};
        if (free_count != 3'd4) free_count = free_count + 1'b1;
      end
    end
  end

  assign free_slot  = free_slots[0];
  assign twin_slot  = free_slots[1];
  assign lower_slot = free_slots[3:2];

  // A word read for a line in the top row of a quad also holds the row below. When the line
  // spans the whole stored width, the walker's next line is that row, so we open a second slot
  // for it and fill both from the same reads. The opened slot waits for the walker's line, which
  // claims it, and is closed unused when a line that claims no slot comes first.
  //
  // A line on the first row of a bank row (y a multiple of four) also reads the other two banks
  // at the same addresses, which hold the two rows below the quad pair, so one port cycle of each
  // bank gives four lines. This keeps the read-out short while depth and blend hold the ports.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic twinnable(line_t line);
    return !line.half && !line.y[0]
        && (line.surface == SURF_COLOR || line.surface == SURF_RESOLVE
            || line.surface == SURF_DEPTH);
  endfunction

  function automatic logic quadable(line_t line);
    return twinnable(line) && !line.y[1];
  endfunction

  function automatic logic same_place(line_t a, line_t b);
    return a.surface == b.surface && a.target == b.target && a.slot == b.slot && a.x == b.x
        && a.y == b.y;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic read_line;
  logic claim_any;
  logic [AsmW-1:0] claim_slot;
  logic [Assembly-1:0] close_open;
  logic take_read;
  logic take_twin;
  logic take_quad;
  logic [Assembly-1:0] slot_done;

  assign read_line = !clear_line && !stream_line;

  always_comb begin
    claim_any  = 1'b0;
    claim_slot = '0;
    for (int unsigned z = 0; z < Assembly; z++) begin
      if (asm_open_q[z] && same_place(asm_line_q[z], line_i)) begin
        claim_any  = read_line;
        claim_slot = AsmW'(z);
      end
    end
  end

  for (genvar z = 0; z < Assembly; z++) begin : gen_close
    assign close_open[z] = asm_open_q[z] && slot_done[z]
        && (line_valid_i ? !claim_any : !lines_busy_i);
  end

  assign take_read = read_line && !claim_any && (!cur_valid_q || !next_valid_q)
      && (free_count != '0);
  assign take_twin = twinnable(line_i) && (free_count >= 3'd2);
  assign take_quad = quadable(line_i) && (free_count == 3'd4);

  // Slots with RGBA16F resolves in flight
  logic [Assembly-1:0] half_slot_busy;

  // A completed slot has priority for the write FIFO
  logic complete_any;
  logic [AsmW-1:0] complete_slot;

  for (genvar z = 0; z < Assembly; z++) begin : gen_slot_done
    assign slot_done[z] = asm_valid_q[z] && asm_issued_q[z] && asm_pending_q[z] == '0
        && !half_slot_busy[z];
  end

  always_comb begin
    complete_any  = 1'b0;
    complete_slot = '0;
    for (int signed z = Assembly - 1; z >= 0; z--) begin
      if (slot_done[z] && !asm_open_q[z]) begin
        complete_any  = 1'b1;
        complete_slot = AsmW'(z);
      end
    end
  end

  assign line_ready_o = (reserved_q < WriteCountW'(WriteDepth))
      && (clear_line ? !complete_any : (stream_line ? stream_room_i : (claim_any || take_read)));
  assign accept_line = line_valid_i && line_ready_o;

  // Clear line data
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [LINE_W-1:0] clear_data(line_t line);
    if (line.half) return {(LINE_W / COLOR_W) {line.clear}};
    return {LINE_LANES{line.clear[TB_LANE_W-1:0]}};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    write_push = 1'b0;
    write_in   = '0;
    if (complete_any) begin
      write_push = 1'b1;
      write_in.line = asm_line_span[complete_slot].line;
      write_in.data = asm_data_span[complete_slot];
      write_in.strb = asm_line_span[complete_slot].strobe;
    end else if (accept_line && clear_line) begin
      write_push = 1'b1;
      write_in.line = line_i.line;
      write_in.data = clear_data(line_i);
      write_in.strb = line_i.strobe;
    end else if (stream_write_valid_i) begin
      write_push = 1'b1;
      write_in   = stream_write_i;
    end
  end

  // Reads of the current line's steps
  logic cur_depth;
  logic [TB_BANKS-1:0] cur_gnt;
  logic [TB_BANKS-1:0] cur_granted;
  logic cur_step_done;
  logic [3:0] cur_steps;

  assign cur_depth = (cur_line_q.surface == SURF_DEPTH)
      || (cur_line_q.surface == SURF_DEPTH_SAMPLES);
  assign cur_steps = 4'(line_steps(cur_line_q));

  // Where each lane of a line comes from in one step, worked out as the read is issued so that
  // the return path only selects lanes
  typedef struct packed {
    logic buffer;
    logic [TB_BANKS-1:0] banks;
    logic [TB_BANKS-1:0][TB_COLOR_ADDR_W-1:0] addr;
    logic [TB_BANKS-1:0][LINE_LANES-1:0] hit;
    logic [LINE_LANES-1:0][3:0] word_lane;
  } place_t;

  function automatic place_t place(line_t line, logic [3:0] step, logic quad);
    place_t result;
    result = '0;
    result.buffer = line.slot[0];
    for (int unsigned l = 0; l < LINE_LANES; l++) begin
      int unsigned pixel;
      int unsigned sample;
      int unsigned upper;
      source_t src;
      lane_pixel(line.surface, line.half, l, pixel, sample, upper);
      if (line.surface == SURF_RESOLVE && line.half) sample = 2 * 32'(step[0]);
      src = locate(line, 32'(line.x) + pixel, sample, upper);
      result.word_lane[l] = src.lane;
      if (step_owns(line, src, 32'(step))) begin
        result.banks[src.bank]  = 1'b1;
        result.addr[src.bank]   = src.addr;
        result.hit[src.bank][l] = !(line.surface == SURF_RESOLVE && line.half);
        // The rows below the quad pair, in the other two banks
        if (quad) begin
          result.banks[src.bank^2'd2]  = 1'b1;
          result.addr[src.bank^2'd2]   = src.addr;
          result.hit[src.bank^2'd2][l] = result.hit[src.bank][l];
        end
      end
    end
    return result;
  endfunction

  // The placement of the current step is registered, formed a clock ahead from the line and step
  // that come next, because the lane placement is too slow in front of the macro address pins.
  // A waiting line keeps the placement of its first step beside it.
  place_t next_place_q;
  place_t step_place;
  place_t new_place;
  place_t cur_place;
  logic cur_place_load;
  logic [TB_BANKS-1:0] cur_banks_q;
  logic [TB_BANKS-1:0][LINE_LANES-1:0] cur_hit_q;
  logic [LINE_LANES-1:0][3:0] cur_word_lane_q;

  assign step_place = place(cur_line_q, cur_step_q + 1'b1, cur_quad_q);
  assign new_place  = place(line_i, '0, take_quad);

  // The colour and depth ports each get their own copy of the bank addresses, which keeps the
  // fan-out of each copy to one set of RAMs. Synthesis must not join them.
  (* dont_touch = "true" *) tb_rd_req_t [TB_BANKS-1:0] crd_q;
  (* dont_touch = "true" *) tb_rd_req_t [TB_BANKS-1:0] drd_q;

  for (genvar k = 0; k < TB_BANKS; k++) begin : gen_read_port
    assign crd_valid_o[k] = cur_valid_q && !cur_depth && cur_banks_q[k] && !cur_done_q[k];
    assign drd_valid_o[k] = cur_valid_q && cur_depth && cur_banks_q[k] && !cur_done_q[k];
    assign crd_o[k] = crd_q[k];
    assign drd_o[k] = drd_q[k];
    assign cur_gnt[k] = cur_depth ? drd_gnt_i[k] : crd_gnt_i[k];
  end

  assign cur_granted   = cur_gnt & (crd_valid_o | drd_valid_o);

  // Banks whose words go to the line's own slot and its twin
  logic [TB_BANKS-1:0] upper_banks;
  assign upper_banks = cur_quad_q ? TB_BANKS'(4'b0011) : '1;
  assign cur_step_done = cur_valid_q && (((cur_done_q | cur_granted) & cur_banks_q) == cur_banks_q);

  // Returns two cycles after the grant
  typedef struct packed {
    logic valid;
    logic [AsmW-1:0] slot;
    logic twin;
    logic [AsmW-1:0] twin_slot;
    logic quad;
    logic [1:0][AsmW-1:0] lower_slot;
    logic [3:0] step;
    logic depth;
    logic resolve;
    logic rgb10;
    logic [LINE_LANES-1:0] hit;
    logic [LINE_LANES-1:0][3:0] word_lane;
  } return_t;

  return_t [TB_RD_LATENCY-1:0][TB_BANKS-1:0] return_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      return_q <= '0;
    end else begin
      for (int unsigned k = 0; k < TB_BANKS; k++) begin
        return_q[0][k].valid <= cur_granted[k];
        return_q[0][k].slot  <= cur_slot_q;
        return_q[0][k].twin  <= cur_twin_q;
        return_q[0][k].twin_slot <= cur_twin_slot_q;
        return_q[0][k].quad <= cur_quad_q;
        return_q[0][k].lower_slot <= cur_lower_slot_q;
        return_q[0][k].step  <= cur_step_q;
        return_q[0][k].depth <= cur_depth;
        return_q[0][k].resolve <= (cur_line_q.surface == SURF_RESOLVE);
        return_q[0][k].rgb10 <= cur_line_q.rgb10;
        return_q[0][k].hit <= cur_hit_q[k];
        return_q[0][k].word_lane <= cur_word_lane_q;
      end
      for (int unsigned d = 1; d < TB_RD_LATENCY; d++) return_q[d] <= return_q[d-1];
    end
  end

  // One lane of a stored line from a returned word
  function automatic logic [TB_LANE_W-1:0] capture_lane(logic resolved, logic rgb10,
                                                        logic [TB_WORD_W-1:0] word,
                                                        logic [3:0] lane);
    if (resolved) return resolve_unorm(word[4*TB_LANE_W*32'(lane[3:2])+:4*TB_LANE_W], rgb10);
    return word[TB_LANE_W*lane+:TB_LANE_W];
  endfunction

  // Capture of returned words into the assembly slots
  logic [Assembly-1:0][LINE_W-1:0] asm_data_capture;
  logic [Assembly-1:0][LINE_W-1:0] asm_data_next;
  logic [Assembly-1:0][5:0] asm_returns;

  always_comb begin
    asm_data_capture = asm_data_q;
    asm_returns   = '0;
    for (int unsigned k = 0; k < TB_BANKS; k++) begin
      // The step matters to RGBA16F lines only
      /* verilator lint_off UNUSEDSIGNAL */
      return_t ret;
      /* verilator lint_on UNUSEDSIGNAL */
      logic [TB_WORD_W-1:0] word;
      logic [AsmW-1:0] first;
      logic [AsmW-1:0] second;
      ret  = return_q[TB_RD_LATENCY-1][k];
      word = ret.depth ? drd_data_i[k] : crd_data_i[k];

      // Banks 2 and 3 of a bank row read hold the lower two rows
      first = (ret.quad && k[1]) ? ret.lower_slot[0] : ret.slot;
      second = (ret.quad && k[1]) ? ret.lower_slot[1] : ret.twin_slot;
      for (int unsigned z = 0; z < Assembly; z++) begin
        if (ret.valid && first == AsmW'(z)) asm_returns[z] = asm_returns[z] + 1'b1;
        if (ret.valid && ret.twin && second == AsmW'(z)) begin
          asm_returns[z] = asm_returns[z] + 1'b1;
        end
      end
      // The row below sits two pixels, eight word lanes, further on
      for (int unsigned l = 0; l < LINE_LANES; l++) begin
        if (ret.valid && ret.hit[l]) begin
          asm_data_capture[first][TB_LANE_W*l+:TB_LANE_W] = capture_lane(
              ret.resolve, ret.rgb10, word, ret.word_lane[l]
          );
          if (ret.twin) begin
            asm_data_capture[second][TB_LANE_W*l+:TB_LANE_W] = capture_lane(
                ret.resolve, ret.rgb10, word, ret.word_lane[l] + 4'd8
            );
          end
        end
      end
    end
  end

  // RGBA16F resolve. Layer 0 of a quad pair holds samples 0 and 1 and is read one step before
  // layer 1 with samples 2 and 3, so we keep the first half of each of the pair's four pixels and
  // start the resolve when the second arrives. Results enter the slot RESOLVE_HALF_LATENCY clocks
  // later, and the slot is not complete while any is in flight.
  localparam int unsigned HalfSampleW = 2 * COLOR_W;

  logic [HalfLanes-1:0][HalfSampleW-1:0] half_hold_q;
  logic [HalfLanes-1:0][HalfSampleW-1:0] half_hold_next;
  logic [HalfLanes-1:0] store_half_valid;
  logic [HalfLanes-1:0][3:0][COLOR_W-1:0] store_half_samples;
  logic [AsmW-1:0] store_half_slot;
  logic store_half_part;

  always_comb begin
    half_hold_next = half_hold_q;
    store_half_valid = '0;
    store_half_samples = '0;
    store_half_slot = '0;
    store_half_part = 1'b0;
    // The twin fields do not apply to RGBA16F lines
    /* verilator lint_off UNUSEDSIGNAL */
    for (int unsigned k = 0; k < TB_BANKS; k++) begin
      return_t ret;
      line_t line;
    /* verilator lint_on UNUSEDSIGNAL */
      ret  = return_q[TB_RD_LATENCY-1][k];
      line = asm_line_span[ret.slot];
      for (int unsigned i = 0; i < 2 * HalfLanes; i++) begin
        source_t src;
        src = locate(line, 32'(line.x) + i, 2 * 32'(ret.step[0]), 0);
        if (ret.valid && line.surface == SURF_RESOLVE && line.half && 32'(src.bank) == k
            && step_owns(line, src, 32'(ret.step))) begin
          if (!ret.step[0]) begin
            half_hold_next[i%HalfLanes] = crd_data_i[k][4*TB_LANE_W*src.lane[3:2]+:HalfSampleW];
          end else begin
            store_half_valid[i%HalfLanes] = 1'b1;
            store_half_samples[i%HalfLanes] = {
              crd_data_i[k][4*TB_LANE_W*src.lane[3:2]+:HalfSampleW], half_hold_q[i%HalfLanes]
            };
            store_half_slot = ret.slot;
            store_half_part = 1'(i / HalfLanes);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    half_hold_q <= half_hold_next;
  end

  // Resolve results as they leave the lanes
  logic [HalfLanes-1:0][COLOR_W-1:0] half_result;
  half_tag_t half_out;
  logic half_stream_busy;

  // A read line goes to the current slot's reader, or waits in the next one while it is busy
  logic cur_last;
  logic cur_load;

  assign cur_last = cur_step_done && (cur_step_q + 1'b1 >= cur_steps);
  assign cur_load = !cur_valid_q || cur_last;

  // Placement of the step in the next clock, taken as the line registers below take their line
  // or step
  assign cur_place_load = cur_load ? (next_valid_q || (accept_line && take_read)) : cur_step_done;
  assign cur_place = cur_load ? (next_valid_q ? next_place_q : new_place) : step_place;

  always_ff @(posedge clk_i) begin
    if (cur_place_load) begin
      cur_banks_q <= cur_place.banks;
      cur_hit_q <= cur_place.hit;
      cur_word_lane_q <= cur_place.word_lane;
      for (int unsigned k = 0; k < TB_BANKS; k++) begin
        crd_q[k].buffer <= cur_place.buffer;
        crd_q[k].addr   <= cur_place.addr[k];
        drd_q[k].buffer <= cur_place.buffer;
        drd_q[k].addr   <= cur_place.addr[k];
      end
    end
    if (accept_line && take_read && !(cur_load && !next_valid_q)) next_place_q <= new_place;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      cur_twin_q <= 1'b0;
      cur_quad_q <= 1'b0;
      cur_step_q <= '0;
      cur_done_q <= '0;
      next_valid_q <= 1'b0;
      next_twin_q <= 1'b0;
      next_quad_q <= 1'b0;
      asm_valid_q <= '0;
      asm_issued_q <= '0;
      asm_open_q <= '0;
      asm_pending_q <= '0;
      reserved_q <= '0;
    end else begin
      // Reservations cover every line between acceptance and the write FIFO's output
      reserved_q <= reserved_q + WriteCountW'(accept_line)
          - WriteCountW'(wr_req_valid_o && wr_req_ready_i);

      for (int unsigned z = 0; z < Assembly; z++) begin
        logic [5:0] pending;
        pending = asm_pending_q[z] - asm_returns[z];
        if (cur_valid_q && (cur_slot_q == AsmW'(z) || (cur_twin_q && cur_twin_slot_q == AsmW'(z))))
        begin
          pending = pending + 6'($countones(cur_granted & upper_banks));
        end
        if (cur_valid_q && cur_quad_q && (cur_lower_slot_q[0] == AsmW'(z)
                                          || cur_lower_slot_q[1] == AsmW'(z))) begin
          pending = pending + 6'($countones(cur_granted & ~upper_banks));
        end
        asm_pending_q[z] <= pending;
      end

      if (complete_any) begin
        asm_valid_q[complete_slot]  <= 1'b0;
        asm_issued_q[complete_slot] <= 1'b0;
      end
      for (int unsigned z = 0; z < Assembly; z++) begin
        if (close_open[z]) begin
          asm_valid_q[z]  <= 1'b0;
          asm_issued_q[z] <= 1'b0;
          asm_open_q[z]   <= 1'b0;
        end
      end
      if (accept_line && claim_any) asm_open_q[claim_slot] <= 1'b0;

      // Steps of the current line
      if (cur_valid_q) begin
        if (cur_step_done) begin
          cur_done_q <= '0;
          if (cur_last) begin
            cur_valid_q <= 1'b0;
            asm_issued_q[cur_slot_q] <= 1'b1;
            if (cur_twin_q) asm_issued_q[cur_twin_slot_q] <= 1'b1;
            if (cur_quad_q) begin
              asm_issued_q[cur_lower_slot_q[0]] <= 1'b1;
              asm_issued_q[cur_lower_slot_q[1]] <= 1'b1;
            end
          end else begin
            cur_step_q <= cur_step_q + 1'b1;
          end
        end else begin
          cur_done_q <= cur_done_q | cur_granted;
        end
      end

      // The waiting line moves up, and an accepted read line takes its slots
      if (cur_load && next_valid_q) begin
        cur_valid_q <= 1'b1;
        cur_twin_q <= next_twin_q;
        cur_quad_q <= next_quad_q;
        cur_step_q <= '0;
        cur_done_q <= '0;
        next_valid_q <= 1'b0;
      end
      if (accept_line && take_read) begin
        if (cur_load && !next_valid_q) begin
          cur_valid_q <= 1'b1;
          cur_twin_q <= take_twin;
          cur_quad_q <= take_quad;
          cur_step_q <= '0;
          cur_done_q <= '0;
        end else begin
          next_valid_q <= 1'b1;
          next_twin_q  <= take_twin;
          next_quad_q  <= take_quad;
        end
        asm_valid_q[free_slot] <= 1'b1;
        if (take_twin) begin
          asm_valid_q[twin_slot] <= 1'b1;
          asm_open_q[twin_slot]  <= 1'b1;
        end
        if (take_quad) begin
          asm_valid_q[lower_slot[0]] <= 1'b1;
          asm_valid_q[lower_slot[1]] <= 1'b1;
          asm_open_q[lower_slot[0]]  <= 1'b1;
          asm_open_q[lower_slot[1]]  <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    line_t below;
    line_t lower [2];
    below   = line_i;
    below.y = line_i.y + 1'b1;
    for (int unsigned r = 0; r < 2; r++) begin
      lower[r]   = line_i;
      lower[r].y = line_i.y + PIX_W'(2 + r);
    end
    asm_data_q <= asm_data_next;
    if (cur_load && next_valid_q) begin
      cur_line_q <= next_line_q;
      cur_slot_q <= next_slot_q;
      cur_twin_slot_q <= next_twin_slot_q;
      cur_lower_slot_q <= next_lower_slot_q;
    end
    if (accept_line && take_read) begin
      if (cur_load && !next_valid_q) begin
        cur_line_q <= line_i;
        cur_slot_q <= free_slot;
        cur_twin_slot_q <= twin_slot;
        cur_lower_slot_q <= lower_slot;
      end else begin
        next_line_q <= line_i;
        next_slot_q <= free_slot;
        next_twin_slot_q <= twin_slot;
        next_lower_slot_q <= lower_slot;
      end
      asm_line_q[free_slot] <= line_i;
      if (take_twin) asm_line_q[twin_slot] <= below;
      if (take_quad) begin
        asm_line_q[lower_slot[0]] <= lower[0];
        asm_line_q[lower_slot[1]] <= lower[1];
      end
    end
    if (accept_line && claim_any) asm_line_q[claim_slot] <= line_i;
  end

  assign reader_idle = !cur_valid_q && !next_valid_q && (asm_valid_q == '0) && !line_valid_i
      && stream_idle_i;

  half_tag_t half_tag_in;
  half_tag_t [RESOLVE_HALF_LATENCY-1:0] half_tag_q;
  logic [HalfLanes-1:0] half_result_valid;

  always_comb begin
    half_tag_in = '0;
    if (store_half_valid != '0) begin
      half_tag_in.valid = store_half_valid;
      half_tag_in.slot  = store_half_slot;
      half_tag_in.part  = {1'b0, store_half_part};
    end else begin
      half_tag_in.valid  = stream_half_valid_i;
      half_tag_in.stream = 1'b1;
      half_tag_in.part   = stream_half_part_i;
    end
  end

  for (genvar j = 0; j < HalfLanes; j++) begin : gen_half
    dm_resolve_half u_resolve_half (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (half_tag_in.valid[j]),
        .samples_i(store_half_valid[j] ? store_half_samples[j] : stream_half_samples_i[j]),
        .valid_o  (half_result_valid[j]),
        .result_o (half_result[j])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_tag_q <= '0;
    end else begin
      half_tag_q <= {half_tag_q[RESOLVE_HALF_LATENCY-2:0], half_tag_in};
    end
  end

  assign half_out = half_tag_q[RESOLVE_HALF_LATENCY-1];

  always_comb begin
    half_slot_busy   = '0;
    half_stream_busy = 1'b0;
    for (int unsigned d = 0; d < RESOLVE_HALF_LATENCY; d++) begin
      if (half_tag_q[d].valid != '0) begin
        if (half_tag_q[d].stream) half_stream_busy = 1'b1;
        else half_slot_busy[half_tag_q[d].slot] = 1'b1;
      end
    end
  end

  // Store results into their slot
  always_comb begin
    asm_data_next = asm_data_capture;
    if (!half_out.stream) begin
      for (int unsigned j = 0; j < HalfLanes; j++) begin
        if (half_out.valid[j]) begin
          asm_data_next[half_out.slot][COLOR_W*(HalfLanes*32'(half_out.part[0])+j)+:COLOR_W] =
              half_result[j];
        end
      end
    end
  end

  logic [MEM_TAG_W-1:0] write_tag_q;
  logic [MEM_TAG_W-1:0] write_span;
  logic write_room_q;

  // Store staging and acknowledgements. The staging is deep enough to need a RAM.
  dm_fifo_ram #(
      .T    (mem_wr_req_t),
      .DEPTH(WriteDepth)
  ) u_write_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (write_push),
      .in_ready_o (write_in_ready),
      .in_data_i  (write_in),
      .out_valid_o(write_out_valid),
      .out_ready_i(wr_req_ready_i && write_room_q),
      .out_data_o (write_out),
      .count_o    (write_count)
  );

  // Tags go out in sequence and come back in any order, so a write takes its tag only while the
  // tag is less than MaxWrites past the order table's oldest unanswered one, and the span fits in
  // a tag. The room is judged a clock ahead, one tag short when a write goes in that clock, so
  // that a write waiting for ready is not withdrawn.
  assign write_span = write_tag_q - oldest_tag_i;
  assign wr_req_valid_o = write_out_valid && write_room_q;
  always_comb begin
    wr_req_o = write_out;
    wr_req_o.tag = write_tag_q;
  end
  assign write_fifo_empty = !write_out_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes_q <= '0;
      write_tag_q <= '0;
      write_room_q <= 1'b0;
    end else begin
      write_room_q <= (wr_req_valid_o && wr_req_ready_i) ? (write_span < MEM_TAG_W'(MaxWrites - 1))
          : (write_span < MEM_TAG_W'(MaxWrites));
      writes_q <= writes_q + 8'(wr_req_valid_o && wr_req_ready_i) - 8'(wr_rsp_valid_i);
      if (wr_req_valid_o && wr_req_ready_i) write_tag_q <= write_tag_q + 1'b1;
    end
  end

  assign stream_push_o = accept_line && stream_line;
  assign stream_write_ready_o = !complete_any && !(accept_line && clear_line);
  assign half_out_o = half_out;
  assign half_result_o = half_result;
  assign half_stream_busy_o = half_stream_busy;
  assign idle_o = reader_idle;
  assign line_done_o = complete_any;
  assign writes_done_o = write_fifo_empty && (writes_q == '0);

  // Checks
  `DM_ASSERT_STABLE_HS(a_wr_stable, wr_req_valid_o, wr_req_ready_i, wr_req_o)
  `DM_ASSERT_NEVER(a_write_overflow, write_push && !write_in_ready)
  `DM_ASSERT_NEVER(a_wr_rsp_unexpected, wr_rsp_valid_i && writes_q == '0)
  `DM_ASSERT(a_writes_in_span, writes_q <= write_span)
  `DM_ASSERT_NEVER(a_half_lanes_shared, store_half_valid != '0 && stream_half_valid_i != '0)
  `DM_ASSERT(a_half_lanes_in_step, half_result_valid == half_out.valid)
  // Every slot number names a slot, so no range check is needed
  `DM_STATIC_ASSERT(gen_assembly_check, Assembly == (1 << AsmW) && Assembly >= 8)
  `DM_ASSERT_IMPL(a_quad_is_twin, cur_valid_q && cur_quad_q, cur_twin_q && !cur_line_q.y[1])
  `DM_ASSERT_IMPL(
      a_quad_slots_free, accept_line && take_quad,
      !asm_valid_q[lower_slot[0]] && !asm_valid_q[lower_slot[1]] && lower_slot[0] != lower_slot[1])
  // A lane resolved on the return path takes the four samples of one pixel, so its word lane is
  // a multiple of four
  for (genvar l = 0; l < LINE_LANES; l++) begin : gen_lane_checks
    `DM_ASSERT_IMPL(a_resolve_lane_pixel,
                    cur_valid_q && cur_line_q.surface == SURF_RESOLVE && !cur_line_q.half,
                    cur_word_lane_q[l][1:0] == 2'd0)
  end

endmodule
