// ============================================================================
// tb_directed.cpp : directed cases for planted faults that survived
// ============================================================================

#include <algorithm>
#include <map>
#include <utility>
#include <vector>

#include "tb_tests.h"

namespace tb {

namespace {

// ============================================================================
// Register file
// ============================================================================

// An access whose address is not word aligned completes with PSLVERR and
// leaves every register as it was, in each decoded range
bool directed_apb_unaligned(TestContext& test) {
  Harness&   harness = test.harness;
  ApbDriver& apb     = harness.apb;
  Random&    random  = harness.random;
  const int  before  = Log::errors();

  auto expect_read = [&](uint32_t address, uint32_t mask, uint32_t want, const char* what) {
    apb.read(address, [=](uint32_t value, bool) {
      if ((value & mask) != want) {
        Log::error("register", format("%s at 0x%04x reads 0x%08x, expected 0x%08x", what, address,
                                      value & mask, want));
      }
    });
  };

  const uint32_t size_value  = static_cast<uint32_t>(random.next()) & 0x3FFF3FFFu;
  const uint32_t clear_value = static_cast<uint32_t>(random.next());
  const uint32_t state_word  = reg::STATE + 4 * (1 + random.below(500));
  const uint32_t state_value = static_cast<uint32_t>(random.next());
  apb.write(reg::RT_SIZE, size_value);
  apb.write(reg::CLEAR_COLOR, clear_value);
  apb.write(state_word, state_value);

  for (uint32_t offset = 1; offset < 4; offset++) {
    apb.write(reg::RT_SIZE + offset, ~size_value, true);
    apb.write(reg::CLEAR_COLOR + offset, ~clear_value, true);
    apb.write(state_word + offset, ~state_value, true);
    apb.read(reg::COUNTERS + 8 * reg::CNT_TRI_RECEIVED + offset, nullptr, true);
    apb.read(reg::RT_SIZE + offset, nullptr, true);
  }
  expect_read(reg::RT_SIZE, 0x3FFF3FFFu, size_value, "RT_SIZE after unaligned writes");
  expect_read(reg::CLEAR_COLOR, ~0u, clear_value, "CLEAR_COLOR after unaligned writes");
  expect_read(state_word, ~0u, state_value, "render state word after unaligned writes");
  if (!harness.run([&]() { return apb.idle(); }, 100000, "register accesses")) return false;
  return Log::errors() == before;
}

// ============================================================================
// Small triangles
// ============================================================================

// The model must draw some of the frame's triangles, or the case shows nothing
bool model_draws(const hy_ref::Frame& frame, const char* what) {
  hy_ref::Frame bare = default_frame(frame.desc.width, frame.desc.height, 0);
  close_packet(bare);
  if (hy_ref::run_frame(build().reference, frame).color !=
      hy_ref::run_frame(build().reference, bare).color) {
    return true;
  }
  Log::error("directed", format("the model draws none of the %s", what));
  return false;
}

// Slivers whose one sample lies exactly on an edge, on every side and in both
// windings, so the top-left rule alone decides whether a small triangle is
// listed and drawn
bool directed_edge_samples(TestContext& test) {
  Random&       random = test.harness.random;
  hy_ref::Frame frame  = default_frame(96, 64, 0);
  const double  across = 0.1;
  const double  along  = 0.2;
  const double  sx     = hy_ref::SAMPLE_X[0] / 16.0;
  const double  sy     = hy_ref::SAMPLE_Y[0] / 16.0;

  for (int index = 0; index < 64; index++) {
    double x    = random.below(94) + sx;
    double y    = random.below(62) + sy;
    double side = (index & 1) ? across : -across;
    double px[3], py[3];
    if (index & 2) {
      px[0] = x - along, py[0] = y;
      px[1] = x + along, py[1] = y;
      px[2] = x, py[2] = y + side;
    } else {
      px[0] = x, py[0] = y - along;
      px[1] = x, py[1] = y + along;
      px[2] = x + side, py[2] = y;
    }
    if (index & 4) std::swap(px[0], px[1]), std::swap(py[0], py[1]);
    frame.beats.push_back(triangle(px[0], py[0], 0x400000, px[1], py[1], 0x400000, px[2], py[2],
                                   0x400000, 0));
  }
  close_packet(frame);

  return model_draws(frame, "slivers") && run_frames(test, {frame});
}

// Triangles whose bounding box starts just after the last sample column of
// one tile and ends just before the first sample column of a later one, so
// both outer candidate columns miss and only the columns between hold work
bool directed_box_gaps(TestContext& test) {
  Random&       random = test.harness.random;
  const int     T      = build().tile_px;
  hy_ref::Frame frame  = default_frame(6 * T, 3 * T, 0);
  const double  inside = 0.1;

  for (int index = 0; index < 12; index++) {
    int    first = 1 + random.below(3);
    int    last  = first + 1 + random.below(5 - first);
    double x0    = first * T - inside;
    double x1    = last * T + inside;
    double y0    = random.real() * 2 * T;
    double y1    = y0 + 2 + random.real() * (3 * T - y0 - 2);
    double apex  = x0 + random.real() * (x1 - x0);
    if (index & 1) {
      frame.beats.push_back(triangle(x0, y0, 0x400000, x1, y0, 0x400000, apex, y1, 0x400000, 0));
    } else {
      frame.beats.push_back(triangle(apex, y0, 0x400000, x1, y1, 0x400000, x0, y1, 0x400000, 0));
    }
  }
  close_packet(frame);

  return model_draws(frame, "triangles") && run_frames(test, {frame});
}

// ============================================================================
// Blend side reads
// ============================================================================

// One tile whose upper half holds one-pixel triangles at the quads of bank 0
// (even quad column and row) and whose lower half is empty. The shader holds
// every response until the tile's last quad has been requested and then
// returns them in request order, so the quads blend in one burst that spans
// the tile's end token and the resolve of the lower half, and a resolve
// square waits on bank 0 for as long as the burst lasts. A quad on a cleared
// pixel need not read its destination, so when the tile holds more than one
// layer the first layer is returned at once and only later layers burst.
bool directed_side_read_wait(TestContext& test) {
  Harness&      harness = test.harness;
  const int     T       = build().tile_px;
  const int     quads   = 96;
  hy_ref::Frame frame   = default_frame(T, T, 0);
  frame.states[1]       = over_state();

  // Layers of distinct pixels, so most quads of the burst are independent
  const int layer = (T / 2 / 4) * (T / 4) * 4;
  const int early = layer < quads ? layer : 0;
  int       count = 0;
  while (count < quads) {
    for (int y = 0; y < T / 2 && count < quads; y += 4) {
      for (int x = 0; x < T && count < quads; x += 4) {
        for (int pixel = 0; pixel < 4 && count < quads; pixel++, count++) {
          frame.beats.push_back(square_cover(x + pixel % 2, y + pixel / 2, 0.5, 0, 1));
        }
      }
    }
  }
  close_packet(frame);
  if (!model_draws(frame, "one-pixel triangles")) return false;

  // Later layers at a pixel return after earlier ones, so that every
  // returned quad can blend at once
  const uint64_t expected  = hy_ref::run_frame(build().reference, frame).quads_rasterized;
  const uint64_t lanes     = harness.lanes.size();
  uint64_t       requested = 0;
  uint64_t       returned  = 0;
  uint64_t       refused   = 0;
  uint64_t       longest   = 0;
  std::map<uint32_t, uint64_t> order;
  Net                          read_valid{"col_rd_valid"};
  Net                          read_grant{"col_rd_grant"};
  shader_latency(harness, 1, 1);
  harness.on_cycle = [&](uint64_t) {
    refused = (read_valid.value() && read_grant.value() == 0) ? refused + 1 : 0;
    longest = std::max(longest, refused);
  };
  for (auto& lane : harness.lanes) {
    lane.observe  = [&](int, const ShaderRequest& request, uint64_t) { order[request.tag] = requested++; };
    lane.returned = [&](int, const ShaderRequest&, uint64_t) { returned++; };
    lane.release  = [&](int, const ShaderRequest& request, uint64_t since, uint64_t now) {
      const uint64_t position = order[request.tag];
      if (position < static_cast<uint64_t>(early)) return position < returned + lanes;
      return (requested >= expected && position < returned + lanes) || now - since > 5000;
    };
  }

  bool good = run_frames(test, {frame});
  harness.on_cycle = nullptr;
  for (auto& lane : harness.lanes) {
    lane.observe  = nullptr;
    lane.returned = nullptr;
    lane.release  = nullptr;
  }

  // The burst must keep a resolve read refused long enough to be forced
  const uint64_t needed = 8;
  printf("  longest run of refused resolve reads: %llu clocks\n",
         static_cast<unsigned long long>(longest));
  if (longest < needed) {
    Log::error("directed", format("no resolve read was refused for %llu clocks in a row",
                                  static_cast<unsigned long long>(needed)));
    good = false;
  }
  return good;
}

}  // namespace

// ============================================================================
// Registry
// ============================================================================

const std::vector<TestEntry>& directed_tests() {
  static const std::vector<TestEntry> list = {
      {"directed_apb_unaligned", directed_apb_unaligned, false},
      {"directed_edge_samples", directed_edge_samples, false},
      {"directed_box_gaps", directed_box_gaps, false},
      {"directed_side_read_wait", directed_side_read_wait, false},
  };
  return list;
}

}  // namespace tb
