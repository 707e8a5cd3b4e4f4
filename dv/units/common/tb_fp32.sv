// FP32 unit test: adder, multiplier and reciprocal against the reference
// arithmetic, under random pipeline stalls

module tb_fp32;

  localparam int unsigned Units = 3;

  logic clk;
  logic rst_n;
  logic en;
  logic [Units-1:0] done;
  int errors[Units];
  int checks[Units];
  int unsigned count;
  bit sweep;

  always #5 clk = ~clk;

  fp_harness #(
      .OP(0),
      .LATENCY(6)
  ) u_add (
      .clk_i(clk),
      .rst_ni(rst_n),
      .en_i(en),
      .count_i(count),
      .sweep_i(1'b0),
      .done_o(done[0]),
      .errors_o(errors[0]),
      .checks_o(checks[0])
  );
  fp_harness #(
      .OP(1),
      .LATENCY(5)
  ) u_mul (
      .clk_i(clk),
      .rst_ni(rst_n),
      .en_i(en),
      .count_i(count),
      .sweep_i(1'b0),
      .done_o(done[1]),
      .errors_o(errors[1]),
      .checks_o(checks[1])
  );
  fp_harness #(
      .OP(2),
      .LATENCY(11)
  ) u_recip (
      .clk_i(clk),
      .rst_ni(rst_n),
      .en_i(en),
      .count_i(count),
      .sweep_i(sweep),
      .done_o(done[2]),
      .errors_o(errors[2]),
      .checks_o(checks[2])
  );

  // Stalls come in bursts
  initial begin
    en = 1'b1;
    forever begin
      @(negedge clk);
      if ($urandom_range(19) == 0) en = !en;
      if (!en && $urandom_range(3) == 0) en = 1'b1;
    end
  end

  initial begin
    int total_errors;
    if (!$value$plusargs("count=%d", count)) count = 250000;
    sweep = $test$plusargs("recip_sweep");
    clk   = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    wait (&done);
    total_errors = 0;
    for (int i = 0; i < Units; i++) begin
      total_errors += errors[i];
      if (checks[i] < int'(count)) begin
        $display("tb_fp32: unit %0d checked only %0d results", i, checks[i]);
        total_errors++;
      end
    end
    if (total_errors == 0) begin
      $display("common_fp32: add %0d, mul %0d, recip %0d results, 0 errors: PASS", checks[0],
               checks[1], checks[2]);
      $finish;
    end else begin
      $display("common_fp32: add %0d, mul %0d, recip %0d results, %0d errors: FAIL", checks[0],
               checks[1], checks[2], total_errors);
      $fatal(1);
    end
  end

endmodule
