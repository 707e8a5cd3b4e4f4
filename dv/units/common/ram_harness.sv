// Random reads and writes on one RAM wrapper against an array model

module ram_harness #(
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned LANE   = WIDTH,
    parameter int unsigned CYCLES = 50000
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic done_o,
    output int   errors_o,
    output int   checks_o
);

  localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned Lanes = WIDTH / LANE;

  logic                 wr_en;
  logic [AddrWidth-1:0] wr_addr;
  logic [    Lanes-1:0] wr_lane_en;
  logic [    WIDTH-1:0] wr_data;
  logic                 rd_en;
  logic [AddrWidth-1:0] rd_addr;
  logic [    WIDTH-1:0] rd_data;

  dm_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .LANE (LANE)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .wr_en_i     (wr_en),
      .wr_addr_i   (wr_addr),
      .wr_lane_en_i(wr_lane_en),
      .wr_data_i   (wr_data),
      .rd_en_i     (rd_en),
      .rd_addr_i   (rd_addr),
      .rd_data_o   (rd_data)
  );

  logic [WIDTH-1:0] model[DEPTH];
  logic [WIDTH-1:0] known[DEPTH];
  logic [WIDTH-1:0] expect_data;
  logic [WIDTH-1:0] expect_mask;
  bit expect_valid;
  int window_base;
  int window_size;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int unsigned b = 0; b < WIDTH; b += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  function automatic logic [AddrWidth-1:0] random_addr();
    return AddrWidth'(window_base + int'($urandom_range(window_size - 1)));
  endfunction

  // Model update and read check on the values before each edge
  initial begin
    logic [WIDTH-1:0] bits;
    for (int i = 0; i < DEPTH; i++) begin
      known[i] = '0;
    end
    expect_valid = 1'b0;
    forever begin
      @(posedge clk_i);
      if (!rst_ni) continue;
      if (expect_valid) begin
        checks_o++;
        if (((rd_data ^ expect_data) & expect_mask) != '0) begin
          errors_o++;
          if (errors_o <= 5) begin
            $display("ram_harness %0dx%0d: read mismatch at %0t: got %h expected %h mask %h",
                     DEPTH, WIDTH, $time, rd_data, expect_data, expect_mask);
          end
        end
      end
      // A read returns the word from before a write in the same cycle
      expect_valid = rd_en;
      if (expect_valid) begin
        expect_data = model[rd_addr];
        expect_mask = known[rd_addr];
      end
      if (wr_en) begin
        for (int l = 0; l < Lanes; l++) begin
          bits = '0;
          bits[l*LANE+:LANE] = {LANE{wr_lane_en[l]}};
          model[wr_addr] = (model[wr_addr] & ~bits) | (wr_data & bits);
          known[wr_addr] |= bits;
        end
      end
    end
  end

  // Stimulus; a small address window now and then forces collisions
  initial begin
    done_o = 1'b0;
    errors_o = 0;
    checks_o = 0;
    wr_en = 1'b0;
    rd_en = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_lane_en = '0;
    wr_data = '0;
    window_base = 0;
    window_size = DEPTH;
    wait (rst_ni);
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk_i);
      if (cycle % 500 == 0) begin
        window_size = ($urandom_range(2) == 0) ? 1 + int'($urandom_range(3)) : DEPTH;
        if (window_size > DEPTH) window_size = DEPTH;
        window_base = int'($urandom_range(DEPTH - window_size));
      end
      wr_en      = ($urandom_range(2) != 0);
      wr_addr    = random_addr();
      wr_lane_en = ($urandom_range(1) == 0) ? '1 : Lanes'($urandom);
      wr_data    = random_word();
      rd_en      = ($urandom_range(2) != 0);
      rd_addr    = random_addr();
    end
    @(negedge clk_i);
    wr_en = 1'b0;
    rd_en = 1'b0;
    // Read back every address
    for (int a = 0; a < DEPTH; a++) begin
      rd_en   = 1'b1;
      rd_addr = AddrWidth'(a);
      @(negedge clk_i);
    end
    rd_en = 1'b0;
    @(negedge clk_i);
    done_o = 1'b1;
  end

endmodule
