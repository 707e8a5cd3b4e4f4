// Simulation model of a 1R1W register-file macro with a bit write mask

module dm_model_regfile #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned AddrWidth = $clog2(DEPTH)
) (
    input  logic                 rclk,
    input  logic                 ren_in,
    input  logic [AddrWidth-1:0] raddr_in,
    output logic [    WIDTH-1:0] rdata_out,
    input  logic                 wclk,
    input  logic                 wen_in,
    input  logic [AddrWidth-1:0] waddr_in,
    input  logic [    WIDTH-1:0] wdata_in,
    input  logic [    WIDTH-1:0] wmask_in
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

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Both ports on one clock read the word before the write
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule
