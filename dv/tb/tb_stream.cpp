// ============================================================================
// tb_stream.cpp : triangle stream and APB4 drivers
// ============================================================================

#include "tb_stream.h"

#include <cstring>

namespace tb {

// ============================================================================
// Triangle stream
// ============================================================================

void StreamDriver::clock(StreamPins& pins, uint64_t now, bool active) {
  if (!active) {
    pins.tvalid = false;
    return;
  }

  if (pins.tvalid && pins.tready) {
    const StreamBeat& beat = queue_.front();
    if (!accepted) first_accept = now;
    accepted++;
    last_progress = now;
    frame         = beat.frame;
    if (on_accept) on_accept(beat, now);
    queue_.pop_front();
    presenting_ = false;
  }

  // Hold the beat until accepted, gaps only between beats
  if (!presenting_ && !queue_.empty() && !random_.chance(gap)) presenting_ = true;
  pins.tvalid = presenting_;
  if (presenting_) {
    const StreamBeat& beat = queue_.front();
    memcpy(pins.tdata, beat.data, sizeof pins.tdata);
    pins.tuser = beat.no_triangle;
    pins.tlast = beat.last;
  }
}

// ============================================================================
// APB4 driver
// ============================================================================

void ApbDriver::write(uint32_t address, uint32_t data, bool expect_error, int max_wait, uint32_t strobes) {
  ApbOp op;
  op.write        = true;
  op.address      = address;
  op.data         = data;
  op.strb         = strobes;
  op.expect_error = expect_error;
  op.max_wait     = max_wait;
  enqueue(op);
}

void ApbDriver::read(uint32_t address, std::function<void(uint32_t, bool)> done,
                     bool expect_error) {
  ApbOp op;
  op.address      = address;
  op.strb         = 0;
  op.expect_error = expect_error;
  op.done         = std::move(done);
  enqueue(op);
}

void ApbDriver::enqueue(const ApbOp& op, bool urgent) {
  if (urgent) {
    queue_.push_front(op);
  } else {
    queue_.push_back(op);
  }
}

void ApbDriver::clock(ApbPins& pins, uint64_t now, bool active) {
  if (!active) {
    pins.psel    = false;
    pins.penable = false;
    return;
  }

  if (phase_ == Phase::ACCESS) {
    wait_++;
    if (pins.pready) {
      if (wait_ > longest_wait) longest_wait = wait_;
      if (pins.pslverr != current_.expect_error) {
        Log::error("apb", format("%s 0x%03x: PSLVERR %d, expected %d",
                                 current_.write ? "write" : "read", current_.address,
                                 pins.pslverr, current_.expect_error));
      }
      if (on_complete) on_complete(current_, pins.prdata, pins.pslverr, wait_ - 1);
      if (current_.done) current_.done(pins.prdata, pins.pslverr);
      phase_        = Phase::IDLE;
      last_progress = now;
    } else if (wait_ > current_.max_wait && !late_) {
      late_ = true;
      Log::error("apb", format("%s 0x%03x: PREADY low for more than %d clocks",
                               current_.write ? "write" : "read", current_.address,
                               current_.max_wait));
    }
  } else if (phase_ == Phase::SETUP) {
    phase_ = Phase::ACCESS;
  }

  if (phase_ == Phase::IDLE && !queue_.empty() && !random_.chance(gap)) {
    current_ = queue_.front();
    queue_.pop_front();
    phase_ = Phase::SETUP;
    wait_  = 0;
    late_  = false;
  }

  pins.psel    = phase_ != Phase::IDLE;
  pins.penable = phase_ == Phase::ACCESS;
  if (phase_ == Phase::SETUP) {
    pins.pwrite = current_.write;
    pins.paddr  = current_.address;
    pins.pwdata = current_.write ? current_.data : 0;
    pins.pstrb  = current_.strb;
    pins.pprot  = current_.prot;
    if (random_prot) pins.pprot = random_.below(8);
    if (random_read_strb && !current_.write) pins.pstrb = random_.below(16);
  }
}

void ApbDriver::reset() {
  queue_.clear();
  phase_ = Phase::IDLE;
}

}  // namespace tb
