// Blend: read-modify-write of the tile buffer's colour for each retired target beat.
//
// A beat takes one pass per colour word of its quads, and RGBA16F at 4x takes each word in two
// passes of two banks, so sixteen FP16 blends serve both sample counts. A pass reads a word from
// each of its banks, blends every enabled lane and writes the lanes back. A pass that reads a
// word waits in the input stage until every earlier pass writing one of its lanes of that word is
// at most three clocks from its write. Writes that land from the clock of the read up to the
// clock the word returns are merged into it by lane, the last of them straight from the write
// stage. The normalized formats write as their seven stages of arithmetic end and RGBA16F after
// its ten, so a chain of blends on the same lanes runs at one pass per seven clocks, or ten in
// RGBA16F. A pass whose result does not depend on the stored word (blending off, every channel
// written) neither reads nor waits.

`include "dm_assert.svh"

module dm_blend
  import dm_tbr_pkg::*;
#(
    // Lanes of each bank word that get their own arithmetic. A layout of the unit alone may set
    // fewer, so that it fits the flow with every stage kept; the lanes above it write zero.
    parameter int unsigned Lanes = TB_LANES
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic    in_valid_i,
    output logic    in_ready_o,
    input  retire_t in_i,

    output logic       [TB_BANKS-1:0]                tb_rd_valid_o,
    output tb_rd_req_t [TB_BANKS-1:0]                tb_rd_o,
    input  logic       [TB_BANKS-1:0][TB_WORD_W-1:0] tb_rd_data_i,
    output logic       [TB_BANKS-1:0]                tb_wr_valid_o,
    output tb_wr_req_t [TB_BANKS-1:0]                tb_wr_o,

    output logic          commit_valid_o,
    output block_commit_t commit_o,

    output logic busy_o
);

  // Read request, two cycles of read latency, ten of FP16 arithmetic or seven of the normalized
  // formats
  localparam int unsigned ReadStages = 1 + TB_RD_LATENCY;
  localparam int unsigned MathStages = 10;
  localparam int unsigned UnormStages = 7;
  localparam int unsigned Flight = ReadStages + MathStages;
  localparam int unsigned UnormWrite = ReadStages + UnormStages - 1;
  localparam int unsigned HalfWrite = Flight - 1;
  localparam int unsigned Forwarded = 3;
  localparam int unsigned HalfLanes = TB_LANES / 2;
  localparam int unsigned HalfUnits = 16;

  typedef struct packed {
    logic valid;
    logic buffer;
    logic [TB_BANKS-1:0] bank_en;
    logic [TB_BANKS-1:0][TB_COLOR_ADDR_W-1:0] addr;
    logic [TB_BANKS-1:0][TB_LANES-1:0] lanes;
    logic write;
    logic reads;
    logic commit;
    logic half;
    logic [BLOCK_IN_TILE_W-1:0] block;
  } pass_t;

  typedef struct packed {
    logic half;
    logic wide;
    logic pair;
    logic rgb10;
    blend_target_t state;
    logic [COLOR_W-1:0] constant;
    logic [PIXELS_PER_GROUP-1:0][COLOR_W-1:0] color;
  } operands_t;

  // Input stage
  logic s0_valid_q;
  retire_t s0_q;
  logic [1:0] s0_step_q;
  logic s0_pass;
  logic s0_pair;
  logic s0_wide;
  logic s0_last_pass;
  logic s0_hazard;
  logic s0_advance;
  pass_t s0_work;
  operands_t s0_operands;

  color_format_e s0_format;
  logic [TARGET_IDX_W+1:0] s0_layer;
  logic [TARGET_IDX_W+1:0] s0_base;
  blend_target_t s0_state;

  assign s0_format = s0_q.group.formats[s0_q.target];
  assign s0_state = s0_q.group.state.blend[s0_q.target];
  // A 4x RGBA16F beat steps through {word pass, bank pair}
  assign s0_wide = s0_q.group.msaa4 && s0_format == FMT_RGBA16F;
  assign s0_pass = s0_step_q[1];
  assign s0_pair = s0_step_q[0];
  assign s0_last_pass = !s0_wide || s0_step_q == 2'd3;

  // Layer of the target: its slot at 1x, the slots below it counted at 4x
  always_comb begin
    s0_base = '0;
    for (int unsigned u = 0; u < MAX_TARGETS; u++) begin
      if (u < 32'(s0_q.target)) begin
        s0_base = s0_base + ((s0_q.group.formats[u] == FMT_RGBA16F) ? 2 : 1);
      end
    end
    s0_layer = s0_q.group.msaa4 ? s0_base + (TARGET_IDX_W + 2)'(s0_pass)
                                : (TARGET_IDX_W + 2)'(s0_q.target);
  end

  always_comb begin
    s0_work = '0;
    s0_work.valid = s0_valid_q;
    s0_work.buffer = s0_q.group.slot[0];
    s0_work.write = (s0_state.write_mask != '0);
    s0_work.reads = s0_state.enable || s0_state.write_mask != '1;
    s0_work.commit = s0_q.last && s0_last_pass;
    s0_work.half = (s0_format == FMT_RGBA16F);
    s0_work.block = s0_q.group.block_in_tile;
    for (int unsigned k = 0; k < TB_BANKS; k++) begin
      quad_t quad;
      logic [5:0] index;
      quad = s0_q.group.quad[k];
      index = {s0_q.group.block_in_tile, quad.qy[1], quad.qx[1]};
      s0_work.addr[k] = {s0_layer[1:0], index[5] | s0_layer[2], index[4] | s0_layer[3], index[3:0]};
      for (int unsigned p = 0; p < PIXELS_PER_QUAD; p++) begin
        logic live;
        live = quad.valid && !s0_q.discard[4*k+p];
        if (s0_format != FMT_RGBA16F) begin
          for (int unsigned s = 0; s < SAMPLES_PER_PIXEL; s++) begin
            s0_work.lanes[k][4*p+s] = live && quad.coverage[4*p+s];
          end
        end else if (!s0_q.group.msaa4) begin
          s0_work.lanes[k][4*p]   = live && quad.coverage[4*p];
          s0_work.lanes[k][4*p+1] = live && quad.coverage[4*p];
        end else begin
          for (int unsigned j = 0; j < 2; j++) begin
            s0_work.lanes[k][4*p+2*j] = live && quad.coverage[4*p+2*(32'(s0_pass))+j]
                && (k[1] == s0_pair);
            s0_work.lanes[k][4*p+2*j+1] = live && quad.coverage[4*p+2*(32'(s0_pass))+j]
                && (k[1] == s0_pair);
          end
        end
      end
      s0_work.bank_en[k] = s0_work.write && (|s0_work.lanes[k]);
    end
  end

  assign s0_operands.half = (s0_format == FMT_RGBA16F);
  assign s0_operands.wide = s0_wide;
  assign s0_operands.pair = s0_pair;
  assign s0_operands.rgb10 = (s0_format == FMT_RGB10A2);
  assign s0_operands.state = s0_state;
  assign s0_operands.constant = s0_q.group.state.blend_constant;
  assign s0_operands.color = s0_q.color;

  // Passes in flight. A reading pass waits while an earlier writer of one of its lanes is more
  // than three stages short of its write stage. The three stages closest to it write between the
  // read and the return of the word, and those writes reach the pass through the merge below. A
  // writer of other lanes of the word is no hazard, because a pass writes back only its own lanes
  // and takes no value from the others.
  pass_t [Flight-1:0] flight_q;
  logic s0_clash;

  always_comb begin
    s0_hazard = 1'b0;
    for (int unsigned f = 0; f < HalfWrite - Forwarded; f++) begin
      for (int unsigned k = 0; k < TB_BANKS; k++) begin
        if (flight_q[f].valid && flight_q[f].bank_en[k] && s0_work.reads && s0_work.bank_en[k]
            && flight_q[f].buffer == s0_work.buffer && flight_q[f].addr[k] == s0_work.addr[k]
            && (flight_q[f].lanes[k] & s0_work.lanes[k]) != '0
            && (flight_q[f].half || f < UnormWrite - Forwarded)) begin
          s0_hazard = 1'b1;
        end
      end
    end
  end

  // A normalized pass waits until every RGBA16F pass ahead of it is as far from its write as the
  // normalized pass will be. Passes then write and commit in issue order, so a group's commit
  // never overtakes a write of its other targets, and no two passes write in one clock.
  always_comb begin
    s0_clash = 1'b0;
    for (int unsigned f = 0; f < HalfWrite - UnormWrite; f++) begin
      if (!s0_work.half && flight_q[f].valid && flight_q[f].half) s0_clash = 1'b1;
    end
  end

  assign s0_advance = s0_valid_q && !s0_hazard && !s0_clash;
  assign in_ready_o = !s0_valid_q || (s0_advance && s0_last_pass);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_valid_q <= 1'b0;
      s0_step_q  <= '0;
    end else begin
      if (in_valid_i && in_ready_o) begin
        s0_valid_q <= 1'b1;
        s0_step_q  <= '0;
      end else if (s0_advance) begin
        if (s0_last_pass) begin
          s0_valid_q <= 1'b0;
        end else begin
          s0_step_q <= s0_step_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i && in_ready_o) begin
      s0_q <= in_i;
    end
  end

  // Pass pipeline
  pass_t issue;
  assign issue = s0_advance ? s0_work : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
    end else begin
      flight_q[0] <= issue;
      for (int unsigned f = 1; f < Flight; f++) begin
        flight_q[f] <= flight_q[f-1];
      end
    end
  end

  // Operands follow the pass to the arithmetic
  operands_t [ReadStages-1:0] operands_q;

  always_ff @(posedge clk_i) begin
    operands_q[0] <= s0_operands;
    for (int unsigned f = 1; f < ReadStages; f++) begin
      operands_q[f] <= operands_q[f-1];
    end
  end

  // Reads from the first flight stage
  for (genvar k = 0; k < TB_BANKS; k++) begin : gen_read
    assign tb_rd_valid_o[k]  = flight_q[0].valid && flight_q[0].reads && flight_q[0].bank_en[k];
    assign tb_rd_o[k].buffer = flight_q[0].buffer;
    assign tb_rd_o[k].addr   = flight_q[0].addr[k];
  end

  // Recent writes. A write that lands in the clock of a read, the clock after it or the clock
  // its word returns is missing from the returned word, so its lanes are taken from the write
  // itself or from here instead. Lane selects are worked out while the pass is one stage short of
  // its data, against the pass that will be writing then and the last two writes.
  logic [TB_BANKS-1:0] last_valid_q;
  tb_wr_req_t [TB_BANKS-1:0] last_q;
  logic [TB_BANKS-1:0][TB_WORD_W-1:0] before_last_q;
  logic [TB_BANKS-1:0][TB_LANES-1:0] take_write_q;
  logic [TB_BANKS-1:0][TB_LANES-1:0] take_last_q;
  logic [TB_BANKS-1:0][TB_LANES-1:0] take_before_q;
  pass_t merge_pass;
  pass_t next_write;
  pass_t write_pass;

  // The pass writing in this clock and the one writing in the next, each from the stage its
  // format writes at
  always_comb begin
    write_pass = '0;
    if (flight_q[UnormWrite].valid && !flight_q[UnormWrite].half) write_pass = flight_q[UnormWrite];
    if (flight_q[HalfWrite].valid && flight_q[HalfWrite].half) write_pass = flight_q[HalfWrite];
    next_write = '0;
    if (flight_q[UnormWrite-1].valid && !flight_q[UnormWrite-1].half) begin
      next_write = flight_q[UnormWrite-1];
    end
    if (flight_q[HalfWrite-1].valid && flight_q[HalfWrite-1].half) begin
      next_write = flight_q[HalfWrite-1];
    end
  end

  assign merge_pass = flight_q[ReadStages-2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= '0;
    end else begin
      last_valid_q <= tb_wr_valid_o;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < TB_BANKS; k++) begin
      before_last_q[k] <= last_q[k].data;
      if (tb_wr_valid_o[k]) begin
        last_q[k] <= tb_wr_o[k];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_write_q  <= '0;
      take_last_q   <= '0;
      take_before_q <= '0;
    end else begin
      for (int unsigned k = 0; k < TB_BANKS; k++) begin
        logic reading;
        logic next;
        logic now;
        logic last;
        reading = merge_pass.valid && merge_pass.reads && merge_pass.bank_en[k];
        next = reading && next_write.valid && next_write.bank_en[k]
            && next_write.buffer == merge_pass.buffer && next_write.addr[k] == merge_pass.addr[k];
        now = reading && tb_wr_valid_o[k] && tb_wr_o[k].buffer == merge_pass.buffer
            && tb_wr_o[k].addr == merge_pass.addr[k];
        last = reading && last_valid_q[k] && last_q[k].buffer == merge_pass.buffer
            && last_q[k].addr == merge_pass.addr[k];
        for (int unsigned l = 0; l < TB_LANES; l++) begin
          take_write_q[k][l] <= next && next_write.lanes[k][l];
          take_last_q[k][l] <= now && tb_wr_o[k].lane_en[l];
          take_before_q[k][l] <= last && last_q[k].lane_en[l];
        end
      end
    end
  end

  // Stored words with the recent writes merged in
  logic [TB_BANKS-1:0][TB_WORD_W-1:0] stored;

  always_comb begin
    for (int unsigned k = 0; k < TB_BANKS; k++) begin
      for (int unsigned l = 0; l < TB_LANES; l++) begin
        if (take_write_q[k][l]) begin
          stored[k][TB_LANE_W*l+:TB_LANE_W] = tb_wr_o[k].data[TB_LANE_W*l+:TB_LANE_W];
        end else if (take_last_q[k][l]) begin
          stored[k][TB_LANE_W*l+:TB_LANE_W] = last_q[k].data[TB_LANE_W*l+:TB_LANE_W];
        end else if (take_before_q[k][l]) begin
          stored[k][TB_LANE_W*l+:TB_LANE_W] = before_last_q[k][TB_LANE_W*l+:TB_LANE_W];
        end else begin
          stored[k][TB_LANE_W*l+:TB_LANE_W] = tb_rd_data_i[k][TB_LANE_W*l+:TB_LANE_W];
        end
      end
    end
  end

  // Arithmetic on the returned words
  pass_t math_in;
  operands_t math_ops;
  logic [TB_BANKS-1:0][TB_WORD_W-1:0] unorm_result;
  logic [TB_BANKS-1:0][TB_WORD_W-1:0] result;

  assign math_in  = flight_q[ReadStages-1];
  assign math_ops = operands_q[ReadStages-1];

  for (genvar k = 0; k < TB_BANKS; k++) begin : gen_bank
    for (genvar l = 0; l < TB_LANES; l++) begin : gen_lane
      localparam int unsigned Pixel = 4 * k + l / 4;
      if (l < Lanes) begin : gen_computed
        dm_blend_unorm u_unorm (
            .clk_i     (clk_i),
            .rst_ni    (rst_ni),
            .en_i      (math_in.valid && math_in.bank_en[k] && !math_ops.half),
            .rgb10_i   (math_ops.rgb10),
            .state_i   (math_ops.state),
            .source_i  (math_ops.color[Pixel]),
            .constant_i(math_ops.constant),
            .stored_i  (stored[k][TB_LANE_W*l+:TB_LANE_W]),
            .result_o  (unorm_result[k][TB_LANE_W*l+:TB_LANE_W])
        );
      end else begin : gen_absent
        assign unorm_result[k][TB_LANE_W*l+:TB_LANE_W] = '0;
      end
    end
  end

  // Normalized results are written from the last stage of their arithmetic
  assign result = unorm_result;

  // FP16 blends: at 1x unit u takes pixel u (the even half lanes of bank u / 4), at 4x it takes
  // half lane u mod 8 of bank u / 8 of the pass's bank pair
  logic [HalfUnits-1:0][COLOR_W-1:0] half_out;

  for (genvar u = 0; u < HalfUnits; u++) begin : gen_half
    // A unit is built when it serves a computed lane in either mode
    if (u % HalfLanes < Lanes / 2 || 2 * (u % 4) < Lanes / 2) begin : gen_computed
      logic [1:0] bank;
      logic [2:0] lane;
      assign bank = math_ops.wide ? {math_ops.pair, 1'(u / 8)} : 2'(u / 4);
      assign lane = math_ops.wide ? 3'(u % 8) : 3'(2 * (u % 4));
      dm_blend_half u_half (
          .clk_i     (clk_i),
          .rst_ni    (rst_ni),
          .en_i      (math_in.valid && math_in.bank_en[bank] && math_ops.half),
          .state_i   (math_ops.state),
          .source_i  (math_ops.color[{bank, lane[2:1]}]),
          .constant_i(math_ops.constant),
          .stored_i  (stored[bank][COLOR_W*lane+:COLOR_W]),
          .result_o  (half_out[u])
      );
    end else begin : gen_absent
      assign half_out[u] = '0;
    end
  end

  // Width of each RGBA16F pass at the write
  logic [MathStages-1:0] wide_q;
  always_ff @(posedge clk_i) begin
    wide_q[0] <= math_ops.wide;
    for (int unsigned f = 1; f < MathStages; f++) begin
      wide_q[f] <= wide_q[f-1];
    end
  end

  // Results back into bank words; lanes that no unit fed are never written
  logic [TB_BANKS-1:0][TB_WORD_W-1:0] half_result;
  always_comb begin
    for (int unsigned k = 0; k < TB_BANKS; k++) begin
      for (int unsigned h = 0; h < HalfLanes; h++) begin
        if (wide_q[MathStages-1]) half_result[k][COLOR_W*h+:COLOR_W] = half_out[8*(k%2)+h];
        else half_result[k][COLOR_W*h+:COLOR_W] = half_out[4*k+h/2];
      end
    end
  end

  // Write stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_valid_o <= 1'b0;
      commit_o <= '0;
    end else begin
      commit_valid_o <= next_write.valid && next_write.commit;
      commit_o.buffer <= next_write.buffer;
      commit_o.block_in_tile <= next_write.block;
    end
  end

  for (genvar k = 0; k < TB_BANKS; k++) begin : gen_write
    assign tb_wr_valid_o[k] = write_pass.valid && write_pass.bank_en[k];
    assign tb_wr_o[k].buffer = write_pass.buffer;
    assign tb_wr_o[k].addr = write_pass.addr[k];
    assign tb_wr_o[k].lane_en = write_pass.lanes[k];
    for (genvar l = 0; l < TB_LANES; l++) begin : gen_lane
      if (l < Lanes) begin : gen_computed
        assign tb_wr_o[k].data[TB_LANE_W*l+:TB_LANE_W] = write_pass.half
            ? half_result[k][TB_LANE_W*l+:TB_LANE_W] : result[k][TB_LANE_W*l+:TB_LANE_W];
      end else begin : gen_absent
        assign tb_wr_o[k].data[TB_LANE_W*l+:TB_LANE_W] = '0;
      end
    end
  end

  assign busy_o = s0_valid_q || (|flight_q);

  // The arithmetic and write stages read only some fields of a pass, and the beat's first and
  // late flags have no use here
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_fields;
  assign unused_fields = ^{math_in, write_pass, merge_pass, next_write, s0_q};
  /* verilator lint_on UNUSEDSIGNAL */

  // Lanes being written were read past the reach of the merge by no younger pass that writes them
  logic stale_read;

  always_comb begin
    stale_read = 1'b0;
    for (int unsigned f = Forwarded; f < HalfWrite; f++) begin
      for (int unsigned k = 0; k < TB_BANKS; k++) begin
        if (write_pass.valid && write_pass.bank_en[k] && (write_pass.half || f < UnormWrite)
            && flight_q[f].valid && flight_q[f].reads
            && flight_q[f].bank_en[k] && flight_q[f].buffer == write_pass.buffer
            && flight_q[f].addr[k] == write_pass.addr[k]
            && (flight_q[f].lanes[k] & write_pass.lanes[k]) != '0) begin
          stale_read = 1'b1;
        end
      end
    end
  end

  // Checks
  `DM_STATIC_ASSERT(gen_lanes_check, Lanes >= 2 && Lanes <= TB_LANES && Lanes % 2 == 0)
  `DM_ASSERT_NEVER(a_no_stale_read, stale_read)
  `DM_ASSERT_NEVER(a_one_write, flight_q[UnormWrite].valid && !flight_q[UnormWrite].half
                   && flight_q[HalfWrite].valid && flight_q[HalfWrite].half)
  `DM_ASSERT_KNOWN(a_in_valid_known, in_valid_i)
  `DM_ASSERT_STABLE_HS(a_in_stable, in_valid_i, in_ready_o, in_i)
  `DM_ASSERT_IMPL(a_layer_range, s0_valid_q && s0_q.group.msaa4, 32'(s0_layer) < 16)

endmodule
