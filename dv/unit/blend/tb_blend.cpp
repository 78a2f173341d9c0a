// ============================================================================
// tb_blend.cpp : blend lane against the reference model
// ============================================================================

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <string>

#include "Vtb_blend_top.h"
#include "hy_ref.h"
#include "tb_util.h"
#include "verilated.h"

using namespace tb;

namespace {

constexpr int PIXELS  = 4;
constexpr int SAMPLES = 16;

// A quad accepted in cycle 0 writes in cycle 3 and retires in cycle 4. The
// retirement releases the next quad at a pixel, so it must never come
// before the write.
constexpr uint64_t WRITE_CYCLE  = 3;
constexpr uint64_t RETIRE_CYCLE = 4;

struct Options {
  uint64_t seed  = 1;
  int      quads = 200000;
};

struct Expected {
  uint32_t tag;
  uint64_t accepted;
  uint32_t pixels;
  uint32_t words[SAMPLES];
};

// Channel values near the ends and at rounding edges are drawn often,
// because that is where a width or rounding slip shows
uint16_t draw_channel(Random& random) {
  static const uint16_t edges[] = {0,     1,     0x7FFF, 0x8000, 0x8080, 0x80FF,
                                   10923, 32768, 54614,  54613,  0xFFFE, 0xFFFF};
  uint32_t pick = random.below(10);
  if (pick == 0) return 0;
  if (pick == 1) return 0xFFFF;
  if (pick == 2) return edges[random.below(sizeof(edges) / sizeof(edges[0]))];
  return static_cast<uint16_t>(random.next());
}

uint32_t draw_dst(Random& random) {
  uint32_t pick = random.below(10);
  if (pick == 0) return 0;
  if (pick == 1) return 0xFFFFFFFFu;
  return static_cast<uint32_t>(random.next());
}

hy_ref::State draw_state(Random& random) {
  hy_ref::State state{};
  state.blend_en   = random.below(8) != 0;
  state.color_mask = random.chance(0.5) ? 0xF : random.below(16);
  state.eq_rgb     = random.below(8);
  state.eq_alpha   = random.below(8);
  state.src_rgb    = random.below(16);
  state.dst_rgb    = random.below(16);
  state.src_alpha  = random.below(16);
  state.dst_alpha  = random.below(16);
  for (int c = 0; c < 4; c++) state.constant[c] = draw_channel(random);
  return state;
}

class Bench {
 public:
  explicit Bench(const Options& options)
      : options_(options), random_(options.seed), top_(new Vtb_blend_top) {}

  bool run() {
    reset();
    for (int wide = 0; wide < 2; wide++) {
      top_->i_wide = wide;
      for (int quad = 0; quad < options_.quads; quad++) {
        while (!random_.chance(0.9)) step_idle();
        issue(wide != 0);
      }
      for (int cycle = 0; cycle < 12; cycle++) step_idle();
      if (!pending_.empty()) {
        Log::error("blend", format("%zu quads never written", pending_.size()));
      }
    }
    std::printf("blend: %llu quads written, %llu samples compared, %llu blended\n",
                static_cast<unsigned long long>(written_),
                static_cast<unsigned long long>(compared_),
                static_cast<unsigned long long>(blended_));
    if (written_ != 2ull * static_cast<uint64_t>(options_.quads)) {
      Log::error("blend", "not every quad was written");
    }
    return Log::errors() == 0;
  }

 private:
  void reset() {
    top_->i_rst_n = 0;
    top_->i_valid = 0;
    for (int cycle = 0; cycle < 4; cycle++) clock();
    top_->i_rst_n = 1;
  }

  void clock() {
    top_->i_clk = 0;
    top_->eval();
    top_->i_clk = 1;
    top_->eval();
    cycle_++;
    Log::set_cycle(cycle_);
    check();
  }

  void step_idle() {
    top_->i_valid = 0;
    clock();
  }

  void issue(bool wide) {
    hy_ref::State state = draw_state(random_);
    uint16_t      color[PIXELS][4];
    uint32_t      dst[SAMPLES];
    uint32_t      cov = static_cast<uint32_t>(random_.next()) & 0xFFFF;
    if (random_.chance(0.3)) cov = 0xFFFF;

    for (int p = 0; p < PIXELS; p++) {
      for (int c = 0; c < 4; c++) color[p][c] = draw_channel(random_);
      uint32_t shared = draw_dst(random_);
      bool     same   = random_.chance(0.3);
      for (int k = 0; k < 4; k++) dst[4 * p + k] = same ? shared : draw_dst(random_);
    }

    Expected expected{};
    expected.tag      = tag_;
    expected.accepted = cycle_;
    for (int s = 0; s < SAMPLES; s++) {
      bool covered      = (cov >> s) & 1;
      expected.words[s] = covered ? hy_ref::blend_sample(state, wide, dst[s], color[s / 4]) : dst[s];
      if (covered) expected.pixels |= 1u << (s / 4);
      if (covered && state.blend_en) blended_++;
    }
    pending_.push_back(expected);

    top_->i_valid     = 1;
    top_->i_tag       = tag_;
    top_->i_src_rgb   = state.src_rgb;
    top_->i_dst_rgb   = state.dst_rgb;
    top_->i_src_alpha = state.src_alpha;
    top_->i_dst_alpha = state.dst_alpha;
    top_->i_eq_rgb    = state.eq_rgb;
    top_->i_eq_alpha  = state.eq_alpha;
    top_->i_blend_en  = state.blend_en;
    top_->i_mask      = state.color_mask;
    top_->i_cov       = cov;
    uint64_t constant = 0;
    for (int c = 0; c < 4; c++) constant |= static_cast<uint64_t>(state.constant[c]) << (16 * c);
    top_->i_const = constant;
    for (int p = 0; p < PIXELS; p++) {
      for (int c = 0; c < 4; c++) set_field(top_->i_color.data(), 16 * (4 * p + c), 16, color[p][c]);
    }
    for (int s = 0; s < SAMPLES; s++) top_->i_dst[s] = dst[s];
    tag_ = (tag_ + 1) & 0x7F;
    clock();
  }

  void check() {
    if (top_->o_wr_valid) {
      if (pending_.empty()) {
        Log::error("blend", "write with no quad in flight");
        return;
      }
      const Expected& expected = pending_.front();
      written_++;
      if (cycle_ - expected.accepted != WRITE_CYCLE) {
        Log::error("blend", format("tag %u written in cycle %llu", expected.tag,
                                   static_cast<unsigned long long>(cycle_ - expected.accepted)));
      }
      if (top_->o_wr_pixels != expected.pixels) {
        Log::error("blend", format("tag %u pixels 0x%x, expected 0x%x", expected.tag,
                                   top_->o_wr_pixels, expected.pixels));
      }
      for (int s = 0; s < SAMPLES; s++) {
        uint32_t word = top_->o_wr_data[s];
        compared_++;
        if (word != expected.words[s]) {
          Log::error("blend", format("tag %u sample %d wrote 0x%08x, expected 0x%08x",
                                     expected.tag, s, word, expected.words[s]));
        }
      }
      retiring_.push_back(expected);
      pending_.pop_front();
    }
    if (top_->o_retire_valid) {
      if (retiring_.empty() || retiring_.front().tag != top_->o_retire_tag) {
        Log::error("blend", format("retire of tag %u out of order", top_->o_retire_tag));
      } else if (cycle_ - retiring_.front().accepted != RETIRE_CYCLE) {
        Log::error("blend", format("tag %u retired in cycle %llu", top_->o_retire_tag,
                                   static_cast<unsigned long long>(cycle_ - retiring_.front().accepted)));
      }
      if (!retiring_.empty()) retiring_.pop_front();
    }
  }

  Options                        options_;
  Random                         random_;
  std::unique_ptr<Vtb_blend_top> top_;
  std::deque<Expected>           pending_;
  std::deque<Expected>           retiring_;
  uint32_t                       tag_      = 0;
  uint64_t                       cycle_    = 0;
  uint64_t                       written_  = 0;
  uint64_t                       compared_ = 0;
  uint64_t                       blended_  = 0;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Options options;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("--seed=", 0) == 0) options.seed = std::strtoull(arg.c_str() + 7, nullptr, 0);
    if (arg.rfind("--quads=", 0) == 0) options.quads = std::atoi(arg.c_str() + 8);
  }
  Log::set_print_limit(20);
  Bench bench(options);
  bool  pass = bench.run();
  std::printf("%s blend seed %llu, %d errors\n", pass ? "PASS" : "FAIL",
              static_cast<unsigned long long>(options.seed), Log::errors());
  return pass ? 0 : 1;
}
