// Memory image, ring builder and reference list walker shared by the tile scheduler and fetcher tests

package tb_tile_pkg;

  import dm_tbr_pkg::*;

  typedef logic [LINE_ADDR_W-1:0] line_addr_t;

  // Memory image by line address; untouched lines read as a fixed pattern
  logic [LINE_W-1:0] mem_lines[line_addr_t];
  axi_resp_e mem_errors[line_addr_t];

  function automatic logic [LINE_W-1:0] mem_read(line_addr_t line);
    if (mem_lines.exists(line)) return mem_lines[line];
    return {16{32'hdead_beef}};
  endfunction

  function automatic void mem_write_dword(logic [ADDR_W-1:0] addr, logic [31:0] value);
    line_addr_t line;
    logic [LINE_W-1:0] data;
    line = addr[ADDR_W-1:LINE_SHIFT];
    data = mem_read(line);
    data[32*addr[5:2]+:32] = value;
    mem_lines[line] = data;
  endfunction

  function automatic void mem_clear();
    mem_lines.delete();
    mem_errors.delete();
  endfunction

  function automatic logic [LINE_W-1:0] random_line();
    logic [LINE_W-1:0] data;
    for (int i = 0; i < LINE_W / 32; i++) data[32*i+:32] = $urandom;
    return data;
  endfunction

  // One expected primitive
  typedef struct {
    record_kind_e kind;
    logic [1023:0] record;
    be_state_t state;
  } exp_prim_t;

  typedef struct {
    int unsigned record;
    logic bad_line;
  } entry_ref_t;

  typedef struct {
    record_kind_e kind;
    int unsigned line;
    logic [1023:0] data;
    int unsigned state;
    int unsigned state_line;
    logic written;
  } rec_info_t;

  // Builds one job's ring the way the list writer lays it out
  class ring_builder;
    logic [ADDR_W-1:0] base;
    int unsigned size;
    int unsigned bin_total;
    int unsigned bump;
    // Per bin: entries and chunk offsets
    int unsigned entries[][$];
    int unsigned chunks[][$];
    rec_info_t records[$];
    be_state_t states[$];
    int unsigned state_lines[$];
    int unsigned cur_state;
    logic have_state;
    logic [31:0] bad_head[int unsigned];
    logic [31:0] bad_next[int unsigned];
    int unsigned bad_seq;

    function new(logic [ADDR_W-1:0] base_i, int unsigned size_i, int unsigned bins_i);
      base = base_i;
      size = size_i;
      bin_total = bins_i;
      bump = ((bin_total * 8 + 63) / 64) * 64;
      entries = new[bin_total];
      chunks = new[bin_total];
      have_state = 0;
      bad_seq = 0;
    endfunction

    function automatic int unsigned alloc(int unsigned bytes);
      int unsigned at;
      at = bump;
      bump += bytes;
      if (bump > size) $fatal(1, "ring_builder: ring of %0d bytes too small", size);
      return at;
    endfunction

    // An offset outside the ring, different for every call
    function automatic int unsigned bad_offset();
      bad_seq++;
      return size + 64 * bad_seq + 64 * $urandom_range(0, 3) * 4096;
    endfunction

    function automatic void new_state();
      be_state_t s;
      logic [LINE_W-1:0] line;
      line = random_line();
      s = be_state_t'(line[$bits(be_state_t)-1:0]);
      states.push_back(s);
      state_lines.push_back(0);
      cur_state  = states.size() - 1;
      have_state = 0;
    endfunction

    // Adds a primitive to the given bin_total; returns its record index
    function automatic int unsigned add_prim(record_kind_e kind, int unsigned hit_bins[$]);
      rec_info_t r;
      logic [LINE_W-1:0] l0;
      logic [LINE_W-1:0] l1;
      if (!have_state) begin
        state_lines[cur_state] = alloc(64) / 64;
        have_state = 1;
      end
      r.kind = kind;
      r.line = alloc(kind == REC_HOMOGENEOUS ? 128 : 64) / 64;
      r.state = cur_state;
      r.state_line = state_lines[cur_state];
      r.written = 1;
      l0 = random_line();
      l1 = random_line();
      r.data = {l1, l0};
      foreach (hit_bins[i]) append(hit_bins[i], records.size());
      records.push_back(r);
      return records.size() - 1;
    endfunction

    function automatic int unsigned chunk_capacity(int unsigned k);
      return (k >= 4 ? 1024 : (64 << k)) / 4 - 1;
    endfunction

    function automatic void append(int unsigned bin, int unsigned rec);
      int unsigned used;
      int unsigned cap;
      int unsigned k;
      used = entries[bin].size();
      k = 0;
      cap = 0;
      while (used >= cap + chunk_capacity(
          k
      ) && k < chunks[bin].size()) begin
        cap += chunk_capacity(k);
        k++;
      end
      if (k == chunks[bin].size()) begin
        chunks[bin].push_back(alloc(k >= 4 ? 1024 : 64 << k));
      end
      entries[bin].push_back(rec);
    endfunction

    // Writes the records, states, chunks and headers into the memory image
    function automatic void write_out();
      foreach (states[s]) begin
        state_record_t sr;
        sr = '0;
        sr.state = states[s];
        if (state_lines[s] != 0)
          mem_lines[base[ADDR_W-1:LINE_SHIFT]+LINE_ADDR_W'(state_lines[s])] = sr;
      end
      foreach (records[i]) begin
        screen_record_t sr;
        homog_record_t  hr;
        if (!records[i].written) continue;
        if (records[i].kind == REC_SCREEN) begin
          sr = records[i].data[511:0];
          sr.state_line = RING_LINE_W'(records[i].state_line);
          sr.kind = REC_SCREEN;
          records[i].data = {512'd0, sr};
          mem_lines[base[ADDR_W-1:LINE_SHIFT]+LINE_ADDR_W'(records[i].line)] = sr;
        end else begin
          hr = records[i].data;
          hr.state_line = RING_LINE_W'(records[i].state_line);
          hr.kind = REC_HOMOGENEOUS;
          records[i].data = hr;
          mem_lines[base[ADDR_W-1:LINE_SHIFT]+LINE_ADDR_W'(records[i].line)] = hr[511:0];
          mem_lines[base[ADDR_W-1:LINE_SHIFT]+LINE_ADDR_W'(records[i].line+1)] = hr[1023:512];
        end
      end
      for (int unsigned b = 0; b < bin_total; b++) begin
        int unsigned pos;
        int unsigned k;
        pos = 0;
        k   = 0;
        foreach (entries[b][e]) begin
          list_entry_t le;
          if (pos == chunk_capacity(k)) begin
            pos = 0;
            k++;
          end
          le = '0;
          le.kind = records[entries[b][e]].kind;
          le.record_line = RING_LINE_W'(records[entries[b][e]].line);
          mem_write_dword(base + ADDR_W'(chunks[b][k] + 4 * pos), le);
          pos++;
        end
        for (int unsigned c = 0; c + 1 < chunks[b].size(); c++) begin
          logic [31:0] next;
          next = chunks[b][c+1];
          if (bad_next.exists(b) && c == 0) next = bad_next[b];
          mem_write_dword(base + ADDR_W'(chunks[b][c] + (c >= 4 ? 1024 : 64 << c) - 4), next);
        end
      end
      for (int unsigned b = 0; b < bin_total; b += 8) begin
        logic [LINE_W-1:0] line;
        line = '0;
        for (int unsigned i = 0; i < 8 && b + i < bin_total; i++) begin
          bin_header_t h;
          h.entry_count = entries[b+i].size();
          h.head_chunk  = chunks[b+i].size() != 0 ? chunks[b+i][0] : 0;
          if (bad_head.exists(b + i)) h.head_chunk = bad_head[b+i];
          line[64*i+:64] = h;
        end
        mem_lines[base[ADDR_W-1:LINE_SHIFT]+LINE_ADDR_W'(b/8)] = line;
      end
    endfunction

    function automatic bin_header_t header(int unsigned b);
      bin_header_t h;
      h.entry_count = entries[b].size();
      h.head_chunk  = chunks[b].size() != 0 ? chunks[b][0] : 0;
      if (bad_head.exists(b)) h.head_chunk = bad_head[b];
      return h;
    endfunction

    function automatic logic line_bad(int unsigned offset);
      line_addr_t line;
      if (offset >= size) return 1;
      line = base[ADDR_W-1:LINE_SHIFT] + LINE_ADDR_W'(offset / 64);
      return mem_errors.exists(line);
    endfunction

    // Reference walk of one bin's list: primitives up to the first one that fails
    function automatic void expect_bin(int unsigned b, ref exp_prim_t prims[$], output logic err,
                                       output logic oor);
      int unsigned pos;
      int unsigned k;
      int unsigned chunk;
      prims.delete();
      err = 0;
      oor = 0;
      pos = 0;
      k = 0;
      chunk = bad_head.exists(b) ? bad_head[b] : (chunks[b].size() != 0 ? chunks[b][0] : 0);
      foreach (entries[b][e]) begin
        rec_info_t r;
        exp_prim_t p;
        if (pos == chunk_capacity(k)) begin
          pos = 0;
          k++;
          chunk = (k == 1 && bad_next.exists(b)) ? bad_next[b] : chunks[b][k];
        end
        if (line_bad((chunk & ~63) + 4 * pos)) begin
          err = 1;
          oor = ((chunk & ~63) + 4 * pos) >= size;
          return;
        end
        r = records[entries[b][e]];
        if (line_bad(r.line * 64)) begin
          err = 1;
          oor = (r.line * 64 >= size);
          return;
        end
        if (r.kind == REC_HOMOGENEOUS && line_bad(r.line * 64 + 64)) begin
          err = 1;
          oor = (r.line * 64 + 64 >= size);
          return;
        end
        if (line_bad(r.state_line * 64)) begin
          err = 1;
          oor = (r.state_line * 64 >= size);
          return;
        end
        p.kind   = r.kind;
        p.record = r.data;
        p.state  = states[r.state];
        prims.push_back(p);
        pos++;
      end
    endfunction
    // Every out-of-ring line that a walk of the bin might meet
    function automatic void bad_lines(int unsigned b, ref logic [ADDR_W-1:0] bad_addrs[$]);
      if (bad_head.exists(b)) bad_addrs.push_back(base + ADDR_W'(bad_head[b] & ~63));
      if (bad_next.exists(b)) bad_addrs.push_back(base + ADDR_W'(bad_next[b] & ~63));
      foreach (entries[b][e]) begin
        rec_info_t r;
        r = records[entries[b][e]];
        if (r.line * 64 >= size) bad_addrs.push_back(base + ADDR_W'(r.line * 64));
        if (r.state_line * 64 >= size) bad_addrs.push_back(base + ADDR_W'(r.state_line * 64));
      end
    endfunction

    // Pointer faults on one primitive
    function automatic void corrupt_record(int unsigned i);
      records[i].line = bad_offset() / 64;
      records[i].written = 0;
    endfunction

    function automatic void corrupt_state(int unsigned i);
      records[i].state_line = bad_offset() / 64;
    endfunction
  endclass

endpackage
