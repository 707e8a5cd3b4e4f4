// Scene description and command stream builder
#include "dm_scene.h"

#include <cstring>
#include <stdexcept>

namespace dm {

uint32_t f32_bits(float value) {
  uint32_t bits;
  std::memcpy(&bits, &value, 4);
  return bits;
}

float bits_f32(uint32_t bits) {
  float value;
  std::memcpy(&value, &bits, 4);
  return value;
}

uint32_t Scene::ring_offset(size_t dword) const {
  if (cmd_ring_size == 0) throw std::logic_error("scene: command ring size is zero");
  return uint32_t((uint64_t(dword) * 4) % cmd_ring_size);
}

void Scene::write_ring(Memory& mem) const {
  if (!ring_fits()) throw std::logic_error("scene: command stream does not fit its ring");
  for (size_t k = 0; k < commands.size(); k++) {
    mem.write32(cmd_ring_base + ring_offset(k), commands[k]);
  }
}

const MemoryFault* Scene::fault_at(uint64_t addr, bool write) const {
  const uint64_t line = addr & ~uint64_t(63);
  for (const MemoryFault& fault : faults) {
    if (fault.line_addr == line && (write ? fault.on_write : fault.on_read)) return &fault;
  }
  return nullptr;
}

std::vector<SurfaceRange> pass_surfaces(const PassState& pass) {
  std::vector<SurfaceRange> ranges;
  if (pass.width == 0 || pass.height == 0) return ranges;
  const uint64_t rows = pass.height - 1;
  for (unsigned i = 0; i < kMaxTargets; i++) {
    const TargetConfig& t = pass.target[i];
    if (!t.enable) continue;
    const uint64_t bytes = format_bytes(t.format);
    ranges.push_back({"target" + std::to_string(i), t.base, rows * t.pitch + pass.width * bytes});
    if (pass.msaa4) {
      ranges.push_back({"target" + std::to_string(i) + "_ms", t.ms_base,
                        rows * 4 * t.pitch + pass.width * 4 * bytes});
    }
  }
  if (pass.depth.enable) {
    if (pass.msaa4) {
      ranges.push_back(
          {"depth_ms", pass.depth.ms_base, rows * 4 * pass.depth.pitch + pass.width * 16ull});
    } else {
      ranges.push_back({"depth", pass.depth.base, rows * pass.depth.pitch + pass.width * 4ull});
    }
  }
  return ranges;
}

void SceneBuilder::pass_begin(const PassState& pass, bool declare_surfaces) {
  scene_.commands.push_back(packet_header(OP_PASS_BEGIN, kPassDwords));
  for (uint32_t dword : pass.pack()) scene_.commands.push_back(dword);
  if (declare_surfaces) {
    for (const SurfaceRange& range : pass_surfaces(pass)) scene_.surfaces.push_back(range);
  }
}

void SceneBuilder::draw_state(const DrawState& state) {
  scene_.commands.push_back(packet_header(OP_DRAW_STATE, kDrawStateDwords));
  for (uint32_t dword : state.pack()) scene_.commands.push_back(dword);
}

void SceneBuilder::draw(uint8_t topology, const std::vector<Vertex>& vertices, bool restart_enable,
                        uint32_t restart_index) {
  DrawCmd cmd;
  cmd.topology = topology;
  cmd.restart_enable = restart_enable;
  cmd.restart_index = restart_index;
  cmd.vertex_count = uint32_t(vertices.size());
  draw_raw(cmd, vertices);
}

void SceneBuilder::draw_raw(const DrawCmd& cmd, const std::vector<Vertex>& vertices) {
  scene_.commands.push_back(packet_header(OP_DRAW, kDrawDwords));
  for (uint32_t dword : cmd.pack()) scene_.commands.push_back(dword);
  this->vertices(vertices);
}

void SceneBuilder::pass_end() { scene_.commands.push_back(packet_header(OP_PASS_END, 0)); }

void SceneBuilder::nop(uint16_t length) {
  scene_.commands.push_back(packet_header(OP_NOP, length));
  for (uint16_t k = 0; k < length; k++) scene_.commands.push_back(0);
}

void SceneBuilder::raw(const std::vector<uint32_t>& dwords) {
  scene_.commands.insert(scene_.commands.end(), dwords.begin(), dwords.end());
}

void SceneBuilder::vertices(const std::vector<Vertex>& vertices) {
  scene_.vertices.insert(scene_.vertices.end(), vertices.begin(), vertices.end());
}

FeState viewport_state(uint32_t width, uint32_t height) {
  FeState fe;
  fe.vp_x_scale = f32_bits(float(width) / 2.0f);
  fe.vp_x_offset = f32_bits(float(width) / 2.0f);
  fe.vp_y_scale = f32_bits(-float(height) / 2.0f);
  fe.vp_y_offset = f32_bits(float(height) / 2.0f);
  return fe;
}

}  // namespace dm
