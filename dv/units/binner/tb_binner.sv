// Binner testbench: stimulus and checks come from the C++ model

module tb_binner;
  import dm_tbr_pkg::*;

  import "DPI-C" function void binner_init(input int seed);
  import "DPI-C" function int binner_pending_rec_kind();
  import "DPI-C" function int binner_next(
    output int kind,
    output int width,
    output int height,
    output int msaa4,
    output longint serial,
    output longint a0,
    output longint a1,
    output longint a2,
    output longint b0,
    output longint b1,
    output longint b2,
    output longint c0,
    output longint c1,
    output longint c2,
    output int tie,
    output int x0,
    output int y0,
    output int x1,
    output int y1
  );
  import "DPI-C" function int binner_rate_mode();
  import "DPI-C" function void binner_in(input int cycle);
  import "DPI-C" function void binner_reset();
  import "DPI-C" function void binner_out(
    input int cycle,
    input int kind,
    input int width,
    input int height,
    input int msaa4,
    input int first,
    input int last,
    input int rec_kind,
    input longint serial,
    input int record_ok,
    input int valid,
    input int bx0,
    input int bx1,
    input int bx2,
    input int bx3,
    input int by0,
    input int by1,
    input int by2,
    input int by3,
    input int bin_hits,
    input int tri_binned
  );
  import "DPI-C" function int binner_outstanding();
  import "DPI-C" function int binner_finish();

  localparam int unsigned MaxCycles = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic in_valid;
  logic in_ready;
  setup_tri_t in_tri;
  logic out_valid;
  logic out_ready;
  bin_beat_t out_beat;
  logic [2:0] bin_hits;
  logic tri_binned;
  logic busy;

  always #5 clk = ~clk;

  dm_binner u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .in_valid_i  (in_valid),
      .in_ready_o  (in_ready),
      .in_i        (in_tri),
      .out_valid_o (out_valid),
      .out_ready_i (out_ready),
      .out_o       (out_beat),
      .bin_hits_o  (bin_hits),
      .tri_binned_o(tri_binned),
      .busy_o      (busy)
  );

  int cycle = 0;
  int seed = 1;
  bit done = 1'b0;
  bit have_token = 1'b0;
  int gap_percent = 20;
  int stall_percent = 30;
  int reset_left = 0;
  int drain_left = 20000;
  bit finished = 1'b0;

  task automatic fetch();
    int kind, width, height, msaa4, tie, x0, y0, x1, y1, status;
    longint serial, a[3], b[3], c[3];
    setup_tri_t t;
    status = binner_next(
        kind,
        width,
        height,
        msaa4,
        serial,
        a[0],
        a[1],
        a[2],
        b[0],
        b[1],
        b[2],
        c[0],
        c[1],
        c[2],
        tie,
        x0,
        y0,
        x1,
        y1
    );
    if (status == 2) begin
      done = 1'b1;
    end else if (status == 1) begin
      rst_n <= 1'b0;
      reset_left = 3;
      binner_reset();
    end else begin
      t = '0;
      t.kind = fe_kind_e'(kind[1:0]);
      t.area.width = width[PIX_W-1:0];
      t.area.height = height[PIX_W-1:0];
      t.area.msaa4 = msaa4[0];
      t.rec_kind = record_kind_e'(binner_pending_rec_kind());
      t.record = {16{serial}};
      for (int i = 0; i < 3; i++) begin
        t.edges[i].a   = EDGE_AB_W'(a[i]);
        t.edges[i].b   = EDGE_AB_W'(b[i]);
        t.edges[i].c   = EDGE_C_W'(c[i]);
        t.edges[i].tie = tie[i];
      end
      t.bbox.x0 = x0[PIX_W-1:0];
      t.bbox.y0 = y0[PIX_W-1:0];
      t.bbox.x1 = x1[PIX_W-1:0];
      t.bbox.y1 = y1[PIX_W-1:0];
      in_tri <= t;
      have_token = 1'b1;
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    binner_init(seed);
    in_valid = 1'b0;
    in_tri = '0;
    reset_left = 3;
  end

  // Driver: every decision uses the values from before the clock edge
  always @(posedge clk) begin
    if (reset_left > 0) begin
      in_valid <= 1'b0;
      have_token = 1'b0;
      reset_left--;
      if (reset_left == 0) rst_n <= 1'b1;
    end else if (!done) begin
      if (in_valid && in_ready) begin
        binner_in(cycle);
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
          in_valid <= (binner_rate_mode() != 0) || ($urandom_range(99) >= gap_percent);
        end
      end else begin
        in_valid <= 1'b0;
      end
    end else if (!finished) begin
      if (in_valid && in_ready) binner_in(cycle);
      in_valid <= 1'b0;
      if (drain_left > 0 && (binner_outstanding() != 0 || busy)) begin
        drain_left--;
      end else begin
        finished = 1'b1;
        if (busy) $display("ERROR: binner still busy after the drain");
        if (binner_finish() != 0 || busy) begin
          $display("tb_binner: FAIL");
          $fatal(1);
        end
        $display("tb_binner: PASS");
        $finish;
      end
    end
  end

  // Sink with random back-pressure
  always @(posedge clk) begin
    cycle <= cycle + 1;
    out_ready <= (binner_rate_mode() != 0) || ($urandom_range(99) >= stall_percent);
    if (cycle > MaxCycles) begin
      $display("tb_binner: FAIL (watchdog at cycle %0d)", cycle);
      $fatal(1);
    end
  end

  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) begin
      binner_out(
          cycle, int'(out_beat.kind), int'(out_beat.area.width), int'(out_beat.area.height),
          int'(out_beat.area.msaa4), int'(out_beat.first), int'(out_beat.last),
          int'(out_beat.rec_kind), longint'(out_beat.record[63:0]),
          int'(out_beat.record == {16{out_beat.record[63:0]}}), int'({
          out_beat.hit[3].valid, out_beat.hit[2].valid, out_beat.hit[1].valid, out_beat.hit[0].valid
          }), int'(out_beat.hit[0].bx), int'(out_beat.hit[1].bx), int'(out_beat.hit[2].bx),
          int'(out_beat.hit[3].bx), int'(out_beat.hit[0].by), int'(out_beat.hit[1].by),
          int'(out_beat.hit[2].by), int'(out_beat.hit[3].by), int'(bin_hits), int'(tri_binned));
    end else if (rst_n && (bin_hits != '0 || tri_binned)) begin
      $display("ERROR: counter pulse without a beat taken");
      $fatal(1);
    end
  end

endmodule
