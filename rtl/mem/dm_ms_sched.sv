// Weighted iSLIP matcher of one direction (reads or writes) over the two AXI ports.
//
// A new match starts every cycle. Stage A runs the first request-grant-accept iteration and
// moves the pointers, stage B runs the second iteration a cycle later on the clients and ports
// that A left unmatched, and stage C hands the match to the datapath, which pops the VOQs and
// fills the port queues. Lines claimed by the matches in B and C are not offered to A again. B
// only takes a line from a VOQ that still holds another one, so the first iteration always finds
// a line behind every request that B might take.

`include "dm_assert.svh"

module dm_ms_sched
  import dm_tbr_pkg::*;
#(
    parameter  int unsigned CLIENTS = 3,
    parameter  int unsigned COUNT_W = 3,
    localparam int unsigned ClientW = (CLIENTS > 1) ? $clog2(CLIENTS) : 1,
    parameter  int unsigned SLOTS   = SCHEDULE_SLOTS,
    localparam int unsigned SlotW   = $clog2(SLOTS),
    localparam int unsigned Ports   = AXI_PORTS
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [SLOTS-1:0][CLIENTS-1:0] owner_i,
    input logic [CLIENTS-1:0][Ports-1:0][COUNT_W-1:0] count_i,
    input logic [Ports-1:0] room_i,

    output logic [Ports-1:0]              xfer_valid_o,
    output logic [Ports-1:0][ClientW-1:0] xfer_client_o,

    // Wait and claim of each VOQ, for the bounded-wait checks
    output logic [CLIENTS-1:0][Ports-1:0] wait_open_o,
    output logic [CLIENTS-1:0][Ports-1:0] claim_o,

    output logic busy_o
);

  typedef logic [SLOTS-1:0] slots_t;
  typedef logic [CLIENTS-1:0] clients_t;
  typedef logic [Ports-1:0] ports_t;

  `DM_STATIC_ASSERT(gen_ports_check, Ports == 2)
  `DM_STATIC_ASSERT(gen_slots_check, SLOTS >= 2 && (1 << SlotW) == SLOTS)

  // First set bit at or after the pointer, in cyclic order
  function automatic slots_t first_from(slots_t req, logic [SlotW-1:0] ptr);
    slots_t upper;
    slots_t upper_mask;
    upper_mask = ~((slots_t'(1) << ptr) - slots_t'(1));
    upper = req & upper_mask;
    if (upper != '0) begin
      return upper & (~upper + slots_t'(1));
    end
    return req & (~req + slots_t'(1));
  endfunction

  function automatic logic [SlotW-1:0] slot_index(slots_t onehot);
    logic [SlotW-1:0] index;
    index = '0;
    for (int unsigned k = 0; k < SLOTS; k++) begin
      if (onehot[k]) begin
        index = index | SlotW'(k);
      end
    end
    return index;
  endfunction

  function automatic logic [ClientW-1:0] client_index(clients_t onehot);
    logic [ClientW-1:0] index;
    index = '0;
    for (int unsigned c = 0; c < CLIENTS; c++) begin
      if (onehot[c]) begin
        index = index | ClientW'(c);
      end
    end
    return index;
  endfunction

  function automatic clients_t slot_owner(slots_t onehot, logic [SLOTS-1:0][CLIENTS-1:0] owner);
    clients_t result;
    result = '0;
    for (int unsigned k = 0; k < SLOTS; k++) begin
      if (onehot[k]) begin
        result = result | owner[k];
      end
    end
    return result;
  endfunction

  // Pipeline state
  logic [Ports-1:0][SlotW-1:0] gptr_q;
  ports_t [CLIENTS-1:0] aptr_q;
  logic [CLIENTS-1:0][Ports-1:0] b_req_q;
  logic [CLIENTS-1:0][Ports-1:0] b_m1_q;
  logic [Ports-1:0][SlotW-1:0] b_gptr_q;
  ports_t [CLIENTS-1:0] b_aptr_q;
  logic [CLIENTS-1:0][Ports-1:0] c_match_q;

  // Clients with a slot
  clients_t has_slot;
  always_comb begin
    has_slot = '0;
    for (int unsigned k = 0; k < SLOTS; k++) begin
      has_slot = has_slot | owner_i[k];
    end
  end

  // Stage B requests, also the lines B may still take from A
  logic [CLIENTS-1:0][Ports-1:0] req2;
  clients_t b_client_free;
  ports_t b_port_free;

  always_comb begin
    b_port_free = '1;
    for (int unsigned c = 0; c < CLIENTS; c++) begin
      b_client_free[c] = (b_m1_q[c] == '0);
      b_port_free = b_port_free & ~b_m1_q[c];
    end
    for (int unsigned c = 0; c < CLIENTS; c++) begin
      for (int unsigned p = 0; p < Ports; p++) begin
        req2[c][p] = b_req_q[c][p] && b_client_free[c] && b_port_free[p];
      end
    end
  end

  // Stage A requests
  logic [CLIENTS-1:0][Ports-1:0] req1;
  logic [CLIENTS-1:0][Ports-1:0] second;
  logic [CLIENTS-1:0][Ports-1:0] untaken;

  always_comb begin
    for (int unsigned c = 0; c < CLIENTS; c++) begin
      for (int unsigned p = 0; p < Ports; p++) begin
        logic [COUNT_W:0] taken;
        logic [COUNT_W:0] level;
        taken = (COUNT_W + 1)'(c_match_q[c][p]) + (COUNT_W + 1)'(b_m1_q[c][p]);
        level = (COUNT_W + 1)'(count_i[c][p]);
        untaken[c][p] = room_i[p] && (level > taken);
        req1[c][p] = room_i[p] && (level > taken + (COUNT_W + 1)'(req2[c][p]));
        second[c][p] = room_i[p] && (level > taken + (COUNT_W + 1)'(req2[c][p]) + 1'b1);
      end
    end
  end

  // Stage A grants
  ports_t [CLIENTS-1:0] grant1;
  logic [Ports-1:0] slot_grant1;
  logic [Ports-1:0][SlotW-1:0] grant1_slot;

  always_comb begin
    for (int unsigned p = 0; p < Ports; p++) begin
      slots_t   slot_req;
      slots_t   first;
      clients_t winner;
      clients_t req_col;
      clients_t fallback;
      for (int unsigned c = 0; c < CLIENTS; c++) begin
        req_col[c] = req1[c][p];
      end
      for (int unsigned k = 0; k < SLOTS; k++) begin
        slot_req[k] = |(owner_i[k] & req_col);
      end
      first = first_from(slot_req, gptr_q[p]);
      winner = slot_owner(first, owner_i);
      fallback = req_col & (~req_col + clients_t'(1));
      grant1_slot[p] = slot_index(first);
      slot_grant1[p] = (slot_req != '0);
      for (int unsigned c = 0; c < CLIENTS; c++) begin
        grant1[c][p] = slot_grant1[p] ? winner[c] : fallback[c];
      end
    end
  end

  // Stage A accepts
  logic [CLIENTS-1:0][Ports-1:0] m1;

  always_comb begin
    for (int unsigned c = 0; c < CLIENTS; c++) begin
      if (grant1[c] == '1) begin
        m1[c] = aptr_q[c];
      end else begin
        m1[c] = grant1[c];
      end
    end
  end

  // Pointers move on first-iteration accepts only
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gptr_q <= '0;
      aptr_q <= '{default: ports_t'(1)};
    end else begin
      for (int unsigned p = 0; p < Ports; p++) begin
        logic accepted;
        accepted = 1'b0;
        for (int unsigned c = 0; c < CLIENTS; c++) begin
          accepted = accepted | m1[c][p];
        end
        if (accepted && slot_grant1[p]) begin
          gptr_q[p] <= grant1_slot[p] + SlotW'(1);
        end
      end
      for (int unsigned c = 0; c < CLIENTS; c++) begin
        if (m1[c] != '0) begin
          aptr_q[c] <= ~m1[c];
        end
      end
    end
  end

  // Stage A to B
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_req_q  <= '0;
      b_m1_q   <= '0;
      b_gptr_q <= '0;
      b_aptr_q <= '{default: ports_t'(1)};
    end else begin
      b_req_q  <= second;
      b_m1_q   <= m1;
      b_gptr_q <= gptr_q;
      b_aptr_q <= aptr_q;
    end
  end

  // Stage B grants
  ports_t [CLIENTS-1:0] grant2;

  always_comb begin
    for (int unsigned p = 0; p < Ports; p++) begin
      slots_t   slot_req;
      slots_t   first;
      clients_t winner;
      clients_t req_col;
      clients_t fallback;
      for (int unsigned c = 0; c < CLIENTS; c++) begin
        req_col[c] = req2[c][p];
      end
      for (int unsigned k = 0; k < SLOTS; k++) begin
        slot_req[k] = |(owner_i[k] & req_col);
      end
      first = first_from(slot_req, b_gptr_q[p]);
      winner = slot_owner(first, owner_i);
      fallback = req_col & (~req_col + clients_t'(1));
      for (int unsigned c = 0; c < CLIENTS; c++) begin
        grant2[c][p] = (slot_req != '0) ? winner[c] : fallback[c];
      end
    end
  end

  // Stage B accepts and the final match
  logic [CLIENTS-1:0][Ports-1:0] m2;
  logic [CLIENTS-1:0][Ports-1:0] match;

  always_comb begin
    for (int unsigned c = 0; c < CLIENTS; c++) begin
      if (grant2[c] == '1) begin
        m2[c] = b_aptr_q[c];
      end else begin
        m2[c] = grant2[c];
      end
      match[c] = b_m1_q[c] | m2[c];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_match_q <= '0;
    end else begin
      c_match_q <= match;
    end
  end

  // Stage C: transfer
  always_comb begin
    for (int unsigned p = 0; p < Ports; p++) begin
      clients_t col;
      for (int unsigned c = 0; c < CLIENTS; c++) begin
        col[c] = c_match_q[c][p];
      end
      xfer_valid_o[p]  = (col != '0);
      xfer_client_o[p] = client_index(col);
    end
  end

  // Wait observation
  always_comb begin
    for (int unsigned c = 0; c < CLIENTS; c++) begin
      for (int unsigned p = 0; p < Ports; p++) begin
        wait_open_o[c][p] = untaken[c][p] && has_slot[c];
        claim_o[c][p] = m1[c][p] || m2[c][p];
      end
    end
  end

  assign busy_o = (b_req_q != '0) || (c_match_q != '0);

  // Checks
  for (genvar c = 0; c < CLIENTS; c++) begin : gen_client_check
    `DM_ASSERT(a_m1_one_port, $onehot0(m1[c]))
    `DM_ASSERT(a_match_one_port, $onehot0(match[c]))
    `DM_ASSERT_NEVER(a_m1_m2_overlap, (b_m1_q[c] != '0) && (m2[c] != '0))
    for (genvar p = 0; p < Ports; p++) begin : gen_port_check
      `DM_ASSERT_IMPL(a_xfer_has_line, c_match_q[c][p], count_i[c][p] != '0)
      `DM_ASSERT_IMPL(a_m1_requested, m1[c][p], req1[c][p])
      `DM_ASSERT(a_line_behind_request, untaken[c][p] == req1[c][p])
      `DM_ASSERT(a_taken_bound, count_i[c][p] >= COUNT_W'(c_match_q[c][p]) + COUNT_W'(b_m1_q[c][p]))
      `DM_ASSERT_IMPL(a_m2_requested, m2[c][p], req2[c][p])
    end
  end
  for (genvar p = 0; p < Ports; p++) begin : gen_port_check
    clients_t m1_col;
    clients_t match_col;
    for (genvar c = 0; c < CLIENTS; c++) begin : gen_col
      assign m1_col[c] = m1[c][p];
      assign match_col[c] = match[c][p];
    end
    `DM_ASSERT(a_m1_one_client, $onehot0(m1_col))
    `DM_ASSERT(a_match_one_client, $onehot0(match_col))
  end
  `DM_ASSERT_KNOWN(a_inputs_known, {count_i, room_i, owner_i})

`ifndef SYNTHESIS
  // Bounded wait: a client with a slot and an untaken line for a port with room is matched to
  // that port within 2 * (16 - share) + N such cycles, N being the clients with a slot
  localparam int unsigned WaitW = $clog2(2 * SLOTS + CLIENTS + 2);
  logic [CLIENTS-1:0][Ports-1:0][WaitW-1:0] wait_q;
  logic [CLIENTS-1:0][WaitW-1:0] wait_bound;

  always_comb begin
    logic [WaitW-1:0] holders;
    holders = '0;
    for (int unsigned c = 0; c < CLIENTS; c++) begin
      holders = holders + WaitW'(has_slot[c]);
    end
    for (int unsigned c = 0; c < CLIENTS; c++) begin
      logic [WaitW-1:0] share;
      share = '0;
      for (int unsigned k = 0; k < SLOTS; k++) begin
        share = share + WaitW'(owner_i[k][c]);
      end
      wait_bound[c] = WaitW'(2 * SLOTS) - 2 * share + holders;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int unsigned c = 0; c < CLIENTS; c++) begin
        for (int unsigned p = 0; p < Ports; p++) begin
          if (claim_o[c][p] || !has_slot[c]) begin
            wait_q[c][p] <= '0;
          end else if (wait_open_o[c][p]) begin
            if (wait_q[c][p] <= wait_bound[c]) begin
              wait_q[c][p] <= wait_q[c][p] + WaitW'(1);
            end
          end else if (room_i[p]) begin
            wait_q[c][p] <= '0;
          end
        end
      end
    end
  end

  for (genvar c = 0; c < CLIENTS; c++) begin : gen_wait_check
    for (genvar p = 0; p < Ports; p++) begin : gen_port
      `DM_ASSERT(a_bounded_wait, wait_q[c][p] <= wait_bound[c])
    end
  end
`endif

endmodule
