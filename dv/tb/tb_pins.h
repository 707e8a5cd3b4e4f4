// Port values of dm_tbr as plain structs, one struct per port and direction
#pragma once

#include <cstdint>

namespace tb {

constexpr unsigned kAxiPorts = 2;
constexpr unsigned kAxiDataWords = 8;  // 256 bits
constexpr unsigned kGroupPixels = 16;
constexpr unsigned kGroupQuads = 4;

// Driven by the block on one AXI port
struct AxiManagerPins {
  bool awvalid = false;
  uint16_t awid = 0;
  uint64_t awaddr = 0;
  uint8_t awlen = 0;
  uint8_t awsize = 0;
  uint8_t awburst = 0;
  uint8_t awcache = 0;
  uint8_t awprot = 0;
  bool wvalid = false;
  uint32_t wdata[kAxiDataWords] = {};
  uint32_t wstrb = 0;
  bool wlast = false;
  bool bready = false;
  bool arvalid = false;
  uint16_t arid = 0;
  uint64_t araddr = 0;
  uint8_t arlen = 0;
  uint8_t arsize = 0;
  uint8_t arburst = 0;
  uint8_t arcache = 0;
  uint8_t arprot = 0;
  bool rready = false;
};

// Driven by the testbench on one AXI port
struct AxiSubordinatePins {
  bool awready = false;
  bool wready = false;
  bool bvalid = false;
  uint16_t bid = 0;
  uint8_t bresp = 0;
  bool arready = false;
  bool rvalid = false;
  uint16_t rid = 0;
  uint32_t rdata[kAxiDataWords] = {};
  uint8_t rresp = 0;
  bool rlast = false;
};

struct ApbRequestPins {
  uint16_t paddr = 0;
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint32_t pwdata = 0;
  uint8_t pstrb = 0;
  uint8_t pprot = 0;
};

struct ApbResponsePins {
  uint32_t prdata = 0;
  bool pready = false;
  bool pslverr = false;
};

struct VertexPins {
  bool valid = false;
  uint8_t lane_valid = 0;
  uint32_t index[2] = {};
  uint32_t x[2] = {};
  uint32_t y[2] = {};
  uint32_t z[2] = {};
  uint32_t w[2] = {};
};

// Group port, driven by the block
struct GroupPins {
  bool valid = false;
  uint8_t tag = 0;
  uint8_t buffer = 0;
  uint16_t block_x = 0;
  uint16_t block_y = 0;
  uint8_t quad_valid = 0;
  uint8_t quad_x[kGroupQuads] = {};
  uint8_t quad_y[kGroupQuads] = {};
  uint16_t coverage[kGroupQuads] = {};
  uint32_t b1[kGroupPixels] = {};
  uint32_t b2[kGroupPixels] = {};
  uint32_t depth[kGroupPixels] = {};
  uint32_t index[3] = {};
  uint16_t draw_id = 0;
  bool front_facing = false;
  bool may_discard = false;
  uint8_t targets = 0;
};

// Shaded return port, driven by the testbench
struct ReturnPins {
  bool valid = false;
  uint8_t tag = 0;
  uint8_t target = 0;
  uint64_t color[kGroupPixels] = {};
  uint16_t discard = 0;
};

}  // namespace tb
