// Parameter and state record writer of the list writer.
//
// Record data is queued at each primitive's first beat, and the allocation stage later queues
// orders in the same primitive order: write the records at these lines, and pop the data once
// the primitive is done. A primitive may be written twice when a partial render restarts the
// ring under it, so its data stays queued until the pop.

`include "dm_assert.svh"

module dm_lw_records
  import dm_tbr_pkg::*;
  import dm_lw_pkg::*;
#(
    parameter int unsigned DATA_DEPTH = 16,
    parameter int unsigned INFO_DEPTH = 16,
    localparam int unsigned InfoCountWidth = $clog2(INFO_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic         data_valid_i,
    output logic         data_ready_o,
    input  lw_rec_data_t data_i,

    input  logic                              info_valid_i,
    input  lw_rec_info_t                      info_i,
    output logic         [InfoCountWidth-1:0] info_count_o,

    output logic     out_valid_o,
    input  logic     out_ready_i,
    output lw_line_t out_o,

    output logic idle_o,
    output logic data_empty_o
);

  typedef enum logic [1:0] {
    StepState  = 2'd0,
    StepFirst  = 2'd1,
    StepSecond = 2'd2,
    StepDone   = 2'd3
  } step_e;

  // Queues
  logic data_out_valid;
  logic data_pop;
  lw_rec_data_t data_head;
  logic [$clog2(DATA_DEPTH+1)-1:0] data_count;

  dm_fifo_ram #(
      .T    (lw_rec_data_t),
      .DEPTH(DATA_DEPTH)
  ) u_data (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (data_valid_i),
      .in_ready_o (data_ready_o),
      .in_data_i  (data_i),
      .out_valid_o(data_out_valid),
      .out_ready_i(data_pop),
      .out_data_o (data_head),
      .count_o    (data_count)
  );

  logic info_in_ready;
  logic info_out_valid;
  logic info_pop;
  lw_rec_info_t info_head;

  dm_fifo #(
      .T    (lw_rec_info_t),
      .DEPTH(INFO_DEPTH)
  ) u_info (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (info_valid_i),
      .in_ready_o (info_in_ready),
      .in_data_i  (info_i),
      .out_valid_o(info_out_valid),
      .out_ready_i(info_pop),
      .out_data_o (info_head),
      .count_o    (info_count_o)
  );

  // Steps of one order
  step_e step_q;
  step_e step;
  step_e step_next;

  function automatic step_e skip(step_e s, logic write, logic state_write, record_kind_e kind);
    step_e r;
    r = s;
    if (!write) begin
      r = StepDone;
    end
    if (r == StepState && !state_write) begin
      r = StepFirst;
    end
    if (r == StepSecond && kind != REC_HOMOGENEOUS) begin
      r = StepDone;
    end
    return r;
  endfunction

  assign step = skip(step_q, info_head.write, info_head.state_write, info_head.rec_kind);
  assign step_next = (step == StepDone) ? StepDone : skip(
      step_e'(step + 2'd1), info_head.write, info_head.state_write, info_head.rec_kind
  );

  // Line data with the state line patched in
  screen_record_t screen;
  homog_record_t homog;
  state_record_t state_rec;
  logic [1023:0] record;

  always_comb begin
    screen = screen_record_t'(data_head.record[511:0]);
    screen.state_line = info_head.state_line;
    homog = homog_record_t'(data_head.record);
    homog.state_line = info_head.state_line;
    record = (info_head.rec_kind == REC_HOMOGENEOUS) ? homog : {data_head.record[1023:512], screen};
    state_rec = '0;
    state_rec.state = data_head.state;
  end

  logic ready_to_work;
  logic line_valid;
  logic line_ready;
  lw_line_t line;
  logic line_done;
  logic order_done;

  assign ready_to_work = info_out_valid && data_out_valid;
  assign line_valid = ready_to_work && (step != StepDone);
  assign line_done = line_valid && line_ready;
  assign order_done = ready_to_work && ((step == StepDone) || (line_done && step_next == StepDone));
  assign info_pop = order_done;
  assign data_pop = order_done && info_head.pop;

  // The line mux reaches every bit of the line, so it selects by step_q and the state flag
  // alone, which agree with step whenever a line is valid. The step decode that the pops wait
  // for then stays off the mux's buffer tree.
  logic sel_state;
  logic sel_second;

  assign sel_state  = (step_q == StepState) && info_head.state_write;
  assign sel_second = (step_q == StepSecond);

  always_comb begin
    line.strb = '1;
    if (sel_state) begin
      line.line = info_head.state_line;
      line.data = state_rec;
    end else if (sel_second) begin
      line.line = info_head.rec_line + 1'b1;
      line.data = record[1023:512];
    end else begin
      line.line = info_head.rec_line;
      line.data = record[511:0];
    end
  end

  // The line is registered here so that the step decode and the write port's arbitration and
  // address adder fall in different cycles
  dm_skid #(
      .T(lw_line_t)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (line_valid),
      .in_ready_o (line_ready),
      .in_data_i  (line),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= StepState;
    end else if (order_done) begin
      step_q <= StepState;
    end else if (line_done) begin
      step_q <= step_next;
    end
  end

  assign idle_o       = !info_out_valid && (step_q == StepState) && !out_valid_o;
  assign data_empty_o = (data_count == '0);

  // Checks
  `DM_ASSERT_IMPL(a_info_room, info_valid_i, info_in_ready)
  `DM_ASSERT_IMPL(a_data_behind_info, info_out_valid, data_out_valid)
  `DM_ASSERT_IMPL(a_line_select, line_valid,
                  (sel_state == (step == StepState)) && (sel_second == (step == StepSecond)))
  `DM_ASSERT_STABLE_HS(a_out_stable, out_valid_o, out_ready_i, out_o)
  `DM_COVER(c_homog, line_done && step == StepSecond)
  `DM_COVER(c_state, line_done && step == StepState)

endmodule
