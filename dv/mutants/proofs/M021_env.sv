// Memory behaviour the fetcher relies on: a state line response answers an outstanding request

module M021_env
  import dm_tbr_pkg::*;
  import dm_tile_fetch_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic sreq_valid_o,
    input logic sreq_ready_i,
    input mem_rd_req_t sreq_o,
    input logic [AXI_PORTS-1:0] rsp_valid_i,
    input mem_rd_rsp_t [AXI_PORTS-1:0] rsp_i
);

  localparam logic [7:0] StateBase = 8'(TAG_STATE_BASE);

  // Beats still owed, per line and beat
  logic [STATE_LINES-1:0][1:0] owed_q;
  logic [STATE_LINES-1:0][1:0] answered;
  logic [STATE_LINES-1:0][1:0] requested;
  logic [AXI_PORTS-1:0] legal;

  always_comb begin
    answered  = '0;
    requested = '0;
    for (int unsigned p = 0; p < AXI_PORTS; p++) begin
      legal[p] = 1'b1;
      if (rsp_valid_i[p] && (rsp_i[p].tag >= StateBase)) begin
        // The tag range is compared at 32 bits, since the end of the range wraps at 8
        legal[p] = (32'(rsp_i[p].tag) < TAG_STATE_BASE + STATE_LINES) &&
            owed_q[rsp_i[p].tag-StateBase][rsp_i[p].last] &&
            !answered[rsp_i[p].tag-StateBase][rsp_i[p].last];
        answered[rsp_i[p].tag-StateBase][rsp_i[p].last] = 1'b1;
      end
    end
    if (sreq_valid_o && sreq_ready_i) begin
      requested[sreq_o.tag-StateBase] = 2'b11;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      owed_q <= (owed_q & ~answered) | requested;
    end
  end

  always_comb begin
    if (rst_ni) begin
      for (int unsigned p = 0; p < AXI_PORTS; p++) begin
        assume (legal[p]);
      end
    end
  end

endmodule
