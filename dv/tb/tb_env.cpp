// Clock, reset and port drivers around the Verilated dm_tbr
#include "tb_env.h"

#include <cstring>
#include <string>

#include "Vdm_tbr.h"
#include "verilated.h"

namespace tb {

static VerilatedContext* make_context(int argc, char** argv) {
  VerilatedContext* context = new VerilatedContext;
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  context->errorLimit(100);
  return context;
}

Env::Env(int argc, char** argv, const EnvConfig& cfg)
    : config(cfg),
      axi(memory, cfg.axi, cfg.seed * 0x100000001B3ull + 11),
      shader(cfg.shader, cfg.seed * 0x100000001B3ull + 23),
      vertices(cfg.seed * 0x100000001B3ull + 37),
      context_(make_context(argc, argv)),
      top_(new Vdm_tbr(context_.get(), "dm_tbr")) {
  vertices.gap = cfg.vertex_gap;
  // Assertions stay off until the first clock edge in reset. The simulator models an
  // asynchronous reset as an edge, so a flop behind the reset synchronizer keeps its random
  // power-up value until that clock edge, where silicon would already hold it in reset.
  context_->assertOn(false);

  // rst_ni starts high and falls, so the asynchronous reset sees an edge
  top_->clk_i = 0;
  top_->rst_ni = 1;
  apply_inputs();
  top_->eval();
  context_->timeInc(1);
  rst_n_ = false;
  top_->rst_ni = 0;
  top_->eval();
}

Env::~Env() {
  top_->final();
  if (context_->gotError()) Errors::report("the simulation reported an error");
#if VM_COVERAGE
  // Every environment keeps counters of its own, so the first writes the run's file and each
  // later one a numbered file beside it
  static unsigned environments = 0;
  const std::string file = context_->coverageFilename();
  context_->coveragep()->write(environments ? file + "." + std::to_string(environments) : file);
  environments++;
#endif
  top_.reset();
}

// Output sampling

#define TB_AXI_OUT(N)                                                                  \
  do {                                                                                 \
    AxiManagerPins& o = axi_out[N];                                                    \
    o.awvalid = top_->m##N##_axi_awvalid_o;                                            \
    o.awid = top_->m##N##_axi_awid_o;                                                  \
    o.awaddr = top_->m##N##_axi_awaddr_o;                                              \
    o.awlen = top_->m##N##_axi_awlen_o;                                                \
    o.awsize = top_->m##N##_axi_awsize_o;                                              \
    o.awburst = top_->m##N##_axi_awburst_o;                                            \
    o.awcache = top_->m##N##_axi_awcache_o;                                            \
    o.awprot = top_->m##N##_axi_awprot_o;                                              \
    o.wvalid = top_->m##N##_axi_wvalid_o;                                              \
    for (unsigned k = 0; k < kAxiDataWords; k++) o.wdata[k] = top_->m##N##_axi_wdata_o[k]; \
    o.wstrb = top_->m##N##_axi_wstrb_o;                                                \
    o.wlast = top_->m##N##_axi_wlast_o;                                                \
    o.bready = top_->m##N##_axi_bready_o;                                              \
    o.arvalid = top_->m##N##_axi_arvalid_o;                                            \
    o.arid = top_->m##N##_axi_arid_o;                                                  \
    o.araddr = top_->m##N##_axi_araddr_o;                                              \
    o.arlen = top_->m##N##_axi_arlen_o;                                                \
    o.arsize = top_->m##N##_axi_arsize_o;                                              \
    o.arburst = top_->m##N##_axi_arburst_o;                                            \
    o.arcache = top_->m##N##_axi_arcache_o;                                            \
    o.arprot = top_->m##N##_axi_arprot_o;                                              \
    o.rready = top_->m##N##_axi_rready_o;                                              \
  } while (0)

#define TB_AXI_IN(N)                                                                   \
  do {                                                                                 \
    const AxiSubordinatePins& i = axi_in[N];                                           \
    top_->m##N##_axi_awready_i = i.awready;                                            \
    top_->m##N##_axi_wready_i = i.wready;                                              \
    top_->m##N##_axi_bvalid_i = i.bvalid;                                              \
    top_->m##N##_axi_bid_i = i.bid;                                                    \
    top_->m##N##_axi_bresp_i = i.bresp;                                                \
    top_->m##N##_axi_arready_i = i.arready;                                            \
    top_->m##N##_axi_rvalid_i = i.rvalid;                                              \
    top_->m##N##_axi_rid_i = i.rid;                                                    \
    for (unsigned k = 0; k < kAxiDataWords; k++) top_->m##N##_axi_rdata_i[k] = i.rdata[k]; \
    top_->m##N##_axi_rresp_i = i.rresp;                                                \
    top_->m##N##_axi_rlast_i = i.rlast;                                                \
  } while (0)

void Env::sample_outputs() {
  TB_AXI_OUT(0);
  TB_AXI_OUT(1);

  apb_out.prdata = top_->apb_prdata_o;
  apb_out.pready = top_->apb_pready_o;
  apb_out.pslverr = top_->apb_pslverr_o;
  vtx_ready = top_->vtx_ready_o;
  ret_ready = top_->ret_ready_o;
  irq = top_->irq_o;

  GroupPins& g = group_out;
  g.valid = top_->grp_valid_o;
  if (g.valid) {
    g.tag = top_->grp_tag_o;
    g.buffer = top_->grp_buffer_o;
    g.block_x = top_->grp_block_x_o;
    g.block_y = top_->grp_block_y_o;
    g.quad_valid = top_->grp_quad_valid_o;
    const uint32_t qx = top_->grp_quad_x_o;
    const uint32_t qy = top_->grp_quad_y_o;
    const uint64_t coverage = top_->grp_coverage_o;
    for (unsigned q = 0; q < kGroupQuads; q++) {
      g.quad_x[q] = (qx >> (2 * q)) & 3;
      g.quad_y[q] = (qy >> (2 * q)) & 3;
      g.coverage[q] = uint16_t(coverage >> (16 * q));
    }
    for (unsigned p = 0; p < kGroupPixels; p++) {
      g.b1[p] = top_->grp_b1_o[p];
      g.b2[p] = top_->grp_b2_o[p];
      g.depth[p] = top_->grp_depth_o[p];
    }
    for (unsigned k = 0; k < 3; k++) g.index[k] = top_->grp_index_o[k];
    g.draw_id = top_->grp_draw_id_o;
    g.front_facing = top_->grp_front_facing_o;
    g.may_discard = top_->grp_may_discard_o;
    g.targets = top_->grp_targets_o;
  }
}

void Env::apply_inputs() {
  top_->rst_ni = rst_n_;
  TB_AXI_IN(0);
  TB_AXI_IN(1);

  top_->apb_paddr_i = apb_in.paddr;
  top_->apb_psel_i = apb_in.psel;
  top_->apb_penable_i = apb_in.penable;
  top_->apb_pwrite_i = apb_in.pwrite;
  top_->apb_pwdata_i = apb_in.pwdata;
  top_->apb_pstrb_i = apb_in.pstrb;
  top_->apb_pprot_i = apb_in.pprot;

  top_->vtx_valid_i = vertex_in.valid;
  top_->vtx_lane_valid_i = vertex_in.lane_valid;
  top_->vtx_index_i = uint64_t(vertex_in.index[0]) | uint64_t(vertex_in.index[1]) << 32;
  top_->vtx_x_i = uint64_t(vertex_in.x[0]) | uint64_t(vertex_in.x[1]) << 32;
  top_->vtx_y_i = uint64_t(vertex_in.y[0]) | uint64_t(vertex_in.y[1]) << 32;
  top_->vtx_z_i = uint64_t(vertex_in.z[0]) | uint64_t(vertex_in.z[1]) << 32;
  top_->vtx_w_i = uint64_t(vertex_in.w[0]) | uint64_t(vertex_in.w[1]) << 32;

  top_->grp_ready_i = shader_in.grp_ready;
  const ReturnPins& r = shader_in.ret;
  top_->ret_valid_i = r.valid;
  top_->ret_tag_i = r.tag;
  top_->ret_target_i = r.target;
  for (unsigned p = 0; p < kGroupPixels; p++) {
    top_->ret_color_i[2 * p] = uint32_t(r.color[p]);
    top_->ret_color_i[2 * p + 1] = uint32_t(r.color[p] >> 32);
  }
  top_->ret_discard_i = r.discard;
}

// Every ready and valid output and irq_o stay low until two edges after rst_ni rises
void Env::check_reset_outputs() {
  for (unsigned p = 0; p < kAxiPorts; p++) {
    const AxiManagerPins& o = axi_out[p];
    if (o.awvalid || o.wvalid || o.arvalid || o.bready || o.rready) {
      Errors::report("axi m%u: valid or ready output high while the block is in reset", p);
    }
  }
  if (vtx_ready || ret_ready || group_out.valid || apb_out.pready || irq) {
    Errors::report("vtx_ready %u ret_ready %u grp_valid %u pready %u irq %u while the block is "
                   "in reset",
                   vtx_ready, ret_ready, group_out.valid, apb_out.pready, irq);
  }
}

void Env::step() {
  Errors::set_cycle(cycle_);

  // Settle with this cycle's inputs, then sample
  top_->clk_i = 0;
  top_->eval();
  sample_outputs();
  // At power-up the flops only see the asynchronous reset at their first edge in simulation
  if (!out_of_reset_ && (reset_edges_ > 0 || rst_n_)) check_reset_outputs();

  if (out_of_reset_ && apb_in.psel && apb_in.penable && !apb_out.pready) {
    Errors::report("apb: access phase without pready out of reset (0x%03x)", apb_in.paddr);
  }

  if (on_cycle) on_cycle();

  // Models see the handshakes of this cycle and choose the next inputs
  const uint64_t before = axi.handshakes() + shader.groups + shader.beats + vertices.beats;
  // The switch raises rready and bready at the first edge after the block leaves reset
  axi.check_ready = out_of_reset_ && since_release_ >= 3;
  axi.clock(cycle_, axi_out, axi_in);
  shader.clock(cycle_, group_out, ret_ready, shader_in);
  vertices.clock(cycle_, vtx_ready, vertex_in);
  apb.clock(cycle_, apb_out, apb_in);
  const uint64_t after = axi.handshakes() + shader.groups + shader.beats + vertices.beats;
  if (after != before || !out_of_reset_) last_progress_ = cycle_;
  if (out_of_reset_ && irq && !irq_busy_ && irq_enable_ != 0) service_irq();

  // Rising edge
  context_->timeInc(1);
  top_->clk_i = 1;
  top_->eval();
  context_->timeInc(1);

  if (!rst_n_) reset_edges_++;
  if (!powered_ && !rst_n_) {
    powered_ = true;
    context_->assertOn(true);
  }
  if (rst_n_ && since_release_ < 3) {
    since_release_++;
    if (since_release_ >= 2) out_of_reset_ = true;
  }
  apply_inputs();
  cycle_++;

  if (!watchdog_fired_ && cycle_ - last_progress_ > config.idle_limit) {
    watchdog_fired_ = true;
    Errors::report("watchdog: no handshake on any port for %llu cycles",
                   (unsigned long long)config.idle_limit);
  }
  if (!watchdog_fired_ && cycle_ > config.cycle_budget) {
    watchdog_fired_ = true;
    Errors::report("watchdog: the test ran past its budget of %llu cycles",
                   (unsigned long long)config.cycle_budget);
  }
}

bool Env::wait_until(const std::function<bool()>& cond, uint64_t limit, const char* what) {
  const uint64_t start = cycle_;
  // After the watchdog has ended a test, register reads for the report still run to their limit
  const bool watching = !watchdog_fired_;
  while (!cond()) {
    if (watching && watchdog_fired_) {
      Errors::report("stopped waiting for %s", what);
      return false;
    }
    if (cycle_ - start > limit) {
      Errors::report("%s did not happen within %llu cycles", what, (unsigned long long)limit);
      return false;
    }
    step();
  }
  return true;
}

void Env::assert_reset(bool models) {
  rst_n_ = false;
  out_of_reset_ = false;
  since_release_ = 0;
  reset_edges_ = 0;
  irq_busy_ = false;
  irq_enable_ = 0;
  top_->rst_ni = 0;
  top_->eval();
  if (models) {
    axi.reset(axi_in);
    shader.reset(shader_in);
    vertices.reset(vertex_in);
  }
  apb.reset(apb_in);
  apply_inputs();
}

void Env::release_reset() {
  rst_n_ = true;
  since_release_ = 0;
  apply_inputs();
}

void Env::reset(unsigned cycles, bool models) {
  assert_reset(models);
  run(cycles);
  release_reset();
  run(2);
}

void Env::post_write(uint16_t addr, uint32_t data, int expect_error, uint8_t strb) {
  ApbTransfer t;
  t.addr = addr;
  t.write = true;
  t.data = data;
  t.strb = strb;
  t.expect_error = expect_error;
  apb.push(t);
}

void Env::post_read(uint16_t addr, std::function<void(uint32_t, bool)> done, int expect_error) {
  ApbTransfer t;
  t.addr = addr;
  t.write = false;
  t.expect_error = expect_error;
  t.done = std::move(done);
  apb.push(t);
}

void Env::write_reg(uint16_t addr, uint32_t data, int expect_error, uint8_t strb) {
  bool finished = false;
  ApbTransfer t;
  t.addr = addr;
  t.write = true;
  t.data = data;
  t.strb = strb;
  t.expect_error = expect_error;
  t.done = [&finished](uint32_t, bool) { finished = true; };
  apb.push(t);
  wait_until([&] { return finished; }, 2000, "an APB write");
}

uint32_t Env::read_reg(uint16_t addr, int expect_error) {
  bool finished = false;
  uint32_t value = 0;
  post_read(
      addr,
      [&](uint32_t data, bool) {
        value = data;
        finished = true;
      },
      expect_error);
  wait_until([&] { return finished; }, 2000, "an APB read");
  return value;
}

void Env::enable_irq_service(uint32_t enable) {
  irq_enable_ = enable;
  irq_seen = 0;
  partial_irqs = 0;
  pass_done_irqs = 0;
  post_write(reg::kIrqEnable, enable);
}

void Env::service_irq() {
  irq_busy_ = true;
  post_read(reg::kIrqStatus, [this](uint32_t status, bool) {
    const uint32_t events = (1u << 3) | (1u << 5);  // IRQ_PARTIAL, IRQ_PASS_DONE
    irq_seen |= status;
    if (status & (1u << 3)) partial_irqs++;
    if (status & (1u << 5)) pass_done_irqs++;
    if (on_irq) on_irq(status);
    const uint32_t masked = status & ~events & irq_enable_;
    if (masked) {
      irq_enable_ &= ~masked;
      post_write(reg::kIrqEnable, irq_enable_);
    }
    if (status & events) post_write(reg::kIrqStatus, status & events);
    // The next service waits for these writes, which the queue completes in order
    post_read(reg::kId, [this](uint32_t, bool) { irq_busy_ = false; });
  });
}

}  // namespace tb
