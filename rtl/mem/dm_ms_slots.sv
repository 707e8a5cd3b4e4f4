// Slot table of the switch schedule, rebuilt from the shares every cycle.
//
// Slots are handed out in client order, so client c owns the slots from the sum of the shares
// before it up to that sum plus its own share. Both steps are registered, and slots past 16 or
// past the sum of the shares have no owner.

`include "dm_assert.svh"

module dm_ms_slots
  import dm_tbr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [NUM_CLIENTS-1:0][SHARE_W-1:0] share_i,

    output logic [SCHEDULE_SLOTS-1:0][NUM_CLIENTS-1:0] owner_o
);

  localparam int unsigned SumW = SHARE_W + 3;

  logic [NUM_CLIENTS-1:0][SumW-1:0] start_d;
  logic [NUM_CLIENTS-1:0][SumW-1:0] start_q;
  logic [NUM_CLIENTS-1:0][SumW-1:0] stop_q;
  logic [SCHEDULE_SLOTS-1:0][NUM_CLIENTS-1:0] owner_d;
  logic [SCHEDULE_SLOTS-1:0][NUM_CLIENTS-1:0] owner_q;

  // Prefix sums of the shares
  always_comb begin
    logic [SumW-1:0] sum;
    sum = '0;
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      start_d[c] = sum;
      sum = sum + SumW'(share_i[c]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= '0;
      stop_q  <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
        start_q[c] <= start_d[c];
        stop_q[c]  <= start_d[c] + SumW'(share_i[c]);
      end
    end
  end

  // Slot owners
  always_comb begin
    for (int unsigned k = 0; k < SCHEDULE_SLOTS; k++) begin
      for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
        owner_d[k][c] = (SumW'(k) >= start_q[c]) && (SumW'(k) < stop_q[c]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q <= '0;
    end else begin
      owner_q <= owner_d;
    end
  end

  assign owner_o = owner_q;

  // Checks
  for (genvar k = 0; k < SCHEDULE_SLOTS; k++) begin : gen_check
    `DM_ASSERT(a_owner_onehot, $onehot0(owner_q[k]))
  end
  `DM_ASSERT_KNOWN(a_share_known, share_i)

endmodule
