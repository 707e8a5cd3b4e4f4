// Round-robin arbiter.
//
// The grant goes to the first requester at or after the priority pointer,
// wrapping around. The pointer moves just past the granted requester only in
// cycles with advance_i, so a grant can be held while the winner is stalled.
// The pointer is kept as a mask of the requesters at or after it, and the
// first-one searches are prefix ORs of log depth, so wide arbiters carry no
// ripple chain from the pointer to the grant.

`include "dm_assert.svh"

module dm_rr_arb #(
    parameter int unsigned N = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [N-1:0] req_i,
    input  logic         advance_i,
    output logic [N-1:0] gnt_o
);

  logic [N-1:0] upper_q;
  logic [N-1:0] req_upper;
  logic [N-1:0] upper_seen;
  logic [N-1:0] any_seen;
  logic [N-1:0] gnt_seen;

  // Inclusive prefix OR, bit i set when any bit at or below i is set
  function automatic logic [N-1:0] prefix_or(logic [N-1:0] bits);
    logic [N-1:0] result;
    result = bits;
    for (int unsigned step = 1; step < N; step = step * 2) begin
      result = result | (result << step);
    end
    return result;
  endfunction

  // Lowest requester at or after the pointer, else the lowest overall
  assign req_upper  = req_i & upper_q;
  assign upper_seen = prefix_or(req_upper);
  assign any_seen   = prefix_or(req_i);
  assign gnt_o      = upper_seen[N-1] ? (req_upper & ~(upper_seen << 1)) : (req_i & ~(any_seen << 1));
  assign gnt_seen   = prefix_or(gnt_o);

  // Priority mask, all ones for a pointer at zero
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upper_q <= '1;
    end else if (advance_i && (|req_i)) begin
      upper_q <= gnt_o[N-1] ? '1 : (gnt_seen << 1);
    end
  end

  // Checks
  `DM_ASSERT(a_gnt_onehot, $onehot0(gnt_o))
  `DM_ASSERT(a_gnt_requested, (gnt_o & ~req_i) == '0)
  `DM_ASSERT_IMPL(a_gnt_any, |req_i, |gnt_o)
  `DM_ASSERT(a_mask_thermometer, (upper_q & (upper_q - 1'b1)) == (upper_q << 1))
  `DM_ASSERT_KNOWN(a_ctrl_known, {req_i, advance_i})

endmodule
