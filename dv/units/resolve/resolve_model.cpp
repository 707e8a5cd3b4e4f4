// Reference model of tile loads, stores and resolves, written from the surface specification.
// Commands are recorded with their pass and the samples the testbench renders into each tile,
// and replayed in order at the end.
#include <cmath>
#include <cstdint>
#include <cstring>
#include <map>
#include <vector>

#include "svdpi.h"

namespace {

struct Target {
  int enable, format, load_op, store_op;
  uint64_t base, ms_base, pitch, clear;
};
struct Depth {
  int enable, load_op, store_op;
  uint32_t clear;
  uint64_t base, ms_base, pitch;
};
struct Pass {
  int msaa4, tile_w, tile_h, width, height;
  Target target[4];
  Depth depth;
};

struct Write {
  int slot, x, y, s;
  uint64_t value;
};
struct Command {
  int pass, empty, touched, partial, tx, ty;
  std::vector<Write> writes;
};

std::vector<Pass> passes;
Pass pass;
std::vector<Command> commands;
std::map<uint64_t, uint8_t> memory;

uint8_t initial_byte(uint64_t addr) {
  return uint8_t((addr * 2654435761ull) >> 13);
}

uint8_t read_byte(uint64_t addr) {
  auto it = memory.find(addr);
  return it == memory.end() ? initial_byte(addr) : it->second;
}

uint64_t read_bytes(uint64_t addr, int n) {
  uint64_t v = 0;
  for (int i = 0; i < n; i++) v |= uint64_t(read_byte(addr + i)) << (8 * i);
  return v;
}

void write_bytes(uint64_t addr, int n, uint64_t v) {
  for (int i = 0; i < n; i++) memory[addr + i] = uint8_t(v >> (8 * i));
}

int size_of(int format) { return format == 2 ? 8 : 4; }

// Tile contents: slot 0..3 targets, 4 depth; [slot][y][x][s]
typedef std::map<long, uint64_t> Tile;
long key(int slot, int x, int y, int s) { return ((long(slot) * 8192 + y) * 8192 + x) * 4 + s; }

uint64_t sample_address(int slot, int x, int y, int s, bool samples) {
  if (slot == 4) {
    const Depth &d = pass.depth;
    if (pass.msaa4) return d.ms_base + uint64_t(y) * 4 * d.pitch + 16 * uint64_t(x) + 4 * s;
    return d.base + uint64_t(y) * d.pitch + 4 * uint64_t(x);
  }
  const Target &t = pass.target[slot];
  int b = size_of(t.format);
  if (samples) return t.ms_base + uint64_t(y) * 4 * t.pitch + uint64_t(x) * 4 * b + s * b;
  return t.base + uint64_t(y) * t.pitch + uint64_t(x) * b;
}

// RGBA16F in host arithmetic: FP16 to float is exact, float sums round to nearest even and the
// compiler's _Float16 conversion rounds the mean to nearest even
uint16_t resolve_half(const uint16_t x[4]) {
  float value[4];
  for (int s = 0; s < 4; s++) {
    _Float16 h;
    std::memcpy(&h, &x[s], 2);
    value[s] = float(h);
  }
  volatile float pair0 = value[0] + value[1];
  volatile float pair1 = value[2] + value[3];
  volatile float total = pair0 + pair1;
  const float mean = total * 0.25f;
  if (mean != mean) return 0x7E00;
  const _Float16 result = _Float16(mean);
  uint16_t out;
  std::memcpy(&out, &result, 2);
  return out;
}

uint64_t resolve(const uint64_t v[4], int format) {
  if (format == 2) {
    uint64_t out = 0;
    for (int c = 0; c < 4; c++) {
      uint16_t x[4];
      for (int s = 0; s < 4; s++) x[s] = uint16_t(v[s] >> (16 * c));
      out |= uint64_t(resolve_half(x)) << (16 * c);
    }
    return out;
  }
  if (format == 0) {
    uint32_t out = 0;
    for (int c = 0; c < 4; c++) {
      int sum = 0;
      for (int s = 0; s < 4; s++) sum += (v[s] >> (8 * c)) & 255;
      out |= uint32_t((sum + 2) / 4) << (8 * c);
    }
    return out;
  }
  uint32_t out = 0;
  for (int c = 0; c < 3; c++) {
    int sum = 0;
    for (int s = 0; s < 4; s++) sum += (v[s] >> (10 * c)) & 1023;
    out |= uint32_t((sum + 2) / 4) << (10 * c);
  }
  int sum = 0;
  for (int s = 0; s < 4; s++) sum += (v[s] >> 30) & 3;
  out |= uint32_t((sum + 2) / 4) << 30;
  return out;
}

void run_command(const Command &c) {
  pass = passes[c.pass];
  int x0 = c.tx * pass.tile_w, y0 = c.ty * pass.tile_h;
  int samples = pass.msaa4 ? 4 : 1;
  bool last = !c.partial;
  auto in_area = [&](int x, int y) { return x < pass.width && y < pass.height; };
  if (!c.empty) {
    Tile tile;
    // Start of each attachment
    for (int slot = 0; slot < 5; slot++) {
      bool enabled = slot == 4 ? pass.depth.enable : pass.target[slot].enable;
      if (!enabled && slot != 4) continue;
      int load_op = slot == 4 ? pass.depth.load_op : pass.target[slot].load_op;
      bool load = enabled && (c.touched || load_op == 1);
      int bytes = slot == 4 ? 4 : size_of(pass.target[slot].format);
      for (int y = y0; y < y0 + pass.tile_h; y++) {
        for (int x = x0; x < x0 + pass.tile_w; x++) {
          if (!in_area(x, y)) continue;
          for (int s = 0; s < samples; s++) {
            uint64_t v;
            if (load) v = read_bytes(sample_address(slot, x, y, s, pass.msaa4), bytes);
            else v = slot == 4 ? pass.depth.clear : pass.target[slot].clear;
            if (bytes == 4) v &= 0xFFFFFFFFull;
            tile[key(slot, x, y, s)] = v;
          }
        }
      }
    }
    for (const Write &w : c.writes) tile[key(w.slot, w.x, w.y, w.s)] = w.value;
    // Stores
    for (int slot = 0; slot < 5; slot++) {
      if (slot == 4) {
        if (!pass.depth.enable || (last && pass.depth.store_op != 0)) continue;
        for (int y = y0; y < y0 + pass.tile_h; y++)
          for (int x = x0; x < x0 + pass.tile_w; x++)
            if (in_area(x, y))
              for (int s = 0; s < samples; s++)
                write_bytes(sample_address(4, x, y, s, true), 4, tile[key(4, x, y, s)]);
        continue;
      }
      const Target &t = pass.target[slot];
      if (!t.enable) continue;
      int b = size_of(t.format);
      bool own = false, resolved = false;
      if (!last) own = true;
      else if (!pass.msaa4) own = t.store_op != 0;
      else {
        own = t.store_op == 2 || t.store_op == 3;
        resolved = t.store_op == 1 || t.store_op == 3;
      }
      for (int y = y0; y < y0 + pass.tile_h; y++) {
        for (int x = x0; x < x0 + pass.tile_w; x++) {
          if (!in_area(x, y)) continue;
          if (own)
            for (int s = 0; s < samples; s++)
              write_bytes(sample_address(slot, x, y, s, pass.msaa4), b, tile[key(slot, x, y, s)]);
          if (resolved) {
            uint64_t v[4];
            for (int s = 0; s < 4; s++) v[s] = tile[key(slot, x, y, s)];
            write_bytes(sample_address(slot, x, y, 0, false), b, resolve(v, t.format));
          }
        }
      }
    }
    return;
  }
  if (!last) return;
  // Empty tile at 4x: a resolve store of a target whose samples memory holds reads them back
  if (pass.msaa4) {
    for (int slot = 0; slot < 4; slot++) {
      const Target &t = pass.target[slot];
      bool resolved = t.store_op == 1 || t.store_op == 3;
      if (!t.enable || !resolved || !(c.touched || t.load_op == 1)) continue;
      int b = size_of(t.format);
      for (int y = y0; y < y0 + pass.tile_h; y++) {
        for (int x = x0; x < x0 + pass.tile_w; x++) {
          if (!in_area(x, y)) continue;
          uint64_t v[4];
          for (int s = 0; s < 4; s++) v[s] = read_bytes(sample_address(slot, x, y, s, true), b);
          write_bytes(sample_address(slot, x, y, 0, false), b, resolve(v, t.format));
        }
      }
    }
  }
  // Empty untouched tile: clear values to the surfaces named by the store operations
  if (c.touched) return;
  for (int slot = 0; slot < 5; slot++) {
    if (slot == 4) {
      const Depth &d = pass.depth;
      if (!d.enable || d.load_op != 2 || d.store_op != 0) continue;
      for (int y = y0; y < y0 + pass.tile_h; y++)
        for (int x = x0; x < x0 + pass.tile_w; x++)
          if (in_area(x, y))
            for (int s = 0; s < samples; s++)
              write_bytes(sample_address(4, x, y, s, true), 4, d.clear);
      continue;
    }
    const Target &t = pass.target[slot];
    if (!t.enable || t.load_op != 2 || t.store_op == 0) continue;
    int b = size_of(t.format);
    bool own = !pass.msaa4 || t.store_op >= 2;
    bool resolved = pass.msaa4 && (t.store_op == 1 || t.store_op == 3);
    for (int y = y0; y < y0 + pass.tile_h; y++) {
      for (int x = x0; x < x0 + pass.tile_w; x++) {
        if (!in_area(x, y)) continue;
        if (own)
          for (int s = 0; s < samples; s++)
            write_bytes(sample_address(slot, x, y, s, pass.msaa4), b, t.clear);
        if (resolved) {
          const uint64_t v[4] = {t.clear, t.clear, t.clear, t.clear};
          write_bytes(sample_address(slot, x, y, 0, false), b, resolve(v, t.format));
        }
      }
    }
  }
}

}  // namespace

// Pass: {msaa4, tile_w, tile_h, width, height}, then per target {enable, format, load, store,
// base, ms_base, pitch, clear low, clear high}, then depth {enable, load, store, clear, base,
// ms_base, pitch}
extern "C" void resolve_model_pass(const int *cfg) {
  Pass added;
  added.msaa4 = cfg[0];
  added.tile_w = cfg[1];
  added.tile_h = cfg[2];
  added.width = cfg[3];
  added.height = cfg[4];
  for (int t = 0; t < 4; t++) {
    const int *c = cfg + 5 + 9 * t;
    added.target[t] = Target{c[0], c[1], c[2], c[3], uint64_t(uint32_t(c[4])),
                             uint64_t(uint32_t(c[5])), uint64_t(uint32_t(c[6])),
                             uint64_t(uint32_t(c[7])) | uint64_t(uint32_t(c[8])) << 32};
  }
  const int *d = cfg + 41;
  added.depth = Depth{d[0], d[1], d[2], uint32_t(d[3]), uint64_t(uint32_t(d[4])),
                      uint64_t(uint32_t(d[5])), uint64_t(uint32_t(d[6]))};
  passes.push_back(added);
}

// A scenario starts with no pass, no command and memory at its initial contents
extern "C" void resolve_model_reset() {
  passes.clear();
  commands.clear();
  memory.clear();
}

// A command belongs to the pass given last
extern "C" int resolve_model_command(int empty, int touched, int partial, int tx, int ty) {
  commands.push_back(Command{int(passes.size()) - 1, empty, touched, partial, tx, ty, {}});
  return int(commands.size()) - 1;
}

extern "C" void resolve_model_sample(int command, int slot, int x, int y, int s,
                                     long long value) {
  commands[command].writes.push_back(Write{slot, x, y, s, uint64_t(value)});
}

extern "C" void resolve_model_run() {
  for (const Command &c : commands) run_command(c);
}

extern "C" int resolve_model_byte(long long addr) { return read_byte(uint64_t(addr)); }

extern "C" int resolve_model_initial(long long addr) { return initial_byte(uint64_t(addr)); }
