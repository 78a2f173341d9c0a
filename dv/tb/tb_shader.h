// ============================================================================
// tb_shader.h : shader cluster lane model
// ============================================================================

#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <vector>

#include "tb_util.h"

namespace tb {

struct ShaderRequest {
  uint32_t tag;
  uint32_t state_id;
  uint32_t x;
  uint32_t y;
  uint32_t cov;
  uint32_t rec_off;
};

struct ShaderResponse {
  uint32_t tag;
  uint16_t color[4][4];
  uint32_t depth[4];
  uint32_t discard;
};

struct ShaderPins {
  bool           req_valid = false;
  ShaderRequest  req       = {};
  bool           rsp_ready = false;
  bool           req_ready = false;
  bool           rsp_valid = false;
  ShaderResponse rsp       = {};
};

struct ShaderConfig {
  double ready          = 1.0;
  int    latency_min    = 40;
  int    latency_max    = 120;
  int    tags           = 256;
  int    lanes          = 2;
  int    max_in_flight  = 1 << 20;
};

// Tags in flight, shared by every lane
class ShaderTags {
 public:
  std::map<uint32_t, int> lane_of;
};

class ShaderLane {
 public:
  using Compute = std::function<ShaderResponse(int lane, const ShaderRequest&, uint64_t now)>;
  using Observe = std::function<void(int lane, const ShaderRequest&, uint64_t now)>;
  using Release = std::function<bool(int lane, const ShaderRequest&, uint64_t requested,
                                     uint64_t now)>;

  ShaderLane(int lane, Random& random, const ShaderConfig& config, ShaderTags& tags)
      : lane_(lane), random_(random), config_(config), tags_(tags) {}

  void clock(ShaderPins& pins, uint64_t now, bool active);
  void prime(ShaderPins& pins) {
    pins.req_ready = random_.chance(config_.ready);
    first_clock_   = true;
  }
  void reset();

  ShaderConfig& config() { return config_; }
  int           in_flight() const { return static_cast<int>(pending_.size()) + (holding_ ? 1 : 0); }
  uint64_t      requests() const { return requests_; }
  uint64_t      responses() const { return responses_; }
  uint64_t      last_progress() const { return last_progress_; }

  Compute  compute;
  Observe  observe;
  Observe  returned;
  Release  release;
  bool     trace   = false;
  double   foreign = 0.0;
  double   stray   = 0.0;
  uint64_t foreign_sent = 0;
  uint64_t stray_sent   = 0;

 private:
  struct Pending {
    uint64_t       due;
    uint64_t       requested;
    ShaderRequest  request;
    ShaderResponse response;
  };

  int           lane_;
  Random&       random_;
  ShaderConfig  config_;
  ShaderTags&   tags_;
  std::vector<Pending> pending_;
  bool          holding_       = false;
  bool          foreign_holding_ = false;
  bool          stray_holding_   = false;
  ShaderRequest held_request_    = {};
  bool          ready_low_seen_ = false;
  bool          first_clock_    = false;
  bool          last_stall_    = false;
  ShaderRequest last_request_  = {};
  uint64_t      requests_      = 0;
  uint64_t      responses_     = 0;
  uint64_t      last_progress_ = 0;
};

}  // namespace tb
