// Setup testbench: stimulus and checks come from the C++ model

module tb_setup;
  import dm_tbr_pkg::*;

  import "DPI-C" function void setup_init(input int seed);
  import "DPI-C" function int setup_next(
    output int kind,
    output int width,
    output int height,
    output int msaa4,
    output longint x0,
    output longint y0,
    output longint x1,
    output longint y1,
    output longint x2,
    output longint y2,
    output int z0,
    output int z1,
    output int z2,
    output int w0,
    output int w1,
    output int w2,
    output int i0,
    output int i1,
    output int i2,
    output int det_positive,
    output int front_facing
  );
  import "DPI-C" function int setup_rate_mode();
  import "DPI-C" function void setup_in(input int cycle);
  import "DPI-C" function void setup_reset();
  import "DPI-C" function void setup_out(
    input int cycle,
    input int kind,
    input int width,
    input int height,
    input int msaa4,
    input int rec_kind,
    input longint a0,
    input longint a1,
    input longint a2,
    input longint b0,
    input longint b1,
    input longint b2,
    input longint c0,
    input longint c1,
    input longint c2,
    input int tie,
    input int box_x0,
    input int box_y0,
    input int box_x1,
    input int box_y1,
    input longint vx0,
    input longint vx1,
    input longint vx2,
    input longint vy0,
    input longint vy1,
    input longint vy2,
    input int z_ref,
    input int dzdx,
    input int dzdy,
    input int s0,
    input int s1,
    input int s2,
    input int i0,
    input int i1,
    input int i2,
    input int clamp,
    input int det_positive,
    input int front_facing,
    input int record_kind,
    input int spare_zero,
    input int token_zero
  );
  import "DPI-C" function int setup_outstanding();
  import "DPI-C" function int setup_finish(input int cycle);

  localparam int unsigned MaxCycles = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic in_valid;
  logic in_ready;
  pa_tri_t in_tri;
  logic out_valid;
  logic out_ready;
  setup_tri_t out_tri;
  logic busy;

  always #5 clk = ~clk;

  dm_setup u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .tri_valid_i(in_valid),
      .tri_ready_o(in_ready),
      .tri_i      (in_tri),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_o      (out_tri),
      .busy_o     (busy)
  );

  int cycle = 0;
  int seed = 1;
  bit done = 1'b0;
  bit have_token = 1'b0;
  int gap_percent = 20;
  int stall_percent = 30;

  function automatic pa_tri_t build_token(int kind, int width, int height, int msaa4, longint x[3],
                                          longint y[3], int z[3], int w[3], int index[3],
                                          int det_positive, int front_facing);
    pa_tri_t t;
    t = '0;
    t.kind = fe_kind_e'(kind);
    t.area.width = PIX_W'(width);
    t.area.height = PIX_W'(height);
    t.area.msaa4 = msaa4[0];
    for (int i = 0; i < 3; i++) begin
      t.v[i].x = HCOORD_W'(x[i]);
      t.v[i].y = HCOORD_W'(y[i]);
      t.v[i].w = HCOORD_W'(1);
      t.v[i].snapped = 1'b1;
      t.v[i].clip_z = z[i];
      t.v[i].clip_w = w[i];
      t.v[i].index = index[i];
    end
    t.det_positive = det_positive[0];
    t.front_facing = front_facing[0];
    return t;
  endfunction

  // Driver: every decision uses the values from before the clock edge
  int reset_left = 0;
  int drain_left = 20000;
  bit finished = 1'b0;

  task automatic fetch();
    int kind, width, height, msaa4, dp, ff, status;
    longint x[3], y[3];
    int z[3], w[3], index[3];
    status = setup_next(
        kind,
        width,
        height,
        msaa4,
        x[0],
        y[0],
        x[1],
        y[1],
        x[2],
        y[2],
        z[0],
        z[1],
        z[2],
        w[0],
        w[1],
        w[2],
        index[0],
        index[1],
        index[2],
        dp,
        ff
    );
    if (status == 2) begin
      done = 1'b1;
    end else if (status == 1) begin
      rst_n <= 1'b0;
      reset_left = 3;
      setup_reset();
    end else begin
      in_tri <= build_token(kind, width, height, msaa4, x, y, z, w, index, dp, ff);
      have_token = 1'b1;
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    setup_init(seed);
    in_valid = 1'b0;
    in_tri = '0;
    reset_left = 3;
  end

  always @(posedge clk) begin
    if (reset_left > 0) begin
      in_valid <= 1'b0;
      have_token = 1'b0;
      reset_left--;
      if (reset_left == 0) rst_n <= 1'b1;
    end else if (!done) begin
      if (in_valid && in_ready) begin
        setup_in(cycle);
        have_token = 1'b0;
      end
      if (!have_token) fetch();
      if (reset_left > 0) begin
        in_valid <= 1'b0;
        have_token = 1'b0;
      end else if (have_token) begin
        if (in_valid && !in_ready) begin
          in_valid <= 1'b1;
        end else begin
          in_valid <= (setup_rate_mode() != 0) || ($urandom_range(99) >= gap_percent);
        end
      end else begin
        in_valid <= 1'b0;
      end
    end else if (!finished) begin
      if (in_valid && in_ready) setup_in(cycle);
      in_valid <= 1'b0;
      if (drain_left > 0 && (setup_outstanding() != 0 || busy)) begin
        drain_left--;
      end else begin
        finished = 1'b1;
        if (busy) $display("ERROR: setup still busy after the drain");
        if (setup_finish(cycle) != 0 || busy) begin
          $display("tb_setup: FAIL");
          $fatal(1);
        end
        $display("tb_setup: PASS");
        $finish;
      end
    end
  end

  // Sink with random back-pressure
  always @(posedge clk) begin
    cycle <= cycle + 1;
    out_ready <= (setup_rate_mode() != 0) || ($urandom_range(99) >= stall_percent);
    if (cycle > MaxCycles) begin
      $display("tb_setup: FAIL (watchdog at cycle %0d)", cycle);
      $fatal(1);
    end
  end

  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) begin
      screen_record_t rec;
      rec = out_tri.record[$bits(screen_record_t)-1:0];
      setup_out(
          cycle, int'(out_tri.kind), int'(out_tri.area.width), int'(out_tri.area.height),
          int'(out_tri.area.msaa4), int'(out_tri.rec_kind), longint'(out_tri.edges[0].a),
          longint'(out_tri.edges[1].a), longint'(out_tri.edges[2].a), longint'(out_tri.edges[0].b),
          longint'(out_tri.edges[1].b), longint'(out_tri.edges[2].b), longint'(out_tri.edges[0].c),
          longint'(out_tri.edges[1].c), longint'(out_tri.edges[2].c), int'({
          out_tri.edges[2].tie, out_tri.edges[1].tie, out_tri.edges[0].tie}), int'(out_tri.bbox.x0),
          int'(out_tri.bbox.y0), int'(out_tri.bbox.x1), int'(out_tri.bbox.y1), longint'($signed(
          rec.vx[0])), longint'($signed(rec.vx[1])), longint'($signed(rec.vx[2])), longint'($signed(
          rec.vy[0])), longint'($signed(rec.vy[1])), longint'($signed(rec.vy[2])), int'(rec.z_ref),
          int'(rec.dzdx), int'(rec.dzdy), int'(rec.bary_scale[0]), int'(rec.bary_scale[1]),
          int'(rec.bary_scale[2]), int'(rec.index[0]), int'(rec.index[1]), int'(rec.index[2]),
          int'(rec.clamp), int'(rec.det_positive), int'(rec.front_facing), int'(rec.kind),
          int'(out_tri.record[1023:512] == '0 && rec.reserved == '0 && rec.state_line == '0),
          int'(out_tri.record == '0 && out_tri.edges == '0 && out_tri.bbox == '0));
    end
  end

endmodule
