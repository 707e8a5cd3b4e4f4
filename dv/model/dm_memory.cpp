// Sparse byte memory shared by the model and the harness
#include "dm_memory.h"

#include <cstdio>
#include <cstring>

namespace dm {

static uint64_t mix64(uint64_t x) {
  x += 0x9E3779B97F4A7C15ull;
  x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
  x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
  return x ^ (x >> 31);
}

uint8_t Memory::fill(uint64_t addr) const {
  if (seed_ == 0) return 0;
  const uint64_t hash = mix64(seed_ * 0x2545F4914F6CDD1Dull ^ (addr >> 3));
  return uint8_t(hash >> (8 * (addr & 7)));
}

const uint8_t* Memory::find_page(uint64_t page) const {
  if (page == cached_page_) return cached_bytes_;
  const auto it = pages_.find(page);
  if (it == pages_.end()) return nullptr;
  cached_page_ = page;
  cached_bytes_ = const_cast<uint8_t*>(it->second.data());
  return cached_bytes_;
}

uint8_t Memory::read8(uint64_t addr) const {
  const uint8_t* bytes = find_page(addr >> kPageShift);
  if (!bytes) return fill(addr);
  return bytes[addr & (kPageBytes - 1)];
}

uint32_t Memory::read32(uint64_t addr) const {
  uint32_t value = 0;
  for (unsigned k = 0; k < 4; k++) value |= uint32_t(read8(addr + k)) << (8 * k);
  return value;
}

uint64_t Memory::read64(uint64_t addr) const {
  return uint64_t(read32(addr)) | (uint64_t(read32(addr + 4)) << 32);
}

void Memory::read(uint64_t addr, void* dst, size_t n) const {
  uint8_t* out = static_cast<uint8_t*>(dst);
  for (size_t k = 0; k < n; k++) out[k] = read8(addr + k);
}

std::vector<uint8_t>& Memory::page_for_write(uint64_t page) {
  auto it = pages_.find(page);
  if (it != pages_.end()) return it->second;
  std::vector<uint8_t> bytes(kPageBytes);
  for (uint64_t k = 0; k < kPageBytes; k++) bytes[k] = fill((page << kPageShift) + k);
  return pages_.emplace(page, std::move(bytes)).first->second;
}

void Memory::write8(uint64_t addr, uint8_t value) {
  const uint64_t page = addr >> kPageShift;
  if (page == cached_page_) {
    cached_bytes_[addr & (kPageBytes - 1)] = value;
    return;
  }
  std::vector<uint8_t>& bytes = page_for_write(page);
  cached_page_ = page;
  cached_bytes_ = bytes.data();
  bytes[addr & (kPageBytes - 1)] = value;
}

void Memory::write32(uint64_t addr, uint32_t value) {
  for (unsigned k = 0; k < 4; k++) write8(addr + k, uint8_t(value >> (8 * k)));
}

void Memory::write64(uint64_t addr, uint64_t value) {
  write32(addr, uint32_t(value));
  write32(addr + 4, uint32_t(value >> 32));
}

void Memory::write(uint64_t addr, const void* src, size_t n) {
  const uint8_t* in = static_cast<const uint8_t*>(src);
  for (size_t k = 0; k < n; k++) write8(addr + k, in[k]);
}

void Memory::write_masked(uint64_t addr, const uint8_t* src, uint64_t strb, size_t n) {
  for (size_t k = 0; k < n && k < 64; k++) {
    if ((strb >> k) & 1) write8(addr + k, src[k]);
  }
}

bool Memory::equal_range(const Memory& other, uint64_t addr, size_t n,
                         std::string* first_diff) const {
  for (size_t k = 0; k < n; k++) {
    const uint8_t expected = read8(addr + k);
    const uint8_t seen = other.read8(addr + k);
    if (expected != seen) {
      if (first_diff) {
        char text[128];
        std::snprintf(text, sizeof text, "byte 0x%010llx: expected 0x%02x, seen 0x%02x",
                      static_cast<unsigned long long>(addr + k), expected, seen);
        *first_diff = text;
      }
      return false;
    }
  }
  return true;
}

size_t Memory::count_diff(const Memory& other, uint64_t addr, size_t n) const {
  size_t count = 0;
  for (size_t k = 0; k < n; k++) count += read8(addr + k) != other.read8(addr + k);
  return count;
}

}  // namespace dm
