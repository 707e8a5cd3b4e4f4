// Depth unit testbench: rasterized groups, a tag pool and scoreboard model, a shader with random
// delays and discards, and retired beats, checked against the C++ reference model

module tb_depth;
  import dm_tbr_pkg::*;

  localparam int unsigned GroupsPerPhase = 1500;
  localparam int unsigned Phases = 9;
  localparam int unsigned HizPhase = 6;
  localparam int unsigned RatePhase = 8;
  localparam real MinGroupRate = 0.95;

  import "DPI-C" function void depth_model_write(
    int buffer,
    int bank,
    int addr,
    input bit [TB_WORD_W-1:0] data
  );
  import "DPI-C" function void depth_model_read(
    int buffer,
    int bank,
    int addr,
    output bit [TB_WORD_W-1:0] data
  );
  import "DPI-C" function void depth_model_group(
    int buffer,
    int block,
    int block_x,
    int block_y,
    int msaa4,
    int quad_valid,
    int qx,
    int qy,
    input bit [63:0] coverage,
    int discard,
    int z_ref,
    int dzdx,
    int dzdy,
    int x_ref,
    int y_ref,
    int clamp,
    int front_facing,
    int depth_test,
    int depth_write,
    int depth_func,
    int stencil_enable,
    input int front[7],
    input int back[7],
    output bit [63:0] in_range,
    output bit [63:0] survive
  );

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // DUT ports
  logic grp_valid;
  logic grp_ready;
  group_t grp;
  logic tag_avail;
  logic [TAG_W-1:0] tag_next;
  logic [HOLD_SLOT_W:0] slots_free;
  logic tag_take;
  logic [TARGET_IDX_W:0] tag_take_targets;
  logic tag_free_valid;
  tag_free_t tag_free;
  logic issue_valid;
  group_t issue;
  logic out_valid;
  logic out_ready;
  group_t out;
  logic late_valid;
  logic late_ready;
  retire_t late;
  logic blend_valid;
  logic blend_ready;
  retire_t blend;
  logic [TB_BANKS-1:0] dp_rd_valid;
  tb_rd_req_t [TB_BANKS-1:0] dp_rd;
  logic [TB_BANKS-1:0][TB_WORD_W-1:0] dp_rd_data;
  logic [TB_BANKS-1:0] dp_wr_valid;
  tb_wr_req_t [TB_BANKS-1:0] dp_wr;
  logic busy;

  logic [TB_BANKS-1:0] rs_drd_valid;
  logic [TB_BANKS-1:0] rs_drd_gnt;
  tb_rd_req_t [TB_BANKS-1:0] rs_drd;
  logic [TB_BANKS-1:0][TB_WORD_W-1:0] rs_drd_data;
  logic [TB_BANKS-1:0] rs_dwr_valid;
  logic [TB_BANKS-1:0] rs_dwr_gnt;
  tb_wr_req_t [TB_BANKS-1:0] rs_dwr;
  logic clear_valid;
  logic [SLOT_W-1:0] clear_slot;
  logic [MAX_TARGETS:0] clear_mask;
  tb_clear_t clear;
  logic mark_valid;
  logic [SLOT_W-1:0] mark_slot;
  logic [BLOCKS_PER_TILE_MAX-1:0] mark_blocks;
  logic [TB_BANKS-1:0][TB_WORD_W-1:0] unused_color_data;
  logic [TB_BANKS-1:0][TB_WORD_W-1:0] unused_color_rs_data;
  logic [TB_BANKS-1:0] unused_color_gnt;
  logic [TB_BANKS-1:0] unused_color_wgnt;

  dm_depth dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .grp_valid_i       (grp_valid),
      .grp_ready_o       (grp_ready),
      .grp_i             (grp),
      .tag_avail_i       (tag_avail),
      .tag_i             (tag_next),
      .slots_free_i      (slots_free),
      .tag_take_o        (tag_take),
      .tag_take_targets_o(tag_take_targets),
      .tag_free_valid_o  (tag_free_valid),
      .tag_free_o        (tag_free),
      .issue_valid_o     (issue_valid),
      .issue_o           (issue),
      .out_valid_o       (out_valid),
      .out_ready_i       (out_ready),
      .out_o             (out),
      .late_valid_i      (late_valid),
      .late_ready_o      (late_ready),
      .late_i            (late),
      .blend_valid_o     (blend_valid),
      .blend_ready_i     (blend_ready),
      .blend_o           (blend),
      .tb_rd_valid_o     (dp_rd_valid),
      .tb_rd_o           (dp_rd),
      .tb_rd_data_i      (dp_rd_data),
      .tb_wr_valid_o     (dp_wr_valid),
      .tb_wr_o           (dp_wr),
      .clear_set_valid_i (clear_valid),
      .clear_set_slot_i  (clear_slot),
      .clear_set_layout_i(clear.layout),
      .clear_set_later_i (clear.later_blocks),
      .clear_mark_valid_i (mark_valid),
      .clear_mark_slot_i  (mark_slot),
      .clear_mark_blocks_i(mark_blocks),
      .busy_o            (busy)
  );

  dm_tile_buffer u_buffer (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .dp_rd_valid_i     (dp_rd_valid),
      .dp_rd_i           (dp_rd),
      .dp_rd_data_o      (dp_rd_data),
      .dp_wr_valid_i     (dp_wr_valid),
      .dp_wr_i           (dp_wr),
      .bl_rd_valid_i     ('0),
      .bl_rd_i           ('0),
      .bl_rd_data_o      (unused_color_data),
      .bl_wr_valid_i     ('0),
      .bl_wr_i           ('0),
      .rs_crd_valid_i    ('0),
      .rs_crd_gnt_o      (unused_color_gnt),
      .rs_crd_i          ('0),
      .rs_crd_data_o     (unused_color_rs_data),
      .rs_cwr_valid_i    ('0),
      .rs_cwr_gnt_o      (unused_color_wgnt),
      .rs_cwr_i          ('0),
      .rs_drd_valid_i    (rs_drd_valid),
      .rs_drd_gnt_o      (rs_drd_gnt),
      .rs_drd_i          (rs_drd),
      .rs_drd_data_o     (rs_drd_data),
      .rs_dwr_valid_i    (rs_dwr_valid),
      .rs_dwr_gnt_o      (rs_dwr_gnt),
      .rs_dwr_i          (rs_dwr),
      .clear_set_valid_i (clear_valid),
      .clear_set_slot_i  (clear_slot),
      .clear_set_mask_i  (clear_mask),
      .clear_set_i       (clear)
  );

  // Submitted items, indexed by draw id
  typedef struct {
    group_t group;
    logic [PIXELS_PER_GROUP-1:0] discard;
    logic [63:0] in_range;
    logic [63:0] survive;
    bit occluded;
    bit writes_stencil;
    bit after_drain;
    bit drained_block;
    bit clear_block;
    // Clocks seen at the unit: admission, first beat at the late input, and the end of its late
    // state (first beat at blend, or the drop)
    int admitted_at;
    int beat_in_at;
    int released_at;
    bit dropped;
    bit sure_late;
  } item_t;

  item_t items[int];
  int submit_order[$];
  int raster_queue[$];
  int next_outcome;

  // Tag pool and scoreboard model
  int free_tags[$];
  int slots_used;
  int tag_limit;

  typedef struct {
    int id;
    group_t group;
    int ready_at;
    bit shaded;
  } flight_t;
  flight_t flight[$];
  retire_t beat_queue[$];
  retire_t blend_expected[$];

  // Groups that went late or may have, until no later group can be admitted behind them
  int late_open[$];

  int unsigned errors;
  int unsigned cycle;
  int unsigned early_count;
  int unsigned late_count;
  int unsigned dropped_count;
  int unsigned marker_count;
  int unsigned hiz_rejected;
  int unsigned occluded_count;
  int unsigned occluded_rejected;
  int unsigned drained_block_count;
  int unsigned drained_block_rejected;
  int unsigned stencil_behind_count;
  int unsigned beats_checked;
  int unsigned pending_late_seen;
  int unsigned arrived_late_count;
  int unsigned arrived_plain_count;
  int unsigned behind_arrival_count;
  int unsigned either_way_count;
  int unsigned late_share;
  int unsigned plain_late_share;
  int unsigned next_id;
  int unsigned ready_rate;
  int unsigned gap_rate;
  int unsigned phase_blocks;
  bit phase_msaa4;
  bit rate_phase;
  bit rate_window;
  int unsigned rate_offered;
  int unsigned rate_taken;
  int unsigned rate_both;
  int unsigned rate_beats;

  // A value in [lo, hi) truncated to FP32
  function automatic logic [31:0] random_float(real lo, real hi);
    real value;
    logic [63:0] bits;
    int exponent;
    value = lo + (hi - lo) * ($urandom_range(0, 1000000) / 1000000.0);
    bits = $realtobits(value);
    exponent = int'(bits[62:52]) - 1023 + 127;
    if (bits[62:0] == '0 || exponent < 1) return {bits[63], 31'd0};
    return {bits[63], 8'(exponent), bits[51:29]};
  endfunction

  function automatic logic [31:0] random_slope();
    int unsigned pick;
    pick = $urandom_range(0, 99);
    if (pick < 15) return 32'h0;
    if (pick < 17) return 32'h7FC0_0001;  // NaN
    if (pick < 19) return {1'($urandom), 31'h7F80_0000};  // infinity
    if (pick < 21) return {1'($urandom), 8'($urandom_range(142, 250)), 23'($urandom)};  // huge
    if (pick < 24) return {1'($urandom), 8'($urandom_range(0, 60)), 23'($urandom)};  // tiny
    return random_float(-0.0002, 0.0002);
  endfunction

  function automatic stencil_face_t random_face();
    stencil_face_t f;
    f = '0;
    f.func = compare_e'($urandom_range(0, 7));
    f.fail_op = stencil_op_e'($urandom_range(0, 7));
    f.zfail_op = stencil_op_e'($urandom_range(0, 7));
    f.zpass_op = stencil_op_e'($urandom_range(0, 7));
    f.ref_value = 8'($urandom_range(0, 3) == 0 ? $urandom : $urandom_range(0, 3));
    f.read_mask = ($urandom_range(0, 1) == 0) ? 8'hFF : 8'($urandom);
    f.write_mask = ($urandom_range(0, 1) == 0) ? 8'hFF : 8'($urandom);
    return f;
  endfunction

  function automatic int face_field(stencil_face_t f, int i);
    case (i)
      0: return int'(f.func);
      1: return int'(f.fail_op);
      2: return int'(f.zfail_op);
      3: return int'(f.zpass_op);
      4: return int'(f.ref_value);
      5: return int'(f.read_mask);
      default: return int'(f.write_mask);
    endcase
  endfunction

  // Build a group, run it through the model in submission order, and queue it
  task automatic submit_group(bit marker);
    item_t item;
    group_t g;
    logic [7:0] qx;
    logic [7:0] qy;
    logic [3:0] quad_valid;
    logic [63:0] coverage;
    g = '0;
    for (int i = 0; i < $bits(group_t) / 32; i++) g[32*i+:32] = $urandom;
    g.tag = '0;
    g.slot = SLOT_W'($urandom);
    g.tile_last = marker;
    g.msaa4 = phase_msaa4;
    g.block_in_tile = 4'($urandom_range(0, phase_blocks - 1));
    g.block_x = 9'($urandom_range(0, 40));
    g.block_y = 9'($urandom_range(0, 40));
    g.targets = 3'($urandom_range(1, MAX_TARGETS));
    g.state.draw_id = 16'(next_id);
    g.state.may_discard = ($urandom_range(0, 99) < 25);
    g.state.depth_test = ($urandom_range(0, 9) != 0);
    g.state.depth_write = ($urandom_range(0, 9) < 7);
    g.state.depth_func = compare_e'($urandom_range(0, 7));
    g.state.stencil_enable = ($urandom_range(0, 9) < 4);
    // The block gate sets late only on groups that test depth or stencil, but the unit does not
    // look at the reason, so a few others arrive late too
    g.late = ($urandom_range(0, 99) < ((g.state.depth_test || g.state.stencil_enable)
                                       ? late_share : plain_late_share));
    g.state.stencil_front = random_face();
    g.state.stencil_back = random_face();
    g.front_facing = 1'($urandom);
    g.plane.z_ref = random_float(-0.2, 1.2);
    g.plane.dzdx = random_slope();
    g.plane.dzdy = random_slope();
    if ($urandom_range(0, 49) == 0) g.plane.z_ref = random_slope();
    g.plane.x_ref = 24'(2048 * g.block_x + $urandom_range(0, 4000) - 1000);
    g.plane.y_ref = 24'(2048 * g.block_y + $urandom_range(0, 4000) - 1000);
    // Anchors anywhere on the coordinate range reach the high bits of the offset products
    if ($urandom_range(0, 7) == 0) begin
      g.plane.x_ref = 24'($urandom);
      g.plane.y_ref = 24'($urandom);
    end
    g.plane.clamp = 1'($urandom);
    for (int k = 0; k < QUADS_PER_GROUP; k++) begin
      g.quad[k].valid = !marker && ($urandom_range(0, 3) != 0);
      g.quad[k].qx = {1'($urandom), 1'(k)};
      g.quad[k].qy = {1'($urandom), 1'(k >> 1)};
      g.quad[k].coverage = g.quad[k].valid ? 16'($urandom) : '0;
      if (!g.msaa4) g.quad[k].coverage &= 16'h1111;
      qx[2*k+:2] = g.quad[k].qx;
      qy[2*k+:2] = g.quad[k].qy;
      quad_valid[k] = g.quad[k].valid;
      coverage[16*k+:16] = g.quad[k].coverage;
    end
    if (!marker && quad_valid == '0) begin
      g.quad[0].valid = 1'b1;
      g.quad[0].coverage = g.msaa4 ? 16'hFFFF : 16'h1111;
      quad_valid[0] = 1'b1;
      coverage[15:0] = g.quad[0].coverage;
    end
    item.discard = g.state.may_discard ? 16'($urandom) : '0;
    item.group = g;
    item.occluded = 0;
    item.writes_stencil = 0;
    item.after_drain = 0;
    item.drained_block = 0;
    item.clear_block = 0;
    enqueue(item);
  endtask

  // Run an item through the model in submission order and queue it for the rasterizer port
  task automatic enqueue(item_t item);
    group_t g;
    int front[7];
    int back[7];
    logic [7:0] qx;
    logic [7:0] qy;
    logic [3:0] quad_valid;
    logic [63:0] coverage;
    g = item.group;
    g.state.draw_id = 16'(next_id);
    for (int k = 0; k < QUADS_PER_GROUP; k++) begin
      qx[2*k+:2] = g.quad[k].qx;
      qy[2*k+:2] = g.quad[k].qy;
      quad_valid[k] = g.quad[k].valid;
      coverage[16*k+:16] = g.quad[k].coverage;
    end
    for (int i = 0; i < 7; i++) begin
      front[i] = face_field(g.state.stencil_front, i);
      back[i]  = face_field(g.state.stencil_back, i);
    end
    item.in_range = '0;
    item.survive  = '0;
    item.admitted_at = -1;
    item.beat_in_at = -1;
    item.released_at = -1;
    item.dropped = 0;
    item.sure_late = 0;
    if (!g.tile_last) begin
      depth_model_group(int'(g.slot[0]), int'(g.block_in_tile), int'(g.block_x), int'(g.block_y),
                        int'(g.msaa4), int'(quad_valid), int'(qx), int'(qy), coverage,
                        int'(item.discard), int'(g.plane.z_ref), int'(g.plane.dzdx),
                        int'(g.plane.dzdy), int'(g.plane.x_ref), int'(g.plane.y_ref),
                        int'(g.plane.clamp), int'(g.front_facing), int'(g.state.depth_test),
                        int'(g.state.depth_write), int'(g.state.depth_func),
                        int'(g.state.stencil_enable), front, back, item.in_range, item.survive);
    end
    item.group = g;
    items[next_id] = item;
    submit_order.push_back(next_id);
    raster_queue.push_back(next_id);
    next_id = (next_id + 1) % 65536;
  endtask

  // A tile's last marker on one buffer, sent before the buffer's contents change
  task automatic submit_marker(bit buffer);
    item_t item;
    item.group = '0;
    item.group.tile_last = 1'b1;
    item.group.slot = {2'($urandom), buffer};
    item.group.msaa4 = phase_msaa4;
    item.group.targets = 3'd1;
    item.discard = '0;
    item.occluded = 0;
    item.writes_stencil = 0;
    item.after_drain = 0;
    item.drained_block = 0;
    item.clear_block = 0;
    enqueue(item);
  endtask

  // One group of a hierarchical Z scene: quad row and column `part` of block `block`, a plane
  // of constant depth plus a small slope
  function automatic item_t scene_group(bit buffer, int block, int part, bit full, real z,
                                        compare_e func, bit depth_write);
    item_t  item;
    group_t g;
    g = '0;
    g.slot = {2'b00, buffer};
    g.msaa4 = phase_msaa4;
    g.block_in_tile = 4'(block);
    g.block_x = 9'(block);
    g.block_y = 9'd3;
    g.targets = 3'($urandom_range(1, MAX_TARGETS));
    g.state.depth_test = 1'b1;
    g.state.depth_write = depth_write;
    g.state.depth_func = func;
    g.front_facing = 1'($urandom);
    g.plane.z_ref = random_float(z, z + 0.01);
    g.plane.dzdx = full ? 32'h0 : random_float(-0.00001, 0.00001);
    g.plane.dzdy = full ? 32'h0 : random_float(-0.00001, 0.00001);
    g.plane.x_ref = 24'(2048 * g.block_x + 1024);
    g.plane.y_ref = 24'(2048 * g.block_y + 1024);
    for (int k = 0; k < QUADS_PER_GROUP; k++) begin
      g.quad[k].valid = full || ($urandom_range(0, 3) != 0) || k == 0;
      g.quad[k].qx = {1'(part), 1'(k)};
      g.quad[k].qy = {1'(part >> 1), 1'(k >> 1)};
      g.quad[k].coverage = !g.quad[k].valid ? '0 : (full ? 16'hFFFF : 16'($urandom) | 16'h1);
      if (!g.msaa4) g.quad[k].coverage &= 16'h1111;
    end
    item.group = g;
    item.discard = '0;
    item.occluded = 0;
    item.writes_stencil = 0;
    item.after_drain = 0;
    item.drained_block = 0;
    item.clear_block = 0;
    return item;
  endfunction

  // Occluders fill four blocks with ALWAYS, then groups behind them must be rejected early, and
  // shadow-volume faces behind them must still update stencil
  task automatic submit_hiz_scene();
    bit buffer;
    buffer = 1'($urandom);
    for (int round = 0; round < 6; round++) begin
      bit  far;
      real near_z;
      far = (round % 2 == 1);
      near_z = far ? 0.8 : 0.2;
      for (int block = 0; block < 4; block++) begin
        for (int part = 0; part < 4; part++) begin
          item_t occluder;
          occluder = scene_group(buffer, block, part, 1, near_z, CMP_ALWAYS, 1);
          // The first occluder leaves every other pixel uncovered, so those keep the far
          // values stored before it and groups behind the occluder still pass there
          if (round == 0) begin
            for (int k = 0; k < QUADS_PER_GROUP; k++) occluder.group.quad[k].coverage &= 16'h0F0F;
          end
          enqueue(occluder);
        end
      end
      for (int i = 0; i < 120; i++) begin
        item_t item;
        int block;
        block = i % 4;
        if ($urandom_range(0, 9) < 6) begin
          // Behind the occluder
          item = scene_group(
              buffer,
              block,
              $urandom_range(
                  0, 3
              ),
              0,
              far ? 0.4 : 0.55,
              far ? compare_e'($urandom_range(
                  0, 1
              ) ? CMP_GREATER : CMP_GEQUAL) : compare_e'($urandom_range(
                  0, 1
              ) ? CMP_LESS : CMP_LEQUAL),
              1'($urandom)
          );
          item.occluded = 1;
          if ($urandom_range(0, 2) == 0) begin
            // Stencil that writes only on passing samples leaves the group rejectable
            item.group.state.stencil_enable = 1'b1;
            item.group.state.stencil_front = random_face();
            item.group.state.stencil_back = random_face();
            item.group.state.stencil_front.fail_op = SOP_KEEP;
            item.group.state.stencil_front.zfail_op = SOP_KEEP;
            item.group.state.stencil_back.fail_op = SOP_KEEP;
            item.group.state.stencil_back.zfail_op = SOP_KEEP;
          end
          occluded_count++;
        end else if ($urandom_range(0, 2) != 0) begin
          // Shadow-volume faces behind the occluder: back faces increment, front faces
          // decrement on depth fail
          item = scene_group(
              buffer,
              block,
              $urandom_range(
                  0, 3
              ),
              0,
              far ? 0.4 : 0.55,
              far ? CMP_GREATER : CMP_LESS,
              0
          );
          item.group.state.stencil_enable = 1'b1;
          item.group.state.stencil_front = random_face();
          item.group.state.stencil_back = random_face();
          item.group.state.stencil_back.func = CMP_ALWAYS;
          item.group.state.stencil_back.zfail_op = SOP_INCR_WRAP;
          item.group.state.stencil_back.fail_op = SOP_KEEP;
          item.group.state.stencil_front.func = CMP_ALWAYS;
          item.group.state.stencil_front.zfail_op = SOP_DECR_WRAP;
          item.group.state.stencil_front.fail_op = SOP_KEEP;
          item.group.state.stencil_back.write_mask = 8'hFF;
          item.group.state.stencil_front.write_mask = 8'hFF;
          item.group.front_facing = ($urandom_range(0, 3) == 0);
          item.writes_stencil = 1;
          stencil_behind_count++;
        end else begin
          // In front of the occluder, passing and writing
          item = scene_group(
              buffer,
              block,
              $urandom_range(
                  0, 3
              ),
              0,
              far ? 0.9 : 0.05,
              far ? CMP_GREATER : CMP_LESS,
              1
          );
        end
        item.group.late = ($urandom_range(0, 99) < late_share);
        enqueue(item);
      end
      if (round % 3 == 2) submit_marker(buffer);
    end

    // One block covered whole by occluders in a new tile, then groups behind them. The first
    // occluder waits until the unit has drained, as it would behind the buffer's store in the
    // block, and the block is then marked cleared, which drops its range. The first group behind
    // waits again, so the occluders are in the range.
    begin
      int block;
      block = $urandom_range(0, 3);
      for (int part = 0; part < 4; part++) begin
        item_t occluder;
        occluder = scene_group(buffer, block, part, 1, 0.2, CMP_ALWAYS, 1);
        occluder.after_drain = (part == 0);
        occluder.clear_block = (part == 0);
        enqueue(occluder);
      end
      for (int i = 0; i < 8; i++) begin
        item_t item;
        item = scene_group(buffer, block, i % 4, 0, 0.55,
                           $urandom_range(0, 1) ? CMP_LESS : CMP_LEQUAL, 1'($urandom));
        item.occluded = 1;
        item.after_drain = (i == 0);
        item.drained_block = 1;
        occluded_count++;
        drained_block_count++;
        enqueue(item);
      end
    end
  endtask

  // Early groups with one target each, each at a location that none of the 127 before it used,
  // so the scoreboard model retires a beat every clock while the rasterizer offers a group
  task automatic submit_rate_scene();
    for (int i = 0; i < GroupsPerPhase; i++) begin
      item_t item;
      bit full;
      real z;
      compare_e func;
      full = ($urandom_range(0, 3) != 0);
      z = $urandom_range(1, 8) / 10.0;
      func = ($urandom_range(0, 3) == 0) ? CMP_LEQUAL : CMP_ALWAYS;
      item = scene_group(1'(i / 64), (i / 4) % 16, i % 4, full, z, func, 1'($urandom));
      item.group.block_y = 9'($urandom_range(0, 40));
      item.group.plane.y_ref = 24'(2048 * item.group.block_y + 1024);
      item.group.targets = 3'd1;
      enqueue(item);
    end
  endtask

  function automatic logic [63:0] coverage_of(group_t g);
    logic [63:0] c;
    for (int k = 0; k < QUADS_PER_GROUP; k++) c[16*k+:16] = g.quad[k].coverage;
    return c;
  endfunction

  function automatic bit share_location(group_t a, group_t b);
    if (a.slot[0] != b.slot[0] || a.block_in_tile != b.block_in_tile) return 0;
    for (int k = 0; k < QUADS_PER_GROUP; k++) begin
      if (a.quad[k].valid && b.quad[k].valid && a.quad[k].qx[1] == b.quad[k].qx[1]
          && a.quad[k].qy[1] == b.quad[k].qy[1]) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // Whether a group must go late and whether it may, from the late groups before it at one of
  // its quad locations. A group admitted no later than the clock in which such a group's first
  // beat comes in, or at least two clocks ahead of its drop, must go late behind it. Once the
  // first beat has shown at blend, or the group has dropped, it holds no later group back.
  task automatic late_rule(int id, output bit need_late, output bit allow_late,
                           output bit behind_arrival);
    group_t g;
    int admitted;
    bit own;
    g = items[id].group;
    admitted = items[id].admitted_at;
    own = g.late || g.state.may_discard;
    need_late = own;
    allow_late = own;
    behind_arrival = 0;
    foreach (late_open[i]) begin
      int earlier;
      bit holds;
      earlier = late_open[i];
      if (!share_location(items[earlier].group, g)) continue;
      holds = items[earlier].dropped ? admitted + 2 <= items[earlier].released_at
          : items[earlier].beat_in_at < 0 || admitted <= items[earlier].beat_in_at;
      if (items[earlier].sure_late && holds) begin
        need_late = 1;
        if (!own && items[earlier].group.late) behind_arrival = 1;
      end
      if (items[earlier].released_at < 0 || items[earlier].released_at > admitted) allow_late = 1;
    end
  endtask

  // Groups admitted in order, so a late group released by this admission holds nothing back
  task automatic close_late(int admitted);
    for (int i = late_open.size() - 1; i >= 0; i--) begin
      int released;
      released = items[late_open[i]].released_at;
      if (released >= 0 && released <= admitted) late_open.delete(i);
    end
  endtask

  function automatic string late_reason(group_t g);
    if (g.late) return "it arrived late";
    if (g.state.may_discard) return "its draw may discard";
    return "a late group is pending at its quads";
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors < 20) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  // Handshakes seen at a rising edge
  bit grp_taken;
  bit late_taken;

  task automatic sample_edge();
    grp_taken  = grp_valid && grp_ready;
    late_taken = late_valid && late_ready;
    if (!rst_n) return;

    // Admission rate once retired beats flow, while the rasterizer offers a group every clock
    if (rate_phase && late_taken) rate_window = 1;
    if (rate_window && grp_valid) begin
      rate_offered++;
      if (grp_taken) rate_taken++;
      if (dut.take_grp && dut.take_late) rate_both++;
      if (late_taken) rate_beats++;
    end

    if (grp_valid && grp_ready) begin
      void'(raster_queue.pop_front());
    end

    // Admission and the first beat in and out, for the pending-late rule
    if (dut.take_grp && items.exists(int'(dut.grp.state.draw_id))) begin
      items[int'(dut.grp.state.draw_id)].admitted_at = int'(cycle);
    end
    if (late_taken && late.first && items.exists(int'(late.group.state.draw_id))) begin
      if (items[int'(late.group.state.draw_id)].beat_in_at < 0) begin
        items[int'(late.group.state.draw_id)].beat_in_at = int'(cycle);
      end
    end
    if (blend_valid && blend.first && items.exists(int'(blend.group.state.draw_id))) begin
      if (items[int'(blend.group.state.draw_id)].released_at < 0) begin
        items[int'(blend.group.state.draw_id)].released_at = int'(cycle);
      end
    end

    // Hierarchical Z may only reject a group of which no sample survives the exact test
    if (dut.hiz_reject) begin
      int id;
      id = int'(dut.evaluated.state.draw_id);
      hiz_rejected++;
      if (!items.exists(id)) begin
        fail($sformatf("hierarchical Z rejected unknown group %0d", id));
      end else begin
        if (items[id].survive != '0) begin
          fail($sformatf(
               "hierarchical Z rejected group %0d with survivors %h", id, items[id].survive));
        end
        if (items[id].writes_stencil) begin
          fail($sformatf("hierarchical Z rejected group %0d whose depth fail writes stencil", id));
        end
        if (items[id].group.late) begin
          fail($sformatf("hierarchical Z rejected group %0d, which arrived late", id));
        end
        if (items[id].occluded) occluded_rejected++;
        if (items[id].drained_block) drained_block_rejected++;
      end
    end

    if (tag_take) begin
      if (free_tags.size() == 0) fail("tag taken from an empty pool");
      else void'(free_tags.pop_front());
      slots_used += int'(tag_take_targets);
    end

    if (tag_free_valid || issue_valid) begin
      int id;
      group_t g;
      g = issue_valid ? issue : '0;
      if (next_outcome >= submit_order.size()) begin
        fail("outcome beyond the submitted groups");
      end else begin
        id = submit_order[next_outcome];
        next_outcome++;
        if (!items[id].group.tile_last && items[id].admitted_at < 0) begin
          fail($sformatf("group %0d has an outcome but was never admitted", id));
        end
        if (tag_free_valid) begin
          dropped_count++;
          free_tags.push_back(int'(tag_free.tag));
          slots_used -= int'(tag_free.targets);
          if (items[id].group.tile_last) begin
            fail("marker dropped");
          end else begin
            bit need_late;
            bit allow_late;
            bit behind_arrival;
            late_rule(id, need_late, allow_late, behind_arrival);
            // An early group drops when nothing survives, a late one when nothing is in range
            if (items[id].survive != '0) begin
              fail($sformatf("group %0d dropped with live samples", id));
            end
            if (need_late && items[id].in_range != '0) begin
              fail($sformatf("group %0d dropped with samples in range, so tested early, but %s",
                             id, late_reason(items[id].group)));
            end
            if (items[id].group.late && !items[id].group.state.depth_test
                && !items[id].group.state.stencil_enable) begin
              arrived_plain_count++;
            end
            items[id].dropped = 1;
            items[id].released_at = int'(cycle);
            items[id].sure_late = need_late;
            if (allow_late) late_open.push_back(id);
            close_late(items[id].admitted_at);
          end
        end else if (g.tile_last) begin
          marker_count++;
          if (!items[id].group.tile_last) fail($sformatf("marker out of order at %0d", id));
        end else begin
          if (int'(g.state.draw_id) != id) begin
            fail($sformatf("issued group %0d, expected %0d", g.state.draw_id, id));
          end
          if (coverage_of(g) == '0) fail($sformatf("group %0d issued without coverage", id));
          begin
            bit need_late;
            bit allow_late;
            bit behind_arrival;
            group_t arrived;
            arrived = items[id].group;
            late_rule(id, need_late, allow_late, behind_arrival);
            if (g.late) late_count++;
            else early_count++;
            if (!g.late && need_late) begin
              fail($sformatf("group %0d went early, but %s", id, late_reason(arrived)));
            end
            if (g.late && !allow_late) begin
              fail($sformatf("group %0d went late with no late group pending at its quads", id));
            end
            if (g.late && arrived.late) arrived_late_count++;
            if (g.late && !arrived.late && !g.state.may_discard) pending_late_seen++;
            if (g.late && behind_arrival) behind_arrival_count++;
            if (allow_late && !need_late) either_way_count++;
            if (arrived.late && !arrived.state.depth_test && !arrived.state.stencil_enable) begin
              arrived_plain_count++;
            end
            if (g.late) begin
              items[id].sure_late = 1;
              late_open.push_back(id);
            end
            close_late(items[id].admitted_at);
          end
          if (g.late && coverage_of(g) != items[id].in_range) begin
            fail($sformatf(
                 "late group %0d coverage %h, want %h", id, coverage_of(g), items[id].in_range));
          end
          if (!g.late && coverage_of(g) != items[id].survive) begin
            fail($sformatf(
                 "early group %0d coverage %h, want %h", id, coverage_of(g), items[id].survive));
          end
          begin
            flight_t f;
            f.id = id;
            f.group = g;
            f.ready_at = -1;
            f.shaded = 0;
            flight.push_back(f);
          end
        end
      end
    end

    if (out_valid && out_ready) begin
      bit found;
      found = 0;
      foreach (flight[i]) begin
        if (!found && flight[i].id == int'(out.state.draw_id) && !flight[i].shaded) begin
          flight[i].shaded = 1;
          flight[i].ready_at = cycle + (rate_phase ? 20 : $urandom_range(0, 80));
          found = 1;
          if (out !== flight[i].group) fail("group port differs from the issue report");
        end
      end
      if (!found) fail($sformatf("group %0d out without an issue", out.state.draw_id));
    end

    if (late_valid && late_ready) begin
      retire_t b;
      b = beat_queue.pop_front();
      blend_expected.push_back(b);
      if (b.last) begin
        free_tags.push_back(int'(b.group.tag));
        slots_used -= int'(b.group.targets);
      end
    end

    if (blend_valid && blend_ready) begin
      int id;
      retire_t got;
      retire_t want;
      id = int'(blend.group.state.draw_id);
      beats_checked++;

      // Beats reach blend in retire order with their data; only the coverage of a late group
      // changes on the way
      got = blend;
      if (blend_expected.size() == 0) begin
        fail($sformatf("beat of %0d at blend without a retired beat", id));
      end else begin
        want = blend_expected.pop_front();
        if (want.group.late) begin
          for (int k = 0; k < QUADS_PER_GROUP; k++) got.group.quad[k].coverage = '0;
          for (int k = 0; k < QUADS_PER_GROUP; k++) want.group.quad[k].coverage = '0;
        end
        if (got !== want) begin
          fail($sformatf(
               "beat at blend is group %0d target %0d, expected group %0d target %0d",
               id,
               blend.target,
               want.group.state.draw_id,
               want.target
               ));
        end
      end
      if (blend.group.late) begin
        if (coverage_of(blend.group) != items[id].survive) begin
          fail($sformatf(
               "late beat of %0d coverage %h, want %h",
               id,
               coverage_of(
                   blend.group
               ),
               items[id].survive
               ));
        end
      end else if (coverage_of(blend.group) != items[id].survive) begin
        fail($sformatf(
             "early beat of %0d coverage %h, want %h",
             id,
             coverage_of(
                 blend.group
             ),
             items[id].survive
             ));
      end
    end
  endtask

  // Scoreboard model: a shaded group retires once no older group in flight shares a quad
  task automatic retire_some();
    for (int i = 0; i < flight.size(); i++) begin
      bit blocked;
      if (!flight[i].shaded || flight[i].ready_at > int'(cycle)) continue;
      if (!rate_phase && $urandom_range(0, 3) == 0) continue;
      blocked = 0;
      for (int j = 0; j < i; j++) begin
        if (share_location(flight[j].group, flight[i].group)) blocked = 1;
      end
      if (blocked) continue;
      for (int t = 0; t < int'(flight[i].group.targets); t++) begin
        retire_t b;
        b = '0;
        b.group = flight[i].group;
        b.target = 2'(t);
        b.first = (t == 0);
        b.last = (t == int'(flight[i].group.targets) - 1);
        b.discard = items[flight[i].id].discard;
        for (int p = 0; p < PIXELS_PER_GROUP; p++) b.color[p] = {$urandom, $urandom};
        beat_queue.push_back(b);
      end
      flight.delete(i);
      return;
    end
  endtask

  // A group that waits for every earlier group to have retired and the unit to be idle
  function automatic bit held(int id);
    if (!items[id].after_drain) return 0;
    return next_outcome >= submit_order.size() || submit_order[next_outcome] != id
        || flight.size() != 0 || beat_queue.size() != 0 || blend_expected.size() != 0 || busy;
  endfunction

  // New values driven at a falling edge
  task automatic drive();
    mark_valid = 1'b0;
    if (!grp_valid || grp_taken) begin
      grp_valid = 1'b0;
      if (raster_queue.size() > 0 && !held(raster_queue[0])
          && items[raster_queue[0]].clear_block) begin
        // The block's mark comes a clock ahead of the new tile's first group
        mark_valid = 1'b1;
        mark_slot = items[raster_queue[0]].group.slot;
        mark_blocks = BLOCKS_PER_TILE_MAX'(1) << items[raster_queue[0]].group.block_in_tile;
        items[raster_queue[0]].clear_block = 0;
      end else if (raster_queue.size() > 0 && !held(raster_queue[0])
          && $urandom_range(0, 99) >= gap_rate) begin
        grp_valid = 1'b1;
        grp = items[raster_queue[0]].group;
      end
    end
    if (!late_valid || late_taken) begin
      late_valid = 1'b0;
      if (beat_queue.size() > 0 && $urandom_range(0, 99) >= gap_rate) begin
        late_valid = 1'b1;
        late = beat_queue[0];
      end
    end
    out_ready = ($urandom_range(0, 99) < ready_rate);
    blend_ready = ($urandom_range(0, 99) < ready_rate);
    tag_avail = (free_tags.size() > 0);
    tag_next = (free_tags.size() > 0) ? TAG_W'(free_tags[0]) : '0;
    slots_free = (HOLD_SLOT_W + 1)'(HOLD_SLOTS - slots_used);
  endtask

  task automatic reset_state();
    free_tags.delete();
    for (int t = 0; t < tag_limit; t++) free_tags.push_back(t);
    slots_used = 0;
    flight.delete();
    beat_queue.delete();
    blend_expected.delete();
    raster_queue.delete();
    late_open.delete();
    submit_order.delete();
    items.delete();
    next_outcome = 0;
    grp_valid = 1'b0;
    late_valid = 1'b0;
    mark_valid = 1'b0;
  endtask

  // Depth words get known contents, some fast cleared
  task automatic initialize();
    int cleared_buffer;
    for (int buffer = 0; buffer < NUM_TILE_BUFFERS; buffer++) begin
      for (int addr = 0; addr < 64; addr++) begin
        @(negedge clk);
        for (int bank = 0; bank < TB_BANKS; bank++) begin
          logic [TB_WORD_W-1:0] data;
          for (int l = 0; l < TB_LANES; l++) begin
            data[32*l+:32] = {8'($urandom_range(0, 3)), 24'($urandom_range(0, 24'hFFFFFF))};
          end
          rs_dwr_valid[bank] = 1'b1;
          rs_dwr[bank].buffer = 1'(buffer);
          rs_dwr[bank].addr = 8'(addr);
          rs_dwr[bank].lane_en = '1;
          rs_dwr[bank].data = data;
          depth_model_write(buffer, bank, addr, data);
        end
      end
    end
    @(negedge clk);
    rs_dwr_valid = '0;
    // Each buffer starts a tile, as after a clear or a load. Half the time one of them is fast
    // cleared, and the other keeps the words just written.
    cleared_buffer = ($urandom_range(0, 1) == 0) ? int'($urandom_range(0, 1)) : -1;
    for (int buffer = 0; buffer < NUM_TILE_BUFFERS; buffer++) begin
      clear_valid = 1'b1;
      clear_slot = {2'b00, 1'(buffer)};
      clear_mask = (buffer == cleared_buffer) ? 5'h10 : 5'h00;
      clear = '0;
      clear.depth = 24'($urandom_range(0, 24'hFFFFFF));
      clear.stencil = 8'($urandom_range(0, 2));
      if (buffer == cleared_buffer) begin
        for (int bank = 0; bank < TB_BANKS; bank++) begin
          for (int addr = 0; addr < 64; addr++) begin
            depth_model_write(buffer, bank, addr, {TB_LANES{clear.stencil, clear.depth}});
          end
        end
      end
      @(negedge clk);
    end
    clear_valid = 1'b0;
  endtask

  task automatic check_contents();
    for (int buffer = 0; buffer < NUM_TILE_BUFFERS; buffer++) begin
      for (int addr = 0; addr < 64; addr++) begin
        @(negedge clk);
        for (int bank = 0; bank < TB_BANKS; bank++) begin
          rs_drd_valid[bank]  = 1'b1;
          rs_drd[bank].buffer = 1'(buffer);
          rs_drd[bank].addr   = 8'(addr);
        end
        @(negedge clk);
        rs_drd_valid = '0;
        @(negedge clk);
        for (int bank = 0; bank < TB_BANKS; bank++) begin
          bit [TB_WORD_W-1:0] want;
          depth_model_read(buffer, bank, addr, want);
          if (rs_drd_data[bank] !== want) begin
            fail($sformatf(
                 "depth buffer %0d bank %0d word %0d\n  got  %h\n  want %h",
                 buffer,
                 bank,
                 addr,
                 rs_drd_data[bank],
                 want
                 ));
          end
        end
      end
    end
  endtask

  task automatic run_phase(int phase);
    int limit;
    bit reset_done;
    phase_msaa4 = (phase % 2 == 1);
    phase_blocks = (phase < 2) ? 1 : 4;
    rate_phase = (phase == RatePhase);
    ready_rate = rate_phase ? 100 : (phase == 4) ? 40 : 80;
    gap_rate = (phase == 2 || rate_phase) ? 0 : 30;
    tag_limit = (phase == 4) ? 6 : NUM_TAGS;
    late_share = rate_phase ? 0 : (phase >= HizPhase) ? 10 : 15;
    plain_late_share = (phase < HizPhase) ? 5 : 0;
    reset_state();
    initialize();
    if (rate_phase) begin
      submit_rate_scene();
    end else if (phase >= HizPhase) begin
      phase_blocks = 4;
      submit_hiz_scene();
    end else begin
      for (int i = 0; i < GroupsPerPhase; i++) submit_group($urandom_range(0, 29) == 0);
    end
    // Every tile ends with a marker on its buffer before the buffer is loaded again
    submit_marker(1'b0);
    submit_marker(1'b1);
    limit = cycle + 200000;
    reset_done = 0;
    while ((next_outcome < submit_order.size() || flight.size() > 0 || beat_queue.size() > 0
            || busy) && int'(cycle) < limit) begin
      @(posedge clk);
      sample_edge();
      cycle++;
      retire_some();
      @(negedge clk);
      drive();
      // Reset in mid-traffic, then start over from known contents
      if (phase == 5 && !reset_done && next_outcome > GroupsPerPhase / 2) begin
        rst_n = 1'b0;
        reset_state();
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        initialize();
        for (int i = 0; i < GroupsPerPhase / 2; i++) submit_group($urandom_range(0, 29) == 0);
        submit_marker(1'b0);
        submit_marker(1'b1);
        reset_done = 1;
      end
    end
    if (int'(cycle) >= limit) fail($sformatf("phase %0d did not drain", phase));
    if (blend_expected.size() != 0) begin
      fail($sformatf(
           "phase %0d: %0d retired beats never reached blend", phase, blend_expected.size()));
    end
    if (rate_phase) begin
      real rate;
      rate = (rate_offered == 0) ? 0.0 : real'(rate_taken) / real'(rate_offered);
      $display(
          "depth: rate scene admitted %0d groups in %0d offered clocks (%.3f per clock), %0d beats, %0d clocks admitting a group and a beat",
          rate_taken, rate_offered, rate, rate_beats, rate_both);
      if (rate < MinGroupRate) begin
        fail($sformatf(
             "rate scene admitted %.3f groups per clock, want at least %.2f", rate, MinGroupRate));
      end
      if (rate_both < rate_taken / 2)
        fail("rate scene rarely admitted a group and a beat together");
    end
    repeat (10) @(negedge clk);
    check_contents();
  endtask

  initial begin
    int seed;
    errors = 0;
    cycle = 0;
    early_count = 0;
    late_count = 0;
    dropped_count = 0;
    marker_count = 0;
    hiz_rejected = 0;
    occluded_count = 0;
    occluded_rejected = 0;
    drained_block_count = 0;
    drained_block_rejected = 0;
    stencil_behind_count = 0;
    beats_checked = 0;
    pending_late_seen = 0;
    arrived_late_count = 0;
    arrived_plain_count = 0;
    behind_arrival_count = 0;
    either_way_count = 0;
    late_share = 0;
    plain_late_share = 0;
    rate_phase = 0;
    rate_window = 0;
    rate_offered = 0;
    rate_taken = 0;
    rate_both = 0;
    rate_beats = 0;
    next_id = 0;
    rst_n = 1'b0;
    grp_valid = 1'b0;
    grp = '0;
    late_valid = 1'b0;
    late = '0;
    out_ready = 1'b0;
    blend_ready = 1'b0;
    tag_avail = 1'b0;
    tag_next = '0;
    slots_free = '0;
    rs_drd_valid = '0;
    rs_drd = '0;
    rs_dwr_valid = '0;
    rs_dwr = '0;
    clear_valid = 1'b0;
    clear_slot = '0;
    clear_mask = '0;
    clear = '0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int phase = 0; phase < Phases; phase++) run_phase(phase);
    if (early_count == 0 || late_count == 0 || dropped_count == 0 || marker_count == 0
        || pending_late_seen == 0) begin
      fail("a case was never reached");
    end
    if (arrived_late_count == 0 || behind_arrival_count == 0) begin
      fail("no group arrived late, or none went late behind one that did");
    end
    if (arrived_plain_count == 0) fail("no group without depth or stencil arrived late");
    if (occluded_rejected == 0) fail("hierarchical Z rejected no occluded group");
    if (drained_block_rejected == 0) fail("no group rejected behind a block cleared for its tile");
    $display(
        "depth: hierarchical Z rejected %0d groups, %0d of %0d occluded (%0d of %0d behind a drained block); %0d shadow-volume groups behind depth",
        hiz_rejected, occluded_rejected, occluded_count, drained_block_rejected,
        drained_block_count, stencil_behind_count);
    $display(
        "depth: %0d early, %0d late (%0d arrived late, %0d by pending count, %0d of those behind a group that arrived late), %0d dropped, %0d markers, %0d beats",
        early_count, late_count, arrived_late_count, pending_late_seen, behind_arrival_count,
        dropped_count, marker_count, beats_checked);
    $display(
        "depth: %0d groups without depth or stencil arrived late; %0d issued groups met a late group's test under way and could take either path",
        arrived_plain_count, either_way_count);
    if (errors == 0) $display("tb_depth PASS");
    else $display("tb_depth FAIL (%0d errors)", errors);
    $finish(errors != 0);
  end

  initial begin
    #20000000;
    $display("tb_depth FAIL (watchdog)");
    $finish(1);
  end

endmodule
