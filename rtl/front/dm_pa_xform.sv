// Vertex transform for both lanes: viewport mapping through the shared FP32 units, snapping to
// 1/256 pixel and the clip-plane and finiteness tests.
//
// Every unit and delay line moves on en_i, so a beat leaves exactly OUT_STAGE enabled clocks
// after it entered. The clip compares run beside the reciprocal on the raw clip-space values.

`include "dm_assert.svh"

module dm_pa_xform
  import dm_tbr_pkg::*;
  import dm_pa_pkg::*;
#(
    parameter int unsigned RECIP_LATENCY = 11,
    parameter int unsigned MUL_LATENCY = 5,
    parameter int unsigned ADD_LATENCY = 6,
    localparam int unsigned SNAP_LATENCY = 2,
    localparam int unsigned OUT_STAGE = RECIP_LATENCY + 2 * MUL_LATENCY + ADD_LATENCY + SNAP_LATENCY
) (
    input logic clk_i,
    input logic rst_ni,
    input logic en_i,

    input logic                   valid_i,
    input beat_meta_t             meta_i,
    input viewport_t              viewport_i,
    input lane_t      [LANES-1:0] lane_i,

    output logic   valid_o,
    output xbeat_t beat_o
);

  localparam int unsigned ScaleStage = RECIP_LATENCY;
  localparam int unsigned ViewStage = ScaleStage + MUL_LATENCY;
  localparam int unsigned ClipStage = 2;
  localparam int unsigned HomogStage = MUL_LATENCY + ADD_LATENCY;
  localparam int unsigned TripleStage = HomogStage + 5;

  `DM_STATIC_ASSERT(gen_triple_stage_check, TripleStage <= OUT_STAGE)
  `DM_STATIC_ASSERT(gen_clip_stage_check, ClipStage <= OUT_STAGE)

  // Beat valid along the pipe
  logic valid_scale;
  logic valid_view;
  logic valid_offset;
  logic valid_snap;

  dm_pa_delay #(
      .T    (logic),
      .DEPTH(ScaleStage),
      .RESET(1'b1)
  ) u_valid_scale (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (en_i),
      .data_i(valid_i),
      .data_o(valid_scale)
  );

  dm_pa_delay #(
      .T    (logic),
      .DEPTH(MUL_LATENCY),
      .RESET(1'b1)
  ) u_valid_view (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (en_i),
      .data_i(valid_scale),
      .data_o(valid_view)
  );

  dm_pa_delay #(
      .T    (logic),
      .DEPTH(MUL_LATENCY),
      .RESET(1'b1)
  ) u_valid_offset (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (en_i),
      .data_i(valid_view),
      .data_o(valid_offset)
  );

  dm_pa_delay #(
      .T    (logic),
      .DEPTH(ADD_LATENCY),
      .RESET(1'b1)
  ) u_valid_snap (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (en_i),
      .data_i(valid_offset),
      .data_o(valid_snap)
  );

  dm_pa_delay #(
      .T    (logic),
      .DEPTH(SNAP_LATENCY),
      .RESET(1'b1)
  ) u_valid_out (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (en_i),
      .data_i(valid_snap),
      .data_o(valid_o)
  );

  // Beat information and untouched vertex fields
  typedef struct packed {
    logic valid;
    logic restart;
    logic [FP32_W-1:0] z;
    logic [FP32_W-1:0] w;
    logic [VTX_INDEX_W-1:0] index;
  } carry_t;

  carry_t [LANES-1:0] carry_in;
  carry_t [LANES-1:0] carry_out;
  beat_meta_t meta_out;

  for (genvar l = 0; l < LANES; l++) begin : gen_carry
    assign carry_in[l].valid = lane_i[l].valid;
    assign carry_in[l].restart = lane_i[l].restart;
    assign carry_in[l].z = lane_i[l].z;
    assign carry_in[l].w = lane_i[l].w;
    assign carry_in[l].index = lane_i[l].index;
  end

  dm_pa_delay #(
      .T    (carry_t[LANES-1:0]),
      .DEPTH(OUT_STAGE)
  ) u_carry (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (en_i),
      .data_i(carry_in),
      .data_o(carry_out)
  );

  dm_pa_delay #(
      .T    (beat_meta_t),
      .DEPTH(OUT_STAGE)
  ) u_meta (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (en_i),
      .data_i(meta_i),
      .data_o(meta_out)
  );

  // Viewport at the scale and offset stages
  viewport_t viewport_view;
  viewport_t viewport_offset;

  dm_pa_delay #(
      .T    (viewport_t),
      .DEPTH(ViewStage)
  ) u_viewport_view (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (en_i),
      .data_i(viewport_i),
      .data_o(viewport_view)
  );

  dm_pa_delay #(
      .T    (viewport_t),
      .DEPTH(MUL_LATENCY)
  ) u_viewport_offset (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (en_i),
      .data_i(viewport_view),
      .data_o(viewport_offset)
  );

  // Per lane
  for (genvar l = 0; l < LANES; l++) begin : gen_lane

    // rw = recip(w)
    logic [FP32_W-1:0] rw;
    logic rw_valid;
    logic [FP32_W-1:0] x_scale;
    logic [FP32_W-1:0] y_scale;

    dm_fp32_recip u_recip (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (en_i),
        .valid_i (valid_i),
        .a_i     (lane_i[l].w),
        .valid_o (rw_valid),
        .result_o(rw)
    );

    dm_pa_delay #(
        .T    (logic [2*FP32_W-1:0]),
        .DEPTH(ScaleStage)
    ) u_xy_delay (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (en_i),
        .data_i({lane_i[l].x, lane_i[l].y}),
        .data_o({x_scale, y_scale})
    );

    // x * rw, y * rw
    logic [FP32_W-1:0] xr;
    logic [FP32_W-1:0] yr;
    logic xr_valid;
    logic yr_valid;

    dm_fp32_mul u_xr (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (en_i),
        .valid_i (valid_scale),
        .a_i     (x_scale),
        .b_i     (rw),
        .valid_o (xr_valid),
        .result_o(xr)
    );

    dm_fp32_mul u_yr (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (en_i),
        .valid_i (valid_scale),
        .a_i     (y_scale),
        .b_i     (rw),
        .valid_o (yr_valid),
        .result_o(yr)
    );

    // Times the viewport scale
    logic [FP32_W-1:0] xv;
    logic [FP32_W-1:0] yv;
    logic xv_valid;
    logic yv_valid;

    dm_fp32_mul u_xv (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (en_i),
        .valid_i (valid_view),
        .a_i     (xr),
        .b_i     (viewport_view.x_scale),
        .valid_o (xv_valid),
        .result_o(xv)
    );

    dm_fp32_mul u_yv (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (en_i),
        .valid_i (valid_view),
        .a_i     (yr),
        .b_i     (viewport_view.y_scale),
        .valid_o (yv_valid),
        .result_o(yv)
    );

    // Plus the viewport offset
    logic [FP32_W-1:0] xs;
    logic [FP32_W-1:0] ys;
    logic xs_valid;
    logic ys_valid;

    dm_fp32_add u_xs (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (en_i),
        .valid_i (valid_offset),
        .a_i     (xv),
        .b_i     (viewport_offset.x_offset),
        .valid_o (xs_valid),
        .result_o(xs)
    );

    dm_fp32_add u_ys (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (en_i),
        .valid_i (valid_offset),
        .a_i     (yv),
        .b_i     (viewport_offset.y_offset),
        .valid_o (ys_valid),
        .result_o(ys)
    );

    // Snap
    logic signed [COORD_W-1:0] x_fixed;
    logic signed [COORD_W-1:0] y_fixed;
    logic x_in_band;
    logic y_in_band;

    dm_pa_snap u_snap_x (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .en_i     (en_i),
        .value_i  (xs),
        .coord_o  (x_fixed),
        .in_band_o(x_in_band)
    );

    dm_pa_snap u_snap_y (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .en_i     (en_i),
        .value_i  (ys),
        .coord_o  (y_fixed),
        .in_band_o(y_in_band)
    );

    // Homogeneous coordinates xh = x * x_scale + w * x_offset, likewise yh
    logic [FP32_W-1:0] x_term;
    logic [FP32_W-1:0] y_term;
    logic [FP32_W-1:0] x_shift;
    logic [FP32_W-1:0] y_shift;
    logic [3:0] term_valid;

    dm_fp32_mul u_x_term (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (en_i),
        .valid_i (valid_i),
        .a_i     (lane_i[l].x),
        .b_i     (viewport_i.x_scale),
        .valid_o (term_valid[0]),
        .result_o(x_term)
    );

    dm_fp32_mul u_x_shift (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (en_i),
        .valid_i (valid_i),
        .a_i     (lane_i[l].w),
        .b_i     (viewport_i.x_offset),
        .valid_o (term_valid[1]),
        .result_o(x_shift)
    );

    dm_fp32_mul u_y_term (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (en_i),
        .valid_i (valid_i),
        .a_i     (lane_i[l].y),
        .b_i     (viewport_i.y_scale),
        .valid_o (term_valid[2]),
        .result_o(y_term)
    );

    dm_fp32_mul u_y_shift (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (en_i),
        .valid_i (valid_i),
        .a_i     (lane_i[l].w),
        .b_i     (viewport_i.y_offset),
        .valid_o (term_valid[3]),
        .result_o(y_shift)
    );

    logic [FP32_W-1:0] xh;
    logic [FP32_W-1:0] yh;
    logic xh_valid;
    logic yh_valid;

    dm_fp32_add u_xh (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (en_i),
        .valid_i (term_valid[0]),
        .a_i     (x_term),
        .b_i     (x_shift),
        .valid_o (xh_valid),
        .result_o(xh)
    );

    dm_fp32_add u_yh (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (en_i),
        .valid_i (term_valid[2]),
        .a_i     (y_term),
        .b_i     (y_shift),
        .valid_o (yh_valid),
        .result_o(yh)
    );

    logic [FP32_W-1:0] w_homog;

    dm_pa_delay #(
        .T    (logic [FP32_W-1:0]),
        .DEPTH(HomogStage)
    ) u_w_delay (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (en_i),
        .data_i(lane_i[l].w),
        .data_o(w_homog)
    );

    typedef struct packed {
      logic [2:0][HCOORD_W-1:0] triple;
      logic [HSCALE_W-1:0] scale_exp;
      logic finite;
    } homog_t;

    homog_t homog;
    homog_t homog_out;

    dm_pa_triple u_triple (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .en_i       (en_i),
        .xh_i       (xh),
        .yh_i       (yh),
        .w_i        (w_homog),
        .triple_o   (homog.triple),
        .scale_exp_o(homog.scale_exp),
        .finite_o   (homog.finite)
    );

    dm_pa_delay #(
        .T    (homog_t),
        .DEPTH(OUT_STAGE - TripleStage)
    ) u_homog_delay (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (en_i),
        .data_i(homog),
        .data_o(homog_out)
    );

    // Clip compares on order keys, denormals read as zero
    function automatic logic signed [FP32_W:0] order_key(input logic [FP32_W-1:0] value);
      logic [FP32_W:0] magnitude;
      magnitude = (value[30:23] == '0) ? '0 : {2'b00, value[30:0]};
      return value[31] ? -$signed(magnitude) : $signed(magnitude);
    endfunction

    function automatic logic finite(input logic [7:0] exponent);
      return exponent != '1;
    endfunction

    logic signed [FP32_W:0] key_x_q;
    logic signed [FP32_W:0] key_y_q;
    logic signed [FP32_W:0] key_z_q;
    logic signed [FP32_W:0] key_w_q;
    logic signed [FP32_W:0] key_neg_w_q;
    logic nonfinite_q;
    logic w_positive_q;

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        key_x_q <= order_key(lane_i[l].x);
        key_y_q <= order_key(lane_i[l].y);
        key_z_q <= order_key(lane_i[l].z);
        key_w_q <= order_key(lane_i[l].w);
        key_neg_w_q <= order_key(lane_i[l].w ^ 32'h8000_0000);
        nonfinite_q <= !(finite(
            lane_i[l].x[30:23]
        ) && finite(
            lane_i[l].y[30:23]
        ) && finite(
            lane_i[l].z[30:23]
        ) && finite(
            lane_i[l].w[30:23]
        ));
        w_positive_q <= !lane_i[l].w[31] && (lane_i[l].w[30:23] != '0);
      end
    end

    typedef struct packed {
      logic nonfinite;
      logic w_positive;
      logic [CLIP_PLANES-1:0] outside;
    } clip_t;

    clip_t clip_q;
    clip_t clip_out;

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        clip_q.nonfinite  <= nonfinite_q;
        clip_q.w_positive <= w_positive_q;
        clip_q.outside[0] <= key_x_q > key_w_q;
        clip_q.outside[1] <= key_x_q < key_neg_w_q;
        clip_q.outside[2] <= key_y_q > key_w_q;
        clip_q.outside[3] <= key_y_q < key_neg_w_q;
        clip_q.outside[4] <= key_z_q < 0;
        clip_q.outside[5] <= key_z_q > key_w_q;
      end
    end

    dm_pa_delay #(
        .T    (clip_t),
        .DEPTH(OUT_STAGE - ClipStage)
    ) u_clip_delay (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (en_i),
        .data_i(clip_q),
        .data_o(clip_out)
    );

    // Output lane
    assign beat_o.lane[l].valid = carry_out[l].valid;
    assign beat_o.lane[l].restart = carry_out[l].restart;
    assign beat_o.lane[l].nonfinite = clip_out.nonfinite;
    assign beat_o.lane[l].snapped = !clip_out.nonfinite && clip_out.w_positive
                                 && x_in_band && y_in_band;
    assign beat_o.lane[l].outside = clip_out.outside;
    assign beat_o.lane[l].w_positive = clip_out.w_positive;
    assign beat_o.lane[l].homog_finite = homog_out.finite;
    assign beat_o.lane[l].triple = homog_out.triple;
    assign beat_o.lane[l].scale_exp = homog_out.scale_exp;
    assign beat_o.lane[l].x = x_fixed;
    assign beat_o.lane[l].y = y_fixed;
    assign beat_o.lane[l].z = carry_out[l].z;
    assign beat_o.lane[l].w = carry_out[l].w;
    assign beat_o.lane[l].index = carry_out[l].index;

    // The units must agree with the delay lines
    `DM_ASSERT(a_recip_aligned, !en_i || (rw_valid == valid_scale))
    `DM_ASSERT(a_mul_aligned, !en_i || ((xr_valid == valid_view) && (yr_valid == valid_view)))
    `DM_ASSERT(a_view_aligned, !en_i || ((xv_valid == valid_offset) && (yv_valid == valid_offset)))
    `DM_ASSERT(a_add_aligned, !en_i || ((xs_valid == valid_snap) && (ys_valid == valid_snap)))
    `DM_ASSERT(a_terms_aligned, !en_i || (term_valid == '0) || (term_valid == '1))
    `DM_ASSERT(a_homog_aligned, !en_i || (xh_valid == yh_valid))
  end

  assign beat_o.meta = meta_out;

  // Offsets are not needed past their add
  /* verilator lint_off UNUSEDSIGNAL */
  viewport_t unused_viewport;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_viewport = viewport_offset;

endmodule
