// Pass checker and token issue: validates each PASS_BEGIN and turns packets into the
// geometry stream, the pass side port and the state side port.
//
// The checks run over four pipeline stages on the held PASS_BEGIN packet, so the packet
// leaves four clocks after it arrived. Draws of an invalid pass still go to assembly with
// drop set, because their vertices must be taken from the vertex port.

`include "dm_assert.svh"

module dm_cmd_pass
  import dm_tbr_pkg::*;
#(
    localparam int unsigned PayloadW = PASS_DWORDS * 32
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                       pkt_valid_i,
    output logic                       pkt_ready_o,
    input  cmd_opcode_e                pkt_opcode_i,
    input  logic        [PayloadW-1:0] pkt_payload_i,

    output logic    pa_valid_o,
    input  logic    pa_ready_i,
    output pa_cmd_t pa_o,

    output logic        pass_valid_o,
    input  logic        pass_ready_i,
    output pass_state_t pass_o,

    output logic      state_valid_o,
    input  logic      state_ready_i,
    output be_state_t state_o,

    output logic       cfg_error_valid_o,
    output cfg_error_e cfg_error_o,
    output logic       pass_started_o,
    output logic       busy_o
);

  localparam int unsigned CheckStages = 4;
  localparam int unsigned CheckCountW = $clog2(CheckStages + 1);
  localparam int unsigned BinW = 9;
  localparam int unsigned BinsW = 2 * BinW;
  localparam int unsigned BytesW = 8;
  localparam int unsigned NeedW = 26;
  localparam int unsigned AlignBits = LINE_SHIFT;
  localparam logic [PIX_W-1:0] MaxSide = PIX_W'(MAX_AREA_PX);
  localparam int unsigned MaxBankEntries = BIN_BANK_ENTRIES;

  pass_state_t pass;
  draw_state_t draw_state;
  draw_cmd_t   draw;

  assign pass = pass_state_t'(pkt_payload_i[$bits(pass_state_t)-1:0]);
  assign draw_state = draw_state_t'(pkt_payload_i[$bits(draw_state_t)-1:0]);
  assign draw = draw_cmd_t'(pkt_payload_i[$bits(draw_cmd_t)-1:0]);

  function automatic logic aligned40(input logic [ADDR_W-1:0] value);
    /* verilator lint_off UNUSEDSIGNAL */
    logic [ADDR_W-1:0] address;
    /* verilator lint_on UNUSEDSIGNAL */
    address = value;
    return address[AlignBits-1:0] == '0;
  endfunction

  // Stage 1: ranges, formats, bytes per pixel, bin grid
  logic s1_area_bad;
  logic s1_format_bad;
  logic s1_ring_align_bad;
  logic [BinW-1:0] s1_bins_x;
  logic [BinW-1:0] s1_bins_y;
  logic [BytesW-1:0] s1_bytes;
  logic [BytesW:0] s1_bytes_limit;
  logic s1_msaa4;

  logic format_bad;
  logic [BytesW-1:0] target_bytes;
  logic any_target;
  logic target_gap;

  // Enabled targets must be slots 0 to n-1, because shaded beats and layers count from slot 0
  always_comb begin
    format_bad   = 1'b0;
    target_bytes = '0;
    any_target   = 1'b0;
    target_gap   = 1'b0;
    for (int unsigned t = 0; t < MAX_TARGETS; t++) begin
      if (!pass.target[t].enable) begin
        target_gap = 1'b1;
      end else if (target_gap) begin
        format_bad = 1'b1;
      end
      if (pass.target[t].enable) begin
        any_target   = 1'b1;
        target_bytes = target_bytes + ((pass.target[t].format == FMT_RGBA16F) ? 8'd8 : 8'd4);
        if (!(pass.target[t].format inside {FMT_RGBA8, FMT_RGB10A2, FMT_RGBA16F})
            || (pass.target[t].load_op == load_op_e'(2'd3))
            || !aligned40(
                pass.target[t].base
            ) || (pass.target[t].pitch[AlignBits-1:0] != '0) || (pass.msaa4 && !aligned40(
                pass.target[t].ms_base
            ))) begin
          format_bad = 1'b1;
        end
      end
    end
    if (pass.depth.enable) begin
      if ((pass.depth.load_op == load_op_e'(2'd3))
          || (pass.depth.store_op > DEPTH_STORE_DISCARD)
          || !aligned40(
              pass.depth.base
          ) || (pass.depth.pitch[AlignBits-1:0] != '0) || (pass.msaa4 && !aligned40(
              pass.depth.ms_base
          ))) begin
        format_bad = 1'b1;
      end
    end
    if (!any_target
        || !(pass.tile_size inside {TILE_32X32, TILE_32X16, TILE_16X16})
        || !(pass.tile_order inside {ORDER_ROW_MAJOR, ORDER_SERPENTINE, ORDER_MORTON})) begin
      format_bad = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_area_bad <= (pass.width == '0) || (pass.width > MaxSide)
                || (pass.height == '0) || (pass.height > MaxSide);
    s1_format_bad <= format_bad;
    s1_ring_align_bad <= !aligned40(pass.ring_base) || (pass.ring_size[AlignBits-1:0] != '0);
    s1_bins_x <= BinW'((PIX_W + 1)'(pass.width) + (PIX_W + 1)'(BIN_PX - 1) >> BIN_SHIFT);
    s1_bins_y <= BinW'((PIX_W + 1)'(pass.height) + (PIX_W + 1)'(BIN_PX - 1) >> BIN_SHIFT);
    s1_bytes <= target_bytes;
    s1_msaa4 <= pass.msaa4;
    unique case (pass.tile_size)
      TILE_32X16: s1_bytes_limit <= 9'd128;
      TILE_16X16: s1_bytes_limit <= 9'd256;
      default:    s1_bytes_limit <= 9'd64;
    endcase
  end

  // Stage 2: products
  logic s2_area_bad;
  logic s2_format_bad;
  logic s2_ring_align_bad;
  logic s2_bytes_bad;
  logic [BinsW-1:0] s2_bins;
  logic [BinsW-1:0] s2_bank_entries;
  logic [BinW-1:0] half_x;
  logic [BinW-1:0] half_y;
  logic [BytesW+1:0] pixel_bytes;

  assign half_x = (s1_bins_x + 1'b1) >> 1;
  assign half_y = (s1_bins_y + 1'b1) >> 1;
  assign pixel_bytes = s1_msaa4 ? {s1_bytes, 2'b00} : {2'b00, s1_bytes};

  always_ff @(posedge clk_i) begin
    s2_area_bad <= s1_area_bad;
    s2_format_bad <= s1_format_bad;
    s2_ring_align_bad <= s1_ring_align_bad;
    s2_bytes_bad <= pixel_bytes > (BytesW + 2)'(s1_bytes_limit);
    s2_bins <= BinsW'(s1_bins_x) * BinsW'(s1_bins_y);
    s2_bank_entries <= BinsW'(half_x) * BinsW'(half_y);
  end

  // Stage 3: ring need
  logic s3_area_bad;
  logic s3_format_bad;
  logic s3_ring_align_bad;
  logic s3_bytes_bad;
  logic s3_banks_bad;
  logic [NeedW-1:0] s3_need;
  logic [BinsW-1:0] header_lines;
  logic [NeedW-1:0] header_bytes;
  logic [NeedW-1:0] chunk_bytes;

  assign header_lines = (s2_bins + BinsW'(7)) >> 3;
  assign header_bytes = NeedW'(header_lines) << LINE_SHIFT;
  assign chunk_bytes  = NeedW'(s2_bins) << LINE_SHIFT;

  always_ff @(posedge clk_i) begin
    s3_area_bad <= s2_area_bad;
    s3_format_bad <= s2_format_bad;
    s3_ring_align_bad <= s2_ring_align_bad;
    s3_bytes_bad <= s2_bytes_bad;
    s3_banks_bad <= s2_bank_entries > BinsW'(MaxBankEntries);
    s3_need <= header_bytes + chunk_bytes + NeedW'(LINE_BYTES + 2 * LINE_BYTES);
  end

  // Stage 4: verdict
  cfg_error_e s4_code;

  always_ff @(posedge clk_i) begin
    if (s3_area_bad) begin
      s4_code <= CFG_ERR_AREA;
    end else if (s3_banks_bad) begin
      s4_code <= CFG_ERR_BIN_BANKS;
    end else if (s3_format_bad) begin
      s4_code <= CFG_ERR_FORMAT;
    end else if (s3_bytes_bad) begin
      s4_code <= CFG_ERR_TILE_BYTES;
    end else if (s3_ring_align_bad || (pass.ring_size < RING_OFFSET_W'(s3_need))) begin
      s4_code <= CFG_ERR_RING;
    end else begin
      s4_code <= CFG_ERR_NONE;
    end
  end

  // The stages above follow the held packet, so its verdict is ready after CheckStages clocks
  logic [CheckCountW-1:0] check_count_q;
  logic check_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_count_q <= '0;
    end else if (pkt_valid_i && (pkt_opcode_i == OP_PASS_BEGIN) && !check_done) begin
      check_count_q <= check_count_q + 1'b1;
    end else if (pkt_ready_o) begin
      check_count_q <= '0;
    end
  end

  assign check_done = (check_count_q == CheckCountW'(CheckStages));

  // Token issue
  logic pass_open_q;
  fe_state_t fe_q;
  fe_area_t area_q;
  fe_area_t pass_area;
  logic pass_ok;
  logic need_pa;
  logic need_pass;
  logic need_state;
  logic pa_room;
  logic pass_room;
  logic state_room;
  logic fire;
  pa_cmd_t token;

  assign pass_area.width = pass.width;
  assign pass_area.height = pass.height;
  assign pass_area.tile_size = pass.tile_size;
  assign pass_area.msaa4 = pass.msaa4;
  assign pass_ok = (s4_code == CFG_ERR_NONE);

  always_comb begin
    need_pa = 1'b0;
    need_pass = 1'b0;
    need_state = 1'b0;
    token = '0;
    token.area = area_q;
    token.fe = fe_q;
    unique case (pkt_opcode_i)
      OP_PASS_BEGIN: begin
        need_pa = pass_ok;
        need_pass = pass_ok;
        token.kind = FE_PASS_BEGIN;
        token.area = pass_area;
      end
      OP_DRAW_STATE: begin
        need_pa = pass_open_q;
        need_state = pass_open_q;
        token.kind = FE_STATE;
        token.fe = draw_state.fe;
      end
      OP_DRAW: begin
        need_pa = 1'b1;
        token.kind = FE_TRI;
        token.draw = draw;
        token.drop = !pass_open_q;
      end
      default: begin
        need_pa = pass_open_q;
        token.kind = FE_PASS_END;
      end
    endcase
  end

  assign pkt_ready_o = fire;
  assign fire = pkt_valid_i
             && ((pkt_opcode_i != OP_PASS_BEGIN) || check_done)
             && (!need_pa || pa_room)
             && (!need_pass || pass_room)
             && (!need_state || state_room);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_open_q <= 1'b0;
      fe_q        <= '0;
      area_q      <= '0;
    end else if (fire) begin
      unique case (pkt_opcode_i)
        OP_PASS_BEGIN: begin
          pass_open_q <= pass_ok;
          if (pass_ok) begin
            area_q <= pass_area;
          end
        end
        // Draw state of an invalid pass is dropped with the rest of the pass
        OP_DRAW_STATE: begin
          if (pass_open_q) begin
            fe_q <= draw_state.fe;
          end
        end
        OP_PASS_END: pass_open_q <= 1'b0;
        default: ;
      endcase
    end
  end

  // Events
  logic cfg_error_valid_q;
  cfg_error_e cfg_error_q;
  logic pass_started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_error_valid_q <= 1'b0;
      cfg_error_q       <= CFG_ERR_NONE;
      pass_started_q    <= 1'b0;
    end else begin
      cfg_error_valid_q <= fire && (pkt_opcode_i == OP_PASS_BEGIN) && !pass_ok;
      pass_started_q    <= fire && (pkt_opcode_i == OP_PASS_BEGIN) && pass_ok;
      if (fire && (pkt_opcode_i == OP_PASS_BEGIN) && !pass_ok) begin
        cfg_error_q <= s4_code;
      end
    end
  end

  assign cfg_error_valid_o = cfg_error_valid_q;
  assign cfg_error_o = cfg_error_q;
  assign pass_started_o = pass_started_q;

  // Output queues
  logic [1:0] pa_count;
  logic [1:0] pass_count;
  logic [1:0] state_count;

  dm_fifo #(
      .T    (pa_cmd_t),
      .DEPTH(2)
  ) u_pa_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (fire && need_pa),
      .in_ready_o (pa_room),
      .in_data_i  (token),
      .out_valid_o(pa_valid_o),
      .out_ready_i(pa_ready_i),
      .out_data_o (pa_o),
      .count_o    (pa_count)
  );

  dm_fifo #(
      .T    (pass_state_t),
      .DEPTH(2)
  ) u_pass_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (fire && need_pass),
      .in_ready_o (pass_room),
      .in_data_i  (pass),
      .out_valid_o(pass_valid_o),
      .out_ready_i(pass_ready_i),
      .out_data_o (pass_o),
      .count_o    (pass_count)
  );

  dm_fifo #(
      .T    (be_state_t),
      .DEPTH(2)
  ) u_state_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (fire && need_state),
      .in_ready_o (state_room),
      .in_data_i  (draw_state.be),
      .out_valid_o(state_valid_o),
      .out_ready_i(state_ready_i),
      .out_data_o (state_o),
      .count_o    (state_count)
  );

  assign busy_o = pkt_valid_i || (pa_count != '0) || (pass_count != '0) || (state_count != '0)
               || cfg_error_valid_q || pass_started_q;

  // Checks
  `DM_ASSERT_STABLE_HS(a_pkt_stable, pkt_valid_i, pkt_ready_o, {pkt_opcode_i, pkt_payload_i})
  `DM_ASSERT_STABLE_HS(a_pa_stable, pa_valid_o, pa_ready_i, pa_o)
  `DM_ASSERT_STABLE_HS(a_pass_stable, pass_valid_o, pass_ready_i, pass_o)
  `DM_ASSERT_STABLE_HS(a_state_stable, state_valid_o, state_ready_i, state_o)
  `DM_ASSERT_IMPL(a_pkt_known, pkt_valid_i,
                  pkt_opcode_i inside {OP_PASS_BEGIN, OP_DRAW_STATE, OP_DRAW, OP_PASS_END})
  `DM_COVER(c_drop_draw, fire && (pkt_opcode_i == OP_DRAW) && !pass_open_q)
  `DM_COVER(c_pass_rejected, cfg_error_valid_q)

endmodule
