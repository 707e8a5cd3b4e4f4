// Switch matcher proof harness in simulation at full size, under random slot tables and traffic

module tb_ms_sched_check;
  import dm_tbr_pkg::*;

  localparam int unsigned Clients = 3;
  localparam int unsigned Phases = 20;
  localparam int unsigned PhaseCycles = 2500;

  logic clk;
  logic [Clients-1:0][AXI_PORTS-1:0] push;
  logic [AXI_PORTS-1:0] room;
  logic [SCHEDULE_SLOTS-1:0][Clients-1:0] owner;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // The harness resets the matcher in its first clock and asserts the bound and its rank; the
  // matcher's own a_bounded_wait checks the same bound as a concurrent assertion
  fv_ms_sched #(
      .CLIENTS(Clients)
  ) u_harness (
      .clk_i  (clk),
      .push_i (push),
      .room_i (room),
      .owner_i(owner)
  );

  int unsigned push_percent[Clients];
  int unsigned room_percent;
  int unsigned transfers = 0;
  int unsigned longest = 0;

  function automatic logic chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // The seed's slot table: at least two clients own slots, one may own none, and some slots
  // have no owner
  function automatic void new_table();
    int unsigned weight[Clients];
    for (int unsigned c = 0; c < Clients; c++) begin
      weight[c] = 1 + $urandom % 8;
    end
    weight[$urandom%Clients] = chance(50) ? 0 : weight[0];
    for (int unsigned k = 0; k < SCHEDULE_SLOTS; k++) begin
      int unsigned total;
      int unsigned pick;
      owner[k] = '0;
      total = 0;
      for (int unsigned c = 0; c < Clients; c++) total += weight[c];
      if (total != 0 && !chance(10)) begin
        pick = $urandom % total;
        for (int unsigned c = 0; c < Clients; c++) begin
          if (pick < weight[c]) begin
            owner[k][c] = 1'b1;
            break;
          end
          pick -= weight[c];
        end
      end
    end
  endfunction

  function automatic void new_mix();
    for (int unsigned c = 0; c < Clients; c++) begin
      push_percent[c] = chance(50) ? 100 : $urandom % 101;
    end
    room_percent = chance(30) ? 100 : 10 + $urandom % 91;
  endfunction

  // Longest wait seen, as a sign that the traffic pressed on the bound. The counters hold
  // their random power-up values until the harness's first clock.
  always @(posedge clk) begin
    if (u_harness.rst_n) begin
      for (int unsigned c = 0; c < Clients; c++) begin
        for (int unsigned p = 0; p < AXI_PORTS; p++) begin
          if (32'(u_harness.wait_q[c][p]) > longest) longest = 32'(u_harness.wait_q[c][p]);
        end
      end
      for (int unsigned p = 0; p < AXI_PORTS; p++) begin
        if (u_harness.xfer[p]) transfers++;
      end
    end
  end

  initial begin
    push = '0;
    room = '0;
    new_table();

    // The harness holds the table fixed after its reset, so only the traffic mix changes
    for (int unsigned phase = 0; phase < Phases; phase++) begin
      new_mix();
      repeat (PhaseCycles) begin
        @(posedge clk);
        #1;
        for (int unsigned c = 0; c < Clients; c++) begin
          for (int unsigned p = 0; p < AXI_PORTS; p++) begin
            push[c][p] = chance(push_percent[c]);
          end
        end
        for (int unsigned p = 0; p < AXI_PORTS; p++) room[p] = chance(room_percent);
      end
    end

    $display("%0d transfers, longest wait %0d cycles", transfers, longest);
    if (transfers < Phases * PhaseCycles / 4 || longest < 8) begin
      $display("FAIL: the traffic did not load the matcher");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
