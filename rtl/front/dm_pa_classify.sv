// Triangle rejection and orientation: NaN and frustum tests, the screen-path check, the exact
// determinant of the snapped vertices, zero area and culling.
//
// The two 24-bit products of the determinant are built from 16x16 partial products over three
// stages and compared in halves in the last one, so no stage holds more than one adder. All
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

  localparam int unsigned DiffW = COORD_W;
  localparam int unsigned LowW = 16;
  localparam int unsigned HighW = DiffW - LowW;
  localparam int unsigned ProdW = 2 * DiffW;
  localparam int unsigned HalfW = ProdW / 2;

  typedef struct packed {
    logic signed [DiffW-1:0] a;
    logic signed [DiffW-1:0] b;
  } factor_t;

  typedef struct packed {
    logic [2*LowW-1:0] low_low;
    logic signed [LowW+HighW:0] low_high;
    logic signed [LowW+HighW:0] high_low;
    logic signed [2*HighW-1:0] high_high;
  } partial_t;

  typedef struct packed {
    logic [2*LowW-1:0] low_low;
    logic signed [LowW+HighW+1:0] middle;
    logic signed [2*HighW-1:0] high_high;
  } summed_t;

  typedef struct packed {
    logic token;
    fe_kind_e kind;
    fe_area_t area;
    cull_mode_e cull_mode;
    front_face_e front_face;
    logic nan;
    logic frustum;
    logic homogeneous;
    pa_vertex_t [2:0] v;
  } carry_t;

  logic en;
  logic out_ready;
  logic push;

  // Stage 0: input register
  logic s0_valid_q;
  asm_tri_t s0_q;

  // Stage 1: flags and differences
  logic s1_valid_q;
  carry_t s1_q;
  factor_t [1:0] s1_factor_q;

  // Stage 2: partial products
  logic s2_valid_q;
  carry_t s2_q;
  partial_t [1:0] s2_partial_q;

  // Stage 3: middle terms
  logic s3_valid_q;
  carry_t s3_q;
  summed_t [1:0] s3_summed_q;

  // Stage 4: products
  logic s4_valid_q;
  carry_t s4_q;
  logic signed [1:0][ProdW-1:0] s4_product_q;

  assign en = !s4_valid_q || out_ready;
  assign in_ready_o = en;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_valid_q <= 1'b0;
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
    end else if (en) begin
      s0_valid_q <= in_valid_i;
      s1_valid_q <= s0_valid_q;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;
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
    for (int unsigned i = 0; i < 3; i++) begin
      s1_d.v[i].x = HCOORD_W'(s0_q.v[i].x);
      s1_d.v[i].y = HCOORD_W'(s0_q.v[i].y);
      s1_d.v[i].w = HCOORD_W'(1);
      s1_d.v[i].scale_exp = '0;
      s1_d.v[i].snapped = 1'b1;
      s1_d.v[i].clip_z = s0_q.v[i].z;
      s1_d.v[i].clip_w = s0_q.v[i].w;
      s1_d.v[i].index = s0_q.v[i].index;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en) begin
      s1_q <= s1_d;
      // det = (X1 - X0)(Y2 - Y0) - (X2 - X0)(Y1 - Y0)
      s1_factor_q[0].a <= s0_q.v[1].x - s0_q.v[0].x;
      s1_factor_q[0].b <= s0_q.v[2].y - s0_q.v[0].y;
      s1_factor_q[1].a <= s0_q.v[2].x - s0_q.v[0].x;
      s1_factor_q[1].b <= s0_q.v[1].y - s0_q.v[0].y;
    end
  end

  // Stage 2: a = a_high * 2^16 + a_low with a_low unsigned
  for (genvar p = 0; p < 2; p++) begin : gen_partial
    logic [LowW-1:0] a_low;
    logic [LowW-1:0] b_low;
    logic signed [HighW-1:0] a_high;
    logic signed [HighW-1:0] b_high;

    assign a_low  = s1_factor_q[p].a[LowW-1:0];
    assign b_low  = s1_factor_q[p].b[LowW-1:0];
    assign a_high = s1_factor_q[p].a[DiffW-1:LowW];
    assign b_high = s1_factor_q[p].b[DiffW-1:LowW];

    always_ff @(posedge clk_i) begin
      if (en) begin
        s2_partial_q[p].low_low   <= a_low * b_low;
        s2_partial_q[p].low_high  <= $signed({1'b0, a_low}) * b_high;
        s2_partial_q[p].high_low  <= a_high * $signed({1'b0, b_low});
        s2_partial_q[p].high_high <= a_high * b_high;
      end
    end

    // Stage 3
    always_ff @(posedge clk_i) begin
      if (en) begin
        s3_summed_q[p].low_low <= s2_partial_q[p].low_low;
        s3_summed_q[p].middle <= (LowW + HighW + 2)'(s2_partial_q[p].low_high)
                               + (LowW + HighW + 2)'(s2_partial_q[p].high_low);
        s3_summed_q[p].high_high <= s2_partial_q[p].high_high;
      end
    end

    // Stage 4: the high-high and low-low terms do not overlap, so only the middle is added
    logic signed [ProdW-1:0] outer;
    logic signed [ProdW-LowW-1:0] upper;

    assign outer = {s3_summed_q[p].high_high, s3_summed_q[p].low_low};
    assign upper = outer[ProdW-1:LowW] + (ProdW - LowW)'(s3_summed_q[p].middle);

    always_ff @(posedge clk_i) begin
      if (en) begin
        s4_product_q[p] <= {upper, outer[LowW-1:0]};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (en) begin
      s2_q <= s1_q;
      s3_q <= s2_q;
      s4_q <= s3_q;
    end
  end

  // Stage 5: compare the products in halves and decide
  logic signed [HalfW-1:0] left_high;
  logic signed [HalfW-1:0] right_high;
  logic [HalfW-1:0] left_low;
  logic [HalfW-1:0] right_low;
  logic det_positive;
  logic det_zero;
  logic front_facing;
  logic culled;
  logic emit;

  assign left_high = s4_product_q[0][ProdW-1:HalfW];
  assign right_high = s4_product_q[1][ProdW-1:HalfW];
  assign left_low = s4_product_q[0][HalfW-1:0];
  assign right_low = s4_product_q[1][HalfW-1:0];
  assign det_positive = (left_high > right_high) || ((left_high == right_high) && (left_low > right_low));
  assign det_zero = (left_high == right_high) && (left_low == right_low);
  assign front_facing = det_positive == (s4_q.front_face == FRONT_CW);
  assign culled = ((s4_q.cull_mode == CULL_BACK) && !front_facing)
               || ((s4_q.cull_mode == CULL_FRONT) && front_facing);
  assign emit = s4_q.token
             || (!s4_q.nan && !s4_q.frustum && !s4_q.homogeneous && !det_zero && !culled);

  pa_tri_t out_d;

  always_comb begin
    out_d = '0;
    out_d.kind = s4_q.kind;
    out_d.area = s4_q.area;
    if (!s4_q.token) begin
      out_d.v = s4_q.v;
      out_d.det_positive = det_positive;
      out_d.front_facing = front_facing;
    end
  end

  assign push = s4_valid_q && en && emit;

  dm_skid #(
      .T(pa_tri_t)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (s4_valid_q && emit),
      .in_ready_o (out_ready),
      .in_data_i  (out_d),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_o)
  );

  // Counter events, one category per triangle
  pa_stat_t stat_q;
  logic counted;

  assign counted = s4_valid_q && en && !s4_q.token;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_q <= '0;
    end else begin
      stat_q.tri_in <= counted;
      stat_q.nan <= counted && s4_q.nan;
      stat_q.frustum <= counted && !s4_q.nan && s4_q.frustum;
      stat_q.homogeneous <= counted && !s4_q.nan && !s4_q.frustum && s4_q.homogeneous;
      stat_q.zero_area <= counted && !s4_q.nan && !s4_q.frustum && !s4_q.homogeneous && det_zero;
      stat_q.culled <= counted && !s4_q.nan && !s4_q.frustum && !s4_q.homogeneous && !det_zero
                    && culled;
    end
  end

  assign stat_o = stat_q;
  assign busy_o = s0_valid_q || s1_valid_q || s2_valid_q || s3_valid_q || s4_valid_q || out_valid_o;

  // Checks
  `DM_ASSERT_IMPL(a_push_taken, push, out_ready)
  `DM_ASSERT_NEVER(
      a_two_categories, $countones
      ({stat_q.nan, stat_q.frustum, stat_q.homogeneous, stat_q.zero_area, stat_q.culled}) > 1)
  `DM_ASSERT_IMPL(
      a_category_counted,
      |{stat_q.nan, stat_q.frustum, stat_q.homogeneous, stat_q.zero_area, stat_q.culled},
      stat_q.tri_in)

endmodule
