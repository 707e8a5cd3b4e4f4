// Fragment shader model: takes groups, returns shaded beats out of order after a random latency
#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <vector>

#include "tb_pins.h"
#include "tb_util.h"

namespace tb {

struct ShaderConfig {
  double ready = 0.8;          // chance of grp_ready in each cycle
  unsigned mean_latency = 120;  // cycles from a group's handshake to its first beat, on average
  bool shuffle_targets = true;  // beats of one tag in a random target order
  // Youngest first: groups are held until no group has come for hold_idle cycles or hold_limit
  // groups wait, then returned newest first, so overlapping groups return in reverse order
  bool youngest_first = false;
  unsigned hold_idle = 40;
  unsigned hold_limit = 48;
};

struct ShaderDrive {
  bool grp_ready = false;
  ReturnPins ret;
};

class Shader {
 public:
  Shader(const ShaderConfig& config, uint64_t seed);

  // One clock edge: group and ret_ready are what the block drives in this cycle, drive what the
  // model drives; drive is then updated for the next cycle
  void clock(uint64_t cycle, const GroupPins& group, bool ret_ready, ShaderDrive& drive);
  void reset(ShaderDrive& drive);

  // A beat for a tag that is not in flight, sent when no group is being returned
  void inject_return(uint8_t tag, uint8_t target);

  ShaderConfig& config() { return config_; }
  bool idle() const { return pending_.empty() && injected_.empty() && returning_ < 0; }
  size_t pending() const { return pending_.size(); }
  bool tag_in_flight(uint8_t tag) const { return tag_busy_[tag & 127]; }

  // Every group taken, with its sequence number in port order
  std::function<void(uint64_t cycle, uint64_t sequence, const GroupPins&)> on_group;
  // The first beat of a group's return, with the group's sequence number
  std::function<void(uint64_t cycle, uint64_t sequence)> on_return;
  // Cycles that a group is kept back on top of its latency, in either return order
  std::function<unsigned(const GroupPins&)> hold;
  uint64_t held = 0;  // groups kept back

  uint64_t groups = 0;
  uint64_t beats = 0;
  uint64_t stall_cycles = 0;  // grp_valid with grp_ready low

 private:
  struct Pending {
    uint64_t sequence = 0;
    uint64_t due = 0;
    uint64_t released = 0;
    uint8_t tag = 0;
    uint8_t targets = 0;
    uint8_t order[4] = {0, 1, 2, 3};
    unsigned sent = 0;
    uint16_t discard = 0;
    std::vector<ReturnPins> beats;
  };

  void fill_beats(const GroupPins& group, Pending& pending);
  void next_outputs(uint64_t cycle, ShaderDrive& drive);

  ShaderConfig config_;
  Random random_;
  std::vector<Pending> pending_;
  int returning_ = -1;  // index into pending_ of the group whose beats are on the port
  std::deque<ReturnPins> injected_;
  bool injecting_ = false;
  bool tag_busy_[128] = {};
  uint64_t last_group_cycle_ = 0;
  bool releasing_ = false;
};

}  // namespace tb
