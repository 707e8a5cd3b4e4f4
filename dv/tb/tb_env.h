// Clock, reset and port drivers around the Verilated dm_tbr
#pragma once

#include <cstdint>
#include <functional>
#include <memory>
#include <string>

#include "dm_memory.h"
#include "tb_apb.h"
#include "tb_axi.h"
#include "tb_pins.h"
#include "tb_shader.h"
#include "tb_util.h"
#include "tb_vertex.h"

class Vdm_tbr;
class VerilatedContext;

namespace tb {

// Register offsets of the register map
namespace reg {
constexpr uint16_t kId = 0x000;
constexpr uint16_t kVersion = 0x004;
constexpr uint16_t kCtrl = 0x008;
constexpr uint16_t kStatus = 0x00C;
constexpr uint16_t kCmdRingBaseLo = 0x010;
constexpr uint16_t kCmdRingBaseHi = 0x014;
constexpr uint16_t kCmdRingSize = 0x018;
constexpr uint16_t kCmdWptr = 0x01C;
constexpr uint16_t kCmdRptr = 0x020;
constexpr uint16_t kIrqStatus = 0x024;
constexpr uint16_t kIrqEnable = 0x028;
constexpr uint16_t kCmdError = 0x030;
constexpr uint16_t kCmdErrorOffset = 0x034;
constexpr uint16_t kCfgError = 0x038;
constexpr uint16_t kAxiError = 0x040;
constexpr uint16_t kAxiErrorAddrLo = 0x044;
constexpr uint16_t kAxiErrorAddrHi = 0x048;
constexpr uint16_t kTagError = 0x04C;
constexpr uint16_t kShare0 = 0x050;
constexpr uint16_t kAxiAttr = 0x064;
constexpr uint16_t kCounter0 = 0x080;
constexpr uint32_t kCtrlEnable = 1;
constexpr uint32_t kCtrlStop = 2;
constexpr uint32_t kStatusIdle = 1;
constexpr uint32_t kStatusHalted = 2;
}  // namespace reg

struct EnvConfig {
  uint64_t seed = 1;
  AxiConfig axi;
  ShaderConfig shader;
  double vertex_gap = 0.2;
  uint64_t idle_limit = 30000;    // cycles without a handshake on any port before a test fails
  uint64_t cycle_budget = 4000000;
};

class Env {
 public:
  // Each Env has a simulation context of its own, made from the command line's plusargs
  Env(int argc, char** argv, const EnvConfig& config);
  ~Env();

  // One clock cycle: inputs as driven, outputs sampled before the rising edge, models updated
  void step();
  void run(uint64_t cycles) {
    for (uint64_t k = 0; k < cycles; k++) step();
  }
  // Steps until cond holds; false (with an error) when the watchdog or the limit ends it first
  bool wait_until(const std::function<bool()>& cond, uint64_t limit, const char* what);

  // Reset. rst_ni is low for the given cycles; with models set, the AXI memory, the vertex
  // source and the shader are reset with the block (the "reset together" way)
  void assert_reset(bool models);
  void release_reset();
  void reset(unsigned cycles, bool models);
  bool in_reset() const { return !out_of_reset_; }

  // Register access through the APB requester; the blocking forms step the clock
  void write_reg(uint16_t addr, uint32_t data, int expect_error = 0, uint8_t strb = 0xF);
  uint32_t read_reg(uint16_t addr, int expect_error = 0);
  void post_write(uint16_t addr, uint32_t data, int expect_error = 0, uint8_t strb = 0xF);
  void post_read(uint16_t addr, std::function<void(uint32_t, bool)> done, int expect_error = 0);

  // Interrupt service: when irq_o is high the causes are read, IRQ_PARTIAL and IRQ_PASS_DONE
  // are cleared and counted, and every other pending cause is masked in IRQ_ENABLE so that it
  // stays visible in IRQ_STATUS (clearing IRQ_AXI_ERROR would also re-arm AXI_ERROR)
  void enable_irq_service(uint32_t enable);
  std::function<void(uint32_t causes)> on_irq;
  uint32_t irq_seen = 0;
  unsigned partial_irqs = 0;
  unsigned pass_done_irqs = 0;

  uint64_t cycle() const { return cycle_; }
  uint64_t last_progress() const { return last_progress_; }
  bool watchdog_fired() const { return watchdog_fired_; }

  EnvConfig config;
  dm::Memory memory;
  AxiMemory axi;
  Shader shader;
  VertexSource vertices;
  ApbRequester apb;

  // Pins of this cycle
  AxiManagerPins axi_out[kAxiPorts];
  AxiSubordinatePins axi_in[kAxiPorts];
  GroupPins group_out;
  ShaderDrive shader_in;
  VertexPins vertex_in;
  ApbRequestPins apb_in;
  ApbResponsePins apb_out;
  bool vtx_ready = false;
  bool ret_ready = false;
  bool irq = false;

  // Puts pins changed by a test outside step() onto the block's inputs
  void drive_inputs() { apply_inputs(); }

  // Called once per cycle after the outputs are sampled and before the models update
  std::function<void()> on_cycle;

 private:
  void sample_outputs();
  void apply_inputs();
  void check_reset_outputs();
  void service_irq();

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vdm_tbr> top_;
  uint64_t cycle_ = 0;
  bool rst_n_ = false;
  unsigned since_release_ = 0;
  unsigned reset_edges_ = 0;
  bool powered_ = false;
  bool out_of_reset_ = false;
  uint64_t last_progress_ = 0;
  uint64_t progress_marker_ = 0;
  bool watchdog_fired_ = false;
  bool irq_busy_ = false;
  uint32_t irq_enable_ = 0;
};

}  // namespace tb
