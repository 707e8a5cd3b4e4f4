// Interpolator testbench: random groups of random triangles against the C++ depth and
// double-precision barycentric model, with back-pressure, gaps and reset in traffic

module tb_interp;
  import dm_tbr_pkg::*;

  import "DPI-C" function int ref_depth(
    int z_ref,
    int dzdx,
    int dzdy,
    int x_ref,
    int y_ref,
    int clamp,
    int sx,
    int sy
  );
  import "DPI-C" function int ref_bary(
    longint e0,
    longint e1,
    longint e2,
    longint a0,
    longint a1,
    longint a2,
    longint b0,
    longint b1v,
    longint b2v,
    int col,
    int row,
    int s0,
    int s1,
    int s2,
    int dut_b1,
    int dut_b2,
    output real error
  );

  import "DPI-C" function void interp_homog_seed(int seed);
  import "DPI-C" function int interp_homog_group(
    output longint e[3],
    output longint a[3],
    output longint b[3],
    output int bary[3],
    output int plane[6],
    output int block[2]
  );
  import "DPI-C" function int interp_homog_count();

  localparam int unsigned Watchdog = 400000;
  localparam real Bound = 1.0 / 16384.0;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1 clk = !clk;

  logic in_valid;
  logic in_ready;
  group_t in_group;
  logic out_valid;
  logic out_ready;
  group_t out_group;
  pixel_attr_t [PIXELS_PER_GROUP-1:0] attr;
  logic busy;

  dm_interp u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_i       (in_group),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_o      (out_group),
      .attr_o     (attr),
      .busy_o     (busy)
  );

  int errors = 0;
  group_t sent[$];
  group_t pending[$];
  int valid_rate = 70;
  int ready_rate = 70;
  bit generate_on = 1'b1;
  longint groups_checked = 0;
  longint pixels_bounded = 0;
  longint depth_checked = 0;
  real worst = 0.0;
  longint cycle = 0;
  longint first_out = -1;
  longint last_out = 0;
  longint outs = 0;

  // FP32 bits of a positive real, mantissa truncated
  function automatic logic [31:0] fp32_of(real r);
    logic [63:0] d;
    d = $realtobits(r);
    if (r == 0.0) return '0;
    return {d[63], 8'(int'(d[62:52]) - 1023 + 127), d[51:29]};
  endfunction

  // Packed-array elements read back unsigned, so they are sign-extended by hand
  function automatic longint sext_edge(logic [EDGE_E_W-1:0] v);
    return longint'({{(64 - EDGE_E_W) {v[EDGE_E_W-1]}}, v});
  endfunction

  function automatic longint sext_ab(logic [EDGE_AB_W-1:0] v);
    return longint'({{(64 - EDGE_AB_W) {v[EDGE_AB_W-1]}}, v});
  endfunction

  function automatic int rand_range(int lo, int hi);
    return lo + int'($urandom_range(0, hi - lo));
  endfunction

  // Random FP32 with an exponent in [lo, hi], occasionally zero, subnormal or huge
  function automatic logic [31:0] random_coefficient(int lo, int hi);
    logic [31:0] f;
    int pick;
    pick = rand_range(0, 19);
    f = {1'($urandom), 8'(127 + rand_range(lo, hi)), 23'($urandom)};
    if (pick == 0) f = '0;
    if (pick == 1) f = {1'($urandom), 8'd0, 23'($urandom)};
    if (pick == 2) f = {1'($urandom), 8'(127 + rand_range(30, 40)), 23'($urandom)};
    return f;
  endfunction

  function automatic group_t random_group();
    logic [$bits(group_t)+31:0] bits;
    group_t g;
    longint x[3];
    longint y[3];
    longint a[3];
    longint b[3];
    longint c[3];
    longint det;
    longint cx;
    longint cy;
    int span;
    for (int i = 0; i < $bits(group_t); i += 32) bits[i+:32] = $urandom;
    g = group_t'(bits[$bits(group_t)-1:0]);
    g.tile_last = 1'b0;

    // A triangle in 1/256 pixel, within [0, 2^20)
    span = (rand_range(0, 2) == 0) ? 4000 : rand_range(1, 60) * 256;
    cx = rand_range(span, (1 << 20) - span - 1);
    cy = rand_range(span, (1 << 20) - span - 1);
    do begin
      for (int i = 0; i < 3; i++) begin
        x[i] = cx + rand_range(-span, span);
        y[i] = cy + rand_range(-span, span);
      end
      det = (x[1] - x[0]) * (y[2] - y[0]) - (x[2] - x[0]) * (y[1] - y[0]);
    end while (det == 0);
    for (int i = 0; i < 3; i++) begin
      int j;
      int k;
      j = (i + 1) % 3;
      k = (i + 2) % 3;
      a[i] = y[j] - y[k];
      b[i] = x[k] - x[j];
      c[i] = x[j] * y[k] - x[k] * y[j];
      if (det < 0) begin
        a[i] = -a[i];
        b[i] = -b[i];
        c[i] = -c[i];
      end
    end

    // The block around the centre, a few quads
    g.block_x = BLOCK_COORD_W'(((cx >> 8) / 8) + rand_range(-1, 1));
    g.block_y = BLOCK_COORD_W'(((cy >> 8) / 8) + rand_range(-1, 1));
    for (int i = 0; i < 3; i++) begin
      longint bx;
      longint by;
      bx = 2048 * longint'(g.block_x) + 128;
      by = 2048 * longint'(g.block_y) + 128;
      g.edge_at_block[i] = EDGE_E_W'(a[i] * bx + b[i] * by + c[i]);
      g.edge_a[i] = EDGE_AB_W'(a[i]);
      g.edge_b[i] = EDGE_AB_W'(b[i]);
      g.bary_scale[i] = fp32_of(1.0 / (0.05 + 50.0 * $urandom_range(0, 1000000) / 1000000.0));
    end
    for (int q = 0; q < QUADS_PER_GROUP; q++) begin
      g.quad[q].valid = (rand_range(0, 3) != 0);
      g.quad[q].qx = {1'($urandom), 1'(q)};
      g.quad[q].qy = {1'($urandom), 1'(q >> 1)};
    end
    g.plane.x_ref = COORD_W'(x[0]);
    g.plane.y_ref = COORD_W'(y[0]);
    g.plane.z_ref = (rand_range(0, 3) == 0) ? random_coefficient(-30, 3) :
        fp32_of($urandom_range(0, 1000000) / 1000000.0);
    g.plane.dzdx = random_coefficient(-50, 8);
    g.plane.dzdy = random_coefficient(-50, 8);

    // Every fourth group comes from a homogeneous-path triangle
    if (rand_range(0, 3) == 0) begin
      longint he[3], ha[3], hb[3];
      int hbary[3], hplane[6], hblock[2];
      while (interp_homog_group(
          he, ha, hb, hbary, hplane, hblock
      ) == 0) begin
      end
      g.block_x = BLOCK_COORD_W'(hblock[0]);
      g.block_y = BLOCK_COORD_W'(hblock[1]);
      for (int i = 0; i < 3; i++) begin
        g.edge_at_block[i] = EDGE_E_W'(he[i]);
        g.edge_a[i] = EDGE_AB_W'(ha[i]);
        g.edge_b[i] = EDGE_AB_W'(hb[i]);
        g.bary_scale[i] = 32'(hbary[i]);
      end
      g.plane.z_ref = 32'(hplane[0]);
      g.plane.dzdx  = 32'(hplane[1]);
      g.plane.dzdy  = 32'(hplane[2]);
      g.plane.x_ref = COORD_W'(hplane[3]);
      g.plane.y_ref = COORD_W'(hplane[4]);
      g.plane.clamp = hplane[5][0];
    end
    return g;
  endfunction

  // Drivers
  bit stalled;

  always @(posedge clk) begin
    stalled = in_valid && !in_ready;
    if (rst_n && in_valid && in_ready) begin
      sent.push_back(in_group);
      void'(pending.pop_front());
    end
    #0.2;
    if (rst_n) begin
      if (!stalled) begin
        in_valid <= 1'b0;
        if (generate_on && pending.size() == 0) pending.push_back(random_group());
        if (pending.size() > 0 && $urandom_range(0, 99) < valid_rate) begin
          in_valid <= 1'b1;
          in_group <= pending[0];
        end
      end
      out_ready <= ($urandom_range(0, 99) < ready_rate);
    end
  end

  always @(posedge clk) begin
    #0.1 cycle++;
  end

  // Checker
  task automatic check_output();
    group_t g;
    if (sent.size() == 0) begin
      $display("ERROR: output with no group sent");
      errors++;
      return;
    end
    g = sent.pop_front();
    groups_checked++;
    if (out_group != g) begin
      $display("ERROR: group fields changed");
      errors++;
    end
    for (int p = 0; p < PIXELS_PER_GROUP; p++) begin
      int q;
      int col;
      int row;
      q   = p / 4;
      col = 2 * int'(g.quad[q].qx) + p % 2;
      row = 2 * int'(g.quad[q].qy) + (p % 4) / 2;
      if (!g.quad[q].valid) begin
        if (attr[p] != '0) begin
          $display("ERROR: pixel %0d of an empty slot is not zero", p);
          errors++;
        end
      end else begin
        int  depth;
        real error;
        depth = ref_depth(
            g.plane.z_ref,
            g.plane.dzdx,
            g.plane.dzdy,
            int'($signed(
                g.plane.x_ref
            )),
            int'($signed(
                g.plane.y_ref
            )),
            int'(g.plane.clamp),
            2048 * int'(g.block_x) + 256 * col + 128,
            2048 * int'(g.block_y) + 256 * row + 128
        );
        depth_checked++;
        if (attr[p].depth != 32'(depth)) begin
          $display("ERROR: pixel %0d depth %h, expected %h (z %h dzdx %h dzdy %h clamp %0b)", p,
                   attr[p].depth, depth, g.plane.z_ref, g.plane.dzdx, g.plane.dzdy, g.plane.clamp);
          errors++;
        end
        if (ref_bary(
                sext_edge(
                    g.edge_at_block[0]
                ),
                sext_edge(
                    g.edge_at_block[1]
                ),
                sext_edge(
                    g.edge_at_block[2]
                ),
                sext_ab(
                    g.edge_a[0]
                ),
                sext_ab(
                    g.edge_a[1]
                ),
                sext_ab(
                    g.edge_a[2]
                ),
                sext_ab(
                    g.edge_b[0]
                ),
                sext_ab(
                    g.edge_b[1]
                ),
                sext_ab(
                    g.edge_b[2]
                ),
                col,
                row,
                g.bary_scale[0],
                g.bary_scale[1],
                g.bary_scale[2],
                attr[p].b1,
                attr[p].b2,
                error
            )) begin
          if (error > worst) worst = error;
          pixels_bounded++;
          if (error > Bound) begin
            $display("ERROR: pixel %0d barycentrics %h %h off by %e", p, attr[p].b1, attr[p].b2,
                     error);
            errors++;
          end
        end
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) begin
      if (first_out < 0) first_out = cycle;
      last_out = cycle;
      outs++;
      check_output();
    end
  end

  task automatic do_reset();
    #0.1 rst_n <= 1'b0;
    in_valid  <= 1'b0;
    out_ready <= 1'b0;
    repeat (3) @(posedge clk);
    sent.delete();
    pending.delete();
    #0.5 rst_n <= 1'b1;
  endtask

  task automatic drain(int limit);
    int n;
    generate_on = 1'b0;
    n = 0;
    while ((sent.size() > 0 || pending.size() > 0) && n < limit) begin
      @(posedge clk);
      n++;
    end
    if (n >= limit) begin
      $display("ERROR: %0d groups not returned", sent.size());
      errors++;
    end
  endtask

  initial begin
    int  seed;
    real rate;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    interp_homog_seed(seed);
    in_valid  = 1'b0;
    in_group  = '0;
    out_ready = 1'b0;
    do_reset();

    // Random traffic, reset in the middle of it, more random traffic
    repeat (3000) @(posedge clk);
    do_reset();
    repeat (6000) @(posedge clk);
    drain(2000);

    // Full rate
    valid_rate = 100;
    ready_rate = 100;
    generate_on = 1'b1;
    first_out = -1;
    outs = 0;
    repeat (2000) @(posedge clk);
    drain(2000);
    rate = real'(outs) * PIXELS_PER_GROUP / real'(last_out - first_out + 1);
    $display("interp: %.2f pixels per clock at full rate (target 16)", rate);
    if (rate < 15.9) begin
      $display("ERROR: interpolator rate below 16 pixels per clock");
      errors++;
    end

    $display(
        "interp: %0d groups, %0d depths exact, %0d pixels inside, worst barycentric error %e (bound %e)",
        groups_checked, depth_checked, pixels_bounded, worst, Bound);
    $display("interp: %0d homogeneous-path groups", interp_homog_count());
    if (interp_homog_count() < 500) begin
      $display("ERROR: too few homogeneous groups");
      errors++;
    end
    if (pixels_bounded < 1000) begin
      $display("ERROR: too few pixels inside triangles");
      errors++;
    end
    if (errors == 0) begin
      $display("tb_interp: PASS");
      $finish;
    end else begin
      $display("tb_interp: %0d errors FAIL", errors);
      $fatal(1);
    end
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $display("tb_interp: watchdog expired FAIL");
    $fatal(1);
  end

endmodule
