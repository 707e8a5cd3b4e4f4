// AXI4 subordinate model: latency, random ready, out-of-order responses and protocol checks
#include "tb_axi.h"

#include <algorithm>
#include <cstring>

namespace tb {

static constexpr uint8_t kBurstIncr = 1;
static constexpr uint8_t kSize32 = 5;

AxiMemory::AxiMemory(dm::Memory& memory, const AxiConfig& config, uint64_t seed)
    : memory_(memory), config_(config), random_(seed) {}

unsigned AxiMemory::port_of(uint64_t addr) {
  unsigned port = 0;
  for (unsigned bit = 6; bit <= 36; bit += 6) port ^= unsigned(addr >> bit) & 1;
  return port;
}

uint8_t AxiMemory::fault_resp(uint64_t addr, bool write) const {
  for (const dm::MemoryFault& fault : faults_) {
    if (fault.line_addr == addr && (write ? fault.on_write : fault.on_read)) return fault.resp;
  }
  return dm::AXI_OKAY;
}

bool AxiMemory::idle() const { return in_flight() == 0; }

size_t AxiMemory::in_flight() const {
  size_t n = 0;
  for (const Port& port : ports_) {
    n += port.awaiting_data.size() + port.awaiting_response.size() + port.reads.size();
  }
  return n;
}

size_t AxiMemory::in_flight_of(uint8_t client) const {
  size_t n = 0;
  auto mine = [client](uint16_t id) { return ((id >> 8) & 7) == client; };
  for (const Port& port : ports_) {
    for (const Write& w : port.awaiting_data) n += mine(w.id) ? 1 : 0;
    for (const Write& w : port.awaiting_response) n += mine(w.id) ? 1 : 0;
    for (const Read& r : port.reads) n += mine(r.id) ? 1 : 0;
  }
  return n;
}

void AxiMemory::reset(AxiSubordinatePins subordinate[kAxiPorts]) {
  for (unsigned p = 0; p < kAxiPorts; p++) {
    ports_[p] = Port();
    subordinate[p] = AxiSubordinatePins();
  }
  lines_reading_.clear();
  lines_writing_.clear();
  hold_count_ = 0;
  hold_ = AxiHold();
}

bool AxiMemory::take_hold(unsigned port, bool write, uint16_t id, uint64_t addr, uint64_t cycle,
                          bool* after_hold) {
  *after_hold = false;
  if (config_.hold_client < 0 || write != config_.hold_write ||
      unsigned(id >> 8) != unsigned(config_.hold_client)) {
    return false;
  }
  if (hold_count_++ != config_.hold_index) {
    if (hold_.issued) {
      *after_hold = true;
      hold_.issued_after++;
      if (!hold_.answered) hold_.later_issued++;
    }
    return false;
  }
  hold_.issued = true;
  hold_.port = port;
  hold_.id = id;
  hold_.addr = addr;
  hold_.issue_cycle = cycle;
  return true;
}

void AxiMemory::answered(bool held, bool after_hold, uint64_t cycle) {
  if (held) {
    hold_.answered = true;
    hold_.answer_cycle = cycle;
  } else if (after_hold && !hold_.answered) {
    hold_.later_answered++;
  }
}

void AxiMemory::check_address(unsigned port, bool write, uint16_t id, uint64_t addr, uint8_t len,
                              uint8_t size, uint8_t burst, uint8_t cache, uint8_t prot) {
  const char* channel = write ? "AW" : "AR";
  const unsigned client = id >> 8;
  if (len != 1 || size != kSize32 || burst != kBurstIncr) {
    Errors::report("axi m%u %s id 0x%03x addr 0x%010llx: len %u size %u burst %u, expected a "
                   "two-beat INCR burst of 32 bytes",
                   port, channel, id, (unsigned long long)addr, len, size, burst);
  }
  if (addr % 64 != 0 || addr >> 40) {
    Errors::report("axi m%u %s id 0x%03x: address 0x%llx is not a 64-byte aligned 40-bit line",
                   port, channel, id, (unsigned long long)addr);
  }
  const bool client_ok = write ? (client == dm::CLIENT_LIST || client == dm::CLIENT_STORE)
                               : (client == dm::CLIENT_CMD || client == dm::CLIENT_FETCH ||
                                  client == dm::CLIENT_LOAD);
  if (!client_ok) {
    Errors::report("axi m%u %s id 0x%03x: client %u does not issue %s", port, channel, id, client,
                   write ? "writes" : "reads");
  }
  if (port_of(addr) != port) {
    Errors::report("axi m%u %s addr 0x%010llx belongs to port %u by the address hash", port,
                   channel, (unsigned long long)addr, port_of(addr));
  }
  const uint8_t expected_cache = write ? config_.awcache : config_.arcache;
  if (cache != expected_cache || prot != config_.prot) {
    Errors::report("axi m%u %s id 0x%03x: cache %u prot %u, AXI_ATTR gives cache %u prot %u",
                   port, channel, id, cache, prot, expected_cache, config_.prot);
  }
  // An ID is issued again only after its previous transaction has been answered, on either port
  for (unsigned other = 0; other < kAxiPorts; other++) {
    if (ports_[other].id_busy[id & 0x7FF]) {
      Errors::report("axi m%u %s id 0x%03x is issued while a transaction with that ID is still "
                     "unanswered on m%u",
                     port, channel, id, other);
    }
  }
}

void AxiMemory::commit(const Write& write) {
  memory_.write_masked(write.addr, write.data, write.strb, 64);
  written_strobes[(write.id >> 8) & 7][write.addr] |= write.strb;
}

void AxiMemory::clock(uint64_t cycle, const AxiManagerPins manager[kAxiPorts],
                      AxiSubordinatePins subordinate[kAxiPorts]) {
  for (unsigned p = 0; p < kAxiPorts; p++) {
    const AxiManagerPins& in = manager[p];
    AxiSubordinatePins& out = subordinate[p];
    Port& port = ports_[p];

    if (check_ready && (!in.bready || !in.rready)) {
      Errors::report("axi m%u: bready %u rready %u, both must be high out of reset", p, in.bready,
                     in.rready);
    }

    // Responses taken in this cycle
    if (out.bvalid && in.bready) {
      handshakes_++;
      Write done = port.awaiting_response[size_t(port.offered_b)];
      if (done.resp != dm::AXI_OKAY) error_responses++;
      port.awaiting_response.erase(port.awaiting_response.begin() + port.offered_b);
      port.offered_b = -1;
      answered(done.held, done.after_hold, cycle);
      commit(done);
      port.id_busy[done.id] = false;
      auto& writers = lines_writing_[done.addr];
      const uint32_t key = (p << 11) | done.id;
      writers.erase(std::remove_if(writers.begin(), writers.end(),
                                   [key](const LineWrite& w) { return w.key == key; }),
                    writers.end());
      if (writers.empty()) lines_writing_.erase(done.addr);
    }
    if (out.rvalid && in.rready) {
      handshakes_++;
      Read& read = port.reads[size_t(port.offered_r)];
      if (read.resp != dm::AXI_OKAY) error_responses++;
      read.beat++;
      if (read.beat == 2) {
        answered(read.held, read.after_hold, cycle);
        port.id_busy[read.id] = false;
        if (--lines_reading_[read.addr] == 0) lines_reading_.erase(read.addr);
        port.reads.erase(port.reads.begin() + port.offered_r);
        port.reads_in_flight--;
      }
      port.offered_r = -1;
    }
  }

  // Requests after the responses of both ports, so an ID answered on one port in this cycle may
  // be issued on the other
  for (unsigned p = 0; p < kAxiPorts; p++) {
    const AxiManagerPins& in = manager[p];
    AxiSubordinatePins& out = subordinate[p];
    Port& port = ports_[p];

    // Read address
    if (in.arvalid && out.arready) {
      handshakes_++;
      check_address(p, false, in.arid, in.araddr, in.arlen, in.arsize, in.arburst, in.arcache,
                    in.arprot);
      const uint64_t addr = in.araddr & ~uint64_t(63);
      if (lines_writing_.count(addr)) {
        Errors::report("axi m%u AR id 0x%03x reads line 0x%010llx while a write of it is in "
                       "flight",
                       p, in.arid, (unsigned long long)addr);
      }
      Read read;
      read.id = in.arid & 0x7FF;
      read.addr = addr;
      read.due = cycle + config_.latency + random_.below(config_.jitter + 1);
      read.held = take_hold(p, false, read.id, addr, cycle, &read.after_hold);
      if (read.held) read.due += config_.hold_cycles;
      read.resp = fault_resp(addr, false);
      memory_.read(addr, read.data, 64);
      port.reads.push_back(read);
      port.id_busy[read.id] = true;
      port.reads_in_flight++;
      max_reads_in_flight[p] = std::max(max_reads_in_flight[p], port.reads_in_flight);
      lines_reading_[addr]++;
      reads[(in.arid >> 8) & 7]++;
      if (on_address) on_address({cycle, p, false, uint8_t(in.arid >> 8), uint8_t(in.arid), addr});
    }

    // Write address
    if (in.awvalid && out.awready) {
      handshakes_++;
      check_address(p, true, in.awid, in.awaddr, in.awlen, in.awsize, in.awburst, in.awcache,
                    in.awprot);
      const uint64_t addr = in.awaddr & ~uint64_t(63);
      if (lines_reading_.count(addr)) {
        Errors::report("axi m%u AW id 0x%03x writes line 0x%010llx while a read of it is in "
                       "flight",
                       p, in.awid, (unsigned long long)addr);
      }
      Write write;
      write.id = in.awid & 0x7FF;
      write.addr = addr;
      write.resp = fault_resp(addr, true);
      write.held = take_hold(p, true, write.id, addr, cycle, &write.after_hold);
      port.awaiting_data.push_back(write);
      port.id_busy[write.id] = true;
      lines_writing_[addr].push_back({(p << 11) | write.id, 0});
      writes[(in.awid >> 8) & 7]++;
      if (on_address) on_address({cycle, p, true, uint8_t(in.awid >> 8), uint8_t(in.awid), addr});
    }

    // Write data, in AW order; a beat may come with its own AW handshake but never before it
    if (in.wvalid && out.wready) {
      handshakes_++;
      if (port.awaiting_data.empty()) {
        Errors::report("axi m%u W beat without a write address before it", p);
      } else {
        Write& write = port.awaiting_data.front();
        const bool last_expected = write.beats == 1;
        if (in.wlast != last_expected) {
          Errors::report("axi m%u W id 0x%03x beat %u has wlast %u", p, write.id, write.beats,
                         in.wlast);
        }
        std::memcpy(write.data + 32 * write.beats, in.wdata, 32);
        write.strb |= uint64_t(in.wstrb) << (32 * write.beats);
        write.beats++;
        if (write.beats == 2) {
          // The draw is made with a fixed write latency too, so the sequence stays the same
          write.due = cycle + config_.latency + random_.below(config_.jitter + 1);
          if (config_.write_latency >= 0) write.due = cycle + unsigned(config_.write_latency);
          if (write.held) write.due += config_.hold_cycles;
          // Two writes of one line in flight with common bytes leave memory undefined
          const uint32_t key = (p << 11) | write.id;
          for (LineWrite& other : lines_writing_[write.addr]) {
            if (other.key == key) {
              other.strb = write.strb;
            } else if (other.strb & write.strb) {
              Errors::report("axi m%u write id 0x%03x to line 0x%010llx overlaps the bytes of "
                             "another write of that line still in flight",
                             p, write.id, (unsigned long long)write.addr);
            }
          }
          port.awaiting_response.push_back(write);
          port.awaiting_data.pop_front();
        }
      }
    }

    next_outputs(cycle, p, out);
  }
}

void AxiMemory::next_outputs(uint64_t cycle, unsigned p, AxiSubordinatePins& out) {
  Port& port = ports_[p];
  // The draws are made whether or not the write path stalls, so a run without stalls keeps
  // its sequence
  const bool stalled = config_.write_stall_period > 0 &&
                       cycle % config_.write_stall_period < config_.write_stall;
  out.awready = random_.chance(config_.ready);
  out.wready = random_.chance(config_.ready) && !stalled;
  out.arready = random_.chance(config_.ready);

  // Write response: a random one of those due
  if (port.offered_b < 0 && random_.chance(config_.response) && !stalled) {
    std::vector<int> due;
    for (size_t k = 0; k < port.awaiting_response.size(); k++) {
      if (port.awaiting_response[k].due <= cycle) due.push_back(int(k));
    }
    if (!due.empty()) port.offered_b = due[random_.below(uint32_t(due.size()))];
  }
  out.bvalid = port.offered_b >= 0;
  if (out.bvalid) {
    const Write& write = port.awaiting_response[size_t(port.offered_b)];
    out.bid = write.id;
    out.bresp = write.resp;
  } else {
    out.bid = 0;
    out.bresp = 0;
  }

  // Read data: any due read may send its next beat, so bursts of different IDs interleave
  if (port.offered_r < 0 && random_.chance(config_.response)) {
    std::vector<int> due;
    for (size_t k = 0; k < port.reads.size(); k++) {
      if (port.reads[k].due <= cycle) due.push_back(int(k));
    }
    if (!due.empty()) port.offered_r = due[random_.below(uint32_t(due.size()))];
  }
  out.rvalid = port.offered_r >= 0;
  if (out.rvalid) {
    const Read& read = port.reads[size_t(port.offered_r)];
    out.rid = read.id;
    out.rresp = read.resp;
    out.rlast = read.beat == 1;
    std::memcpy(out.rdata, read.data + 32 * read.beat, 32);
  } else {
    out.rid = 0;
    out.rresp = 0;
    out.rlast = false;
    std::memset(out.rdata, 0, sizeof out.rdata);
  }
}

}  // namespace tb
