// Free list of N indices with a registered head and two push ports.
//
// After reset the indices 0 to N-1 come from a counter, so nothing depends on the ring's
// contents, and indices given back go through a flop ring. The head register always offers the
// next index, and a pop loads the following one at the same edge.

`include "dm_assert.svh"

module dm_scoreboard_freelist #(
    parameter int unsigned N = 128,
    localparam int unsigned IndexWidth = $clog2(N),
    localparam int unsigned CountWidth = $clog2(N + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                  push0_i,
    input logic [IndexWidth-1:0] push0_data_i,
    input logic                  push1_i,
    input logic [IndexWidth-1:0] push1_data_i,

    input  logic                  pop_i,
    output logic                  avail_o,
    output logic [IndexWidth-1:0] head_o
);

  logic [IndexWidth-1:0] ring_q       [N];
  logic [IndexWidth-1:0] wr_ptr_q;
  logic [IndexWidth-1:0] rd_ptr_q;
  logic [CountWidth-1:0] ring_count_q;
  logic [CountWidth-1:0] fresh_q;
  logic                  head_valid_q;
  logic [IndexWidth-1:0] head_q;

  logic                  load;
  logic                  take_fresh;
  logic                  take_ring;
  logic [CountWidth-1:0] pushes;

  assign avail_o    = head_valid_q;
  assign head_o     = head_q;
  assign load       = !head_valid_q || pop_i;
  assign take_fresh = load && (fresh_q < CountWidth'(N));
  assign take_ring  = load && !take_fresh && (ring_count_q != '0);
  assign pushes     = CountWidth'(push0_i) + CountWidth'(push1_i);

  // Head and counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      head_q       <= '0;
      fresh_q      <= '0;
      rd_ptr_q     <= '0;
      wr_ptr_q     <= '0;
      ring_count_q <= '0;
    end else begin
      if (load) begin
        head_valid_q <= take_fresh || take_ring;
        if (take_fresh) begin
          head_q  <= IndexWidth'(fresh_q);
          fresh_q <= fresh_q + 1'b1;
        end else if (take_ring) begin
          head_q   <= ring_q[rd_ptr_q];
          rd_ptr_q <= rd_ptr_q + 1'b1;
        end
      end
      wr_ptr_q     <= wr_ptr_q + IndexWidth'(pushes);
      ring_count_q <= ring_count_q + pushes - CountWidth'(take_ring);
    end
  end

  // Ring writes; a lone push on port 1 takes the first place
  always_ff @(posedge clk_i) begin
    if (push0_i) begin
      ring_q[wr_ptr_q] <= push0_data_i;
    end
    if (push1_i) begin
      ring_q[push0_i?wr_ptr_q+1'b1 : wr_ptr_q] <= push1_data_i;
    end
  end

  // Checks
  `DM_ASSERT_NEVER(a_pop_empty, pop_i && !head_valid_q)
  `DM_ASSERT(
      a_conserved,
      (CountWidth + 1)'(ring_count_q) + (CountWidth + 1)'(head_valid_q) + (CountWidth + 1)'(N) - (CountWidth + 1)'(fresh_q) <= (CountWidth + 1)'(N))
  `DM_ASSERT_KNOWN(a_ctrl_known, {push0_i, push1_i, pop_i})

endmodule
