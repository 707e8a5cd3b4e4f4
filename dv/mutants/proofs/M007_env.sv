// Memory behaviour the switch relies on: a response answers an outstanding request of its client
// on the same port

module dm_miter_env
  import dm_tbr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [AXI_PORTS-1:0] aw_valid_o,
    input logic [AXI_PORTS-1:0] aw_ready_i,
    input axi_ax_t [AXI_PORTS-1:0] aw_o,
    input logic [AXI_PORTS-1:0] b_valid_i,
    input logic [AXI_PORTS-1:0] b_ready_o,
    input axi_b_t [AXI_PORTS-1:0] b_i,
    input logic [AXI_PORTS-1:0] ar_valid_o,
    input logic [AXI_PORTS-1:0] ar_ready_i,
    input axi_ax_t [AXI_PORTS-1:0] ar_o,
    input logic [AXI_PORTS-1:0] r_valid_i,
    input logic [AXI_PORTS-1:0] r_ready_o,
    input axi_r_t [AXI_PORTS-1:0] r_i
);

  typedef logic [CLIENT_W-1:0] client_t;

  function automatic client_t client_of(logic [AXI_ID_W-1:0] id);
    return id[AXI_ID_W-1:MEM_TAG_W];
  endfunction

  // Requests sent and not yet answered, per port and client
  logic [AXI_PORTS-1:0][NUM_CLIENTS-1:0][7:0] reads_q;
  logic [AXI_PORTS-1:0][NUM_CLIENTS-1:0][7:0] writes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_q  <= '0;
      writes_q <= '0;
    end else begin
      for (int unsigned p = 0; p < AXI_PORTS; p++) begin
        for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
          reads_q[p][c] <= reads_q[p][c] +
              8'(ar_valid_o[p] && ar_ready_i[p] && (client_of(ar_o[p].id) == client_t'(c))) -
              8'(r_valid_i[p] && r_ready_o[p] && r_i[p].last && (client_of(r_i[p].id) == client_t'(c)));
          writes_q[p][c] <= writes_q[p][c] +
              8'(aw_valid_o[p] && aw_ready_i[p] && (client_of(aw_o[p].id) == client_t'(c))) -
              8'(b_valid_i[p] && b_ready_o[p] && (client_of(b_i[p].id) == client_t'(c)));
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      for (int unsigned p = 0; p < AXI_PORTS; p++) begin
        assume (!r_valid_i[p] || ((32'(client_of(r_i[p].id)) < NUM_CLIENTS) &&
                                  (reads_q[p][client_of(r_i[p].id)] != '0)));
        assume (!b_valid_i[p] || ((32'(client_of(b_i[p].id)) < NUM_CLIENTS) &&
                                  (writes_q[p][client_of(b_i[p].id)] != '0)));
      end
    end
  end

endmodule
