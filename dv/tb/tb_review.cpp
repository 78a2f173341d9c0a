// ============================================================================
// tb_review.cpp : directed cases of the design review record
// ============================================================================

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <functional>
#include <set>

#include "tb_tests.h"

namespace tb {

namespace {

// ============================================================================
// Helpers
// ============================================================================

int tile_buffers() { return build().reference.tile_bufs; }


// Like run_frames, with a hook between memory preparation and the push
bool run_prepared(TestContext& test, const std::vector<hy_ref::Frame>& frames,
                  const std::function<void(const hy_ref::Frame&)>& prepare) {
  Session&         session = test.session;
  std::vector<int> indices;
  uint64_t         budget = 0;
  for (const auto& frame : frames) {
    int index = session.add(frame);
    session.prepare_memory(index);
    if (prepare) prepare(frame);
    indices.push_back(index);
    budget += cycle_budget(session.frames[index]);
  }
  for (int index : indices) {
    session.stage(index);
    session.send(index);
  }
  if (!session.wait_frames(static_cast<uint32_t>(session.frames.size()), budget)) return false;
  bool good = true;
  for (int index : indices) good &= session.check(index);
  return good;
}

// ============================================================================
// First review
// ============================================================================

// DR-1: group-level geometry alone, with and without a partial render, and
// mixed with tile-level triangles in submission order
bool review_dr1(TestContext& test) {
  Random&   random = test.harness.random;
  const int T      = build().tile_px;
  bool      good   = true;

  std::vector<hy_ref::Frame> frames;
  for (int slot = 0; slot < 2; slot++) {
    hy_ref::Frame frame = default_frame(4 * T, 3 * T, slot);
    double        w = frame.desc.width, h = frame.desc.height;
    frame.desc.store_ds  = true;
    frame.desc.heap_size = slot == 0 ? (4u << 20) : 192;
    frame.states[1]      = over_state();
    frame.beats.push_back(triangle(-1, -1, 0x400000, w + 1, -1, 0x400000, -1, h + 1, 0x400000, 0));
    frame.beats.push_back(triangle(w + 1, -1, 0x400000, w + 1, h + 1, 0x400000, -1, h + 1, 0x400000, 0));
    for (int layer = 0; layer < 6; layer++) {
      double x = random.real() * 4, y = random.real() * 4;
      frame.beats.push_back(triangle(x, y, 0x200000, w - x, 2 * y, 0x300000, 3 * x, h - y, 0x100000, 1));
    }
    close_packet(frame);
    good &= model_needs(frame, {0, 1}, "the group-level background");
    frames.push_back(frame);
  }

  hy_ref::Frame mixed = default_frame(6 * T + 5, 5 * T + 3, 2);
  double        w = mixed.desc.width, h = mixed.desc.height;
  mixed.states[1] = over_state();
  std::vector<size_t> groups;
  for (int round = 0; round < 4; round++) {
    double x = random.real() * 8, y = random.real() * 8;
    groups.push_back(add_beat(mixed, triangle(x, y, 0, w - x, y, 0, x, h - y, 0, 1)));
    for (int index = 0; index < 10; index++) {
      mixed.beats.push_back(random_inside(random, 0, 0, 2 * T, 2 * T, 1));
    }
  }
  close_packet(mixed);
  good &= model_needs(mixed, groups, "the group-level triangles");
  frames.push_back(mixed);
  if (!good) return false;

  good &= run_frames(test, frames);
  uint64_t partials = read_counter(test.harness, reg::CNT_PARTIALS);
  printf("  %llu partial renders\n", static_cast<unsigned long long>(partials));
  if (partials == 0) Log::error("review", "the 192-byte heap frame rendered without a partial pass");
  return good && partials > 0;
}

// DR-4: pixel-wide stripes meet inside quads, with blending and random
// shader latency, so a stale write-back would show in the image
bool review_dr4(TestContext& test) {
  Harness& harness = test.harness;
  shader_latency(harness, 1, 300);
  for (auto& lane : harness.lanes) lane.config().ready = 0.5 + 0.5 * harness.random.real();

  hy_ref::Frame frame = default_frame(64, 32);
  frame.desc.store_ds = true;
  frame.states[1]     = over_state();
  double w = frame.desc.width, h = frame.desc.height;
  for (int layer = 0; layer < 3; layer++) {
    for (int column = 0; column < static_cast<int>(w); column++) {
      double x = column;
      frame.beats.push_back(triangle(x, 0, 0, x + 1, 0, 0, x + 1, h, 0, 1));
      frame.beats.push_back(triangle(x, 0, 0, x + 1, h, 0, x, h, 0, 1));
    }
    for (int row = 0; row < static_cast<int>(h); row++) {
      double y = row;
      frame.beats.push_back(triangle(0, y, 0, w, y, 0, w, y + 1, 0, 1));
      frame.beats.push_back(triangle(0, y, 0, w, y + 1, 0, 0, y + 1, 0, 1));
    }
  }
  close_packet(frame);
  return run_frames(test, {frame});
}

// DR-5: ALWAYS at 0.9 then LESS at 0.7 over blocks cleared to 0.5, once
// with an interpolated first triangle and once with a depth-writing shader,
// under a stalled shader request port
bool review_dr5(TestContext& test) {
  Harness& harness = test.harness;
  for (auto& lane : harness.lanes) lane.config().ready = 0.1;
  const int T = build().tile_px;

  hy_ref::Frame frame = default_frame(2 * T, T);
  frame.desc.store_ds = true;
  frame.desc.clear_ds = depth(0.5);
  frame.states[1]     = depth_state(FUNC_ALWAYS, true);
  frame.states[2]     = depth_state(FUNC_LESS, true);
  hy_ref::State writer = hy_ref::decode_state(frame.states[1]);
  writer.shader_writes_depth = true;
  frame.states[3] = hy_ref::encode_state(writer);

  std::vector<size_t> later;
  for (int tile = 0; tile < 2; tile++) {
    for (int by = 0; by < T / 8; by++) {
      for (int bx = 0; bx < T / 8; bx++) {
        double x = tile * T + 8 * bx, y = 8 * by;
        frame.beats.push_back(square_cover(x, y, 8, depth(0.9), tile == 0 ? 1 : 3));
        later.push_back(add_beat(frame, square_cover(x, y, 8, depth(0.7), 2)));
      }
    }
  }
  close_packet(frame);
  if (!model_needs(frame, later, "the LESS triangles")) return false;
  return run_frames(test, {frame});
}

// DR-6: a depth prepass with T1 over whole blocks at 0.5 and T2 over part of
// them at 0.3, then a color pass of both with EQUAL
bool review_dr6(TestContext& test) {
  Harness& harness = test.harness;
  Random&  random  = harness.random;
  shader_latency(harness, 1, 300);
  const int T = build().tile_px;

  hy_ref::Frame frame = default_frame(2 * T, T);
  frame.desc.store_ds = true;
  hy_ref::State prepass = hy_ref::decode_state(depth_state(FUNC_LESS, true));
  prepass.color_mask    = 0;
  frame.states[1]       = hy_ref::encode_state(prepass);
  frame.states[2]       = depth_state(FUNC_EQUAL, false);

  std::vector<hy_ref::Beat> first, second;
  for (int tile = 0; tile < 2; tile++) {
    for (int by = 0; by < T / 8; by++) {
      for (int bx = 0; bx < T / 8; bx++) {
        double x = tile * T + 8 * bx, y = 8 * by;
        first.push_back(square_cover(x, y, 8, depth(0.5), 1));
        double ox = x + random.real() * 3, oy = y + random.real() * 3;
        second.push_back(triangle(ox, oy, depth(0.3), ox + 5, oy + 1, depth(0.3), ox + 1, oy + 5,
                                  depth(0.3), 1));
      }
    }
  }
  for (size_t index = 0; index < first.size(); index++) {
    frame.beats.push_back(first[index]);
    frame.beats.push_back(second[index]);
  }
  std::vector<size_t> equal_second;
  for (size_t index = 0; index < first.size(); index++) {
    hy_ref::Beat color = first[index];
    color.data[6]      = (color.data[6] & 0x00FFFFFFu) | (2u << 24);
    frame.beats.push_back(color);
    color         = second[index];
    color.data[6] = (color.data[6] & 0x00FFFFFFu) | (2u << 24);
    equal_second.push_back(add_beat(frame, color));
  }
  close_packet(frame);
  if (!model_needs(frame, equal_second, "the EQUAL pass of T2")) return false;
  return run_frames(test, {frame});
}

// Counts long stalls of the triangle stream, which follow heap exhaustion,
// and how many began with a list manager read outstanding
struct ExhaustionProbe {
  explicit ExhaustionProbe(Harness& harness) : harness_(harness) {
    harness.on_cycle = [this](uint64_t now) { clock(now); };
  }
  ~ExhaustionProbe() { harness_.on_cycle = nullptr; }

  // The refused beat may sit a few clocks behind the last one accepted, so
  // a refill within 32 clocks either side of the last accept counts
  void clock(uint64_t now) {
    if (harness_.memory.reads_outstanding(0) > 0) last_refill_ = now;
    if (harness_.stream.accepted != accepted_) {
      if (accepted_ && now - last_accept_ > 300) {
        stalls++;
        with_refill += refill_seen_;
        resumed_with_writes += harness_.memory.writes_outstanding(2) > 0;
      }
      accepted_    = harness_.stream.accepted;
      last_accept_ = now;
      refill_seen_ = last_refill_ + 32 >= now;
    } else if (now - last_accept_ <= 32) {
      refill_seen_ |= last_refill_ == now;
    }
  }

  int stalls              = 0;
  int with_refill         = 0;
  int resumed_with_writes = 0;

 private:
  Harness& harness_;
  uint64_t accepted_    = 0;
  uint64_t last_accept_ = 0;
  uint64_t last_refill_ = 0;
  bool     refill_seen_ = false;
};

// Heap sweep of DR-7: nine frames whose heaps run out at successive points
// of one wide triangle's entries, drawn after fillers in the first row of
// tiles. The positions at which its entries were split are returned.
struct HeapSweep {
  bool             good    = true;
  size_t           entries = 0;
  std::set<size_t> splits;
};

HeapSweep heap_sweep(TestContext& test, const std::function<hy_ref::Beat()>& wide_triangle,
                     const char* what) {
  Harness&  harness = test.harness;
  Random&   random  = harness.random;
  const int T       = build().tile_px;
  HeapSweep result;
  bool&     good         = result.good;
  size_t&   wide_entries = result.entries;

  std::vector<hy_ref::Frame> sweep;
  std::vector<uint32_t>      wide_seq;
  for (int step = 0; step < 9; step++) {
    hy_ref::Frame frame = default_frame(4 * T, 2 * T, step % 4);
    frame.desc.store_ds  = true;
    frame.desc.heap_size = 192 + 64 * step;
    frame.states[1]      = over_state();
    for (int tile = 0; tile < 3; tile++) {
      frame.beats.push_back(random_inside(random, tile * T + 2, 2, tile * T + T - 2, T - 2, 0));
    }
    size_t wide = add_beat(frame, wide_triangle());
    wide_seq.push_back(static_cast<uint32_t>(wide));
    frame.beats.push_back(random_inside(random, T + 2, T + 2, 2 * T - 2, 2 * T - 2, 1));
    frame.beats.push_back(random_inside(random, 2, T + 2, 3 * T, 2 * T - 2, 1));
    close_packet(frame);
    if (step == 0) good &= model_needs(frame, {wide}, what);
    hy_ref::Expected expected = hy_ref::run_frame(build().reference, frame);
    wide_entries = 0;
    for (const auto& list : expected.tile_lists) wide_entries += std::count(list.second.begin(), list.second.end(), wide);
    sweep.push_back(frame);
  }
  // The first tile scheduler read after list writes starts a pass, and the
  // lists written since the previous pass are complete then. The wide
  // triangle's entries among them give the position of the split.
  std::set<uint64_t>   headers;
  std::set<size_t>&    splits  = result.splits;
  AxiMemory::ByteCheck check   = harness.memory.write_check;
  Session&             session = test.session;
  harness.memory.write_check   = [&](uint32_t id, uint64_t address) {
    check(id, address);
    const hy_ref::Desc& desc = session.frames[harness.stream.frame].frame.desc;
    if (id == 0 && address >= desc.tile_hdr_base && address < desc.tile_hdr_base + 8 * 65536) {
      headers.insert(address & ~7ull);
    }
  };
  harness.memory.response_hook = [&](bool write, uint32_t id, uint64_t, uint32_t) -> uint32_t {
    if (write || id != 1 || headers.empty()) return 0;
    const FrameCase&    entry = session.frames[harness.stream.frame];
    const hy_ref::Desc& desc  = entry.frame.desc;
    uint32_t            seq   = wide_seq[harness.stream.frame];
    size_t              listed = 0, total = 0;
    for (const auto& list : entry.expected.tile_lists) total += std::count(list.second.begin(), list.second.end(), seq);
    for (uint64_t header : headers) {
      for (uint32_t value : session.decode(desc, header, desc.heap_size / 64 + 1).entries) {
        listed += 32ull * value + 32 <= desc.heap_size &&
                  harness.memory.memory().read32(desc.heap_base + 32ull * value + 28) == seq;
      }
    }
    if (listed && listed < total) splits.insert(listed);
    headers.clear();
    return 0;
  };
  for (size_t start = 0; start < sweep.size() && good; start += 4) {
    std::vector<hy_ref::Frame> batch(sweep.begin() + start,
                                     sweep.begin() + std::min(sweep.size(), start + 4));
    good &= run_frames(test, batch);
  }
  harness.memory.write_check   = check;
  harness.memory.response_hook = nullptr;
  std::string positions;
  for (size_t split : splits) positions += format(" %zu", split);
  printf("  the wide triangle's %zu entries were split after%s\n", wide_entries,
         positions.empty() ? " none" : positions.c_str());
  return result;
}

// DR-7: exhaustion at every entry position of one triangle's tiles, and
// exhaustion among many tiles with slow list refills
bool review_dr7(TestContext& test) {
  Harness&  harness = test.harness;
  Random&   random  = harness.random;
  const int T       = build().tile_px;

  HeapSweep sweep = heap_sweep(
      test, [T]() { return triangle(1, 1, 0, 4 * T - 1, 1.5, 0, 1.5, 2 * T - 1, 0, 1); },
      "the eight-tile triangle");
  bool   good         = sweep.good;
  size_t wide_entries = sweep.entries;
  uint64_t swept = read_counter(harness, reg::CNT_PARTIALS);

  // Which positions a binner beat boundary allows is not specified, so only
  // a spread of them is required
  if (good && 2 * sweep.splits.size() + 1 < wide_entries) Log::error("review", "the sweep reaches too few split positions");
  if (!good) return false;

  // Two visits to each of 256 tiles in random order. The first visit fills
  // the heap but for 16 chunks, and the second needs header refills, which
  // return slowly, so the heap runs out with refills outstanding.
  AxiConfig& axi       = harness.memory.config();
  axi.read_latency_min = 100;
  axi.read_latency_max = 250;
  axi.slow_read_ids    = 1u << 0;
  const int     columns = 16, rows = 16, spare = 16, rounds = 2;
  int           tile_count = columns * rows;
  hy_ref::Frame many       = default_frame(columns * T, rows * T, 0);
  many.desc.heap_size      = 64 * (tile_count / 2 + tile_count + spare);
  many.desc.store_ds       = true;
  many.states[1]           = over_state();
  std::vector<uint32_t> tiles(tile_count);
  for (uint32_t tile = 0; tile < tiles.size(); tile++) tiles[tile] = tile;
  for (int round = 0; round < rounds; round++) {
    for (size_t index = tiles.size(); index > 1; index--) {
      std::swap(tiles[index - 1], tiles[random.below(static_cast<uint32_t>(index))]);
    }
    for (uint32_t tile : tiles) {
      double x = (tile % columns) * T + 1 + random.real() * (T - 6);
      double y = (tile / columns) * T + 1 + random.real() * (T - 6);
      many.beats.push_back(random_inside(random, x, y, x + 4, y + 4, round % 2));
    }
  }
  close_packet(many);
  ExhaustionProbe probe(harness);
  good &= run_frames(test, {many});
  uint64_t total = read_counter(harness, reg::CNT_PARTIALS);
  printf("  %llu partial renders in the sweep, %llu in the many-tile frame, %d of %d exhaustions "
         "with a list manager read outstanding\n",
         static_cast<unsigned long long>(swept), static_cast<unsigned long long>(total - swept),
         probe.with_refill, probe.stalls);
  if (swept == 0 || total == swept) Log::error("review", "a frame rendered without a partial pass");
  if (!probe.with_refill) Log::error("review", "no exhaustion was found with a refill outstanding");
  return good && swept > 0 && total > swept && probe.with_refill;
}

// DR-7 with the wide triangle's entries in rows of three and four tiles, so
// that the binner's beats end after its fifth entry as well
bool review_dr7_apex(TestContext& test) {
  const int T     = build().tile_px;
  HeapSweep sweep = heap_sweep(
      test, [T]() { return triangle(T, 1, 0, 4 * T - 1, 2 * T - 1, 0, 1, 2 * T - 1, 0, 1); },
      "the seven-tile triangle");
  if (!sweep.good) return false;
  if (!sweep.splits.count(5)) {
    Log::error("review", "the sweep does not split the wide triangle after its fifth entry");
    return false;
  }
  return true;
}

// DR-8: SLVERR on every list manager write that holds a chunk's link word,
// over heap memory whose stale links all point backwards
bool review_dr8(TestContext& test) {
  Harness&  harness = test.harness;
  Session&  session = test.session;
  Random&   random  = harness.random;
  const int T       = build().tile_px;

  hy_ref::Frame frame = default_frame(2 * T, 2 * T);
  for (int index = 0; index < 70; index++) {
    frame.beats.push_back(random_inside(random, 1, 1, T - 1, T - 1, 0));
    if (index % 4 == 0) frame.beats.push_back(random_inside(random, T, 1, 2 * T - 1, 2 * T - 1, 0));
  }
  close_packet(frame);
  int                 index = session.add(frame);
  const hy_ref::Desc& desc  = frame.desc;
  session.prepare_memory(index);
  for (uint64_t chunk = 0; chunk < desc.heap_size / 64; chunk++) {
    harness.memory.memory().write32(desc.heap_base + 64 * chunk + 60, static_cast<uint32_t>(chunk / 2));
  }

  // Dropped records leave zero records, so the shader no longer matches
  // requests against the heap
  session.check_coverage       = false;
  uint64_t link_errors         = 0;
  harness.memory.response_hook = [&](bool write, uint32_t id, uint64_t address, uint32_t len) -> uint32_t {
    if (!write || id != 0 || address < desc.heap_base || address >= desc.heap_base + desc.heap_size) return 0;
    uint64_t end = address + static_cast<uint64_t>(len + 1) * build().bus_bytes;
    for (uint64_t word = (address & ~63ull) + 60; word < end; word += 64) {
      if (word >= address) {
        link_errors++;
        return 2;
      }
    }
    return 0;
  };
  session.stage(index);
  session.send(index);
  bool finished = session.wait_frames(1, 2 * cycle_budget(session.frames[index]));
  harness.memory.response_hook = nullptr;
  if (!finished) return false;

  bool broken = false;
  for (uint64_t ty = 0; ty < tiles_y(desc); ty++) {
    for (uint64_t tx = 0; tx < tiles_x(desc); tx++) {
      uint64_t header = desc.tile_hdr_base + 8 * (256 * ty + tx);
      if (!session.header_written(header)) continue;
      DecodedList list = session.decode(desc, header, 1024);
      if (!list.chain_error) continue;
      broken = true;
      printf("  tile (%llu, %llu) head %u tail word 0x%08x, %zu entries before the stale link\n",
             static_cast<unsigned long long>(tx), static_cast<unsigned long long>(ty),
             harness.memory.memory().read32(header), harness.memory.memory().read32(header + 4),
             list.entries.size());
    }
  }
  uint32_t status = static_cast<uint32_t>(read_register(harness, reg::ERR_STATUS));
  printf("  %llu writes failed, a stale link %s in memory, ERR_STATUS 0x%02x\n",
         static_cast<unsigned long long>(link_errors), broken ? "is" : "is not", status);
  if (!link_errors) Log::error("review", "no link word was written");
  if (!broken) Log::error("review", "no list holds a stale link after the frame");
  if (!(status & 2)) Log::error("register", "ERR_STATUS.AXI_WRITE not set");
  if (broken && !(status & 4)) Log::error("register", "ERR_STATUS.LIST_CHAIN not set");
  return Log::errors() == 0;
}

// DR-9: a tile whose last triangle reaches its first and last blocks under a
// slow shader, and a spill that must hold stencil from an early-killed quad
bool review_dr9(TestContext& test) {
  Harness&  harness = test.harness;
  Random&   random  = harness.random;
  const int T       = build().tile_px;
  shader_latency(harness, 300, 600);

  hy_ref::Frame slow = default_frame(2 * T, T, 0);
  slow.desc.store_ds = true;
  slow.states[1]     = over_state();
  for (int index = 0; index < 12; index++) slow.beats.push_back(random_inside(random, 0, 0, T, T, 1));
  size_t last = add_beat(slow, triangle(0.3, 0.3, 0x100000, T - 0.3, T - 2.5, 0x200000, T - 2.5,
                                        T - 0.3, 0x300000, 0));
  for (int index = 0; index < 4; index++) slow.beats.push_back(random_inside(random, T, 0, 2 * T, T, 1));
  close_packet(slow);

  // Tile 0 stencil is raised by a triangle that fails depth everywhere, then
  // the heap runs out, and the next pass draws only where stencil is 1
  hy_ref::Frame spill = default_frame(2 * T, T, 1);
  spill.desc.store_ds  = true;
  spill.desc.heap_size = 192;
  spill.states[1]      = depth_state(FUNC_LESS, true);
  hy_ref::State marker = hy_ref::decode_state(depth_state(FUNC_LESS, true));
  marker.stencil_en    = true;
  marker.front         = {FUNC_ALWAYS, 0, 3, 0, 0, 0xFF, 0xFF};
  marker.back          = marker.front;
  spill.states[2]      = hy_ref::encode_state(marker);
  hy_ref::State reveal{};
  reveal.color_mask = 0xF;
  reveal.stencil_en = true;
  reveal.front      = {FUNC_EQUAL, 0, 0, 0, 1, 0xFF, 0};
  reveal.back       = reveal.front;
  spill.states[3]   = hy_ref::encode_state(reveal);
  spill.beats.push_back(square_cover(2, 2, T / 2, depth(0.2), 1));
  size_t killed = add_beat(spill, square_cover(4, 4, T / 4, depth(0.6), 2));
  spill.beats.push_back(random_inside(random, T + 2, 2, 2 * T - 2, T - 2, 1));
  spill.beats.push_back(square_cover(0, 0, T, depth(0.9), 3));
  close_packet(spill);

  if (!model_needs(slow, {last}, "the last triangle of tile 0")) return false;
  if (!model_needs(spill, {killed}, "the early-killed stencil triangle")) return false;
  bool     good     = run_frames(test, {slow, spill});
  uint64_t partials = read_counter(harness, reg::CNT_PARTIALS);
  if (partials == 0) Log::error("review", "the spill frame rendered without a partial pass");
  return good && partials > 0;
}

// DR-10: list entries reach the same tiles again and again, with many tiles
// between visits, so lines are evicted and refilled inside one beat
bool review_dr10(TestContext& test) {
  Random&       random = test.harness.random;
  const int     T      = build().tile_px;
  hy_ref::Frame frame  = default_frame(64 * T, 16 * T);
  frame.states[1]      = over_state();

  std::vector<uint32_t> tiles;
  for (uint32_t tile = 0; tile < 64 * 16; tile++) {
    if (random.chance(0.6)) tiles.push_back(tile);
  }
  for (int round = 0; round < 12; round++) {
    for (size_t index = tiles.size(); index > 1; index--) {
      std::swap(tiles[index - 1], tiles[random.below(static_cast<uint32_t>(index))]);
    }
    for (uint32_t tile : tiles) {
      double x = (tile % 64) * T + 1 + random.real() * (T - 6);
      double y = (tile / 64) * T + 1 + random.real() * (T - 6);
      frame.beats.push_back(random_inside(random, x, y, x + 4, y + 4, round % 2));
    }
  }
  close_packet(frame);
  return run_frames(test, {frame});
}

// ============================================================================
// Second review
// ============================================================================

// DR-16: one small triangle in block 0 of each tile, so a tile reuses the
// buffer of a tile whose quads are still in a slow shader
bool review_dr16(TestContext& test) {
  Harness&  harness = test.harness;
  Random&   random  = harness.random;
  const int T       = build().tile_px;
  int       low     = 150 + 50 * static_cast<int>(test.seed % 4);
  shader_latency(harness, low, low + 200);
  printf("  shader latency %d to %d clocks\n", low, low + 200);

  std::vector<hy_ref::Frame> frames;
  for (int slot = 0; slot < 2; slot++) {
    int           columns = 2 * tile_buffers() + 1;
    hy_ref::Frame frame   = default_frame(columns * T, (1 + slot) * T, slot);
    frame.desc.store_ds   = true;
    for (int row = 0; row <= slot; row++) {
      for (int column = 0; column < columns; column++) {
        double x = column * T + 1, y = row * T + 1;
        frame.beats.push_back(triangle(x, y, 0x200000, x + 5, y + 0.5, 0x300000, x + 1, y + 5, 0x400000, 0));
        if (slot == 1 && column % 2) frame.beats.push_back(random_inside(random, x, y, x + 6, y + 6, 0));
      }
    }
    close_packet(frame);
    frames.push_back(frame);
  }
  return run_frames(test, frames);
}

// DR-17: tile 0 tightens block 0 to 0.2, and every later tile starts with a
// LESS triangle at 0.5 over block 0 that must pass against the clear depth
bool review_dr17(TestContext& test) {
  Harness&  harness = test.harness;
  const int T       = build().tile_px;
  shader_latency(harness, 150, 300);

  hy_ref::Frame frame = default_frame((tile_buffers() + 1) * T, 2 * T);
  frame.desc.store_ds = true;
  frame.states[1]     = depth_state(FUNC_LESS, true);
  std::vector<size_t> reused;
  for (uint64_t tile = 0; tile < tiles_x(frame.desc) * tiles_y(frame.desc); tile++) {
    double x = (tile % tiles_x(frame.desc)) * T, y = (tile / tiles_x(frame.desc)) * T;
    size_t beat = add_beat(frame, square_cover(x, y, 8, depth(tile == 0 ? 0.2 : 0.5), 1));
    if (tile == static_cast<uint64_t>(tile_buffers())) reused.push_back(beat);
  }
  close_packet(frame);
  if (!model_needs(frame, reused, "the first triangle of tile TILE_BUFS")) return false;
  return run_frames(test, {frame});
}

// DR-18: after block 0 is tightened to 0.2 and drained, a triangle at 0.5
// whose shader writes depth below 0.2 must pass its late test
bool review_dr18(TestContext& test) {
  Harness&  harness = test.harness;
  Random&   random  = harness.random;
  const int T       = build().tile_px;
  shader_latency(harness, 20, 40);

  hy_ref::Frame frame = default_frame(T, T);
  frame.desc.store_ds = true;
  frame.states[1]     = depth_state(FUNC_LESS, true);
  hy_ref::State writer = hy_ref::decode_state(depth_state(FUNC_LESS, true));
  writer.shader_writes_depth = true;
  frame.states[2] = hy_ref::encode_state(writer);

  frame.beats.push_back(square_cover(0, 0, 8, depth(0.2), 1));
  for (int index = 0; index < 150; index++) {
    frame.beats.push_back(random_inside(random, 9, 9, T, T, 1));
  }
  size_t late = add_beat(frame, square_cover(0, 0, 8, depth(0.5), 2));
  close_packet(frame);

  // Pixels of block 0 whose shader depth lies below 0.2
  uint32_t seq   = static_cast<uint32_t>(late);
  int      below = 0;
  for (uint32_t qy = 0; qy < 8; qy += 2) {
    for (uint32_t qx = 0; qx < 8; qx += 2) {
      hy_ref::ShaderOut out = hy_ref::shade(seq, 2, qx, qy, frame.states[2]);
      for (uint32_t value : out.depth) below += (value & 0xFFFFFF) < depth(0.2);
    }
  }
  printf("  %d pixels of block 0 get a shader depth below 0.2\n", below);
  if (!below) Log::error("review", "no shader depth below 0.2 in block 0");
  if (!below || !model_needs(frame, {late}, "the depth-writing triangle")) return false;
  return run_frames(test, {frame});
}

// DR-19: states of frame 2 are written and pushed while frame 1 renders
bool review_dr19(TestContext& test) {
  Harness& harness = test.harness;
  Session& session = test.session;
  Random&  random  = harness.random;
  shader_latency(harness, 150, 300);

  hy_ref::Frame first  = default_frame(96, 64, 0);
  hy_ref::Frame second = default_frame(64, 64, 1);
  first.states[5]      = plain_state();
  second.states[5]     = over_state();
  for (int index = 0; index < 120; index++) {
    first.beats.push_back(random_triangle(random, first.desc, 40, 900, 5));
  }
  for (int index = 0; index < 40; index++) {
    second.beats.push_back(random_triangle(random, second.desc, 40, 900, 5));
  }
  close_packet(first);
  close_packet(second);
  hy_ref::Frame blended = first;
  blended.states[5]     = second.states[5];
  if (!model_differs(first, blended, "blending state 5 in frame 1")) return false;

  int a = session.add(first);
  int b = session.add(second);
  session.prepare_memory(a);
  session.prepare_memory(b);
  session.stage(a);
  session.send(a);
  if (!harness.run([&]() { return shader_requests(harness) >= 20; }, cycle_budget(session.frames[a]),
                   "frame 1 shading")) {
    return false;
  }

  session.stage(b);
  session.send(b);
  uint64_t done = read_register(harness, reg::FRAMES_DONE);
  printf("  frame 2 pushed at clock %llu, %llu frames done\n",
         static_cast<unsigned long long>(harness.now()), static_cast<unsigned long long>(done));
  if (done != 0) Log::error("review", "frame 1 finished before frame 2 was pushed");

  bool good = session.wait_frames(2, cycle_budget(session.frames[a]) + cycle_budget(session.frames[b]));
  if (!good) return false;
  good &= session.check(a);
  good &= session.check(b);
  return good && done == 0;
}

// DR-20: only tile 0 has work, and the depth-stencil store must still write
// CLEAR_DS over garbage in every other tile
bool review_dr20(TestContext& test) {
  Random&       random = test.harness.random;
  hy_ref::Frame frame  = default_frame(64, 64);
  frame.desc.store_ds  = true;
  frame.desc.clear_ds  = 0x5C7A3E19u;
  frame.states[1]      = depth_state(FUNC_LESS, true);
  frame.beats.push_back(triangle(2, 3, 0x100000, 13, 4, 0x180000, 5, 14, 0x080000, 1));
  close_packet(frame);

  SparseMemory& memory = test.harness.memory.memory();
  return run_prepared(test, {frame}, [&](const hy_ref::Frame& staged) {
    uint64_t bytes = tiles_x(staged.desc) * tiles_y(staged.desc) * 16ull * build().tile_px * build().tile_px;
    for (uint64_t offset = 0; offset < bytes; offset += 4) {
      memory.write32(staged.desc.ds_base + offset, static_cast<uint32_t>(random.next()));
    }
  });
}

// DR-21: per tile, block 0 is tightened to 0.2, a corner enters it between
// samples, then ALWAYS at 0.9 and LESS at 0.5 follow. Over 300 tiles share
// each buffer, so a leaked pending count of up to eight bits wraps.
bool review_dr21(TestContext& test) {
  Harness&  harness = test.harness;
  const int T       = build().tile_px;
  shader_latency(harness, 200, 400);

  hy_ref::Frame frame = default_frame(32 * T, 10 * tile_buffers() * T);
  frame.states[1]     = depth_state(FUNC_LESS, true);
  frame.states[2]     = depth_state(FUNC_ALWAYS, true);

  // The corner must cover samples, none of them in block 0
  hy_ref::Beat     corner = triangle(7.5, 4.0, 0, 12, 2, 0, 12, 6, 0, 0);
  hy_ref::Triangle shape  = hy_ref::decode_triangle(corner);
  int              inside_block = 0, inside_all = 0;
  for (int py = 0; py < 16; py++) {
    for (int px = 0; px < 16; px++) {
      for (int k = 0; k < 4; k++) {
        bool hit = hy_ref::inside(shape, 256 * px + 16 * hy_ref::SAMPLE_X[k], 256 * py + 16 * hy_ref::SAMPLE_Y[k]);
        inside_all += hit;
        inside_block += hit && px < 8 && py < 8;
      }
    }
  }
  if (inside_block || !inside_all) {
    Log::error("review", format("corner triangle covers %d samples in block 0, %d in all", inside_block, inside_all));
    return false;
  }

  std::vector<size_t> less;
  uint64_t            tiles = tiles_x(frame.desc) * tiles_y(frame.desc);
  double              reach = std::min(24, T);
  for (uint64_t tile = 0; tile < tiles; tile++) {
    double x = (tile % tiles_x(frame.desc)) * T, y = (tile / tiles_x(frame.desc)) * T;
    frame.beats.push_back(square_cover(x, y, 8, depth(0.2), 1));
    frame.beats.push_back(triangle(x + 7.5, y + 4.0, 0, x + 12, y + 2, 0, x + 12, y + 6, 0, 0));
    frame.beats.push_back(triangle(x, y, depth(0.9), x + reach, y, depth(0.9), x, y + reach, depth(0.9), 2));
    less.push_back(add_beat(frame, square_cover(x, y, 8, depth(0.5), 1)));
  }
  close_packet(frame);
  if (!model_needs(frame, less, "the LESS triangles")) return false;
  return run_frames(test, {frame});
}

// ============================================================================
// Writeback review
// ============================================================================

// DR-22: the write channel stops at the first writeback beat for long enough
// that a whole tile of writeback waits behind it. A second frame then gets
// errors on writeback writes while the channel drains after the same stall.
bool review_dr22(TestContext& test) {
  Harness&  harness = test.harness;
  Random&   random  = harness.random;
  const int T       = build().tile_px;
  uint64_t  length  = 8ull * T * T;
  uint64_t  tile_beats = 4ull * T * T / build().bus_bytes;
  bool      good    = true;

  for (int round = 0; round < 2; round++) {
    hy_ref::Frame frame = default_frame(4 * T, 2 * T, round);
    frame.desc.store_ds = round == 1;
    frame.states[1]     = over_state();
    frame.states[2]     = depth_state(FUNC_LESS, true);
    for (int index = 0; index < 160; index++) {
      frame.beats.push_back(random_triangle(random, frame.desc, 30, 900, 1 + index % 2));
    }
    close_packet(frame);

    uint64_t start = 0, requests_before = 0, requests_during = 0, beats_at_end = 0, beats_after = 0;
    uint64_t base_beats = harness.memory.stats().writeback_beats;
    harness.memory.write_hold = [&](uint64_t now) {
      if (!start && harness.memory.stats().writeback_beats > base_beats) {
        start           = now;
        requests_before = shader_requests(harness);
      }
      return start && now < start + length;
    };
    harness.on_cycle = [&](uint64_t now) {
      if (start && now == start + length) {
        requests_during = shader_requests(harness) - requests_before;
        beats_at_end    = harness.memory.stats().writeback_beats;
      }
      if (start && now == start + length + 4 * tile_beats) beats_after = harness.memory.stats().writeback_beats - beats_at_end;
    };
    if (round == 1) {
      harness.memory.response_hook = [&](bool write, uint32_t id, uint64_t, uint32_t) -> uint32_t {
        bool draining = start && harness.now() >= start + length && harness.now() < start + length + 4 * tile_beats;
        return write && id == 2 && draining && random.chance(0.3) ? 2u : 0u;
      };
    }
    int index = test.session.add(frame);
    test.session.prepare_memory(index);
    test.session.stage(index);
    test.session.send(index);
    bool finished = test.session.wait_frames(static_cast<uint32_t>(index + 1),
                                             cycle_budget(test.session.frames[index]) + 2 * length);
    harness.memory.write_hold    = nullptr;
    harness.memory.response_hook = nullptr;
    harness.on_cycle             = nullptr;
    if (!finished) return false;

    printf("  frame %d: write channel stopped for %llu clocks, %llu shader requests meanwhile, "
           "%llu writeback beats in the %llu clocks after\n", index, static_cast<unsigned long long>(length),
           static_cast<unsigned long long>(requests_during), static_cast<unsigned long long>(beats_after),
           static_cast<unsigned long long>(4 * tile_beats));
    if (beats_after < tile_beats) Log::error("review", "less than a tile of writeback waited behind the stall");
    if (round == 1) {
      uint64_t failed = harness.memory.failed_writes.size();
      printf("  %llu writeback bursts failed while draining\n", static_cast<unsigned long long>(failed));
      if (!failed) Log::error("review", "no writeback write failed while draining");
      good &= account_failed_writes(test, index);
      if (!(read_register(harness, reg::ERR_STATUS) & 2)) Log::error("register", "ERR_STATUS.AXI_WRITE not set");
    }
    good &= test.session.check(index);
  }
  return good && Log::errors() == 0;
}

// DR-23: many tiles store depth and stencil under heavy write backpressure
bool review_dr23(TestContext& test) {
  Harness&  harness = test.harness;
  Random&   random  = harness.random;
  const int T       = build().tile_px;
  AxiConfig& axi        = harness.memory.config();
  axi.aw_ready          = 0.5;
  axi.w_ready           = 0.2;
  axi.write_latency_min = 20;
  axi.write_latency_max = 200;

  hy_ref::Frame frame = default_frame(8 * T, 4 * T);
  frame.desc.store_ds = true;
  frame.desc.clear_ds = 0x3C800000u;
  hy_ref::State state = hy_ref::decode_state(depth_state(FUNC_LESS, true));
  state.stencil_en    = true;
  state.front         = {FUNC_ALWAYS, 0, 0, 3, 0, 0xFF, 0xFF};
  state.back          = {FUNC_ALWAYS, 0, 0, 6, 0, 0xFF, 0xFF};
  frame.states[1]     = hy_ref::encode_state(state);
  for (int index = 0; index < 400; index++) {
    frame.beats.push_back(random_triangle(random, frame.desc, 20, 400, 1));
  }
  close_packet(frame);
  bool good = run_frames(test, {frame});
  printf("  %llu writeback beats with WREADY high 20%% of clocks\n",
         static_cast<unsigned long long>(harness.memory.stats().writeback_beats));
  return good;
}

// A triangle listed in one tile of a 2T x 2T target that covers none of that
// tile's samples, found by search in the model
bool empty_entry(Random& random, hy_ref::Beat& found, uint32_t& tile) {
  const int     T     = build().tile_px;
  hy_ref::Frame probe = default_frame(2 * T, 2 * T);
  for (int attempt = 0; attempt < 20000; attempt++) {
    double x = T + (random.real() - 0.5) * 6, y = T + (random.real() - 0.5) * 6;
    double angle = random.real() * 2 * M_PI, length = 3 + random.real() * 6, width = 0.05 + random.real() * 0.2;
    double dx = std::cos(angle), dy = std::sin(angle);
    probe.beats = {triangle(x, y, 9, x + length * dx, y + length * dy, 9, x + width * -dy, y + width * dx, 9, 0)};
    close_packet(probe);
    hy_ref::Expected expected = hy_ref::run_frame(build().reference, probe);
    if (!expected.empty_entries) continue;
    for (const auto& list : expected.tile_lists) {
      uint32_t tx = list.first % 256, ty = list.first / 256;
      if (!hy_ref::covers_any_sample(build().reference, probe.desc, probe.beats[0], tx, ty)) {
        found = probe.beats[0];
        tile  = list.first;
        return true;
      }
    }
  }
  return false;
}

// DR-24: tiles whose only beat is the end token. Tiles 1 to 3 are spilled in
// an early pass and get no triangle after it, and in a second frame one tile
// is listed only by a triangle that covers none of its samples.
bool review_dr24(TestContext& test) {
  Harness&  harness = test.harness;
  Random&   random  = harness.random;
  const int T       = build().tile_px;

  hy_ref::Frame spill = default_frame(4 * T, T, 0);
  spill.desc.store_ds  = true;
  spill.desc.heap_size = 192;
  hy_ref::State marker = hy_ref::decode_state(depth_state(FUNC_LESS, true));
  marker.stencil_en    = true;
  marker.front         = {FUNC_ALWAYS, 0, 0, 2, 0, 0xFF, 0xFF};
  marker.back          = marker.front;
  std::vector<size_t> markers;
  for (uint32_t tile = 0; tile < 4; tile++) {
    marker.front.ref = marker.back.ref = 0x40 + tile;
    spill.states[tile] = hy_ref::encode_state(marker);
    double x = tile * T + 1;
    size_t beat = add_beat(spill, triangle(x, 1, depth(0.2 + 0.1 * tile), x + T - 2, 1, depth(0.3), x, T - 1,
                                           depth(0.4), tile));
    if (tile) markers.push_back(beat);
  }
  spill.states[4] = over_state();
  for (int index = 0; index < 8; index++) spill.beats.push_back(random_inside(random, 1, 1, T - 1, T - 1, 4));
  close_packet(spill);
  if (!model_needs(spill, markers, "the spilled tiles' markers")) return false;

  hy_ref::Beat sliver;
  uint32_t     tile = 0;
  if (!empty_entry(random, sliver, tile)) {
    Log::error("review", "no triangle found that is listed in a tile without covering a sample");
    return false;
  }
  hy_ref::Frame empty = default_frame(2 * T, 2 * T, 1);
  empty.desc.store_ds = true;
  empty.states[1]     = over_state();
  empty.beats.push_back(sliver);
  uint32_t tx = tile % 256, ty = tile / 256;
  for (uint32_t other = 0; other < 4; other++) {
    uint32_t ox = other % 2, oy = other / 2;
    if (ox == tx && oy == ty) continue;
    for (int index = 0; index < 6; index++) {
      empty.beats.push_back(random_inside(random, ox * T + 4, oy * T + 4, ox * T + T - 4, oy * T + T - 4, 1));
    }
  }
  close_packet(empty);
  hy_ref::Expected expected = hy_ref::run_frame(build().reference, empty);
  auto             listed   = expected.tile_lists.find(tile);
  if (listed == expected.tile_lists.end() || listed->second.size() != 1 || !expected.empty_entries) {
    Log::error("review", "the empty tile is not listed by the sliver alone");
    return false;
  }
  printf("  tile (%u, %u) is listed only by a triangle with no sample in it\n", tx, ty);

  bool     good     = run_frames(test, {spill, empty});
  uint64_t partials = read_counter(harness, reg::CNT_PARTIALS);
  printf("  %llu partial renders\n", static_cast<unsigned long long>(partials));
  if (partials < 2) Log::error("review", "fewer than two partial renders in the spill frame");
  return good && partials >= 2;
}

// DR-25: the write channel stops in alternate windows of 1500 clocks over a
// frame with many partial passes, so passes end while spills are held. A
// second frame is reset while its writeback is held, then a fresh frame runs.
bool review_dr25(TestContext& test) {
  Harness&  harness = test.harness;
  Session&  session = test.session;
  Random&   random  = harness.random;
  const int T       = build().tile_px;

  hy_ref::Frame frame = default_frame(4 * T, 2 * T, 0);
  frame.desc.store_ds  = true;
  frame.desc.heap_size = 256;
  frame.states[1]      = over_state();
  frame.states[2]      = depth_state(FUNC_LESS, true);
  for (int index = 0; index < 40; index++) {
    frame.beats.push_back(random_triangle(random, frame.desc, 30, 600, 1 + index % 2));
  }
  close_packet(frame);

  // Windows in which the stream stayed refused while writes were held, and
  // after which the writes moved first and then the stream
  int      held_passes = 0;
  uint64_t window_accepted = 0, window_beats = 0;
  bool     window_busy = false;
  harness.memory.write_hold = [](uint64_t now) { return (now / 1500) % 2 == 1; };
  ExhaustionProbe probe(harness);
  harness.on_cycle = [&](uint64_t now) {
    probe.clock(now);
    uint64_t phase = now % 3000;
    if (phase == 1500) {
      window_accepted = harness.stream.accepted;
      window_busy     = !harness.stream.idle() && harness.stream.accepted > 0;
    } else if (phase == 0 && window_busy) {
      window_busy  = harness.stream.accepted == window_accepted;
      window_beats = harness.memory.stats().writeback_beats;
    } else if (phase == 1499 && window_busy) {
      held_passes += harness.memory.stats().writeback_beats > window_beats && harness.stream.accepted > window_accepted;
      window_busy = false;
    }
  };
  bool good = run_frames(test, {frame});
  harness.memory.write_hold = nullptr;
  printf("  %d passes held by the write channel, %d stream resumes with writeback writes outstanding\n",
         held_passes, probe.resumed_with_writes);
  if (!held_passes) Log::error("review", "no pass end waited for the stopped write channel");
  if (probe.resumed_with_writes) Log::error("review", "binning resumed with writeback writes outstanding");

  // Reset with the writeback held
  hy_ref::Frame held = default_frame(4 * T, 2 * T, 1);
  held.desc.store_ds = true;
  for (int index = 0; index < 60; index++) held.beats.push_back(random_triangle(random, held.desc, 30, 600, 0));
  close_packet(held);
  uint64_t base_beats = harness.memory.stats().writeback_beats;
  uint64_t since      = 0;
  harness.memory.write_hold = [&](uint64_t now) {
    if (!since && harness.memory.stats().writeback_beats > base_beats) since = now;
    return since != 0;
  };
  int index = session.add(held);
  session.prepare_memory(index);
  session.stage(index);
  session.send(index);
  if (!harness.run([&]() { return since && harness.now() > since + 500; }, cycle_budget(session.frames[index]),
                   "writeback held for 500 clocks")) {
    return false;
  }
  uint64_t done = read_register(harness, reg::FRAMES_DONE);
  printf("  reset with writeback held since clock %llu, %llu frames done\n",
         static_cast<unsigned long long>(since), static_cast<unsigned long long>(done));
  if (done != 1) Log::error("review", "the held frame finished before the reset");
  harness.memory.write_hold = nullptr;
  harness.stream.reset();
  harness.apb.reset();
  harness.reset(5);
  session.frames_done = 0;
  session.forget_staging();

  hy_ref::Frame fresh = default_frame(3 * T, 2 * T, 2);
  fresh.desc.store_ds = true;
  fresh.states[1]     = over_state();
  for (int index = 0; index < 60; index++) fresh.beats.push_back(random_triangle(random, fresh.desc, 30, 600, 1));
  close_packet(fresh);
  int second = session.add(fresh);
  session.prepare_memory(second);
  session.stage(second);
  session.send(second);
  good &= session.wait_frames(1, cycle_budget(session.frames[second]));
  good = good && session.check(second);
  return good && Log::errors() == 0;
}

// ============================================================================
// RAM buffer review
// ============================================================================

// Square [x, x + side) x [y, y + side) as two triangles at one depth
void square(hy_ref::Frame& frame, double x, double y, double side, uint32_t z, uint32_t state,
            std::vector<size_t>* beats = nullptr) {
  size_t upper = add_beat(frame, triangle(x, y, z, x + side, y, z, x + side, y + side, z, state));
  size_t lower = add_beat(frame, triangle(x, y, z, x + side, y + side, z, x, y + side, z, state));
  if (beats) beats->insert(beats->end(), {upper, lower});
}

// Shader traffic of the DR-26 tiles and the writeback of the oldest one.
// Tiles are numbered along the single row of the target.
struct RamTurnProbe {
  int      tile_px    = 0;
  int      owner      = 0;
  int      waiting    = 0;
  int      claiming   = 0;
  uint32_t late_state = 0;

  uint64_t color_bytes    = 0;
  uint64_t ds_bytes       = 0;
  uint64_t first_write    = 0;
  uint64_t owner_written  = 0;
  uint64_t late_requests  = 0;
  uint64_t late_responses = 0;
  uint64_t first_late     = 0;
  uint64_t last_late      = 0;
  uint64_t last_response  = 0;
  uint64_t before_claim   = 0;
  uint64_t first_claim    = 0;
  bool     timed_out      = false;

  int  tile_of(const ShaderRequest& request) const { return static_cast<int>(request.x) / tile_px; }
  bool late(const ShaderRequest& request) const {
    return tile_of(request) == waiting && request.state_id == late_state;
  }
};

// One DR-26 frame on a single row of tiles. Tiles R, R + S and R + 2S render
// into the same tile RAMs, with S = tile_buffers(). Tile R and the even tiles
// before it are heavy, and every other tile gets one small triangle. The tile
// before R + 2S also gets load 8x8 squares, which delay tile R + 2S's first
// quad.
bool dr26_frame(TestContext& test, bool store, int slot, int load) {
  Harness&  harness = test.harness;
  Random&   random  = harness.random;
  const int T       = build().tile_px;
  const int S       = tile_buffers();
  const int columns = 3 * S + 2;
  const int blocks  = (T / 8) * (T / 8);

  RamTurnProbe probe;
  probe.tile_px    = T;
  probe.owner      = S;
  probe.waiting    = 2 * S;
  probe.claiming   = 3 * S;
  probe.late_state = 3;

  hy_ref::Frame frame = default_frame(columns * T, T, slot);
  frame.desc.store_ds = store;
  frame.states[1]     = over_state();
  frame.states[2]     = depth_state(FUNC_LESS, true);
  hy_ref::State writer = hy_ref::decode_state(frame.states[2]);
  writer.shader_writes_depth = true;
  frame.states[3] = hy_ref::encode_state(writer);

  // Tile R + S's depth is 0.5 before its late test, and tile R + 2S's
  // squares at 0.7 and 0.6 fail against it, so a mix-up of the two tiles'
  // depth changes both images
  std::vector<size_t> late_beats, claim_beats;
  for (int tile = 0; tile < columns; tile++) {
    double x = tile * T;
    if (tile == probe.waiting) {
      square(frame, x + 8, 8, 8, depth(0.5), 2);
      square(frame, x + 8, 8, 8, depth(0.5), 3, &late_beats);
    } else if (tile == probe.claiming) {
      square(frame, x + 8, 8, 8, depth(0.7), 2, &claim_beats);
      square(frame, x + 8, 8, 8, depth(0.6), 2, &claim_beats);
    } else if (tile <= probe.owner && tile % 2 == 0) {
      for (int layer = 0; layer < 3; layer++) square(frame, x, 0, T, 0, 1);
    } else {
      frame.beats.push_back(random_inside(random, x + 2, 2, x + T - 2, T - 2, 1));
      for (int block = 0; tile == probe.claiming - 1 && block < load; block++) {
        int index = block % blocks;
        square(frame, x + 8 * (index % (T / 8)), 8 * (index / (T / 8)), 8, 0, 1);
      }
    }
  }
  close_packet(frame);

  hy_ref::Frame interpolated = frame;
  writer.shader_writes_depth = false;
  interpolated.states[3]     = hy_ref::encode_state(writer);
  if (!model_needs(frame, late_beats, "the late square")) return false;
  if (!model_differs(frame, interpolated, "the shader depth of the late square")) return false;
  if (!model_needs(frame, claim_beats, "the squares of tile R + 2S")) return false;

  // Tile R's color and depth-stencil, counted byte by byte as written
  const hy_ref::Desc&  desc     = frame.desc;
  uint64_t             ds_tile  = desc.ds_base + 16ull * T * T * probe.owner;
  uint64_t             color_x0 = 4ull * T * probe.owner;
  uint64_t             ds_need  = store ? 16ull * T * T : 0;
  AxiMemory::ByteCheck check    = harness.memory.write_check;
  harness.memory.write_check    = [&](uint32_t id, uint64_t address) {
    check(id, address);
    bool ds = address >= ds_tile && address < ds_tile + 16ull * T * T;
    bool color = false;
    if (address >= desc.color_base && address < desc.color_base + uint64_t(desc.height) * desc.color_stride) {
      uint64_t column = (address - desc.color_base) % desc.color_stride;
      color           = column >= color_x0 && column < color_x0 + 4ull * T;
    }
    probe.ds_bytes += ds;
    probe.color_bytes += color;
    if ((ds || color) && !probe.first_write) probe.first_write = harness.now();
    if (!probe.owner_written && probe.ds_bytes == ds_need && probe.color_bytes == 4ull * T * T) {
      probe.owner_written = harness.now();
    }
  };

  // Tile R + S's late responses are held until 64 clocks after tile R's last
  // writeback write. Tile R's buffer is released once it has been read, which
  // is before that write goes out.
  for (auto& lane : harness.lanes) {
    lane.observe = [&](int, const ShaderRequest& request, uint64_t now) {
      int tile = probe.tile_of(request);
      if (tile == probe.claiming - 1) probe.before_claim = now;
      if (tile == probe.claiming && !probe.first_claim) probe.first_claim = now;
      if (probe.late(request)) {
        if (!probe.first_late) probe.first_late = now;
        probe.last_late = now;
        probe.late_requests++;
      }
    };
    lane.returned = [&](int, const ShaderRequest& request, uint64_t now) {
      if (!probe.late(request)) return;
      probe.last_response = now;
      probe.late_responses++;
    };
    lane.release = [&](int, const ShaderRequest& request, uint64_t requested, uint64_t now) {
      if (!probe.late(request)) return true;
      if (now > requested + 20000) {
        probe.timed_out = true;
        return true;
      }
      return probe.owner_written && now >= probe.owner_written + 64;
    };
  }

  bool good = run_frames(test, {frame});
  harness.memory.write_check = check;
  for (auto& lane : harness.lanes) {
    lane.observe  = nullptr;
    lane.returned = nullptr;
    lane.release  = nullptr;
  }
  if (probe.timed_out) Log::error("review", format("tile %d was not written back within 20000 clocks", probe.owner));
  if (!probe.late_requests || probe.late_responses != probe.late_requests) {
    Log::error("review", format("tile %d had %llu late requests and %llu responses", probe.waiting,
                                static_cast<unsigned long long>(probe.late_requests),
                                static_cast<unsigned long long>(probe.late_responses)));
  }

  // A first request of tile R + 2S before the last late response of tile
  // R + S means that it claimed while the owner's late quads were in flight
  bool overlap = probe.first_claim && probe.first_claim < probe.last_response;
  printf("DR26 overlap %s: %s, load %d, tile %d first request at clock %llu, tile %d last late response at "
         "clock %llu\n",
         overlap ? "yes" : "no", store ? "STORE_DS" : "no store", load, probe.claiming,
         static_cast<unsigned long long>(probe.first_claim), probe.waiting,
         static_cast<unsigned long long>(probe.last_response));
  printf("  tile %d written back from clock %llu to %llu, tile %d late requests at clocks %llu to %llu, "
         "tile %d last request at clock %llu\n",
         probe.owner, static_cast<unsigned long long>(probe.first_write),
         static_cast<unsigned long long>(probe.owner_written), probe.waiting,
         static_cast<unsigned long long>(probe.first_late), static_cast<unsigned long long>(probe.last_late),
         probe.claiming - 1, static_cast<unsigned long long>(probe.before_claim));
  return good && !probe.timed_out && probe.late_responses == probe.late_requests;
}

// DR-26: tile R + 2S waits at its claim for the buffer that tile R releases,
// while tile R + S holds late quads whose shader responses are held back.
// The first frame stores no depth-stencil, because a store of the tile two
// back holds the claim until that tile's release, and the second frame
// repeats it with the store. The seed sets the load ahead of tile R + 2S, so
// that its first quad reaches the claim at different times around tile R's
// release.
bool review_dr26(TestContext& test) {
  static const int LOADS_LARGE[6] = {0, 3, 6, 8, 9, 10};
  static const int LOADS_SMALL[6] = {0, 1, 2, 3, 4, 5};
  int  step = static_cast<int>((test.seed + 5) % 6);
  int  load = build().small ? LOADS_SMALL[step] : LOADS_LARGE[step];
  if (!dr26_frame(test, false, 0, load)) return false;
  return dr26_frame(test, true, 1, load) && Log::errors() == 0;
}

}  // namespace

// ============================================================================
// Registry
// ============================================================================

const std::vector<TestEntry>& review_tests() {
  static const std::vector<TestEntry> list = {
      {"review_dr1", review_dr1, false},   {"review_dr4", review_dr4, false},
      {"review_dr5", review_dr5, false},   {"review_dr6", review_dr6, false},
      {"review_dr7", review_dr7, false},   {"review_dr7_apex", review_dr7_apex, false},
      {"review_dr8", review_dr8, false},   {"review_dr9", review_dr9, false},
      {"review_dr10", review_dr10, false}, {"review_dr16", review_dr16, false},
      {"review_dr17", review_dr17, false}, {"review_dr18", review_dr18, false},
      {"review_dr19", review_dr19, false}, {"review_dr20", review_dr20, false},
      {"review_dr21", review_dr21, false}, {"review_dr22", review_dr22, false},
      {"review_dr23", review_dr23, false}, {"review_dr24", review_dr24, false},
      {"review_dr25", review_dr25, false}, {"review_dr26", review_dr26, false},
  };
  return list;
}

}  // namespace tb
