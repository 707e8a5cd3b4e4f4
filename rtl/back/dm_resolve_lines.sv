// Walks a rectangle of a tile and emits one descriptor per 64-byte surface line of each selected
// attachment, attachment by attachment. Lines with no pixel inside the render area are skipped,
// and the strobes cover only pixels inside it.
//
// Each attachment costs three set-up clocks: one registers its surface, pitch and bases, the next
// multiplies the first row by the pitch and the third adds the product to the base. From then on the
// row address is stepped by the pitch, so the line address is one add. Rows go top to bottom and
// lines left to right, or with ROW_PAIRS each line is followed by the line below it, which lets
// loads fill both rows of a quad at once. A new walk may start in the clock of the last step, so
// walks follow one another with only the set-up clocks between them.

`include "dm_assert.svh"

module dm_resolve_lines
  import dm_tbr_pkg::*;
  import dm_resolve_pkg::*;
#(
    parameter bit ROW_PAIRS = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                    start_i,
    input line_kind_e              kind_i,
    input logic        [SLOTS-1:0] slots_i,
    input logic        [PIX_W-1:0] x_i,
    input logic        [PIX_W-1:0] y_i,
    input logic        [PIX_W-1:0] width_i,
    input logic        [PIX_W-1:0] height_i,
    input tile_t                   tile_i,
    input pass_state_t             pass_i,

    output logic  line_valid_o,
    input  logic  line_ready_i,
    output line_t line_o,
    output logic  emit_o,
    output line_t emit_line_o,
    output logic  last_step_o,
    output logic  busy_o
);

  localparam int unsigned PitchW = 22;
  localparam int unsigned LogW = 3;

  typedef enum logic [2:0] {
    WALK_IDLE,
    WALK_SETUP,
    WALK_ROW,
    WALK_ORIGIN,
    WALK_LINES
  } walk_e;

  walk_e walk_q;
  line_kind_e kind_q;
  logic [SLOTS-1:0] slots_q;
  logic [PIX_W-1:0] x_q;
  logic [PIX_W-1:0] y_q;
  logic [PIX_W-1:0] width_q;
  logic [PIX_W-1:0] height_q;
  tile_t tile_q;
  pass_state_t pass_q;

  logic [ATTACH_W-1:0] slot_q;
  logic [PIX_W-1:0] row_q;
  logic [PIX_W-1:0] column_q;
  logic [PIX_W-1:0] line_x_q;
  logic [PIX_W-1:0] line_y_q;
  logic last_column_q;
  logic last_row_q;
  logic in_area_q;

  // Surface of the slot being set up
  surface_e slot_surface;
  logic slot_half;
  logic [TARGET_IDX_W-1:0] slot_target;
  logic [TARGET_IDX_W+1:0] slot_layer_base;
  logic [PitchW-1:0] slot_pitch;
  logic [ADDR_W-1:0] slot_base;
  logic [COLOR_W-1:0] slot_clear;

  assign slot_target = TARGET_IDX_W'(slot_q >> 1);

  always_comb begin
    slot_clear = pass_q.target[slot_target].clear_color;
    slot_pitch = PitchW'(pass_q.target[slot_target].pitch);
    slot_half  = (pass_q.target[slot_target].format == FMT_RGBA16F);
    if (32'(slot_q) == DEPTH_SLOT) begin
      slot_surface = tile_q.msaa4 ? SURF_DEPTH_SAMPLES : SURF_DEPTH;
      slot_half = 1'b0;
      slot_pitch = PitchW'(pass_q.depth.pitch);
      slot_base = tile_q.msaa4 ? pass_q.depth.ms_base : pass_q.depth.base;
      slot_clear = COLOR_W'({pass_q.depth.clear_stencil, pass_q.depth.clear_depth});
    end else if (slot_q[0]) begin
      slot_surface = SURF_RESOLVE;
      slot_base = pass_q.target[slot_target].base;
    end else begin
      slot_surface = tile_q.msaa4 ? SURF_SAMPLES : SURF_COLOR;
      slot_base = tile_q.msaa4 ? pass_q.target[slot_target].ms_base
                               : pass_q.target[slot_target].base;
    end
    if (slot_surface == SURF_SAMPLES || slot_surface == SURF_DEPTH_SAMPLES) begin
      slot_pitch = slot_pitch << 2;
    end

    // Resolved RGBA16F clear channels that are NaN are stored as the canonical NaN
    if (slot_surface == SURF_RESOLVE && slot_half) begin
      for (int unsigned c = 0; c < 4; c++) begin
        if (slot_clear[16*c+10+:5] == 5'h1F && slot_clear[16*c+:10] != '0) begin
          slot_clear[16*c+:16] = 16'h7E00;
        end
      end
    end

    slot_layer_base = '0;
    for (int unsigned u = 0; u < MAX_TARGETS; u++) begin
      if (u < 32'(slot_target)) begin
        slot_layer_base = slot_layer_base + ((pass_q.target[u].format == FMT_RGBA16F) ? 2 : 1);
      end
    end
  end

  // Registered surface of the current slot
  surface_e surface_q;
  logic half_q;
  logic rgb10_q;
  logic [TARGET_IDX_W-1:0] target_q;
  logic [TARGET_IDX_W+1:0] layer_base_q;
  logic [LogW-1:0] pixel_log_q;
  logic [PIX_W-1:0] line_pixels_q;
  logic [PitchW-1:0] pitch_q;
  logic [ADDR_W-1:0] base_q;
  logic [ADDR_W-1:0] source_base_q;
  logic [COLOR_W-1:0] clear_q;
  logic [ADDR_W-1:0] row_address_q;
  logic [ADDR_W-1:0] source_row_q;
  logic [ADDR_W-1:0] origin_q;

  // The slot select, the multiply and the add to the base take a clock each
  always_ff @(posedge clk_i) begin
    if (walk_q == WALK_ROW) begin
      origin_q <= ADDR_W'(y_q) * ADDR_W'(pitch_q);
    end
    if (walk_q == WALK_SETUP) begin
      surface_q <= slot_surface;
      half_q <= slot_half;
      rgb10_q <= !slot_half && (pass_q.target[slot_target].format == FMT_RGB10A2);
      target_q <= slot_target;
      layer_base_q <= slot_layer_base;
      pixel_log_q <= LogW'(pixel_shift(slot_surface, slot_half));
      line_pixels_q <= PIX_W'(LINE_BYTES >> pixel_shift(slot_surface, slot_half));
      pitch_q <= slot_pitch;
      base_q <= slot_base;
      source_base_q <= pass_q.target[slot_target].ms_base;
      clear_q <= slot_clear;
    end
  end

  // Slots after the current one
  logic slot_done;
  logic last_attach;
  logic [SLOTS-1:0] later_slots;

  assign slot_done = last_row_q && last_column_q;
  assign later_slots = slots_q & ~((SLOTS'(2) << slot_q) - 1);
  assign last_attach = (later_slots == '0);

  // Line descriptor
  line_t line;

  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    logic [ADDR_W-1:0] address;
    logic [ADDR_W-1:0] source;
    /* verilator lint_on UNUSEDSIGNAL */
    line = '0;
    line.kind = kind_q;
    line.surface = surface_q;
    line.target = target_q;
    line.half = half_q;
    line.rgb10 = rgb10_q;
    line.layer_base = layer_base_q;
    line.slot = tile_q.slot;
    line.layout = tile_layout(tile_q);
    line.tile_x = PIX_W'(32'(tile_q.tx) * tile_width(tile_q.tile_size));
    line.tile_y = PIX_W'(32'(tile_q.ty) * tile_height(tile_q.tile_size));
    line.x = line_x_q;
    line.y = line_y_q;
    line.clear = clear_q;
    address = row_address_q + (ADDR_W'(line_x_q) << pixel_log_q);
    line.line = address[ADDR_W-1:LINE_SHIFT];

    // The multisample rows of a target are four pitches apart and its pixels four samples wide
    source = source_row_q + (ADDR_W'(line_x_q) << (pixel_log_q + 2));
    line.source = source[ADDR_W-1:LINE_SHIFT];

    for (int unsigned b = 0; b < LINE_BYTES; b++) begin
      line.strobe[b] = (32'(line_x_q) + (b >> pixel_log_q)) < 32'(pass_q.width);
    end
    line.last = slot_done && last_attach;
  end

  // Lines leave through a skid buffer, and a walk may start while its predecessor's last lines
  // still wait there
  logic walking;
  logic skid_ready;
  logic step;

  assign walking = (walk_q == WALK_LINES);

  dm_skid #(
      .T(line_t)
  ) u_out_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (walking && in_area_q),
      .in_ready_o (skid_ready),
      .in_data_i  (line),
      .out_valid_o(line_valid_o),
      .out_ready_i(line_ready_i),
      .out_data_o (line_o)
  );

  assign step = walking && (!in_area_q || skid_ready);
  assign emit_o = walking && in_area_q && skid_ready;
  assign emit_line_o = line;
  assign last_step_o = step && slot_done && last_attach;
  assign busy_o = (walk_q != WALK_IDLE);

  // Walk. The flags of the next position are registered with it, and so is the row step it
  // takes, so the row address update is one add of registered operands.
  logic [ATTACH_W-1:0] next_attach;
  logic down;
  logic back_up;
  logic [PIX_W-1:0] next_row;
  logic [PIX_W-1:0] next_column;

  always_comb begin
    next_attach = slot_q;
    for (int signed s = SLOTS - 1; s >= 0; s--) begin
      if (later_slots[s]) next_attach = ATTACH_W'(s);
    end
  end

  assign down = ROW_PAIRS && !row_q[0] && !last_row_q;
  assign back_up = ROW_PAIRS && row_q[0];

  always_comb begin
    next_row = row_q;
    next_column = column_q;
    if (down) begin
      next_row = row_q + 1'b1;
    end else if (!last_column_q) begin
      next_column = column_q + line_pixels_q;
      if (back_up) next_row = row_q - 1'b1;
    end else if (!last_row_q) begin
      next_column = '0;
      next_row = row_q + 1'b1;
    end
  end

  // Whether the step from a position goes a row down or up
  function automatic logic [1:0] row_moves(logic row_odd, logic last_row, logic last_column);
    logic plus;
    logic minus;
    plus  = (ROW_PAIRS && !row_odd && !last_row) || (last_column && !last_row);
    minus = ROW_PAIRS && row_odd && !last_column;
    return {plus, minus};
  endfunction

  logic row_move_q;
  logic [1:0] first_moves;
  logic [1:0] next_moves;

  assign first_moves = row_moves(1'b0, 32'(height_q) <= 1, 32'(line_pixels_q) >= 32'(width_q));
  assign next_moves = row_moves(next_row[0], 32'(next_row) + 1 >= 32'(height_q),
                                32'(next_column) + 32'(line_pixels_q) >= 32'(width_q));

  function automatic logic [ATTACH_W-1:0] first_slot(logic [SLOTS-1:0] slots);
    logic [ATTACH_W-1:0] first;
    first = '0;
    for (int signed s = SLOTS - 1; s >= 0; s--) begin
      if (slots[s]) first = ATTACH_W'(s);
    end
    return first;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q <= WALK_IDLE;
      slot_q <= '0;
      row_q <= '0;
      column_q <= '0;
      line_x_q <= '0;
      line_y_q <= '0;
      last_column_q <= 1'b0;
      last_row_q <= 1'b0;
      in_area_q <= 1'b0;
      row_move_q <= 1'b0;
    end else if (start_i) begin
      walk_q <= (slots_i != '0) ? WALK_SETUP : WALK_IDLE;
      slot_q <= first_slot(slots_i);
    end else begin
      unique case (walk_q)
        WALK_SETUP: walk_q <= WALK_ROW;
        WALK_ROW:   walk_q <= WALK_ORIGIN;
        WALK_ORIGIN: begin
          walk_q <= WALK_LINES;
          row_q <= '0;
          column_q <= '0;
          line_x_q <= x_q;
          line_y_q <= y_q;
          last_column_q <= (32'(line_pixels_q) >= 32'(width_q));
          last_row_q <= (32'(height_q) <= 1);
          in_area_q <= (x_q < pass_q.width) && (y_q < pass_q.height);
          row_move_q <= |first_moves;
        end
        WALK_LINES: begin
          if (step) begin
            row_q <= next_row;
            column_q <= next_column;
            line_x_q <= x_q + next_column;
            line_y_q <= y_q + next_row;
            last_column_q <= (32'(next_column) + 32'(line_pixels_q) >= 32'(width_q));
            last_row_q <= (32'(next_row) + 1 >= 32'(height_q));
            in_area_q <= (x_q + next_column < pass_q.width) && (y_q + next_row < pass_q.height);
            row_move_q <= |next_moves;
            if (slot_done) begin
              if (last_attach) begin
                walk_q <= WALK_IDLE;
              end else begin
                slot_q <= next_attach;
                walk_q <= WALK_SETUP;
              end
            end
          end
        end
        default: ;
      endcase
    end
  end

  // Row addresses. The negated pitch is formed while the origin is multiplied out.
  logic [ADDR_W-1:0] pitch_down;
  logic [ADDR_W-1:0] pitch_up_q;
  logic [ADDR_W-1:0] row_delta_q;
  logic [ADDR_W-1:0] source_delta;

  assign pitch_down = ADDR_W'(pitch_q);
  assign source_delta = row_delta_q << 2;

  always_ff @(posedge clk_i) begin
    if (walk_q == WALK_ROW) pitch_up_q <= -pitch_down;
    if (walk_q == WALK_ORIGIN) row_delta_q <= first_moves[1] ? pitch_down : pitch_up_q;
    else if (step) row_delta_q <= next_moves[1] ? pitch_down : pitch_up_q;
  end

  // The step has a prefix add of its own, so the walk state only selects between the sums
  logic [ADDR_W-1:0] row_stepped;

  dm_row_add #(
      .WIDTH  (ADDR_W),
      .ROWS   (2),
      .RESULTS(1)
  ) u_row_step (
      .rows_i({row_address_q, row_delta_q}),
      .sum_o (row_stepped)
  );

  always_ff @(posedge clk_i) begin
    if (walk_q == WALK_ORIGIN) begin
      row_address_q <= base_q + origin_q;
      source_row_q <= source_base_q + (origin_q << 2);
    end else if (step && row_move_q) begin
      row_address_q <= row_stepped;
      source_row_q <= source_row_q + source_delta;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      kind_q <= kind_i;
      slots_q <= slots_i;
      x_q <= x_i;
      y_q <= y_i;
      width_q <= width_i;
      height_q <= height_i;
      tile_q <= tile_i;
      pass_q <= pass_i;
    end
  end

  // Only the position, sample count, layout and slot of the tile and the surfaces of the pass
  // matter, and line addresses drop the byte offset
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_fields;
  assign unused_fields = ^{tile_q, pass_q};
  /* verilator lint_on UNUSEDSIGNAL */

  // Checks
  `DM_ASSERT_KNOWN(a_start_known, start_i)
  `DM_ASSERT_NEVER(a_start_while_busy, start_i && busy_o && !last_step_o)
  `DM_ASSERT_STABLE_HS(a_line_stable, line_valid_o, line_ready_i, line_o)

endmodule
