// Free list properties: an index is handed out only while free, and a free index comes within a clock

module fv_freelist_check #(
    parameter int unsigned N = 128,
    localparam int unsigned IndexWidth = $clog2(N)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                  push0_i,
    input logic [IndexWidth-1:0] push0_data_i,
    input logic                  push1_i,
    input logic [IndexWidth-1:0] push1_data_i,
    input logic                  pop_i,
    input logic                  avail_o,
    input logic [IndexWidth-1:0] head_o
);

  logic [N-1:0] out_q;
  logic [N-1:0] pushed;
  logic [N-1:0] popped;
  logic         starved_q;
  logic         out_head;
  logic         out_push0;
  logic         out_push1;

  always_comb begin
    out_head  = 1'b0;
    out_push0 = 1'b0;
    out_push1 = 1'b0;
    for (int unsigned i = 0; i < N; i++) begin
      pushed[i] = (push0_i && (push0_data_i == IndexWidth'(i))) ||
                  (push1_i && (push1_data_i == IndexWidth'(i)));
      popped[i] = pop_i && (head_o == IndexWidth'(i));
      if (head_o == IndexWidth'(i)) out_head = out_q[i];
      if (push0_data_i == IndexWidth'(i)) out_push0 = out_q[i];
      if (push1_data_i == IndexWidth'(i)) out_push1 = out_q[i];
    end
  end

  // Indices handed out and not yet given back
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_q     <= '0;
      starved_q <= 1'b0;
    end else begin
      out_q     <= (out_q | popped) & ~pushed;
      starved_q <= (out_q != '1) && !avail_o;
    end
  end

  // Only indices in use come back, each once
  m_push: assume property (@(posedge clk_i) !rst_ni ||
      ((!push0_i || out_push0) && (!push1_i || out_push1) &&
       !(push0_i && push1_i && (push0_data_i == push1_data_i))));

  m_pop: assume property (@(posedge clk_i) !rst_ni || !pop_i || avail_o);

  a_head_free: assert property (@(posedge clk_i) !rst_ni || !avail_o || !out_head);

  // A given-back index reaches the head one clock after the list ran dry
  a_no_starving: assert property (@(posedge clk_i) !rst_ni ||
      !(starved_q && (out_q != '1) && !avail_o));

  c_all_out: cover property (@(posedge clk_i) rst_ni && (out_q == '1));
  c_two_back: cover property (@(posedge clk_i) rst_ni && push0_i && push1_i && pop_i);

endmodule
