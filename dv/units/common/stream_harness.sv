// Random valid/ready traffic through one FIFO or skid buffer against a queue model

module stream_harness #(
    parameter int unsigned KIND = 0,  // 0 flop FIFO, 1 RAM FIFO, 2 skid buffer
    parameter int unsigned DEPTH = 4,
    parameter type T = logic [15:0],
    parameter int unsigned CYCLES = 100000
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic done_o,
    output int   errors_o,
    output int   transfers_o
);

  localparam int unsigned CountWidth = $clog2(DEPTH + 1);
  localparam int unsigned Capacity = (KIND == 2) ? 2 : DEPTH;
  localparam int MinFills = 20;

  logic flush;
  logic in_valid;
  logic in_ready;
  T in_data;
  logic out_valid;
  logic out_ready;
  T out_data;
  logic [CountWidth-1:0] count;

  if (KIND == 0) begin : gen_fifo
    dm_fifo #(
        .T    (T),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush),
        .in_valid_i (in_valid),
        .in_ready_o (in_ready),
        .in_data_i  (in_data),
        .out_valid_o(out_valid),
        .out_ready_i(out_ready),
        .out_data_o (out_data),
        .count_o    (count)
    );
  end else if (KIND == 1) begin : gen_fifo_ram
    dm_fifo_ram #(
        .T    (T),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush),
        .in_valid_i (in_valid),
        .in_ready_o (in_ready),
        .in_data_i  (in_data),
        .out_valid_o(out_valid),
        .out_ready_i(out_ready),
        .out_data_o (out_data),
        .count_o    (count)
    );
  end else begin : gen_skid
    dm_skid #(
        .T(T)
    ) u_dut (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (in_valid),
        .in_ready_o (in_ready),
        .in_data_i  (in_data),
        .out_valid_o(out_valid),
        .out_ready_i(out_ready),
        .out_data_o (out_data)
    );
    assign count = '0;
  end

  T model[$];
  int in_rate;
  int out_rate;
  int flush_rate;
  int phase_left;
  bit streaming;
  int stream_pops;
  int stream_cycles;
  bit in_taken;
  bit was_full;
  bit drain_next;
  int fills;
  int drains;

  function automatic T random_data();
    logic [$bits(T)-1:0] bits;
    for (int unsigned b = 0; b < $bits(T); b += 32) begin
      bits = (bits << 32) | $bits(T)'($urandom);
    end
    return T'(bits);
  endfunction

  task automatic report(input string what);
    errors_o++;
    if (errors_o <= 5) begin
      $display("stream_harness kind %0d depth %0d: %s at %0t", KIND, DEPTH, what, $time);
    end
  endtask

  // New rates every few hundred cycles; some phases stream at full rate, and some fill the FIFO
  // with no pops and are followed by a drain with no pushes
  task automatic new_phase();
    flush_rate = 0;
    streaming  = 1'b0;
    if (drain_next) begin
      drain_next = 1'b0;
      phase_left = Capacity + 20;
      in_rate    = 0;
      out_rate   = 100;
    end else if ($urandom_range(7) == 0) begin
      drain_next = 1'b1;
      phase_left = Capacity + 20;
      in_rate    = 100;
      out_rate   = 0;
    end else begin
      phase_left = 50 + int'($urandom_range(400));
      streaming  = ($urandom_range(5) == 0);
      in_rate    = streaming ? 100 : int'($urandom_range(100));
      out_rate   = streaming ? 100 : int'($urandom_range(100));
      flush_rate = (KIND != 2 && $urandom_range(3) == 0) ? 2 : 0;
    end
  endtask

  // Model update and checks on the values before each edge
  initial begin
    forever begin
      @(posedge clk_i);
      if (!rst_ni) continue;
      in_taken = in_valid && in_ready;
      if (out_valid !== (model.size() > 0) && KIND != 1) begin
        report("out_valid does not match the model");
      end
      if (in_ready !== (model.size() < Capacity)) begin
        report("in_ready does not match the fill level");
      end
      if (KIND != 2 && int'(count) != model.size()) begin
        report("count_o does not match the model");
      end
      if (flush) begin
        model.delete();
      end else begin
        if (out_valid && out_ready) begin
          if (model.size() == 0) begin
            report("pop from an empty FIFO");
          end else if (out_data !== model[0]) begin
            report("data mismatch");
            void'(model.pop_front());
          end else begin
            void'(model.pop_front());
          end
          transfers_o++;
          if (streaming) stream_pops++;
        end
        if (in_valid && in_ready) begin
          model.push_back(in_data);
        end
      end
      if (streaming) stream_cycles++;

      // Fill and drain count, a drain by pops only
      if (flush) begin
        was_full = 1'b0;
      end else if (model.size() == Capacity && !was_full) begin
        was_full = 1'b1;
        fills++;
      end else if (model.size() == 0 && was_full) begin
        was_full = 1'b0;
        drains++;
      end
    end
  end

  // Stimulus between edges; valid and data hold until taken
  initial begin
    done_o = 1'b0;
    errors_o = 0;
    transfers_o = 0;
    stream_pops = 0;
    stream_cycles = 0;
    fills = 0;
    drains = 0;
    was_full = 1'b0;
    drain_next = 1'b0;
    in_taken = 1'b0;
    flush = 1'b0;
    in_valid = 1'b0;
    out_ready = 1'b0;
    in_data = random_data();
    new_phase();
    wait (rst_ni);
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk_i);
      if (in_taken || flush) begin
        in_valid = 1'b0;
      end
      if (!in_valid && int'($urandom_range(99)) < in_rate) begin
        in_valid = 1'b1;
        in_data  = random_data();
      end
      out_ready = (int'($urandom_range(99)) < out_rate);
      flush = (int'($urandom_range(999)) < flush_rate);
      if (--phase_left == 0) begin
        new_phase();
      end
    end

    // Drain
    @(negedge clk_i);
    streaming = 1'b0;
    flush     = 1'b0;
    out_ready = 1'b1;
    while (in_valid) begin
      @(negedge clk_i);
      if (in_taken) in_valid = 1'b0;
    end
    repeat (DEPTH + 8) @(negedge clk_i);
    if (model.size() != 0) begin
      report("entries left after draining");
    end

    // Full rate needs at least two entries
    if (Capacity >= 2 && stream_cycles > 1000 && stream_pops * 100 < stream_cycles * 95) begin
      report($sformatf("streaming rate too low: %0d pops in %0d cycles", stream_pops, stream_cycles
             ));
    end

    // Reach: the FIFO must have filled and drained again many times, and its ring wrapped
    if (fills < MinFills || drains < MinFills) begin
      report($sformatf("filled %0d and drained %0d times, fewer than %0d", fills, drains,
                       MinFills));
    end
    if (transfers_o < 20 * Capacity) begin
      report($sformatf("only %0d transfers for %0d entries", transfers_o, Capacity));
    end
    done_o = 1'b1;
  end

endmodule
