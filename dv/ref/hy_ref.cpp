// ============================================================================
// hy_ref.cpp : Hylia-TBR transaction-level reference model
// ============================================================================

#include "hy_ref.h"

#include <algorithm>
#include <cstdlib>

namespace hy_ref {

typedef __int128 int128;

const int SAMPLE_X[4] = {5, 13, 3, 11};
const int SAMPLE_Y[4] = {3, 5, 11, 13};

// ============================================================================
// Builds
// ============================================================================

Build large_build() {
  Build b;
  b.tile_px   = 32;
  b.lanes     = 2;
  b.tags      = 256;
  b.tile_bufs = 2;
  b.axi_bytes = 32;
  b.max_rt    = 8192;
  return b;
}

Build small_build() {
  Build b;
  b.tile_px   = 16;
  b.lanes     = 1;
  b.tags      = 128;
  b.tile_bufs = 4;
  b.axi_bytes = 16;
  b.max_rt    = 4096;
  return b;
}

// ============================================================================
// Integer helpers
// ============================================================================

static int64_t floor_div(int64_t a, int64_t b) {
  int64_t q = a / b;
  if ((a % b != 0) && ((a < 0) != (b < 0))) q--;
  return q;
}

static int64_t ceil_div(int64_t a, int64_t b) { return -floor_div(-a, b); }

// Right shift rounding toward minus infinity, without relying on the
// compiler's handling of negative operands
static int128 shift_floor(int128 a, int n) {
  if (a >= 0) return a >> n;
  return -(((-a) + ((int128)1 << n) - 1) >> n);
}

static uint32_t bits(const Beat& b, int lo, int width) {
  uint64_t acc = 0;
  for (int i = 0; i < width; i++) {
    int bit = lo + i;
    acc |= (uint64_t)((b.data[bit / 32] >> (bit % 32)) & 1u) << i;
  }
  return (uint32_t)acc;
}

static void set_bits(Beat& b, int lo, int width, uint32_t value) {
  for (int i = 0; i < width; i++) {
    int bit = lo + i;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1u)
      b.data[bit / 32] |= mask;
    else
      b.data[bit / 32] &= ~mask;
  }
}

static uint32_t field(uint32_t word, int lo, int width) {
  return (word >> lo) & ((width == 32) ? 0xFFFFFFFFu : ((1u << width) - 1u));
}

// ============================================================================
// Render state
// ============================================================================

static State::Face decode_face(uint32_t ops, uint32_t masks) {
  State::Face f;
  f.func          = field(ops, 0, 3);
  f.op_fail       = field(ops, 3, 3);
  f.op_depth_fail = field(ops, 6, 3);
  f.op_pass       = field(ops, 9, 3);
  f.ref           = field(ops, 16, 8);
  f.compare_mask  = field(masks, 0, 8);
  f.write_mask    = field(masks, 8, 8);
  return f;
}

static void encode_face(const State::Face& f, uint32_t& ops, uint32_t& masks) {
  ops   = (f.func & 7) | ((f.op_fail & 7) << 3) | ((f.op_depth_fail & 7) << 6) |
          ((f.op_pass & 7) << 9) | ((f.ref & 0xFF) << 16);
  masks = (f.compare_mask & 0xFF) | ((f.write_mask & 0xFF) << 8);
}

State decode_state(const StateWords& sw) {
  State s;
  uint32_t w0 = sw.w[0];
  s.depth_test          = field(w0, 0, 1);
  s.depth_func          = field(w0, 1, 3);
  s.depth_write         = field(w0, 4, 1);
  s.stencil_en          = field(w0, 5, 1);
  s.cull                = field(w0, 6, 2);
  s.shader_writes_depth = field(w0, 8, 1);
  s.shader_may_discard  = field(w0, 9, 1);
  s.color_mask          = field(w0, 12, 4);
  s.discard_knob        = field(w0, 24, 8);

  uint32_t w1 = sw.w[1];
  s.blend_en  = field(w1, 0, 1);
  s.eq_rgb    = field(w1, 1, 3);
  s.eq_alpha  = field(w1, 4, 3);
  s.src_rgb   = field(w1, 8, 4);
  s.dst_rgb   = field(w1, 12, 4);
  s.src_alpha = field(w1, 16, 4);
  s.dst_alpha = field(w1, 20, 4);

  s.front = decode_face(sw.w[2], sw.w[3]);
  s.back  = decode_face(sw.w[4], sw.w[5]);

  s.constant[0] = (uint16_t)field(sw.w[6], 0, 16);
  s.constant[1] = (uint16_t)field(sw.w[6], 16, 16);
  s.constant[2] = (uint16_t)field(sw.w[7], 0, 16);
  s.constant[3] = (uint16_t)field(sw.w[7], 16, 16);
  return s;
}

StateWords encode_state(const State& s) {
  StateWords sw = {};
  sw.w[0] = (s.depth_test ? 1u : 0u) | ((s.depth_func & 7) << 1) |
            ((s.depth_write ? 1u : 0u) << 4) | ((s.stencil_en ? 1u : 0u) << 5) |
            ((s.cull & 3) << 6) | ((s.shader_writes_depth ? 1u : 0u) << 8) |
            ((s.shader_may_discard ? 1u : 0u) << 9) | ((s.color_mask & 15) << 12) |
            ((s.discard_knob & 0xFF) << 24);
  sw.w[1] = (s.blend_en ? 1u : 0u) | ((s.eq_rgb & 7) << 1) | ((s.eq_alpha & 7) << 4) |
            ((s.src_rgb & 15) << 8) | ((s.dst_rgb & 15) << 12) | ((s.src_alpha & 15) << 16) |
            ((s.dst_alpha & 15) << 20);
  encode_face(s.front, sw.w[2], sw.w[3]);
  encode_face(s.back, sw.w[4], sw.w[5]);
  sw.w[6] = s.constant[0] | ((uint32_t)s.constant[1] << 16);
  sw.w[7] = s.constant[2] | ((uint32_t)s.constant[3] << 16);
  return sw;
}

bool state_needs_late(const State& s) {
  bool ds_writes = (s.depth_test && s.depth_write) || s.stencil_en;
  return s.shader_writes_depth || (s.shader_may_discard && ds_writes);
}

// ============================================================================
// Shader function
// ============================================================================

static uint64_t mix64(uint64_t z) {
  z += 0x9E3779B97F4A7C15ull;
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

ShaderOut shade(uint32_t seq, uint32_t state_id, uint32_t quad_x, uint32_t quad_y,
                const StateWords& state) {
  State st = decode_state(state);

  uint32_t percent = st.discard_knob;
  if (percent == 0) percent = 25;
  if (percent > 100) percent = 0;

  ShaderOut out = {};
  for (int p = 0; p < 4; p++) {
    uint64_t key = mix64(seq);
    key = mix64(key ^ ((uint64_t)state_id << 40));
    key = mix64(key ^ ((uint64_t)(quad_x + (p & 1)) << 20) ^ (quad_y + (p >> 1)));
    uint64_t h0 = mix64(key ^ 1);
    uint64_t h1 = mix64(key ^ 2);

    for (int c = 0; c < 4; c++) out.color[p][c] = (uint16_t)(h0 >> (16 * c));
    out.depth[p] = (uint32_t)(h1 & 0xFFFFFF);

    if (st.shader_may_discard && ((h1 >> 32) % 100) < percent) out.discard |= (uint8_t)(1u << p);
  }
  return out;
}

// ============================================================================
// Triangle decode, edges and sample box
// ============================================================================

Beat triangle_beat(uint32_t x0, uint32_t y0, uint32_t z0, uint32_t x1, uint32_t y1,
                   uint32_t z1, uint32_t x2, uint32_t y2, uint32_t z2, uint32_t state_id) {
  Beat b = {};
  uint32_t values[9] = {x0, y0, z0, x1, y1, z1, x2, y2, z2};
  for (int i = 0; i < 9; i++) set_bits(b, 24 * i, 24, values[i]);
  set_bits(b, 216, 8, state_id);
  return b;
}

Triangle decode_triangle(const Beat& b) {
  Triangle t;
  for (int v = 0; v < 3; v++) {
    t.x[v] = bits(b, 72 * v, 24);
    t.y[v] = bits(b, 72 * v + 24, 24);
    t.z[v] = bits(b, 72 * v + 48, 24);
  }
  t.state_id = bits(b, 216, 8);

  t.malformed = t.state_id >= 64;
  for (int v = 0; v < 3; v++)
    if (t.x[v] >= (1 << 21) || t.y[v] >= (1 << 21)) t.malformed = true;

  int64_t a = (t.x[1] - t.x[0]) * (t.y[2] - t.y[0]) - (t.x[2] - t.x[0]) * (t.y[1] - t.y[0]);
  t.front = a < 0;
  if (a < 0) {
    std::swap(t.x[1], t.x[2]);
    std::swap(t.y[1], t.y[2]);
    std::swap(t.z[1], t.z[2]);
    a = -a;
  }
  t.area = a;

  t.bx0 = std::min({t.x[0], t.x[1], t.x[2]});
  t.bx1 = std::max({t.x[0], t.x[1], t.x[2]});
  t.by0 = std::min({t.y[0], t.y[1], t.y[2]});
  t.by1 = std::max({t.y[0], t.y[1], t.y[2]});
  return t;
}

int64_t edge_value(const Triangle& t, int edge, int64_t x, int64_t y) {
  int a = edge;
  int b = (edge + 1) % 3;
  return (t.x[b] - t.x[a]) * (y - t.y[a]) - (t.y[b] - t.y[a]) * (x - t.x[a]);
}

int edge_bias(const Triangle& t, int edge) {
  int a = edge;
  int b = (edge + 1) % 3;
  bool top  = (t.y[b] == t.y[a]) && (t.x[b] > t.x[a]);
  bool left = t.y[b] < t.y[a];
  return (top || left) ? 0 : 1;
}

bool inside(const Triangle& t, int64_t x, int64_t y) {
  for (int e = 0; e < 3; e++)
    if (edge_value(t, e, x, y) - edge_bias(t, e) < 0) return false;
  return true;
}

// A sample lattice 256*p + offset hits [lo, hi] with 0 <= p < limit
static bool lattice_hit(int64_t lo, int64_t hi, int64_t offset, int64_t limit) {
  int64_t p = std::max<int64_t>(0, ceil_div(lo - offset, 256));
  return p < limit && 256 * p + offset <= hi;
}

bool sample_box_empty(const Triangle& t, uint32_t width, uint32_t height) {
  for (int k = 0; k < 4; k++) {
    bool in_x = lattice_hit(t.bx0, t.bx1, 16 * SAMPLE_X[k], width);
    bool in_y = lattice_hit(t.by0, t.by1, 16 * SAMPLE_Y[k], height);
    if (in_x && in_y) return false;
  }
  return true;
}

// Each edge at the rectangle corner that maximizes it
static bool corners_inside(const Triangle& t, int64_t x0, int64_t x1, int64_t y0, int64_t y1) {
  for (int e = 0; e < 3; e++) {
    int a = e;
    int b = (e + 1) % 3;
    int64_t cx = (t.y[b] < t.y[a]) ? x1 : x0;
    int64_t cy = (t.x[b] > t.x[a]) ? y1 : y0;
    if (edge_value(t, e, cx, cy) - edge_bias(t, e) < 0) return false;
  }
  return true;
}

bool rect_test(const Triangle& t, int64_t x0, int64_t x1, int64_t y0, int64_t y1) {
  if (t.bx1 < x0 || t.bx0 > x1 || t.by1 < y0 || t.by0 > y1) return false;
  return corners_inside(t, x0, x1, y0, y1);
}

// ============================================================================
// Depth plane
// ============================================================================

uint32_t reciprocal(int64_t area, int* e_out) {
  int e = 63 - __builtin_clzll((uint64_t)area);
  int64_t m = (e >= 23) ? (area >> (e - 23)) : (area << (23 - e));
  int64_t i = (m >> 17) % 64;
  int64_t r = ((int64_t)1 << 31) / (129 + 2 * i);

  for (int step = 0; step < 2; step++) {
    int64_t t = (int64_t)shift_floor((int128)m * r, 23);
    r = (int64_t)shift_floor((int128)r * (((int64_t)1 << 25) - t), 24);
  }
  r = std::min<int64_t>(r, (int64_t)1 << 24);

  if (e_out) *e_out = e;
  return (uint32_t)r;
}

static int64_t saturate36(int128 v) {
  const int128 limit = ((int128)1 << 36) - 1;
  if (v > limit) return (int64_t)limit;
  if (v < -limit) return (int64_t)-limit;
  return (int64_t)v;
}

Plane depth_plane(const Triangle& t) {
  Plane p;
  int64_t dx1 = t.x[1] - t.x[0];
  int64_t dy1 = t.y[1] - t.y[0];
  int64_t dx2 = t.x[2] - t.x[0];
  int64_t dy2 = t.y[2] - t.y[0];
  int64_t dz1 = t.z[1] - t.z[0];
  int64_t dz2 = t.z[2] - t.z[0];

  int128 nx = (int128)dz1 * dy2 - (int128)dz2 * dy1;
  int128 ny = (int128)dz2 * dx1 - (int128)dz1 * dx2;

  p.recip = reciprocal(t.area, &p.e);
  p.gx    = saturate36(shift_floor(nx * p.recip, p.e + 8));
  p.gy    = saturate36(shift_floor(ny * p.recip, p.e + 8));
  return p;
}

uint32_t sample_depth(const Triangle& t, const Plane& p, int tile_px, uint32_t tx, uint32_t ty,
                      uint32_t px, uint32_t py, int sample) {
  int64_t ox = 256LL * tile_px * tx;
  int64_t oy = 256LL * tile_px * ty;
  int128 zo = (int128)t.z[0] * 65536 + (int128)p.gx * (ox - t.x[0]) + (int128)p.gy * (oy - t.y[0]);

  int64_t u = 16LL * px + SAMPLE_X[sample];
  int64_t v = 16LL * py + SAMPLE_Y[sample];
  int128 z = shift_floor(zo + 16 * ((int128)p.gx * u + (int128)p.gy * v) + 32768, 16);

  int64_t zmin = std::min({t.z[0], t.z[1], t.z[2]});
  int64_t zmax = std::max({t.z[0], t.z[1], t.z[2]});
  if (z < zmin) z = zmin;
  if (z > zmax) z = zmax;
  return (uint32_t)z;
}

// ============================================================================
// Depth and stencil
// ============================================================================

bool compare(uint32_t func, uint32_t left, uint32_t right) {
  switch (func & 7) {
    case 0:  return false;
    case 1:  return left < right;
    case 2:  return left == right;
    case 3:  return left <= right;
    case 4:  return left > right;
    case 5:  return left != right;
    case 6:  return left >= right;
    default: return true;
  }
}

uint8_t stencil_op(uint32_t op, uint8_t s, uint8_t ref) {
  switch (op & 7) {
    case 0:  return s;
    case 1:  return 0;
    case 2:  return ref;
    case 3:  return s == 255 ? 255 : s + 1;
    case 4:  return s == 0 ? 0 : s - 1;
    case 5:  return (uint8_t)~s;
    case 6:  return (uint8_t)(s + 1);
    default: return (uint8_t)(s - 1);
  }
}

static uint8_t stencil_update(const State::Face& f, uint32_t op, uint8_t s) {
  uint8_t result = stencil_op(op, s, (uint8_t)f.ref);
  return (uint8_t)((s & ~f.write_mask) | (result & f.write_mask));
}

// ============================================================================
// Color
// ============================================================================

static int channel_width(bool rgb10a2, int c) {
  if (!rgb10a2) return 8;
  return c == 3 ? 2 : 10;
}

static void unpack(bool rgb10a2, uint32_t word, uint32_t ch[4]) {
  int lo = 0;
  for (int c = 0; c < 4; c++) {
    int n = channel_width(rgb10a2, c);
    ch[c] = field(word, lo, n);
    lo += n;
  }
}

static uint32_t pack(bool rgb10a2, const uint32_t ch[4]) {
  uint32_t word = 0;
  int lo = 0;
  for (int c = 0; c < 4; c++) {
    int n = channel_width(rgb10a2, c);
    word |= (ch[c] & ((1u << n) - 1)) << lo;
    lo += n;
  }
  return word;
}

uint32_t unorm_convert(uint32_t c16, int n) {
  uint64_t max = (1u << n) - 1;
  return (uint32_t)((c16 * max + 32768) >> 16);
}

uint32_t blend_mul(uint32_t a, uint32_t f, int n) {
  uint64_t t = (uint64_t)a * f + (1u << (n - 1));
  return (uint32_t)((t + (t >> n)) >> n);
}

// Factor code 15 acts as ZERO
uint32_t blend_factor(uint32_t code, bool alpha_channel, uint32_t max, uint32_t s,
                      uint32_t d, uint32_t as, uint32_t ad, uint32_t ac, uint32_t c) {
  uint32_t src   = alpha_channel ? as : s;
  uint32_t dst   = alpha_channel ? ad : d;
  uint32_t color = alpha_channel ? ac : c;
  switch (code) {
    case 0:  return 0;
    case 1:  return max;
    case 2:  return src;
    case 3:  return max - src;
    case 4:  return dst;
    case 5:  return max - dst;
    case 6:  return as;
    case 7:  return max - as;
    case 8:  return ad;
    case 9:  return max - ad;
    case 10: return color;
    case 11: return max - color;
    case 12: return ac;
    case 13: return max - ac;
    case 14: return alpha_channel ? max : std::min(as, max - ad);
    default: return 0;
  }
}

// Equation codes 5 to 7 act as ADD
uint32_t blend_equation(uint32_t eq, uint32_t s, uint32_t d, uint32_t fs, uint32_t fd,
                        uint32_t max) {
  int n = 0;
  while ((1u << n) - 1 < max) n++;
  int64_t src = blend_mul(s, fs, n);
  int64_t dst = blend_mul(d, fd, n);
  switch (eq) {
    case 1:  return (uint32_t)std::max<int64_t>(src - dst, 0);
    case 2:  return (uint32_t)std::max<int64_t>(dst - src, 0);
    case 3:  return std::min(s, d);
    case 4:  return std::max(s, d);
    default: return (uint32_t)std::min<int64_t>(src + dst, max);
  }
}

uint32_t blend_sample(const State& st, bool rgb10a2, uint32_t dst, const uint16_t src[4]) {
  uint32_t d[4];
  unpack(rgb10a2, dst, d);

  int n_rgb = channel_width(rgb10a2, 0);
  int n_a   = channel_width(rgb10a2, 3);
  uint32_t out[4];

  for (int c = 0; c < 4; c++) {
    bool alpha = c == 3;
    int n = alpha ? n_a : n_rgb;
    uint32_t max = (1u << n) - 1;
    uint32_t s = unorm_convert(src[c], n);

    uint32_t as = unorm_convert(src[3], n);
    uint32_t ac = unorm_convert(st.constant[3], n);
    uint32_t cc = unorm_convert(st.constant[c], n);
    uint32_t ad = (!alpha && rgb10a2) ? 341 * d[3] : d[3];

    uint32_t result = s;
    if (st.blend_en) {
      uint32_t fs_code = alpha ? st.src_alpha : st.src_rgb;
      uint32_t fd_code = alpha ? st.dst_alpha : st.dst_rgb;
      uint32_t eq      = alpha ? st.eq_alpha : st.eq_rgb;
      uint32_t fs = blend_factor(fs_code, alpha, max, s, d[c], as, ad, ac, cc);
      uint32_t fd = blend_factor(fd_code, alpha, max, s, d[c], as, ad, ac, cc);
      result = blend_equation(eq, s, d[c], fs, fd, max);
    }
    out[c] = ((st.color_mask >> c) & 1) ? result : d[c];
  }
  return pack(rgb10a2, out);
}

uint32_t resolve_pixel(bool rgb10a2, const uint32_t samples[4]) {
  uint32_t ch[4][4];
  for (int k = 0; k < 4; k++) unpack(rgb10a2, samples[k], ch[k]);
  uint32_t out[4];
  for (int c = 0; c < 4; c++) out[c] = (ch[0][c] + ch[1][c] + ch[2][c] + ch[3][c] + 2) >> 2;
  return pack(rgb10a2, out);
}

// ============================================================================
// Binning
// ============================================================================

struct Geometry {
  int      tile_px;
  uint32_t width, height;
  uint32_t tiles_x, tiles_y;
  uint32_t groups_x, groups_y;

  Geometry(const Build& b, const Desc& d) {
    tile_px  = b.tile_px;
    width    = d.width;
    height   = d.height;
    tiles_x  = (width + tile_px - 1) / tile_px;
    tiles_y  = (height + tile_px - 1) / tile_px;
    groups_x = (tiles_x + 3) / 4;
    groups_y = (tiles_y + 3) / 4;
  }

  // Sample rectangle of a pixel span, clipped to the target
  int64_t rect_lo(uint32_t first_px) const { return 256LL * first_px + 48; }
  int64_t rect_hi(uint32_t end_px, uint32_t limit) const {
    return 256LL * (std::min(end_px, limit) - 1) + 208;
  }
};

static bool tile_has_sample(const Geometry& g, const Triangle& t, uint32_t tx, uint32_t ty,
                            int64_t px_lo, int64_t px_hi, int64_t py_lo, int64_t py_hi) {
  int64_t x_lo = std::max<int64_t>(px_lo, (int64_t)g.tile_px * tx);
  int64_t x_hi = std::min<int64_t>({px_hi, (int64_t)g.tile_px * (tx + 1) - 1, (int64_t)g.width - 1});
  int64_t y_lo = std::max<int64_t>(py_lo, (int64_t)g.tile_px * ty);
  int64_t y_hi = std::min<int64_t>({py_hi, (int64_t)g.tile_px * (ty + 1) - 1, (int64_t)g.height - 1});
  for (int64_t y = y_lo; y <= y_hi; y++)
    for (int64_t x = x_lo; x <= x_hi; x++)
      for (int k = 0; k < 4; k++)
        if (inside(t, 256 * x + 16 * SAMPLE_X[k], 256 * y + 16 * SAMPLE_Y[k])) return true;
  return false;
}

bool covers_any_sample(const Build& b, const Desc& d, const Beat& beat, uint32_t tx, uint32_t ty) {
  Triangle t = decode_triangle(beat);
  if (t.malformed || t.area == 0) return false;
  Geometry g(b, d);
  return tile_has_sample(g, t, tx, ty, t.bx0 >> 8, t.bx1 >> 8, t.by0 >> 8, t.by1 >> 8);
}

// Candidate span of tiles (or groups) of span_px pixels that meets [lo, hi]
static bool span(int64_t lo, int64_t hi, int64_t span_px, uint32_t count, uint32_t& first,
                 uint32_t& last) {
  int64_t a = std::max<int64_t>(0, floor_div(lo, 256 * span_px));
  int64_t b = std::min<int64_t>((int64_t)count - 1, floor_div(hi, 256 * span_px));
  if (a > b) return false;
  first = (uint32_t)a;
  last  = (uint32_t)b;
  return true;
}

struct Binned {
  std::vector<uint32_t> tiles;   // 256*ty+tx
  std::vector<uint32_t> groups;  // 64*gy+gx
};

// ============================================================================
// Sample window parts
// ============================================================================

// Sample offsets within a pixel, the same four on either axis
static const int64_t SAMPLE_OFFSETS[4] = {48, 80, 176, 208};

// Nearest sample coordinate at or above v
static int64_t snap_up(int64_t v) {
  int64_t p = floor_div(v, 256);
  for (int64_t o : SAMPLE_OFFSETS)
    if (256 * p + o >= v) return 256 * p + o;
  return 256 * (p + 1) + SAMPLE_OFFSETS[0];
}

// Nearest sample coordinate at or below v
static int64_t snap_down(int64_t v) {
  int64_t p = floor_div(v, 256);
  for (int i = 3; i >= 0; i--)
    if (256 * p + SAMPLE_OFFSETS[i] <= v) return 256 * p + SAMPLE_OFFSETS[i];
  return 256 * (p - 1) + SAMPLE_OFFSETS[3];
}

struct SnappedBox {
  int64_t x0, x1, y0, y1;
};

// Corner test of part columns [c0, c1] by rows [r0, r1], on its sample
// rectangle clipped to the snapped box
static bool part_test(const Triangle& t, const SnappedBox& box, int64_t c0, int64_t c1,
                      int64_t r0, int64_t r1) {
  if (c0 > c1 || r0 > r1) return false;
  int64_t x0 = std::max(256 * c0 + 48, box.x0);
  int64_t x1 = std::min(256 * c1 + 208, box.x1);
  int64_t y0 = std::max(256 * r0 + 48, box.y0);
  int64_t y1 = std::min(256 * r1 + 208, box.y1);
  if (x0 > x1 || y0 > y1) return false;
  return corners_inside(t, x0, x1, y0, y1);
}

static Binned bin_triangle(const Geometry& g, const Triangle& t) {
  Binned out;
  uint32_t tx0, tx1, ty0, ty1;
  if (!span(t.bx0, t.bx1, g.tile_px, g.tiles_x, tx0, tx1)) return out;
  if (!span(t.by0, t.by1, g.tile_px, g.tiles_y, ty0, ty1)) return out;

  // Group level. Only groups that hold a tile of the target are candidates,
  // because a group rectangle clipped to nothing would still pass the
  // closed-interval overlap test.
  uint64_t candidates = (uint64_t)(tx1 - tx0 + 1) * (ty1 - ty0 + 1);
  if (candidates > 8) {
    int64_t group_px = 4LL * g.tile_px;
    uint32_t gx0, gx1, gy0, gy1;
    if (!span(t.bx0, t.bx1, group_px, g.groups_x, gx0, gx1)) return out;
    if (!span(t.by0, t.by1, group_px, g.groups_y, gy0, gy1)) return out;
    for (uint32_t gy = gy0; gy <= gy1; gy++)
      for (uint32_t gx = gx0; gx <= gx1; gx++) {
        int64_t x0 = g.rect_lo(group_px * gx);
        int64_t x1 = g.rect_hi(group_px * (gx + 1), g.width);
        int64_t y0 = g.rect_lo(group_px * gy);
        int64_t y1 = g.rect_hi(group_px * (gy + 1), g.height);
        if (rect_test(t, x0, x1, y0, y1)) out.groups.push_back(64 * gy + gx);
      }
    return out;
  }

  // Sample window, on the crossed tile boundary or at the box. The box is
  // taken unclipped, so a box that leaves the target still decides it.
  const int64_t T = g.tile_px;
  int64_t px0 = t.bx0 >> 8, px1 = t.bx1 >> 8;
  int64_t py0 = t.by0 >> 8, py1 = t.by1 >> 8;
  int64_t cx0 = t.bx0 / (256 * T), cx1 = t.bx1 / (256 * T);
  int64_t cy0 = t.by0 / (256 * T), cy1 = t.by1 / (256 * T);
  bool    windowed = (cx1 - cx0 <= 1) && (cy1 - cy0 <= 1);
  int64_t wx = (cx1 != cx0) ? T * cx1 - 2 : px0;
  int64_t wy = (cy1 != cy0) ? T * cy1 - 2 : py0;
  SnappedBox snapped = {snap_up(t.bx0), snap_down(t.bx1), snap_up(t.by0), snap_down(t.by1)};

  // Tile level
  for (uint32_t ty = ty0; ty <= ty1; ty++)
    for (uint32_t tx = tx0; tx <= tx1; tx++) {
      int64_t x0 = g.rect_lo(g.tile_px * tx);
      int64_t x1 = g.rect_hi(g.tile_px * (tx + 1), g.width);
      int64_t y0 = g.rect_lo(g.tile_px * ty);
      int64_t y1 = g.rect_hi(g.tile_px * (ty + 1), g.height);
      if (!rect_test(t, x0, x1, y0, y1)) continue;
      if (windowed) {
        int64_t a0 = std::max<int64_t>(T * tx, px0);
        int64_t a1 = std::min<int64_t>({T * tx + T - 1, (int64_t)g.width - 1, px1});
        int64_t b0 = std::max<int64_t>(T * ty, py0);
        int64_t b1 = std::min<int64_t>({T * ty + T - 1, (int64_t)g.height - 1, py1});

        // Parts 4 and 5 take the row range of part 1 even when its columns
        // are empty, as when the target edge cuts the window off. The five
        // parts then always cover the piece.
        int64_t w_c0 = std::max(a0, wx), w_c1 = std::min(a1, wx + 3);
        int64_t w_r0 = std::max(b0, wy), w_r1 = std::min(b1, wy + 3);

        bool keep = part_test(t, snapped, a0, a1, b0, std::min(b1, wy - 1)) ||
                    part_test(t, snapped, a0, a1, std::max(b0, wy + 4), b1) ||
                    part_test(t, snapped, a0, std::min(a1, wx - 1), w_r0, w_r1) ||
                    part_test(t, snapped, std::max(a0, wx + 4), a1, w_r0, w_r1) ||
                    tile_has_sample(g, t, tx, ty, w_c0, w_c1, w_r0, w_r1);
        if (!keep) continue;
      }
      out.tiles.push_back(256 * ty + tx);
    }
  return out;
}

std::vector<BinnedTriangle> bin_frame(const Build& b, const Frame& f) {
  Geometry g(b, f.desc);
  std::vector<BinnedTriangle> out;
  uint32_t seq = 0;
  for (const Beat& beat : f.beats) {
    if (!beat.no_triangle) {
      Triangle t = decode_triangle(beat);
      uint32_t my_seq = seq++;
      if (!t.malformed) {
        State st = decode_state(f.states[t.state_id]);
        bool cull_face = t.front ? (st.cull & 1) : (st.cull & 2);
        if (t.area != 0 && !cull_face && !sample_box_empty(t, f.desc.width, f.desc.height)) {
          Binned bins = bin_triangle(g, t);
          bool group = !bins.groups.empty();
          if (group || !bins.tiles.empty())
            out.push_back({my_seq, group, group ? bins.groups : bins.tiles});
        }
      }
    }
    if (beat.last) break;
  }
  return out;
}

// ============================================================================
// Frame
// ============================================================================

struct Accepted {
  uint32_t seq;
  Triangle tri;
  Plane    plane;
};

Expected run_frame(const Build& b, const Frame& f) {
  const Desc& d = f.desc;
  Geometry g(b, d);
  const int T = b.tile_px;

  Expected x = {};

  State states[64];
  for (int i = 0; i < 64; i++) states[i] = decode_state(f.states[i]);

  // Binning
  std::vector<Accepted> accepted;
  std::vector<uint32_t> single_tiles, single_seqs;
  bool                  single_entries = true;
  uint32_t seq = 0;
  for (const Beat& beat : f.beats) {
    if (!beat.no_triangle) {
      Triangle t = decode_triangle(beat);
      uint32_t my_seq = seq++;
      x.tri_received++;

      if (t.malformed) {
        x.tri_malformed++;
      } else {
        const State& st = states[t.state_id];
        bool cull_face = t.front ? (st.cull & 1) : (st.cull & 2);
        if (t.area == 0 || cull_face || sample_box_empty(t, d.width, d.height)) {
          x.tri_culled++;
        } else {
          Binned bins = bin_triangle(g, t);
          if (!bins.tiles.empty() || !bins.groups.empty()) {
            if (state_needs_late(st)) x.late_states = true;
            if (st.depth_test && st.depth_func != 7) x.coarse_states = true;
          }
          for (uint32_t tile : bins.tiles) x.tile_lists[tile].push_back(my_seq);
          for (uint32_t group : bins.groups) x.group_lists[group].push_back(my_seq);
          x.tile_entries  += bins.tiles.size();
          x.group_entries += bins.groups.size();
          if (bins.tiles.size() == 1 && bins.groups.empty()) {
            single_tiles.push_back(bins.tiles[0]);
            single_seqs.push_back(my_seq);
          } else {
            single_entries = false;
          }
          if (!bins.tiles.empty() || !bins.groups.empty()) {
            Accepted a;
            a.seq   = my_seq;
            a.tri   = t;
            a.plane = depth_plane(t);
            accepted.push_back(a);
          }
        }
      }
    }
    if (beat.last) break;
  }

  std::map<uint32_t, size_t> by_seq;
  for (size_t i = 0; i < accepted.size(); i++) by_seq[accepted[i].seq] = i;

  // Passes by the heap rule. With one tile entry per triangle every
  // triangle is one binner beat, and the records of a pass pair up in
  // submission order.
  x.passes_known = single_entries;
  if (single_entries) {
    const uint64_t limit = d.heap_size / 64;
    uint64_t chunks = 0;
    bool record_open = false;
    std::map<uint32_t, uint32_t> fill;
    for (size_t i = 0; i < single_tiles.size(); i++) {
      uint32_t tile = single_tiles[i];
      bool new_record = !record_open;
      bool new_list   = !fill.count(tile) || fill[tile] == 15;
      if (chunks + 1 + (new_record ? 1 : 0) > limit) {
        x.pass_first_seq.push_back(single_seqs[i]);
        x.partial_renders++;
        x.tiles_rendered += fill.size();
        chunks = 0;
        fill.clear();
        new_record = true;
        new_list   = true;
      }
      chunks += (new_record ? 1 : 0) + (new_list ? 1 : 0);
      record_open = new_record;
      fill[tile]  = new_list ? 1 : fill[tile] + 1;
    }
  }

  x.color.assign((size_t)d.width * d.height, 0);
  const size_t tile_words = 4 * (size_t)T * T;
  if (d.store_ds) x.ds.assign(tile_words * g.tiles_x * g.tiles_y, 0);
  x.samples.assign(tile_words * g.tiles_x * g.tiles_y, 0);

  std::vector<uint32_t> buf_color(tile_words);
  std::vector<uint32_t> buf_ds(tile_words);

  // Word index of a sample in the tiled layout
  auto word_index = [T](uint32_t px, uint32_t py, int s) {
    uint32_t qx = px / 2, qy = py / 2;
    uint32_t p  = 2 * (py % 2) + (px % 2);
    return 16 * (qy * (T / 2) + qx) + 4 * p + s;
  };

  // Tile walk
  for (uint32_t ty = 0; ty < g.tiles_y; ty++)
    for (uint32_t tx = 0; tx < g.tiles_x; tx++) {
      std::fill(buf_color.begin(), buf_color.end(), d.clear_color);
      std::fill(buf_ds.begin(), buf_ds.end(), d.clear_ds);

      std::vector<uint32_t> work;
      auto tl = x.tile_lists.find(256 * ty + tx);
      if (tl != x.tile_lists.end()) work.insert(work.end(), tl->second.begin(), tl->second.end());
      auto gl = x.group_lists.find(64 * (ty / 4) + tx / 4);
      if (gl != x.group_lists.end()) work.insert(work.end(), gl->second.begin(), gl->second.end());
      std::sort(work.begin(), work.end());

      uint32_t px_end = std::min<uint32_t>(T, d.width - T * tx);
      uint32_t py_end = std::min<uint32_t>(T, d.height - T * ty);

      for (uint32_t s : work) {
        const Accepted& a = accepted[by_seq.at(s)];
        const Triangle& t = a.tri;
        const State& st = states[t.state_id];
        const State::Face& face = t.front ? st.front : st.back;
        bool late = state_needs_late(st);

        // Pixel span of the bounding box inside the tile and target
        int64_t x_lo = std::max<int64_t>(0, (t.bx0 >> 8) - (int64_t)T * tx);
        int64_t x_hi = std::min<int64_t>((int64_t)px_end - 1, (t.bx1 >> 8) - (int64_t)T * tx);
        int64_t y_lo = std::max<int64_t>(0, (t.by0 >> 8) - (int64_t)T * ty);
        int64_t y_hi = std::min<int64_t>((int64_t)py_end - 1, (t.by1 >> 8) - (int64_t)T * ty);

        std::vector<bool> quad_hit((T / 2) * (T / 2), false);
        std::vector<bool> quad_survive((T / 2) * (T / 2), false);
        std::vector<Expected::QuadMask> quad_mask((T / 2) * (T / 2), Expected::QuadMask{0, 0});
        bool any = false;

        for (int64_t py = y_lo; py <= y_hi; py++)
          for (int64_t px = x_lo; px <= x_hi; px++) {
            uint32_t gx_px = T * tx + (uint32_t)px;
            uint32_t gy_px = T * ty + (uint32_t)py;

            uint32_t cov = 0;
            for (int k = 0; k < 4; k++)
              if (inside(t, 256LL * gx_px + 16 * SAMPLE_X[k], 256LL * gy_px + 16 * SAMPLE_Y[k]))
                cov |= 1u << k;
            if (!cov) continue;

            any = true;
            quad_hit[(py / 2) * (T / 2) + px / 2] = true;

            int p = 2 * (int)(py % 2) + (int)(px % 2);
            Expected::QuadMask& mask = quad_mask[(py / 2) * (T / 2) + px / 2];
            mask.raster |= (uint16_t)(cov << (4 * p));
            ShaderOut so = shade(s, t.state_id, gx_px & ~1u, gy_px & ~1u, f.states[t.state_id]);

            // Discard is only returned for states with shader_may_discard.
            // Such a pixel is either late (skipped before the test) or early
            // with no depth or stencil write, so only its early survival is
            // counted and nothing is written.
            if ((so.discard >> p) & 1) {
              for (int k = 0; k < 4 && !late; k++) {
                if (!((cov >> k) & 1)) continue;
                uint32_t w = word_index((uint32_t)px, (uint32_t)py, k);
                uint8_t stencil = (uint8_t)(buf_ds[w] >> 24);
                bool pass = !st.stencil_en ||
                            compare(face.func, face.ref & face.compare_mask, stencil & face.compare_mask);
                uint32_t z = sample_depth(t, a.plane, T, tx, ty, (uint32_t)px, (uint32_t)py, k);
                if (pass && st.depth_test && !compare(st.depth_func, z, buf_ds[w] & 0xFFFFFF)) pass = false;
                if (pass) quad_survive[(py / 2) * (T / 2) + px / 2] = true;
                if (pass) mask.early |= (uint16_t)(1u << (4 * p + k));
              }
              continue;
            }

            for (int k = 0; k < 4; k++) {
              if (!((cov >> k) & 1)) continue;
              uint32_t w = word_index((uint32_t)px, (uint32_t)py, k);

              uint32_t z = (late && st.shader_writes_depth)
                               ? (so.depth[p] & 0xFFFFFF)
                               : sample_depth(t, a.plane, T, tx, ty, (uint32_t)px, (uint32_t)py, k);
              uint32_t stored_z = buf_ds[w] & 0xFFFFFF;
              uint8_t stencil = (uint8_t)(buf_ds[w] >> 24);
              bool pass = true;

              if (st.stencil_en) {
                uint32_t cm = face.compare_mask;
                if (!compare(face.func, face.ref & cm, stencil & cm)) {
                  stencil = stencil_update(face, face.op_fail, stencil);
                  pass = false;
                }
              }
              if (pass && st.depth_test && !compare(st.depth_func, z, stored_z)) {
                if (st.stencil_en) stencil = stencil_update(face, face.op_depth_fail, stencil);
                pass = false;
              }
              if (pass) {
                if (st.stencil_en) stencil = stencil_update(face, face.op_pass, stencil);
                if (st.depth_test && st.depth_write) stored_z = z;
              }
              buf_ds[w] = ((uint32_t)stencil << 24) | stored_z;
              if (pass) quad_survive[(py / 2) * (T / 2) + px / 2] = true;
              if (pass) mask.early |= (uint16_t)(1u << (4 * p + k));

              if (pass) buf_color[w] = blend_sample(st, d.rgb10a2, buf_color[w], so.color[p]);
            }
          }

        if (!any) x.empty_entries++;
        for (size_t q = 0; q < quad_hit.size(); q++) {
          if (!quad_hit[q]) continue;
          uint32_t qx = T * tx + 2 * (uint32_t)(q % (T / 2));
          uint32_t qy = T * ty + 2 * (uint32_t)(q / (T / 2));
          x.quads[quad_key(s, qx, qy)] = quad_mask[q];
          x.quads_rasterized++;
          if (!late && !quad_survive[q]) {
            x.quads_killed++;
            continue;
          }
          x.quads_issued++;
          x.quads_retired++;
          if (st.shader_may_discard && shade(s, t.state_id, qx, qy, f.states[t.state_id]).discard) {
            x.quads_discarded++;
          }
        }
      }

      x.tiles_rendered++;

      // Resolve
      for (uint32_t py = 0; py < py_end; py++)
        for (uint32_t px = 0; px < px_end; px++) {
          uint32_t samples[4];
          for (int k = 0; k < 4; k++) samples[k] = buf_color[word_index(px, py, k)];
          x.color[(size_t)(T * ty + py) * d.width + T * tx + px] = resolve_pixel(d.rgb10a2, samples);
        }

      // Depth-stencil store
      size_t base = tile_words * ((size_t)ty * g.tiles_x + tx);
      if (d.store_ds) std::copy(buf_ds.begin(), buf_ds.end(), x.ds.begin() + base);
      std::copy(buf_color.begin(), buf_color.end(), x.samples.begin() + base);
    }

  return x;
}

}  // namespace hy_ref
