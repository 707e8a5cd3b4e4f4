// Command processor test: random packet streams written into the ring by a software model,
// a memory with random latency and out-of-order responses, output backpressure, stops,
// disables, every command error, errors inside passes, reset in traffic, the parse rate at
// 150-cycle latency and reads held back for a long time

module tb_cmd;
  import dm_tbr_pkg::*;

  `include "cmd_model.svh"

  localparam int unsigned RandomPackets = 2500;
  localparam longint Watchdog = 3000000;
  localparam int unsigned RatePackets = 2500;

  logic clk;
  logic rst_n;

  always #5 clk = ~clk;

  // Design under test
  reg_cfg_t cfg;
  logic [RING_OFFSET_W-1:0] rptr;
  logic rd_req_valid;
  logic rd_req_ready;
  mem_rd_req_t rd_req;
  logic rd_rsp_valid;
  mem_rd_rsp_t rd_rsp;
  logic pa_valid;
  logic pa_ready;
  pa_cmd_t pa;
  logic pass_valid;
  logic pass_ready;
  pass_state_t pass;
  logic state_valid;
  logic state_ready;
  be_state_t state;
  logic cmd_error_valid;
  cmd_error_t cmd_error;
  logic cfg_error_valid;
  cfg_error_e cfg_error;
  logic pass_started;
  logic busy;

  dm_cmd u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cfg_i            (cfg),
      .rptr_o           (rptr),
      .rd_req_valid_o   (rd_req_valid),
      .rd_req_ready_i   (rd_req_ready),
      .rd_req_o         (rd_req),
      .rd_rsp_valid_i   (rd_rsp_valid),
      .rd_rsp_i         (rd_rsp),
      .pa_valid_o       (pa_valid),
      .pa_ready_i       (pa_ready),
      .pa_o             (pa),
      .pass_valid_o     (pass_valid),
      .pass_ready_i     (pass_ready),
      .pass_o           (pass),
      .state_valid_o    (state_valid),
      .state_ready_i    (state_ready),
      .state_o          (state),
      .cmd_error_valid_o(cmd_error_valid),
      .cmd_error_o      (cmd_error),
      .cfg_error_valid_o(cfg_error_valid),
      .cfg_error_o      (cfg_error),
      .pass_started_o   (pass_started),
      .busy_o           (busy)
  );

  cmd_model model;
  int errors;
  longint cycle;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, what);
  endtask

  // -------------------------------------------------------------------------------------------
  // Memory: dword store, bad lines, reads with random latency and interleaved beats
  // -------------------------------------------------------------------------------------------

  bit [31:0] memory[bit [37:0]];
  bit bad_line[bit [33:0]];

  typedef struct {
    bit [7:0] tag;
    bit [511:0] data;
    bit error;
    longint due;
    int beat;
  } read_t;

  read_t reads[$];
  int latency_min;
  int latency_max;
  int req_ready_pct;
  int bp_pct;
  int hold_pct;
  int reads_held;
  longint requests;

  function automatic bit [511:0] read_line(bit [33:0] line);
    bit [511:0] data;
    for (int k = 0; k < 16; k++) begin
      bit [37:0] dword_addr;
      dword_addr = {line, 4'(k)};
      data[32*k+:32] = memory.exists(dword_addr) ? memory[dword_addr] : 32'hDEAD_BEEF;
    end
    return data;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && rd_req_valid && rd_req_ready) begin
      read_t r;
      foreach (reads[i]) if (reads[i].tag == rd_req.tag) fail("tag reused while in flight");
      r.tag   = rd_req.tag;
      r.data  = read_line(rd_req.line);
      r.error = bad_line.exists(rd_req.line);
      r.due   = cycle + $urandom_range(latency_min, latency_max);
      r.beat  = 0;
      if (hold_pct != 0 && $urandom_range(99) < hold_pct) begin
        r.due += 8000;
        reads_held++;
      end
      reads.push_back(r);
      requests++;
    end
  end

  always @(negedge clk) begin
    int due  [$];
    int pick;
    due.delete();
    rd_rsp_valid = 0;
    rd_rsp = '0;
    rd_req_ready = ($urandom_range(99) < req_ready_pct);
    if (rst_n) begin
      foreach (reads[i]) if (reads[i].due <= cycle) due.push_back(i);
      if (due.size() != 0 && $urandom_range(99) < 90) begin
        pick = due[$urandom_range(due.size()-1)];
        rd_rsp_valid = 1;
        rd_rsp.tag = reads[pick].tag;
        rd_rsp.last = (reads[pick].beat == 1);
        rd_rsp.resp = reads[pick].error ? (($urandom_range(1) != 0) ? AXI_SLVERR : AXI_DECERR) :
            AXI_OKAY;
        rd_rsp.data = reads[pick].data[256*reads[pick].beat+:256];
        if (reads[pick].beat == 1) reads.delete(pick);
        else reads[pick].beat = 1;
      end
    end
    pa_ready = ($urandom_range(99) >= bp_pct);
    pass_ready = ($urandom_range(99) >= bp_pct);
    state_ready = ($urandom_range(99) >= bp_pct);
  end

  // -------------------------------------------------------------------------------------------
  // Software: packet generator and ring writer
  // -------------------------------------------------------------------------------------------

  bit [31:0] pending[$];
  bit [31:0] gen_offset;
  bit [31:0] write_offset;
  bit generator_in_pass;
  int packets_left;
  int write_pct;
  int publish_pct;

  // Configuration error codes of the passes in the random rounds. Their second half forces a
  // pass for every code that chance has not produced yet.
  bit [15:0] cfg_codes_made;
  bit track_codes;
  bit force_codes;

  function automatic bit [31:0] ring_next(bit [31:0] offset);
    return (offset + 4 == cfg.cmd_ring_size) ? 0 : offset + 4;
  endfunction

  function automatic bit [63:0] aligned_or_not(bit force_aligned);
    bit [63:0] value;
    value = {$urandom, $urandom};
    if (force_aligned || $urandom_range(99) < 97) value[5:0] = 0;
    return value;
  endfunction

  function automatic pass_state_t random_pass();
    pass_state_t p;
    int bx;
    int by;
    longint need;
    int r;
    int targets;
    for (int k = 0; k < PASS_DWORDS; k++) p[32*k+:32] = $urandom;
    r = $urandom_range(99);
    p.width = 13'($urandom_range(1, 4096));
    p.height = 13'($urandom_range(1, 4096));
    if (r < 50) begin
      p.width  = 13'($urandom_range(1, 640));
      p.height = 13'($urandom_range(1, 480));
    end
    p.tile_size = tile_size_e'($urandom_range(0, 2));
    p.tile_order = tile_order_e'($urandom_range(0, 2));
    p.msaa4 = ($urandom_range(3) == 0);
    targets = $urandom_range(1, 4);
    for (int t = 0; t < 4; t++) begin
      p.target[t].enable = (t < targets);
      p.target[t].format = color_format_e'($urandom_range(0, 2));
      p.target[t].load_op = load_op_e'($urandom_range(0, 2));
      p.target[t].base = 40'(aligned_or_not(0));
      p.target[t].pitch = 20'(aligned_or_not(0));
      p.target[t].ms_base = 40'(aligned_or_not(0));
    end
    p.depth.enable = $urandom_range(1);
    p.depth.load_op = load_op_e'($urandom_range(0, 2));
    p.depth.store_op = depth_store_e'($urandom_range(0, 1));
    p.depth.base = 40'(aligned_or_not(0));
    p.depth.pitch = 20'(aligned_or_not(0));
    p.depth.ms_base = 40'(aligned_or_not(0));
    p.ring_base = 40'(aligned_or_not(0));
    // Occasional single faults of each kind
    r = $urandom_range(149);
    if (r == 0) p.width = 0;
    if (r == 1) p.height = 13'($urandom_range(4097, 8191));
    if (r == 2) begin
      p.width  = 13'($urandom_range(4000, 4096));
      p.height = 13'($urandom_range(4000, 4096));
    end
    if (r == 3) for (int t = 0; t < 4; t++) p.target[t].enable = 0;
    if (r == 4) p.target[0].format = color_format_e'(2'd3);
    if (r == 5) p.tile_size = tile_size_e'(2'd3);
    if (r == 6) p.tile_order = tile_order_e'(2'd3);
    if (r == 7) p.depth.store_op = depth_store_e'(2'd2);
    if (r == 8) p.target[0].load_op = load_op_e'(2'd3);
    if (r == 9) begin
      p.target[1].enable = 0;
      p.target[2].enable = 1;
    end
    if (r == 9) begin
      p.width  = 13'd3840;
      p.height = 13'd2160;
    end
    // Bank limit exactly met and just missed
    if (r == 11) begin
      p.width  = 13'd4096;
      p.height = 13'd2048;
    end
    if (r == 12) begin
      p.width  = 13'd4096;
      p.height = 13'($urandom_range(2049, 2080));
    end
    if (r == 10) begin
      p.width  = 13'd2912;
      p.height = 13'd2880;
    end
    bx = (p.width + 31) / 32;
    by = (p.height + 31) / 32;
    need = longint'((bx * by + 7) / 8) * 64 + 192 + 64 * longint'(bx * by);
    p.ring_size = 32'(need) + 32'(64 * $urandom_range(0, 3)) -
        (($urandom_range(9) == 0) ? 32'd64 : 32'd0);
    if ($urandom_range(99) < 3) p.ring_size[5:0] = 6'($urandom);
    return p;
  endfunction

  // A valid pass given one fault that yields the code
  function automatic pass_state_t faulty_pass(cfg_error_e code);
    pass_state_t p;
    do p = random_pass(); while (cmd_model::check_pass(p) != CFG_ERR_NONE);
    case (code)
      CFG_ERR_AREA: p.width = 0;
      CFG_ERR_BIN_BANKS: begin
        p.width  = 13'd4096;
        p.height = 13'($urandom_range(2049, 2080));
      end
      CFG_ERR_TILE_BYTES: begin
        p.msaa4 = 1;
        p.tile_size = TILE_32X32;
        for (int t = 0; t < 4; t++) begin
          p.target[t].enable = 1;
          p.target[t].format = FMT_RGBA16F;
          p.target[t].base[5:0] = 0;
          p.target[t].pitch[5:0] = 0;
          p.target[t].ms_base[5:0] = 0;
        end
        p.depth.ms_base[5:0] = 0;
      end
      CFG_ERR_RING: p.ring_size[5:0] = 6'($urandom_range(1, 63));
      default: p.tile_order = tile_order_e'(2'd3);
    endcase
    return p;
  endfunction

  function automatic bit [PASS_DWORDS*32-1:0] pass_payload(pass_state_t p);
    bit [PASS_DWORDS*32-1:0] payload;
    payload = '0;
    payload[$bits(pass_state_t)-1:0] = p;
    return payload;
  endfunction

  // Append one packet to the stream and tell the model where it lands
  task automatic emit_packet(bit [7:0] opcode, int length, bit [PASS_DWORDS*32-1:0] payload,
                             int struct_bits);
    bit [31:0] dwords[$];
    bit [31:0] offsets[$];
    bit bad[$];
    cmd_header_t header;
    bit [31:0] offset;
    header.opcode   = cmd_opcode_e'(opcode);
    header.reserved = 8'($urandom);
    header.length   = 16'(length);
    dwords.push_back(header);
    for (int k = 0; k < length; k++) begin
      bit [31:0] value;
      value = $urandom;
      if (k < PASS_DWORDS && struct_bits > 0) begin
        value = payload[32*k+:32];
        if (32 * (k + 1) > struct_bits) value &= (32'hFFFF_FFFF >> (32 * (k + 1) - struct_bits));
      end
      dwords.push_back(value);
    end
    offset = gen_offset;
    foreach (dwords[k]) begin
      offsets.push_back(offset);
      bad.push_back(bad_line.exists(34'((cfg.cmd_ring_base + 40'(offset)) >> 6)));
      pending.push_back(dwords[k]);
      offset = ring_next(offset);
    end
    gen_offset = offset;
    model.packet(dwords, offsets, bad, offset);
  endtask

  task automatic random_packet();
    int r;
    bit [PASS_DWORDS*32-1:0] payload;
    pass_state_t p;
    for (int k = 0; k < PASS_DWORDS; k++) payload[32*k+:32] = $urandom;
    r = $urandom_range(99);
    if (r < 8) begin
      // A packet must fit in the ring, header included
      int length;
      length = ($urandom_range(19) == 0) ? $urandom_range(0, 300) : $urandom_range(0, 6);
      if (length > cfg.cmd_ring_size / 4 - 2) length = cfg.cmd_ring_size / 4 - 2;
      emit_packet(OP_NOP, length, payload, 0);
    end else if (!generator_in_pass) begin
      p = random_pass();
      if (force_codes) begin
        for (int code = 1; code <= 5; code++) begin
          if (!cfg_codes_made[code]) begin
            p = faulty_pass(cfg_error_e'(code));
            break;
          end
        end
      end
      if (track_codes) cfg_codes_made[cmd_model::check_pass(p)] = 1'b1;
      emit_packet(OP_PASS_BEGIN, PASS_DWORDS, pass_payload(p), $bits(pass_state_t));
      generator_in_pass = 1;
    end else if (r < 20) begin
      emit_packet(OP_DRAW_STATE, DRAW_STATE_DWORDS, payload, $bits(draw_state_t));
    end else if (r < 93) begin
      emit_packet(OP_DRAW, DRAW_DWORDS, payload, $bits(draw_cmd_t));
    end else begin
      emit_packet(OP_PASS_END, 0, payload, 0);
      generator_in_pass = 0;
    end
  endtask

  // Writes on the falling edge, behind the read pointer
  always @(negedge clk) begin
    if (rst_n) begin
      int size_dwords;
      int used;
      int room;
      int count;
      size_dwords = cfg.cmd_ring_size / 4;
      used = int'(((write_offset + cfg.cmd_ring_size - rptr) % cfg.cmd_ring_size) / 4);
      room = size_dwords - 1 - used;
      if ($urandom_range(99) < write_pct) begin
        count = $urandom_range(1, 24);
        while (count > 0 && room > 0 && pending.size() != 0) begin
          memory[38'((cfg.cmd_ring_base+40'(write_offset))>>2)] = pending.pop_front();
          write_offset = ring_next(write_offset);
          count--;
          room--;
        end
      end
      if ($urandom_range(99) < publish_pct) cfg.cmd_wptr = write_offset;
      while (packets_left > 0 && pending.size() < 64) begin
        random_packet();
        packets_left--;
      end
    end
  end

  // -------------------------------------------------------------------------------------------
  // Output checks
  // -------------------------------------------------------------------------------------------

  int tokens_checked;
  int passes_checked;
  int states_checked;
  int cfg_errors_checked;
  bit [15:0] cfg_codes_seen;
  int cmd_errors_checked;
  int drops_seen;
  int started_seen;
  int pass_ends_seen;
  fe_state_t last_draw_fe;

  always @(posedge clk) begin
    if (rst_n) begin
      if (pa_valid && pa_ready) begin
        if (model.pa.size() == 0) fail("unexpected geometry token");
        else begin
          pa_cmd_t expected;
          expected = model.pa.pop_front();
          if (pa !== expected)
            fail($sformatf(
                 "token kind %0d drop %0b fe %h, expected kind %0d drop %0b fe %h",
                 pa.kind,
                 pa.drop,
                 pa.fe,
                 expected.kind,
                 expected.drop,
                 expected.fe
                 ));
          if (pa.drop) drops_seen++;
          if (pa.kind == FE_PASS_END) pass_ends_seen++;
          if (pa.kind == FE_TRI && !pa.drop) last_draw_fe = pa.fe;
          tokens_checked++;
        end
      end
      if (pass_valid && pass_ready) begin
        if (model.pass.size() == 0) fail("unexpected pass");
        else if (pass !== model.pass.pop_front()) fail("pass state differs");
        passes_checked++;
      end
      if (state_valid && state_ready) begin
        if (model.state.size() == 0) fail("unexpected draw state");
        else if (state !== model.state.pop_front()) fail("draw state differs");
        states_checked++;
      end
      if (cfg_error_valid) begin
        if (model.cfg_errors.size() == 0) fail("unexpected configuration error");
        else begin
          cfg_error_e expected;
          expected = model.cfg_errors.pop_front();
          if (cfg_error !== expected)
            fail($sformatf("configuration error %0d, expected %0d", cfg_error, expected));
        end
        cfg_errors_checked++;
        cfg_codes_seen[cfg_error] = 1'b1;
      end
      if (cmd_error_valid) begin
        if (model.cmd_errors.size() == 0)
          fail($sformatf("unexpected command error %0d at %0x", cmd_error.code, cmd_error.offset));
        else begin
          cmd_error_t expected;
          expected = model.cmd_errors.pop_front();
          if (cmd_error !== expected)
            fail($sformatf(
                 "command error %0d at %0x, expected %0d at %0x",
                 cmd_error.code,
                 cmd_error.offset,
                 expected.code,
                 expected.offset
                 ));
        end
        cmd_errors_checked++;
      end
      if (pass_started) started_seen++;
    end
  end

  // Reads stop while disabled: at most the request already registered
  int requests_disabled;
  always @(posedge clk) begin
    if (!rst_n || cfg.enable) requests_disabled <= 0;
    else if (rd_req_valid && rd_req_ready) begin
      requests_disabled <= requests_disabled + 1;
      if (requests_disabled >= 1) fail("read issued while disabled");
    end
  end

  // -------------------------------------------------------------------------------------------
  // Phases
  // -------------------------------------------------------------------------------------------

  task automatic configure(int size_bytes);
    cfg = '0;
    cfg.cmd_ring_base = {$urandom, $urandom} & 40'hFF_FFFF_FFC0;
    cfg.cmd_ring_size = 32'(size_bytes);
    cfg.cmd_wptr = 0;
    cfg.enable = 1;
    pending.delete();
    gen_offset = 0;
    write_offset = 0;
    generator_in_pass = 0;
    bad_line.delete();
    model.reset();
  endtask

  // A new ring while idle: the pointers and the parser state carry over
  task automatic move_ring(int size_bytes);
    @(negedge clk);
    cfg.enable = 0;
    cfg.cmd_ring_base = {$urandom, $urandom} & 40'hFF_FFFF_FFC0;
    cfg.cmd_ring_size = 32'(size_bytes);
    cfg.cmd_wptr = rptr;
    gen_offset = rptr;
    write_offset = rptr;
    bad_line.delete();
    @(negedge clk);
    cfg.enable = 1;
  endtask

  task automatic do_reset(int cycles);
    @(negedge clk);
    rst_n = 0;
    reads.delete();
    pending.delete();
    packets_left = 0;
    repeat (cycles) @(negedge clk);
    rst_n = 1;
  endtask

  function automatic bit drained();
    return pending.size() == 0 && packets_left == 0 && cfg.cmd_wptr == write_offset
        && model.pa.size() == 0 && model.pass.size() == 0 && model.state.size() == 0
        && model.cfg_errors.size() == 0 && model.cmd_errors.size() == 0
        && !busy && !rd_req_valid && reads.size() == 0;
  endfunction

  task automatic check_boundary();
    bit found;
    found = 0;
    foreach (model.boundaries[i]) if (model.boundaries[i] == rptr) found = 1;
    if (!found) fail($sformatf("stopped at %0x, which is not a packet boundary", rptr));
  endtask

  task automatic run_until_drained(string phase, int limit, bit toggles);
    int waited;
    int stop_cycles;
    bit free;
    bit resumed;
    waited = 0;
    stop_cycles = 0;
    resumed = 0;
    forever begin
      // A stopped or disabled processor can be idle before packets that yield nothing, so we
      // end the phase only after a clock in which it ran with the stop clear and the ring
      // enabled. It parses a dword per clock, so it is then busy, fetching or done.
      if (drained()) begin
        if (resumed) break;
        if (cfg.stop_request) check_boundary();
        cfg.stop_request = 0;
        cfg.enable = 1;
      end
      free = !cfg.stop_request && cfg.enable;
      @(negedge clk);
      resumed = free;
      waited++;
      if (toggles) begin
        // Stop requests: held for a while, then the processor must be idle at a boundary
        if (!cfg.stop_request && $urandom_range(999) < 2) begin
          cfg.stop_request = 1;
          stop_cycles = 0;
        end else if (cfg.stop_request) begin
          stop_cycles++;
          if (stop_cycles == 800) begin
            if (busy) fail("still busy 800 cycles after a stop request");
            check_boundary();
            cfg.stop_request = 0;
          end
        end
        if (cfg.enable && $urandom_range(999) < 2) cfg.enable = 0;
        else if (!cfg.enable && $urandom_range(99) < 2) cfg.enable = 1;
      end
      if (waited > limit) begin
        fail($sformatf(
             "%s did not drain: rptr %0x wptr %0x pending %0d tokens %0d busy %0b",
             phase,
             rptr,
             cfg.cmd_wptr,
             pending.size(),
             model.pa.size(),
             busy
             ));
        break;
      end
    end
    cfg.stop_request = 0;
    cfg.enable = 1;
    if (!model.halted && rptr != model.next_packet)
      fail($sformatf("%s ended with rptr %0x, expected %0x", phase, rptr, model.next_packet));
    // Keep the boundary list short
    while (model.boundaries.size() > 64) void'(model.boundaries.pop_front());
  endtask

  // One stream that ends in a given command error
  task automatic error_case(int kind);
    bit [PASS_DWORDS*32-1:0] payload;
    pass_state_t p;
    int waited;
    do_reset(2);
    configure(($urandom_range(1) != 0) ? 256 : 4096);
    packets_left = 0;
    for (int k = 0; k < PASS_DWORDS; k++) payload[32*k+:32] = $urandom;
    p = random_pass();
    // A failed read on one line of the ring, known before any packet lands on it
    if (kind == 6) bad_line[34'((cfg.cmd_ring_base>>6)+40'($urandom_range(1, 3)))] = 1;
    repeat ($urandom_range(
        0, 6
    )) begin
      random_packet();
    end
    case (kind)
      0: emit_packet(8'h07, 2, payload, 0);
      1: emit_packet(OP_DRAW, 4, payload, $bits(draw_cmd_t));
      2: begin
        if (!generator_in_pass)
          emit_packet(OP_PASS_BEGIN, PASS_DWORDS, pass_payload(p), $bits(pass_state_t));
        emit_packet(OP_PASS_BEGIN, PASS_DWORDS, pass_payload(p), $bits(pass_state_t));
      end
      3: begin
        if (generator_in_pass) emit_packet(OP_PASS_END, 0, payload, 0);
        emit_packet(OP_DRAW, DRAW_DWORDS, payload, $bits(draw_cmd_t));
      end
      4: begin
        if (generator_in_pass) emit_packet(OP_PASS_END, 0, payload, 0);
        emit_packet(OP_PASS_END, 0, payload, 0);
      end
      5: emit_packet(OP_PASS_END, 3, payload, 0);
      7: begin
        if (generator_in_pass) emit_packet(OP_PASS_END, 0, payload, 0);
        emit_packet(OP_DRAW_STATE, DRAW_STATE_DWORDS, payload, $bits(draw_state_t));
      end
      default: begin
        for (int k = 0; k < 4000 && !model.halted; k++) random_packet();
      end
    endcase
    repeat (3) random_packet();
    waited = 0;
    while (model.cmd_errors.size() != 0 || busy || reads.size() != 0) begin
      @(negedge clk);
      if (++waited > 20000) begin
        fail($sformatf("error case %0d never reported", kind));
        break;
      end
    end
    repeat (200) @(negedge clk);
    if (!model.halted) fail($sformatf("error case %0d did not halt the model", kind));
    if (rptr != model.next_packet)
      fail($sformatf("error case %0d left rptr %0x, expected %0x", kind, rptr, model.next_packet));
    if (model.pa.size() != 0 || busy) fail($sformatf("error case %0d left work", kind));
  endtask

  // A command error of each kind after a draw inside a valid or an invalid pass. The error
  // ends a valid pass with one PASS_END token behind the draw, and an invalid pass yields none.
  task automatic error_in_pass(int kind, bit valid);
    bit [PASS_DWORDS*32-1:0] payload;
    pass_state_t p;
    int ends_before;
    int pad;
    int waited;
    do_reset(2);
    configure(4096);
    packets_left = 0;
    for (int k = 0; k < PASS_DWORDS; k++) payload[32*k+:32] = $urandom;
    do p = random_pass(); while (cmd_model::check_pass(p) != CFG_ERR_NONE);
    if (!valid) p = faulty_pass(CFG_ERR_AREA);
    ends_before = pass_ends_seen;
    emit_packet(OP_PASS_BEGIN, PASS_DWORDS, pass_payload(p), $bits(pass_state_t));
    generator_in_pass = 1;
    emit_packet(OP_DRAW_STATE, DRAW_STATE_DWORDS, payload, $bits(draw_state_t));
    emit_packet(OP_DRAW, DRAW_DWORDS, payload, $bits(draw_cmd_t));
    case (kind)
      0: emit_packet(8'hEE, 0, payload, 0);
      1: emit_packet(OP_DRAW, DRAW_DWORDS + 1, payload, $bits(draw_cmd_t));
      2: emit_packet(OP_PASS_BEGIN, PASS_DWORDS, pass_payload(p), $bits(pass_state_t));
      default: begin
        // A DRAW on a line of its own whose read fails
        pad = (16 - int'(gen_offset / 4) % 16) % 16;
        if (pad != 0) emit_packet(OP_NOP, pad - 1, payload, 0);
        bad_line[34'((cfg.cmd_ring_base+40'(gen_offset))>>6)] = 1;
        emit_packet(OP_DRAW, DRAW_DWORDS, payload, $bits(draw_cmd_t));
      end
    endcase
    emit_packet(OP_PASS_END, 0, payload, 0);
    generator_in_pass = 0;
    waited = 0;
    while (!drained()) begin
      @(negedge clk);
      if (++waited > 20000) begin
        fail($sformatf("error %0d in a pass (valid %0b) left work: tokens %0d busy %0b", kind,
                       valid, model.pa.size(), busy));
        break;
      end
    end
    if (!model.halted) fail($sformatf("error %0d in a pass did not halt the model", kind));
    if (rptr != model.next_packet)
      fail($sformatf("error %0d in a pass left rptr %0x, expected %0x", kind, rptr,
                     model.next_packet));
    if (pass_ends_seen - ends_before != int'(valid))
      fail($sformatf("error %0d in a pass (valid %0b) gave %0d PASS_END tokens", kind, valid,
                     pass_ends_seen - ends_before));
  endtask

  // A DRAW_STATE inside an invalid pass changes nothing: the draw of the next valid pass that
  // sets no state of its own carries the front-end state of the last valid pass
  task automatic invalid_pass_state();
    bit [PASS_DWORDS*32-1:0] payload;
    pass_state_t valid_pass;
    draw_state_t first_state;
    draw_state_t second_state;
    int waited;
    do_reset(2);
    configure(4096);
    packets_left = 0;
    for (int k = 0; k < PASS_DWORDS; k++) payload[32*k+:32] = $urandom;
    first_state = draw_state_t'(payload[$bits(draw_state_t)-1:0]);
    second_state = first_state;
    second_state.fe.front_face = front_face_e'(!first_state.fe.front_face);
    second_state.fe.cull_mode = cull_mode_e'(first_state.fe.cull_mode + 2'd1);
    second_state.fe.vp_x_scale = ~first_state.fe.vp_x_scale;
    second_state.be.draw_id = ~first_state.be.draw_id;
    do valid_pass = random_pass(); while (cmd_model::check_pass(valid_pass) != CFG_ERR_NONE);
    emit_packet(OP_PASS_BEGIN, PASS_DWORDS, pass_payload(valid_pass), $bits(pass_state_t));
    emit_packet(OP_DRAW_STATE, DRAW_STATE_DWORDS, (PASS_DWORDS * 32)'(first_state),
                $bits(draw_state_t));
    emit_packet(OP_DRAW, DRAW_DWORDS, payload, $bits(draw_cmd_t));
    emit_packet(OP_PASS_END, 0, payload, 0);
    emit_packet(OP_PASS_BEGIN, PASS_DWORDS, pass_payload(faulty_pass(CFG_ERR_AREA)),
                $bits(pass_state_t));
    emit_packet(OP_DRAW_STATE, DRAW_STATE_DWORDS, (PASS_DWORDS * 32)'(second_state),
                $bits(draw_state_t));
    emit_packet(OP_DRAW, DRAW_DWORDS, payload, $bits(draw_cmd_t));
    emit_packet(OP_PASS_END, 0, payload, 0);
    emit_packet(OP_PASS_BEGIN, PASS_DWORDS, pass_payload(valid_pass), $bits(pass_state_t));
    emit_packet(OP_DRAW, DRAW_DWORDS, payload, $bits(draw_cmd_t));
    emit_packet(OP_PASS_END, 0, payload, 0);
    waited = 0;
    while (!drained()) begin
      @(negedge clk);
      if (++waited > 20000) begin
        fail("the invalid pass case did not drain");
        break;
      end
    end
    if (last_draw_fe !== first_state.fe)
      fail($sformatf("a draw after an invalid pass carries front-end state %h, expected %h",
                     last_draw_fe, first_state.fe));
  endtask

  int unsigned seed;
  real rate;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    model = new();
    model.reset();
    clk   = 0;
    cycle = 0;
    rst_n = 1;
    #1 rst_n = 0;
    cfg = '0;
    latency_min = 1;
    latency_max = 300;
    req_ready_pct = 70;
    bp_pct = 30;
    hold_pct = 0;
    reads_held = 0;
    write_pct = 60;
    publish_pct = 30;
    packets_left = 0;
    repeat (3) @(negedge clk);
    rst_n = 1;

    // Random streams on rings of several sizes
    track_codes = 1;
    for (int round = 0; round < 4; round++) begin
      int sizes[4] = '{128, 320, 4096, 65536};
      force_codes = (round >= 2);
      if (round == 0) configure(sizes[round]);
      else move_ring(sizes[round]);
      packets_left = RandomPackets / 4;
      run_until_drained($sformatf("random round %0d", round), 400000, 1);
    end
    track_codes = 0;
    force_codes = 0;

    // Every command error
    for (int kind = 0; kind <= 7; kind++) error_case(kind);
    for (int kind = 0; kind <= 3; kind++) begin
      error_in_pass(kind, 1'b1);
      error_in_pass(kind, 1'b0);
    end
    invalid_pass_state();

    // Reset in traffic, then a fresh stream
    do_reset(2);
    configure(1024);
    packets_left = 400;
    repeat ($urandom_range(300, 900)) @(negedge clk);
    if (reads.size() == 0) fail("no read in flight at the reset");
    do_reset(3);
    configure(1024);
    packets_left = 400;
    run_until_drained("after reset", 200000, 0);

    // Parse rate at 150-cycle latency with no backpressure
    do_reset(2);
    write_pct = 0;
    latency_min = 150;
    latency_max = 150;
    req_ready_pct = 100;
    bp_pct = 0;
    configure(65536);
    begin
      bit [PASS_DWORDS*32-1:0] payload;
      pass_state_t p;
      longint start;
      int dwords;
      do p = random_pass(); while (cmd_model::check_pass(p) != CFG_ERR_NONE);
      cfg.enable = 0;
      emit_packet(OP_PASS_BEGIN, PASS_DWORDS, pass_payload(p), $bits(pass_state_t));
      for (int k = 0; k < RatePackets; k++) begin
        for (int d = 0; d < PASS_DWORDS; d++) payload[32*d+:32] = $urandom;
        if (k % 8 == 0) emit_packet(OP_DRAW_STATE, DRAW_STATE_DWORDS, payload, $bits(draw_state_t));
        else emit_packet(OP_DRAW, DRAW_DWORDS, payload, $bits(draw_cmd_t));
      end
      emit_packet(OP_PASS_END, 0, payload, 0);
      dwords = pending.size();
      while (pending.size() != 0) begin
        memory[38'((cfg.cmd_ring_base+40'(write_offset))>>2)] = pending.pop_front();
        write_offset = ring_next(write_offset);
      end
      @(negedge clk);
      cfg.cmd_wptr = write_offset;
      cfg.enable = 1;
      start = cycle;
      while (rptr != write_offset) begin
        @(negedge clk);
        if (cycle - start > 10 * dwords) break;
      end
      rate = real'(dwords) / real'(cycle - start);
      $display(
          "tb_cmd: parsed %0d dwords in %0d cycles at 150-cycle latency, %0.3f dwords per clock",
          dwords, cycle - start, rate);
      if (rate < 0.9) fail($sformatf("parse rate %0.3f dwords per clock is below 0.9", rate));
      run_until_drained("rate", 20000, 0);
    end

    // Now and then a read held back 8000 clocks while the others return in any order, so the
    // tags come round to the held one
    do_reset(2);
    write_pct = 60;
    latency_min = 1;
    latency_max = 300;
    req_ready_pct = 70;
    bp_pct = 30;
    hold_pct = 5;
    configure(4096);
    packets_left = 300;
    run_until_drained("held reads", 400000, 0);
    hold_pct = 0;
    if (reads_held == 0) fail("no read was held back");

    if (cfg_codes_seen[5:1] != 5'b11111)
      fail($sformatf("configuration error codes seen: %b", cfg_codes_seen[5:1]));
    if (tokens_checked < 1000 || drops_seen == 0 || cfg_errors_checked == 0 || cmd_errors_checked < 8)
      fail($sformatf(
           "too little coverage: %0d tokens, %0d drops, %0d config errors, %0d command errors",
           tokens_checked,
           drops_seen,
           cfg_errors_checked,
           cmd_errors_checked
           ));
    $display(
        "tb_cmd: %0d tokens, %0d passes, %0d states, %0d drops, %0d config errors, %0d command errors, %0d reads, %0d held",
        tokens_checked, passes_checked, states_checked, drops_seen, cfg_errors_checked,
        cmd_errors_checked, requests, reads_held);
    if (errors == 0) $display("tb_cmd PASS");
    else $display("tb_cmd FAIL");
    $finish(errors != 0);
  end

  initial begin
    wait (cycle > Watchdog);
    $display("tb_cmd: watchdog expired");
    $display("tb_cmd FAIL");
    $finish(1);
  end

endmodule
