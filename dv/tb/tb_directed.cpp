// ============================================================================
// tb_directed.cpp : directed cases for planted faults that survived
// ============================================================================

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

}  // namespace

// ============================================================================
// Registry
// ============================================================================

const std::vector<TestEntry>& directed_tests() {
  static const std::vector<TestEntry> list = {
      {"directed_apb_unaligned", directed_apb_unaligned, false},
      {"directed_edge_samples", directed_edge_samples, false},
      {"directed_box_gaps", directed_box_gaps, false},
  };
  return list;
}

}  // namespace tb
