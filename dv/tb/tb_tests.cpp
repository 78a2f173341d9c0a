// ============================================================================
// tb_tests.cpp : top-level functional tests
// ============================================================================

#include "tb_tests.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <functional>
#include <map>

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

// ============================================================================
// Shared helpers
// ============================================================================

uint32_t depth(double value) { return static_cast<uint32_t>(std::lround(value * 0xFFFFFF)); }

hy_ref::StateWords depth_state(uint32_t func, bool write) {
  hy_ref::State state{};
  state.color_mask  = 0xF;
  state.depth_test  = true;
  state.depth_func  = func;
  state.depth_write = write;
  return hy_ref::encode_state(state);
}

hy_ref::StateWords over_state() {
  hy_ref::State state{};
  state.color_mask = 0xF;
  state.blend_en   = true;
  state.src_rgb    = 6;
  state.dst_rgb    = 7;
  state.src_alpha  = 1;
  state.dst_alpha  = 7;
  return hy_ref::encode_state(state);
}

// Right triangle whose legs are twice the side, so it covers every sample of
// the square [x, x + side) x [y, y + side)
hy_ref::Beat square_cover(double x, double y, double side, uint32_t z, uint32_t state) {
  return triangle(x, y, z, x + 2 * side, y, z, x, y + 2 * side, z, state);
}

hy_ref::Beat random_inside(Random& random, double x0, double y0, double x1, double y1,
                           uint32_t state) {
  auto px = [&]() { return x0 + random.real() * (x1 - x0); };
  auto py = [&]() { return y0 + random.real() * (y1 - y0); };
  return triangle(px(), py(), random.below(1u << 24), px(), py(), random.below(1u << 24), px(),
                  py(), random.below(1u << 24), state);
}

void shader_latency(Harness& harness, int low, int high) {
  for (auto& lane : harness.lanes) {
    lane.config().latency_min = low;
    lane.config().latency_max = high;
  }
}

uint64_t shader_requests(const Harness& harness) {
  uint64_t total = 0;
  for (const auto& lane : harness.lanes) total += lane.requests();
  return total;
}

size_t add_beat(hy_ref::Frame& frame, const hy_ref::Beat& beat) {
  frame.beats.push_back(beat);
  return frame.beats.size() - 1;
}

// The named triangles are made malformed, which keeps every sequence number.
// The test only shows the case when the model result changes.
bool model_needs(const hy_ref::Frame& frame, const std::vector<size_t>& beats, const char* what) {
  hy_ref::Frame mutant = frame;
  for (size_t index : beats) {
    mutant.beats[index].data[6] = (mutant.beats[index].data[6] & 0x00FFFFFFu) | (0xFFu << 24);
  }
  hy_ref::Expected full = hy_ref::run_frame(build().reference, frame);
  hy_ref::Expected cut  = hy_ref::run_frame(build().reference, mutant);
  if (full.color != cut.color || full.ds != cut.ds) return true;
  Log::error("stimulus", format("%s does not change the model result", what));
  return false;
}

bool model_differs(const hy_ref::Frame& frame, const hy_ref::Frame& other, const char* what) {
  hy_ref::Expected left  = hy_ref::run_frame(build().reference, frame);
  hy_ref::Expected right = hy_ref::run_frame(build().reference, other);
  if (left.color != right.color || left.ds != right.ds) return true;
  Log::error("stimulus", format("%s does not change the model result", what));
  return false;
}

uint64_t read_register(Harness& harness, uint32_t address) {
  uint32_t value = 0;
  harness.apb.read(address, [&value](uint32_t data, bool) { value = data; });
  harness.run([&]() { return harness.apb.idle(); }, 10000, "register read");
  return value;
}

uint64_t read_counter(Harness& harness, int counter) {
  uint32_t address = reg::COUNTERS + 8 * counter;
  uint64_t low     = read_register(harness, address);
  return low | (read_register(harness, address + 4) << 32);
}

// Bytes of failed writeback bursts must still hold the surface mark, and are
// then given the model's values so that the rest is compared as usual
bool account_failed_writes(TestContext& test, int index) {
  const FrameCase&    entry  = test.session.frames[index];
  const hy_ref::Desc& desc   = entry.frame.desc;
  SparseMemory&       memory = test.harness.memory.memory();
  const int           T      = build().tile_px;
  uint64_t            ds_bytes = tiles_x(desc) * tiles_y(desc) * 16ull * T * T;
  uint64_t            dropped = 0, written = 0;
  for (const AxiMemory::Range& range : test.harness.memory.failed_writes) {
    for (uint64_t address = range.address; address < range.address + range.bytes; address += 4) {
      uint32_t want;
      if (address >= desc.ds_base && address < desc.ds_base + ds_bytes && desc.store_ds) {
        want = entry.expected.ds[(address - desc.ds_base) / 4];
      } else if (address >= desc.color_base && address < desc.color_base + uint64_t(desc.height) * desc.color_stride &&
                 (address - desc.color_base) % desc.color_stride < 4ull * desc.width) {
        uint64_t offset = address - desc.color_base;
        want = entry.expected.color[(offset / desc.color_stride) * desc.width + (offset % desc.color_stride) / 4];
      } else {
        continue;
      }
      if (memory.read32(address) != Session::SURFACE_MARK) written++;
      memory.write32(address, want);
      dropped++;
    }
  }
  printf("  %llu surface words in failed bursts, %llu of them changed\n",
         static_cast<unsigned long long>(dropped), static_cast<unsigned long long>(written));
  if (written) Log::error("axi", "a write answered with an error changed memory");
  test.harness.memory.failed_writes.clear();
  return !written;
}

// States whose quad counts the model gives exactly when exact is set: no
// late state and no depth test that the coarse test could use, with
// stencil kills and early discards
hy_ref::StateWords counter_state(Random& random, bool exact) {
  hy_ref::State state = hy_ref::decode_state(random_state(random, !exact));
  if (!exact) return hy_ref::encode_state(state);
  state.depth_func = FUNC_ALWAYS;
  if (random.chance(0.3)) {
    state.shader_may_discard = true;
    state.discard_knob       = random.below(101);
    state.stencil_en         = false;
    state.depth_write        = false;
  }
  return hy_ref::encode_state(state);
}

// ERR_STATUS must hold the expected bit and none of the forbidden ones, with
// IRQ_ENABLE.ERROR raising the interrupt. Both W1C registers are then cleared.
void expect_error_status(Harness& harness, uint32_t bit, uint32_t forbidden, const char* what) {
  uint32_t status = static_cast<uint32_t>(read_register(harness, reg::ERR_STATUS));
  printf("  %s: ERR_STATUS 0x%02x, irq %d\n", what, status, harness.irq);
  if (!(status & bit)) Log::error("register", format("%s: ERR_STATUS 0x%02x lacks 0x%02x", what, status, bit));
  if (status & forbidden) Log::error("register", format("%s: ERR_STATUS 0x%02x has other bits", what, status));
  if (!harness.irq) Log::error("register", format("%s: no interrupt with IRQ_ENABLE.ERROR", what));
  harness.apb.write(reg::ERR_STATUS, 0x3F);
  harness.apb.write(reg::IRQ_STATUS, 0x3);
  if (read_register(harness, reg::ERR_STATUS)) Log::error("register", "ERR_STATUS not cleared by W1C");
}

// Random states and triangles, with the depth-stencil store
hy_ref::Frame small_random_frame(Random& random, uint32_t width, uint32_t height, int triangles, int slot) {
  hy_ref::Frame frame = default_frame(width, height, slot);
  frame.desc.store_ds = true;
  for (auto& state : frame.states) state = random_state(random, true);
  for (int index = 0; index < triangles; index++) {
    frame.beats.push_back(random_triangle(random, frame.desc, 20, 700, random.below(64)));
  }
  close_packet(frame);
  return frame;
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

// Performance counters against the model's counts over two frames. Odd
// seeds keep every quad count exact, and even seeds add late states, so the
// quad counts are bounded instead.
bool test_counters(TestContext& test) {
  Random&                    random = test.harness.random;
  std::vector<hy_ref::Frame> frames;
  bool                       exact = test.seed % 2 == 1;
  for (auto& lane : test.harness.lanes) lane.config().ready = 0.6;
  for (int slot = 0; slot < 2; slot++) {
    hy_ref::Frame frame = default_frame(96 + 32 * slot, 80, slot);
    for (uint32_t index = 0; index < 64; index++) frame.states[index] = counter_state(random, exact);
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
// Quad ordering
// ============================================================================

// Shapes at the quad whose top-left pixel is (x, y). The cover reaches the
// next quads to the right and below, so positions are 8 pixels apart.
hy_ref::Beat quad_cover(double x, double y, uint32_t z, uint32_t state) {
  return triangle(x - 0.1, y - 0.1, z, x + 3.7, y - 0.1, z, x - 0.1, y + 3.7, z, state);
}

// Sample 0 of pixel (x, y) alone
hy_ref::Beat pixel_dot(double x, double y, uint32_t z, uint32_t state) {
  return triangle(x + 0.25, y + 0.15, z, x + 0.40, y + 0.15, z, x + 0.25, y + 0.30, z, state);
}

// Upper pixels of the quad
hy_ref::Beat top_row(double x, double y, uint32_t z, uint32_t state) {
  return triangle(x + 0.1, y + 0.1, z, x + 3.0, y + 0.1, z, x + 0.1, y + 0.8, z, state);
}

uint64_t position_key(uint32_t x, uint32_t y) { return (static_cast<uint64_t>(y) << 32) | x; }

struct TrackedQuad {
  uint32_t seq       = 0;
  uint32_t x         = 0;
  uint32_t y         = 0;
  uint32_t state_id  = 0;
  uint64_t requested = 0;
  uint64_t returned  = 0;
};

// Requests and returns per quad position, with a hook that decides when a
// finished response may leave the shader model
class OrderTracker {
 public:
  using Policy = std::function<bool(const TrackedQuad&, uint64_t now)>;

  explicit OrderTracker(TestContext& test) : test_(test) {
    for (auto& lane : test.harness.lanes) {
      lane.observe = [this](int, const ShaderRequest& request, uint64_t now) {
        requested(request, now);
      };
      lane.returned = [this](int, const ShaderRequest& request, uint64_t now) {
        quads[in_flight_[request.tag]].returned = now;
      };
      lane.release = [this](int, const ShaderRequest& request, uint64_t, uint64_t now) {
        return !policy || policy(quads[in_flight_[request.tag]], now);
      };
    }
  }

  ~OrderTracker() {
    for (auto& lane : test_.harness.lanes) {
      lane.observe  = nullptr;
      lane.returned = nullptr;
      lane.release  = nullptr;
    }
  }

  const TrackedQuad* find(uint32_t seq, uint32_t x, uint32_t y) const {
    auto list = by_position.find(position_key(x, y));
    if (list == by_position.end()) return nullptr;
    for (size_t index : list->second) {
      if (quads[index].seq == seq) return &quads[index];
    }
    return nullptr;
  }

  // Planned positions whose quads, at least depth of them, all returned in
  // reverse submission order
  template <typename Layers>
  int reversed(const Layers& layers, size_t depth) const {
    int count = 0;
    for (const auto& entry : by_position) {
      if (!layers.count(entry.first)) continue;
      const std::vector<size_t>& list = entry.second;
      if (list.size() < depth) continue;
      bool backwards = true;
      for (size_t index = 1; index < list.size(); index++) {
        const TrackedQuad& earlier = quads[list[index - 1]];
        const TrackedQuad& later   = quads[list[index]];
        if (!earlier.returned || !later.returned || later.returned >= earlier.returned) backwards = false;
      }
      count += backwards;
    }
    return count;
  }

  Policy                                  policy;
  std::vector<TrackedQuad>                quads;
  std::map<uint64_t, std::vector<size_t>> by_position;

 private:
  void requested(const ShaderRequest& request, uint64_t now) {
    const hy_ref::Desc& desc = test_.session.frames[test_.harness.stream.frame].frame.desc;
    TrackedQuad         quad;
    quad.seq       = test_.harness.memory.memory().read32(desc.heap_base + 32ull * request.rec_off + 28);
    quad.x         = request.x;
    quad.y         = request.y;
    quad.state_id  = request.state_id;
    quad.requested = now;
    in_flight_[request.tag] = quads.size();
    by_position[position_key(request.x, request.y)].push_back(quads.size());
    quads.push_back(quad);
  }

  TestContext&               test_;
  std::map<uint32_t, size_t> in_flight_;
};

// Layers of triangles at quad positions, in submission order
struct OrderPlan {
  hy_ref::Frame                             frame;
  std::map<uint64_t, std::vector<uint32_t>> layers;

  void add(uint32_t x, uint32_t y, const hy_ref::Beat& beat) {
    layers[position_key(x, y)].push_back(static_cast<uint32_t>(frame.beats.size()));
    frame.beats.push_back(beat);
  }
};

// A quad leaves the shader only after every later layer at its position
// has returned, or after patience clocks when a later one never comes
OrderTracker::Policy reverse_policy(const OrderTracker& tracker, const OrderPlan& plan,
                                    uint64_t patience) {
  return [&tracker, &plan, patience](const TrackedQuad& quad, uint64_t now) {
    if (now - quad.requested >= patience) return true;
    auto layers = plan.layers.find(position_key(quad.x, quad.y));
    if (layers == plan.layers.end()) return true;
    for (uint32_t seq : layers->second) {
      if (seq <= quad.seq) continue;
      const TrackedQuad* later = tracker.find(seq, quad.x, quad.y);
      if (!later || !later->returned) return false;
    }
    return true;
  };
}

// The plan must depend on submission order, so a reordered blend or test shows
bool order_matters(const hy_ref::Frame& frame) {
  hy_ref::Frame backwards = frame;
  std::reverse(backwards.beats.begin(), backwards.beats.end());
  close_packet(backwards);
  return model_differs(frame, backwards, "the submission order");
}

// Renders the plan with later layers returning first at every position
bool run_reversed(TestContext& test, OrderPlan& plan, size_t depth, const char* what) {
  close_packet(plan.frame);
  if (!order_matters(plan.frame)) return false;
  OrderTracker tracker(test);
  tracker.policy = reverse_policy(tracker, plan, 3000);
  bool good      = run_frames(test, {plan.frame});
  int  hits      = tracker.reversed(plan.layers, depth);
  printf("  %d of %zu positions returned %zu or more quads in reverse order (%s)\n", hits,
         plan.layers.size(), depth, what);
  if (2 * hits < static_cast<int>(plan.layers.size())) {
    Log::error("order", format("only %d positions returned in reverse order", hits));
    good = false;
  }
  return good;
}

// Positions 8 pixels apart over the target
template <typename Place>
void each_position(const hy_ref::Frame& frame, int count, Place place) {
  uint32_t columns = frame.desc.width / 8;
  for (int index = 0; index < count; index++) {
    place(index, 8 * (index % columns) + 2, 8 * (index / columns) + 2);
  }
}

hy_ref::StateWords blend_depth_state(uint32_t func, bool write, bool writes_depth) {
  hy_ref::State state    = hy_ref::decode_state(over_state());
  state.depth_test       = true;
  state.depth_func       = func;
  state.depth_write      = write;
  state.shader_writes_depth = writes_depth;
  return hy_ref::encode_state(state);
}

// Forwarding: A covers one pixel, B both upper pixels of one quad, back to
// back into registration, and B returns first
bool test_order_forward(TestContext& test) {
  OrderPlan plan{default_frame(64, 64)};
  plan.frame.states[1] = over_state();
  each_position(plan.frame, 32, [&](int, uint32_t x, uint32_t y) {
    plan.add(x, y, pixel_dot(x + 1, y, 0, 1));
    plan.add(x, y, top_row(x, y, 0, 1));
  });
  return run_reversed(test, plan, 2, "pixel then upper row");
}

// Chains of four layers at one quad, returned last to first
bool test_order_chain(TestContext& test) {
  OrderPlan plan{default_frame(64, 64)};
  plan.frame.states[1] = over_state();
  plan.frame.states[2] = blend_depth_state(FUNC_ALWAYS, true, false);
  each_position(plan.frame, 24, [&](int index, uint32_t x, uint32_t y) {
    int layers = 3 + index % 3;
    for (int layer = 0; layer < layers; layer++) plan.add(x, y, quad_cover(x, y, depth(0.1 * layer), 1 + layer % 2));
  });
  plan.frame.desc.store_ds = true;
  return run_reversed(test, plan, 3, "chains of three to five");
}

// The earlier quad discards some pixels and returns after the later one,
// tested early (no depth write) at even positions and late at odd ones
bool test_order_discard_first(TestContext& test) {
  OrderPlan     plan{default_frame(64, 64)};
  hy_ref::State early = hy_ref::decode_state(over_state());
  early.shader_may_discard = true;
  early.discard_knob       = 50;
  hy_ref::State late = early;
  late.depth_test    = true;
  late.depth_func    = FUNC_ALWAYS;
  late.depth_write   = true;
  plan.frame.states[1] = over_state();
  plan.frame.states[2] = hy_ref::encode_state(early);
  plan.frame.states[3] = hy_ref::encode_state(late);
  plan.frame.desc.store_ds = true;
  int discarding = 0;
  each_position(plan.frame, 32, [&](int index, uint32_t x, uint32_t y) {
    uint32_t state = 2 + index % 2;
    uint32_t seq   = static_cast<uint32_t>(plan.frame.beats.size());
    discarding += hy_ref::shade(seq, state, x, y, plan.frame.states[state]).discard != 0;
    plan.add(x, y, quad_cover(x, y, depth(0.3), state));
    plan.add(x, y, quad_cover(x, y, depth(0.6), 1));
  });
  printf("  %d of 32 earlier quads discard a pixel\n", discarding);
  if (discarding < 8) Log::error("order", "too few discarding quads");
  return run_reversed(test, plan, 2, "discarding quad returned last") && discarding >= 8;
}

// Whole-quad layers of the given depths and states at every position. The
// marked layers must change the model result.
struct Layer {
  double   z;
  uint32_t state;
  bool     needed;
};

bool run_stack(TestContext& test, OrderPlan& plan, int positions, const std::vector<Layer>& layers,
               const char* what) {
  std::vector<size_t> needed;
  each_position(plan.frame, positions, [&](int, uint32_t x, uint32_t y) {
    for (const Layer& layer : layers) {
      if (layer.needed) needed.push_back(plan.frame.beats.size());
      plan.add(x, y, quad_cover(x, y, depth(layer.z), layer.state));
    }
  });
  if (!model_needs(plan.frame, needed, what)) return false;
  return run_reversed(test, plan, layers.size(), what);
}

// Early-tested quads, then a depth-writing shader, then another early quad,
// all at one quad and returned last to first
bool test_order_late_behind_early(TestContext& test) {
  OrderPlan plan{default_frame(64, 64)};
  plan.frame.desc.store_ds = true;
  plan.frame.states[1]     = blend_depth_state(FUNC_LESS, true, false);
  plan.frame.states[2]     = blend_depth_state(FUNC_LESS, true, true);
  return run_stack(test, plan, 24, {{0.8, 1, false}, {0.7, 1, false}, {0.6, 2, true}, {0.5, 1, false}},
                   "late quad behind early ones");
}

// Demotion: a late quad held at the shader, then an early-capable quad at
// the same pixels, which must be tested after it
bool test_order_demotion(TestContext& test) {
  OrderPlan plan{default_frame(64, 64)};
  plan.frame.desc.store_ds = true;
  plan.frame.states[1]     = blend_depth_state(FUNC_ALWAYS, true, true);
  plan.frame.states[2]     = blend_depth_state(FUNC_LESS, true, false);
  return run_stack(test, plan, 32, {{0.9, 1, true}, {0.5, 2, false}}, "early-capable quad behind a late one");
}

// Early and late quads mixed in 8x8 blocks under random shader latency
bool test_order_mixed_block(TestContext& test) {
  Harness& harness = test.harness;
  Random&  random  = harness.random;
  shader_latency(harness, 1, 300);
  hy_ref::Frame frame = default_frame(64, 64);
  frame.desc.store_ds = true;
  for (uint32_t index = 0; index < 16; index++) {
    hy_ref::State state = hy_ref::decode_state(blend_depth_state(1 + index % 7, index % 3 != 0, index % 4 == 1));
    state.shader_may_discard = index % 4 == 2;
    state.stencil_en         = index % 8 == 6;
    state.front              = {FUNC_ALWAYS, 0, 0, 3, 0, 0xFF, 0xFF};
    state.back               = state.front;
    frame.states[index]      = hy_ref::encode_state(state);
  }
  for (int round = 0; round < 6; round++) {
    for (int block = 0; block < 64; block++) {
      double x = 8 * (block % 8), y = 8 * (block / 8);
      frame.beats.push_back(random_inside(random, x, y, x + 8, y + 8, random.below(16)));
    }
  }
  close_packet(frame);

  OrderTracker tracker(test);
  bool         good = run_frames(test, {frame});

  // An early-state quad requested while a late one of its block is at the shader
  int mixed = 0;
  for (const TrackedQuad& quad : tracker.quads) {
    if (hy_ref::state_needs_late(hy_ref::decode_state(frame.states[quad.state_id]))) continue;
    for (const TrackedQuad& other : tracker.quads) {
      if (other.x / 8 != quad.x / 8 || other.y / 8 != quad.y / 8 || other.seq >= quad.seq) continue;
      if (!hy_ref::state_needs_late(hy_ref::decode_state(frame.states[other.state_id]))) continue;
      if (other.requested < quad.requested && other.returned > quad.requested) {
        mixed++;
        break;
      }
    }
  }
  printf("  %d early-state quads requested while a late quad of their block was at the shader\n", mixed);
  if (mixed < 20) Log::error("order", "too few early quads behind late ones in one block");
  return good && mixed >= 20;
}

// Claim: tile 0 is held at the shader, tile 1 has no quads, the following
// tiles hold every other buffer, and the last tile must wait for a buffer
bool test_order_claim_wait(TestContext& test) {
  const int     T       = build().tile_px;
  const int     buffers = build().reference.tile_bufs;
  const int     last    = buffers + 1;
  hy_ref::Frame frame   = default_frame((last + 1) * T, T);
  frame.desc.store_ds   = true;
  frame.states[1]       = over_state();
  for (int tile = 0; tile <= last; tile++) {
    if (tile == 1) continue;
    for (int index = 0; index < 6; index++) {
      double offset = 2 + index * (T / 8);
      frame.beats.push_back(quad_cover(tile * T + offset, offset, 0, 1));
    }
  }
  close_packet(frame);

  OrderTracker tracker(test);
  tracker.policy = [T, last](const TrackedQuad& quad, uint64_t now) {
    uint64_t hold = quad.x < static_cast<uint32_t>(T) ? 4000 : 2500;
    return quad.x >= static_cast<uint32_t>(last * T) || now - quad.requested >= hold;
  };
  bool     good = run_frames(test, {frame});
  uint64_t held_returned = ~0ull, waiting_requested = ~0ull;
  for (const TrackedQuad& quad : tracker.quads) {
    if (quad.x >= static_cast<uint32_t>(last * T)) {
      waiting_requested = std::min(waiting_requested, quad.requested);
    } else {
      held_returned = std::min(held_returned, quad.returned);
    }
  }
  printf("  held tiles first returned at clock %llu, tile %d first requested at %llu\n",
         static_cast<unsigned long long>(held_returned), last,
         static_cast<unsigned long long>(waiting_requested));
  if (waiting_requested == ~0ull || waiting_requested <= held_returned) {
    Log::error("order", format("tile %d issued a quad while every buffer was held", last));
    good = false;
  }
  return good;
}

// Retirement of the first quad at a pixel swept across the clocks in which
// the next quad there registers. Fillers elsewhere in the tile delay the
// next quad by 0 to 45 quads. Pattern 0 is pixel then quad (the
// registration and link-stage races). Pattern 1 is three layers at one
// pixel, the second returning only after the third is requested, so the
// third registers behind the second while the first retires.
bool test_order_race(TestContext& test) {
  Harness&  harness = test.harness;
  const int T       = build().tile_px;
  shader_latency(harness, 1, 1);
  hy_ref::Frame frame = default_frame(8 * T, 4 * T);
  frame.states[1]     = over_state();

  struct Case {
    int      pattern;
    uint32_t x, y;
    uint32_t first, middle, last;
  };
  std::vector<Case> cases;
  for (int tile = 0; tile < 32; tile++) {
    uint32_t ox = (tile % 8) * T, oy = (tile / 8) * T;
    Case     item{tile % 2, ox, oy, 0, 0, 0};
    int      fillers = 3 * (tile / 2);
    item.first       = static_cast<uint32_t>(add_beat(frame, pixel_dot(ox + 1, oy, 0, 1)));
    for (int filler = 0; filler < fillers; filler++) {
      uint32_t quad = 2 + filler;
      frame.beats.push_back(pixel_dot(ox + 2 * (quad % (T / 2)), oy + 2 * (quad / (T / 2)), 0, 1));
    }
    if (item.pattern == 1) item.middle = static_cast<uint32_t>(add_beat(frame, pixel_dot(ox + 1, oy, 0, 1)));
    item.last = static_cast<uint32_t>(add_beat(frame, item.pattern ? pixel_dot(ox + 1, oy, 0, 1)
                                                                   : quad_cover(ox, oy, 0, 1)));
    cases.push_back(item);
  }
  close_packet(frame);
  if (!order_matters(frame)) return false;

  // The middle layer waits for the third to be requested and 4 clocks more
  OrderTracker tracker(test);
  std::map<uint64_t, const Case*> middles;
  for (const Case& item : cases) {
    if (item.pattern == 1) middles[position_key(item.x, item.y)] = &item;
  }
  tracker.policy = [&](const TrackedQuad& quad, uint64_t now) {
    auto middle = middles.find(position_key(quad.x, quad.y));
    if (middle == middles.end() || quad.seq != middle->second->middle) return true;
    const TrackedQuad* last = tracker.find(middle->second->last, quad.x, quad.y);
    return (last && now >= last->requested + 4) || now - quad.requested > 3000;
  };
  bool good = run_frames(test, {frame});

  // The retirement clock is not visible at the ports, so the sweep must span
  // every return-to-request gap from none to a full pipeline depth
  std::vector<int64_t> gaps;
  for (const Case& item : cases) {
    const TrackedQuad* first = tracker.find(item.first, item.x, item.y);
    const TrackedQuad* last  = tracker.find(item.pattern ? item.middle : item.last, item.x, item.y);
    if (first && last) gaps.push_back(static_cast<int64_t>(last->requested) - static_cast<int64_t>(first->returned));
  }
  std::sort(gaps.begin(), gaps.end());
  std::string text;
  for (int64_t gap : gaps) text += format(" %lld", static_cast<long long>(gap));
  printf("  clocks from the first quad's return to the next quad's request:%s\n", text.c_str());
  if (gaps.size() != cases.size() || gaps.front() > 3 || gaps.back() < 30) {
    Log::error("order", "the sweep does not span 3 to 30 clocks between return and request");
    good = false;
  }
  return good;
}

// ============================================================================
// Partial render
// ============================================================================

// Every tile gets its own depth, stencil and color before the heap runs out,
// so a reload from the wrong tile shows. The frame is drawn once with a heap
// just above the minimum and once with a heap that never runs out.
bool test_partial_reload(TestContext& test) {
  Harness&  harness = test.harness;
  Random&   random  = harness.random;
  const int T       = build().tile_px;

  hy_ref::Frame frame = default_frame(5 * T, 2 * T, 0);
  frame.desc.store_ds = true;
  hy_ref::State marker = hy_ref::decode_state(blend_depth_state(FUNC_LESS, true, false));
  marker.stencil_en    = true;
  marker.front         = {FUNC_ALWAYS, 0, 0, 2, 0, 0xFF, 0xFF};
  marker.back          = marker.front;
  for (uint32_t tile = 0; tile < 10; tile++) {
    marker.front.ref = marker.back.ref = 0x10 + tile;
    frame.states[tile] = hy_ref::encode_state(marker);
  }
  frame.states[10] = blend_depth_state(FUNC_LESS, true, false);
  hy_ref::State reveal = hy_ref::decode_state(over_state());
  reveal.stencil_en    = true;
  reveal.front         = {FUNC_EQUAL, 0, 0, 0, 0x13, 0xFF, 0};
  reveal.back          = reveal.front;
  frame.states[11]     = hy_ref::encode_state(reveal);

  for (uint32_t tile = 0; tile < 10; tile++) {
    double x = (tile % 5) * T + 0.5, y = (tile / 5) * T + 0.5;
    frame.beats.push_back(triangle(x, y, depth(0.3 + 0.05 * tile), x + T - 1, y, depth(0.3 + 0.05 * tile),
                                   x, y + T - 1, depth(0.6), tile));
  }
  std::vector<size_t> groups;
  for (int round = 0; round < 2; round++) {
    for (uint32_t tile = 0; tile < 10; tile++) {
      double x = (tile % 5) * T, y = (tile / 5) * T;
      frame.beats.push_back(random_inside(random, x + 1, y + 1, x + T - 1, y + T - 1, round == 1 ? 11 : 10));
    }
    groups.push_back(add_beat(frame, triangle(-1, 2, depth(0.5), 5 * T + 1, 1, depth(0.2), -1, 2 * T + 1,
                                              depth(0.9), 10)));
  }
  close_packet(frame);
  if (!model_needs(frame, groups, "the group-level triangles")) return false;

  hy_ref::Frame roomy = frame;
  roomy.desc          = default_frame(5 * T, 2 * T, 1).desc;
  roomy.desc.store_ds = true;
  frame.desc.heap_size = 256;

  bool     good     = run_frames(test, {frame, roomy});
  uint64_t partials = read_counter(harness, reg::CNT_PARTIALS);
  printf("  %llu partial renders\n", static_cast<unsigned long long>(partials));
  if (partials < 3) Log::error("partial", "fewer than three partial renders with a 256-byte heap");

  // Both renders agree word for word
  SparseMemory&       memory = harness.memory.memory();
  const hy_ref::Desc& small  = test.session.frames[0].frame.desc;
  const hy_ref::Desc& large  = test.session.frames[1].frame.desc;
  uint64_t            differ = 0;
  for (uint32_t y = 0; y < small.height; y++) {
    for (uint32_t x = 0; x < small.width; x++) {
      differ += memory.read32(small.color_base + y * small.color_stride + 4 * x) !=
                memory.read32(large.color_base + y * large.color_stride + 4 * x);
    }
  }
  uint64_t ds_bytes = tiles_x(small) * tiles_y(small) * 16ull * T * T;
  for (uint64_t offset = 0; offset < ds_bytes; offset += 4) {
    differ += memory.read32(small.ds_base + offset) != memory.read32(large.ds_base + offset);
  }
  if (differ) Log::error("partial", format("%llu words differ from the render without exhaustion",
                                           static_cast<unsigned long long>(differ)));
  return good && partials >= 3 && !differ;
}

// ============================================================================
// Error cases
// ============================================================================

uint32_t read_now(Harness& harness, uint32_t address) {
  return static_cast<uint32_t>(read_register(harness, address));
}

// Four one-triangle frames pushed without their packets fill the queue
std::vector<int> fill_queue(Session& session) {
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
  return indices;
}

// Unmapped addresses, read-only registers, invalid descriptors and a push to
// a full queue all end with PSLVERR and change nothing else
bool test_apb_errors(TestContext& test) {
  Harness&   harness = test.harness;
  Session&   session = test.session;
  ApbDriver& apb     = harness.apb;
  int        before  = Log::errors();

  for (uint32_t address : {0x024u, 0x03Cu, 0x088u, 0x0FCu, 0x190u, 0x800u, 0xFFCu, 0x1800u, 0xFFFCu}) {
    apb.read(address, nullptr, true);
    apb.write(address, 0xFFFFFFFFu, true);
  }
  for (uint32_t address : {reg::ID, reg::VERSION, reg::STATUS, reg::FRAMES_DONE, reg::COUNTERS,
                           reg::COUNTERS + 0x84u}) {
    apb.write(address, 0x5A5A5A5Au, true);
  }
  if (read_now(harness, reg::ID) != 0x48595442u) Log::error("register", "ID changed by a write");
  if (read_now(harness, reg::FRAMES_DONE) != 0) Log::error("register", "FRAMES_DONE changed by a write");
  if (read_now(harness, reg::ERR_STATUS) & 0x20) Log::error("register", "ERR_STATUS.PUSH set by a register error");

  // One invalid field at a time
  const uint32_t max_rt = static_cast<uint32_t>(build().max_rt);
  const std::vector<std::pair<const char*, std::function<void(hy_ref::Desc&)>>> invalid = {
      {"width 0", [](hy_ref::Desc& desc) { desc.width = 0; }},
      {"height 0", [](hy_ref::Desc& desc) { desc.height = 0; }},
      {"width above the maximum", [max_rt](hy_ref::Desc& desc) {
         desc.width        = max_rt + 1;
         desc.color_stride = ((4 * desc.width + 63) / 64) * 64;
       }},
      {"height above the maximum", [max_rt](hy_ref::Desc& desc) { desc.height = max_rt + 1; }},
      {"color base", [](hy_ref::Desc& desc) { desc.color_base += 32; }},
      {"depth-stencil base", [](hy_ref::Desc& desc) { desc.ds_base += 4; }},
      {"spill base", [](hy_ref::Desc& desc) { desc.spill_base += 16; }},
      {"heap base", [](hy_ref::Desc& desc) { desc.heap_base += 8; }},
      {"tile header base", [](hy_ref::Desc& desc) { desc.tile_hdr_base += 32; }},
      {"group header base", [](hy_ref::Desc& desc) { desc.group_hdr_base += 1; }},
      {"stride not a multiple of 64", [](hy_ref::Desc& desc) { desc.color_stride += 4; }},
      {"stride below 4W", [](hy_ref::Desc& desc) { desc.color_stride = 4 * desc.width - 64; }},
      {"heap size not a multiple of 64", [](hy_ref::Desc& desc) { desc.heap_size = 4096 + 32; }},
      {"heap size 128", [](hy_ref::Desc& desc) { desc.heap_size = 128; }},
  };
  for (const auto& item : invalid) {
    hy_ref::Frame bad = default_frame(128, 64);
    item.second(bad.desc);
    int index = session.add(bad);
    session.stage(index, false);
    apb.write(reg::FRAME_PUSH, 1, true, 80);
    uint32_t status = read_now(harness, reg::ERR_STATUS);
    uint32_t level  = (read_now(harness, reg::STATUS) >> 4) & 7;
    printf("  invalid %s: ERR_STATUS 0x%02x, queue level %u\n", item.first, status, level);
    if (!(status & 0x20)) Log::error("register", format("%s: ERR_STATUS.PUSH not set", item.first));
    if (level) Log::error("register", format("%s: queue level %u after a refused push", item.first, level));
    apb.write(reg::ERR_STATUS, 0x20);
  }
  session.frames.clear();
  session.forget_staging();

  // Four frames fill the queue, and a fifth push is refused
  std::vector<int> indices = fill_queue(session);
  apb.write(reg::FRAME_PUSH, 1, true, 80);
  uint32_t status = read_now(harness, reg::ERR_STATUS);
  uint32_t level  = (read_now(harness, reg::STATUS) >> 4) & 7;
  printf("  push to a full queue: ERR_STATUS 0x%02x, queue level %u\n", status, level);
  if (!(status & 0x20)) Log::error("register", "push to a full queue: ERR_STATUS.PUSH not set");
  if (level != 4) Log::error("register", format("queue level %u, expected 4", level));
  for (int index : indices) session.send(index);
  session.frames_done = 0;
  bool good = session.wait_frames(4, 400000);
  for (int step = 0; good && step < 2000; step++) harness.step();
  uint32_t done = read_now(harness, reg::FRAMES_DONE);
  if (done != 4) Log::error("register", format("FRAMES_DONE %u, expected 4", done));
  for (int index : indices) good = good && session.check(index);
  return good && Log::errors() == before;
}

// Coordinates at 8192.0 and state IDs from 64 are dropped and flagged, and
// keep their sequence numbers
bool test_malformed(TestContext& test) {
  Harness&      harness = test.harness;
  Random&       random  = harness.random;
  hy_ref::Frame frame   = default_frame(96, 64);
  frame.states[1]       = over_state();
  const uint32_t edge   = 1u << 21;
  for (int index = 0; index < 40; index++) {
    frame.beats.push_back(random_triangle(random, frame.desc, 40, 600, 1));
    switch (index % 5) {
      case 0: frame.beats.push_back(hy_ref::triangle_beat(edge, 256, 4, 2560, 512, 4, 512, 2560, 4, 1)); break;
      case 1: frame.beats.push_back(hy_ref::triangle_beat(256, 256, 4, 2560, edge + 77, 4, 512, 2560, 4, 1)); break;
      case 2: frame.beats.push_back(hy_ref::triangle_beat(256, 256, 4, 2560, 512, 4, 512, 2560, 4, 64 + index)); break;
      case 3: frame.beats.push_back(hy_ref::triangle_beat(edge - 1, 256, 4, 2560, 512, 4, 512, 2560, 4, 1)); break;
      default: break;
    }
  }
  close_packet(frame);
  harness.apb.write(reg::IRQ_ENABLE, 2);
  bool     good   = run_frames(test, {frame}, 0.0, true);
  printf("  %llu malformed in the model\n",
         static_cast<unsigned long long>(test.session.frames[0].expected.tri_malformed));
  expect_error_status(harness, 0x10, ~0x10u, "malformed triangles");
  return good && Log::errors() == 0;
}

// Responses with a tag that is at no lane's shader, on every build
bool test_shader_stray(TestContext& test) {
  Harness& harness = test.harness;
  Random&  random  = harness.random;
  for (auto& lane : harness.lanes) lane.stray = 0.05;
  hy_ref::Frame frame = default_frame(96, 64);
  frame.desc.store_ds = true;
  for (uint32_t index = 0; index < 64; index++) frame.states[index] = random_state(random, true);
  for (int index = 0; index < 120; index++) {
    frame.beats.push_back(random_triangle(random, frame.desc, 20, 900, random.below(64)));
  }
  close_packet(frame);
  bool     good   = run_frames(test, {frame});
  uint32_t status = read_now(harness, reg::ERR_STATUS);
  uint64_t sent   = 0;
  for (auto& lane : harness.lanes) {
    sent += lane.stray_sent;
    lane.stray = 0.0;
  }
  printf("  %llu responses with a tag not in flight, ERR_STATUS 0x%02x\n",
         static_cast<unsigned long long>(sent), status);
  if (!sent) Log::error("shader", "no stray response was sent");
  if (sent && !(status & 8)) Log::error("register", "ERR_STATUS.SHADER_RSP not set");
  return good && Log::errors() == 0;
}

// SLVERR or DECERR on the reads or writes of one client. Seeds 1 to 5 give
// SLVERR and 6 to 10 DECERR to list manager writes, writeback writes, list
// manager reads, tile scheduler reads and reloads in turn. The frame must
// complete with the right ERR_STATUS bit.
bool test_axi_error_clients(TestContext& test) {
  Harness&  harness = test.harness;
  Session&  session = test.session;
  Random&   random  = harness.random;
  int       which   = static_cast<int>((test.seed + 9) % 10);
  uint32_t  code    = which < 5 ? 2 : 3;
  bool      good    = true;
  struct Client {
    const char* name;
    bool        write;
    uint32_t    id;
    bool        partial;
  };
  const Client clients[] = {
      {"list manager writes", true, 0, false}, {"writeback writes", true, 2, false},
      {"list manager reads", false, 0, false}, {"tile scheduler reads", false, 1, false},
      {"reloads", false, 2, true},
  };
  harness.apb.write(reg::IRQ_ENABLE, 2);
  {
    const Client& client = clients[which % 5];
    hy_ref::Frame frame  = default_frame(client.id == 0 ? 40 * build().tile_px : 96, 64);
    frame.desc.store_ds  = true;
    frame.desc.heap_size = client.partial ? 1024 : 4u << 20;
    for (uint32_t index = 0; index < 64; index++) frame.states[index] = random_state(random, false);
    for (int index = 0; index < 150; index++) {
      frame.beats.push_back(random_triangle(random, frame.desc, 20, 900, random.below(64)));
    }
    close_packet(frame);
    int index = session.add(frame);
    session.prepare_memory(index);
    uint64_t errors_before = harness.memory.stats().errors_read + harness.memory.stats().errors_write;
    harness.memory.response_hook = [&random, client, code](bool write, uint32_t id, uint64_t, uint32_t) -> uint32_t {
      return write == client.write && id == client.id && random.chance(0.2) ? code : 0u;
    };
    session.check_coverage = client.id != 0 && client.id != 1;
    session.stage(index);
    session.send(index);
    bool finished = session.wait_frames(static_cast<uint32_t>(index + 1), 4 * cycle_budget(session.frames[index]));
    harness.memory.response_hook = nullptr;
    if (!finished) return false;

    uint64_t errors = harness.memory.stats().errors_read + harness.memory.stats().errors_write - errors_before;
    uint32_t bit    = client.write ? 2 : 1;
    printf("  %s: %llu bursts answered %s\n", client.name, static_cast<unsigned long long>(errors),
           code == 2 ? "SLVERR" : "DECERR");
    if (!errors) Log::error("axi", format("%s: no burst was answered with an error", client.name));
    expect_error_status(harness, bit, 3u ^ bit, client.name);

    // Dropped writeback writes are the only difference from the model
    if (client.write && client.id == 2) {
      good &= account_failed_writes(test, index);
      good &= session.check(index);
    }
    harness.memory.failed_writes.clear();
  }
  return good && Log::errors() == 0;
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

  std::vector<int> indices = fill_queue(session);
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

// Reset in the middle of a frame, then a fresh frame whose register writes
// and stream beats are queued so that they start in the first clock out of
// reset. The seed picks the phase: binning, shading, writeback, or reloads
// and writebacks outstanding together in a frame with partial renders.
bool test_reset(TestContext& test) {
  Harness& harness = test.harness;
  Session& session = test.session;
  Random&  random  = harness.random;
  harness.memory.config().write_latency_min = 20;
  harness.memory.config().write_latency_max = 90;
  harness.memory.config().read_latency_min  = 10;
  harness.memory.config().read_latency_max  = 60;

  int           phase  = static_cast<int>(test.seed % 4);
  hy_ref::Frame doomed = default_frame(128, 96, 0);
  doomed.desc.store_ds = true;
  if (phase == 3) doomed.desc.heap_size = 1024;
  for (uint32_t index = 0; index < 64; index++) doomed.states[index] = random_state(random, true);
  for (int index = 0; index < 200; index++) {
    doomed.beats.push_back(random_triangle(random, doomed.desc, 40, 900, random.below(64)));
  }
  close_packet(doomed);
  int first = session.add(doomed);
  session.prepare_memory(first);
  session.stage(first);
  session.send(first);

  uint64_t    trigger = 20 + random.below(200);
  const char* names[] = {"binning", "shading", "writeback", "reloads and writebacks"};
  bool        reached = harness.run(
      [&]() {
        if (phase == 0) return harness.stream.accepted > trigger;
        if (phase == 1) {
          int in_flight = 0;
          for (const auto& lane : harness.lanes) in_flight += lane.in_flight();
          return shader_requests(harness) > trigger && in_flight > 4;
        }
        if (phase == 3) return harness.memory.reads_outstanding(2) > 0 && harness.memory.writes_outstanding(2) > 0;
        return harness.memory.stats().writeback_beats > 4 * trigger &&
               harness.memory.writes_outstanding() > 0;
      },
      4 * cycle_budget(session.frames[first]), format("%s traffic before the reset", names[phase]));
  if (!reached) return false;
  printf("  reset during %s at clock %llu with %d reads and %d writes outstanding\n", names[phase],
         static_cast<unsigned long long>(harness.now()), harness.memory.reads_outstanding(),
         harness.memory.writes_outstanding());
  harness.stream.reset();
  harness.apb.reset();
  session.frames_done = 0;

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

  // The APB access and the first stream beat are presented in the first
  // clock out of reset, and every AXI and shader ready is driven then
  harness.apb.read(reg::ID, [](uint32_t value, bool) {
    if (value != 0x48595442u) Log::error("reset", format("ID 0x%08x read right after reset", value));
  });
  session.stage(second);
  session.send(second);
  harness.reset(5);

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
      {"order_forward", test_order_forward, false},
      {"order_chain", test_order_chain, false},
      {"order_discard_first", test_order_discard_first, false},
      {"order_late_behind_early", test_order_late_behind_early, false},
      {"order_demotion", test_order_demotion, false},
      {"order_mixed_block", test_order_mixed_block, false},
      {"order_claim_wait", test_order_claim_wait, false},
      {"order_race", test_order_race, false},
      {"partial_reload", test_partial_reload, false},
      {"apb_errors", test_apb_errors, false},
      {"malformed", test_malformed, false},
      {"shader_stray", test_shader_stray, false},
      {"axi_error_clients", test_axi_error_clients, false},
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
