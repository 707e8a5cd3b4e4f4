// Triangle assembly from transformed beats: lists, strips and fans with restart.
//
// Both lanes of a beat are stepped through the assembly state in one clock. A strip or fan
// beat can finish two triangles; the second waits in a holding register and the beat after
// it is held back for one clock, so the output never exceeds one triangle per clock.

`include "dm_assert.svh"

module dm_pa_assemble
  import dm_tbr_pkg::*;
  import dm_pa_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic   in_valid_i,
    output logic   in_ready_o,
    input  xbeat_t in_i,

    output logic     out_valid_o,
    input  logic     out_ready_i,
    output asm_tri_t out_o,

    output logic busy_o
);

  typedef struct packed {
    logic [1:0] count;
    logic odd;
    xvertex_t a;
    xvertex_t b;
  } state_t;

  typedef struct packed {
    logic valid;
    xvertex_t [2:0] v;
  } made_t;

  // One vertex through the assembly state
  function automatic void step(input state_t state, input xvertex_t vertex,
                               input topology_e topology, output state_t next, output made_t made);
    next = state;
    made = '0;
    if (vertex.valid) begin
      if (vertex.restart) begin
        next.count = 2'd0;
        next.odd   = 1'b0;
      end else if (topology inside {TOPO_TRI_LIST, TOPO_TRI_STRIP, TOPO_TRI_FAN}) begin
        if (state.count == 2'd0) begin
          next.a     = vertex;
          next.count = 2'd1;
        end else if (state.count == 2'd1) begin
          next.b     = vertex;
          next.count = 2'd2;
        end else begin
          made.valid = 1'b1;
          made.v[2]  = vertex;
          unique case (topology)
            TOPO_TRI_STRIP: begin
              made.v[0] = state.odd ? state.b : state.a;
              made.v[1] = state.odd ? state.a : state.b;
              next.a    = state.b;
              next.b    = vertex;
              next.odd  = !state.odd;
            end
            TOPO_TRI_FAN: begin
              made.v[0] = state.a;
              made.v[1] = state.b;
              next.b    = vertex;
            end
            default: begin
              made.v[0]  = state.a;
              made.v[1]  = state.b;
              next.count = 2'd0;
            end
          endcase
        end
      end
    end
  endfunction

  state_t state_q;
  logic [1:0] count_q;
  logic odd_q;
  xvertex_t a_q;
  xvertex_t b_q;
  state_t state_start;
  state_t state_mid;
  state_t state_end;
  made_t made0;
  made_t made1;

  logic out_valid_q;
  asm_tri_t out_q;
  logic held_valid_q;
  asm_tri_t held_q;
  logic out_free;
  logic take;

  assign out_free = !out_valid_q || out_ready_i;
  assign in_ready_o = out_free && !held_valid_q;
  assign take = in_valid_i && in_ready_o;

  assign state_q.count = count_q;
  assign state_q.odd = odd_q;
  assign state_q.a = a_q;
  assign state_q.b = b_q;

  always_comb begin
    state_start = state_q;
    if (in_i.meta.first) begin
      state_start.count = 2'd0;
      state_start.odd   = 1'b0;
    end
    step(state_start, in_i.lane[0], in_i.meta.topology, state_mid, made0);
    step(state_mid, in_i.lane[1], in_i.meta.topology, state_end, made1);
  end

  // Triangles of this beat
  asm_tri_t first_tri;
  asm_tri_t second_tri;
  asm_tri_t token;

  always_comb begin
    token = '0;
    token.token = 1'b1;
    token.kind = in_i.meta.kind;
    token.area = in_i.meta.area;

    first_tri = '0;
    first_tri.kind = FE_TRI;
    first_tri.area = in_i.meta.area;
    first_tri.cull_mode = in_i.meta.cull_mode;
    first_tri.front_face = in_i.meta.front_face;
    second_tri = first_tri;
    first_tri.v = made0.valid ? made0.v : made1.v;
    second_tri.v = made1.v;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q      <= 2'd0;
      odd_q        <= 1'b0;
      out_valid_q  <= 1'b0;
      held_valid_q <= 1'b0;
    end else begin
      if (take && !in_i.meta.token) begin
        count_q <= state_end.count;
        odd_q   <= state_end.odd;
      end
      if (out_free) begin
        if (held_valid_q) begin
          out_valid_q  <= 1'b1;
          held_valid_q <= 1'b0;
        end else if (take) begin
          out_valid_q  <= in_i.meta.token || made0.valid || made1.valid;
          held_valid_q <= !in_i.meta.token && made0.valid && made1.valid;
        end else begin
          out_valid_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take && !in_i.meta.token) begin
      a_q <= state_end.a;
      b_q <= state_end.b;
    end
    if (out_free) begin
      if (held_valid_q) begin
        out_q <= held_q;
      end else if (take) begin
        out_q <= in_i.meta.token ? token : first_tri;
      end
    end
    if (take && made0.valid && made1.valid) begin
      held_q <= second_tri;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_o = out_q;
  assign busy_o = out_valid_q || held_valid_q;

  // Checks
  `DM_ASSERT_STABLE_HS(a_out_stable, out_valid_o, out_ready_i, out_o)
  `DM_ASSERT_IMPL(a_held_behind_out, held_valid_q, out_valid_q)
  `DM_ASSERT(a_count_range, count_q != 2'd3)
  `DM_ASSERT_IMPL(a_token_no_lanes, in_valid_i && in_i.meta.token,
                  !in_i.lane[0].valid && !in_i.lane[1].valid)
  `DM_COVER(c_two_triangles, take && made0.valid && made1.valid)
  `DM_COVER(c_restart, take && in_i.lane[0].valid && in_i.lane[0].restart)

endmodule
