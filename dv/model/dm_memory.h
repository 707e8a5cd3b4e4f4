// Sparse byte memory shared by the model and the harness
#pragma once

#include <cstddef>
#include <cstdint>
#include <string>
#include <unordered_map>
#include <vector>

namespace dm {

// Bytes that were never written read as a hash of the seed and the address, so a random
// initial image is the same in the model and the harness. Seed zero reads as all zero.
class Memory {
 public:
  Memory() = default;
  explicit Memory(uint64_t seed) : seed_(seed) {}
  Memory(const Memory& other) : seed_(other.seed_), pages_(other.pages_) {}
  Memory& operator=(const Memory& other) {
    seed_ = other.seed_;
    pages_ = other.pages_;
    cached_page_ = ~uint64_t(0);
    cached_bytes_ = nullptr;
    return *this;
  }

  uint64_t seed() const { return seed_; }
  uint8_t fill(uint64_t addr) const;

  uint8_t read8(uint64_t addr) const;
  uint32_t read32(uint64_t addr) const;
  uint64_t read64(uint64_t addr) const;
  void read(uint64_t addr, void* dst, size_t n) const;

  void write8(uint64_t addr, uint8_t value);
  void write32(uint64_t addr, uint32_t value);
  void write64(uint64_t addr, uint64_t value);
  void write(uint64_t addr, const void* src, size_t n);
  // Byte k is written when bit k of strb is set (n <= 64)
  void write_masked(uint64_t addr, const uint8_t* src, uint64_t strb, size_t n);

  // True when the n bytes at addr read the same in both; otherwise describes the first difference
  // (this memory's byte as expected, the other's as seen)
  bool equal_range(const Memory& other, uint64_t addr, size_t n, std::string* first_diff) const;
  // Number of differing bytes in the range
  size_t count_diff(const Memory& other, uint64_t addr, size_t n) const;

 private:
  static constexpr unsigned kPageShift = 12;
  static constexpr uint64_t kPageBytes = uint64_t(1) << kPageShift;

  std::vector<uint8_t>& page_for_write(uint64_t page);
  const uint8_t* find_page(uint64_t page) const;

  uint64_t seed_ = 0;
  std::unordered_map<uint64_t, std::vector<uint8_t>> pages_;

  // Last page looked up; map nodes keep their address, so the pointer stays valid
  mutable uint64_t cached_page_ = ~uint64_t(0);
  mutable uint8_t* cached_bytes_ = nullptr;
};

}  // namespace dm
