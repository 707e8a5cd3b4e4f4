// One edge of a homogeneous triangle per beat: the exact cross product and determinant, the
// reduced and normalized edge, and the per-vertex FP32 terms of the depth plane and weights.
//
// Beat i carries vertex i with its neighbours j and k, so the edge opposite vertex i, the
// determinant and vertex i's own depth factor all come out of one beat. The integer edge is
// reduced on magnitudes and takes its final sign once the determinant's sign is known. Every
// result leaves LATENCY enabled clocks after the beat entered.

`include "dm_assert.svh"

module dm_setup_hbeat
  import dm_tbr_pkg::*;
#(
    parameter int unsigned RECIP_LATENCY = 11,
    parameter int unsigned MUL_LATENCY = 5,
    localparam int unsigned CVT_LATENCY = 4,
    localparam int unsigned EDGE_STAGE = 5,
    localparam int unsigned DET_STAGE = 11,
    localparam int unsigned RDET_STAGE = DET_STAGE + CVT_LATENCY + RECIP_LATENCY,
    localparam int unsigned LATENCY = RDET_STAGE + 2 * MUL_LATENCY + 1,
    localparam int unsigned SCALE_W = 10
) (
    input logic clk_i,
    input logic rst_ni,
    input logic en_i,

    input logic valid_i,
    input logic [2:0][HCOORD_W-1:0] vertex_i_i,
    input logic [2:0][HCOORD_W-1:0] vertex_j_i,
    input logic [2:0][HCOORD_W-1:0] vertex_k_i,
    input logic snapped_i,
    input logic [HSCALE_W-1:0] scale_exp_i,
    input logic [FP32_W-1:0] z_i,
    input logic [FP32_W-1:0] w_i,
    input logic signed [COORD_W-1:0] x_ref_i,
    input logic signed [COORD_W-1:0] y_ref_i,

    output logic                      valid_o,
    output edge_t                     edge_o,
    output logic        [ FP32_W-1:0] slope_x_o,
    output logic        [ FP32_W-1:0] slope_y_o,
    output logic        [ FP32_W-1:0] anchor_o,
    output logic        [ FP32_W-1:0] zeta_o,
    output logic        [ FP32_W-1:0] recip_w_o,
    output logic signed [SCALE_W-1:0] scale_o
);

  localparam int unsigned CrossW = 84;
  localparam int unsigned DetW = 128;
  localparam int unsigned RefW = 104;
  localparam int unsigned RefStage = EDGE_STAGE + 2 + (RefW + 31) / 32;
  localparam int unsigned AbFloatStage = EDGE_STAGE + CVT_LATENCY;
  localparam int unsigned RefFloatStage = RefStage + CVT_LATENCY;
  localparam int unsigned RecipStage = RECIP_LATENCY;
  localparam int unsigned DepthStage = RecipStage + MUL_LATENCY;
  localparam int unsigned GainStage = RDET_STAGE + MUL_LATENCY;
  localparam int unsigned PowerStage = GainStage + 1;
  localparam int unsigned MagStage = EDGE_STAGE + 1 + (CrossW + 31) / 32;
  localparam int unsigned ShiftStage = MagStage + 2;
  localparam int unsigned EdgeDoneStage = ShiftStage + 3;
  localparam int unsigned ScaleStage = RecipStage + 1;
  localparam int signed ScaleBias = 96;
  localparam int signed ExpBias = 127;
  localparam int unsigned AbLimit = 31;
  localparam int unsigned CLimit = 55;
  localparam int unsigned ShiftW = 7;

  `DM_STATIC_ASSERT(gen_ref_check, RefFloatStage <= RDET_STAGE)
  `DM_STATIC_ASSERT(gen_shift_check, ShiftStage == DET_STAGE)
  `DM_STATIC_ASSERT(gen_scale_check, RecipStage == ShiftStage)

  typedef logic signed [SCALE_W-1:0] scale_t;

  // Exact power-of-two scaling with overflow to infinity and underflow to zero
  function automatic logic [FP32_W-1:0] scale_by(logic [FP32_W-1:0] value, scale_t power);
    logic signed [SCALE_W+1:0] exponent;
    if ((value[30:23] == '0) || (value[30:23] == '1)) begin
      return value;
    end
    exponent = $signed({4'b0000, value[30:23]}) + (SCALE_W + 2)'(power);
    if (exponent >= 255) begin
      return {value[31], 8'hFF, 23'd0};
    end
    if (exponent <= 0) begin
      return {value[31], 31'd0};
    end
    return {value[31], exponent[7:0], value[22:0]};
  endfunction

  // -----------------------------------------------------------------------------------------
  // Exact integers: edge, determinant, edge value at the anchor
  // -----------------------------------------------------------------------------------------

  logic [CrossW-1:0] a;
  logic [CrossW-1:0] b;
  logic [CrossW-1:0] c;
  logic [  DetW-1:0] det;

  dm_setup_cross u_cross (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (en_i),
      .vertex_i_i(vertex_i_i),
      .vertex_j_i(vertex_j_i),
      .vertex_k_i(vertex_k_i),
      .a_o       (a),
      .b_o       (b),
      .c_o       (c),
      .det_o     (det)
  );

  logic signed [COORD_W-1:0] x_ref;
  logic signed [COORD_W-1:0] y_ref;
  logic [RefW-1:0] ref_value;

  // One clock early, since the sum of products registers its own copies
  dm_setup_delay #(
      .T    (logic [2*COORD_W-1:0]),
      .DEPTH(EDGE_STAGE - 1)
  ) u_ref_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (en_i),
      .data_i({x_ref_i, y_ref_i}),
      .data_o({x_ref, y_ref})
  );

  // E at the anchor = a x_ref + b y_ref + c
  dm_setup_sop #(
      .N      (2),
      .A_W    (CrossW),
      .B_W    (COORD_W),
      .OUT_W  (RefW),
      .EARLY_B(1'b1)
  ) u_ref (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (en_i),
      .a_i     ({b, a}),
      .b_i     ({y_ref, x_ref}),
      .addend_i(RefW'($signed(c))),
      .sum_o   (ref_value)
  );

  // -----------------------------------------------------------------------------------------
  // Reduced, normalized edge
  // -----------------------------------------------------------------------------------------

  // Magnitudes
  logic [2:0] sign_q;
  logic [2:0][CrossW-1:0] ones_q;
  logic [2:0][CrossW-1:0] magnitude;
  logic [2:0] mag_sign;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      sign_q[0] <= a[CrossW-1];
      sign_q[1] <= b[CrossW-1];
      sign_q[2] <= c[CrossW-1];
      ones_q[0] <= a ^ {CrossW{a[CrossW-1]}};
      ones_q[1] <= b ^ {CrossW{b[CrossW-1]}};
      ones_q[2] <= c ^ {CrossW{c[CrossW-1]}};
    end
  end

  for (genvar e = 0; e < 3; e++) begin : gen_magnitude
    dm_setup_add #(
        .WIDTH(CrossW)
    ) u_abs (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .en_i   (en_i),
        .a_i    (ones_q[e]),
        .b_i    ('0),
        .carry_i(sign_q[e]),
        .sum_o  (magnitude[e])
    );
  end

  dm_setup_delay #(
      .T    (logic [2:0]),
      .DEPTH(MagStage - EDGE_STAGE - 1)
  ) u_sign_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (en_i),
      .data_i(sign_q),
      .data_o(mag_sign)
  );

  // Reduction shift: s = max(0, bits(a) - 31, bits(b) - 31, bits(c) - 55)
  function automatic logic [ShiftW-1:0] excess(logic [CrossW-1:0] value, logic [ShiftW-1:0] limit);
    logic [ShiftW-1:0] bits;
    bits = '0;
    for (int unsigned k = 0; k < CrossW; k++) begin
      if (value[k]) begin
        bits = ShiftW'(k + 1);
      end
    end
    return (bits > limit) ? bits - limit : '0;
  endfunction

  logic [ShiftW-1:0] shift_q;
  logic [2:0][CrossW-1:0] mag_q;
  logic [2:0] mag_sign_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      logic [ShiftW-1:0] shift;
      shift = excess(magnitude[0], ShiftW'(AbLimit));
      if (excess(magnitude[1], ShiftW'(AbLimit)) > shift)
        shift = excess(magnitude[1], ShiftW'(AbLimit));
      if (excess(magnitude[2], ShiftW'(CLimit)) > shift)
        shift = excess(magnitude[2], ShiftW'(CLimit));
      shift_q <= shift;
      mag_q <= magnitude;
      mag_sign_q <= mag_sign;
    end
  end

  logic [EDGE_AB_W-2:0] reduced_a_q;
  logic [EDGE_AB_W-2:0] reduced_b_q;
  logic [EDGE_C_W-2:0] reduced_c_q;
  logic [2:0] reduced_sign_q;
  logic [ShiftW-1:0] reduced_shift_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      reduced_a_q <= (EDGE_AB_W - 1)'(mag_q[0] >> shift_q);
      reduced_b_q <= (EDGE_AB_W - 1)'(mag_q[1] >> shift_q);
      reduced_c_q <= (EDGE_C_W - 1)'(mag_q[2] >> shift_q);
      reduced_sign_q <= mag_sign_q;
      reduced_shift_q <= shift_q;
    end
  end

  // Final sign: the coefficient's own sign, flipped when det < 0
  logic det_negative;
  logic [2:0] final_sign;
  logic signed [EDGE_AB_W-1:0] edge_a_q;
  logic signed [EDGE_AB_W-1:0] edge_b_q;
  logic [EDGE_C_W-1:0] edge_c;

  assign det_negative = det[DetW-1];
  assign final_sign   = reduced_sign_q ^ {3{det_negative}};

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      edge_a_q <= ({1'b0, reduced_a_q} ^ {EDGE_AB_W{final_sign[0]}}) + EDGE_AB_W'(final_sign[0]);
      edge_b_q <= ({1'b0, reduced_b_q} ^ {EDGE_AB_W{final_sign[1]}}) + EDGE_AB_W'(final_sign[1]);
    end
  end

  dm_setup_add #(
      .WIDTH(EDGE_C_W)
  ) u_edge_c (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (en_i),
      .a_i    ({1'b0, reduced_c_q} ^ {EDGE_C_W{final_sign[2]}}),
      .b_i    ('0),
      .carry_i(final_sign[2]),
      .sum_o  (edge_c)
  );

  // a and b wait one clock for the wider c
  logic signed [EDGE_AB_W-1:0] late_a_q;
  logic signed [EDGE_AB_W-1:0] late_b_q;
  edge_t edge_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      late_a_q   <= edge_a_q;
      late_b_q   <= edge_b_q;
      edge_q.a   <= late_a_q;
      edge_q.b   <= late_b_q;
      edge_q.c   <= edge_c;
      edge_q.tie <= (late_a_q > 0) || ((late_a_q == 0) && (late_b_q > 0));
    end
  end

  dm_setup_delay #(
      .T    (edge_t),
      .DEPTH(LATENCY - EdgeDoneStage)
  ) u_edge_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (en_i),
      .data_i(edge_q),
      .data_o(edge_o)
  );

  // -----------------------------------------------------------------------------------------
  // FP32 terms
  // -----------------------------------------------------------------------------------------

  // r = recip(w), d = z * r, zeta = d for a snapped vertex and z otherwise
  logic [FP32_W-1:0] recip_w;
  logic recip_valid;
  logic [FP32_W-1:0] z_late;
  logic [FP32_W-1:0] z_depth;
  logic [FP32_W-1:0] depth;
  logic depth_valid;

  dm_fp32_recip u_recip_w (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (en_i),
      .valid_i (valid_i),
      .a_i     (w_i),
      .valid_o (recip_valid),
      .result_o(recip_w)
  );

  dm_setup_delay #(
      .T    (logic [FP32_W-1:0]),
      .DEPTH(RecipStage)
  ) u_z_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (en_i),
      .data_i(z_i),
      .data_o(z_late)
  );

  dm_fp32_mul u_depth (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (en_i),
      .valid_i (recip_valid),
      .a_i     (z_late),
      .b_i     (recip_w),
      .valid_o (depth_valid),
      .result_o(depth)
  );

  dm_setup_delay #(
      .T    (logic [FP32_W-1:0]),
      .DEPTH(MUL_LATENCY)
  ) u_z_depth_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (en_i),
      .data_i(z_late),
      .data_o(z_depth)
  );

  logic snapped_depth;
  logic [HSCALE_W-1:0] scale_exp_recip;
  logic snapped_recip;

  dm_setup_delay #(
      .T    (logic [HSCALE_W:0]),
      .DEPTH(RecipStage)
  ) u_vertex_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (en_i),
      .data_i({snapped_i, scale_exp_i}),
      .data_o({snapped_recip, scale_exp_recip})
  );

  dm_setup_delay #(
      .T    (logic),
      .DEPTH(MUL_LATENCY)
  ) u_snapped_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (en_i),
      .data_i(snapped_recip),
      .data_o(snapped_depth)
  );

  logic [FP32_W-1:0] zeta;

  dm_setup_delay #(
      .T    (logic [FP32_W-1:0]),
      .DEPTH(PowerStage - DepthStage)
  ) u_zeta_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (en_i),
      .data_i(snapped_depth ? depth : z_depth),
      .data_o(zeta)
  );

  // Power of the vertex: kappa = k for a vertex that is not snapped, else 0
  scale_t kappa_recip;
  scale_t kappa;

  assign kappa_recip = snapped_recip ? '0 : scale_t'(scale_exp_recip) - scale_t'(ScaleBias);

  dm_setup_delay #(
      .T    (scale_t),
      .DEPTH(GainStage - RecipStage)
  ) u_kappa_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (en_i),
      .data_i(kappa_recip),
      .data_o(kappa)
  );

  // Weight exponent t = k + s, or exp(r) - 127 + s for a snapped vertex
  scale_t scale_q;
  logic [FP32_W-1:0] recip_w_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      recip_w_q <= recip_w;
      if (snapped_recip) begin
        scale_q <= scale_t'({2'b00, recip_w[30:23]}) - scale_t'(ExpBias)
                 + scale_t'(reduced_shift_q);
      end else begin
        scale_q <= kappa_recip + scale_t'(reduced_shift_q);
      end
    end
  end

  dm_setup_delay #(
      .T    (logic [SCALE_W+FP32_W-1:0]),
      .DEPTH(LATENCY - ScaleStage)
  ) u_scale_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (en_i),
      .data_i({scale_q, recip_w_q}),
      .data_o({scale_o, recip_w_o})
  );

  logic det_valid_at_depth;

  dm_setup_delay #(
      .T    (logic),
      .DEPTH(DepthStage),
      .RESET(1'b1)
  ) u_depth_valid (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (en_i),
      .data_i(valid_i),
      .data_o(det_valid_at_depth)
  );

  // cvt(a), cvt(b), cvt(det), cvt(E at the anchor)
  logic [FP32_W-1:0] float_a;
  logic [FP32_W-1:0] float_b;
  logic [FP32_W-1:0] float_det;
  logic [FP32_W-1:0] float_ref;

  dm_setup_tofloat #(
      .WIDTH(CrossW)
  ) u_float_a (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (en_i),
      .value_i (a),
      .result_o(float_a)
  );

  dm_setup_tofloat #(
      .WIDTH(CrossW)
  ) u_float_b (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (en_i),
      .value_i (b),
      .result_o(float_b)
  );

  dm_setup_tofloat #(
      .WIDTH(DetW)
  ) u_float_det (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (en_i),
      .value_i (det),
      .result_o(float_det)
  );

  dm_setup_tofloat #(
      .WIDTH(RefW)
  ) u_float_ref (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (en_i),
      .value_i (ref_value),
      .result_o(float_ref)
  );

  // rdet = recip(cvt(det))
  logic det_valid;
  logic rdet_valid;
  logic [FP32_W-1:0] rdet;

  dm_setup_delay #(
      .T    (logic),
      .DEPTH(DET_STAGE + CVT_LATENCY),
      .RESET(1'b1)
  ) u_det_valid (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (en_i),
      .data_i(valid_i),
      .data_o(det_valid)
  );

  dm_fp32_recip u_rdet (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (en_i),
      .valid_i (det_valid),
      .a_i     (float_det),
      .valid_o (rdet_valid),
      .result_o(rdet)
  );

  logic [2:0][FP32_W-1:0] numerator;

  dm_setup_delay #(
      .T    (logic [2*FP32_W-1:0]),
      .DEPTH(RDET_STAGE - AbFloatStage)
  ) u_ab_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (en_i),
      .data_i({float_b, float_a}),
      .data_o({numerator[1], numerator[0]})
  );

  dm_setup_delay #(
      .T    (logic [FP32_W-1:0]),
      .DEPTH(RDET_STAGE - RefFloatStage)
  ) u_ref_float_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (en_i),
      .data_i(float_ref),
      .data_o(numerator[2])
  );

  // g = cvt(.) * rdet, h = ldexp(g, kappa), t = zeta * h
  logic [2:0][FP32_W-1:0] gain;
  logic [2:0] gain_valid;
  logic [2:0][FP32_W-1:0] power_q;
  logic power_valid_q;
  logic [2:0][FP32_W-1:0] term;
  logic [2:0] term_valid;

  for (genvar n = 0; n < 3; n++) begin : gen_term
    dm_fp32_mul u_gain (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (en_i),
        .valid_i (rdet_valid),
        .a_i     (numerator[n]),
        .b_i     (rdet),
        .valid_o (gain_valid[n]),
        .result_o(gain[n])
    );

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        power_q[n] <= scale_by(gain[n], kappa);
      end
    end

    dm_fp32_mul u_term (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (en_i),
        .valid_i (power_valid_q),
        .a_i     (zeta),
        .b_i     (power_q[n]),
        .valid_o (term_valid[n]),
        .result_o(term[n])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      power_valid_q <= 1'b0;
    end else if (en_i) begin
      power_valid_q <= gain_valid[0];
    end
  end

  assign slope_x_o = term[0];
  assign slope_y_o = term[1];
  assign anchor_o  = term[2];
  assign valid_o   = term_valid[0];

  dm_setup_delay #(
      .T    (logic [FP32_W-1:0]),
      .DEPTH(LATENCY - PowerStage)
  ) u_zeta_out (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (en_i),
      .data_i(zeta),
      .data_o(zeta_o)
  );

  // Checks
  `DM_ASSERT(a_units_aligned, !en_i || ((gain_valid == '0) || (gain_valid == '1)))
  `DM_ASSERT(a_terms_aligned, !en_i || ((term_valid == '0) || (term_valid == '1)))
  `DM_ASSERT(a_depth_unit, !en_i || (depth_valid == det_valid_at_depth))

endmodule
