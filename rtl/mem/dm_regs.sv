// APB4 register file: control, status, interrupts, error records and event counters.
//
// Read data and the error response are registered from the address and write data of every
// cycle in which psel is high and no transfer completes, so a transfer completes in its first
// access cycle. A write takes effect at the end of that cycle. A transfer that meets the reset
// waits with pready low and completes in the first cycle after the reset has been released.

`include "dm_assert.svh"

module dm_regs
  import dm_tbr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic [APB_ADDR_W-1:0] paddr_i,
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [APB_DATA_W-1:0] pwdata_i,
    input  logic [           3:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic [APB_DATA_W-1:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,

    output reg_cfg_t                     cfg_o,
    input  logic     [RING_OFFSET_W-1:0] cmd_rptr_i,
    input  busy_t                        busy_i,

    input logic                   cmd_error_valid_i,
    input cmd_error_t             cmd_error_i,
    input logic                   cfg_error_valid_i,
    input cfg_error_e             cfg_error_i,
    input logic                   axi_error_valid_i,
    input axi_error_t             axi_error_i,
    input logic                   ptr_error_valid_i,
    input axi_error_t             ptr_error_i,
    input logic                   tag_error_valid_i,
    input logic       [TAG_W-1:0] tag_error_i,
    input logic                   partial_i,
    input logic                   partial_irq_i,
    input logic                   ring_error_i,
    input logic                   pass_started_i,
    input logic                   pass_done_i,
    input pa_stat_t               pa_stat_i,
    input logic                   tri_binned_i,
    input logic       [      2:0] bin_hits_i,
    input logic                   tile_started_i,
    input logic                   group_issued_i,

    output logic irq_o
);

  // Register map
  localparam logic [APB_ADDR_W-1:0] AddrId = 12'h000;
  localparam logic [APB_ADDR_W-1:0] AddrVersion = 12'h004;
  localparam logic [APB_ADDR_W-1:0] AddrCtrl = 12'h008;
  localparam logic [APB_ADDR_W-1:0] AddrStatus = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] AddrRingBaseLo = 12'h010;
  localparam logic [APB_ADDR_W-1:0] AddrRingBaseHi = 12'h014;
  localparam logic [APB_ADDR_W-1:0] AddrRingSize = 12'h018;
  localparam logic [APB_ADDR_W-1:0] AddrWptr = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] AddrRptr = 12'h020;
  localparam logic [APB_ADDR_W-1:0] AddrIrqStatus = 12'h024;
  localparam logic [APB_ADDR_W-1:0] AddrIrqEnable = 12'h028;
  localparam logic [APB_ADDR_W-1:0] AddrCmdError = 12'h030;
  localparam logic [APB_ADDR_W-1:0] AddrCmdErrorOffset = 12'h034;
  localparam logic [APB_ADDR_W-1:0] AddrCfgError = 12'h038;
  localparam logic [APB_ADDR_W-1:0] AddrAxiError = 12'h040;
  localparam logic [APB_ADDR_W-1:0] AddrAxiErrorAddrLo = 12'h044;
  localparam logic [APB_ADDR_W-1:0] AddrAxiErrorAddrHi = 12'h048;
  localparam logic [APB_ADDR_W-1:0] AddrTagError = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] AddrShareBase = 12'h050;
  localparam logic [APB_ADDR_W-1:0] AddrAxiAttr = 12'h064;
  localparam logic [APB_ADDR_W-1:0] AddrCounterBase = 12'h080;

  localparam logic [APB_DATA_W-1:0] IdValue = 32'h444D_5442;
  localparam logic [APB_DATA_W-1:0] VersionValue = 32'h0001_0000;
  localparam int unsigned ShareTotalMax = SCHEDULE_SLOTS;
  localparam int unsigned ShareSumW = SHARE_W + 3;
  localparam int unsigned TagCountW = 16;
  localparam int unsigned CounterW = 32;
  localparam int unsigned IrqAxiBit = int'(IRQ_AXI_ERROR);

  localparam logic [NUM_CLIENTS-1:0][SHARE_W-1:0] ShareReset = {5'd3, 5'd2, 5'd4, 5'd3, 5'd4};

  // Registers
  logic enable_q;
  logic stop_q;
  logic [ADDR_W-1:LINE_SHIFT] ring_base_q;
  logic [RING_OFFSET_W-1:LINE_SHIFT] ring_size_q;
  logic [RING_OFFSET_W-1:2] wptr_q;
  logic [NUM_IRQ-1:0] irq_status_q;
  logic [NUM_IRQ-1:0] irq_enable_q;
  logic [NUM_CLIENTS-1:0][SHARE_W-1:0] share_q;
  logic [3:0] arcache_q;
  logic [3:0] awcache_q;
  logic [2:0] axprot_q;

  // Error records
  logic cmd_error_held_q;
  cmd_error_t cmd_error_q;
  logic cfg_error_held_q;
  cfg_error_e cfg_error_q;
  logic axi_error_held_q;
  logic axi_error_pointer_q;
  axi_error_t axi_error_q;
  logic [TAG_W-1:0] tag_error_q;
  logic [TagCountW-1:0] tag_count_q;

  logic [NUM_COUNTERS-1:0][CounterW-1:0] counter_q;

  // APB transfer
  logic ready_q;
  logic error_q;
  logic [APB_DATA_W-1:0] rdata_q;
  logic live;
  logic complete;
  logic write;

  // The reset gates pready directly. Flops released by it change one edge after the block has
  // left reset, which is too late for a transfer that waited in its access phase.
  /* verilator lint_off SYNCASYNCNET */
  assign live = rst_ni;
  /* verilator lint_on SYNCASYNCNET */

  assign pready_o  = live && ready_q && psel_i && penable_i;
  assign complete  = pready_o;
  assign write     = complete && pwrite_i && !error_q;
  assign pslverr_o = pready_o && error_q;
  assign prdata_o  = rdata_q;

  // Byte-masked write data
  logic [APB_DATA_W-1:0] byte_mask;
  for (genvar b = 0; b < 4; b++) begin : gen_byte_mask
    assign byte_mask[8*b+:8] = {8{pstrb_i[b]}};
  end

  function automatic logic [APB_DATA_W-1:0] merge(input logic [APB_DATA_W-1:0] old_value,
                                                  input logic [APB_DATA_W-1:0] new_value,
                                                  input logic [APB_DATA_W-1:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  // Current register images
  logic [APB_DATA_W-1:0] ctrl_image;
  logic [APB_DATA_W-1:0] status_image;
  logic [APB_DATA_W-1:0] base_lo_image;
  logic [APB_DATA_W-1:0] base_hi_image;
  logic [APB_DATA_W-1:0] size_image;
  logic [APB_DATA_W-1:0] wptr_image;
  logic [APB_DATA_W-1:0] axi_error_image;
  logic [APB_DATA_W-1:0] axi_attr_image;
  logic [ADDR_W-1:0] axi_error_addr;
  logic idle;

  assign idle = (busy_i == '0);
  assign ctrl_image = {30'd0, stop_q, enable_q};
  assign status_image = {
    18'd0,
    busy_i.memory,
    busy_i.shader,
    busy_i.back,
    busy_i.list_writer,
    busy_i.front,
    busy_i.cmd,
    6'd0,
    cmd_error_held_q,
    idle
  };
  assign base_lo_image = {ring_base_q[31:LINE_SHIFT], 6'd0};
  assign base_hi_image = {24'd0, ring_base_q[ADDR_W-1:32]};
  assign size_image = {ring_size_q, 6'd0};
  assign wptr_image = {wptr_q, 2'd0};
  assign axi_error_addr = axi_error_q.addr;
  assign axi_error_image = {
    axi_error_held_q, 22'd0, axi_error_pointer_q, 2'd0, axi_error_q.resp, 1'b0, axi_error_q.client
  };
  assign axi_attr_image = {21'd0, axprot_q, awcache_q, arcache_q};

  // Address decode
  logic [APB_DATA_W-1:0] rdata_d;
  logic mapped;
  logic read_only;
  logic share_hit;
  logic [2:0] share_index;
  logic counter_hit;
  logic [3:0] counter_index;

  // Shares and counters are read through spans padded to the range of their index
  localparam int unsigned ShareSpan = 1 << $bits(share_index);
  localparam int unsigned CounterSpan = 1 << $bits(counter_index);
  logic [ShareSpan-1:0][SHARE_W-1:0] share_span;
  logic [CounterSpan-1:0][CounterW-1:0] counter_span;

  assign share_span = (ShareSpan * SHARE_W)'(share_q);
  assign counter_span = (CounterSpan * CounterW)'(counter_q);

  assign share_hit = (paddr_i >= AddrShareBase)
                   && (paddr_i < AddrShareBase + APB_ADDR_W'(4 * NUM_CLIENTS))
                   && (paddr_i[1:0] == 2'd0);
  assign share_index = 3'((paddr_i - AddrShareBase) >> 2);
  assign counter_hit = (paddr_i >= AddrCounterBase)
                     && (paddr_i < AddrCounterBase + APB_ADDR_W'(4 * NUM_COUNTERS))
                     && (paddr_i[1:0] == 2'd0);
  assign counter_index = 4'((paddr_i - AddrCounterBase) >> 2);

  always_comb begin
    rdata_d   = '0;
    mapped    = 1'b1;
    read_only = 1'b0;
    if (share_hit) begin
      rdata_d = APB_DATA_W'(share_span[share_index]);
    end else if (counter_hit) begin
      rdata_d   = counter_span[counter_index];
      read_only = 1'b1;
    end else begin
      unique case (paddr_i)
        AddrId: begin
          rdata_d   = IdValue;
          read_only = 1'b1;
        end
        AddrVersion: begin
          rdata_d   = VersionValue;
          read_only = 1'b1;
        end
        AddrCtrl: rdata_d = ctrl_image;
        AddrStatus: begin
          rdata_d   = status_image;
          read_only = 1'b1;
        end
        AddrRingBaseLo: rdata_d = base_lo_image;
        AddrRingBaseHi: rdata_d = base_hi_image;
        AddrRingSize: rdata_d = size_image;
        AddrWptr: rdata_d = wptr_image;
        AddrRptr: begin
          rdata_d   = cmd_rptr_i;
          read_only = 1'b1;
        end
        AddrIrqStatus: rdata_d = APB_DATA_W'(irq_status_q);
        AddrIrqEnable: rdata_d = APB_DATA_W'(irq_enable_q);
        AddrCmdError: begin
          rdata_d   = APB_DATA_W'(cmd_error_q.code);
          read_only = 1'b1;
        end
        AddrCmdErrorOffset: begin
          rdata_d   = cmd_error_q.offset;
          read_only = 1'b1;
        end
        AddrCfgError: begin
          rdata_d   = APB_DATA_W'(cfg_error_q);
          read_only = 1'b1;
        end
        AddrAxiError: begin
          rdata_d   = axi_error_image;
          read_only = 1'b1;
        end
        AddrAxiErrorAddrLo: begin
          rdata_d   = axi_error_addr[31:0];
          read_only = 1'b1;
        end
        AddrAxiErrorAddrHi: begin
          rdata_d   = APB_DATA_W'(axi_error_addr[ADDR_W-1:32]);
          read_only = 1'b1;
        end
        AddrTagError: begin
          rdata_d   = {tag_count_q, 9'd0, tag_error_q};
          read_only = 1'b1;
        end
        AddrAxiAttr: rdata_d = axi_attr_image;
        default: mapped = 1'b0;
      endcase
    end
  end

  // Share total after a write
  logic [  SHARE_W-1:0] share_written;
  logic [ShareSumW-1:0] share_total;

  assign share_written = pstrb_i[0] ? pwdata_i[SHARE_W-1:0] : share_span[share_index];

  always_comb begin
    share_total = '0;
    for (int unsigned n = 0; n < NUM_CLIENTS; n++) begin
      if (3'(n) == share_index) begin
        share_total = share_total + ShareSumW'(share_written);
      end else begin
        share_total = share_total + ShareSumW'(share_q[n]);
      end
    end
  end

  logic error_d;
  assign error_d = !mapped
                 || (pwrite_i && read_only)
                 || (pwrite_i && share_hit && (share_total > ShareSumW'(ShareTotalMax)));

  // Transfer timing
  // ready_q resets high, so a transfer that waits through the reset completes at once
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b1;
    end else begin
      ready_q <= psel_i && !complete;
    end
  end

  // Read data and error load in reset as well, from the registers' reset values, for a transfer
  // that waits through it
  always_ff @(posedge clk_i) begin
    if (psel_i && !complete) begin
      error_q <= error_d;
      rdata_q <= pwrite_i ? '0 : (mapped ? rdata_d : '0);
    end else begin
      error_q <= 1'b0;
      rdata_q <= '0;
    end
  end

  // Writes
  logic write_ctrl;
  logic write_irq_status;
  logic [NUM_IRQ-1:0] irq_clear;

  assign write_ctrl = write && (paddr_i == AddrCtrl);
  assign write_irq_status = write && (paddr_i == AddrIrqStatus);
  assign irq_clear = write_irq_status ? (pwdata_i[NUM_IRQ-1:0] & byte_mask[NUM_IRQ-1:0]) : '0;

  // Merged words keep only the bits that the register holds
  /* verilator lint_off UNUSEDSIGNAL */
  logic [APB_DATA_W-1:0] ctrl_new;
  logic [APB_DATA_W-1:0] base_lo_new;
  logic [APB_DATA_W-1:0] base_hi_new;
  logic [APB_DATA_W-1:0] size_new;
  logic [APB_DATA_W-1:0] wptr_new;
  logic [APB_DATA_W-1:0] irq_enable_new;
  logic [APB_DATA_W-1:0] axi_attr_new;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ctrl_new = merge(ctrl_image, pwdata_i, byte_mask);
  assign base_lo_new = merge(base_lo_image, pwdata_i, byte_mask);
  assign base_hi_new = merge(base_hi_image, pwdata_i, byte_mask);
  assign size_new = merge(size_image, pwdata_i, byte_mask);
  assign wptr_new = merge(wptr_image, pwdata_i, byte_mask);
  assign irq_enable_new = merge(APB_DATA_W'(irq_enable_q), pwdata_i, byte_mask);
  assign axi_attr_new = merge(axi_attr_image, pwdata_i, byte_mask);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q     <= 1'b0;
      stop_q       <= 1'b0;
      ring_base_q  <= '0;
      ring_size_q  <= '0;
      wptr_q       <= '0;
      irq_enable_q <= '0;
      share_q      <= ShareReset;
      arcache_q    <= '0;
      awcache_q    <= '0;
      axprot_q     <= '0;
    end else begin
      if (write_ctrl) begin
        enable_q <= ctrl_new[0];
        stop_q   <= ctrl_new[1];
      end
      if (write && (paddr_i == AddrRingBaseLo)) begin
        ring_base_q[31:LINE_SHIFT] <= base_lo_new[31:LINE_SHIFT];
      end
      if (write && (paddr_i == AddrRingBaseHi)) begin
        ring_base_q[ADDR_W-1:32] <= base_hi_new[ADDR_W-33:0];
      end
      if (write && (paddr_i == AddrRingSize)) begin
        ring_size_q <= size_new[RING_OFFSET_W-1:LINE_SHIFT];
      end
      if (write && (paddr_i == AddrWptr)) begin
        wptr_q <= wptr_new[RING_OFFSET_W-1:2];
      end
      if (write && (paddr_i == AddrIrqEnable)) begin
        irq_enable_q <= irq_enable_new[NUM_IRQ-1:0];
      end
      if (write && share_hit) begin
        share_q[share_index] <= share_written;
      end
      if (write && (paddr_i == AddrAxiAttr)) begin
        arcache_q <= axi_attr_new[3:0];
        awcache_q <= axi_attr_new[7:4];
        axprot_q  <= axi_attr_new[10:8];
      end
    end
  end

  // Interrupt causes
  logic [NUM_IRQ-1:0] irq_set;

  // Bit n is cause n of irq_cause_e
  assign irq_set = {
    ring_error_i,
    pass_done_i,
    tag_error_valid_i,
    partial_irq_i,
    axi_error_valid_i || ptr_error_valid_i,
    cfg_error_valid_i,
    cmd_error_valid_i
  };

  `DM_STATIC_ASSERT(
      gen_irq_order_check,
      IRQ_CMD_ERROR == 0 && IRQ_CONFIG_ERROR == 1 && IRQ_AXI_ERROR == 2 && IRQ_PARTIAL == 3 && IRQ_TAG_ERROR == 4 && IRQ_PASS_DONE == 5 && IRQ_RING_ERROR == 6 && NUM_IRQ == 7)

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
    end
  end

  assign irq_o = |(irq_status_q & irq_enable_q);

  // Error records
  logic axi_record_free;
  assign axi_record_free = !axi_error_held_q || irq_clear[IrqAxiBit];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_error_held_q    <= 1'b0;
      cmd_error_q         <= '0;
      cfg_error_held_q    <= 1'b0;
      cfg_error_q         <= CFG_ERR_NONE;
      axi_error_held_q    <= 1'b0;
      axi_error_pointer_q <= 1'b0;
      axi_error_q         <= '0;
      tag_error_q         <= '0;
      tag_count_q         <= '0;
    end else begin
      if (cmd_error_valid_i && !cmd_error_held_q) begin
        cmd_error_held_q <= 1'b1;
        cmd_error_q      <= cmd_error_i;
      end
      if (cfg_error_valid_i && !cfg_error_held_q) begin
        cfg_error_held_q <= 1'b1;
        cfg_error_q      <= cfg_error_i;
      end
      if (axi_record_free) begin
        axi_error_held_q    <= axi_error_valid_i || ptr_error_valid_i;
        axi_error_pointer_q <= !axi_error_valid_i && ptr_error_valid_i;
        if (axi_error_valid_i) begin
          axi_error_q <= axi_error_i;
        end else if (ptr_error_valid_i) begin
          axi_error_q <= ptr_error_i;
        end else begin
          axi_error_q <= '0;
        end
      end
      if (tag_error_valid_i) begin
        if (tag_count_q == '0) begin
          tag_error_q <= tag_error_i;
        end
        if (tag_count_q != '1) begin
          tag_count_q <= tag_count_q + 1'b1;
        end
      end
    end
  end

  // Event counters
  logic [NUM_COUNTERS-1:0][2:0] counter_step;

  always_comb begin
    counter_step = '0;
    counter_step[CNT_TRI_IN] = 3'(pa_stat_i.tri_in);
    counter_step[CNT_TRI_NAN] = 3'(pa_stat_i.nan);
    counter_step[CNT_TRI_FRUSTUM] = 3'(pa_stat_i.frustum);
    counter_step[CNT_TRI_CULLED] = 3'(pa_stat_i.culled);
    counter_step[CNT_TRI_ZERO_AREA] = 3'(pa_stat_i.zero_area);
    counter_step[CNT_TRI_HOMOG] = 3'(pa_stat_i.homogeneous);
    counter_step[CNT_TRI_BINNED] = 3'(tri_binned_i);
    counter_step[CNT_BIN_HITS] = bin_hits_i;
    counter_step[CNT_PARTIAL] = 3'(partial_i);
    counter_step[CNT_TILES] = 3'(tile_started_i);
    counter_step[CNT_GROUPS] = 3'(group_issued_i);
    counter_step[CNT_PASSES] = 3'(pass_started_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counter_q <= '0;
    end else begin
      for (int unsigned n = 0; n < NUM_COUNTERS; n++) begin
        counter_q[n] <= counter_q[n] + CounterW'(counter_step[n]);
      end
    end
  end

  // Configuration out
  assign cfg_o.enable        = enable_q;
  assign cfg_o.stop_request  = stop_q;
  assign cfg_o.cmd_ring_base = {ring_base_q, 6'd0};
  assign cfg_o.cmd_ring_size = {ring_size_q, 6'd0};
  assign cfg_o.cmd_wptr      = {wptr_q, 2'd0};
  assign cfg_o.share         = share_q;
  assign cfg_o.arcache       = arcache_q;
  assign cfg_o.awcache       = awcache_q;
  assign cfg_o.axprot        = axprot_q;

  // pprot carries no meaning for this slave
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_pprot;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_pprot = ^pprot_i;

  // Checks
  `DM_ASSERT_KNOWN(a_apb_ctrl_known, {psel_i, penable_i})
  `DM_ASSERT_IMPL(a_share_index_range, psel_i && share_hit, share_index < 3'(NUM_CLIENTS))
  `DM_ASSERT_IMPL(a_counter_index_range, psel_i && counter_hit,
                  counter_index < 4'(NUM_COUNTERS))
  `DM_ASSERT_IMPL(a_enable_after_setup, psel_i && penable_i, $past(psel_i))
  `DM_ASSERT_IMPL(a_ready_in_access, psel_i && penable_i, pready_o)
  `DM_ASSERT(
      a_share_total,
      ({3'd0, share_q[0]} + {3'd0, share_q[1]} + {3'd0, share_q[2]} + {3'd0, share_q[3]} + {3'd0, share_q[4]}) <= ShareSumW'(ShareTotalMax))
  `DM_COVER(c_slverr, complete && error_q)
  `DM_COVER(c_w1c_with_set, |(irq_clear & irq_set))

endmodule
