// Random requests and advances through one round-robin arbiter against a pointer model

module arb_harness #(
    parameter int unsigned N = 4,
    parameter int unsigned CYCLES = 20000
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic done_o,
    output int   errors_o,
    output int   grants_o
);

  logic [N-1:0] req;
  logic         advance;
  logic [N-1:0] gnt;

  dm_rr_arb #(
      .N(N)
  ) u_dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req),
      .advance_i(advance),
      .gnt_o    (gnt)
  );

  int pointer;
  logic [N-1:0] granted;

  function automatic logic [N-1:0] expected_grant();
    for (int k = 0; k < int'(N); k++) begin
      int i;
      i = (pointer + k) % int'(N);
      if (req[i]) return (N)'(1) << i;
    end
    return '0;
  endfunction

  initial begin
    pointer = 0;
    forever begin
      @(posedge clk_i);
      if (!rst_ni) begin
        pointer = 0;
        continue;
      end
      if (gnt !== expected_grant()) begin
        errors_o++;
        if (errors_o <= 5) begin
          $display("arb_harness %0d: grant %b for requests %b, expected %b at %0t", N, gnt, req,
                   expected_grant(), $time);
        end
      end
      if (advance && req != '0) begin
        granted = expected_grant();
        for (int i = 0; i < int'(N); i++) begin
          if (granted[i]) pointer = (i + 1) % int'(N);
        end
        grants_o++;
      end
    end
  end

  initial begin
    int density;
    done_o = 1'b0;
    errors_o = 0;
    grants_o = 0;
    req = '0;
    advance = 1'b0;
    density = 50;
    wait (rst_ni);
    for (int cycle = 0; cycle < int'(CYCLES); cycle++) begin
      @(negedge clk_i);
      if (cycle % 300 == 0) density = int'($urandom_range(100));
      for (int i = 0; i < int'(N); i++) begin
        req[i] = (int'($urandom_range(99)) < density);
      end
      advance = ($urandom_range(3) != 0);
    end
    @(negedge clk_i);
    done_o = 1'b1;
  end

endmodule
