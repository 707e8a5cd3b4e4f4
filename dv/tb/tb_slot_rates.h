// Tile rate scenes for the tile slots, and port figures shared with the load gap tests
#pragma once

#include <cstdint>

#include "tb_env.h"
#include "tb_run.h"
#include "tb_util.h"

namespace tb {

// Two opaque layers over cleared 32x32 tiles, every gap judged against 16 cycles
void test_slot_two_layer(int argc, char** argv, const EnvConfig& config, Random& random);
// Tiles whose store takes longer than their rendering, measured and printed only
void test_slot_store_bound(int argc, char** argv, const EnvConfig& config, Random& random);

// Time from the first to the last store line of a tile written on the W channels
struct ReadOutSpan {
  unsigned tiles = 0;
  double mean = 0.0;
  uint64_t max = 0;
  uint64_t min = 0;
  double mean_by_buffer[2] = {};
  unsigned tiles_by_buffer[2] = {};
};
ReadOutSpan read_out_span(const ResolveTraffic& traffic);

// Tiles from their first load request to their last store response, and from their first load
// line landed to their last store line written, most at once and mean over the run
struct TilesInFlight {
  unsigned tiles = 0;
  unsigned max = 0;
  double mean = 0.0;
  unsigned held_max = 0;
  double held_mean = 0.0;
};
TilesInFlight tiles_in_flight(const ResolveTraffic& traffic);

}  // namespace tb
