// ============================================================================
// tb_list_manager.cpp : list manager unit test against a list model
// ============================================================================

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <random>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "Vtb_list_manager_top.h"
#include "verilated.h"

#ifdef HY_TB_SMALL
static constexpr int DW_BYTES = 16;
#else
static constexpr int DW_BYTES = 32;
#endif
static constexpr int DW_WORDS = DW_BYTES / 4;

// ============================================================================
// Options
// ============================================================================

struct Options {
  uint64_t seed       = 1;
  int      frames     = 3;
  int      triangles  = 2000;
  int      tiles      = 48;     // distinct tiles a frame draws from
  int      groups     = 8;      // distinct groups a frame draws from
  int      max_chunks = 0;      // heap size in chunks, 0 draws one per frame
  int      ready_pct  = 70;     // AW, W, AR ready and beat valid probability
  int      max_lat    = 30;     // response latency bound in clocks
  int      min_rewrites = 0;    // heap beats written again after a refill
  int      tile_span  = 0;      // tiles from one run of indices, 0 draws them anywhere
  int      min_shared_reads = 0; // header reads of a beat with a write outstanding
  bool     rate       = false;  // two-entry beats on an 8x8 block of hot tiles
  double   min_rate   = 0.0;    // entries per clock the rate run must reach
  int      write_errors = 0;    // writes answered SLVERR and dropped, percent
  int      min_stale_reads = 0; // header beats read back with a dropped header
  int      min_stale_touches = 0; // entries for a tile whose last header write was dropped
  bool     verbose    = false;
};

static int g_errors = 0;

#define CHECK(cond, ...)                                  \
  do {                                                    \
    if (!(cond)) {                                        \
      if (g_errors < 30) {                                \
        std::printf("ERROR: " __VA_ARGS__);               \
        std::printf("\n");                                \
      }                                                   \
      g_errors++;                                         \
    }                                                     \
  } while (0)

// ============================================================================
// Memory with AXI timing
// ============================================================================

// Write data becomes visible only when its response is returned, and read
// data is taken when the address is accepted, so a read that overtakes an
// outstanding write returns stale data and shows up in the list check.
class Memory {
 public:
  uint8_t read8(uint64_t addr) const {
    auto it = bytes_.find(addr);
    if (it != bytes_.end()) return it->second;
    uint64_t h = addr * 0x9e3779b97f4a7c15ull;
    return uint8_t(h >> 56);
  }
  uint32_t read32(uint64_t addr) const {
    uint32_t v = 0;
    for (int b = 0; b < 4; b++) v |= uint32_t(read8(addr + b)) << (8 * b);
    return v;
  }
  void write8(uint64_t addr, uint8_t v) { bytes_[addr] = v; }

 private:
  std::unordered_map<uint64_t, uint8_t> bytes_;
};

struct PendingWrite {
  uint64_t                       addr;
  int                            beats_left;
  std::vector<std::pair<uint64_t, uint8_t>> data;
};

struct Response {
  uint64_t time;
  int      write;                // index into writes for B, -1 for R
  bool     error;
  uint32_t data[8];
};

// ============================================================================
// Independent list model
// ============================================================================

struct Beat {
  bool     rec_valid = false;
  uint32_t seq       = 0;
  uint32_t rec[8]    = {};
  int      entries   = 0;
  uint32_t key[2]    = {};       // bit 16 is the group flag
  bool     tri_last  = false;
};

static int key_bank(uint32_t key) {
  bool group = key >> 16;
  uint32_t index = key & 0xffff;
  int x = index & 1;
  int y = group ? (index >> 6) & 1 : (index >> 8) & 1;
  return (y << 1) | x;
}

// Allocation follows the memory format rules: a record takes a new chunk
// unless it is the second of a pair, and an entry takes one when its list
// is new or its tail chunk holds fifteen entries.
struct ListModel {
  std::map<uint32_t, std::vector<uint32_t>> lists;
  uint64_t                                  chunks = 0;
  bool                                      pair   = false;
  uint32_t                                  seq    = 0;

  void reset() {
    lists.clear();
    chunks = 0;
    pair   = false;
  }
  uint64_t need(const Beat& beat) const {
    return uint64_t(beat.rec_valid && !pair) + uint64_t(beat.entries);
  }
  void accept(const Beat& beat) {
    if (beat.rec_valid) {
      if (!pair) chunks++;
      pair = !pair;
      seq  = beat.seq;
    }
    for (int l = 0; l < beat.entries; l++) {
      auto& list = lists[beat.key[l]];
      if (list.size() % 15 == 0) chunks++;
      list.push_back(seq);
    }
  }
};

// ============================================================================
// Bench
// ============================================================================

class Bench {
 public:
  explicit Bench(const Options& opt) : opt_(opt), rng_(opt.seed) {
    top_ = new Vtb_list_manager_top;
  }
  ~Bench() {
    top_->final();
    delete top_;
  }

  int run();

 private:
  bool chance(int pct) { return int(rng_() % 100) < pct; }
  void step();
  void reset();
  bool wait_for(const char* what, const std::function<bool()>& cond, int limit = 200000);
  void drive_beat(const Beat* beat);
  void flush_and_check();
  void pass_reset();
  void check_lists();
  std::vector<Beat> make_frame(int frame);

  const Options&       opt_;
  std::mt19937_64      rng_;
  Vtb_list_manager_top* top_;
  uint64_t             now_ = 0;

  Memory               mem_;
  std::deque<PendingWrite> aw_q_;
  std::vector<PendingWrite> writes_;
  std::deque<Response> b_q_;
  std::deque<Response> r_q_;
  std::map<uint64_t, int> busy_bytes_;
  int                  outstanding_ = 0;

  uint64_t heap_base_ = 0, heap_size_ = 0, tile_base_ = 0, group_base_ = 0;
  ListModel            model_;
  std::map<uint32_t, std::vector<uint32_t>> records_;
  bool                 flush_done_seen_ = false;
  bool                 beat_taken_ = false;
  bool                 reset_done_seen_ = false;
  int                  exhaustions_ = 0;
  uint64_t             writes_seen_ = 0, partial_beats_ = 0, rewrites_ = 0;
  uint64_t             shared_reads_ = 0;
  uint64_t             failed_writes_ = 0, stale_reads_ = 0, stale_touches_ = 0;
  bool                 axi_err_seen_ = false;
  std::set<uint64_t>   dropped_headers_;
  std::set<uint64_t>   heap_beats_;
  uint64_t             first_accept_ = 0, last_accept_ = 0, accepted_beats_ = 0;
  size_t               rate_start_ = 0;
};

static void set_bits(uint32_t* words, int lo, int width, uint64_t value) {
  for (int b = 0; b < width; b++) {
    int bit = lo + b;
    if ((value >> b) & 1) words[bit / 32] |= 1u << (bit % 32);
    else words[bit / 32] &= ~(1u << (bit % 32));
  }
}

void Bench::drive_beat(const Beat* beat) {
  top_->i_bin_valid = beat != nullptr;
  if (!beat) return;
  top_->i_rec_valid = beat->rec_valid;
  for (int w = 0; w < 8; w++) top_->i_rec[w] = beat->rec[w];
  top_->i_ent_valid = (beat->entries >= 1 ? 1 : 0) | (beat->entries >= 2 ? 2 : 0);
  top_->i_ent_group = ((beat->key[0] >> 16) & 1) | (beat->entries >= 2 ? ((beat->key[1] >> 16) & 1) << 1 : 0);
  top_->i_ent_index = (beat->key[0] & 0xffff) | ((beat->entries >= 2 ? beat->key[1] & 0xffff : 0) << 16);
  top_->i_tri_last  = beat->tri_last;
}

// One clock: drive the memory side, sample handshakes, advance the model
void Bench::step() {
  // Responses due this clock, in order
  top_->i_b_valid = 0;
  top_->i_r_valid = 0;
  bool b_now = !b_q_.empty() && b_q_.front().time <= now_;
  bool r_now = !r_q_.empty() && r_q_.front().time <= now_;
  if (!top_->i_rst_n) b_now = r_now = false;
  top_->i_b_valid = b_now;
  top_->i_b_resp  = b_now && b_q_.front().error ? 2 : 0;
  top_->i_r_valid = r_now;
  top_->i_r_resp  = 0;
  top_->i_r_last  = 1;
  if (r_now) {
    for (int w = 0; w < DW_WORDS; w++) top_->i_r_data[w] = r_q_.front().data[w];
  }
  top_->i_aw_ready = opt_.rate || chance(opt_.ready_pct);
  top_->i_w_ready  = opt_.rate || chance(opt_.ready_pct);
  top_->i_ar_ready = opt_.rate || chance(opt_.ready_pct);

  top_->i_clk = 0;
  top_->eval();

  // Outputs are defined from the first clock edge in reset on
  if (!top_->i_rst_n) {
    top_->i_clk = 1;
    top_->eval();
    now_++;
    return;
  }

  // Write address
  if (top_->o_aw_valid && top_->i_aw_ready) {
    uint64_t addr = top_->o_aw_addr;
    int      len  = top_->o_aw_len;
    CHECK(addr % DW_BYTES == 0, "AW address 0x%llx not aligned", (unsigned long long)addr);
    bool in_heap  = addr >= heap_base_ && addr + uint64_t(len + 1) * DW_BYTES <= heap_base_ + heap_size_;
    bool in_tile  = addr >= tile_base_ && addr + DW_BYTES <= tile_base_ + 8 * 65536;
    bool in_group = addr >= group_base_ && addr + DW_BYTES <= group_base_ + 8 * 4096;
    CHECK(in_heap || ((in_tile || in_group) && len == 0),
          "AW address 0x%llx len %d outside heap and header tables", (unsigned long long)addr, len);
    CHECK(len == 0 || (len == 32 / DW_BYTES - 1 && in_heap), "AW len %d unexpected", len);
    if (in_heap && len == 0) {
      if (heap_beats_.count(addr)) rewrites_++;
      heap_beats_.insert(addr);
    }
    aw_q_.push_back(PendingWrite{addr, len + 1, {}});
    outstanding_++;
  }

  // Write data, never ahead of its address
  if (top_->o_w_valid) {
    CHECK(!aw_q_.empty(), "W valid with no accepted address");
  }
  if (top_->o_w_valid && top_->i_w_ready && !aw_q_.empty()) {
    PendingWrite& pw   = aw_q_.front();
    int           beat = int(pw.data.size() / DW_BYTES);
    uint64_t      base = pw.addr + uint64_t(beat) * DW_BYTES;
    uint32_t      strb_words[2] = {0, 0};
    for (int i = 0; i < (DW_BYTES + 31) / 32; i++) strb_words[i] = 0;
    uint64_t strb = 0;
    if (DW_BYTES == 32) strb = top_->o_w_strb;
    else strb = top_->o_w_strb;
    CHECK(strb != 0, "W beat with no strobe at 0x%llx", (unsigned long long)base);
    int words_on = 0;
    for (int w = 0; w < DW_WORDS; w++) {
      uint32_t nib = (strb >> (4 * w)) & 0xf;
      CHECK(nib == 0 || nib == 0xf, "partial word strobe at 0x%llx", (unsigned long long)base);
      if (nib) words_on++;
    }
    if (words_on != 0 && words_on != DW_WORDS) partial_beats_++;
    for (int b = 0; b < DW_BYTES; b++) {
      uint64_t a = base + b;
      if ((strb >> b) & 1) {
        uint8_t v = uint8_t(top_->o_w_data[b / 4] >> (8 * (b % 4)));
        CHECK(busy_bytes_.count(a) == 0, "byte 0x%llx written twice while outstanding",
              (unsigned long long)a);
        busy_bytes_[a] = 1;
        pw.data.push_back({a, v});
      } else {
        pw.data.push_back({~0ull, 0});
      }
    }
    CHECK(bool(top_->o_w_last) == (pw.beats_left == 1), "WLAST wrong at 0x%llx",
          (unsigned long long)base);
    if (--pw.beats_left == 0) {
      writes_.push_back(pw);
      Response rsp{};
      rsp.time  = now_ + 1 + rng_() % opt_.max_lat;
      if (!b_q_.empty() && rsp.time < b_q_.back().time) rsp.time = b_q_.back().time;
      rsp.write = int(writes_.size() - 1);
      rsp.error = chance(opt_.write_errors);
      b_q_.push_back(rsp);
      aw_q_.pop_front();
    }
  }

  // Read address: data is taken now
  if (top_->o_ar_valid && top_->i_ar_ready) {
    uint64_t addr = top_->o_ar_addr;
    CHECK(top_->o_ar_len == 0, "AR len %d", int(top_->o_ar_len));
    CHECK(addr % DW_BYTES == 0, "AR address not aligned");
    bool in_tile  = addr >= tile_base_ && addr + DW_BYTES <= tile_base_ + 8 * 65536;
    bool in_group = addr >= group_base_ && addr + DW_BYTES <= group_base_ + 8 * 4096;
    CHECK(in_tile || in_group, "AR address 0x%llx outside header tables", (unsigned long long)addr);
    // A write to some word of this beat is outstanding when its address was
    // accepted and its response has not returned
    bool shared = false;
    for (auto& pw : aw_q_) {
      if (addr < pw.addr + uint64_t(pw.data.size() / DW_BYTES + pw.beats_left) * DW_BYTES &&
          pw.addr < addr + DW_BYTES) {
        shared = true;
      }
    }
    for (int b = 0; b < DW_BYTES; b++) {
      if (busy_bytes_.count(addr + b)) shared = true;
    }
    if (shared) shared_reads_++;
    Response rsp{};
    rsp.time  = now_ + 1 + rng_() % opt_.max_lat;
    if (!r_q_.empty() && rsp.time < r_q_.back().time) rsp.time = r_q_.back().time;
    rsp.write = -1;
    for (int w = 0; w < DW_WORDS; w++) rsp.data[w] = mem_.read32(addr + 4 * w);
    r_q_.push_back(rsp);

    // A beat holding a header whose write was dropped, which reads back
    // inconsistent. The bench cannot tell which header of the beat the
    // read is for, so this counts beats, not refills.
    for (uint64_t hdr = addr; hdr < addr + DW_BYTES; hdr += 8) {
      if (!dropped_headers_.count(hdr)) continue;
      uint32_t head = mem_.read32(hdr);
      uint32_t w1   = mem_.read32(hdr + 4);
      if (w1 >> 28 == 0 || head > (w1 & 0x0fffffff) || (w1 & 0x0fffffff) >= heap_size_ / 64) {
        stale_reads_++;
        break;
      }
    }
  }

  bool taken_now = top_->i_bin_valid && top_->o_bin_ready;
  if (taken_now) {
    CHECK(!beat_taken_, "beat taken twice");
    beat_taken_ = true;
  }
  if (top_->o_axi_err) axi_err_seen_ = true;
  if (top_->o_flush_done) flush_done_seen_ = true;
  if (top_->o_pass_reset_done) reset_done_seen_ = true;

  top_->i_clk = 1;
  top_->eval();
  now_++;
  if (taken_now) top_->i_bin_valid = 0;

  // Responses delivered at this edge
  if (b_now) {
    PendingWrite& pw = writes_[b_q_.front().write];
    bool error = b_q_.front().error;
    if (error) failed_writes_++;
    for (auto& kv : pw.data) {
      if (kv.first == ~0ull) continue;
      bool header = (kv.first >= tile_base_ && kv.first < tile_base_ + 8 * 65536) ||
                    (kv.first >= group_base_ && kv.first < group_base_ + 8 * 4096);
      if (header && error) dropped_headers_.insert(kv.first & ~7ull);
      if (header && !error) dropped_headers_.erase(kv.first & ~7ull);
      if (!error) mem_.write8(kv.first, kv.second);
      busy_bytes_.erase(kv.first);
    }
    pw.data.clear();
    b_q_.pop_front();
    outstanding_--;
    writes_seen_++;
  }
  if (r_now) r_q_.pop_front();
}

bool Bench::wait_for(const char* what, const std::function<bool()>& cond, int limit) {
  for (int i = 0; i < limit; i++) {
    if (cond()) return true;
    step();
  }
  CHECK(false, "timeout waiting for %s", what);
  return false;
}

void Bench::reset() {
  top_->i_rst_n = 0;
  top_->i_bin_valid = 0;
  top_->i_pass_reset = 0;
  top_->i_flush_req = 0;
  top_->i_frame_start = 0;
  top_->i_map_rd = 0;
  for (int i = 0; i < 5; i++) step();
  top_->i_rst_n = 1;
  step();
}

void Bench::pass_reset() {
  reset_done_seen_ = false;
  top_->i_pass_reset = 1;
  step();
  top_->i_pass_reset = 0;
  wait_for("pass reset done", [&] { return reset_done_seen_; });
  CHECK(!top_->o_exhausted, "exhausted still set after pass reset");
  model_.reset();
  heap_beats_.clear();
  dropped_headers_.clear();
}

// ============================================================================
// List decode
// ============================================================================

void Bench::check_lists() {
  // Listed bitmaps against the model's lists
  std::set<uint32_t> listed;
  for (auto& kv : model_.lists) listed.insert(kv.first);
  for (int group = 0; group < 2; group++) {
    int words = group ? 64 : 1024;
    for (int w = 0; w < words; w++) {
      top_->i_map_rd    = 1;
      top_->i_map_group = group;
      top_->i_map_addr  = w;
      step();
      top_->i_map_rd = 0;
      top_->i_clk    = 0;
      top_->eval();
      uint64_t got = top_->o_map_data;
      uint64_t exp = 0;
      for (int b = 0; b < 64; b++) {
        uint32_t key = (uint32_t(group) << 16) | uint32_t(64 * w + b);
        if (listed.count(key)) exp |= 1ull << b;
      }
      CHECK(got == exp, "%s bitmap word %d: got %016llx expected %016llx", group ? "group" : "tile", w,
            (unsigned long long)got, (unsigned long long)exp);
    }
  }
  top_->i_map_rd = 0;

  // Every list from its header through the chunk chain
  uint64_t heap_chunks = heap_size_ / 64;
  for (auto& kv : model_.lists) {
    uint32_t key   = kv.first;
    bool     group = key >> 16;
    uint64_t hdr   = (group ? group_base_ : tile_base_) + 8 * uint64_t(key & 0xffff);
    uint32_t head  = mem_.read32(hdr);
    uint32_t w1    = mem_.read32(hdr + 4);
    uint32_t tail  = w1 & 0x0fffffff;
    uint32_t count = w1 >> 28;
    std::vector<uint32_t> seqs;
    CHECK(count >= 1 && count <= 15, "key %05x header count %u", key, count);
    CHECK(head < heap_chunks && tail < heap_chunks, "key %05x head %u tail %u outside heap", key, head, tail);
    if (g_errors) {
      if (count < 1 || count > 15 || head >= heap_chunks || tail >= heap_chunks) continue;
    }
    uint32_t chunk = head;
    uint32_t last_value = 0;
    bool     first = true;
    for (uint64_t guard = 0; guard <= heap_chunks; guard++) {
      uint64_t base = heap_base_ + 64 * uint64_t(chunk);
      uint32_t n    = chunk == tail ? count : 15;
      for (uint32_t e = 0; e < n; e++) {
        uint32_t value = mem_.read32(base + 4 * e);
        CHECK(first || value > last_value, "key %05x entries not rising (%u after %u)", key, value,
              last_value);
        CHECK(uint64_t(value) * 32 + 32 <= heap_size_, "key %05x entry %u outside heap", key, value);
        first      = false;
        last_value = value;
        uint64_t rec = heap_base_ + 32 * uint64_t(value);
        uint32_t seq = mem_.read32(rec + 28);
        seqs.push_back(seq);
        auto it = records_.find(seq);
        if (it != records_.end()) {
          for (int w = 0; w < 7; w++) {
            CHECK(mem_.read32(rec + 4 * w) == it->second[w], "record of triangle %u word %d", seq, w);
          }
        } else {
          CHECK(false, "key %05x entry %u points at no known record (seq %u)", key, value, seq);
        }
      }
      if (chunk == tail) break;
      uint32_t link = mem_.read32(base + 60);
      CHECK(link > chunk && link <= tail, "key %05x link %u from chunk %u (tail %u)", key, link, chunk, tail);
      if (!(link > chunk && link <= tail)) break;
      chunk = link;
    }
    if (seqs != kv.second) {
      CHECK(false, "key %05x list differs: %zu entries, expected %zu", key, seqs.size(), kv.second.size());
      if (opt_.verbose) {
        std::printf("  got:");
        for (auto s : seqs) std::printf(" %u", s);
        std::printf("\n  exp:");
        for (auto s : kv.second) std::printf(" %u", s);
        std::printf("\n");
      }
    }
  }
}

void Bench::flush_and_check() {
  flush_done_seen_ = false;
  top_->i_flush_req = 1;
  step();
  top_->i_flush_req = 0;
  wait_for("flush done", [&] { return flush_done_seen_; });
  CHECK(outstanding_ == 0 && b_q_.empty(), "flush done with %d writes outstanding", outstanding_);
  // Dropped writes leave lists that cannot be decoded, so only the write
  // addresses and the handshakes are checked
  if (!opt_.write_errors) check_lists();
}

// ============================================================================
// Stimulus
// ============================================================================

std::vector<Beat> Bench::make_frame(int frame) {
  std::vector<uint32_t> tiles, groups;
  uint32_t first_tile = opt_.tile_span ? uint32_t(rng_() % (65536 - opt_.tile_span)) : 0;
  for (int i = 0; i < opt_.tiles; i++) {
    tiles.push_back(opt_.tile_span ? first_tile + uint32_t(rng_() % opt_.tile_span) : uint32_t(rng_() % 65536));
  }
  for (int i = 0; i < opt_.groups; i++) groups.push_back((1u << 16) | uint32_t(rng_() % 4096));
  // Some frames reuse a few keys heavily, so lists grow long
  int hot = frame % 2 ? 4 : int(tiles.size());

  std::vector<Beat> beats;
  if (opt_.rate) {
    // Every triangle covers one 8x8 block of tiles in row-major order, two
    // horizontal neighbours per beat, so after the first triangle every
    // entry hits the cache and records are one beat in 32. Warm-up
    // triangles first give the lists different fill levels, so their
    // write-combining beats do not all fill in the same triangle.
    int seq = 0;
    for (int t = 0; t < 8; t++, seq++) {
      uint32_t rec[8];
      for (int w = 0; w < 7; w++) rec[w] = uint32_t(rng_());
      rec[7] = uint32_t(seq);
      records_[uint32_t(seq)].assign(rec, rec + 8);
      std::vector<uint32_t> keys;
      for (int i = 0; i < 64; i++) {
        if (chance(50)) keys.push_back(uint32_t(256 * (40 + i / 8) + 40 + i % 8));
      }
      for (size_t i = 0; i < keys.size(); i++) {
        Beat beat;
        beat.rec_valid = i == 0;
        beat.seq       = uint32_t(seq);
        std::memcpy(beat.rec, rec, sizeof(rec));
        beat.key[0]   = keys[i];
        beat.entries  = 1;
        beat.tri_last = i + 1 == keys.size();
        beats.push_back(beat);
      }
    }
    rate_start_ = beats.size();
    for (int t = 0; t < opt_.triangles; t++, seq++) {
      uint32_t rec[8];
      for (int w = 0; w < 7; w++) rec[w] = uint32_t(rng_());
      rec[7] = uint32_t(seq);
      records_[uint32_t(seq)].assign(rec, rec + 8);
      for (int i = 0; i < 32; i++) {
        Beat beat;
        beat.rec_valid = i == 0;
        beat.seq       = uint32_t(seq);
        std::memcpy(beat.rec, rec, sizeof(rec));
        int ty = 40 + i / 4, tx = 40 + 2 * (i % 4);
        beat.key[0]   = uint32_t(256 * ty + tx);
        beat.key[1]   = uint32_t(256 * ty + tx + 1);
        beat.entries  = 2;
        beat.tri_last = i == 31;
        beats.push_back(beat);
      }
    }
    return beats;
  }
  for (int t = 0; t < opt_.triangles; t++) {
    uint32_t seq = uint32_t(t);
    uint32_t rec[8];
    for (int w = 0; w < 7; w++) rec[w] = uint32_t(rng_());
    rec[7] = seq;
    records_[seq].assign(rec, rec + 8);

    std::set<uint32_t> keys;
    int n = 1 + int(rng_() % (chance(80) ? 3 : 8));
    bool group = chance(15);
    for (int i = 0; i < n; i++) {
      keys.insert(group ? groups[rng_() % groups.size()] : tiles[rng_() % std::min<size_t>(hot, tiles.size())]);
    }
    std::vector<uint32_t> order(keys.begin(), keys.end());
    size_t i = 0;
    bool first = true;
    while (i < order.size()) {
      Beat beat;
      beat.rec_valid = first;
      beat.seq       = seq;
      std::memcpy(beat.rec, rec, sizeof(rec));
      beat.key[0]  = order[i];
      beat.entries = 1;
      if (i + 1 < order.size() && key_bank(order[i]) != key_bank(order[i + 1]) && chance(85)) {
        beat.key[1]  = order[i + 1];
        beat.entries = 2;
      }
      i += beat.entries;
      beat.tri_last = i == order.size();
      first = false;
      beats.push_back(beat);
    }
  }
  return beats;
}

int Bench::run() {
  reset();
  for (int frame = 0; frame < opt_.frames; frame++) {
    records_.clear();
    heap_base_  = (uint64_t(rng_() % 4096) << 20) | (uint64_t(rng_() % 1024) << 6);
    tile_base_  = (uint64_t(4096 + rng_() % 1024) << 20);
    group_base_ = (uint64_t(8192 + rng_() % 1024) << 20) | (uint64_t(rng_() % 1024) << 6);
    uint64_t chunks = opt_.max_chunks ? uint64_t(opt_.max_chunks)
                                      : (chance(50) ? 3 + rng_() % 40 : 3 + rng_() % 4000);
    heap_size_ = 64 * chunks;
    top_->i_heap_base      = heap_base_;
    top_->i_heap_size      = uint32_t(heap_size_);
    top_->i_tile_hdr_base  = tile_base_;
    top_->i_group_hdr_base = group_base_;

    top_->i_frame_start = 1;
    step();
    top_->i_frame_start = 0;
    pass_reset();

    std::vector<Beat> beats = make_frame(frame);
    int passes = 1;
    for (size_t b = 0; b < beats.size() && g_errors < 30;) {
      Beat& beat = beats[b];
      if (!opt_.rate && !chance(opt_.ready_pct)) {
        drive_beat(nullptr);
        step();
        continue;
      }
      drive_beat(&beat);
      bool fits = model_.chunks + model_.need(beat) <= chunks;
      // Hold the beat until it is taken or refused. A handshake can happen
      // in any clock, including the last one of a pass reset.
      beat_taken_ = false;
      for (int wait = 0;; wait++) {
        step();
        if (!beat_taken_ && top_->o_exhausted) {
          // After a dropped header write the list is started again or
          // continues from an older header, so the model's chunk count no
          // longer holds. The write address check still bounds the heap.
          CHECK(!fits || opt_.write_errors,
                "beat of triangle %u refused although it fits (%llu + %llu <= %llu)", beat.seq,
                (unsigned long long)model_.chunks, (unsigned long long)model_.need(beat),
                (unsigned long long)chunks);
          if (opt_.verbose) std::printf("  refused tri %u at %llu\n", beat.seq, (unsigned long long)now_);
          // Partial pass, then the refused beat again with its record
          for (int i = 0; i < 20; i++) step();
          CHECK(!beat_taken_, "refused beat taken while exhausted");
          flush_and_check();
          pass_reset();
          exhaustions_++;
          passes++;
          fits = model_.need(beat) <= chunks;
          CHECK(fits, "heap too small for one beat");
          if (!beat_taken_) {
            beat.rec_valid = true;
            drive_beat(&beat);
            fits = model_.need(beat) <= chunks;
          }
        }
        if (beat_taken_) {
          CHECK(fits || opt_.write_errors,
                "beat of triangle %u accepted past the heap end (%llu + %llu > %llu)", beat.seq,
                (unsigned long long)model_.chunks, (unsigned long long)model_.need(beat),
                (unsigned long long)chunks);
          model_.accept(beat);
          for (int l = 0; l < beat.entries; l++) {
            uint64_t hdr = (beat.key[l] >> 16 ? group_base_ : tile_base_) + 8 * uint64_t(beat.key[l] & 0xffff);
            if (dropped_headers_.count(hdr)) stale_touches_++;
          }
          if (b == rate_start_) first_accept_ = now_;
          if (b >= rate_start_) accepted_beats_++;
          last_accept_ = now_;
          if (opt_.verbose) {
            std::printf("  accept tri %u rec %d keys", beat.seq, int(beat.rec_valid));
            for (int l = 0; l < beat.entries; l++) std::printf(" %05x", beat.key[l]);
            std::printf(" at %llu\n", (unsigned long long)now_);
          }
          b++;
          break;
        }
        if (wait > 100000) {
          CHECK(false, "beat of triangle %u neither taken nor refused", beat.seq);
          break;
        }
      }
      drive_beat(nullptr);
    }
    drive_beat(nullptr);
    flush_and_check();
    if (opt_.verbose) {
      std::printf("frame %d: %zu beats, heap %llu chunks, %d passes\n", frame, beats.size(),
                  (unsigned long long)chunks, passes);
    }
  }
  CHECK(rewrites_ >= uint64_t(opt_.min_rewrites), "only %llu heap beats written again after a refill",
        (unsigned long long)rewrites_);
  CHECK(shared_reads_ >= uint64_t(opt_.min_shared_reads),
        "only %llu header reads of a beat with a write outstanding", (unsigned long long)shared_reads_);
  CHECK(stale_reads_ >= uint64_t(opt_.min_stale_reads), "only %llu header beats read back with a stale header",
        (unsigned long long)stale_reads_);
  CHECK(stale_touches_ >= uint64_t(opt_.min_stale_touches),
        "only %llu entries for tiles whose header write was dropped", (unsigned long long)stale_touches_);
  CHECK(axi_err_seen_ == (failed_writes_ != 0), "error flag %d after %llu failed writes", int(axi_err_seen_),
        (unsigned long long)failed_writes_);
  if (opt_.rate) {
    double clocks = double(last_accept_ - first_accept_ + 1);
    double rate = 2.0 * double(accepted_beats_) / clocks;
    std::printf("rate: %llu beats of two entries in %.0f clocks, %.3f entries per clock\n",
                (unsigned long long)accepted_beats_, clocks, rate);
    CHECK(rate >= opt_.min_rate, "rate %.3f below %.3f entries per clock", rate, opt_.min_rate);
  }
  std::printf("seed %llu: %d frames, %d exhaustions, %llu writes (%llu partial beats, %llu beats rewritten), "
              "%llu header reads beside an outstanding write, %llu failed writes, %llu stale header beats read, "
              "%llu entries after a dropped header, "
              "%llu clocks, %d errors\n",
              (unsigned long long)opt_.seed, opt_.frames, exhaustions_, (unsigned long long)writes_seen_,
              (unsigned long long)partial_beats_, (unsigned long long)rewrites_,
              (unsigned long long)shared_reads_, (unsigned long long)failed_writes_,
              (unsigned long long)stale_reads_, (unsigned long long)stale_touches_, (unsigned long long)now_,
              g_errors);
  return g_errors ? 1 : 0;
}

// ============================================================================
// Main
// ============================================================================

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Options opt;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    auto value = [&](const char* name) -> const char* {
      size_t n = std::strlen(name);
      return arg.compare(0, n, name) == 0 ? arg.c_str() + n : nullptr;
    };
    if (const char* v = value("--seed=")) opt.seed = std::strtoull(v, nullptr, 0);
    else if (const char* v = value("--frames=")) opt.frames = std::atoi(v);
    else if (const char* v = value("--triangles=")) opt.triangles = std::atoi(v);
    else if (const char* v = value("--tiles=")) opt.tiles = std::atoi(v);
    else if (const char* v = value("--groups=")) opt.groups = std::atoi(v);
    else if (const char* v = value("--chunks=")) opt.max_chunks = std::atoi(v);
    else if (const char* v = value("--ready=")) opt.ready_pct = std::atoi(v);
    else if (const char* v = value("--latency=")) opt.max_lat = std::atoi(v);
    else if (const char* v = value("--min-rewrites=")) opt.min_rewrites = std::atoi(v);
    else if (const char* v = value("--tile-span=")) opt.tile_span = std::atoi(v);
    else if (const char* v = value("--min-shared-reads=")) opt.min_shared_reads = std::atoi(v);
    else if (arg == "--rate") opt.rate = true;
    else if (const char* v = value("--min-rate=")) opt.min_rate = std::atof(v);
    else if (const char* v = value("--write-errors=")) opt.write_errors = std::atoi(v);
    else if (const char* v = value("--min-stale-reads=")) opt.min_stale_reads = std::atoi(v);
    else if (const char* v = value("--min-stale-touches=")) opt.min_stale_touches = std::atoi(v);
    else if (arg == "--verbose") opt.verbose = true;
    else if (arg[0] != '+') {
      std::printf("unknown option %s\n", arg.c_str());
      return 2;
    }
  }
  Bench bench(opt);
  return bench.run();
}
