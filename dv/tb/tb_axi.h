// AXI4 subordinate model for both manager ports of the block, over one shared memory
#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <unordered_map>
#include <vector>

#include "dm_memory.h"
#include "dm_scene.h"
#include "tb_pins.h"
#include "tb_util.h"

namespace tb {

struct AxiConfig {
  unsigned latency = 150;   // cycles from a read's AR or a write's last W beat to its response
  unsigned jitter = 24;     // random extra cycles per transaction, so IDs complete out of order
  double ready = 0.7;       // chance of AWREADY, WREADY and ARREADY in each cycle
  double response = 0.9;    // chance that a due response is offered in a cycle
  // Slow write path: WREADY is low and no write response is offered in the first write_stall
  // cycles of every write_stall_period
  unsigned write_stall = 0;
  unsigned write_stall_period = 0;
  // Every write answered exactly this many cycles after its last W beat, when not negative
  int write_latency = -1;
  // One response held back: transaction hold_index (from zero, in address order) of client
  // hold_client, a write or a read as hold_write says, is answered hold_cycles late
  int hold_client = -1;
  bool hold_write = true;
  unsigned hold_index = 0;
  unsigned hold_cycles = 0;
  // Expected AXI_ATTR fields on every transaction
  uint8_t arcache = 0;
  uint8_t awcache = 0;
  uint8_t prot = 0;
};

// The held transaction and the traffic of its client around it
struct AxiHold {
  bool issued = false;
  bool answered = false;
  unsigned port = 0;
  uint16_t id = 0;
  uint64_t addr = 0;
  uint64_t issue_cycle = 0;
  uint64_t answer_cycle = 0;
  // Transactions of the same client and direction issued after it, and those of them answered,
  // while it was held
  uint64_t later_issued = 0;
  uint64_t later_answered = 0;
  // Of the client and direction, issued after it in all
  uint64_t issued_after = 0;
};

// One address handshake as seen by the memory, for measurements
struct AxiEvent {
  uint64_t cycle = 0;
  unsigned port = 0;
  bool write = false;
  uint8_t client = 0;
  uint8_t tag = 0;
  uint64_t addr = 0;
};

class AxiMemory {
 public:
  AxiMemory(dm::Memory& memory, const AxiConfig& config, uint64_t seed);

  // One clock edge. manager[] holds what the block drives in this cycle and subordinate[] what
  // the model drives; handshakes are taken from both, and subordinate[] is then updated to the
  // values for the next cycle.
  void clock(uint64_t cycle, const AxiManagerPins manager[kAxiPorts],
             AxiSubordinatePins subordinate[kAxiPorts]);

  // Forgets every transaction, as the AXI fabric does in a reset taken with the block
  void reset(AxiSubordinatePins subordinate[kAxiPorts]);

  void set_faults(const std::vector<dm::MemoryFault>& faults) { faults_ = faults; }
  AxiConfig& config() { return config_; }
  bool idle() const;
  size_t in_flight() const;
  // Transactions of one client (client_e) between address handshake and response
  size_t in_flight_of(uint8_t client) const;
  uint64_t handshakes() const { return handshakes_; }
  const AxiHold& hold() const { return hold_; }

  // R and B must be accepted in every cycle out of reset
  bool check_ready = true;

  // Called at every AR and AW handshake
  std::function<void(const AxiEvent&)> on_address;

  // Totals per client (index client_e): lines read, lines written, error responses sent
  uint64_t reads[8] = {};
  uint64_t writes[8] = {};
  uint64_t error_responses = 0;
  unsigned max_reads_in_flight[kAxiPorts] = {};
  // Strobes of every line written, per client, until the harness clears them
  std::unordered_map<uint64_t, uint64_t> written_strobes[8];

  // Port of a line by the address hash of the memory section
  static unsigned port_of(uint64_t addr);

 private:
  struct Read {
    uint16_t id = 0;
    uint64_t addr = 0;
    uint64_t due = 0;
    uint8_t resp = 0;
    unsigned beat = 0;
    bool held = false;
    bool after_hold = false;
    uint8_t data[64] = {};
  };
  struct Write {
    uint16_t id = 0;
    uint64_t addr = 0;
    uint64_t due = 0;
    uint8_t resp = 0;
    unsigned beats = 0;
    uint64_t strb = 0;
    bool held = false;
    bool after_hold = false;
    uint8_t data[64] = {};
  };
  struct Port {
    std::deque<Write> awaiting_data;  // AW taken, W beats outstanding, in AW order
    std::vector<Write> awaiting_response;
    std::vector<Read> reads;
    std::vector<bool> id_busy = std::vector<bool>(2048, false);
    int offered_b = -1;  // index into awaiting_response of the B beat on the port
    int offered_r = -1;  // index into reads of the R beat on the port
    unsigned reads_in_flight = 0;
  };

  uint8_t fault_resp(uint64_t addr, bool write) const;
  // Takes the next transaction of a client into the hold count; true for the one held
  bool take_hold(unsigned port, bool write, uint16_t id, uint64_t addr, uint64_t cycle,
                 bool* after_hold);
  void answered(bool held, bool after_hold, uint64_t cycle);
  void check_address(unsigned port, bool write, uint16_t id, uint64_t addr, uint8_t len,
                     uint8_t size, uint8_t burst, uint8_t cache, uint8_t prot);
  void commit(const Write& write);
  void next_outputs(uint64_t cycle, unsigned port, AxiSubordinatePins& out);

  dm::Memory& memory_;
  AxiConfig config_;
  Random random_;
  std::vector<dm::MemoryFault> faults_;
  Port ports_[kAxiPorts];
  // Lines with reads or writes in flight, for the ordering rules between them
  std::unordered_map<uint64_t, unsigned> lines_reading_;
  struct LineWrite {
    uint32_t key = 0;   // port and ID
    uint64_t strb = 0;  // zero until the W beats are in
  };
  std::unordered_map<uint64_t, std::vector<LineWrite>> lines_writing_;
  uint64_t handshakes_ = 0;
  uint64_t hold_count_ = 0;
  AxiHold hold_;
};

}  // namespace tb
