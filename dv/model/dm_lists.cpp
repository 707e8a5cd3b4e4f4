// List writer, list fetch and list decoding
#include <cstring>
#include <set>
#include <sstream>
#include <stdexcept>

#include "dm_stages.h"

namespace dm {

static uint32_t chunk_bytes(uint32_t k) { return k >= 4 ? 1024 : 64u << k; }
static uint32_t chunk_capacity(uint32_t k) { return chunk_bytes(k) / 4 - 1; }
static uint64_t ring_address(const PassState& pass, uint64_t offset) {
  return (pass.ring_base + offset) & ((uint64_t(1) << 40) - 1);
}

// List writer

void ListWriter::begin_pass(const PassState& pass) {
  pass_ = pass;
  grid_ = bin_grid(pass);
  bin_index_.clear();
  for (uint32_t i = 0; i < grid_.order.size(); i++) bin_index_[grid_.order[i]] = i;
  in_pass_ = true;
  first_job_of_pass_ = true;
  dead_ = false;
  ring_error_ = false;
  start_job();

  // A ring without room for its headers takes nothing of the pass
  if (pass.ring_size < grid_.header_bytes) {
    dead_ = true;
    job_error_ = true;
    ring_error_ = true;
  }
}

void ListWriter::start_job() {
  alloc_ = grid_.header_bytes;
  bins_.assign(grid_.order.size(), BinState());
  state_present_ = false;
  records_in_job_ = false;
  last_record_triangle_ = -1;
  triangles_with_records_ = 0;
  job_error_ = false;
}

void ListWriter::state_change(const BeState& state) {
  current_state_ = state;
  state_present_ = false;
}

bool ListWriter::allocate(uint32_t bytes, uint32_t* offset) {
  if (uint64_t(alloc_) + bytes > pass_.ring_size) return false;
  *offset = alloc_;
  alloc_ += bytes;
  return true;
}

void ListWriter::write_bytes(uint32_t offset, const uint8_t* bytes, size_t n) {
  const uint64_t addr = ring_address(pass_, offset);
  mem_.write(addr, bytes, n);
  if (const MemoryFault* fault = scene_.fault_at(addr, true)) {
    errors_.push_back({CLIENT_LIST, fault->resp, addr & ~uint64_t(63), false});
    job_error_ = true;
  }
}

void ListWriter::write_dword(uint32_t offset, uint32_t value) {
  uint8_t bytes[4];
  for (unsigned k = 0; k < 4; k++) bytes[k] = uint8_t(value >> (8 * k));
  write_bytes(offset, bytes, 4);
}

bool ListWriter::job_holds_other_records(int32_t triangle) const {
  if (triangles_with_records_ >= 2) return true;
  return triangles_with_records_ == 1 && last_record_triangle_ != triangle;
}

void ListWriter::triangle(const PrimitiveRecord& record, const std::vector<BinBeat>& beats,
                          int32_t triangle) {
  records_in_job_ = false;
  for (const BinBeat& beat : beats) {
    std::vector<BinHit> hits;
    for (const BinHit& hit : beat) {
      if (!hit.valid) continue;
      if (hit.bx >= grid_.bins_x || hit.by >= grid_.bins_y) continue;  // outside the grid
      hits.push_back(hit);
    }
    this->beat(hits, record, triangle);
  }
}

void ListWriter::beat(const std::vector<BinHit>& hits, const PrimitiveRecord& source,
                      int32_t triangle) {
  if (hits.empty() || dead_) return;
  constexpr size_t kNone = ~size_t(0);
  size_t start = 0;

  for (;;) {
    size_t failed = kNone;
    uint32_t offset = 0;

    // Records, which count as belonging to the first hit
    if (!records_in_job_) {
      if (!state_present_) {
        if (allocate(64, &offset)) {
          BitString bits(16);
          current_state_.pack_into(bits, 0);
          uint8_t line[64];
          for (unsigned k = 0; k < 64; k++) line[k] = uint8_t(bits.words()[k / 4] >> (8 * (k % 4)));
          write_bytes(offset, line, 64);
          state_present_ = true;
          state_line_ = offset / 64;
        } else {
          failed = start;
        }
      }
      if (failed == kNone) {
        const uint32_t bytes = source.kind == REC_HOMOGENEOUS ? 128 : 64;
        if (allocate(bytes, &offset)) {
          if (source.kind == REC_HOMOGENEOUS) {
            HomogRecord record = source.homog;
            record.state_line = state_line_;
            const auto lines = record.pack();
            write_bytes(offset, lines.data(), 64);
            write_bytes(offset + 64, lines.data() + 64, 64);
          } else {
            ScreenRecord record = source.screen;
            record.state_line = state_line_;
            const auto line = record.pack();
            write_bytes(offset, line.data(), 64);
          }
          record_line_ = offset / 64;
          records_in_job_ = true;
          triangles_with_records_++;
          last_record_triangle_ = triangle;
        } else {
          failed = start;
        }
      }
    }

    // One entry per hit, with a new chunk where the bin has none or a full one
    if (failed == kNone) {
      for (size_t j = start; j < hits.size(); j++) {
        BinState& bin = bins_[bin_index_.at({hits[j].bx, hits[j].by})];
        if (!bin.has_chunk || bin.chunk_used == chunk_capacity(bin.chunk_index)) {
          const uint32_t k = bin.has_chunk ? bin.chunk_index + 1 : 0;
          if (!allocate(chunk_bytes(k), &offset)) {
            failed = j;
            break;
          }
          if (bin.has_chunk) {
            write_dword(bin.chunk_offset + chunk_bytes(bin.chunk_index) - 4, offset);
          } else {
            bin.head_chunk = offset;
          }
          bin.has_chunk = true;
          bin.chunk_index = k;
          bin.chunk_offset = offset;
          bin.chunk_used = 0;
        }
        ListEntryBits bits;
        bits.record_line = record_line_;
        bits.kind = source.kind;
        write_dword(bin.chunk_offset + 4 * bin.chunk_used, bits.pack());
        bin.chunk_used++;
        bin.entry_count++;

        ListEntry entry;
        entry.record_line = record_line_;
        entry.kind = source.kind;
        if (source.kind == REC_HOMOGENEOUS) {
          entry.homog = source.homog;
          entry.homog.state_line = state_line_;
        } else {
          entry.record = source.screen;
          entry.record.state_line = state_line_;
        }
        entry.state = current_state_;
        entry.triangle = triangle;
        bin.entries.push_back(entry);
      }
    }
    if (failed == kNone) return;

    if (job_holds_other_records(triangle)) {
      // Partial render, then the failing hit and the rest of the beat go to a fresh ring
      finish_job(true);
      start_job();
      start = failed;
      continue;
    }

    // The triangle alone does not fit: the rest of the pass is dropped
    dead_ = true;
    job_error_ = true;
    ring_error_ = true;
    return;
  }
}

void ListWriter::finish_job(bool partial) {
  // Header array, whole lines, unless the ring cannot even hold it
  if (pass_.ring_size >= grid_.header_bytes) {
    std::vector<uint8_t> headers(grid_.header_bytes, 0);
    for (size_t i = 0; i < bins_.size(); i++) {
      const BinState& bin = bins_[i];
      if (bin.entry_count == 0) continue;
      for (unsigned k = 0; k < 4; k++) {
        headers[8 * i + k] = uint8_t(bin.head_chunk >> (8 * k));
        headers[8 * i + 4 + k] = uint8_t(bin.entry_count >> (8 * k));
      }
    }
    for (uint32_t line = 0; line < grid_.header_bytes; line += 64) {
      write_bytes(line, headers.data() + line, 64);
    }
  }

  JobLists job;
  job.job_id = job_id_++;
  job.first_of_pass = first_job_of_pass_;
  job.partial = partial;
  job.last_of_pass = !partial;
  job.error = job_error_;
  job.bins.resize(bins_.size());
  for (size_t i = 0; i < bins_.size(); i++) {
    BinList& list = job.bins[i];
    list.bx = grid_.order[i].first;
    list.by = grid_.order[i].second;
    if (bins_[i].entry_count != 0) {
      list.header.head_chunk = bins_[i].head_chunk;
      list.header.entry_count = bins_[i].entry_count;
    }
    list.entries = bins_[i].entries;
  }
  first_job_of_pass_ = false;
  if (partial) partial_renders_++;
  sink_(job);
}

void ListWriter::end_pass() {
  if (!in_pass_) throw std::logic_error("model: list writer ends a pass it never began");
  finish_job(false);
  in_pass_ = false;
}

// List fetch

FetchOutcome fetch_list(const Memory& mem, const PassState& pass, const BinHeader& header,
                        const Scene* scene) {
  FetchOutcome out;

  // After the list has ended, lines whose address is still known may have been read ahead.
  // Their failures go to possible_errors and change nothing else.
  bool ended = false;
  std::set<uint64_t> possible_lines;
  auto readable = [&](uint64_t offset) {
    const uint64_t line = offset & ~uint64_t(63);
    AxiErrorRecord error;
    bool pointer = false;
    if (line >= pass.ring_size) {
      pointer = true;
      error = {CLIENT_FETCH, AXI_DECERR, ring_address(pass, line), true};
    } else if (scene) {
      const MemoryFault* fault = scene->fault_at(ring_address(pass, line), false);
      if (!fault) return true;
      error = {CLIENT_FETCH, fault->resp, ring_address(pass, line), false};
    } else {
      return true;
    }
    if (ended) {
      if (possible_lines.insert(line).second) out.possible_errors.push_back(error);
      return false;
    }
    ended = true;
    possible_lines.insert(line);
    out.errors.push_back(error);
    if (pointer) {
      out.pointer_error = true;
      std::ostringstream text;
      text << "line at ring offset 0x" << std::hex << line << " is outside the ring";
      out.reason = text.str();
    } else {
      out.read_error = true;
      out.reason = "read error";
    }
    return false;
  };

  uint64_t chunk = header.head_chunk & ~uint32_t(63);
  uint32_t k = 0;
  uint32_t used = 0;
  for (uint32_t e = 0; e < header.entry_count; e++, used++) {
    if (used == chunk_capacity(k)) {
      // The next-chunk dword sits in the line of the chunk's last entry, read already. Past a
      // failure there the chain is lost.
      const uint64_t next_at = chunk + chunk_bytes(k) - 4;
      if (!readable(next_at)) break;
      chunk = mem.read32(ring_address(pass, next_at)) & ~uint32_t(63);
      k++;
      used = 0;
    }
    const uint64_t entry_at = chunk + 4 * used;
    if (!readable(entry_at)) continue;
    const ListEntryBits entry = ListEntryBits::unpack(mem.read32(ring_address(pass, entry_at)));

    FetchedPrimitive prim;
    prim.record_line = entry.record_line;
    prim.kind = entry.kind;
    const uint64_t record_at = uint64_t(entry.record_line) * 64;
    if (!readable(record_at)) continue;
    if (entry.kind == REC_HOMOGENEOUS && !readable(record_at + 64)) continue;
    uint8_t lines[128];
    mem.read(ring_address(pass, record_at), lines, 64);
    uint32_t state_line;
    if (entry.kind == REC_HOMOGENEOUS) {
      mem.read(ring_address(pass, record_at + 64), lines + 64, 64);
      prim.homog = HomogRecord::unpack(lines);
      state_line = prim.homog.state_line;
    } else {
      prim.record = ScreenRecord::unpack(lines);
      state_line = prim.record.state_line;
    }

    const uint64_t state_at = uint64_t(state_line) * 64;
    if (!readable(state_at)) continue;
    if (ended) continue;
    uint8_t state_bytes[64];
    mem.read(ring_address(pass, state_at), state_bytes, 64);
    BitString bits(16);
    for (unsigned w = 0; w < 16; w++) {
      std::memcpy(&bits.words()[w], state_bytes + 4 * w, 4);
    }
    prim.state = BeState::unpack_from(bits, 0);
    out.primitives.push_back(prim);
  }
  return out;
}

bool decode_lists(const Memory& mem, const PassState& pass, JobLists* out, std::string* error) {
  const BinGrid grid = bin_grid(pass);
  out->bins.clear();
  out->bins.resize(grid.order.size());
  if (pass.ring_size < grid.header_bytes) {
    if (error) *error = "ring smaller than its header array";
    return false;
  }
  for (size_t i = 0; i < grid.order.size(); i++) {
    BinList& list = out->bins[i];
    list.bx = grid.order[i].first;
    list.by = grid.order[i].second;
    const uint64_t header = mem.read64(ring_address(pass, 8 * i));
    list.header.head_chunk = uint32_t(header);
    list.header.entry_count = uint32_t(header >> 32);
    if (list.header.entry_count == 0) continue;
    if (list.header.entry_count > pass.ring_size / 4) {
      if (error) {
        std::ostringstream text;
        text << "bin (" << list.bx << ", " << list.by << ") has " << list.header.entry_count
             << " entries, more than the ring can hold";
        *error = text.str();
      }
      return false;
    }
    const FetchOutcome fetched = fetch_list(mem, pass, list.header, nullptr);
    for (const FetchedPrimitive& prim : fetched.primitives) {
      ListEntry entry;
      entry.record_line = prim.record_line;
      entry.kind = prim.kind;
      entry.record = prim.record;
      entry.homog = prim.homog;
      entry.state = prim.state;
      list.entries.push_back(entry);
    }
    if (fetched.pointer_error) {
      if (error) {
        std::ostringstream text;
        text << "bin (" << list.bx << ", " << list.by << "): " << fetched.reason;
        *error = text.str();
      }
      return false;
    }
  }
  return true;
}

static std::string describe_entry(const ListEntry& e) {
  const bool homog = e.kind == REC_HOMOGENEOUS;
  const uint32_t* index = homog ? e.homog.index : e.record.index;
  std::ostringstream text;
  text << "record line " << e.record_line << " kind " << unsigned(e.kind) << " draw_id "
       << e.state.draw_id << " indices " << index[0] << "," << index[1] << "," << index[2]
       << " state line " << (homog ? e.homog.state_line : e.record.state_line);
  return text.str();
}

static bool same_record(const ListEntry& x, const ListEntry& y) {
  if (x.kind != y.kind) return false;
  return x.kind == REC_HOMOGENEOUS ? x.homog == y.homog : x.record == y.record;
}

bool compare_lists(const JobLists& expected, const JobLists& seen, std::string* diff) {
  std::ostringstream text;
  if (expected.bins.size() != seen.bins.size()) {
    text << "bin count: expected " << expected.bins.size() << ", seen " << seen.bins.size();
    if (diff) *diff = text.str();
    return false;
  }
  for (size_t i = 0; i < expected.bins.size(); i++) {
    const BinList& a = expected.bins[i];
    const BinList& b = seen.bins[i];
    text << "header " << i << " bin (" << a.bx << ", " << a.by << "): ";
    if (a.bx != b.bx || a.by != b.by) {
      text << "seen bin (" << b.bx << ", " << b.by << ")";
    } else if (a.header.entry_count != b.header.entry_count) {
      text << "entry count expected " << a.header.entry_count << ", seen " << b.header.entry_count;
    } else if (a.header.head_chunk != b.header.head_chunk) {
      text << "head chunk expected 0x" << std::hex << a.header.head_chunk << ", seen 0x"
           << b.header.head_chunk;
    } else if (a.entries.size() != b.entries.size()) {
      text << "decoded " << b.entries.size() << " of " << a.entries.size() << " entries";
    } else {
      bool same = true;
      for (size_t j = 0; j < a.entries.size() && same; j++) {
        const ListEntry& x = a.entries[j];
        const ListEntry& y = b.entries[j];
        if (x.record_line != y.record_line || !same_record(x, y) || x.state != y.state) {
          text << "entry " << j << " expected " << describe_entry(x) << ", seen "
               << describe_entry(y);
          if (x.record_line == y.record_line && x.kind == y.kind && !same_record(x, y)) {
            text << " (record fields differ)";
          } else if (x.state != y.state) {
            text << " (state records differ)";
          }
          same = false;
        }
      }
      if (same) {
        text.str("");
        continue;
      }
    }
    if (diff) *diff = text.str();
    return false;
  }
  return true;
}

}  // namespace dm
