// Binner. Walks the bins of each triangle's box in 2x2 steps, one step per clock, tests each bin
// against the three edges at its most positive sample corner and sends the listed bins of each
// step as one beat.
//
// Steps that list nothing send no beat, so the last beat of a triangle is only known once its
// final step has been tested. The newest beat therefore waits in a hold register until the
// next listing step or the triangle's end decides its last flag; at most one beat leaves per
// clock. Non-triangle tokens and triangles that list no bin become one beat each.

`include "dm_assert.svh"

module dm_binner
  import dm_tbr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic       in_valid_i,
    output logic       in_ready_o,
    input  setup_tri_t in_i,

    output logic      out_valid_o,
    input  logic      out_ready_i,
    output bin_beat_t out_o,

    output logic [2:0] bin_hits_o,
    output logic       tri_binned_o,
    output logic       busy_o
);

  localparam int unsigned AbW = 33;
  localparam int unsigned HW = 46;
  localparam int unsigned StepW = BIN_COORD_W - 1;
  localparam int unsigned Split = HW / 2;

  typedef struct packed {
    fe_kind_e kind;
    fe_area_t area;
    record_kind_e rec_kind;
    logic [1023:0] record;
  } token_t;

  logic live_q;
  logic back_en;
  logic front_en;
  logic walker_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Preparation
  // ---------------------------------------------------------------------------------------------

  logic prep_valid;
  logic prep_busy;
  token_t prep_token;
  logic prep_walk;
  logic [BIN_COORD_W-1:0] prep_bx;
  logic [BIN_COORD_W-1:0] prep_by;
  logic [StepW-1:0] prep_columns;
  logic [StepW-1:0] prep_rows;
  logic prep_odd_width;
  logic prep_odd_height;
  logic [2:0][HW-1:0] prep_corner;
  logic [2:0][AbW-1:0] prep_a;
  logic [2:0][AbW-1:0] prep_b;
  logic [2:0][AbW-1:0] prep_ab;

  assign front_en   = !prep_valid || walker_load;
  assign in_ready_o = live_q && front_en;

  dm_binner_prep u_prep (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .en_i        (front_en),
      .valid_i     (in_valid_i && in_ready_o),
      .token_i     (in_i),
      .valid_o     (prep_valid),
      .kind_o      (prep_token.kind),
      .area_o      (prep_token.area),
      .rec_kind_o  (prep_token.rec_kind),
      .record_o    (prep_token.record),
      .walk_o      (prep_walk),
      .bx_o        (prep_bx),
      .by_o        (prep_by),
      .columns_o   (prep_columns),
      .rows_o      (prep_rows),
      .odd_width_o (prep_odd_width),
      .odd_height_o(prep_odd_height),
      .corner_o    (prep_corner),
      .a_o         (prep_a),
      .b_o         (prep_b),
      .ab_o        (prep_ab),
      .busy_o      (prep_busy)
  );

  // ---------------------------------------------------------------------------------------------
  // Walker: one 2x2 step per clock
  // ---------------------------------------------------------------------------------------------

  logic walk_valid_q;
  token_t walk_token_q;
  logic walk_q;
  logic [BIN_COORD_W-1:0] bx_q;
  logic [BIN_COORD_W-1:0] by_q;
  logic [BIN_COORD_W-1:0] bx_first_q;
  logic [StepW-1:0] columns_q;
  logic [StepW-1:0] columns_left_q;
  logic [StepW-1:0] rows_left_q;
  logic odd_width_q;
  logic odd_height_q;

  // Edge value as two halves and the carry still owed to the upper one
  typedef struct packed {
    logic [HW-Split-1:0] high;
    logic carry;
    logic [Split-1:0] low;
  } split_t;

  split_t h_step_q[3];
  split_t h_row_q[3];
  split_t h_row_next_q[3];
  logic signed [HW-1:0] step_q[3];
  logic single_column_q;
  logic signed [AbW-1:0] a_q[3];
  logic signed [AbW-1:0] b_q[3];
  logic signed [AbW-1:0] ab_q[3];

  logic final_step;
  logic next_column;
  logic [3:0] in_range;

  logic signed [HW-1:0] h_step[3];
  logic [HW-1:0] h_halves[3];
  logic [HW-1:0] h_owed[3];

  function automatic split_t split(logic [HW-1:0] value);
    return '{high: value[HW-1:Split], carry: 1'b0, low: value[Split-1:0]};
  endfunction

  function automatic logic [HW-1:0] joined(split_t value);
    return {value.high + (HW - Split)'(value.carry), value.low};
  endfunction

  function automatic split_t split_add(split_t value, logic [HW-1:0] step);
    split_t sum;
    logic [Split:0] low;
    low = (Split + 1)'(value.low) + (Split + 1)'(step[Split-1:0]);
    sum.high = value.high + step[HW-1:Split] + (HW - Split)'(value.carry);
    sum.carry = low[Split];
    sum.low = low[Split-1:0];
    return sum;
  endfunction

  // The walker adds its steps in two halves and leaves the carry between them in a register,
  // because synthesis of the whole design built full 46-bit adds as ripple chains, which with the
  // step mux behind them missed the clock. The next row's value is added a clock ahead, which is
  // in time because a box at least two steps wide takes a column step after every row step. A box
  // one step wide steps down every clock, so its row step is taken as its column step.
  for (genvar i = 0; i < 3; i++) begin : gen_edge_values
    assign h_step[i]   = joined(h_step_q[i]);
    assign h_halves[i] = {h_step_q[i].high, h_step_q[i].low};
    assign h_owed[i]   = HW'(h_step_q[i].carry) << Split;
  end

  assign final_step  = !walk_q || (columns_left_q == '0 && rows_left_q == '0);
  assign next_column = (columns_left_q != '0);
  assign walker_load = back_en && (!walk_valid_q || final_step);

  assign in_range[0] = walk_q;
  assign in_range[1] = walk_q && (next_column || odd_width_q);
  assign in_range[2] = walk_q && ((rows_left_q != '0) || odd_height_q);
  assign in_range[3] = in_range[1] && in_range[2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_valid_q <= 1'b0;
    end else if (walker_load) begin
      walk_valid_q <= prep_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (walker_load) begin
      walk_token_q <= prep_token;
      walk_q <= prep_walk;
      bx_q <= prep_bx;
      by_q <= prep_by;
      bx_first_q <= prep_bx;
      columns_q <= prep_columns;
      columns_left_q <= prep_columns;
      rows_left_q <= prep_rows;
      odd_width_q <= prep_odd_width;
      odd_height_q <= prep_odd_height;
      single_column_q <= (prep_columns == '0);
      for (int i = 0; i < 3; i++) begin
        h_step_q[i] <= split(prep_corner[i]);
        h_row_q[i] <= split(prep_corner[i]);
        step_q[i] <= (prep_columns == '0) ? HW'(signed'(prep_b[i])) <<< 1 :
            HW'(signed'(prep_a[i])) <<< 1;
        a_q[i] <= prep_a[i];
        b_q[i] <= prep_b[i];
        ab_q[i] <= prep_ab[i];
      end
    end else if (back_en && walk_valid_q) begin
      if (next_column) begin
        columns_left_q <= columns_left_q - 1'b1;
        bx_q <= bx_q + BIN_COORD_W'(2);
        for (int i = 0; i < 3; i++) begin
          h_step_q[i] <= split_add(h_step_q[i], step_q[i]);
        end
      end else begin
        columns_left_q <= columns_q;
        rows_left_q <= rows_left_q - 1'b1;
        bx_q <= bx_first_q;
        by_q <= by_q + BIN_COORD_W'(2);
        for (int i = 0; i < 3; i++) begin
          h_step_q[i] <= single_column_q ? split_add(h_step_q[i], step_q[i]) : h_row_next_q[i];
          h_row_q[i]  <= h_row_next_q[i];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < 3; i++) begin
      h_row_next_q[i] <= split_add(h_row_q[i], HW'(b_q[i]) <<< 1);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Bin test: slot 0 top left, 1 top right, 2 bottom left, 3 bottom right
  // ---------------------------------------------------------------------------------------------

  logic [3:0] listed;
  logic signed [HW-1:0] h_right[3];
  logic signed [HW-1:0] h_below[3];
  logic signed [HW-1:0] h_diagonal[3];

  for (genvar i = 0; i < 3; i++) begin : gen_corner_values
    dm_row_add #(
        .WIDTH(HW),
        .ROWS (3)
    ) u_right_add (
        .rows_i({HW'(a_q[i]), h_halves[i], h_owed[i]}),
        .sum_o (h_right[i])
    );

    dm_row_add #(
        .WIDTH(HW),
        .ROWS (3)
    ) u_below_add (
        .rows_i({HW'(b_q[i]), h_halves[i], h_owed[i]}),
        .sum_o (h_below[i])
    );

    dm_row_add #(
        .WIDTH(HW),
        .ROWS (3)
    ) u_diagonal_add (
        .rows_i({HW'(ab_q[i]), h_halves[i], h_owed[i]}),
        .sum_o (h_diagonal[i])
    );
  end

  always_comb begin
    listed = in_range;
    for (int i = 0; i < 3; i++) begin
      if (h_step[i] < 0) listed[0] = 1'b0;
      if (h_right[i] < 0) listed[1] = 1'b0;
      if (h_below[i] < 0) listed[2] = 1'b0;
      if (h_diagonal[i] < 0) listed[3] = 1'b0;
    end
  end

  logic test_valid_q;
  token_t test_token_q;
  logic test_final_q;
  logic [3:0] test_listed_q;
  logic [BIN_COORD_W-1:0] test_bx_q;
  logic [BIN_COORD_W-1:0] test_by_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      test_valid_q <= 1'b0;
    end else if (back_en) begin
      test_valid_q <= walk_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (back_en) begin
      test_token_q <= walk_token_q;
      test_final_q <= final_step;
      test_listed_q <= listed;
      test_bx_q <= bx_q;
      test_by_q <= by_q;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Hold register: the newest beat waits for its last flag
  // ---------------------------------------------------------------------------------------------

  bin_beat_t step_beat;
  logic step_hits;
  logic hold_valid_q;
  logic hold_closed_q;
  bin_beat_t hold_beat_q;
  logic hold_open;
  logic push;
  bin_beat_t push_beat;
  logic skid_ready;

  assign back_en = skid_ready;
  assign step_hits = (test_listed_q != '0);
  assign hold_open = hold_valid_q && !hold_closed_q;
  assign push = hold_valid_q && (hold_closed_q || (test_valid_q && step_hits));

  always_comb begin
    step_beat = '0;
    step_beat.kind = test_token_q.kind;
    step_beat.area = test_token_q.area;
    step_beat.rec_kind = test_token_q.rec_kind;
    step_beat.record = test_token_q.record;
    step_beat.first = !(hold_open && step_hits);
    step_beat.last = test_final_q;
    for (int k = 0; k < 4; k++) begin
      if (test_listed_q[k]) begin
        step_beat.hit[k].valid = 1'b1;
        step_beat.hit[k].bx = test_bx_q + BIN_COORD_W'(k % 2);
        step_beat.hit[k].by = test_by_q + BIN_COORD_W'(k / 2);
      end
    end

    push_beat = hold_beat_q;
    push_beat.last = hold_closed_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q  <= 1'b0;
      hold_closed_q <= 1'b0;
    end else if (back_en) begin
      if (test_valid_q && (step_hits || !hold_open) && (step_hits || test_final_q)) begin
        hold_valid_q  <= 1'b1;
        hold_closed_q <= test_final_q;
      end else if (test_valid_q && test_final_q) begin
        hold_closed_q <= 1'b1;
      end else if (push) begin
        hold_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (back_en && test_valid_q && (step_hits || !hold_open) && (step_hits || test_final_q)) begin
      hold_beat_q <= step_beat;
    end
  end

  dm_skid #(
      .T(bin_beat_t)
  ) u_out_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (push),
      .in_ready_o (skid_ready),
      .in_data_i  (push_beat),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Counters and busy
  // ---------------------------------------------------------------------------------------------

  logic taken;
  logic [3:0] out_hits;

  assign taken = out_valid_o && out_ready_i;

  for (genvar k = 0; k < 4; k++) begin : gen_out_hits
    assign out_hits[k] = out_o.hit[k].valid;
  end

  assign bin_hits_o = taken ? 3'(out_hits[0]) + 3'(out_hits[1]) + 3'(out_hits[2]) +
      3'(out_hits[3]) : '0;
  assign tri_binned_o = taken && out_o.first && (out_o.kind == FE_TRI) && (out_hits != '0);
  assign busy_o = prep_busy || walk_valid_q || test_valid_q || hold_valid_q || out_valid_o;

  // Checks
  `DM_ASSERT_KNOWN(a_in_valid_known, in_valid_i)
  `DM_ASSERT_KNOWN(a_out_ready_known, out_ready_i)
  `DM_ASSERT_STABLE_HS(a_in_stable, in_valid_i, in_ready_o, in_i)
  `DM_ASSERT_IMPL(a_reset_ready_low, !live_q, !in_ready_o)
  `DM_ASSERT_IMPL(a_open_same_triangle, hold_open && test_valid_q, test_token_q.kind == FE_TRI)
  `DM_ASSERT_IMPL(a_walk_only_triangles, walk_valid_q && walk_q, walk_token_q.kind == FE_TRI)
  `DM_ASSERT_NEVER(a_hits_outside_walk, test_valid_q && step_hits && test_token_q.kind != FE_TRI)
  `DM_ASSERT_IMPL(a_empty_beat_alone, push && push_beat.hit == '0,
                  push_beat.first && push_beat.last)
  for (genvar i = 0; i < 3; i++) begin : gen_row_checks
    `DM_ASSERT_IMPL(a_row_ahead,
                    back_en && walk_valid_q && !walker_load && !next_column && !single_column_q,
                    joined(h_row_next_q[i]) == joined(h_row_q[i]) + (HW'(b_q[i]) <<< 1))
  end
  `DM_COVER(c_skipped_step, test_valid_q && !step_hits && !test_final_q && hold_open)
  `DM_COVER(c_close_on_empty_step, test_valid_q && !step_hits && test_final_q && hold_open)

endmodule
