// No beat reaches the list writer's allocation stage before a ring reset

module dm_lemma (
    input logic clk_i,
    input logic rst_ni
);

  logic seen_q;

  // Ring reset since the last reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= 1'b0;
    end else if (u_dut.ring_reset) begin
      seen_q <= 1'b1;
    end
  end

  // job_has_rec_q is read only beside a valid allocation-stage beat, and a ring reset clears it
  always_comb begin
    if (rst_ni) begin
      assert (!u_dut.u_hits.s4_valid_q || seen_q);
    end
  end

endmodule
