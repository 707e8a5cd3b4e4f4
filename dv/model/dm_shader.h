// Deterministic fragment shader model used by the model and the harness
#pragma once

#include <cstdint>

namespace dm {

// Four FP16 channels, R in bits 15:0 and A in bits 63:48. Mostly values in [0, 1], with some
// negative values and some above one so that clamping is exercised. Never NaN or infinite.
uint64_t shade_color(uint16_t draw_id, const uint32_t idx[3], uint32_t px, uint32_t py,
                     unsigned target);

// About 30% of pixels are discarded. Only meaningful for draws with may_discard set.
bool shade_discard(uint16_t draw_id, const uint32_t idx[3], uint32_t px, uint32_t py);

}  // namespace dm
