// Vertex source: the vertices of each draw, up to two per beat, with random gaps
#pragma once

#include <cstdint>
#include <vector>

#include "dm_scene.h"
#include "tb_pins.h"
#include "tb_util.h"

namespace tb {

class VertexSource {
 public:
  explicit VertexSource(uint64_t seed) : random_(seed) {}

  // The stream in draw order and the vertex count of every DRAW packet, in order
  void load(const std::vector<dm::Vertex>& vertices, const std::vector<uint32_t>& draw_counts);
  void clock(uint64_t cycle, bool ready, VertexPins& drive);
  void reset(VertexPins& drive);

  double gap = 0.2;  // chance of no beat in a cycle where one could be offered
  size_t taken() const { return taken_; }
  size_t total() const { return vertices_.size(); }
  bool done() const { return taken_ == vertices_.size(); }
  // Some but not all vertices of the current draw have been taken
  bool inside_draw() const;
  uint64_t first_cycle = 0;  // of the first and last beat taken
  uint64_t last_cycle = 0;
  uint64_t beats = 0;

  // Offers the next beat already in the first cycle, used for the access right after reset
  void offer_now(VertexPins& drive);

 private:
  void next_beat(VertexPins& drive);

  Random random_;
  std::vector<dm::Vertex> vertices_;
  std::vector<size_t> draw_end_;  // index one past each draw's last vertex
  size_t taken_ = 0;
  size_t draw_ = 0;
};

// Vertex counts of the DRAW packets of a command stream, up to the first packet that the
// command processor would refuse
std::vector<uint32_t> draw_vertex_counts(const std::vector<uint32_t>& commands);

}  // namespace tb
