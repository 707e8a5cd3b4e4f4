// Depth-stencil read-modify-write of one group per clock with forwarding.
//
// A group reads its quads' depth words, tests every covered sample when the data returns and
// writes the new depth and stencil one cycle later. Writes of the three groups ahead of it
// land after its read, so they are forwarded lane by lane into the returned words, youngest
// first. That keeps one group per clock even when consecutive groups hit the same quads.

`include "dm_assert.svh"

module dm_depth_test
  import dm_tbr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                                                               valid_i,
    input logic                                                               rmw_i,
    input logic                                                               buffer_i,
    input logic      [BLOCK_IN_TILE_W-1:0]                                    block_i,
    input quad_t     [QUADS_PER_GROUP-1:0]                                    quad_i,
    input logic      [QUADS_PER_GROUP-1:0][SAMPLES_PER_QUAD-1:0]              coverage_i,
    input logic      [QUADS_PER_GROUP-1:0][SAMPLES_PER_QUAD-1:0][DEPTH_W-1:0] depth_i,
    input logic                                                               front_facing_i,
    input be_state_t                                                          state_i,

    output logic                                             valid_o,
    output logic [QUADS_PER_GROUP-1:0][SAMPLES_PER_QUAD-1:0] coverage_o,

    output logic       [TB_BANKS-1:0]                tb_rd_valid_o,
    output tb_rd_req_t [TB_BANKS-1:0]                tb_rd_o,
    input  logic       [TB_BANKS-1:0][TB_WORD_W-1:0] tb_rd_data_i,
    output logic       [TB_BANKS-1:0]                tb_wr_valid_o,
    output tb_wr_req_t [TB_BANKS-1:0]                tb_wr_o
);

  localparam int unsigned Stages = 1 + TB_RD_LATENCY;
  localparam int unsigned History = 2;

  typedef struct packed {
    logic valid;
    logic rmw;
    logic buffer;
    logic [TB_BANKS-1:0] bank_en;
    logic [TB_BANKS-1:0][TB_DEPTH_ADDR_W-1:0] addr;
    logic [QUADS_PER_GROUP-1:0][SAMPLES_PER_QUAD-1:0] coverage;
    logic [QUADS_PER_GROUP-1:0][SAMPLES_PER_QUAD-1:0][DEPTH_W-1:0] depth;
    logic depth_test;
    logic depth_write;
    compare_e depth_func;
    logic stencil_enable;
    stencil_face_t face;
  } stage_t;

  typedef struct packed {
    logic valid;
    logic buffer;
    logic [TB_BANKS-1:0] bank_en;
    logic [TB_BANKS-1:0][TB_DEPTH_ADDR_W-1:0] addr;
    logic [TB_BANKS-1:0][TB_LANES-1:0] lanes;
    logic [TB_BANKS-1:0][TB_WORD_W-1:0] data;
  } write_t;

  function automatic logic compare(compare_e func, logic [DEPTH_W-1:0] incoming,
                                   logic [DEPTH_W-1:0] stored);
    unique case (func)
      CMP_NEVER:    return 1'b0;
      CMP_LESS:     return incoming < stored;
      CMP_EQUAL:    return incoming == stored;
      CMP_LEQUAL:   return incoming <= stored;
      CMP_GREATER:  return incoming > stored;
      CMP_NOTEQUAL: return incoming != stored;
      CMP_GEQUAL:   return incoming >= stored;
      default:      return 1'b1;
    endcase
  endfunction

  function automatic logic [STENCIL_W-1:0] stencil_op(stencil_op_e op, logic [STENCIL_W-1:0] s,
                                                      logic [STENCIL_W-1:0] ref_value);
    unique case (op)
      SOP_ZERO:      return '0;
      SOP_REPLACE:   return ref_value;
      SOP_INCR_SAT:  return (s == '1) ? s : s + 1'b1;
      SOP_DECR_SAT:  return (s == '0) ? s : s - 1'b1;
      SOP_INVERT:    return ~s;
      SOP_INCR_WRAP: return s + 1'b1;
      SOP_DECR_WRAP: return s - 1'b1;
      default:       return s;
    endcase
  endfunction

  // Input stage, which also issues the reads
  stage_t in_stage;

  always_comb begin
    in_stage = '0;
    in_stage.valid = valid_i;
    in_stage.rmw = rmw_i;
    in_stage.buffer = buffer_i;
    in_stage.coverage = coverage_i;
    in_stage.depth = depth_i;
    in_stage.depth_test = state_i.depth_test;
    in_stage.depth_write = state_i.depth_write;
    in_stage.depth_func = state_i.depth_func;
    in_stage.stencil_enable = state_i.stencil_enable;
    in_stage.face = front_facing_i ? state_i.stencil_front : state_i.stencil_back;
    for (int unsigned k = 0; k < TB_BANKS; k++) begin
      in_stage.addr[k] = {block_i, quad_i[k].qy[1], quad_i[k].qx[1]};
      in_stage.bank_en[k] = valid_i && rmw_i && quad_i[k].valid && (|coverage_i[k]);
    end
  end

  stage_t [Stages-1:0] stage_q;
  logic [Stages-1:0] stage_valid_q;
  logic [Stages-1:0][TB_BANKS-1:0] stage_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
      stage_bank_q  <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[Stages-2:0], in_stage.valid};
      stage_bank_q  <= {stage_bank_q[Stages-2:0], in_stage.bank_en};
    end
  end

  // The stage registers load every clock. Their valid bits would otherwise enable some 1700
  // flops each.
  always_ff @(posedge clk_i) begin
    stage_q <= {stage_q[Stages-2:0], in_stage};
  end

  for (genvar k = 0; k < TB_BANKS; k++) begin : gen_read
    assign tb_rd_valid_o[k]  = stage_bank_q[0][k];
    assign tb_rd_o[k].buffer = stage_q[0].buffer;
    assign tb_rd_o[k].addr   = TB_COLOR_ADDR_W'(stage_q[0].addr[k]);
  end

  // Returned words with the later writes forwarded, the writing stage youngest
  stage_t test;
  write_t write_q;
  write_t [History-1:0] history_q;
  logic [TB_BANKS-1:0][TB_WORD_W-1:0] stored;

  always_comb begin
    test = stage_q[Stages-1];
    test.valid = stage_valid_q[Stages-1];
    test.bank_en = stage_bank_q[Stages-1];
  end

  // Forwarding matches, found a clock ahead against the item that tests next, so the address
  // compares stay off the path from the forwarded words through the test
  logic [TB_BANKS-1:0] write_match_q;
  logic [History-1:0][TB_BANKS-1:0] history_match_q;

  always_comb begin
    for (int unsigned k = 0; k < TB_BANKS; k++) begin
      stored[k] = tb_rd_data_i[k];
      for (int signed h = History - 1; h >= 0; h--) begin
        if (history_match_q[h][k]) begin
          for (int unsigned l = 0; l < TB_LANES; l++) begin
            if (history_q[h].lanes[k][l]) begin
              stored[k][TB_LANE_W*l+:TB_LANE_W] = history_q[h].data[k][TB_LANE_W*l+:TB_LANE_W];
            end
          end
        end
      end
      if (write_match_q[k]) begin
        for (int unsigned l = 0; l < TB_LANES; l++) begin
          if (write_q.lanes[k][l]) begin
            stored[k][TB_LANE_W*l+:TB_LANE_W] = write_q.data[k][TB_LANE_W*l+:TB_LANE_W];
          end
        end
      end
    end
  end

  // Per-sample test and update
  write_t test_write;
  logic [QUADS_PER_GROUP-1:0][SAMPLES_PER_QUAD-1:0] survive;

  always_comb begin
    test_write = '0;
    test_write.valid = test.valid && test.rmw;
    test_write.buffer = test.buffer;
    test_write.addr = test.addr;
    test_write.bank_en = test.bank_en;
    survive = test.coverage;
    for (int unsigned k = 0; k < TB_BANKS; k++) begin
      for (int unsigned l = 0; l < TB_LANES; l++) begin
        logic [DEPTH_W-1:0] old_depth;
        logic [STENCIL_W-1:0] old_stencil;
        logic [STENCIL_W-1:0] op_value;
        logic stencil_pass;
        logic depth_pass;
        stencil_op_e op;
        old_depth = stored[k][TB_LANE_W*l+:DEPTH_W];
        old_stencil = stored[k][TB_LANE_W*l+DEPTH_W+:STENCIL_W];
        stencil_pass = !test.stencil_enable || compare(
          test.face.func,
          DEPTH_W'(test.face.ref_value & test.face.read_mask),
          DEPTH_W'(old_stencil & test.face.read_mask)
        );
        depth_pass = !test.depth_test || compare(test.depth_func, test.depth[k][l], old_depth);
        op = !stencil_pass ? test.face.fail_op : (!depth_pass ? test.face.zfail_op
                                                              : test.face.zpass_op);
        op_value = stencil_op(op, old_stencil, test.face.ref_value);
        // Lanes left out keep the stored word, because hierarchical Z takes its range from
        // every lane of a written word
        test_write.data[k][TB_LANE_W*l+:TB_LANE_W] = stored[k][TB_LANE_W*l+:TB_LANE_W];
        if (test.coverage[k][l]) begin
          test_write.data[k][TB_LANE_W*l+:TB_LANE_W] = {
            test.stencil_enable ? ((old_stencil & ~test.face.write_mask)
                                   | (op_value & test.face.write_mask)) : old_stencil,
            (test.depth_test && test.depth_write && stencil_pass && depth_pass)
                ? test.depth[k][l] : old_depth
          };
        end
        test_write.lanes[k][l] = test.bank_en[k] && test.coverage[k][l]
            && (test.stencil_enable || (test.depth_test && test.depth_write));
        if (test.rmw) begin
          survive[k][l] = test.coverage[k][l] && stencil_pass && depth_pass;
        end
      end
      test_write.bank_en[k] = test.bank_en[k] && (|test_write.lanes[k]);
    end
  end

  // Write stage and write history
  logic valid_q;
  logic [QUADS_PER_GROUP-1:0][SAMPLES_PER_QUAD-1:0] coverage_q;

  write_t write_data_q;
  logic write_valid_q;
  write_t [History-1:0] history_data_q;
  logic [History-1:0] history_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      write_valid_q <= 1'b0;
      history_valid_q <= '0;
    end else begin
      valid_q <= test.valid;
      write_valid_q <= test_write.valid;
      history_valid_q <= {history_valid_q[History-2:0], write_valid_q};
    end
  end

  always_ff @(posedge clk_i) begin
    coverage_q <= survive;
    write_data_q <= test_write;
    history_data_q <= {history_data_q[History-2:0], write_data_q};
  end

  always_comb begin
    write_q = write_data_q;
    write_q.valid = write_valid_q;
    for (int unsigned h = 0; h < History; h++) begin
      history_q[h] = history_data_q[h];
      history_q[h].valid = history_valid_q[h];
    end
  end

  // The write made now is the youngest source of the next test, today's write the first entry
  // of its history, and each history entry the next one
  function automatic logic [TB_BANKS-1:0] forwards(
      logic valid, logic [TB_BANKS-1:0] bank_en, logic buffer,
      logic [TB_BANKS-1:0][TB_DEPTH_ADDR_W-1:0] addr, logic item_buffer,
      logic [TB_BANKS-1:0][TB_DEPTH_ADDR_W-1:0] item_addr);
    logic [TB_BANKS-1:0] match;
    for (int unsigned k = 0; k < TB_BANKS; k++) begin
      match[k] = valid && bank_en[k] && buffer == item_buffer && addr[k] == item_addr[k];
    end
    return match;
  endfunction

  logic next_buffer;
  logic [TB_BANKS-1:0][TB_DEPTH_ADDR_W-1:0] next_addr;
  assign next_buffer = stage_q[Stages-2].buffer;
  assign next_addr   = stage_q[Stages-2].addr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_match_q   <= '0;
      history_match_q <= '0;
    end else begin
      write_match_q <= forwards(test_write.valid, test_write.bank_en, test_write.buffer,
                                test_write.addr, next_buffer, next_addr);
      history_match_q[0] <= forwards(write_q.valid, write_q.bank_en, write_q.buffer,
                                     write_q.addr, next_buffer, next_addr);
      for (int unsigned h = 1; h < History; h++) begin
        history_match_q[h] <= forwards(history_q[h-1].valid, history_q[h-1].bank_en,
                                       history_q[h-1].buffer, history_q[h-1].addr,
                                       next_buffer, next_addr);
      end
    end
  end

  for (genvar k = 0; k < TB_BANKS; k++) begin : gen_write
    assign tb_wr_valid_o[k] = write_q.valid && write_q.bank_en[k];
    assign tb_wr_o[k].buffer = write_q.buffer;
    assign tb_wr_o[k].addr = TB_COLOR_ADDR_W'(write_q.addr[k]);
    assign tb_wr_o[k].lane_en = write_q.lanes[k];
    assign tb_wr_o[k].data = write_q.data[k];
  end

  assign valid_o = valid_q;
  assign coverage_o = coverage_q;

  // Only the depth and stencil fields of the draw state are used here
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_state;
  assign unused_state = ^{state_i.blend, state_i.blend_constant, state_i.draw_id,
                          state_i.may_discard, state_i.reserved};
  /* verilator lint_on UNUSEDSIGNAL */

  // Checks
  `DM_ASSERT_KNOWN(a_valid_known, valid_i)
  `DM_ASSERT(a_write_match, write_match_q == forwards(write_q.valid, write_q.bank_en,
                                                     write_q.buffer, write_q.addr, test.buffer,
                                                     test.addr))
  for (genvar h = 0; h < History; h++) begin : gen_match_checks
    `DM_ASSERT(a_history_match, history_match_q[h] == forwards(
               history_q[h].valid, history_q[h].bank_en, history_q[h].buffer, history_q[h].addr,
               test.buffer, test.addr))
  end
  `DM_ASSERT_IMPL(a_read_known, |tb_rd_valid_o, !$isunknown(tb_rd_o))
  `DM_ASSERT_IMPL(a_write_known, |tb_wr_valid_o, !$isunknown(tb_wr_o))
  `DM_ASSERT_IMPL(a_survivors_covered, valid_o, (coverage_o & ~$past(test.coverage)) == '0)
  for (genvar k = 0; k < TB_BANKS; k++) begin : gen_checks
    `DM_ASSERT_IMPL(a_write_after_read, tb_wr_valid_o[k], $past(tb_rd_valid_o[k], Stages))
  end

endmodule
