// Bounded-wait proof harness of the switch matcher, with free VOQ pushes, port room and slot table

module fv_ms_sched
  import dm_tbr_pkg::*;
#(
    parameter int unsigned CLIENTS = 3,
    parameter int unsigned DEPTH   = 4,
    parameter int unsigned SLOTS   = SCHEDULE_SLOTS
) (
    input logic clk_i,
    input logic [CLIENTS-1:0][AXI_PORTS-1:0] push_i,
    input logic [AXI_PORTS-1:0] room_i,
    input logic [SLOTS-1:0][CLIENTS-1:0] owner_i
);

  localparam int unsigned CountW = $clog2(DEPTH + 1);
  localparam int unsigned WaitW = 7;
  localparam int unsigned ClientW = (CLIENTS > 1) ? $clog2(CLIENTS) : 1;

  logic init_q = 1'b1;
  logic rst_q = 1'b0;
  logic rst_n;
  logic [SLOTS-1:0][CLIENTS-1:0] owner_q;
  logic [CLIENTS-1:0][AXI_PORTS-1:0][CountW-1:0] count_q;
  logic [CLIENTS-1:0][AXI_PORTS-1:0][WaitW-1:0] wait_q;
  logic [AXI_PORTS-1:0] xfer;
  logic [AXI_PORTS-1:0][ClientW-1:0] xfer_client;
  logic [CLIENTS-1:0][AXI_PORTS-1:0] wait_open;
  logic [CLIENTS-1:0][AXI_PORTS-1:0] claim;
  logic busy;

  // The counters clear and the matcher stays in reset for two clocks. Released at the first
  // edge, the matcher's assertions would sample the counters' power-up values in that clock.
  assign rst_n = rst_q;

  dm_ms_sched #(
      .CLIENTS(CLIENTS),
      .COUNT_W(CountW),
      .SLOTS  (SLOTS)
  ) dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .owner_i      (owner_i),
      .count_i      (count_q),
      .room_i       (room_i),
      .xfer_valid_o (xfer),
      .xfer_client_o(xfer_client),
      .wait_open_o  (wait_open),
      .claim_o      (claim),
      .busy_o       (busy)
  );

  // Reset in the first two cycles, then a fixed slot table with one owner at most per slot
  always_ff @(posedge clk_i) begin
    init_q  <= 1'b0;
    rst_q   <= !init_q;
    owner_q <= owner_i;
    if (!init_q) begin
      assume (owner_i == owner_q);
    end
    for (int unsigned k = 0; k < SLOTS; k++) begin
      assume ((owner_i[k] & (owner_i[k] - 1'b1)) == '0);
    end
  end

  // VOQ fill levels
  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < CLIENTS; c++) begin
      for (int unsigned p = 0; p < AXI_PORTS; p++) begin
        logic pop;
        logic push;
        pop  = xfer[p] && (xfer_client[p] == ClientW'(c));
        push = push_i[c][p] && (count_q[c][p] < CountW'(DEPTH));
        if (!rst_n) begin
          count_q[c][p] <= '0;
        end else begin
          count_q[c][p] <= count_q[c][p] + CountW'(push) - CountW'(pop);
        end
        if (rst_n && pop) begin
          assert (count_q[c][p] != '0);
        end
      end
    end
  end

  // Bound of each client: 2 * (16 - share) + clients with a share
  logic [CLIENTS-1:0][WaitW-1:0] bound;
  always_comb begin
    int unsigned holders;
    holders = 0;
    for (int unsigned c = 0; c < CLIENTS; c++) begin
      int unsigned slots;
      slots = 0;
      for (int unsigned k = 0; k < SLOTS; k++) slots += owner_q[k][c];
      if (slots != 0) holders++;
    end
    for (int unsigned c = 0; c < CLIENTS; c++) begin
      int unsigned slots;
      slots = 0;
      for (int unsigned k = 0; k < SLOTS; k++) slots += owner_q[k][c];
      bound[c] = WaitW'(2 * (SLOTS - slots) + holders);
    end
  end

  // Wait counters, as in the matcher's own check
  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < CLIENTS; c++) begin
      for (int unsigned p = 0; p < AXI_PORTS; p++) begin
        if (!rst_n || claim[c][p]) begin
          wait_q[c][p] <= '0;
        end else if (wait_open[c][p]) begin
          if (wait_q[c][p] <= bound[c]) begin
            wait_q[c][p] <= wait_q[c][p] + WaitW'(1);
          end
        end else if (room_i[p]) begin
          wait_q[c][p] <= '0;
        end
        if (rst_n) begin
          assert (wait_q[c][p] <= bound[c]);
        end
      end
    end
  end

  // Inductive strengthening. Each counted wait cycle either moves the port's grant pointer past
  // another client's slot or spends a refusal, which leaves the refusing client's accept pointer
  // on the port. So the wait plus twice the other clients' slots ahead of the pointer plus the
  // clients whose accept pointer is on the other port never exceeds the bound.
  logic [CLIENTS-1:0][AXI_PORTS-1:0][WaitW-1:0] rank;
  logic [CLIENTS-1:0][SLOTS-1:0] mine;
  logic [SLOTS-1:0] owned;
  logic [CLIENTS-1:0] holder;

  always_comb begin
    owned = '0;
    for (int unsigned k = 0; k < SLOTS; k++) begin
      owned[k] = (owner_q[k] != '0);
      for (int unsigned c = 0; c < CLIENTS; c++) mine[c][k] = owner_q[k][c];
    end
    for (int unsigned c = 0; c < CLIENTS; c++) holder[c] = (mine[c] != '0);
  end

  always_comb begin
    for (int unsigned c = 0; c < CLIENTS; c++) begin
      for (int unsigned p = 0; p < AXI_PORTS; p++) begin
        logic [2*SLOTS-1:0] start;
        logic [2*SLOTS-1:0] upper;
        logic [2*SLOTS-1:0] reach;
        logic [  SLOTS-1:0] interval;
        logic [  WaitW-1:0] ahead;
        logic [  WaitW-1:0] armed;
        // Slots from the pointer up to the client's next own slot, over two turns
        start = (2 * SLOTS)'(1) << dut.gptr_q[p];
        upper = {mine[c], mine[c]} & ~(start - 1'b1);
        reach = (upper & (~upper + 1'b1)) - start;
        interval = reach[SLOTS-1:0] | reach[2*SLOTS-1:SLOTS];
        ahead = '0;
        for (int unsigned k = 0; k < SLOTS; k++) begin
          ahead = ahead + WaitW'(interval[k] && owned[k] && !mine[c][k]);
        end
        armed = '0;
        for (int unsigned d = 0; d < CLIENTS; d++) begin
          armed = armed + WaitW'(holder[d] && !dut.aptr_q[d][p]);
        end
        rank[c][p] = 2 * ahead + armed;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      for (int unsigned c = 0; c < CLIENTS; c++) begin
        logic [AXI_PORTS-1:0] aptr;
        logic [AXI_PORTS-1:0] b_aptr;
        aptr   = dut.aptr_q[c];
        b_aptr = dut.b_aptr_q[c];
        assert ((aptr != '0) && ((aptr & (aptr - 1'b1)) == '0));
        assert ((b_aptr != '0) && ((b_aptr & (b_aptr - 1'b1)) == '0));
        assert ((dut.b_m1_q[c] & (dut.b_m1_q[c] - 1'b1)) == '0);
        assert ((dut.c_match_q[c] & (dut.c_match_q[c] - 1'b1)) == '0);
        for (int unsigned p = 0; p < AXI_PORTS; p++) begin
          logic [CountW:0] taken;
          taken = (CountW + 1)'(dut.c_match_q[c][p]) + (CountW + 1)'(dut.b_m1_q[c][p]);
          assert ((CountW + 1)'(count_q[c][p]) >= taken);
          if (dut.req2[c][p]) begin
            assert ((CountW + 1)'(count_q[c][p]) >= taken + 2);
          end
          if (dut.has_slot[c]) begin
            assert ((WaitW + 1)'(wait_q[c][p]) + (WaitW + 1)'(rank[c][p]) <=
                    (WaitW + 1)'(bound[c]));
          end
        end
      end
    end
  end

  // One client per port in the pipeline registers
  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      for (int unsigned p = 0; p < AXI_PORTS; p++) begin
        logic [CLIENTS-1:0] b_col;
        logic [CLIENTS-1:0] c_col;
        for (int unsigned c = 0; c < CLIENTS; c++) begin
          b_col[c] = dut.b_m1_q[c][p];
          c_col[c] = dut.c_match_q[c][p];
        end
        assert ((b_col & (b_col - 1'b1)) == '0);
        assert ((c_col & (c_col - 1'b1)) == '0);
      end
    end
  end

  // One port per client and one client per port in every transfer
  always_ff @(posedge clk_i) begin
    if (rst_n && (xfer == '1)) begin
      assert (xfer_client[0] != xfer_client[1]);
    end
  end

endmodule
