// ============================================================================
// tb_stream.h : triangle stream and APB4 drivers
// ============================================================================

#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <string>
#include <vector>

#include "tb_util.h"

namespace tb {

// ============================================================================
// Triangle stream
// ============================================================================

struct StreamBeat {
  uint32_t data[8]     = {};
  bool     no_triangle = false;
  bool     last        = false;
  int      frame       = 0;
};

struct StreamPins {
  bool     tvalid   = false;
  uint32_t tdata[8] = {};
  bool     tuser    = false;
  bool     tlast    = false;
  bool     tready   = false;
};

class StreamDriver {
 public:
  using Accept = std::function<void(const StreamBeat&, uint64_t now)>;

  explicit StreamDriver(Random& random) : random_(random) {}

  void push(const StreamBeat& beat) { queue_.push_back(beat); }
  void clock(StreamPins& pins, uint64_t now, bool active);
  void reset() { queue_.clear(); presenting_ = false; }
  bool idle() const { return queue_.empty() && !presenting_; }

  double   gap           = 0.0;
  Accept   on_accept;
  uint64_t accepted      = 0;
  uint64_t first_accept  = 0;
  uint64_t last_progress = 0;
  int      frame         = -1;

 private:
  Random&                random_;
  std::deque<StreamBeat> queue_;
  bool                   presenting_ = false;
};

// ============================================================================
// APB4 driver
// ============================================================================

struct ApbPins {
  bool     psel    = false;
  bool     penable = false;
  bool     pwrite  = false;
  uint32_t paddr   = 0;
  uint32_t pwdata  = 0;
  uint32_t pstrb   = 0;
  uint32_t pprot   = 0;
  uint32_t prdata  = 0;
  bool     pready  = false;
  bool     pslverr = false;
};

struct ApbOp {
  bool                                   write        = false;
  uint32_t                               address      = 0;
  uint32_t                               data         = 0;
  uint32_t                               strb         = 0xF;
  uint32_t                               prot         = 0;
  bool                                   expect_error = false;
  int                                    max_wait     = 1000;
  std::function<void(uint32_t, bool)>    done;
};

class ApbDriver {
 public:
  explicit ApbDriver(Random& random) : random_(random) {}

  void write(uint32_t address, uint32_t data, bool expect_error = false, int max_wait = 1000,
             uint32_t strobes = 0xF);
  void read(uint32_t address, std::function<void(uint32_t, bool)> done,
            bool expect_error = false);
  void enqueue(const ApbOp& op, bool urgent = false);
  void clock(ApbPins& pins, uint64_t now, bool active);
  void reset();
  bool idle() const { return queue_.empty() && phase_ == Phase::IDLE; }
  size_t pending() const { return queue_.size(); }

  using Complete = std::function<void(const ApbOp&, uint32_t data, bool error, int wait_states)>;

  double   gap           = 0.0;
  uint64_t last_progress = 0;
  int      longest_wait  = 0;

  // PPROT, and PSTRB of reads, driven at random in place of the op's own
  bool     random_prot      = false;
  bool     random_read_strb = false;

  // Every completed access with the clocks of its access phase that had
  // PREADY low
  Complete on_complete;

 private:
  enum class Phase { IDLE, SETUP, ACCESS };

  Random&           random_;
  std::deque<ApbOp> queue_;
  ApbOp             current_;
  Phase             phase_ = Phase::IDLE;
  int               wait_  = 0;
  bool              late_  = false;
};

}  // namespace tb
