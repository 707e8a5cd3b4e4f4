// Round-robin arbiter and reset synchronizer test

module tb_misc;

  localparam int unsigned Arbiters = 4;
  localparam int unsigned SyncStages = 2;

  logic clk;
  logic rst_n;
  logic [Arbiters-1:0] done;
  int errors[Arbiters];
  int grants[Arbiters];

  logic async_rst_n;
  logic sync_rst_n;
  int sync_errors;

  always #5 clk = ~clk;

  arb_harness #(
      .N(1)
  ) u_arb1 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[0]),
      .errors_o(errors[0]),
      .grants_o(grants[0])
  );
  arb_harness #(
      .N(3)
  ) u_arb3 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[1]),
      .errors_o(errors[1]),
      .grants_o(grants[1])
  );
  arb_harness #(
      .N(5)
  ) u_arb5 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[2]),
      .errors_o(errors[2]),
      .grants_o(grants[2])
  );
  arb_harness #(
      .N(16)
  ) u_arb16 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[3]),
      .errors_o(errors[3]),
      .grants_o(grants[3])
  );

  dm_rst_sync u_rst_sync (
      .clk_i (clk),
      .rst_ni(async_rst_n),
      .rst_no(sync_rst_n)
  );

  // Assertion is immediate at any time; release waits for two rising edges
  task automatic check_reset_cycle(input int delay);
    repeat (delay) #1;
    async_rst_n = 1'b0;
    #1;
    if (sync_rst_n !== 1'b0) sync_errors++;
    repeat (2) @(posedge clk);
    repeat (1 + delay % 8) #1;
    async_rst_n = 1'b1;
    for (int edges = 0; edges < int'(SyncStages); edges++) begin
      if (sync_rst_n !== 1'b0) sync_errors++;
      @(posedge clk);
      #1;
    end
    if (sync_rst_n !== 1'b1) sync_errors++;
  endtask

  initial begin
    int total_errors;
    int total_grants;
    clk = 1'b0;
    rst_n = 1'b0;
    async_rst_n = 1'b0;
    sync_errors = 0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    for (int i = 0; i < 50; i++) begin
      check_reset_cycle(int'($urandom_range(30)));
    end
    wait (&done);
    total_errors = sync_errors;
    total_grants = 0;
    if (sync_errors != 0) $display("tb_misc: reset synchronizer failed %0d checks", sync_errors);
    for (int i = 0; i < Arbiters; i++) begin
      total_errors += errors[i];
      total_grants += grants[i];
      if (grants[i] < 1000) begin
        $display("tb_misc: arbiter %0d gave only %0d grants", i, grants[i]);
        total_errors++;
      end
    end
    if (total_errors == 0) begin
      $display("common_misc: %0d grants, 50 reset cycles, 0 errors: PASS", total_grants);
      $finish;
    end else begin
      $display("common_misc: %0d grants, %0d errors: FAIL", total_grants, total_errors);
      $fatal(1);
    end
  end

endmodule
