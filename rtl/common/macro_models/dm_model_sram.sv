// Simulation model of a single-port SRAM macro without write mask

module dm_model_sram #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned AddrWidth = $clog2(DEPTH)
) (
    input  logic                 clk,
    input  logic                 ce_in,
    input  logic                 we_in,
    input  logic [AddrWidth-1:0] addr_in,
    input  logic [    WIDTH-1:0] wd_in,
    output logic [    WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  // Power-up contents are random
  initial begin
    logic [WIDTH-1:0] fill;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      // One draw per 32 bits keeps the unrolled start-up code small
      for (int unsigned b = 0; b < WIDTH; b += 32) begin
        fill = WIDTH'({fill, 32'($urandom)});
      end
      mem[i] = fill;
    end
  end

  // A write cycle returns the old word
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end
      rd_out <= mem[addr_in];
    end
  end

endmodule
