// An error report in its first or second stage always has its response in the switch

// Proved in the job's lemma task and assumed in the others
`ifdef LEMMA
`define M007_CLAIM assert
`else
`define M007_CLAIM assume
`endif

module M007_lemma
  import dm_tbr_pkg::*;
(
    input logic rst_ni
);

  // The faulty busy term differs only while exactly one stage is full
  always_comb begin
    if (rst_ni) begin
      `M007_CLAIM ((u_clean.e1_valid_q == u_clean.e2_valid_q) || (u_clean.r_count != '0) ||
                   (u_clean.b_count != '0) || (u_clean.r_out_valid != '0) ||
                   (u_clean.b_out_valid != '0));
    end
  end

  // Fill levels of the response queues, which make the claim above inductive over three clocks
  for (genvar p = 0; p < AXI_PORTS; p++) begin : gen_port
    M007_queue_lemma u_r_queue (
        .rst_ni,
        .count_i       (32'(u_clean.gen_port[p].u_r_queue.count_q)),
        .ram_count_i   (32'(u_clean.gen_port[p].u_r_queue.ram_count_q)),
        .read_pending_i(u_clean.gen_port[p].u_r_queue.read_pending_q),
        .head_count_i  (32'(u_clean.gen_port[p].u_r_queue.u_prefetch.count_q)),
        .ring_count_i  (32'(u_clean.gen_port[p].u_r_queue.u_prefetch.gen_ring.ring_count_q)),
        .head_valid_i  (u_clean.gen_port[p].u_r_queue.u_prefetch.head_valid_q)
    );

    M007_queue_lemma u_b_queue (
        .rst_ni,
        .count_i       (32'(u_clean.gen_port[p].u_b_queue.count_q)),
        .ram_count_i   (32'(u_clean.gen_port[p].u_b_queue.ram_count_q)),
        .read_pending_i(u_clean.gen_port[p].u_b_queue.read_pending_q),
        .head_count_i  (32'(u_clean.gen_port[p].u_b_queue.u_prefetch.count_q)),
        .ring_count_i  (32'(u_clean.gen_port[p].u_b_queue.u_prefetch.gen_ring.ring_count_q)),
        .head_valid_i  (u_clean.gen_port[p].u_b_queue.u_prefetch.head_valid_q)
    );
  end

endmodule

// How the entries of a RAM FIFO split between the RAM, the read in flight and the two-entry
// prefetch FIFO in front of the outputs
module M007_queue_lemma (
    input logic        rst_ni,
    input logic [31:0] count_i,
    input logic [31:0] ram_count_i,
    input logic        read_pending_i,
    input logic [31:0] head_count_i,
    input logic [31:0] ring_count_i,
    input logic        head_valid_i
);

  always_comb begin
    if (rst_ni) begin
      `M007_CLAIM (count_i == ram_count_i + 32'(read_pending_i) + head_count_i);
      `M007_CLAIM (head_count_i == ring_count_i + 32'(head_valid_i));
      `M007_CLAIM (ring_count_i <= 1);
      `M007_CLAIM ((ring_count_i == 0) || head_valid_i);
      `M007_CLAIM (!read_pending_i || (head_count_i <= 1));
      `M007_CLAIM ((ram_count_i == 0) || read_pending_i || (head_count_i != 0));
    end
  end

endmodule
