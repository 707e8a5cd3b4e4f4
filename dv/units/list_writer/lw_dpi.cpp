// Stimulus, memory model and checks of the list writer testbench
#include <svdpi.h>

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstring>
#include <deque>
#include <map>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "lw_model.h"
#include "verilated.h"

using namespace lw;

namespace {

enum Scenario {
  kRandom = 0,
  kPartial = 1,
  kReset = 2,
  kPerf = 3,
  kErrors = 4,
  kStartup = 5,
  kPause = 6
};

struct TriTruth {
  std::array<uint32_t, kRecordWords> record{};
  std::array<uint32_t, kStateWords> state{};
  int rec_kind = 0;
};

struct PassTruth {
  Pass pass;
  std::map<std::pair<int, int>, std::vector<uint32_t>> lists;
  std::map<std::pair<int, int>, std::vector<uint32_t>> decoded;
  bool check_union = true;
  bool perf = false;
  std::string name;
  int tris = 0;
  uint64_t beats = 0;
  uint64_t first_cycle = 0;
  uint64_t last_cycle = 0;
  uint64_t bus_bytes = 0;
  uint64_t strobe_bytes = 0;
  uint64_t writes = 0;
  uint64_t partial_writes = 0;
};

struct PendingWrite {
  uint64_t line;
  int tag;
  Line data;
  uint64_t strb;
  uint64_t due;
  int resp;
};

struct Bench {
  std::mt19937_64 rng;
  int scenario = kRandom;
  int state_bits = 0;
  Model *model = nullptr;
  Memory actual;

  std::deque<Item> beats;
  std::deque<Pass> passes;
  std::deque<std::array<uint32_t, kStateWords>> states;
  std::deque<uint64_t> state_seqs;
  std::deque<uint64_t> pause_seqs;
  uint64_t next_seq = 0;
  std::array<uint32_t, kStateWords> gen_state{};
  int passes_planned = 0;
  int passes_made = 0;
  uint32_t next_uid = 1;
  uint64_t next_ring = 0x1000000000ull;

  std::map<uint32_t, TriTruth> tris;
  std::map<uint64_t, PassTruth> truth;  // by ring base
  std::deque<uint64_t> accepted_rings;
  std::set<uint64_t> inject_rings;

  std::vector<PendingWrite> pending;
  std::set<int> tags_in_flight;
  uint64_t cycle = 0;
  int lat_min = 1;
  int lat_max = 200;
  // Every hold_every-th write has its response held back hold_cycles clocks longer
  uint64_t hold_every = 0;
  uint64_t hold_cycles = 0;
  uint64_t writes_seen = 0;
  uint64_t writes_held = 0;
  int errors = 0;
  int jobs_checked = 0;
  double strip_bytes = -1;

  uint64_t rand(uint64_t n) { return n ? rng() % n : 0; }
  bool chance(int pct) { return int(rand(100)) < pct; }

  void error(const std::string &msg) {
    if (errors < 40) printf("ERROR: %s\n", msg.c_str());
    errors++;
  }

  std::array<uint32_t, kStateWords> random_state() {
    std::array<uint32_t, kStateWords> s{};
    for (int i = 0; i < kStateWords; i++) s[size_t(i)] = uint32_t(rng());
    for (int b = state_bits; b < kStateWords * 32; b++) s[size_t(b / 32)] &= ~(1u << (b % 32));
    return s;
  }

  // ------------------------------------------------------------------------------------------
  // Stream generation
  // ------------------------------------------------------------------------------------------

  void push_state() {
    Item it;
    it.kind = kState;
    it.first = it.last = true;
    gen_state = random_state();
    it.state = gen_state;
    it.seq = next_seq++;
    it.pause = scenario == kPause && chance(10);
    if (it.pause) pause_seqs.push_back(it.seq);
    beats.push_back(it);
    states.push_back(gen_state);
    state_seqs.push_back(it.seq);
  }

  // Beats of one primitive from its bin set, walked in 2x2 steps from the box's top-left bin
  void push_tri(PassTruth &pt, const std::set<std::pair<int, int>> &bins, int bx0, int by0,
                int bx1, int by1, int bins_x, int bins_y) {
    uint32_t uid = next_uid++;
    TriTruth t;
    // The front end sends screen-path records only for now, so the measured passes use them
    t.rec_kind = (scenario != kPerf && chance(15)) ? 1 : 0;
    for (int i = 0; i < kRecordWords; i++) t.record[size_t(i)] = uint32_t(rng());
    t.record[0] = uid;
    t.state = gen_state;
    tris[uid] = t;

    std::vector<std::array<Hit, 4>> steps;
    for (int y = by0; y <= by1; y += 2) {
      for (int x = bx0; x <= bx1; x += 2) {
        std::array<Hit, 4> step{};
        bool any = false;
        for (int s = 0; s < 4; s++) {
          int hx = x + (s & 1);
          int hy = y + (s >> 1);
          if (hx > bx1 || hy > by1 || !bins.count({hx, hy})) continue;
          step[size_t(s)] = {true, hx, hy};
          any = true;
          if (hx < bins_x && hy < bins_y) pt.lists[{hx, hy}].push_back(uid);
        }
        if (any) steps.push_back(step);
      }
    }
    if (steps.empty()) steps.push_back({});
    for (size_t i = 0; i < steps.size(); i++) {
      Item it;
      it.kind = kTri;
      it.first = i == 0;
      it.last = i + 1 == steps.size();
      it.rec_kind = t.rec_kind;
      it.record = t.record;
      it.hit = steps[i];
      it.uid = uid;
      it.seq = next_seq++;
      it.pause = scenario == kPause && i == 0 && rand(150) == 0;
      if (it.pause) pause_seqs.push_back(it.seq);
      beats.push_back(it);
    }
    pt.tris++;
  }

  // Bins a triangle overlaps, tested at each bin's most positive corner
  static std::set<std::pair<int, int>> tri_bins(const double *vx, const double *vy, int bins_x,
                                                int bins_y, int &bx0, int &by0, int &bx1,
                                                int &by1) {
    double area = (vx[1] - vx[0]) * (vy[2] - vy[0]) - (vy[1] - vy[0]) * (vx[2] - vx[0]);
    double sign = area >= 0 ? 1.0 : -1.0;
    double minx = std::min({vx[0], vx[1], vx[2]}), maxx = std::max({vx[0], vx[1], vx[2]});
    double miny = std::min({vy[0], vy[1], vy[2]}), maxy = std::max({vy[0], vy[1], vy[2]});
    bx0 = std::max(0, int(std::floor(minx / 32)));
    by0 = std::max(0, int(std::floor(miny / 32)));
    bx1 = std::min(bins_x - 1, int(std::floor(maxx / 32)));
    by1 = std::min(bins_y - 1, int(std::floor(maxy / 32)));
    std::set<std::pair<int, int>> out;
    for (int y = by0; y <= by1; y++) {
      for (int x = bx0; x <= bx1; x++) {
        bool inside = true;
        for (int e = 0; e < 3; e++) {
          int j = (e + 1) % 3;
          double a = -(vy[j] - vy[e]) * sign;
          double b = (vx[j] - vx[e]) * sign;
          double px = a > 0 ? x * 32.0 + 32 : x * 32.0;
          double py = b > 0 ? y * 32.0 + 32 : y * 32.0;
          if (a * (px - vx[e]) + b * (py - vy[e]) < 0) inside = false;
        }
        if (inside) out.insert({x, y});
      }
    }
    return out;
  }

  uint32_t header_bytes(int w, int h) {
    int bx = (w + 31) / 32, by = (h + 31) / 32;
    return uint32_t((bx * by * 8 + 63) / 64 * 64);
  }

  static uint32_t chunk_bytes(uint32_t count) {
    uint32_t bytes = 0;
    for (int k = 0; count > 0; k++) {
      uint32_t size = std::min<uint32_t>(64u << std::min(k, 4), 1024u);
      bytes += size;
      count -= std::min(count, size / 4 - 1);
    }
    return bytes;
  }

  void make_pass() {
    int idx = passes_made++;
    Pass p;
    bool large = idx & 1;
    int tri_count = 0;
    int order = int(rand(3));
    std::string name = "random";
    bool perf = false;
    bool check_union = true;
    int ring_mode = 0;  // 0 ample, 1 tight (partial renders), 2 headers only, 3 one state record
    bool outside_hits = false;

    switch (scenario) {
      case kPartial:
        ring_mode = 1;
        tri_count = 150 + int(rand(250));
        name = "partial";
        break;
      case kReset:
        // Half the passes render partially, so resets also land in partial renders
        ring_mode = idx & 1;
        tri_count = ring_mode ? 150 + int(rand(250)) : int(rand(large ? 400 : 120));
        name = "reset";
        break;
      case kPerf:
        perf = true;
        name = idx == 0 ? "strip" : "scattered";
        break;
      case kErrors:
        ring_mode = std::vector<int>{2, 3, 4, 0, 0, 1}[size_t(idx % 6)];
        outside_hits = (idx % 6) == 3;
        if ((idx % 6) == 4) inject_rings.insert(next_ring);
        if (ring_mode >= 2) check_union = false;
        tri_count = 40 + int(rand(60));
        name = "errors";
        break;
      case kStartup:
        tri_count = 60 + int(rand(200));
        name = "startup";
        break;
      case kPause:
        // Every third pass renders partially, so a pause can also follow a partial render
        ring_mode = (idx % 3) == 1 ? 1 : 0;
        tri_count = ring_mode ? 150 + int(rand(250)) : int(rand(large ? 400 : 120));
        name = "pause";
        break;
      default:
        tri_count = int(rand(large ? 400 : 120));
        break;
    }

    // Every fourth pass piles many primitives on a few bins, so lists reach 1 KB chunks
    bool dense = !perf && scenario != kErrors && scenario != kStartup && (idx % 4) == 2;
    if (dense) tri_count = 500 + int(rand(400));

    // The startup areas take turns: small, the whole bin table, medium, and two bins of one
    // combining slot
    int shape = scenario == kStartup ? idx % 4 : -1;
    if (perf) {
      p.width = 1920;
      p.height = idx == 0 ? 256 : 1080;
    } else if (shape == 1) {
      p.width = 4096;
      p.height = 2048;
    } else if (shape == 3) {
      p.width = 1024;
      p.height = 128;
    } else if (dense) {
      p.width = 1 + int(rand(96));
      p.height = 1 + int(rand(96));
    } else if (large) {
      p.width = 600 + int(rand(1321));
      p.height = 400 + int(rand(681));
    } else {
      p.width = 1 + int(rand(300));
      p.height = 1 + int(rand(300));
    }
    p.order = order;
    p.irq_en = chance(50) ? 1 : 0;
    p.ring_base = next_ring;
    int bins_x = (p.width + 31) / 32, bins_y = (p.height + 31) / 32;

    PassTruth &pt = truth[p.ring_base];
    pt = PassTruth();
    pt.name = name;
    pt.perf = perf;
    pt.check_union = check_union;

    // Beats
    Item begin;
    begin.kind = kPassBegin;
    begin.first = begin.last = true;
    begin.seq = next_seq++;
    beats.push_back(begin);
    size_t begin_index = beats.size() - 1;
    push_state();

    if (scenario == kPerf && idx == 0) {
      // Mesh rows sweeping across the area, two triangles per cell
      const double cell = 10.0, ox = 3.0, oy = 5.0;
      int cols = int((p.width - ox) / cell) - 1, rows = 25;
      for (int r = 0; r < rows; r++) {
        for (int c = 0; c < cols; c++) {
          double x0 = ox + c * cell, y0 = oy + r * cell;
          double ax[3] = {x0, x0 + cell, x0};
          double ay[3] = {y0, y0, y0 + cell};
          double bx[3] = {x0 + cell, x0 + cell, x0};
          double by[3] = {y0, y0 + cell, y0 + cell};
          int b0, c0, b1, c1;
          auto s1 = tri_bins(ax, ay, bins_x, bins_y, b0, c0, b1, c1);
          push_tri(pt, s1, b0, c0, b1, c1, bins_x, bins_y);
          auto s2 = tri_bins(bx, by, bins_x, bins_y, b0, c0, b1, c1);
          push_tri(pt, s2, b0, c0, b1, c1, bins_x, bins_y);
        }
      }
    } else if (scenario == kPerf) {
      for (int i = 0; i < 3000; i++) {
        double cx = double(rand(uint64_t(p.width))), cy = double(rand(uint64_t(p.height)));
        double vx[3], vy[3];
        for (int v = 0; v < 3; v++) {
          vx[v] = cx + double(rand(24)) - 12;
          vy[v] = cy + double(rand(24)) - 12;
        }
        int b0, c0, b1, c1;
        auto s = tri_bins(vx, vy, bins_x, bins_y, b0, c0, b1, c1);
        push_tri(pt, s, b0, c0, b1, c1, bins_x, bins_y);
      }
    } else {
      bool cover_all = ring_mode == 1 || shape == 1 || chance(10);
      if (shape == 3) {
        // Bins (26,0) and (0,2) share bank 0 and combining slot 13, so each entry evicts the
        // other's open line and a full chunk links from a line that is no longer open
        const std::set<std::pair<int, int>> first_bin = {{26, 0}}, second_bin = {{0, 2}};
        for (int i = 0; i < 40; i++) {
          push_tri(pt, first_bin, 26, 0, 26, 0, bins_x, bins_y);
          push_tri(pt, second_bin, 0, 2, 0, 2, bins_x, bins_y);
        }
      }
      for (int i = 0; i < tri_count; i++) {
        if (i > 0 && chance(8)) push_state();
        int w = chance(10) ? 1 + int(rand(8)) : 1 + int(rand(3));
        int h = chance(10) ? 1 + int(rand(8)) : 1 + int(rand(3));
        int x0 = int(rand(uint64_t(bins_x))), y0 = int(rand(uint64_t(bins_y)));
        if (cover_all && i == 0) {
          w = bins_x;
          h = bins_y;
          x0 = y0 = 0;
        }
        int x1 = std::min(bins_x - 1 + (outside_hits ? 2 : 0), x0 + w - 1);
        int y1 = std::min(bins_y - 1 + (outside_hits ? 2 : 0), y0 + h - 1);
        std::set<std::pair<int, int>> s;
        bool none = chance(5);
        for (int y = y0; y <= y1; y++) {
          for (int x = x0; x <= x1; x++) {
            if (!none && (i == 0 || !chance(25))) s.insert({x, y});
          }
        }
        push_tri(pt, s, x0, y0, x1, y1, bins_x, bins_y);
        // A state change right after the screen-covering first draw
        if (cover_all && i == 0) push_state();
      }
    }

    Item end;
    end.kind = kPassEnd;
    end.first = end.last = true;
    end.seq = next_seq++;
    end.pause = scenario == kPause;
    if (end.pause) pause_seqs.push_back(end.seq);
    beats.push_back(end);

    // Ring size from the content
    uint32_t hdr = header_bytes(p.width, p.height);
    uint32_t states_n = 0, tri_n = 0, chunks = 0;
    for (size_t i = begin_index; i < beats.size(); i++) {
      if (beats[i].kind == kState) states_n++;
      if (beats[i].kind == kTri && beats[i].first) tri_n++;
    }
    for (auto &kv : pt.lists) chunks += chunk_bytes(uint32_t(kv.second.size()));
    uint32_t minimum = hdr + 64 + 128 + 64u * uint32_t(bins_x * bins_y);
    switch (ring_mode) {
      case 1:
        p.ring_size = minimum + 4 * uint32_t(rand(1024));
        break;
      case 2:
        p.ring_size = hdr > 64 ? hdr - 64 + 4 * uint32_t(rand(16)) : 4 * uint32_t(rand(16));
        break;
      case 3:
        p.ring_size = hdr + 64 + 4 * uint32_t(rand(16));
        break;
      case 4:
        p.ring_size = hdr + 64 * 3 + 64 * 2;
        break;
      default:
        p.ring_size = hdr + 64 * (states_n + 2 * tri_n) + chunks + 64 * uint32_t(rand(64));
        break;
    }
    beats[begin_index].pass = p;
    passes.push_back(p);
    pt.pass = p;
    next_ring += (uint64_t(p.ring_size) + 0x10000) & ~0xffffull;
  }

  // A paused stream makes its next pass only once the last one has gone, so that no pass or
  // state of a later packet waits at a side port during a pause
  void refill() {
    if (scenario == kPause) {
      if (beats.empty() && passes_made < passes_planned) make_pass();
      return;
    }
    while (beats.size() < 64 && passes_made < passes_planned) make_pass();
  }

  // ------------------------------------------------------------------------------------------
  // Checks at a job
  // ------------------------------------------------------------------------------------------

  void check_job(const Pass &got, uint32_t job_id, int first, int partial, int last, int err) {
    if (model->jobs.empty()) {
      error("job " + std::to_string(job_id) + " handed over but none expected");
      return;
    }
    JobExpect exp = model->jobs.front();
    model->jobs.pop_front();
    jobs_checked++;
    std::string tag = "job " + std::to_string(exp.job_id);
    if (job_id != exp.job_id) error(tag + ": job_id " + std::to_string(job_id));
    if (first != int(exp.first)) error(tag + ": first_of_pass " + std::to_string(first));
    if (partial != int(exp.partial)) error(tag + ": partial " + std::to_string(partial));
    if (last != int(exp.last)) error(tag + ": last_of_pass " + std::to_string(last));
    if (err != int(exp.error)) error(tag + ": error " + std::to_string(err));
    if (got.ring_base != exp.pass.ring_base || got.ring_size != exp.pass.ring_size ||
        got.width != exp.pass.width || got.height != exp.pass.height ||
        got.order != exp.pass.order) {
      error(tag + ": pass fields differ");
    }

    // Ring image
    uint64_t base_line = exp.pass.ring_base / 64;
    int mismatches = 0;
    for (uint32_t l = 0; l < exp.compare_lines; l++) {
      const Line &a = actual.line(base_line + l);
      const Line &e = exp.image[l];
      if (a != e) {
        if (mismatches < 4) {
          int b = 0;
          while (a[size_t(b)] == e[size_t(b)]) b++;
          char buf[200];
          snprintf(buf, sizeof buf, "%s: ring line %u byte %d is %02x, expected %02x", tag.c_str(), l,
                   b, a[size_t(b)], e[size_t(b)]);
          error(buf);
        }
        mismatches++;
      }
    }
    if (mismatches > 4) error(tag + ": " + std::to_string(mismatches) + " ring lines differ");

    // Lists decoded from memory
    auto it = truth.find(exp.pass.ring_base);
    if (it == truth.end()) return;
    if (exp.pass.ring_size < header_bytes(exp.pass.width, exp.pass.height)) {
      if (exp.last) truth.erase(it);
      return;
    }
    PassTruth &pt = it->second;
    {
      auto dword = [&](uint32_t off) { return actual.dword(exp.pass.ring_base + off); };
      Decoded d = decode(exp.pass, dword);
      for (auto &e : d.errors) error(tag + ": " + e);
      int bins_x = (exp.pass.width + 31) / 32, bins_y = (exp.pass.height + 31) / 32;
      auto order = bin_order(bins_x, bins_y, exp.pass.order);
      for (size_t i = 0; i < order.size() && i < d.record_lines.size(); i++) {
        for (size_t e = 0; e < d.record_lines[i].size(); e++) {
          uint32_t rl = d.record_lines[i][e];
          uint32_t uid = dword(rl * 64);
          auto tt = tris.find(uid);
          if (tt == tris.end()) {
            error(tag + ": entry points to a line without a known record");
            continue;
          }
          if (d.kinds[i][e] != tt->second.rec_kind) error(tag + ": entry kind differs");
          check_record(tag, exp.pass, rl, tt->second);
          pt.decoded[order[i]].push_back(uid);
        }
      }
    }
    if (exp.last) {
      if (pt.check_union) {
        int bad = 0;
        std::set<std::pair<int, int>> keys;
        for (auto &kv : pt.lists) keys.insert(kv.first);
        for (auto &kv : pt.decoded) keys.insert(kv.first);
        for (auto &k : keys) {
          if (pt.lists[k] != pt.decoded[k]) {
            if (bad < 3) {
              error(tag + ": bin (" + std::to_string(k.first) + "," + std::to_string(k.second) +
                    ") lists " + std::to_string(pt.decoded[k].size()) + " primitives, expected " +
                    std::to_string(pt.lists[k].size()));
            }
            bad++;
          }
        }
      }
      if (pt.perf) report_perf(pt);
      truth.erase(it);
    }
  }

  void check_record(const std::string &tag, const Pass &pass, uint32_t rec_line,
                    const TriTruth &t) {
    uint64_t base = pass.ring_base + uint64_t(rec_line) * 64;
    int lsb = t.rec_kind ? kHomogStateLineLsb : kScreenStateLineLsb;
    uint32_t state_line = 0;
    for (int b = 0; b < kRingLineBits; b++) {
      int bit = lsb + b;
      uint32_t w = actual.dword(base + uint64_t(bit / 32) * 4);
      state_line |= ((w >> (bit % 32)) & 1u) << b;
    }
    int words = t.rec_kind ? 32 : 16;
    for (int w = 0; w < words; w++) {
      uint32_t got = actual.dword(base + uint64_t(w) * 4);
      uint32_t exp = t.record[size_t(w)];
      for (int b = 0; b < kRingLineBits; b++) {
        int bit = lsb + b;
        if (bit / 32 == w) {
          uint32_t m = 1u << (bit % 32);
          exp = (exp & ~m) | (((state_line >> b) & 1u) ? m : 0u);
        }
      }
      if (got != exp) {
        error(tag + ": record of primitive " + std::to_string(t.record[0]) + " differs in dword " +
              std::to_string(w));
        return;
      }
    }
    uint64_t sbase = pass.ring_base + uint64_t(state_line) * 64;
    if (uint64_t(state_line) * 64 + 64 > pass.ring_size) {
      error(tag + ": state line outside the ring");
      return;
    }
    for (int w = 0; w < 16; w++) {
      uint32_t exp = w < kStateWords ? t.state[size_t(w)] : 0u;
      if (actual.dword(sbase + uint64_t(w) * 4) != exp) {
        error(tag + ": state record of primitive " + std::to_string(t.record[0]) + " differs");
        return;
      }
    }
  }

  void report_perf(const PassTruth &pt) {
    double cycles = double(pt.last_cycle - pt.first_cycle + 1);
    double per_tri = double(pt.bus_bytes) / std::max(1, pt.tris);
    size_t entries = 0;
    for (auto &kv : pt.lists) entries += kv.second.size();
    printf("perf %-9s: %.2f bin hits per triangle\n", pt.name.c_str(), double(entries) / std::max(1, pt.tris));
    printf("perf %-9s: %llu line writes with partial strobes\n", pt.name.c_str(),
           (unsigned long long)pt.partial_writes);
    printf("perf %-9s: %d triangles, %llu line writes, %.1f B/triangle on the bus, %.1f B/triangle "
           "of strobes, %.3f beats/clock\n",
           pt.name.c_str(), pt.tris, (unsigned long long)pt.writes, per_tri,
           double(pt.strobe_bytes) / std::max(1, pt.tris), double(pt.beats) / cycles);
    uint64_t needed = model->lines_needed[pt.pass.ring_base];
    printf("perf %-9s: the ring layout needs %llu line writes, %.1f B/triangle\n", pt.name.c_str(),
           (unsigned long long)needed, double(needed) * 64.0 / std::max(1, pt.tris));
    // A sweeping strip must leave no line to be written twice
    if (pt.name == "strip" && pt.writes > needed) {
      error("strip takes " + std::to_string(pt.writes) + " line writes, the layout needs " +
            std::to_string(needed));
    }
    if (pt.name == "strip") strip_bytes = per_tri;
  }

  PassTruth *ring_of(uint64_t line) {
    for (auto base : accepted_rings) {
      auto it = truth.find(base);
      if (it == truth.end()) continue;
      const Pass &p = it->second.pass;
      if (line >= p.ring_base / 64 && line < (p.ring_base + p.ring_size) / 64) return &it->second;
    }
    return nullptr;
  }
};

Bench *g = nullptr;

void to_words(const svBitVecVal *v, uint32_t *out, int n) {
  for (int i = 0; i < n; i++) out[i] = v[i];
}

}  // namespace

extern "C" {

void lw_init(int seed, int scenario, int passes, int state_bits, int lat_min, int lat_max,
             int screen_lsb, int homog_lsb) {
  g = new Bench();
  g->rng.seed(uint64_t(seed) * 7919u + uint64_t(scenario));
  g->scenario = scenario;
  g->passes_planned = passes;
  g->state_bits = state_bits;
  g->lat_min = lat_min;
  g->lat_max = lat_max;
  auto plusarg = [](const char *prefix) -> uint64_t {
    const std::string match = Verilated::commandArgsPlusMatch(prefix);
    return match.empty() ? 0 : std::stoull(match.substr(std::strlen(prefix) + 1));
  };
  g->hold_every = plusarg("hold_every=");
  g->hold_cycles = plusarg("hold_cycles=");
  g->model = new Model(state_bits);
  if (screen_lsb != kScreenStateLineLsb || homog_lsb != kHomogStateLineLsb) {
    g->error("record layout differs from the model's");
  }
}

int lw_peek_beat(int *kind, int *first, int *last, int *rec_kind, svBitVecVal *record,
                 svBitVecVal *hits) {
  g->refill();
  if (g->beats.empty()) return 0;
  const Item &it = g->beats.front();
  *kind = it.kind;
  *first = it.first;
  *last = it.last;
  *rec_kind = it.rec_kind;
  for (int i = 0; i < kRecordWords; i++) record[i] = it.record[size_t(i)];
  uint64_t h = 0;
  for (int i = 0; i < 4; i++) {
    const Hit &x = it.hit[size_t(i)];
    uint64_t v = (uint64_t(x.valid) << 14) | (uint64_t(x.bx & 0x7f) << 7) | uint64_t(x.by & 0x7f);
    h |= v << (15 * i);
  }
  hits[0] = uint32_t(h);
  hits[1] = uint32_t(h >> 32);
  return 1;
}

void lw_pop_beat(long long cycle) {
  Item it = g->beats.front();
  g->beats.pop_front();
  if (it.kind == kPassBegin) {
    g->accepted_rings.push_front(it.pass.ring_base);
    if (g->accepted_rings.size() > 2) g->accepted_rings.pop_back();
    auto t = g->truth.find(it.pass.ring_base);
    if (t != g->truth.end()) t->second.first_cycle = uint64_t(cycle);
    g->model->accept(it);
    // The first write of this ring will carry SLVERR, so its first job reports an error
    if (g->inject_rings.count(it.pass.ring_base)) g->model->mark_error();
    return;
  }
  if (it.kind == kTri && !g->accepted_rings.empty()) {
    auto t = g->truth.find(g->accepted_rings.front());
    if (t != g->truth.end()) {
      t->second.beats++;
      t->second.last_cycle = uint64_t(cycle);
    }
  }
  g->model->accept(it);
}

int lw_peek_pass(int *width, int *height, long long *base, int *size, int *order, int *irq_en) {
  g->refill();
  if (g->passes.empty()) return 0;
  const Pass &p = g->passes.front();
  *width = p.width;
  *height = p.height;
  *base = (long long)p.ring_base;
  *size = int(p.ring_size);
  *order = p.order;
  *irq_en = p.irq_en;
  return 1;
}

void lw_pop_pass() { g->passes.pop_front(); }

int lw_peek_state(svBitVecVal *state) {
  g->refill();
  if (g->states.empty()) return 0;
  // The state of a packet behind a pause is not parsed yet
  if (!g->pause_seqs.empty() && g->state_seqs.front() >= g->pause_seqs.front()) return 0;
  for (int i = 0; i < kStateWords; i++) state[i] = g->states.front()[size_t(i)];
  return 1;
}

void lw_pop_state() {
  g->states.pop_front();
  g->state_seqs.pop_front();
}

// Whether the source holds the next beat back, and the end of that hold
int lw_beat_paused() {
  g->refill();
  return !g->beats.empty() && g->beats.front().pause;
}

void lw_resume() {
  g->beats.front().pause = false;
  g->pause_seqs.pop_front();
}

void lw_mem_write(long long line, int tag, const svBitVecVal *data, const svBitVecVal *strb) {
  PendingWrite w;
  w.line = uint64_t(line);
  w.tag = tag;
  for (int i = 0; i < 64; i++) w.data[size_t(i)] = uint8_t(data[i / 4] >> (8 * (i % 4)));
  w.strb = uint64_t(strb[0]) | uint64_t(strb[1]) << 32;
  w.due = g->cycle + uint64_t(g->lat_min) + g->rand(uint64_t(g->lat_max - g->lat_min + 1));
  w.resp = 0;
  if (g->hold_every != 0 && ++g->writes_seen % g->hold_every == 0) {
    w.due += g->hold_cycles;
    g->writes_held++;
  }
  if (g->tags_in_flight.count(tag)) g->error("write tag " + std::to_string(tag) + " reused in flight");
  g->tags_in_flight.insert(tag);
  PassTruth *pt = g->ring_of(w.line);
  if (!pt) {
    char buf[100];
    snprintf(buf, sizeof buf, "write to line %llx outside the rings in use", (unsigned long long)line);
    g->error(buf);
  } else {
    pt->writes++;
    pt->bus_bytes += 64;
    pt->strobe_bytes += uint64_t(__builtin_popcountll(w.strb));
    if (~w.strb != 0) pt->partial_writes++;
    if (g->inject_rings.count(pt->pass.ring_base)) {
      w.resp = 2;
      g->inject_rings.erase(pt->pass.ring_base);
    }
  }
  if (w.strb == 0) g->error("write without strobes");
  g->pending.push_back(w);
}

// One clock of the memory model: returns 1 with a B response when one is due
int lw_mem_tick(int *tag, int *resp) {
  g->cycle++;
  std::vector<size_t> due;
  for (size_t i = 0; i < g->pending.size(); i++) {
    if (g->pending[i].due <= g->cycle) due.push_back(i);
  }
  if (due.empty()) return 0;
  size_t pick = due[g->rand(due.size())];
  PendingWrite w = g->pending[pick];
  g->pending.erase(g->pending.begin() + long(pick));
  g->actual.write(w.line, w.data, w.strb);
  g->tags_in_flight.erase(w.tag);
  *tag = w.tag;
  *resp = w.resp;
  return 1;
}

int lw_outstanding() { return int(g->pending.size()); }

void lw_job(long long base, int size, int width, int height, int order, int job_id, int first,
            int partial, int last, int err) {
  Pass p;
  p.ring_base = uint64_t(base);
  p.ring_size = uint32_t(size);
  p.width = width;
  p.height = height;
  p.order = order;
  g->check_job(p, uint32_t(job_id), first, partial, last, err);
}

// Reset of the block: the stream, the model and the memory system start again
void lw_reset() {
  g->beats.clear();
  g->passes.clear();
  g->states.clear();
  g->state_seqs.clear();
  g->pause_seqs.clear();
  g->gen_state.fill(0);
  g->model->reset();
  g->pending.clear();
  g->tags_in_flight.clear();
  g->truth.clear();
  g->accepted_rings.clear();
  // Traffic goes on after the reset
  g->passes_planned += 2;
}

int lw_done() {
  g->refill();
  return g->beats.empty() && g->passes.empty() && g->states.empty() && g->model->jobs.empty() &&
         g->passes_made >= g->passes_planned;
}

int lw_final(int partials, int partial_irqs, int ring_errors, int resets) {
  if (resets == 0) {
    if (partials != g->model->partials) {
      g->error("partial_o pulsed " + std::to_string(partials) + " times, expected " +
               std::to_string(g->model->partials));
    }
    if (partial_irqs != g->model->partial_irqs) {
      g->error("partial_irq_o pulsed " + std::to_string(partial_irqs) + " times, expected " +
               std::to_string(g->model->partial_irqs));
    }
    if (ring_errors != g->model->ring_errors) {
      g->error("ring_error_o pulsed " + std::to_string(ring_errors) + " times, expected " +
               std::to_string(g->model->ring_errors));
    }
  }
  if (g->jobs_checked == 0) g->error("no job was checked");
  if (g->hold_every != 0) {
    printf("%llu write responses held back %llu clocks\n", (unsigned long long)g->writes_held,
           (unsigned long long)g->hold_cycles);
    if (g->writes_held == 0) g->error("no write response was held back");
  }
  // With +lines_only the strip is judged by its line writes against the ring layout alone
  const bool lines_only = Verilated::commandArgsPlusMatch("lines_only")[0] != '\0';
  if (g->scenario == kPerf) {
    // The strip's writes at one triangle per two clocks must fit what the two 32-byte write
    // channels take with ready high 70% of the time
    constexpr double kWriteCapacity = 2 * 32 * 0.7;
    constexpr double kTrianglesPerClock = 0.5;
    constexpr double kStripBudget = kWriteCapacity / kTrianglesPerClock;
    if (g->strip_bytes < 0) {
      g->error("the strip pass was not measured");
    } else {
      printf("perf strip    : %.1f B/clock at %.1f triangles per clock, write capacity %.1f "
             "B/clock, so at most %.1f B/triangle\n",
             g->strip_bytes * kTrianglesPerClock, kTrianglesPerClock, kWriteCapacity,
             kStripBudget);
      if (g->strip_bytes > kStripBudget && !lines_only) {
        char text[96];
        snprintf(text, sizeof text, "strip writes %.1f B per triangle, over %.1f", g->strip_bytes,
                 kStripBudget);
        g->error(text);
      }
    }
  }
  printf("jobs checked %d, partial renders %d, ring errors %d\n", g->jobs_checked,
         g->model->partials, g->model->ring_errors);
  return g->errors;
}

}  // extern "C"
