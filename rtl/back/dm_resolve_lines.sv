// Walks a rectangle of a tile and emits one descriptor per 64-byte surface line of each selected
// attachment: attachment by attachment, then row by row, then left to right. Lines with no pixel
// inside the render area are skipped, and the strobes cover only pixels inside it.

`include "dm_assert.svh"

module dm_resolve_lines
  import dm_tbr_pkg::*;
  import dm_resolve_pkg::*;
(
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
    output logic  busy_o
);

  logic active_q;
  line_kind_e kind_q;
  logic [SLOTS-1:0] slots_q;
  logic [PIX_W-1:0] x_q;
  logic [PIX_W-1:0] y_q;
  logic [PIX_W-1:0] width_q;
  logic [PIX_W-1:0] height_q;
  tile_t tile_q;
  pass_state_t pass_q;

  logic [SLOT_W-1:0] slot_q;
  logic [PIX_W-1:0] row_q;
  logic [PIX_W-1:0] column_q;

  // Current slot's surface
  surface_e surface;
  logic half;
  logic [TARGET_IDX_W-1:0] target;
  logic [TARGET_IDX_W+1:0] layer_base;
  int unsigned pixel_log;
  int unsigned line_pixels;
  logic [PIX_W-1:0] line_x;
  logic [PIX_W-1:0] line_y;
  logic in_area;
  logic slot_done;
  logic last_slot;
  logic [SLOTS-1:0] later_slots;

  assign target = TARGET_IDX_W'(slot_q >> 1);

  always_comb begin
    if (32'(slot_q) == DEPTH_SLOT) begin
      surface = tile_q.msaa4 ? SURF_DEPTH_SAMPLES : SURF_DEPTH;
      half = 1'b0;
    end else begin
      half = (pass_q.target[target].format == FMT_RGBA16F);
      if (slot_q[0]) surface = SURF_RESOLVE;
      else surface = tile_q.msaa4 ? SURF_SAMPLES : SURF_COLOR;
    end
    layer_base = '0;
    for (int unsigned u = 0; u < MAX_TARGETS; u++) begin
      if (u < 32'(target)) begin
        layer_base = layer_base + ((pass_q.target[u].format == FMT_RGBA16F) ? 2 : 1);
      end
    end
    pixel_log = pixel_shift(surface, half);
    line_pixels = LINE_BYTES >> pixel_log;
    line_x = x_q + column_q;
    line_y = y_q + row_q;
    in_area = (line_x < pass_q.width) && (line_y < pass_q.height);
    slot_done = (32'(row_q) + 1 >= 32'(height_q)) && (32'(column_q) + line_pixels >= 32'(width_q));
    later_slots = slots_q & ~((SLOTS'(2) << slot_q) - 1);
    last_slot = (later_slots == '0);
  end

  // Line address and strobes
  line_t line;
  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    logic [ADDR_W-1:0] address;
    logic [ADDR_W-1:0] source;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [ADDR_W-1:0] base;
    logic [ADDR_W-1:0] pitch;
    logic [ADDR_W-1:0] row;
    line = '0;
    line.kind = kind_q;
    line.surface = surface;
    line.target = target;
    line.half = half;
    line.layer_base = layer_base;
    line.buffer = tile_q.buffer;
    line.tile_size = tile_q.tile_size;
    line.tile_x = PIX_W'(32'(tile_q.tx) * tile_width(tile_q.tile_size));
    line.tile_y = PIX_W'(32'(tile_q.ty) * tile_height(tile_q.tile_size));
    line.x = line_x;
    line.y = line_y;
    if (surface == SURF_DEPTH || surface == SURF_DEPTH_SAMPLES) begin
      pitch = ADDR_W'(pass_q.depth.pitch);
      base = (surface == SURF_DEPTH) ? pass_q.depth.base : pass_q.depth.ms_base;
      line.clear = COLOR_W'({pass_q.depth.clear_stencil, pass_q.depth.clear_depth});
    end else begin
      pitch = ADDR_W'(pass_q.target[target].pitch);
      base = (surface == SURF_SAMPLES) ? pass_q.target[target].ms_base : pass_q.target[target].base;
      line.clear = pass_q.target[target].clear_color;
      if (surface == SURF_RESOLVE && half) begin
        for (int unsigned c = 0; c < 4; c++) begin
          if (line.clear[16*c+10+:5] == 5'h1F && line.clear[16*c+:10] != '0) begin
            line.clear[16*c+:16] = 16'h7E00;
          end
        end
      end
    end
    if (surface == SURF_SAMPLES || surface == SURF_DEPTH_SAMPLES) pitch = pitch << 2;
    row = ADDR_W'(line_y) * pitch;
    address = base + row + ADDR_W'(32'(line_x) << pixel_log);
    line.line = address[ADDR_W-1:LINE_SHIFT];
    // The multisample rows of a target are four pitches apart and its pixels four samples wide
    source = pass_q.target[target].ms_base + (row << 2) + ADDR_W'(32'(line_x) << (pixel_log + 2));
    line.source = source[ADDR_W-1:LINE_SHIFT];
    for (int unsigned b = 0; b < LINE_BYTES; b++) begin
      line.strobe[b] = (32'(line_x) + (b >> pixel_log)) < 32'(pass_q.width);
    end
    line.last = slot_done && last_slot;
  end

  // Walk
  logic step;
  logic [SLOT_W-1:0] next_slot;

  always_comb begin
    next_slot = slot_q;
    for (int signed s = SLOTS - 1; s >= 0; s--) begin
      if (later_slots[s]) next_slot = SLOT_W'(s);
    end
  end

  // The address arithmetic is long, so lines leave through a skid buffer, and a walk may start
  // while its predecessor's last lines still wait there
  logic skid_ready;

  dm_skid #(
      .T(line_t)
  ) u_out_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (active_q && in_area),
      .in_ready_o (skid_ready),
      .in_data_i  (line),
      .out_valid_o(line_valid_o),
      .out_ready_i(line_ready_i),
      .out_data_o (line_o)
  );

  assign step = active_q && (!in_area || skid_ready);
  assign busy_o = active_q;

  function automatic logic [SLOT_W-1:0] first_slot(logic [SLOTS-1:0] slots);
    logic [SLOT_W-1:0] first;
    first = '0;
    for (int signed s = SLOTS - 1; s >= 0; s--) begin
      if (slots[s]) first = SLOT_W'(s);
    end
    return first;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      slot_q <= '0;
      row_q <= '0;
      column_q <= '0;
    end else if (start_i) begin
      active_q <= (slots_i != '0);
      slot_q <= first_slot(slots_i);
      row_q <= '0;
      column_q <= '0;
    end else if (step) begin
      if (32'(column_q) + line_pixels < 32'(width_q)) begin
        column_q <= column_q + PIX_W'(line_pixels);
      end else begin
        column_q <= '0;
        if (32'(row_q) + 1 < 32'(height_q)) begin
          row_q <= row_q + 1'b1;
        end else begin
          row_q <= '0;
          if (last_slot) active_q <= 1'b0;
          else slot_q <= next_slot;
        end
      end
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

  // Only the position, sample count and buffer of the tile and the surfaces of the pass matter,
  // and line addresses drop the byte offset
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_fields;
  assign unused_fields = ^{tile_q, pass_q};
  /* verilator lint_on UNUSEDSIGNAL */

  // Checks
  `DM_ASSERT_KNOWN(a_start_known, start_i)
  `DM_ASSERT_NEVER(a_start_while_busy, start_i && active_q)
  `DM_ASSERT_STABLE_HS(a_line_stable, line_valid_o, line_ready_i, line_o)

endmodule
