// ============================================================================
// hy_ref.h : Hylia-TBR transaction-level reference model
// ============================================================================

#pragma once

#include <cstdint>
#include <map>
#include <vector>

namespace hy_ref {

// ============================================================================
// Build, frame and stream
// ============================================================================

struct Build {
  int tile_px;
  int lanes;
  int tags;
  int tile_bufs;
  int axi_bytes;
  int max_rt;
};

Build large_build();
Build small_build();

struct Desc {
  uint32_t width, height;
  bool     rgb10a2, store_ds;
  uint64_t color_base;
  uint32_t color_stride;
  uint64_t ds_base, spill_base, heap_base;
  uint32_t heap_size;
  uint64_t tile_hdr_base, group_hdr_base;
  uint32_t clear_color;
  uint32_t clear_ds;
};

// Register words of one render state, STATE block layout
struct StateWords {
  uint32_t w[8];
};

// data[0] is TDATA bits 31:0
struct Beat {
  uint32_t data[8];
  bool     no_triangle;
  bool     last;
};

struct Frame {
  Desc              desc;
  StateWords        states[64];
  std::vector<Beat> beats;
};

// ============================================================================
// Shader cluster function
// ============================================================================

// Shared by the testbench shader model and the reference model. Position is
// the pixel of the quad's top-left corner, as in the request's x and y
// fields. Color and depth are a hash of (seq, state_id, x, y, pixel), so
// alpha spans the full range and blends depend on order.
//
// Discard is nonzero only when the state has shader_may_discard. Word 0 bits
// 31:24 are reserved in the register layout and are used here as a discard
// percentage knob: 0 gives the default of 25 percent, 1 to 100 give that
// percentage of pixels, and 101 to 255 give no discard at all.
struct ShaderOut {
  uint16_t color[4][4];  // [pixel][channel R, G, B, A]
  uint32_t depth[4];     // 24 bits
  uint8_t  discard;      // bit p for pixel p
};

ShaderOut shade(uint32_t seq, uint32_t state_id, uint32_t quad_x, uint32_t quad_y,
                const StateWords& state);

// ============================================================================
// Expected results
// ============================================================================

// The depth-stencil image holds every tile of the target, including border
// samples, as the surface at DS_BASE holds it (word offset from DS_BASE / 4).
// Lists hold sequence numbers in list order, keyed by header index.
struct Expected {
  std::vector<uint32_t> color;    // W*H packed pixels, row-major
  std::vector<uint32_t> ds;       // tiled depth-stencil words, when store_ds
  std::vector<uint32_t> samples;  // tiled sample colors, as a spill holds them
  std::map<uint32_t, std::vector<uint32_t>> tile_lists;   // 256*ty+tx
  std::map<uint32_t, std::vector<uint32_t>> group_lists;  // 64*gy+gx

  // Counters, every triangle beat counts as received (malformed ones too)
  uint64_t tri_received, tri_culled, tri_malformed;
  uint64_t tile_entries, group_entries;

  // Work items with no covered sample, over tile entries and over every
  // tile of the target that a group entry reaches
  uint64_t empty_entries;

  // Quads with nonempty raster coverage, summed over every tile work item
  uint64_t quads_rasterized;

  // Quad counts with every early-capable quad tested early and no block
  // rejected by the coarse test. They are exact only when no listed state
  // needs the late test and none has a depth test other than ALWAYS.
  uint64_t quads_killed, quads_issued, quads_discarded, quads_retired;
  bool     late_states, coarse_states;

  // Every tile of the target in the final pass. With passes_known, also the
  // partial renders by the heap rule and the tiles with work in each, which
  // are known when every triangle that is not culled has exactly one tile
  // entry. Otherwise no partial render is counted.
  uint64_t              tiles_rendered, partial_renders;
  bool                  passes_known;
  std::vector<uint32_t> pass_first_seq;  // first triangle of each pass after the first

  // Coverage masks of every rasterized quad, keyed by quad_key(). Early
  // holds the samples that pass the depth and stencil test at the quad's
  // turn in submission order, which is the request coverage of a quad that
  // is tested early.
  struct QuadMask {
    uint16_t raster;
    uint16_t early;
  };
  std::map<uint64_t, QuadMask> quads;
};

// Key of the quad of triangle seq whose top-left pixel is (x, y)
inline uint64_t quad_key(uint32_t seq, uint32_t x, uint32_t y) {
  return (static_cast<uint64_t>(seq) << 26) | (static_cast<uint64_t>(y) << 13) | x;
}

// Single-pass result. Heap exhaustion must give the same images and the
// same list contents split over passes. Beats after the first TLAST beat
// are ignored.
Expected run_frame(const Build&, const Frame&);

// True when the triangle covers a sample of tile (tx, ty) inside the target
bool covers_any_sample(const Build&, const Desc&, const Beat&, uint32_t tx, uint32_t ty);

// Entries of one listed triangle in emission order, header indices of
// tiles (256*ty+tx) or groups (64*gy+gx)
struct BinnedTriangle {
  uint32_t              seq;
  bool                  group;
  std::vector<uint32_t> cells;
};

// Binning only, every triangle with at least one entry
std::vector<BinnedTriangle> bin_frame(const Build&, const Frame&);

// ============================================================================
// Building blocks, exposed for tests
// ============================================================================

struct State {
  bool     depth_test, depth_write, stencil_en;
  uint32_t depth_func;
  uint32_t cull;  // bit 0 front, bit 1 back
  bool     shader_writes_depth, shader_may_discard;
  uint32_t color_mask;  // bit 0 R to bit 3 A
  bool     blend_en;
  uint32_t eq_rgb, eq_alpha, src_rgb, dst_rgb, src_alpha, dst_alpha;
  struct Face {
    uint32_t func, op_fail, op_depth_fail, op_pass, ref, compare_mask, write_mask;
  } front, back;
  uint16_t constant[4];
  uint32_t discard_knob;  // word 0 bits 31:24
};

State      decode_state(const StateWords&);
StateWords encode_state(const State&);
bool       state_needs_late(const State&);

Beat triangle_beat(uint32_t x0, uint32_t y0, uint32_t z0, uint32_t x1, uint32_t y1,
                   uint32_t z1, uint32_t x2, uint32_t y2, uint32_t z2, uint32_t state_id);

// Decoded triangle after the v1/v2 swap
struct Triangle {
  int64_t  x[3], y[3], z[3];
  uint32_t state_id;
  bool     malformed;
  bool     front;  // stream-order area was negative
  int64_t  area;   // after the swap, never negative
  int64_t  bx0, bx1, by0, by1;
};

Triangle decode_triangle(const Beat&);

extern const int SAMPLE_X[4];
extern const int SAMPLE_Y[4];

int64_t edge_value(const Triangle&, int edge, int64_t x, int64_t y);
int     edge_bias(const Triangle&, int edge);
bool    inside(const Triangle&, int64_t x, int64_t y);

bool sample_box_empty(const Triangle&, uint32_t width, uint32_t height);
bool rect_test(const Triangle&, int64_t x0, int64_t x1, int64_t y0, int64_t y1);

struct Plane {
  int      e;
  uint32_t recip;
  int64_t  gx, gy;
};

uint32_t reciprocal(int64_t area, int* e);
Plane    depth_plane(const Triangle&);
uint32_t sample_depth(const Triangle&, const Plane&, int tile_px, uint32_t tx, uint32_t ty,
                      uint32_t px, uint32_t py, int sample);

// Blend of one channel. Values and factors are at the channel width, and
// the alphas are already at that width.
uint32_t blend_factor(uint32_t code, bool alpha_channel, uint32_t max, uint32_t s,
                      uint32_t d, uint32_t as, uint32_t ad, uint32_t ac, uint32_t c);
uint32_t blend_mul(uint32_t a, uint32_t f, int n);
uint32_t blend_equation(uint32_t eq, uint32_t s, uint32_t d, uint32_t fs, uint32_t fd,
                        uint32_t max);
uint32_t unorm_convert(uint32_t c16, int n);

// Blend of one packed sample with a 16-bit source color
uint32_t blend_sample(const State&, bool rgb10a2, uint32_t dst, const uint16_t src[4]);
uint32_t resolve_pixel(bool rgb10a2, const uint32_t samples[4]);

bool    compare(uint32_t func, uint32_t left, uint32_t right);
uint8_t stencil_op(uint32_t op, uint8_t s, uint8_t ref);

}  // namespace hy_ref
