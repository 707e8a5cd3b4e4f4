// Fragment shader model with the deterministic colours and discards of the reference model
#include "tb_shader.h"

#include <algorithm>

#include "dm_shader.h"

namespace tb {

Shader::Shader(const ShaderConfig& config, uint64_t seed) : config_(config), random_(seed) {}

void Shader::reset(ShaderDrive& drive) {
  pending_.clear();
  injected_.clear();
  returning_ = -1;
  injecting_ = false;
  releasing_ = false;
  std::fill(std::begin(tag_busy_), std::end(tag_busy_), false);
  drive = ShaderDrive();
}

void Shader::inject_return(uint8_t tag, uint8_t target) {
  ReturnPins beat;
  beat.valid = true;
  beat.tag = tag & 127;
  beat.target = target & 3;
  for (unsigned p = 0; p < kGroupPixels; p++) beat.color[p] = random_.next();
  beat.discard = uint16_t(random_.next());
  injected_.push_back(beat);
}

void Shader::fill_beats(const GroupPins& group, Pending& pending) {
  uint16_t discard = 0;
  uint64_t colors[4][kGroupPixels] = {};
  for (unsigned q = 0; q < kGroupQuads; q++) {
    if (((group.quad_valid >> q) & 1) == 0) continue;
    for (unsigned p = 0; p < 4; p++) {
      const uint32_t px = 8u * group.block_x + 2u * group.quad_x[q] + (p & 1);
      const uint32_t py = 8u * group.block_y + 2u * group.quad_y[q] + (p >> 1);
      for (unsigned t = 0; t < group.targets && t < 4; t++) {
        colors[t][4 * q + p] = dm::shade_color(group.draw_id, group.index, px, py, t);
      }
      if (group.may_discard && dm::shade_discard(group.draw_id, group.index, px, py)) {
        discard |= uint16_t(1u << (4 * q + p));
      }
    }
  }
  pending.discard = discard;
  for (unsigned t = 0; t < group.targets && t < 4; t++) {
    ReturnPins beat;
    beat.valid = true;
    beat.tag = group.tag;
    beat.target = uint8_t(t);
    std::copy(std::begin(colors[t]), std::end(colors[t]), std::begin(beat.color));
    beat.discard = discard;
    pending.beats.push_back(beat);
  }
  if (config_.shuffle_targets) {
    for (unsigned k = unsigned(pending.beats.size()); k > 1; k--) {
      std::swap(pending.beats[k - 1], pending.beats[random_.below(k)]);
    }
  }
}

void Shader::clock(uint64_t cycle, const GroupPins& group, bool ret_ready, ShaderDrive& drive) {
  if (group.valid && !drive.grp_ready) stall_cycles++;

  // Group taken
  if (group.valid && drive.grp_ready) {
    const uint8_t tag = group.tag & 127;
    if (tag_busy_[tag]) {
      Errors::report("shader: group with tag %u while that tag is still in flight", tag);
    }
    if (group.targets < 1 || group.targets > 4) {
      Errors::report("shader: group with tag %u names %u render targets", tag, group.targets);
    }
    if (group.quad_valid == 0) Errors::report("shader: group with tag %u has no quad", tag);
    Pending pending;
    pending.sequence = groups++;
    pending.tag = tag;
    pending.targets = group.targets;
    const unsigned half = config_.mean_latency / 2;
    pending.due = cycle + 1 + half + random_.below(2 * half + 1);
    const unsigned extra = hold ? hold(group) : 0;
    if (extra) {
      held++;
      pending.due += extra;
      pending.released = cycle + extra;
    }
    fill_beats(group, pending);
    tag_busy_[tag] = true;
    last_group_cycle_ = cycle;
    if (on_group) on_group(cycle, pending.sequence, group);
    if (pending.beats.empty()) {
      tag_busy_[tag] = false;
    } else {
      pending_.push_back(std::move(pending));
    }
  }

  // Beat taken
  if (drive.ret.valid && ret_ready) {
    beats++;
    if (injecting_) {
      injected_.pop_front();
      injecting_ = false;
    } else if (returning_ >= 0) {
      Pending& current = pending_[size_t(returning_)];
      if (current.sent == 0 && on_return) on_return(cycle, current.sequence);
      current.sent++;
      if (current.sent == current.beats.size()) {
        tag_busy_[current.tag] = false;
        pending_.erase(pending_.begin() + returning_);
        returning_ = -1;
      }
    }
  }

  next_outputs(cycle, drive);
}

void Shader::next_outputs(uint64_t cycle, ShaderDrive& drive) {
  drive.grp_ready = random_.chance(config_.ready);

  // Beats of one tag go back to back, so a started group keeps the port
  if (returning_ < 0 && !injecting_) {
    if (!injected_.empty()) {
      injecting_ = true;
    } else if (config_.youngest_first) {
      size_t waiting = 0;
      int youngest = -1;
      for (size_t k = 0; k < pending_.size(); k++) {
        if (pending_[k].released > cycle) continue;
        waiting++;
        if (youngest < 0 || pending_[k].sequence > pending_[size_t(youngest)].sequence) {
          youngest = int(k);
        }
      }
      if (!releasing_ && waiting > 0 &&
          (cycle - last_group_cycle_ > config_.hold_idle || waiting >= config_.hold_limit)) {
        releasing_ = true;
      }
      if (releasing_) {
        if (youngest < 0) {
          releasing_ = false;
        } else {
          returning_ = youngest;
        }
      }
    } else {
      std::vector<int> due;
      for (size_t k = 0; k < pending_.size(); k++) {
        if (pending_[k].due <= cycle) due.push_back(int(k));
      }
      if (!due.empty()) returning_ = due[random_.below(uint32_t(due.size()))];
    }
  }

  if (injecting_) {
    drive.ret = injected_.front();
  } else if (returning_ >= 0) {
    const Pending& current = pending_[size_t(returning_)];
    drive.ret = current.beats[current.sent];
  } else {
    drive.ret = ReturnPins();
  }
}

}  // namespace tb
