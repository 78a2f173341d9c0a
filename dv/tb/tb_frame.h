// ============================================================================
// tb_frame.h : frame staging, shader hook and result comparison
// ============================================================================

#pragma once

#include <algorithm>
#include <cstdint>
#include <string>
#include <vector>

#include "hy_ref.h"
#include "tb_harness.h"

namespace tb {

// ============================================================================
// Register map
// ============================================================================

namespace reg {
constexpr uint32_t ID             = 0x000;
constexpr uint32_t VERSION        = 0x004;
constexpr uint32_t CTRL           = 0x008;
constexpr uint32_t STATUS         = 0x00C;
constexpr uint32_t IRQ_STATUS     = 0x010;
constexpr uint32_t IRQ_ENABLE     = 0x014;
constexpr uint32_t ERR_STATUS     = 0x018;
constexpr uint32_t FRAME_PUSH     = 0x01C;
constexpr uint32_t FRAMES_DONE    = 0x020;
constexpr uint32_t RT_SIZE        = 0x040;
constexpr uint32_t FORMAT         = 0x044;
constexpr uint32_t COLOR_BASE_LO  = 0x048;
constexpr uint32_t COLOR_BASE_HI  = 0x04C;
constexpr uint32_t COLOR_STRIDE   = 0x050;
constexpr uint32_t DS_BASE_LO     = 0x054;
constexpr uint32_t DS_BASE_HI     = 0x058;
constexpr uint32_t SPILL_BASE_LO  = 0x05C;
constexpr uint32_t SPILL_BASE_HI  = 0x060;
constexpr uint32_t HEAP_BASE_LO   = 0x064;
constexpr uint32_t HEAP_BASE_HI   = 0x068;
constexpr uint32_t HEAP_SIZE      = 0x06C;
constexpr uint32_t TILE_HDR_LO    = 0x070;
constexpr uint32_t TILE_HDR_HI    = 0x074;
constexpr uint32_t GROUP_HDR_LO   = 0x078;
constexpr uint32_t GROUP_HDR_HI   = 0x07C;
constexpr uint32_t CLEAR_COLOR    = 0x080;
constexpr uint32_t CLEAR_DS       = 0x084;
constexpr uint32_t COUNTERS       = 0x100;
constexpr uint32_t STATE          = 0x1000;

constexpr int CNT_ACTIVE        = 0;
constexpr int CNT_TRI_RECEIVED  = 1;
constexpr int CNT_TRI_CULLED    = 2;
constexpr int CNT_TRI_MALFORMED = 3;
constexpr int CNT_TILE_ENTRIES  = 4;
constexpr int CNT_GROUP_ENTRIES = 5;
constexpr int CNT_EMPTY_ENTRIES = 6;
constexpr int CNT_COARSE        = 7;
constexpr int CNT_QUADS_RASTER  = 8;
constexpr int CNT_QUADS_KILLED  = 9;
constexpr int CNT_QUADS_ISSUED  = 10;
constexpr int CNT_QUADS_DISCARD = 11;
constexpr int CNT_QUADS_RETIRED = 12;
constexpr int CNT_TILES         = 13;
constexpr int CNT_PARTIALS      = 14;
constexpr int CNT_AXI_READS     = 15;
constexpr int CNT_AXI_WRITES    = 16;
constexpr int CNT_SHADER_STALL  = 17;
constexpr int COUNTER_COUNT     = 18;
}  // namespace reg

// ============================================================================
// Frames of one test
// ============================================================================

struct FrameCase {
  hy_ref::Frame    frame;
  hy_ref::Expected expected;
  bool             single_pass = true;
  uint64_t         heap_bound  = 0;
};

// Decoded list of one header
struct DecodedList {
  std::vector<uint32_t> entries;
  std::vector<uint32_t> seqs;
  bool                  chain_error = false;
};

class Session {
 public:
  explicit Session(Harness& harness);

  int  add(const hy_ref::Frame& frame);
  void prepare_memory(int index);
  void stage(int index, bool push = true);
  void stage_states(const hy_ref::StateWords* states);
  void forget_staging() { std::fill(staged_known_.begin(), staged_known_.end(), false); }
  void send(int index, double gap_probability = 0.0);

  // A staging register written through the session, and the value it was
  // last given, when that is known
  void write_register(uint32_t address, uint32_t value);
  bool staged(uint32_t address, uint32_t& value) const;

  bool wait_frames(uint32_t count, uint64_t limit);
  bool check(int index);
  bool check_counters(const std::vector<int>& indices);
  void read_counters(std::vector<uint64_t>& values);

  DecodedList decode(const hy_ref::Desc& desc, uint64_t header, uint32_t max_chunks);
  bool        header_written(uint64_t header) const;
  void        print_cover(int index, uint32_t x, uint32_t y) const;

  // Testbench counts at the last counter clear, which check_counters takes
  // off its own counts
  struct CounterBase {
    uint64_t read_beats      = 0;
    uint64_t write_beats     = 0;
    uint64_t shader_stalls   = 0;
    uint64_t shader_requests = 0;
    uint64_t first_accept    = 0;
  };

  std::vector<FrameCase> frames;
  CounterBase            counter_base;
  uint32_t               frames_done = 0;
  uint64_t               shader_requests = 0;
  bool                   check_coverage  = true;
  bool                   check_on_hang   = false;
  std::string            dump_prefix;

  static constexpr uint32_t SENTINEL_LO = 0xFFFFFFFFu;
  static constexpr uint32_t SENTINEL_HI = 0x0FFFFFFFu;
  static constexpr uint32_t SURFACE_MARK = 0xDEADBEEFu;

 private:
  ShaderResponse shade(int lane, const ShaderRequest& request);
  void           check_write(uint32_t id, uint64_t address);

  Harness&                 harness_;
  std::vector<uint32_t>    staged_;
  std::vector<bool>        staged_known_;
};

// ============================================================================
// Frame building
// ============================================================================

hy_ref::Frame default_frame(uint32_t width, uint32_t height, int slot = 0);
hy_ref::StateWords plain_state();
uint64_t           tiles_x(const hy_ref::Desc& desc);
uint64_t           tiles_y(const hy_ref::Desc& desc);
void               close_packet(hy_ref::Frame& frame);
bool               write_frame(const std::string& path, const hy_ref::Frame& frame);
bool               read_frame(const std::string& path, hy_ref::Frame& frame);

}  // namespace tb
