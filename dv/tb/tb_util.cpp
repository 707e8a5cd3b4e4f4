// Error reporting of the harness
#include "tb_util.h"

#include <cstdio>
#include <map>

namespace tb {

unsigned Errors::count_ = 0;
unsigned Errors::printed_ = 0;
unsigned Errors::limit_ = 200;
uint64_t Errors::cycle_ = 0;

void Errors::report(const char* format, ...) {
  static std::map<const char*, unsigned> per_check;
  count_++;
  const unsigned seen = ++per_check[format];
  if (seen > 3 || printed_ >= limit_) {
    if (seen == 4) std::printf("(further errors of this check are counted but not printed)\n");
    return;
  }
  printed_++;
  std::va_list args;
  va_start(args, format);
  std::printf("FAIL [cycle %llu] ", static_cast<unsigned long long>(cycle_));
  std::vprintf(format, args);
  std::printf("\n");
  va_end(args);
  std::fflush(stdout);
}

void Errors::note(const char* format, ...) {
  std::va_list args;
  va_start(args, format);
  std::printf("[cycle %llu] ", static_cast<unsigned long long>(cycle_));
  std::vprintf(format, args);
  std::printf("\n");
  va_end(args);
  std::fflush(stdout);
}

std::string strprintf(const char* format, ...) {
  char buffer[1024];
  std::va_list args;
  va_start(args, format);
  std::vsnprintf(buffer, sizeof buffer, format, args);
  va_end(args);
  return buffer;
}

}  // namespace tb
