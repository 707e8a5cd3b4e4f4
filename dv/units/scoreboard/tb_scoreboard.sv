// Scoreboard testbench: random depth, shader, blend and resolve models around dm_scoreboard

module tb_scoreboard;
  import dm_tbr_pkg::*;

  localparam int unsigned Watchdog = 400000;
  // One group per clock, less an allowance for the random return order
  localparam real IssueRateMin = 0.95;
  // Clocks within which a complete group that is first at its locations must retire, at any
  // retire rate of the phases below
  localparam int unsigned RetireBound = 5000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1 clk = !clk;

  // DUT ports
  logic tag_avail;
  logic [TAG_W-1:0] tag_next;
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
  logic [NUM_TILE_BUFFERS-1:0][BLOCKS_PER_TILE_MAX-1:0] block_ready;
  logic [NUM_TILE_BUFFERS-1:0][BLOCKS_PER_TILE_MAX-1:0] ready_registered;
  logic [NUM_TILE_SLOTS-1:0] slot_gen;
  logic [NUM_TILE_SLOTS-1:0] gen_registered;
  logic [NUM_TILE_SLOTS-1:0] tile_issued;
  logic [NUM_TILE_SLOTS-1:0] tile_issued_clear;
  logic tag_error_valid;
  logic [TAG_W-1:0] tag_error;
  logic group_issued;
  logic busy;

  dm_scoreboard u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .tag_avail_o        (tag_avail),
      .tag_o              (tag_next),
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
      .block_ready_i      (block_ready),
      .slot_gen_i         (slot_gen),
      .tile_issued_o      (tile_issued),
      .tile_issued_clear_i(tile_issued_clear),
      .tag_error_valid_o  (tag_error_valid),
      .tag_error_o        (tag_error),
      .group_issued_o     (group_issued),
      .busy_o             (busy)
  );

  // ---------------------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------------------

  int errors = 0;
  longint cycle = 0;

  bit m_inflight[NUM_TAGS];
  bit m_taken[NUM_TAGS];
  group_t m_group[NUM_TAGS];
  int unsigned m_id[NUM_TAGS];
  bit m_returning[NUM_TAGS];
  bit m_returned[NUM_TAGS];
  logic [PIXELS_PER_GROUP*COLOR_W-1:0] m_color[NUM_TAGS][MAX_TARGETS];
  logic [PIXELS_PER_GROUP-1:0] m_discard[NUM_TAGS];
  int unsigned m_slots_free;
  int unsigned next_id;
  int unsigned loc_order[int][$];
  int m_block_count[NUM_TILE_BUFFERS][BLOCKS_PER_TILE_MAX];
  int m_retire_tag;
  int m_retire_target;
  int unsigned retired_groups;
  int unsigned issued_groups;
  int unsigned error_reports;
  int unsigned expected_errors[$];
  longint expected_error_cycle[$];

  // Held groups
  bit m_held[NUM_TAGS];
  bit m_released[NUM_TAGS];
  longint m_eligible_since[NUM_TAGS];
  bit m_gen[NUM_TAGS];
  bit m_counted[NUM_TAGS];
  bit m_held_by_gen[NUM_TAGS];
  int m_tile[NUM_TAGS];
  int id_tile[int unsigned];
  int unsigned held_groups;
  int unsigned held_retired;
  int unsigned held_dropped;
  int unsigned held_behind_old;
  int unsigned held_at_handover;
  int unsigned issued_at_rise;
  int unsigned rises_with_held;
  int unsigned handovers;
  int unsigned handovers_at_rise;
  logic [NUM_TILE_BUFFERS-1:0][BLOCKS_PER_TILE_MAX-1:0] ready_before;

  // Generations. A group's generation is the parity of the markers of its slot issued before
  // it, and slot_gen is that of the slot's last loaded tile. A slot is owned while the two agree.
  logic [NUM_TILE_SLOTS-1:0] m_issue_gen;
  int m_markers_out[NUM_TILE_SLOTS];
  longint pulse_due[NUM_TILE_SLOTS];
  bit gen_follow = 1'b1;
  int unsigned pulses;
  int unsigned held_by_gen;
  int unsigned held_by_gen_retired;
  int unsigned left_out_while_ready;
  int unsigned two_markers;
  int unsigned ahead_tiles;
  int retire_bound = RetireBound;

  // Tile stream: tiles take the layout's slots in turn, and the resolve model hands a slot to
  // its next tile once the tile's marker is issued and every block of it is ready
  bit tile_mode;
  slot_layout_t tile_layout;
  int tile_slots;
  int tile_count;
  int tile_next;
  int tile_groups_max = 12;
  int directed_tile_groups[$];
  int directed_block = -1;
  bit ras_active;
  int ras_slot;
  int ras_left;
  logic [BLOCKS_PER_TILE_MAX-1:0] ras_blocks;
  int ras_tile;
  int ahead_rate = 75;
  bit tile_may_start_ahead;
  int owner_tile[NUM_TILE_SLOTS];
  bit owner_gen[NUM_TILE_SLOTS];
  bit owner_marker[NUM_TILE_SLOTS];
  bit ahead_marker[NUM_TILE_SLOTS];
  longint owner_start[NUM_TILE_SLOTS];
  bit store_pending[NUM_TILE_BUFFERS][BLOCKS_PER_TILE_MAX];
  int store_slot[NUM_TILE_BUFFERS][BLOCKS_PER_TILE_MAX];
  longint store_done[NUM_TILE_BUFFERS][BLOCKS_PER_TILE_MAX];

  // Stimulus controls
  int issue_rate = 60;
  int return_rate = 50;
  int retire_rate = 70;
  int free_rate = 5;
  int marker_rate = 3;
  int bogus_rate = 2;
  int block_range = 2;
  bit hold_returns = 1'b0;
  bit depth_enable = 1'b1;
  int forced_targets = 0;
  bit force_same_loc = 1'b0;
  int directed_return[$];
  bit resolve_enable = 1'b1;
  slot_layout_t resolve_layout;

  function automatic int loc_key(logic buffer, logic [3:0] block, logic [1:0] qx, logic [1:0] qy);
    return {buffer, block, qy, qx};
  endfunction

  function automatic logic [PIXELS_PER_GROUP*COLOR_W-1:0] random_color();
    logic [PIXELS_PER_GROUP*COLOR_W-1:0] c;
    for (int i = 0; i < PIXELS_PER_GROUP * COLOR_W; i += 32) c[i+:32] = $urandom;
    return c;
  endfunction

  function automatic group_t random_group(logic [TAG_W-1:0] tag, int targets);
    logic [$bits(group_t)-1:0] bits;
    group_t g;
    for (int i = 0; i < $bits(group_t); i += 32) bits[i+:32] = $urandom;
    g = group_t'(bits);
    g.tile_last = 1'b0;
    g.targets = (TARGET_IDX_W + 1)'(targets);
    g.tag = tag;
    g.slot = SLOT_W'($urandom);
    g.block_in_tile = 4'($urandom_range(0, block_range - 1));
    do begin
      for (int q = 0; q < QUADS_PER_GROUP; q++) begin
        g.quad[q].valid = 1'($urandom);
        g.quad[q].qx = {1'($urandom), 1'(q)};
        g.quad[q].qy = {1'($urandom), 1'(q >> 1)};
        if (!g.quad[q].valid) begin
          g.quad[q].qx = '0;
          g.quad[q].qy = '0;
          g.quad[q].coverage = '0;
        end
      end
    end while (g.quad == '0 ||
               !(|{g.quad[0].valid, g.quad[1].valid, g.quad[2].valid, g.quad[3].valid}));
    if (force_same_loc) begin
      g.slot = '0;
      g.block_in_tile = '0;
      g.quad[0].valid = 1'b1;
      g.quad[0].qx = '0;
      g.quad[0].qy = '0;
    end
    return g;
  endfunction

  // A random slot whose groups would not be held for their generation, or -1
  function automatic int owned_slot();
    int candidates[$];
    for (int s = 0; s < NUM_TILE_SLOTS; s++) begin
      if (slot_gen[s] == m_issue_gen[s]) candidates.push_back(s);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(0, candidates.size() - 1)];
  endfunction

  function automatic int pick_block(logic [BLOCKS_PER_TILE_MAX-1:0] blocks);
    int candidates[$];
    for (int k = 0; k < BLOCKS_PER_TILE_MAX; k++) if (blocks[k]) candidates.push_back(k);
    return candidates[$urandom_range(0, candidates.size() - 1)];
  endfunction

  task automatic model_reset();
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (m_inflight[t] && m_held[t]) held_dropped++;
    end
    for (int t = 0; t < NUM_TAGS; t++) begin
      m_inflight[t] = 1'b0;
      m_taken[t] = 1'b0;
      m_returning[t] = 1'b0;
      m_returned[t] = 1'b0;
    end
    m_slots_free = HOLD_SLOTS;
    loc_order.delete();
    for (int b = 0; b < NUM_TILE_BUFFERS; b++) begin
      for (int k = 0; k < BLOCKS_PER_TILE_MAX; k++) begin
        m_block_count[b][k] = 0;
        store_pending[b][k] = 1'b0;
      end
    end
    for (int t = 0; t < NUM_TAGS; t++) begin
      m_held[t] = 1'b0;
      m_released[t] = 1'b0;
      m_counted[t] = 1'b0;
    end
    m_issue_gen = '0;
    for (int s = 0; s < NUM_TILE_SLOTS; s++) begin
      m_markers_out[s] = 0;
      m_markers[s] = 0;
      counted_gens[s].delete();
      counted_parity[s] = 1'b0;
      pulse_due[s] = 0;
    end
    id_tile.delete();
    tile_mode = 1'b0;
    ras_active = 1'b0;
    m_retire_tag = -1;
    m_retire_target = 0;
    expected_errors.delete();
    expected_error_cycle.delete();
    pending_frees.delete();
    commits.delete();
    commit_due.delete();
    directed_return.delete();
    ret_tag_cur = -1;
    ret_order.delete();
    issue_hist.delete();
    marker_hist.delete();
  endtask

  // ---------------------------------------------------------------------------------------
  // Depth model: takes tags, issues groups and markers, gives some tags back
  // ---------------------------------------------------------------------------------------

  int pending_frees[$];
  int blocked_cycles = 0;
  bit continue_drive;

  always @(posedge clk) begin
    if (rst_n) begin
      // Observe the cycle that just ended
      if (tag_take) begin
        if (!tag_avail) begin
          $display("ERROR: take without an offered tag");
          errors++;
        end
        if (m_taken[tag_next] || m_inflight[tag_next]) begin
          $display("ERROR: tag %0d offered while in use", tag_next);
          errors++;
        end
        m_taken[tag_next] = 1'b1;
        m_slots_free -= tag_take_targets;
      end
      if (tag_free_valid) begin
        m_taken[tag_free.tag] = 1'b0;
        m_slots_free += tag_free.targets;
      end
      if (issue_valid && !issue.tile_last) begin
        bit held;
        bit ready;
        bit gen;
        bit behind_old;
        int tile;
        // The registered report and generation at the issue stage, a clock after this one, are
        // this clock's
        gen = m_issue_gen[issue.slot];
        ready = block_ready[issue.slot[0]][issue.block_in_tile];
        held = !(ready && slot_gen[issue.slot] == gen);
        behind_old = 1'b0;
        tile = tile_mode ? ras_tile : -1;
        m_taken[issue.tag] = 1'b0;
        m_inflight[issue.tag] = 1'b1;
        m_group[issue.tag] = issue;
        m_id[issue.tag] = next_id;
        m_returning[issue.tag] = 1'b0;
        m_returned[issue.tag] = 1'b0;
        m_held[issue.tag] = held;
        m_held_by_gen[issue.tag] = held && ready;
        m_gen[issue.tag] = gen;
        m_counted[issue.tag] = 1'b0;
        m_tile[issue.tag] = tile;
        m_released[issue.tag] = 1'b0;
        m_eligible_since[issue.tag] = -1;
        for (int q = 0; q < QUADS_PER_GROUP; q++) begin
          if (issue.quad[q].valid) begin
            int key;
            key = loc_key(issue.slot[0], issue.block_in_tile, issue.quad[q].qx, issue.quad[q].qy);
            foreach (loc_order[key][i]) begin
              if (id_tile.exists(loc_order[key][i]) && id_tile[loc_order[key][i]] != tile)
                behind_old = 1'b1;
            end
            loc_order[key].push_back(next_id);
          end
        end
        if (tile_mode) id_tile[next_id] = tile;
        if (held) begin
          held_groups++;
          if (behind_old) held_behind_old++;
          if (ready) held_by_gen++;
        end
        if (!held && !ready_registered[issue.slot[0]][issue.block_in_tile]) issued_at_rise++;
        next_id++;
        issued_groups++;
      end
      if (issue_valid && issue.tile_last) begin
        m_issue_gen[issue.slot] = !m_issue_gen[issue.slot];
        m_markers_out[issue.slot]++;
        pulse_due[issue.slot] = cycle + $urandom_range(2, 10);
      end
      for (int s = 0; s < NUM_TILE_SLOTS; s++) begin
        if (tile_issued_clear[s]) m_markers_out[s]--;
      end

      // Drive the next cycle from the registered outputs after the edge
      #0.2;
      if (!rst_n) continue_drive = 1'b0;
      else continue_drive = 1'b1;
    end
    if (rst_n && continue_drive) begin
      tag_take <= 1'b0;
      issue_valid <= 1'b0;
      tag_free_valid <= 1'b0;
      if (pending_frees.size() > 0 && $urandom_range(0, 3) == 0) begin
        tag_free_valid <= 1'b1;
        tag_free.tag <= TAG_W'(pending_frees[0] & 127);
        tag_free.targets <= (TARGET_IDX_W + 1)'(pending_frees[0] >> 8);
        pending_frees.delete(0);
      end else if (depth_enable && tile_mode) begin
        // The rasterizer waits at a tile start until the tile has its slot, or starts one tile
        // ahead once the slot's owner is loaded
        if (!ras_active && tile_next < tile_count) begin
          int s;
          bit loaded;
          bit ahead;
          s = tile_next % tile_slots;
          loaded = (slot_gen[s] == owner_gen[s]);
          ahead = tile_may_start_ahead && owner_tile[s] + tile_slots == tile_next;
          if (loaded && (owner_tile[s] == tile_next || ahead)) begin
            logic [BLOCKS_PER_TILE_MAX-1:0] blocks;
            if (ahead) ahead_tiles++;
            ras_active = 1'b1;
            ras_tile = tile_next;
            ras_slot = s;
            ras_left = (directed_tile_groups.size() > 0) ? directed_tile_groups.pop_front() :
                                                           $urandom_range(0, tile_groups_max);
            blocks = slot_blocks(tile_layout, SLOT_W'(s));

            // Half the tiles keep to one block, so that tiles meet at the same locations
            if (directed_block >= 0) begin
              ras_blocks = '0;
              ras_blocks[directed_block] = 1'b1;
            end else if ($urandom_range(0, 1) == 0) begin
              int picked;
              picked = pick_block(blocks);
              ras_blocks = '0;
              ras_blocks[picked] = 1'b1;
            end else begin
              ras_blocks = blocks & BLOCKS_PER_TILE_MAX'({$urandom, $urandom});
              if (ras_blocks == '0) ras_blocks = blocks;
            end
            tile_next++;
            tile_may_start_ahead = ($urandom_range(0, 99) < ahead_rate);
          end
        end
        if (ras_active && $urandom_range(0, 99) < issue_rate) begin
          int targets;
          targets = (forced_targets != 0) ? forced_targets : $urandom_range(1, MAX_TARGETS);
          if (ras_left == 0) begin
            group_t m;
            m = '0;
            m.tile_last = 1'b1;
            m.slot = SLOT_W'(ras_slot);
            issue_valid <= 1'b1;
            issue <= m;
            if (ras_tile == owner_tile[ras_slot]) owner_marker[ras_slot] = 1'b1;
            else ahead_marker[ras_slot] = 1'b1;
            ras_active = 1'b0;
          end else if (tag_avail && slots_free >= (HOLD_SLOT_W + 1)'(targets)) begin
            tag_take <= 1'b1;
            tag_take_targets <= (TARGET_IDX_W + 1)'(targets);
            ras_left--;
            if ($urandom_range(0, 99) < free_rate) begin
              pending_frees.push_back(int'(tag_next) | (targets << 8));
            end else begin
              group_t g;
              g = random_group(tag_next, targets);
              g.slot = SLOT_W'(ras_slot);
              g.block_in_tile = BLOCK_IN_TILE_W'(pick_block(ras_blocks));
              issue_valid <= 1'b1;
              issue <= g;
            end
          end else begin
            blocked_cycles++;
          end
        end
      end else if (depth_enable && $urandom_range(0, 99) < issue_rate) begin
        int targets;
        int slot;
        targets = (forced_targets != 0) ? forced_targets : $urandom_range(1, MAX_TARGETS);
        // Random groups share blocks across slots, so none may be held here. A slot takes a
        // marker only while it is owned and counts fewer than two.
        slot = owned_slot();
        if (slot < 0) begin
          blocked_cycles++;
        end else if ($urandom_range(0, 99) < marker_rate) begin
          group_t m;
          m = '0;
          m.tile_last = 1'b1;
          m.slot = SLOT_W'(slot);
          if (m_markers_out[slot] < 2) begin
            issue_valid <= 1'b1;
            issue <= m;
          end
        end else if (tag_avail && slots_free >= (HOLD_SLOT_W + 1)'(targets)) begin
          tag_take <= 1'b1;
          tag_take_targets <= (TARGET_IDX_W + 1)'(targets);
          if ($urandom_range(0, 99) < free_rate) begin
            pending_frees.push_back(int'(tag_next) | (targets << 8));
          end else begin
            group_t g;
            g = random_group(tag_next, targets);
            if (!force_same_loc) g.slot = SLOT_W'(slot);
            issue_valid <= 1'b1;
            issue <= g;
          end
        end else begin
          blocked_cycles++;
        end
      end

      // Outside the tile stream each slot that is not owned is loaded a few clocks after its
      // marker, and only once resolve has cleared the marker
      if (gen_follow && !tile_mode) begin
        logic [NUM_TILE_SLOTS-1:0] gen_next;
        gen_next = slot_gen;
        for (int s = 0; s < NUM_TILE_SLOTS; s++) begin
          if (slot_gen[s] != m_issue_gen[s] && m_markers_out[s] == 0 &&
              cycle >= pulse_due[s]) begin
            gen_next[s] = m_issue_gen[s];
            pulses++;
          end
        end
        if (gen_next != slot_gen) slot_gen <= gen_next;
      end

      // Holding slot accounting
      if (slots_free != (HOLD_SLOT_W + 1)'(m_slots_free)) begin
        $display("ERROR: slots_free %0d, model %0d", slots_free, m_slots_free);
        errors++;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Shader model: returns groups back to back, in random order, with unknown tags mixed in
  // ---------------------------------------------------------------------------------------

  int ret_tag_cur = -1;
  int ret_order[$];

  bit ret_stalled;

  always @(posedge clk) begin
    ret_stalled = ret_valid && !ret_ready;
    #0.2;
    if (rst_n) begin
      if (!ret_stalled) begin
        ret_valid <= 1'b0;
        if (ret_tag_cur >= 0 && ret_order.size() > 0) begin
          int t;
          t = ret_order.pop_front();
          ret_valid <= 1'b1;
          ret.tag <= TAG_W'(ret_tag_cur);
          ret.target <= TARGET_IDX_W'(t);
          m_color[ret_tag_cur][t] = random_color();
          ret.color   <= m_color[ret_tag_cur][t];
          ret.discard <= 16'($urandom);
          if (ret_order.size() == 0) begin
            m_returned[ret_tag_cur] = 1'b1;
            ret_tag_cur = -1;
          end
        end else if (!hold_returns && $urandom_range(0, 99) < return_rate) begin
          int candidates[$];
          candidates.delete();
          if (directed_return.size() > 0) begin
            if (m_inflight[directed_return[0]] && !m_returning[directed_return[0]])
              candidates.push_back(directed_return.pop_front());
          end else begin
            for (int t = 0; t < NUM_TAGS; t++) begin
              if (m_inflight[t] && !m_returning[t]) candidates.push_back(t);
            end
          end
          if (directed_return.size() == 0 && $urandom_range(0, 99) < bogus_rate) begin
            // A beat for a tag that is neither in flight nor being issued now
            int t;
            t = $urandom_range(0, NUM_TAGS - 1);
            if (!m_inflight[t] && !(issue_valid && issue.tag == TAG_W'(t))) begin
              ret_valid <= 1'b1;
              ret.tag <= TAG_W'(t);
              ret.target <= TARGET_IDX_W'($urandom);
              ret.color <= random_color();
              ret.discard <= 16'($urandom);
              expected_errors.push_back(t);
              expected_error_cycle.push_back(cycle + 2);
            end
          end else if (candidates.size() > 0) begin
            int t;
            int n;
            t = candidates[$urandom_range(0, candidates.size()-1)];
            n = int'(m_group[t].targets);
            m_returning[t] = 1'b1;
            ret_order.delete();
            for (int i = 0; i < n; i++) ret_order.push_back(i);
            ret_order.shuffle();
            begin
              int first;
              first = ret_order.pop_front();
              m_color[t][first] = random_color();
              m_discard[t] = (directed_discard >= 0 && t == directed_discard) ? 16'h0001 :
                                                                                   16'($urandom);
              ret_valid <= 1'b1;
              ret.tag <= TAG_W'(t);
              ret.target <= TARGET_IDX_W'(first);
              ret.color <= m_color[t][first];
              ret.discard <= m_discard[t];
              if (ret_order.size() == 0) m_returned[t] = 1'b1;
              else ret_tag_cur = t;
            end
          end
        end
      end
    end
  end

  int directed_discard = -1;

  // Tag error reports
  always @(posedge clk) begin
    if (rst_n) begin
      if (tag_error_valid) begin
        error_reports++;
        if (expected_errors.size() == 0 || expected_error_cycle[0] != cycle ||
            TAG_W'(expected_errors[0]) != tag_error) begin
          $display("ERROR: unexpected tag error %0d at cycle %0d (expected %0d at %0d)", tag_error,
                   cycle, expected_errors.size() ? expected_errors[0] : -1,
                   expected_error_cycle.size() ? expected_error_cycle[0] : -1);
          errors++;
        end else begin
          void'(expected_errors.pop_front());
          void'(expected_error_cycle.pop_front());
        end
      end else if (expected_error_cycle.size() > 0 && expected_error_cycle[0] <= cycle) begin
        $display("ERROR: missing tag error for tag %0d", expected_errors[0]);
        errors++;
        void'(expected_errors.pop_front());
        void'(expected_error_cycle.pop_front());
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Retire checker and blend model
  // ---------------------------------------------------------------------------------------

  int commits[$];
  longint commit_due[$];
  longint last_retire_cycle = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      // Held groups are released by the registered report and generation of this cycle
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (m_inflight[t] && m_held[t] && !m_released[t] &&
            ready_registered[m_group[t].slot[0]][m_group[t].block_in_tile] &&
            gen_registered[m_group[t].slot] == m_gen[t])
          m_released[t] = 1'b1;
      end

      if (retire_valid && retire_ready) begin
        int t;
        t = int'(retire.group.tag);
        last_retire_cycle = cycle;
        if (m_retire_tag < 0) begin
          // First beat of a group
          if (!m_inflight[t] || !m_returned[t]) begin
            $display("ERROR: retire of tag %0d that is not complete", t);
            errors++;
          end
          if (m_inflight[t] && m_held[t] && !m_released[t]) begin
            $display("ERROR: held tag %0d (generation %0b) retired before slot %0d block %0d was ready for it",
                     t, m_gen[t], m_group[t].slot, m_group[t].block_in_tile);
            errors++;
          end
          for (int q = 0; q < QUADS_PER_GROUP; q++) begin
            if (m_group[t].quad[q].valid) begin
              int key;
              key = loc_key(
                m_group[t].slot[0],
                m_group[t].block_in_tile,
                m_group[t].quad[q].qx,
                m_group[t].quad[q].qy
              );
              if (loc_order[key].size() == 0 || loc_order[key][0] != m_id[t]) begin
                $display("ERROR: tag %0d retired out of order at location %0h", t, key);
                errors++;
              end else begin
                void'(loc_order[key].pop_front());
              end
            end
          end
          m_retire_tag = t;
          m_retire_target = 0;
        end
        if (t != m_retire_tag) begin
          $display("ERROR: retire beats of tags %0d and %0d interleaved", m_retire_tag, t);
          errors++;
        end
        if (retire.group != m_group[t]) begin
          $display("ERROR: retired group of tag %0d differs from the issued one", t);
          errors++;
        end
        if (int'(retire.target) != m_retire_target || retire.first != (m_retire_target == 0) ||
            retire.last != (m_retire_target == int'(m_group[t].targets) - 1)) begin
          $display("ERROR: tag %0d beat %0d: target %0d first %0b last %0b", t, m_retire_target,
                   retire.target, retire.first, retire.last);
          errors++;
        end
        if (retire.color != m_color[t][retire.target]) begin
          $display("ERROR: tag %0d target %0d: wrong colours", t, retire.target);
          errors++;
        end
        if (retire.discard != m_discard[t]) begin
          $display("ERROR: tag %0d: discard %h, first returned %h", t, retire.discard,
                   m_discard[t]);
          errors++;
        end
        m_retire_target++;
        if (retire.last) begin
          m_inflight[t] = 1'b0;
          m_slots_free += m_group[t].targets;
          m_retire_tag = -1;
          retired_groups++;
          if (m_held[t]) held_retired++;
          if (m_held_by_gen[t]) held_by_gen_retired++;
          if (id_tile.exists(m_id[t])) id_tile.delete(m_id[t]);
          commits.push_back({m_group[t].slot[0], m_group[t].block_in_tile});
          commit_due.push_back(cycle + $urandom_range(1, 20));
        end
      end

      // Groups that may retire
      for (int t = 0; t < NUM_TAGS; t++) begin
        bit eligible;
        eligible = m_inflight[t] && (!m_held[t] || m_released[t]) && m_returned[t] &&
                   m_retire_tag != t;
        for (int q = 0; q < QUADS_PER_GROUP && eligible; q++) begin
          if (m_group[t].quad[q].valid) begin
            int key;
            key = loc_key(m_group[t].slot[0], m_group[t].block_in_tile, m_group[t].quad[q].qx,
                          m_group[t].quad[q].qy);
            if (loc_order[key].size() == 0 || loc_order[key][0] != m_id[t]) eligible = 1'b0;
          end
        end
        if (!eligible) begin
          m_eligible_since[t] = -1;
        end else if (m_eligible_since[t] < 0) begin
          m_eligible_since[t] = cycle;
        end else if (cycle - m_eligible_since[t] == retire_bound) begin
          $display("ERROR: tag %0d (held %0b) not retired %0d clocks after it could", t, m_held[t],
                   retire_bound);
          errors++;
        end
      end
    end
    #0.2;
    if (rst_n) begin
      retire_ready <= ($urandom_range(0, 99) < retire_rate);

      // Blend commits, in retire order
      commit_valid <= 1'b0;
      if (commits.size() > 0 && commit_due[0] <= cycle) begin
        commit_valid <= 1'b1;
        commit.buffer <= 1'(commits[0] >> 4);
        commit.block_in_tile <= 4'(commits[0]);
        void'(commits.pop_front());
        void'(commit_due.pop_front());
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Block counts and tile state, with the scoreboard's own register delays
  // ---------------------------------------------------------------------------------------

  int issue_hist[$];
  int marker_hist[$];
  int m_markers[NUM_TILE_SLOTS];
  bit counted_gens[NUM_TILE_SLOTS][$];
  bit counted_parity[NUM_TILE_SLOTS];
  int unsigned markers_before_load;
  int unsigned issued_sets[NUM_TILE_SLOTS];
  int unsigned issued_clears[NUM_TILE_SLOTS];

  always @(posedge clk) ready_registered <= rst_n ? block_ready : '1;
  always @(posedge clk) gen_registered <= rst_n ? slot_gen : '1;

  always @(posedge clk) begin
    int e;
    logic [NUM_TILE_BUFFERS-1:0][BLOCKS_PER_TILE_MAX-1:0] ready_now;
    logic [NUM_TILE_SLOTS-1:0] gen_now;
    ready_now = block_ready;
    gen_now = slot_gen;
    ready_before = ready_registered;
    if (rst_n) begin
      // After the edge that ends cycle n the outputs show issues up to n-1 and commits and
      // clears up to n. Entries hold the issued tag or the marker's slot.
      issue_hist.push_back((issue_valid && !issue.tile_last) ? int'(issue.tag) : -1);
      marker_hist.push_back((issue_valid && issue.tile_last) ? int'(issue.slot) : -1);
      if (commit_valid) m_block_count[commit.buffer][commit.block_in_tile]--;
      for (int s = 0; s < NUM_TILE_SLOTS; s++) begin
        if (tile_issued_clear[s]) begin
          m_markers[s]--;
          issued_clears[s]++;
          if (counted_gens[s].size() != 0) void'(counted_gens[s].pop_front());
        end
      end
      if (issue_hist.size() > 1) begin
        e = issue_hist.pop_front();
        if (e >= 0) begin
          m_block_count[m_group[e].slot[0]][m_group[e].block_in_tile]++;
          m_counted[e] = 1'b1;
        end
        e = marker_hist.pop_front();
        if (e >= 0) begin
          m_markers[e]++;
          issued_sets[e]++;
          counted_gens[e].push_back(counted_parity[e]);
          counted_parity[e] = !counted_parity[e];
        end
      end
      #0.2;
      if (rst_n && issue_hist.size() == 1) begin
        int left_out[NUM_TILE_BUFFERS][BLOCKS_PER_TILE_MAX];

        // Held groups of a generation that their block is not ready for stay out of the drain
        // check, by this clock's report and generation
        for (int b = 0; b < NUM_TILE_BUFFERS; b++) begin
          for (int k = 0; k < BLOCKS_PER_TILE_MAX; k++) left_out[b][k] = 0;
        end
        for (int t = 0; t < NUM_TAGS; t++) begin
          if (m_inflight[t] && m_counted[t] && m_held[t] && !m_released[t]) begin
            int b;
            int k;
            b = m_group[t].slot[0];
            k = m_group[t].block_in_tile;
            if (!(ready_now[b][k] && gen_now[m_group[t].slot] == m_gen[t])) begin
              left_out[b][k]++;
              if (ready_now[b][k]) left_out_while_ready++;
            end
          end
        end

        for (int b = 0; b < NUM_TILE_BUFFERS; b++) begin
          for (int k = 0; k < BLOCKS_PER_TILE_MAX; k++) begin
            int drain_count;
            drain_count = m_block_count[b][k] - left_out[b][k];
            if (block_busy[b][k] != (drain_count != 0)) begin
              $display("ERROR: block_busy[%0d][%0d] = %0b, model %0d groups, %0d held left out, ready %0b",
                       b, k, block_busy[b][k], m_block_count[b][k], left_out[b][k],
                       ready_now[b][k]);
              errors++;
            end
            if (m_block_count[b][k] < 0) begin
              $display("ERROR: block count below zero");
              errors++;
            end
          end
        end

        // A slot reports its oldest counted marker once the registered generation is that of the
        // marker's tile
        for (int s = 0; s < NUM_TILE_SLOTS; s++) begin
          bit issued;
          bit oldest_gen;
          if (m_markers[s] < 0 || m_markers[s] > 2) begin
            $display("ERROR: slot %0d counts %0d markers", s, m_markers[s]);
            errors++;
          end
          if (m_markers[s] == 2) two_markers++;
          oldest_gen = (counted_gens[s].size() != 0) ? counted_gens[s][0] : 1'b0;
          issued = (m_markers[s] != 0) && (gen_registered[s] == oldest_gen);
          if (m_markers[s] != 0 && !issued) markers_before_load++;
          if (tile_issued[s] != issued) begin
            $display("ERROR: tile_issued[%0d] = %0b with %0d markers, oldest %0b, slot %0b", s,
                     tile_issued[s], m_markers[s], oldest_gen, gen_registered[s]);
            errors++;
          end
        end
      end
      // Resolve model: clear a slot's marker once the count shows it and the slot's blocks are
      // idle. Inputs are written whole, because the simulator loses all but the last of several
      // bit writes with a variable index in one step.
      if (rst_n) begin
        logic [NUM_TILE_SLOTS-1:0] clear_next;
        clear_next = '0;
        if (tile_mode) resolve_tiles(clear_next);
        if (resolve_enable) begin
          for (int s = 0; s < NUM_TILE_SLOTS; s++) begin
            if (tile_issued[s] && (block_busy[s%2] & slot_blocks(resolve_layout, SLOT_W'(s))) == '0
                && $urandom_range(0, 3) == 0) begin
              clear_next[s] = 1'b1;
            end
          end
        end
        tile_issued_clear <= clear_next;
      end
    end
  end

  // Groups in a block of a slot's tile or of a later tile, which have not retired
  function automatic int new_tile_groups(int b, int k);
    int count;
    int s;
    s = store_slot[b][k];
    count = 0;
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (m_inflight[t] && m_counted[t] && m_group[t].slot == SLOT_W'(s) &&
          m_group[t].block_in_tile == BLOCK_IN_TILE_W'(k) && m_tile[t] >= owner_tile[s])
        count++;
    end
    return count;
  endfunction

  // Load, hand-over, store and clear of tile slots. The tile that owns a slot is loaded a few
  // clocks after its hand-over, which sets the slot's generation. The slot goes to its next tile
  // at a clock in which the owner is loaded, its marker is in and every block of it is ready.
  // Each block then stores the old tile once it is not busy, and is reported ready to the new
  // tile after the read-out and clear.
  task automatic resolve_tiles(inout logic [NUM_TILE_SLOTS-1:0] clear_next);
    logic [NUM_TILE_BUFFERS-1:0][BLOCKS_PER_TILE_MAX-1:0] ready_next;
    logic [NUM_TILE_SLOTS-1:0] gen_next;
    ready_next = block_ready;
    gen_next = slot_gen;
    for (int s = 0; s < tile_slots; s++) begin
      logic [BLOCKS_PER_TILE_MAX-1:0] blocks;
      int b;
      blocks = slot_blocks(tile_layout, SLOT_W'(s));
      b = s % 2;
      if (slot_gen[s] != owner_gen[s] && cycle >= owner_start[s]) begin
        gen_next[s] = owner_gen[s];
        pulses++;
      end else if (owner_marker[s] && tile_issued[s] && owner_tile[s] + tile_slots < tile_count &&
                   slot_gen[s] == owner_gen[s] && (block_ready[b] & blocks) == blocks &&
                   $urandom_range(0, 1) == 0) begin
        owner_tile[s] += tile_slots;
        owner_gen[s] = !owner_gen[s];
        owner_marker[s] = ahead_marker[s];
        ahead_marker[s] = 1'b0;
        owner_start[s] = cycle + $urandom_range(2, 8);
        clear_next[s] = 1'b1;
        handovers++;
        if ((blocks & ~ready_before[b]) != '0) handovers_at_rise++;
        for (int t = 0; t < NUM_TAGS; t++) begin
          if (m_inflight[t] && m_held[t] && m_group[t].slot[0] == 1'(b) &&
              blocks[m_group[t].block_in_tile])
            held_at_handover++;
        end
        for (int k = 0; k < BLOCKS_PER_TILE_MAX; k++) begin
          if (blocks[k]) begin
            ready_next[b][k] = 1'b0;
            store_pending[b][k] = 1'b1;
            store_slot[b][k] = s;
            store_done[b][k] = -1;
          end
        end
      end
    end

    for (int b = 0; b < NUM_TILE_BUFFERS; b++) begin
      for (int k = 0; k < BLOCKS_PER_TILE_MAX; k++) begin
        if (store_pending[b][k]) begin
          int new_count;
          int old_count;
          new_count = new_tile_groups(b, k);
          old_count = m_block_count[b][k] - new_count;
          if (store_done[b][k] < 0) begin
            if (!block_busy[b][k]) begin
              if (old_count != 0) begin
                $display("ERROR: buffer %0d block %0d stored with %0d groups of the old tile left",
                         b, k, old_count);
                errors++;
              end
              store_done[b][k] = cycle + $urandom_range(1, 12);
            end else if (old_count == 0 && new_count != 0) begin
              $display("ERROR: store of buffer %0d block %0d waits for %0d held groups", b, k,
                       new_count);
              errors++;
            end
          end else if (cycle >= store_done[b][k]) begin
            ready_next[b][k] = 1'b1;
            store_pending[b][k] = 1'b0;
            if (new_count != 0) rises_with_held++;
          end
        end
      end
    end
    block_ready <= ready_next;
    slot_gen <= gen_next;
  endtask

  // ---------------------------------------------------------------------------------------
  // Reset checks
  // ---------------------------------------------------------------------------------------

  always @(posedge clk) begin
    #0.1 cycle++;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      if (tag_avail || ret_ready || retire_valid || tag_error_valid || group_issued) begin
        $display("ERROR: valid or ready output high in reset");
        errors++;
      end
    end
  end

  task automatic drive_idle();
    tag_take <= 1'b0;
    tag_take_targets <= '0;
    tag_free_valid <= 1'b0;
    tag_free <= '0;
    issue_valid <= 1'b0;
    issue <= '0;
    ret_valid <= 1'b0;
    ret <= '0;
    retire_ready <= 1'b0;
    commit_valid <= 1'b0;
    commit <= '0;
    tile_issued_clear <= '0;
    block_ready <= '1;
    slot_gen <= '1;
  endtask

  task automatic do_reset(int cycles);
    #0.1 rst_n <= 1'b0;
    drive_idle();
    repeat (cycles) @(posedge clk);
    model_reset();
    #0.5 rst_n <= 1'b1;
  endtask

  // One marker, and with clear_with a clear of its slot in the clock that the marker is counted
  task automatic drive_marker(int slot, bit clear_with);
    @(posedge clk);
    #0.5;
    issue_valid <= 1'b1;
    issue <= '0;
    issue.tile_last <= 1'b1;
    issue.slot <= SLOT_W'(slot);
    @(posedge clk);
    #0.5 issue_valid <= 1'b0;
    if (clear_with) tile_issued_clear[slot] <= 1'b1;
    @(posedge clk);
  endtask

  task automatic drive_clear(int slot);
    @(posedge clk);
    #0.5 tile_issued_clear[slot] <= 1'b1;
    @(posedge clk);
  endtask

  // A group of one target on the next offered tag
  task automatic drive_group(int slot, int block, output int tag);
    group_t g;
    @(posedge clk);
    #0.5;
    while (!tag_avail || slots_free == '0) begin
      @(posedge clk);
      #0.5;
    end
    tag = int'(tag_next);
    g = random_group(tag_next, 1);
    g.slot = SLOT_W'(slot);
    g.block_in_tile = BLOCK_IN_TILE_W'(block);
    tag_take <= 1'b1;
    tag_take_targets <= 1;
    issue_valid <= 1'b1;
    issue <= g;
    @(posedge clk);
    #0.5;
    tag_take <= 1'b0;
    issue_valid <= 1'b0;
  endtask

  task automatic expect_issued(int slot, bit value, string what);
    repeat (2) @(posedge clk);
    #0.3;
    if (tile_issued[slot] != value) begin
      $display("ERROR: %s: tile_issued[%0d] = %0b", what, slot, tile_issued[slot]);
      errors++;
    end
  endtask

  // Loads a slot with the tile of one generation, and checks that its marker is reported from the
  // clock after, once the scoreboard has registered the load
  task automatic load_slot(int slot, bit gen, string what);
    @(posedge clk);
    #0.5 slot_gen[slot] <= gen;
    #0.3;
    if (tile_issued[slot]) begin
      $display("ERROR: %s: tile_issued[%0d] high in the clock of the load", what, slot);
      errors++;
    end
    @(posedge clk);
    #0.3;
    if (!tile_issued[slot]) begin
      $display("ERROR: %s: tile_issued[%0d] low after the load", what, slot);
      errors++;
    end
  endtask

  task automatic expect_block(int block, bit value, string what);
    #0.3;
    if (block_busy[0][block] != value) begin
      $display("ERROR: %s: block_busy[0][%0d] = %0b", what, block, block_busy[0][block]);
      errors++;
    end
  endtask

  task automatic expect_in_flight(int tags[2], bit value, string what);
    foreach (tags[i]) begin
      if (m_inflight[tags[i]] != value) begin
        $display("ERROR: %s: tag %0d in flight %0b", what, tags[i], m_inflight[tags[i]]);
        errors++;
      end
    end
  endtask

  task automatic wait_drained(int limit, string what);
    int n;
    n = 0;
    while (n < limit) begin
      bit any;
      any = 1'b0;
      for (int t = 0; t < NUM_TAGS; t++) any |= m_inflight[t] | m_taken[t];
      if (!any && pending_frees.size() == 0 && commits.size() == 0) break;
      @(posedge clk);
      n++;
    end
    if (n >= limit) begin
      $display("ERROR: %s: not drained after %0d cycles", what, limit);
      errors++;
    end
  endtask

  // Every slot must be loaded for its next tile and count no marker at the start
  task automatic start_tiles(tile_size_e tile_size, bit deep, int count);
    int n;
    n = 0;
    while ((slot_gen != m_issue_gen || tile_issued != '0) && n < 2000) begin
      @(posedge clk);
      n++;
    end
    if (slot_gen != m_issue_gen || tile_issued != '0) begin
      $display("ERROR: slots not ready for the tiles: slot_gen %b, generations %b, tile_issued %b",
               slot_gen, m_issue_gen, tile_issued);
      errors++;
    end
    tile_layout.tile_size = tile_size;
    tile_layout.deep = deep;
    resolve_layout = tile_layout;
    tile_slots = int'(last_slot(tile_layout)) + 1;
    tile_count = count;
    tile_next = 0;
    ras_active = 1'b0;
    tile_may_start_ahead = ($urandom_range(0, 99) < ahead_rate);
    for (int s = 0; s < NUM_TILE_SLOTS; s++) begin
      owner_tile[s] = s;
      owner_gen[s] = slot_gen[s];
      owner_marker[s] = 1'b0;
      ahead_marker[s] = 1'b0;
      owner_start[s] = 0;
    end
    resolve_enable = 1'b0;
    tile_mode = 1'b1;
    depth_enable = 1'b1;
  endtask

  task automatic finish_tiles(int limit, string what);
    int n;
    n = 0;
    while (n < limit) begin
      bit storing;
      bit handing_over;
      storing = 1'b0;
      for (int b = 0; b < NUM_TILE_BUFFERS; b++)
        for (int k = 0; k < BLOCKS_PER_TILE_MAX; k++) storing |= store_pending[b][k];

      // A slot still owes its hand-over while a later tile of it is to come
      handing_over = 1'b0;
      for (int s = 0; s < tile_slots; s++) handing_over |= owner_tile[s] + tile_slots < tile_count;
      if (tile_next == tile_count && !ras_active && !storing && !handing_over) break;
      @(posedge clk);
      n++;
    end
    if (n >= limit) begin
      $display("ERROR: %s: %0d of %0d tiles started after %0d cycles", what, tile_next, tile_count,
               limit);
      errors++;
    end
    depth_enable = 1'b0;
    wait_drained(30000, what);
    tile_mode = 1'b0;
    resolve_enable = 1'b1;
    repeat (30) @(posedge clk);
    if (block_ready != '1) begin
      $display("ERROR: %s: blocks not ready after the last store: %h", what, block_ready);
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------------------

  initial begin
    int seed;
    int unsigned late_retired;
    int unsigned issued_before;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    resolve_layout.tile_size = tile_size_e'($urandom_range(0, 2));
    resolve_layout.deep = 1'($urandom);
    drive_idle();
    model_reset();
    next_id = 0;
    retired_groups = 0;
    issued_groups = 0;
    error_reports = 0;
    held_groups = 0;
    held_retired = 0;
    held_dropped = 0;
    for (int s = 0; s < NUM_TILE_SLOTS; s++) begin
      issued_sets[s]   = 0;
      issued_clears[s] = 0;
    end
    held_behind_old = 0;
    held_at_handover = 0;
    issued_at_rise = 0;
    rises_with_held = 0;
    handovers = 0;
    handovers_at_rise = 0;
    tile_slots = 1;
    tile_count = 0;
    tile_next = 0;
    do_reset(5);

    // Random traffic on few locations
    repeat (20000) @(posedge clk);

    // Reset in mid-traffic, then random traffic again
    do_reset(3);
    repeat (15000) @(posedge clk);
    depth_enable = 1'b0;
    wait_drained(20000, "random traffic");
    repeat (30) @(posedge clk);
    if (busy) begin
      $display("ERROR: busy after drain");
      errors++;
    end

    // Every tag held by a late group; retire must drain them while the next group waits
    hold_returns = 1'b1;
    forced_targets = 1;
    marker_rate = 0;
    free_rate = 0;
    bogus_rate = 0;
    issue_rate = 100;
    depth_enable = 1'b1;
    while (!(tag_avail == 1'b0 && slots_free == 0)) @(posedge clk);
    repeat (50) @(posedge clk);
    issued_before = issued_groups;
    if (tag_avail || retire_valid) begin
      $display("ERROR: tags or retire beats with no return");
      errors++;
    end
    late_retired = retired_groups;
    hold_returns = 1'b0;
    return_rate  = 100;
    retire_rate  = 100;
    repeat (1000) @(posedge clk);
    if (retired_groups - late_retired < NUM_TAGS) begin
      $display("ERROR: only %0d of %0d late groups retired", retired_groups - late_retired,
               NUM_TAGS);
      errors++;
    end
    $display("late groups: %0d held tags drained, %0d groups issued after them",
             retired_groups - late_retired, issued_groups - issued_before);
    depth_enable = 1'b0;
    wait_drained(20000, "late groups");

    // Issue rate with one target per group, a shader that returns at once and retire always ready
    begin
      int unsigned base_count;
      hold_returns = 1'b0;
      forced_targets = 1;
      marker_rate = 0;
      free_rate = 0;
      bogus_rate = 0;
      issue_rate = 100;
      return_rate = 100;
      retire_rate = 100;
      depth_enable = 1'b1;
      repeat (500) @(posedge clk);
      base_count = issued_groups;
      repeat (4000) @(posedge clk);
      $display("issue rate: %.3f groups per clock", real'(issued_groups - base_count) / 4000.0);
      if (real'(issued_groups - base_count) < IssueRateMin * 4000.0) begin
        $display("ERROR: fewer than %.2f groups per clock issued", IssueRateMin);
        errors++;
      end
      depth_enable = 1'b0;
      wait_drained(20000, "issue rate");
    end

    // Two groups at one pixel returned out of order, the older one discarded
    force_same_loc = 1'b1;
    hold_returns = 1'b1;
    issue_rate = 100;
    depth_enable = 1'b1;
    begin
      int first_tag;
      int second_tag;
      int unsigned base_count;
      base_count = issued_groups;
      while (issued_groups < base_count + 2) @(posedge clk);
      depth_enable = 1'b0;
      repeat (3) @(posedge clk);
      first_tag  = -1;
      second_tag = -1;
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (m_inflight[t]) begin
          if (m_id[t] == next_id - 2) first_tag = t;
          if (m_id[t] == next_id - 1) second_tag = t;
        end
      end
      directed_discard = first_tag;
      directed_return.push_back(second_tag);
      directed_return.push_back(first_tag);
      hold_returns = 1'b0;
      wait_drained(2000, "discard pair");
      directed_discard = -1;
    end
    force_same_loc = 1'b0;

    // Marker counts of every slot, with each slot loaded by hand. A marker is reported only while
    // the slot holds its tile, so the hand-over of an owner with a marker of the tile ahead
    // counted, and a marker issued before its own tile's load, both wait for the load.
    begin
      int n;
      bit gen;
      n = 0;
      while ((tile_issued != '0 || slot_gen != m_issue_gen) && n < 2000) begin
        @(posedge clk);
        n++;
      end
      resolve_enable = 1'b0;
      gen_follow = 1'b0;
      repeat (3) @(posedge clk);
      if (tile_issued != '0 || slot_gen != m_issue_gen) begin
        $display("ERROR: tile_issued = %b, slot_gen %b, generations %b before the marker counts",
                 tile_issued, slot_gen, m_issue_gen);
        errors++;
      end
      for (int s = 0; s < NUM_TILE_SLOTS; s++) begin
        int slot;
        slot = (s * 3 + 5) % NUM_TILE_SLOTS;
        gen = slot_gen[slot];
        drive_marker(slot, 1'b0);
        expect_issued(slot, 1'b1, "first marker");
        drive_marker(slot, 1'b0);
        expect_issued(slot, 1'b1, "second marker");

        // Hand-over with the marker of the tile ahead counted
        drive_clear(slot);
        expect_issued(slot, 1'b0, "clear of the first of two markers, before the next load");
        repeat (5) @(posedge clk);
        load_slot(slot, !gen, "clear of the first of two markers");
        drive_clear(slot);
        expect_issued(slot, 1'b0, "clear of the second marker");

        // The owner's marker before its own load
        drive_marker(slot, 1'b0);
        expect_issued(slot, 1'b0, "a marker before the load of its tile");
        repeat (5) @(posedge clk);
        load_slot(slot, gen, "a marker at the load of its tile");

        drive_marker(slot, 1'b1);
        expect_issued(slot, 1'b0, "marker and clear in one clock at one marker, before the load");
        load_slot(slot, !gen, "marker and clear in one clock at one marker");
        drive_marker(slot, 1'b0);
        expect_issued(slot, 1'b1, "second marker of the loaded tile and the tile ahead");
        drive_marker(slot, 1'b1);
        expect_issued(slot, 1'b0, "marker and clear in one clock at two markers, before the load");
        load_slot(slot, gen, "marker and clear in one clock at two markers");
        drive_clear(slot);
        expect_issued(slot, 1'b0, "clear from two markers, before the load");
        load_slot(slot, !gen, "clear from two markers");
        drive_clear(slot);
        expect_issued(slot, 1'b0, "clear of the last marker");
      end
      gen_follow = 1'b1;
      resolve_enable = 1'b1;
    end

    // Two generations in one block of slot 2. The owner's groups are held while the block is
    // read out, and the groups of the tile that started ahead wait for the slot's load as well.
    begin
      int older[2];
      int newer[2];
      int n;
      bit gen;
      return_rate = 100;
      retire_rate = 100;
      bogus_rate = 0;
      n = 0;
      while ((tile_issued != '0 || slot_gen != m_issue_gen) && n < 2000) begin
        @(posedge clk);
        n++;
      end
      resolve_enable = 1'b0;
      gen_follow = 1'b0;
      retire_bound = 40;
      gen = slot_gen[2];
      if (gen != m_issue_gen[2] || tile_issued != '0) begin
        $display("ERROR: slot 2 not loaded for its tile before the generation case");
        errors++;
      end

      @(posedge clk);
      #0.5 block_ready[0][6] <= 1'b0;
      for (int i = 0; i < 2; i++) drive_group(2, 6, older[i]);
      drive_marker(2, 1'b0);
      for (int i = 0; i < 2; i++) drive_group(2, 6, newer[i]);
      repeat (40) @(posedge clk);
      expect_block(6, 1'b0, "both generations held while the block is not ready");
      expect_in_flight(older, 1'b1, "groups of the owner before the block is ready");
      expect_in_flight(newer, 1'b1, "groups of the next tile before the block is ready");

      // The report rises for the owner only
      #0.5 block_ready[0][6] <= 1'b1;
      @(posedge clk);
      expect_block(6, 1'b1, "the owner's held groups counted from the clock of the rise");
      n = 0;
      while ((m_inflight[older[0]] || m_inflight[older[1]] || commits.size() != 0) && n < 200) begin
        @(posedge clk);
        n++;
      end
      repeat (3) @(posedge clk);
      expect_in_flight(older, 1'b0, "groups of the owner once the block is ready");
      expect_block(6, 1'b0, "the next tile's groups left out while the block is ready");
      repeat (40) @(posedge clk);
      expect_in_flight(newer, 1'b1, "groups of the next tile while the slot holds the owner");

      // The slot is handed over and loaded with the next tile
      expect_issued(2, 1'b1, "the owner's marker");
      drive_clear(2);
      expect_issued(2, 1'b0, "the owner's marker cleared at the hand-over");
      #0.5 slot_gen[2] <= !gen;
      @(posedge clk);
      expect_block(6, 1'b1, "the next tile's groups counted from the clock of the load");
      n = 0;
      while ((m_inflight[newer[0]] || m_inflight[newer[1]] || commits.size() != 0) && n < 200) begin
        @(posedge clk);
        n++;
      end
      repeat (3) @(posedge clk);
      expect_in_flight(newer, 1'b0, "groups of the next tile once the slot is loaded");
      expect_block(6, 1'b0, "every group committed");

      // A tile that starts ahead while the block is ready, loaded before the block is ready again
      drive_marker(2, 1'b0);
      expect_issued(2, 1'b1, "the marker of the loaded tile");
      drive_group(2, 6, newer[0]);
      newer[1] = newer[0];
      drive_marker(2, 1'b0);
      expect_issued(2, 1'b1, "two markers of slot 2");
      repeat (40) @(posedge clk);
      expect_in_flight(newer, 1'b1, "a group of the tile ahead with its block ready");
      expect_block(6, 1'b0, "a group of the tile ahead left out with its block ready");
      #0.5 block_ready[0][6] <= 1'b0;
      drive_clear(2);
      expect_issued(2, 1'b0, "one of two markers of slot 2 cleared, before the load");
      load_slot(2, gen, "one of two markers of slot 2 cleared");
      repeat (40) @(posedge clk);
      expect_in_flight(newer, 1'b1, "a group of the loaded tile before its block is ready");
      expect_block(6, 1'b0, "a group of the loaded tile left out before its block is ready");
      #0.5 block_ready[0][6] <= 1'b1;
      @(posedge clk);
      expect_block(6, 1'b1, "a group of the loaded tile counted from the clock of the rise");
      n = 0;
      while ((m_inflight[newer[0]] || commits.size() != 0) && n < 200) begin
        @(posedge clk);
        n++;
      end
      repeat (3) @(posedge clk);
      expect_in_flight(newer, 1'b0, "a group of the loaded tile once its block is ready");
      drive_clear(2);
      expect_issued(2, 1'b0, "both markers of slot 2 cleared");

      retire_bound = RetireBound;
      gen_follow = 1'b1;
      resolve_enable = 1'b1;
    end

    // Final random burst with heavy back-pressure
    forced_targets = 0;
    issue_rate = 80;
    retire_rate = 20;
    bogus_rate = 3;
    free_rate = 5;
    marker_rate = 3;
    depth_enable = 1'b1;
    repeat (10000) @(posedge clk);
    depth_enable = 1'b0;
    retire_rate  = 70;
    wait_drained(30000, "final traffic");
    repeat (30) @(posedge clk);

    // Tiles in the seed's layout, then 32x32 tiles under heavy back-pressure
    begin
      int unsigned held_before;
      int unsigned layout_index;
      tile_size_e tile_size;
      // Seeds 1 to 3 give two, four and eight slots, and seeds 5 and 6 the deep layouts
      layout_index = unsigned'(seed - 1) % 6;
      tile_size = tile_size_e'(layout_index % 3);
      held_before = held_groups;
      forced_targets = 0;
      issue_rate = 80;
      return_rate = 50;
      retire_rate = 70;
      bogus_rate = 2;
      free_rate = 5;
      tile_groups_max = 12;
      start_tiles(tile_size, tile_size != TILE_32X32 && layout_index >= 3, 1500);
      finish_tiles(60000, "tiles");
      $display("tiles in %0d slots: %0d held groups", tile_slots, held_groups - held_before);

      held_before = held_groups;
      issue_rate = 90;
      return_rate = 30;
      retire_rate = 20;
      tile_groups_max = 24;
      start_tiles(TILE_32X32, 1'b0, 400);
      finish_tiles(60000, "tiles under back-pressure");
      $display("tiles in %0d slots under back-pressure: %0d held groups", tile_slots,
               held_groups - held_before);
    end

    // Held groups take every tag while the old tile cannot drain
    begin
      int unsigned retired_before;
      int held_inflight;
      int old_inflight;
      int n;
      forced_targets = 1;
      issue_rate = 100;
      return_rate = 100;
      retire_rate = 100;
      bogus_rate = 0;
      free_rate = 0;
      hold_returns = 1'b1;
      directed_tile_groups = '{40, 0, 400};
      directed_block = 5;
      retired_before = retired_groups;
      start_tiles(TILE_32X32, 1'b0, 3);
      n = 0;
      while (tag_avail && n < 5000) begin
        @(posedge clk);
        n++;
      end
      repeat (50) @(posedge clk);
      held_inflight = 0;
      old_inflight = 0;
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (m_inflight[t] && m_held[t]) held_inflight++;
        if (m_inflight[t] && !m_held[t]) old_inflight++;
      end
      if (tag_avail || held_inflight != NUM_TAGS - 40 || old_inflight != 40 ||
          retired_groups != retired_before) begin
        $display("ERROR: tags full: tag_avail %0b, %0d held and %0d old groups, %0d retired",
                 tag_avail, held_inflight, old_inflight, retired_groups - retired_before);
        errors++;
      end
      hold_returns = 1'b0;
      finish_tiles(20000, "held groups on every tag");
      directed_block = -1;
      $display("held groups on every tag: %0d held, %0d retired", held_inflight,
               retired_groups - retired_before);
    end

    // Reset in tile traffic with a tile started ahead and two markers in a slot, then a marker in
    // the first clock after reset and a group on the first tag offered, held by the reset
    // generation although its block is ready
    begin
      int tag[2];
      int n;
      bit reached;
      forced_targets = 0;
      issue_rate = 80;
      return_rate = 50;
      retire_rate = 70;
      bogus_rate = 2;
      free_rate = 5;
      hold_returns = 1'b0;
      tile_groups_max = 12;
      start_tiles(TILE_16X16, 1'b0, 100000);
      n = 0;
      reached = 1'b0;
      while (!reached && n < 20000) begin
        @(posedge clk);
        #0.3;
        n++;
        for (int t = 0; t < NUM_TAGS; t++) begin
          if (m_inflight[t] && m_held[t] && !m_released[t] &&
              m_tile[t] > owner_tile[m_group[t].slot] && m_markers[m_group[t].slot] == 2)
            reached = 1'b1;
        end
      end
      if (!reached) begin
        $display("ERROR: no slot with two markers and a held group of a tile ahead");
        errors++;
      end

      depth_enable = 1'b0;
      gen_follow = 1'b0;
      retire_bound = 40;
      return_rate = 100;
      retire_rate = 100;
      #0.1 rst_n <= 1'b0;
      drive_idle();
      repeat (3) @(posedge clk);
      model_reset();
      #0.5 rst_n <= 1'b1;
      issue_valid <= 1'b1;
      issue <= '0;
      issue.tile_last <= 1'b1;
      issue.slot <= SLOT_W'(1);
      drive_group(0, 3, tag[0]);
      tag[1] = tag[0];
      expect_issued(1, 1'b0, "a marker in the first clock after reset, before the first load");
      if (tile_issued != '0) begin
        $display("ERROR: tile_issued = %b after reset and one marker", tile_issued);
        errors++;
      end
      load_slot(1, 1'b0, "a marker in the first clock after reset");
      if (tile_issued != 8'b0000_0010) begin
        $display("ERROR: tile_issued = %b after reset, one marker and its load", tile_issued);
        errors++;
      end
      repeat (40) @(posedge clk);
      expect_in_flight(tag, 1'b1, "a group before the first load after reset");
      if (block_busy[0][3]) begin
        $display("ERROR: buffer 0 block 3 busy with a group held before the first load");
        errors++;
      end
      #0.5 slot_gen[0] <= 1'b0;
      @(posedge clk);
      #0.3;
      if (!block_busy[0][3]) begin
        $display("ERROR: buffer 0 block 3 not busy in the clock of the first load");
        errors++;
      end
      n = 0;
      while ((m_inflight[tag[0]] || commits.size() != 0) && n < 200) begin
        @(posedge clk);
        n++;
      end
      repeat (3) @(posedge clk);
      expect_in_flight(tag, 1'b0, "a group after the first load");
      retire_bound = RetireBound;
      gen_follow = 1'b1;
      resolve_enable = 1'b1;
      repeat (50) @(posedge clk);
    end

    $display("held groups: %0d issued, %0d retired, %0d dropped by reset, %0d behind the old tile",
             held_groups, held_retired, held_dropped, held_behind_old);
    $display("held groups: %0d in flight at a hand-over, %0d rises with held groups",
             held_at_handover, rises_with_held);
    $display("hand-overs: %0d, %0d of them in the clock after a rise, %0d groups issued at a rise",
             handovers, handovers_at_rise, issued_at_rise);
    $display("generations: %0d tiles ahead, %0d groups held by generation alone (%0d retired), %0d loads",
             ahead_tiles, held_by_gen, held_by_gen_retired, pulses);
    $display("generations: %0d slot clocks at two markers, %0d held groups left out of a ready block",
             two_markers, left_out_while_ready);
    $display("generations: %0d slot clocks with a marker counted before the load of its tile",
             markers_before_load);
    if (ahead_tiles == 0 || held_by_gen == 0 || held_by_gen_retired == 0 || two_markers == 0 ||
        left_out_while_ready == 0 || markers_before_load == 0) begin
      $display("ERROR: generations not exercised");
      errors++;
    end
    if (held_retired + held_dropped != held_groups || held_behind_old == 0 || held_at_handover == 0 ||
        rises_with_held == 0 || handovers_at_rise == 0 || issued_at_rise == 0) begin
      $display("ERROR: held groups not exercised");
      errors++;
    end

    for (int s = 0; s < NUM_TILE_SLOTS; s++) begin
      if (issued_sets[s] == 0 || issued_clears[s] == 0) begin
        $display("ERROR: slot %0d: tile_issued set %0d times and cleared %0d times", s,
                 issued_sets[s], issued_clears[s]);
        errors++;
      end
    end
    $display(
        "scoreboard: %0d groups issued, %0d retired, %0d tag errors reported, %0d blocked depth cycles",
        issued_groups, retired_groups, error_reports, blocked_cycles);
    if (retired_groups < 1000 || error_reports == 0) begin
      $display("ERROR: too little traffic");
      errors++;
    end
    if (errors == 0) begin
      $display("tb_scoreboard: PASS");
      $finish;
    end else begin
      $display("tb_scoreboard: %0d errors FAIL", errors);
      $fatal(1);
    end
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $display("tb_scoreboard: watchdog expired FAIL");
    $fatal(1);
  end

endmodule
