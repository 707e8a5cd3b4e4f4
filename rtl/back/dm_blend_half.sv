// RGBA16F blend of one 64-bit sample in FP32 with round to nearest even, ten pipeline stages.
//
// Each factor picks its FP16 operand first, so a single complement serves it. We form 1 - x in
// fixed point with 24 fraction bits, where every FP16 value is exact, and round it to FP32 in
// stages one to three. Stages four and five take the products, six to nine their sum or
// difference, and stage ten rounds to FP16 and applies the write mask. Operands come from FP16,
// so neither products nor sums can be subnormal in FP32 and no flush is needed.

`include "dm_assert.svh"

module dm_blend_half
  import dm_tbr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                        en_i,
    input blend_target_t               state_i,
    input logic          [COLOR_W-1:0] source_i,
    input logic          [COLOR_W-1:0] constant_i,
    input logic          [COLOR_W-1:0] stored_i,

    output logic [COLOR_W-1:0] result_o
);

  localparam int unsigned Channels = 4;
  localparam int unsigned Factors = 2;
  localparam int unsigned Stages = 10;
  localparam int unsigned FixW = 41;
  localparam int unsigned SumW = 28;
  localparam logic [FP32_W-1:0] FpOne = 32'h3F80_0000;
  localparam logic [FP32_W-1:0] FpNan = 32'h7FC0_0000;
  localparam logic [FP16_W-1:0] HalfNan = 16'h7E00;

  typedef logic [FP32_W-1:0] fp32_t;
  typedef logic [FP16_W-1:0] fp16_t;

  function automatic logic is_nan(logic [FP32_W-2:0] magnitude);
    return magnitude[30:23] == 8'hFF && magnitude[22:0] != '0;
  endfunction

  function automatic logic is_inf(logic [FP32_W-2:0] magnitude);
    return magnitude[30:23] == 8'hFF && magnitude[22:0] == '0;
  endfunction

  // FP16 to FP32, exact
  function automatic fp32_t widen(fp16_t h);
    logic [4:0] exponent;
    logic [9:0] fraction;
    logic [7:0] wide_exp;
    exponent = h[14:10];
    fraction = h[9:0];
    if (exponent == 5'd31) return {h[15], 8'hFF, fraction, 13'd0};
    if (exponent != '0) return {h[15], 8'(exponent) + 8'd112, fraction, 13'd0};
    if (fraction == '0) return {h[15], 31'd0};
    wide_exp = 8'd113;
    for (int unsigned i = 0; i < 10; i++) begin
      if (!fraction[9]) begin
        fraction = fraction << 1;
        wide_exp = wide_exp - 8'd1;
      end
    end
    return {h[15], wide_exp - 8'd1, fraction[8:0], 14'd0};
  endfunction

  function automatic logic less(fp32_t a, fp32_t b);
    if (is_nan(a[30:0]) || is_nan(b[30:0])) return 1'b0;
    if (a[30:0] == '0 && b[30:0] == '0) return 1'b0;
    if (a[31] != b[31]) return a[31];
    if (a[31]) return a[30:0] > b[30:0];
    return a[30:0] < b[30:0];
  endfunction

  // Things every stage carries
  typedef struct packed {
    blend_target_t state;
    logic [COLOR_W-1:0] source;
    logic [COLOR_W-1:0] stored;
  } carry_t;

  logic [Stages-1:1] valid_q;
  carry_t [Stages-1:1] carry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:1], en_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      carry_q[1].state  <= state_i;
      carry_q[1].source <= source_i;
      carry_q[1].stored <= stored_i;
    end
    for (int unsigned i = 2; i < Stages; i++) begin
      if (valid_q[i-1]) carry_q[i] <= carry_q[i-1];
    end
  end

  // Stage one: factor operand and the exact complement
  typedef struct packed {
    logic zero;
    logic one;
    logic complement;
    logic saturate;
    fp16_t operand;
  } pick_t;

  typedef struct packed {
    logic special;
    fp32_t special_value;
    logic negative;
    logic [FixW-1:0] magnitude;
  } fixed_t;

  function automatic pick_t pick(blend_factor_e code, int unsigned c, logic [COLOR_W-1:0] source,
                                 logic [COLOR_W-1:0] stored, logic [COLOR_W-1:0] constant);
    pick_t p;
    p = '0;
    unique case (code)
      BF_ONE: p.one = 1'b1;
      BF_SRC_COLOR, BF_ONE_MINUS_SRC_COLOR: p.operand = source[FP16_W*c+:FP16_W];
      BF_DST_COLOR, BF_ONE_MINUS_DST_COLOR: p.operand = stored[FP16_W*c+:FP16_W];
      BF_SRC_ALPHA, BF_ONE_MINUS_SRC_ALPHA: p.operand = source[FP16_W*3+:FP16_W];
      BF_DST_ALPHA, BF_ONE_MINUS_DST_ALPHA: p.operand = stored[FP16_W*3+:FP16_W];
      BF_CONSTANT_COLOR, BF_ONE_MINUS_CONSTANT_COLOR: p.operand = constant[FP16_W*c+:FP16_W];
      BF_CONSTANT_ALPHA, BF_ONE_MINUS_CONSTANT_ALPHA: p.operand = constant[FP16_W*3+:FP16_W];
      BF_SRC_ALPHA_SATURATE: begin
        p.one = (c == 3);
        p.saturate = (c != 3);
        p.operand = stored[FP16_W*3+:FP16_W];
      end
      default: p.zero = 1'b1;
    endcase
    p.complement = p.saturate || code inside {BF_ONE_MINUS_SRC_COLOR, BF_ONE_MINUS_DST_COLOR,
        BF_ONE_MINUS_SRC_ALPHA, BF_ONE_MINUS_DST_ALPHA, BF_ONE_MINUS_CONSTANT_COLOR,
        BF_ONE_MINUS_CONSTANT_ALPHA};
    return p;
  endfunction

  localparam int unsigned OneBit = 24;
  localparam logic [FixW-1:0] FixOne = FixW'(1) << OneBit;
  localparam logic [FixW-1:0] WholeBits = ~(FixOne - FixW'(1));
  localparam logic [FP16_W-2:0] HalfOne = 15'h3C00;

  // Bit k is set when some bit below k is, written as a Sklansky prefix OR
  function automatic logic [FixW-1:0] any_below(logic [FixW-1:0] bits);
    logic [FixW-1:0] any;
    any = bits;
    for (int unsigned span = 1; span < FixW; span = span * 2) begin
      for (int unsigned position = 0; position < FixW; position++) begin
        if ((position / span) % 2 == 1) begin
          any[position] = any[position] | any[(position/span)*span-1];
        end
      end
    end
    return {any[FixW-2:0], 1'b0};
  endfunction

  // 1 - x in units of 2^-24, where a finite FP16 x needs at most 40 bits. Adding or taking away
  // the one flips the whole bits of x up to their lowest zero or lowest one, and 1 - x below one
  // flips the fraction bits above their lowest one. We build these flips from prefix ORs and pick
  // the case from the FP16 bits, because synthesis made ripple chains of the adders and the
  // compare on the 41-bit value.
  function automatic fixed_t complement_of(fp16_t x);
    fixed_t f;
    logic [4:0] exponent;
    logic [FixW-1:0] value;
    f = '0;
    exponent = x[14:10];
    value = FixW'({exponent != '0, x[9:0]}) << ((exponent == '0) ? 5'd0 : exponent - 5'd1);
    if (exponent == 5'd31) begin
      f.special = 1'b1;
      f.special_value = (x[9:0] != '0) ? FpNan : {~x[15], 8'hFF, 23'd0};
    end else if (x[15]) begin
      f.magnitude = value ^ (WholeBits & ~any_below(WholeBits & ~value));
    end else if (x[14:0] > HalfOne) begin
      f.negative  = 1'b1;
      f.magnitude = value ^ (WholeBits & ~any_below(WholeBits & value));
    end else if (x[14:0] == '0) begin
      f.magnitude = FixOne;
    end else begin
      f.magnitude = ~WholeBits & (value ^ any_below(value));
    end
    return f;
  endfunction

  pick_t [Channels-1:0][Factors-1:0] pick_q1;
  fixed_t [Channels-1:0][Factors-1:0] fixed_q1;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      for (int unsigned c = 0; c < Channels; c++) begin
        for (int unsigned i = 0; i < Factors; i++) begin
          pick_t p;
          blend_factor_e code;
          if (i == 0) code = (c == 3) ? state_i.src_alpha : state_i.src_rgb;
          else code = (c == 3) ? state_i.dst_alpha : state_i.dst_rgb;
          p = pick(code, c, source_i, stored_i, constant_i);
          pick_q1[c][i]  <= p;
          fixed_q1[c][i] <= complement_of(p.operand);
        end
      end
    end
  end

  // Stage two: complement normalized, its leading one at the top
  typedef struct packed {
    logic special;
    fp32_t special_value;
    logic negative;
    logic [7:0] exponent;
    logic [FixW-1:0] normal;
  } scaled_t;

  function automatic scaled_t normalize_fixed(fixed_t f);
    scaled_t s;
    logic [5:0] zeros;
    s = '0;
    s.special = f.special;
    s.special_value = f.special_value;
    s.negative = f.negative;
    zeros = '0;
    for (int i = 0; i < FixW; i++) begin
      if (f.magnitude[i]) zeros = 6'(FixW - 1 - i);
    end
    if (!f.special && f.magnitude == '0) begin
      s.special = 1'b1;
      s.special_value = '0;
    end
    s.normal = f.magnitude << zeros;
    // The leading one at bit 40 - zeros is worth 2^(16 - zeros)
    s.exponent = 8'(143 - 32'(zeros));
    return s;
  endfunction

  pick_t [Channels-1:0][Factors-1:0] pick_q2;
  scaled_t [Channels-1:0][Factors-1:0] scaled_q2;

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      pick_q2 <= pick_q1;
      for (int unsigned c = 0; c < Channels; c++) begin
        for (int unsigned i = 0; i < Factors; i++) begin
          scaled_q2[c][i] <= normalize_fixed(fixed_q1[c][i]);
        end
      end
    end
  end

  // Stage three: rounded complement, the saturate minimum and the factors
  function automatic fp32_t round_fixed(scaled_t s);
    logic [24:0] rounded;
    logic [7:0] exponent;
    logic guard;
    logic sticky;
    if (s.special) return s.special_value;
    guard = s.normal[16];
    sticky = s.normal[15:0] != '0;
    rounded = {1'b0, s.normal[40:17]} + 25'(guard && (sticky || s.normal[17]));
    exponent = s.exponent;
    if (rounded[24]) begin
      exponent = exponent + 8'd1;
      rounded  = rounded >> 1;
    end
    return {s.negative, exponent, rounded[22:0]};
  endfunction

  // Class of an equation operand, registered apart from it so that its significand bits drive
  // little beside the multiplier
  typedef struct packed {
    logic nan;
    logic inf;
    logic zero;
  } kind_t;

  function automatic kind_t kind_of(logic [FP32_W-2:0] magnitude);
    kind_t k;
    k.nan  = is_nan(magnitude);
    k.inf  = is_inf(magnitude);
    k.zero = magnitude == '0;
    return k;
  endfunction

  fp32_t [Channels-1:0][Factors-1:0] factor_q3;
  fp32_t [Channels-1:0] src_q3;
  fp32_t [Channels-1:0] dst_q3;
  kind_t [Channels-1:0] src_kind_q3;
  kind_t [Channels-1:0] dst_kind_q3;
  logic [Channels-1:0] src_less_q3;
  logic [Channels-1:0] dst_less_q3;

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      for (int unsigned c = 0; c < Channels; c++) begin
        fp32_t src;
        fp32_t dst;
        src = widen(carry_q[2].source[FP16_W*c+:FP16_W]);
        dst = widen(carry_q[2].stored[FP16_W*c+:FP16_W]);
        src_q3[c] <= src;
        dst_q3[c] <= dst;
        src_kind_q3[c] <= kind_of(src[30:0]);
        dst_kind_q3[c] <= kind_of(dst[30:0]);
        src_less_q3[c] <= less(src, dst);
        dst_less_q3[c] <= less(dst, src);
        for (int unsigned i = 0; i < Factors; i++) begin
          pick_t p;
          fp32_t inverse;
          fp32_t alpha;
          p = pick_q2[c][i];
          inverse = round_fixed(scaled_q2[c][i]);
          alpha = widen(carry_q[2].source[FP16_W*3+:FP16_W]);
          if (p.zero) factor_q3[c][i] <= '0;
          else if (p.one) factor_q3[c][i] <= FpOne;
          else if (p.saturate) factor_q3[c][i] <= less(alpha, inverse) ? alpha : inverse;
          else if (p.complement) factor_q3[c][i] <= inverse;
          else factor_q3[c][i] <= widen(p.operand);
        end
      end
    end
  end

  // Stage four: significand products; the first operand is a widened FP16 value, so its low
  // thirteen fraction bits are zero and an 11 x 24 multiply is exact
  typedef struct packed {
    logic special;
    fp32_t special_value;
    logic sign;
    logic [9:0] exponent;
    logic [34:0] product;
  } product_t;

  localparam int unsigned ProductW = 35;
  localparam int unsigned ShortW = 11;
  localparam int unsigned LongW = 24;

  // The significand product is written out as rows, a carry-save tree and a Sklansky prefix add.
  // A plain multiply left its final carry as a 35-bit ripple, which missed the clock in the whole
  // design where the stage-three registers fan out widely.
  function automatic logic [ShortW-1:0][ProductW-1:0] significand_rows(
      logic [ShortW-2:0] short_fraction, logic [LongW-2:0] long_fraction);
    logic [ShortW-1:0] short_factor;
    logic [ShortW-1:0][ProductW-1:0] rows;
    short_factor = {1'b1, short_fraction};
    for (int unsigned i = 0; i < ShortW; i++) begin
      rows[i] = short_factor[i] ? ProductW'({1'b1, long_fraction}) << i : '0;
    end
    return rows;
  endfunction

  logic [Channels-1:0][Factors-1:0][ProductW-1:0] significand_product;

  for (genvar c = 0; c < Channels; c++) begin : gen_significand
    for (genvar f = 0; f < Factors; f++) begin : gen_factor
      dm_row_add #(
          .WIDTH(ProductW),
          .ROWS (ShortW)
      ) u_product (
          .rows_i(significand_rows(
              (f == 0) ? src_q3[c][22:13] : dst_q3[c][22:13], factor_q3[c][f][22:0]
          )),
          .sum_o (significand_product[c][f])
      );
    end
  end

  function automatic product_t product_of(logic [FP32_W-1:23] a, kind_t a_kind, fp32_t b,
                                          logic [ProductW-1:0] product);
    product_t p;
    p = '0;
    p.sign = a[31] ^ b[31];
    p.exponent = 10'(a[30:23]) + 10'(b[30:23]) - 10'd127;
    p.product = product;
    if (a_kind.nan || is_nan(b[30:0])) begin
      p.special = 1'b1;
      p.special_value = FpNan;
    end else if (a_kind.inf || is_inf(b[30:0])) begin
      p.special = 1'b1;
      p.special_value = (a_kind.zero || b[30:0] == '0) ? FpNan : {p.sign, 8'hFF, 23'd0};
    end else if (a_kind.zero || b[30:0] == '0) begin
      p.special = 1'b1;
      p.special_value = {p.sign, 31'd0};
    end
    return p;
  endfunction

  product_t [Channels-1:0][Factors-1:0] product_q4;
  logic [Channels-1:0] src_less_q4;
  logic [Channels-1:0] dst_less_q4;

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      for (int unsigned c = 0; c < Channels; c++) begin
        product_q4[c][0] <= product_of(src_q3[c][31:23], src_kind_q3[c], factor_q3[c][0],
                                       significand_product[c][0]);
        product_q4[c][1] <= product_of(dst_q3[c][31:23], dst_kind_q3[c], factor_q3[c][1],
                                       significand_product[c][1]);
        src_less_q4[c]   <= src_less_q3[c];
        dst_less_q4[c]   <= dst_less_q3[c];
      end
    end
  end

  // Stage five: rounded products. Both alignments are rounded side by side and the top product
  // bit only picks one at the end, because it fans out to every bit of the increment.
  function automatic fp32_t round_product(product_t p);
    logic [2:0][9:0] exponent;
    logic [2:0] huge;
    logic [24:0] high;
    logic [24:0] low;
    logic [24:0] rounded;
    logic [1:0] step;
    if (p.special) return p.special_value;
    for (int unsigned i = 0; i < 3; i++) begin
      exponent[i] = p.exponent + 10'(i);
      huge[i] = exponent[i] >= 10'd255;
    end
    high = {1'b0, p.product[34:11]} + 25'(p.product[10] && (p.product[9:0] != '0
        || p.product[11]));
    low = {1'b0, p.product[33:10]} + 25'(p.product[9] && (p.product[8:0] != '0
        || p.product[10]));
    rounded = p.product[34] ? high : low;
    step = 2'(p.product[34]) + 2'(rounded[24]);
    if (huge[step]) return {p.sign, 8'hFF, 23'd0};
    return {p.sign, exponent[step][7:0], rounded[24] ? rounded[23:1] : rounded[22:0]};
  endfunction

  fp32_t [Channels-1:0][Factors-1:0] product_q5;
  logic [Channels-1:0] src_less_q5;
  logic [Channels-1:0] dst_less_q5;

  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      src_less_q5 <= src_less_q4;
      dst_less_q5 <= dst_less_q4;
      for (int unsigned c = 0; c < Channels; c++) begin
        for (int unsigned i = 0; i < Factors; i++) begin
          product_q5[c][i] <= round_product(product_q4[c][i]);
        end
      end
    end
  end

  // Stage six: equation operands ordered by magnitude, and the special sums
  typedef struct packed {
    logic special;
    fp32_t special_value;
    logic sign;
    logic subtract;
    logic [7:0] exponent;
    logic [7:0] distance;
    logic [22:0] major;
    logic [22:0] minor;
  } ordered_t;

  function automatic ordered_t order(fp32_t a, fp32_t b);
    ordered_t o;
    fp32_t major;
    fp32_t minor;
    o = '0;
    if (a[30:0] >= b[30:0]) begin
      major = a;
      minor = b;
    end else begin
      major = b;
      minor = a;
    end
    o.sign = major[31];
    o.subtract = major[31] != minor[31];
    o.exponent = major[30:23];
    o.distance = major[30:23] - minor[30:23];
    o.major = major[22:0];
    o.minor = minor[22:0];
    o.special = 1'b1;
    if (is_nan(a[30:0]) || is_nan(b[30:0])) o.special_value = FpNan;
    else if (is_inf(a[30:0]) && is_inf(b[30:0]) && a[31] != b[31]) o.special_value = FpNan;
    else if (is_inf(a[30:0])) o.special_value = a;
    else if (is_inf(b[30:0])) o.special_value = b;
    else if (a[30:0] == '0 && b[30:0] == '0) o.special_value = {a[31] & b[31], 31'd0};
    else if (a[30:0] == '0) o.special_value = b;
    else if (b[30:0] == '0) o.special_value = a;
    else o.special = 1'b0;
    return o;
  endfunction

  ordered_t [Channels-1:0] ordered_q6;
  logic [Channels-1:0] src_less_q6;
  logic [Channels-1:0] dst_less_q6;

  always_ff @(posedge clk_i) begin
    if (valid_q[5]) begin
      src_less_q6 <= src_less_q5;
      dst_less_q6 <= dst_less_q5;
      for (int unsigned c = 0; c < Channels; c++) begin
        blend_eq_e eq;
        fp32_t src_product;
        fp32_t dst_product;
        eq = (c == 3) ? carry_q[5].state.eq_alpha : carry_q[5].state.eq_rgb;
        src_product = product_q5[c][0];
        dst_product = product_q5[c][1];
        unique case (eq)
          BEQ_SUBTRACT: ordered_q6[c] <= order(src_product, {~dst_product[31], dst_product[30:0]});
          BEQ_REVERSE_SUBTRACT:
          ordered_q6[c] <= order(dst_product, {~src_product[31], src_product[30:0]});
          default: ordered_q6[c] <= order(src_product, dst_product);
        endcase
      end
    end
  end

  // Stage seven: aligned significands and their sum or difference, with three low bits
  typedef struct packed {
    logic special;
    fp32_t special_value;
    logic sign;
    logic [7:0] exponent;
    logic [SumW-1:0] total;
  } sum_t;

  function automatic sum_t sum_of(ordered_t o);
    sum_t s;
    logic [26:0] major_sig;
    logic [26:0] minor_sig;
    logic sticky;
    s.special = o.special;
    s.special_value = o.special_value;
    s.sign = o.sign;
    s.exponent = o.exponent;
    major_sig = {1'b1, o.major, 3'd0};
    minor_sig = {1'b1, o.minor, 3'd0};
    if (o.distance >= 8'd27) begin
      sticky = 1'b1;
      minor_sig = '0;
    end else begin
      sticky = (minor_sig & ((27'(1) << o.distance) - 1)) != '0;
      minor_sig = minor_sig >> o.distance;
    end
    minor_sig[0] = minor_sig[0] | sticky;
    if (o.subtract) s.total = {1'b0, major_sig} - {1'b0, minor_sig};
    else s.total = {1'b0, major_sig} + {1'b0, minor_sig};
    if (!o.special && s.total == '0) begin
      s.special = 1'b1;
      s.special_value = '0;
    end
    return s;
  endfunction

  sum_t [Channels-1:0] sum_q7;
  logic [Channels-1:0] src_less_q7;
  logic [Channels-1:0] dst_less_q7;

  always_ff @(posedge clk_i) begin
    if (valid_q[6]) begin
      src_less_q7 <= src_less_q6;
      dst_less_q7 <= dst_less_q6;
      for (int unsigned c = 0; c < Channels; c++) begin
        sum_q7[c] <= sum_of(ordered_q6[c]);
      end
    end
  end

  // Stage eight: normalized sum, the leading one at bit 26
  typedef struct packed {
    logic special;
    fp32_t special_value;
    logic sign;
    logic [9:0] exponent;
    logic [26:0] normal;
  } normal_t;

  function automatic normal_t normalize_sum(sum_t s);
    normal_t n;
    logic [4:0] zeros;
    n.special = s.special;
    n.special_value = s.special_value;
    n.sign = s.sign;
    if (s.total[27]) begin
      n.exponent = 10'(s.exponent) + 10'd1;
      n.normal   = {s.total[27:2], s.total[1] | s.total[0]};
    end else begin
      zeros = '0;
      for (int i = 0; i < 27; i++) begin
        if (s.total[i]) zeros = 5'(26 - i);
      end
      n.exponent = 10'(s.exponent) - 10'(zeros);
      n.normal   = s.total[26:0] << zeros;
    end
    return n;
  endfunction

  normal_t [Channels-1:0] normal_q8;
  logic [Channels-1:0] src_less_q8;
  logic [Channels-1:0] dst_less_q8;

  always_ff @(posedge clk_i) begin
    if (valid_q[7]) begin
      src_less_q8 <= src_less_q7;
      dst_less_q8 <= dst_less_q7;
      for (int unsigned c = 0; c < Channels; c++) begin
        normal_q8[c] <= normalize_sum(sum_q7[c]);
      end
    end
  end

  // Stage nine: rounded FP32 value of the equation
  function automatic fp32_t round_sum(normal_t n);
    logic [24:0] rounded;
    logic [9:0] exponent;
    if (n.special) return n.special_value;
    exponent = n.exponent;
    rounded = {1'b0, n.normal[26:3]} + 25'(n.normal[2] && (n.normal[1] || n.normal[0]
        || n.normal[3]));
    if (rounded[24]) begin
      rounded  = rounded >> 1;
      exponent = exponent + 10'd1;
    end
    if (exponent >= 10'd255) return {n.sign, 8'hFF, 23'd0};
    return {n.sign, exponent[7:0], rounded[22:0]};
  endfunction

  // FP16 scale of the rounded value, worked out here from both possible exponents so that stage
  // ten needs no arithmetic on the exponent
  typedef struct packed {
    logic subnormal;
    logic overflow;
    logic top;
    logic [3:0] shift;
    logic [4:0] exponent;
  } scale_t;

  function automatic scale_t scale_of(logic [9:0] exponent);
    scale_t s;
    s.subnormal = exponent <= 10'd112;
    s.overflow = exponent >= 10'd143;
    s.top = exponent == 10'd142;
    // Subnormals shifted by twelve or more round to zero
    s.shift = (exponent >= 10'd101) ? 4'(10'd113 - exponent) : 4'd12;
    s.exponent = 5'(exponent - 10'd112);
    return s;
  endfunction

  // A special sum can be one finite operand passed through, so its own exponent counts
  function automatic scale_t scale_sum(logic special, logic [7:0] special_exponent,
                                       logic [9:0] exponent, logic [26:0] normal);
    logic wrap;
    if (special) return scale_of(10'(special_exponent));
    wrap = (&normal[26:3]) && normal[2] && (normal[1] || normal[0] || normal[3]);
    return wrap ? scale_of(exponent + 10'd1) : scale_of(exponent);
  endfunction

  fp32_t [Channels-1:0] value_q9;
  scale_t [Channels-1:0] scale_q9;
  logic [Channels-1:0] src_less_q9;
  logic [Channels-1:0] dst_less_q9;

  always_ff @(posedge clk_i) begin
    if (valid_q[8]) begin
      src_less_q9 <= src_less_q8;
      dst_less_q9 <= dst_less_q8;
      for (int unsigned c = 0; c < Channels; c++) begin
        value_q9[c] <= round_sum(normal_q8[c]);
        scale_q9[c] <= scale_sum(normal_q8[c].special, normal_q8[c].special_value[30:23],
                                 normal_q8[c].exponent, normal_q8[c].normal);
      end
    end
  end

  // Stage ten: FP16 rounding and write mask. Normal and subnormal results are rounded side by
  // side. A subnormal shift of at most twelve loses only zeros off the 36-bit significand.
  function automatic fp16_t narrow(fp32_t x, scale_t scale);
    logic [35:0] significand;
    logic [35:0] shifted;
    logic [11:0] rounded;
    logic [10:0] tiny;
    if (is_nan(x[30:0])) return HalfNan;
    if (is_inf(x[30:0])) return {x[31], 5'd31, 10'd0};
    if (x[30:0] == '0) return {x[31], 15'd0};
    if (scale.overflow) return {x[31], 5'd31, 10'd0};
    significand = {1'b1, x[22:0], 12'd0};
    shifted = significand >> scale.shift;
    tiny = shifted[35:25] + 11'(shifted[24] && (shifted[23:0] != '0 || shifted[25]));
    rounded = {1'b0, significand[35:25]} + 12'(significand[24] && (significand[23:0] != '0
        || significand[25]));
    // A subnormal that rounds up to the smallest normal carries into the exponent field
    if (scale.subnormal) return {x[31], 4'd0, tiny};
    if (rounded[11]) begin
      if (scale.top) return {x[31], 5'd31, 10'd0};
      return {x[31], scale.exponent + 5'd1, rounded[10:1]};
    end
    return {x[31], scale.exponent, rounded[9:0]};
  endfunction

  // A minimum or maximum is one of the FP16 operands, which rounds to itself unless it is a NaN
  function automatic fp16_t chosen(fp16_t h);
    return (h[14:10] == 5'd31 && h[9:0] != '0) ? HalfNan : h;
  endfunction

  logic [COLOR_W-1:0] result_q10;

  always_ff @(posedge clk_i) begin
    if (valid_q[9]) begin
      for (int unsigned c = 0; c < Channels; c++) begin
        blend_eq_e eq;
        fp16_t source;
        fp16_t stored;
        fp16_t value;
        eq = (c == 3) ? carry_q[9].state.eq_alpha : carry_q[9].state.eq_rgb;
        source = carry_q[9].source[FP16_W*c+:FP16_W];
        stored = carry_q[9].stored[FP16_W*c+:FP16_W];
        unique case (eq)
          BEQ_MIN: value = chosen(src_less_q9[c] ? source : stored);
          BEQ_MAX: value = chosen(dst_less_q9[c] ? source : stored);
          default: value = narrow(value_q9[c], scale_q9[c]);
        endcase
        if (!carry_q[9].state.write_mask[c]) begin
          result_q10[FP16_W*c+:FP16_W] <= stored;
        end else if (!carry_q[9].state.enable) begin
          result_q10[FP16_W*c+:FP16_W] <= source;
        end else begin
          result_q10[FP16_W*c+:FP16_W] <= value;
        end
      end
    end
  end

  assign result_o = result_q10;

  // The last stage needs only the equations and masks of the state
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_carry;
  assign unused_carry = ^carry_q[Stages-1];
  /* verilator lint_on UNUSEDSIGNAL */

  // Checks
  `DM_ASSERT_KNOWN(a_en_known, en_i)

endmodule
