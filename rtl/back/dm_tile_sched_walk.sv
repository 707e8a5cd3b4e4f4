// Bin coordinates of the header array, one bin per advance, in the pass's bin order

`include "dm_assert.svh"

module dm_tile_sched_walk
  import dm_tbr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                        restart_i,
    input logic                        advance_i,
    input tile_order_e                 order_i,
    input logic        [BIN_COORD_W:0] bins_x_i,
    input logic        [BIN_COORD_W:0] bins_y_i,

    output logic [BIN_COORD_W-1:0] bx_o,
    output logic [BIN_COORD_W-1:0] by_o
);

  localparam int unsigned SuperW = BIN_COORD_W - 2;
  localparam int unsigned SuperBins = 16;

  logic [BIN_COORD_W-1:0] bx_q;
  logic [BIN_COORD_W-1:0] by_q;
  logic [     SuperW-1:0] sx_q;
  logic [     SuperW-1:0] sy_q;
  logic [            3:0] k_q;

  // Morton: bins of the current super-tile that lie in_grid the grid
  logic [  BIN_COORD_W:0] rest_x;
  logic [  BIN_COORD_W:0] rest_y;
  logic [  SuperBins-1:0] in_grid;
  logic [  SuperBins-1:0] later;
  logic                   later_any;
  logic [            3:0] later_k;
  logic [     SuperW-1:0] supers_x_last;

  assign rest_x = bins_x_i - {sx_q, 2'b00};
  assign rest_y = bins_y_i - {sy_q, 2'b00};
  assign supers_x_last = SuperW'((bins_x_i + 8'd3) >> 2) - 1'b1;

  always_comb begin
    for (int unsigned k = 0; k < SuperBins; k++) begin
      logic [1:0] x;
      logic [1:0] y;
      x = {k[2], k[0]};
      y = {k[3], k[1]};
      in_grid[k] = ({6'd0, x} < rest_x) && ({6'd0, y} < rest_y);
      later[k] = in_grid[k] && (4'(k) > k_q);
    end
    later_any = |later;
    later_k   = '0;
    for (int k = SuperBins - 1; k >= 0; k--) begin
      if (later[k]) begin
        later_k = 4'(k);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bx_q <= '0;
      by_q <= '0;
      sx_q <= '0;
      sy_q <= '0;
      k_q  <= '0;
    end else if (restart_i) begin
      bx_q <= '0;
      by_q <= '0;
      sx_q <= '0;
      sy_q <= '0;
      k_q  <= '0;
    end else if (advance_i) begin
      unique case (order_i)
        ORDER_SERPENTINE: begin
          if (!by_q[0]) begin
            if ({1'b0, bx_q} == bins_x_i - 1'b1) begin
              by_q <= by_q + 1'b1;
            end else begin
              bx_q <= bx_q + 1'b1;
            end
          end else begin
            if (bx_q == '0) begin
              by_q <= by_q + 1'b1;
            end else begin
              bx_q <= bx_q - 1'b1;
            end
          end
        end
        ORDER_MORTON: begin
          if (later_any) begin
            k_q <= later_k;
          end else begin
            k_q <= '0;
            if (sx_q == supers_x_last) begin
              sx_q <= '0;
              sy_q <= sy_q + 1'b1;
            end else begin
              sx_q <= sx_q + 1'b1;
            end
          end
        end
        default: begin
          if ({1'b0, bx_q} == bins_x_i - 1'b1) begin
            bx_q <= '0;
            by_q <= by_q + 1'b1;
          end else begin
            bx_q <= bx_q + 1'b1;
          end
        end
      endcase
    end
  end

  assign bx_o = (order_i == ORDER_MORTON) ? {sx_q, k_q[2], k_q[0]} : bx_q;
  assign by_o = (order_i == ORDER_MORTON) ? {sy_q, k_q[3], k_q[1]} : by_q;

  // Checks
  `DM_ASSERT_NEVER(a_restart_advance, restart_i && advance_i)
  `DM_ASSERT_IMPL(a_inside_x, advance_i, {1'b0, bx_o} < bins_x_i)
  `DM_ASSERT_IMPL(a_inside_y, advance_i, {1'b0, by_o} < bins_y_i)

endmodule
