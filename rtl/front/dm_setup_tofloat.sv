// Signed integer to FP32, round to nearest even, zero to +0, in four stages.
//
// A negative value is handled as its ones' complement u = -v - 1. The bits shifted in below u
// are ones, so the window above them plus one carry at the bottom is exactly |v|, and the
// rounding sees the true sticky bit without a wide negation.

`include "dm_assert.svh"

module dm_setup_tofloat #(
    parameter int unsigned WIDTH = 128
) (
    input logic clk_i,
    input logic rst_ni,
    input logic en_i,

    input logic [WIDTH-1:0] value_i,

    output logic [31:0] result_o
);

  localparam int unsigned PosW = $clog2(WIDTH);
  localparam int unsigned WindowW = 25;
  localparam int unsigned LowW = WIDTH - WindowW;
  localparam int unsigned Bias = 127;
  localparam logic [31:0] MinusOne = 32'hBF80_0000;

  // Stage 1: ones' complement and leading one
  logic sign;
  logic [WIDTH-1:0] ones;
  logic [PosW-1:0] leading;

  assign sign = value_i[WIDTH-1];
  assign ones = value_i ^ {WIDTH{sign}};

  always_comb begin
    leading = '0;
    for (int unsigned b = 0; b < WIDTH; b++) begin
      if (ones[b]) begin
        leading = PosW'(b);
      end
    end
  end

  logic s1_sign_q;
  logic s1_zero_q;
  logic [WIDTH-1:0] s1_ones_q;
  logic [PosW-1:0] s1_leading_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s1_sign_q    <= sign;
      s1_zero_q    <= (ones == '0);
      s1_ones_q    <= ones;
      s1_leading_q <= leading;
    end
  end

  // Stage 2: normalize, filling with the sign
  logic [WIDTH-1:0] shift_mask;
  logic [WIDTH-1:0] normal;
  logic [ PosW-1:0] shift;

  assign shift = PosW'(WIDTH - 1) - s1_leading_q;
  assign shift_mask = s1_sign_q ? ~({WIDTH{1'b1}} << shift) : '0;
  assign normal = (s1_ones_q << shift) | shift_mask;

  logic s2_sign_q;
  logic s2_zero_q;
  logic [WindowW-1:0] s2_window_q;
  logic s2_carry_q;
  logic s2_sticky_q;
  logic [PosW-1:0] s2_leading_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s2_sign_q    <= s1_sign_q;
      s2_zero_q    <= s1_zero_q;
      s2_window_q  <= normal[WIDTH-1-:WindowW];
      s2_carry_q   <= s1_sign_q && (&normal[LowW-1:0]);
      s2_sticky_q  <= s1_sign_q ? !(&normal[LowW-1:0]) : (|normal[LowW-1:0]);
      s2_leading_q <= s1_leading_q;
    end
  end

  // Stage 3: the magnitude's window
  logic [WindowW:0] window;

  assign window = {1'b0, s2_window_q} + (WindowW + 1)'(s2_carry_q);

  logic s3_sign_q;
  logic s3_zero_q;
  logic [WindowW-1:0] s3_window_q;
  logic s3_sticky_q;
  logic [PosW:0] s3_leading_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s3_sign_q   <= s2_sign_q;
      s3_zero_q   <= s2_zero_q;
      s3_sticky_q <= s2_sticky_q;
      // A carry out of the window leaves exactly the next power of two
      if (window[WindowW]) begin
        s3_window_q  <= {1'b1, {(WindowW - 1) {1'b0}}};
        s3_leading_q <= (PosW + 1)'(s2_leading_q) + (PosW + 1)'(1);
      end else begin
        s3_window_q  <= window[WindowW-1:0];
        s3_leading_q <= (PosW + 1)'(s2_leading_q);
      end
    end
  end

  // Stage 4: round and pack
  logic round_up;
  // Bit 23 is the hidden bit of the packed result
  /* verilator lint_off UNUSEDSIGNAL */
  logic [24:0] rounded;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [7:0] exponent;

  assign round_up = s3_window_q[0] && (s3_sticky_q || s3_window_q[1]);
  assign rounded  = {1'b0, s3_window_q[WindowW-1:1]} + 25'(round_up);
  assign exponent = 8'(s3_leading_q) + 8'(Bias) + 8'(rounded[24]);

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      if (s3_zero_q) begin
        result_o <= s3_sign_q ? MinusOne : '0;
      end else if (rounded[24]) begin
        result_o <= {s3_sign_q, exponent, 23'd0};
      end else begin
        result_o <= {s3_sign_q, exponent, rounded[22:0]};
      end
    end
  end

  `DM_ASSERT_KNOWN(a_en_known, en_i)

endmodule
