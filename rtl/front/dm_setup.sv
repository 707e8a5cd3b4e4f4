// Triangle setup. Each screen-path triangle gets its normalized edge equations, its pixel box
// and its parameter record with the FP32 depth plane anchored at vertex 0. A homogeneous-path
// triangle gets its reduced edges, the render area as its box and the 128-byte record.
//
// One fixed-latency pipeline carries every token, so order is kept and non-triangle tokens ride
// along unchanged. The whole pipeline moves when the output skid buffer has room, which lets it
// take one token per clock. The render area is latched from each pass-begin token. The edges
// and the box are computed from the delayed vertices near the end of the pipeline, so they need
// no delay line of their own. A homogeneous triangle holds the input register for eight clocks:
// its three edges go through the homogeneous unit in the first three, and its token enters the
// pipeline in the last, so that the unit's longer latency lines up with the token.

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
  localparam int unsigned HoldClocks = 8;
  localparam int unsigned Beats = 3;
  localparam int unsigned HomogDone = 11 + 4 + RecipLatency + 2 * MulLatency + 1 + 2 * AddLatency + 1;
  localparam int unsigned ScreenDelay = (HomogDone > OutStage + HoldClocks - Beats) ?
      HomogDone - (OutStage + HoldClocks - Beats) : 0;
  localparam int unsigned HomogLatency = ScreenDelay + OutStage + HoldClocks - Beats;
  localparam int unsigned TotalStage = ScreenDelay + OutStage;
  localparam int unsigned CountW = $clog2(TotalStage + HoldClocks + 4);
  localparam int unsigned HoldW = $clog2(HoldClocks);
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
  logic [HoldW-1:0] hold_q;
  logic accept;
  logic skid_ready;

  assign advance     = skid_ready;
  assign tri_ready_o = live_q && advance && (hold_q == '0);
  assign accept      = tri_valid_i && tri_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  fe_area_t area_q;
  logic accept_homog;

  // Input register
  typedef struct packed {
    logic is_tri;
    logic homogeneous;
    fe_kind_e kind;
    fe_area_t area;
    logic signed [2:0][COORD_W-1:0] x;
    logic signed [2:0][COORD_W-1:0] y;
    logic [2:0][FP32_W-1:0] z;
    logic [2:0][FP32_W-1:0] w;
    logic [2:0][VTX_INDEX_W-1:0] index;
    logic det_positive;
    logic front_facing;
  } input_t;

  logic entry_valid_q;
  logic entry_valid;
  input_t entry_q;
  input_t entry;
  pa_vertex_t [2:0] vertex_q;

  assign accept_homog = accept && (tri_i.kind == FE_TRI) && tri_i.homogeneous;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      area_q <= '0;
      hold_q <= '0;
      entry_valid_q <= 1'b0;
    end else if (advance) begin
      if (hold_q != '0) begin
        hold_q <= hold_q - HoldW'(1);
        entry_valid_q <= (hold_q == HoldW'(1));
      end else begin
        entry_valid_q <= accept && !accept_homog;
        if (accept_homog) begin
          hold_q <= HoldW'(HoldClocks - 1);
        end
      end
      if (accept && tri_i.kind == FE_PASS_BEGIN) begin
        area_q <= tri_i.area;
      end
    end
  end

  // The fields stay put while a homogeneous triangle is held
  always_ff @(posedge clk_i) begin
    if (advance && (hold_q == '0)) begin
      entry_q.is_tri <= (tri_i.kind == FE_TRI);
      entry_q.homogeneous <= (tri_i.kind == FE_TRI) && tri_i.homogeneous;
      entry_q.kind <= tri_i.kind;
      entry_q.area <= (tri_i.kind == FE_TRI) ? area_q : tri_i.area;
      for (int i = 0; i < 3; i++) begin
        entry_q.x[i] <= tri_i.v[i].x[COORD_W-1:0];
        entry_q.y[i] <= tri_i.v[i].y[COORD_W-1:0];
        entry_q.z[i] <= tri_i.v[i].clip_z;
        entry_q.w[i] <= tri_i.v[i].clip_w;
        entry_q.index[i] <= tri_i.v[i].index;
      end
      entry_q.det_positive <= tri_i.det_positive;
      entry_q.front_facing <= tri_i.front_facing;
      vertex_q <= tri_i.v;
    end
  end

  // Screen-path tokens wait so that the homogeneous unit's results line up with the pipeline
  dm_setup_delay #(
      .T    (logic),
      .DEPTH(ScreenDelay),
      .RESET(1'b1)
  ) u_entry_valid (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (advance),
      .data_i(entry_valid_q),
      .data_o(entry_valid)
  );

  dm_setup_delay #(
      .T    (input_t),
      .DEPTH(ScreenDelay)
  ) u_entry_fields (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (advance),
      .data_i(entry_q),
      .data_o(entry)
  );

  logic in_valid_q;
  logic in_tri_q;
  logic homog_q;
  fe_kind_e kind_q;
  fe_area_t token_area_q;
  logic signed [2:0][COORD_W-1:0] x_q;
  logic signed [2:0][COORD_W-1:0] y_q;
  logic [2:0][FP32_W-1:0] z_q;
  logic [2:0][FP32_W-1:0] w_q;
  logic [2:0][VTX_INDEX_W-1:0] index_q;
  logic det_positive_q;
  logic front_facing_q;

  assign in_valid_q = entry_valid;
  assign in_tri_q = entry.is_tri;
  assign homog_q = entry.homogeneous;
  assign kind_q = entry.kind;
  assign token_area_q = entry.area;
  assign x_q = entry.x;
  assign y_q = entry.y;
  assign z_q = entry.z;
  assign w_q = entry.w;
  assign index_q = entry.index;
  assign det_positive_q = entry.det_positive;
  assign front_facing_q = entry.front_facing;

  // Homogeneous unit, fed from the held input register
  logic beat_valid;
  logic [1:0] beat;
  edge_t [2:0] homog_edges;
  logic [2:0][FP32_W-1:0] homog_bary_scale;
  depth_plane_t homog_plane;

  assign beat_valid = entry_q.homogeneous && (hold_q > HoldW'(HoldClocks - 1 - Beats));
  assign beat = 2'(HoldW'(HoldClocks - 1) - hold_q);

  dm_setup_homog #(
      .RECIP_LATENCY(RecipLatency),
      .MUL_LATENCY  (MulLatency),
      .ADD_LATENCY  (AddLatency),
      .LATENCY      (HomogLatency)
  ) u_homog (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .en_i        (advance),
      .beat_valid_i(beat_valid),
      .beat_i      (beat),
      .vertices_i  (vertex_q),
      .width_i     (entry_q.area.width),
      .height_i    (entry_q.area.height),
      .edges_o     (homog_edges),
      .bary_scale_o(homog_bary_scale),
      .plane_o     (homog_plane)
  );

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
    logic homogeneous;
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
          homogeneous: homog_q,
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
  homog_record_t homog_record;
  bbox_t area_box;
  setup_tri_t result;

  // The render area, or the empty box before the first pass
  always_comb begin
    if ((token_out.area.width == '0) || (token_out.area.height == '0)) begin
      area_box = EmptyBox;
    end else begin
      area_box = '{
          x0: '0,
          y0: '0,
          x1: token_out.area.width - PIX_W'(1),
          y1: token_out.area.height - PIX_W'(1)
      };
    end
  end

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

    homog_record = '0;
    homog_record.kind = REC_HOMOGENEOUS;
    homog_record.front_facing = token_out.front_facing;
    homog_record.det_positive = token_out.det_positive;
    homog_record.index = token_out.index;
    homog_record.bary_scale = homog_bary_scale;
    homog_record.plane = homog_plane;
    homog_record.plane.clamp = clamp_out;
    homog_record.bbox = area_box;
    homog_record.edges = homog_edges;

    result = '0;
    result.kind = token_out.kind;
    result.area = token_out.area;
    result.rec_kind = REC_SCREEN;
    if (token_out.is_tri && token_out.homogeneous) begin
      result.rec_kind = REC_HOMOGENEOUS;
      result.record = homog_record;
      result.edges = homog_edges;
      result.bbox = area_box;
    end else if (token_out.is_tri) begin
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
  `DM_ASSERT_IMPL(a_hold_blocks, hold_q != '0, !tri_ready_o)
  `DM_ASSERT_IMPL(a_reset_ready_low, !live_q, !tri_ready_o)
  `DM_ASSERT_NEVER(a_in_flight_wrap, in_flight_q == '0 && leave)
  `DM_ASSERT_IMPL(a_box_encoding, out_valid && token_out.is_tri && !token_out.homogeneous,
                  (bbox.x0 <= bbox.x1 && bbox.y0 <= bbox.y1) || bbox == EmptyBox)
  `DM_ASSERT_IMPL(a_detf_nonzero, in_valid_q && in_tri_q && !homog_q, x_q != '0 || y_q != '0)
  `DM_COVER(c_homogeneous_out, out_valid && token_out.is_tri && token_out.homogeneous)
  `DM_COVER(c_empty_box, out_valid && token_out.is_tri && bbox.x0 > bbox.x1)
  `DM_COVER(c_stall, out_valid && !skid_ready)

endmodule
