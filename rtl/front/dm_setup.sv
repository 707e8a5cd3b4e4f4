// Triangle setup. Each screen-path triangle gets its normalized edge equations, its pixel box
// and its parameter record with the FP32 depth plane anchored at vertex 0.
//
// One fixed-latency pipeline carries every token, so order is kept and non-triangle tokens ride
// along unchanged. The whole pipeline moves when the output skid buffer has room, which lets it
// take one token per clock. The render area is latched from each pass-begin token. The edges
// and the box are computed from the delayed vertices near the end of the pipeline, so they need
// no delay line of their own.

`include "dm_assert.svh"

module dm_setup
  import dm_tbr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic    tri_valid_i,
    output logic    tri_ready_o,
    input  pa_tri_t tri_i,

    output logic       out_valid_o,
    input  logic       out_ready_i,
    output setup_tri_t out_o,

    output logic busy_o
);

  // Latencies of the shared FP32 units
  localparam int unsigned RecipLatency = 11;
  localparam int unsigned MulLatency = 5;
  localparam int unsigned AddLatency = 6;

  // Stage plan, counted from the input register
  localparam int unsigned DeltaStage = 4;
  localparam int unsigned EdgeStage = 5;
  localparam int unsigned DetStage = 9;
  localparam int unsigned NumerStage = RecipLatency + 3 * MulLatency + 2 * AddLatency - MulLatency;
  localparam int unsigned RdetStage = DetStage + RecipLatency;
  localparam int unsigned OutStage = ((NumerStage > RdetStage) ? NumerStage : RdetStage) +
      MulLatency;
  localparam int unsigned CountW = $clog2(OutStage + 4);
  localparam bbox_t EmptyBox = '{x0: PIX_W'(1), y0: PIX_W'(1), x1: '0, y1: '0};

  // IEEE a <= b for finite values, -0 equal to +0
  function automatic logic fp_less_equal(logic [FP32_W-1:0] a, logic [FP32_W-1:0] b);
    logic a_zero;
    logic b_zero;
    a_zero = (a[30:0] == '0);
    b_zero = (b[30:0] == '0);
    if (a_zero && b_zero) begin
      return 1'b1;
    end else if (a[31] != b[31]) begin
      return a[31];
    end else if (!a[31]) begin
      return a[30:0] <= b[30:0];
    end else begin
      return a[30:0] >= b[30:0];
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Input register and render area
  // ---------------------------------------------------------------------------------------------

  logic advance;
  logic live_q;
  logic accept;
  logic skid_ready;

  assign advance     = skid_ready;
  assign tri_ready_o = live_q && advance;
  assign accept      = tri_valid_i && tri_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  fe_area_t area_q;
  logic in_valid_q;
  logic in_tri_q;
  fe_kind_e kind_q;
  fe_area_t token_area_q;
  logic signed [2:0][COORD_W-1:0] x_q;
  logic signed [2:0][COORD_W-1:0] y_q;
  logic [2:0][FP32_W-1:0] z_q;
  logic [2:0][FP32_W-1:0] w_q;
  logic [2:0][VTX_INDEX_W-1:0] index_q;
  logic det_positive_q;
  logic front_facing_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      area_q     <= '0;
      in_valid_q <= 1'b0;
    end else if (advance) begin
      in_valid_q <= accept;
      if (accept && tri_i.kind == FE_PASS_BEGIN) begin
        area_q <= tri_i.area;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      in_tri_q <= (tri_i.kind == FE_TRI);
      kind_q <= tri_i.kind;
      token_area_q <= (tri_i.kind == FE_TRI) ? area_q : tri_i.area;
      for (int i = 0; i < 3; i++) begin
        x_q[i] <= tri_i.v[i].x[COORD_W-1:0];
        y_q[i] <= tri_i.v[i].y[COORD_W-1:0];
        z_q[i] <= tri_i.v[i].clip_z;
        w_q[i] <= tri_i.v[i].clip_w;
        index_q[i] <= tri_i.v[i].index;
      end
      det_positive_q <= tri_i.det_positive;
      front_facing_q <= tri_i.front_facing;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Integer and FP32 halves
  // ---------------------------------------------------------------------------------------------

  edge_t [2:0] edges;
  bbox_t bbox;
  logic [3:0][FP32_W-1:0] deltas;
  logic [FP32_W-1:0] detf;
  logic [2:0][FP32_W-1:0] bary_scale;
  logic [FP32_W-1:0] z_ref;
  logic [FP32_W-1:0] dzdx;
  logic [FP32_W-1:0] dzdy;

  dm_setup_det u_det (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .en_i          (advance),
      .x_i           (x_q),
      .y_i           (y_q),
      .det_positive_i(det_positive_q),
      .deltas_o      (deltas),
      .detf_o        (detf)
  );

  dm_setup_plane #(
      .RECIP_LATENCY(RecipLatency),
      .MUL_LATENCY  (MulLatency),
      .ADD_LATENCY  (AddLatency),
      .DELTA_STAGE  (DeltaStage),
      .DET_STAGE    (DetStage),
      .OUT_STAGE    (OutStage)
  ) u_plane (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .en_i        (advance),
      .valid_i     (in_valid_q && in_tri_q),
      .z_i         (z_q),
      .w_i         (w_q),
      .deltas_i    (deltas),
      .detf_i      (detf),
      .bary_scale_o(bary_scale),
      .z_ref_o     (z_ref),
      .dzdx_o      (dzdx),
      .dzdy_o      (dzdy)
  );

  // ---------------------------------------------------------------------------------------------
  // Token fields to the output stage
  // ---------------------------------------------------------------------------------------------

  typedef struct packed {
    logic is_tri;
    fe_kind_e kind;
    fe_area_t area;
    logic signed [2:0][COORD_W-1:0] x;
    logic signed [2:0][COORD_W-1:0] y;
    logic [2:0][VTX_INDEX_W-1:0] index;
    logic det_positive;
    logic front_facing;
  } token_t;

  token_t token_in;
  token_t token_late;
  token_t token_out;
  logic   clamp_q;
  logic   clamp_out;
  logic   out_valid;

  assign token_in = '{
          is_tri: in_tri_q,
          kind: kind_q,
          area: token_area_q,
          x: x_q,
          y: y_q,
          index: index_q,
          det_positive: det_positive_q,
          front_facing: front_facing_q
      };

  always_ff @(posedge clk_i) begin
    if (advance) begin
      clamp_q <= 1'b1;
      for (int i = 0; i < 3; i++) begin
        if (!fp_less_equal('0, z_q[i]) || !fp_less_equal(z_q[i], w_q[i])) begin
          clamp_q <= 1'b0;
        end
      end
    end
  end

  dm_setup_delay #(
      .T    (logic),
      .DEPTH(OutStage),
      .RESET(1'b1)
  ) u_valid_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (advance),
      .data_i(in_valid_q),
      .data_o(out_valid)
  );

  dm_setup_delay #(
      .T    (token_t),
      .DEPTH(OutStage - EdgeStage)
  ) u_token_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (advance),
      .data_i(token_in),
      .data_o(token_late)
  );

  dm_setup_edges u_edges (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .en_i          (advance),
      .x_i           (token_late.x),
      .y_i           (token_late.y),
      .det_positive_i(token_late.det_positive),
      .width_i       (token_late.area.width),
      .height_i      (token_late.area.height),
      .msaa4_i       (token_late.area.msaa4),
      .edges_o       (edges),
      .bbox_o        (bbox)
  );

  dm_setup_delay #(
      .T    (token_t),
      .DEPTH(EdgeStage)
  ) u_token_end (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (advance),
      .data_i(token_late),
      .data_o(token_out)
  );

  dm_setup_delay #(
      .T    (logic),
      .DEPTH(OutStage - 1)
  ) u_clamp_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (advance),
      .data_i(clamp_q),
      .data_o(clamp_out)
  );

  // ---------------------------------------------------------------------------------------------
  // Output token
  // ---------------------------------------------------------------------------------------------

  screen_record_t record;
  setup_tri_t result;

  always_comb begin
    record = '0;
    record.kind = REC_SCREEN;
    record.front_facing = token_out.front_facing;
    record.det_positive = token_out.det_positive;
    record.index = token_out.index;
    record.bary_scale = bary_scale;
    record.dzdy = dzdy;
    record.dzdx = dzdx;
    record.z_ref = z_ref;
    record.clamp = clamp_out;
    record.vy = token_out.y;
    record.vx = token_out.x;

    result = '0;
    result.kind = token_out.kind;
    result.area = token_out.area;
    result.rec_kind = REC_SCREEN;
    if (token_out.is_tri) begin
      result.record[$bits(screen_record_t)-1:0] = record;
      result.edges = edges;
      result.bbox = bbox;
    end
  end

  dm_skid #(
      .T(setup_tri_t)
  ) u_out_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (out_valid),
      .in_ready_o (skid_ready),
      .in_data_i  (result),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Tokens in flight
  // ---------------------------------------------------------------------------------------------

  logic [CountW-1:0] in_flight_q;
  logic leave;

  assign leave = out_valid_o && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + CountW'(accept) - CountW'(leave);
    end
  end

  assign busy_o = (in_flight_q != '0);

  // Checks
  `DM_ASSERT_KNOWN(a_in_valid_known, tri_valid_i)
  `DM_ASSERT_KNOWN(a_out_ready_known, out_ready_i)
  `DM_ASSERT_STABLE_HS(a_in_stable, tri_valid_i, tri_ready_o, tri_i)
  `DM_ASSERT_NEVER(a_no_homogeneous, accept && tri_i.kind == FE_TRI && tri_i.homogeneous)
  `DM_ASSERT_IMPL(a_reset_ready_low, !live_q, !tri_ready_o)
  `DM_ASSERT_NEVER(a_in_flight_wrap, in_flight_q == '0 && leave)
  `DM_ASSERT_IMPL(a_box_encoding, out_valid && token_out.is_tri,
                  (bbox.x0 <= bbox.x1 && bbox.y0 <= bbox.y1) || bbox == EmptyBox)
  `DM_ASSERT_IMPL(a_detf_nonzero, in_valid_q && in_tri_q, x_q != '0 || y_q != '0)
  `DM_COVER(c_empty_box, out_valid && token_out.is_tri && bbox.x0 > bbox.x1)
  `DM_COVER(c_stall, out_valid && !skid_ready)

endmodule
