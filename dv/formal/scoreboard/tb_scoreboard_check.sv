// Scoreboard properties in simulation at the package sizes, under random legal traffic

module tb_scoreboard_check;
  import dm_tbr_pkg::*;

  localparam int unsigned Cycles = 40000;
  localparam int unsigned DrainCycles = 20000;

  typedef logic [TAG_W-1:0] tag_t;

  logic clk;
  logic rst_n;

  logic tag_avail;
  tag_t tag;
  logic [HOLD_SLOT_W:0] slots_free;
  logic tag_take;
  logic [TARGET_IDX_W:0] tag_take_targets;
  logic tag_free_valid;
  tag_free_t tag_free;
  logic issue_valid;
  group_t issue;
  logic ret_valid;
  logic ret_ready;
  shaded_t ret;
  logic retire_valid;
  logic retire_ready;
  retire_t retire;
  logic commit_valid;
  block_commit_t commit;
  logic [NUM_TILE_BUFFERS-1:0][BLOCKS_PER_TILE_MAX-1:0] block_busy;
  logic [NUM_TILE_SLOTS-1:0] slot_gen;
  logic [NUM_TILE_SLOTS-1:0] tile_issued;
  logic [NUM_TILE_SLOTS-1:0] tile_issued_clear;
  logic tag_error_valid;
  tag_t tag_error;
  logic group_issued;
  logic busy;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  dm_scoreboard u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .tag_avail_o        (tag_avail),
      .tag_o              (tag),
      .slots_free_o       (slots_free),
      .tag_take_i         (tag_take),
      .tag_take_targets_i (tag_take_targets),
      .tag_free_valid_i   (tag_free_valid),
      .tag_free_i         (tag_free),
      .issue_valid_i      (issue_valid),
      .issue_i            (issue),
      .ret_valid_i        (ret_valid),
      .ret_ready_o        (ret_ready),
      .ret_i              (ret),
      .retire_valid_o     (retire_valid),
      .retire_ready_i     (retire_ready),
      .retire_o           (retire),
      .commit_valid_i     (commit_valid),
      .commit_i           (commit),
      .block_busy_o       (block_busy),
      .block_ready_i      ('1),
      .slot_gen_i         (slot_gen),
      .tile_issued_o      (tile_issued),
      .tile_issued_clear_i(tile_issued_clear),
      .tag_error_valid_o  (tag_error_valid),
      .tag_error_o        (tag_error),
      .group_issued_o     (group_issued),
      .busy_o             (busy)
  );

  // As in the proof harness, block reports are high and each slot's generation is that of the next
  // group issued in it, so no group is held
  logic marker_q;
  logic [SLOT_W-1:0] marker_slot_q;
  logic [NUM_TILE_SLOTS-1:0] issue_gen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marker_q    <= 1'b0;
      issue_gen_q <= '0;
    end else begin
      marker_q <= issue_valid && issue.tile_last;
      if (issue_valid) begin
        marker_slot_q <= issue.slot;
      end
      if (marker_q) begin
        issue_gen_q[marker_slot_q] <= !issue_gen_q[marker_slot_q];
      end
    end
  end

  always_comb begin
    slot_gen = issue_gen_q;
    if (marker_q) begin
      slot_gen[marker_slot_q] = !issue_gen_q[marker_slot_q];
    end
  end

  fv_scoreboard_check u_check (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .tag_avail_o       (tag_avail),
      .tag_o             (tag),
      .slots_free_o      (slots_free),
      .tag_take_i        (tag_take),
      .tag_take_targets_i(tag_take_targets),
      .tag_free_valid_i  (tag_free_valid),
      .tag_free_i        (tag_free),
      .issue_valid_i     (issue_valid),
      .issue_i           (issue),
      .ret_valid_i       (ret_valid),
      .ret_ready_o       (ret_ready),
      .ret_i             (ret),
      .retire_valid_o    (retire_valid),
      .retire_ready_i    (retire_ready),
      .retire_o          (retire),
      .tag_error_valid_o (tag_error_valid),
      .tag_error_o       (tag_error)
  );

  // Order tables and free lists under the same traffic
  fv_scoreboard_order_check u_order_check (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .issue_valid_i     (u_dut.u_order.issue_valid_i),
      .issue_tag_i       (u_dut.u_order.issue_tag_i),
      .issue_buffer_i    (u_dut.u_order.issue_buffer_i),
      .issue_block_i     (u_dut.u_order.issue_block_i),
      .issue_quad_valid_i(u_dut.u_order.issue_quad_valid_i),
      .issue_qx_i        (u_dut.u_order.issue_qx_i),
      .issue_qy_i        (u_dut.u_order.issue_qy_i),
      .release_valid_i   (u_dut.u_order.release_valid_i),
      .release_tag_i     (u_dut.u_order.release_tag_i),
      .waiting_o         (u_dut.u_order.waiting_o)
  );

  fv_freelist_check #(
      .N(NUM_TAGS)
  ) u_tag_list_check (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .push0_i     (u_dut.u_tag_list.push0_i),
      .push0_data_i(u_dut.u_tag_list.push0_data_i),
      .push1_i     (u_dut.u_tag_list.push1_i),
      .push1_data_i(u_dut.u_tag_list.push1_data_i),
      .pop_i       (u_dut.u_tag_list.pop_i),
      .avail_o     (u_dut.u_tag_list.avail_o),
      .head_o      (u_dut.u_tag_list.head_o)
  );

  fv_freelist_check #(
      .N(HOLD_SLOTS)
  ) u_slot_list_check (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .push0_i     (u_dut.u_slot_list.push0_i),
      .push0_data_i(u_dut.u_slot_list.push0_data_i),
      .push1_i     (u_dut.u_slot_list.push1_i),
      .push1_data_i(u_dut.u_slot_list.push1_data_i),
      .pop_i       (u_dut.u_slot_list.pop_i),
      .avail_o     (u_dut.u_slot_list.avail_o),
      .head_o      (u_dut.u_slot_list.head_o)
  );

  // Driver view of every tag
  typedef enum logic [1:0] {
    TAG_FREE,
    TAG_TAKEN,
    TAG_ISSUED
  } tag_state_e;

  tag_state_e state[NUM_TAGS];
  logic [TARGET_IDX_W:0] targets[NUM_TAGS];
  logic [MAX_TARGETS-1:0] sent[NUM_TAGS];
  int unsigned ready_at[NUM_TAGS];
  block_commit_t commits[$];
  int unsigned markers[NUM_TILE_SLOTS];
  int unsigned cycle;

  // Traffic mix, changed every few thousand cycles
  int unsigned take_percent;
  int unsigned return_percent;
  int unsigned retire_percent;
  int unsigned hot_blocks;
  int unsigned most_targets;
  logic stopping;

  // Results
  int unsigned retired;
  int unsigned errors_expected;
  int unsigned errors_seen;
  int unsigned most_taken;
  int unsigned slots_empty;

  function automatic logic chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic logic [MAX_TARGETS-1:0] target_mask(logic [TARGET_IDX_W:0] count);
    logic [MAX_TARGETS-1:0] mask;
    for (int unsigned i = 0; i < MAX_TARGETS; i++) begin
      mask[i] = (TARGET_IDX_W + 1)'(i) < count;
    end
    return mask;
  endfunction

  function automatic group_t random_group(tag_t group_tag, logic [TARGET_IDX_W:0] group_targets);
    group_t group;
    logic [$bits(group_t)-1:0] bits;
    for (int unsigned i = 0; i < $bits(group_t); i += 32) begin
      bits[i+:32] = $urandom;
    end
    group = group_t'(bits);
    group.tile_last = 1'b0;
    group.tag = group_tag;
    group.targets = group_targets;
    group.slot = SLOT_W'($urandom);
    group.block_in_tile = BLOCK_IN_TILE_W'($urandom % hot_blocks);
    for (int unsigned q = 0; q < QUADS_PER_GROUP; q++) begin
      group.quad[q].valid = chance(60);
      group.quad[q].qx = {1'($urandom), 1'(q)};
      group.quad[q].qy = {1'($urandom), 1'(q >> 1)};
    end
    return group;
  endfunction

  function automatic shaded_t random_beat(tag_t beat_tag, logic [TARGET_IDX_W-1:0] target);
    shaded_t beat;
    logic [$bits(shaded_t)-1:0] bits;
    for (int unsigned i = 0; i < $bits(shaded_t); i += 32) begin
      bits[i+:32] = $urandom;
    end
    beat = shaded_t'(bits);
    beat.tag = beat_tag;
    beat.target = target;
    return beat;
  endfunction

  // Retired groups leave the driver's view at their last beat
  task automatic observe();
    if (retire_valid && retire_ready && retire.last) begin
      state[retire.group.tag] = TAG_FREE;
      commits.push_back('{buffer: retire.group.slot[0], block_in_tile: retire.group.block_in_tile});
      retired++;
    end
    if (tag_error_valid) begin
      errors_seen++;
    end
  endtask

  // Inputs change just after each clock edge
  task automatic drive();
    int unsigned taken;
    int unsigned pick;
    int unsigned candidates[$];
    logic [MAX_TARGETS-1:0] returned;

    tag_take = 1'b0;
    tag_free_valid = 1'b0;
    issue_valid = 1'b0;
    ret_valid = 1'b0;
    commit_valid = 1'b0;
    tile_issued_clear = '0;

    taken = 0;
    foreach (state[t]) begin
      if (state[t] != TAG_FREE) taken++;
    end
    if (taken > most_taken) most_taken = taken;
    if (slots_free == '0) slots_empty++;

    // Take a tag with its holding slots
    if (!stopping && tag_avail && (slots_free != '0) && chance(take_percent)) begin
      logic [TARGET_IDX_W:0] wanted;
      wanted = (TARGET_IDX_W + 1)'(1 + $urandom % most_targets);
      if ((HOLD_SLOT_W + 1)'(wanted) > slots_free) begin
        wanted = (TARGET_IDX_W + 1)'(slots_free);
      end
      tag_take = 1'b1;
      tag_take_targets = wanted;
      state[tag] = TAG_TAKEN;
      targets[tag] = wanted;
      ready_at[tag] = cycle + 1 + $urandom % 8;
    end

    // Issue one taken tag, or give one back
    candidates.delete();
    foreach (state[t]) begin
      if (state[t] == TAG_TAKEN && ready_at[t] <= cycle && !(tag_take && tag == tag_t'(t))) begin
        candidates.push_back(t);
      end
    end
    if (candidates.size() != 0) begin
      pick = candidates[$urandom%candidates.size()];
      if (chance(8)) begin
        tag_free_valid = 1'b1;
        tag_free = '{tag: tag_t'(pick), targets: targets[pick]};
        state[pick] = TAG_FREE;
      end else begin
        issue_valid = 1'b1;
        issue = random_group(tag_t'(pick), targets[pick]);
        state[pick] = TAG_ISSUED;
        sent[pick] = '0;
        ready_at[pick] = cycle + 1;
      end
    end else if (chance(3)) begin
      group_t marker;
      marker = random_group('0, 1);
      marker.tile_last = 1'b1;
      // A slot never counts more than two markers
      if (markers[marker.slot] < 2) begin
        issue_valid = 1'b1;
        issue = marker;
        markers[marker.slot]++;
      end
    end

    // Return one beat, in any order, now and then a stray or repeated one
    if (ret_ready && chance(return_percent)) begin
      candidates.delete();
      foreach (state[t]) begin
        if (state[t] == TAG_ISSUED && ready_at[t] <= cycle &&
            sent[t] != target_mask(targets[t])) begin
          candidates.push_back(t);
        end
      end
      if (chance(2)) begin
        pick = $urandom % NUM_TAGS;
        ret_valid = 1'b1;
        ret = random_beat(tag_t'(pick), TARGET_IDX_W'($urandom));
        if (state[pick] != TAG_ISSUED || ready_at[pick] > cycle ||
            (TARGET_IDX_W + 1)'(ret.target) >= targets[pick] || sent[pick][ret.target]) begin
          errors_expected++;
        end else begin
          sent[pick][ret.target] = 1'b1;
        end
      end else if (candidates.size() != 0) begin
        pick = candidates[$urandom%candidates.size()];
        returned = sent[pick];
        for (int unsigned target = 0; target < MAX_TARGETS; target++) begin
          if (!returned[target] && (TARGET_IDX_W + 1)'(target) < targets[pick]) begin
            ret_valid = 1'b1;
            ret = random_beat(tag_t'(pick), TARGET_IDX_W'(target));
            if (chance(50)) break;
          end
        end
        sent[pick][ret.target] = 1'b1;
      end
    end

    // Blend commits of retired groups, and tile flags
    if (commits.size() != 0 && chance(50)) begin
      commit_valid = 1'b1;
      commit = commits.pop_front();
    end
    if (chance(5)) begin
      tile_issued_clear = NUM_TILE_SLOTS'($urandom) & tile_issued;
      foreach (markers[s]) begin
        if (tile_issued_clear[s]) markers[s]--;
      end
    end

    retire_ready = chance(retire_percent);
  endtask

  function automatic void new_mix();
    take_percent   = 20 + $urandom % 81;
    return_percent = 20 + $urandom % 81;
    retire_percent = 30 + $urandom % 71;
    hot_blocks     = chance(50) ? 1 : 1 + $urandom % BLOCKS_PER_TILE_MAX;
    most_targets   = chance(50) ? 1 : MAX_TARGETS;
  endfunction

  initial begin
    rst_n = 1'b0;
    tag_take = 1'b0;
    tag_take_targets = '0;
    tag_free_valid = 1'b0;
    tag_free = '0;
    issue_valid = 1'b0;
    issue = '0;
    ret_valid = 1'b0;
    ret = '0;
    retire_ready = 1'b0;
    commit_valid = 1'b0;
    commit = '0;
    tile_issued_clear = '0;
    stopping = 1'b0;
    retired = 0;
    errors_expected = 0;
    errors_seen = 0;
    most_taken = 0;
    slots_empty = 0;
    foreach (markers[s]) begin
      markers[s] = 0;
    end
    foreach (state[t]) begin
      state[t] = TAG_FREE;
      targets[t] = '0;
      sent[t] = '0;
      ready_at[t] = 0;
    end
    new_mix();
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    for (cycle = 0; cycle < Cycles + DrainCycles; cycle++) begin
      @(posedge clk);
      observe();
      #1;
      if (cycle % 4000 == 0) new_mix();
      // Starve the shader now and then so that every tag and slot gets taken
      if (cycle % 4000 == 2000) return_percent = 0;
      if (cycle % 4000 == 2600) return_percent = 50;
      if (cycle == Cycles) begin
        stopping = 1'b1;
        return_percent = 100;
        retire_percent = 100;
      end
      drive();
    end

    // Everything drained and given back. A stray beat of the last cycles is reported after them.
    @(posedge clk);
    observe();
    #1;
    tag_take = 1'b0;
    issue_valid = 1'b0;
    ret_valid = 1'b0;
    repeat (8) begin
      @(posedge clk);
      observe();
    end
    $display("retired %0d groups, most tags taken %0d, slots exhausted in %0d cycles, %0d tag errors",
             retired, most_taken, slots_empty, errors_seen);
    if (slots_free != (HOLD_SLOT_W + 1)'(HOLD_SLOTS) || busy) begin
      $display("FAIL: not drained (%0d slots free, busy %0d)", slots_free, busy);
    end else if (errors_seen != errors_expected) begin
      $display("FAIL: %0d tag errors reported, %0d expected", errors_seen, errors_expected);
    end else if (retired < 1000 || most_taken != NUM_TAGS || slots_empty == 0 ||
                 errors_seen == 0) begin
      $display("FAIL: traffic did not reach every case");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
