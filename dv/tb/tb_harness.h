// ============================================================================
// tb_harness.h : hy_tbr_top harness, clock loop and watchdog
// ============================================================================

#pragma once

#include <cstdint>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "hy_ref.h"
#include "tb_axi_mem.h"
#include "tb_shader.h"
#include "tb_stream.h"
#include "tb_util.h"

class Vhy_tbr_top;
class VerilatedContext;
class VerilatedVcdC;

namespace tb {

// ============================================================================
// Build constants
// ============================================================================

struct BuildInfo {
  bool          small;
  const char*   name;
  int           tile_px;
  int           lanes;
  int           tags;
  int           bus_bytes;
  int           max_rt;
  hy_ref::Build reference;
};

const BuildInfo& build();

// ============================================================================
// Nets between units
// ============================================================================

// Read through the public_flat_rd entries of the testbench's Verilator
// configuration, so the RTL is not edited for them
class Net {
 public:
  explicit Net(const char* name);
  uint32_t value() const;

 private:
  const void* data_  = nullptr;
  int         bytes_ = 0;
};

// ============================================================================
// Harness
// ============================================================================

class Harness {
 public:
  Harness(VerilatedContext* context, uint64_t seed);
  ~Harness();

  void     reset(int cycles = 8);
  void     step();
  bool     run(const std::function<bool()>& done, uint64_t limit, const std::string& what);
  uint64_t now() const { return cycle_; }
  bool     in_reset() const { return in_reset_; }
  void     open_trace(const std::string& path);
  void     progress_report() const;

  Random                  random;
  AxiMemory               memory;
  ShaderTags              tags;
  std::vector<ShaderLane> lanes;
  StreamDriver            stream;
  ApbDriver               apb;

  uint64_t stall_limit = 100000;
  bool     irq         = false;

  // Clocks since reset with a shader request valid and not ready on any lane
  uint64_t shader_stalls = 0;

  std::function<void(uint64_t now)> on_cycle;

 private:
  void apply_inputs();
  void sample_outputs();
  void check_reset_outputs();
  void clock_models(bool active);

  std::unique_ptr<Vhy_tbr_top> dut_;
  VerilatedContext*            context_;
  VerilatedVcdC*               trace_ = nullptr;
  uint64_t                     cycle_ = 0;
  bool                         in_reset_ = true;
  bool                         reset_edge_seen_ = false;

  AxiPins    axi_;
  ShaderPins shader_[2];
  StreamPins stream_pins_;
  ApbPins    apb_pins_;
};

}  // namespace tb
