// Homogeneous-path setup of one triangle: three beats through the edge unit, one per edge, then
// the FP32 sums of the depth plane and the common power of two of the perspective weights.
//
// The caller holds the triangle on vertices_i for the three beat clocks and sets beat_valid_i
// with the edge number. Results for the triangle appear LATENCY enabled clocks after its last
// beat, and they are held until the next triangle's results replace them.

`include "dm_assert.svh"

module dm_setup_homog
  import dm_tbr_pkg::*;
#(
    parameter int unsigned RECIP_LATENCY = 11,
    parameter int unsigned MUL_LATENCY = 5,
    parameter int unsigned ADD_LATENCY = 6,
    parameter int unsigned LATENCY = 60
) (
    input logic clk_i,
    input logic rst_ni,
    input logic en_i,

    input logic                   beat_valid_i,
    input logic       [      1:0] beat_i,
    input pa_vertex_t [      2:0] vertices_i,
    input logic       [PIX_W-1:0] width_i,
    input logic       [PIX_W-1:0] height_i,

    output edge_t        [2:0]             edges_o,
    output logic         [2:0][FP32_W-1:0] bary_scale_o,
    output depth_plane_t                   plane_o
);

  localparam int unsigned ScaleW = 10;
  localparam int unsigned BeatLatency = 11 + 4 + RECIP_LATENCY + 2 * MUL_LATENCY + 1;
  localparam int unsigned SumStage = BeatLatency + 2 * ADD_LATENCY;
  localparam int unsigned DoneStage = SumStage + 1;
  localparam int signed ExpBias = 127;
  localparam int signed MinPower = -126;

  `DM_STATIC_ASSERT(gen_latency_check, LATENCY >= DoneStage)

  typedef logic signed [ScaleW-1:0] scale_t;

  // Beat operands: vertex i with j = i + 1 and k = i + 2
  function automatic logic [2:0][HCOORD_W-1:0] triple(
      logic [HCOORD_W-1:0] x, logic [HCOORD_W-1:0] y, logic [HCOORD_W-1:0] w);
    return {w, y, x};
  endfunction

  // Vertices are read through a span padded to the range of a vertex number
  pa_vertex_t [3:0] vertex_span;
  logic [1:0] index_next;
  logic [1:0] index_prev;
  logic [2:0][HCOORD_W-1:0] triple_own;
  logic [2:0][HCOORD_W-1:0] triple_next;
  logic [2:0][HCOORD_W-1:0] triple_prev;

  assign vertex_span = {pa_vertex_t'('0), vertices_i};
  assign index_next = (beat_i == 2'd2) ? 2'd0 : beat_i + 2'd1;
  assign index_prev = (beat_i == 2'd0) ? 2'd2 : beat_i - 2'd1;
  assign triple_own = triple(vertex_span[beat_i].x, vertex_span[beat_i].y, vertex_span[beat_i].w);
  assign triple_next = triple(
      vertex_span[index_next].x, vertex_span[index_next].y, vertex_span[index_next].w
  );
  assign triple_prev = triple(
      vertex_span[index_prev].x, vertex_span[index_prev].y, vertex_span[index_prev].w
  );

  // Plane anchor: the first snapped vertex, else the centre of the render area
  logic has_anchor;
  logic [1:0] anchor;
  logic signed [COORD_W-1:0] x_ref;
  logic signed [COORD_W-1:0] y_ref;

  always_comb begin
    has_anchor = 1'b1;
    anchor = 2'd0;
    if (vertices_i[0].snapped) begin
      anchor = 2'd0;
    end else if (vertices_i[1].snapped) begin
      anchor = 2'd1;
    end else if (vertices_i[2].snapped) begin
      anchor = 2'd2;
    end else begin
      has_anchor = 1'b0;
    end
    if (has_anchor) begin
      x_ref = COORD_W'(vertex_span[anchor].x);
      y_ref = COORD_W'(vertex_span[anchor].y);
    end else begin
      x_ref = COORD_W'({width_i, 7'd0});
      y_ref = COORD_W'({height_i, 7'd0});
    end
  end

  // Edge unit
  logic beat_done;
  edge_t beat_edge;
  logic [FP32_W-1:0] beat_slope_x;
  logic [FP32_W-1:0] beat_slope_y;
  logic [FP32_W-1:0] beat_anchor;
  logic [FP32_W-1:0] beat_zeta;
  logic [FP32_W-1:0] beat_recip_w;
  scale_t beat_scale;

  dm_setup_hbeat #(
      .RECIP_LATENCY(RECIP_LATENCY),
      .MUL_LATENCY  (MUL_LATENCY)
  ) u_beat (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .en_i       (en_i),
      .valid_i    (beat_valid_i),
      .vertex_i_i (triple_own),
      .vertex_j_i (triple_next),
      .vertex_k_i (triple_prev),
      .snapped_i  (vertex_span[beat_i].snapped),
      .scale_exp_i(vertex_span[beat_i].scale_exp),
      .z_i        (vertex_span[beat_i].clip_z),
      .w_i        (vertex_span[beat_i].clip_w),
      .x_ref_i    (x_ref),
      .y_ref_i    (y_ref),
      .valid_o    (beat_done),
      .edge_o     (beat_edge),
      .slope_x_o  (beat_slope_x),
      .slope_y_o  (beat_slope_y),
      .anchor_o   (beat_anchor),
      .zeta_o     (beat_zeta),
      .recip_w_o  (beat_recip_w),
      .scale_o    (beat_scale)
  );

  // Triangle fields that wait for the last beat
  typedef struct packed {
    logic last;
    logic has_anchor;
    logic [1:0] anchor;
    logic signed [COORD_W-1:0] x_ref;
    logic signed [COORD_W-1:0] y_ref;
    logic [2:0] snapped;
  } side_t;

  side_t side_in;
  side_t side;

  assign side_in = '{
          last: beat_valid_i && (beat_i == 2'd2),
          has_anchor: has_anchor,
          anchor: anchor,
          x_ref: x_ref,
          y_ref: y_ref,
          snapped: {vertices_i[2].snapped, vertices_i[1].snapped, vertices_i[0].snapped}
      };

  dm_setup_delay #(
      .T    (side_t),
      .DEPTH(BeatLatency),
      .RESET(1'b1)
  ) u_side_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (en_i),
      .data_i(side_in),
      .data_o(side)
  );

  // Beats 0 and 1 wait for beat 2
  typedef struct packed {
    edge_t edge_value;
    logic [FP32_W-1:0] slope_x;
    logic [FP32_W-1:0] slope_y;
    logic [FP32_W-1:0] anchor;
    logic [FP32_W-1:0] zeta;
    logic [FP32_W-1:0] recip_w;
    scale_t scale;
  } beat_t;

  beat_t beat_now;
  beat_t beat_prev_q;
  beat_t beat_first_q;
  beat_t [2:0] beats;

  assign beat_now = '{
          edge_value: beat_edge,
          slope_x: beat_slope_x,
          slope_y: beat_slope_y,
          anchor: beat_anchor,
          zeta: beat_zeta,
          recip_w: beat_recip_w,
          scale: beat_scale
      };

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      beat_prev_q  <= beat_now;
      beat_first_q <= beat_prev_q;
    end
  end

  assign beats = {beat_now, beat_prev_q, beat_first_q};

  // Beats are read by vertex number through a span padded to its range
  beat_t [3:0] beat_span;
  assign beat_span = {beat_t'('0), beats};

  // Sums: (t0 + t1) + t2 for the two slopes and the anchor value
  logic [2:0][FP32_W-1:0] pair_sum;
  logic [2:0] pair_valid;
  logic [2:0][FP32_W-1:0] last_term;
  logic [2:0][FP32_W-1:0] total;
  logic [2:0] total_valid;
  logic [2:0][FP32_W-1:0] first_term;
  logic [2:0][FP32_W-1:0] second_term;
  logic [2:0][FP32_W-1:0] third_term;

  for (genvar n = 0; n < 3; n++) begin : gen_sum
    for (genvar i = 0; i < 3; i++) begin : gen_pick
      logic [FP32_W-1:0] value;
      assign value = (n == 0) ? beats[i].slope_x : (n == 1) ? beats[i].slope_y : beats[i].anchor;
      if (i == 0) begin : gen_first
        assign first_term[n] = value;
      end else if (i == 1) begin : gen_second
        assign second_term[n] = value;
      end else begin : gen_third
        assign third_term[n] = value;
      end
    end

    dm_fp32_add u_pair (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (en_i),
        .valid_i (side.last),
        .a_i     (first_term[n]),
        .b_i     (second_term[n]),
        .valid_o (pair_valid[n]),
        .result_o(pair_sum[n])
    );

    dm_setup_delay #(
        .T    (logic [FP32_W-1:0]),
        .DEPTH(ADD_LATENCY)
    ) u_last_delay (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (en_i),
        .data_i(third_term[n]),
        .data_o(last_term[n])
    );

    dm_fp32_add u_total (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (en_i),
        .valid_i (pair_valid[n]),
        .a_i     (pair_sum[n]),
        .b_i     (last_term[n]),
        .valid_o (total_valid[n]),
        .result_o(total[n])
    );
  end

  // Weight scales: g = max t_i, then 2^(t_i - g), or r_i scaled for a snapped vertex
  scale_t largest;

  always_comb begin
    largest = beats[0].scale;
    if (beats[1].scale > largest) largest = beats[1].scale;
    if (beats[2].scale > largest) largest = beats[2].scale;
  end

  function automatic logic [FP32_W-1:0] weight_scale(scale_t scale, logic [FP32_W-1:0] recip_w,
                                                     logic snapped, scale_t top);
    scale_t power;
    scale_t field;
    power = scale - top;
    if (!snapped) begin
      if (power < scale_t'(MinPower)) return '0;
      return {1'b0, 8'(power + scale_t'(ExpBias)), 23'd0};
    end
    field = power + scale_t'(ExpBias);
    if ((recip_w[30:23] == '0) || (field < 1)) return '0;
    return {recip_w[31], field[7:0], recip_w[22:0]};
  endfunction

  typedef struct packed {
    edge_t [2:0] edges;
    logic [2:0][FP32_W-1:0] bary_scale;
    logic has_anchor;
    logic [FP32_W-1:0] anchor_zeta;
    logic signed [COORD_W-1:0] x_ref;
    logic signed [COORD_W-1:0] y_ref;
  } early_t;

  early_t early_q;
  early_t early;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      for (int unsigned i = 0; i < 3; i++) begin
        early_q.edges[i] <= beats[i].edge_value;
        early_q.bary_scale[i] <= weight_scale(
            beats[i].scale, beats[i].recip_w, side.snapped[i], largest
        );
      end
      early_q.has_anchor <= side.has_anchor;
      early_q.anchor_zeta <= beat_span[side.anchor].zeta;
      early_q.x_ref <= side.x_ref;
      early_q.y_ref <= side.y_ref;
    end
  end

  dm_setup_delay #(
      .T    (early_t),
      .DEPTH(SumStage - BeatLatency - 1)
  ) u_early_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (en_i),
      .data_i(early_q),
      .data_o(early)
  );

  // Results, held from the last beat's done stage on
  typedef struct packed {
    edge_t [2:0] edges;
    logic [2:0][FP32_W-1:0] bary_scale;
    depth_plane_t plane;
  } result_t;

  result_t result_q;
  result_t result;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      result_q.edges <= early.edges;
      result_q.bary_scale <= early.bary_scale;
      result_q.plane.z_ref <= early.has_anchor ? early.anchor_zeta : total[2];
      result_q.plane.dzdx <= total[0];
      result_q.plane.dzdy <= total[1];
      result_q.plane.x_ref <= early.x_ref;
      result_q.plane.y_ref <= early.y_ref;
      result_q.plane.clamp <= 1'b0;
    end
  end

  dm_setup_delay #(
      .T    (result_t),
      .DEPTH(LATENCY - DoneStage)
  ) u_result_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (en_i),
      .data_i(result_q),
      .data_o(result)
  );

  assign edges_o      = result.edges;
  assign bary_scale_o = result.bary_scale;
  assign plane_o      = result.plane;

  // Checks
  logic side_valid_at_done;

  dm_setup_delay #(
      .T    (logic),
      .DEPTH(BeatLatency),
      .RESET(1'b1)
  ) u_beat_valid (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (en_i),
      .data_i(beat_valid_i),
      .data_o(side_valid_at_done)
  );

  `DM_ASSERT(a_beat_unit, !en_i || (beat_done == side_valid_at_done))
  `DM_ASSERT(a_sums_aligned, !en_i || (total_valid == '0) || (total_valid == '1))
  `DM_ASSERT(a_last_beat_done, !en_i || !side.last || beat_done)
  `DM_ASSERT_IMPL(a_beat_range, en_i && beat_valid_i, beat_i <= 2'd2)
  `DM_ASSERT_IMPL(a_anchor_range, en_i && side.last && side.has_anchor, side.anchor <= 2'd2)

endmodule
