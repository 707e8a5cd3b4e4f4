// An error report in its first or second stage always has its response in the switch

module dm_lemma
  import dm_tbr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni
);

  // The fault keeps busy high only while both stages are full, so a lone stage must find its
  // response still queued or in the router's output register
  always_comb begin
    if (rst_ni) begin
      assert ((u_dut.e1_valid_q == u_dut.e2_valid_q) || (u_dut.r_count != '0) ||
              (u_dut.b_count != '0) || (u_dut.r_out_valid != '0) || (u_dut.b_out_valid != '0));
    end
  end

  // Fill levels of the response queues, which make the claim above inductive over three clocks
  for (genvar p = 0; p < AXI_PORTS; p++) begin : gen_port
    dm_lemma_queue u_r_queue (
        .rst_ni        (rst_ni),
        .count_i       (32'(u_dut.gen_port[p].u_r_queue.count_q)),
        .ram_count_i   (32'(u_dut.gen_port[p].u_r_queue.ram_count_q)),
        .read_pending_i(u_dut.gen_port[p].u_r_queue.read_pending_q),
        .head_count_i  (32'(u_dut.gen_port[p].u_r_queue.u_prefetch.count_q)),
        .ring_count_i  (32'(u_dut.gen_port[p].u_r_queue.u_prefetch.gen_ring.ring_count_q)),
        .head_valid_i  (u_dut.gen_port[p].u_r_queue.u_prefetch.head_valid_q)
    );

    dm_lemma_queue u_b_queue (
        .rst_ni        (rst_ni),
        .count_i       (32'(u_dut.gen_port[p].u_b_queue.count_q)),
        .ram_count_i   (32'(u_dut.gen_port[p].u_b_queue.ram_count_q)),
        .read_pending_i(u_dut.gen_port[p].u_b_queue.read_pending_q),
        .head_count_i  (32'(u_dut.gen_port[p].u_b_queue.u_prefetch.count_q)),
        .ring_count_i  (32'(u_dut.gen_port[p].u_b_queue.u_prefetch.gen_ring.ring_count_q)),
        .head_valid_i  (u_dut.gen_port[p].u_b_queue.u_prefetch.head_valid_q)
    );
  end

endmodule

// How the entries of a RAM FIFO split between the RAM, the read in flight and the two-entry
// prefetch FIFO in front of the outputs
module dm_lemma_queue (
    input logic               rst_ni,
    input logic        [31:0] count_i,
    input logic        [31:0] ram_count_i,
    input logic               read_pending_i,
    input logic        [31:0] head_count_i,
    input logic        [31:0] ring_count_i,
    input logic               head_valid_i
);

  always_comb begin
    if (rst_ni) begin
      assert (count_i == ram_count_i + 32'(read_pending_i) + head_count_i);
      assert (head_count_i == ring_count_i + 32'(head_valid_i));
      assert (ring_count_i <= 1);
      assert ((ring_count_i == 0) || head_valid_i);
      assert (!read_pending_i || (head_count_i <= 1));
      assert ((ram_count_i == 0) || read_pending_i || (head_count_i != 0));
    end
  end

endmodule
