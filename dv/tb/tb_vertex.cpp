// Vertex source
#include "tb_vertex.h"

#include "dm_scene.h"

namespace tb {

std::vector<uint32_t> draw_vertex_counts(const std::vector<uint32_t>& commands) {
  std::vector<uint32_t> counts;
  size_t at = 0;
  while (at < commands.size()) {
    const uint8_t opcode = uint8_t(commands[at] >> 24);
    const uint32_t length = commands[at] & 0xFFFF;
    if (opcode > dm::OP_PASS_END) break;
    if (opcode == dm::OP_DRAW) {
      if (length != dm::kDrawDwords || at + 3 >= commands.size()) break;
      counts.push_back(commands[at + 2]);
    }
    at += 1 + length;
  }
  return counts;
}

void VertexSource::load(const std::vector<dm::Vertex>& vertices,
                        const std::vector<uint32_t>& draw_counts) {
  vertices_ = vertices;
  draw_end_.clear();
  size_t end = 0;
  for (uint32_t count : draw_counts) {
    end += count;
    if (end > vertices_.size()) end = vertices_.size();
    if (end > 0 && (draw_end_.empty() || draw_end_.back() != end)) draw_end_.push_back(end);
  }
  if (draw_end_.empty() || draw_end_.back() != vertices_.size()) {
    draw_end_.push_back(vertices_.size());
  }
  taken_ = 0;
  draw_ = 0;
  beats = 0;
}

void VertexSource::reset(VertexPins& drive) {
  vertices_.clear();
  draw_end_.clear();
  taken_ = 0;
  draw_ = 0;
  drive = VertexPins();
}

void VertexSource::next_beat(VertexPins& drive) {
  drive = VertexPins();
  if (taken_ >= vertices_.size()) return;
  while (draw_ < draw_end_.size() && draw_end_[draw_] <= taken_) draw_++;
  const size_t end = draw_ < draw_end_.size() ? draw_end_[draw_] : vertices_.size();
  const unsigned lanes = end - taken_ >= 2 ? 2 : 1;
  drive.valid = true;
  drive.lane_valid = lanes == 2 ? 3 : 1;
  for (unsigned lane = 0; lane < lanes; lane++) {
    const dm::Vertex& v = vertices_[taken_ + lane];
    drive.index[lane] = v.index;
    drive.x[lane] = dm::f32_bits(v.x);
    drive.y[lane] = dm::f32_bits(v.y);
    drive.z[lane] = dm::f32_bits(v.z);
    drive.w[lane] = dm::f32_bits(v.w);
  }
}

bool VertexSource::inside_draw() const {
  size_t start = 0;
  for (size_t end : draw_end_) {
    if (taken_ < end) return taken_ > start;
    start = end;
  }
  return false;
}

void VertexSource::offer_now(VertexPins& drive) { next_beat(drive); }

void VertexSource::clock(uint64_t cycle, bool ready, VertexPins& drive) {
  if (drive.valid && ready) {
    if (beats == 0) first_cycle = cycle;
    last_cycle = cycle;
    beats++;
    taken_ += drive.lane_valid == 3 ? 2 : 1;
    drive = VertexPins();
  }
  // A beat on offer stays until it is taken
  if (!drive.valid && !random_.chance(gap)) next_beat(drive);
}

}  // namespace tb
