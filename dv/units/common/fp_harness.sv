// Random and edge-case operands through one FP32 unit against the reference

module fp_harness #(
    parameter int unsigned OP = 0,  // 0 add, 1 multiply, 2 reciprocal
    parameter int unsigned LATENCY = 1
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        en_i,
    input  int unsigned count_i,
    input  bit          sweep_i,
    output logic        done_o,
    output int          errors_o,
    output int          checks_o
);

  import "DPI-C" function int unsigned dm_ref_fp32_add(
    int unsigned a,
    int unsigned b
  );
  import "DPI-C" function int unsigned dm_ref_fp32_mul(
    int unsigned a,
    int unsigned b
  );
  import "DPI-C" function int unsigned dm_ref_fp32_recip(int unsigned a);

  localparam int unsigned NumSpecials = 28;
  localparam logic [31:0] Specials[NumSpecials] = '{
      32'h0000_0000,
      32'h8000_0000,
      32'h0000_0001,
      32'h807F_FFFF,
      32'h0040_0000,
      32'h0080_0000,
      32'h8080_0000,
      32'h0080_0001,
      32'h7F7F_FFFF,
      32'hFF7F_FFFF,
      32'h7F80_0000,
      32'hFF80_0000,
      32'h7FC0_0000,
      32'hFFC0_0000,
      32'h7F80_0001,
      32'h7FBF_FFFF,
      32'h3F80_0000,
      32'hBF80_0000,
      32'h3F7F_FFFF,
      32'h3F80_0001,
      32'h4B00_0000,
      32'h3380_0000,
      32'h7E80_0000,
      32'h7F00_0000,
      32'h00FF_FFFF,
      32'h0100_0000,
      32'h3FFF_FFFF,
      32'h4000_0000
  };

  logic        valid_in;
  logic [31:0] a_in;
  logic [31:0] b_in;
  logic        valid_out;
  logic [31:0] result;

  if (OP == 0) begin : gen_add
    dm_fp32_add u_dut (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (en_i),
        .valid_i (valid_in),
        .a_i     (a_in),
        .b_i     (b_in),
        .valid_o (valid_out),
        .result_o(result)
    );
  end else if (OP == 1) begin : gen_mul
    dm_fp32_mul u_dut (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (en_i),
        .valid_i (valid_in),
        .a_i     (a_in),
        .b_i     (b_in),
        .valid_o (valid_out),
        .result_o(result)
    );
  end else begin : gen_recip
    dm_fp32_recip u_dut (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (en_i),
        .valid_i (valid_in),
        .a_i     (a_in),
        .valid_o (valid_out),
        .result_o(result)
    );
  end

  function automatic logic [31:0] pack(logic sign, int exponent, logic [22:0] mantissa);
    if (exponent < 0 || exponent > 255)
      $fatal(1, "fp_harness: exponent %0d out of range", exponent);
    return {sign, 8'(exponent), mantissa};
  endfunction

  function automatic logic [22:0] random_mantissa();
    case ($urandom_range(
        5
    ))
      0: return '0;
      1: return '1;
      2: return 23'(1) << $urandom_range(22);
      3: return ~(23'(1) << $urandom_range(22));
      default: return 23'($urandom);
    endcase
  endfunction

  function automatic logic [31:0] random_float();
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 20) return $urandom;
    if (pick < 35) return Specials[$urandom_range(NumSpecials-1)] ^ {1'($urandom), 31'd0};
    if (pick < 70) return pack(1'($urandom), 64 + int'($urandom_range(126)), 23'($urandom));
    return pack(1'($urandom), int'($urandom_range(255)), random_mantissa());
  endfunction

  // Second addend near the first: cancellation and alignment edges
  function automatic logic [31:0] near_addend(logic [30:0] a);
    int exponent;
    logic [22:0] mantissa;
    exponent = int'(a[30:23]) + int'($urandom_range(8)) - 4;
    if ($urandom_range(3) == 0) exponent = int'(a[30:23]) + int'($urandom_range(60)) - 30;
    if (exponent < 0) exponent = 0;
    if (exponent > 255) exponent = 255;
    case ($urandom_range(
        3
    ))
      0: mantissa = a[22:0] ^ 23'($urandom_range(15));
      1: mantissa = a[22:0];
      default: mantissa = random_mantissa();
    endcase
    return pack(1'($urandom), exponent, mantissa);
  endfunction

  // Factor pairs whose product lands near the underflow or overflow edge
  function automatic void edge_factors(output logic [31:0] a, output logic [31:0] b);
    int ea;
    int eb;
    longint unsigned ma;
    longint unsigned mb;
    ea = 1 + int'($urandom_range(253));
    if ($urandom_range(1) == 0) begin
      eb = 127 - ea + int'($urandom_range(4)) - 2;
    end else begin
      eb = 254 + 127 - ea + int'($urandom_range(4)) - 2;
    end
    if (eb < 1) eb = 1;
    if (eb > 254) eb = 254;
    ma = 64'h80_0000 | 64'($urandom_range(32'h7F_FFFF));
    // Significands whose product just reaches 2 - 2^-23, or random ones
    if ($urandom_range(1) == 0) begin
      mb = ((64'hFF_FFFF << 23) + ma - 1) / ma;
      mb = mb - 64'($urandom_range(1));
      if (mb > 64'hFF_FFFF) mb = 64'hFF_FFFF;
    end else begin
      mb = 64'h80_0000 | 64'($urandom_range(32'h7F_FFFF));
    end
    a = pack(1'($urandom), ea, ma[22:0]);
    b = pack(1'($urandom), eb, mb[22:0]);
  endfunction

  function automatic logic [31:0] recip_operand();
    int exponent;
    int unsigned pick;
    pick = $urandom_range(9);
    if (pick < 6) return random_float();
    case ($urandom_range(
        3
    ))
      0: exponent = 1 + int'($urandom_range(1));
      1: exponent = 125 + int'($urandom_range(4));
      default: exponent = 251 + int'($urandom_range(3));
    endcase
    return pack(1'($urandom), exponent, random_mantissa());
  endfunction

  function automatic logic [31:0] reference(logic [31:0] a, logic [31:0] b);
    case (OP)
      0: return dm_ref_fp32_add(a, b);
      1: return dm_ref_fp32_mul(a, b);
      default: return dm_ref_fp32_recip(a);
    endcase
  endfunction

  logic [31:0] expected[$];
  logic [31:0] operand_a[$];
  logic [31:0] operand_b[$];
  logic [LATENCY-1:0] valid_model;
  int unsigned issued;
  int unsigned sweep_index;

  // Result classes that the operand mix must reach
  int nan_results;
  int inf_results;
  int overflows;
  int flushes;
  int smallest_binade;

  function automatic bit is_normal(logic [7:0] exponent);
    return exponent != 8'd0 && exponent != 8'hFF;
  endfunction

  function automatic void classify(logic [7:0] a_exp, logic [7:0] b_exp, logic [31:0] value);
    bit normal_in;
    normal_in = is_normal(a_exp) && (OP == 2 || is_normal(b_exp));
    if (value == 32'h7FC0_0000) nan_results++;
    if (value[30:0] == 31'h7F80_0000) inf_results++;
    if (normal_in && value[30:0] == 31'h7F80_0000) overflows++;
    if (normal_in && value[30:0] == '0) flushes++;
    if (value[30:23] == 8'd1) smallest_binade++;
  endfunction

  // Output order, values and latency, checked on the values before each edge
  initial begin
    valid_model = '0;
    forever begin
      @(posedge clk_i);
      if (!rst_ni) continue;
      if (valid_out !== valid_model[LATENCY-1]) begin
        errors_o++;
        if (errors_o <= 5) $display("fp_harness op %0d: valid_o off the latency at %0t", OP, $time);
      end
      if (en_i) begin
        if (valid_out) begin
          checks_o++;
          if (expected.size() == 0) begin
            errors_o++;
          end else begin
            if (result !== expected[0]) begin
              errors_o++;
              if (errors_o <= 10) begin
                $display("fp_harness op %0d: a %h b %h gave %h, expected %h", OP, operand_a[0],
                         operand_b[0], result, expected[0]);
              end
            end
            void'(expected.pop_front());
            void'(operand_a.pop_front());
            void'(operand_b.pop_front());
          end
        end
        if (valid_in) begin
          issued++;
          if (sweep_i && issued > count_i) sweep_index++;
          expected.push_back(reference(a_in, b_in));
          classify(a_in[30:23], b_in[30:23], expected[$]);
          operand_a.push_back(a_in);
          operand_b.push_back(b_in);
        end
        valid_model = {valid_model[LATENCY-2:0], valid_in};
      end
    end
  end

  // Stimulus: new operands after each accepted one, with random gaps
  initial begin
    done_o = 1'b0;
    errors_o = 0;
    checks_o = 0;
    valid_in = 1'b0;
    a_in = '0;
    b_in = '0;
    issued = 0;
    sweep_index = 0;
    nan_results = 0;
    inf_results = 0;
    overflows = 0;
    flushes = 0;
    smallest_binade = 0;
    wait (rst_ni);
    while (issued < count_i || (sweep_i && sweep_index < (1 << 23))) begin
      @(negedge clk_i);
      valid_in = ($urandom_range(9) < 8);
      if (sweep_i && issued >= count_i && sweep_index < (1 << 23)) begin
        // Every significand once, under a random exponent, without gaps
        valid_in = 1'b1;
        a_in = pack(1'($urandom), 1 + int'($urandom_range(253)), 23'(sweep_index));
        b_in = '0;
      end else begin
        a_in = random_float();
        b_in = random_float();
        case (OP)
          0: if ($urandom_range(2) == 0) b_in = near_addend(a_in[30:0]);
          1: if ($urandom_range(3) == 0) edge_factors(a_in, b_in);
          default: a_in = recip_operand();
        endcase
      end
    end
    @(negedge clk_i);
    valid_in = 1'b0;
    wait (expected.size() == 0);
    if (nan_results == 0 || inf_results == 0 || flushes == 0 || smallest_binade == 0
        || (OP != 2 && overflows == 0)) begin
      errors_o++;
      $display("fp_harness op %0d: edge cases missed: nan %0d inf %0d overflow %0d flush %0d", OP,
               nan_results, inf_results, overflows, flushes);
    end
    done_o = 1'b1;
  end

endmodule
