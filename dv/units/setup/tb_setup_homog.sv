// Homogeneous setup testbench: triangles from clip space through the assembly rules, mixed with
// screen-path triangles and tokens, checked field by field against the C++ models, with valid
// gaps, back-pressure, a reset in traffic and the homogeneous rate

module tb_setup_homog;
  import dm_tbr_pkg::*;

  import "DPI-C" function void homog_init(input int seed);
  import "DPI-C" function int homog_next(
    output int kind,
    output int width,
    output int height,
    output int msaa4,
    output longint x[3],
    output longint y[3],
    output longint w[3],
    output int scale_exp[3],
    output int snapped[3],
    output int z[3],
    output int w_clip[3],
    output int index[3],
    output int homogeneous,
    output int det_positive,
    output int front_facing
  );
  import "DPI-C" function int homog_rate_mode();
  import "DPI-C" function void homog_in(input int cycle);
  import "DPI-C" function void homog_reset();
  import "DPI-C" function void homog_out(
    input int cycle,
    input int kind,
    input int width,
    input int height,
    input int msaa4,
    input int rec_kind,
    input longint a[3],
    input longint b[3],
    input longint c[3],
    input int tie[3],
    input int box[4],
    input int bary[3],
    input int z_ref,
    input int dzdx,
    input int dzdy,
    input int x_ref,
    input int y_ref,
    input int clamp,
    input int index[3],
    input int det_positive,
    input int front_facing,
    input int record_ok,
    input int token_zero,
    input int screen_record[16]
  );
  import "DPI-C" function int homog_outstanding();
  import "DPI-C" function int homog_finish(input int cycle);

  localparam int MaxCycles = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic in_valid;
  logic in_ready;
  pa_tri_t in_tri;
  logic out_valid;
  logic out_ready;
  setup_tri_t out_tri;
  logic busy;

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

  int seed;
  int cycle = 0;
  int reset_left;
  int drain_left = 4000;
  bit have_token = 1'b0;
  bit done = 1'b0;
  bit finished = 1'b0;

  task automatic fetch();
    int status;
    int kind, width, height, msaa4, homogeneous, dp, ff;
    longint x[3], y[3], w[3];
    int scale_exp[3], snapped[3], z[3], w_clip[3], index[3];
    pa_tri_t t;
    status = homog_next(
        kind,
        width,
        height,
        msaa4,
        x,
        y,
        w,
        scale_exp,
        snapped,
        z,
        w_clip,
        index,
        homogeneous,
        dp,
        ff
    );
    if (status == 2) begin
      done = 1'b1;
    end else if (status == 1) begin
      rst_n <= 1'b0;
      reset_left = 3;
      homog_reset();
    end else begin
      t = '0;
      t.kind = fe_kind_e'(kind);
      t.area.width = PIX_W'(width);
      t.area.height = PIX_W'(height);
      t.area.msaa4 = msaa4[0];
      if (t.kind == FE_TRI) begin
        for (int i = 0; i < 3; i++) begin
          t.v[i].x = HCOORD_W'(x[i]);
          t.v[i].y = HCOORD_W'(y[i]);
          t.v[i].w = HCOORD_W'(w[i]);
          t.v[i].scale_exp = HSCALE_W'(scale_exp[i]);
          t.v[i].snapped = snapped[i][0];
          t.v[i].clip_z = 32'(z[i]);
          t.v[i].clip_w = 32'(w_clip[i]);
          t.v[i].index = 32'(index[i]);
        end
        t.homogeneous  = homogeneous[0];
        t.det_positive = dp[0];
        t.front_facing = ff[0];
      end
      in_tri <= t;
      have_token = 1'b1;
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    homog_init(seed);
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
        homog_in(cycle);
        have_token = 1'b0;
      end
      if (!have_token) fetch();
      if (reset_left > 0) begin
        in_valid <= 1'b0;
        have_token = 1'b0;
      end else if (have_token) begin
        if (in_valid && !in_ready) in_valid <= 1'b1;
        else in_valid <= (homog_rate_mode() != 0) || ($urandom_range(99) >= 25);
      end else begin
        in_valid <= 1'b0;
      end
    end else if (!finished) begin
      if (in_valid && in_ready) homog_in(cycle);
      in_valid <= 1'b0;
      if (drain_left > 0 && (homog_outstanding() != 0 || busy)) begin
        drain_left--;
      end else begin
        finished = 1'b1;
        if (homog_finish(cycle) != 0 || busy) begin
          $display("tb_setup_homog FAIL");
          $fatal(1);
        end
        $display("tb_setup_homog PASS");
        $finish;
      end
    end
  end

  // Sink with random back-pressure
  always @(posedge clk) begin
    cycle <= cycle + 1;
    out_ready <= (homog_rate_mode() != 0) || ($urandom_range(99) >= 30);
    if (cycle > MaxCycles) begin
      $display("tb_setup_homog: watchdog at cycle %0d", cycle);
      $display("tb_setup_homog FAIL");
      $fatal(1);
    end
  end

  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) begin
      homog_record_t  rec;
      screen_record_t srec;
      longint a[3], b[3], c[3];
      int tie[3], box[4], bary[3], index[3], screen[16];
      rec  = homog_record_t'(out_tri.record);
      srec = out_tri.record[$bits(screen_record_t)-1:0];
      for (int i = 0; i < 3; i++) begin
        a[i] = longint'($signed(out_tri.edges[i].a));
        b[i] = longint'($signed(out_tri.edges[i].b));
        c[i] = longint'($signed(out_tri.edges[i].c));
        tie[i] = int'(out_tri.edges[i].tie);
        bary[i] = int'(rec.bary_scale[i]);
        index[i] = int'(rec.index[i]);
      end
      box = '{
          int'(out_tri.bbox.x0),
          int'(out_tri.bbox.y0),
          int'(out_tri.bbox.x1),
          int'(out_tri.bbox.y1)
      };
      for (int i = 0; i < 3; i++) begin
        screen[i]   = int'($signed(srec.vx[i]));
        screen[3+i] = int'($signed(srec.vy[i]));
        screen[6+i] = int'(srec.bary_scale[i]);
        screen[9+i] = int'(srec.index[i]);
      end
      screen[12] = int'(srec.z_ref);
      screen[13] = int'(srec.dzdx);
      screen[14] = int'(srec.dzdy);
      screen[15] = int'({srec.clamp, srec.front_facing, srec.det_positive});
      homog_out(cycle, int'(out_tri.kind), int'(out_tri.area.width), int'(out_tri.area.height),
                int'(out_tri.area.msaa4), int'(out_tri.rec_kind), a, b, c, tie, box, bary,
                int'(rec.plane.z_ref), int'(rec.plane.dzdx), int'(rec.plane.dzdy), int'($signed(
                rec.plane.x_ref)), int'($signed(rec.plane.y_ref)), int'(rec.plane.clamp), index,
                int'(rec.det_positive), int'(rec.front_facing),
                int'(rec.kind == REC_HOMOGENEOUS && rec.reserved == '0 && rec.state_line == '0
                     && rec.edges == out_tri.edges && rec.bbox == out_tri.bbox),
                int'(out_tri.record == '0 && out_tri.edges == '0 && out_tri.bbox == '0), screen);
    end
  end

endmodule
