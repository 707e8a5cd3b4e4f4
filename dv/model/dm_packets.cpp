// Packing of command payloads and records as the packed structs of dm_tbr_pkg
#include "dm_packets.h"

namespace dm {

uint64_t BitString::get(unsigned lsb, unsigned width) const {
  uint64_t value = 0;
  for (unsigned k = 0; k < width; k++) {
    const unsigned bit = lsb + k;
    const unsigned word = bit / 32;
    if (word < words_.size() && ((words_[word] >> (bit % 32)) & 1)) value |= uint64_t(1) << k;
  }
  return value;
}

void BitString::set(unsigned lsb, unsigned width, uint64_t value) {
  for (unsigned k = 0; k < width; k++) {
    const unsigned bit = lsb + k;
    const unsigned word = bit / 32;
    if (word >= words_.size()) words_.resize(word + 1, 0);
    const uint32_t mask = uint32_t(1) << (bit % 32);
    if ((value >> k) & 1) {
      words_[word] |= mask;
    } else {
      words_[word] &= ~mask;
    }
  }
}

// pass_state_t
namespace {
constexpr unsigned kTargetLsb = 250;
constexpr unsigned kTargetBits = 176;
constexpr unsigned kDepthLsb = 110;
constexpr unsigned kBeLsb = 136;
}  // namespace

std::array<uint32_t, kPassDwords> PassState::pack() const {
  BitString bits(kPassDwords);
  bits.set(0, 6, reserved);
  bits.set(6, 1, partial_irq_en);
  bits.set(7, 1, msaa4);
  bits.set(8, 2, tile_size);
  bits.set(10, 2, tile_order);
  bits.set(12, 13, width);
  bits.set(25, 13, height);
  bits.set(38, 40, ring_base);
  bits.set(78, 32, ring_size);

  const unsigned d = kDepthLsb;
  bits.set(d + 0, 3, depth.reserved);
  bits.set(d + 3, 1, depth.enable);
  bits.set(d + 4, 2, depth.load_op);
  bits.set(d + 6, 2, depth.store_op);
  bits.set(d + 8, 24, depth.clear_depth);
  bits.set(d + 32, 8, depth.clear_stencil);
  bits.set(d + 40, 40, depth.base);
  bits.set(d + 80, 20, depth.pitch);
  bits.set(d + 100, 40, depth.ms_base);

  for (unsigned i = 0; i < kMaxTargets; i++) {
    const TargetConfig& t = target[i];
    const unsigned lsb = kTargetLsb + kTargetBits * i;
    bits.set(lsb + 0, 5, t.reserved);
    bits.set(lsb + 5, 1, t.enable);
    bits.set(lsb + 6, 2, t.format);
    bits.set(lsb + 8, 2, t.load_op);
    bits.set(lsb + 10, 2, t.store_op);
    bits.set(lsb + 12, 40, t.base);
    bits.set(lsb + 52, 20, t.pitch);
    bits.set(lsb + 72, 64, t.clear_color);
    bits.set(lsb + 136, 40, t.ms_base);
  }
  std::array<uint32_t, kPassDwords> out{};
  for (unsigned k = 0; k < kPassDwords; k++) out[k] = bits.words()[k];
  return out;
}

PassState PassState::unpack(const uint32_t* dwords) {
  const BitString bits(dwords, kPassDwords);
  PassState p;
  p.reserved = uint8_t(bits.get(0, 6));
  p.partial_irq_en = bits.get(6, 1);
  p.msaa4 = bits.get(7, 1);
  p.tile_size = uint8_t(bits.get(8, 2));
  p.tile_order = uint8_t(bits.get(10, 2));
  p.width = uint32_t(bits.get(12, 13));
  p.height = uint32_t(bits.get(25, 13));
  p.ring_base = bits.get(38, 40);
  p.ring_size = uint32_t(bits.get(78, 32));

  const unsigned d = kDepthLsb;
  p.depth.reserved = uint8_t(bits.get(d + 0, 3));
  p.depth.enable = bits.get(d + 3, 1);
  p.depth.load_op = uint8_t(bits.get(d + 4, 2));
  p.depth.store_op = uint8_t(bits.get(d + 6, 2));
  p.depth.clear_depth = uint32_t(bits.get(d + 8, 24));
  p.depth.clear_stencil = uint8_t(bits.get(d + 32, 8));
  p.depth.base = bits.get(d + 40, 40);
  p.depth.pitch = uint32_t(bits.get(d + 80, 20));
  p.depth.ms_base = bits.get(d + 100, 40);

  for (unsigned i = 0; i < kMaxTargets; i++) {
    TargetConfig& t = p.target[i];
    const unsigned lsb = kTargetLsb + kTargetBits * i;
    t.reserved = uint8_t(bits.get(lsb + 0, 5));
    t.enable = bits.get(lsb + 5, 1);
    t.format = uint8_t(bits.get(lsb + 6, 2));
    t.load_op = uint8_t(bits.get(lsb + 8, 2));
    t.store_op = uint8_t(bits.get(lsb + 10, 2));
    t.base = bits.get(lsb + 12, 40);
    t.pitch = uint32_t(bits.get(lsb + 52, 20));
    t.clear_color = bits.get(lsb + 72, 64);
    t.ms_base = bits.get(lsb + 136, 40);
  }
  return p;
}

// stencil_face_t and blend_target_t
static void pack_face(BitString& bits, unsigned lsb, const StencilFace& f) {
  bits.set(lsb + 0, 3, 0);
  bits.set(lsb + 3, 8, f.write_mask);
  bits.set(lsb + 11, 8, f.read_mask);
  bits.set(lsb + 19, 8, f.ref_value);
  bits.set(lsb + 27, 3, f.zpass_op);
  bits.set(lsb + 30, 3, f.zfail_op);
  bits.set(lsb + 33, 3, f.fail_op);
  bits.set(lsb + 36, 3, f.func);
}

static StencilFace unpack_face(const BitString& bits, unsigned lsb) {
  StencilFace f;
  f.write_mask = uint8_t(bits.get(lsb + 3, 8));
  f.read_mask = uint8_t(bits.get(lsb + 11, 8));
  f.ref_value = uint8_t(bits.get(lsb + 19, 8));
  f.zpass_op = uint8_t(bits.get(lsb + 27, 3));
  f.zfail_op = uint8_t(bits.get(lsb + 30, 3));
  f.fail_op = uint8_t(bits.get(lsb + 33, 3));
  f.func = uint8_t(bits.get(lsb + 36, 3));
  return f;
}

static void pack_blend(BitString& bits, unsigned lsb, const BlendTarget& b) {
  bits.set(lsb + 0, 3, 0);
  bits.set(lsb + 3, 4, b.write_mask);
  bits.set(lsb + 7, 3, b.eq_alpha);
  bits.set(lsb + 10, 4, b.dst_alpha);
  bits.set(lsb + 14, 4, b.src_alpha);
  bits.set(lsb + 18, 3, b.eq_rgb);
  bits.set(lsb + 21, 4, b.dst_rgb);
  bits.set(lsb + 25, 4, b.src_rgb);
  bits.set(lsb + 29, 1, b.enable);
}

static BlendTarget unpack_blend(const BitString& bits, unsigned lsb) {
  BlendTarget b;
  b.write_mask = uint8_t(bits.get(lsb + 3, 4));
  b.eq_alpha = uint8_t(bits.get(lsb + 7, 3));
  b.dst_alpha = uint8_t(bits.get(lsb + 10, 4));
  b.src_alpha = uint8_t(bits.get(lsb + 14, 4));
  b.eq_rgb = uint8_t(bits.get(lsb + 18, 3));
  b.dst_rgb = uint8_t(bits.get(lsb + 21, 4));
  b.src_rgb = uint8_t(bits.get(lsb + 25, 4));
  b.enable = bits.get(lsb + 29, 1);
  return b;
}

// be_state_t: reserved 5:0, draw_id 21:6, may_discard 22, depth_test 23, depth_write 24,
// depth_func 27:25, stencil_enable 28, stencil_front 67:29, stencil_back 106:68,
// blend[i] at 107 + 30i, blend_constant 290:227
void BeState::pack_into(BitString& bits, unsigned lsb) const {
  bits.set(lsb + 0, 6, 0);
  bits.set(lsb + 6, 16, draw_id);
  bits.set(lsb + 22, 1, may_discard);
  bits.set(lsb + 23, 1, depth_test);
  bits.set(lsb + 24, 1, depth_write);
  bits.set(lsb + 25, 3, depth_func);
  bits.set(lsb + 28, 1, stencil_enable);
  pack_face(bits, lsb + 29, stencil_front);
  pack_face(bits, lsb + 68, stencil_back);
  for (unsigned i = 0; i < kMaxTargets; i++) pack_blend(bits, lsb + 107 + 30 * i, blend[i]);
  bits.set(lsb + 227, 64, blend_constant);
}

BeState BeState::unpack_from(const BitString& bits, unsigned lsb) {
  BeState s;
  s.draw_id = uint16_t(bits.get(lsb + 6, 16));
  s.may_discard = bits.get(lsb + 22, 1);
  s.depth_test = bits.get(lsb + 23, 1);
  s.depth_write = bits.get(lsb + 24, 1);
  s.depth_func = uint8_t(bits.get(lsb + 25, 3));
  s.stencil_enable = bits.get(lsb + 28, 1);
  s.stencil_front = unpack_face(bits, lsb + 29);
  s.stencil_back = unpack_face(bits, lsb + 68);
  for (unsigned i = 0; i < kMaxTargets; i++) s.blend[i] = unpack_blend(bits, lsb + 107 + 30 * i);
  s.blend_constant = bits.get(lsb + 227, 64);
  return s;
}

bool BeState::operator==(const BeState& other) const {
  BitString mine(10);
  BitString theirs(10);
  pack_into(mine, 0);
  other.pack_into(theirs, 0);
  return mine.words() == theirs.words();
}

std::array<uint32_t, kDrawStateDwords> DrawState::pack() const {
  BitString bits(kDrawStateDwords);
  bits.set(0, 5, 0);
  bits.set(5, 1, fe.front_face);
  bits.set(6, 2, fe.cull_mode);
  bits.set(8, 32, fe.vp_x_scale);
  bits.set(40, 32, fe.vp_x_offset);
  bits.set(72, 32, fe.vp_y_scale);
  bits.set(104, 32, fe.vp_y_offset);
  be.pack_into(bits, kBeLsb);
  std::array<uint32_t, kDrawStateDwords> out{};
  for (unsigned k = 0; k < kDrawStateDwords; k++) out[k] = bits.words()[k];
  return out;
}

DrawState DrawState::unpack(const uint32_t* dwords) {
  const BitString bits(dwords, kDrawStateDwords);
  DrawState s;
  s.fe.front_face = uint8_t(bits.get(5, 1));
  s.fe.cull_mode = uint8_t(bits.get(6, 2));
  s.fe.vp_x_scale = uint32_t(bits.get(8, 32));
  s.fe.vp_x_offset = uint32_t(bits.get(40, 32));
  s.fe.vp_y_scale = uint32_t(bits.get(72, 32));
  s.fe.vp_y_offset = uint32_t(bits.get(104, 32));
  s.be = BeState::unpack_from(bits, kBeLsb);
  return s;
}

std::array<uint32_t, kDrawDwords> DrawCmd::pack() const {
  std::array<uint32_t, kDrawDwords> out{};
  out[0] = (uint32_t(restart_enable) << 29) | (uint32_t(topology & 3) << 30);
  out[1] = vertex_count;
  out[2] = restart_index;
  return out;
}

DrawCmd DrawCmd::unpack(const uint32_t* dwords) {
  DrawCmd d;
  d.restart_enable = (dwords[0] >> 29) & 1;
  d.topology = uint8_t((dwords[0] >> 30) & 3);
  d.vertex_count = dwords[1];
  d.restart_index = dwords[2];
  return d;
}

// screen_record_t: vx[i] at 24i, vy[i] at 72 + 24i, clamp 144, z_ref 176:145, dzdx 208:177,
// dzdy 240:209, bary_scale[i] at 241 + 32i, index[i] at 337 + 32i, state_line 458:433,
// det_positive 459, front_facing 460, kind 461, reserved 511:462
std::array<uint8_t, 64> ScreenRecord::pack() const {
  BitString bits(16);
  for (unsigned i = 0; i < 3; i++) {
    bits.set(24 * i, 24, uint32_t(vx[i]) & 0xFFFFFFu);
    bits.set(72 + 24 * i, 24, uint32_t(vy[i]) & 0xFFFFFFu);
    bits.set(241 + 32 * i, 32, bary_scale[i]);
    bits.set(337 + 32 * i, 32, index[i]);
  }
  bits.set(144, 1, clamp);
  bits.set(145, 32, z_ref);
  bits.set(177, 32, dzdx);
  bits.set(209, 32, dzdy);
  bits.set(433, 26, state_line);
  bits.set(459, 1, det_positive);
  bits.set(460, 1, front_facing);
  bits.set(461, 1, kind);
  bits.set(462, 50, reserved);
  std::array<uint8_t, 64> out{};
  for (unsigned k = 0; k < 64; k++) out[k] = uint8_t(bits.words()[k / 4] >> (8 * (k % 4)));
  return out;
}

static int32_t sign_extend24(uint64_t value) {
  return int32_t(uint32_t(value << 8)) >> 8;
}

ScreenRecord ScreenRecord::unpack(const uint8_t* line) {
  BitString bits(16);
  for (unsigned k = 0; k < 16; k++) {
    bits.words()[k] = uint32_t(line[4 * k]) | (uint32_t(line[4 * k + 1]) << 8) |
                      (uint32_t(line[4 * k + 2]) << 16) | (uint32_t(line[4 * k + 3]) << 24);
  }
  ScreenRecord r;
  for (unsigned i = 0; i < 3; i++) {
    r.vx[i] = sign_extend24(bits.get(24 * i, 24));
    r.vy[i] = sign_extend24(bits.get(72 + 24 * i, 24));
    r.bary_scale[i] = uint32_t(bits.get(241 + 32 * i, 32));
    r.index[i] = uint32_t(bits.get(337 + 32 * i, 32));
  }
  r.clamp = bits.get(144, 1);
  r.z_ref = uint32_t(bits.get(145, 32));
  r.dzdx = uint32_t(bits.get(177, 32));
  r.dzdy = uint32_t(bits.get(209, 32));
  r.state_line = uint32_t(bits.get(433, 26));
  r.det_positive = bits.get(459, 1);
  r.front_facing = bits.get(460, 1);
  r.kind = uint8_t(bits.get(461, 1));
  r.reserved = bits.get(462, 50);
  return r;
}

bool ScreenRecord::operator==(const ScreenRecord& other) const { return pack() == other.pack(); }

// homog_record_t: edges[i] at 121i (tie 0, c 56:1, b 88:57, a 120:89), bbox at 363 (y1, x1, y0,
// x0 from the low end, 13 bits each), plane at 415 (clamp 0, y_ref 24:1, x_ref 48:25,
// dzdy 80:49, dzdx 112:81, z_ref 144:113), bary_scale[i] at 560 + 32i, index[i] at 656 + 32i,
// state_line 777:752, det_positive 778, front_facing 779, kind 780, reserved 1023:781
static int64_t sign_extend(uint64_t value, unsigned bits) {
  return int64_t(value << (64 - bits)) >> (64 - bits);
}

std::array<uint8_t, 128> HomogRecord::pack() const {
  BitString bits(32);
  for (unsigned i = 0; i < 3; i++) {
    const unsigned lsb = 121 * i;
    bits.set(lsb, 1, edges[i].tie);
    bits.set(lsb + 1, 56, uint64_t(edges[i].c));
    bits.set(lsb + 57, 32, uint64_t(edges[i].b));
    bits.set(lsb + 89, 32, uint64_t(edges[i].a));
  }
  bits.set(363, 13, y1);
  bits.set(376, 13, x1);
  bits.set(389, 13, y0);
  bits.set(402, 13, x0);
  bits.set(415, 1, clamp);
  bits.set(416, 24, uint64_t(y_ref));
  bits.set(440, 24, uint64_t(x_ref));
  bits.set(464, 32, dzdy);
  bits.set(496, 32, dzdx);
  bits.set(528, 32, z_ref);
  for (unsigned i = 0; i < 3; i++) {
    bits.set(560 + 32 * i, 32, bary_scale[i]);
    bits.set(656 + 32 * i, 32, index[i]);
  }
  bits.set(752, 26, state_line);
  bits.set(778, 1, det_positive);
  bits.set(779, 1, front_facing);
  bits.set(780, 1, kind);
  std::array<uint8_t, 128> out{};
  for (unsigned k = 0; k < 128; k++) out[k] = uint8_t(bits.words()[k / 4] >> (8 * (k % 4)));
  return out;
}

HomogRecord HomogRecord::unpack(const uint8_t* lines) {
  BitString bits(32);
  for (unsigned k = 0; k < 32; k++) {
    bits.words()[k] = uint32_t(lines[4 * k]) | (uint32_t(lines[4 * k + 1]) << 8) |
                      (uint32_t(lines[4 * k + 2]) << 16) | (uint32_t(lines[4 * k + 3]) << 24);
  }
  HomogRecord r;
  for (unsigned i = 0; i < 3; i++) {
    const unsigned lsb = 121 * i;
    r.edges[i].tie = bits.get(lsb, 1);
    r.edges[i].c = sign_extend(bits.get(lsb + 1, 56), 56);
    r.edges[i].b = sign_extend(bits.get(lsb + 57, 32), 32);
    r.edges[i].a = sign_extend(bits.get(lsb + 89, 32), 32);
  }
  r.y1 = uint32_t(bits.get(363, 13));
  r.x1 = uint32_t(bits.get(376, 13));
  r.y0 = uint32_t(bits.get(389, 13));
  r.x0 = uint32_t(bits.get(402, 13));
  r.clamp = bits.get(415, 1);
  r.y_ref = int32_t(sign_extend(bits.get(416, 24), 24));
  r.x_ref = int32_t(sign_extend(bits.get(440, 24), 24));
  r.dzdy = uint32_t(bits.get(464, 32));
  r.dzdx = uint32_t(bits.get(496, 32));
  r.z_ref = uint32_t(bits.get(528, 32));
  for (unsigned i = 0; i < 3; i++) {
    r.bary_scale[i] = uint32_t(bits.get(560 + 32 * i, 32));
    r.index[i] = uint32_t(bits.get(656 + 32 * i, 32));
  }
  r.state_line = uint32_t(bits.get(752, 26));
  r.det_positive = bits.get(778, 1);
  r.front_facing = bits.get(779, 1);
  r.kind = uint8_t(bits.get(780, 1));
  return r;
}

bool HomogRecord::operator==(const HomogRecord& other) const { return pack() == other.pack(); }

}  // namespace dm
