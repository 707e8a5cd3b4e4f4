// Register file test: random APB traffic and status events against a model of the register map

module tb_regs;
  import dm_tbr_pkg::*;

  localparam int unsigned Transfers = 6000;
  localparam int unsigned Watchdog = 200000;

  logic clk;
  logic rst_n;
  logic rst_sync;

  always #5 clk = ~clk;

  // Design under test behind the block's reset synchronizer
  logic [APB_ADDR_W-1:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_DATA_W-1:0] pwdata;
  logic [3:0] pstrb;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  reg_cfg_t cfg;
  logic [RING_OFFSET_W-1:0] cmd_rptr;
  busy_t busy;
  logic cmd_error_valid;
  cmd_error_t cmd_error;
  logic cfg_error_valid;
  cfg_error_e cfg_error;
  logic axi_error_valid;
  axi_error_t axi_error;
  logic ptr_error_valid;
  axi_error_t ptr_error;
  logic tag_error_valid;
  logic [TAG_W-1:0] tag_error;
  logic partial;
  logic partial_irq;
  logic ring_error;
  logic pass_started;
  logic pass_done;
  pa_stat_t pa_stat;
  logic tri_binned;
  logic [2:0] bin_hits;
  logic tile_started;
  logic group_issued;
  logic irq;

  dm_rst_sync u_rst_sync (
      .clk_i (clk),
      .rst_ni(rst_n),
      .rst_no(rst_sync)
  );

  dm_regs u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_sync),
      .paddr_i          (paddr),
      .psel_i           (psel),
      .penable_i        (penable),
      .pwrite_i         (pwrite),
      .pwdata_i         (pwdata),
      .pstrb_i          (pstrb),
      .pprot_i          (3'd0),
      .prdata_o         (prdata),
      .pready_o         (pready),
      .pslverr_o        (pslverr),
      .cfg_o            (cfg),
      .cmd_rptr_i       (cmd_rptr),
      .busy_i           (busy),
      .cmd_error_valid_i(cmd_error_valid),
      .cmd_error_i      (cmd_error),
      .cfg_error_valid_i(cfg_error_valid),
      .cfg_error_i      (cfg_error),
      .axi_error_valid_i(axi_error_valid),
      .axi_error_i      (axi_error),
      .ptr_error_valid_i(ptr_error_valid),
      .ptr_error_i      (ptr_error),
      .tag_error_valid_i(tag_error_valid),
      .tag_error_i      (tag_error),
      .partial_i        (partial),
      .partial_irq_i    (partial_irq),
      .ring_error_i     (ring_error),
      .pass_started_i   (pass_started),
      .pass_done_i      (pass_done),
      .pa_stat_i        (pa_stat),
      .tri_binned_i     (tri_binned),
      .bin_hits_i       (bin_hits),
      .tile_started_i   (tile_started),
      .group_issued_i   (group_issued),
      .irq_o            (irq)
  );

  // Reference model of the register map
  class regs_model;
    bit enable;
    bit stop;
    bit [39:0] base;
    bit [31:0] size;
    bit [31:0] wptr;
    bit [6:0] irq_status;
    bit [6:0] irq_enable;
    bit [4:0] share[5];
    bit [10:0] attr;
    bit cmd_held;
    bit [3:0] cmd_code;
    bit [31:0] cmd_offset;
    bit cfg_held;
    bit [3:0] cfg_code;
    bit axi_held;
    bit axi_pointer;
    bit [2:0] axi_client;
    bit [1:0] axi_resp;
    bit [39:0] axi_addr;
    bit [6:0] tag_first;
    bit [15:0] tag_count;
    bit [31:0] counter[12];

    function void reset();
      enable = 0;
      stop = 0;
      base = 0;
      size = 0;
      wptr = 0;
      irq_status = 0;
      irq_enable = 0;
      share = '{4, 3, 4, 2, 3};
      attr = 0;
      cmd_held = 0;
      cmd_code = 0;
      cmd_offset = 0;
      cfg_held = 0;
      cfg_code = 0;
      axi_held = 0;
      axi_pointer = 0;
      axi_client = 0;
      axi_resp = 0;
      axi_addr = 0;
      tag_first = 0;
      tag_count = 0;
      foreach (counter[i]) counter[i] = 0;
    endfunction

    function bit mapped(bit [11:0] addr);
      if (addr[1:0] != 0) return 0;
      if (addr <= 12'h020) return 1;
      if (addr inside {12'h024, 12'h028, 12'h030, 12'h034, 12'h038}) return 1;
      if (addr inside {12'h040, 12'h044, 12'h048, 12'h04C}) return 1;
      if (addr >= 12'h050 && addr <= 12'h064) return 1;
      if (addr >= 12'h080 && addr < 12'h0B0) return 1;
      return 0;
    endfunction

    function bit read_only(bit [11:0] addr);
      if (addr inside {12'h000, 12'h004, 12'h00C, 12'h020}) return 1;
      if (addr inside {12'h030, 12'h034, 12'h038, 12'h040, 12'h044, 12'h048, 12'h04C}) return 1;
      if (addr >= 12'h080) return 1;
      return 0;
    endfunction

    // STATUS from the register table: BUSY_CMD in bit 8 up to BUSY_MEMORY in bit 13
    function bit [31:0] status(busy_t b);
      bit [31:0] v;
      v = '0;
      v[0] = (b == '0);
      v[1] = cmd_held;
      v[8] = b.cmd;
      v[9] = b.front;
      v[10] = b.list_writer;
      v[11] = b.back;
      v[12] = b.shader;
      v[13] = b.memory;
      return v;
    endfunction

    function bit [31:0] read(bit [11:0] addr, busy_t busy_bits, bit [31:0] rptr);
      // An unmapped or unaligned address reads zero
      if (!mapped(addr)) return 0;
      case (addr)
        12'h000: return 32'h444D5442;
        12'h004: return 32'h00010000;
        12'h008: return {30'd0, stop, enable};
        12'h00C: return status(busy_bits);
        12'h010: return {base[31:6], 6'd0};
        12'h014: return {24'd0, base[39:32]};
        12'h018: return {size[31:6], 6'd0};
        12'h01C: return {wptr[31:2], 2'd0};
        12'h020: return rptr;
        12'h024: return {25'd0, irq_status};
        12'h028: return {25'd0, irq_enable};
        12'h030: return {28'd0, cmd_code};
        12'h034: return cmd_offset;
        12'h038: return {28'd0, cfg_code};
        12'h040: return {axi_held, 22'd0, axi_pointer, 2'd0, axi_resp, 1'b0, axi_client};
        12'h044: return axi_addr[31:0];
        12'h048: return {24'd0, axi_addr[39:32]};
        12'h04C: return {tag_count, 9'd0, tag_first};
        12'h064: return {21'd0, attr};
        default: begin
          if (addr >= 12'h050 && addr <= 12'h060) return {27'd0, share[(addr-12'h050)>>2]};
          if (addr >= 12'h080 && addr < 12'h0B0) return counter[(addr-12'h080)>>2];
          return 0;
        end
      endcase
    endfunction

    function bit [31:0] merge(bit [31:0] old_value, bit [31:0] data, bit [3:0] strb);
      bit [31:0] result;
      for (int b = 0; b < 4; b++) begin
        result[8*b+:8] = strb[b] ? data[8*b+:8] : old_value[8*b+:8];
      end
      return result;
    endfunction

    function bit error(bit [11:0] addr, bit write, bit [31:0] data, bit [3:0] strb);
      int total;
      if (!mapped(addr)) return 1;
      if (write && read_only(addr)) return 1;
      if (write && addr >= 12'h050 && addr <= 12'h060) begin
        total = 0;
        for (int n = 0; n < 5; n++) begin
          if (n == (addr - 12'h050) >> 2) total += strb[0] ? data[4:0] : share[n];
          else total += share[n];
        end
        if (total > 16) return 1;
      end
      return 0;
    endfunction

    // A write that was accepted; returns the interrupt bits that it clears
    function bit [6:0] write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
      bit [31:0] value;
      value = merge(read(addr, 0, 0), data, strb);
      case (addr)
        12'h008: begin
          enable = value[0];
          stop   = value[1];
        end
        12'h010: base[31:6] = value[31:6];
        12'h014: base[39:32] = value[7:0];
        12'h018: size[31:6] = value[31:6];
        12'h01C: wptr[31:2] = value[31:2];
        12'h024: return data[6:0] & {7{strb[0]}};
        12'h028: irq_enable = value[6:0];
        12'h064: attr = value[10:0];
        default: if (addr >= 12'h050 && addr <= 12'h060) share[(addr-12'h050)>>2] = value[4:0];
      endcase
      return 0;
    endfunction
  endclass

  regs_model model;

  // Event stimulus, driven on the falling edge
  int unsigned seed;
  int event_rate;

  bit quiet;

  task automatic drive_events();
    int r;
    r = $urandom_range(99);
    if (quiet) begin
      {cmd_error_valid, cfg_error_valid, axi_error_valid, ptr_error_valid, tag_error_valid} = 0;
      {partial, partial_irq, ring_error, pass_started, pass_done, tri_binned, tile_started} = 0;
      group_issued = 0;
      pa_stat = 0;
      bin_hits = 0;
      busy = 0;
      cmd_rptr = 0;
      return;
    end
    cmd_error_valid = ($urandom_range(999) < 3);
    cmd_error.code = cmd_error_e'($urandom_range(1, 4));
    cmd_error.offset = $urandom;
    cfg_error_valid = ($urandom_range(999) < 5);
    cfg_error = cfg_error_e'($urandom_range(1, 5));
    axi_error_valid = ($urandom_range(999) < 5);
    axi_error.client = client_e'($urandom_range(0, 4));
    axi_error.resp = axi_resp_e'($urandom_range(2, 3));
    axi_error.addr = {$urandom, $urandom};
    ptr_error_valid = ($urandom_range(999) < 5);
    ptr_error.client = CLIENT_FETCH;
    ptr_error.resp = AXI_SLVERR;
    ptr_error.addr = {$urandom, $urandom};
    tag_error_valid = ($urandom_range(999) < 5);
    tag_error = 7'($urandom);
    partial = (r < event_rate);
    partial_irq = partial && $urandom_range(1);
    ring_error = ($urandom_range(999) < 2);
    pass_started = ($urandom_range(99) < event_rate);
    pass_done = ($urandom_range(99) < event_rate);
    pa_stat = 6'($urandom) & {6{$urandom_range(99) < 50}};
    tri_binned = $urandom_range(1);
    bin_hits = 3'($urandom_range(0, 4));
    tile_started = $urandom_range(1);
    group_issued = $urandom_range(1);
    busy = 6'($urandom) & {6{$urandom_range(1)}};
    cmd_rptr = $urandom & 32'hFFFF_FFFC;
  endtask

  // Model update for one rising edge with the inputs the design saw
  bit [6:0] clear_now;
  bit write_now;

  function automatic void model_events(bit [6:0] clear);
    bit [6:0] set;
    bit [5:0] steps[12];
    set = {
      ring_error,
      pass_done,
      tag_error_valid,
      partial_irq,
      axi_error_valid || ptr_error_valid,
      cfg_error_valid,
      cmd_error_valid
    };
    model.irq_status = (model.irq_status & ~clear) | set;
    if (cmd_error_valid && !model.cmd_held) begin
      model.cmd_held   = 1;
      model.cmd_code   = cmd_error.code;
      model.cmd_offset = cmd_error.offset;
    end
    if (cfg_error_valid && !model.cfg_held) begin
      model.cfg_held = 1;
      model.cfg_code = cfg_error;
    end
    if (!model.axi_held || clear[2]) begin
      model.axi_held = axi_error_valid || ptr_error_valid;
      model.axi_pointer = !axi_error_valid && ptr_error_valid;
      if (axi_error_valid) begin
        model.axi_client = axi_error.client;
        model.axi_resp   = axi_error.resp;
        model.axi_addr   = axi_error.addr;
      end else if (ptr_error_valid) begin
        model.axi_client = ptr_error.client;
        model.axi_resp   = ptr_error.resp;
        model.axi_addr   = ptr_error.addr;
      end else begin
        model.axi_client = 0;
        model.axi_resp   = 0;
        model.axi_addr   = 0;
      end
    end
    if (tag_error_valid) begin
      if (model.tag_count == 0) model.tag_first = tag_error;
      if (model.tag_count != 16'hFFFF) model.tag_count++;
    end
    steps = '{
        pa_stat.tri_in,
        pa_stat.nan,
        pa_stat.frustum,
        pa_stat.culled,
        pa_stat.zero_area,
        pa_stat.homogeneous,
        tri_binned,
        bin_hits,
        partial,
        tile_started,
        group_issued,
        pass_started
    };
    foreach (model.counter[i]) model.counter[i] += steps[i];
  endfunction

  // Checks
  int errors;
  int checks;
  int completed;
  int slverr_seen;
  int irq_seen;
  bit [31:0] expect_data;
  bit expect_error;
  bit expect_valid;
  int wait_cycles;
  bit [11:0] seen_read[$];

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR at %0t: %s", $time, what);
  endtask

  int out_of_reset;

  always @(posedge clk) begin
    out_of_reset <= rst_sync ? out_of_reset + 1 : 0;
  end

  always @(posedge clk) begin
    if (rst_sync) begin
      // Outputs against the model before this edge
      checks++;
      if (irq !== |(model.irq_status & model.irq_enable)) fail("irq_o");
      if (cfg.enable !== model.enable || cfg.stop_request !== model.stop) fail("cfg ctrl");
      if (cfg.cmd_ring_base !== {model.base[39:6], 6'd0}) fail("cfg base");
      if (cfg.cmd_ring_size !== {model.size[31:6], 6'd0}) fail("cfg size");
      if (cfg.cmd_wptr !== {model.wptr[31:2], 2'd0}) fail("cfg wptr");
      for (int n = 0; n < 5; n++) if (cfg.share[n] !== model.share[n]) fail("cfg share");
      if ({cfg.axprot, cfg.awcache, cfg.arcache} !== model.attr) fail("cfg attr");
      if (irq) irq_seen++;

      clear_now = 0;
      // Every access cycle out of reset completes, also for a transfer that waited in reset
      if (psel && penable && !pready) fail($sformatf("access to %03x without pready", paddr));

      // Completing transfer
      if (psel && penable && pready) begin
        completed++;
        if (!expect_valid) fail("transfer completed without a decoded setup");
        if (pslverr !== expect_error)
          fail($sformatf("pslverr %0b at %03x, expected %0b", pslverr, paddr, expect_error));
        if (pslverr) slverr_seen++;
        if (!pwrite && prdata !== expect_data)
          fail($sformatf("read %03x gave %08x, expected %08x", paddr, prdata, expect_data));
        if (pwrite && !expect_error) clear_now = model.write(paddr, pwdata, pstrb);
        expect_valid = 0;
      end else if (psel) begin
        expect_data  = model.read(paddr, busy, cmd_rptr);
        expect_error = model.error(paddr, pwrite, pwdata, pstrb);
        expect_valid = 1;
      end
      model_events(clear_now);
    end else begin
      // Random initial state can hide the first reset edge from the flops, so the first clock
      // edge is the earliest point where the level is guaranteed to have acted
      if (pready && $time > 10) fail("pready high in reset");
      // A transfer waiting here reads the reset values once the reset is released
      expect_valid = 0;
      if (psel) begin
        expect_data  = model.read(paddr, busy, cmd_rptr);
        expect_error = model.error(paddr, pwrite, pwdata, pstrb);
        expect_valid = 1;
      end
    end
  end

  // APB master
  task automatic apb(bit [11:0] addr, bit write, bit [31:0] data, bit [3:0] strb);
    @(negedge clk);
    paddr = addr;
    pwrite = write;
    pwdata = data;
    pstrb = write ? strb : 4'd0;
    psel = 1;
    penable = 0;
    drive_events();
    @(negedge clk);
    penable = 1;
    drive_events();
    wait_cycles = 0;
    // A transfer out of reset completes in its first access cycle
    forever begin
      @(posedge clk);
      if (pready) break;
      if (out_of_reset >= 3 && wait_cycles == 0) fail("pready late out of reset");
      wait_cycles++;
      @(negedge clk);
      drive_events();
      if (wait_cycles > 10 && rst_n) fail("transfer never completed");
      if (wait_cycles > 50) break;
    end
    @(negedge clk);
    psel = 0;
    penable = 0;
    drive_events();
  endtask

  function automatic bit [11:0] random_addr();
    int r;
    r = $urandom_range(99);
    if (r < 8) return 12'($urandom) & 12'hFFC;
    if (r < 10) return 12'($urandom);
    if (r < 30) return 12'h050 + 12'(4 * $urandom_range(0, 4));
    if (r < 45) return 12'h080 + 12'(4 * $urandom_range(0, 11));
    if (r < 55) return 12'h024;
    return 12'(4 * $urandom_range(0, 25));
  endfunction

  initial begin
    int count;
    bit [11:0] addr;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    model = new();
    model.reset();
    clk   = 0;
    // A falling reset edge at the start, so the asynchronous reset acts before the first clock
    rst_n = 1;
    #1 rst_n = 0;
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = 0;
    pwdata = 0;
    pstrb = 0;
    event_rate = 10;
    quiet = 1;
    drive_events();
    repeat (3) @(negedge clk);
    rst_n = 1;

    // Reset values of every register
    repeat (3) @(negedge clk);
    for (int a = 0; a < 12'h0C0; a += 4) apb(12'(a), 0, 0, 0);
    quiet = 0;

    // Every writable register and the read-only ones, full and partial strobes
    for (int a = 0; a < 12'h0C0; a += 4) begin
      apb(12'(a), 1, $urandom, 4'hF);
      apb(12'(a), 0, 0, 0);
      apb(12'(a), 1, $urandom, 4'($urandom));
      apb(12'(a), 0, 0, 0);
    end

    // Random traffic with resets in the middle
    for (count = 0; count < Transfers; count++) begin
      addr = random_addr();
      if ($urandom_range(1))
        apb(addr, 1, ($urandom_range(3) == 0) ? 32'hFFFF_FFFF : $urandom, ($urandom_range(3
            ) == 0) ? 4'($urandom) : 4'hF);
      else apb(addr, 0, 0, 0);
      if (count % 1500 == 700) begin
        // Reset while a transfer waits in its access phase, then one in the first cycle after
        @(negedge clk);
        paddr = 12'h050;
        pwrite = 0;
        psel = 1;
        penable = 0;
        @(negedge clk);
        penable = 1;
        rst_n   = 0;
        model.reset();
        repeat (3) @(negedge clk);
        if (pready) fail("pready in reset");
        psel = 0;
        penable = 0;
        rst_n = 1;
        apb(12'h000, 0, 0, 0);
        apb(12'h050, 0, 0, 0);
      end
      if (count % 1500 == 1200) begin
        // An access whose setup phase is one of the two cycles after rst_ni rises, so that it
        // waits in reset, or the first cycle out of reset
        int lead;
        lead = $urandom_range(2);
        @(negedge clk);
        rst_n = 0;
        model.reset();
        repeat (2) @(negedge clk);
        rst_n = 1;
        repeat (lead) @(negedge clk);
        paddr = ($urandom_range(1) != 0) ? 12'h054 : 12'h028;
        pwrite = $urandom_range(1);
        pwdata = $urandom;
        pstrb = pwrite ? 4'hF : 4'd0;
        psel = 1;
        penable = 0;
        @(negedge clk);
        penable = 1;
        wait_cycles = 0;
        forever begin
          @(posedge clk);
          if (pready) break;
          @(negedge clk);
          wait_cycles++;
          if (wait_cycles > 10) begin
            fail("access after reset never completed");
            break;
          end
        end
        // Only a setup phase in the first cycle leaves an access cycle in reset
        if (wait_cycles != ((lead == 0) ? 1 : 0))
          fail($sformatf("access %0d cycles after rst_ni rose waited %0d cycles", lead, wait_cycles));
        @(negedge clk);
        psel = 0;
        penable = 0;
      end
    end

    repeat (5) @(negedge clk);
    if (slverr_seen == 0) fail("no pslverr case was reached");
    if (irq_seen == 0) fail("irq_o never rose");
    $display("tb_regs: %0d transfers, %0d with pslverr, %0d checks, %0d errors", completed,
             slverr_seen, checks, errors);
    if (errors == 0) $display("tb_regs PASS");
    else $display("tb_regs FAIL");
    $finish(errors != 0);
  end

  initial begin
    repeat (Watchdog * 10) @(posedge clk);
    $display("tb_regs: watchdog expired");
    $display("tb_regs FAIL");
    $finish(1);
  end

endmodule
