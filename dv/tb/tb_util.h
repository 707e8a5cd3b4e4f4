// Random numbers and error reporting shared by the harness models
#pragma once

#include <cstdarg>
#include <cstdint>
#include <string>

namespace tb {

// Small deterministic generator (splitmix64), one per model so that models do not disturb
// each other's sequences
class Random {
 public:
  explicit Random(uint64_t seed = 1) : state_(seed) {}
  void seed(uint64_t seed) { state_ = seed; }
  uint64_t next() {
    uint64_t z = (state_ += 0x9E3779B97F4A7C15ull);
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
    return z ^ (z >> 31);
  }
  // Uniform in [0, n)
  uint32_t below(uint32_t n) { return n == 0 ? 0 : uint32_t((next() >> 32) % n); }
  // Uniform in [lo, hi]
  int64_t range(int64_t lo, int64_t hi) { return lo + int64_t(next() % uint64_t(hi - lo + 1)); }
  double uniform() { return double(next() >> 11) * (1.0 / 9007199254740992.0); }
  bool chance(double p) { return p >= 1.0 || (p > 0.0 && uniform() < p); }

 private:
  uint64_t state_;
};

// Every check of the harness reports through here, and the run fails when any error was
// reported. The first few messages of each check are printed with the cycle, so that one check
// failing in every cycle does not hide the others.
class Errors {
 public:
  static void report(const char* format, ...) __attribute__((format(printf, 1, 2)));
  static void note(const char* format, ...) __attribute__((format(printf, 1, 2)));
  static unsigned count() { return count_; }
  static void set_cycle(uint64_t cycle) { cycle_ = cycle; }
  static uint64_t cycle() { return cycle_; }
  static void set_limit(unsigned limit) { limit_ = limit; }

 private:
  static unsigned count_;
  static unsigned printed_;
  static unsigned limit_;
  static uint64_t cycle_;
};

std::string strprintf(const char* format, ...) __attribute__((format(printf, 1, 2)));

}  // namespace tb
