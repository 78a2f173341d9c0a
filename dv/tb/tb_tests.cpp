// ============================================================================
// tb_tests.cpp : top-level functional tests
// ============================================================================

#include "tb_tests.h"

#include <algorithm>
#include <cmath>
#include <cstdio>

namespace tb {

// ============================================================================
// Generators
// ============================================================================

namespace {

uint32_t raw(double pixels) {
  double value = std::floor(pixels * 256.0 + 0.5);
  if (value < 0) value = 0;
  if (value > (1 << 21) - 1) value = (1 << 21) - 1;
  return static_cast<uint32_t>(value);
}

uint32_t random_depth(Random& random) { return random.below(1u << 24); }

}  // namespace

hy_ref::Beat triangle(double x0, double y0, uint32_t z0, double x1, double y1, uint32_t z1,
                      double x2, double y2, uint32_t z2, uint32_t state) {
  return hy_ref::triangle_beat(raw(x0), raw(y0), z0, raw(x1), raw(y1), z1, raw(x2), raw(y2), z2,
                               state);
}

// Three points in a box sized for the area, redrawn until the area fits
hy_ref::Beat random_triangle(Random& random, const hy_ref::Desc& desc, double min_area,
                             double max_area, uint32_t state, double margin) {
  for (int attempt = 0; attempt < 64; attempt++) {
    double target = min_area + random.real() * (max_area - min_area);
    double side   = std::sqrt(2.0 * target) * (1.0 + random.real());
    double cx     = -margin + random.real() * (desc.width + 2 * margin);
    double cy     = -margin + random.real() * (desc.height + 2 * margin);
    double x[3], y[3];
    for (int vertex = 0; vertex < 3; vertex++) {
      x[vertex] = cx + (random.real() - 0.5) * side;
      y[vertex] = cy + (random.real() - 0.5) * side;
    }
    double area = std::fabs((x[1] - x[0]) * (y[2] - y[0]) - (x[2] - x[0]) * (y[1] - y[0])) / 2;
    if (area >= min_area && area <= max_area) {
      return triangle(x[0], y[0], random_depth(random), x[1], y[1], random_depth(random), x[2],
                      y[2], random_depth(random), state);
    }
  }
  double cx = random.real() * desc.width;
  double cy = random.real() * desc.height;
  return triangle(cx, cy, random_depth(random), cx + 8, cy, random_depth(random), cx, cy + 8,
                  random_depth(random), state);
}

hy_ref::StateWords random_state(Random& random, bool allow_late) {
  hy_ref::State state{};
  state.depth_test  = random.chance(0.7);
  state.depth_func  = random.below(8);
  state.depth_write = random.chance(0.7);
  state.stencil_en  = random.chance(0.3);
  state.cull        = random.chance(0.2) ? random.range(1, 2) : 0;
  state.color_mask  = random.chance(0.8) ? 0xF : random.below(16);
  state.blend_en    = random.chance(0.5);
  state.eq_rgb      = random.below(5);
  state.eq_alpha    = random.below(5);
  state.src_rgb     = random.below(15);
  state.dst_rgb     = random.below(15);
  state.src_alpha   = random.below(15);
  state.dst_alpha   = random.below(15);
  for (auto* face : {&state.front, &state.back}) {
    face->func          = random.below(8);
    face->op_fail       = random.below(8);
    face->op_depth_fail = random.below(8);
    face->op_pass       = random.below(8);
    face->ref           = random.below(256);
    face->compare_mask  = random.chance(0.5) ? 0xFF : random.below(256);
    face->write_mask    = random.chance(0.5) ? 0xFF : random.below(256);
  }
  for (auto& channel : state.constant) channel = static_cast<uint16_t>(random.below(65536));
  if (allow_late) {
    state.shader_may_discard  = random.chance(0.25);
    state.shader_writes_depth = random.chance(0.15);
    state.discard_knob        = random.chance(0.5) ? 0 : random.below(101);
  }
  return hy_ref::encode_state(state);
}

void randomize_backpressure(Harness& harness) {
  AxiConfig& axi        = harness.memory.config();
  axi.aw_ready          = 0.3 + 0.6 * harness.random.real();
  axi.w_ready           = 0.3 + 0.6 * harness.random.real();
  axi.ar_ready          = 0.3 + 0.6 * harness.random.real();
  axi.read_latency_min  = 1;
  axi.read_latency_max  = 80;
  axi.write_latency_min = 1;
  axi.write_latency_max = 60;
  axi.r_gap             = 0.3;
  axi.b_gap             = 0.3;
  axi.interleave        = true;
  for (auto& lane : harness.lanes) lane.config().ready = 0.3 + 0.6 * harness.random.real();
  harness.apb.gap = 0.3;
}

uint64_t cycle_budget(const FrameCase& entry) {
  const hy_ref::Desc& desc = entry.frame.desc;
  uint64_t tiles  = tiles_x(desc) * tiles_y(desc);
  uint64_t passes = entry.heap_bound / desc.heap_size + 1;
  return 100000 + 400 * tiles + 8 * entry.expected.quads_rasterized +
         200 * entry.frame.beats.size() + (entry.single_pass ? 0 : 4000 * tiles * passes);
}

// Stage, push and stream every frame, then compare each with the model
bool run_frames(TestContext& test, const std::vector<hy_ref::Frame>& frames, double gap,
                bool counters) {
  Session&         session = test.session;
  std::vector<int> indices;
  uint64_t         budget = 0;
  for (const auto& frame : frames) {
    int index = session.add(frame);
    session.prepare_memory(index);
    indices.push_back(index);
    budget += cycle_budget(session.frames[index]);
  }
  for (int index : indices) {
    session.stage(index);
    session.send(index, gap);
  }
  bool good = session.wait_frames(static_cast<uint32_t>(session.frames.size()), budget);
  if (!good && !session.check_on_hang) return false;
  for (int index : indices) {
    const FrameCase& entry = session.frames[index];
    printf("  frame %d: %ux%u, %zu beats, %llu quads in the model, %s\n", index,
           entry.frame.desc.width, entry.frame.desc.height, entry.frame.beats.size(),
           static_cast<unsigned long long>(entry.expected.quads_rasterized),
           entry.single_pass ? "one pass" : "heap exhaustion expected");
    good &= session.check(index);
  }
  if (counters) good &= session.check_counters(indices);
  return good;
}

// ============================================================================
// Directed tests
// ============================================================================

namespace {

bool test_single(TestContext& test) {
  hy_ref::Frame frame = default_frame(64, 64);
  frame.beats.push_back(triangle(5.3, 7.1, 0x200000, 50.2, 12.7, 0x400000, 20.5, 60.9, 0x600000, 0));
  close_packet(frame);
  return run_frames(test, {frame});
}

// Packets with no triangle: every tile is written by the clear path
bool test_empty(TestContext& test) {
  hy_ref::Frame plain = default_frame(64, 64, 0);
  close_packet(plain);
  hy_ref::Frame stored = default_frame(100, 40, 1);
  stored.desc.store_ds    = true;
  stored.desc.rgb10a2     = true;
  stored.desc.clear_color = 0xC0FFEE11u;
  stored.desc.clear_ds    = 0x7E654321u;
  close_packet(stored);
  return run_frames(test, {plain, stored});
}

// Jittered grid, drawn once additively and once with an EQUAL depth test
bool test_mesh(TestContext& test) {
  Random&       random = test.harness.random;
  hy_ref::Frame frame  = default_frame(96, 80);
  hy_ref::State add{};
  add.color_mask  = 0xF;
  add.blend_en    = true;
  add.src_rgb     = 12;
  add.dst_rgb     = 1;
  add.src_alpha   = 12;
  add.dst_alpha   = 1;
  add.constant[3] = 0x1800;
  add.depth_test  = true;
  add.depth_func  = 7;
  add.depth_write = true;
  frame.states[1] = hy_ref::encode_state(add);
  hy_ref::State equal{};
  equal.color_mask  = 0xA;
  equal.depth_test  = true;
  equal.depth_func  = 2;
  frame.states[2] = hy_ref::encode_state(equal);

  const int columns = 9, rows = 8;
  double    vx[rows + 1][columns + 1], vy[rows + 1][columns + 1];
  uint32_t  vz[rows + 1][columns + 1];
  for (int row = 0; row <= rows; row++) {
    for (int column = 0; column <= columns; column++) {
      vx[row][column] = -3 + column * 11.3 + (column % columns ? random.real() * 6 - 3 : 0);
      vy[row][column] = -2 + row * 10.7 + (row % rows ? random.real() * 6 - 3 : 0);
      vz[row][column] = 0x100000 + random.below(0xE00000);
    }
  }
  for (uint32_t state : {1u, 2u}) {
    for (int row = 0; row < rows; row++) {
      for (int column = 0; column < columns; column++) {
        int  a = row, b = column;
        bool flip = (row + column) % 2;
        double x00 = vx[a][b], y00 = vy[a][b], x10 = vx[a][b + 1], y10 = vy[a][b + 1];
        double x01 = vx[a + 1][b], y01 = vy[a + 1][b], x11 = vx[a + 1][b + 1], y11 = vy[a + 1][b + 1];
        uint32_t z00 = vz[a][b], z10 = vz[a][b + 1], z01 = vz[a + 1][b], z11 = vz[a + 1][b + 1];
        if (flip) {
          frame.beats.push_back(triangle(x00, y00, z00, x10, y10, z10, x11, y11, z11, state));
          frame.beats.push_back(triangle(x00, y00, z00, x11, y11, z11, x01, y01, z01, state));
        } else {
          frame.beats.push_back(triangle(x00, y00, z00, x10, y10, z10, x01, y01, z01, state));
          frame.beats.push_back(triangle(x10, y10, z10, x11, y11, z11, x01, y01, z01, state));
        }
      }
    }
  }

  // Fans that meet inside quads on a tile corner
  int    corner = build().tile_px;
  double cx = corner + 0.37, cy = corner - 0.61;
  for (int spoke = 0; spoke < 12; spoke++) {
    double a0 = spoke * 2 * M_PI / 12, a1 = (spoke + 1) * 2 * M_PI / 12;
    frame.beats.push_back(triangle(cx, cy, 0x300000, cx + 9 * std::cos(a0), cy + 9 * std::sin(a0),
                                   0x300000, cx + 9 * std::cos(a1), cy + 9 * std::sin(a1), 0x300000,
                                   1));
  }
  close_packet(frame);
  return run_frames(test, {frame});
}

// Zero-area, sub-sample and edge-of-range triangles
bool test_degenerate(TestContext& test) {
  Random&       random = test.harness.random;
  const int     T      = build().tile_px;
  hy_ref::Frame corner = default_frame(5 * T, 3 * T);
  hy_ref::State blend{};
  blend.color_mask = 0xF;
  blend.blend_en   = true;
  blend.src_rgb    = 1;
  blend.dst_rgb    = 1;
  blend.src_alpha  = 1;
  blend.dst_alpha  = 7;
  corner.states[3] = hy_ref::encode_state(blend);
  for (int ty = 1; ty < 3; ty++) {
    for (int tx = 1; tx < 5; tx++) {
      double x = tx * T, y = ty * T;
      uint32_t state = (tx + ty) % 2 ? 3 : 0;
      corner.beats.push_back(triangle(x - 0.3, y - 0.3, 1000, x + 0.3, y - 0.3, 2000, x, y + 0.3, 3000, state));
      corner.beats.push_back(triangle(x - 1.0, y - 1.0, 5, x + 1.0, y + 1.0, 5, x + 0.5, y + 0.5, 5, state));
      corner.beats.push_back(triangle(x - 0.7, y - 0.69, 77, x - 0.65, y - 0.69, 77, x - 0.66, y - 0.6, 77, state));
      corner.beats.push_back(triangle(x - 0.69, y - 0.81, 9, x - 0.6, y - 0.81, 9, x - 0.69, y - 0.75, 9, state));
      corner.beats.push_back(triangle(x + 0.1875, y + 0.0625, 50, x + 0.25, y + 0.25, 60, x + 0.125, y + 0.25, 70, state));
      corner.beats.push_back(triangle(x - 0.02, y - 40, 80, x + 0.02, y - 40, 80, x + 0.02, y + 40, 80, state));
      corner.beats.push_back(triangle(x - 30, y + 0.2, 90, x + 30, y + 0.2, 90, x + 30, y + 0.21, 90, state));
      for (int repeat = 0; repeat < 3; repeat++) {
        double ox = x + random.real() * 2 - 1, oy = y + random.real() * 2 - 1;
        corner.beats.push_back(triangle(ox, oy, random_depth(random), ox + random.real() * 0.6, oy + random.real() * 0.1,
                                        random_depth(random), ox + random.real() * 0.2, oy + random.real() * 0.6,
                                        random_depth(random), state));
      }
    }
  }
  hy_ref::Beat malformed = triangle(3, 3, 0, 9, 3, 0, 3, 9, 0, 0);
  malformed.data[6] = (malformed.data[6] & 0x00FFFFFFu) | (70u << 24);
  corner.beats.push_back(malformed);
  close_packet(corner);

  // One tile row as wide as the build allows, with vertices up to 8191.996
  uint32_t      width = static_cast<uint32_t>(build().max_rt);
  hy_ref::Frame edge  = default_frame(width, T, 1);
  double        top   = 8191.996;
  double        right = width - 0.004;
  edge.beats.push_back(triangle(right - 20, 2, 100, right, 2, 100, right, T - 2, 100, 0));
  edge.beats.push_back(triangle(right - 0.3, T - 0.3, 5, right, T - 0.3, 5, right, T - 0.001, 5, 0));
  edge.beats.push_back(triangle(top - 40, 0.5, 5, top, 0.5, 5, top, 9, 5, 0));
  edge.beats.push_back(triangle(0.5, 1, 300, top, 1.5, 300, top, 3, 300, 0));
  edge.beats.push_back(triangle(width - 9.5, 1, 700, top, T - 1.0, 700, width - 9.5, top, 700, 0));
  edge.beats.push_back(hy_ref::triangle_beat((1u << 21) - 256, 256, 4, 1u << 21, 512, 4, (1u << 21) - 256, 2048, 4, 0));
  edge.beats.push_back(hy_ref::triangle_beat(256, (1u << 21), 4, 512, 512, 4, 256, 2048, 4, 0));
  edge.beats.push_back(hy_ref::triangle_beat(256, 256, 4, 512, 512, 4, 1024, 1024, 4, 0));
  for (int index = 0; index < 6; index++) {
    double x = T * (1 + random.below(width / T - 2)) + (random.real() - 0.5) * 0.4;
    edge.beats.push_back(triangle(x, 0.1, 9, x + 0.3, T - 0.2, 9, x - 0.25, T * 0.5, 9, 3));
  }
  edge.states[3] = corner.states[3];
  close_packet(edge);
  return run_frames(test, {corner, edge});
}

// Targets whose size is not a multiple of the tile
bool test_borders(TestContext& test) {
  Random&                    random = test.harness.random;
  const int                  T      = build().tile_px;
  std::vector<hy_ref::Frame> frames;
  const uint32_t sizes[][2] = {{static_cast<uint32_t>(2 * T + 13), static_cast<uint32_t>(T + 13)},
                               {1, 1},
                               {static_cast<uint32_t>(T + 1), 3}};
  int slot = 0;
  for (const auto& size : sizes) {
    hy_ref::Frame frame = default_frame(size[0], size[1], slot++);
    frame.desc.store_ds = true;
    frame.desc.clear_ds = 0x3C123456u;
    hy_ref::State state{};
    state.color_mask  = 0xF;
    state.depth_test  = true;
    state.depth_func  = 1;
    state.depth_write = true;
    state.stencil_en  = true;
    state.front       = {7, 0, 0, 3, 0, 0xFF, 0xFF};
    state.back        = {7, 0, 0, 6, 0, 0xFF, 0x0F};
    frame.states[5]   = hy_ref::encode_state(state);
    double w = size[0], h = size[1];
    frame.beats.push_back(triangle(-5, -5, 0x800000, w + 7, -3, 0x700000, -4, h + 9, 0x900000, 5));
    frame.beats.push_back(triangle(w + 7, -3, 0x700000, w + 8, h + 8, 0x100000, -4, h + 9, 0x900000, 5));
    for (int index = 0; index < 20; index++) {
      frame.beats.push_back(random_triangle(random, frame.desc, 4, 300, 5, 6));
    }
    close_packet(frame);
    frames.push_back(frame);
  }
  return run_frames(test, frames);
}

// Every depth function and every stencil operation on both faces
bool test_depth_stencil(TestContext& test) {
  Random&       random = test.harness.random;
  hy_ref::Frame frame  = default_frame(80, 72);
  frame.desc.store_ds  = true;
  frame.desc.clear_ds  = 0x5A800000u;
  for (uint32_t index = 0; index < 64; index++) {
    hy_ref::State state{};
    state.color_mask  = 0xF;
    state.depth_test  = index % 16 != 15;
    state.depth_func  = index % 8;
    state.depth_write = (index / 8) % 2;
    state.stencil_en  = index >= 16;
    state.front = {(index / 2) % 8, index % 8, (index + 3) % 8, (index + 5) % 8, random.below(256),
                   index % 3 ? 0xFFu : random.below(256), index % 5 ? 0xFFu : random.below(256)};
    state.back = {(index / 2 + 3) % 8, (index + 6) % 8, (index + 1) % 8, (index + 2) % 8,
                  random.below(256), 0xFF, index % 4 ? 0xFFu : random.below(256)};
    frame.states[index] = hy_ref::encode_state(state);
  }
  for (int index = 0; index < 160; index++) {
    frame.beats.push_back(random_triangle(random, frame.desc, 40, 900, index % 64, 4));
  }
  close_packet(frame);
  return run_frames(test, {frame});
}

// Every equation and factor, on both color formats
bool blend_frame(TestContext& test, bool rgb10a2) {
  Random&       random = test.harness.random;
  hy_ref::Frame frame  = default_frame(72, 64);
  frame.desc.rgb10a2    = rgb10a2;
  frame.desc.clear_color = rgb10a2 ? 0x9F5A3C21u : 0x7F406080u;
  for (uint32_t index = 0; index < 64; index++) {
    hy_ref::State state{};
    state.color_mask = 0xF;
    state.blend_en   = index != 63;
    state.eq_rgb     = index % 5;
    state.eq_alpha   = (index / 5) % 5;
    state.src_rgb    = index % 15;
    state.dst_rgb    = (index * 7 + 3) % 15;
    state.src_alpha  = (index * 11 + 5) % 15;
    state.dst_alpha  = (index / 4) % 15;
    for (auto& channel : state.constant) channel = static_cast<uint16_t>(random.below(65536));
    frame.states[index] = hy_ref::encode_state(state);
  }
  for (int index = 0; index < 192; index++) {
    frame.beats.push_back(random_triangle(random, frame.desc, 60, 1200, index % 64, 4));
  }
  close_packet(frame);
  return run_frames(test, {frame});
}

bool test_blend_rgba8(TestContext& test) { return blend_frame(test, false); }
bool test_blend_rgb10a2(TestContext& test) { return blend_frame(test, true); }

bool test_write_masks(TestContext& test) {
  Random&       random = test.harness.random;
  hy_ref::Frame frame  = default_frame(64, 48);
  frame.desc.rgb10a2 = (test.seed & 1) != 0;
  for (uint32_t index = 0; index < 32; index++) {
    hy_ref::State state{};
    state.color_mask = index % 16;
    state.blend_en   = index >= 16;
    state.src_rgb    = 6;
    state.dst_rgb    = 7;
    state.src_alpha  = 1;
    state.dst_alpha  = 1;
    frame.states[index] = hy_ref::encode_state(state);
  }
  for (int index = 0; index < 96; index++) {
    frame.beats.push_back(random_triangle(random, frame.desc, 50, 900, index % 32, 4));
  }
  close_packet(frame);
  return run_frames(test, {frame});
}

bool test_overdraw(TestContext& test) {
  Random&       random = test.harness.random;
  hy_ref::Frame frame  = default_frame(96, 96);
  frame.desc.store_ds = true;
  hy_ref::State state{};
  state.color_mask  = 0xF;
  state.depth_test  = true;
  state.depth_func  = 1;
  state.depth_write = true;
  frame.states[0] = hy_ref::encode_state(state);
  state.depth_func = 3;
  state.blend_en   = true;
  state.src_rgb    = 6;
  state.dst_rgb    = 7;
  frame.states[1] = hy_ref::encode_state(state);
  for (int index = 0; index < 260; index++) {
    frame.beats.push_back(random_triangle(random, frame.desc, 30, 700, index % 5 == 0, 4));
  }
  close_packet(frame);
  return run_frames(test, {frame});
}

bool test_late_shader(TestContext& test) {
  Random&       random = test.harness.random;
  hy_ref::Frame frame  = default_frame(64, 64);
  frame.desc.store_ds = true;
  for (uint32_t index = 0; index < 16; index++) {
    hy_ref::State state{};
    state.color_mask          = 0xF;
    state.depth_test          = true;
    state.depth_func          = index % 2 ? 1 : 3;
    state.depth_write         = true;
    state.stencil_en          = index % 4 == 3;
    state.front               = {7, 0, 0, 3, 0, 0xFF, 0xFF};
    state.back                = {7, 0, 0, 4, 0, 0xFF, 0xFF};
    state.shader_may_discard  = index % 3 != 0;
    state.shader_writes_depth = index % 5 == 1;
    state.discard_knob        = index % 7 == 0 ? 60 : 0;
    state.blend_en            = index % 2;
    state.src_rgb             = 6;
    state.dst_rgb             = 7;
    frame.states[index] = hy_ref::encode_state(state);
  }
  // Some triangles repeat at once with another state, so returns for one pixel race
  for (int index = 0; index < 140; index++) {
    hy_ref::Beat beat = random_triangle(random, frame.desc, 16, 500, random.below(16), 2);
    frame.beats.push_back(beat);
    if (index % 3 == 0) {
      hy_ref::Beat twin = beat;
      twin.data[6] = (twin.data[6] & 0x00FFFFFFu) | (static_cast<uint32_t>(random.below(16) * 2) % 16 << 24);
      frame.beats.push_back(twin);
    }
  }
  close_packet(frame);
  return run_frames(test, {frame});
}

// Backgrounds binned per group, with tile-level triangles on top
bool test_group_level(TestContext& test) {
  Random&       random = test.harness.random;
  const int     T      = build().tile_px;
  hy_ref::Frame frame  = default_frame(6 * T + 5, 5 * T + 3);
  double        w = frame.desc.width, h = frame.desc.height;
  hy_ref::State state{};
  state.color_mask  = 0xF;
  state.depth_test  = true;
  state.depth_func  = 3;
  state.depth_write = true;
  state.blend_en    = true;
  state.src_rgb     = 6;
  state.dst_rgb     = 7;
  frame.states[0] = hy_ref::encode_state(state);
  frame.beats.push_back(triangle(0, 0, 0xF00000, w, 0, 0xF00000, 0, h, 0xF00000, 0));
  frame.beats.push_back(triangle(w, 0, 0xF00000, w, h, 0xF00000, 0, h, 0xF00000, 0));
  for (int index = 0; index < 40; index++) {
    frame.beats.push_back(random_triangle(random, frame.desc, 20, 400, 0, 2));
    if (index % 10 == 0) frame.beats.push_back(random_triangle(random, frame.desc, 4000, 20000, 0, 2));
  }
  close_packet(frame);
  hy_ref::Frame only = default_frame(9 * T, 4 * T, 1);
  only.beats.push_back(triangle(-1, -1, 0x400000, 9 * T + 1, -1, 0x400000, -1, 4 * T + 1, 0x400000, 0));
  only.beats.push_back(triangle(9 * T + 1, -1, 0x400000, 9 * T + 1, 4 * T + 1, 0x400000, -1, 4 * T + 1, 0x400000, 0));
  close_packet(only);
  return run_frames(test, {frame, only});
}

// Heap exhaustion forces partial renders with spills and reloads
bool test_exhaustion(TestContext& test) {
  Random&                    random = test.harness.random;
  std::vector<hy_ref::Frame> frames;
  for (int slot = 0; slot < 2; slot++) {
    hy_ref::Frame frame = default_frame(96, 64, slot);
    frame.desc.store_ds  = true;
    frame.desc.heap_size = slot == 0 ? 192 : 1024;
    for (uint32_t index = 0; index < 8; index++) {
      hy_ref::State state{};
      state.color_mask  = 0xF;
      state.depth_test  = true;
      state.depth_func  = 1 + index % 3;
      state.depth_write = true;
      state.stencil_en  = index % 2;
      state.front       = {7, 0, 0, 3, 0, 0xFF, 0xFF};
      state.back        = {7, 0, 0, 6, 0, 0xFF, 0xFF};
      state.blend_en    = index >= 4;
      state.src_rgb     = 6;
      state.dst_rgb     = 7;
      frame.states[index] = hy_ref::encode_state(state);
    }
    for (int index = 0; index < (slot == 0 ? 12 : 60); index++) {
      frame.beats.push_back(random_triangle(random, frame.desc, 30, slot == 0 ? 300 : 1500,
                                            random.below(8), 4));
    }
    close_packet(frame);
    frames.push_back(frame);
  }
  return run_frames(test, frames);
}

bool test_store_ds_empty(TestContext& test) {
  const int     T     = build().tile_px;
  hy_ref::Frame frame = default_frame(4 * T + 7, 3 * T + 9);
  frame.desc.store_ds = true;
  frame.desc.clear_ds = 0xA5123456u;
  hy_ref::State state{};
  state.color_mask  = 0xF;
  state.depth_test  = true;
  state.depth_func  = 7;
  state.depth_write = true;
  state.stencil_en  = true;
  state.front       = {7, 0, 0, 2, 0x33, 0xFF, 0xFF};
  state.back        = state.front;
  frame.states[0] = hy_ref::encode_state(state);
  frame.beats.push_back(triangle(T + 2, T + 3, 0x111111, 2 * T - 3, T + 5, 0x222222, T + 6, 2 * T - 1, 0x333333, 0));
  close_packet(frame);
  hy_ref::Frame empty = default_frame(2 * T + 1, T + 1, 1);
  empty.desc.store_ds = true;
  empty.desc.clear_ds = 0x01ABCDEFu;
  close_packet(empty);
  return run_frames(test, {frame, empty});
}

// The next frame's states are staged and pushed while the first renders
bool test_two_frames(TestContext& test) {
  Harness&      harness = test.harness;
  Session&      session = test.session;
  Random&       random  = harness.random;
  hy_ref::Frame first   = default_frame(128, 96, 0);
  hy_ref::Frame second  = default_frame(96, 64, 1);
  second.desc.rgb10a2   = true;
  for (uint32_t index = 0; index < 64; index++) {
    first.states[index]  = random_state(random, false);
    second.states[index] = random_state(random, true);
  }
  for (int index = 0; index < 220; index++) {
    first.beats.push_back(random_triangle(random, first.desc, 40, 900, random.below(64)));
  }
  for (int index = 0; index < 120; index++) {
    second.beats.push_back(random_triangle(random, second.desc, 40, 900, random.below(64)));
  }
  close_packet(first);
  close_packet(second);

  int a = session.add(first);
  int b = session.add(second);
  session.prepare_memory(a);
  session.prepare_memory(b);
  session.stage(a);
  session.send(a);
  if (!harness.run([&]() { return harness.stream.idle() && harness.apb.idle(); },
                   cycle_budget(session.frames[a]), "first packet accepted")) {
    return false;
  }

  // Staging now overlaps the first frame's render
  session.stage(b);
  session.send(b);
  hy_ref::StateWords garbage[64];
  for (auto& state : garbage) state = random_state(random, true);
  session.stage_states(garbage);
  bool good = session.wait_frames(2, cycle_budget(session.frames[a]) + cycle_budget(session.frames[b]));
  if (!good) return false;
  good &= session.check(a);
  good &= session.check(b);
  return good;
}

// Performance counters against the model's counts over two frames
bool test_counters(TestContext& test) {
  Random&                    random = test.harness.random;
  std::vector<hy_ref::Frame> frames;
  for (int slot = 0; slot < 2; slot++) {
    hy_ref::Frame frame = default_frame(96 + 32 * slot, 80, slot);
    for (uint32_t index = 0; index < 64; index++) frame.states[index] = random_state(random, false);
    for (int index = 0; index < 150; index++) {
      double size = random.chance(0.05) ? 20000 : random.chance(0.3) ? 10 : 500;
      frame.beats.push_back(random_triangle(random, frame.desc, 0.3, size, random.below(64)));
    }
    hy_ref::Beat malformed = triangle(3, 3, 0, 9, 3, 0, 3, 9, 0, 0);
    malformed.data[6] = (malformed.data[6] & 0x00FFFFFFu) | (99u << 24);
    frame.beats.push_back(malformed);
    frame.beats.push_back(triangle(5, 5, 0, 9, 9, 0, 13, 13, 0, 0));
    close_packet(frame);
    frames.push_back(frame);
  }
  return run_frames(test, frames, 0.0, true);
}

// Random frames with random backpressure on every port
bool test_backpressure(TestContext& test) {
  Random& random = test.harness.random;
  randomize_backpressure(test.harness);
  std::vector<hy_ref::Frame> frames;
  for (int slot = 0; slot < 2; slot++) {
    hy_ref::Frame frame = default_frame(80 + 17 * slot, 72, slot);
    frame.desc.store_ds = slot == 1;
    for (uint32_t index = 0; index < 64; index++) frame.states[index] = random_state(random, true);
    for (int index = 0; index < 150; index++) {
      frame.beats.push_back(random_triangle(random, frame.desc, 10, 800, random.below(64)));
    }
    close_packet(frame);
    frames.push_back(frame);
  }
  return run_frames(test, frames, 0.5);
}

bool test_random(TestContext& test) {
  Random& random = test.harness.random;
  if (random.chance(0.5)) randomize_backpressure(test.harness);
  std::vector<hy_ref::Frame> frames;
  int count = 1 + static_cast<int>(random.below(2));
  for (int slot = 0; slot < count; slot++) {
    uint32_t      width  = 16 + random.below(130);
    uint32_t      height = 16 + random.below(100);
    hy_ref::Frame frame  = default_frame(width, height, slot);
    frame.desc.rgb10a2     = random.chance(0.5);
    frame.desc.store_ds    = random.chance(0.5);
    frame.desc.clear_color = static_cast<uint32_t>(random.next());
    frame.desc.clear_ds    = static_cast<uint32_t>(random.next());
    if (random.chance(0.25)) frame.desc.heap_size = 192 + 64 * random.below(40);
    for (uint32_t index = 0; index < 64; index++) frame.states[index] = random_state(random, true);
    int triangles = static_cast<int>(random.below(200));
    for (int index = 0; index < triangles; index++) {
      double size = random.chance(0.1) ? 5000 : random.chance(0.3) ? 20 : 400;
      frame.beats.push_back(random_triangle(random, frame.desc, 0.5, size, random.below(64)));
      if (random.chance(0.05)) {
        hy_ref::Beat skip{};
        skip.no_triangle = true;
        skip.data[0]     = static_cast<uint32_t>(random.next());
        frame.beats.push_back(skip);
      }
    }
    close_packet(frame);
    frames.push_back(frame);
  }
  return run_frames(test, frames, random.real() * 0.5);
}

// ============================================================================
// Registers and reset
// ============================================================================

bool test_registers(TestContext& test) {
  Harness& harness = test.harness;
  Session& session = test.session;
  ApbDriver& apb   = harness.apb;
  int before = Log::errors();

  auto expect_read = [&](uint32_t address, uint32_t mask, uint32_t want, const std::string& what) {
    apb.read(address, [=](uint32_t value, bool) {
      if ((value & mask) != want) {
        Log::error("register", format("%s 0x%08x, expected 0x%08x", what.c_str(), value & mask, want));
      }
    });
  };
  expect_read(reg::ID, ~0u, 0x48595442u, "ID");
  expect_read(reg::VERSION, 0xFF01FFFFu,
              (static_cast<uint32_t>(build().tile_px) << 24) | (build().small ? 1u << 16 : 0) | 0x0100,
              "VERSION");
  expect_read(reg::STATUS, 0x7F, 0, "STATUS out of reset");
  expect_read(reg::FRAMES_DONE, ~0u, 0, "FRAMES_DONE out of reset");
  const uint32_t defined[][2] = {
      {reg::RT_SIZE, 0x3FFF3FFFu},      {reg::FORMAT, 0x3u},
      {reg::COLOR_BASE_LO, ~0u},        {reg::COLOR_BASE_HI, 0xFFu},
      {reg::COLOR_STRIDE, ~0u},         {reg::DS_BASE_LO, ~0u},
      {reg::DS_BASE_HI, 0xFFu},         {reg::SPILL_BASE_LO, ~0u},
      {reg::SPILL_BASE_HI, 0xFFu},      {reg::HEAP_BASE_LO, ~0u},
      {reg::HEAP_BASE_HI, 0xFFu},       {reg::HEAP_SIZE, ~0u},
      {reg::TILE_HDR_LO, ~0u},          {reg::TILE_HDR_HI, 0xFFu},
      {reg::GROUP_HDR_LO, ~0u},         {reg::GROUP_HDR_HI, 0xFFu},
      {reg::CLEAR_COLOR, ~0u},          {reg::CLEAR_DS, ~0u},
  };
  for (const auto& item : defined) {
    uint32_t value = static_cast<uint32_t>(harness.random.next());
    apb.write(item[0], value);
    expect_read(item[0], item[1], value & item[1], format("register 0x%03x", item[0]));
  }
  for (uint32_t word : {0u, 9u, 255u, 511u}) {
    apb.write(reg::STATE + 4 * word, 0xC0DE0000u + word);
    expect_read(reg::STATE + 4 * word, ~0u, 0xC0DE0000u + word, "render state word");
  }
  apb.write(reg::ID, 0, true);
  apb.read(0x024, nullptr, true);
  apb.write(0x800, 1, true);

  // Invalid descriptor, then four frames that wait for their packets
  hy_ref::Frame bad = default_frame(64, 64);
  bad.desc.heap_size = 128;
  int bad_index = session.add(bad);
  session.stage(bad_index, false);
  apb.write(reg::FRAME_PUSH, 1, true, 80);
  expect_read(reg::ERR_STATUS, 1u << 5, 1u << 5, "ERR_STATUS.PUSH");
  apb.write(reg::ERR_STATUS, 1u << 5);
  expect_read(reg::ERR_STATUS, 1u << 5, 0, "ERR_STATUS.PUSH after clear");
  apb.write(reg::IRQ_ENABLE, 1);
  if (!harness.run([&]() { return apb.idle(); }, 100000, "register accesses")) return false;
  session.forget_staging();

  std::vector<int> indices;
  for (int slot = 1; slot <= 4; slot++) {
    hy_ref::Frame frame = default_frame(8 * slot + 3, 20, slot);
    frame.beats.push_back(triangle(1, 1, 5, 30, 2, 5, 2, 19, 5, 0));
    close_packet(frame);
    int index = session.add(frame);
    session.prepare_memory(index);
    session.stage(index);
    indices.push_back(index);
  }
  apb.write(reg::FRAME_PUSH, 1, true, 80);
  expect_read(reg::STATUS, 0x70, 4u << 4, "STATUS.QUEUE_LEVEL with four frames");
  if (!harness.run([&]() { return apb.idle(); }, 100000, "frame pushes")) return false;
  if (harness.irq) Log::error("register", "interrupt before any frame was done");
  for (int index : indices) session.send(index);
  session.frames_done = 0;
  bool good = session.wait_frames(4, 400000);
  if (good) {
    harness.run([&]() { return apb.idle(); }, 1000, "idle bus");
    if (!harness.irq) Log::error("register", "no interrupt after FRAME_DONE");
    expect_read(reg::IRQ_STATUS, 1, 1, "IRQ_STATUS.FRAME_DONE");
    apb.write(reg::IRQ_STATUS, 1);
    expect_read(reg::IRQ_STATUS, 1, 0, "IRQ_STATUS after clear");
    harness.run([&]() { return apb.idle(); }, 1000, "interrupt clear");
    for (int step = 0; step < 4; step++) harness.step();
    if (harness.irq) Log::error("register", "interrupt still high after W1C");
    for (int index : indices) good &= session.check(index);
  }
  return good && Log::errors() == before;
}

uint64_t lane_requests(const Harness& harness) {
  uint64_t total = 0;
  for (const auto& lane : harness.lanes) total += lane.requests();
  return total;
}

// Reset in the middle of a frame, then a fresh frame
bool test_reset(TestContext& test) {
  Harness& harness = test.harness;
  Session& session = test.session;
  Random&  random  = harness.random;
  harness.memory.config().write_latency_min = 20;
  harness.memory.config().write_latency_max = 90;

  hy_ref::Frame doomed = default_frame(128, 96, 0);
  for (uint32_t index = 0; index < 64; index++) doomed.states[index] = random_state(random, true);
  for (int index = 0; index < 200; index++) {
    doomed.beats.push_back(random_triangle(random, doomed.desc, 40, 900, random.below(64)));
  }
  close_packet(doomed);
  int first = session.add(doomed);
  session.prepare_memory(first);
  session.stage(first);
  session.send(first);

  // The seed picks the phase the reset lands in
  int         phase   = static_cast<int>(test.seed % 3);
  uint64_t    trigger = 20 + random.below(200);
  const char* names[] = {"binning", "shading", "writeback"};
  bool        reached = harness.run(
      [&]() {
        if (phase == 0) return harness.stream.accepted > trigger;
        if (phase == 1) {
          int in_flight = 0;
          for (const auto& lane : harness.lanes) in_flight += lane.in_flight();
          return lane_requests(harness) > trigger && in_flight > 4;
        }
        return harness.memory.stats().writeback_beats > 4 * trigger &&
               harness.memory.writes_outstanding() > 0;
      },
      cycle_budget(session.frames[first]), format("%s traffic before the reset", names[phase]));
  if (!reached) return false;
  printf("  reset during %s at clock %llu with %d reads and %d writes outstanding\n", names[phase],
         static_cast<unsigned long long>(harness.now()), harness.memory.reads_outstanding(),
         harness.memory.writes_outstanding());
  harness.stream.reset();
  harness.apb.reset();
  session.frames_done = 0;

  // A read queued now reaches the bus in the first clock after reset
  harness.apb.read(reg::ID, [](uint32_t value, bool) {
    if (value != 0x48595442u) Log::error("reset", format("ID 0x%08x read right after reset", value));
  });
  harness.reset(5);

  hy_ref::Frame fresh = default_frame(96, 72, 1);
  fresh.desc.store_ds = true;
  for (uint32_t index = 0; index < 64; index++) fresh.states[index] = random_state(random, true);
  for (int index = 0; index < 120; index++) {
    fresh.beats.push_back(random_triangle(random, fresh.desc, 40, 900, random.below(64)));
  }
  close_packet(fresh);
  int second = session.add(fresh);
  session.prepare_memory(second);
  session.forget_staging();
  session.stage(second);
  session.send(second);
  bool good = session.wait_frames(1, cycle_budget(session.frames[second]) + 600);
  if (good) good &= session.check(second);
  return good;
}

// Error responses on every client after a clean frame left stale lists
bool test_axi_errors(TestContext& test) {
  Harness& harness = test.harness;
  Session& session = test.session;
  Random&  random  = harness.random;

  hy_ref::Frame clean = default_frame(96, 64, 0);
  for (uint32_t index = 0; index < 64; index++) clean.states[index] = random_state(random, false);
  for (int index = 0; index < 150; index++) {
    clean.beats.push_back(random_triangle(random, clean.desc, 20, 900, random.below(64)));
  }
  close_packet(clean);
  if (!run_frames(test, {clean}, 0.0, false)) return false;

  hy_ref::Frame faulty = clean;
  faulty.desc.heap_size = 1024;
  faulty.desc.store_ds  = true;
  faulty.beats.clear();
  for (int index = 0; index < 150; index++) {
    faulty.beats.push_back(random_triangle(random, faulty.desc, 20, 900, random.below(64)));
  }
  close_packet(faulty);
  int index = session.add(faulty);

  // Dropped record writes leave stale records, so the shader hook stops
  // checking records against requests
  session.check_coverage = false;
  harness.memory.response_hook = [&random](bool write, uint32_t id, uint64_t, uint32_t) -> uint32_t {
    double rate = write ? (id == 0 ? 0.1 : 0.05) : 0.05;
    return random.chance(rate) ? (random.chance(0.5) ? 2u : 3u) : 0u;
  };
  harness.apb.write(reg::IRQ_ENABLE, 2);
  session.stage(index);
  session.send(index);
  bool good = session.wait_frames(2, 4 * cycle_budget(session.frames[index]));
  if (!good) return false;

  uint32_t status = 0;
  harness.apb.read(reg::ERR_STATUS, [&status](uint32_t value, bool) { status = value; });
  if (!harness.run([&]() { return harness.apb.idle(); }, 1000, "ERR_STATUS read")) return false;
  const AxiStats& stats = harness.memory.stats();
  printf("  %llu read and %llu write bursts answered with an error, ERR_STATUS 0x%02x\n",
         static_cast<unsigned long long>(stats.errors_read),
         static_cast<unsigned long long>(stats.errors_write), status);
  if (stats.errors_read && !(status & 1)) Log::error("register", "ERR_STATUS.AXI_READ not set");
  if (stats.errors_write && !(status & 2)) Log::error("register", "ERR_STATUS.AXI_WRITE not set");
  if ((stats.errors_read || stats.errors_write) && !harness.irq) {
    Log::error("register", "no interrupt with IRQ_ENABLE.ERROR and an error flagged");
  }
  return Log::errors() == 0;
}

// Responses on the wrong lane are ignored and flagged
bool test_shader_errors(TestContext& test) {
  Harness& harness = test.harness;
  Random&  random  = harness.random;
  if (harness.lanes.size() < 2) {
    printf("  skipped: a response on another lane needs two lanes\n");
    return true;
  }
  for (auto& lane : harness.lanes) lane.foreign = 0.05;
  hy_ref::Frame frame = default_frame(96, 64);
  for (uint32_t index = 0; index < 64; index++) frame.states[index] = random_state(random, true);
  for (int index = 0; index < 120; index++) {
    frame.beats.push_back(random_triangle(random, frame.desc, 20, 900, random.below(64)));
  }
  close_packet(frame);
  bool good = run_frames(test, {frame});

  uint32_t status = 0;
  harness.apb.read(reg::ERR_STATUS, [&status](uint32_t value, bool) { status = value; });
  harness.run([&]() { return harness.apb.idle(); }, 1000, "ERR_STATUS read");
  uint64_t sent = 0;
  for (const auto& lane : harness.lanes) sent += lane.foreign_sent;
  printf("  %llu responses sent on the wrong lane, ERR_STATUS 0x%02x\n",
         static_cast<unsigned long long>(sent), status);
  if (sent && !(status & 8)) Log::error("register", "ERR_STATUS.SHADER_RSP not set");
  if (!sent) Log::error("shader", "no wrong-lane response was sent");
  return good && Log::errors() == 0;
}

// Frames from files, as written by +dump_frames, given with +frames=A,B
bool replay(TestContext& test, const std::string& list) {
  std::vector<hy_ref::Frame> frames;
  size_t                     start = 0;
  while (start < list.size()) {
    size_t        end  = list.find(',', start);
    std::string   path = list.substr(start, end == std::string::npos ? std::string::npos : end - start);
    hy_ref::Frame frame;
    if (!read_frame(path, frame)) {
      Log::error("harness", "cannot read frame file " + path);
      return false;
    }
    frames.push_back(frame);
    if (end == std::string::npos) break;
    start = end + 1;
  }
  if (frames.empty()) {
    Log::error("harness", "replay needs +frames=FILE");
    return false;
  }
  return run_frames(test, frames);
}

bool test_replay(TestContext& test) { return replay(test, frame_files); }

// A tile of the second frame after a frame that rendered into the same buffer
bool test_two_frame_bounds(TestContext& test) {
  return replay(test, "dv/tests/cases/two_frame_bounds_0.frame,dv/tests/cases/two_frame_bounds_1.frame");
}

}  // namespace

std::string frame_files;

// ============================================================================
// Registry
// ============================================================================

bool measure_throughput(TestContext& test);
bool measure_throughput_random(TestContext& test);
bool measure_tile_gap(TestContext& test);
bool measure_empty_entries(TestContext& test);
bool measure_binning(TestContext& test);

const std::vector<TestEntry>& tests() {
  static const std::vector<TestEntry> list = {
      {"empty", test_empty, false},
      {"single", test_single, false},
      {"mesh", test_mesh, false},
      {"degenerate", test_degenerate, false},
      {"borders", test_borders, false},
      {"depth_stencil", test_depth_stencil, false},
      {"blend_rgba8", test_blend_rgba8, false},
      {"blend_rgb10a2", test_blend_rgb10a2, false},
      {"write_masks", test_write_masks, false},
      {"overdraw", test_overdraw, false},
      {"late_shader", test_late_shader, false},
      {"group_level", test_group_level, false},
      {"exhaustion", test_exhaustion, false},
      {"store_ds_empty", test_store_ds_empty, false},
      {"two_frames", test_two_frames, false},
      {"backpressure", test_backpressure, false},
      {"registers", test_registers, false},
      {"reset", test_reset, false},
      {"axi_errors", test_axi_errors, false},
      {"shader_errors", test_shader_errors, false},
      {"counters", test_counters, false},
      {"random", test_random, false},
      {"replay", test_replay, false},
      {"two_frame_bounds", test_two_frame_bounds, false},
      {"throughput", measure_throughput, true},
      {"throughput_random_depth", measure_throughput_random, true},
      {"tile_gap", measure_tile_gap, true},
      {"empty_entries", measure_empty_entries, true},
      {"binning_rate", measure_binning, true},
  };
  static const std::vector<TestEntry> all = [] {
    std::vector<TestEntry> joined = list;
    for (const TestEntry& entry : review_tests()) joined.push_back(entry);
    return joined;
  }();
  return all;
}

}  // namespace tb
