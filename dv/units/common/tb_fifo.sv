// FIFO test: flop and RAM FIFOs of several depths under random backpressure

module tb_fifo;

  typedef struct packed {
    logic [3:0]  tag;
    logic [26:0] payload;
  } entry_t;

  localparam int unsigned Harnesses = 11;

  logic clk;
  logic rst_n;
  logic [Harnesses-1:0] done;
  int errors[Harnesses];
  int transfers[Harnesses];

  always #5 clk = ~clk;

  stream_harness #(
      .KIND(0),
      .DEPTH(1),
      .T(logic [7:0])
  ) u_depth1 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[0]),
      .errors_o(errors[0]),
      .transfers_o(transfers[0])
  );
  stream_harness #(
      .KIND(0),
      .DEPTH(2),
      .T(entry_t)
  ) u_depth2 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[1]),
      .errors_o(errors[1]),
      .transfers_o(transfers[1])
  );
  stream_harness #(
      .KIND(0),
      .DEPTH(3),
      .T(logic [15:0])
  ) u_depth3 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[2]),
      .errors_o(errors[2]),
      .transfers_o(transfers[2])
  );
  // Rings of three and five entries end short of their pointer range
  stream_harness #(
      .KIND(0),
      .DEPTH(4),
      .T(logic [11:0])
  ) u_depth4 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[8]),
      .errors_o(errors[8]),
      .transfers_o(transfers[8])
  );
  stream_harness #(
      .KIND(0),
      .DEPTH(5),
      .T(entry_t)
  ) u_depth5 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[9]),
      .errors_o(errors[9]),
      .transfers_o(transfers[9])
  );
  stream_harness #(
      .KIND(0),
      .DEPTH(6),
      .T(logic [9:0])
  ) u_depth6 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[10]),
      .errors_o(errors[10]),
      .transfers_o(transfers[10])
  );
  stream_harness #(
      .KIND(0),
      .DEPTH(8),
      .T(entry_t)
  ) u_depth8 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[3]),
      .errors_o(errors[3]),
      .transfers_o(transfers[3])
  );
  stream_harness #(
      .KIND(0),
      .DEPTH(64),
      .T(logic [63:0])
  ) u_depth64 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[4]),
      .errors_o(errors[4]),
      .transfers_o(transfers[4])
  );
  stream_harness #(
      .KIND(1),
      .DEPTH(2),
      .T(logic [15:0])
  ) u_ram2 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[5]),
      .errors_o(errors[5]),
      .transfers_o(transfers[5])
  );
  stream_harness #(
      .KIND(1),
      .DEPTH(100),
      .T(entry_t)
  ) u_ram100 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[6]),
      .errors_o(errors[6]),
      .transfers_o(transfers[6])
  );
  // Big enough for register-file macros
  stream_harness #(
      .KIND(1),
      .DEPTH(300),
      .T(logic [69:0])
  ) u_ram300 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[7]),
      .errors_o(errors[7]),
      .transfers_o(transfers[7])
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
        $display("tb_fifo: harness %0d moved only %0d entries", i, transfers[i]);
        total_errors++;
      end
    end
    if (total_errors == 0) begin
      $display("common_fifo: %0d transfers, 0 errors: PASS", total_transfers);
      $finish;
    end else begin
      $display("common_fifo: %0d transfers, %0d errors: FAIL", total_transfers, total_errors);
      $fatal(1);
    end
  end

endmodule
