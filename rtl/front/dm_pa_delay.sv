// Delay line that moves on en_i, to line operands up with the FP32 unit latencies.

module dm_pa_delay #(
    parameter type T = logic,
    parameter int unsigned DEPTH = 1,
    parameter bit RESET = 1'b0
) (
    input  logic clk_i,
    // Only the reset variant uses the reset
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic en_i,
    input  T     data_i,
    output T     data_o
);

  if (DEPTH == 0) begin : gen_wire
    assign data_o = data_i;
  end else begin : gen_stages
    T stage_q[DEPTH];

    if (RESET) begin : gen_reset
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          for (int unsigned i = 0; i < DEPTH; i++) begin
            stage_q[i] <= '0;
          end
        end else if (en_i) begin
          stage_q[0] <= data_i;
          for (int unsigned i = 1; i < DEPTH; i++) begin
            stage_q[i] <= stage_q[i-1];
          end
        end
      end
    end else begin : gen_plain
      always_ff @(posedge clk_i) begin
        if (en_i) begin
          stage_q[0] <= data_i;
          for (int unsigned i = 1; i < DEPTH; i++) begin
            stage_q[i] <= stage_q[i-1];
          end
        end
      end
    end

    assign data_o = stage_q[DEPTH-1];
  end

endmodule
