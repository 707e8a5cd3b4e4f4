// Round-robin arbiter.
//
// The grant goes to the first requester at or after the priority pointer,
// wrapping around. The pointer moves just past the granted requester only in
// cycles with advance_i, so a grant can be held while the winner is stalled.

`include "dm_assert.svh"

module dm_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IndexWidth = (N > 1) ? $clog2(N) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [N-1:0] req_i,
    input  logic         advance_i,
    output logic [N-1:0] gnt_o
);

  logic [IndexWidth-1:0] ptr_q;
  logic [IndexWidth-1:0] gnt_index;
  logic [N-1:0] upper_mask;
  logic [N-1:0] req_upper;
  logic [N-1:0] gnt_upper;
  logic [N-1:0] gnt_any;

  // Requesters at or after the pointer
  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      upper_mask[i] = (IndexWidth'(i) >= ptr_q);
    end
  end

  // Lowest set bit of each candidate set
  assign req_upper = req_i & upper_mask;
  assign gnt_upper = req_upper & (~req_upper + 1'b1);
  assign gnt_any   = req_i & (~req_i + 1'b1);
  assign gnt_o     = (|req_upper) ? gnt_upper : gnt_any;

  always_comb begin
    gnt_index = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (gnt_o[i]) begin
        gnt_index = gnt_index | IndexWidth'(i);
      end
    end
  end

  // Priority pointer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q <= '0;
    end else if (advance_i && (|req_i)) begin
      ptr_q <= (gnt_index == IndexWidth'(N - 1)) ? '0 : gnt_index + 1'b1;
    end
  end

  // Checks
  `DM_ASSERT(a_gnt_onehot, $onehot0(gnt_o))
  `DM_ASSERT(a_gnt_requested, (gnt_o & ~req_i) == '0)
  `DM_ASSERT_IMPL(a_gnt_any, |req_i, |gnt_o)
  `DM_ASSERT_KNOWN(a_ctrl_known, {req_i, advance_i})

endmodule
