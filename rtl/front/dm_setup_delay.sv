// Enabled delay line that carries data alongside a fixed-latency pipeline

`include "dm_assert.svh"

module dm_setup_delay #(
    parameter type T = logic [7:0],
    parameter int unsigned DEPTH = 1,
    parameter bit RESET = 1'b0
) (
    input  logic clk_i,
    input  logic rst_ni,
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
            stage_q[i] <= T'(0);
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

  `DM_ASSERT_KNOWN(a_en_known, en_i)

endmodule
