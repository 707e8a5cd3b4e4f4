// Everything one test feeds the block, and a builder for the command stream
#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "dm_memory.h"
#include "dm_packets.h"

namespace dm {

struct Vertex {
  uint32_t index = 0;
  float x = 0.0f;
  float y = 0.0f;
  float z = 0.0f;
  float w = 1.0f;
};

// A byte range the block writes and the harness compares after the run
struct SurfaceRange {
  std::string name;
  uint64_t addr = 0;
  uint64_t bytes = 0;
};

// A line whose AXI responses carry an error. The harness injects it, the model predicts it.
// A faulty read still returns the memory's bytes, and a faulty write is still carried out.
struct MemoryFault {
  uint64_t line_addr = 0;  // 64-byte aligned
  uint8_t resp = AXI_SLVERR;
  bool on_read = true;
  bool on_write = false;
};

struct Scene {
  std::string name;

  // Command ring; the stream starts at ring offset 0 (both pointers are zero after reset)
  uint64_t cmd_ring_base = 0x100000;
  uint32_t cmd_ring_size = 0x10000;
  std::vector<uint32_t> commands;

  // Vertex stream in draw order, exactly each draw's vertex_count
  std::vector<Vertex> vertices;

  // Initial memory, without the command ring (see write_ring)
  Memory memory;

  // Registers
  uint32_t share[5] = {4, 3, 4, 2, 3};
  uint32_t axi_attr = 0;
  uint32_t irq_enable = 0x7F;

  std::vector<SurfaceRange> surfaces;
  std::vector<MemoryFault> faults;

  // Byte offset of command dword i in the ring, and the write pointer after the whole stream
  uint32_t ring_offset(size_t dword) const;
  uint32_t cmd_wptr() const { return ring_offset(commands.size()); }
  // The stream fits the ring when it is at most size - 4 bytes, so it can be written at once
  bool ring_fits() const { return uint64_t(commands.size()) * 4 + 4 <= cmd_ring_size; }
  // Writes every command dword at its ring address (requires ring_fits)
  void write_ring(Memory& mem) const;
  // The fault on a line, or nullptr
  const MemoryFault* fault_at(uint64_t addr, bool write) const;
};

// Byte ranges a pass can write: every enabled target and multisample surface and the depth
// surface, from the first byte of pixel (0, 0) to the last byte of the last pixel
std::vector<SurfaceRange> pass_surfaces(const PassState& pass);

class SceneBuilder {
 public:
  explicit SceneBuilder(Scene& scene) : scene_(scene) {}

  void pass_begin(const PassState& pass, bool declare_surfaces = true);
  void draw_state(const DrawState& state);
  // vertex_count is vertices.size(); the vertices join the stream
  void draw(uint8_t topology, const std::vector<Vertex>& vertices, bool restart_enable = false,
            uint32_t restart_index = 0xFFFFFFFFu);
  // A DRAW packet with its own count, taking count vertices from the given list
  void draw_raw(const DrawCmd& cmd, const std::vector<Vertex>& vertices);
  void pass_end();
  void nop(uint16_t length);
  void raw(const std::vector<uint32_t>& dwords);
  void vertices(const std::vector<Vertex>& vertices);

 private:
  Scene& scene_;
};

// FP32 bit pattern of a float
uint32_t f32_bits(float value);
float bits_f32(uint32_t bits);

// Viewport that maps NDC [-1, 1] to [0, width] x [0, height] pixels, y down
FeState viewport_state(uint32_t width, uint32_t height);

}  // namespace dm
