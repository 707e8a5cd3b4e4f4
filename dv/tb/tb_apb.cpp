// APB4 requester
#include "tb_apb.h"

namespace tb {

void ApbRequester::reset(ApbRequestPins& drive) {
  queue_.clear();
  phase_ = Phase::kIdle;
  wait_ = 0;
  drive = ApbRequestPins();
}

void ApbRequester::drive_setup(ApbRequestPins& drive) {
  const ApbTransfer& t = queue_.front();
  drive.psel = true;
  drive.penable = false;
  drive.paddr = t.addr & 0xFFF;
  drive.pwrite = t.write;
  drive.pwdata = t.write ? t.data : 0;
  drive.pstrb = t.write ? t.strb : 0;
  drive.pprot = 0;
  phase_ = Phase::kSetup;
}

void ApbRequester::start_now(ApbRequestPins& drive) {
  if (phase_ == Phase::kIdle && !queue_.empty()) drive_setup(drive);
}

void ApbRequester::clock(uint64_t cycle, const ApbResponsePins& in, ApbRequestPins& drive) {
  (void)cycle;
  switch (phase_) {
    case Phase::kIdle:
      if (!queue_.empty()) drive_setup(drive);
      break;
    case Phase::kSetup:
      drive.penable = true;
      phase_ = Phase::kAccess;
      wait_ = 0;
      break;
    case Phase::kAccess:
      if (!in.pready) {
        wait_++;
        break;
      }
      {
        ApbTransfer t = queue_.front();
        queue_.pop_front();
        completed_++;
        if (wait_ > max_wait) max_wait = wait_;
        if (t.expect_error >= 0 && bool(t.expect_error) != in.pslverr) {
          Errors::report("apb %s 0x%03x: pslverr %u, expected %u", t.write ? "write" : "read",
                         t.addr, in.pslverr, t.expect_error);
        }
        drive = ApbRequestPins();
        phase_ = Phase::kIdle;
        if (t.done) t.done(in.prdata, in.pslverr);
        // Back-to-back transfers go straight to their setup phase
        if (phase_ == Phase::kIdle && !queue_.empty()) drive_setup(drive);
      }
      break;
  }
}

}  // namespace tb
