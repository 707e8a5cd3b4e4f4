// One parity bank of the list writer's write-combining lines.
//
// Each of the 32 slots holds one open list line: its ring line and a mask of the dwords gathered
// so far in flops, the dwords in a RAM. An entry for another line, a full line or a flush evicts
// the slot, reading its RAM word in the same cycle as the new dword is written (the read returns
// the old word), and the eviction leaves one cycle later with the dword of this cycle merged in.

`include "dm_assert.svh"

module dm_lw_combine
  import dm_tbr_pkg::*;
  import dm_lw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input lw_comb_op_t          op_i,
    input logic [LW_SLOT_W-1:0] slot_next_i,
    input logic [LW_LANE_W-1:0] lane_next_i,

    output logic         out_valid_o,
    output lw_comb_out_t out_o,
    output logic         open_o
);

  localparam logic [LW_LANE_W-1:0] LinkLane = LW_LANE_W'(LW_LANES - 1);

  logic [LW_SLOTS-1:0] valid_q;
  logic [RING_LINE_W-1:0] line_q[LW_SLOTS];
  logic [LW_LANES-1:0] mask_q[LW_SLOTS];

  logic cur_valid;
  logic [RING_LINE_W-1:0] cur_line;
  logic [LW_LANES-1:0] cur_mask;
  logic [LW_LANES-1:0] lane_bit;

  // Slot and lane selects
  //
  // The slot and the lane reach every slot's flops, which a binary select behind one register
  // could not do in a clock. Each bank therefore decodes the slot and lane of its next operation
  // into registers of its own, which always equal op_i.slot and op_i.lane. The line RAM still
  // takes op_i.slot.
  logic [LW_SLOTS-1:0] slot_hot_q;
  logic [LW_LANES-1:0] lane_hot_q;

  always_ff @(posedge clk_i) begin
    slot_hot_q <= LW_SLOTS'(1) << slot_next_i;
    lane_hot_q <= LW_LANES'(1) << lane_next_i;
  end

  always_comb begin
    cur_valid = 1'b0;
    cur_line  = '0;
    cur_mask  = '0;
    for (int unsigned s = 0; s < LW_SLOTS; s++) begin
      cur_valid = cur_valid | (slot_hot_q[s] & valid_q[s]);
      cur_line  = cur_line | ({RING_LINE_W{slot_hot_q[s]}} & line_q[s]);
      cur_mask  = cur_mask | ({LW_LANES{slot_hot_q[s]}} & mask_q[s]);
    end
  end

  assign lane_bit = lane_hot_q;

  // Slot update
  logic evict;
  logic [LW_LANES-1:0] evict_mask;
  logic merge;
  logic [LW_LANE_W-1:0] merge_lane;
  logic [31:0] merge_value;
  logic link_out;
  logic new_valid;
  logic [RING_LINE_W-1:0] new_line;
  logic [LW_LANES-1:0] new_mask;
  logic ram_write;

  always_comb begin
    evict       = 1'b0;
    evict_mask  = cur_mask;
    merge       = 1'b0;
    merge_lane  = op_i.lane;
    merge_value = op_i.value;
    link_out    = 1'b0;
    new_valid   = cur_valid;
    new_line    = cur_line;
    new_mask    = cur_mask;
    ram_write   = 1'b0;

    if (op_i.valid && op_i.flush) begin
      evict     = cur_valid;
      new_valid = 1'b0;
    end else if (op_i.valid && op_i.link) begin
      // Closing a full chunk: the next-chunk dword completes the old line when it is still open
      if (cur_valid && (cur_line == op_i.link_line)) begin
        evict       = 1'b1;
        evict_mask  = cur_mask | (LW_LANES'(1) << LinkLane);
        merge       = 1'b1;
        merge_lane  = LinkLane;
        merge_value = op_i.link_value;
      end else begin
        evict    = cur_valid;
        link_out = 1'b1;
      end
      ram_write = 1'b1;
      new_valid = 1'b1;
      new_line  = op_i.line;
      new_mask  = lane_bit;
    end else if (op_i.valid) begin
      ram_write = 1'b1;
      if (cur_valid && (cur_line == op_i.line)) begin
        if (&(cur_mask | lane_bit)) begin
          evict      = 1'b1;
          evict_mask = cur_mask | lane_bit;
          merge      = 1'b1;
          new_valid  = 1'b0;
        end else begin
          new_mask = cur_mask | lane_bit;
        end
      end else begin
        evict     = cur_valid;
        new_valid = 1'b1;
        new_line  = op_i.line;
        new_mask  = lane_bit;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      for (int unsigned s = 0; s < LW_SLOTS; s++) begin
        if (op_i.valid && slot_hot_q[s]) begin
          valid_q[s] <= new_valid;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < LW_SLOTS; s++) begin
      if (op_i.valid && slot_hot_q[s]) begin
        line_q[s] <= new_line;
        mask_q[s] <= new_mask;
      end
    end
  end

  // Line data
  logic [LINE_W-1:0] rd_data;

  dm_ram_1r1w #(
      .DEPTH(LW_SLOTS),
      .WIDTH(LINE_W),
      .LANE (32)
  ) u_lines (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .wr_en_i     (ram_write),
      .wr_addr_i   (op_i.slot),
      .wr_lane_en_i(lane_bit),
      .wr_data_i   ({LW_LANES{op_i.value}}),
      .rd_en_i     (evict),
      .rd_addr_i   (op_i.slot),
      .rd_data_o   (rd_data)
  );

  // Eviction and direct next-chunk write, one cycle later
  logic evict_q;
  logic link_q;
  logic [RING_LINE_W-1:0] evict_line_q;
  logic [LW_LANES-1:0] evict_mask_q;
  logic merge_q;
  logic [LW_LANE_W-1:0] merge_lane_q;
  logic [31:0] merge_value_q;
  logic [RING_LINE_W-1:0] link_line_q;
  logic [31:0] link_value_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evict_q <= 1'b0;
      link_q  <= 1'b0;
    end else begin
      evict_q <= evict;
      link_q  <= link_out;
    end
  end

  always_ff @(posedge clk_i) begin
    evict_line_q  <= cur_line;
    evict_mask_q  <= evict_mask;
    merge_q       <= merge;
    merge_lane_q  <= merge_lane;
    merge_value_q <= merge_value;
    link_line_q   <= op_i.link_line;
    link_value_q  <= op_i.link_value;
  end

  always_comb begin
    out_o.evict      = evict_q;
    out_o.evict_line = evict_line_q;
    out_o.evict_data = rd_data;
    if (merge_q) begin
      out_o.evict_data[merge_lane_q*32+:32] = merge_value_q;
    end
    out_o.evict_mask = evict_mask_q;
    out_o.link       = link_q;
    out_o.link_line  = link_line_q;
    out_o.link_value = link_value_q;
  end

  assign out_valid_o = evict_q || link_q;
  assign open_o      = (|valid_q) || evict_q || link_q;

  // Checks
  `DM_ASSERT_KNOWN(a_op_known, op_i.valid)
  `DM_ASSERT_IMPL(a_op_fields_known, op_i.valid, !$isunknown({op_i.flush, op_i.slot}))
  `DM_ASSERT_IMPL(a_slot_hot, op_i.valid, slot_hot_q == (LW_SLOTS'(1) << op_i.slot))
  `DM_ASSERT_IMPL(a_lane_hot, op_i.valid, lane_hot_q == (LW_LANES'(1) << op_i.lane))
  `DM_ASSERT_IMPL(a_evict_has_lines, evict, cur_valid || merge)
  `DM_ASSERT_IMPL(a_link_not_line, op_i.valid && op_i.link && !op_i.flush,
                  op_i.link_line != op_i.line)
  `DM_COVER(c_link_merged, op_i.valid && op_i.link && merge)
  `DM_COVER(c_link_direct, link_out)
  `DM_COVER(c_full_line, op_i.valid && !op_i.link && !op_i.flush && merge)

endmodule
