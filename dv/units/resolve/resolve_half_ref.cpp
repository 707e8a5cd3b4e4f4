// FP16 box resolve in host arithmetic: FP16 to float is exact, float sums round to nearest even,
// and the compiler's _Float16 conversion rounds the mean to nearest even.
#include <cstdint>
#include <cstring>

extern "C" int resolve_half_ref(int x0, int x1, int x2, int x3) {
  const uint16_t bits[4] = {uint16_t(x0), uint16_t(x1), uint16_t(x2), uint16_t(x3)};
  float value[4];
  for (int s = 0; s < 4; s++) {
    _Float16 h;
    std::memcpy(&h, &bits[s], 2);
    value[s] = float(h);
  }
  volatile float pair0 = value[0] + value[1];
  volatile float pair1 = value[2] + value[3];
  volatile float total = pair0 + pair1;
  const float mean = total * 0.25f;
  if (mean != mean) return 0x7E00;
  const _Float16 result = _Float16(mean);
  uint16_t out;
  std::memcpy(&out, &result, 2);
  return out;
}
