// ============================================================================
// tb_harness.cpp : hy_tbr_top harness, clock loop and watchdog
// ============================================================================

#include "tb_harness.h"

#include <algorithm>
#include <cstdio>
#include <cstring>

#include "Vhy_tbr_top.h"
#include "verilated.h"
#include "verilated_syms.h"
#if VM_TRACE
#include "verilated_vcd_c.h"
#endif

namespace tb {

// ============================================================================
// Build constants
// ============================================================================

const BuildInfo& build() {
#ifdef HY_TB_SMALL
  static const BuildInfo info{true, "small", 16, 1, 128, 16, 4096, hy_ref::small_build()};
#else
  static const BuildInfo info{false, "large", 32, 2, 256, 32, 8192, hy_ref::large_build()};
#endif
  return info;
}

namespace {

// Shader payload positions
constexpr int REQ_BITS = 90;
constexpr int RSP_BITS = 364;

AxiConfig axi_config() {
  AxiConfig config;
  config.bus_bytes = build().bus_bytes;
  return config;
}

ShaderConfig shader_config() {
  ShaderConfig config;
  config.tags  = build().tags;
  config.lanes = build().lanes;
  return config;
}

}  // namespace

// ============================================================================
// Nets between units
// ============================================================================

Net::Net(const char* name) {
  const VerilatedScope* scope = Verilated::threadContextp()->scopeFind("TOP.hy_tbr_top");
  const VerilatedVar*   var   = scope ? scope->varFind(name) : nullptr;
  if (!var) {
    Log::error("harness", format("net hy_tbr_top.%s is not readable", name));
    return;
  }
  data_  = var->datap();
  bytes_ = static_cast<int>((var->entBits() + 7) / 8);
}

uint32_t Net::value() const {
  if (!data_) return 0;
  if (bytes_ == 1) return *static_cast<const uint8_t*>(data_);
  if (bytes_ == 2) return *static_cast<const uint16_t*>(data_);
  return *static_cast<const uint32_t*>(data_);
}

// ============================================================================
// Construction
// ============================================================================

Harness::Harness(VerilatedContext* context, uint64_t seed)
    : random(seed),
      memory(random, axi_config()),
      stream(random),
      apb(random),
      dut_(std::make_unique<Vhy_tbr_top>(context)),
      context_(context) {
  for (int lane = 0; lane < build().lanes; lane++) {
    lanes.emplace_back(lane, random, shader_config(), tags);
  }
  const hy_ref::Build& reference = build().reference;
  if (reference.tile_px != build().tile_px || reference.lanes != build().lanes ||
      reference.tags != build().tags || reference.axi_bytes != build().bus_bytes) {
    Log::error("harness", "reference model build differs from the compiled build");
  }
  dut_->i_clk   = 0;
  dut_->i_rst_n = 0;
}

Harness::~Harness() {
#if VM_TRACE
  if (trace_) {
    trace_->close();
    delete trace_;
  }
#endif
  dut_->final();
}

void Harness::open_trace(const std::string& path) {
#if VM_TRACE
  context_->traceEverOn(true);
  trace_ = new VerilatedVcdC;
  dut_->trace(trace_, 99);
  trace_->open(path.c_str());
#else
  (void)path;
  Log::note("harness", "built without --trace, no waveform written");
#endif
}

// ============================================================================
// Pins
// ============================================================================

void Harness::apply_inputs() {
  Vhy_tbr_top& dut = *dut_;
  dut.i_rst_n      = in_reset_ ? 0 : 1;

  dut.i_tri_tvalid = stream_pins_.tvalid;
  for (int word = 0; word < 8; word++) dut.i_tri_tdata.m_storage[word] = stream_pins_.tdata[word];
  dut.i_tri_tuser = stream_pins_.tuser;
  dut.i_tri_tlast = stream_pins_.tlast;

  uint32_t req_ready = 0, rsp_valid = 0;
  uint32_t* rsp = dut.i_shd_rsp.m_storage;
  for (int lane = 0; lane < build().lanes; lane++) {
    const ShaderPins& pins = shader_[lane];
    req_ready |= static_cast<uint32_t>(pins.req_ready) << lane;
    rsp_valid |= static_cast<uint32_t>(pins.rsp_valid) << lane;
    int base = RSP_BITS * lane;
    set_field(rsp, base, 8, pins.rsp.tag);
    for (int pixel = 0; pixel < 4; pixel++) {
      for (int channel = 0; channel < 4; channel++) {
        set_field(rsp, base + 8 + 16 * (4 * pixel + channel), 16, pins.rsp.color[pixel][channel]);
      }
      set_field(rsp, base + 264 + 24 * pixel, 24, pins.rsp.depth[pixel]);
    }
    set_field(rsp, base + 360, 4, pins.rsp.discard);
  }
  dut.i_shd_req_ready = req_ready;
  dut.i_shd_rsp_valid = rsp_valid;

  dut.i_axi_awready = axi_.awready;
  dut.i_axi_wready  = axi_.wready;
  dut.i_axi_bvalid  = axi_.bvalid;
  dut.i_axi_bid     = axi_.bid;
  dut.i_axi_bresp   = axi_.bresp;
  dut.i_axi_arready = axi_.arready;
  dut.i_axi_rvalid  = axi_.rvalid;
  dut.i_axi_rid     = axi_.rid;
  dut.i_axi_rresp   = axi_.rresp;
  dut.i_axi_rlast   = axi_.rlast;
  for (int word = 0; word < build().bus_bytes / 4; word++) {
    dut.i_axi_rdata.m_storage[word] = axi_.rdata[word];
  }

  dut.i_apb_psel    = apb_pins_.psel;
  dut.i_apb_penable = apb_pins_.penable;
  dut.i_apb_pwrite  = apb_pins_.pwrite;
  dut.i_apb_paddr   = apb_pins_.paddr;
  dut.i_apb_pwdata  = apb_pins_.pwdata;
  dut.i_apb_pstrb   = apb_pins_.pstrb;
  dut.i_apb_pprot   = apb_pins_.pprot;
}

void Harness::sample_outputs() {
  const Vhy_tbr_top& dut = *dut_;

  stream_pins_.tready = dut.o_tri_tready;

  const uint32_t* req = dut.o_shd_req.m_storage;
  for (int lane = 0; lane < build().lanes; lane++) {
    ShaderPins& pins = shader_[lane];
    int         base = REQ_BITS * lane;
    pins.req_valid   = (dut.o_shd_req_valid >> lane) & 1;
    pins.rsp_ready   = (dut.o_shd_rsp_ready >> lane) & 1;
    pins.req.tag      = static_cast<uint32_t>(get_field(req, base, 8));
    pins.req.state_id = static_cast<uint32_t>(get_field(req, base + 8, 8));
    pins.req.x        = static_cast<uint32_t>(get_field(req, base + 16, 13));
    pins.req.y        = static_cast<uint32_t>(get_field(req, base + 29, 13));
    pins.req.cov      = static_cast<uint32_t>(get_field(req, base + 42, 16));
    pins.req.rec_off  = static_cast<uint32_t>(get_field(req, base + 58, 32));
  }

  axi_.awvalid = dut.o_axi_awvalid;
  axi_.awid    = dut.o_axi_awid;
  axi_.awaddr  = dut.o_axi_awaddr;
  axi_.awlen   = dut.o_axi_awlen;
  axi_.awsize  = dut.o_axi_awsize;
  axi_.awburst = dut.o_axi_awburst;
  axi_.wvalid  = dut.o_axi_wvalid;
  axi_.wstrb   = static_cast<uint32_t>(dut.o_axi_wstrb);
  axi_.wlast   = dut.o_axi_wlast;
  for (int word = 0; word < build().bus_bytes / 4; word++) {
    axi_.wdata[word] = dut.o_axi_wdata.m_storage[word];
  }
  axi_.bready  = dut.o_axi_bready;
  axi_.arvalid = dut.o_axi_arvalid;
  axi_.arid    = dut.o_axi_arid;
  axi_.araddr  = dut.o_axi_araddr;
  axi_.arlen   = dut.o_axi_arlen;
  axi_.arsize  = dut.o_axi_arsize;
  axi_.arburst = dut.o_axi_arburst;
  axi_.rready  = dut.o_axi_rready;

  apb_pins_.prdata  = dut.o_apb_prdata;
  apb_pins_.pready  = dut.o_apb_pready;
  apb_pins_.pslverr = dut.o_apb_pslverr;
  irq               = dut.o_irq;
}

void Harness::check_reset_outputs() {
  const Vhy_tbr_top& dut = *dut_;
  struct Output {
    const char* name;
    uint32_t    value;
  };
  const Output outputs[] = {
      {"o_tri_tready", dut.o_tri_tready},       {"o_shd_req_valid", dut.o_shd_req_valid},
      {"o_shd_rsp_ready", dut.o_shd_rsp_ready}, {"o_axi_awvalid", dut.o_axi_awvalid},
      {"o_axi_wvalid", dut.o_axi_wvalid},       {"o_axi_bready", dut.o_axi_bready},
      {"o_axi_arvalid", dut.o_axi_arvalid},     {"o_axi_rready", dut.o_axi_rready},
      {"o_apb_pready", dut.o_apb_pready},
  };
  for (const Output& output : outputs) {
    if (output.value) Log::error("reset", format("%s high in reset", output.name));
  }
}

// ============================================================================
// Clock
// ============================================================================

void Harness::clock_models(bool active) {
  bool stalled = false;
  for (size_t lane = 0; lane < lanes.size(); lane++) {
    stalled |= shader_[lane].req_valid && !shader_[lane].req_ready;
  }
  if (active && stalled) shader_stalls++;
  memory.clock(axi_, cycle_, active);
  for (size_t lane = 0; lane < lanes.size(); lane++) lanes[lane].clock(shader_[lane], cycle_, active);
  stream.clock(stream_pins_, cycle_, active);
  apb.clock(apb_pins_, cycle_, active);
}

void Harness::step() {
  Log::set_cycle(cycle_);
  dut_->i_clk = 0;
  apply_inputs();
  dut_->eval();
  sample_outputs();
  if (in_reset_ && reset_edge_seen_) check_reset_outputs();
#if VM_TRACE
  if (trace_) trace_->dump(2 * cycle_);
#endif

  dut_->i_clk = 1;
  dut_->eval();
#if VM_TRACE
  if (trace_) trace_->dump(2 * cycle_ + 1);
#endif
  context_->timeInc(1);

  clock_models(!in_reset_);
  if (in_reset_) reset_edge_seen_ = true;
  if (on_cycle) on_cycle(cycle_);
  cycle_++;
}

void Harness::reset(int cycles) {
  in_reset_        = true;
  reset_edge_seen_ = false;
  shader_stalls    = 0;
  memory.reset();
  for (auto& lane : lanes) lane.reset();
  for (int cycle = 0; cycle < cycles; cycle++) step();

  // Drive the first clock out of reset as a possible transfer on every port
  memory.prime(axi_);
  for (size_t lane = 0; lane < lanes.size(); lane++) lanes[lane].prime(shader_[lane]);
  stream.clock(stream_pins_, cycle_, true);
  apb.clock(apb_pins_, cycle_, true);
  in_reset_ = false;
}

// ============================================================================
// Watchdog
// ============================================================================

bool Harness::run(const std::function<bool()>& done, uint64_t limit, const std::string& what) {
  uint64_t start = cycle_;
  while (!done()) {
    if (Log::errors() > 500) return false;
    if (cycle_ - start > limit) {
      Log::error("watchdog", format("no %s after %llu clocks", what.c_str(),
                                    static_cast<unsigned long long>(limit)));
      progress_report();
      return false;
    }
    // Register polls keep APB busy during a hang, so APB is no progress
    uint64_t last = std::max({memory.stats().last_progress, stream.last_progress, start});
    for (const auto& lane : lanes) last = std::max(last, lane.last_progress());
    if (cycle_ - last > stall_limit) {
      Log::error("watchdog", format("no transfer on any port for %llu clocks, waiting for %s",
                                    static_cast<unsigned long long>(stall_limit), what.c_str()));
      progress_report();
      return false;
    }
    step();
  }
  return true;
}

void Harness::progress_report() const {
  const AxiStats& axi = memory.stats();
  printf("  last progress at clock %llu:\n", static_cast<unsigned long long>(cycle_));
  printf("    stream  %llu beats accepted, last at %llu, frame %d, driver %s\n",
         static_cast<unsigned long long>(stream.accepted),
         static_cast<unsigned long long>(stream.last_progress), stream.frame,
         stream.idle() ? "idle" : "holding beats");
  printf("    axi     %llu reads (%llu beats), %llu writes (%llu beats), last at %llu, "
         "%d reads and %d writes outstanding\n",
         static_cast<unsigned long long>(axi.reads), static_cast<unsigned long long>(axi.read_beats),
         static_cast<unsigned long long>(axi.writes),
         static_cast<unsigned long long>(axi.write_beats),
         static_cast<unsigned long long>(axi.last_progress), memory.reads_outstanding(),
         memory.writes_outstanding());
  for (size_t lane = 0; lane < lanes.size(); lane++) {
    printf("    shader  lane %zu %llu requests, %llu responses, %d in flight, last at %llu\n", lane,
           static_cast<unsigned long long>(lanes[lane].requests()),
           static_cast<unsigned long long>(lanes[lane].responses()), lanes[lane].in_flight(),
           static_cast<unsigned long long>(lanes[lane].last_progress()));
  }
  printf("    apb     last at %llu, %zu queued, irq %d\n",
         static_cast<unsigned long long>(apb.last_progress), apb.pending(), irq);
}

}  // namespace tb
