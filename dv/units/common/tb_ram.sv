// RAM wrapper test: flop and macro builds against array models

module tb_ram;

  localparam int unsigned Harnesses = 10;

  logic clk;
  logic rst_n;
  logic [Harnesses-1:0] done;
  int errors[Harnesses];
  int checks[Harnesses];

  always #5 clk = ~clk;

  // Flop arrays
  ram_harness #(
      .DEPTH(64),
      .WIDTH(32),
      .LANE (8)
  ) u_flop_1r1w (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[0]),
      .errors_o(errors[0]),
      .checks_o(checks[0])
  );
  ram_harness #(
      .DEPTH(5),
      .WIDTH(12),
      .LANE (12)
  ) u_flop_odd (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[1]),
      .errors_o(errors[1]),
      .checks_o(checks[1])
  );

  // Register-file macros tiled in depth and width, lanes narrower than a macro
  ram_harness #(
      .DEPTH(300),
      .WIDTH(100),
      .LANE (10)
  ) u_macro_1r1w (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[2]),
      .errors_o(errors[2]),
      .checks_o(checks[2])
  );
  ram_harness #(
      .DEPTH(256),
      .WIDTH(128),
      .LANE (64)
  ) u_macro_128x64 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[3]),
      .errors_o(errors[3]),
      .checks_o(checks[3])
  );

  ram_harness #(
      .DEPTH(32),
      .WIDTH(138),
      .LANE (23)
  ) u_macro_32x46 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[4]),
      .errors_o(errors[4]),
      .checks_o(checks[4])
  );
  ram_harness #(
      .DEPTH(64),
      .WIDTH(128),
      .LANE (16)
  ) u_macro_64x64 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[5]),
      .errors_o(errors[5]),
      .checks_o(checks[5])
  );

  // One flop word, and macro rows that fill only part of the row number's range
  ram_harness #(
      .DEPTH(1),
      .WIDTH(8),
      .LANE (4)
  ) u_flop_one (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[6]),
      .errors_o(errors[6]),
      .checks_o(checks[6])
  );
  ram_harness #(
      .DEPTH(130),
      .WIDTH(64),
      .LANE (32)
  ) u_macro_rows3 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[7]),
      .errors_o(errors[7]),
      .checks_o(checks[7])
  );

  // Shapes of the tile fetcher's state and chunk buffers, one row of macros each
  ram_harness #(
      .DEPTH(16),
      .WIDTH(322),
      .LANE (1)
  ) u_macro_state (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[8]),
      .errors_o(errors[8]),
      .checks_o(checks[8])
  );
  ram_harness #(
      .DEPTH(48),
      .WIDTH(432),
      .LANE (216)
  ) u_macro_chunk (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[9]),
      .errors_o(errors[9]),
      .checks_o(checks[9])
  );

  initial begin
    int total_errors;
    int total_checks;
    clk   = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    wait (&done);
    total_errors = 0;
    total_checks = 0;
    for (int i = 0; i < Harnesses; i++) begin
      total_errors += errors[i];
      total_checks += checks[i];
      if (checks[i] < 1000) begin
        $display("tb_ram: harness %0d made only %0d checks", i, checks[i]);
        total_errors++;
      end
    end
    if (total_errors == 0) begin
      $display("common_ram: %0d reads checked, 0 errors: PASS", total_checks);
      $finish;
    end else begin
      $display("common_ram: %0d reads checked, %0d errors: FAIL", total_checks, total_errors);
      $fatal(1);
    end
  end

endmodule
