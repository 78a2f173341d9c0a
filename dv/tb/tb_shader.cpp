// ============================================================================
// tb_shader.cpp : shader cluster lane model
// ============================================================================

#include "tb_shader.h"

namespace tb {

void ShaderLane::clock(ShaderPins& pins, uint64_t now, bool active) {
  if (!active) {
    last_stall_     = false;
    pins.req_ready  = false;
    pins.rsp_valid  = false;
    return;
  }

  const ShaderRequest& req = pins.req;
  if (last_stall_ && (!pins.req_valid || req.tag != last_request_.tag ||
                      req.state_id != last_request_.state_id || req.x != last_request_.x ||
                      req.y != last_request_.y || req.cov != last_request_.cov ||
                      req.rec_off != last_request_.rec_off)) {
    Log::error("shader", format("lane %d request changed or dropped before it was accepted",
                                lane_));
  }
  if (!pins.rsp_ready && !ready_low_seen_ && !first_clock_) {
    ready_low_seen_ = true;
    Log::error("shader", format("lane %d response ready low", lane_));
  }

  first_clock_  = false;
  bool request  = pins.req_valid && pins.req_ready;
  bool response = pins.rsp_valid && pins.rsp_ready;

  // Response first, so its tag may be reused from the next clock on
  if (response) {
    if (foreign_holding_) {
      foreign_sent++;
    } else if (stray_holding_) {
      stray_sent++;
    } else {
      tags_.lane_of.erase(pins.rsp.tag);
      responses_++;
      if (returned) returned(lane_, held_request_, now);
    }
    holding_         = false;
    foreign_holding_ = false;
    stray_holding_   = false;
    last_progress_   = now;
  }

  if (request) {
    requests_++;
    last_progress_ = now;
    if (req.tag >= static_cast<uint32_t>(config_.tags)) {
      Log::error("shader", format("lane %d tag %u out of range", lane_, req.tag));
    }
    if (config_.lanes > 1 && static_cast<int>(req.tag % config_.lanes) != lane_) {
      Log::error("shader", format("tag %u issued on lane %d", req.tag, lane_));
    }
    if (tags_.lane_of.count(req.tag)) {
      Log::error("shader", format("lane %d tag %u reused while in flight on lane %d", lane_,
                                  req.tag, tags_.lane_of[req.tag]));
    }
    if (req.cov == 0) Log::error("shader", format("lane %d tag %u has no coverage", lane_, req.tag));
    if ((req.x & 1) || (req.y & 1)) {
      Log::error("shader", format("lane %d quad at odd pixel (%u, %u)", lane_, req.x, req.y));
    }
    tags_.lane_of[req.tag] = lane_;
    if (observe) observe(lane_, req, now);

    Pending entry;
    entry.due       = now + random_.range(config_.latency_min, config_.latency_max);
    entry.requested = now;
    entry.request   = req;
    if (compute) {
      entry.response = compute(lane_, req, now);
    } else {
      entry.response = ShaderResponse{};
    }
    entry.response.tag = req.tag;
    pending_.push_back(entry);
    if (trace) {
      Log::note("shader", format("lane %d req tag %u (%u, %u) cov %04x rec %u", lane_, req.tag,
                                 req.x, req.y, req.cov, req.rec_off));
    }
  }

  last_stall_   = pins.req_valid && !pins.req_ready;
  last_request_ = req;

  // Next request ready and response
  pins.req_ready = in_flight() < config_.max_in_flight && random_.chance(config_.ready);
  if (!holding_) {
    pins.rsp_valid = false;
    std::vector<size_t> due;
    for (size_t index = 0; index < pending_.size(); index++) {
      const Pending& entry = pending_[index];
      if (entry.due > now) continue;
      if (release && !release(lane_, entry.request, entry.requested, now)) continue;
      due.push_back(index);
    }
    if (!due.empty()) {
      size_t pick    = due[random_.below(static_cast<uint32_t>(due.size()))];
      pins.rsp       = pending_[pick].response;
      held_request_  = pending_[pick].request;
      pins.rsp_valid = true;
      holding_       = true;
      pending_.erase(pending_.begin() + static_cast<long>(pick));
    } else if (stray > 0 && random_.chance(stray)) {
      // A tag at no lane's shader, and not the one being requested now
      uint32_t tag = random_.below(static_cast<uint32_t>(config_.tags));
      if (!tags_.lane_of.count(tag) && !(pins.req_valid && pins.req.tag == tag)) {
        pins.rsp         = ShaderResponse{};
        pins.rsp.tag     = tag;
        pins.rsp.discard = 0xF;
        pins.rsp_valid   = true;
        holding_         = true;
        stray_holding_   = true;
      }
    } else if (foreign > 0 && random_.chance(foreign)) {
      // A tag in flight on another lane, which the block must ignore here
      for (const auto& entry : tags_.lane_of) {
        if (entry.second == lane_) continue;
        pins.rsp         = ShaderResponse{};
        pins.rsp.tag     = entry.first;
        pins.rsp.discard = 0xF;
        pins.rsp_valid   = true;
        holding_         = true;
        foreign_holding_ = true;
        break;
      }
    }
  }
}

void ShaderLane::reset() {
  pending_.clear();
  holding_         = false;
  foreign_holding_ = false;
  stray_holding_   = false;
  last_stall_ = false;
  for (auto iterator = tags_.lane_of.begin(); iterator != tags_.lane_of.end();) {
    if (iterator->second == lane_) {
      iterator = tags_.lane_of.erase(iterator);
    } else {
      ++iterator;
    }
  }
}

}  // namespace tb
