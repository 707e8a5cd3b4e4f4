// Two-entry skid buffer that registers both the valid/data and the ready path.
//
// Data moves through the output register while the sink takes it. When the
// sink stalls, the beat accepted in that cycle parks in the skid register and
// in_ready_o drops the next cycle, so in_ready_o comes straight from a flop.

`include "dm_assert.svh"

module dm_skid #(
    parameter type T = logic [7:0]
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic in_valid_i,
    output logic in_ready_o,
    input  T     in_data_i,

    output logic out_valid_o,
    input  logic out_ready_i,
    output T     out_data_o
);

  logic out_valid_q;
  T     out_data_q;
  logic skid_valid_q;
  T     skid_data_q;
  logic push;
  logic out_load;

  assign in_ready_o  = !skid_valid_q;
  assign push        = in_valid_i && in_ready_o;
  assign out_load    = !out_valid_q || out_ready_i;
  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q  <= skid_valid_q || push;
      skid_valid_q <= 1'b0;
    end else if (push) begin
      skid_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load) begin
      out_data_q <= skid_valid_q ? skid_data_q : in_data_i;
    end
    if (!out_load && push) begin
      skid_data_q <= in_data_i;
    end
  end

  // Checks
  `DM_ASSERT_IMPL(a_skid_behind_out, skid_valid_q, out_valid_q)
  `DM_ASSERT_KNOWN(a_ctrl_known, {in_valid_i, out_ready_i})
  `DM_ASSERT_STABLE_HS(a_in_stable, in_valid_i, in_ready_o, in_data_i)
  `DM_ASSERT_STABLE_HS(a_out_stable, out_valid_o, out_ready_i, out_data_o)
  `DM_COVER(c_skid_used, skid_valid_q && out_ready_i && in_valid_i)

endmodule
