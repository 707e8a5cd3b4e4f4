// Command payloads, records and list formats of dm_tbr_pkg as plain C++ structs
#pragma once

#include <array>
#include <cstddef>
#include <cstdint>
#include <vector>

namespace dm {

// Enum values of dm_tbr_pkg
enum Opcode : uint8_t { OP_NOP = 0, OP_PASS_BEGIN = 1, OP_DRAW_STATE = 2, OP_DRAW = 3, OP_PASS_END = 4 };
enum Topology : uint8_t { TOPO_TRI_LIST = 0, TOPO_TRI_STRIP = 1, TOPO_TRI_FAN = 2 };
enum CullMode : uint8_t { CULL_NONE = 0, CULL_FRONT = 1, CULL_BACK = 2 };
enum FrontFace : uint8_t { FRONT_CW = 0, FRONT_CCW = 1 };
enum TileSize : uint8_t { TILE_32X32 = 0, TILE_32X16 = 1, TILE_16X16 = 2 };
enum TileOrder : uint8_t { ORDER_ROW_MAJOR = 0, ORDER_SERPENTINE = 1, ORDER_MORTON = 2 };
enum ColorFormat : uint8_t { FMT_RGBA8 = 0, FMT_RGB10A2 = 1, FMT_RGBA16F = 2 };
enum LoadOp : uint8_t { LOAD_DONT_CARE = 0, LOAD_LOAD = 1, LOAD_CLEAR = 2 };
enum StoreOp : uint8_t { STORE_NONE = 0, STORE_RESOLVE = 1, STORE_SAMPLES = 2, STORE_BOTH = 3 };
enum DepthStoreOp : uint8_t { DEPTH_STORE_STORE = 0, DEPTH_STORE_DISCARD = 1 };
enum Compare : uint8_t {
  CMP_NEVER = 0, CMP_LESS, CMP_EQUAL, CMP_LEQUAL, CMP_GREATER, CMP_NOTEQUAL, CMP_GEQUAL, CMP_ALWAYS
};
enum StencilOp : uint8_t {
  SOP_KEEP = 0, SOP_ZERO, SOP_REPLACE, SOP_INCR_SAT, SOP_DECR_SAT, SOP_INVERT, SOP_INCR_WRAP,
  SOP_DECR_WRAP
};
enum BlendFactor : uint8_t {
  BF_ZERO = 0, BF_ONE, BF_SRC_COLOR, BF_ONE_MINUS_SRC_COLOR, BF_DST_COLOR, BF_ONE_MINUS_DST_COLOR,
  BF_SRC_ALPHA, BF_ONE_MINUS_SRC_ALPHA, BF_DST_ALPHA, BF_ONE_MINUS_DST_ALPHA, BF_CONSTANT_COLOR,
  BF_ONE_MINUS_CONSTANT_COLOR, BF_CONSTANT_ALPHA, BF_ONE_MINUS_CONSTANT_ALPHA,
  BF_SRC_ALPHA_SATURATE
};
enum BlendEq : uint8_t { BEQ_ADD = 0, BEQ_SUBTRACT, BEQ_REVERSE_SUBTRACT, BEQ_MIN, BEQ_MAX };
enum RecordKind : uint8_t { REC_SCREEN = 0, REC_HOMOGENEOUS = 1 };
enum Client : uint8_t { CLIENT_CMD = 0, CLIENT_LIST, CLIENT_FETCH, CLIENT_LOAD, CLIENT_STORE };
enum AxiResp : uint8_t { AXI_OKAY = 0, AXI_EXOKAY = 1, AXI_SLVERR = 2, AXI_DECERR = 3 };
enum IrqCause : uint8_t {
  IRQ_CMD_ERROR = 0, IRQ_CONFIG_ERROR, IRQ_AXI_ERROR, IRQ_PARTIAL, IRQ_TAG_ERROR, IRQ_PASS_DONE,
  IRQ_RING_ERROR
};
enum Counter : uint8_t {
  CNT_TRI_IN = 0, CNT_TRI_NAN, CNT_TRI_FRUSTUM, CNT_TRI_CULLED, CNT_TRI_ZERO_AREA, CNT_TRI_HOMOG,
  CNT_TRI_BINNED, CNT_BIN_HITS, CNT_PARTIAL, CNT_TILES, CNT_GROUPS, CNT_PASSES
};
enum CmdError : uint8_t {
  CMD_ERR_NONE = 0, CMD_ERR_OPCODE, CMD_ERR_LENGTH, CMD_ERR_SEQUENCE, CMD_ERR_READ
};
enum CfgError : uint8_t {
  CFG_ERR_NONE = 0, CFG_ERR_AREA, CFG_ERR_BIN_BANKS, CFG_ERR_TILE_BYTES, CFG_ERR_RING,
  CFG_ERR_FORMAT
};

constexpr unsigned kNumCounters = 12;
constexpr unsigned kMaxTargets = 4;
constexpr unsigned kPassDwords = 30;
constexpr unsigned kDrawStateDwords = 14;
constexpr unsigned kDrawDwords = 3;
constexpr unsigned kBeStateBits = 291;

// Little-endian bit string: bit 0 is bit 0 of dword 0
class BitString {
 public:
  explicit BitString(size_t dwords = 0) : words_(dwords, 0) {}
  BitString(const uint32_t* dwords, size_t n) : words_(dwords, dwords + n) {}
  uint64_t get(unsigned lsb, unsigned width) const;
  void set(unsigned lsb, unsigned width, uint64_t value);
  const std::vector<uint32_t>& words() const { return words_; }
  std::vector<uint32_t>& words() { return words_; }

 private:
  std::vector<uint32_t> words_;
};

struct TargetConfig {
  bool enable = false;
  uint8_t format = FMT_RGBA8;
  uint8_t load_op = LOAD_DONT_CARE;
  uint8_t store_op = STORE_NONE;
  uint64_t base = 0;
  uint32_t pitch = 0;
  uint64_t clear_color = 0;
  uint64_t ms_base = 0;
  uint8_t reserved = 0;
};

struct DepthConfig {
  bool enable = false;
  uint8_t load_op = LOAD_DONT_CARE;
  uint8_t store_op = DEPTH_STORE_STORE;
  uint32_t clear_depth = 0;
  uint8_t clear_stencil = 0;
  uint64_t base = 0;
  uint32_t pitch = 0;
  uint64_t ms_base = 0;
  uint8_t reserved = 0;
};

struct PassState {
  bool partial_irq_en = false;
  bool msaa4 = false;
  uint8_t tile_size = TILE_32X32;
  uint8_t tile_order = ORDER_ROW_MAJOR;
  uint32_t width = 0;
  uint32_t height = 0;
  uint64_t ring_base = 0;
  uint32_t ring_size = 0;
  DepthConfig depth;
  TargetConfig target[kMaxTargets];
  uint8_t reserved = 0;

  std::array<uint32_t, kPassDwords> pack() const;
  static PassState unpack(const uint32_t* dwords);
};

struct StencilFace {
  uint8_t write_mask = 0;
  uint8_t read_mask = 0;
  uint8_t ref_value = 0;
  uint8_t zpass_op = SOP_KEEP;
  uint8_t zfail_op = SOP_KEEP;
  uint8_t fail_op = SOP_KEEP;
  uint8_t func = CMP_NEVER;
};

struct BlendTarget {
  bool enable = false;
  uint8_t src_rgb = BF_ONE;
  uint8_t dst_rgb = BF_ZERO;
  uint8_t eq_rgb = BEQ_ADD;
  uint8_t src_alpha = BF_ONE;
  uint8_t dst_alpha = BF_ZERO;
  uint8_t eq_alpha = BEQ_ADD;
  uint8_t write_mask = 0xF;
};

// Viewport values are FP32 bit patterns
struct FeState {
  uint8_t front_face = FRONT_CW;
  uint8_t cull_mode = CULL_NONE;
  uint32_t vp_x_scale = 0;
  uint32_t vp_x_offset = 0;
  uint32_t vp_y_scale = 0;
  uint32_t vp_y_offset = 0;
};

struct BeState {
  uint16_t draw_id = 0;
  bool may_discard = false;
  bool depth_test = false;
  bool depth_write = false;
  uint8_t depth_func = CMP_ALWAYS;
  bool stencil_enable = false;
  StencilFace stencil_front;
  StencilFace stencil_back;
  BlendTarget blend[kMaxTargets];
  uint64_t blend_constant = 0;

  // be_state_t at bit lsb of a bit string
  void pack_into(BitString& bits, unsigned lsb) const;
  static BeState unpack_from(const BitString& bits, unsigned lsb);
  bool operator==(const BeState& other) const;
  bool operator!=(const BeState& other) const { return !(*this == other); }
};

struct DrawState {
  FeState fe;
  BeState be;

  std::array<uint32_t, kDrawStateDwords> pack() const;
  static DrawState unpack(const uint32_t* dwords);
};

struct DrawCmd {
  bool restart_enable = false;
  uint8_t topology = TOPO_TRI_LIST;
  uint32_t vertex_count = 0;
  uint32_t restart_index = 0;

  std::array<uint32_t, kDrawDwords> pack() const;
  static DrawCmd unpack(const uint32_t* dwords);
};

inline uint32_t packet_header(uint8_t opcode, uint16_t length) {
  return (uint32_t(opcode) << 24) | length;
}

// screen_record_t, one 64-byte line
struct ScreenRecord {
  int32_t vx[3] = {0, 0, 0};
  int32_t vy[3] = {0, 0, 0};
  bool clamp = false;
  uint32_t z_ref = 0;
  uint32_t dzdx = 0;
  uint32_t dzdy = 0;
  uint32_t bary_scale[3] = {0, 0, 0};
  uint32_t index[3] = {0, 0, 0};
  uint32_t state_line = 0;
  bool det_positive = false;
  bool front_facing = false;
  uint8_t kind = REC_SCREEN;
  uint64_t reserved = 0;

  std::array<uint8_t, 64> pack() const;
  static ScreenRecord unpack(const uint8_t* line);
  bool operator==(const ScreenRecord& other) const;
  bool operator!=(const ScreenRecord& other) const { return !(*this == other); }
};

// homog_record_t, two 64-byte lines
struct HomogEdge {
  int64_t a = 0;  // 32-bit signed
  int64_t b = 0;  // 32-bit signed
  int64_t c = 0;  // 56-bit signed
  bool tie = false;
};

struct HomogRecord {
  HomogEdge edges[3];
  uint32_t x0 = 1;  // bbox, 13 bits each
  uint32_t y0 = 1;
  uint32_t x1 = 0;
  uint32_t y1 = 0;
  uint32_t z_ref = 0;
  uint32_t dzdx = 0;
  uint32_t dzdy = 0;
  int32_t x_ref = 0;  // 24-bit signed
  int32_t y_ref = 0;
  bool clamp = false;
  uint32_t bary_scale[3] = {0, 0, 0};
  uint32_t index[3] = {0, 0, 0};
  uint32_t state_line = 0;
  bool det_positive = false;
  bool front_facing = false;
  uint8_t kind = REC_HOMOGENEOUS;

  std::array<uint8_t, 128> pack() const;
  static HomogRecord unpack(const uint8_t* lines);
  bool operator==(const HomogRecord& other) const;
  bool operator!=(const HomogRecord& other) const { return !(*this == other); }
};

// list_entry_t and bin_header_t
struct ListEntryBits {
  uint32_t record_line = 0;
  uint8_t kind = REC_SCREEN;
  uint32_t pack() const { return (record_line & 0x3FFFFFFu) | (uint32_t(kind & 1) << 26); }
  static ListEntryBits unpack(uint32_t value) {
    return {value & 0x3FFFFFFu, uint8_t((value >> 26) & 1)};
  }
};

struct BinHeader {
  uint32_t head_chunk = 0;
  uint32_t entry_count = 0;
};

// Bytes per pixel of a colour format (format 3 is rejected by validation)
inline unsigned format_bytes(uint8_t format) { return format == FMT_RGBA16F ? 8 : 4; }

}  // namespace dm
