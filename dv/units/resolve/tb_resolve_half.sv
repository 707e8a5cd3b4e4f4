// RGBA16F pixel resolve against host arithmetic: random and edge-case samples, one pixel per clock

module tb_resolve_half;
  import dm_tbr_pkg::*;
  import dm_resolve_pkg::*;

  localparam int unsigned Samples = 200000;

  import "DPI-C" function int resolve_half_ref(
    int x0,
    int x1,
    int x2,
    int x3
  );

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  logic valid_in;
  logic [3:0][COLOR_W-1:0] samples;
  logic [3:0][FP16_W-1:0] channel;
  logic valid_out;
  logic [COLOR_W-1:0] result;

  dm_resolve_half dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .valid_i  (valid_in),
      .samples_i(samples),
      .valid_o  (valid_out),
      .result_o (result)
  );

  logic [COLOR_W-1:0] expected[$];
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned nan_results = 0;
  int unsigned inf_results = 0;
  int unsigned zero_results = 0;
  int unsigned subnormal_results = 0;
  int unsigned sent = 0;

  // Values that exercise the rounding edges
  function automatic logic [FP16_W-1:0] edge_value();
    logic [FP16_W-1:0] v;
    unique case ($urandom_range(0, 11))
      0: v = 16'h0000;
      1: v = 16'h8000;
      2: v = 16'($urandom_range(1, 3));
      3: v = 16'h7BFF;
      4: v = 16'h7C00;
      5: v = 16'hFC00;
      6: v = 16'h7C00 | 16'($urandom_range(1, 1023));
      7: v = 16'h0400;
      8: v = 16'h3C00;
      9: v = 16'h03FF;
      10: v = 16'h6400 | 16'($urandom_range(0, 1023));
      default: v = 16'h0001;
    endcase
    if ($urandom_range(0, 1) == 0) v[15] = ~v[15];
    return v;
  endfunction

  // Samples near one another, so that sums cancel or land on ties
  function automatic logic [FP16_W-1:0] near(logic [FP16_W-1:0] base);
    logic [FP16_W-1:0] v;
    v = base + 16'($urandom_range(0, 4)) - 16'd2;
    if ($urandom_range(0, 2) == 0) v[15] = ~v[15];
    if ($urandom_range(0, 3) == 0) v[14:10] = v[14:10] - 5'($urandom_range(1, 12));
    return v;
  endfunction

  task automatic make_channel();
    logic [FP16_W-1:0] base;
    unique case ($urandom_range(0, 3))
      0: for (int s = 0; s < 4; s++) channel[s] = 16'($urandom);
      1: for (int s = 0; s < 4; s++) channel[s] = edge_value();
      2: begin
        base = 16'($urandom) & 16'h7BFF;
        for (int s = 0; s < 4; s++) channel[s] = near(base);
      end
      default: begin
        for (int s = 0; s < 4; s++) begin
          channel[s] = 16'($urandom_range(0, 16'h3FFF));
          if ($urandom_range(0, 2) == 0) channel[s] = edge_value();
          if ($urandom_range(0, 1) == 0) channel[s][15] = 1'b1;
        end
      end
    endcase
  endtask

  task automatic make_samples(output logic [COLOR_W-1:0] want);
    for (int c = 0; c < 4; c++) begin
      make_channel();
      for (int s = 0; s < 4; s++) samples[s][16*c+:16] = channel[s];
      want[16*c+:16] = 16'(resolve_half_ref(int'(channel[0]), int'(channel[1]), int'(channel[2]),
                                            int'(channel[3])));
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    valid_in = 1'b0;
    samples = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    while (sent < Samples || expected.size() != 0) begin
      @(negedge clk);
      valid_in = (sent < Samples) && ($urandom_range(0, 7) != 0);
      if (valid_in) begin
        logic [COLOR_W-1:0] want;
        make_samples(want);
        expected.push_back(want);
        sent++;
      end
      @(posedge clk);
      #0;
      if (valid_out) begin
        logic [COLOR_W-1:0] want;
        if (expected.size() == 0) begin
          errors++;
          $display("ERROR: result without samples");
        end else begin
          want = expected.pop_front();
          checks++;
          if (result !== want) begin
            errors++;
            if (errors < 20) $display("ERROR: result %h, want %h", result, want);
          end
          for (int c = 0; c < 4; c++) begin
            if (want[16*c+:16] == 16'h7E00) nan_results++;
            if (want[16*c+:15] == 15'h7C00) inf_results++;
            if (want[16*c+:15] == '0) zero_results++;
            if (want[16*c+10+:5] == '0 && want[16*c+:10] != '0) subnormal_results++;
          end
        end
      end
    end
    if (checks != Samples || nan_results == 0 || inf_results == 0 || zero_results == 0
        || subnormal_results == 0) begin
      errors++;
      $display("ERROR: too little coverage");
    end
    $display("resolve_half: %0d pixels, channels with %0d NaN, %0d infinite, %0d zero, %0d subnormal",
             checks, nan_results, inf_results, zero_results, subnormal_results);
    if (errors == 0) $display("tb_resolve_half PASS");
    else $display("tb_resolve_half FAIL (%0d errors)", errors);
    $finish(errors != 0);
  end

  initial begin
    #10000000;
    $display("tb_resolve_half FAIL (watchdog)");
    $finish(1);
  end

endmodule
