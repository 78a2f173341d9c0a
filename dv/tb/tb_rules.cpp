// ============================================================================
// tb_rules.cpp : register, interrupt, shader and error rule cases
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "tb_tests.h"

namespace tb {

namespace {

// ============================================================================
// Registers
// ============================================================================

struct Field {
  uint32_t    address;
  uint32_t    mask;
  const char* name;
};

// Defined bits of every RW register outside the render states
const Field RW_FIELDS[] = {
    {reg::CTRL, 0x3u, "CTRL"},
    {reg::IRQ_ENABLE, 0x3u, "IRQ_ENABLE"},
    {reg::RT_SIZE, 0x3FFF3FFFu, "RT_SIZE"},
    {reg::FORMAT, 0x3u, "FORMAT"},
    {reg::COLOR_BASE_LO, ~0u, "COLOR_BASE_LO"},
    {reg::COLOR_BASE_HI, 0xFFu, "COLOR_BASE_HI"},
    {reg::COLOR_STRIDE, ~0u, "COLOR_STRIDE"},
    {reg::DS_BASE_LO, ~0u, "DS_BASE_LO"},
    {reg::DS_BASE_HI, 0xFFu, "DS_BASE_HI"},
    {reg::SPILL_BASE_LO, ~0u, "SPILL_BASE_LO"},
    {reg::SPILL_BASE_HI, 0xFFu, "SPILL_BASE_HI"},
    {reg::HEAP_BASE_LO, ~0u, "HEAP_BASE_LO"},
    {reg::HEAP_BASE_HI, 0xFFu, "HEAP_BASE_HI"},
    {reg::HEAP_SIZE, ~0u, "HEAP_SIZE"},
    {reg::TILE_HDR_LO, ~0u, "TILE_HDR_BASE_LO"},
    {reg::TILE_HDR_HI, 0xFFu, "TILE_HDR_BASE_HI"},
    {reg::GROUP_HDR_LO, ~0u, "GROUP_HDR_BASE_LO"},
    {reg::GROUP_HDR_HI, 0xFFu, "GROUP_HDR_BASE_HI"},
    {reg::CLEAR_COLOR, ~0u, "CLEAR_COLOR"},
    {reg::CLEAR_DS, ~0u, "CLEAR_DS"},
};

constexpr uint32_t STATE_WORDS = 64 * 8;
constexpr uint32_t ERR_PUSH    = 0x20;
constexpr uint32_t ERR_ALL     = 0x3F;

uint32_t read_word(Harness& harness, uint32_t address) {
  return static_cast<uint32_t>(read_register(harness, address));
}

bool expect_register(Harness& harness, uint32_t address, uint32_t mask, uint32_t want,
                     const std::string& what) {
  uint32_t value = read_word(harness, address) & mask;
  if (value == want) return true;
  Log::error("register", format("%s reads 0x%08x, expected 0x%08x", what.c_str(), value, want));
  return false;
}

void wait_clocks(Harness& harness, int clocks) {
  for (int clock = 0; clock < clocks; clock++) harness.step();
}

// Writes queued on the bus complete, then the interrupt has a few clocks to
// follow IRQ_STATUS and IRQ_ENABLE
void expect_irq(Harness& harness, bool want, const char* what) {
  harness.run([&]() { return harness.apb.idle(); }, 10000, "register writes");
  wait_clocks(harness, 4);
  if (harness.irq != want) Log::error("irq", format("interrupt %d %s, expected %d", harness.irq, what, want));
}

void expect_counters_zero(Harness& harness, const char* when) {
  int wrong = 0;
  for (int counter = 0; counter < reg::COUNTER_COUNT; counter++) {
    uint64_t value = read_counter(harness, counter);
    if (value && ++wrong <= 4) {
      Log::error("counter", format("counter 0x%03x reads %llu %s, expected 0", reg::COUNTERS + 8 * counter,
                                   static_cast<unsigned long long>(value), when));
    }
  }
}

// Every RW register, the status and error registers and every counter hold
// their reset value of 0
void expect_reset_values(Harness& harness, const char* when) {
  for (const Field& field : RW_FIELDS) {
    expect_register(harness, field.address, field.mask, 0, format("%s %s", field.name, when));
  }
  expect_register(harness, reg::STATUS, 0xFF, 0, format("STATUS %s", when));
  expect_register(harness, reg::IRQ_STATUS, 0x3, 0, format("IRQ_STATUS %s", when));
  expect_register(harness, reg::ERR_STATUS, ERR_ALL, 0, format("ERR_STATUS %s", when));
  expect_register(harness, reg::FRAMES_DONE, ~0u, 0, format("FRAMES_DONE %s", when));
  expect_counters_zero(harness, when);
}

void expect_states_zero(Harness& harness, const char* when) {
  int wrong = 0;
  for (uint32_t word = 0; word < STATE_WORDS; word++) {
    uint32_t value = read_word(harness, reg::STATE + 4 * word);
    if (value && ++wrong <= 8) {
      Log::error("register", format("render state %u word %u reads 0x%08x %s, expected 0", word / 8, word % 8,
                                    value, when));
    }
  }
  printf("  %d of %u render state words nonzero %s\n", wrong, STATE_WORDS, when);
}

// Stages and pushes a frame, streams it and waits until its quads are at
// the shader, then resets the block and the bus models
bool reset_while_shading(TestContext& test, const hy_ref::Frame& frame) {
  Harness& harness = test.harness;
  Session& session = test.session;
  int      index   = session.add(frame);
  session.prepare_memory(index);
  session.stage(index);
  session.send(index);
  uint64_t base = shader_requests(harness);
  bool     reached = harness.run(
      [&]() {
        int in_flight = 0;
        for (const auto& lane : harness.lanes) in_flight += lane.in_flight();
        return shader_requests(harness) > base + 20 && in_flight > 4;
      },
      cycle_budget(session.frames[index]), "quads at the shader before the reset");
  if (!reached) return false;
  printf("  reset at clock %llu with %d reads and %d writes outstanding\n",
         static_cast<unsigned long long>(harness.now()), harness.memory.reads_outstanding(),
         harness.memory.writes_outstanding());
  harness.stream.reset();
  harness.apb.reset();
  harness.reset(5);
  session.frames.clear();
  session.frames_done = 0;
  session.forget_staging();
  return true;
}

// A push of an invalid descriptor, refused with PSLVERR
void refused_push(Session& session, Harness& harness) {
  hy_ref::Frame bad = default_frame(64, 64);
  bad.desc.heap_size = 128;
  int index = session.add(bad);
  session.stage(index, false);
  harness.apb.write(reg::FRAME_PUSH, 1, true, 80);
  harness.run([&]() { return harness.apb.idle(); }, 100000, "refused push");
  session.frames.pop_back();
  session.forget_staging();
}

// Out of reset from random contents, and after a reset in the middle of a
// frame that follows a finished frame, a refused push and a counter freeze
bool rule_reset_registers(TestContext& test) {
  Harness& harness = test.harness;
  Session& session = test.session;
  Random&  random  = harness.random;
  expect_reset_values(harness, "out of reset");
  if (harness.irq) Log::error("irq", "interrupt high out of reset");

  harness.apb.write(reg::IRQ_ENABLE, 3);
  if (!run_frames(test, {small_random_frame(random, 64, 48, 60, 0)})) return false;
  refused_push(session, harness);
  harness.apb.write(reg::CTRL, 2);
  expect_register(harness, reg::FRAMES_DONE, ~0u, 1, "FRAMES_DONE before the reset");
  expect_register(harness, reg::IRQ_STATUS, 0x3, 3, "IRQ_STATUS before the reset");
  expect_register(harness, reg::ERR_STATUS, ERR_PUSH, ERR_PUSH, "ERR_STATUS before the reset");
  expect_register(harness, reg::CTRL, 0x3, 2, "CTRL before the reset");
  if (!read_counter(harness, reg::CNT_TRI_RECEIVED)) Log::error("counter", "no triangle counted before the reset");

  if (!reset_while_shading(test, small_random_frame(random, 96, 64, 150, 1))) return false;
  expect_reset_values(harness, "after a reset in mid-frame");
  if (harness.irq) Log::error("irq", "interrupt high after the reset");

  bool good = run_frames(test, {small_random_frame(random, 80, 56, 80, 2)});
  return good && Log::errors() == 0;
}

// Render state words are RW registers, so they reset to 0 as well
bool rule_reset_states(TestContext& test) {
  Harness& harness = test.harness;
  Random&  random  = harness.random;
  expect_states_zero(harness, "out of reset");

  // Reserved bits read as written, so they are set as well
  hy_ref::Frame frame = small_random_frame(random, 96, 64, 150, 0);
  for (auto& state : frame.states) state.w[5] |= static_cast<uint32_t>(random.next()) & 0xFFFF0000u;
  if (!reset_while_shading(test, frame)) return false;
  expect_states_zero(harness, "after a reset in mid-frame");

  bool good = run_frames(test, {small_random_frame(random, 80, 56, 80, 1)});
  return good && Log::errors() == 0;
}

// Resets while a push holds PREADY low, each followed by the reset values
// and a frame
bool rule_reset_push(TestContext& test) {
  Harness& harness = test.harness;
  Session& session = test.session;
  Random&  random  = harness.random;
  for (int delay : {1, 2, 20, 60}) {
    int index = session.add(small_random_frame(random, 64, 48, 40, 0));
    session.prepare_memory(index);
    session.stage(index, false);
    harness.run([&]() { return harness.apb.idle(); }, 100000, "staging");
    harness.apb.write(reg::FRAME_PUSH, 1, false, 80);
    wait_clocks(harness, delay);
    harness.apb.reset();
    harness.reset(3);
    session.frames.clear();
    session.frames_done = 0;
    session.forget_staging();
    expect_reset_values(harness, format("after a reset %d clocks into a push", delay).c_str());
    if (!run_frames(test, {small_random_frame(random, 48, 40, 30, 1)})) return false;
    harness.reset(3);
    session.frames.clear();
    session.frames_done = 0;
    session.forget_staging();
  }
  return Log::errors() == 0;
}

// ============================================================================
// Counter control
// ============================================================================

// Testbench counts from here on, against which check_counters compares
void rebase_counters(Harness& harness, Session& session) {
  const AxiStats& axi  = harness.memory.stats();
  session.counter_base = {axi.read_beats, axi.write_beats, harness.shader_stalls, session.shader_requests, 0};
  harness.stream.on_accept = [&session](const StreamBeat&, uint64_t now) {
    if (!session.counter_base.first_accept) session.counter_base.first_accept = now;
  };
}

// COUNTER_CLEAR zeroes every counter and reads 0, COUNTER_FREEZE holds every
// counter over a whole frame, and counting then resumes from the clear
bool rule_counter_control(TestContext& test) {
  Harness& harness = test.harness;
  Session& session = test.session;
  Random&  random  = harness.random;
  for (auto& lane : harness.lanes) lane.config().ready = 0.6;
  std::vector<hy_ref::Frame> frames;
  for (int slot = 0; slot < 3; slot++) {
    hy_ref::Frame frame = default_frame(80 + 16 * slot, 64, slot);
    for (auto& state : frame.states) state = counter_state(random, true);
    for (int index = 0; index < 100; index++) {
      double size = random.chance(0.3) ? 10 : 500;
      frame.beats.push_back(random_triangle(random, frame.desc, 0.3, size, random.below(64)));
    }
    close_packet(frame);
    frames.push_back(frame);
  }

  if (!run_frames(test, {frames[0]}, 0.0, true)) return false;

  harness.apb.write(reg::CTRL, 1);
  expect_register(harness, reg::CTRL, 0x3, 0, "CTRL after COUNTER_CLEAR");
  expect_counters_zero(harness, "after COUNTER_CLEAR");

  harness.apb.write(reg::CTRL, 2);
  expect_register(harness, reg::CTRL, 0x3, 2, "CTRL with COUNTER_FREEZE");
  bool good = run_frames(test, {frames[1]});
  expect_counters_zero(harness, "after a frame with COUNTER_FREEZE");

  // Frame 2 alone, against the bus and shader counts from here on
  harness.apb.write(reg::CTRL, 1);
  harness.apb.write(reg::CTRL, 0);
  harness.run([&]() { return harness.apb.idle(); }, 10000, "counter clear");
  rebase_counters(harness, session);
  int index = session.add(frames[2]);
  session.prepare_memory(index);
  session.stage(index);
  session.send(index);
  good &= session.wait_frames(3, cycle_budget(session.frames[index]));
  harness.stream.on_accept = nullptr;
  if (!good) return false;
  if (!session.frames[index].single_pass) Log::error("stimulus", "frame 2 does not fit in one pass");
  good &= session.check(index);
  good &= session.check_counters({index});
  return good && Log::errors() == 0;
}

// ============================================================================
// Status and interrupt
// ============================================================================

struct StatusSample {
  uint64_t now;
  uint32_t frames_done;
  uint32_t busy;
  uint32_t phase;
  uint32_t level;
  uint32_t partial;
};

// Phase order: 0 idle, 1 loading, 2 binning, 3 flushing, 4 rendering, 5
// heap reset, which may also come before the first pass. Reads come every
// two or three clocks, so one phase other than rendering may fall between
// two samples.
bool phase_edge(uint32_t from, uint32_t to) {
  static const std::set<std::pair<uint32_t, uint32_t>> edges = {{0, 1}, {1, 2}, {1, 5}, {2, 3}, {3, 4},
                                                                {4, 5}, {5, 2}, {4, 0}, {4, 1}};
  return edges.count({from, to}) != 0;
}

bool phase_step_legal(uint32_t from, uint32_t to) {
  if (from == to || phase_edge(from, to)) return true;
  for (uint32_t middle = 0; middle < 6; middle++) {
    if (middle != 4 && phase_edge(from, middle) && phase_edge(middle, to)) return true;
  }
  return false;
}

// Reads STATUS back to back, and FRAMES_DONE every fourth read, until the
// given number of frames is done. The STATUS samples before the FRAMES_DONE
// read that shows the last frame done may still show it busy, so one more
// STATUS sample is taken after that read.
bool poll_status(Harness& harness, std::vector<StatusSample>& samples, uint32_t frames, uint64_t limit) {
  uint32_t done  = 0;
  int      turn  = 0;
  bool     busy  = false;
  bool     final = false;
  auto     read_status = [&]() {
    harness.apb.read(reg::STATUS, [&](uint32_t value, bool) {
      samples.push_back({harness.now(), done, value & 1, (value >> 1) & 7, (value >> 4) & 7, (value >> 7) & 1});
      busy = false;
    });
  };
  return harness.run(
      [&]() {
        if (final && !busy) return true;
        if (busy || !harness.apb.idle()) return false;
        busy = true;
        if (done >= frames) {
          final = true;
          read_status();
        } else if (turn++ % 4 == 3) {
          harness.apb.read(reg::FRAMES_DONE, [&](uint32_t value, bool) {
            done = value;
            busy = false;
          });
        } else {
          read_status();
        }
        return false;
      },
      limit, format("frame %u done while polling STATUS", frames));
}

// Returns the number of samples with PARTIAL set
int check_status(const std::vector<StatusSample>& samples, uint32_t max_level, const char* what) {
  if (samples.empty()) {
    Log::error("status", format("no STATUS sample (%s)", what));
    return 0;
  }
  int      partial = 0;
  uint32_t last_phase = 0, last_level = max_level, highest = 0;
  for (const StatusSample& sample : samples) {
    std::string at = format("%s, clock %llu", what, static_cast<unsigned long long>(sample.now));
    if (sample.phase > 5) Log::error("status", format("PHASE %u (%s)", sample.phase, at.c_str()));
    if (!phase_step_legal(last_phase, sample.phase)) {
      Log::error("status", format("PHASE %u after %u (%s)", sample.phase, last_phase, at.c_str()));
    }
    if (sample.phase && !sample.busy) {
      Log::error("status", format("PHASE %u without BUSY (%s)", sample.phase, at.c_str()));
    }
    if (!sample.busy && (sample.phase || sample.level)) {
      Log::error("status",
                 format("idle with PHASE %u and QUEUE_LEVEL %u (%s)", sample.phase, sample.level, at.c_str()));
    }
    if (sample.busy && !sample.level) Log::error("status", format("BUSY with an empty queue (%s)", at.c_str()));
    if (sample.level > last_level) {
      Log::error("status", format("QUEUE_LEVEL rose from %u to %u with no push (%s)", last_level, sample.level,
                                  at.c_str()));
    }
    partial += sample.partial;
    highest    = std::max(highest, sample.level);
    last_phase = sample.phase;
    last_level = sample.level;
  }
  if (highest != max_level) {
    Log::error("status", format("highest QUEUE_LEVEL %u, expected %u (%s)", highest, max_level, what));
  }
  const StatusSample& last = samples.back();
  if (last.busy || last.phase || last.level) Log::error("status", format("not idle after the last frame (%s)", what));
  return partial;
}

// Frame done only once every write response has returned, the interrupt
// masked by IRQ_ENABLE, STATUS through single and partial passes, queued
// frames strictly one after the other, TREADY low before the push, and
// reads of FRAME_PUSH return 0
bool rule_status_irq(TestContext& test) {
  Harness&   harness = test.harness;
  Session&   session = test.session;
  Random&    random  = harness.random;
  const int  T       = build().tile_px;
  AxiConfig& axi     = harness.memory.config();
  axi.write_latency_min = 150;
  axi.write_latency_max = 250;

  hy_ref::Frame single = small_random_frame(random, 64, 48, 60, 0);
  int           first  = session.add(single);
  session.prepare_memory(first);
  session.send(first);
  wait_clocks(harness, 300);
  if (harness.stream.accepted) {
    Log::error("stream", format("%llu beats accepted with no frame pushed",
                                static_cast<unsigned long long>(harness.stream.accepted)));
  }
  expect_register(harness, reg::STATUS, 0xFF, 0, "STATUS before any push");
  expect_register(harness, reg::FRAME_PUSH, ~0u, 0, "FRAME_PUSH");

  // The first clock of the interrupt finds no write or read outstanding
  bool     raised = false;
  uint64_t writes_at_irq = 0, reads_at_irq = 0;
  harness.on_cycle = [&](uint64_t) {
    if (raised || !harness.irq) return;
    raised        = true;
    writes_at_irq = harness.memory.writes_outstanding();
    reads_at_irq  = harness.memory.reads_outstanding();
  };
  harness.apb.write(reg::IRQ_ENABLE, 1);
  session.stage(first);
  harness.run([&]() { return harness.apb.idle(); }, 100000, "push");
  std::vector<StatusSample> samples;
  bool good = poll_status(harness, samples, 1, cycle_budget(session.frames[first]));
  harness.on_cycle = nullptr;
  if (!good) return false;
  wait_clocks(harness, 8);
  printf("  interrupt with %llu writes and %llu reads outstanding\n", static_cast<unsigned long long>(writes_at_irq),
         static_cast<unsigned long long>(reads_at_irq));
  if (!raised) Log::error("irq", "no interrupt after the frame");
  if (writes_at_irq || reads_at_irq) Log::error("irq", "FRAME_DONE raised with bus transactions outstanding");
  if (check_status(samples, 1, "single pass")) Log::error("status", "PARTIAL set in a single-pass frame");
  good &= session.check(first);

  // Masking of both interrupt bits
  expect_register(harness, reg::IRQ_STATUS, 0x3, 1, "IRQ_STATUS after the frame");
  harness.apb.write(reg::IRQ_ENABLE, 0);
  expect_irq(harness, false, "with FRAME_DONE set and IRQ_ENABLE 0");
  harness.apb.write(reg::IRQ_ENABLE, 1);
  expect_irq(harness, true, "with FRAME_DONE set and enabled");
  harness.apb.write(reg::IRQ_STATUS, 1);
  expect_irq(harness, false, "after FRAME_DONE was cleared");
  expect_register(harness, reg::IRQ_STATUS, 0x3, 0, "IRQ_STATUS after W1C");
  refused_push(session, harness);
  expect_register(harness, reg::IRQ_STATUS, 0x3, 2, "IRQ_STATUS after a refused push");
  expect_irq(harness, false, "with ERROR set and only FRAME_DONE enabled");
  harness.apb.write(reg::IRQ_ENABLE, 2);
  expect_irq(harness, true, "with ERROR set and enabled");
  harness.apb.write(reg::ERR_STATUS, ERR_ALL);
  harness.apb.write(reg::IRQ_STATUS, 3);
  expect_irq(harness, false, "after ERR_STATUS and IRQ_STATUS were cleared");
  harness.apb.write(reg::IRQ_ENABLE, 0);

  // A frame with partial renders and a single-pass frame queued behind it,
  // with the interrupt disabled throughout
  hy_ref::Frame partial = default_frame(3 * T, 2 * T, 1);
  partial.desc.store_ds  = true;
  partial.desc.heap_size = 1024;
  partial.states[1]      = over_state();
  partial.states[2]      = depth_state(FUNC_LESS, true);
  for (int index = 0; index < 40; index++) {
    partial.beats.push_back(random_triangle(random, partial.desc, 30, 600, 1 + index % 2));
  }
  close_packet(partial);
  hy_ref::Frame after = small_random_frame(random, 48, 40, 40, 2);
  int           second = session.add(partial);
  int           third  = session.add(after);
  for (int index : {second, third}) {
    session.prepare_memory(index);
    session.stage(index);
  }
  harness.run([&]() { return harness.apb.idle(); }, 100000, "pushes");
  bool irq_seen = false;
  harness.on_cycle = [&](uint64_t) { irq_seen |= harness.irq; };

  // Every default frame slot has its own 4 GiB of addresses
  uint64_t later_first = 0, earlier_after = 0;
  int      open_then   = 0;
  harness.memory.response_hook = [&](bool, uint32_t, uint64_t address, uint32_t) -> uint32_t {
    uint64_t slot = (address >> 32) - 1;
    if (slot == 2 && !later_first) {
      later_first = harness.now();
      open_then   = harness.memory.reads_outstanding() + harness.memory.writes_outstanding();
    }
    earlier_after += slot == 1 && later_first;
    return 0u;
  };
  session.send(second);
  session.send(third);
  samples.clear();
  good &= poll_status(harness, samples, 3,
                      cycle_budget(session.frames[second]) + cycle_budget(session.frames[third]));
  harness.on_cycle             = nullptr;
  harness.memory.response_hook = nullptr;
  if (!good) return false;
  if (irq_seen) Log::error("irq", "interrupt with IRQ_ENABLE 0");
  printf("  second frame's first access at clock %llu with %d bursts outstanding\n",
         static_cast<unsigned long long>(later_first), open_then);
  if (!later_first) Log::error("axi", "the second frame made no access");
  if (open_then || earlier_after) Log::error("axi", "the two queued frames overlap on the bus");
  std::vector<StatusSample> frame_one, frame_two;
  for (const StatusSample& sample : samples) (sample.frames_done < 2 ? frame_one : frame_two).push_back(sample);
  int partial_samples = check_status(samples, 2, "partial and single-pass frames");
  int late_partial    = 0;
  for (const StatusSample& sample : frame_two) late_partial += sample.partial;
  uint64_t partials = read_counter(harness, reg::CNT_PARTIALS);
  printf("  %zu and %zu samples of the two frames, %d with PARTIAL, %llu partial renders\n",
         frame_one.size(), frame_two.size(), partial_samples, static_cast<unsigned long long>(partials));
  if (partials == 0) Log::error("stimulus", "the 1024-byte heap frame rendered in one pass");
  if (!partial_samples) Log::error("status", "PARTIAL never set in the frame with partial renders");
  if (late_partial) Log::error("status", "PARTIAL set in the single-pass frame");
  expect_register(harness, reg::IRQ_STATUS, 0x3, 1, "IRQ_STATUS after the last frames");
  good &= session.check(second);
  good &= session.check(third);
  return good && Log::errors() == 0;
}

// ============================================================================
// Blend codes
// ============================================================================

// Equation codes 5 to 7 act as ADD and factor code 15 as ZERO
bool rule_blend_reserved(TestContext& test) {
  Random&                    random = test.harness.random;
  std::vector<hy_ref::Frame> frames;
  for (int slot = 0; slot < 2; slot++) {
    hy_ref::Frame frame   = default_frame(72, 56, slot);
    frame.desc.rgb10a2    = slot == 1;
    frame.desc.clear_color = slot ? 0x9F5A3C21u : 0x7F406080u;
    hy_ref::Frame other   = frame;
    for (uint32_t index = 0; index < 64; index++) {
      hy_ref::State state{};
      state.color_mask = 0xF;
      state.blend_en   = true;
      state.eq_rgb     = index % 2 ? 5 + index % 3 : index % 5;
      state.eq_alpha   = index % 3 ? 5 + (index / 3) % 3 : (index / 3) % 5;
      state.src_rgb    = index % 4 == 0 ? 15 : (index * 7 + 1) % 15;
      state.dst_rgb    = index % 4 == 1 ? 15 : (index * 5 + 2) % 15;
      state.src_alpha  = index % 4 == 2 ? 15 : (index * 11 + 3) % 15;
      state.dst_alpha  = index % 4 == 3 ? 15 : (index / 4) % 15;
      for (auto& channel : state.constant) channel = static_cast<uint16_t>(random.below(65536));
      frame.states[index] = hy_ref::encode_state(state);

      // The same states with other valid codes in place of the reserved ones
      for (uint32_t* code : {&state.eq_rgb, &state.eq_alpha}) *code = *code > 4 ? 1 : *code;
      for (uint32_t* code : {&state.src_rgb, &state.dst_rgb, &state.src_alpha, &state.dst_alpha}) {
        *code = *code == 15 ? 1 : *code;
      }
      other.states[index] = hy_ref::encode_state(state);
    }
    for (int index = 0; index < 160; index++) {
      frame.beats.push_back(random_triangle(random, frame.desc, 60, 1000, index % 64, 4));
    }
    close_packet(frame);
    other.beats = frame.beats;
    if (!model_differs(frame, other, "the reserved blend codes")) return false;
    frames.push_back(frame);
  }
  return run_frames(test, frames);
}

// Cull codes 0 to 3 on triangles of both windings, with the culled count
// checked exactly
bool rule_cull_faces(TestContext& test) {
  Random&       random = test.harness.random;
  hy_ref::Frame frame  = default_frame(80, 64);
  for (uint32_t index = 0; index < 64; index++) {
    hy_ref::State state = hy_ref::decode_state(counter_state(random, true));
    state.cull          = index % 4;
    frame.states[index] = hy_ref::encode_state(state);
  }
  for (int index = 0; index < 160; index++) {
    frame.beats.push_back(random_triangle(random, frame.desc, 10, 600, random.below(64)));
  }
  close_packet(frame);
  hy_ref::Frame uncull = frame;
  for (auto& state : uncull.states) state.w[0] &= ~0xC0u;
  if (!model_differs(frame, uncull, "the cull bits")) return false;
  return run_frames(test, {frame}, 0.0, true);
}

// ============================================================================
// Shader fields
// ============================================================================

// Discard bits returned for a state without shader_may_discard are ignored
bool rule_shader_ignored_discard(TestContext& test) {
  Harness&      harness = test.harness;
  Session&      session = test.session;
  Random&       random  = harness.random;
  hy_ref::Frame frame   = default_frame(96, 64);
  frame.desc.store_ds   = true;
  for (uint32_t index = 0; index < 64; index++) {
    hy_ref::State state = hy_ref::decode_state(random_state(random, true));
    if (index % 2 == 0) state.shader_may_discard = false;
    frame.states[index] = hy_ref::encode_state(state);
  }
  for (int index = 0; index < 150; index++) {
    frame.beats.push_back(random_triangle(random, frame.desc, 20, 800, random.below(64)));
  }
  close_packet(frame);

  uint64_t forced = 0;
  for (auto& lane : harness.lanes) {
    ShaderLane::Compute inner = lane.compute;
    lane.compute = [inner, &session, &harness, &random, &forced](int index, const ShaderRequest& request,
                                                                  uint64_t now) {
      ShaderResponse response = inner(index, request, now);
      int            current  = harness.stream.frame;
      if (current < 0 || current >= static_cast<int>(session.frames.size()) || request.state_id >= 64) {
        return response;
      }
      hy_ref::State state = hy_ref::decode_state(session.frames[current].frame.states[request.state_id]);
      if (!state.shader_may_discard) {
        response.discard = random.below(16) | (1u << random.below(4));
        forced++;
      }
      return response;
    };
  }
  bool good = run_frames(test, {frame});
  printf("  %llu responses carried discard bits for a state without shader_may_discard\n",
         static_cast<unsigned long long>(forced));
  if (forced < 100) Log::error("stimulus", "fewer than 100 responses carried ignored discard bits");
  return good && forced >= 100;
}

// The request of an early-tested quad carries the samples that pass its
// early test, that of a late-tested quad its rasterized coverage, and every
// quad with a sample that passes its early or late test is requested once.
// Frame 0 has no late state, so none of its quads may be tested late.
bool rule_request_coverage(TestContext& test) {
  Harness&                   harness = test.harness;
  Session&                   session = test.session;
  Random&                    random  = harness.random;
  std::vector<hy_ref::Frame> frames;
  for (int slot = 0; slot < 2; slot++) {
    hy_ref::Frame frame = default_frame(96, 80, slot);
    frame.desc.store_ds = true;
    for (auto& state : frame.states) state = random_state(random, slot == 1);
    for (int index = 0; index < 160; index++) {
      double size = random.chance(0.3) ? 12 : 600;
      frame.beats.push_back(random_triangle(random, frame.desc, 0.5, size, random.below(64)));
    }
    close_packet(frame);
    frames.push_back(frame);
  }

  struct Seen {
    uint32_t frame;
    uint64_t key;
    uint32_t cov;
    uint32_t state;
  };
  std::vector<Seen> seen;
  for (auto& lane : harness.lanes) {
    lane.observe = [&](int, const ShaderRequest& request, uint64_t) {
      int                 current = harness.stream.frame;
      const hy_ref::Desc& desc    = session.frames[current].frame.desc;
      uint32_t seq = harness.memory.memory().read32(desc.heap_base + 32ull * request.rec_off + 28);
      seen.push_back({static_cast<uint32_t>(current), hy_ref::quad_key(seq, request.x, request.y), request.cov,
                      request.state_id});
    };
  }
  bool good = run_frames(test, frames);
  for (auto& lane : harness.lanes) lane.observe = nullptr;

  int shown = 0;
  auto fail = [&](const std::string& text) {
    if (++shown <= 8) Log::error("coverage", text);
  };
  for (uint32_t index = 0; index < frames.size(); index++) {
    const hy_ref::Frame&    frame    = session.frames[index].frame;
    const hy_ref::Expected& expected = session.frames[index].expected;
    std::map<uint64_t, int> requested;
    int                     demoted = 0, early = 0, late = 0;
    for (const Seen& request : seen) {
      if (request.frame != index) continue;
      uint32_t seq = static_cast<uint32_t>(request.key >> 26);
      uint32_t x = request.key & 0x1FFF, y = (request.key >> 13) & 0x1FFF;
      std::string quad  = format("frame %u seq %u quad (%u, %u)", index, seq, x, y);
      auto        model = expected.quads.find(request.key);
      if (request.state >= 64) {
        fail(format("%s requested with state %u", quad.c_str(), request.state));
        continue;
      }
      if (model == expected.quads.end()) {
        fail(quad + " requested, but the model rasterizes no such quad");
        continue;
      }
      if (requested[request.key]++) fail(quad + " requested twice");
      bool needs_late = hy_ref::state_needs_late(hy_ref::decode_state(frame.states[request.state]));
      const hy_ref::Expected::QuadMask& mask = model->second;
      if (needs_late || request.cov != mask.early) {
        if (request.cov != mask.raster) {
          fail(format("%s coverage 0x%04x, expected 0x%04x (%s) or 0x%04x", quad.c_str(), request.cov,
                      needs_late ? mask.raster : mask.early, needs_late ? "late" : "early", mask.raster));
        }
        (needs_late ? late : demoted)++;
      } else {
        early++;
      }
    }

    // Quads with a sample that passes its test in submission order, each of
    // which must be requested. A late-state quad whose samples all fail can
    // be left out by the coarse test, and one whose passing samples are all
    // in discarded pixels has none in the model.
    std::vector<uint32_t> state_of;
    for (const auto& beat : frame.beats) {
      if (!beat.no_triangle) state_of.push_back(hy_ref::decode_triangle(beat).state_id & 63);
    }
    int missed = 0;
    for (const auto& entry : expected.quads) {
      uint32_t seq = static_cast<uint32_t>(entry.first >> 26);
      if (!entry.second.early || requested.count(entry.first)) continue;
      bool late_state = hy_ref::state_needs_late(hy_ref::decode_state(frame.states[state_of[seq]]));
      missed++;
      fail(format("frame %u seq %u quad (%u, %u) has passing samples 0x%04x%s and was not requested", index, seq,
                  static_cast<uint32_t>(entry.first & 0x1FFF), static_cast<uint32_t>((entry.first >> 13) & 0x1FFF),
                  entry.second.early, late_state ? " in its late test" : ""));
    }
    printf("  frame %u: %d early, %d demoted and %d late requests, %d quads missed\n", index, early, demoted, late,
           missed);
    if (index == 0 && (demoted || late)) fail("frame 0 has no late state, yet quads were tested late");
    if (early == 0) fail(format("frame %u: no early-tested request", index));
  }
  if (frames.size() > 1 && shown == 0) {
    int late = 0;
    for (const Seen& request : seen) {
      late += request.frame == 1 &&
              hy_ref::state_needs_late(hy_ref::decode_state(session.frames[1].frame.states[request.state]));
    }
    if (!late) Log::error("stimulus", "frame 1 sent no late-tested quad");
  }
  return good && Log::errors() == 0;
}

// ============================================================================
// AXI errors with a known outcome
// ============================================================================

hy_ref::StateWords layered_state() {
  hy_ref::State state = hy_ref::decode_state(over_state());
  state.depth_test    = true;
  state.depth_func    = FUNC_LESS;
  state.depth_write   = true;
  return hy_ref::encode_state(state);
}

// The named triangles dropped, with every sequence number kept, as in
// model_needs
hy_ref::Frame without(const hy_ref::Frame& frame, const std::vector<uint32_t>& seqs) {
  hy_ref::Frame cut = frame;
  uint32_t      seq = 0;
  for (auto& beat : cut.beats) {
    if (beat.no_triangle) continue;
    if (std::find(seqs.begin(), seqs.end(), seq) != seqs.end()) {
      beat.data[6] = (beat.data[6] & 0x00FFFFFFu) | (0xFFu << 24);
    }
    seq++;
  }
  return cut;
}

uint64_t burst_bytes(uint32_t len) { return static_cast<uint64_t>(len + 1) * build().bus_bytes; }

bool overlaps(uint64_t address, uint32_t len, uint64_t low, uint64_t bytes) {
  return address < low + bytes && low < address + burst_bytes(len);
}

const char* response_name(uint32_t code) { return code == 2 ? "SLVERR" : "DECERR"; }

// Adds a frame whose image and depth-stencil are those the model draws for
// another frame, and prepares its memory
int add_with_outcome(Session& session, const hy_ref::Frame& frame, const hy_ref::Frame& outcome) {
  hy_ref::Expected drawn = hy_ref::run_frame(build().reference, outcome);
  int              index = session.add(frame);
  session.frames[index].expected.color = drawn.color;
  session.frames[index].expected.ds    = drawn.ds;
  session.prepare_memory(index);
  return index;
}

// Renders an added frame with the memory answering through the hook
bool run_with_errors(TestContext& test, int index, const AxiMemory::ResponseHook& hook) {
  Harness& harness = test.harness;
  harness.apb.write(reg::IRQ_ENABLE, 2);
  harness.memory.response_hook = hook;
  test.session.stage(index);
  test.session.send(index);
  bool good = test.session.wait_frames(1, 2 * cycle_budget(test.session.frames[index]));
  harness.memory.response_hook = nullptr;
  harness.memory.failed_writes.clear();
  return good;
}

// Every read of the second list chunk of one tile fails, so that list ends
// after its first fifteen entries. Odd seeds answer SLVERR, even DECERR.
bool rule_axi_list_read(TestContext& test) {
  Harness&      harness = test.harness;
  Session&      session = test.session;
  Random&       random  = harness.random;
  const int     T       = build().tile_px;
  const double  t       = T;
  hy_ref::Frame frame   = default_frame(3 * T, 2 * T);
  frame.desc.store_ds   = true;
  frame.states[1]       = layered_state();
  frame.states[2]       = over_state();
  for (int index = 0; index < 28; index++) {
    frame.beats.push_back(random_inside(random, t + 1, 1, 2 * t - 1, t - 1, 1 + index % 2));
    if (index % 3 == 0) {
      uint32_t other = 2 + random.below(4);
      double   ox = (other % 3) * t, oy = (other / 3) * t;
      frame.beats.push_back(random_inside(random, ox + 1, oy + 1, ox + t - 1, oy + t - 1, 1 + index % 2));
    }
  }
  close_packet(frame);

  const uint32_t   tile     = 1;
  hy_ref::Expected full     = hy_ref::run_frame(build().reference, frame);
  auto             listed   = full.tile_lists.find(tile);
  if (listed == full.tile_lists.end() || listed->second.size() < 20 || !full.group_lists.empty()) {
    Log::error("stimulus", "tile (1, 0) is not listed by at least 20 tile-level triangles");
    return false;
  }
  std::vector<uint32_t> dropped(listed->second.begin() + 15, listed->second.end());
  hy_ref::Frame         cut = without(frame, dropped);
  if (!model_differs(frame, cut, "the entries after the failed chunk")) return false;

  uint32_t code    = test.seed % 2 ? 2 : 3;
  uint64_t chunk   = 0, failed = 0, wider = 0;
  uint64_t header  = frame.desc.tile_hdr_base + 8 * tile;
  int      index   = add_with_outcome(session, frame, cut);
  auto     hook    = [&](bool write, uint32_t id, uint64_t address, uint32_t len) -> uint32_t {
    if (write || id != 1) return 0;
    SparseMemory& memory = harness.memory.memory();
    if (!chunk && session.header_written(header)) {
      uint32_t head = memory.read32(header);
      uint32_t link = memory.read32(frame.desc.heap_base + 64ull * head + 60);
      if (link == (memory.read32(header + 4) & 0x0FFFFFFF)) chunk = frame.desc.heap_base + 64ull * link;
    }
    if (!chunk || !overlaps(address, len, chunk, 64)) return 0;
    failed++;
    wider += address < chunk || address + burst_bytes(len) > chunk + 64;
    return code;
  };
  if (!run_with_errors(test, index, hook)) return false;

  printf("  tile (1, 0) lists %zu entries, %llu reads of its second chunk failed (%s)\n", listed->second.size(),
         static_cast<unsigned long long>(failed), response_name(code));
  if (!failed) Log::error("axi", "the second list chunk of tile (1, 0) was never read");
  if (wider) Log::error("stimulus", "a failed read also covers bytes outside the chunk, so the outcome is open");
  expect_error_status(harness, 1, ERR_ALL & ~1u, "failed list chunk reads");
  return session.check(index) && Log::errors() == 0;
}

// With a 192-byte heap, triangles A, F1, F2 and B in tiles 0, 1, 2 and 0 of
// one row bin A and F1 in a partial pass and F2 and B in the final pass.
// Every reload read of tile 0 fails, so tile 0 starts the final pass from
// the clear values and B alone is drawn on it. Odd seeds answer SLVERR, even
// DECERR.
bool rule_axi_reload(TestContext& test) {
  Harness&      harness = test.harness;
  Session&      session = test.session;
  const int     T       = build().tile_px;
  const double  t       = T;
  hy_ref::Frame frame   = default_frame(4 * T, T);
  frame.desc.store_ds   = true;
  frame.desc.heap_size  = 192;
  hy_ref::State marker  = hy_ref::decode_state(depth_state(FUNC_LESS, true));
  marker.stencil_en     = true;
  marker.front          = {FUNC_ALWAYS, 0, 0, 2, 0x5A, 0xFF, 0xFF};
  marker.back           = marker.front;
  frame.states[0]       = hy_ref::encode_state(marker);
  frame.states[1]       = layered_state();
  frame.beats.push_back(triangle(0.5, 0.5, depth(0.3), t - 0.5, 0.5, depth(0.35), 0.5, t - 0.5, depth(0.4), 0));
  frame.beats.push_back(triangle(t + 0.5, 0.5, depth(0.5), 2 * t - 0.5, 0.5, depth(0.5), t + 0.5, t - 0.5,
                                 depth(0.5), 1));
  frame.beats.push_back(triangle(2 * t + 0.5, 0.5, depth(0.5), 3 * t - 0.5, t - 0.5, depth(0.5), 2 * t + 0.5,
                                 t - 0.5, depth(0.5), 1));
  frame.beats.push_back(triangle(t - 0.5, 0.5, depth(0.5), t - 0.5, t - 0.5, depth(0.2), 0.5, t - 0.5,
                                 depth(0.5), 1));
  close_packet(frame);

  hy_ref::Expected full = hy_ref::run_frame(build().reference, frame);
  const std::map<uint32_t, std::vector<uint32_t>> planned = {{0, {0, 3}}, {1, {1}}, {2, {2}}};
  if (full.tile_lists != planned || !full.group_lists.empty()) {
    Log::error("stimulus", "the four triangles are not listed in tiles 0, 1, 2 and 0 alone");
    return false;
  }
  hy_ref::Frame cut = without(frame, {0});
  if (!model_differs(frame, cut, "triangle A")) return false;

  uint32_t code       = test.seed % 2 ? 2 : 3;
  uint64_t tile_bytes = 16ull * T * T, failed = 0;
  int      index      = add_with_outcome(session, frame, cut);
  auto     hook       = [&](bool write, uint32_t id, uint64_t address, uint32_t len) -> uint32_t {
    if (write || id != 2) return 0;
    if (!overlaps(address, len, frame.desc.ds_base, tile_bytes) &&
        !overlaps(address, len, frame.desc.spill_base, tile_bytes)) {
      return 0;
    }
    failed++;
    return code;
  };
  if (!run_with_errors(test, index, hook)) return false;

  uint64_t partials = read_counter(harness, reg::CNT_PARTIALS);
  printf("  %llu reload reads of tile 0 failed (%s), %llu partial renders\n", static_cast<unsigned long long>(failed),
         response_name(code), static_cast<unsigned long long>(partials));
  if (!failed) Log::error("axi", "tile 0 was never reloaded");
  if (partials != 1) Log::error("partial", format("%llu partial renders, expected 1 by the heap rule",
                                                  static_cast<unsigned long long>(partials)));
  expect_error_status(harness, 1, ERR_ALL & ~1u, "failed reloads");
  return session.check(index) && Log::errors() == 0;
}

// Every list manager write that covers the header of tile (1, 0) fails, and
// memory holds an older header for it that the list rules reject: a fill
// count of zero (seed 1), a head above its tail (seed 2) or a tail past the
// heap end (seed 3). Whether the list is lost while binning or the older
// header is followed, no entry of the tile is drawn. The other headers of
// the first tile row hold no list, so a burst that also covers them changes
// nothing else. Seed 2 answers DECERR, the others SLVERR.
bool rule_axi_header_write(TestContext& test) {
  Harness&      harness = test.harness;
  Session&      session = test.session;
  Random&       random  = harness.random;
  const int     T       = build().tile_px;
  const double  t       = T;
  hy_ref::Frame frame   = default_frame(3 * T, 2 * T);
  frame.desc.store_ds   = true;
  frame.states[1]       = layered_state();
  frame.states[2]       = over_state();
  for (int index = 0; index < 36; index++) {
    double ox = t * (index % 3 ? index % 3 - 1 : 1), oy = index % 3 ? t : 0;
    frame.beats.push_back(random_inside(random, ox + 1, oy + 1, ox + t - 1, oy + t - 1, 1 + index % 2));
  }
  close_packet(frame);

  const uint32_t   tile = 1;
  hy_ref::Expected full = hy_ref::run_frame(build().reference, frame);
  auto             listed = full.tile_lists.find(tile);
  bool             alone  = listed != full.tile_lists.end() && full.group_lists.empty() &&
                            !full.tile_lists.count(0) && !full.tile_lists.count(2);
  if (!alone) {
    Log::error("stimulus", "tile (1, 0) is not the only listed tile of the first row");
    return false;
  }
  hy_ref::Frame cut = without(frame, listed->second);
  if (!model_differs(frame, cut, "the triangles of tile (1, 0)")) return false;

  const uint32_t stale[3][2] = {{0, 0}, {5, (3u << 28) | 2}, {0, (1u << 28) | (frame.desc.heap_size / 64 + 3)}};
  uint32_t       code        = test.seed == 2 ? 3 : 2;
  uint64_t       header      = frame.desc.tile_hdr_base + 8 * tile;
  uint64_t       failed      = 0;

  // The decoded lists would show the lost list, so only the image and the
  // depth-stencil are compared
  int index = add_with_outcome(session, frame, cut);
  session.frames[index].single_pass = false;
  harness.memory.memory().write32(header, stale[(test.seed + 2) % 3][0]);
  harness.memory.memory().write32(header + 4, stale[(test.seed + 2) % 3][1]);
  auto hook = [&](bool write, uint32_t id, uint64_t address, uint32_t len) -> uint32_t {
    if (!write || id != 0 || !overlaps(address, len, header, 8)) return 0;
    failed++;
    return code;
  };
  if (!run_with_errors(test, index, hook)) return false;

  printf("  tile (1, 0) lists %zu entries, %llu header writes failed (%s)\n", listed->second.size(),
         static_cast<unsigned long long>(failed), response_name(code));
  if (!failed) Log::error("axi", "the header of tile (1, 0) was never written");
  expect_error_status(harness, 2, ERR_ALL & ~6u, "failed header writes");
  return session.check(index) && Log::errors() == 0;
}

// ============================================================================
// Passes
// ============================================================================

// Single-tile triangles whose tile box is clipped to the target and whose
// passes the heap rule gives
void add_single_tile(Random& random, hy_ref::Frame& frame, size_t count) {
  const int T       = build().tile_px;
  uint32_t  columns = static_cast<uint32_t>(tiles_x(frame.desc));
  uint32_t  rows    = static_cast<uint32_t>(tiles_y(frame.desc));
  while (frame.beats.size() < count) {
    uint32_t     tile = random.below(columns * rows);
    double       ox = (tile % columns) * T, oy = (tile / columns) * T;
    double       ex = std::min<double>(ox + T, frame.desc.width), ey = std::min<double>(oy + T, frame.desc.height);
    hy_ref::Beat beat  = random_inside(random, ox + 1, oy + 1, ex - 1, ey - 1, random.below(64));
    hy_ref::Frame probe = frame;
    probe.beats = {beat};
    close_packet(probe);
    if (hy_ref::run_frame(build().reference, probe).passes_known) frame.beats.push_back(beat);
  }
  close_packet(frame);
}

// Triangles inside single tiles under a small heap, so the heap rule gives
// the partial renders and the tiles rendered in them. Seeds pick the heap.
bool rule_pass_counters(TestContext& test) {
  Harness&       harness = test.harness;
  Random&        random  = harness.random;
  const int      T       = build().tile_px;
  const uint32_t heaps[] = {192, 320, 576};
  hy_ref::Frame  frame   = default_frame(5 * T, 3 * T);
  frame.desc.store_ds    = true;
  frame.desc.heap_size   = heaps[test.seed % 3];
  for (auto& state : frame.states) state = random_state(random, true);
  add_single_tile(random, frame, 60);
  hy_ref::Expected expected = hy_ref::run_frame(build().reference, frame);
  if (!expected.passes_known) {
    Log::error("stimulus", "a triangle of the frame does not have exactly one tile entry");
    return false;
  }

  bool     good     = run_frames(test, {frame});
  uint64_t partials = read_counter(harness, reg::CNT_PARTIALS);
  uint64_t tiles    = read_counter(harness, reg::CNT_TILES);
  printf("  %u-byte heap: %llu partial renders and %llu tiles rendered, expected %llu and %llu\n",
         frame.desc.heap_size, static_cast<unsigned long long>(partials), static_cast<unsigned long long>(tiles),
         static_cast<unsigned long long>(expected.partial_renders),
         static_cast<unsigned long long>(expected.tiles_rendered));
  if (partials != expected.partial_renders) Log::error("counter", "partial renders differ from the heap rule");
  if (tiles != expected.tiles_rendered) Log::error("counter", "tiles rendered differ from the heap rule");
  return good && Log::errors() == 0;
}

// After partial renders, the spill surface holds every sample color of each
// spilled tile as it was at the end of the tile's last partial pass, and so
// does the depth-stencil surface when STORE_DS is clear. Seeds 1 and 3 set
// STORE_DS, and seeds 2 and 3 render RGB10A2.
bool rule_spill_surfaces(TestContext& test) {
  Harness&      harness = test.harness;
  Session&      session = test.session;
  Random&       random  = harness.random;
  const int     T       = build().tile_px;
  hy_ref::Frame frame   = default_frame(4 * T - 5, 2 * T - 3);
  frame.desc.store_ds    = test.seed % 2 == 1;
  frame.desc.rgb10a2     = test.seed >= 2;
  frame.desc.heap_size   = 320;
  frame.desc.clear_color = static_cast<uint32_t>(random.next());
  frame.desc.clear_ds    = static_cast<uint32_t>(random.next());
  for (auto& state : frame.states) state = random_state(random, true);
  add_single_tile(random, frame, 40);
  hy_ref::Expected expected = hy_ref::run_frame(build().reference, frame);
  if (!expected.passes_known || expected.partial_renders < 3) {
    Log::error("stimulus", "the frame does not give three known partial renders");
    return false;
  }

  // Last partial pass of each tile
  const std::vector<uint32_t>& starts = expected.pass_first_seq;
  std::map<uint32_t, size_t>   last_pass;
  for (const auto& list : expected.tile_lists) {
    for (uint32_t seq : list.second) {
      size_t pass = std::upper_bound(starts.begin(), starts.end(), seq) - starts.begin();
      if (pass < starts.size()) last_pass[list.first] = std::max(last_pass[list.first], pass);
    }
  }

  const hy_ref::Desc& desc       = frame.desc;
  const uint64_t      tile_words = 4ull * T * T;
  const uint64_t      all_bytes  = 4 * tile_words * tiles_x(desc) * tiles_y(desc);
  SparseMemory&       memory     = harness.memory.memory();
  int                 index      = session.add(frame);
  session.prepare_memory(index);
  memory.fill32(desc.spill_base, all_bytes, Session::SURFACE_MARK);
  if (!desc.store_ds) memory.fill32(desc.ds_base, all_bytes, Session::SURFACE_MARK);
  session.stage(index);
  session.send(index);
  bool good = session.wait_frames(1, cycle_budget(session.frames[index]));
  if (!good) return false;
  good &= session.check(index);

  // Each tile against the model cut after the tile's last partial pass
  std::map<size_t, hy_ref::Expected> cuts;
  uint64_t                           compared = 0, wrong = 0;
  for (const auto& entry : last_pass) {
    size_t pass = entry.second;
    if (!cuts.count(pass)) {
      std::vector<uint32_t> later;
      for (uint32_t seq = starts[pass]; seq < frame.beats.size(); seq++) later.push_back(seq);
      hy_ref::Frame cut = without(frame, later);
      cut.desc.store_ds = true;
      cuts[pass]        = hy_ref::run_frame(build().reference, cut);
    }
    const hy_ref::Expected& model = cuts[pass];
    uint64_t tile  = (entry.first / 256) * tiles_x(desc) + entry.first % 256;
    for (uint64_t word = tile * tile_words; word < (tile + 1) * tile_words; word++) {
      struct Surface {
        const char* name;
        uint64_t    base;
        uint32_t    want;
        bool        used;
      };
      for (const Surface& surface : {Surface{"spill", desc.spill_base, model.samples[word], true},
                                     Surface{"depth-stencil", desc.ds_base, model.ds[word], !desc.store_ds}}) {
        if (!surface.used) continue;
        uint32_t seen = memory.read32(surface.base + 4 * word);
        compared++;
        if (seen != surface.want && ++wrong <= 8) {
          printf("  %s tile (%u, %u) word %llu after pass %zu: 0x%08x, expected 0x%08x\n", surface.name,
                 entry.first % 256, entry.first / 256, static_cast<unsigned long long>(word % tile_words), pass,
                 seen, surface.want);
        }
      }
    }
  }
  printf("  %llu partial renders, %zu tiles spilled, %llu surface words compared\n",
         static_cast<unsigned long long>(expected.partial_renders), last_pass.size(),
         static_cast<unsigned long long>(compared));
  if (wrong) Log::error("spill", format("%llu surface words differ", static_cast<unsigned long long>(wrong)));
  return good && Log::errors() == 0;
}

// ============================================================================
// APB access
// ============================================================================

constexpr uint32_t STATE_END = reg::STATE + 4 * STATE_WORDS;
constexpr uint32_t ERR_MALFORMED = 0x10;

void write_strobed(Harness& harness, uint32_t address, uint32_t data, uint32_t strobes, bool expect_error = false) {
  harness.apb.write(address, data, expect_error, 80, strobes);
}

// Queued read, checked when it completes
void expect_word(Harness& harness, uint32_t address, uint32_t mask, uint32_t want, const std::string& what) {
  harness.apb.read(address, [=](uint32_t value, bool) {
    if ((value & mask) == want) return;
    Log::error("register", format("%s: 0x%04x reads 0x%08x under mask 0x%08x, expected 0x%08x", what.c_str(), address,
                                  value & mask, mask, want));
  });
}

bool drain(Harness& harness, const char* what) {
  return harness.run([&]() { return harness.apb.idle(); }, 200000, what);
}

uint32_t named_mask(uint32_t address) {
  if (address >= reg::STATE && address < STATE_END) return ~0u;
  if (address == reg::CTRL) return 0x2u;
  for (const Field& field : RW_FIELDS) {
    if (field.address == address) return field.mask;
  }
  return 0;
}

// Wait states by the access kinds of the specification
enum AccessKind { KIND_PUSH, KIND_STATE_READ, KIND_STATE_WRITE, KIND_ERROR, KIND_OTHER, KIND_COUNT };

AccessKind access_kind(const ApbOp& op, bool error) {
  if (error) return KIND_ERROR;
  if (op.address >= reg::STATE && op.address < STATE_END) return op.write ? KIND_STATE_WRITE : KIND_STATE_READ;
  if (op.write && op.address == reg::FRAME_PUSH && (op.data & op.strb & 1)) return KIND_PUSH;
  return KIND_OTHER;
}

// While in scope, every completed access must have the wait states of its
// kind, and every access with PSLVERR must return PRDATA of 0
class AccessCheck {
 public:
  explicit AccessCheck(Harness& harness) : harness_(harness) {
    harness.apb.on_complete = [this](const ApbOp& op, uint32_t data, bool error, int wait_states) {
      static const int WAITS[KIND_COUNT] = {68, 3, 4, 1, 1};
      AccessKind kind = access_kind(op, error);
      seen_[kind]++;
      if (wait_states != WAITS[kind] && ++wrong_ <= 8) {
        Log::error("apb", format("%s 0x%04x strobes 0x%x%s: %d wait states, expected %d", op.write ? "write" : "read",
                                 op.address, op.strb, error ? " with PSLVERR" : "", wait_states, WAITS[kind]));
      }
      if (error && data && ++wrong_ <= 8) {
        Log::error("apb", format("%s 0x%04x with PSLVERR returns PRDATA 0x%08x", op.write ? "write" : "read",
                                 op.address, data));
      }
    };
  }
  ~AccessCheck() { harness_.apb.on_complete = nullptr; }

  // Each kind in the mask must have been seen, or the check showed nothing
  void report(uint32_t kinds) const {
    static const char* const NAMES[KIND_COUNT] = {"accepted pushes", "state reads", "state writes",
                                                  "accesses with PSLVERR", "other accesses"};
    std::string counts;
    for (int kind = 0; kind < KIND_COUNT; kind++) {
      counts += format("%s%llu %s", kind ? ", " : "", static_cast<unsigned long long>(seen_[kind]), NAMES[kind]);
      if ((kinds >> kind & 1) && !seen_[kind]) Log::error("stimulus", format("no %s", NAMES[kind]));
    }
    printf("  wait states checked on %s\n", counts.c_str());
  }

 private:
  Harness& harness_;
  uint64_t seen_[KIND_COUNT] = {};
  int      wrong_            = 0;
};

constexpr uint32_t ALL_KINDS = (1u << KIND_COUNT) - 1;

std::vector<uint32_t> mapped_words() {
  std::vector<uint32_t> words;
  for (uint32_t address = reg::ID; address <= reg::FRAMES_DONE; address += 4) words.push_back(address);
  for (uint32_t address = reg::RT_SIZE; address <= reg::CLEAR_DS; address += 4) words.push_back(address);
  for (uint32_t address = reg::COUNTERS; address < reg::COUNTERS + 8 * reg::COUNTER_COUNT; address += 4) {
    words.push_back(address);
  }
  for (uint32_t address = reg::STATE; address < STATE_END; address += 4) words.push_back(address);
  return words;
}

using Snapshot = std::map<uint32_t, uint32_t>;

// Every mapped word, read while no frame is active
Snapshot read_all(Harness& harness) {
  Snapshot values;
  for (uint32_t address : mapped_words()) {
    harness.apb.read(address, [&values, address](uint32_t value, bool) { values[address] = value; });
  }
  drain(harness, "reads of every register");
  return values;
}

void expect_snapshot(const Snapshot& want, const Snapshot& seen, const char* what) {
  int wrong = 0;
  for (const auto& entry : want) {
    auto found = seen.find(entry.first);
    uint32_t value = found == seen.end() ? ~entry.second : found->second;
    if (value != entry.second && ++wrong <= 8) {
      Log::error("register", format("0x%04x reads 0x%08x %s, expected 0x%08x", entry.first, value, what, entry.second));
    }
  }
  printf("  %d of %zu words differ %s\n", wrong, want.size(), what);
}

// The unmapped ranges in full below 0x1000, and their ends and a sample
// above 0x1800
std::vector<uint32_t> unmapped_words(Random& random) {
  std::vector<uint32_t> words;
  const uint32_t ranges[][2] = {{0x024, 0x03C}, {0x088, 0x0FC}, {0x190, 0xFFC}};
  for (const auto& range : ranges) {
    for (uint32_t address = range[0]; address <= range[1]; address += 4) words.push_back(address);
  }
  for (uint32_t address : {0x1800u, 0x1804u, 0x2000u, 0x8000u, 0xFFF8u, 0xFFFCu}) words.push_back(address);
  for (int index = 0; index < 64; index++) words.push_back(0x1800 + 4 * random.below((0x10000 - 0x1800) / 4));
  return words;
}

hy_ref::Frame malformed_frame(Random& random, int slot) {
  hy_ref::Frame frame = small_random_frame(random, 64, 48, 30, slot);
  hy_ref::Beat  beat  = hy_ref::triangle_beat(256, 256, 4, 2560, 512, 4, 512, 2560, 4, 64 + slot);
  frame.beats.insert(frame.beats.begin() + 5, beat);
  close_packet(frame);
  return frame;
}

// A frame of one small triangle that waits for its packet once pushed
int queue_frame(Session& session, int slot) {
  hy_ref::Frame frame = default_frame(8 * slot + 24, 20, slot);
  frame.beats.push_back(triangle(1, 1, 5, 20, 2, 5, 2, 19, 5, 0));
  close_packet(frame);
  int index = session.add(frame);
  session.prepare_memory(index);
  session.stage(index, false);
  return index;
}

uint32_t queue_level(Harness& harness) { return read_word(harness, reg::STATUS) >> 4 & 7; }

// PSLVERR cases with PRDATA 0 and nothing changed, writes that must change
// nothing, byte lanes, actions only with PSTRB[0], and the wait states of
// every access, all with PPROT and the read strobes at random
bool rule_apb_access(TestContext& test) {
  Harness&    harness = test.harness;
  Session&    session = test.session;
  Random&     random  = harness.random;
  AccessCheck check(harness);
  harness.apb.random_prot      = true;
  harness.apb.random_read_strb = true;

  // Counters, FRAMES_DONE, IRQ_STATUS and ERR_STATUS away from 0, and a
  // valid descriptor staged, so that a stray push or clear shows
  if (!run_frames(test, {malformed_frame(random, 0)})) return false;
  Snapshot before = read_all(harness);
  if (before[reg::IRQ_STATUS] != 3 || before[reg::ERR_STATUS] != ERR_MALFORMED ||
      !before[reg::COUNTERS + 8 * reg::CNT_TRI_RECEIVED]) {
    Log::error("stimulus", format("IRQ_STATUS 0x%x and ERR_STATUS 0x%x after the first frame",
                                  before[reg::IRQ_STATUS], before[reg::ERR_STATUS]));
  }

  // Unmapped words, read-only registers and unaligned addresses, with any
  // strobes
  for (uint32_t address : unmapped_words(random)) {
    harness.apb.read(address, nullptr, true);
    write_strobed(harness, address, static_cast<uint32_t>(random.next()), random.below(16), true);
  }
  uint32_t strobes = 0;
  for (uint32_t address : mapped_words()) {
    bool read_only = address < reg::CTRL || address == reg::STATUS || address == reg::FRAMES_DONE ||
                     (address >= reg::COUNTERS && address < reg::STATE);
    if (read_only) write_strobed(harness, address, ~0u, strobes++ % 16, true);
    if (address >= reg::STATE && random.below(16)) continue;
    for (uint32_t offset = 1; offset < 4; offset++) {
      harness.apb.read(address + offset, nullptr, true);
      write_strobed(harness, address + offset, ~0u, strobes++ % 16, true);
    }
  }
  drain(harness, "accesses with PSLVERR");
  expect_snapshot(before, read_all(harness), "after accesses with PSLVERR");

  // Writes with PSTRB 0, actions without PSTRB[0], and writes to bits that
  // the map does not name
  for (uint32_t address : mapped_words()) {
    bool writable = named_mask(address) != 0;
    if (writable && (address < reg::STATE || random.chance(0.1))) write_strobed(harness, address, ~0u, 0);
  }
  for (uint32_t address : {reg::CTRL, reg::IRQ_STATUS, reg::ERR_STATUS, reg::FRAME_PUSH}) {
    for (uint32_t lanes = 0; lanes < 16; lanes += 2) write_strobed(harness, address, ~0u, lanes);
  }
  write_strobed(harness, reg::CTRL, ~3u, 0xF);
  write_strobed(harness, reg::IRQ_STATUS, ~3u, 0xF);
  write_strobed(harness, reg::ERR_STATUS, ~0x3Fu, 0xF);
  write_strobed(harness, reg::FRAME_PUSH, ~1u, 0xF);
  drain(harness, "writes that change nothing");
  expect_snapshot(before, read_all(harness), "after writes with no effect");

  // The actions with PSTRB[0] alone
  write_strobed(harness, reg::IRQ_STATUS, 3, 1);
  write_strobed(harness, reg::ERR_STATUS, ERR_ALL, 1);
  write_strobed(harness, reg::CTRL, 1, 1);
  expect_word(harness, reg::IRQ_STATUS, ~0u, 0, "IRQ_STATUS after W1C on byte 0 alone");
  expect_word(harness, reg::ERR_STATUS, ~0u, 0, "ERR_STATUS after W1C on byte 0 alone");
  drain(harness, "actions on byte 0");
  expect_counters_zero(harness, "after COUNTER_CLEAR on byte 0 alone");

  // Byte lanes of every RW register and of render state words
  Snapshot shadow = read_all(harness);
  std::vector<uint32_t> targets;
  for (const Field& field : RW_FIELDS) targets.push_back(field.address);
  for (int word = 0; word < 24; word++) targets.push_back(reg::STATE + 4 * random.below(STATE_WORDS));
  for (uint32_t address : targets) {
    for (uint32_t lanes = 0; lanes < 16; lanes++) {
      uint32_t data  = static_cast<uint32_t>(random.next());
      uint32_t bytes = 0;
      for (int lane = 0; lane < 4; lane++) bytes |= (lanes >> lane & 1) ? 0xFFu << 8 * lane : 0;
      uint32_t mask = named_mask(address);
      uint32_t want = ((shadow[address] & ~bytes) | (data & bytes)) & mask;
      write_strobed(harness, address, data, lanes);
      expect_word(harness, address, ~0u, want, format("after a write with strobes 0x%x", lanes));
      shadow[address] = want;
    }
  }
  drain(harness, "byte lane writes");
  session.forget_staging();

  // A refused push changes ERR_STATUS.PUSH and IRQ_STATUS.ERROR alone
  hy_ref::Frame bad = default_frame(64, 64, 1);
  bad.desc.heap_size = 128;
  session.add(bad);
  session.stage(static_cast<int>(session.frames.size()) - 1, false);
  drain(harness, "staging");
  Snapshot staged = read_all(harness);
  write_strobed(harness, reg::FRAME_PUSH, 1, 0);
  write_strobed(harness, reg::FRAME_PUSH, 1, 0xE);
  write_strobed(harness, reg::FRAME_PUSH, ~1u, 0xF);
  drain(harness, "writes that push nothing");
  expect_snapshot(staged, read_all(harness), "after writes that push nothing");
  write_strobed(harness, reg::FRAME_PUSH, 1, 1, true);
  drain(harness, "refused push");
  staged[reg::ERR_STATUS] = ERR_PUSH;
  staged[reg::IRQ_STATUS] = 2;
  expect_snapshot(staged, read_all(harness), "after a refused push");
  session.frames.pop_back();
  session.forget_staging();

  // Pushes on byte 0 alone fill the queue, with more pushes and the wait
  // states checked while the frames are queued and while they run
  std::vector<int> indices;
  for (int slot = 1; slot <= 4; slot++) {
    indices.push_back(queue_frame(session, slot));
    write_strobed(harness, reg::FRAME_PUSH, static_cast<uint32_t>(random.next()) | 1, 1);
    uint32_t level = queue_level(harness);
    if (level != static_cast<uint32_t>(slot)) {
      Log::error("register", format("QUEUE_LEVEL %u after %d pushes on byte 0", level, slot));
    }
  }
  write_strobed(harness, reg::FRAME_PUSH, 1, 0xF, true);
  write_strobed(harness, reg::FRAME_PUSH, 1, 0);
  write_strobed(harness, reg::FRAME_PUSH, 1, 0xE);
  if (queue_level(harness) != 4) Log::error("register", "QUEUE_LEVEL not 4 after the refused pushes");
  for (int index : indices) session.send(index);
  bool good = session.wait_frames(5, 400000);
  for (int index : indices) good = good && session.check(index);
  check.report(ALL_KINDS);
  return good && Log::errors() == 0;
}

// ============================================================================
// Register bits and staging
// ============================================================================

// Bits that the map does not name read 0
void expect_unnamed_zero(Harness& harness, const char* when) {
  const uint32_t named[][2] = {
      {reg::CTRL, 0x2u},       {reg::STATUS, 0xFFu}, {reg::IRQ_STATUS, 0x3u},
      {reg::IRQ_ENABLE, 0x3u}, {reg::ERR_STATUS, ERR_ALL}, {reg::FRAME_PUSH, 0u},
  };
  for (const auto& item : named) expect_word(harness, item[0], ~item[1], 0, format("unnamed bits %s", when));
  for (const Field& field : RW_FIELDS) {
    expect_word(harness, field.address, ~field.mask, 0, format("unnamed bits %s", when));
  }
  drain(harness, "reads of unnamed bits");
}

// Every staging register must read the value last written through the
// session, less the bits that the map does not name
void expect_staged(Harness& harness, const Session& session, const char* when) {
  int checked = 0;
  for (uint32_t address : mapped_words()) {
    uint32_t mask = named_mask(address), value = 0;
    if (address == reg::CTRL || address == reg::IRQ_ENABLE || !session.staged(address, value)) continue;
    expect_word(harness, address, ~0u, value & mask, format("staged value %s", when));
    checked++;
  }
  drain(harness, "reads of the staging registers");
  printf("  %d staging words read %s\n", checked, when);
  if (checked != 18 + static_cast<int>(STATE_WORDS)) Log::error("stimulus", "staging registers not all written");
}

// ID and VERSION of the build, unnamed bits read 0 and ignore writes, and
// the staging registers read their staged values after pushes and while
// the pushed frames are queued and run
bool rule_register_bits(TestContext& test) {
  Harness&    harness = test.harness;
  Session&    session = test.session;
  Random&     random  = harness.random;
  AccessCheck check(harness);

  expect_word(harness, reg::ID, ~0u, 0x48595442u, "ID");
  expect_word(harness, reg::VERSION, ~0u, build().small ? 0x10010100u : 0x20000100u, "VERSION");
  expect_unnamed_zero(harness, "out of reset");

  // Every bit written 1, then 0
  for (uint32_t pattern : {~0u, 0u}) {
    for (const Field& field : RW_FIELDS) {
      uint32_t data = field.address == reg::CTRL ? pattern & ~1u : pattern;
      harness.apb.write(field.address, data);
      expect_word(harness, field.address, ~0u, data & named_mask(field.address), "after a write of every bit");
    }
    for (uint32_t address : {reg::IRQ_STATUS, reg::ERR_STATUS, reg::FRAME_PUSH}) {
      harness.apb.write(address, pattern & ~0x3Fu);
    }
  }
  expect_unnamed_zero(harness, "after writes of every bit");
  if (queue_level(harness)) Log::error("register", "a write of unnamed FRAME_PUSH bits pushed a frame");

  // Frame 0 pushed and streamed, frame 1 staged while frame 0 waits and
  // pushed while it renders, then other values staged
  std::vector<int> indices;
  for (int slot = 0; slot < 2; slot++) {
    indices.push_back(session.add(small_random_frame(random, 64 + 16 * slot, 48, 40, slot)));
    session.prepare_memory(indices.back());
  }
  session.stage(indices[0]);
  drain(harness, "staging and push");
  expect_staged(harness, session, "after push 0");
  session.stage(indices[1], false);
  drain(harness, "staging");
  session.send(indices[0]);
  uint32_t status = 1;
  while ((status >> 1 & 7) != 4 && (status & 1)) status = read_word(harness, reg::STATUS);
  harness.apb.write(reg::FRAME_PUSH, 1, false, 80);
  uint32_t phase = read_word(harness, reg::STATUS) >> 1 & 7;
  printf("  push 1 completed in PHASE %u of frame 0\n", phase);
  if (phase != 4) Log::error("stimulus", "frame 0 was not rendering at push 1");
  expect_staged(harness, session, "after push 1");
  expect_unnamed_zero(harness, "with frames queued");
  for (uint32_t address : mapped_words()) {
    if ((address >= reg::RT_SIZE && address <= reg::CLEAR_DS) || address >= reg::STATE) {
      session.write_register(address, static_cast<uint32_t>(random.next()));
    }
  }
  expect_staged(harness, session, "restaged with frames queued");

  session.send(indices[1]);
  bool good = session.wait_frames(2, 400000);
  for (int index : indices) good = good && session.check(index);
  expect_staged(harness, session, "after both frames");
  expect_unnamed_zero(harness, "after both frames");
  check.report(1u << KIND_PUSH | 1u << KIND_STATE_READ | 1u << KIND_STATE_WRITE | 1u << KIND_OTHER);
  return good && Log::errors() == 0;
}

// ============================================================================
// Phases
// ============================================================================

struct PhaseSample {
  uint64_t now;
  uint32_t status;
  uint32_t pushes;
  int      outstanding;
};

struct PhaseStep {
  uint32_t phase;
  int      frame;
  int      pass;
  bool     may_miss;
};

// Reads STATUS back to back until one read satisfies the stop condition
bool sample_status(Harness& harness, std::vector<PhaseSample>& samples, uint32_t pushes,
                   const std::function<bool(uint32_t)>& stop, uint64_t limit, const char* what) {
  bool waiting = false, stopped = false;
  return harness.run(
      [&]() {
        if (stopped) return true;
        if (!waiting && harness.apb.idle()) {
          waiting = true;
          harness.apb.read(reg::STATUS, [&](uint32_t value, bool) {
            int outstanding = harness.memory.reads_outstanding() + harness.memory.writes_outstanding();
            samples.push_back({harness.now(), value, pushes, outstanding});
            stopped = stop(value);
            waiting = false;
          });
        }
        return false;
      },
      limit, what);
}

// The phase sequence of the specification for frames with the given
// partial renders. Binning, rendering and the idle clock between queued
// frames can fall between two reads; load, heap reset and flush cannot.
std::vector<PhaseStep> phase_steps(const std::vector<uint64_t>& partials, const std::vector<bool>& queued) {
  std::vector<PhaseStep> steps = {{0, -1, 0, true}};
  for (int frame = 0; frame < static_cast<int>(partials.size()); frame++) {
    steps.push_back({1, frame, 0, false});
    for (int pass = 0; pass <= static_cast<int>(partials[frame]); pass++) {
      steps.push_back({5, frame, pass, false});
      steps.push_back({2, frame, pass, true});
      steps.push_back({3, frame, pass, false});
      steps.push_back({4, frame, pass, true});
    }
    steps.push_back({0, frame, 0, queued[frame]});
  }
  return steps;
}

struct PhaseRun {
  size_t first;
  size_t last;
  size_t step;
};

// Runs of equal PHASE, each matched to its step; false when the order
// differs from the specification
bool match_phases(const std::vector<PhaseSample>& samples, const std::vector<PhaseStep>& steps,
                  std::vector<PhaseRun>& runs) {
  size_t step = 0;
  for (size_t index = 0; index < samples.size(); index++) {
    uint32_t phase = samples[index].status >> 1 & 7;
    if (!runs.empty() && phase == steps[runs.back().step].phase) {
      runs.back().last = index;
      continue;
    }
    size_t next = runs.empty() ? 0 : step + 1;
    while (next < steps.size() && steps[next].phase != phase && steps[next].may_miss) next++;
    if (next == steps.size() || steps[next].phase != phase) {
      Log::error("status", format("PHASE %u at clock %llu after step %zu of %zu (PHASE %u)", phase,
                                  static_cast<unsigned long long>(samples[index].now), step + 1, steps.size(),
                                  steps[step].phase));
      return false;
    }
    step = next;
    runs.push_back({index, index, step});
  }
  if (step + 1 != steps.size()) {
    Log::error("status", format("the PHASE sequence ended at step %zu of %zu", step + 1, steps.size()));
    return false;
  }
  return true;
}

// Field rules of every sample against its matched step
void check_phase_samples(const std::vector<PhaseSample>& samples, const std::vector<PhaseStep>& steps,
                         const std::vector<PhaseRun>& runs, const std::vector<uint64_t>& partials) {
  int      wrong = 0;
  uint64_t shortest = ~0ull;
  auto     fail = [&](const PhaseSample& sample, const std::string& text) {
    if (++wrong <= 12) {
      Log::error("status", format("STATUS 0x%02x at clock %llu: %s", sample.status,
                                  static_cast<unsigned long long>(sample.now), text.c_str()));
    }
  };
  for (size_t run = 0; run < runs.size(); run++) {
    const PhaseStep& step = steps[runs[run].step];

    // Load, heap reset and flush last at least 64 clocks, and the idle
    // clock between queued frames is seen by one read at most
    bool inside = run > 0 && run + 1 < runs.size();
    if (inside && (step.phase == 1 || step.phase == 3 || step.phase == 5)) {
      uint64_t longest = samples[runs[run + 1].first].now - samples[runs[run - 1].last].now - 1;
      shortest         = std::min(shortest, longest);
      if (longest < 64) fail(samples[runs[run].first], format("PHASE %u lasted %llu clocks at most", step.phase,
                                                              static_cast<unsigned long long>(longest)));
    }
    if (step.phase == 0 && step.may_miss && step.frame >= 0 && runs[run].last > runs[run].first) {
      fail(samples[runs[run].last], "PHASE 0 seen by two reads between queued frames");
    }

    for (size_t index = runs[run].first; index <= runs[run].last; index++) {
      const PhaseSample& sample  = samples[index];
      uint32_t           busy    = sample.status & 1;
      uint32_t           level   = sample.status >> 4 & 7;
      uint32_t           partial = sample.status >> 7 & 1;
      if (busy != (level != 0)) fail(sample, "BUSY differs from QUEUE_LEVEL not 0");
      if (!busy && sample.outstanding) fail(sample, "not BUSY with AXI transactions outstanding");

      // Frames before the active one are done, and the one that has just
      // ended may still wait for write responses in PHASE 0
      uint32_t done = step.frame < 0 ? 0 : static_cast<uint32_t>(step.frame);
      bool     left = step.phase == 0 && step.frame >= 0;
      if (level != sample.pushes - done && !(left && level == sample.pushes - done - 1)) {
        fail(sample, format("QUEUE_LEVEL %u with %u pushes and %u frames done", level, sample.pushes, done));
      }

      bool had_partial = step.frame >= 0 && partials[step.frame] > 0;
      bool want        = step.phase == 0 ? had_partial
                                         : step.pass > 0 || (step.phase == 4 && had_partial);
      if (step.phase == 1) want = false;
      if (partial != want) fail(sample, format("PARTIAL %u in pass %d of frame %d", partial, step.pass, step.frame));
    }
  }
  printf("  %zu STATUS reads in %zu runs, shortest bound on load, heap reset and flush %llu clocks\n", samples.size(),
         runs.size(), static_cast<unsigned long long>(shortest));
}

// Frames with known partial renders, one of them rendered in one pass,
// read back to back through every phase
bool rule_status_phases(TestContext& test) {
  Harness&    harness = test.harness;
  Session&    session = test.session;
  Random&     random  = harness.random;
  const int   T       = build().tile_px;
  AccessCheck check(harness);

  const uint32_t heaps[] = {320, 0, 192, 0};
  std::vector<int>      indices;
  std::vector<uint64_t> partials;
  for (int slot = 0; slot < 4; slot++) {
    hy_ref::Frame frame = default_frame(3 * T, 2 * T, slot);
    if (heaps[slot]) {
      frame.desc.store_ds  = true;
      frame.desc.heap_size = heaps[slot];
      for (auto& state : frame.states) state = random_state(random, true);
      add_single_tile(random, frame, 16);
    } else {
      frame = small_random_frame(random, 48, 40, 24, slot);
    }
    int              index    = session.add(frame);
    const FrameCase& entry    = session.frames[index];
    bool             planned  = heaps[slot] ? entry.expected.passes_known && entry.expected.partial_renders > 0
                                            : entry.single_pass;
    if (!planned) {
      Log::error("stimulus", format("frame %d: partial renders not known or not as planned", slot));
      return false;
    }
    partials.push_back(heaps[slot] ? entry.expected.partial_renders : 0);
    indices.push_back(index);
    session.prepare_memory(index);
  }
  printf("  partial renders by the heap rule: %llu, %llu, %llu, %llu\n", static_cast<unsigned long long>(partials[0]),
         static_cast<unsigned long long>(partials[1]), static_cast<unsigned long long>(partials[2]),
         static_cast<unsigned long long>(partials[3]));

  // Frame 0 loads and waits in binning while frames 1 and 2 are pushed
  std::vector<PhaseSample> samples;
  uint32_t                 pushes = 0;
  auto                     push   = [&](int slot) {
    session.stage(indices[slot]);
    drain(harness, "staging and push");
    pushes++;
    sample_status(harness, samples, pushes, [](uint32_t) { return true; }, 1000, "STATUS read");
    uint32_t level = samples.back().status >> 4 & 7;
    if (level != pushes - static_cast<uint32_t>(slot == 3 ? 3 : 0)) {
      Log::error("status", format("QUEUE_LEVEL %u right after push %d", level, slot));
    }
  };
  sample_status(harness, samples, 0, [](uint32_t) { return true; }, 1000, "STATUS read");
  push(0);
  bool good = sample_status(harness, samples, pushes, [](uint32_t value) { return (value >> 1 & 7) == 2; }, 20000,
                            "binning of frame 0");
  push(1);
  push(2);
  for (int slot = 0; slot < 3; slot++) session.send(indices[slot]);
  uint64_t limit = 0;
  for (int index : indices) limit += cycle_budget(session.frames[index]);
  good = good && sample_status(harness, samples, pushes, [](uint32_t value) { return (value & 0x7F) == 0; }, limit,
                               "frames 0 to 2 done");
  if (!good) return false;
  wait_clocks(harness, 50);
  expect_register(harness, reg::FRAMES_DONE, ~0u, 3, "FRAMES_DONE after three frames");
  sample_status(harness, samples, pushes, [](uint32_t) { return true; }, 1000, "STATUS read");

  // Frame 3, one pass, from idle
  push(3);
  session.send(indices[3]);
  good = sample_status(harness, samples, pushes, [](uint32_t value) { return (value & 0x7F) == 0; }, limit,
                       "frame 3 done");
  if (!good) return false;
  wait_clocks(harness, 50);
  sample_status(harness, samples, pushes, [](uint32_t) { return true; }, 1000, "STATUS read");

  std::string order;
  for (size_t index = 0; index < samples.size(); index++) {
    uint32_t phase = samples[index].status >> 1 & 7;
    if (!index || phase != (samples[index - 1].status >> 1 & 7)) order += format(" %u", phase);
  }
  printf("  PHASE as read:%s\n", order.c_str());
  std::vector<PhaseStep> steps = phase_steps(partials, {true, true, false, false});
  std::vector<PhaseRun>  runs;
  if (match_phases(samples, steps, runs)) check_phase_samples(samples, steps, runs, partials);
  for (int index : indices) good &= session.check(index);
  check.report(1u << KIND_PUSH | 1u << KIND_STATE_WRITE | 1u << KIND_OTHER);
  return good && Log::errors() == 0;
}

// ============================================================================
// Frame done and error events
// ============================================================================

struct DoneRead {
  uint32_t address;
  uint32_t value;
  uint64_t now;
};

// Reads FRAMES_DONE, STATUS and IRQ_STATUS in turn, with random gaps, until
// FRAMES_DONE reaches the count and each has been read after that
bool read_done_registers(Harness& harness, std::vector<DoneRead>& reads, uint32_t count, uint64_t limit) {
  static const uint32_t ORDER[] = {reg::FRAMES_DONE, reg::STATUS, reg::IRQ_STATUS};
  bool waiting = false;
  int  turn = 0, after = -1;
  harness.apb.gap = 0.4;
  bool good = harness.run(
      [&]() {
        if (after >= 3) return true;
        if (!waiting && harness.apb.idle()) {
          waiting          = true;
          uint32_t address = ORDER[turn++ % 3];
          harness.apb.read(address, [&, address](uint32_t value, bool) {
            reads.push_back({address, value, harness.now()});
            if (after >= 0) after++;
            if (address == reg::FRAMES_DONE && value >= count && after < 0) after = 0;
            waiting = false;
          });
        }
        return false;
      },
      limit, format("frame %u done", count));
  harness.apb.gap = 0.0;
  return good;
}

// FRAME_DONE, FRAMES_DONE and QUEUE_LEVEL change in one clock, so in the
// order of the reads no register may show the frame done before another
// shows it not done
void check_done_together(const std::vector<DoneRead>& reads, uint32_t frame, uint32_t pushes) {
  int      seen_done = -1;
  uint64_t last_before = 0, first_after = 0;
  for (const DoneRead& read : reads) {
    int done = -1;
    if (read.address == reg::FRAMES_DONE) {
      done = read.value == frame + 1 ? 1 : read.value == frame ? 0 : -1;
    } else if (read.address == reg::STATUS) {
      uint32_t level = read.value >> 4 & 7;
      done           = level == pushes - frame - 1 ? 1 : level == pushes - frame ? 0 : -1;
    } else {
      done = static_cast<int>(read.value & 1);
    }
    if (done < 0) {
      Log::error("irq", format("frame %u: 0x%03x reads 0x%08x", frame, read.address, read.value));
    } else if (done == 0 && seen_done == 1) {
      Log::error("irq", format("frame %u: 0x%03x reads 0x%08x at clock %llu, after another register showed the "
                               "frame done", frame, read.address, read.value,
                               static_cast<unsigned long long>(read.now)));
    }
    if (done == 0 && seen_done != 1) last_before = read.now;
    if (done == 1 && seen_done != 1) first_after = read.now;
    if (done >= 0) seen_done = std::max(seen_done, done);
  }
  printf("  frame %u done between reads at clocks %llu and %llu\n", frame, static_cast<unsigned long long>(last_before),
         static_cast<unsigned long long>(first_after));
}

// FRAME_DONE, FRAMES_DONE and QUEUE_LEVEL of four queued frames, ERROR for
// every error event, the two W1C registers cleared separately, and
// IRQ_ENABLE masking only the interrupt
bool rule_irq_events(TestContext& test) {
  Harness&    harness = test.harness;
  Session&    session = test.session;
  Random&     random  = harness.random;
  AccessCheck check(harness);
  bool        irq_seen = false;
  harness.on_cycle     = [&](uint64_t) { irq_seen |= harness.irq; };

  // Four frames wait for their packets, then finish one at a time
  std::vector<int> indices;
  for (int slot = 0; slot < 4; slot++) {
    indices.push_back(session.add(small_random_frame(random, 48, 40, 20, slot)));
    session.prepare_memory(indices.back());
    session.stage(indices.back());
    drain(harness, "staging and push");
    if (queue_level(harness) != static_cast<uint32_t>(slot + 1)) {
      Log::error("status", format("QUEUE_LEVEL not %d after push %d", slot + 1, slot));
    }
  }
  bool good = true;
  for (uint32_t frame = 0; good && frame < 4; frame++) {
    harness.apb.write(reg::IRQ_STATUS, 1);
    expect_register(harness, reg::IRQ_STATUS, 0x1, 0, "FRAME_DONE before the frame's packet");
    session.send(indices[frame]);
    std::vector<DoneRead> reads;
    good = read_done_registers(harness, reads, frame + 1, cycle_budget(session.frames[indices[frame]]));
    check_done_together(reads, frame, 4);
  }
  harness.on_cycle = nullptr;
  if (!good) return false;
  for (int index : indices) good &= session.check(index);
  if (irq_seen) Log::error("irq", "interrupt with IRQ_ENABLE 0");
  expect_register(harness, reg::IRQ_STATUS, ~0u, 1, "IRQ_STATUS after the frames with IRQ_ENABLE 0");

  // Refused pushes, the second with ERR_STATUS.PUSH still set
  harness.apb.write(reg::IRQ_ENABLE, 2);
  harness.apb.write(reg::IRQ_STATUS, 3);
  refused_push(session, harness);
  expect_register(harness, reg::IRQ_STATUS, ~0u, 2, "IRQ_STATUS after a refused push");
  expect_irq(harness, true, "with ERROR set and enabled");
  harness.apb.write(reg::IRQ_STATUS, 2);
  expect_register(harness, reg::ERR_STATUS, ~0u, ERR_PUSH, "ERR_STATUS after IRQ_STATUS.ERROR was cleared");
  expect_irq(harness, false, "after IRQ_STATUS.ERROR was cleared");
  refused_push(session, harness);
  expect_register(harness, reg::IRQ_STATUS, ~0u, 2, "IRQ_STATUS after a refused push with ERR_STATUS.PUSH set");
  expect_irq(harness, true, "after a second refused push");
  harness.apb.write(reg::ERR_STATUS, ERR_PUSH);
  expect_register(harness, reg::IRQ_STATUS, ~0u, 2, "IRQ_STATUS after ERR_STATUS was cleared");
  expect_register(harness, reg::ERR_STATUS, ~0u, 0, "ERR_STATUS after W1C");

  // ERROR set with its enable clear
  harness.apb.write(reg::IRQ_ENABLE, 1);
  harness.apb.write(reg::IRQ_STATUS, 2);
  expect_irq(harness, false, "with IRQ_ENABLE 1 and no bit set");
  refused_push(session, harness);
  expect_register(harness, reg::IRQ_STATUS, ~0u, 2, "IRQ_STATUS after a refused push with ERROR masked");
  expect_irq(harness, false, "with ERROR set and masked");
  harness.apb.write(reg::IRQ_STATUS, 2);

  // Malformed triangles in two frames, the second with ERR_STATUS.MALFORMED
  // still set
  harness.apb.write(reg::IRQ_ENABLE, 0);
  harness.apb.write(reg::ERR_STATUS, ERR_ALL);
  for (int slot = 0; good && slot < 2; slot++) {
    good = run_frames(test, {malformed_frame(random, slot)});
    expect_register(harness, reg::ERR_STATUS, ~0u, ERR_MALFORMED, format("ERR_STATUS after malformed frame %d", slot));
    expect_register(harness, reg::IRQ_STATUS, ~0u, 3, format("IRQ_STATUS after malformed frame %d", slot));
    harness.apb.write(reg::IRQ_STATUS, 3);
  }
  check.report(1u << KIND_PUSH | 1u << KIND_STATE_WRITE | 1u << KIND_ERROR | 1u << KIND_OTHER);
  return good && Log::errors() == 0;
}

// ============================================================================
// Counter freeze and clear
// ============================================================================

std::vector<uint64_t> counter_values(Session& session) {
  std::vector<uint64_t> values;
  session.read_counters(values);
  return values;
}

void expect_counters(const std::vector<uint64_t>& want, const std::vector<uint64_t>& seen, const char* what) {
  for (int counter = 0; counter < reg::COUNTER_COUNT; counter++) {
    if (seen[counter] == want[counter]) continue;
    Log::error("counter", format("counter 0x%03x reads %llu %s, expected %llu", reg::COUNTERS + 8 * counter,
                                 static_cast<unsigned long long>(seen[counter]), what,
                                 static_cast<unsigned long long>(want[counter])));
  }
}

uint64_t beats(const AxiStats& axi, bool write) { return write ? axi.write_beats : axi.read_beats; }

// Capture register 0 after reset, clear and freeze by the CTRL write with
// PSTRB[0], events of frozen time never counted, FRAMES_DONE unaffected, and
// counts final once IRQ_STATUS or STATUS shows the frame done
bool rule_counter_freeze(TestContext& test) {
  Harness&        harness = test.harness;
  Session&        session = test.session;
  Random&         random  = harness.random;
  const AxiStats& axi     = harness.memory.stats();
  AccessCheck     check(harness);
  std::vector<hy_ref::Frame> frames;
  for (int slot = 0; slot < 5; slot++) {
    hy_ref::Frame frame = default_frame(80, 64, slot);
    for (auto& state : frame.states) state = counter_state(random, true);
    for (int index = 0; index < 80; index++) {
      frame.beats.push_back(random_triangle(random, frame.desc, 1, 500, random.below(64)));
    }
    close_packet(frame);
    frames.push_back(frame);
  }

  // HI words before any LO read
  for (int counter = 0; counter < reg::COUNTER_COUNT; counter++) {
    expect_word(harness, reg::COUNTERS + 8 * counter + 4, ~0u, 0, "HI word before any LO read");
  }
  drain(harness, "HI reads");

  bool good = run_frames(test, {frames[0]}, 0.0, true);
  std::vector<uint64_t> counted = counter_values(session);
  write_strobed(harness, reg::CTRL, 3, 0xE);
  expect_register(harness, reg::CTRL, ~0u, 0, "CTRL after a write without PSTRB[0]");
  expect_counters(counted, counter_values(session), "after a CTRL write without PSTRB[0]");

  // Clear and freeze in one write, then a whole frame frozen
  harness.apb.write(reg::CTRL, 3);
  expect_register(harness, reg::CTRL, ~0u, 2, "CTRL after a write of 3");
  expect_counters_zero(harness, "after a write of 3 to CTRL");
  int index = session.add(frames[1]);
  session.prepare_memory(index);
  session.stage(index);
  session.send(index);
  good = good && session.wait_frames(2, cycle_budget(session.frames[index]));
  good = good && session.check(index);
  expect_counters_zero(harness, "after a frozen frame");
  expect_register(harness, reg::FRAMES_DONE, ~0u, 2, "FRAMES_DONE after a frozen frame");
  harness.apb.write(reg::CTRL, 0);
  wait_clocks(harness, 300);
  expect_counters_zero(harness, "after the freeze ended");

  // A write of 1 clears and unfreezes, then a freeze in mid-frame
  harness.apb.write(reg::CTRL, 2);
  harness.apb.write(reg::CTRL, 1);
  expect_register(harness, reg::CTRL, ~0u, 0, "CTRL after a write of 1 to a frozen CTRL");
  drain(harness, "counter clear");
  uint64_t start[2] = {beats(axi, false), beats(axi, true)};
  index = session.add(frames[2]);
  session.prepare_memory(index);
  session.stage(index);
  session.send(index);
  good = good && harness.run([&]() { return axi.read_beats > start[0] + 16 && axi.write_beats > start[1] + 40; },
                             100000, "beats of frame 2");
  uint64_t issued[2] = {beats(axi, false), beats(axi, true)};
  harness.apb.write(reg::CTRL, 2);
  drain(harness, "counter freeze");
  uint64_t frozen[2] = {beats(axi, false), beats(axi, true)};
  std::vector<uint64_t> held = counter_values(session);
  good = good && session.wait_frames(3, cycle_budget(session.frames[index]));
  expect_counters(held, counter_values(session), "after the rest of the frame frozen");
  uint64_t end[2] = {beats(axi, false), beats(axi, true)};
  harness.apb.write(reg::CTRL, 0);
  wait_clocks(harness, 300);
  expect_counters(held, counter_values(session), "after the freeze ended");

  // Bus beats are counted up to the point of the freeze write, and a few
  // clocks of reporting delay may fall before it
  for (int write = 0; write < 2; write++) {
    const int kind  = write ? reg::CNT_AXI_WRITES : reg::CNT_AXI_READS;
    uint64_t  value = held[kind];
    printf("  AXI %s beats: %llu counted, %llu before the freeze write, %llu by its end, %llu in the frame\n",
           write ? "write" : "read", static_cast<unsigned long long>(value),
           static_cast<unsigned long long>(issued[write] - start[write]),
           static_cast<unsigned long long>(frozen[write] - start[write]),
           static_cast<unsigned long long>(end[write] - start[write]));
    if (value > frozen[write] - start[write] || value + 16 < issued[write] - start[write]) {
      Log::error("counter", format("AXI %s beats counted outside the bounds of the freeze", write ? "write" : "read"));
    }
    if (end[write] <= frozen[write] + 16) Log::error("stimulus", "too few beats after the freeze");
  }
  expect_register(harness, reg::FRAMES_DONE, ~0u, 3, "FRAMES_DONE after a freeze in mid-frame");

  // Counts final once IRQ_STATUS, then STATUS, shows the frame done
  for (int slot = 3; good && slot < 5; slot++) {
    harness.apb.write(reg::CTRL, 1);
    harness.apb.write(reg::IRQ_STATUS, 3);
    drain(harness, "counter clear");
    rebase_counters(harness, session);
    index = session.add(frames[slot]);
    session.prepare_memory(index);
    session.stage(index);
    session.send(index);
    uint32_t address = slot == 3 ? reg::IRQ_STATUS : reg::STATUS;
    uint32_t value   = slot == 3 ? 0 : 1;
    good = harness.run(
        [&]() {
          if (!harness.apb.idle()) return false;
          if ((value & 1) == (slot == 3 ? 1u : 0u)) return true;
          harness.apb.read(address, [&value](uint32_t data, bool) { value = data; });
          return false;
        },
        cycle_budget(session.frames[index]), format("frame %d done", slot));
    good = good && session.check_counters({index});
    harness.stream.on_accept = nullptr;
    good = good && session.check(index);
  }
  expect_register(harness, reg::FRAMES_DONE, ~0u, 5, "FRAMES_DONE after five frames and clears");
  check.report(1u << KIND_PUSH | 1u << KIND_STATE_WRITE | 1u << KIND_OTHER);
  return good && Log::errors() == 0;
}

// ============================================================================
// AXI outstanding budget
// ============================================================================

constexpr int AXI_READS  = 64;
constexpr int AXI_WRITES = 32;

void print_outstanding(const AxiStats& stats) {
  printf("  at most %d reads (ID 0 %d, ID 1 %d, ID 2 %d) and %d writes (ID 0 %d, ID 2 %d) outstanding\n",
         stats.max_reads_out, stats.max_reads_by_id[0], stats.max_reads_by_id[1], stats.max_reads_by_id[2],
         stats.max_writes_out, stats.max_writes_by_id[0], stats.max_writes_by_id[2]);
  printf("  %llu read bursts (ID 0 %llu, ID 1 %llu, ID 2 %llu), %llu write bursts (ID 0 %llu, ID 2 %llu)\n",
         static_cast<unsigned long long>(stats.reads), static_cast<unsigned long long>(stats.reads_by_id[0]),
         static_cast<unsigned long long>(stats.reads_by_id[1]), static_cast<unsigned long long>(stats.reads_by_id[2]),
         static_cast<unsigned long long>(stats.writes), static_cast<unsigned long long>(stats.writes_by_id[0]),
         static_cast<unsigned long long>(stats.writes_by_id[2]));
}

// An empty packet on a target eight tiles wide and 32 rows high leaves every
// tile clear-only, so the writeback alone sends 256 row bursts. The stride
// packs the rows so that none crosses 4 KiB and splits.
bool rule_axi_write_budget(TestContext& test) {
  Harness&      harness   = test.harness;
  const int     T         = build().tile_px;
  hy_ref::Frame frame     = default_frame(8 * T, 32);
  frame.desc.color_stride = 4 * frame.desc.width;
  close_packet(frame);

  AxiConfig& axi        = harness.memory.config();
  axi.aw_ready          = 1.0;
  axi.w_ready           = 1.0;
  axi.write_latency_min = 3000;
  axi.write_latency_max = 3000;
  bool good = run_frames(test, {frame});

  const AxiStats& stats = harness.memory.stats();
  print_outstanding(stats);
  if (stats.writes_by_id[2] != 256) {
    Log::error("axi", format("%llu writeback bursts, expected 256 tile rows",
                             static_cast<unsigned long long>(stats.writes_by_id[2])));
  }
  if (stats.max_writes_out != AXI_WRITES) {
    Log::error("axi", format("at most %d writes outstanding, expected %d", stats.max_writes_out, AXI_WRITES));
  }
  return good && Log::errors() == 0;
}

// Triangles inside single tiles of a 3x2-tile target. The first beats reach
// every tile, and the rest only tiles 0 to 3, so after the heap runs out the
// passes reload tiles 0 to 3 while the scheduler reads their lists and
// records, and the final pass also reloads tiles 4 and 5, which have nothing
// else to read.
hy_ref::Frame reload_frame(Random& random, int triangles, uint32_t heap) {
  const int     T     = build().tile_px;
  hy_ref::Frame frame = default_frame(3 * T, 2 * T);
  frame.desc.store_ds  = true;
  frame.desc.heap_size = heap;
  frame.states[0]      = depth_state(FUNC_LESS, true);
  frame.states[1]      = layered_state();
  for (int index = 0; index < triangles; index++) {
    uint32_t tile = index < 60 ? index % 6 : index % 4;
    double   x = (tile % 3) * T, y = (tile / 3) * T;
    frame.beats.push_back(random_inside(random, x + 1, y + 1, x + T - 1, y + T - 1, index % 2));
  }
  close_packet(frame);
  return frame;
}

// Every read returns its first beat 1,000 clocks after its address, so list,
// record and reload reads pile up in the final pass
bool rule_axi_read_budget(TestContext& test) {
  Harness&   harness   = test.harness;
  AxiConfig& axi       = harness.memory.config();
  axi.read_latency_min = 1000;
  axi.read_latency_max = 1000;
  axi.slow_read_ids    = 0xF;
  bool good = run_frames(test, {reload_frame(harness.random, 400, 8192)});

  const AxiStats& stats = harness.memory.stats();
  print_outstanding(stats);
  if (test.session.frames[0].single_pass || !stats.reads_by_id[2]) {
    Log::error("stimulus", "no tile was spilled and reloaded");
  }
  if (stats.max_reads_out != AXI_READS) {
    Log::error("axi", format("at most %d reads outstanding, expected %d", stats.max_reads_out, AXI_READS));
  }
  return good && Log::errors() == 0;
}

// Spills, reloads, list and record reads of several partial passes under
// slow reads and write responses, with read data of the two IDs interleaved
// on even seeds. A client that the arbiter starves shows as a frame that
// misses its cycle budget, so the case also requires that the scheduler and
// the writeback had reads outstanding together.
bool rule_axi_sharing(TestContext& test) {
  Harness&   harness    = test.harness;
  Random&    random     = harness.random;
  AxiConfig& axi        = harness.memory.config();
  axi.read_latency_min  = 100;
  axi.read_latency_max  = 400;
  axi.slow_read_ids     = 0xF;
  axi.write_latency_min = 100;
  axi.write_latency_max = 400;
  axi.interleave        = test.seed % 2 == 0;

  const int     T     = build().tile_px;
  hy_ref::Frame frame = default_frame(3 * T, 2 * T);
  frame.desc.store_ds  = true;
  frame.desc.heap_size = 4096;
  for (auto& state : frame.states) state = random_state(random, true);
  add_single_tile(random, frame, 320);
  hy_ref::Expected expected = hy_ref::run_frame(build().reference, frame);
  if (expected.partial_renders < 2) {
    Log::error("stimulus", "the heap rule gives fewer than two partial renders");
    return false;
  }

  uint64_t reads_shared = 0, writes_shared = 0;
  harness.on_cycle = [&](uint64_t) {
    reads_shared += harness.memory.reads_outstanding(1) > 0 && harness.memory.reads_outstanding(2) > 0;
    writes_shared += harness.memory.writes_outstanding(0) > 0 && harness.memory.writes_outstanding(2) > 0;
  };
  bool good        = run_frames(test, {frame});
  harness.on_cycle = nullptr;

  print_outstanding(harness.memory.stats());
  printf("  %llu partial renders, %llu clocks in all against a frame budget of %llu, %llu clocks with reads of "
         "the scheduler and the writeback outstanding, %llu with writes of the list manager and the writeback\n",
         static_cast<unsigned long long>(expected.partial_renders), static_cast<unsigned long long>(harness.now()),
         static_cast<unsigned long long>(cycle_budget(test.session.frames[0])),
         static_cast<unsigned long long>(reads_shared), static_cast<unsigned long long>(writes_shared));
  if (!reads_shared) Log::error("stimulus", "the scheduler and the writeback never had reads outstanding together");
  return good && Log::errors() == 0;
}

}  // namespace

// ============================================================================
// Registry
// ============================================================================

const std::vector<TestEntry>& rule_tests() {
  static const std::vector<TestEntry> list = {
      {"rule_reset_registers", rule_reset_registers, false},
      {"rule_reset_states", rule_reset_states, false},
      {"rule_reset_push", rule_reset_push, false},
      {"rule_counter_control", rule_counter_control, false},
      {"rule_status_irq", rule_status_irq, false},
      {"rule_blend_reserved", rule_blend_reserved, false},
      {"rule_cull_faces", rule_cull_faces, false},
      {"rule_shader_ignored_discard", rule_shader_ignored_discard, false},
      {"rule_request_coverage", rule_request_coverage, false},
      {"rule_axi_list_read", rule_axi_list_read, false},
      {"rule_axi_reload", rule_axi_reload, false},
      {"rule_axi_header_write", rule_axi_header_write, false},
      {"rule_pass_counters", rule_pass_counters, false},
      {"rule_spill_surfaces", rule_spill_surfaces, false},
      {"rule_apb_access", rule_apb_access, false},
      {"rule_register_bits", rule_register_bits, false},
      {"rule_status_phases", rule_status_phases, false},
      {"rule_irq_events", rule_irq_events, false},
      {"rule_counter_freeze", rule_counter_freeze, false},
      {"rule_axi_write_budget", rule_axi_write_budget, false},
      {"rule_axi_read_budget", rule_axi_read_budget, false},
      {"rule_axi_sharing", rule_axi_sharing, false},
  };
  return list;
}

}  // namespace tb
