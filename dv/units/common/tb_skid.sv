// Skid buffer test under random backpressure

module tb_skid;

  typedef struct packed {
    logic        last;
    logic [40:0] payload;
  } beat_t;

  localparam int unsigned Harnesses = 3;

  logic clk;
  logic rst_n;
  logic [Harnesses-1:0] done;
  int errors[Harnesses];
  int transfers[Harnesses];

  always #5 clk = ~clk;

  stream_harness #(
      .KIND(2),
      .DEPTH(2),
      .T(logic [7:0])
  ) u_narrow (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[0]),
      .errors_o(errors[0]),
      .transfers_o(transfers[0])
  );
  stream_harness #(
      .KIND(2),
      .DEPTH(2),
      .T(beat_t)
  ) u_struct (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[1]),
      .errors_o(errors[1]),
      .transfers_o(transfers[1])
  );
  stream_harness #(
      .KIND(2),
      .DEPTH(2),
      .T(logic [255:0])
  ) u_wide (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[2]),
      .errors_o(errors[2]),
      .transfers_o(transfers[2])
  );

  initial begin
    int total_errors;
    int total_transfers;
    clk   = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    wait (&done);
    total_errors = 0;
    total_transfers = 0;
    for (int i = 0; i < Harnesses; i++) begin
      total_errors += errors[i];
      total_transfers += transfers[i];
      if (transfers[i] < 1000) begin
        $display("tb_skid: harness %0d moved only %0d beats", i, transfers[i]);
        total_errors++;
      end
    end
    if (total_errors == 0) begin
      $display("common_skid: %0d transfers, 0 errors: PASS", total_transfers);
      $finish;
    end else begin
      $display("common_skid: %0d transfers, %0d errors: FAIL", total_transfers, total_errors);
      $fatal(1);
    end
  end

endmodule
