// ============================================================================
// tb_passes.cpp : surfaces, frame sequencing and counters across passes
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <map>
#include <set>
#include <utility>
#include <vector>

#include "tb_tests.h"

namespace tb {

namespace {

// ============================================================================
// Surface writes
// ============================================================================

uint64_t tiled_bytes(const hy_ref::Desc& desc) {
  return tiles_x(desc) * tiles_y(desc) * 16ull * build().tile_px * build().tile_px;
}

struct Burst {
  uint64_t address;
  uint64_t bytes;
};

// Writeback traffic of one frame. Color bytes are counted over the rows of
// the target, by offset from COLOR_BASE.
struct FrameWrites {
  std::vector<uint8_t> color;
  uint64_t             color_beyond = 0;
  uint64_t             ds           = 0;
  uint64_t             spill        = 0;
  std::vector<Burst>   bursts;
};

// Strobed bytes and write bursts of the writeback client while in scope.
// Frames take the surface layout of default_frame, so the color surface of
// a frame lies below its depth-stencil surface.
class SurfaceLog {
 public:
  SurfaceLog(Harness& harness, const Session& session)
      : harness_(harness), session_(session), inner_(harness.memory.write_check) {
    harness.memory.write_check = [this](uint32_t id, uint64_t address) {
      inner_(id, address);
      if (id == 2) strobed(address);
    };
    harness.memory.response_hook = [this](bool write, uint32_t id, uint64_t address, uint32_t len) -> uint32_t {
      if (write && id == 2) burst(address, len);
      if (!write) read(id, address, static_cast<uint64_t>(len + 1) * build().bus_bytes);
      return 0u;
    };
  }

  ~SurfaceLog() {
    harness_.memory.write_check   = inner_;
    harness_.memory.response_hook = nullptr;
  }

  const FrameWrites& frame(int index) {
    writes_.resize(std::max(writes_.size(), static_cast<size_t>(index) + 1));
    return writes_[index];
  }

  // Reads outside the tables or surfaces of their client
  uint64_t stray_reads = 0;

 private:
  // Frame whose surfaces hold the address, and which surface: 0 color, 1
  // depth-stencil, 2 spill
  int find(uint64_t address, int& surface) const {
    for (size_t index = 0; index < session_.frames.size(); index++) {
      const hy_ref::Desc& desc  = session_.frames[index].frame.desc;
      uint64_t            tiled = tiled_bytes(desc);
      surface                   = 1;
      if (address >= desc.ds_base && address < desc.ds_base + tiled) return static_cast<int>(index);
      surface = 2;
      if (address >= desc.spill_base && address < desc.spill_base + tiled) return static_cast<int>(index);
      surface = 0;
      if (address >= desc.color_base && address < desc.ds_base) return static_cast<int>(index);
    }
    return -1;
  }

  FrameWrites& entry(int index) {
    const hy_ref::Desc& desc = session_.frames[index].frame.desc;
    if (writes_.size() <= static_cast<size_t>(index)) writes_.resize(index + 1);
    FrameWrites& writes = writes_[index];
    if (writes.color.empty()) writes.color.assign(static_cast<size_t>(desc.height) * desc.color_stride, 0);
    return writes;
  }

  void strobed(uint64_t address) {
    int surface = 0;
    int index   = find(address, surface);
    if (index < 0) return;
    FrameWrites& writes = entry(index);
    if (surface == 1) {
      writes.ds++;
    } else if (surface == 2) {
      writes.spill++;
    } else {
      uint64_t offset = address - session_.frames[index].frame.desc.color_base;
      if (offset < writes.color.size()) {
        writes.color[offset] = static_cast<uint8_t>(std::min(writes.color[offset] + 1, 255));
      } else {
        writes.color_beyond++;
      }
    }
  }

  // Header reads on ID 0, header, chunk and record reads on ID 1, and
  // reloads on ID 2
  void read(uint32_t id, uint64_t address, uint64_t bytes) {
    auto within = [address, bytes](uint64_t base, uint64_t size) {
      return address >= base && address + bytes <= base + size;
    };
    for (const FrameCase& entry : session_.frames) {
      const hy_ref::Desc& desc    = entry.frame.desc;
      uint64_t            tiled   = tiled_bytes(desc);
      bool                headers = within(desc.tile_hdr_base, 8 * 65536) || within(desc.group_hdr_base, 8 * 4096);
      if ((id == 0 && headers) || (id == 1 && (headers || within(desc.heap_base, desc.heap_size))) ||
          (id == 2 && (within(desc.ds_base, tiled) || within(desc.spill_base, tiled)))) {
        return;
      }
    }
    if (++stray_reads <= 4) {
      Log::error("axi", format("AR id %u 0x%llx of %llu bytes outside the tables and surfaces of its client", id,
                               static_cast<unsigned long long>(address), static_cast<unsigned long long>(bytes)));
    }
  }

  void burst(uint64_t address, uint32_t len) {
    int surface = 0;
    int index   = find(address, surface);
    if (index >= 0 && surface == 0) {
      entry(index).bursts.push_back({address, static_cast<uint64_t>(len + 1) * build().bus_bytes});
    }
  }

  Harness&                 harness_;
  const Session&           session_;
  AxiMemory::ByteCheck     inner_;
  std::vector<FrameWrites> writes_;
};

// A tile has work when its own list or its group's list holds an entry
bool tile_has_work(const hy_ref::Expected& expected, uint64_t tx, uint64_t ty) {
  auto tile  = expected.tile_lists.find(static_cast<uint32_t>(256 * ty + tx));
  auto group = expected.group_lists.find(static_cast<uint32_t>(64 * (ty / 4) + tx / 4));
  return (tile != expected.tile_lists.end() && !tile->second.empty()) ||
         (group != expected.group_lists.end() && !group->second.empty());
}

// Every pixel of the target written exactly once and no byte outside it,
// every burst inside one tile row of the target, and each row of a tile
// without work as one burst of the whole tile row. With no partial render
// the spill surface is never written, and the depth-stencil surface only
// with STORE_DS.
bool check_surface_writes(const Session& session, int index, const FrameWrites& writes, bool partial) {
  const FrameCase&    entry     = session.frames[index];
  const hy_ref::Desc& desc      = entry.frame.desc;
  const uint64_t      T         = build().tile_px;
  const uint64_t      row_bytes = 4 * T;
  const uint64_t      stride    = desc.color_stride;
  int                 wrong     = 0;
  auto                fail      = [&](const std::string& text) {
    if (++wrong <= 8) Log::error("surface", format("frame %d: %s", index, text.c_str()));
  };

  // Color bytes
  uint64_t pixels = 0;
  for (uint64_t offset = 0; offset < static_cast<uint64_t>(desc.height) * stride; offset++) {
    uint64_t x     = (offset % stride) / 4;
    uint32_t count = offset < writes.color.size() ? writes.color[offset] : 0;
    uint32_t want  = x < desc.width ? 1 : 0;
    pixels += want && offset % 4 == 0;
    if (count != want) {
      fail(format("byte %llu of pixel (%llu, %llu) written %u times, expected %u",
                  static_cast<unsigned long long>(offset % 4), static_cast<unsigned long long>(x),
                  static_cast<unsigned long long>(offset / stride), count, want));
    }
  }
  if (writes.color_beyond) {
    fail(format("%llu color bytes written below the last row", static_cast<unsigned long long>(writes.color_beyond)));
  }

  // Every burst inside one tile row of the target
  for (const Burst& burst : writes.bursts) {
    uint64_t offset = burst.address - desc.color_base;
    uint64_t column = offset % stride;
    uint64_t tx     = column / row_bytes;
    if (offset / stride >= desc.height || tx >= tiles_x(desc) || column + burst.bytes > row_bytes * (tx + 1)) {
      fail(format("burst at 0x%llx of %llu bytes is not inside one tile row of the target",
                  static_cast<unsigned long long>(burst.address), static_cast<unsigned long long>(burst.bytes)));
    }
  }

  // A row of a tile without work is one burst of the whole tile row, or one
  // burst on each side of a 4 KiB boundary that the row crosses, because no
  // burst may cross one
  std::multiset<std::pair<uint64_t, uint64_t>> pieces;
  std::vector<std::pair<uint64_t, uint64_t>>   spans;
  for (uint64_t ty = 0; ty < tiles_y(desc); ty++) {
    for (uint64_t tx = 0; tx < tiles_x(desc); tx++) {
      if (tile_has_work(entry.expected, tx, ty)) continue;
      for (uint64_t y = T * ty; y < std::min<uint64_t>(T * ty + T, desc.height); y++) {
        uint64_t low = desc.color_base + y * stride + row_bytes * tx, high = low + row_bytes;
        spans.push_back({low, high});
        for (uint64_t piece = low; piece < high;) {
          uint64_t next = std::min(high, (piece / 4096 + 1) * 4096);
          pieces.insert({piece, next - piece});
          piece = next;
        }
      }
    }
  }
  std::vector<Burst> others;
  for (const Burst& burst : writes.bursts) {
    auto found = pieces.find({burst.address, burst.bytes});
    if (found != pieces.end()) {
      pieces.erase(found);
    } else {
      others.push_back(burst);
    }
  }
  for (const auto& piece : pieces) {
    fail(format("row %llu of a tile without work has no burst at 0x%llx of %llu bytes",
                static_cast<unsigned long long>((piece.first - desc.color_base) / stride),
                static_cast<unsigned long long>(piece.first), static_cast<unsigned long long>(piece.second)));
  }

  // With the tightest stride the last tile of a row reaches into the next
  // row, so a burst there may belong to either tile row
  const uint64_t last_tile = tiles_x(desc) - 1;
  auto           worked    = [&](uint64_t offset, uint64_t bytes, uint64_t y, uint64_t tx) {
    uint64_t low = y * stride + row_bytes * tx;
    return y < desc.height && offset >= low && offset + bytes <= low + row_bytes &&
           tile_has_work(entry.expected, tx, y / T);
  };
  for (const Burst& burst : others) {
    uint64_t offset = burst.address - desc.color_base;
    uint64_t y      = offset / stride;
    if (worked(offset, burst.bytes, y, (offset % stride) / row_bytes) ||
        (y && worked(offset, burst.bytes, y - 1, last_tile))) {
      continue;
    }
    for (const auto& span : spans) {
      if (burst.address >= span.second || burst.address + burst.bytes <= span.first) continue;
      fail(format("burst at 0x%llx of %llu bytes in row %llu of a tile without work",
                  static_cast<unsigned long long>(burst.address), static_cast<unsigned long long>(burst.bytes),
                  static_cast<unsigned long long>((span.first - desc.color_base) / stride)));
    }
  }

  if (!partial && writes.spill) {
    fail(format("%llu spill bytes written without a partial render", static_cast<unsigned long long>(writes.spill)));
  }
  if (!partial && !desc.store_ds && writes.ds) {
    fail(format("%llu depth-stencil bytes written with STORE_DS clear and no partial render",
                static_cast<unsigned long long>(writes.ds)));
  }
  printf("  frame %d: %llu pixels, %zu color bursts, %zu rows of tiles without work, %llu depth-stencil and "
         "%llu spill bytes\n",
         index, static_cast<unsigned long long>(pixels), writes.bursts.size(), spans.size(),
         static_cast<unsigned long long>(writes.ds),
         static_cast<unsigned long long>(writes.spill));
  return wrong == 0;
}

// Triangles inside the named tiles only, so the others have no work
void add_in_tiles(Random& random, hy_ref::Frame& frame, const std::vector<std::pair<int, int>>& tiles, int count,
                  uint32_t states) {
  const double T = build().tile_px;
  for (int index = 0; index < count; index++) {
    const auto& tile = tiles[index % tiles.size()];
    double      x0 = tile.first * T, y0 = tile.second * T;
    double      x1 = std::min<double>(x0 + T, frame.desc.width), y1 = std::min<double>(y0 + T, frame.desc.height);
    frame.beats.push_back(random_inside(random, x0 + 0.5, y0 + 0.5, x1 - 0.5, y1 - 0.5, random.below(states)));
  }
}

uint32_t tight_stride(uint32_t width) { return (4 * width + 63) / 64 * 64; }

// Writeback surfaces against the resolve rules and reads against the
// client IDs. Single-pass frames with tiles without work, a border column
// narrower than a bus beat, the tightest stride, both formats and a
// group-level triangle, then a frame with partial renders. Even seeds add
// backpressure on every port.
bool rule_surface_traffic(TestContext& test) {
  Harness&  harness = test.harness;
  Session&  session = test.session;
  Random&   random  = harness.random;
  const int T       = build().tile_px;
  if (test.seed % 2 == 0) randomize_backpressure(harness);

  hy_ref::Frame narrow = default_frame(3 * T + 5, 2 * T + 3, 0);
  narrow.desc.color_stride = tight_stride(narrow.desc.width);
  narrow.states[1]         = over_state();
  add_in_tiles(random, narrow, {{0, 0}, {2, 1}, {3, 2}}, 24, 2);

  hy_ref::Frame wide = default_frame(5 * T + 3, 3 * T + 1, 1);
  wide.desc.rgb10a2     = true;
  wide.desc.store_ds    = true;
  wide.desc.clear_color = static_cast<uint32_t>(random.next());
  wide.states[1]        = over_state();
  wide.beats.push_back(triangle(0.5, 0.5, depth(0.4), 3.5 * T, 1.5, depth(0.6), 1.0, 2.5 * T, depth(0.5), 1));
  add_in_tiles(random, wide, {{1, 0}, {5, 2}}, 16, 2);

  hy_ref::Frame strip = default_frame(T + 1, 3, 2);
  strip.desc.color_stride = tight_stride(strip.desc.width);
  strip.beats.push_back(triangle(0.2, 0.2, 9, 6.5, 0.4, 9, 0.3, 2.9, 9, 0));

  hy_ref::Frame spilled = default_frame(4 * T - 5, 2 * T - 3, 3);
  spilled.desc.heap_size    = 320;
  spilled.desc.color_stride = tight_stride(spilled.desc.width);
  spilled.states[1]         = over_state();
  spilled.states[2]         = depth_state(FUNC_LESS, true);
  add_in_tiles(random, spilled, {{0, 0}, {1, 0}, {2, 1}, {3, 0}}, 40, 3);

  for (hy_ref::Frame* frame : {&narrow, &wide, &strip, &spilled}) {
    close_packet(*frame);
    hy_ref::Expected expected = hy_ref::run_frame(build().reference, *frame);
    uint64_t         idle     = 0;
    for (uint64_t ty = 0; ty < tiles_y(frame->desc); ty++) {
      for (uint64_t tx = 0; tx < tiles_x(frame->desc); tx++) idle += !tile_has_work(expected, tx, ty);
    }
    if (!idle || idle == tiles_x(frame->desc) * tiles_y(frame->desc)) {
      Log::error("stimulus", "a frame lacks tiles with work or tiles without work");
      return false;
    }
  }

  SurfaceLog log(harness, session);
  bool       good = run_frames(test, {narrow, wide, strip});
  uint64_t   partials = read_counter(harness, reg::CNT_PARTIALS);
  if (partials) Log::error("stimulus", "a frame with the 4 MiB heap rendered a partial pass");
  good = good && run_frames(test, {spilled});
  uint64_t spills = read_counter(harness, reg::CNT_PARTIALS) - partials;
  printf("  %llu partial renders in the last frame\n", static_cast<unsigned long long>(spills));
  if (!spills) Log::error("stimulus", "the 320-byte heap frame rendered in one pass");
  if (!good || partials || !spills) return false;
  for (int index = 0; index < static_cast<int>(session.frames.size()); index++) {
    good &= check_surface_writes(session, index, log.frame(index), index == 3);
  }
  printf("  %llu reads outside the tables and surfaces of their client\n",
         static_cast<unsigned long long>(log.stray_reads));
  return good && Log::errors() == 0;
}

// ============================================================================
// Stream phases
// ============================================================================

// Frames with partial renders whose packets wait on the stream. No beat
// may be accepted before the frame's push, sooner than the load and heap
// reset after the push or after the previous frame is done, or while the
// writeback client has a transfer outstanding, which only a rendering
// phase has.
bool rule_stream_phases(TestContext& test) {
  Harness&  harness = test.harness;
  Session&  session = test.session;
  Random&   random  = harness.random;
  const int T       = build().tile_px;

  // Load and heap reset last 64 clocks or more each
  const uint64_t setup = 128;
  if (test.seed % 2 == 0) randomize_backpressure(harness);

  std::vector<int> indices;
  for (int slot = 0; slot < 3; slot++) {
    hy_ref::Frame frame = default_frame(3 * T, 2 * T, slot);
    frame.desc.store_ds  = slot != 1;
    frame.desc.heap_size = 320 + 64 * slot;
    frame.states[1]      = over_state();
    frame.states[2]      = depth_state(FUNC_LESS, true);
    for (int index = 0; index < 30; index++) {
      frame.beats.push_back(random_triangle(random, frame.desc, 30, 600, 1 + index % 2));
    }
    close_packet(frame);
    indices.push_back(session.add(frame));
    session.prepare_memory(indices.back());
  }

  // Accept and push clocks by frame, and the rise of the interrupt
  std::map<int, uint64_t> first_accept, pushed;
  uint64_t                busy_accepts = 0, rise = 0;
  bool                    irq_before   = false;
  harness.stream.on_accept = [&](const StreamBeat& beat, uint64_t now) {
    if (!first_accept.count(beat.frame)) first_accept[beat.frame] = now;
    if (harness.memory.writes_outstanding(2) || harness.memory.reads_outstanding(2)) {
      if (++busy_accepts <= 4) {
        Log::error("stream", format("frame %d beat accepted at clock %llu with writeback traffic outstanding",
                                    beat.frame, static_cast<unsigned long long>(now)));
      }
    }
  };
  harness.apb.on_complete = [&](const ApbOp& op, uint32_t, bool, int) {
    if (op.write && op.address == reg::FRAME_PUSH) pushed[static_cast<int>(pushed.size())] = harness.now();
  };
  harness.on_cycle = [&](uint64_t now) {
    if (harness.irq && !irq_before) rise = now;
    irq_before = harness.irq;
  };
  auto finish = [&]() {
    harness.stream.on_accept = nullptr;
    harness.apb.on_complete  = nullptr;
    harness.on_cycle         = nullptr;
  };

  // Packets wait with no frame pushed, then frame 0 alone runs
  harness.apb.write(reg::IRQ_ENABLE, 1);
  for (int index : indices) session.send(index);
  harness.run([&]() { return harness.apb.idle(); }, 10000, "interrupt enable");
  for (int clock = 0; clock < 300; clock++) harness.step();
  bool good = first_accept.empty();
  if (!good) Log::error("stream", "a beat was accepted with no frame pushed");
  session.stage(indices[0]);
  good &= harness.run([&]() { return rise != 0; }, cycle_budget(session.frames[indices[0]]), "frame 0 done");
  uint64_t done = rise;
  for (int clock = 0; good && clock < 400; clock++) harness.step();
  if (first_accept.count(1)) Log::error("stream", "frame 1 beat accepted before its push");

  // Frames 1 and 2 queued, so frame 2 starts when frame 1 is done
  harness.apb.write(reg::IRQ_STATUS, 1);
  harness.run([&]() { return harness.apb.idle() && !harness.irq; }, 10000, "interrupt clear");
  rise = 0;
  session.stage(indices[1]);
  session.stage(indices[2]);
  good = good && harness.run([&]() { return rise != 0; }, cycle_budget(session.frames[indices[1]]), "frame 1 done");
  uint64_t second = rise;
  good = good && session.wait_frames(3, cycle_budget(session.frames[indices[2]]));
  finish();
  if (!good) return false;

  // The interrupt can follow FRAME_DONE by a few clocks
  const uint64_t lag = 4;
  for (int frame = 0; frame < 3; frame++) {
    uint64_t start = first_accept.count(frame) ? first_accept[frame] : 0;
    printf("  frame %d: pushed at clock %llu, first beat accepted at %llu\n", frame,
           static_cast<unsigned long long>(pushed[frame]), static_cast<unsigned long long>(start));
    if (!start || start < pushed[frame] + setup) {
      Log::error("stream", format("frame %d accepted a beat %lld clocks after its push, expected %llu or more",
                                  frame, static_cast<long long>(start - pushed[frame]),
                                  static_cast<unsigned long long>(setup)));
    }
  }
  printf("  frames 0 and 1 done by clocks %llu and %llu, %llu beats accepted with writeback traffic\n",
         static_cast<unsigned long long>(done), static_cast<unsigned long long>(second),
         static_cast<unsigned long long>(busy_accepts));
  if (first_accept[2] + lag < second + setup) {
    Log::error("stream", format("frame 2 accepted a beat %lld clocks after frame 1 was done, expected %llu or "
                                "more",
                                static_cast<long long>(first_accept[2] - second),
                                static_cast<unsigned long long>(setup)));
  }
  uint64_t partials = read_counter(harness, reg::CNT_PARTIALS);
  if (partials < 3) {
    Log::error("stimulus", format("%llu partial renders in three frames", static_cast<unsigned long long>(partials)));
  }
  for (int index : indices) good &= session.check(index);
  return good && Log::errors() == 0;
}

// ============================================================================
// Reset with frames queued
// ============================================================================

// Three frames pushed with their packets waiting, and a reset while the
// first has writeback writes outstanding. The reset abandons all three: the
// status reads idle, none of their addresses is accessed again, and a fresh
// frame is the only frame done afterwards.
bool rule_reset_queue(TestContext& test) {
  Harness& harness = test.harness;
  Session& session = test.session;
  Random&  random  = harness.random;
  harness.memory.config().write_latency_min = 20;
  harness.memory.config().write_latency_max = 90;

  std::vector<int> doomed;
  for (int slot = 0; slot < 3; slot++) {
    doomed.push_back(session.add(small_random_frame(random, 96 - 16 * slot, 64, 120, slot)));
    session.prepare_memory(doomed.back());
    session.stage(doomed.back());
  }
  harness.run([&]() { return harness.apb.idle(); }, 100000, "pushes");
  uint32_t level = static_cast<uint32_t>(read_register(harness, reg::STATUS) >> 4 & 7);
  if (level != 3) Log::error("status", format("QUEUE_LEVEL %u after three pushes", level));
  for (int index : doomed) session.send(index);

  uint64_t trigger = 16 + random.below(64);
  auto     writing = [&]() {
    return harness.memory.stats().writeback_beats > trigger && harness.memory.writes_outstanding(2) > 0;
  };
  if (!harness.run(writing, cycle_budget(session.frames[doomed[0]]), "writeback of frame 0")) return false;
  printf("  reset at clock %llu with %d writeback writes outstanding and two frames queued\n",
         static_cast<unsigned long long>(harness.now()), harness.memory.writes_outstanding(2));
  harness.stream.reset();
  harness.apb.reset();
  harness.reset(5);
  session.frames_done = 0;
  session.forget_staging();

  // Every default frame slot has its own 4 GiB of addresses
  uint64_t stale = 0;
  harness.memory.response_hook = [&](bool write, uint32_t id, uint64_t address, uint32_t) -> uint32_t {
    uint64_t slot = (address >> 32) - 1;
    if (slot < doomed.size() && ++stale <= 4) {
      Log::error("reset", format("%s id %u 0x%llx of abandoned frame %llu", write ? "AW" : "AR", id,
                                 static_cast<unsigned long long>(address), static_cast<unsigned long long>(slot)));
    }
    return 0u;
  };
  uint32_t status = static_cast<uint32_t>(read_register(harness, reg::STATUS));
  uint32_t done   = static_cast<uint32_t>(read_register(harness, reg::FRAMES_DONE));
  if (status || done) Log::error("reset", format("STATUS 0x%02x and FRAMES_DONE %u after the reset", status, done));

  int index = session.add(small_random_frame(random, 80, 48, 60, 3));
  session.prepare_memory(index);
  session.stage(index);
  session.send(index);
  bool good = session.wait_frames(1, cycle_budget(session.frames[index]));
  good      = good && session.check(index);
  for (int clock = 0; good && clock < 3000; clock++) harness.step();
  status = static_cast<uint32_t>(read_register(harness, reg::STATUS));
  done   = static_cast<uint32_t>(read_register(harness, reg::FRAMES_DONE));
  harness.memory.response_hook = nullptr;
  printf("  after the fresh frame: STATUS 0x%02x, FRAMES_DONE %u, %llu accesses of abandoned frames\n", status, done,
         static_cast<unsigned long long>(stale));
  if ((status & 0x7F) || done != 1) Log::error("reset", "a frame queued before the reset ran after it");
  return good && Log::errors() == 0;
}

// ============================================================================
// Counters across passes
// ============================================================================

// Chunks one pass would need at least: half a chunk per record and one per
// fifteen entries of each list
uint64_t fewest_chunks(const hy_ref::Expected& expected) {
  std::set<uint32_t> records;
  uint64_t           chunks = 0;
  for (const auto* lists : {&expected.tile_lists, &expected.group_lists}) {
    for (const auto& list : *lists) {
      chunks += (list.second.size() + 14) / 15;
      records.insert(list.second.begin(), list.second.end());
    }
  }
  return chunks + (records.size() + 1) / 2;
}

// Every counter exact in frames with partial renders and triangles of many
// tile and group entries, but for tiles rendered and partial renders,
// which depend on where the binner's beats split a triangle and are
// bounded instead. The states keep the quad counts exact.
bool rule_pass_counts(TestContext& test) {
  Harness&       harness = test.harness;
  Random&        random  = harness.random;
  const uint32_t heaps[] = {1024, 576, 2048};
  for (auto& lane : harness.lanes) lane.config().ready = 0.6;

  std::vector<hy_ref::Frame> frames;
  for (int slot = 0; slot < 2; slot++) {
    hy_ref::Frame frame = default_frame(96 + 32 * slot, 80, slot);
    frame.desc.heap_size = heaps[(test.seed + slot) % 3];
    frame.desc.store_ds  = slot == 1;
    for (auto& state : frame.states) state = counter_state(random, true);
    double w = frame.desc.width, h = frame.desc.height;
    for (int index = 0; index < 120; index++) {
      double size = random.chance(0.3) ? 10 : 900;
      frame.beats.push_back(random_triangle(random, frame.desc, 0.3, size, random.below(64)));
      if (index % 40 == 20) {
        double x = random.real() * 8, y = random.real() * 8;
        frame.beats.push_back(triangle(x, y, random.below(1u << 24), w - x, 2 * y, random.below(1u << 24), 3 * x,
                                       h - y, random.below(1u << 24), random.below(64)));
      }
    }
    hy_ref::Beat malformed = triangle(3, 3, 0, 9, 3, 0, 3, 9, 0, 0);
    malformed.data[6]      = (malformed.data[6] & 0x00FFFFFFu) | (77u << 24);
    frame.beats.push_back(malformed);
    frame.beats.push_back(triangle(5, 5, 0, 9, 9, 0, 13, 13, 0, 0));
    close_packet(frame);

    hy_ref::Expected expected = hy_ref::run_frame(build().reference, frame);
    uint64_t         fewest   = fewest_chunks(expected);
    printf("  frame %d: heap of %u chunks, a single pass needs %llu or more, %llu tile and %llu group entries\n",
           slot, frame.desc.heap_size / 64, static_cast<unsigned long long>(fewest),
           static_cast<unsigned long long>(expected.tile_entries),
           static_cast<unsigned long long>(expected.group_entries));
    if (fewest <= frame.desc.heap_size / 64 || expected.passes_known || !expected.group_entries) {
      Log::error("stimulus", format("frame %d does not force partial renders with multi-entry triangles", slot));
      return false;
    }
    frames.push_back(frame);
  }

  bool     good     = run_frames(test, frames, 0.0, true);
  uint64_t partials = read_counter(harness, reg::CNT_PARTIALS);
  printf("  %llu partial renders\n", static_cast<unsigned long long>(partials));
  if (partials < frames.size()) Log::error("counter", "fewer partial renders than frames that cannot fit the heap");
  return good && Log::errors() == 0;
}

}  // namespace

// ============================================================================
// Registry
// ============================================================================

const std::vector<TestEntry>& pass_tests() {
  static const std::vector<TestEntry> list = {
      {"rule_surface_traffic", rule_surface_traffic, false},
      {"rule_stream_phases", rule_stream_phases, false},
      {"rule_reset_queue", rule_reset_queue, false},
      {"rule_pass_counts", rule_pass_counts, false},
  };
  return list;
}

}  // namespace tb
