// ============================================================================
// tb_binner.cpp : binner unit test, rate and empty-entry runs
// ============================================================================

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "Vtb_binner_top.h"
#include "hy_ref.h"
#include "tb_util.h"
#include "verilated.h"

using namespace tb;

namespace {

#ifdef HY_TB_SMALL
const char* const BUILD_NAME = "small";
hy_ref::Build     reference() { return hy_ref::small_build(); }
#else
const char* const BUILD_NAME = "large";
hy_ref::Build     reference() { return hy_ref::large_build(); }
#endif

struct Options {
  uint64_t seed         = 1;
  int      frames       = 6;
  int      triangles    = 3000;
  bool     backpressure = false;
  bool     rate         = false;
  bool     empty        = false;
};

// One emitted entry: triangle, level and header index
struct Entry {
  uint32_t seq;
  bool     group;
  uint32_t cell;
};

uint32_t raw(double pixels) {
  double value = std::floor(pixels * 256.0 + 0.5);
  if (value < 0) value = 0;
  if (value > (1 << 21) - 1) value = (1 << 21) - 1;
  return static_cast<uint32_t>(value);
}

hy_ref::Beat triangle(double x0, double y0, double x1, double y1, double x2, double y2,
                      uint32_t state) {
  return hy_ref::triangle_beat(raw(x0), raw(y0), 0x100, raw(x1), raw(y1), 0x200, raw(x2), raw(y2),
                               0x300, state);
}

// ============================================================================
// Expected lists
// ============================================================================

// The binning rule of the specification, computed here from the triangle
// and the sample tests of the model

int64_t floor_div(int64_t a, int64_t b) {
  int64_t q = a / b;
  if ((a % b != 0) && ((a < 0) != (b < 0))) q--;
  return q;
}

const int64_t SAMPLE_OFFSETS[4] = {48, 80, 176, 208};

// Smallest sample coordinate at or above v, largest at or below v
int64_t sample_at_or_above(int64_t v) {
  int64_t pixel = floor_div(v, 256);
  for (int64_t offset : SAMPLE_OFFSETS) {
    if (256 * pixel + offset >= v) return 256 * pixel + offset;
  }
  return 256 * (pixel + 1) + SAMPLE_OFFSETS[0];
}

int64_t sample_at_or_below(int64_t v) {
  int64_t pixel = floor_div(v, 256);
  for (int index = 3; index >= 0; index--) {
    if (256 * pixel + SAMPLE_OFFSETS[index] <= v) return 256 * pixel + SAMPLE_OFFSETS[index];
  }
  return 256 * (pixel - 1) + SAMPLE_OFFSETS[3];
}

// Each edge inside at the rectangle corner that maximizes it
bool corners_inside(const hy_ref::Triangle& t, int64_t x0, int64_t x1, int64_t y0, int64_t y1) {
  for (int edge = 0; edge < 3; edge++) {
    int     a = edge, b = (edge + 1) % 3;
    int64_t x = (t.y[b] < t.y[a]) ? x1 : x0;
    int64_t y = (t.x[b] > t.x[a]) ? y1 : y0;
    if (hy_ref::edge_value(t, edge, x, y) - hy_ref::edge_bias(t, edge) < 0) return false;
  }
  return true;
}

bool rectangle_test(const hy_ref::Triangle& t, int64_t x0, int64_t x1, int64_t y0, int64_t y1) {
  if (t.bx1 < x0 || t.bx0 > x1 || t.by1 < y0 || t.by0 > y1) return false;
  return corners_inside(t, x0, x1, y0, y1);
}

// Part of a piece, pixel columns [c0, c1] and rows [r0, r1]
bool part_test(const hy_ref::Triangle& t, int64_t c0, int64_t c1, int64_t r0, int64_t r1) {
  int64_t x0 = std::max(256 * c0 + 48, sample_at_or_above(t.bx0));
  int64_t x1 = std::min(256 * c1 + 208, sample_at_or_below(t.bx1));
  int64_t y0 = std::max(256 * r0 + 48, sample_at_or_above(t.by0));
  int64_t y1 = std::min(256 * r1 + 208, sample_at_or_below(t.by1));
  if (c0 > c1 || r0 > r1 || x0 > x1 || y0 > y1) return false;
  return corners_inside(t, x0, x1, y0, y1);
}

bool sample_inside(const hy_ref::Triangle& t, int64_t c0, int64_t c1, int64_t r0, int64_t r1) {
  for (int64_t row = r0; row <= r1; row++) {
    for (int64_t column = c0; column <= c1; column++) {
      for (int k = 0; k < 4; k++) {
        if (hy_ref::inside(t, 256 * column + 16 * hy_ref::SAMPLE_X[k],
                           256 * row + 16 * hy_ref::SAMPLE_Y[k])) {
          return true;
        }
      }
    }
  }
  return false;
}

// Candidate span of tiles or groups of span_px pixels that meets [lo, hi]
bool span(int64_t lo, int64_t hi, int64_t span_px, int64_t count, int64_t& first, int64_t& last) {
  first = std::max<int64_t>(0, floor_div(lo, 256 * span_px));
  last  = std::min<int64_t>(count - 1, floor_div(hi, 256 * span_px));
  return first <= last;
}

hy_ref::BinnedTriangle bin_triangle(const hy_ref::Desc& desc, const hy_ref::Triangle& t) {
  const int64_t T = reference().tile_px, W = desc.width, H = desc.height;
  int64_t tiles_x = (W + T - 1) / T, tiles_y = (H + T - 1) / T;
  hy_ref::BinnedTriangle out{};
  int64_t tx0, tx1, ty0, ty1;
  if (!span(t.bx0, t.bx1, T, tiles_x, tx0, tx1) || !span(t.by0, t.by1, T, tiles_y, ty0, ty1)) return out;
  auto rect_lo = [](int64_t first_px) { return 256 * first_px + 48; };
  auto rect_hi = [](int64_t end_px, int64_t limit) { return 256 * (std::min(end_px, limit) - 1) + 208; };

  if ((tx1 - tx0 + 1) * (ty1 - ty0 + 1) > 8) {
    const int64_t G = 4 * T;
    int64_t gx0, gx1, gy0, gy1;
    out.group = true;
    if (!span(t.bx0, t.bx1, G, (tiles_x + 3) / 4, gx0, gx1)) return out;
    if (!span(t.by0, t.by1, G, (tiles_y + 3) / 4, gy0, gy1)) return out;
    for (int64_t gy = gy0; gy <= gy1; gy++) {
      for (int64_t gx = gx0; gx <= gx1; gx++) {
        if (rectangle_test(t, rect_lo(G * gx), rect_hi(G * gx + G, W), rect_lo(G * gy),
                           rect_hi(G * gy + G, H))) {
          out.cells.push_back(static_cast<uint32_t>(64 * gy + gx));
        }
      }
    }
    return out;
  }

  int64_t px0 = t.bx0 >> 8, px1 = t.bx1 >> 8, py0 = t.by0 >> 8, py1 = t.by1 >> 8;
  int64_t cx0 = t.bx0 / (256 * T), cx1 = t.bx1 / (256 * T);
  int64_t cy0 = t.by0 / (256 * T), cy1 = t.by1 / (256 * T);
  bool    windowed = (cx1 - cx0 <= 1) && (cy1 - cy0 <= 1);
  int64_t wx = (cx1 != cx0) ? T * cx1 - 2 : px0;
  int64_t wy = (cy1 != cy0) ? T * cy1 - 2 : py0;
  for (int64_t ty = ty0; ty <= ty1; ty++) {
    for (int64_t tx = tx0; tx <= tx1; tx++) {
      if (!rectangle_test(t, rect_lo(T * tx), rect_hi(T * tx + T, W), rect_lo(T * ty),
                          rect_hi(T * ty + T, H))) {
        continue;
      }
      if (windowed) {
        int64_t a0 = std::max(T * tx, px0), a1 = std::min({T * tx + T - 1, W - 1, px1});
        int64_t b0 = std::max(T * ty, py0), b1 = std::min({T * ty + T - 1, H - 1, py1});
        int64_t i0 = std::max(a0, wx), i1 = std::min(a1, wx + 3);
        int64_t j0 = std::max(b0, wy), j1 = std::min(b1, wy + 3);
        bool    pass = sample_inside(t, i0, i1, j0, j1) || part_test(t, a0, a1, b0, std::min(b1, wy - 1)) ||
                    part_test(t, a0, a1, std::max(b0, wy + 4), b1) ||
                    part_test(t, a0, std::min(a1, wx - 1), j0, j1) ||
                    part_test(t, std::max(a0, wx + 4), a1, j0, j1);
        if (!pass) continue;
      }
      out.cells.push_back(static_cast<uint32_t>(256 * ty + tx));
    }
  }
  return out;
}

// Every triangle of the frame with at least one entry, in submission order
std::vector<hy_ref::BinnedTriangle> bin_frame(const hy_ref::Frame& frame) {
  std::vector<hy_ref::BinnedTriangle> out;
  uint32_t                            seq = 0;
  for (const hy_ref::Beat& beat : frame.beats) {
    if (!beat.no_triangle) {
      hy_ref::Triangle t      = hy_ref::decode_triangle(beat);
      uint32_t         my_seq = seq++;
      if (!t.malformed) {
        uint32_t cull = hy_ref::decode_state(frame.states[t.state_id]).cull;
        bool     face = t.front ? (cull & 1) : (cull & 2);
        if (t.area != 0 && !face && !hy_ref::sample_box_empty(t, frame.desc.width, frame.desc.height)) {
          hy_ref::BinnedTriangle binned = bin_triangle(frame.desc, t);
          binned.seq                    = my_seq;
          if (!binned.cells.empty()) out.push_back(binned);
        }
      }
    }
    if (beat.last) break;
  }
  return out;
}

// ============================================================================
// Bench
// ============================================================================

class Bench {
 public:
  Bench(VerilatedContext* context, const Options& options)
      : options_(options), random_(options.seed * 0x9E3779B97F4A7C15ull + 5),
        top_(std::make_unique<Vtb_binner_top>(context)) {
    top_->i_clk   = 0;
    top_->i_rst_n = 0;
    for (int cycle = 0; cycle < 8; cycle++) step();
    top_->i_rst_n = 1;
    if (options_.backpressure) {
      stream_rate_ = 0.3 + 0.6 * random_.real();
      ready_rate_  = 0.3 + 0.6 * random_.real();
    }
  }

  ~Bench() { top_->final(); }

  // Bins one frame and compares every entry with the model
  bool run(const hy_ref::Frame& frame, const std::string& label);

  uint64_t first_accept = 0, last_accept = 0, accepted = 0;
  uint64_t tile_entries = 0, empty_entries = 0;

 private:
  void step();
  void drive_stream(std::deque<const hy_ref::Beat*>& pending);

  Options                         options_;
  Random                          random_;
  std::unique_ptr<Vtb_binner_top> top_;
  uint64_t                        cycle_       = 0;
  double                          stream_rate_ = 1.0;
  double                          ready_rate_  = 1.0;
  bool                            holding_     = false;
};

void Bench::step() {
  top_->i_clk = 0;
  top_->eval();
  top_->i_clk = 1;
  top_->eval();
  cycle_++;
}

// Valid stays up with its beat until accepted
void Bench::drive_stream(std::deque<const hy_ref::Beat*>& pending) {
  if (!holding_ && !pending.empty()) holding_ = random_.chance(stream_rate_);
  top_->i_tvalid = holding_;
  const hy_ref::Beat* beat = pending.empty() ? nullptr : pending.front();
  for (int word = 0; word < 8; word++) top_->i_tdata[word] = beat ? beat->data[word] : 0;
  top_->i_tuser = beat && beat->no_triangle;
  top_->i_tlast = beat && beat->last;
}

bool Bench::run(const hy_ref::Frame& frame, const std::string& label) {
  const hy_ref::Desc& desc = frame.desc;
  std::vector<Entry>  expected;
  for (const hy_ref::BinnedTriangle& binned : bin_frame(frame)) {
    for (uint32_t cell : binned.cells) expected.push_back({binned.seq, binned.group, cell});
  }

  // Frame setup
  top_->i_width  = desc.width;
  top_->i_height = desc.height;
  uint64_t cull  = 0;
  for (int state = 0; state < 64; state++) {
    uint64_t bits = (frame.states[state].w[0] >> 6) & 3u;
    cull |= bits << (2 * (state % 32));
    if (state % 32 == 31) {
      top_->i_cull[state / 32 * 2]     = static_cast<uint32_t>(cull);
      top_->i_cull[state / 32 * 2 + 1] = static_cast<uint32_t>(cull >> 32);
      cull = 0;
    }
  }
  top_->i_bin_en      = 0;
  top_->i_tvalid      = 0;
  top_->i_bin_ready   = 0;
  top_->i_frame_start = 1;
  step();
  top_->i_frame_start = 0;
  top_->i_bin_en      = 1;

  std::deque<const hy_ref::Beat*> pending;
  for (const hy_ref::Beat& beat : frame.beats) {
    pending.push_back(&beat);
    if (beat.last) break;
  }
  first_accept = last_accept = accepted = 0;
  holding_ = false;

  // Clock loop
  std::vector<Entry> seen;
  bool     have_seq = false;
  uint32_t seq      = 0;
  uint64_t limit    = cycle_ + 1000 + 40ull * frame.beats.size() + 4 * expected.size();
  int      errors   = 0;
  while (true) {
    drive_stream(pending);
    top_->i_bin_ready = random_.chance(ready_rate_);
    top_->i_clk       = 0;
    top_->eval();

    if (top_->i_tvalid && top_->o_tready) {
      if (accepted == 0) first_accept = cycle_;
      last_accept = cycle_;
      accepted++;
      pending.pop_front();
      holding_ = false;
    }
    if (top_->o_bin_valid && top_->i_bin_ready) {
      if (top_->o_rec_valid) {
        seq      = top_->o_rec_seq;
        have_seq = true;
      }
      for (int slot = 0; slot < 2; slot++) {
        if (!((top_->o_ent_valid >> slot) & 1)) continue;
        if (!have_seq) {
          Log::error("binner", "entry before any record");
          errors++;
        }
        uint32_t index = (top_->o_ent_index >> (16 * slot)) & 0xFFFFu;
        seen.push_back({seq, ((top_->o_ent_group >> slot) & 1) != 0, index});
      }
    }
    if (pending.empty() && top_->o_bin_done) break;
    if (cycle_ > limit) {
      Log::error("watchdog", format("%s: no bin_done after %llu clocks, %zu beats left", label.c_str(),
                                    static_cast<unsigned long long>(limit), pending.size()));
      return false;
    }
    top_->i_clk = 1;
    top_->eval();
    cycle_++;
  }
  top_->i_clk = 1;
  top_->eval();
  cycle_++;
  top_->i_bin_en = 0;

  // Entries against the model, triangle by triangle in submission order
  std::vector<const hy_ref::Beat*> by_seq;
  for (const hy_ref::Beat& beat : frame.beats) {
    if (!beat.no_triangle) by_seq.push_back(&beat);
  }
  auto split = [](const std::vector<Entry>& entries) {
    std::vector<std::pair<uint32_t, std::vector<Entry>>> triangles;
    for (const Entry& entry : entries) {
      if (triangles.empty() || triangles.back().first != entry.seq) triangles.push_back({entry.seq, {}});
      triangles.back().second.push_back(entry);
    }
    return triangles;
  };
  auto describe = [](const std::vector<Entry>& entries) {
    std::string text;
    for (const Entry& entry : entries) {
      uint32_t row = entry.group ? 64 : 256;
      text += format(" %s(%u, %u)", entry.group ? "group" : "", entry.cell % row, entry.cell / row);
    }
    return text.empty() ? std::string(" none") : text;
  };
  auto got  = split(seen);
  auto want = split(expected);
  size_t g = 0, w = 0;
  while ((g < got.size() || w < want.size()) && errors < 10) {
    uint32_t seq = std::min(g < got.size() ? got[g].first : ~0u, w < want.size() ? want[w].first : ~0u);
    std::vector<Entry> got_entries, want_entries;
    if (g < got.size() && got[g].first == seq) got_entries = got[g++].second;
    if (w < want.size() && want[w].first == seq) want_entries = want[w++].second;
    bool same = got_entries.size() == want_entries.size();
    for (size_t index = 0; same && index < got_entries.size(); index++) {
      same = got_entries[index].group == want_entries[index].group &&
             got_entries[index].cell == want_entries[index].cell;
    }
    if (same) continue;
    std::string vertices;
    if (seq < by_seq.size()) {
      for (int vertex = 0; vertex < 3; vertex++) {
        vertices += format(" (%u, %u)", static_cast<unsigned>(get_field(by_seq[seq]->data, 72 * vertex, 24)),
                           static_cast<unsigned>(get_field(by_seq[seq]->data, 72 * vertex + 24, 24)));
      }
    }
    Log::error("binner", format("%s triangle %u, vertices in 1/256 px%s: emitted%s, the rule lists%s",
                                label.c_str(), seq, vertices.c_str(), describe(got_entries).c_str(),
                                describe(want_entries).c_str()));
    errors++;
  }
  if (seen.size() != expected.size()) {
    Log::error("binner", format("%s: %zu entries emitted, the rule lists %zu", label.c_str(),
                                seen.size(), expected.size()));
    errors++;
  }

  // Every tile where a triangle binned per tile covers a sample holds its
  // entry, whatever the rule lists, and entries that cover none are counted
  std::vector<std::pair<uint32_t, uint32_t>> emitted;
  for (const Entry& entry : seen) {
    if (entry.group || entry.seq >= by_seq.size()) continue;
    emitted.push_back({entry.seq, entry.cell});
    tile_entries++;
    if (!hy_ref::covers_any_sample(reference(), desc, *by_seq[entry.seq], entry.cell % 256,
                                   entry.cell / 256)) {
      empty_entries++;
    }
  }
  std::sort(emitted.begin(), emitted.end());
  for (uint32_t index = 0; index < by_seq.size() && errors < 10; index++) {
    hy_ref::Triangle t = hy_ref::decode_triangle(*by_seq[index]);
    if (t.malformed || t.area == 0) continue;
    if (bin_triangle(desc, t).group) continue;
    const int64_t T = reference().tile_px;
    int64_t       tx0, tx1, ty0, ty1;
    if (!span(t.bx0, t.bx1, T, (desc.width + T - 1) / T, tx0, tx1)) continue;
    if (!span(t.by0, t.by1, T, (desc.height + T - 1) / T, ty0, ty1)) continue;
    for (int64_t ty = ty0; ty <= ty1; ty++) {
      for (int64_t tx = tx0; tx <= tx1; tx++) {
        uint32_t cell = static_cast<uint32_t>(256 * ty + tx);
        if (!hy_ref::covers_any_sample(reference(), desc, *by_seq[index], static_cast<uint32_t>(tx),
                                       static_cast<uint32_t>(ty))) {
          continue;
        }
        if (std::binary_search(emitted.begin(), emitted.end(), std::make_pair(index, cell))) continue;
        uint32_t cull = hy_ref::decode_state(frame.states[t.state_id]).cull;
        if (t.front ? (cull & 1) : (cull & 2)) continue;
        Log::error("binner", format("%s triangle %u covers a sample of tile (%lld, %lld) and has no entry there",
                                    label.c_str(), index, static_cast<long long>(tx),
                                    static_cast<long long>(ty)));
        errors++;
      }
    }
  }
  printf("  %s: %ux%u, %zu beats, %zu entries, %s\n", label.c_str(), desc.width, desc.height,
         frame.beats.size(), expected.size(), errors ? "MISMATCH" : "match");
  return errors == 0;
}

// ============================================================================
// Frames
// ============================================================================

hy_ref::Frame empty_frame(uint32_t width, uint32_t height) {
  hy_ref::Frame frame{};
  frame.desc.width  = width;
  frame.desc.height = height;
  return frame;
}

void close_packet(hy_ref::Frame& frame) {
  if (frame.beats.empty()) {
    hy_ref::Beat beat{};
    beat.no_triangle = true;
    frame.beats.push_back(beat);
  }
  frame.beats.back().last = true;
}

// Triangles placed on tile edges and corners, slivers, sub-sample and
// large ones, some outside the target, malformed, degenerate or culled
hy_ref::Beat random_beat(Random& random, const hy_ref::Desc& desc, int tile_px) {
  uint32_t state = random.below(8);
  double   w = desc.width, h = desc.height;
  double   x = random.real() * (w + 16) - 8, y = random.real() * (h + 16) - 8;
  if (random.chance(0.5)) {
    x = tile_px * std::floor(x / tile_px) + random.range(-3, 3) * 0.0625;
    y = tile_px * std::floor(y / tile_px) + random.range(-3, 3) * 0.0625;
  }
  if (random.chance(0.1)) x = w - random.real() * 2;
  if (random.chance(0.1)) y = h - random.real() * 2;
  auto jitter = [&random](double scale) { return (random.real() - 0.5) * scale; };

  switch (random.below(8)) {
    case 0:
      return triangle(x, y, x + jitter(0.5), y + jitter(0.5), x + jitter(0.5), y + jitter(0.5),
                      state);
    case 1: {
      double length = 2 + random.real() * 3 * tile_px;
      double angle  = random.real() * 6.2832;
      double dx = length * std::cos(angle), dy = length * std::sin(angle);
      return triangle(x - dx, y - dy, x + dx, y + dy, x + jitter(0.3), y + jitter(0.3), state);
    }
    case 2:
      return triangle(x, y, x + jitter(3), y + jitter(3), x + jitter(3), y + jitter(3), state);
    case 3:
      return triangle(x, y, x + jitter(2 * tile_px), y + jitter(2 * tile_px),
                      x + jitter(2 * tile_px), y + jitter(2 * tile_px), state);
    case 4:
      return triangle(x, y, x + jitter(24 * tile_px), y + jitter(24 * tile_px),
                      x + jitter(24 * tile_px), y + jitter(24 * tile_px), state);
    case 5: {
      hy_ref::Beat beat = triangle(x, y, x + 3, y, x, y + 3, random.chance(0.5) ? 64 + random.below(192) : state);
      if (random.chance(0.5)) set_field(beat.data, 24 * random.below(2), 24, (1u << 21) + random.below(1u << 21));
      return beat;
    }
    case 6:
      return triangle(x, y, x + 4, y + 2, x + 8, y + 4, state);
    default:
      return triangle(x, y, x + jitter(8), y + jitter(8), x + jitter(8), y + jitter(8), state);
  }
}

hy_ref::Frame random_frame(Random& random, uint32_t width, uint32_t height, int triangles,
                           int tile_px) {
  hy_ref::Frame frame = empty_frame(width, height);
  for (int state = 0; state < 8; state++) frame.states[state].w[0] = random.below(4) << 6;
  frame.states[0].w[0] = 0;
  for (int index = 0; index < triangles; index++) {
    if (random.chance(0.03)) {
      hy_ref::Beat skip{};
      skip.no_triangle = true;
      skip.data[0]     = static_cast<uint32_t>(random.next());
      frame.beats.push_back(skip);
    }
    frame.beats.push_back(random_beat(random, frame.desc, tile_px));
  }
  close_packet(frame);
  return frame;
}

// ============================================================================
// Rate run
// ============================================================================

enum Shape { ONE_TILE, SIDE_BY_SIDE, DIAGONAL, THREE_OR_FOUR, SHAPES };

const char* const SHAPE_NAMES[SHAPES] = {"1 tile", "2 tiles side by side", "2 tiles diagonal",
                                         "3 or 4 tiles"};

int classify(const hy_ref::BinnedTriangle& binned) {
  if (binned.group) return -1;
  const std::vector<uint32_t>& cells = binned.cells;
  if (cells.size() == 1) return ONE_TILE;
  if (cells.size() == 2) {
    bool same_row    = cells[0] / 256 == cells[1] / 256;
    bool same_column = cells[0] % 256 == cells[1] % 256;
    return (same_row || same_column) ? SIDE_BY_SIDE : DIAGONAL;
  }
  return cells.size() <= 4 ? THREE_OR_FOUR : -1;
}

// Candidates near a tile corner, kept when the model lists them as the
// shape asked for
hy_ref::Frame shape_frame(Random& random, Shape shape, int count, int tile_px) {
  const uint32_t side  = 512;
  hy_ref::Frame  frame = empty_frame(side, side);
  hy_ref::Frame  probe = empty_frame(side, side);
  int            tiles = side / tile_px;
  while (static_cast<int>(frame.beats.size()) < count) {
    double cx = tile_px * (1 + random.below(tiles - 2));
    double cy = tile_px * (1 + random.below(tiles - 2));
    double x = cx, y = cy;
    hy_ref::Beat beat;
    switch (shape) {
      case ONE_TILE:
        x = cx + 1 + random.real() * (tile_px - 8);
        y = cy + 1 + random.real() * (tile_px - 8);
        beat = triangle(x, y, x + 1 + random.real() * 5, y + random.real(), x + random.real(),
                        y + 1 + random.real() * 5, 0);
        break;
      case SIDE_BY_SIDE:
        if (random.chance(0.5)) {
          x = cx - 3 + random.real() * 2;
          y = cy + 1 + random.real() * (tile_px - 8);
        } else {
          x = cx + 1 + random.real() * (tile_px - 8);
          y = cy - 3 + random.real() * 2;
        }
        beat = triangle(x, y, x + 4 + random.real() * 2, y + random.real(), x + random.real(),
                        y + 4 + random.real() * 2, 0);
        break;
      case DIAGONAL: {
        double length = 1 + random.real() * (tile_px / 2 - 2);
        double offset = (random.real() - 0.5) * 0.1;
        double slant  = random.chance(0.5) ? 1.0 : -1.0;
        beat = triangle(cx - length, cy - slant * length + offset, cx + length,
                        cy + slant * length + offset, cx + 0.05, cy + slant * 0.05 + offset + 0.02,
                        0);
        break;
      }
      default:
        x = cx - 1 - random.real() * 4;
        y = cy - 1 - random.real() * 4;
        beat = triangle(x, y, cx + 1 + random.real() * 4, y + random.real(), x + random.real() * 6,
                        cy + 1 + random.real() * 4, 0);
        break;
    }
    probe.beats.assign(1, beat);
    probe.beats.back().last = true;
    std::vector<hy_ref::BinnedTriangle> binned = bin_frame(probe);
    if (binned.size() == 1 && classify(binned[0]) == shape) frame.beats.push_back(beat);
  }
  frame.beats.back().last = true;
  return frame;
}

bool rate_run(VerilatedContext* context, const Options& options) {
  Random random(options.seed);
  bool   good   = true;
  int    tile_px = reference().tile_px;
  for (int shape = 0; shape < SHAPES; shape++) {
    Bench         bench(context, options);
    hy_ref::Frame frame = shape_frame(random, static_cast<Shape>(shape), options.triangles, tile_px);
    good &= bench.run(frame, SHAPE_NAMES[shape]);
    double rate = static_cast<double>(bench.accepted) /
                  static_cast<double>(bench.last_accept - bench.first_accept + 1);
    std::string note = format("%llu triangles in %llu clocks",
                              static_cast<unsigned long long>(bench.accepted),
                              static_cast<unsigned long long>(bench.last_accept - bench.first_accept + 1));
    std::string name = format("binner %s", SHAPE_NAMES[shape]);
    if (shape == THREE_OR_FOUR) {
      printf("MEASURE %-5s %-28s %8.3f %-18s no target: %s\n", BUILD_NAME, name.c_str(), rate,
             "triangles/clock", note.c_str());
    } else {
      bool met = rate >= 1.0;
      printf("MEASURE %-5s %-28s %8.3f %-18s target >= 1: %s, %s\n", BUILD_NAME, name.c_str(),
             rate, "triangles/clock", met ? "met" : "MISSED", note.c_str());
      good &= met;
    }
  }
  return good;
}

// ============================================================================
// Empty entries
// ============================================================================

// Triangles with their vertices uniform in a square of the given side,
// whose corner is uniform over a 128x128 target
hy_ref::Frame box_frame(Random& random, double side, int triangles) {
  hy_ref::Frame frame = empty_frame(128, 128);
  for (int index = 0; index < triangles; index++) {
    double corner_x = random.real() * 128;
    double corner_y = random.real() * 128;
    double x[3], y[3];
    for (int vertex = 0; vertex < 3; vertex++) {
      x[vertex] = corner_x + random.real() * side;
      y[vertex] = corner_y + random.real() * side;
    }
    frame.beats.push_back(triangle(x[0], y[0], x[1], y[1], x[2], y[2], 0));
  }
  close_packet(frame);
  return frame;
}

bool empty_run(VerilatedContext* context, const Options& options) {
  Random random(options.seed);
  bool   good = true;
  for (int side : {8, 12, 16}) {
    Bench       bench(context, options);
    std::string name = format("%d-pixel boxes", side);
    good &= bench.run(box_frame(random, side, 12000), name);
    double share = bench.tile_entries ? 100.0 * static_cast<double>(bench.empty_entries) /
                                            static_cast<double>(bench.tile_entries)
                                      : 100.0;
    bool   met   = share < 5.0;
    printf("MEASURE %-5s %-28s %8.2f %-18s target < 5: %s, %llu of %llu tile entries\n", BUILD_NAME,
           ("empty entries, " + name).c_str(), share, "percent", met ? "met" : "MISSED",
           static_cast<unsigned long long>(bench.empty_entries),
           static_cast<unsigned long long>(bench.tile_entries));
    good &= met && bench.tile_entries > 0;
  }
  return good;
}

// ============================================================================
// Functional run
// ============================================================================

bool random_run(VerilatedContext* context, const Options& options) {
  Random random(options.seed);
  Bench  bench(context, options);
  int    tile_px = reference().tile_px;
  int    maximum = reference().max_rt;
  bool   good    = true;
  for (int index = 0; index < options.frames; index++) {
    uint32_t width  = 1 + random.below(700);
    uint32_t height = 1 + random.below(500);
    if (index == 0) width = height = static_cast<uint32_t>(maximum);
    if (index == 1) {
      width  = static_cast<uint32_t>(maximum) - random.below(3 * tile_px);
      height = static_cast<uint32_t>(maximum) - random.below(3 * tile_px);
    }
    hy_ref::Frame frame = random_frame(random, width, height, options.triangles, tile_px);
    good &= bench.run(frame, format("frame %d", index));
  }
  return good;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  Options options;
  for (int index = 1; index < argc; index++) {
    const char* argument = argv[index];
    if (!strncmp(argument, "--seed=", 7)) options.seed = strtoull(argument + 7, nullptr, 0);
    if (!strncmp(argument, "--frames=", 9)) options.frames = atoi(argument + 9);
    if (!strncmp(argument, "--triangles=", 12)) options.triangles = atoi(argument + 12);
    if (!strcmp(argument, "--backpressure")) options.backpressure = true;
    if (!strcmp(argument, "--rate")) options.rate = true;
    if (!strcmp(argument, "--empty")) options.empty = true;
  }

  bool good = options.rate    ? rate_run(context.get(), options)
              : options.empty ? empty_run(context.get(), options)
                              : random_run(context.get(), options);
  good      = good && Log::errors() == 0;
  printf("%s %s binner seed %llu%s%s%s, %d error(s)\n", good ? "PASS" : "FAIL", BUILD_NAME,
         static_cast<unsigned long long>(options.seed), options.rate ? ", rate" : "",
         options.empty ? ", empty entries" : "",
         options.backpressure ? ", backpressure" : "", Log::errors());
  return good ? 0 : 1;
}
