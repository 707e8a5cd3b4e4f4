// Reference model of the list writer, written from the list and ring specification
#include "lw_model.h"

#include <algorithm>
#include <string>

namespace lw {

uint8_t Memory::background(uint64_t addr) {
  uint64_t x = addr * 0x9e3779b97f4a7c15ull;
  x ^= x >> 29;
  x *= 0xbf58476d1ce4e5b9ull;
  x ^= x >> 32;
  return uint8_t(x);
}

const Line &Memory::line(uint64_t line_addr) {
  auto it = lines.find(line_addr);
  if (it == lines.end()) {
    Line fresh;
    for (int i = 0; i < 64; i++) fresh[i] = background(line_addr * 64 + uint64_t(i));
    it = lines.emplace(line_addr, fresh).first;
  }
  return it->second;
}

void Memory::write(uint64_t line_addr, const Line &data, uint64_t strb) {
  line(line_addr);
  Line &target = lines[line_addr];
  for (int i = 0; i < 64; i++) {
    if ((strb >> i) & 1) target[i] = data[i];
  }
}

uint32_t Memory::dword(uint64_t byte_addr) {
  const Line &l = line(byte_addr / 64);
  int o = int(byte_addr % 64);
  return uint32_t(l[o]) | uint32_t(l[o + 1]) << 8 | uint32_t(l[o + 2]) << 16 |
         uint32_t(l[o + 3]) << 24;
}

std::vector<std::pair<int, int>> bin_order(int bins_x, int bins_y, int order) {
  std::vector<std::pair<int, int>> bins;
  if (order == kMorton) {
    for (int sy = 0; sy < bins_y; sy += 4) {
      for (int sx = 0; sx < bins_x; sx += 4) {
        for (int n = 0; n < 16; n++) {
          int x = sx + ((n & 1) | ((n >> 1) & 2));
          int y = sy + (((n >> 1) & 1) | ((n >> 2) & 2));
          if (x < bins_x && y < bins_y) bins.emplace_back(x, y);
        }
      }
    }
  } else {
    for (int y = 0; y < bins_y; y++) {
      for (int c = 0; c < bins_x; c++) {
        int x = (order == kSerpentine && (y & 1)) ? bins_x - 1 - c : c;
        bins.emplace_back(x, y);
      }
    }
  }
  return bins;
}

static void set_bits(uint32_t *words, int lsb, int width, uint32_t value) {
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1) {
      words[bit / 32] |= mask;
    } else {
      words[bit / 32] &= ~mask;
    }
  }
}

void Model::reset() {
  jobs.clear();
  in_pass_ = false;
  table_.clear();
  cur_state_.fill(0);
  job_id_ = 0;
  job_error_ = false;
  job_lines_.clear();
  drop_ = false;
}

void Model::begin_pass(const Pass &pass) {
  pass_ = pass;
  bins_x_ = (pass.width + 31) / 32;
  bins_y_ = (pass.height + 31) / 32;
  hdr_lines_ = uint32_t((bins_x_ * bins_y_ + 7) / 8);
  end_line_ = pass.ring_size / 64;
  hdr_fits_ = end_line_ >= hdr_lines_;
  max_alloc_ = hdr_fits_ ? hdr_lines_ : 0;
  in_pass_ = true;
  first_job_ = true;
  job_error_ = false;
  drop_ = !hdr_fits_;
  reset_ring();
  if (!hdr_fits_) {
    ring_errors++;
    job_error_ = true;
  }
}

void Model::reset_ring() {
  alloc_ = hdr_lines_;
  table_.clear();
  state_valid_ = false;
  tri_rec_ = false;
  job_has_rec_ = false;
  other_prim_ = false;
}

void Model::write_line(uint32_t ring_line, const Line &data) {
  image.write(pass_.ring_base / 64 + ring_line, data, ~0ull);
  job_lines_.insert(ring_line);
  max_alloc_ = std::max(max_alloc_, ring_line + 1);
}

void Model::write_dword(uint32_t offset, uint32_t value) {
  Line data{};
  int o = int(offset % 64);
  for (int i = 0; i < 4; i++) data[o + i] = uint8_t(value >> (8 * i));
  image.write(pass_.ring_base / 64 + offset / 64, data, 0xfull << o);
  job_lines_.insert(offset / 64);
  max_alloc_ = std::max(max_alloc_, offset / 64 + 1);
}

void Model::end_job(bool partial) {
  if (hdr_fits_) {
    auto bins = bin_order(bins_x_, bins_y_, pass_.order);
    std::vector<uint8_t> bytes(size_t(hdr_lines_) * 64, 0);
    for (size_t i = 0; i < bins.size(); i++) {
      auto it = table_.find(bin_key(bins[i].first, bins[i].second));
      if (it == table_.end() || it->second.count == 0) continue;
      uint32_t head = it->second.head * 64;
      uint32_t count = it->second.count;
      for (int b = 0; b < 4; b++) {
        bytes[i * 8 + size_t(b)] = uint8_t(head >> (8 * b));
        bytes[i * 8 + 4 + size_t(b)] = uint8_t(count >> (8 * b));
      }
    }
    for (uint32_t l = 0; l < hdr_lines_; l++) {
      Line data;
      std::copy(bytes.begin() + l * 64, bytes.begin() + (l + 1) * 64, data.begin());
      write_line(l, data);
    }
  }

  JobExpect job;
  job.pass = pass_;
  job.job_id = job_id_;
  job.first = first_job_;
  job.partial = partial;
  job.last = !partial;
  job.error = job_error_;
  job.compare_lines = std::max(max_alloc_, std::min<uint32_t>(end_line_, 64));
  for (uint32_t l = 0; l < job.compare_lines; l++) {
    job.image.push_back(image.line(pass_.ring_base / 64 + l));
  }
  jobs.push_back(job);
  lines_needed[pass_.ring_base] += job_lines_.size();
  job_lines_.clear();

  table_.clear();
  job_id_++;
  first_job_ = false;
  job_error_ = false;
  if (partial) {
    partials++;
    if (pass_.irq_en) partial_irqs++;
  }
}

void Model::tri_beat(std::vector<HitRef> hits) {
  while (!drop_) {
    size_t n = hits.size();
    bool need_rec = n > 0 && !tri_rec_;
    bool need_state = need_rec && !state_valid_;
    uint32_t rec_lines = need_rec ? uint32_t(need_state) + (rec_kind_ ? 2u : 1u) : 0u;
    uint32_t room = end_line_ - alloc_;
    bool rec_fit = rec_lines <= room;

    // First hit whose chunk does not fit
    size_t fail_at = n;
    uint32_t used = rec_lines;
    if (!rec_fit) {
      fail_at = 0;
    } else {
      for (size_t i = 0; i < n; i++) {
        const Tail &t = table_[bin_key(hits[i].bx, hits[i].by)];
        bool empty = t.count == 0;
        bool full = !empty && t.room == 0;
        if (!(empty || full)) continue;
        uint32_t k = empty ? 0 : std::min<uint32_t>(t.k + 1, 4);
        uint32_t size = 1u << k;
        if (used + size > room) {
          fail_at = i;
          break;
        }
        used += size;
      }
    }
    bool any_fail = fail_at < n;
    bool rec_alloc = need_rec && rec_fit;
    bool other = (!rec_fit || rec_alloc) ? job_has_rec_ : other_prim_;

    // Records
    if (rec_alloc) {
      if (need_state) {
        Line data{};
        for (int i = 0; i < state_bits_; i++) {
          if ((tri_state_[i / 32] >> (i % 32)) & 1) data[i / 8] |= uint8_t(1u << (i % 8));
        }
        write_line(alloc_, data);
        state_valid_ = true;
        state_line_ = alloc_;
      }
      rec_line_ = alloc_ + uint32_t(need_state);
      std::array<uint32_t, kRecordWords> rec = tri_record_;
      set_bits(rec.data(), rec_kind_ ? kHomogStateLineLsb : kScreenStateLineLsb, kRingLineBits,
               state_line_);
      for (uint32_t l = 0; l < (rec_kind_ ? 2u : 1u); l++) {
        Line data;
        for (int i = 0; i < 64; i++) data[i] = uint8_t(rec[l * 16 + uint32_t(i / 4)] >> (8 * (i % 4)));
        write_line(rec_line_ + l, data);
      }
      other_prim_ = job_has_rec_;
      job_has_rec_ = true;
      tri_rec_ = true;
      alloc_ += rec_lines;
    }

    // Entries of the hits in front of the failing one
    for (size_t i = 0; i < fail_at; i++) {
      Tail &t = table_[bin_key(hits[i].bx, hits[i].by)];
      bool empty = t.count == 0;
      bool full = !empty && t.room == 0;
      uint32_t pos = t.slot;
      if (empty || full) {
        uint32_t k = empty ? 0 : std::min<uint32_t>(t.k + 1, 4);
        uint32_t chunk = alloc_;
        alloc_ += 1u << k;
        if (full) write_dword(t.slot * 4, chunk * 64);
        if (empty) t.head = chunk;
        t.k = k;
        t.room = (16u << k) - 2;
        pos = chunk * 16;
      } else {
        t.room--;
      }
      t.count++;
      t.slot = pos + 1;
      write_dword(pos * 4, (uint32_t(rec_kind_) << 26) | rec_line_);
    }

    if (!any_fail) return;
    if (other) {
      end_job(true);
      reset_ring();
      hits.erase(hits.begin(), hits.begin() + long(fail_at));
    } else {
      drop_ = true;
      job_error_ = true;
      ring_errors++;
    }
  }
}

void Model::accept(const Item &item) {
  switch (item.kind) {
    case kPassBegin:
      if (!in_pass_) begin_pass(item.pass);
      break;
    case kState:
      cur_state_ = item.state;
      if (in_pass_) state_valid_ = false;
      break;
    case kPassEnd:
      if (in_pass_) {
        end_job(false);
        in_pass_ = false;
      }
      break;
    default: {
      if (!in_pass_) break;
      if (item.first) {
        tri_rec_ = false;
        tri_state_ = cur_state_;
        tri_record_ = item.record;
        rec_kind_ = item.rec_kind;
      }
      std::vector<HitRef> hits;
      for (int i = 0; i < 4; i++) {
        const Hit &h = item.hit[size_t(i)];
        if (h.valid && h.bx < bins_x_ && h.by < bins_y_) hits.push_back({i, h.bx, h.by});
      }
      tri_beat(hits);
      break;
    }
  }
}

Decoded decode(const Pass &pass, const std::function<uint32_t(uint32_t)> &ring_dword) {
  Decoded out;
  int bins_x = (pass.width + 31) / 32;
  int bins_y = (pass.height + 31) / 32;
  uint32_t hdr_bytes = uint32_t((bins_x * bins_y * 8 + 63) / 64 * 64);
  auto bins = bin_order(bins_x, bins_y, pass.order);
  for (size_t i = 0; i < bins.size(); i++) {
    uint32_t head = ring_dword(uint32_t(i * 8));
    uint32_t count = ring_dword(uint32_t(i * 8 + 4));
    std::vector<uint32_t> lines;
    std::vector<int> kinds;
    if (count == 0 && head != 0) out.errors.push_back("empty bin " + std::to_string(i) + " has a head");
    uint32_t chunk = head;
    uint32_t left = count;
    for (int k = 0; left > 0; k++) {
      uint32_t size = std::min<uint32_t>(64u << std::min(k, 4), 1024u);
      if (chunk % 64 != 0 || chunk < hdr_bytes || uint64_t(chunk) + size > pass.ring_size) {
        out.errors.push_back("bin " + std::to_string(i) + " chunk " + std::to_string(k) +
                             " outside the ring at " + std::to_string(chunk));
        break;
      }
      uint32_t take = std::min(left, size / 4 - 1);
      for (uint32_t e = 0; e < take; e++) {
        uint32_t entry = ring_dword(chunk + 4 * e);
        if (entry >> 27) out.errors.push_back("entry with reserved bits in bin " + std::to_string(i));
        lines.push_back(entry & ((1u << kRingLineBits) - 1));
        kinds.push_back(int((entry >> 26) & 1));
      }
      left -= take;
      if (left > 0) chunk = ring_dword(chunk + size - 4);
    }
    out.record_lines.push_back(lines);
    out.kinds.push_back(kinds);
  }
  return out;
}

}  // namespace lw
