// Depth and stencil: early test of rasterized groups and late test of retired beats, sharing
// one plane evaluation and one read-modify-write pipeline.
//
// A retired beat that needs the late test takes the pipeline ahead of a rasterized group. Every
// other retired beat only queues behind the beats before it, so a group and such a beat enter in
// one clock, and beats reach blend in retire order. A group enters only with a tag, its holding
// slots and a reserved place in the output FIFO, and a beat only with a place in the blend FIFO,
// so the pipeline never stalls and late groups can always drain. A group goes late when it
// arrives late, its draw may discard or a late group is pending at one of its quads, and the
// pending count falls when that late group's depth and stencil write is made.

`include "dm_assert.svh"

module dm_depth
  import dm_tbr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Rasterized groups
    input  logic   grp_valid_i,
    output logic   grp_ready_o,
    input  group_t grp_i,

    // Tags and holding slots
    input  logic                       tag_avail_i,
    input  logic      [     TAG_W-1:0] tag_i,
    input  logic      [ HOLD_SLOT_W:0] slots_free_i,
    output logic                       tag_take_o,
    output logic      [TARGET_IDX_W:0] tag_take_targets_o,
    output logic                       tag_free_valid_o,
    output tag_free_t                  tag_free_o,

    // Issue report and groups to the interpolator
    output logic   issue_valid_o,
    output group_t issue_o,
    output logic   out_valid_o,
    input  logic   out_ready_i,
    output group_t out_o,

    // Retired beats in, tested beats to blend
    input  logic    late_valid_i,
    output logic    late_ready_o,
    input  retire_t late_i,
    output logic    blend_valid_o,
    input  logic    blend_ready_i,
    output retire_t blend_o,

    // Depth-stencil tile buffer
    output logic       [TB_BANKS-1:0]                tb_rd_valid_o,
    output tb_rd_req_t [TB_BANKS-1:0]                tb_rd_o,
    input  logic       [TB_BANKS-1:0][TB_WORD_W-1:0] tb_rd_data_i,
    output logic       [TB_BANKS-1:0]                tb_wr_valid_o,
    output tb_wr_req_t [TB_BANKS-1:0]                tb_wr_o,

    // Blocks cleared for their next tile
    input logic                                   clear_set_valid_i,
    input logic         [             SLOT_W-1:0] clear_set_slot_i,
    input slot_layout_t                           clear_set_layout_i,
    input logic         [BLOCKS_PER_TILE_MAX-1:0] clear_set_later_i,
    input logic                                   clear_mark_valid_i,
    input logic         [             SLOT_W-1:0] clear_mark_slot_i,
    input logic         [BLOCKS_PER_TILE_MAX-1:0] clear_mark_blocks_i,

    output logic busy_o
);

  localparam int unsigned EvalStages = 11;
  localparam int unsigned TestStages = 4;
  localparam int unsigned PipeStages = 1 + EvalStages + TestStages;
  localparam int unsigned PayloadDepth = 32;
  localparam int unsigned PayloadCountW = $clog2(PayloadDepth + 1);
  // The credit of an output entry comes back up to 19 cycles after its admission, so 32 entries
  // keep one group and one beat per clock. The RAM macros are 32 deep anyway.
  localparam int unsigned OutDepth = 32;
  localparam int unsigned CreditW = $clog2(OutDepth + 1);
  localparam int unsigned CountW = TAG_W + 1;
  localparam int unsigned QuadIndexW = TB_DEPTH_ADDR_W;
  localparam int unsigned Locations = 1 << QuadIndexW;

  typedef enum logic [1:0] {
    KIND_EARLY,
    KIND_LATE,
    KIND_MARKER,
    KIND_TEST
  } kind_e;

  typedef struct packed {
    kind_e kind;
    logic buffer;
    logic [BLOCK_IN_TILE_W-1:0] block;
    quad_t [QUADS_PER_GROUP-1:0] quad;
    logic [PIXELS_PER_GROUP-1:0] discard;
    logic front_facing;
    logic msaa4;
    logic hiz_writer;
    be_state_t state;
  } item_t;

  // Beats are queued as their group and the rest, each narrow enough for the RAM FIFO
  typedef struct packed {
    logic [TARGET_IDX_W-1:0] target;
    logic first;
    logic last;
    logic [PIXELS_PER_GROUP-1:0][COLOR_W-1:0] color;
    logic [PIXELS_PER_GROUP-1:0] discard;
  } beat_rest_t;

  // The group half of the beat travels in its own FIFO
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic beat_rest_t rest_of(retire_t beat);
    beat_rest_t rest;
    rest.target = beat.target;
    rest.first = beat.first;
    rest.last = beat.last;
    rest.color = beat.color;
    rest.discard = beat.discard;
    return rest;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic retire_t join_beat(group_t group, beat_rest_t rest);
    retire_t beat;
    beat.group = group;
    beat.target = rest.target;
    beat.first = rest.first;
    beat.last = rest.last;
    beat.color = rest.color;
    beat.discard = rest.discard;
    return beat;
  endfunction

  function automatic logic [QuadIndexW-1:0] location(logic [BLOCK_IN_TILE_W-1:0] block,
                                                     logic qx_high, logic qy_high);
    return {block, qy_high, qx_high};
  endfunction

  // Input skid buffers
  logic    grp_valid;
  logic    grp_ready;
  group_t  grp;
  logic    late_valid;
  logic    late_ready;
  retire_t late;

  dm_skid #(
      .T(group_t)
  ) u_grp_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (grp_valid_i),
      .in_ready_o (grp_ready_o),
      .in_data_i  (grp_i),
      .out_valid_o(grp_valid),
      .out_ready_i(grp_ready),
      .out_data_o (grp)
  );

  dm_skid #(
      .T(retire_t)
  ) u_late_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (late_valid_i),
      .in_ready_o (late_ready_o),
      .in_data_i  (late_i),
      .out_valid_o(late_valid),
      .out_ready_i(late_ready),
      .out_data_o (late)
  );

  // Pending-late counts per quad location
  logic [NUM_TILE_BUFFERS-1:0][TB_BANKS-1:0][Locations-1:0][CountW-1:0] pending_q;
  logic [TB_BANKS-1:0] pending_here;

  always_comb begin
    for (int unsigned k = 0; k < TB_BANKS; k++) begin
      pending_here[k] = grp.quad[k].valid &&
          (pending_q[grp.slot[0]][k][
           location(grp.block_in_tile, grp.quad[k].qx[1], grp.quad[k].qy[1])] != '0);
    end
  end

  // Admission
  logic [CreditW-1:0] out_reserved_q;
  logic [CreditW-1:0] blend_reserved_q;
  logic grp_marker;
  logic grp_goes_late;
  logic late_test;
  logic take_late;
  logic take_test;
  logic take_grp;
  logic grp_admissible;

  assign grp_marker = grp.tile_last;
  assign grp_goes_late = grp.late || grp.state.may_discard || (|pending_here);
  assign late_test = late.group.late && late.first;
  assign take_late = late_valid && (blend_reserved_q < CreditW'(OutDepth));
  assign take_test = take_late && late_test;
  assign grp_admissible = grp_marker
      || (tag_avail_i && slots_free_i >= (HOLD_SLOT_W + 1)'(grp.targets)
          && out_reserved_q < CreditW'(OutDepth));
  assign take_grp = grp_valid && grp_admissible && !take_test;

  assign late_ready = take_late;
  assign grp_ready = take_grp;
  assign tag_take_o = take_grp && !grp_marker;
  assign tag_take_targets_o = grp.targets;

  // Admitted item and the group it issues
  item_t  admit;
  group_t grp_issued;

  logic   admit_valid;
  assign admit_valid = take_test || take_grp;

  always_comb begin
    grp_issued = grp;
    grp_issued.late = !grp_marker && grp_goes_late;
    grp_issued.tag = grp_marker ? grp.tag : tag_i;
  end

  always_comb begin
    admit = '0;
    if (take_test) begin
      admit.kind = KIND_TEST;
      admit.buffer = late.group.slot[0];
      admit.block = late.group.block_in_tile;
      admit.quad = late.group.quad;
      admit.discard = late.discard;
      admit.front_facing = late.group.front_facing;
      admit.msaa4 = late.group.msaa4;
      admit.state = late.group.state;
    end else if (take_grp) begin
      admit.kind = grp_marker ? KIND_MARKER : (grp_goes_late ? KIND_LATE : KIND_EARLY);
      admit.buffer = grp.slot[0];
      admit.block = grp.block_in_tile;
      admit.quad = grp.quad;
      admit.front_facing = grp.front_facing;
      admit.msaa4 = grp.msaa4;
      admit.state = grp.state;
    end
  end

  // Plane evaluation
  item_t admit_q;
  depth_plane_t admit_plane_q;
  logic [BLOCK_COORD_W-1:0] admit_block_x_q;
  logic [BLOCK_COORD_W-1:0] admit_block_y_q;
  logic admit_msaa4_q;
  logic eval_valid;
  logic [QUADS_PER_GROUP-1:0][SAMPLES_PER_QUAD-1:0] eval_range;
  logic [QUADS_PER_GROUP-1:0][SAMPLES_PER_QUAD-1:0][DEPTH_W-1:0] eval_depth;
  logic [QUADS_PER_GROUP-1:0][1:0] admit_qx;
  logic [QUADS_PER_GROUP-1:0][1:0] admit_qy;

  logic admit_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      admit_valid_q <= 1'b0;
    end else begin
      admit_valid_q <= admit_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (admit_valid) begin
      admit_q <= admit;
      admit_plane_q <= take_test ? late.group.plane : grp.plane;
      admit_block_x_q <= take_test ? late.group.block_x : grp.block_x;
      admit_block_y_q <= take_test ? late.group.block_y : grp.block_y;
      admit_msaa4_q <= take_test ? late.group.msaa4 : grp.msaa4;
    end
  end

  for (genvar k = 0; k < QUADS_PER_GROUP; k++) begin : gen_quad_pos
    assign admit_qx[k] = admit_q.quad[k].qx;
    assign admit_qy[k] = admit_q.quad[k].qy;
  end

  dm_depth_eval u_eval (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (admit_valid_q),
      .plane_i   (admit_plane_q),
      .block_x_i (admit_block_x_q),
      .block_y_i (admit_block_y_q),
      .qx_i      (admit_qx),
      .qy_i      (admit_qy),
      .msaa4_i   (admit_msaa4_q),
      .valid_o   (eval_valid),
      .in_range_o(eval_range),
      .depth_o   (eval_depth)
  );

  // Items wait beside the evaluation
  item_t [EvalStages-1:0] eval_items_q;

  logic  [EvalStages-1:0] eval_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eval_valid_q <= '0;
    end else begin
      eval_valid_q <= {eval_valid_q[EvalStages-2:0], admit_valid_q};
    end
  end

  // Item registers load every clock like the evaluation beside them, so the valid bits do not
  // fan out to their enables
  always_ff @(posedge clk_i) begin
    eval_items_q <= {eval_items_q[EvalStages-2:0], admit_q};
  end

  // Coverage to test: rasterized, in depth range, and not discarded by the shader
  item_t evaluated;
  item_t tested;
  logic tested_rmw;
  logic [QUADS_PER_GROUP-1:0][SAMPLES_PER_QUAD-1:0] evaluated_coverage;
  logic [QUADS_PER_GROUP-1:0][SAMPLES_PER_QUAD-1:0] tested_coverage;

  logic tested_valid;
  assign evaluated = eval_items_q[EvalStages-1];
  assign tested_valid = eval_valid_q[EvalStages-1];
  assign tested_rmw = (evaluated.kind == KIND_EARLY || evaluated.kind == KIND_TEST)
      && (evaluated.state.depth_test || evaluated.state.stencil_enable);

  always_comb begin
    for (int unsigned k = 0; k < QUADS_PER_GROUP; k++) begin
      for (int unsigned p = 0; p < PIXELS_PER_QUAD; p++) begin
        for (int unsigned s = 0; s < SAMPLES_PER_PIXEL; s++) begin
          evaluated_coverage[k][4*p+s] = evaluated.quad[k].valid
              && evaluated.quad[k].coverage[4*p+s] && eval_range[k][4*p+s]
              && !(evaluated.kind == KIND_TEST && evaluated.discard[4*k+p]);
        end
      end
    end
  end

  // Items that hierarchical Z rejects enter the test without coverage
  logic hiz_reject;
  logic hiz_writer;


  always_comb begin
    tested = evaluated;
    tested.hiz_writer = hiz_writer;
    tested_coverage = hiz_reject ? '0 : evaluated_coverage;
  end

  logic test_valid;
  logic [QUADS_PER_GROUP-1:0][SAMPLES_PER_QUAD-1:0] test_coverage;

  dm_depth_test u_test (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .valid_i       (tested_valid),
      .rmw_i         (tested_rmw),
      .buffer_i      (tested.buffer),
      .block_i       (tested.block),
      .quad_i        (tested.quad),
      .coverage_i    (tested_coverage),
      .depth_i       (eval_depth),
      .front_facing_i(tested.front_facing),
      .state_i       (tested.state),
      .valid_o       (test_valid),
      .coverage_o    (test_coverage),
      .tb_rd_valid_o (tb_rd_valid_o),
      .tb_rd_o       (tb_rd_o),
      .tb_rd_data_i  (tb_rd_data_i),
      .tb_wr_valid_o (tb_wr_valid_o),
      .tb_wr_o       (tb_wr_o)
  );

  // Items wait beside the test
  item_t [TestStages-1:0] test_items_q;

  logic  [TestStages-1:0] test_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      test_valid_q <= '0;
    end else begin
      test_valid_q <= {test_valid_q[TestStages-2:0], tested_valid};
    end
  end

  always_ff @(posedge clk_i) begin
    test_items_q <= {test_items_q[TestStages-2:0], tested};
  end

  // Group and beat payloads queue in admission order
  logic grp_payload_valid;
  logic grp_payload_in_ready;
  group_t grp_payload;
  logic grp_payload_pop;
  logic [PayloadCountW-1:0] grp_payload_count;
  logic late_payload_valid;
  logic late_payload_rest_valid;
  logic late_payload_in_ready;
  logic late_payload_rest_in_ready;
  retire_t late_payload;
  group_t late_payload_group;
  beat_rest_t late_payload_rest;
  logic [PayloadCountW-1:0] late_payload_count;
  logic [PayloadCountW-1:0] late_payload_rest_count;
  logic late_head_test;
  logic late_pop;

  dm_fifo_ram #(
      .T    (group_t),
      .DEPTH(PayloadDepth)
  ) u_grp_payload (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (take_grp),
      .in_ready_o (grp_payload_in_ready),
      .in_data_i  (grp_issued),
      .out_valid_o(grp_payload_valid),
      .out_ready_i(grp_payload_pop),
      .out_data_o (grp_payload),
      .count_o    (grp_payload_count)
  );

  dm_fifo_ram #(
      .T    (group_t),
      .DEPTH(PayloadDepth)
  ) u_late_payload_group (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (take_late),
      .in_ready_o (late_payload_in_ready),
      .in_data_i  (late.group),
      .out_valid_o(late_payload_valid),
      .out_ready_i(late_pop),
      .out_data_o (late_payload_group),
      .count_o    (late_payload_count)
  );

  dm_fifo_ram #(
      .T    (beat_rest_t),
      .DEPTH(PayloadDepth)
  ) u_late_payload_rest (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (take_late),
      .in_ready_o (late_payload_rest_in_ready),
      .in_data_i  (rest_of(late)),
      .out_valid_o(late_payload_rest_valid),
      .out_ready_i(late_pop),
      .out_data_o (late_payload_rest),
      .count_o    (late_payload_rest_count)
  );

  assign late_payload = join_beat(late_payload_group, late_payload_rest);

  // Result of an item
  item_t done;
  logic [QUADS_PER_GROUP-1:0][SAMPLES_PER_QUAD-1:0] late_coverage_q;
  logic done_any;
  group_t done_group;
  retire_t done_beat;
  logic done_drop;
  logic done_issue;
  logic done_blend;
  logic done_release;

  assign done = test_items_q[TestStages-1];

  // Only the kind and quad position of a finished item are still needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_done;
  assign unused_done = ^{done.state, done.discard, done.front_facing, done.quad};
  /* verilator lint_on UNUSEDSIGNAL */

  // Hierarchical Z checks items as they enter the test and follows the words they write
  dm_depth_hiz u_hiz (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .check_valid_i      (tested_valid),
      .check_early_i      (evaluated.kind == KIND_EARLY),
      .check_rmw_i        (tested_rmw),
      .check_buffer_i     (evaluated.buffer),
      .check_block_i      (evaluated.block),
      .check_coverage_i   (evaluated_coverage),
      .check_depth_i      (eval_depth),
      .check_state_i      (evaluated.state),
      .reject_o           (hiz_reject),
      .writer_o           (hiz_writer),
      .write_done_i       (test_valid),
      .write_writer_i     (done.hiz_writer),
      .write_buffer_i     (done.buffer),
      .write_block_i      (done.block),
      .write_msaa4_i      (done.msaa4),
      .write_valid_i      (tb_wr_valid_o),
      .write_i            (tb_wr_o),
      .clear_set_valid_i  (clear_set_valid_i),
      .clear_set_slot_i   (clear_set_slot_i),
      .clear_set_layout_i (clear_set_layout_i),
      .clear_set_later_i  (clear_set_later_i),
      .clear_mark_valid_i (clear_mark_valid_i),
      .clear_mark_slot_i  (clear_mark_slot_i),
      .clear_mark_blocks_i(clear_mark_blocks_i)
  );
  assign done_any = |test_coverage;

  always_comb begin
    done_group = grp_payload;
    done_beat  = late_payload;
    for (int unsigned k = 0; k < QUADS_PER_GROUP; k++) begin
      if (done.kind != KIND_MARKER) begin
        done_group.quad[k].coverage = test_coverage[k];
      end
      if (late_head_test) begin
        done_beat.group.quad[k].coverage = test_coverage[k];
      end else if (late_payload.group.late) begin
        done_beat.group.quad[k].coverage = late_coverage_q[k];
      end
    end
  end

  assign done_drop = test_valid && (done.kind == KIND_EARLY || done.kind == KIND_LATE) && !done_any;
  assign done_issue = test_valid && (done.kind == KIND_MARKER
      || ((done.kind == KIND_EARLY || done.kind == KIND_LATE) && done_any));

  // A beat that needs no late test leaves once it reaches the head. A tested beat leaves with
  // its result, and by then every beat ahead of it has left, because each left at the latest
  // one pipeline length after its admission.
  assign late_head_test = late_payload.group.late && late_payload.first;
  assign late_pop = late_payload_valid
      && (!late_head_test || (test_valid && done.kind == KIND_TEST));
  assign done_blend = late_pop;

  assign grp_payload_pop = test_valid && done.kind != KIND_TEST;
  assign done_release = test_valid && (done.kind == KIND_TEST
      || (done.kind == KIND_LATE && !done_any));

  always_ff @(posedge clk_i) begin
    if (test_valid && done.kind == KIND_TEST) begin
      late_coverage_q <= test_coverage;
    end
  end

  // Output stage
  logic out_push_q;
  logic blend_push_q;
  retire_t blend_push_data_q;
  logic out_in_ready;
  logic blend_in_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_o <= 1'b0;
      out_push_q <= 1'b0;
      blend_push_q <= 1'b0;
      tag_free_valid_o <= 1'b0;
    end else begin
      issue_valid_o <= done_issue;
      out_push_q <= done_issue && done.kind != KIND_MARKER;
      blend_push_q <= done_blend;
      tag_free_valid_o <= done_drop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (done_issue) begin
      issue_o <= done_group;
    end
    if (done_blend) begin
      blend_push_data_q <= done_beat;
    end
    if (done_drop) begin
      tag_free_o.tag <= grp_payload.tag;
      tag_free_o.targets <= grp_payload.targets;
    end
  end

  logic [CreditW-1:0] out_count;
  logic [CreditW-1:0] blend_count;

  dm_fifo_ram #(
      .T    (group_t),
      .DEPTH(OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (out_push_q),
      .in_ready_o (out_in_ready),
      .in_data_i  (issue_o),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_o),
      .count_o    (out_count)
  );

  group_t blend_group;
  beat_rest_t blend_rest;
  logic blend_fifo_valid;
  logic blend_fifo_pop;
  logic blend_rest_valid;
  logic blend_rest_in_ready;
  logic [CreditW-1:0] blend_rest_count;

  dm_fifo_ram #(
      .T    (group_t),
      .DEPTH(OutDepth)
  ) u_blend_group (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (blend_push_q),
      .in_ready_o (blend_in_ready),
      .in_data_i  (blend_push_data_q.group),
      .out_valid_o(blend_fifo_valid),
      .out_ready_i(blend_fifo_pop),
      .out_data_o (blend_group),
      .count_o    (blend_count)
  );

  dm_fifo_ram #(
      .T    (beat_rest_t),
      .DEPTH(OutDepth)
  ) u_blend_rest (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (blend_push_q),
      .in_ready_o (blend_rest_in_ready),
      .in_data_i  (rest_of(blend_push_data_q)),
      .out_valid_o(blend_rest_valid),
      .out_ready_i(blend_fifo_pop),
      .out_data_o (blend_rest),
      .count_o    (blend_rest_count)
  );

  // A skid buffer on the way to blend, so that blend's ready only loads registers here and does
  // not reach the FIFO read pointers
  logic blend_skid_ready;

  assign blend_fifo_pop = blend_fifo_valid && blend_skid_ready;

  dm_skid #(
      .T(retire_t)
  ) u_blend_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (blend_fifo_valid),
      .in_ready_o (blend_skid_ready),
      .in_data_i  (join_beat(blend_group, blend_rest)),
      .out_valid_o(blend_valid_o),
      .out_ready_i(blend_ready_i),
      .out_data_o (blend_o)
  );

  // Output credits: reserved at admission, returned at the pop or the drop
  logic out_pop;
  logic blend_pop;
  assign out_pop   = out_valid_o && out_ready_i;
  assign blend_pop = blend_valid_o && blend_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_reserved_q   <= '0;
      blend_reserved_q <= '0;
    end else begin
      out_reserved_q <= out_reserved_q + CreditW'(take_grp && !grp_marker) - CreditW'(out_pop)
          - CreditW'(tag_free_valid_o);
      blend_reserved_q <= blend_reserved_q + CreditW'(take_late) - CreditW'(blend_pop);
    end
  end

  // Pending-late counts rise at a late admission and fall at its write or its drop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      for (int unsigned b = 0; b < NUM_TILE_BUFFERS; b++) begin
        for (int unsigned k = 0; k < TB_BANKS; k++) begin
          for (int unsigned a = 0; a < Locations; a++) begin
            logic up;
            logic down;
            up = take_grp && !grp_marker && grp_goes_late && grp.slot[0] == 1'(b)
                && grp.quad[k].valid
                && location(grp.block_in_tile, grp.quad[k].qx[1], grp.quad[k].qy[1]) ==
                QuadIndexW'(a);
            down = done_release && done.buffer == 1'(b) && done.quad[k].valid &&
                location(done.block, done.quad[k].qx[1], done.quad[k].qy[1]) == QuadIndexW'(a);
            if (up && !down) begin
              pending_q[b][k][a] <= pending_q[b][k][a] + 1'b1;
            end else if (down && !up) begin
              pending_q[b][k][a] <= pending_q[b][k][a] - 1'b1;
            end
          end
        end
      end
    end
  end

  assign busy_o = grp_valid || late_valid || admit_valid_q || (|eval_valid_q) || (|test_valid_q)
      || (|out_reserved_q) || (|blend_reserved_q) || grp_payload_valid || late_payload_valid
      || issue_valid_o || blend_push_q;

  // Checks
  `DM_ASSERT_KNOWN(a_valid_known, {grp_valid_i, late_valid_i, out_ready_i, blend_ready_i})
  `DM_ASSERT_STABLE_HS(a_out_stable, out_valid_o, out_ready_i, out_o)
  `DM_ASSERT_STABLE_HS(a_blend_stable, blend_valid_o, blend_ready_i, blend_o)
  `DM_ASSERT_NEVER(a_grp_payload_overflow, take_grp && !grp_payload_in_ready)
  `DM_ASSERT_NEVER(a_late_payload_overflow, take_late && !late_payload_in_ready)
  `DM_ASSERT(a_eval_aligned, eval_valid == tested_valid)
  `DM_ASSERT_IMPL(a_grp_payload_ready, grp_payload_pop, grp_payload_valid)
  `DM_ASSERT_IMPL(a_test_at_head, test_valid && done.kind == KIND_TEST,
                  late_payload_valid && late_payload_rest_valid && late_head_test)
  `DM_ASSERT(
      a_late_payload_halves,
      late_payload_count == late_payload_rest_count && late_payload_in_ready == late_payload_rest_in_ready)
  `DM_ASSERT(a_grp_payload_bound, grp_payload_count <= PayloadCountW'(PipeStages))
  `DM_ASSERT(a_late_payload_bound, late_payload_count <= PayloadCountW'(PipeStages))
  `DM_ASSERT_NEVER(a_test_with_group, take_test && take_grp)
  `DM_COVER(c_group_with_beat, take_grp && take_late)
  `DM_ASSERT(
      a_blend_halves,
      blend_count == blend_rest_count && blend_fifo_valid == blend_rest_valid && blend_in_ready == blend_rest_in_ready)
  `DM_ASSERT_NEVER(a_out_overflow, out_push_q && !out_in_ready)
  `DM_ASSERT_NEVER(a_blend_overflow, blend_push_q && !blend_in_ready)
  `DM_ASSERT_NEVER(a_take_without_tag, tag_take_o && !tag_avail_i)
  `DM_ASSERT_NEVER(a_pending_underflow,
                   done_release && done.quad[0].valid && pending_q[done.buffer][0][location(
                   done.block, done.quad[0].qx[1], done.quad[0].qy[1])] == '0)
  `DM_ASSERT_IMPL(a_credit_covers_out, 1'b1, out_count <= CreditW'(out_reserved_q))
  `DM_ASSERT_IMPL(a_credit_covers_blend, 1'b1, blend_count <= CreditW'(blend_reserved_q))

endmodule
