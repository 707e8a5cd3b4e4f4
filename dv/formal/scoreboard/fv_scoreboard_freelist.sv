// Proof harness of the free list at a small size, with every input free

module fv_scoreboard_freelist #(
    parameter int unsigned N = 4,
    localparam int unsigned IndexWidth = $clog2(N)
) (
    input logic                  clk_i,
    input logic                  push0_i,
    input logic [IndexWidth-1:0] push0_data_i,
    input logic                  push1_i,
    input logic [IndexWidth-1:0] push1_data_i,
    input logic                  pop_i
);

  logic init_q = 1'b1;
  logic rst_n;
  logic avail;
  logic [IndexWidth-1:0] head;

  // Reset in the first cycle only
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  assign rst_n = !init_q;

  dm_scoreboard_freelist #(
      .N(N)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .push0_i     (push0_i),
      .push0_data_i(push0_data_i),
      .push1_i     (push1_i),
      .push1_data_i(push1_data_i),
      .pop_i       (pop_i),
      .avail_o     (avail),
      .head_o      (head)
  );

  fv_freelist_check #(
      .N(N)
  ) u_check (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .push0_i     (push0_i),
      .push0_data_i(push0_data_i),
      .push1_i     (push1_i),
      .push1_data_i(push1_data_i),
      .pop_i       (pop_i),
      .avail_o     (avail),
      .head_o      (head)
  );

endmodule
