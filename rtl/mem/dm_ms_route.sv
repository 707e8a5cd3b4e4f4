// Response router: hands the head of each port's response queue to the client named in its ID.
//
// A client takes one response per cycle on lane 0. When both heads name the same client, the port
// that lost the previous conflict for that client goes first. A client in LANE_MASK instead has a
// lane per port and takes both heads at once, port p's on lane p. A head whose ID names no client
// of this kind is dropped so that a stray response cannot block its port.

`include "dm_assert.svh"

module dm_ms_route
  import dm_tbr_pkg::*;
#(
    parameter type T = axi_b_t,
    parameter logic [NUM_CLIENTS-1:0] CLIENT_MASK = '1,
    parameter logic [NUM_CLIENTS-1:0] LANE_MASK = '0,
    localparam int unsigned Ports = AXI_PORTS
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [Ports-1:0]               head_valid_i,
    input  logic [Ports-1:0][CLIENT_W-1:0] head_client_i,
    input  T     [Ports-1:0]               head_i,
    output logic [Ports-1:0]               pop_o,

    output logic [NUM_CLIENTS-1:0][Ports-1:0] out_valid_o,
    output T     [NUM_CLIENTS-1:0][Ports-1:0] out_o
);

  `DM_STATIC_ASSERT(gen_ports_check, Ports == 2)

  logic [Ports-1:0] known;
  logic [Ports-1:0] win;
  logic [NUM_CLIENTS-1:0][Ports-1:0] want;
  logic [NUM_CLIENTS-1:0] conflict;
  logic [NUM_CLIENTS-1:0] first_q;

  // Candidates per client
  always_comb begin
    known = '0;
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      for (int unsigned p = 0; p < Ports; p++) begin
        want[c][p] = CLIENT_MASK[c] && head_valid_i[p] && (head_client_i[p] == CLIENT_W'(c));
        known[p]   = known[p] | want[c][p];
      end
      conflict[c] = (want[c] == '1) && !LANE_MASK[c];
    end
  end

  // Port 1 wins a conflict when first_q is set
  always_comb begin
    win = '0;
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      if (conflict[c]) begin
        win[0] = win[0] | !first_q[c];
        win[1] = win[1] | first_q[c];
      end else begin
        win = win | want[c];
      end
    end
  end

  for (genvar p = 0; p < Ports; p++) begin : gen_pop
    assign pop_o[p] = head_valid_i[p] && (win[p] || !known[p]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= '0;
    end else begin
      first_q <= first_q ^ conflict;
    end
  end

  // Client outputs
  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : gen_client
    if (CLIENT_MASK[c] && LANE_MASK[c]) begin : gen_lanes
      logic [Ports-1:0] valid_q;
      T     [Ports-1:0] data_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          valid_q <= '0;
        end else begin
          valid_q <= want[c];
        end
      end

      for (genvar p = 0; p < Ports; p++) begin : gen_lane
        always_ff @(posedge clk_i) begin
          if (want[c][p]) begin
            data_q[p] <= head_i[p];
          end
        end
      end

      assign out_valid_o[c] = valid_q;
      assign out_o[c] = data_q;
    end else if (CLIENT_MASK[c]) begin : gen_used
      logic valid_q;
      T     data_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          valid_q <= 1'b0;
        end else begin
          valid_q <= (want[c] != '0);
        end
      end

      always_ff @(posedge clk_i) begin
        if (want[c][1] && (!want[c][0] || first_q[c])) begin
          data_q <= head_i[1];
        end else if (want[c][0]) begin
          data_q <= head_i[0];
        end
      end

      assign out_valid_o[c][0] = valid_q;
      assign out_o[c][0] = data_q;
      for (genvar p = 1; p < Ports; p++) begin : gen_idle_lane
        assign out_valid_o[c][p] = 1'b0;
        assign out_o[c][p] = '0;
      end
    end else begin : gen_unused
      assign out_valid_o[c] = '0;
      assign out_o[c] = '0;
    end
  end

  // Checks
  `DM_ASSERT_NEVER(
      a_double_win,
      (win[0] && win[1]) && (head_client_i[0] == head_client_i[1]) && (known == '1) && !LANE_MASK[head_client_i[0]])
  `DM_ASSERT_KNOWN(a_valid_known, head_valid_i)

endmodule
