// Triangle rejection and orientation: NaN and frustum tests, the path choice, the exact
// determinant of the three vertex triples, zero area and culling.
//
// Every triangle's determinant comes from the homogeneous cross-product unit. A snapped vertex
// enters it as (X, Y, 1), so on the screen path the result is the familiar 2D determinant. All
// stages move on one enable taken from the output skid buffer.

`include "dm_assert.svh"

module dm_pa_classify
  import dm_tbr_pkg::*;
  import dm_pa_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic     in_valid_i,
    output logic     in_ready_o,
    input  asm_tri_t in_i,

    output logic    out_valid_o,
    input  logic    out_ready_i,
    output pa_tri_t out_o,

    output pa_stat_t stat_o,
    output logic     busy_o
);

  localparam int unsigned DetW = 128;
  localparam int unsigned EdgeW = 84;
  localparam int unsigned DetLatency = 11;

  typedef struct packed {
    logic token;
    fe_kind_e kind;
    fe_area_t area;
    cull_mode_e cull_mode;
    front_face_e front_face;
    logic nan;
    logic frustum;
    logic homogeneous;
    logic homog_nan;
    logic behind;
    pa_vertex_t [2:0] v;
  } carry_t;

  logic en;
  logic out_ready;
  logic push;

  // Stage 0: input register
  logic s0_valid_q;
  asm_tri_t s0_q;

  // Stage 1: flags and triples
  logic s1_valid_q;
  carry_t s1_q;

  // Decision stage
  logic decide_valid;
  carry_t decide_q;

  assign en = !decide_valid || out_ready;
  assign in_ready_o = en;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_valid_q <= 1'b0;
      s1_valid_q <= 1'b0;
    end else if (en) begin
      s0_valid_q <= in_valid_i;
      s1_valid_q <= s0_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en) begin
      s0_q <= in_i;
    end
  end

  // Stage 1
  carry_t s1_d;
  logic [CLIP_PLANES-1:0] all_outside;

  assign all_outside = s0_q.v[0].outside & s0_q.v[1].outside & s0_q.v[2].outside;

  always_comb begin
    s1_d = '0;
    s1_d.token = s0_q.token;
    s1_d.kind = s0_q.kind;
    s1_d.area = s0_q.area;
    s1_d.cull_mode = s0_q.cull_mode;
    s1_d.front_face = s0_q.front_face;
    s1_d.nan = s0_q.v[0].nonfinite || s0_q.v[1].nonfinite || s0_q.v[2].nonfinite;
    s1_d.frustum = |all_outside;
    s1_d.homogeneous = !(s0_q.v[0].snapped && s0_q.v[1].snapped && s0_q.v[2].snapped);
    s1_d.behind = !(s0_q.v[0].w_positive || s0_q.v[1].w_positive || s0_q.v[2].w_positive);
    for (int unsigned i = 0; i < 3; i++) begin
      if (!s0_q.v[i].snapped && !s0_q.v[i].homog_finite) begin
        s1_d.homog_nan = 1'b1;
      end
      if (s0_q.v[i].snapped) begin
        s1_d.v[i].x = HCOORD_W'(s0_q.v[i].x);
        s1_d.v[i].y = HCOORD_W'(s0_q.v[i].y);
        s1_d.v[i].w = HCOORD_W'(1);
        s1_d.v[i].scale_exp = '0;
      end else begin
        s1_d.v[i].x = s0_q.v[i].triple[0];
        s1_d.v[i].y = s0_q.v[i].triple[1];
        s1_d.v[i].w = s0_q.v[i].triple[2];
        s1_d.v[i].scale_exp = s0_q.v[i].scale_exp;
      end
      s1_d.v[i].snapped = s0_q.v[i].snapped;
      s1_d.v[i].clip_z  = s0_q.v[i].z;
      s1_d.v[i].clip_w  = s0_q.v[i].w;
      s1_d.v[i].index   = s0_q.v[i].index;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en) begin
      s1_q <= s1_d;
    end
  end

  // Determinant of the triples
  logic [2:0][2:0][HCOORD_W-1:0] triple;
  logic [DetW-1:0] det;
  // Only the determinant is needed here
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2:0][EdgeW-1:0] edge_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar i = 0; i < 3; i++) begin : gen_triple
    assign triple[i] = {s1_q.v[i].w, s1_q.v[i].y, s1_q.v[i].x};
  end

  dm_setup_cross u_cross (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (en),
      .vertex_i_i(triple[0]),
      .vertex_j_i(triple[1]),
      .vertex_k_i(triple[2]),
      .a_o       (edge_unused[0]),
      .b_o       (edge_unused[1]),
      .c_o       (edge_unused[2]),
      .det_o     (det)
  );

  dm_pa_delay #(
      .T    (logic),
      .DEPTH(DetLatency),
      .RESET(1'b1)
  ) u_valid_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (en),
      .data_i(s1_valid_q),
      .data_o(decide_valid)
  );

  dm_pa_delay #(
      .T    (carry_t),
      .DEPTH(DetLatency)
  ) u_carry_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (en),
      .data_i(s1_q),
      .data_o(decide_q)
  );

  // Decision
  logic det_positive;
  logic det_zero;
  logic front_facing;
  logic culled;
  logic early_nan;
  logic early_frustum;
  logic oriented;
  logic emit;

  assign det_zero = (det == '0);
  assign det_positive = !det[DetW-1] && !det_zero;
  assign front_facing = det_positive == (decide_q.front_face == FRONT_CW);
  assign culled = ((decide_q.cull_mode == CULL_BACK) && !front_facing)
               || ((decide_q.cull_mode == CULL_FRONT) && front_facing);

  // Rules up to the determinant, in order
  always_comb begin
    early_nan = decide_q.nan;
    early_frustum = !decide_q.nan && decide_q.frustum;
    if (!decide_q.nan && !decide_q.frustum && decide_q.homogeneous) begin
      if (decide_q.homog_nan) begin
        early_nan = 1'b1;
      end else if (decide_q.behind) begin
        early_frustum = 1'b1;
      end
    end
  end

  assign oriented = !early_nan && !early_frustum;
  assign emit = decide_q.token || (oriented && !det_zero && !culled);

  pa_tri_t out_d;

  always_comb begin
    out_d = '0;
    out_d.kind = decide_q.kind;
    out_d.area = decide_q.area;
    if (!decide_q.token) begin
      out_d.v = decide_q.v;
      out_d.homogeneous = decide_q.homogeneous;
      out_d.det_positive = det_positive;
      out_d.front_facing = front_facing;
    end
  end

  assign push = decide_valid && en && emit;

  dm_skid #(
      .T(pa_tri_t)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (decide_valid && emit),
      .in_ready_o (out_ready),
      .in_data_i  (out_d),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_o)
  );

  // Counter events, one category per triangle
  pa_stat_t stat_q;
  logic counted;

  assign counted = decide_valid && en && !decide_q.token;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_q <= '0;
    end else begin
      stat_q.tri_in <= counted;
      stat_q.nan <= counted && early_nan;
      stat_q.frustum <= counted && early_frustum;
      stat_q.homogeneous <= counted && oriented && decide_q.homogeneous && !det_zero && !culled;
      stat_q.zero_area <= counted && oriented && det_zero;
      stat_q.culled <= counted && oriented && !det_zero && culled;
    end
  end

  assign stat_o = stat_q;

  // Tokens in flight between the input and the skid buffer
  logic [4:0] in_flight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else if (en) begin
      in_flight_q <= in_flight_q + 5'(in_valid_i) - 5'(decide_valid);
    end
  end

  assign busy_o = (in_flight_q != '0) || out_valid_o;

  // Checks
  `DM_ASSERT_IMPL(a_push_taken, push, out_ready)
  `DM_ASSERT(a_in_flight_bound, in_flight_q <= 5'(DetLatency + 2))
  `DM_ASSERT_NEVER(
      a_two_categories, $countones
      ({stat_q.nan, stat_q.frustum, stat_q.homogeneous, stat_q.zero_area, stat_q.culled}) > 1)
  `DM_ASSERT_IMPL(
      a_category_counted,
      |{stat_q.nan, stat_q.frustum, stat_q.homogeneous, stat_q.zero_area, stat_q.culled},
      stat_q.tri_in)
  `DM_COVER(c_homogeneous_out, push && decide_q.homogeneous)

endmodule
