// Flop FIFO with registered outputs.
//
// The head entry lives in its own output register and the rest of the entries
// in a ring, so out_valid_o and out_data_o come straight from flops. A push
// into an empty FIFO lands in the head register and shows one cycle later.
// in_ready_o depends on the fill level only, so a full FIFO takes no push in
// the cycle it pops. flush_i empties the FIFO and drops a push in that cycle.

`include "dm_assert.svh"

module dm_fifo #(
    parameter type T = logic [7:0],
    parameter int unsigned DEPTH = 2,
    localparam int unsigned CountWidth = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input  logic in_valid_i,
    output logic in_ready_o,
    input  T     in_data_i,

    output logic out_valid_o,
    input  logic out_ready_i,
    output T     out_data_o,

    output logic [CountWidth-1:0] count_o
);

  `DM_STATIC_ASSERT(gen_depth_check, DEPTH >= 1 && DEPTH <= 64)
  `DM_STATIC_ASSERT(gen_size_check, $bits(T) * DEPTH <= 4096)

  logic                  push;
  logic                  pop;
  logic [CountWidth-1:0] count_q;
  logic                  head_valid_q;
  T                      head_data_q;

  assign in_ready_o  = (count_q < CountWidth'(DEPTH));
  assign push        = in_valid_i && in_ready_o;
  assign pop         = head_valid_q && out_ready_i;
  assign out_valid_o = head_valid_q;
  assign out_data_o  = head_data_q;
  assign count_o     = count_q;

  // Fill level
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (flush_i) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + CountWidth'(push) - CountWidth'(pop);
    end
  end

  if (DEPTH == 1) begin : gen_single

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_valid_q <= 1'b0;
      end else if (flush_i) begin
        head_valid_q <= 1'b0;
      end else if (push) begin
        head_valid_q <= 1'b1;
      end else if (pop) begin
        head_valid_q <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (push) begin
        head_data_q <= in_data_i;
      end
    end

  end else begin : gen_ring

    localparam int unsigned RingDepth = DEPTH - 1;
    localparam int unsigned PtrWidth = (RingDepth > 1) ? $clog2(RingDepth) : 1;
    localparam int unsigned RingSpan = 1 << PtrWidth;

    T ring_q[RingDepth];
    T ring_span[RingSpan];
    logic [PtrWidth-1:0] wr_ptr_q;
    logic [PtrWidth-1:0] rd_ptr_q;
    logic [CountWidth-1:0] ring_count_q;
    logic ring_empty;
    logic head_load;
    logic ring_to_head;
    logic in_to_head;
    logic in_to_ring;
    T ring_head;

    // Head refill order: ring first, then the input
    assign ring_empty   = (ring_count_q == '0);
    assign head_load    = !head_valid_q || pop;
    assign ring_to_head = head_load && !ring_empty;
    assign in_to_head   = head_load && ring_empty && push;
    assign in_to_ring   = push && !in_to_head;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_valid_q <= 1'b0;
        wr_ptr_q     <= '0;
        rd_ptr_q     <= '0;
        ring_count_q <= '0;
      end else if (flush_i) begin
        head_valid_q <= 1'b0;
        wr_ptr_q     <= '0;
        rd_ptr_q     <= '0;
        ring_count_q <= '0;
      end else begin
        if (head_load) begin
          head_valid_q <= ring_to_head || in_to_head;
        end
        if (in_to_ring) begin
          wr_ptr_q <= (wr_ptr_q == PtrWidth'(RingDepth - 1)) ? '0 : wr_ptr_q + 1'b1;
        end
        if (ring_to_head) begin
          rd_ptr_q <= (rd_ptr_q == PtrWidth'(RingDepth - 1)) ? '0 : rd_ptr_q + 1'b1;
        end
        ring_count_q <= ring_count_q + CountWidth'(in_to_ring) - CountWidth'(ring_to_head);
      end
    end

    always_ff @(posedge clk_i) begin
      if (ring_to_head) begin
        head_data_q <= ring_head;
      end else if (in_to_head) begin
        head_data_q <= in_data_i;
      end
    end

    // Ring access. Entries are written by compare, and the read side is padded to the range of
    // the pointer, so no pointer value can index past the ring when its depth is not a power of
    // two.
    for (genvar i = 0; i < RingSpan; i++) begin : gen_span
      if (i < RingDepth) begin : gen_entry
        assign ring_span[i] = ring_q[i];
      end else begin : gen_pad
        assign ring_span[i] = '0;
      end
    end

    assign ring_head = ring_span[rd_ptr_q];

    // A write by compare only where the ring is shorter than the pointer's range, because it
    // costs the simulator a loop over the ring in every clock
    if (RingSpan == RingDepth) begin : gen_write_index
      always_ff @(posedge clk_i) begin
        if (in_to_ring) begin
          ring_q[wr_ptr_q] <= in_data_i;
        end
      end
    end else begin : gen_write_compare
      always_ff @(posedge clk_i) begin
        for (int unsigned i = 0; i < RingDepth; i++) begin
          if (in_to_ring && (wr_ptr_q == PtrWidth'(i))) begin
            ring_q[i] <= in_data_i;
          end
        end
      end
    end

    `DM_ASSERT(a_ring_count, ring_count_q + CountWidth'(head_valid_q) == count_q)
    `DM_ASSERT(a_ring_bound, ring_count_q <= CountWidth'(RingDepth))
    `DM_ASSERT_IMPL(a_ring_behind_head, !ring_empty, head_valid_q)
    if (RingSpan != RingDepth) begin : gen_ptr_checks
      `DM_ASSERT(a_wr_ptr_range, wr_ptr_q <= PtrWidth'(RingDepth - 1))
      `DM_ASSERT(a_rd_ptr_range, rd_ptr_q <= PtrWidth'(RingDepth - 1))
    end

  end

  // Checks
  if ((1 << CountWidth) != DEPTH + 1) begin : gen_count_check
    `DM_ASSERT(a_count_bound, count_q <= CountWidth'(DEPTH))
  end
  `DM_ASSERT(a_valid_count, head_valid_q == (count_q != '0))
  `DM_ASSERT_KNOWN(a_ctrl_known, {in_valid_i, out_ready_i, flush_i})
  `DM_ASSERT_IMPL(a_in_stable, in_valid_i && !in_ready_o && !flush_i,
                  ##1 (flush_i || (in_valid_i && $stable(in_data_i))))
  `DM_ASSERT_IMPL(a_out_stable, out_valid_o && !out_ready_i && !flush_i,
                  ##1 (flush_i || (out_valid_o && $stable(out_data_o))))
  `DM_COVER(c_full, count_q == CountWidth'(DEPTH))
  `DM_COVER(c_push_pop, push && pop)

endmodule
