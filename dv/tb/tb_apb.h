// APB4 requester: queued reads and writes, one transfer at a time, with a pslverr check
#pragma once

#include <cstdint>
#include <deque>
#include <functional>

#include "tb_pins.h"
#include "tb_util.h"

namespace tb {

struct ApbTransfer {
  uint16_t addr = 0;
  bool write = false;
  uint32_t data = 0;
  uint8_t strb = 0xF;
  int expect_error = 0;  // 0 expects OKAY, 1 expects pslverr, -1 takes either
  std::function<void(uint32_t rdata, bool error)> done;
};

class ApbRequester {
 public:
  void push(const ApbTransfer& transfer) { queue_.push_back(transfer); }
  void clock(uint64_t cycle, const ApbResponsePins& in, ApbRequestPins& drive);
  void reset(ApbRequestPins& drive);
  bool idle() const { return queue_.empty() && phase_ == Phase::kIdle; }
  uint64_t completed() const { return completed_; }
  // Starts the setup phase of the queued transfer at once, for an access in the first cycle
  // after reset
  void start_now(ApbRequestPins& drive);
  unsigned max_wait = 0;  // longest access phase seen, in cycles, outside reset

 private:
  enum class Phase { kIdle, kSetup, kAccess };
  void drive_setup(ApbRequestPins& drive);

  std::deque<ApbTransfer> queue_;
  Phase phase_ = Phase::kIdle;
  unsigned wait_ = 0;
  uint64_t completed_ = 0;
};

}  // namespace tb
