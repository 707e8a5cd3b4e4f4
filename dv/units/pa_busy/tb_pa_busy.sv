// Assembly busy test: busy_o against the work the unit holds, in directed sparse traffic.

module tb_pa_busy;
  import dm_tbr_pkg::*;

  // Once the unit holds nothing, busy_o must fall within this many clocks
  localparam int unsigned IdleLimit = 32;
  localparam longint Watchdog = 200000;

  localparam logic [31:0] F32Zero = 32'h0000_0000;
  localparam logic [31:0] F32Half = 32'h3F00_0000;
  localparam logic [31:0] F32MinusHalf = 32'hBF00_0000;
  localparam logic [31:0] F32One = 32'h3F80_0000;
  localparam logic [31:0] F32Scale960 = 32'h4470_0000;
  localparam logic [31:0] F32Scale540 = 32'h4407_0000;
  localparam logic [31:0] F32Minus540 = 32'hC407_0000;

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
  // Only the kind of each output and none of the counters are looked at here
  /* verilator lint_off UNUSEDSIGNAL */
  pa_tri_t tri_out;
  pa_stat_t stat;
  /* verilator lint_on UNUSEDSIGNAL */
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

  int errors;
  longint cycle;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, what);
  endtask

  // -------------------------------------------------------------------------------------------
  // Work held by the unit, from its ports
  // -------------------------------------------------------------------------------------------

  // A token stays until it leaves on the triangle port. Vertices stay until a draw has claimed
  // them and every triangle the test expects from them has left; vertices a draw still waits
  // for mean a started draw with vertices left.
  longint tokens_in;
  longint tokens_out;
  longint lanes_in;
  longint lanes_claimed;
  longint triangles_expected;
  longint triangles_out;
  int draw_triangles;
  longint busy_cycles;
  int idle_run;
  bit holding;

  assign holding = (tokens_in != tokens_out) || (lanes_in != lanes_claimed) ||
      (triangles_expected != triangles_out);

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (holding && !busy) begin
        fail($sformatf(
             "busy low while the unit holds work: tokens %0d/%0d, vertices %0d/%0d, triangles %0d/%0d",
             tokens_out,
             tokens_in,
             lanes_in,
             lanes_claimed,
             triangles_out,
             triangles_expected
             ));
      end
      if (busy) busy_cycles++;
      idle_run = holding ? 0 : idle_run + 1;
      if (idle_run > IdleLimit && busy) fail("busy high with nothing held");

      if (cmd_valid && cmd_ready) begin
        if (cmd.kind == FE_TRI) begin
          lanes_claimed += longint'(cmd.draw.vertex_count);
          triangles_expected += longint'(draw_triangles);
        end else begin
          tokens_in++;
        end
      end
      if (vtx_valid && vtx_ready)
        lanes_in += longint'(vtx_lane_valid[0]) + longint'(vtx_lane_valid[1]);
      if (tri_valid && tri_ready) begin
        if (tri_out.kind == FE_TRI) triangles_out++;
        else tokens_out++;
        if (triangles_out > triangles_expected) fail("more triangles than expected");
        if (tokens_out > tokens_in) fail("more tokens out than in");
      end
    end
  end

  // -------------------------------------------------------------------------------------------
  // Stimulus
  // -------------------------------------------------------------------------------------------

  fe_state_t fe;

  function automatic pa_cmd_t token(fe_kind_e kind);
    pa_cmd_t c;
    c = '0;
    c.kind = kind;
    c.fe = fe;
    c.area.width = 1920;
    c.area.height = 1080;
    c.area.tile_size = TILE_32X32;
    return c;
  endfunction

  function automatic vertex_t vertex(int index, logic [31:0] x, logic [31:0] y);
    vertex_t v;
    v.index = 32'(index);
    v.x = x;
    v.y = y;
    v.z = F32Half;
    v.w = F32One;
    return v;
  endfunction

  task automatic send_cmd(pa_cmd_t c);
    @(negedge clk);
    cmd = c;
    cmd_valid = 1;
    do @(posedge clk); while (!cmd_ready);
    @(negedge clk);
    cmd_valid = 0;
    cmd = '0;
  endtask

  task automatic send_beat(vertex_t first, vertex_t second, bit pair);
    @(negedge clk);
    vtx[0] = first;
    vtx[1] = pair ? second : '0;
    vtx_lane_valid = pair ? 2'b11 : 2'b01;
    vtx_valid = 1;
    do @(posedge clk); while (!vtx_ready);
    @(negedge clk);
    vtx_valid = 0;
    vtx = '0;
    vtx_lane_valid = '0;
  endtask

  task automatic wait_idle(string phase);
    int waited;
    waited = 0;
    while (holding || busy) begin
      @(negedge clk);
      if (++waited > 2000) begin
        fail($sformatf("%s did not finish", phase));
        break;
      end
    end
  endtask

  // A list draw of the test's one visible triangle, with no culling
  function automatic pa_cmd_t list_draw(int vertices);
    pa_cmd_t c;
    c = token(FE_TRI);
    c.draw.topology = TOPO_TRI_LIST;
    c.draw.vertex_count = 32'(vertices);
    return c;
  endfunction

  vertex_t corner[3];

  initial begin
    clk = 0;
    cycle = 0;
    errors = 0;
    tokens_in = 0;
    tokens_out = 0;
    lanes_in = 0;
    lanes_claimed = 0;
    triangles_expected = 0;
    triangles_out = 0;
    draw_triangles = 0;
    busy_cycles = 0;
    idle_run = 0;
    rst_n = 1;
    #1 rst_n = 0;
    cmd_valid = 0;
    cmd = '0;
    vtx_valid = 0;
    vtx = '0;
    vtx_lane_valid = '0;
    tri_ready = 1;
    fe = '0;
    fe.vp_x_scale = F32Scale960;
    fe.vp_x_offset = F32Scale960;
    fe.vp_y_scale = F32Minus540;
    fe.vp_y_offset = F32Scale540;
    fe.cull_mode = CULL_NONE;
    corner[0] = vertex(1, F32MinusHalf, F32MinusHalf);
    corner[1] = vertex(2, F32Half, F32MinusHalf);
    corner[2] = vertex(3, F32Zero, F32Half);
    repeat (3) @(negedge clk);
    rst_n = 1;
    repeat (4) @(negedge clk);
    if (busy) fail("busy after reset");

    // Lone tokens, each alone in the unit
    send_cmd(token(FE_PASS_BEGIN));
    wait_idle("pass begin");
    send_cmd(token(FE_STATE));
    wait_idle("state");

    // A token held at the output by backpressure
    tri_ready = 0;
    send_cmd(token(FE_STATE));
    repeat (40) @(negedge clk);
    tri_ready = 1;
    wait_idle("stalled state");

    // A draw whose vertices come slowly
    draw_triangles = 1;
    send_cmd(list_draw(3));
    repeat (10) @(negedge clk);
    send_beat(corner[0], corner[1], 1);
    repeat (10) @(negedge clk);
    send_beat(corner[2], corner[2], 0);
    wait_idle("slow draw");

    // A vertex beat offered before its draw waits at the closed vertex port
    fork
      send_beat(corner[0], corner[1], 1);
      begin
        repeat (30) @(negedge clk);
        send_cmd(list_draw(3));
      end
    join
    repeat (10) @(negedge clk);
    send_beat(corner[2], corner[2], 0);
    wait_idle("early vertices");

    // A dropped draw takes its vertices and sends nothing
    draw_triangles = 0;
    begin
      pa_cmd_t c;
      c = list_draw(3);
      c.drop = 1;
      send_cmd(c);
      send_beat(corner[0], corner[1], 1);
      repeat (5) @(negedge clk);
      send_beat(corner[2], corner[2], 0);
      wait_idle("dropped draw");
    end

    send_cmd(token(FE_PASS_END));
    wait_idle("pass end");

    if (tokens_out != 4 || triangles_out != 2)
      fail($sformatf("%0d tokens and %0d triangles out, expected 4 and 2", tokens_out, triangles_out
           ));
    if (busy_cycles == 0) fail("busy never seen");
    $display("tb_pa_busy: %0d tokens, %0d triangles, busy for %0d clocks", tokens_out,
             triangles_out, busy_cycles);
    if (errors == 0) $display("tb_pa_busy PASS");
    else $display("tb_pa_busy FAIL");
    $finish(errors != 0);
  end

  initial begin
    wait (cycle > Watchdog);
    $display("tb_pa_busy: watchdog expired");
    $display("tb_pa_busy FAIL");
    $finish(1);
  end

endmodule
