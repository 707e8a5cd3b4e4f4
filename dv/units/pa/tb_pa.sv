// Primitive assembly test: random draws of every topology and cull mode with NaN, Inf, w <= 0,
// guard-band edges and restarts against the C++ model, with backpressure, valid gaps, dropped
// draws, reset in traffic and the triangle rate on lists and strips. Directed triangles cover
// the homogeneous path: w = 0, w < 0, the guard band and triangles behind the eye.

module tb_pa;
  import dm_tbr_pkg::*;

  import "DPI-C" function void pa_model_reset();
  import "DPI-C" function void pa_model_cmd(
    int kind,
    int drop,
    int topology,
    int restart_enable,
    int restart_index,
    int vertex_count,
    int cull,
    int front_face,
    int x_scale,
    int x_offset,
    int y_scale,
    int y_offset,
    int area
  );
  import "DPI-C" function int pa_model_vertex(
    int index,
    int x,
    int y,
    int z,
    int w
  );
  import "DPI-C" function int pa_model_pending();
  import "DPI-C" function int pa_model_pop();
  import "DPI-C" function longint pa_model_field(int which);
  import "DPI-C" function longint pa_model_stat(int which);
  import "DPI-C" function int pa_f32_bits(real value);

  localparam longint Watchdog = 2000000;
  localparam int unsigned RateVertices = 3000;

  logic clk;
  logic rst_n;

  always #5 clk = ~clk;

  // Design under test
  logic cmd_valid;
  logic cmd_ready;
  pa_cmd_t cmd;
  logic vtx_valid;
  logic vtx_ready;
  logic [VTX_PER_BEAT-1:0] vtx_lane_valid;
  vertex_t [VTX_PER_BEAT-1:0] vtx;
  logic tri_valid;
  logic tri_ready;
  pa_tri_t tri_out;
  pa_stat_t stat;
  logic busy;

  dm_pa u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cmd_valid_i     (cmd_valid),
      .cmd_ready_o     (cmd_ready),
      .cmd_i           (cmd),
      .vtx_valid_i     (vtx_valid),
      .vtx_ready_o     (vtx_ready),
      .vtx_lane_valid_i(vtx_lane_valid),
      .vtx_i           (vtx),
      .tri_valid_o     (tri_valid),
      .tri_ready_i     (tri_ready),
      .tri_o           (tri_out),
      .stat_o          (stat),
      .busy_o          (busy)
  );

  typedef struct packed {
    logic [VTX_PER_BEAT-1:0] lane_valid;
    vertex_t [VTX_PER_BEAT-1:0] vertex;
  } beat_t;

  pa_cmd_t cmd_queue[$];
  beat_t beat_queue[$];
  int errors;
  longint cycle;
  int cmd_gap_pct;
  int vtx_gap_pct;
  int bp_pct;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, what);
  endtask

  // -------------------------------------------------------------------------------------------
  // Stimulus
  // -------------------------------------------------------------------------------------------

  function automatic logic [31:0] f32(real value);
    return pa_f32_bits(value);
  endfunction

  function automatic real uniform(real low, real high);
    return low + (high - low) * real'($urandom) / 4294967295.0;
  endfunction

  fe_area_t area;
  fe_state_t fe;
  int viewport_kind;
  vertex_t previous;

  function automatic vertex_t random_vertex(int index);
    vertex_t v;
    real w;
    int r;
    int k;
    logic [31:0] special[8];
    special = '{
        32'h7FC0_0000,
        32'h7F80_0000,
        32'hFF80_0000,
        32'h0000_0001,
        32'h8000_0000,
        32'h0000_0000,
        32'h7F7F_FFFF,
        32'h8040_0000
    };
    v.index = 32'(index);
    r = $urandom_range(99);
    w = uniform(0.2, 4.0);
    v.w = f32(w);
    v.x = f32(uniform(-1.3, 1.3) * w);
    v.y = f32(uniform(-1.3, 1.3) * w);
    v.z = f32(uniform(-0.2, 1.2) * w);
    if (r < 6) begin
      // Repeat a corner, for zero area
      v = previous;
      v.index = 32'(index);
    end else if (r < 10) begin
      v.w = ($urandom_range(2) == 0) ?
          32'h0000_0000 : (($urandom_range(1) != 0) ? 32'h8000_0000 : f32(-uniform(0.1, 3.0)));
    end else if (r < 13) begin
      k = $urandom_range(3);
      case (k)
        0: v.x = special[$urandom_range(2)];
        1: v.y = special[$urandom_range(2)];
        2: v.z = special[$urandom_range(2)];
        default: v.w = special[$urandom_range(2)];
      endcase
    end else if (r < 16) begin
      v.w = special[$urandom_range(3, 7)];
    end else if (r < 26 && viewport_kind == 1) begin
      // Guard-band edges at unit viewport: X = 256 x, so these straddle -2^21 and 2^21 - 1
      real edges[10];
      edges = '{
          -8192.0,
          -8192.001953125,
          -8192.00390625,
          8191.99609375,
          8191.998046875,
          8192.0,
          8191.9990234375,
          -8192.0009765625,
          8191.99,
          -8191.99609375
      };
      v.w = f32(1.0);
      v.x = f32(edges[$urandom_range(9)]);
      v.y = ($urandom_range(1) != 0) ? f32(edges[$urandom_range(9)]) : f32(uniform(-100, 100));
      v.z = f32(0.5);
    end else if (r < 30) begin
      // Far outside the guard band
      v.x = f32(uniform(-1.0e6, 1.0e6));
      v.w = f32(uniform(0.01, 0.2));
    end
    previous = v;
    return v;
  endfunction

  function automatic pa_cmd_t token(fe_kind_e kind);
    pa_cmd_t c;
    c = '0;
    c.kind = kind;
    c.area = area;
    c.fe = fe;
    return c;
  endfunction

  function automatic void push_cmd(pa_cmd_t c);
    cmd_queue.push_back(c);
    pa_model_cmd(c.kind, c.drop, c.draw.topology, c.draw.restart_enable, c.draw.restart_index,
                 c.draw.vertex_count, c.fe.cull_mode, c.fe.front_face, c.fe.vp_x_scale,
                 c.fe.vp_x_offset, c.fe.vp_y_scale, c.fe.vp_y_offset, 32'(c.area));
  endfunction

  function automatic void push_vertices(vertex_t vertices[$], bit singles);
    int i;
    beat_t b;
    i = 0;
    while (i < vertices.size()) begin
      b = '0;
      b.vertex[0] = vertices[i];
      b.lane_valid = 2'b01;
      void'(pa_model_vertex(
          vertices[i].index, vertices[i].x, vertices[i].y, vertices[i].z, vertices[i].w
      ));
      i++;
      if (i < vertices.size() && !(singles && $urandom_range(3) == 0)) begin
        b.vertex[1]  = vertices[i];
        b.lane_valid = 2'b11;
        void'(pa_model_vertex(
            vertices[i].index, vertices[i].x, vertices[i].y, vertices[i].z, vertices[i].w
        ));
        i++;
      end
      beat_queue.push_back(b);
    end
  endfunction

  function automatic void random_draw(bit drop);
    pa_cmd_t c;
    vertex_t vertices[$];
    int count;
    int index;
    c = token(FE_TRI);
    c.drop = drop;
    c.draw.topology = topology_e'(($urandom_range(19) == 0) ? 3 : $urandom_range(0, 2));
    c.draw.restart_enable = ($urandom_range(2) == 0);
    c.draw.restart_index = ($urandom_range(1) != 0) ? 32'hFFFF_FFFF : 32'($urandom_range(0, 7));
    c.draw.reserved = 29'($urandom);
    count = ($urandom_range(9) == 0) ? $urandom_range(0, 200) : $urandom_range(0, 24);
    c.draw.vertex_count = 32'(count);
    push_cmd(c);
    index = $urandom_range(0, 1000);
    for (int k = 0; k < count; k++) begin
      if (c.draw.restart_enable && $urandom_range(9) == 0) begin
        vertex_t restart;
        restart = random_vertex(0);
        restart.index = c.draw.restart_index;
        vertices.push_back(restart);
      end else begin
        if ($urandom_range(15) == 0) vertices.push_back(random_vertex($urandom_range(0, 7)));
        else begin
          vertices.push_back(random_vertex(index));
          index++;
        end
      end
    end
    push_vertices(vertices, 1);
  endfunction

  function automatic vertex_t clip_vertex(int index, real x, real y, real z, real w);
    vertex_t v;
    v.index = 32'(index);
    v.x = f32(x);
    v.y = f32(y);
    v.z = f32(z);
    v.w = f32(w);
    return v;
  endfunction

  // Directed homogeneous triangles, each in both windings, as one list draw
  function automatic void homogeneous_pass();
    pa_cmd_t c;
    vertex_t corners [$];
    vertex_t vertices[$];
    area.width = 1920;
    area.height = 1080;
    area.tile_size = TILE_32X32;
    area.msaa4 = 0;
    fe = '0;
    fe.vp_x_scale = f32(960.0);
    fe.vp_x_offset = f32(960.0);
    fe.vp_y_scale = f32(-540.0);
    fe.vp_y_offset = f32(540.0);
    fe.cull_mode = CULL_NONE;
    viewport_kind = 0;
    push_cmd(token(FE_PASS_BEGIN));
    push_cmd(token(FE_STATE));
    // Screen-spanning, one vertex behind the eye
    corners.push_back(clip_vertex(1, -0.5, -0.5, 0.5, 1.0));
    corners.push_back(clip_vertex(2, 0.5, -0.5, 0.5, 1.0));
    corners.push_back(clip_vertex(3, 0.2, 3.0, -2.0, -1.5));
    // A vertex at w = 0 exactly, and at w = -0
    corners.push_back(clip_vertex(4, -0.3, 0.2, 0.3, 1.0));
    corners.push_back(clip_vertex(5, 0.4, 0.1, 0.6, 2.0));
    corners.push_back(clip_vertex(6, 1.0, 0.5, 0.0, 0.0));
    corners.push_back(clip_vertex(7, -0.3, 0.2, 0.3, 1.0));
    corners.push_back(clip_vertex(8, 0.4, 0.1, 0.6, 2.0));
    corners.push_back(clip_vertex(9, -1.0, 0.5, 0.0, 0.0));
    corners[$].w = 32'h8000_0000;
    // Outside the guard band, in front of the eye
    corners.push_back(clip_vertex(10, 0.1, 0.1, 0.5, 1.0));
    corners.push_back(clip_vertex(11, 20.0, 0.2, 0.5, 1.0));
    corners.push_back(clip_vertex(12, 0.0, -30.0, 0.5, 1.0));
    // Every vertex at or behind the eye, with no common clip plane
    corners.push_back(clip_vertex(13, -2.0, -2.0, -2.0, -1.0));
    corners.push_back(clip_vertex(14, 2.0, 2.0, 0.5, -1.0));
    corners.push_back(clip_vertex(15, 0.0, 0.0, 0.0, 0.0));
    // The zero triple: x = y = w = 0 with a zero viewport offset gives (0, 0, 0)
    corners.push_back(clip_vertex(16, 0.1, 0.1, 0.5, 1.0));
    corners.push_back(clip_vertex(17, 0.3, -0.1, 0.5, 1.0));
    corners.push_back(clip_vertex(18, 0.0, 0.0, 0.5, 0.0));
    // Tiny and huge homogeneous values
    corners.push_back(clip_vertex(19, 0.1, 0.1, 0.5, 1.0));
    corners.push_back(clip_vertex(20, 1.0e-30, 2.0e-30, 1.0e-31, 1.0e-30));
    corners.push_back(clip_vertex(21, 3.0e30, -1.0e30, 0.5, 2.0e29));
    corners.push_back(clip_vertex(22, 0.2, 0.1, 0.5, 1.0));
    corners.push_back(clip_vertex(23, -0.1, 0.4, 0.5, 1.0));
    corners.push_back(clip_vertex(24, 0.3, 0.3, 0.5, 1.0e-3));
    for (int t = 0; t < corners.size() / 3; t++) begin
      vertices.push_back(corners[3*t]);
      vertices.push_back(corners[3*t+1]);
      vertices.push_back(corners[3*t+2]);
      vertices.push_back(corners[3*t+1]);
      vertices.push_back(corners[3*t]);
      vertices.push_back(corners[3*t+2]);
    end
    c = token(FE_TRI);
    c.draw.topology = TOPO_TRI_LIST;
    c.draw.vertex_count = 32'(vertices.size());
    push_cmd(c);
    push_vertices(vertices, 1);
    // The zero triple needs a zero offset
    fe.vp_x_offset = f32(0.0);
    fe.vp_y_offset = f32(0.0);
    push_cmd(token(FE_STATE));
    vertices.delete();
    for (int k = 15; k < 18; k++) vertices.push_back(corners[k]);
    c = token(FE_TRI);
    c.draw.topology = TOPO_TRI_LIST;
    c.draw.vertex_count = 32'(vertices.size());
    push_cmd(c);
    push_vertices(vertices, 0);
    push_cmd(token(FE_PASS_END));
  endfunction

  function automatic void random_state();
    viewport_kind = $urandom_range(2);
    fe = '0;
    fe.cull_mode = cull_mode_e'($urandom_range(0, 3));
    fe.front_face = front_face_e'($urandom_range(0, 1));
    fe.reserved = 5'($urandom);
    case (viewport_kind)
      0: begin
        fe.vp_x_scale  = f32(real'(area.width) / 2.0);
        fe.vp_x_offset = f32(real'(area.width) / 2.0);
        fe.vp_y_scale  = f32(-real'(area.height) / 2.0);
        fe.vp_y_offset = f32(real'(area.height) / 2.0);
      end
      1: begin
        fe.vp_x_scale  = f32(1.0);
        fe.vp_x_offset = f32(0.0);
        fe.vp_y_scale  = f32(1.0);
        fe.vp_y_offset = f32(0.0);
      end
      default: begin
        fe.vp_x_scale  = f32(uniform(-3000, 3000));
        fe.vp_x_offset = f32(uniform(-3000, 3000));
        fe.vp_y_scale  = f32(uniform(-3000, 3000));
        fe.vp_y_offset = f32(uniform(-3000, 3000));
      end
    endcase
    push_cmd(token(FE_STATE));
  endfunction

  function automatic void random_pass(int draws);
    bit drop;
    area.width = 13'($urandom_range(1, 4096));
    area.height = 13'($urandom_range(1, 4096));
    area.tile_size = tile_size_e'($urandom_range(0, 2));
    area.msaa4 = $urandom_range(1);
    drop = ($urandom_range(7) == 0);
    if (!drop) push_cmd(token(FE_PASS_BEGIN));
    random_state();
    for (int d = 0; d < draws; d++) begin
      if ($urandom_range(5) == 0) random_state();
      random_draw(drop);
    end
    if (!drop) push_cmd(token(FE_PASS_END));
  endfunction

  // Drivers: random gaps, held until taken
  always @(negedge clk) begin
    if (!rst_n) begin
      cmd_valid = 0;
      vtx_valid = 0;
    end else begin
      if (cmd_valid && cmd_ready_seen) cmd_valid = 0;
      if (!cmd_valid && cmd_queue.size() != 0 && $urandom_range(99) >= cmd_gap_pct) begin
        cmd = cmd_queue.pop_front();
        cmd_valid = 1;
      end
      if (vtx_valid && vtx_ready_seen) vtx_valid = 0;
      if (!vtx_valid && beat_queue.size() != 0 && $urandom_range(99) >= vtx_gap_pct) begin
        beat_t b;
        b = beat_queue.pop_front();
        vtx = b.vertex;
        vtx_lane_valid = b.lane_valid;
        vtx_valid = 1;
      end
    end
    tri_ready = ($urandom_range(99) >= bp_pct);
  end

  logic cmd_ready_seen;
  logic vtx_ready_seen;
  always @(posedge clk) begin
    cmd_ready_seen <= cmd_valid && cmd_ready;
    vtx_ready_seen <= vtx_valid && vtx_ready;
  end

  // -------------------------------------------------------------------------------------------
  // Checks
  // -------------------------------------------------------------------------------------------

  // The vertex port is closed in reset and never takes more vertices than the draws that came
  // in on the command port, even though the driver offers beats ahead of their draws
  longint vertices_given;
  longint vertices_taken;

  always @(posedge clk) begin
    if (!rst_n) begin
      if (vtx_ready) fail("vertex port ready in reset");
      vertices_given = 0;
      vertices_taken = 0;
    end else begin
      if (cmd_valid && cmd_ready && cmd.kind == FE_TRI)
        vertices_given += longint'(cmd.draw.vertex_count);
      if (vtx_valid && vtx_ready) vertices_taken += $countones(vtx_lane_valid);
      if (vertices_taken > vertices_given)
        fail($sformatf("vertex port took %0d vertices of draws totalling %0d", vertices_taken,
                       vertices_given));
    end
  end

  longint stat_count[6];
  int triangles_out;
  int tokens_out;
  longint first_out;
  longint last_out;

  function automatic bit vertex_matches(pa_vertex_t v, int i);
    return v.x == HCOORD_W'(pa_model_field(4 + 5 * i)) && v.y ==
        HCOORD_W'(pa_model_field(5 + 5 * i)) && v.w == HCOORD_W'(pa_model_field(20 + 3 * i)) &&
        v.scale_exp == HSCALE_W'(pa_model_field(21 + 3 * i)) &&
        v.snapped == pa_model_field(22 + 3 * i) [0] && v.clip_z == 32'(pa_model_field(6 + 5 * i)) &&
        v.clip_w == 32'(pa_model_field(7 + 5 * i)) && v.index == 32'(pa_model_field(8 + 5 * i));
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (tri_valid && tri_ready) begin
        if (pa_model_pop() == 0) fail("output with nothing expected");
        else if (tri_out.kind != fe_kind_e'(pa_model_field(
                0
            )) || tri_out.area != fe_area_t'($bits(
                fe_area_t
            )'(pa_model_field(
                1
            )))) begin
          fail($sformatf("kind %0d, expected %0d", tri_out.kind, pa_model_field(0)));
        end else if (tri_out.kind == FE_TRI) begin
          if (!vertex_matches(
                  tri_out.v[0], 0
              ) || !vertex_matches(
                  tri_out.v[1], 1
              ) || !vertex_matches(
                  tri_out.v[2], 2
              ) || tri_out.homogeneous != pa_model_field(
                  19
              ) [0] || tri_out.det_positive != pa_model_field(
                  2
              ) || tri_out.front_facing != pa_model_field(
                  3
              ))
            fail($sformatf(
                 "triangle (%0d,%0d) (%0d,%0d) (%0d,%0d), expected (%0d,%0d) (%0d,%0d) (%0d,%0d)",
                 $signed(
                     tri_out.v[0].x
                 ),
                 $signed(
                     tri_out.v[0].y
                 ),
                 $signed(
                     tri_out.v[1].x
                 ),
                 $signed(
                     tri_out.v[1].y
                 ),
                 $signed(
                     tri_out.v[2].x
                 ),
                 $signed(
                     tri_out.v[2].y
                 ),
                 pa_model_field(
                     4
                 ),
                 pa_model_field(
                     5
                 ),
                 pa_model_field(
                     9
                 ),
                 pa_model_field(
                     10
                 ),
                 pa_model_field(
                     14
                 ),
                 pa_model_field(
                     15
                 )
                 ));
          triangles_out++;
          if (first_out < 0) first_out = cycle;
          last_out = cycle;
        end else begin
          if (tri_out.v != '0 || tri_out.det_positive || tri_out.front_facing)
            fail("token carries triangle fields");
          tokens_out++;
        end
      end
      stat_count[0] += stat.tri_in;
      stat_count[1] += stat.nan;
      stat_count[2] += stat.frustum;
      stat_count[3] += stat.culled;
      stat_count[4] += stat.zero_area;
      stat_count[5] += stat.homogeneous;
    end
  end

  // -------------------------------------------------------------------------------------------
  // Phases
  // -------------------------------------------------------------------------------------------

  task automatic restart_all();
    pa_model_reset();
    cmd_queue.delete();
    beat_queue.delete();
    foreach (stat_count[i]) stat_count[i] = 0;
  endtask

  task automatic drain(string phase, int limit);
    int waited;
    waited = 0;
    while (cmd_queue.size() != 0 || beat_queue.size() != 0 || cmd_valid || vtx_valid || busy
           || pa_model_pending() != 0) begin
      @(negedge clk);
      if (++waited > limit) begin
        fail($sformatf(
             "%s did not drain: %0d commands, %0d beats, %0d expected, busy %0b",
             phase,
             cmd_queue.size(),
             beat_queue.size(),
             pa_model_pending(),
             busy
             ));
        break;
      end
    end
    repeat (4) @(negedge clk);
    for (int i = 0; i < 6; i++) begin
      if (stat_count[i] != pa_model_stat(i))
        fail($sformatf(
             "%s: counter %0d is %0d, expected %0d", phase, i, stat_count[i], pa_model_stat(i)));
    end
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 0;
    restart_all();
    repeat (3) @(negedge clk);
    rst_n = 1;
  endtask

  // Throughput: one long draw with visible triangles, two vertices per beat, no gaps
  task automatic rate(topology_e topology, output real tris_per_clock);
    pa_cmd_t c;
    vertex_t vertices[$];
    longint start;
    int count_before;
    viewport_kind = 0;
    area.width = 1920;
    area.height = 1080;
    fe = '0;
    fe.vp_x_scale = f32(960.0);
    fe.vp_x_offset = f32(960.0);
    fe.vp_y_scale = f32(-540.0);
    fe.vp_y_offset = f32(540.0);
    push_cmd(token(FE_PASS_BEGIN));
    push_cmd(token(FE_STATE));
    c = token(FE_TRI);
    c.draw.topology = topology;
    c.draw.vertex_count = RateVertices;
    push_cmd(c);
    for (int k = 0; k < RateVertices; k++) begin
      vertex_t v;
      v.index = 32'(k);
      v.w = f32(1.0);
      v.x = f32(uniform(-0.9, 0.9));
      v.y = f32(uniform(-0.9, 0.9));
      v.z = f32(0.5);
      vertices.push_back(v);
    end
    push_vertices(vertices, 0);
    push_cmd(token(FE_PASS_END));
    count_before = triangles_out;
    first_out = -1;
    start = cycle;
    drain("rate", 100000);
    tris_per_clock = real'(triangles_out - count_before) / real'(last_out - first_out + 1);
    $display("tb_pa: %s: %0d triangles out in %0d clocks, %0.3f triangles per clock",
             topology.name(), triangles_out - count_before, last_out - first_out + 1,
             tris_per_clock);
  endtask

  int unsigned seed;
  real list_rate;
  real strip_rate;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    clk = 0;
    cycle = 0;
    first_out = -1;
    rst_n = 1;
    #1 rst_n = 0;
    cmd_valid = 0;
    vtx_valid = 0;
    cmd = '0;
    vtx = '0;
    vtx_lane_valid = '0;
    cmd_gap_pct = 20;
    vtx_gap_pct = 20;
    bp_pct = 30;
    area = '0;
    fe = '0;
    previous = '0;
    restart_all();
    repeat (3) @(negedge clk);
    rst_n = 1;

    // Directed homogeneous triangles, then random passes
    homogeneous_pass();
    drain("homogeneous", 20000);
    for (int p = 0; p < 300; p++) random_pass($urandom_range(1, 12));
    drain("random", 300000);

    // Reset in traffic, then a fresh stream
    for (int p = 0; p < 20; p++) random_pass($urandom_range(1, 12));
    repeat ($urandom_range(200, 800)) @(negedge clk);
    if (!busy) fail("nothing in flight at the reset");
    do_reset();
    for (int p = 0; p < 100; p++) random_pass($urandom_range(1, 12));
    drain("after reset", 300000);

    // Rates
    cmd_gap_pct = 0;
    vtx_gap_pct = 0;
    bp_pct = 0;
    rate(TOPO_TRI_LIST, list_rate);
    rate(TOPO_TRI_STRIP, strip_rate);
    if (list_rate < 0.5) fail("list rate below one triangle per two clocks");
    if (strip_rate < 0.5) fail("strip rate below one triangle per two clocks");

    $display("tb_pa: built %0d, NaN %0d, frustum %0d, culled %0d, zero area %0d, homogeneous %0d",
             stat_count[0], stat_count[1], stat_count[2], stat_count[3], stat_count[4],
             stat_count[5]);
    for (int i = 1; i < 6; i++)
    if (stat_count[i] == 0) fail($sformatf("counter %0d never counted", i));
    if (stat_count[0] == 0 || triangles_out < 1000 || tokens_out < 100)
      fail($sformatf("too little traffic: %0d triangles, %0d tokens", triangles_out, tokens_out));
    $display("tb_pa: %0d triangles and %0d tokens checked", triangles_out, tokens_out);
    if (errors == 0) $display("tb_pa PASS");
    else $display("tb_pa FAIL");
    $finish(errors != 0);
  end

  initial begin
    wait (cycle > Watchdog);
    $display("tb_pa: watchdog expired");
    $display("tb_pa FAIL");
    $finish(1);
  end

endmodule
