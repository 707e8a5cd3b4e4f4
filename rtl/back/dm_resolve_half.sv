// Box resolve of an RGBA16F pixel, per channel ((x0 + x1) + (x2 + x3)) x 0.25 with each sum
// rounded to FP32 and the mean rounded to FP16, all to nearest even.
//
// We work on sign and magnitude in units of 2^-24, where every FP16 value is an integer below
// 2^40. The FP32 roundings then become roundings to 24 significant bits, and the multiply by 0.25
// only moves the FP16 grid. Infinities and NaNs skip the datapath as flags. The result leaves
// RESOLVE_HALF_LATENCY clocks after its samples.

`include "dm_assert.svh"

module dm_resolve_half
  import dm_tbr_pkg::*;
  import dm_resolve_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                    valid_i,
    input logic [3:0][COLOR_W-1:0] samples_i,

    output logic               valid_o,
    output logic [COLOR_W-1:0] result_o
);

  // A sample is below 2^40, a pair sum below 2^41 and the total below 2^42. Rounding to 24
  // significant bits never carries past these widths, because the largest sums (2 x 65504 and
  // 4 x 65504) already have fewer than 24 significant bits.
  localparam int unsigned SampleW = 40;
  localparam int unsigned PairW = 41;
  localparam int unsigned SumW = 42;
  localparam int unsigned KeepBits = 24;
  localparam int unsigned ShiftW = 6;
  localparam int unsigned Stages = 11;

  typedef struct packed {
    logic nan;
    logic pos_inf;
    logic neg_inf;
  } special_t;

  function automatic int unsigned leading_one(logic [SumW-1:0] value);
    int unsigned position;
    position = 0;
    for (int unsigned i = 0; i < SumW; i++) begin
      if (value[i]) position = i;
    end
    return position;
  endfunction

  // Sum of two signed magnitudes over two clocks: the sum and the difference side by side, then
  // the choice between them, where a negative difference is negated. An exact cancellation
  // gives +0.
  typedef struct packed {
    logic same_sign;
    logic equal;
    logic sign_a;
    logic sign_b;
    logic [SumW-1:0] sum;
    logic [SumW:0] difference;
  } add_step_t;

  function automatic add_step_t add_first(logic sign_a, logic [SumW-1:0] mag_a, logic sign_b,
                                          logic [SumW-1:0] mag_b);
    add_step_t step;
    step.same_sign = (sign_a == sign_b);
    step.equal = (mag_a == mag_b);
    step.sign_a = sign_a;
    step.sign_b = sign_b;
    step.sum = mag_a + mag_b;
    step.difference = {1'b0, mag_a} - {1'b0, mag_b};
    return step;
  endfunction

  function automatic logic [SumW:0] add_second(add_step_t step);
    if (step.same_sign) return {step.sign_a, step.sum};
    if (step.equal) return '0;
    if (step.difference[SumW]) return {step.sign_b, SumW'(-step.difference)};
    return {step.sign_a, step.difference[SumW-1:0]};
  endfunction

  function automatic logic bit_at(logic [SumW-1:0] value, logic [ShiftW-1:0] position);
    return 1'(value >> position);
  endfunction

  // Round position and direction for KeepBits significant bits
  function automatic logic [ShiftW:0] round_step(logic [SumW-1:0] mag);
    int unsigned top;
    logic [ShiftW-1:0] drop;
    logic round_bit;
    logic sticky;
    logic up;
    top = leading_one(mag);
    drop = (top >= KeepBits) ? ShiftW'(top - (KeepBits - 1)) : '0;
    round_bit = (drop != '0) && bit_at(mag, drop - 1'b1);
    sticky = (drop > ShiftW'(1)) && ((mag & ((SumW'(1) << (drop - 1'b1)) - 1'b1)) != '0);
    up = round_bit && (sticky || bit_at(mag, drop));
    return {up, drop};
  endfunction

  function automatic logic [SumW-1:0] apply_round(logic [SumW-1:0] mag, logic [ShiftW:0] step);
    logic [SumW-1:0] unit;
    unit = SumW'(1) << step[ShiftW-1:0];
    return (mag & ~(unit - 1'b1)) + (step[ShiftW] ? unit : '0);
  endfunction

  // Valid pipeline
  logic [Stages-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
    end
  end

  assign valid_o = valid_q[Stages-1];

  // One datapath per channel
  for (genvar c = 0; c < 4; c++) begin : gen_channel
    logic [3:0][FP16_W-1:0] sample;

    for (genvar s = 0; s < 4; s++) begin : gen_sample
      assign sample[s] = samples_i[s][FP16_W*c+:FP16_W];
    end

    // Specials ride along unchanged
    special_t special_in;
    special_t [Stages-2:0] special_q;

    always_comb begin
      special_in = '0;
      for (int unsigned s = 0; s < 4; s++) begin
        if (sample[s][14:10] == 5'h1F) begin
          if (sample[s][9:0] != '0) special_in.nan = 1'b1;
          else if (sample[s][15]) special_in.neg_inf = 1'b1;
          else special_in.pos_inf = 1'b1;
        end
      end
    end

    // Decode into sign and magnitude
    logic [3:0] sign_1_q;
    logic [3:0][SampleW-1:0] mag_1_q;

    always_ff @(posedge clk_i) begin
      special_q[0] <= special_in;
      for (int unsigned s = 0; s < 4; s++) begin
        logic [4:0] exponent;
        logic [SampleW-1:0] significand;
        exponent = sample[s][14:10];
        significand = SampleW'(sample[s][9:0]);
        sign_1_q[s] <= sample[s][15];
        if (exponent == '0) mag_1_q[s] <= significand;
        else mag_1_q[s] <= (significand | SampleW'(11'h400)) << (exponent - 1'b1);
      end
      for (int unsigned d = 1; d < Stages - 1; d++) special_q[d] <= special_q[d-1];
    end

    // Pair sums, exact
    add_step_t [1:0] pair_q;
    logic [1:0] sign_3_q;
    logic [1:0][PairW-1:0] mag_3_q;

    always_ff @(posedge clk_i) begin
      for (int unsigned p = 0; p < 2; p++) begin
        logic [SumW:0] pair;
        pair_q[p] <= add_first(sign_1_q[2*p], SumW'(mag_1_q[2*p]), sign_1_q[2*p+1],
                               SumW'(mag_1_q[2*p+1]));
        pair = add_second(pair_q[p]);
        sign_3_q[p] <= pair[SumW];
        mag_3_q[p]  <= PairW'(pair[SumW-1:0]);
      end
    end

    // Pair sums rounded to FP32
    logic [1:0] sign_4_q;
    logic [1:0][PairW-1:0] mag_4_q;
    logic [1:0][ShiftW:0] step_4_q;
    logic [1:0] sign_5_q;
    logic [1:0][PairW-1:0] mag_5_q;

    always_ff @(posedge clk_i) begin
      for (int unsigned p = 0; p < 2; p++) begin
        sign_4_q[p] <= sign_3_q[p];
        mag_4_q[p]  <= mag_3_q[p];
        step_4_q[p] <= round_step(SumW'(mag_3_q[p]));
        sign_5_q[p] <= sign_4_q[p];
        mag_5_q[p]  <= PairW'(apply_round(SumW'(mag_4_q[p]), step_4_q[p]));
      end
    end

    // Total, exact, then rounded to FP32
    logic sign_7_q;
    logic [SumW-1:0] mag_7_q;
    logic sign_8_q;
    logic [SumW-1:0] mag_8_q;
    logic [ShiftW:0] step_8_q;
    logic sign_9_q;
    logic [SumW-1:0] mag_9_q;

    add_step_t total_q;

    always_ff @(posedge clk_i) begin
      logic [SumW:0] total;
      total_q <= add_first(sign_5_q[0], SumW'(mag_5_q[0]), sign_5_q[1], SumW'(mag_5_q[1]));
      total = add_second(total_q);
      sign_7_q <= total[SumW];
      mag_7_q  <= total[SumW-1:0];
      sign_8_q <= sign_7_q;
      mag_8_q  <= mag_7_q;
      step_8_q <= round_step(mag_7_q);
      sign_9_q <= sign_8_q;
      mag_9_q  <= apply_round(mag_8_q, step_8_q);
    end

    // Quarter of the total to FP16. The total counts units of 2^-26 of the mean, so the FP16 grid
    // is 2^2 below 2^12 (subnormals) and 2^(top - 10) from there.
    logic sign_10_q;
    logic [10:0] kept_10_q;
    logic up_10_q;
    logic [4:0] exponent_10_q;
    logic [FP16_W-1:0] result_q;

    always_ff @(posedge clk_i) begin
      int unsigned top;
      logic [ShiftW-1:0] drop;
      logic round_bit;
      logic sticky;
      logic [14:0] field;
      top = leading_one(mag_9_q);
      drop = (top >= 12) ? ShiftW'(top - 10) : ShiftW'(2);
      round_bit = bit_at(mag_9_q, drop - 1'b1);
      sticky = (mag_9_q & ((SumW'(1) << (drop - 1'b1)) - 1'b1)) != '0;
      sign_10_q <= sign_9_q;
      kept_10_q <= 11'(mag_9_q >> drop);
      up_10_q <= round_bit && (sticky || bit_at(mag_9_q, drop));
      exponent_10_q <= (top >= 12) ? 5'(top - 12) : '0;

      // The hidden bit of a normal value carries into the exponent field, and so does a rounding
      // that overflows the significand
      field = {exponent_10_q, 10'b0} + 15'(kept_10_q) + 15'(up_10_q);
      if (special_q[Stages-2].nan || (special_q[Stages-2].pos_inf && special_q[Stages-2].neg_inf))
      begin
        result_q <= 16'h7E00;
      end else if (special_q[Stages-2].pos_inf) begin
        result_q <= 16'h7C00;
      end else if (special_q[Stages-2].neg_inf) begin
        result_q <= 16'hFC00;
      end else begin
        result_q <= {sign_10_q, field};
      end
    end

    assign result_o[FP16_W*c+:FP16_W] = result_q;
  end

  // Checks
  `DM_ASSERT_KNOWN(a_valid_known, valid_i)
  `DM_STATIC_ASSERT(gen_latency_check, Stages == RESOLVE_HALF_LATENCY)

endmodule
