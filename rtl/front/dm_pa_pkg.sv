// Types shared by the primitive assembly stages.
package dm_pa_pkg;

  import dm_tbr_pkg::*;

  localparam int unsigned LANES = VTX_PER_BEAT;
  localparam int unsigned CLIP_PLANES = 6;

  // Vertex lane entering the transform
  typedef struct packed {
    logic valid;
    logic restart;
    logic [FP32_W-1:0] x;
    logic [FP32_W-1:0] y;
    logic [FP32_W-1:0] z;
    logic [FP32_W-1:0] w;
    logic [VTX_INDEX_W-1:0] index;
  } lane_t;

  // Beat information that travels with the vertices; a token beat carries no vertex
  typedef struct packed {
    logic token;
    fe_kind_e kind;
    fe_area_t area;
    logic first;
    topology_e topology;
    cull_mode_e cull_mode;
    front_face_e front_face;
  } beat_meta_t;

  typedef struct packed {
    logic [FP32_W-1:0] x_scale;
    logic [FP32_W-1:0] x_offset;
    logic [FP32_W-1:0] y_scale;
    logic [FP32_W-1:0] y_offset;
  } viewport_t;

  // Transformed and classified vertex, with its homogeneous triple as [0] X, [1] Y, [2] W
  typedef struct packed {
    logic valid;
    logic restart;
    logic nonfinite;
    logic snapped;
    logic w_positive;
    logic homog_finite;
    logic [2:0][HCOORD_W-1:0] triple;
    logic [HSCALE_W-1:0] scale_exp;
    logic [CLIP_PLANES-1:0] outside;
    logic signed [COORD_W-1:0] x;
    logic signed [COORD_W-1:0] y;
    logic [FP32_W-1:0] z;
    logic [FP32_W-1:0] w;
    logic [VTX_INDEX_W-1:0] index;
  } xvertex_t;

  typedef struct packed {
    beat_meta_t meta;
    xvertex_t [LANES-1:0] lane;
  } xbeat_t;

  // Assembled triangle or forwarded token
  typedef struct packed {
    logic token;
    fe_kind_e kind;
    fe_area_t area;
    cull_mode_e cull_mode;
    front_face_e front_face;
    xvertex_t [2:0] v;
  } asm_tri_t;

endpackage
