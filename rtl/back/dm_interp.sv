// Barycentric interpolator: FP32 perspective-correct barycentrics and depth for the 16 pixels
// of a group, one group per clock.
//
// Edge values are rounded to FP32 and go through the shared FP32 units (scale, two additions,
// reciprocal, two products); depth is evaluated exactly in fixed point beside them. The group
// itself, the depth results and the weights that wait for the reciprocal park in small RAMs,
// addressed by a slot number that rides down the pipeline. The whole pipeline advances while
// the output skid buffer has room.

`include "dm_assert.svh"

module dm_interp
  import dm_tbr_pkg::*;
#(
    // Pixels that get their own arithmetic. A layout of the unit alone may set fewer, so that it
    // fits the flow with every stage kept; the pixels above read zero.
    parameter int unsigned Pixels = PIXELS_PER_GROUP
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic   in_valid_i,
    output logic   in_ready_o,
    input  group_t in_i,

    output logic                               out_valid_o,
    input  logic                               out_ready_i,
    output group_t                             out_o,
    output pixel_attr_t [PIXELS_PER_GROUP-1:0] attr_o,

    output logic busy_o
);

  // Latencies of the shared FP32 units; each instance checks its own against these
  localparam int unsigned MulLatency = 5;
  localparam int unsigned AddLatency = 6;
  localparam int unsigned RecipLatency = 11;

  // Stage at which each result is registered, counted from the input
  localparam int unsigned EdgeStage = 6;
  localparam int unsigned DepthStage = 11;
  localparam int unsigned WeightStage = EdgeStage + MulLatency;
  localparam int unsigned PartialStage = WeightStage + AddLatency;
  localparam int unsigned SumStage = PartialStage + AddLatency;
  localparam int unsigned RecipStage = SumStage + RecipLatency;
  localparam int unsigned OutStage = RecipStage + MulLatency;

  localparam int unsigned Slots = 64;
  localparam int unsigned SlotW = $clog2(Slots);

  typedef logic [FP32_W-1:0] fp_t;

  logic en;
  logic skid_ready;
  logic accept;

  assign en = skid_ready;
  assign in_ready_o = en;
  assign accept = in_valid_i && en;

  // Valid bits and slots down the pipeline
  logic [OutStage:1] valid_q;
  logic [SlotW-1:0] slot_q[OutStage+1];
  logic [SlotW-1:0] wr_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      wr_slot_q <= '0;
    end else if (en) begin
      valid_q   <= {valid_q[OutStage-1:1], in_valid_i};
      wr_slot_q <= wr_slot_q + SlotW'(in_valid_i);
    end
  end

  always_comb begin
    slot_q[0] = wr_slot_q;
  end

  for (genvar s = 1; s <= OutStage; s++) begin : gen_slot
    always_ff @(posedge clk_i) begin
      if (en) begin
        slot_q[s] <= slot_q[s-1];
      end
    end
  end

  // Group store
  group_t group_rd;

  dm_ram_1r1w #(
      .DEPTH(Slots),
      .WIDTH($bits(group_t))
  ) u_group_ram (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .wr_en_i     (accept),
      .wr_addr_i   (wr_slot_q),
      .wr_lane_en_i(1'b1),
      .wr_data_i   (in_i),
      .rd_en_i     (en && valid_q[OutStage-1]),
      .rd_addr_i   (slot_q[OutStage-1]),
      .rd_data_o   (group_rd)
  );

  // Depth
  logic [PIXELS_PER_GROUP-1:0][FP32_W-1:0] depth;
  logic [Pixels-1:0][FP32_W-1:0] depth_rd;

  dm_interp_depth u_depth (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (en),
      .valid_i(in_valid_i),
      .group_i(in_i),
      .depth_o(depth)
  );

  dm_ram_1r1w #(
      .DEPTH(Slots),
      .WIDTH(Pixels * FP32_W)
  ) u_depth_ram (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .wr_en_i     (en && valid_q[DepthStage]),
      .wr_addr_i   (slot_q[DepthStage]),
      .wr_lane_en_i(1'b1),
      .wr_data_i   (depth[Pixels-1:0]),
      .rd_en_i     (en && valid_q[OutStage-1]),
      .rd_addr_i   (slot_q[OutStage-1]),
      .rd_data_o   (depth_rd)
  );

  // Edge values and barycentric scales
  logic [PIXELS_PER_GROUP-1:0][2:0][FP32_W-1:0] edge_value;
  logic [2:0][FP32_W-1:0] scale_q[EdgeStage-1];
  logic [2:0][FP32_W-1:0] pixel_scale_q[Pixels];

  dm_interp_edge u_edge (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (en),
      .valid_i(in_valid_i),
      .group_i(in_i),
      .value_o(edge_value)
  );

  always_ff @(posedge clk_i) begin
    if (en) begin
      scale_q[0] <= in_i.bary_scale;
      for (int s = 1; s < EdgeStage - 1; s++) begin
        scale_q[s] <= scale_q[s-1];
      end
      // One copy per pixel, because a shared copy drives all 48 multipliers
      for (int p = 0; p < Pixels; p++) begin
        pixel_scale_q[p] <= scale_q[EdgeStage-2];
      end
    end
  end

  // Weights, their sum, its reciprocal and the two barycentrics
  logic [Pixels-1:0][2:0] weight_valid;
  fp_t weight[Pixels][3];
  fp_t weight2_q[Pixels][AddLatency];
  logic [Pixels-1:0] partial_valid;
  fp_t partial[Pixels];
  logic [Pixels-1:0] sum_valid;
  fp_t sum[Pixels];
  logic [Pixels-1:0] recip_valid;
  fp_t recip[Pixels];
  logic [Pixels-1:0][1:0] bary_valid;
  fp_t bary[Pixels][2];
  logic [Pixels-1:0][1:0][FP32_W-1:0] weight_rd;
  logic [Pixels-1:0][1:0][FP32_W-1:0] weight_wr;

  for (genvar p = 0; p < Pixels; p++) begin : gen_pixel
    for (genvar e = 0; e < 3; e++) begin : gen_weight
      dm_fp32_mul u_weight (
          .clk_i   (clk_i),
          .rst_ni  (rst_ni),
          .en_i    (en),
          .valid_i (valid_q[EdgeStage]),
          .a_i     (edge_value[p][e]),
          .b_i     (pixel_scale_q[p][e]),
          .valid_o (weight_valid[p][e]),
          .result_o(weight[p][e])
      );
    end

    always_ff @(posedge clk_i) begin
      if (en) begin
        weight2_q[p][0] <= weight[p][2];
        for (int s = 1; s < AddLatency; s++) begin
          weight2_q[p][s] <= weight2_q[p][s-1];
        end
      end
    end

    dm_fp32_add u_partial (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (en),
        .valid_i (valid_q[WeightStage]),
        .a_i     (weight[p][0]),
        .b_i     (weight[p][1]),
        .valid_o (partial_valid[p]),
        .result_o(partial[p])
    );

    dm_fp32_add u_sum (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (en),
        .valid_i (valid_q[PartialStage]),
        .a_i     (partial[p]),
        .b_i     (weight2_q[p][AddLatency-1]),
        .valid_o (sum_valid[p]),
        .result_o(sum[p])
    );

    dm_fp32_recip u_recip (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (en),
        .valid_i (valid_q[SumStage]),
        .a_i     (sum[p]),
        .valid_o (recip_valid[p]),
        .result_o(recip[p])
    );

    assign weight_wr[p] = {weight[p][2], weight[p][1]};

    for (genvar k = 0; k < 2; k++) begin : gen_bary
      dm_fp32_mul u_bary (
          .clk_i   (clk_i),
          .rst_ni  (rst_ni),
          .en_i    (en),
          .valid_i (valid_q[RecipStage]),
          .a_i     (weight_rd[p][k]),
          .b_i     (recip[p]),
          .valid_o (bary_valid[p][k]),
          .result_o(bary[p][k])
      );
    end

    // The FP32 units must keep the latencies that the stage plan assumes
    `DM_ASSERT(a_weight_latency, weight_valid[p] == {3{valid_q[WeightStage]}})
    `DM_ASSERT(a_partial_latency, partial_valid[p] == valid_q[PartialStage])
    `DM_ASSERT(a_sum_latency, sum_valid[p] == valid_q[SumStage])
    `DM_ASSERT(a_recip_latency, recip_valid[p] == valid_q[RecipStage])
    `DM_ASSERT(a_bary_latency, bary_valid[p] == {2{valid_q[OutStage]}})
  end

  // W1 and W2 wait for the reciprocal
  dm_ram_1r1w #(
      .DEPTH(Slots),
      .WIDTH(Pixels * 2 * FP32_W)
  ) u_weight_ram (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .wr_en_i     (en && valid_q[WeightStage]),
      .wr_addr_i   (slot_q[WeightStage]),
      .wr_lane_en_i(1'b1),
      .wr_data_i   (weight_wr),
      .rd_en_i     (en && valid_q[RecipStage-1]),
      .rd_addr_i   (slot_q[RecipStage-1]),
      .rd_data_o   (weight_rd)
  );

  // Output: pixels of empty slots are zero
  pixel_attr_t [PIXELS_PER_GROUP-1:0] attr;

  for (genvar p = 0; p < PIXELS_PER_GROUP; p++) begin : gen_attr
    if (p < Pixels) begin : gen_computed
      always_comb begin
        if (group_rd.quad[p/4].valid) begin
          attr[p].b1    = bary[p][0];
          attr[p].b2    = bary[p][1];
          attr[p].depth = depth_rd[p];
        end else begin
          attr[p] = '0;
        end
      end
    end else begin : gen_absent
      assign attr[p] = '0;
    end
  end

  typedef struct packed {
    group_t group;
    pixel_attr_t [PIXELS_PER_GROUP-1:0] attr;
  } out_t;

  out_t skid_in;
  out_t skid_out;

  assign skid_in.group = group_rd;
  assign skid_in.attr  = attr;

  dm_skid #(
      .T(out_t)
  ) u_out_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (valid_q[OutStage] && en),
      .in_ready_o (skid_ready),
      .in_data_i  (skid_in),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (skid_out)
  );

  assign out_o  = skid_out.group;
  assign attr_o = skid_out.attr;
  assign busy_o = (|valid_q) || out_valid_o;

  // Checks
  `DM_ASSERT_STABLE_HS(a_in_stable, in_valid_i, in_ready_o, in_i)
  `DM_ASSERT_NEVER(a_in_marker, in_valid_i && in_i.tile_last)
  `DM_ASSERT_KNOWN(a_ctrl_known, {in_valid_i, out_ready_i})
  `DM_ASSERT_STABLE_HS(a_out_stable, out_valid_o, out_ready_i, {out_o, attr_o})

  // A slot is written again only after its group has left the output stage
  `DM_STATIC_ASSERT(a_slots_cover_pipeline, OutStage < Slots)

endmodule
