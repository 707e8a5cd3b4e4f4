// Back end: tile walk, loads, rasterization, depth, stencil, blend and stores
#include <algorithm>
#include <stdexcept>

#include "dm_shader.h"
#include "dm_stages.h"

namespace dm {

static int64_t tile_width(uint8_t tile_size) { return tile_size == TILE_16X16 ? 16 : 32; }
static int64_t tile_height(uint8_t tile_size) { return tile_size == TILE_32X32 ? 32 : 16; }

// Tiles of bin (bx, by) in their order inside the bin
static std::vector<std::pair<uint32_t, uint32_t>> tiles_of_bin(uint8_t tile_size, uint32_t bx,
                                                               uint32_t by) {
  if (tile_size == TILE_32X16) return {{bx, 2 * by}, {bx, 2 * by + 1}};
  if (tile_size == TILE_16X16) {
    return {{2 * bx, 2 * by}, {2 * bx + 1, 2 * by}, {2 * bx, 2 * by + 1}, {2 * bx + 1, 2 * by + 1}};
  }
  return {{bx, by}};
}

static uint64_t color_mask(uint8_t format) {
  return format == FMT_RGBA16F ? ~uint64_t(0) : 0xFFFFFFFFull;
}

std::vector<std::array<int, 4>> groups_of_block(const uint16_t quad[16]) {
  std::vector<int> classes[4];
  for (int qy = 0; qy < 4; qy++) {
    for (int qx = 0; qx < 4; qx++) {
      if (quad[qy * 4 + qx] != 0) classes[((qy & 1) << 1) | (qx & 1)].push_back(qy * 4 + qx);
    }
  }
  size_t count = 0;
  for (const auto& c : classes) count = std::max(count, c.size());
  std::vector<std::array<int, 4>> groups(count, {-1, -1, -1, -1});
  for (unsigned slot = 0; slot < 4; slot++) {
    for (size_t k = 0; k < classes[slot].size(); k++) groups[k][slot] = classes[slot][k];
  }
  return groups;
}

void BackEnd::begin_pass(const PassState& pass) {
  pass_ = pass;
  grid_ = bin_grid(pass);
  targets_ = 0;
  unsigned layers = 0;
  for (const TargetConfig& t : pass.target) {
    targets_ += t.enable ? 1 : 0;
    if (t.enable) layers += pass.msaa4 ? format_bytes(t.format) / 4 : 1;
  }
  deep_ = layers > 4;
  touched_.assign(4 * grid_.order.size(), 0);
}

// Memory access

void BackEnd::note_error(uint8_t client, uint64_t addr, bool write) {
  const MemoryFault* fault = scene_.fault_at(addr, write);
  if (!fault) return;
  const uint64_t line = addr & ~uint64_t(63);
  if (noted_errors_.emplace(std::make_pair(client, line), true).second) {
    errors_.push_back({client, fault->resp, line, false});
  }
}

uint64_t BackEnd::load(uint64_t addr, unsigned bytes) {
  note_error(CLIENT_LOAD, addr, false);
  return bytes == 8 ? mem_.read64(addr) : mem_.read32(addr);
}

void BackEnd::store_bytes(uint64_t addr, uint64_t value, unsigned bytes) {
  note_error(CLIENT_STORE, addr, true);
  if (bytes == 8) {
    mem_.write64(addr, value);
  } else {
    mem_.write32(addr, uint32_t(value));
  }
}

uint64_t BackEnd::color_address(unsigned slot, int64_t x, int64_t y) const {
  const TargetConfig& t = pass_.target[slot];
  return t.base + uint64_t(y) * t.pitch + uint64_t(x) * format_bytes(t.format);
}

uint64_t BackEnd::color_ms_address(unsigned slot, int64_t x, int64_t y, unsigned s) const {
  const TargetConfig& t = pass_.target[slot];
  const uint64_t bytes = format_bytes(t.format);
  return t.ms_base + uint64_t(y) * 4 * t.pitch + uint64_t(x) * 4 * bytes + s * bytes;
}

uint64_t BackEnd::depth_address(int64_t x, int64_t y, unsigned s) const {
  const DepthConfig& d = pass_.depth;
  if (pass_.msaa4) return d.ms_base + uint64_t(y) * 4 * d.pitch + uint64_t(x) * 16 + 4 * s;
  return d.base + uint64_t(y) * d.pitch + uint64_t(x) * 4;
}

// Jobs and tiles

BackEnd::TileBuffer BackEnd::make_tile(uint32_t tx, uint32_t ty) const {
  TileBuffer tile;
  tile.width = tile_width(pass_.tile_size);
  tile.height = tile_height(pass_.tile_size);
  tile.tx = tx;
  tile.ty = ty;
  tile.x0 = tile.width * tx;
  tile.y0 = tile.height * ty;
  tile.x_end = std::min<int64_t>(tile.x0 + tile.width, pass_.width);
  tile.y_end = std::min<int64_t>(tile.y0 + tile.height, pass_.height);
  tile.samples = pass_.msaa4 ? 4 : 1;
  const size_t size = size_t(tile.width * tile.height * tile.samples);
  for (auto& layer : tile.color) layer.assign(size, 0);
  tile.depth_stencil.assign(size, 0);
  tile.may_be_late.assign(size_t(tile.width / 2 * tile.height / 2), 0);
  return tile;
}

void BackEnd::render_job(const JobLists& job) {
  if (job.first_of_pass) std::fill(touched_.begin(), touched_.end(), 0);
  const bool last_render = !job.partial;

  for (size_t i = 0; i < grid_.order.size(); i++) {
    // Header, as the scheduler reads it; a failed header line reads as empty bins
    BinHeader header;
    const uint64_t header_addr = (pass_.ring_base + 8 * i) & ((uint64_t(1) << 40) - 1);
    if (const MemoryFault* fault = scene_.fault_at(header_addr, false)) {
      const uint64_t line = header_addr & ~uint64_t(63);
      if (noted_errors_.emplace(std::make_pair(uint8_t(CLIENT_FETCH), line), true).second) {
        errors_.push_back({CLIENT_FETCH, fault->resp, line, false});
      }
    } else {
      const uint64_t raw = mem_.read64(header_addr);
      header.head_chunk = uint32_t(raw);
      header.entry_count = uint32_t(raw >> 32);
      const BinHeader& written = job.bins[i].header;
      if (header.head_chunk != written.head_chunk || header.entry_count != written.entry_count) {
        throw std::logic_error("model: header in memory differs from the list writer's own");
      }
    }

    const auto tiles = tiles_of_bin(pass_.tile_size, job.bins[i].bx, job.bins[i].by);
    for (size_t n = 0; n < tiles.size(); n++) {
      TileBuffer tile = make_tile(tiles[n].first, tiles[n].second);
      if (tile.x0 >= int64_t(pass_.width) || tile.y0 >= int64_t(pass_.height)) continue;
      const bool touched = touched_[4 * i + n] != 0;
      if (header.entry_count != 0) {
        render_tile(job, i, header, tile, touched);
        if (job.partial) touched_[4 * i + n] = 1;
      } else if (last_render) {
        empty_tile(tile, touched);
      }
    }
  }
}

void BackEnd::render_tile(const JobLists& job, size_t bin, const BinHeader& header,
                          TileBuffer& tile, bool touched) {
  take_slot(tile, touched);
  stats.tiles++;
  prepare(tile, touched);

  const FetchOutcome fetched = fetch_list(mem_, pass_, header, &scene_);
  for (const AxiErrorRecord& error : fetched.errors) {
    if (noted_errors_.emplace(std::make_pair(error.client, error.addr), true).second) {
      errors_.push_back(error);
    }
  }
  for (const AxiErrorRecord& error : fetched.possible_errors) {
    if (noted_possible_.emplace(error.addr, error.pointer).second) possible_errors.push_back(error);
  }
  const std::vector<ListEntry>& entries = job.bins[bin].entries;
  if (fetched.primitives.size() > entries.size()) {
    throw std::logic_error("model: fetched more primitives than the list writer listed");
  }
  for (size_t j = 0; j < fetched.primitives.size(); j++) {
    const FetchedPrimitive& prim = fetched.primitives[j];
    const bool same_record = prim.kind == entries[j].kind &&
                             (prim.kind == REC_HOMOGENEOUS ? prim.homog == entries[j].homog
                                                           : prim.record == entries[j].record);
    if (prim.record_line != entries[j].record_line || !same_record ||
        prim.state != entries[j].state) {
      throw std::logic_error("model: list in memory differs from the list writer's own");
    }
    rasterize(tile, prim, entries[j].triangle);
  }
  store(tile, job.partial);
}

// Slots of the layout in order from reset, and the first slot of the other buffer at a layout
// change. A tile may find its blocks not yet ready when it loads, or when an earlier tile held
// words of its slot and may still be stored or drained.
void BackEnd::take_slot(TileBuffer& tile, bool touched) {
  const uint8_t layout = uint8_t(pass_.tile_size << 1 | (deep_ ? 1 : 0));
  unsigned slots = 2;
  if (pass_.tile_size == TILE_32X16 && !deep_) slots = 4;
  if (pass_.tile_size == TILE_16X16) slots = deep_ ? 4 : 8;
  if (!slot_taken_) {
    slot_ = 0;
  } else if (layout != layout_) {
    slot_ = (slot_ & 1) ? 0 : 1;
  } else {
    slot_ = uint8_t((slot_ + 1) % slots);
  }
  slot_taken_ = true;
  layout_ = layout;

  const unsigned index = slot_ >> 1;
  uint16_t blocks = 0xFFFF;
  if (pass_.tile_size == TILE_32X16 && !deep_) blocks = uint16_t(0xFF << (8 * (index & 1)));
  if (pass_.tile_size == TILE_16X16) {
    blocks = deep_ ? uint16_t(0x0F0F << (4 * (index & 1))) : uint16_t(0xF << (4 * index));
  }

  bool loads = touched;
  for (const TargetConfig& t : pass_.target) loads |= t.enable && t.load_op == LOAD_LOAD;
  loads |= pass_.depth.enable && pass_.depth.load_op == LOAD_LOAD;

  tile.slot = slot_;
  tile.buffer = uint8_t(slot_ & 1);
  tile.may_wait = loads || (held_blocks_[tile.buffer] & blocks) != 0;
  held_blocks_[tile.buffer] |= blocks;
}

void BackEnd::prepare(TileBuffer& tile, bool touched) {
  for (unsigned slot = 0; slot < kMaxTargets; slot++) {
    const TargetConfig& t = pass_.target[slot];
    const bool from_memory = t.enable && (touched || t.load_op == LOAD_LOAD);
    const unsigned bytes = format_bytes(t.format);
    for (int64_t y = tile.y0; y < tile.y_end; y++) {
      for (int64_t x = tile.x0; x < tile.x_end; x++) {
        for (unsigned s = 0; s < tile.samples; s++) {
          uint64_t value = t.clear_color & color_mask(t.format);
          if (from_memory) {
            const uint64_t addr =
                pass_.msaa4 ? color_ms_address(slot, x, y, s) : color_address(slot, x, y);
            value = load(addr, bytes);
          }
          tile.color[slot][tile.at(x, y, s)] = value;
        }
      }
    }
  }

  const DepthConfig& d = pass_.depth;
  const bool from_memory = d.enable && (touched || d.load_op == LOAD_LOAD);
  const uint32_t clear = (uint32_t(d.clear_stencil) << 24) | (d.clear_depth & 0xFFFFFF);
  for (int64_t y = tile.y0; y < tile.y_end; y++) {
    for (int64_t x = tile.x0; x < tile.x_end; x++) {
      for (unsigned s = 0; s < tile.samples; s++) {
        tile.depth_stencil[tile.at(x, y, s)] =
            from_memory ? uint32_t(load(depth_address(x, y, s), 4)) : clear;
      }
    }
  }
}

void BackEnd::store(const TileBuffer& tile, bool partial) {
  for (unsigned slot = 0; slot < kMaxTargets; slot++) {
    const TargetConfig& t = pass_.target[slot];
    if (!t.enable) continue;
    const unsigned bytes = format_bytes(t.format);
    bool samples_out;   // every sample to the surface that holds the pass's samples
    bool resolved_out;  // the target surface, resolved in a 4x pass
    if (partial) {
      samples_out = true;
      resolved_out = false;
    } else {
      samples_out = t.store_op == STORE_SAMPLES || t.store_op == STORE_BOTH;
      resolved_out = t.store_op == STORE_RESOLVE || t.store_op == STORE_BOTH;
      if (!pass_.msaa4 && samples_out) resolved_out = false;  // one surface in 1x
    }
    for (int64_t y = tile.y0; y < tile.y_end; y++) {
      for (int64_t x = tile.x0; x < tile.x_end; x++) {
        if (samples_out) {
          for (unsigned s = 0; s < tile.samples; s++) {
            const uint64_t addr =
                pass_.msaa4 ? color_ms_address(slot, x, y, s) : color_address(slot, x, y);
            store_bytes(addr, tile.color[slot][tile.at(x, y, s)], bytes);
          }
        }
        if (resolved_out) {
          uint64_t value = tile.color[slot][tile.at(x, y, 0)];
          if (pass_.msaa4) {
            uint64_t samples[4];
            for (unsigned s = 0; s < 4; s++) samples[s] = tile.color[slot][tile.at(x, y, s)];
            value = resolve_color(t.format, samples);
          }
          store_bytes(color_address(slot, x, y), value, bytes);
        }
      }
    }
  }

  const DepthConfig& d = pass_.depth;
  if (d.enable && (partial || d.store_op == DEPTH_STORE_STORE)) {
    for (int64_t y = tile.y0; y < tile.y_end; y++) {
      for (int64_t x = tile.x0; x < tile.x_end; x++) {
        for (unsigned s = 0; s < tile.samples; s++) {
          store_bytes(depth_address(x, y, s), tile.depth_stencil[tile.at(x, y, s)], 4);
        }
      }
    }
  }
}

// An empty tile in the last render, per attachment
void BackEnd::empty_tile(TileBuffer& tile, bool touched) {
  for (unsigned slot = 0; slot < kMaxTargets; slot++) {
    const TargetConfig& t = pass_.target[slot];
    if (!t.enable) continue;
    const bool resolves = t.store_op == STORE_RESOLVE || t.store_op == STORE_BOTH;
    const unsigned bytes = format_bytes(t.format);
    const bool resolve_from_memory =
        pass_.msaa4 && resolves && (touched || t.load_op == LOAD_LOAD);
    const bool write_clear = !touched && t.load_op == LOAD_CLEAR;
    for (int64_t y = tile.y0; y < tile.y_end; y++) {
      for (int64_t x = tile.x0; x < tile.x_end; x++) {
        if (resolve_from_memory) {
          uint64_t samples[4];
          for (unsigned s = 0; s < 4; s++) samples[s] = load(color_ms_address(slot, x, y, s), bytes);
          store_bytes(color_address(slot, x, y), resolve_color(t.format, samples), bytes);
        } else if (write_clear) {
          const uint64_t clear = t.clear_color & color_mask(t.format);
          const bool samples_out = t.store_op == STORE_SAMPLES || t.store_op == STORE_BOTH;
          const bool resolved_out = resolves && (pass_.msaa4 || !samples_out);
          if (samples_out) {
            for (unsigned s = 0; s < tile.samples; s++) {
              const uint64_t addr =
                  pass_.msaa4 ? color_ms_address(slot, x, y, s) : color_address(slot, x, y);
              store_bytes(addr, clear, bytes);
            }
          }
          if (resolved_out) {
            store_bytes(color_address(slot, x, y),
                        pass_.msaa4 ? resolve_clear(t.format, clear) : clear, bytes);
          }
        }
      }
    }
  }

  const DepthConfig& d = pass_.depth;
  if (d.enable && !touched && d.load_op == LOAD_CLEAR && d.store_op == DEPTH_STORE_STORE) {
    const uint32_t clear = (uint32_t(d.clear_stencil) << 24) | (d.clear_depth & 0xFFFFFF);
    for (int64_t y = tile.y0; y < tile.y_end; y++) {
      for (int64_t x = tile.x0; x < tile.x_end; x++) {
        for (unsigned s = 0; s < tile.samples; s++) store_bytes(depth_address(x, y, s), clear, 4);
      }
    }
  }
}

// Rasterization, tests and blend of one primitive in one tile

void BackEnd::rasterize(TileBuffer& tile, const FetchedPrimitive& prim, int32_t triangle) {
  const BeState& state = prim.state;
  const unsigned samples = tile.samples;

  // Edges, box and plane from either kind of record
  TriangleGeometry geometry;
  DepthPlane plane;
  PixelBox full_box;
  if (prim.kind == REC_HOMOGENEOUS) {
    const HomogRecord& h = prim.homog;
    geometry = geometry_from_homog(h);
    plane = depth_plane(h.z_ref, h.dzdx, h.dzdy, h.x_ref, h.y_ref, h.clamp);
    full_box.x0 = h.x0;
    full_box.y0 = h.y0;
    full_box.x1 = h.x1;
    full_box.y1 = h.y1;
  } else {
    geometry = geometry_from_record(prim.record);
    plane = depth_plane(prim.record);
    full_box = pixel_box(prim.record.vx, prim.record.vy, pass_.msaa4);
  }
  const uint32_t* index = geometry.index;
  const PixelBox box =
      intersect(full_box, tile.x0, tile.y0, tile.x_end - 1, tile.y_end - 1);
  if (full_box.empty() || box.empty()) return;

  auto sample_x = [&](int64_t px, unsigned s) {
    return 256 * px + 128 + (pass_.msaa4 ? kSampleOffsetX[s] : 0);
  };
  auto sample_y = [&](int64_t py, unsigned s) {
    return 256 * py + 128 + (pass_.msaa4 ? kSampleOffsetY[s] : 0);
  };

  for (int64_t block_y0 = tile.y0; block_y0 < tile.y0 + tile.height; block_y0 += 8) {
    for (int64_t block_x0 = tile.x0; block_x0 < tile.x0 + tile.width; block_x0 += 8) {
      if (block_x0 > box.x1 || block_x0 + 7 < box.x0) continue;
      if (block_y0 > box.y1 || block_y0 + 7 < box.y0) continue;

      // Coverage of the block's quads
      uint16_t coverage[16] = {};
      for (int64_t py = std::max(block_y0, box.y0); py <= std::min(block_y0 + 7, box.y1); py++) {
        for (int64_t px = std::max(block_x0, box.x0); px <= std::min(block_x0 + 7, box.x1); px++) {
          const int q = int((py - block_y0) / 2) * 4 + int((px - block_x0) / 2);
          const int p = int((py - block_y0) & 1) * 2 + int((px - block_x0) & 1);
          for (unsigned s = 0; s < samples; s++) {
            if (geometry.inside(sample_x(px, s), sample_y(py, s))) coverage[q] |= 1u << (4 * p + s);
          }
        }
      }
      const uint32_t block_key = uint32_t(block_y0 / 8) << 16 | uint32_t(block_x0 / 8);
      bool covered = false;
      for (uint16_t bits : coverage) covered |= bits != 0;
      if (!covered) continue;

      BlockCoverage* raster_block = nullptr;
      BlockCoverage* blended_block = nullptr;
      if (keep_coverage) {
        raster_block = &raster_coverage_[triangle][block_key];
        blended_block = &blended_coverage_[triangle][block_key];
        raster_block->block_x = blended_block->block_x = uint16_t(block_x0 / 8);
        raster_block->block_y = blended_block->block_y = uint16_t(block_y0 / 8);
      }

      auto location = [&](int q) {
        const int64_t quad_x = (block_x0 - tile.x0) / 2 + q % 4;
        const int64_t quad_y = (block_y0 - tile.y0) / 2 + q / 4;
        return size_t(quad_y * (tile.width / 2) + quad_x);
      };

      for (const auto& group : groups_of_block(coverage)) {
        // A group is late in a may_discard draw, when it tests depth or stencil and its block
        // may not be ready yet, or behind a group that can be late at one of its quads
        bool late_possible =
            state.may_discard || (tile.may_wait && (state.depth_test || state.stencil_enable));
        for (int q : group) late_possible |= q >= 0 && tile.may_be_late[location(q)] != 0;
        if (late_possible) {
          for (int q : group) {
            if (q >= 0) tile.may_be_late[location(q)] = 1;
          }
        }

        ExpectedGroup expected;
        expected.triangle = triangle;
        expected.tile_x = tile.tx;
        expected.tile_y = tile.ty;
        expected.slot = tile.slot;
        expected.buffer = tile.buffer;
        expected.block_x = uint16_t(block_x0 / 8);
        expected.block_y = uint16_t(block_y0 / 8);
        expected.can_be_early = !state.may_discard;
        expected.can_be_late = late_possible;
        expected.draw_id = state.draw_id;
        for (unsigned i = 0; i < 3; i++) expected.index[i] = index[i];
        expected.front_facing = geometry.front_facing;
        expected.may_discard = state.may_discard;
        expected.targets = uint8_t(targets_);

        bool any_in_range = false;
        bool any_survived = false;
        for (unsigned slot = 0; slot < 4; slot++) {
          const int q = group[slot];
          if (q < 0) continue;
          expected.quad[slot] = int8_t(q);
          if (raster_block) raster_block->quad[q] |= coverage[q];
          for (unsigned p = 0; p < 4; p++) {
            const int64_t px = block_x0 + 2 * (q % 4) + (p & 1);
            const int64_t py = block_y0 + 2 * (q / 4) + (p >> 1);
            const bool discarded =
                state.may_discard && shade_discard(state.draw_id, index, uint32_t(px),
                                                   uint32_t(py));
            for (unsigned s = 0; s < samples; s++) {
              if (((coverage[q] >> (4 * p + s)) & 1) == 0) continue;
              uint32_t d24 = 0;
              if (!sample_depth(plane, sample_x(px, s), sample_y(py, s), &d24)) continue;
              any_in_range = true;
              expected.late[slot] |= uint16_t(1u << (4 * p + s));
              if (discarded) continue;

              // Stencil and depth test of one sample, read and written as one step
              uint32_t& stored = tile.depth_stencil[tile.at(px, py, s)];
              const uint32_t stored_depth = stored & 0xFFFFFF;
              uint8_t stencil = uint8_t(stored >> 24);
              const StencilFace& face =
                  geometry.front_facing ? state.stencil_front : state.stencil_back;
              bool stencil_pass = true;
              if (state.stencil_enable) {
                stencil_pass = compare_passes(face.func, face.ref_value & face.read_mask,
                                              stencil & face.read_mask);
              }
              const bool depth_pass =
                  !state.depth_test || compare_passes(state.depth_func, d24, stored_depth);
              if (state.stencil_enable) {
                const uint8_t op =
                    !stencil_pass ? face.fail_op : (!depth_pass ? face.zfail_op : face.zpass_op);
                const uint8_t next = stencil_apply(op, stencil, face.ref_value);
                stencil = uint8_t((stencil & ~face.write_mask) | (next & face.write_mask));
              }
              const bool survived = stencil_pass && depth_pass;
              const uint32_t depth =
                  (survived && state.depth_test && state.depth_write) ? d24 : stored_depth;
              stored = (uint32_t(stencil) << 24) | depth;
              if (!survived) continue;

              // Blend of every target beat into this sample
              any_survived = true;
              expected.early[slot] |= uint16_t(1u << (4 * p + s));
              if (blended_block) blended_block->quad[q] |= uint16_t(1u << (4 * p + s));
              for (unsigned target = 0; target < targets_; target++) {
                const uint64_t source =
                    shade_color(state.draw_id, index, uint32_t(px), uint32_t(py), target);
                uint64_t& color = tile.color[target][tile.at(px, py, s)];
                color = blend_color(pass_.target[target].format, state.blend[target],
                                    state.blend_constant, source, color);
              }
            }
          }
        }

        // A late group goes to the shader with its in-range coverage, an early one with what
        // survived its test. Whether a group that can be late is late depends on timing.
        if (late_possible ? any_in_range : any_survived) stats.groups_max++;
        if (state.may_discard ? any_in_range : any_survived) stats.groups_min++;
        if (keep_coverage) groups_.push_back(expected);
      }
    }
  }
}

void BackEnd::export_coverage(std::vector<TriangleResult>& triangles) {
  for (auto& [triangle, blocks] : raster_coverage_) {
    for (auto& [key, block] : blocks) triangles.at(triangle).raster.push_back(block);
  }
  for (auto& [triangle, blocks] : blended_coverage_) {
    for (auto& [key, block] : blocks) {
      bool any = false;
      for (uint16_t bits : block.quad) any |= bits != 0;
      if (any) triangles.at(triangle).blended.push_back(block);
    }
  }
  raster_coverage_.clear();
  blended_coverage_.clear();
}

}  // namespace dm
