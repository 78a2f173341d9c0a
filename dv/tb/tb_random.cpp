// ============================================================================
// tb_random.cpp : random frames at tile edges, large and sparse frames
// ============================================================================

#include <cmath>
#include <cstdio>

#include "tb_tests.h"

namespace tb {

namespace {

// ============================================================================
// Generators
// ============================================================================

// A point on a tile corner or edge of the target, on its far edge, or past
// it up to the 8191 limit of the stream
void edge_anchor(Random& random, const hy_ref::Desc& desc, double& x, double& y) {
  const int T       = build().tile_px;
  uint32_t  columns = desc.width / T + 1;
  uint32_t  rows    = desc.height / T + 1;
  x = T * static_cast<double>(random.below(columns + 1));
  y = T * static_cast<double>(random.below(rows + 1));
  switch (random.below(6)) {
    case 0: y = random.real() * desc.height; break;
    case 1: x = random.real() * desc.width; break;
    case 2: x = desc.width - random.real() * 1.5; break;
    case 3: y = desc.height - random.real() * 1.5; break;
    case 4: x = 8192.0 - random.real() * 2.0; break;
    default: break;
  }
  x += (random.real() - 0.5) * 0.4;
  y += (random.real() - 0.5) * 0.4;
}

// Slivers along and across tile edges, sub-sample and small triangles and
// zero-area ones, placed at an edge anchor
hy_ref::Beat edge_triangle(Random& random, const hy_ref::Desc& desc, uint32_t state) {
  const int T = build().tile_px;
  double    x, y;
  edge_anchor(random, desc, x, y);
  uint32_t z[3] = {random.below(1u << 24), random.below(1u << 24), random.below(1u << 24)};
  auto     near = [&random](double scale) { return (random.real() - 0.5) * scale; };
  switch (random.below(6)) {
    case 0: {
      double length = 1.0 + random.real() * 2 * T;
      double width  = 0.02 + random.real() * 0.3;
      if (random.chance(0.5)) {
        return triangle(x - length, y, z[0], x + length, y + near(width), z[1], x + near(1.0),
                        y + width, z[2], state);
      }
      return triangle(x, y - length, z[0], x + near(width), y + length, z[1], x + width,
                      y + near(1.0), z[2], state);
    }
    case 1: {
      double length = 1.0 + random.real() * T;
      double slant  = random.chance(0.5) ? 1.0 : -1.0;
      return triangle(x - length, y - slant * length, z[0], x + length, y + slant * length, z[1],
                      x + near(0.2), y + near(0.2), z[2], state);
    }
    case 2:
      return triangle(x, y, z[0], x + near(0.4), y + near(0.4), z[1], x + near(0.4), y + near(0.4),
                      z[2], state);
    case 3:
      return triangle(x, y, z[0], x + near(6), y + near(6), z[1], x + near(6), y + near(6), z[2],
                      state);
    case 4:
      return triangle(x, y, z[0], x + 2, y + 1, z[1], x + 4, y + 2, z[2], state);
    default:
      return triangle(x + near(3), y + near(3), z[0], x + near(3), y + near(3), z[1], x + near(3),
                      y + near(3), z[2], state);
  }
}

void random_descriptor(Random& random, hy_ref::Frame& frame) {
  frame.desc.rgb10a2     = random.chance(0.5);
  frame.desc.store_ds    = random.chance(0.5);
  frame.desc.clear_color = static_cast<uint32_t>(random.next());
  frame.desc.clear_ds    = static_cast<uint32_t>(random.next());
  for (auto& state : frame.states) state = random_state(random, true);
}

hy_ref::Frame edge_frame(Random& random, uint32_t width, uint32_t height, int triangles, int slot) {
  hy_ref::Frame frame = default_frame(width, height, slot);
  random_descriptor(random, frame);
  for (int index = 0; index < triangles; index++) {
    frame.beats.push_back(edge_triangle(random, frame.desc, random.below(64)));
  }
  close_packet(frame);
  return frame;
}

// A target at the build's maximum in one direction and one or two tile rows
// in the other. The depth-stencil store is left off, because it alone would
// take most of the run time at this size.
hy_ref::Frame maximum_frame(Random& random, bool wide, int triangles, int slot) {
  const uint32_t T    = static_cast<uint32_t>(build().tile_px);
  uint32_t       full = static_cast<uint32_t>(build().max_rt) - (random.chance(0.5) ? 0 : random.below(T));
  uint32_t       side = T / 2 + random.below(T);
  hy_ref::Frame  frame = edge_frame(random, wide ? full : side, wide ? side : full, triangles, slot);
  frame.desc.store_ds = false;
  return frame;
}

// ============================================================================
// Tests
// ============================================================================

// Edge triangles in a target at the build's maximum width (odd seeds) or
// height (even seeds), then in a small one, with no backpressure
bool test_random_edges(TestContext& test) {
  Random& random = test.harness.random;
  std::vector<hy_ref::Frame> frames;
  frames.push_back(maximum_frame(random, test.seed % 2 == 1, 400, 0));
  frames.push_back(edge_frame(random, 40 + random.below(200), 40 + random.below(200), 800, 1));
  return run_frames(test, frames);
}

// Several hundred pixels a side and thousands of triangles of every size,
// then a sparse frame at the build's maximum width or height, with random
// render states and random stalls on every port
bool test_random_large(TestContext& test) {
  Harness& harness = test.harness;
  Random&  random  = harness.random;
  randomize_backpressure(harness);
  for (auto& lane : harness.lanes) {
    lane.config().latency_min = 1 + static_cast<int>(random.below(40));
    lane.config().latency_max = lane.config().latency_min + 40 + static_cast<int>(random.below(160));
  }

  hy_ref::Frame frame = default_frame(200 + random.below(300), 200 + random.below(300), 0);
  random_descriptor(random, frame);
  int triangles = 1000 + static_cast<int>(random.below(1500));
  for (int index = 0; index < triangles; index++) {
    uint32_t state = random.below(64);
    double   pick  = random.real();
    if (pick < 0.2) {
      frame.beats.push_back(edge_triangle(random, frame.desc, state));
    } else if (pick < 0.5) {
      frame.beats.push_back(random_triangle(random, frame.desc, 0.2, 20, state));
    } else if (pick < 0.9) {
      frame.beats.push_back(random_triangle(random, frame.desc, 20, 600, state));
    } else if (pick < 0.98) {
      frame.beats.push_back(random_triangle(random, frame.desc, 600, 6000, state));
    } else {
      frame.beats.push_back(random_triangle(random, frame.desc, 20000, 120000, state, 64));
    }
    if (random.chance(0.02)) {
      hy_ref::Beat skip{};
      skip.no_triangle = true;
      skip.data[0]     = static_cast<uint32_t>(random.next());
      frame.beats.push_back(skip);
    }
  }
  close_packet(frame);

  hy_ref::Frame sparse = maximum_frame(random, test.seed % 2 == 1, 100, 1);
  return run_frames(test, {frame, sparse}, 0.1 + 0.4 * random.real());
}

}  // namespace

const std::vector<TestEntry>& random_tests() {
  static const std::vector<TestEntry> list = {
      {"random_edges", test_random_edges, false},
      {"random_large", test_random_large, false},
  };
  return list;
}

}  // namespace tb
