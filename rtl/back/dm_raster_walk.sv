// Rasterizer primitive setup and block walk.
//
// Each primitive of the current tile gets its edges, its edge values at the centre of the tile's
// first pixel and its pixel box clamped to the tile and the render area, over a four-stage
// pipeline. A screen record's edges are rebuilt from its vertices and evaluated from an edge's
// start vertex. A homogeneous record carries its edges and box, and its edges are evaluated
// from the origin with the constant term added in the last stage. The walker then issues one block of the clamped
// box per clock in row-major order, and a marker for each tile end. A primitive's shared group
// fields are pushed once, with its first block. Blocks leave numbered within the tile slot's
// buffer, and the slot layout that places them is worked out once per input record.

`include "dm_assert.svh"

module dm_raster_walk
  import dm_tbr_pkg::*;
  import dm_raster_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Primitives and tile ends
    input  logic     in_valid_i,
    output logic     in_ready_o,
    input  bk_prim_t in_i,

    // Room for one more block in the coverage pipeline and the block FIFO
    input logic credit_i,

    // Blocks to test
    output logic          blk_valid_o,
    output raster_block_t blk_o,

    // Shared fields of a primitive, pushed with its first block
    output logic         prim_valid_o,
    input  logic         prim_ready_i,
    output raster_prim_t prim_o,

    output logic busy_o
);

  localparam int unsigned BoxW = 16;
  localparam int unsigned LowW = RAS_E_W / 2;

  // Pixel centres are below 2^21 and vertices within 2^23 of zero, so the offset from a vertex
  // to a pixel centre takes 25 bits
  localparam int unsigned OffsetW = COORD_W + 1;

  typedef logic signed [RAS_AB_W-1:0] ab_t;
  typedef logic signed [BoxW-1:0] box_t;
  typedef logic signed [OffsetW-1:0] offset_t;
  typedef logic signed [RAS_E_W-1:0] edge_t;

  typedef struct packed {
    edge_t sum;
    edge_t carry;
  } carry_save_t;

  // Tile geometry shared by the setup stages
  typedef struct packed {
    logic marker;
    raster_tile_t tile;
    logic [PIX_W-1:0] width;
    logic [PIX_W-1:0] height;
    logic [PIX_W-1:0] origin_x;
    logic [PIX_W-1:0] origin_y;
    logic wide;
    logic tall;
  } geom_t;

  logic adv;

  // ---------------------------------------------------------------------------------------
  // Stage 1: decode, edge coefficients, vertex extents
  // ---------------------------------------------------------------------------------------

  // The state line, the tie bits and the reserved bits of the records are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  screen_record_t rec;
  homog_record_t hrec;
  /* verilator lint_on UNUSEDSIGNAL */
  logic in_prim;
  logic in_homog;
  logic in_marker;

  assign rec = screen_record_t'(in_i.record[$bits(screen_record_t)-1:0]);
  assign hrec = homog_record_t'(in_i.record);
  assign in_homog = (in_i.rec_kind == REC_HOMOGENEOUS);
  assign in_prim = (in_i.kind == BK_PRIM) && !in_i.read_error;
  assign in_marker = (in_i.kind == BK_TILE_END);
  assign in_ready_o = adv;

  logic s1_valid_q;
  geom_t s1_geom_q;
  raster_prim_t s1_prim_q;
  ab_t s1_a_q[3];
  ab_t s1_b_q[3];
  logic signed [COORD_W-1:0] s1_x_q[3];
  logic signed [COORD_W-1:0] s1_y_q[3];
  logic signed [COORD_W-1:0] s1_min_x_q;
  logic signed [COORD_W-1:0] s1_max_x_q;
  logic signed [COORD_W-1:0] s1_min_y_q;
  logic signed [COORD_W-1:0] s1_max_y_q;
  logic s1_homog_q;
  bbox_t s1_box_q;
  logic signed [EDGE_C_W-1:0] s1_c_q[3];

  // Elements of a packed array are unsigned, so coordinates are sign-extended by hand
  function automatic ab_t widen_coord(logic [COORD_W-1:0] value);
    return {{(RAS_AB_W - COORD_W) {value[COORD_W-1]}}, value};
  endfunction

  geom_t in_geom;
  raster_prim_t in_prim_fields;
  ab_t in_a[3];
  ab_t in_b[3];
  logic signed [COORD_W-1:0] min_x;
  logic signed [COORD_W-1:0] max_x;
  logic signed [COORD_W-1:0] min_y;
  logic signed [COORD_W-1:0] max_y;

  always_comb begin
    in_geom.marker = in_marker;
    in_geom.tile.slot = in_i.tile.slot;
    in_geom.tile.layout = slot_layout(
        in_i.tile.tile_size, in_i.tile.msaa4, in_i.tile.targets, in_i.tile.formats
    );
    in_geom.tile.msaa4 = in_i.tile.msaa4;
    in_geom.tile.targets = in_i.tile.targets;
    in_geom.tile.formats = in_i.tile.formats;
    in_geom.width = in_i.tile.width;
    in_geom.height = in_i.tile.height;
    in_geom.wide = (in_i.tile.tile_size != TILE_16X16);
    in_geom.tall = (in_i.tile.tile_size == TILE_32X32);
    in_geom.origin_x = in_geom.wide ? PIX_W'({in_i.tile.tx, 5'd0}) : PIX_W'({in_i.tile.tx, 4'd0});
    in_geom.origin_y = in_geom.tall ? PIX_W'({in_i.tile.ty, 5'd0}) : PIX_W'({in_i.tile.ty, 4'd0});

    // Opposite edges come out with swapped operands when the determinant is negative
    for (int i = 0; i < 3; i++) begin
      int j;
      int k;
      j = (i + 1) % 3;
      k = (i + 2) % 3;
      in_a[i] = rec.det_positive ? widen_coord(rec.vy[j]) - widen_coord(rec.vy[k]) :
          widen_coord(rec.vy[k]) - widen_coord(rec.vy[j]);
      in_b[i] = rec.det_positive ? widen_coord(rec.vx[k]) - widen_coord(rec.vx[j]) :
          widen_coord(rec.vx[j]) - widen_coord(rec.vx[k]);
      if (in_homog) begin
        in_a[i] = hrec.edges[i].a;
        in_b[i] = hrec.edges[i].b;
      end
    end

    // Elements of a packed array are unsigned, so each is read back as signed
    min_x = $signed(rec.vx[0]);
    max_x = $signed(rec.vx[0]);
    min_y = $signed(rec.vy[0]);
    max_y = $signed(rec.vy[0]);
    for (int i = 1; i < 3; i++) begin
      if ($signed(rec.vx[i]) < min_x) min_x = $signed(rec.vx[i]);
      if ($signed(rec.vx[i]) > max_x) max_x = $signed(rec.vx[i]);
      if ($signed(rec.vy[i]) < min_y) min_y = $signed(rec.vy[i]);
      if ($signed(rec.vy[i]) > max_y) max_y = $signed(rec.vy[i]);
    end

    in_prim_fields.plane.z_ref  = rec.z_ref;
    in_prim_fields.plane.dzdx   = rec.dzdx;
    in_prim_fields.plane.dzdy   = rec.dzdy;
    in_prim_fields.plane.x_ref  = rec.vx[0];
    in_prim_fields.plane.y_ref  = rec.vy[0];
    in_prim_fields.plane.clamp  = rec.clamp;
    in_prim_fields.bary_scale   = rec.bary_scale;
    in_prim_fields.index        = rec.index;
    in_prim_fields.front_facing = rec.front_facing;
    in_prim_fields.state        = in_i.state;
    for (int i = 0; i < 3; i++) begin
      in_prim_fields.edge_a[i] = EDGE_AB_W'(in_a[i]);
      in_prim_fields.edge_b[i] = EDGE_AB_W'(in_b[i]);
    end
    if (in_homog) begin
      in_prim_fields.plane        = hrec.plane;
      in_prim_fields.bary_scale   = hrec.bary_scale;
      in_prim_fields.index        = hrec.index;
      in_prim_fields.front_facing = hrec.front_facing;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else if (adv) begin
      s1_valid_q <= in_valid_i && (in_prim || in_marker);
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv) begin
      s1_geom_q  <= in_geom;
      s1_prim_q  <= in_prim_fields;
      s1_min_x_q <= min_x;
      s1_max_x_q <= max_x;
      s1_min_y_q <= min_y;
      s1_max_y_q <= max_y;
      s1_homog_q <= in_homog;
      s1_box_q   <= hrec.bbox;
      for (int i = 0; i < 3; i++) begin
        s1_a_q[i] <= in_a[i];
        s1_b_q[i] <= in_b[i];
        // A homogeneous edge is evaluated from the origin
        s1_x_q[i] <= in_homog ? '0 : rec.vx[i];
        s1_y_q[i] <= in_homog ? '0 : rec.vy[i];
        s1_c_q[i] <= in_homog ? hrec.edges[i].c : '0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 2: tie bits, offsets from each edge's start vertex, pixel box
  // ---------------------------------------------------------------------------------------

  logic s2_valid_q;
  geom_t s2_geom_q;
  raster_prim_t s2_prim_q;
  ab_t s2_a_q[3];
  ab_t s2_b_q[3];
  logic [2:0] s2_tie_q;
  offset_t s2_dx_q[3];
  offset_t s2_dy_q[3];
  box_t s2_px_lo_q;
  box_t s2_px_hi_q;
  box_t s2_py_lo_q;
  box_t s2_py_hi_q;
  logic signed [EDGE_C_W-1:0] s2_c_q[3];

  logic signed [COORD_W-1:0] margin;
  logic signed [COORD_W-1:0] centre_x;
  logic signed [COORD_W-1:0] centre_y;
  logic signed [COORD_W-1:0] lo_x;
  logic signed [COORD_W-1:0] hi_x;
  logic signed [COORD_W-1:0] lo_y;
  logic signed [COORD_W-1:0] hi_y;

  assign margin   = s1_geom_q.tile.msaa4 ? COORD_W'(96) : COORD_W'(0);
  assign centre_x = COORD_W'({s1_geom_q.origin_x, 8'd128});
  assign centre_y = COORD_W'({s1_geom_q.origin_y, 8'd128});
  assign lo_x     = s1_min_x_q + COORD_W'(127) - margin;
  assign hi_x     = s1_max_x_q - COORD_W'(128) + margin;
  assign lo_y     = s1_min_y_q + COORD_W'(127) - margin;
  assign hi_y     = s1_max_y_q - COORD_W'(128) + margin;

  function automatic offset_t widen_offset(logic [COORD_W-1:0] value);
    return {{(OffsetW - COORD_W) {value[COORD_W-1]}}, value};
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else if (adv) begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv) begin
      s2_geom_q <= s1_geom_q;
      s2_prim_q <= s1_prim_q;
      if (s1_homog_q) begin
        s2_px_lo_q <= box_t'(s1_box_q.x0);
        s2_px_hi_q <= box_t'(s1_box_q.x1);
        s2_py_lo_q <= box_t'(s1_box_q.y0);
        s2_py_hi_q <= box_t'(s1_box_q.y1);
      end else begin
        s2_px_lo_q <= box_t'(lo_x >>> 8);
        s2_px_hi_q <= box_t'(hi_x >>> 8);
        s2_py_lo_q <= box_t'(lo_y >>> 8);
        s2_py_hi_q <= box_t'(hi_y >>> 8);
      end
      for (int i = 0; i < 3; i++) begin
        s2_a_q[i]   <= s1_a_q[i];
        s2_b_q[i]   <= s1_b_q[i];
        s2_tie_q[i] <= (s1_a_q[i] > 0) || ((s1_a_q[i] == 0) && (s1_b_q[i] > 0));
        s2_dx_q[i]  <= widen_offset(centre_x) - widen_offset(s1_x_q[(i+1)%3]);
        s2_dy_q[i]  <= widen_offset(centre_y) - widen_offset(s1_y_q[(i+1)%3]);
        s2_c_q[i]   <= s1_c_q[i];
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 3: offset products as carry-save pairs, box clamp
  // ---------------------------------------------------------------------------------------

  logic s3_valid_q;
  geom_t s3_geom_q;
  raster_prim_t s3_prim_q;
  ab_t s3_a_q[3];
  ab_t s3_b_q[3];
  logic [2:0] s3_tie_q;
  carry_save_t s3_ax_q[3];
  carry_save_t s3_by_q[3];
  box_t s3_x0_q;
  box_t s3_x1_q;
  box_t s3_y0_q;
  box_t s3_y1_q;
  logic signed [EDGE_C_W-1:0] s3_c_q[3];

  box_t tile_x0;
  box_t tile_y0;
  box_t tile_x1;
  box_t tile_y1;
  box_t area_x1;
  box_t area_y1;

  assign tile_x0 = box_t'(s2_geom_q.origin_x);
  assign tile_y0 = box_t'(s2_geom_q.origin_y);
  assign tile_x1 = tile_x0 + (s2_geom_q.wide ? box_t'(31) : box_t'(15));
  assign tile_y1 = tile_y0 + (s2_geom_q.tall ? box_t'(31) : box_t'(15));
  assign area_x1 = box_t'(s2_geom_q.width) - box_t'(1);
  assign area_y1 = box_t'(s2_geom_q.height) - box_t'(1);

  function automatic box_t box_max(box_t x, box_t y);
    return (x > y) ? x : y;
  endfunction

  function automatic box_t box_min(box_t x, box_t y);
    return (x < y) ? x : y;
  endfunction

  function automatic carry_save_t compress(edge_t x, edge_t y, edge_t z);
    carry_save_t result;
    result.sum   = x ^ y ^ z;
    result.carry = ((x & y) | (x & z) | (y & z)) <<< 1;
    return result;
  endfunction

  // Offset product as a carry-save pair. We build it by hand because the multiplier that
  // synthesis makes ends in a carry chain over the whole product, which missed the clock. There
  // is one row per offset bit, the sign bit's row enters inverted with a one at bit 0, and each
  // compression takes the next three rows of the list and appends its two, which gives a tree
  // seven adders deep.
  localparam int unsigned Rows = OffsetW + 1;
  localparam int unsigned ListLength = 3 * Rows - 4;

  function automatic carry_save_t offset_product(ab_t coefficient, offset_t offset);
    edge_t wide;
    edge_t rows[ListLength];
    carry_save_t step;
    wide = {{(RAS_E_W - RAS_AB_W) {coefficient[RAS_AB_W-1]}}, coefficient};

    for (int unsigned j = 0; j < OffsetW - 1; j++) begin
      rows[j] = offset[j] ? wide <<< j : '0;
    end
    rows[OffsetW-1] = offset[OffsetW-1] ? ~(wide <<< (OffsetW - 1)) : '0;
    rows[OffsetW]   = RAS_E_W'(offset[OffsetW-1]);

    for (int unsigned k = 0; k < Rows - 2; k++) begin
      step = compress(rows[3*k], rows[3*k+1], rows[3*k+2]);
      rows[Rows+2*k]   = step.sum;
      rows[Rows+2*k+1] = step.carry;
    end
    step.sum   = rows[ListLength-2];
    step.carry = rows[ListLength-1];
    return step;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else if (adv) begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv) begin
      s3_geom_q <= s2_geom_q;
      s3_prim_q <= s2_prim_q;
      s3_tie_q  <= s2_tie_q;
      s3_x0_q   <= box_max(s2_px_lo_q, tile_x0);
      s3_x1_q   <= box_min(box_min(s2_px_hi_q, tile_x1), area_x1);
      s3_y0_q   <= box_max(s2_py_lo_q, tile_y0);
      s3_y1_q   <= box_min(box_min(s2_py_hi_q, tile_y1), area_y1);
      for (int i = 0; i < 3; i++) begin
        s3_a_q[i]     <= s2_a_q[i];
        s3_b_q[i]     <= s2_b_q[i];
        s3_c_q[i]     <= s2_c_q[i];
        s3_ax_q[i]    <= offset_product(s2_a_q[i], s2_dx_q[i]);
        s3_by_q[i]    <= offset_product(s2_b_q[i], s2_dy_q[i]);
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 4: edge values in carry-save form, block range
  // ---------------------------------------------------------------------------------------

  logic s4_valid_q;
  geom_t s4_geom_q;
  raster_prim_t s4_prim_q;
  ab_t s4_a_q[3];
  ab_t s4_b_q[3];
  logic [2:0] s4_tie_q;
  logic [LowW-1:0] s4_low_q[3];
  logic s4_carry_q[3];
  logic [RAS_E_W-LowW-1:0] s4_sum_q[3];
  logic [RAS_E_W-LowW-1:0] s4_cry_q[3];
  logic [1:0] s4_u0_q;
  logic [1:0] s4_u1_q;
  logic [1:0] s4_v0_q;
  logic [1:0] s4_v1_q;
  logic s4_empty_q;

  // Explicit sign extension, which some simulators get wrong through a cast of an array element
  function automatic edge_t widen_c(logic signed [EDGE_C_W-1:0] value);
    return {{(RAS_E_W - EDGE_C_W) {value[EDGE_C_W-1]}}, value};
  endfunction

  // The two products and the constant of an edge value go to one carry-save pair, and only its
  // low half is resolved here. A carry chain over the whole edge width does not fit one clock,
  // so the walker adds the high half.
  typedef struct packed {
    logic [RAS_E_W-LowW-1:0] sum;
    logic [RAS_E_W-LowW-1:0] cry;
    logic carry;
    logic [LowW-1:0] low;
  } split_t;

  function automatic split_t edge_terms(carry_save_t ax, carry_save_t by,
                                        logic signed [EDGE_C_W-1:0] c);
    carry_save_t first;
    carry_save_t second;
    carry_save_t last;
    logic [LowW:0] low;
    split_t split;
    first = compress(ax.sum, ax.carry, by.sum);
    second = compress(first.sum, first.carry, by.carry);
    last = compress(second.sum, second.carry, widen_c(c));
    low = (LowW + 1)'(last.sum[LowW-1:0]) + (LowW + 1)'(last.carry[LowW-1:0]);
    split.sum = last.sum[RAS_E_W-1:LowW];
    split.cry = last.carry[RAS_E_W-1:LowW];
    split.carry = low[LowW];
    split.low = low[LowW-1:0];
    return split;
  endfunction

  // Blocks of the tile from the box, which lies inside the tile when it is not empty. Tile
  // origins are multiples of 16 pixels, so the low pixel bits never borrow.
  function automatic logic [1:0] block_of(logic [1:0] pixel, logic [1:0] origin);
    return pixel - origin;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
    end else if (adv) begin
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv) begin
      s4_geom_q  <= s3_geom_q;
      s4_prim_q  <= s3_prim_q;
      s4_tie_q   <= s3_tie_q;
      s4_u0_q    <= block_of(s3_x0_q[4:3], s3_geom_q.origin_x[4:3]);
      s4_u1_q    <= block_of(s3_x1_q[4:3], s3_geom_q.origin_x[4:3]);
      s4_v0_q    <= block_of(s3_y0_q[4:3], s3_geom_q.origin_y[4:3]);
      s4_v1_q    <= block_of(s3_y1_q[4:3], s3_geom_q.origin_y[4:3]);
      s4_empty_q <= (s3_x0_q > s3_x1_q) || (s3_y0_q > s3_y1_q);
      for (int i = 0; i < 3; i++) begin
        s4_a_q[i]  <= s3_a_q[i];
        s4_b_q[i]  <= s3_b_q[i];
        {s4_sum_q[i], s4_cry_q[i], s4_carry_q[i], s4_low_q[i]} <= edge_terms(
            s3_ax_q[i], s3_by_q[i], s3_c_q[i]
        );
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Walker: edge values at the tile, then one block per clock
  // ---------------------------------------------------------------------------------------

  logic walk_valid_q;
  // The walker needs the tile height no more
  /* verilator lint_off UNUSEDSIGNAL */
  geom_t walk_geom_q;
  /* verilator lint_on UNUSEDSIGNAL */
  raster_prim_t walk_prim_q;
  ab_t walk_a_q[3];
  ab_t walk_b_q[3];
  logic [2:0] walk_tie_q;
  edge_t walk_edge_q[3];
  logic [1:0] walk_u0_q;
  logic [1:0] walk_u1_q;
  logic [1:0] walk_v1_q;
  logic [1:0] u_q;
  logic [1:0] v_q;
  logic walk_first_q;

  logic walk_last;
  logic emit;
  logic s4_keep;

  assign walk_last = walk_geom_q.marker || ((u_q == walk_u1_q) && (v_q == walk_v1_q));
  assign emit = walk_valid_q && credit_i && (walk_geom_q.marker || !walk_first_q || prim_ready_i);
  assign adv = !walk_valid_q || (emit && walk_last);
  assign s4_keep = s4_valid_q && (s4_geom_q.marker || !s4_empty_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_valid_q <= 1'b0;
      walk_first_q <= 1'b0;
      u_q          <= '0;
      v_q          <= '0;
    end else if (adv) begin
      walk_valid_q <= s4_keep;
      walk_first_q <= 1'b1;
      u_q          <= s4_u0_q;
      v_q          <= s4_v0_q;
    end else if (emit) begin
      walk_first_q <= 1'b0;
      if (u_q == walk_u1_q) begin
        u_q <= walk_u0_q;
        v_q <= v_q + 1'b1;
      end else begin
        u_q <= u_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv) begin
      walk_geom_q <= s4_geom_q;
      walk_prim_q <= s4_prim_q;
      walk_tie_q  <= s4_tie_q;
      walk_u0_q   <= s4_u0_q;
      walk_u1_q   <= s4_u1_q;
      walk_v1_q   <= s4_v1_q;
      for (int i = 0; i < 3; i++) begin
        walk_a_q[i]    <= s4_a_q[i];
        walk_b_q[i]    <= s4_b_q[i];
        walk_edge_q[i] <= {
          s4_sum_q[i] + s4_cry_q[i] + (RAS_E_W - LowW)'(s4_carry_q[i]), s4_low_q[i]
        };
      end
    end
  end

  // Block token
  always_comb begin
    blk_o.marker = walk_geom_q.marker;
    blk_o.last = walk_last;
    blk_o.tile = walk_geom_q.tile;
    blk_o.block_x = BLOCK_COORD_W'(walk_geom_q.origin_x >> 3) + BLOCK_COORD_W'(u_q);
    blk_o.block_y = BLOCK_COORD_W'(walk_geom_q.origin_y >> 3) + BLOCK_COORD_W'(v_q);
    blk_o.block_in_tile = slot_block(
        walk_geom_q.tile.layout,
        walk_geom_q.tile.slot,
        walk_geom_q.wide ? {v_q, u_q} : {2'b00, v_q[0], u_q[0]}
    );
    blk_o.u = u_q;
    blk_o.v = v_q;
    blk_o.width = walk_geom_q.width;
    blk_o.height = walk_geom_q.height;
    blk_o.tie = walk_tie_q;
    for (int i = 0; i < 3; i++) begin
      blk_o.edge_tile[i] = walk_edge_q[i];
      blk_o.a[i] = walk_a_q[i];
      blk_o.b[i] = walk_b_q[i];
    end
    if (walk_geom_q.marker) begin
      blk_o.block_x = '0;
      blk_o.block_y = '0;
      blk_o.block_in_tile = '0;
    end
  end

  assign blk_valid_o  = emit;
  assign prim_valid_o = emit && walk_first_q && !walk_geom_q.marker;
  assign prim_o       = walk_prim_q;
  assign busy_o       = walk_valid_q || s1_valid_q || s2_valid_q || s3_valid_q || s4_valid_q;

  // Checks
  `DM_ASSERT_NEVER(a_begin_here, in_valid_i && (in_i.kind == BK_TILE_BEGIN))
  `DM_ASSERT_IMPL(a_prim_room, prim_valid_o, prim_ready_i)
  `DM_ASSERT_STABLE_HS(a_in_stable, in_valid_i, in_ready_o, in_i)
  `DM_ASSERT_KNOWN(a_ctrl_known, {in_valid_i, credit_i, prim_ready_i})

  // Block range of a primitive inside its tile
  logic s4_range;

  assign s4_range = s4_keep && !s4_geom_q.marker;

  `DM_ASSERT_IMPL(a_range_order, s4_range, (s4_u0_q <= s4_u1_q) && (s4_v0_q <= s4_v1_q))
  `DM_ASSERT_IMPL(a_range_narrow, s4_range && !s4_geom_q.wide, s4_u1_q <= 2'd1)
  `DM_ASSERT_IMPL(a_range_short, s4_range && !s4_geom_q.tall, s4_v1_q <= 2'd1)

  // Walk position
  `DM_ASSERT_IMPL(a_walk_column, walk_valid_q && !walk_geom_q.marker,
                  (u_q >= walk_u0_q) && (u_q <= walk_u1_q))
  `DM_ASSERT_IMPL(a_walk_row, walk_valid_q && !walk_geom_q.marker, v_q <= walk_v1_q)
  `DM_ASSERT_IMPL(a_block_room, blk_valid_o, credit_i)

  // Slot inside its layout
  `DM_ASSERT_IMPL(a_slot_range, blk_valid_o,
                  walk_geom_q.tile.slot <= last_slot(walk_geom_q.tile.layout))
  `DM_ASSERT_IMPL(a_slot_block, blk_valid_o && !walk_geom_q.marker,
                  slot_blocks(walk_geom_q.tile.layout, walk_geom_q.tile.slot)[blk_o.block_in_tile])

endmodule
