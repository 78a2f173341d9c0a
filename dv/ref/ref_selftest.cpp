// ============================================================================
// ref_selftest.cpp : reference model checks against worked values
// ============================================================================

#include <algorithm>
#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <set>

#include "hy_ref.h"

using namespace hy_ref;

static int failures = 0;
static int checks   = 0;

#define CHECK(cond)                                                   \
  do {                                                                \
    checks++;                                                         \
    if (!(cond)) {                                                    \
      failures++;                                                     \
      std::printf("FAIL %s:%d  %s\n", __FILE__, __LINE__, #cond);     \
    }                                                                 \
  } while (0)

#define CHECK_EQ(a, b)                                                          \
  do {                                                                          \
    checks++;                                                                   \
    long long va = (long long)(a), vb = (long long)(b);                         \
    if (va != vb) {                                                             \
      failures++;                                                               \
      std::printf("FAIL %s:%d  %s = %lld, expected %lld\n", __FILE__, __LINE__, \
                  #a, va, vb);                                                  \
    }                                                                           \
  } while (0)

// ============================================================================
// Fixtures
// ============================================================================

static Desc make_desc(uint32_t width, uint32_t height) {
  Desc d = {};
  d.width        = width;
  d.height       = height;
  d.color_stride = 4 * width;
  d.heap_size    = 1 << 20;
  d.clear_color  = 0x40302010;
  d.clear_ds     = 0x00FFFFFF;
  return d;
}

static State plain_state() {
  State s = {};
  s.color_mask = 15;
  return s;
}

static Frame make_frame(uint32_t width, uint32_t height) {
  Frame f;
  f.desc = make_desc(width, height);
  StateWords plain = encode_state(plain_state());
  for (int i = 0; i < 64; i++) f.states[i] = plain;
  return f;
}

static void finish(Frame& f) {
  if (f.beats.empty()) {
    Beat b = {};
    b.no_triangle = true;
    f.beats.push_back(b);
  }
  f.beats.back().last = true;
}

static uint32_t px256(double pixels) { return (uint32_t)(pixels * 256.0 + 0.5); }

// ============================================================================
// Edge functions and the top-left rule
// ============================================================================

static void test_edges() {
  // Square (0,0)-(10,10) split along the falling diagonal
  Triangle upper = decode_triangle(triangle_beat(0, 0, 0, 2560, 0, 0, 0, 2560, 0, 0));
  Triangle lower = decode_triangle(triangle_beat(2560, 0, 0, 2560, 2560, 0, 0, 2560, 0, 0));
  CHECK_EQ(upper.area, 2560 * 2560);
  CHECK(!upper.front);
  CHECK_EQ(edge_bias(upper, 0), 0);  // top
  CHECK_EQ(edge_bias(upper, 1), 1);  // diagonal, neither
  CHECK_EQ(edge_bias(upper, 2), 0);  // left
  CHECK_EQ(edge_bias(lower, 2), 0);  // diagonal from (0,10) up to (10,0), left

  // Point on the diagonal goes to the lower triangle only
  CHECK_EQ(edge_value(upper, 1, 1280, 1280), 0);
  CHECK(!inside(upper, 1280, 1280));
  CHECK(inside(lower, 1280, 1280));

  // Point on the shared horizontal edge goes to the triangle below
  Triangle above = decode_triangle(triangle_beat(0, 0, 0, 2560, 1280, 0, 0, 1280, 0, 0));
  Triangle below = decode_triangle(triangle_beat(0, 1280, 0, 2560, 1280, 0, 0, 2560, 0, 0));
  CHECK(!above.front);
  CHECK_EQ(edge_bias(below, 0), 0);
  CHECK(inside(below, 640, 1280));
  CHECK(!inside(above, 640, 1280));

  // Shared vertical edge at x = 1280 goes to the triangle on its right
  Triangle right = decode_triangle(triangle_beat(1280, 0, 0, 2560, 0, 0, 1280, 2560, 0, 0));
  Triangle left  = decode_triangle(triangle_beat(1280, 0, 0, 1280, 2560, 0, 0, 2560, 0, 0));
  CHECK(inside(right, 1280, 640));
  CHECK(!inside(left, 1280, 640));

  // Stream order with negative area is swapped and marked front-facing
  Triangle ccw = decode_triangle(triangle_beat(0, 0, 0, 0, 2560, 0, 2560, 0, 0, 0));
  CHECK(ccw.front);
  CHECK_EQ(ccw.area, 2560 * 2560);
  CHECK_EQ(ccw.x[1], 2560);
  CHECK_EQ(ccw.y[2], 2560);

  // Degenerate triangle covers nothing
  Triangle flat = decode_triangle(triangle_beat(100, 100, 0, 100, 100, 0, 100, 100, 0, 0));
  CHECK_EQ(flat.area, 0);
  CHECK(!inside(flat, 100, 100));

  // Malformed limits
  CHECK(!decode_triangle(triangle_beat((1 << 21) - 1, 0, 0, 0, 5, 0, 9, 9, 0, 63)).malformed);
  CHECK(decode_triangle(triangle_beat(1 << 21, 0, 0, 0, 5, 0, 9, 9, 0, 0)).malformed);
  CHECK(decode_triangle(triangle_beat(0, 0, 0, 0, 1 << 21, 0, 9, 9, 0, 0)).malformed);
  CHECK(decode_triangle(triangle_beat(0, 0, 0, 0, 5, 0, 9, 9, 0, 64)).malformed);
}

// ============================================================================
// Reciprocal and depth plane
// ============================================================================

static void test_depth() {
  // A = 100: e = 6, M = 100 << 17, i = 36, seed = floor(2^31 / 201)
  int e = -1;
  CHECK_EQ(reciprocal(100, &e), 10737418);
  CHECK_EQ(e, 6);
  CHECK_EQ(reciprocal(3221237817LL, &e), 11184768);
  CHECK_EQ(e, 31);
  CHECK_EQ(reciprocal(1, &e), 16777215);
  CHECK_EQ(reciprocal(1LL << 23, &e), 16777215);

  // z equal to x in 1/256 pixel
  Triangle ramp = decode_triangle(triangle_beat(0, 0, 0, 25600, 0, 25600, 0, 25600, 0, 0));
  Plane p = depth_plane(ramp);
  CHECK_EQ(p.e, 29);
  CHECK_EQ(p.recip, 13743895);
  CHECK_EQ(p.gx, 65535);
  CHECK_EQ(p.gy, 0);
  CHECK_EQ(sample_depth(ramp, p, 32, 0, 0, 3, 2, 0), 848);
  CHECK_EQ(sample_depth(ramp, p, 32, 0, 0, 3, 2, 1), 976);
  CHECK_EQ(sample_depth(ramp, p, 32, 0, 0, 31, 0, 3), 8112);

  // General plane with both gradients
  Triangle general =
      decode_triangle(triangle_beat(1000, 700, 9000000, 5000, 1500, 100, 2000, 6000, 16777215, 0));
  CHECK_EQ(general.area, 20400000);
  Plane q = depth_plane(general);
  CHECK_EQ(q.e, 24);
  CHECK_EQ(q.recip, 13797793);
  CHECK_EQ(q.gx, -173224634);
  CHECK_EQ(q.gy, 128851357);
  CHECK_EQ(sample_depth(general, q, 32, 0, 0, 10, 10, 0), 8416504);
  CHECK_EQ(sample_depth(general, q, 32, 0, 0, 8, 5, 2), 7589438);
  CHECK_EQ(sample_depth(general, q, 32, 0, 0, 12, 20, 3), 12157274);

  // Steep planes saturate the gradient at 2^36 - 1
  Triangle steep = decode_triangle(triangle_beat(0, 0, 0, 1, 0, 16777215, 0, 2560, 0, 0));
  Plane stp = depth_plane(steep);
  CHECK_EQ(stp.gx, (1LL << 36) - 1);
  CHECK_EQ(stp.gy, 0);
  Triangle falling = decode_triangle(triangle_beat(0, 0, 16777215, 1, 0, 0, 0, 2560, 16777215, 0));
  CHECK_EQ(depth_plane(falling).gx, -((1LL << 36) - 1));

  // Same triangle in the other winding gives the same plane
  Triangle swapped =
      decode_triangle(triangle_beat(1000, 700, 9000000, 2000, 6000, 16777215, 5000, 1500, 100, 0));
  Plane r = depth_plane(swapped);
  CHECK(swapped.front);
  CHECK_EQ(r.gx, q.gx);
  CHECK_EQ(r.gy, q.gy);

  // Tile origin does not change the sample depth
  CHECK_EQ(sample_depth(general, q, 16, 0, 1, 12, 4, 3), 12157274);

  // Points past the vertices clamp to the vertex depth range
  CHECK_EQ(sample_depth(ramp, p, 32, 4, 0, 22, 0, 0), 25600);
  Triangle shifted = decode_triangle(triangle_beat(2560, 0, 1000, 28160, 0, 26600, 2560, 25600, 1000, 0));
  Plane sp = depth_plane(shifted);
  CHECK_EQ(sample_depth(shifted, sp, 32, 0, 0, 0, 0, 0), 1000);
  CHECK_EQ(sample_depth(shifted, sp, 32, 0, 0, 3, 2, 0), 1000);
  CHECK_EQ(sample_depth(shifted, sp, 32, 0, 0, 13, 2, 0), 1000 + 848);

  // Flat plane is exact
  Triangle flat = decode_triangle(triangle_beat(0, 0, 777, 9000, 0, 777, 0, 9000, 777, 0));
  Plane fp = depth_plane(flat);
  CHECK_EQ(fp.gx, 0);
  CHECK_EQ(sample_depth(flat, fp, 32, 0, 0, 7, 9, 2), 777);
}

// ============================================================================
// Stencil, compare and conversions
// ============================================================================

static void test_stencil() {
  CHECK(!compare(0, 1, 1));
  CHECK(compare(1, 1, 2) && !compare(1, 2, 2));
  CHECK(compare(2, 2, 2) && !compare(2, 1, 2));
  CHECK(compare(3, 2, 2) && !compare(3, 3, 2));
  CHECK(compare(4, 3, 2) && !compare(4, 2, 2));
  CHECK(compare(5, 3, 2) && !compare(5, 2, 2));
  CHECK(compare(6, 2, 2) && !compare(6, 1, 2));
  CHECK(compare(7, 0, 9));

  CHECK_EQ(stencil_op(0, 7, 9), 7);
  CHECK_EQ(stencil_op(1, 7, 9), 0);
  CHECK_EQ(stencil_op(2, 7, 9), 9);
  CHECK_EQ(stencil_op(3, 255, 9), 255);
  CHECK_EQ(stencil_op(3, 7, 9), 8);
  CHECK_EQ(stencil_op(4, 0, 9), 0);
  CHECK_EQ(stencil_op(4, 7, 9), 6);
  CHECK_EQ(stencil_op(5, 0x5A, 9), 0xA5);
  CHECK_EQ(stencil_op(6, 255, 9), 0);
  CHECK_EQ(stencil_op(7, 0, 9), 255);

  CHECK_EQ(unorm_convert(32768, 8), 128);
  CHECK_EQ(unorm_convert(65535, 8), 255);
  CHECK_EQ(unorm_convert(65535, 10), 1023);
  CHECK_EQ(unorm_convert(40000, 2), 2);
  CHECK_EQ(unorm_convert(40000, 10), 624);

  State s = plain_state();
  s.depth_test  = true;
  s.depth_func  = 3;
  s.depth_write = true;
  s.stencil_en  = true;
  s.cull        = 2;
  s.front       = {4, 5, 6, 7, 0xAB, 0xCD, 0xEF};
  s.back        = {1, 2, 3, 4, 0x12, 0x34, 0x56};
  s.blend_en    = true;
  s.eq_rgb      = 2;
  s.src_alpha   = 14;
  s.constant[3] = 0xBEEF;
  s.discard_knob = 42;
  State t = decode_state(encode_state(s));
  CHECK_EQ(t.front.op_pass, 7);
  CHECK_EQ(t.back.write_mask, 0x56);
  CHECK_EQ(t.src_alpha, 14);
  CHECK_EQ(t.constant[3], 0xBEEF);
  CHECK_EQ(t.discard_knob, 42);
  CHECK_EQ(encode_state(s).w[0] & 0xFF, 0x80 | 0x20 | 0x10 | 0x06 | 0x01);
}

// ============================================================================
// Blend equations and factors
// ============================================================================

static void test_blend() {
  // s = 200, d = 100, fs = As = 128, fd = 255 - 128
  CHECK_EQ(blend_mul(200, 128, 8), 100);
  CHECK_EQ(blend_mul(100, 127, 8), 50);
  CHECK_EQ(blend_mul(255, 255, 8), 255);
  CHECK_EQ(blend_mul(3, 3, 2), 3);
  CHECK_EQ(blend_mul(2, 1, 2), 1);
  CHECK_EQ(blend_mul(1023, 512, 10), 512);
  CHECK_EQ(blend_equation(0, 200, 100, 128, 127, 255), 150);
  CHECK_EQ(blend_equation(1, 200, 100, 128, 127, 255), 50);
  CHECK_EQ(blend_equation(2, 200, 100, 128, 127, 255), 0);
  CHECK_EQ(blend_equation(2, 100, 200, 128, 127, 255), 50);
  CHECK_EQ(blend_equation(1, 100, 200, 128, 127, 255), 0);  // 50 - 100 clamps
  CHECK_EQ(blend_equation(2, 100, 200, 64, 255, 255), 175);
  CHECK_EQ(blend_equation(3, 200, 100, 0, 0, 255), 100);
  CHECK_EQ(blend_equation(4, 200, 100, 0, 0, 255), 200);
  CHECK_EQ(blend_equation(0, 255, 255, 255, 255, 255), 255);

  // Factor table at 8 bits: s 200, d 100, As 128, Ad 40, Ac 30, C 20
  const uint32_t rgb[15]   = {0, 255, 200, 55, 100, 155, 128, 127, 40, 215, 20, 235, 30, 225, 128};
  const uint32_t alpha[15] = {0, 255, 128, 127, 40, 215, 128, 127, 40, 215, 30, 225, 30, 225, 255};
  for (uint32_t code = 0; code < 15; code++) {
    CHECK_EQ(blend_factor(code, false, 255, 200, 100, 128, 40, 30, 20), rgb[code]);
    CHECK_EQ(blend_factor(code, true, 255, 200, 100, 128, 40, 30, 20), alpha[code]);
  }
  CHECK_EQ(blend_factor(14, false, 255, 200, 100, 128, 200, 30, 20), 55);

  // Factor code 15 acts as ZERO, and equation codes 5 to 7 as ADD
  CHECK_EQ(blend_factor(15, false, 255, 200, 100, 128, 40, 30, 20), 0);
  CHECK_EQ(blend_factor(15, true, 255, 200, 100, 128, 40, 30, 20), 0);
  for (uint32_t eq = 5; eq < 8; eq++) CHECK_EQ(blend_equation(eq, 200, 100, 128, 127, 255), 150);

  // Whole sample, RGBA8 source-over with the alpha write masked off
  State st = plain_state();
  st.blend_en   = true;
  st.src_rgb    = 6;
  st.dst_rgb    = 7;
  st.src_alpha  = 1;
  st.dst_alpha  = 1;
  st.color_mask = 7;
  uint16_t src[4] = {65535, 0, 32768, 32896};  // 255, 0, 128, As 128
  uint32_t dst = 0x40FF0064;                   // R 100, G 0, B 255, A 64
  // R: mul(255,128)+mul(100,127) = 128+50, G: 0+0, B: mul(128,128)+mul(255,127) = 64+127
  CHECK_EQ(blend_sample(st, false, dst, src), 0x40BF00B2);

  // RGB10A2: destination alpha 2 becomes 682 for the RGB factors
  State st10 = plain_state();
  st10.blend_en  = true;
  st10.src_rgb   = 0;
  st10.dst_rgb   = 8;
  st10.src_alpha = 0;
  st10.dst_alpha = 1;
  uint32_t d10 = (2u << 30) | (0u << 20) | (0u << 10) | 1000u;
  uint16_t zero[4] = {0, 0, 0, 0};
  // R: mul(1000, 682) at 10 bits, t = 682512, (682512 + 666) >> 10 = 667
  CHECK_EQ(blend_sample(st10, true, d10, zero), (2u << 30) | 667u);

  // Blend disabled gives the converted source
  State off = plain_state();
  uint16_t full[4] = {65535, 32768, 0, 65535};
  CHECK_EQ(blend_sample(off, false, 0, full), 0xFF0080FF);
  CHECK_EQ(blend_sample(off, true, 0, full), (3u << 30) | (0u << 20) | (512u << 10) | 1023u);

  // Resolve rounds to nearest with ties upward
  uint32_t four[4] = {0x00000201, 0x00000201, 0x00000201, 0x00000203};
  CHECK_EQ(resolve_pixel(false, four), 0x00000202);
  uint32_t four10[4] = {1u << 30, 1u << 30, 3u << 30, 0u};
  CHECK_EQ(resolve_pixel(true, four10), 1u << 30);
}

// ============================================================================
// Sample box
// ============================================================================

static void test_sample_box() {
  // Sample offsets in 1/256 pixel: x 80, 208, 48, 176 and y 48, 80, 176, 208
  const uint32_t base = 256 * 10;
  Triangle gap = decode_triangle(triangle_beat(base + 100, base + 100, 0, base + 140, base + 100, 0,
                                               base + 100, base + 140, 0, 0));
  CHECK(sample_box_empty(gap, 64, 64));

  // x holds S3 only and y holds S0 only, so no single sample fits
  Triangle mixed = decode_triangle(triangle_beat(base + 100, base + 40, 0, base + 176, base + 40, 0,
                                                 base + 100, base + 60, 0, 0));
  CHECK(sample_box_empty(mixed, 64, 64));

  // Box reaching S3 in both axes holds a sample
  Triangle reach = decode_triangle(triangle_beat(base + 100, base + 100, 0, base + 176, base + 100, 0,
                                                 base + 100, base + 208, 0, 0));
  CHECK(!sample_box_empty(reach, 64, 64));

  // Same box outside the target holds nothing
  CHECK(sample_box_empty(reach, 10, 64));
  CHECK(!sample_box_empty(reach, 11, 11));
  CHECK(sample_box_empty(reach, 11, 10));

  // The box rule looks at the box alone, so a sliver that misses every sample survives
  Triangle sliver = decode_triangle(triangle_beat(base + 100, base + 100, 0, base + 200, base + 110, 0,
                                                  base + 100, base + 220, 0, 0));
  CHECK(!sample_box_empty(sliver, 64, 64));
}

// ============================================================================
// Binning
// ============================================================================

static void test_binning() {
  Build large = large_build();

  // Large triangle goes to group lists
  {
    Frame f = make_frame(512, 512);
    f.beats.push_back(triangle_beat(0, 0, 0, px256(300), 0, 0, 0, px256(300), 0, 0));
    finish(f);
    Expected x = run_frame(large, f);
    CHECK(x.tile_lists.empty());
    // Groups of 128 px, 3x3 candidates, three beyond the hypotenuse
    CHECK_EQ(x.group_entries, 6);
    CHECK(x.group_lists.count(0) && x.group_lists.count(2) && x.group_lists.count(65));
    CHECK(x.group_lists.count(128) && !x.group_lists.count(66) && !x.group_lists.count(130));
    CHECK_EQ(x.tile_entries, 0);
  }

  // Hypotenuse misses the far corner tile of a 2x2 candidate span
  {
    Frame f = make_frame(512, 512);
    f.beats.push_back(triangle_beat(px256(10), px256(10), 0, px256(40), px256(10), 0, px256(10),
                                    px256(40), 0, 0));
    finish(f);
    Expected x = run_frame(large, f);
    CHECK_EQ(x.tile_entries, 3);
    CHECK(x.tile_lists.count(0) && x.tile_lists.count(1) && x.tile_lists.count(256));
    CHECK(!x.tile_lists.count(257));
    CHECK_EQ(x.empty_entries, 0);
  }

  // Small triangle astride a tile corner is listed where it covers a sample only.
  // It covers S1 of pixel (31, 31). Tiles (1, 0) and (0, 1) pass the
  // rectangle test but hold no covered sample.
  {
    Frame f = make_frame(512, 512);
    uint32_t c = 256 * 31;
    f.beats.push_back(triangle_beat(c + 190, c + 60, 0, c + 330, c + 60, 0, c + 190, c + 330, 0, 0));
    finish(f);
    Expected x = run_frame(large, f);
    CHECK_EQ(x.tile_entries, 1);
    CHECK(x.tile_lists.count(0));
    Triangle t = decode_triangle(f.beats[0]);
    CHECK(inside(t, c + 208, c + 80));
    CHECK(!inside(t, c + 304, c + 176));
    CHECK(rect_test(t, 8192 + 48, 2 * 8192 - 48, 48, 8192 - 48));
    CHECK(rect_test(t, 48, 8192 - 48, 8192 + 48, 2 * 8192 - 48));
    CHECK(!covers_any_sample(large, f.desc, f.beats[0], 1, 0));
  }

  // Group level starts above 8 candidate tiles (4x2 stays per tile, 3x3 does not)
  {
    Frame f = make_frame(512, 512);
    f.beats.push_back(triangle_beat(px256(1), px256(1), 0, px256(127), px256(1), 0, px256(1),
                                    px256(63), 0, 0));
    f.beats.push_back(triangle_beat(px256(1), px256(1), 0, px256(95), px256(1), 0, px256(1),
                                    px256(95), 0, 0));
    finish(f);
    Expected x = run_frame(large, f);
    CHECK_EQ(x.group_entries, 1);
    CHECK(x.group_lists[0] == std::vector<uint32_t>({1}));
    CHECK_EQ(x.tile_entries, 6);  // the 4x2 triangle misses (2, 1) and (3, 1)
    CHECK(x.tile_lists.count(2) && !x.tile_lists.count(258) && !x.tile_lists.count(259));
  }

  // Entries are in submission order and sequence numbers count malformed beats
  {
    Frame f = make_frame(64, 64);
    Beat bubble = {};
    bubble.no_triangle = true;
    f.beats.push_back(triangle_beat(0, 0, 0, 2560, 0, 0, 0, 2560, 0, 0));      // seq 0
    f.beats.push_back(bubble);
    f.beats.push_back(triangle_beat(0, 0, 0, 2560, 0, 0, 0, 2560, 0, 99));     // seq 1, malformed
    f.beats.push_back(triangle_beat(0, 0, 0, 0, 0, 0, 0, 0, 0, 0));            // seq 2, zero area
    f.beats.push_back(triangle_beat(0, 0, 0, 0, 2560, 0, 2560, 0, 0, 1));      // seq 3, front
    f.beats.push_back(triangle_beat(0, 0, 0, 2560, 0, 0, 0, 2560, 0, 1));      // seq 4, back
    f.beats.push_back(triangle_beat(0, 0, 0, 2560, 0, 0, 0, 2560, 0, 0));      // seq 5
    State cull_back = plain_state();
    cull_back.cull = 2;
    f.states[1] = encode_state(cull_back);
    finish(f);
    Expected x = run_frame(large, f);
    CHECK_EQ(x.tri_received, 6);
    CHECK_EQ(x.tri_malformed, 1);
    CHECK_EQ(x.tri_culled, 2);
    CHECK(x.tile_lists[0] == std::vector<uint32_t>({0, 3, 5}));
  }

  // Covering triangle at the 8191 edge of a full-size target
  {
    Frame f = make_frame(8192, 64);
    uint32_t r = (1u << 21) - 1;
    f.beats.push_back(triangle_beat(r - 200, 0, 0, r, 0, 0, r, 200, 0, 0));
    finish(f);
    Expected x = run_frame(large, f);
    CHECK_EQ(x.tile_entries, 1);
    CHECK(x.tile_lists.count(255));
    CHECK(covers_any_sample(large, f.desc, f.beats[0], 255, 0));
  }
}

// ============================================================================
// Sample window
// ============================================================================

// Brute force over every sample of the tile inside the target
static int covered_samples(const Build& b, const Desc& d, const Triangle& t, uint32_t tx,
                           uint32_t ty) {
  int count = 0;
  for (uint32_t y = ty * b.tile_px; y < std::min<uint32_t>((ty + 1) * b.tile_px, d.height); y++)
    for (uint32_t x = tx * b.tile_px; x < std::min<uint32_t>((tx + 1) * b.tile_px, d.width); x++)
      for (int k = 0; k < 4; k++)
        if (inside(t, 256LL * x + 16 * SAMPLE_X[k], 256LL * y + 16 * SAMPLE_Y[k])) count++;
  return count;
}

static std::set<uint32_t> listed_tiles(const Build& b, const Desc& d, const Beat& beat) {
  Frame f;
  f.desc = d;
  StateWords plain = encode_state(plain_state());
  for (int i = 0; i < 64; i++) f.states[i] = plain;
  f.beats.assign(1, beat);
  f.beats.back().last = true;
  std::set<uint32_t> tiles;
  for (const BinnedTriangle& binned : bin_frame(b, f))
    if (!binned.group) tiles.insert(binned.cells.begin(), binned.cells.end());
  return tiles;
}

// Every tile with a covered sample is listed. A box inside a 2x2-pixel
// window is listed exactly where it covers a sample. Returns the number of
// listed tiles without a covered sample.
static int check_window(const Build& b, const Desc& d, const Beat& beat) {
  Triangle t = decode_triangle(beat);
  if (t.malformed || t.area == 0 || sample_box_empty(t, d.width, d.height)) return 0;
  std::set<uint32_t> listed = listed_tiles(b, d, beat);
  int64_t span = 256LL * b.tile_px;
  if ((t.bx1 / span - t.bx0 / span + 1) * (t.by1 / span - t.by0 / span + 1) > 8) return 0;
  bool tiny = (t.bx1 >> 8) - (t.bx0 >> 8) <= 1 && (t.by1 >> 8) - (t.by0 >> 8) <= 1;
  int  empty = 0;
  uint32_t tiles_x = (d.width + b.tile_px - 1) / b.tile_px;
  uint32_t tiles_y = (d.height + b.tile_px - 1) / b.tile_px;
  for (int64_t ty = t.by0 / span; ty <= t.by1 / span && ty < tiles_y; ty++)
    for (int64_t tx = t.bx0 / span; tx <= t.bx1 / span && tx < tiles_x; tx++) {
      bool covered = covered_samples(b, d, t, (uint32_t)tx, (uint32_t)ty) > 0;
      bool is_listed = listed.count((uint32_t)(256 * ty + tx)) > 0;
      if (covered) CHECK(is_listed);
      if (tiny) CHECK_EQ(is_listed, covered);
      if (is_listed && !covered) empty++;
    }
  return empty;
}

static void test_sample_window() {
  Build large = large_build();
  Desc  d     = make_desc(512, 512);

  // Hypotenuse x + y = 64.445 px grazes the corner of tile (1, 1): it passes
  // the rectangle test there but covers no sample, and the 4x4 window
  // [30, 33] holds every piece.
  {
    Beat beat = triangle_beat(7798, 7798, 0, 8700, 7798, 0, 7798, 8700, 0, 0);
    Triangle t = decode_triangle(beat);
    CHECK(rect_test(t, 8192 + 48, 2 * 8192 - 48, 8192 + 48, 2 * 8192 - 48));
    CHECK_EQ(covered_samples(large, d, t, 1, 1), 0);
    CHECK(covered_samples(large, d, t, 1, 0) > 0);
    CHECK(covered_samples(large, d, t, 0, 1) > 0);
    CHECK(listed_tiles(large, d, beat) == std::set<uint32_t>({0, 1, 256}));
    CHECK_EQ(check_window(large, d, beat), 0);
  }

  // Sliver along the x = 32 tile edge, over pixel rows 10 to 12. It reaches
  // into tile (1, 0) at y = 10.1 between the sample rows there.
  {
    Beat beat = triangle_beat(px256(31.75), px256(10.0), 0, px256(32.25), px256(10.1), 0,
                              px256(31.8), px256(12.9), 0, 0);
    Triangle t = decode_triangle(beat);
    CHECK(rect_test(t, 8192 + 48, 2 * 8192 - 48, 48, 8192 - 48));
    CHECK_EQ(covered_samples(large, d, t, 1, 0), 0);
    CHECK(listed_tiles(large, d, beat) == std::set<uint32_t>({0}));
    CHECK_EQ(check_window(large, d, beat), 0);

    // Longer than the window and wider near the top, so it covers a sample
    // of tile (1, 0) in part 1
    Beat longer = triangle_beat(px256(31.75), px256(10.0), 0, px256(32.25), px256(10.1), 0,
                                px256(31.8), px256(20.9), 0, 0);
    CHECK(covered_samples(large, d, decode_triangle(longer), 1, 0) > 0);
    CHECK(listed_tiles(large, d, longer) == std::set<uint32_t>({0, 1}));
    check_window(large, d, longer);
  }

  // One covered sample in the neighbour tile keeps that tile listed
  {
    Beat beat = triangle_beat(px256(30.1), px256(5.0), 0, px256(32.4), px256(5.15), 0, px256(30.2),
                              px256(7.5), 0, 0);
    Triangle t = decode_triangle(beat);
    CHECK_EQ(covered_samples(large, d, t, 1, 0), 1);
    CHECK(listed_tiles(large, d, beat) == std::set<uint32_t>({0, 1}));
    CHECK_EQ(check_window(large, d, beat), 0);
  }

  // Random small triangles and slivers at tile corners and edges, both
  // builds, with clipped border tiles and the target's far edge
  std::mt19937_64 rng(7);
  auto real = [&rng]() { return (double)(rng() >> 11) / 9007199254740992.0; };
  for (const Build& b : {large_build(), small_build()}) {
    int listed_empty = 0;
    for (int i = 0; i < 6000; i++) {
      uint32_t w = (i % 3 == 0) ? b.max_rt : 40 + (uint32_t)(rng() % 300);
      uint32_t h = (i % 3 == 0) ? b.max_rt : 40 + (uint32_t)(rng() % 300);
      Desc dd = make_desc(w, h);
      double cx = b.tile_px * (double)(rng() % (w / b.tile_px + 1)) + (real() - 0.5) * 0.5;
      double cy = b.tile_px * (double)(rng() % (h / b.tile_px + 1)) + (real() - 0.5) * 0.5;
      if (i % 3 == 0 && i % 2 == 0) cx = b.max_rt - real() * 3;
      double size = (i % 4 == 0) ? 0.6 : 1.0 + real() * 5;
      double px[3], py[3];
      for (int v = 0; v < 3; v++) {
        px[v] = std::max(0.0, std::min(8191.99, cx + (real() - 0.5) * size));
        py[v] = std::max(0.0, std::min(8191.99, cy + (real() - 0.5) * size));
      }
      if (i % 5 == 0) {
        px[2] = px[0] + (px[1] - px[0]) * 0.5 + 0.02;
        py[2] = py[0] + (py[1] - py[0]) * 0.5;
      }
      Beat beat = triangle_beat(px256(px[0]), px256(py[0]), 0, px256(px[1]), px256(py[1]), 0,
                                px256(px[2]), px256(py[2]), 0, 0);
      listed_empty += check_window(b, dd, beat);
    }
    std::printf("info: %d px tiles, sample window sweep lists %d tiles without a covered sample\n",
                b.tile_px, listed_empty);
  }
}

// ============================================================================
// Sample window parts
// ============================================================================

// The checks below use their own edge arithmetic on the raw stream
// coordinates and their own sample pattern, apart from the model's
static const int PATTERN_X[4] = {5, 13, 3, 11};
static const int PATTERN_Y[4] = {3, 5, 11, 13};

struct RawTriangle {
  int64_t x[3], y[3];
  int64_t bx0, bx1, by0, by1;
  bool    flat;
};

static RawTriangle raw_triangle(int64_t x0, int64_t y0, int64_t x1, int64_t y1, int64_t x2,
                                int64_t y2) {
  RawTriangle r = {{x0, x1, x2}, {y0, y1, y2}, 0, 0, 0, 0, false};
  int64_t area = (x1 - x0) * (y2 - y0) - (x2 - x0) * (y1 - y0);
  if (area < 0) {
    std::swap(r.x[1], r.x[2]);
    std::swap(r.y[1], r.y[2]);
  }
  r.flat = area == 0;
  r.bx0  = std::min({x0, x1, x2});
  r.bx1  = std::max({x0, x1, x2});
  r.by0  = std::min({y0, y1, y2});
  r.by1  = std::max({y0, y1, y2});
  return r;
}

static Beat raw_beat(const int64_t v[6]) {
  return triangle_beat((uint32_t)v[0], (uint32_t)v[1], 0, (uint32_t)v[2], (uint32_t)v[3], 0,
                       (uint32_t)v[4], (uint32_t)v[5], 0, 0);
}

static bool raw_edge(const RawTriangle& r, int e, int64_t x, int64_t y) {
  int a = e, b = (e + 1) % 3;
  int64_t value = (r.x[b] - r.x[a]) * (y - r.y[a]) - (r.y[b] - r.y[a]) * (x - r.x[a]);
  bool top_left = (r.y[b] == r.y[a] && r.x[b] > r.x[a]) || r.y[b] < r.y[a];
  return value - (top_left ? 0 : 1) >= 0;
}

static bool raw_inside(const RawTriangle& r, int64_t x, int64_t y) {
  return !r.flat && raw_edge(r, 0, x, y) && raw_edge(r, 1, x, y) && raw_edge(r, 2, x, y);
}

static bool raw_rect(const RawTriangle& r, int64_t x0, int64_t x1, int64_t y0, int64_t y1) {
  if (r.bx1 < x0 || r.bx0 > x1 || r.by1 < y0 || r.by0 > y1) return false;
  for (int e = 0; e < 3; e++) {
    int a = e, b = (e + 1) % 3;
    int64_t cx = (r.y[b] < r.y[a]) ? x1 : x0;
    int64_t cy = (r.x[b] > r.x[a]) ? y1 : y0;
    if (!raw_edge(r, e, cx, cy)) return false;
  }
  return true;
}

// Covered sample in pixels [c0, c1] x [r0, r1]. A sample outside the box
// is outside the triangle, so the caller may clip to the box.
static bool raw_covers(const RawTriangle& r, int64_t c0, int64_t c1, int64_t r0, int64_t r1) {
  for (int64_t y = r0; y <= r1; y++)
    for (int64_t x = c0; x <= c1; x++)
      for (int k = 0; k < 4; k++)
        if (raw_inside(r, 256 * x + 16 * PATTERN_X[k], 256 * y + 16 * PATTERN_Y[k])) return true;
  return false;
}

static bool raw_tile_covered(const RawTriangle& r, int T, uint32_t W, uint32_t H, uint32_t tile) {
  int64_t tx = tile % 256, ty = tile / 256;
  int64_t c0 = std::max<int64_t>(T * tx, r.bx0 >> 8);
  int64_t c1 = std::min<int64_t>({T * tx + T - 1, (int64_t)W - 1, r.bx1 >> 8});
  int64_t r0 = std::max<int64_t>(T * ty, r.by0 >> 8);
  int64_t r1 = std::min<int64_t>({T * ty + T - 1, (int64_t)H - 1, r.by1 >> 8});
  return raw_covers(r, c0, c1, r0, r1);
}

// Every tile of the target holding a covered sample
static std::set<uint32_t> raw_covered_tiles(const RawTriangle& r, int T, uint32_t W, uint32_t H) {
  std::set<uint32_t> tiles;
  int64_t c1 = std::min<int64_t>((int64_t)W - 1, r.bx1 >> 8);
  int64_t r1 = std::min<int64_t>((int64_t)H - 1, r.by1 >> 8);
  for (int64_t y = r.by0 >> 8; y <= r1; y++)
    for (int64_t x = r.bx0 >> 8; x <= c1; x++)
      if (raw_covers(r, x, x, y, y)) tiles.insert((uint32_t)(256 * (y / T) + x / T));
  return tiles;
}

// Sample box holds no sample of the target
static bool raw_box_empty(const RawTriangle& r, uint32_t W, uint32_t H) {
  for (int k = 0; k < 4; k++) {
    bool in_x = false, in_y = false;
    for (int64_t x = r.bx0 >> 8; x <= (r.bx1 >> 8) && x < W; x++) {
      int64_t s = 256 * x + 16 * PATTERN_X[k];
      in_x |= s >= r.bx0 && s <= r.bx1;
    }
    for (int64_t y = r.by0 >> 8; y <= (r.by1 >> 8) && y < H; y++) {
      int64_t s = 256 * y + 16 * PATTERN_Y[k];
      in_y |= s >= r.by0 && s <= r.by1;
    }
    if (in_x && in_y) return false;
  }
  return true;
}

static bool raw_windowed(const RawTriangle& r, int T) {
  int64_t span = 256LL * T;
  return r.bx1 / span - r.bx0 / span <= 1 && r.by1 / span - r.by0 / span <= 1;
}

// Tiles that pass the tile test, where a windowed triangle whose piece lies
// inside the window also needs a covered sample of the piece. The part rule
// lists a subset. Sets group when the triangle goes to group lists instead.
static std::set<uint32_t> coarse_tiles(const RawTriangle& r, int T, uint32_t W, uint32_t H,
                                       bool& group) {
  std::set<uint32_t> tiles;
  group = false;
  if (r.flat || raw_box_empty(r, W, H)) return tiles;

  int64_t span    = 256LL * T;
  int64_t tiles_x = (W + T - 1) / T, tiles_y = (H + T - 1) / T;
  int64_t tx0 = r.bx0 / span, tx1 = std::min(r.bx1 / span, tiles_x - 1);
  int64_t ty0 = r.by0 / span, ty1 = std::min(r.by1 / span, tiles_y - 1);
  if (tx0 > tx1 || ty0 > ty1) return tiles;
  if ((tx1 - tx0 + 1) * (ty1 - ty0 + 1) > 8) {
    group = true;
    return tiles;
  }

  int64_t px0 = r.bx0 >> 8, px1 = r.bx1 >> 8, py0 = r.by0 >> 8, py1 = r.by1 >> 8;
  int64_t wx = (r.bx1 / span != r.bx0 / span) ? T * (r.bx1 / span) - 2 : px0;
  int64_t wy = (r.by1 / span != r.by0 / span) ? T * (r.by1 / span) - 2 : py0;
  for (int64_t ty = ty0; ty <= ty1; ty++)
    for (int64_t tx = tx0; tx <= tx1; tx++) {
      int64_t x0 = span * tx + 48, x1 = 256 * (std::min<int64_t>(T * tx + T, W) - 1) + 208;
      int64_t y0 = span * ty + 48, y1 = 256 * (std::min<int64_t>(T * ty + T, H) - 1) + 208;
      if (!raw_rect(r, x0, x1, y0, y1)) continue;
      if (raw_windowed(r, T)) {
        int64_t a0 = std::max<int64_t>(T * tx, px0);
        int64_t a1 = std::min<int64_t>({T * tx + T - 1, (int64_t)W - 1, px1});
        int64_t b0 = std::max<int64_t>(T * ty, py0);
        int64_t b1 = std::min<int64_t>({T * ty + T - 1, (int64_t)H - 1, py1});
        bool in_window = a0 >= wx && a1 <= wx + 3 && b0 >= wy && b1 <= wy + 3;
        if (in_window && !raw_covers(r, a0, a1, b0, b1)) continue;
      }
      tiles.insert((uint32_t)(256 * ty + tx));
    }
  return tiles;
}

// Nearest sample coordinate inward from v on one axis, by scanning the
// sample positions of the pixels around it
static int64_t raw_snap(int64_t v, const int pattern[4], bool up) {
  int64_t best = up ? INT64_MAX : INT64_MIN;
  for (int64_t p = (v >> 8) - 1; p <= (v >> 8) + 1; p++)
    for (int k = 0; k < 4; k++) {
      int64_t s = 256 * p + 16 * pattern[k];
      if (up && s >= v) best = std::min(best, s);
      if (!up && s <= v) best = std::max(best, s);
    }
  return best;
}

// Tiles of the part rule, with each pixel of a piece sorted into its
// part and each part taken as the span of its pixels
static std::set<uint32_t> part_rule_tiles(const RawTriangle& r, int T, uint32_t W,
                                          uint32_t H, bool& group) {
  std::set<uint32_t> tiles = coarse_tiles(r, T, W, H, group);
  if (group || !raw_windowed(r, T)) return tiles;

  int64_t span = 256LL * T;
  int64_t px0 = r.bx0 >> 8, px1 = r.bx1 >> 8, py0 = r.by0 >> 8, py1 = r.by1 >> 8;
  int64_t wx = (r.bx1 / span != r.bx0 / span) ? T * (r.bx1 / span) - 2 : px0;
  int64_t wy = (r.by1 / span != r.by0 / span) ? T * (r.by1 / span) - 2 : py0;
  int64_t sx0 = raw_snap(r.bx0, PATTERN_X, true), sx1 = raw_snap(r.bx1, PATTERN_X, false);
  int64_t sy0 = raw_snap(r.by0, PATTERN_Y, true), sy1 = raw_snap(r.by1, PATTERN_Y, false);

  // Every coarse tile passes the tile test
  std::set<uint32_t> kept;
  for (uint32_t tile : tiles) {
    int64_t tx = tile % 256, ty = tile / 256;
    int64_t a0 = std::max<int64_t>(T * tx, px0);
    int64_t a1 = std::min<int64_t>({T * tx + T - 1, (int64_t)W - 1, px1});
    int64_t b0 = std::max<int64_t>(T * ty, py0);
    int64_t b1 = std::min<int64_t>({T * ty + T - 1, (int64_t)H - 1, py1});

    int64_t c0[6], c1[6], r0[6], r1[6];
    for (int part = 0; part < 6; part++) {
      c0[part] = r0[part] = INT64_MAX;
      c1[part] = r1[part] = INT64_MIN;
    }
    bool hit = false;
    for (int64_t y = b0; y <= b1; y++)
      for (int64_t x = a0; x <= a1; x++) {
        bool in_columns = x >= wx && x <= wx + 3;
        bool in_rows    = y >= wy && y <= wy + 3;
        int  part       = (in_columns && in_rows) ? 1
                          : (y < wy)                ? 2
                          : (y > wy + 3)            ? 3
                          : (x < wx)                ? 4
                                                    : 5;
        if (part == 1) {
          hit = hit || raw_covers(r, x, x, y, y);
          continue;
        }
        c0[part] = std::min(c0[part], x);
        c1[part] = std::max(c1[part], x);
        r0[part] = std::min(r0[part], y);
        r1[part] = std::max(r1[part], y);
      }
    for (int part = 2; part <= 5 && !hit; part++) {
      if (c0[part] > c1[part]) continue;
      int64_t x0 = std::max(256 * c0[part] + 48, sx0), x1 = std::min(256 * c1[part] + 208, sx1);
      int64_t y0 = std::max(256 * r0[part] + 48, sy0), y1 = std::min(256 * r1[part] + 208, sy1);
      hit = x0 <= x1 && y0 <= y1 && raw_rect(r, x0, x1, y0, y1);
    }
    if (hit) kept.insert(tile);
  }
  return kept;
}

static std::set<uint32_t> model_tiles(const Build& b, uint32_t W, uint32_t H, const int64_t v[6]) {
  return listed_tiles(b, make_desc(W, H), raw_beat(v));
}

static void test_window_parts() {
  Build large = large_build();
  Build small = small_build();
  bool  group = false;

  // Tile (1, 1) of a 512x512 target drops. Hypotenuse x + y <= 16486 passes
  // the tile corner (8240, 8240), misses part 1, pixels [32, 33] squared
  // (lowest sample sum 16384 + 128 = 16512), and fails parts 3 and 5 at
  // 8240 + 8752 = 16992.
  {
    const int64_t v[6] = {5120, 5120, 11366, 5120, 5120, 11366};
    RawTriangle r = raw_triangle(v[0], v[1], v[2], v[3], v[4], v[5]);
    CHECK(raw_rect(r, 8240, 16336, 8240, 16336));
    CHECK(!raw_tile_covered(r, 32, 512, 512, 257));
    CHECK(!raw_rect(r, 8240, 11344, 8752, 11344));
    CHECK(coarse_tiles(r, 32, 512, 512, group) == std::set<uint32_t>({0, 1, 256, 257}));
    CHECK(model_tiles(large, 512, 512, v) == std::set<uint32_t>({0, 1, 256}));
  }

  // Mirror image on the small build, tile (0, 0) drops. Hypotenuse
  // x + y >= 8090 passes the tile corner (4048, 4048), misses part 1, pixels
  // [14, 15] squared (highest sample sum 7680 + 384 = 8064), and fails parts
  // 2 and 4 at 4048 + 3536 = 7584.
  {
    const int64_t v[6] = {7168, 7168, 922, 7168, 7168, 922};
    RawTriangle r = raw_triangle(v[0], v[1], v[2], v[3], v[4], v[5]);
    CHECK(raw_rect(r, 48, 4048, 48, 4048));
    CHECK(!raw_tile_covered(r, 16, 64, 64, 0));
    CHECK(!raw_rect(r, 944, 4048, 944, 3536));
    CHECK(coarse_tiles(r, 16, 64, 64, group) == std::set<uint32_t>({0, 1, 256, 257}));
    CHECK(model_tiles(small, 64, 64, v) == std::set<uint32_t>({1, 256, 257}));
  }

  // The snap drops tile (1, 0). Inside the edge from (102, 256) to
  // (4250, 2330) means 2*(y - 256) > x - 102. Part 3, column 16 by rows
  // [5, 9], has its corner at (4144, sy1 = 2256), where 4000 < 4042.
  // Unsnapped, y1 = 2330 would give 4148 and pass.
  {
    const int64_t v[6] = {102, 256, 4250, 2330, 102, 2330};
    RawTriangle r = raw_triangle(v[0], v[1], v[2], v[3], v[4], v[5]);
    CHECK(raw_rect(r, 4144, 8144, 48, 4048));
    CHECK(!raw_tile_covered(r, 16, 64, 64, 1));
    CHECK(!raw_rect(r, 4144, 4176, 1328, 2256));
    CHECK(raw_rect(r, 4144, 4176, 1328, 2330));
    CHECK(coarse_tiles(r, 16, 64, 64, group) == std::set<uint32_t>({0, 1}));
    CHECK(model_tiles(small, 64, 64, v) == std::set<uint32_t>({0}));
  }

  // A 13x20 target cuts off the window columns [14, 17], so part 1 of tile
  // (0, 0) has no columns and part 4 keeps its rows [2, 5]. Part 3 fails,
  // because the hypotenuse y = 640 + 0.7*(x - 2688) lies at 1054 for
  // x = 3280, above the corner row 1584. Part 4 keeps the covered tile.
  {
    const int64_t v[6] = {2688, 640, 5248, 640, 5248, 2432};
    RawTriangle r = raw_triangle(v[0], v[1], v[2], v[3], v[4], v[5]);
    CHECK(raw_tile_covered(r, 16, 13, 20, 0));
    CHECK(!raw_covers(r, 10, 12, 6, 9));
    CHECK(!raw_rect(r, 2736, 3280, 1584, 2384));
    CHECK(model_tiles(small, 13, 20, v) == std::set<uint32_t>({0}));
  }
}

// Small random triangles on odd target sizes, both tile sizes. Every tile
// with a covered sample is listed, the list is a subset of the coarse list,
// a triangle that is not windowed keeps the coarse list, and the list matches
// the part rule as computed above.
static void test_window_parts_random() {
  std::mt19937_64 rng(23);
  auto uniform = [&rng](int64_t lo, int64_t hi) {
    return lo + (int64_t)(rng() % (uint64_t)(hi - lo + 1));
  };

  for (const Build& b : {large_build(), small_build()}) {
    const int T = b.tile_px;
    uint64_t triangles = 0, windowed = 0, missed = 0, extra = 0, changed = 0, dropped = 0;
    uint64_t group_wrong = 0, differ = 0;
    for (int frame = 0; frame < 300; frame++) {
      uint32_t W = 2 * (uint32_t)uniform(T / 4, 6 * T) + 1;
      uint32_t H = 2 * (uint32_t)uniform(T / 4, 6 * T) + 1;
      Frame f = make_frame(W, H);
      std::vector<RawTriangle> raws;

      for (int i = 0; i < 400; i++) {
        // Anchor on a tile boundary, on the target edge or anywhere
        int64_t ax, ay;
        int where = (int)uniform(0, 3);
        if (where == 0) {
          ax = 256 * T * uniform(0, W / T + 1) + uniform(-768, 768);
          ay = 256 * T * uniform(0, H / T + 1) + uniform(-768, 768);
        } else if (where == 1) {
          ax = 256 * (int64_t)W + uniform(-1024, 512);
          ay = uniform(0, 256 * (int64_t)H + 512);
        } else {
          ax = uniform(0, 256 * (int64_t)W + 512);
          ay = uniform(0, 256 * (int64_t)H + 512);
        }

        int64_t size = uniform(64, (i % 4 == 0) ? 512 * T : 256 * 6);
        int64_t v[6];
        for (int k = 0; k < 3; k++) {
          v[2 * k]     = std::max<int64_t>(0, ax + uniform(-size / 2, size / 2));
          v[2 * k + 1] = std::max<int64_t>(0, ay + uniform(-size / 2, size / 2));
        }
        if (i % 5 == 0) {
          v[4] = (v[0] + v[2]) / 2 + uniform(-24, 24);
          v[5] = (v[1] + v[3]) / 2 + uniform(-24, 24);
          v[4] = std::max<int64_t>(0, v[4]);
          v[5] = std::max<int64_t>(0, v[5]);
        }
        f.beats.push_back(raw_beat(v));
        raws.push_back(raw_triangle(v[0], v[1], v[2], v[3], v[4], v[5]));
      }
      finish(f);

      std::vector<const BinnedTriangle*> by_seq(raws.size(), nullptr);
      std::vector<BinnedTriangle> lists = bin_frame(b, f);
      for (const BinnedTriangle& entry : lists) by_seq[entry.seq] = &entry;

      for (size_t s = 0; s < raws.size(); s++) {
        const RawTriangle& r = raws[s];
        bool coarse_group = false;
        std::set<uint32_t> coarse = coarse_tiles(r, T, W, H, coarse_group);
        const BinnedTriangle* binned = by_seq[s];
        std::set<uint32_t> listed;
        if (binned && !binned->group) listed.insert(binned->cells.begin(), binned->cells.end());
        if (coarse_group) {
          if (binned && !binned->group) group_wrong++;
          continue;
        }
        if (binned && binned->group) group_wrong++;

        triangles++;
        bool is_windowed = raw_windowed(r, T);
        windowed += is_windowed;
        for (uint32_t tile : raw_covered_tiles(r, T, W, H)) missed += listed.count(tile) == 0;
        for (uint32_t tile : listed) extra += coarse.count(tile) == 0;
        if (!is_windowed && listed != coarse) changed++;
        if (is_windowed) dropped += coarse.size() - std::min(coarse.size(), listed.size());
        bool part_group = false;
        if (listed != part_rule_tiles(r, T, W, H, part_group)) {
          if (!differ)
            std::printf("first difference: %d px tiles, %ux%u, (%lld, %lld) (%lld, %lld)"
                        " (%lld, %lld)\n",
                        T, W, H, (long long)r.x[0], (long long)r.y[0], (long long)r.x[1],
                        (long long)r.y[1], (long long)r.x[2], (long long)r.y[2]);
          differ++;
        }
      }
    }
    CHECK_EQ(missed, 0);
    CHECK_EQ(extra, 0);
    CHECK_EQ(changed, 0);
    CHECK_EQ(differ, 0);
    CHECK_EQ(group_wrong, 0);
    CHECK(dropped > 0);
    std::printf("info: %d px tiles, %llu random triangles (%llu windowed), part tests drop %llu"
                " coarse tiles\n",
                T, (unsigned long long)triangles, (unsigned long long)windowed,
                (unsigned long long)dropped);
  }
}

// Share of tile entries without a covered sample on small random triangles,
// 12,000 per frame on a 128x128 target, vertices uniform in a box whose
// corner is uniform over the target. The requirement is under 5 percent.
static void test_empty_share() {
  for (const Build& b : {large_build(), small_build()}) {
    const int T = b.tile_px;
    for (int box_px : {8, 12, 16})
      for (uint64_t seed = 1; seed <= 3; seed++) {
        std::mt19937_64 rng(seed);
        Frame f = make_frame(128, 128);
        std::vector<RawTriangle> raws;
        const int64_t span = 256LL * box_px;
        for (int i = 0; i < 12000; i++) {
          int64_t cx = (int64_t)(rng() % (256 * 128));
          int64_t cy = (int64_t)(rng() % (256 * 128));
          int64_t v[6];
          for (int k = 0; k < 3; k++) {
            v[2 * k]     = cx + (int64_t)(rng() % (uint64_t)(span + 1));
            v[2 * k + 1] = cy + (int64_t)(rng() % (uint64_t)(span + 1));
          }
          f.beats.push_back(raw_beat(v));
          raws.push_back(raw_triangle(v[0], v[1], v[2], v[3], v[4], v[5]));
        }
        finish(f);

        uint64_t entries = 0, empty = 0, coarse_entries = 0, coarse_empty = 0, groups = 0;
        for (const BinnedTriangle& binned : bin_frame(b, f)) {
          if (binned.group) {
            groups++;
            continue;
          }
          for (uint32_t tile : binned.cells) {
            entries++;
            empty += !raw_tile_covered(raws[binned.seq], T, 128, 128, tile);
          }
        }
        for (const RawTriangle& r : raws) {
          bool group = false;
          for (uint32_t tile : coarse_tiles(r, T, 128, 128, group)) {
            coarse_entries++;
            coarse_empty += !raw_tile_covered(r, T, 128, 128, tile);
          }
        }

        double share  = entries ? 100.0 * (double)empty / (double)entries : 100.0;
        double coarse =
            coarse_entries ? 100.0 * (double)coarse_empty / (double)coarse_entries : 100.0;
        CHECK_EQ(groups, 0);
        CHECK(entries > 0);
        CHECK(share < 5.0);
        std::printf("info: %d px tiles, %2d px boxes, seed %llu: %llu of %llu tile entries cover no"
                    " sample, %.2f %% (without part tests %.2f %%)\n",
                    T, box_px, (unsigned long long)seed, (unsigned long long)empty,
                    (unsigned long long)entries, share, coarse);
      }
  }
}

// ============================================================================
// Shared-edge mesh
// ============================================================================

// Jittered grid over [0, span_x] x [0, span_y] pixels, with alternate cells
// split on opposite diagonals and every other triangle wound the other way
static std::vector<Beat> make_mesh(uint32_t span_x, uint32_t span_y, int cells_x, int cells_y,
                                   std::mt19937& rng, uint32_t state_id) {
  std::vector<std::vector<uint32_t>> gx(cells_y + 1, std::vector<uint32_t>(cells_x + 1));
  std::vector<std::vector<uint32_t>> gy = gx;
  std::uniform_int_distribution<int> jitter(-300, 300);
  for (int j = 0; j <= cells_y; j++)
    for (int i = 0; i <= cells_x; i++) {
      int64_t x = (int64_t)256 * span_x * i / cells_x;
      int64_t y = (int64_t)256 * span_y * j / cells_y;
      if (i > 0 && i < cells_x) x += jitter(rng);
      if (j > 0 && j < cells_y) y += jitter(rng);
      gx[j][i] = (uint32_t)x;
      gy[j][i] = (uint32_t)y;
    }

  std::vector<Beat> beats;
  std::uniform_int_distribution<uint32_t> depth(0, 0xFFFFFF);
  auto emit = [&](int i0, int j0, int i1, int j1, int i2, int j2, bool flip) {
    if (flip) {
      std::swap(i1, i2);
      std::swap(j1, j2);
    }
    beats.push_back(triangle_beat(gx[j0][i0], gy[j0][i0], depth(rng), gx[j1][i1], gy[j1][i1],
                                  depth(rng), gx[j2][i2], gy[j2][i2], depth(rng), state_id));
  };
  for (int j = 0; j < cells_y; j++)
    for (int i = 0; i < cells_x; i++) {
      bool flip = (i + j) % 2;
      if (flip) {
        emit(i, j, i + 1, j, i + 1, j + 1, false);
        emit(i, j, i + 1, j + 1, i, j + 1, true);
      } else {
        emit(i, j, i + 1, j, i, j + 1, false);
        emit(i + 1, j, i + 1, j + 1, i, j + 1, true);
      }
    }
  return beats;
}

static void test_mesh(int cells_x, int cells_y, bool expect_groups) {
  std::mt19937 rng(7);
  const uint32_t W = 200, H = 150;
  std::vector<Beat> mesh = make_mesh(W, H, cells_x, cells_y, rng, 0);

  // Direct coverage count
  std::vector<Triangle> tris;
  for (const Beat& b : mesh) tris.push_back(decode_triangle(b));
  uint64_t bad = 0;
  for (uint32_t y = 0; y < H; y++)
    for (uint32_t x = 0; x < W; x++)
      for (int k = 0; k < 4; k++) {
        int hits = 0;
        for (const Triangle& t : tris)
          hits += inside(t, 256LL * x + 16 * SAMPLE_X[k], 256LL * y + 16 * SAMPLE_Y[k]) ? 1 : 0;
        if (hits != 1) bad++;
      }
  CHECK_EQ(bad, 0);

  // Same mesh through the frame, counting with stencil, both builds.
  // The mesh reaches past the target on the right and bottom edges.
  for (int small = 0; small < 2; small++) {
    Build b = small ? small_build() : large_build();
    Frame f = make_frame(W - 7, H - 5);
    f.desc.store_ds = true;
    f.desc.clear_ds = 0x05123456;
    State st = plain_state();
    st.stencil_en = true;
    st.front = {7, 0, 0, 6, 0, 0xFF, 0xFF};
    st.back  = st.front;
    f.states[0] = encode_state(st);
    f.beats = mesh;
    finish(f);
    Expected x = run_frame(b, f);

    uint32_t T = b.tile_px;
    uint32_t tiles_x = (f.desc.width + T - 1) / T;
    uint32_t tiles_y = (f.desc.height + T - 1) / T;
    CHECK_EQ(x.ds.size(), (size_t)tiles_x * tiles_y * 4 * T * T);

    uint64_t wrong = 0;
    for (uint32_t ty = 0; ty < tiles_y; ty++)
      for (uint32_t tx = 0; tx < tiles_x; tx++)
        for (uint32_t py = 0; py < T; py++)
          for (uint32_t px = 0; px < T; px++)
            for (int k = 0; k < 4; k++) {
              size_t w = (size_t)(ty * tiles_x + tx) * 4 * T * T +
                         16 * ((py / 2) * (T / 2) + px / 2) + 4 * (2 * (py % 2) + px % 2) + k;
              bool in_target = T * tx + px < f.desc.width && T * ty + py < f.desc.height;
              uint32_t want = in_target ? 0x06123456u : 0x05123456u;
              if (x.ds[w] != want) wrong++;
            }
    CHECK_EQ(wrong, 0);
    CHECK_EQ(x.tri_culled, 0);

    // Every covered tile lists the triangle, directly or through its group
    uint64_t missing = 0, listed_empty = 0, work_items = 0;
    for (size_t s = 0; s < mesh.size(); s++)
      for (uint32_t ty = 0; ty < tiles_y; ty++)
        for (uint32_t tx = 0; tx < tiles_x; tx++) {
          bool covers = covers_any_sample(b, f.desc, mesh[s], tx, ty);
          bool listed = false;
          auto tl = x.tile_lists.find(256 * ty + tx);
          if (tl != x.tile_lists.end())
            for (uint32_t v : tl->second) listed |= v == s;
          auto gl = x.group_lists.find(64 * (ty / 4) + tx / 4);
          if (gl != x.group_lists.end())
            for (uint32_t v : gl->second) listed |= v == s;
          if (covers && !listed) missing++;
          if (listed) work_items++;
          if (listed && !covers) listed_empty++;
        }
    CHECK_EQ(missing, 0);
    CHECK_EQ(listed_empty, x.empty_entries);
    CHECK(work_items >= x.tile_entries);
    CHECK_EQ(x.group_entries > 0, expect_groups);
    if (!expect_groups) CHECK_EQ(work_items, x.tile_entries);
  }
}

// ============================================================================
// Ordering, depth, discard and shader depth
// ============================================================================

static uint32_t source_rgba8(const uint16_t c[4]) {
  uint32_t w = 0;
  for (int ch = 0; ch < 4; ch++) w |= unorm_convert(c[ch], 8) << (8 * ch);
  return w;
}

static void test_ordering() {
  Build b = large_build();
  const uint32_t qx = 8, qy = 8;  // quad fully covered by both triangles

  // Depth LESS: the nearer triangle wins whichever comes first
  for (int near_first = 0; near_first < 2; near_first++) {
    Frame f = make_frame(64, 64);
    State st = plain_state();
    st.depth_test  = true;
    st.depth_func  = 1;
    st.depth_write = true;
    f.states[0] = encode_state(st);
    Beat near_tri = triangle_beat(0, 0, 1000, 256 * 40, 0, 1000, 0, 256 * 40, 1000, 0);
    Beat far_tri  = triangle_beat(0, 0, 2000, 256 * 40, 0, 2000, 0, 256 * 40, 2000, 0);
    f.beats.push_back(near_first ? near_tri : far_tri);
    f.beats.push_back(near_first ? far_tri : near_tri);
    finish(f);
    Expected x = run_frame(b, f);
    uint32_t near_seq = near_first ? 0 : 1;
    ShaderOut so = shade(near_seq, 0, qx, qy, f.states[0]);
    CHECK_EQ(x.color[qy * 64 + qx], source_rgba8(so.color[0]));
    CHECK_EQ(x.color[(qy + 1) * 64 + qx + 1], source_rgba8(so.color[3]));

    // The later triangle passes the early test only when it is the nearer
    auto later = x.quads.find(quad_key(1, qx, qy));
    CHECK(later != x.quads.end());
    if (later != x.quads.end()) {
      CHECK_EQ(later->second.raster, 0xFFFF);
      CHECK_EQ(later->second.early, near_first ? 0 : 0xFFFF);
    }
  }

  // Source-over blend of two triangles depends on their order
  {
    Frame f = make_frame(64, 64);
    State st = plain_state();
    st.blend_en  = true;
    st.src_rgb   = 6;
    st.dst_rgb   = 7;
    st.src_alpha = 1;
    st.dst_alpha = 7;
    f.states[0] = encode_state(st);
    for (int i = 0; i < 2; i++)
      f.beats.push_back(triangle_beat(0, 0, 0, 256 * 40, 0, 0, 0, 256 * 40, 0, 0));
    finish(f);
    Expected x = run_frame(b, f);

    uint32_t d[4] = {0x10, 0x20, 0x30, 0x40};
    for (uint32_t s = 0; s < 2; s++) {
      ShaderOut so = shade(s, 0, qx, qy, f.states[0]);
      uint32_t as = unorm_convert(so.color[0][3], 8);
      for (int ch = 0; ch < 3; ch++)
        d[ch] = std::min(blend_mul(unorm_convert(so.color[0][ch], 8), as, 8) +
                             blend_mul(d[ch], 255 - as, 8), 255u);
      d[3] = std::min(blend_mul(as, 255, 8) + blend_mul(d[3], 255 - as, 8), 255u);
    }
    CHECK_EQ(x.color[qy * 64 + qx], d[0] | (d[1] << 8) | (d[2] << 16) | (d[3] << 24));
  }

  // Shader depth decides for a depth-writing shader
  {
    Frame f = make_frame(64, 64);
    f.desc.store_ds = true;
    State st = plain_state();
    st.depth_test          = true;
    st.depth_func          = 1;
    st.depth_write         = true;
    st.shader_writes_depth = true;
    f.states[0] = encode_state(st);
    for (int i = 0; i < 2; i++)
      f.beats.push_back(triangle_beat(0, 0, 0, 256 * 40, 0, 0, 0, 256 * 40, 0, 0));
    finish(f);
    Expected x = run_frame(b, f);
    ShaderOut s0 = shade(0, 0, qx, qy, f.states[0]);
    ShaderOut s1 = shade(1, 0, qx, qy, f.states[0]);
    for (int p = 0; p < 4; p++) {
      uint32_t winner = s1.depth[p] < s0.depth[p] ? 1 : 0;
      const ShaderOut& w = winner ? s1 : s0;
      uint32_t px = qx + (p & 1), py = qy + (p >> 1);
      CHECK_EQ(x.color[py * 64 + px], source_rgba8(w.color[p]));
      size_t word = 16 * ((py / 2) * 16 + px / 2) + 4 * p;
      CHECK_EQ(x.ds[word] & 0xFFFFFF, std::min({s0.depth[p], s1.depth[p], 0xFFFFFFu}));
    }
  }

  // Discard: knob 100 drops every pixel, knob 200 none
  for (int knob : {100, 200}) {
    Frame f = make_frame(64, 64);
    f.desc.store_ds = true;
    State st = plain_state();
    st.depth_test         = true;
    st.depth_func         = 7;
    st.depth_write        = true;
    st.shader_may_discard = true;
    st.discard_knob       = knob;
    f.states[0] = encode_state(st);
    f.beats.push_back(triangle_beat(0, 0, 0, 256 * 40, 0, 0, 0, 256 * 40, 0, 0));
    finish(f);
    Expected x = run_frame(b, f);
    if (knob == 100) {
      CHECK_EQ(x.color[qy * 64 + qx], f.desc.clear_color);
      CHECK_EQ(x.ds[16 * (4 * 16 + 4)], f.desc.clear_ds);
    } else {
      ShaderOut so = shade(0, 0, qx, qy, f.states[0]);
      CHECK_EQ(x.color[qy * 64 + qx], source_rgba8(so.color[0]));
      CHECK_EQ(x.ds[16 * (4 * 16 + 4)], 0u);
    }
  }

  // Stencil state follows the facing of the stream order
  {
    Frame f = make_frame(64, 64);
    f.desc.store_ds = true;
    f.desc.clear_ds = 0x50FFFFFF;
    State st = plain_state();
    st.stencil_en = true;
    st.front = {7, 0, 0, 2, 0x11, 0xFF, 0x0F};
    st.back  = {7, 0, 0, 2, 0x22, 0xFF, 0xFF};
    f.states[0] = encode_state(st);
    State masked = plain_state();
    masked.stencil_en = true;
    masked.front = {2, 0, 0, 3, 0x01, 0x0F, 0xFF};
    f.states[1] = encode_state(masked);
    f.beats.push_back(triangle_beat(0, 0, 0, 0, 2560, 0, 2560, 0, 0, 0));        // front
    f.beats.push_back(triangle_beat(5120, 0, 0, 7680, 0, 0, 5120, 2560, 0, 0));  // back
    f.beats.push_back(triangle_beat(0, 0, 0, 0, 256, 0, 256, 0, 0, 1));          // S0 and S2 only
    finish(f);
    Expected x = run_frame(b, f);
    CHECK_EQ(x.ds[1] >> 24, 0x51);  // pixel (0, 0) sample 1, write mask 0x0F
    CHECK_EQ(x.ds[0] >> 24, 0x52);  // sample 0, compare mask 0x0F then INCR
    CHECK_EQ(x.ds[16 * 10] >> 24, 0x22);
    CHECK_EQ(x.ds[16 * 10] & 0xFFFFFF, 0xFFFFFF);
  }

  // Clear-only frame resolves to the clear color everywhere
  {
    Frame f = make_frame(33, 17);
    f.desc.store_ds = true;
    finish(f);
    Expected x = run_frame(b, f);
    uint64_t wrong = 0;
    for (uint32_t c : x.color) wrong += c != f.desc.clear_color;
    for (uint32_t v : x.ds) wrong += v != f.desc.clear_ds;
    CHECK_EQ(wrong, 0);
    CHECK_EQ(x.ds.size(), 2 * 1 * 4 * 32 * 32);
  }
}

// ============================================================================
// Shader function
// ============================================================================

static void test_shade() {
  State plain = plain_state();
  State discard = plain;
  discard.shader_may_discard = true;
  StateWords pw = encode_state(plain);
  StateWords dw = encode_state(discard);

  uint32_t alpha_min = 65535, alpha_max = 0, plain_discards = 0, default_discards = 0;
  for (uint32_t i = 0; i < 4000; i++) {
    ShaderOut a = shade(i, i % 64, 2 * (i % 50), 2 * (i / 50), pw);
    ShaderOut b = shade(i, i % 64, 2 * (i % 50), 2 * (i / 50), pw);
    bool same = a.discard == b.discard;
    for (int p = 0; p < 4; p++) {
      same = same && a.depth[p] == b.depth[p];
      for (int ch = 0; ch < 4; ch++) same = same && a.color[p][ch] == b.color[p][ch];
    }
    CHECK(same);
    for (int p = 0; p < 4; p++) {
      alpha_min = std::min<uint32_t>(alpha_min, a.color[p][3]);
      alpha_max = std::max<uint32_t>(alpha_max, a.color[p][3]);
      CHECK(a.depth[p] <= 0xFFFFFF);
    }
    plain_discards += __builtin_popcount(a.discard);
    default_discards += __builtin_popcount(shade(i, 0, 0, 0, dw).discard);
  }
  CHECK(alpha_min < 1000 && alpha_max > 64000);
  CHECK_EQ(plain_discards, 0);
  CHECK(default_discards > 3200 && default_discards < 4800);  // 25% of 16000
}

// ============================================================================
// Passes by the heap rule
// ============================================================================

static void test_passes() {
  Build b = large_build();
  auto in_tile = [](uint32_t tile) {
    uint32_t x = 256 * 32 * tile;
    return triangle_beat(x + 256, 256, 100, x + 256 * 30, 256, 100, x + 256, 256 * 30, 100, 0);
  };

  // Records pair up, so with three chunks two triangles fit in a pass
  Frame f = make_frame(128, 32);
  f.desc.heap_size = 192;
  for (uint32_t tile : {0u, 1u, 2u, 0u}) f.beats.push_back(in_tile(tile));
  finish(f);
  Expected x = run_frame(b, f);
  CHECK(x.passes_known);
  CHECK_EQ(x.partial_renders, 1);
  CHECK_EQ(x.tiles_rendered, 2 + 4);
  CHECK(x.pass_first_seq == std::vector<uint32_t>{2});

  // One tile, six triangles, three passes
  Frame g = make_frame(64, 32);
  g.desc.heap_size = 192;
  for (int i = 0; i < 6; i++) g.beats.push_back(in_tile(0));
  finish(g);
  x = run_frame(b, g);
  CHECK_EQ(x.partial_renders, 2);
  CHECK_EQ(x.tiles_rendered, 2 + 2);

  // A fourth chunk holds the third record. Sixteen triangles take eight
  // record chunks and two list chunks.
  g.desc.heap_size = 256;
  x = run_frame(b, g);
  CHECK_EQ(x.partial_renders, 1);
  Frame h = make_frame(64, 32);
  h.desc.heap_size = 64 * 10;
  for (int i = 0; i < 16; i++) h.beats.push_back(in_tile(0));
  finish(h);
  x = run_frame(b, h);
  CHECK_EQ(x.partial_renders, 0);
  h.desc.heap_size = 64 * 9;
  x = run_frame(b, h);
  CHECK_EQ(x.partial_renders, 1);

  // A triangle with two entries leaves the passes unknown
  Frame wide = make_frame(128, 32);
  wide.beats.push_back(triangle_beat(256 * 20, 256, 100, 256 * 40, 256, 100, 256 * 20, 256 * 20, 100, 0));
  finish(wide);
  CHECK(!run_frame(b, wide).passes_known);
}

// ============================================================================
// Run time
// ============================================================================

static void report_speed() {
  std::mt19937 rng(11);
  Frame f = make_frame(512, 512);
  f.desc.store_ds = true;
  State st = plain_state();
  st.depth_test  = true;
  st.depth_func  = 3;
  st.depth_write = true;
  st.blend_en    = true;
  st.src_rgb     = 6;
  st.dst_rgb     = 7;
  f.states[0] = encode_state(st);
  std::uniform_int_distribution<uint32_t> pos(0, 256 * 512 - 1), off(0, 256 * 48);
  std::uniform_int_distribution<uint32_t> depth(0, 0xFFFFFF);
  for (int i = 0; i < 3000; i++) {
    uint32_t x = pos(rng), y = pos(rng);
    f.beats.push_back(triangle_beat(x, y, depth(rng), x + off(rng), y + off(rng), depth(rng),
                                    x + off(rng), y + off(rng) / 3, depth(rng), 0));
  }
  finish(f);
  auto start = std::chrono::steady_clock::now();
  Expected x = run_frame(large_build(), f);
  double seconds =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
  std::printf("info: 512x512, 3000 triangles, %llu quads, %.2f s\n",
              (unsigned long long)x.quads_rasterized, seconds);
}

int main() {
  test_edges();
  test_depth();
  test_stencil();
  test_blend();
  test_sample_box();
  test_binning();
  test_sample_window();
  test_window_parts();
  test_window_parts_random();
  test_empty_share();
  test_mesh(13, 11, false);
  test_mesh(3, 2, true);
  test_ordering();
  test_shade();
  test_passes();
  report_speed();

  std::printf("%d checks, %d failures\n", checks, failures);
  return failures ? 1 : 0;
}
