// Primitive assembly and guard band: takes draws from the command processor and their vertices
// from the vertex port, two per clock, and sends triangles of both paths and pass tokens to setup.
//
// A sequencer counts each draw's vertices off the vertex port and sends them, together with
// the non-draw tokens, down one in-order transform pipeline. Assembly builds triangles from the
// transformed vertices, and the classifier rejects, counts and orients them. Dropped draws are
// counted off the port and go no further.

`include "dm_assert.svh"

module dm_pa
  import dm_tbr_pkg::*;
  import dm_pa_pkg::*;
#(
    parameter int unsigned RECIP_LATENCY = 11,
    parameter int unsigned MUL_LATENCY   = 5,
    parameter int unsigned ADD_LATENCY   = 6
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic    cmd_valid_i,
    output logic    cmd_ready_o,
    input  pa_cmd_t cmd_i,

    input  logic                       vtx_valid_i,
    output logic                       vtx_ready_o,
    input  logic    [VTX_PER_BEAT-1:0] vtx_lane_valid_i,
    input  vertex_t [VTX_PER_BEAT-1:0] vtx_i,

    output logic    tri_valid_o,
    input  logic    tri_ready_i,
    output pa_tri_t tri_o,

    output pa_stat_t stat_o,
    output logic     busy_o
);

  localparam int unsigned CountW = VTX_INDEX_W;

  typedef struct packed {
    logic [VTX_PER_BEAT-1:0] lane_valid;
    vertex_t [VTX_PER_BEAT-1:0] vertex;
  } vtx_beat_t;

  // Input skid buffers
  logic cmd_valid;
  logic cmd_ready;
  pa_cmd_t cmd;
  logic vtx_valid;
  logic vtx_ready;
  vtx_beat_t vtx_in;
  vtx_beat_t vtx;

  assign vtx_in.lane_valid = vtx_lane_valid_i;
  assign vtx_in.vertex = vtx_i;

  dm_skid #(
      .T(pa_cmd_t)
  ) u_cmd_in (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cmd_valid_i),
      .in_ready_o (cmd_ready_o),
      .in_data_i  (cmd_i),
      .out_valid_o(cmd_valid),
      .out_ready_i(cmd_ready),
      .out_data_o (cmd)
  );

  // Vertex port credit. The port only takes vertices of draws that came in on the command
  // port, so it never runs ahead into a draw that is not parsed, and it is closed in reset.
  // Both counts wrap; the port is open while they differ.
  localparam int unsigned CreditW = CountW + 2;

  logic vtx_skid_ready;
  logic port_open;
  logic port_take;
  logic [1:0] port_lanes;
  logic draw_in_q;
  logic [CountW-1:0] draw_count_q;
  logic [CreditW-1:0] granted_q;
  logic [CreditW-1:0] taken_q;

  assign port_open   = (granted_q != taken_q);
  assign vtx_ready_o = vtx_skid_ready && port_open;
  assign port_take   = vtx_valid_i && vtx_ready_o;
  assign port_lanes  = 2'(vtx_lane_valid_i[0]) + 2'(vtx_lane_valid_i[1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      draw_in_q    <= 1'b0;
      draw_count_q <= '0;
      granted_q    <= '0;
      taken_q      <= '0;
    end else begin
      draw_in_q    <= cmd_valid_i && cmd_ready_o && (cmd_i.kind == FE_TRI);
      draw_count_q <= cmd_i.draw.vertex_count;
      if (draw_in_q) begin
        granted_q <= granted_q + CreditW'(draw_count_q);
      end
      if (port_take) begin
        taken_q <= taken_q + CreditW'(port_lanes);
      end
    end
  end

  dm_skid #(
      .T(vtx_beat_t)
  ) u_vtx_in (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (vtx_valid_i && port_open),
      .in_ready_o (vtx_skid_ready),
      .in_data_i  (vtx_in),
      .out_valid_o(vtx_valid),
      .out_ready_i(vtx_ready),
      .out_data_o (vtx)
  );

  // Sequencer
  logic xform_en;
  logic in_draw_q;
  logic first_q;
  logic [CountW-1:0] remaining_q;
  topology_e topology_q;
  logic restart_enable_q;
  logic [VTX_INDEX_W-1:0] restart_index_q;
  cull_mode_e cull_mode_q;
  front_face_e front_face_q;
  viewport_t viewport_q;
  fe_area_t area_q;
  logic drop_q;

  logic take_cmd;
  logic take_vtx;
  logic [1:0] lane_count;
  logic last_beat;

  assign cmd_ready  = !in_draw_q && xform_en;
  assign vtx_ready  = in_draw_q && xform_en;
  assign take_cmd   = cmd_valid && cmd_ready;
  assign take_vtx   = vtx_valid && vtx_ready;
  assign lane_count = 2'(vtx.lane_valid[0]) + 2'(vtx.lane_valid[1]);
  assign last_beat  = (remaining_q <= CountW'(lane_count));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_draw_q   <= 1'b0;
      first_q     <= 1'b0;
      remaining_q <= '0;
      drop_q      <= 1'b0;
    end else if (take_cmd) begin
      if ((cmd.kind == FE_TRI) && (cmd.draw.vertex_count != '0)) begin
        in_draw_q   <= 1'b1;
        first_q     <= 1'b1;
        remaining_q <= cmd.draw.vertex_count;
        drop_q      <= cmd.drop;
      end
    end else if (take_vtx) begin
      remaining_q <= remaining_q - CountW'(lane_count);
      first_q     <= 1'b0;
      if (last_beat) begin
        in_draw_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_cmd && (cmd.kind == FE_TRI)) begin
      topology_q          <= cmd.draw.topology;
      restart_enable_q    <= cmd.draw.restart_enable;
      restart_index_q     <= cmd.draw.restart_index;
      cull_mode_q         <= cmd.fe.cull_mode;
      front_face_q        <= cmd.fe.front_face;
      viewport_q.x_scale  <= cmd.fe.vp_x_scale;
      viewport_q.x_offset <= cmd.fe.vp_x_offset;
      viewport_q.y_scale  <= cmd.fe.vp_y_scale;
      viewport_q.y_offset <= cmd.fe.vp_y_offset;
      area_q              <= cmd.area;
    end
  end

  // Transform input stage
  logic s0_valid_q;
  beat_meta_t s0_meta_q;
  viewport_t s0_viewport_q;
  lane_t [LANES-1:0] s0_lane_q;

  beat_meta_t meta_d;
  viewport_t viewport_d;
  lane_t [LANES-1:0] lane_d;
  logic push_token;
  logic push_vertices;

  assign push_token = take_cmd && (cmd.kind != FE_TRI);
  assign push_vertices = take_vtx && !drop_q;

  always_comb begin
    meta_d = '0;
    meta_d.token = push_token;
    meta_d.kind = push_token ? cmd.kind : FE_TRI;
    meta_d.area = push_token ? cmd.area : area_q;
    meta_d.first = first_q;
    meta_d.topology = topology_q;
    meta_d.cull_mode = cull_mode_q;
    meta_d.front_face = front_face_q;
    viewport_d = viewport_q;

    for (int unsigned l = 0; l < LANES; l++) begin
      lane_d[l].valid = push_vertices && vtx.lane_valid[l];
      lane_d[l].restart = restart_enable_q && (vtx.vertex[l].index == restart_index_q);
      lane_d[l].x = vtx.vertex[l].x;
      lane_d[l].y = vtx.vertex[l].y;
      lane_d[l].z = vtx.vertex[l].z;
      lane_d[l].w = vtx.vertex[l].w;
      lane_d[l].index = vtx.vertex[l].index;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_valid_q <= 1'b0;
    end else if (xform_en) begin
      s0_valid_q <= push_token || push_vertices;
    end
  end

  always_ff @(posedge clk_i) begin
    if (xform_en) begin
      s0_meta_q     <= meta_d;
      s0_viewport_q <= viewport_d;
      s0_lane_q     <= lane_d;
    end
  end

  // Transform
  logic xform_valid;
  xbeat_t xform_beat;
  logic xform_skid_ready;
  logic [5:0] xform_count_q;

  dm_pa_xform #(
      .RECIP_LATENCY(RECIP_LATENCY),
      .MUL_LATENCY  (MUL_LATENCY),
      .ADD_LATENCY  (ADD_LATENCY)
  ) u_xform (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (xform_en),
      .valid_i   (s0_valid_q),
      .meta_i    (s0_meta_q),
      .viewport_i(s0_viewport_q),
      .lane_i    (s0_lane_q),
      .valid_o   (xform_valid),
      .beat_o    (xform_beat)
  );

  assign xform_en = !xform_valid || xform_skid_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xform_count_q <= '0;
    end else if (xform_en) begin
      xform_count_q <= xform_count_q + 6'(s0_valid_q) - 6'(xform_valid);
    end
  end

  logic   asm_in_valid;
  logic   asm_in_ready;
  xbeat_t asm_in;

  dm_skid #(
      .T(xbeat_t)
  ) u_xform_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (xform_valid),
      .in_ready_o (xform_skid_ready),
      .in_data_i  (xform_beat),
      .out_valid_o(asm_in_valid),
      .out_ready_i(asm_in_ready),
      .out_data_o (asm_in)
  );

  // Assembly
  logic asm_valid;
  logic asm_ready;
  asm_tri_t asm_tri;
  logic asm_busy;

  dm_pa_assemble u_assemble (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (asm_in_valid),
      .in_ready_o (asm_in_ready),
      .in_i       (asm_in),
      .out_valid_o(asm_valid),
      .out_ready_i(asm_ready),
      .out_o      (asm_tri),
      .busy_o     (asm_busy)
  );

  // Rejection and orientation
  logic classify_busy;

  dm_pa_classify u_classify (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (asm_valid),
      .in_ready_o (asm_ready),
      .in_i       (asm_tri),
      .out_valid_o(tri_valid_o),
      .out_ready_i(tri_ready_i),
      .out_o      (tri_o),
      .stat_o     (stat_o),
      .busy_o     (classify_busy)
  );

  assign busy_o = in_draw_q || cmd_valid || vtx_valid || s0_valid_q || (xform_count_q != '0)
               || asm_in_valid || asm_busy || classify_busy;

  // Checks
  `DM_ASSERT_IMPL(a_lanes_in_order, vtx_valid, vtx.lane_valid != 2'b10)
  `DM_ASSERT_IMPL(a_port_credit, port_take, (granted_q - taken_q) >= CreditW'(port_lanes))
  `DM_ASSERT_IMPL(a_beat_within_draw, take_vtx, remaining_q >= CountW'(lane_count))
  `DM_ASSERT(a_xform_count, xform_count_q <= 6'(32))
  `DM_COVER(c_drop_beat, take_vtx && drop_q)
  `DM_COVER(c_single_lane, take_vtx && (lane_count == 2'd1))

endmodule
