// ============================================================================
// tb_quad_order.cpp  Quad ordering unit testbench
// ============================================================================

#include <verilated.h>

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vhy_quad_order.h"

// ----------------------------------------------------------------------------
// Build parameters
// ----------------------------------------------------------------------------

#ifdef HY_TB_SMALL
static const int LANES = 1;
static const int BUILD_TAGS = 128;
static const int TILE_BUFS = 8;
static const int TILE_RAMS = 4;
static const int TILE_PX = 16;
#else
static const int LANES = 2;
static const int BUILD_TAGS = 256;
static const int TILE_BUFS = 4;
static const int TILE_RAMS = 2;
static const int TILE_PX = 32;
#endif

// A reduced tag count (the unit's TAG_COUNT) narrows the retirement port
// only, because the quad types keep the build's tag width
#ifdef HY_TB_TAGS
static const int TAGS = HY_TB_TAGS;
#else
static const int TAGS = BUILD_TAGS;
#endif

static int clog2(int v) {
  int n = 0;
  while ((1 << n) < v) n++;
  return n;
}

static const int QUAD_W = clog2(TILE_PX / 2);
static const int TAG_W = clog2(TAGS);
static const int FIELD_TAG_W = clog2(BUILD_TAGS);
static const int BUF_W = TILE_BUFS > 1 ? clog2(TILE_BUFS) : 1;
static const int BLOCK_W = clog2(TILE_PX / 8);
static const int BLOCKS = (TILE_PX / 8) * (TILE_PX / 8);
static const int STATE_W = 173;

// ----------------------------------------------------------------------------
// Bit fields of packed ports
// ----------------------------------------------------------------------------

template <typename T>
static void put(T& word, int lsb, int width, uint64_t value) {
  uint32_t* w = reinterpret_cast<uint32_t*>(&word);
  for (int i = 0; i < width; i++) {
    int b = lsb + i;
    uint32_t bit = (value >> i) & 1u;
    w[b / 32] = (w[b / 32] & ~(1u << (b % 32))) | (bit << (b % 32));
  }
}

template <typename T>
static uint64_t get(const T& word, int lsb, int width) {
  const uint32_t* w = reinterpret_cast<const uint32_t*>(&word);
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    int b = lsb + i;
    value |= uint64_t((w[b / 32] >> (b % 32)) & 1u) << i;
  }
  return value;
}

// Field offsets, computed from the declaration order (first field is MSB)
struct Layout {
  std::map<std::string, int> lsb;
  std::map<std::string, int> width;
  int total = 0;
  Layout(std::initializer_list<std::pair<const char*, int>> fields) {
    std::vector<std::pair<const char*, int>> list(fields);
    for (auto it = list.rbegin(); it != list.rend(); ++it) {
      lsb[it->first] = total;
      width[it->first] = it->second;
      total += it->second;
    }
  }
};

static const Layout INFO({{"ty", 8}, {"tx", 8}, {"buf", BUF_W}, {"seq", 8}, {"op", 3}});
static const Layout QUAD({{"kind_end", 1}, {"tile_first", 1}, {"tile_last", 1},
                          {"info", INFO.total}, {"qx", QUAD_W}, {"qy", QUAD_W}, {"cov", 16},
                          {"z", 384}, {"state", 6}, {"back", 1}, {"rec_off", 32},
                          {"blk_first", 1}, {"blk_last", 1}});
static const Layout TQUAD({{"q", QUAD.total}, {"tag", FIELD_TAG_W}, {"late", 1}});
static const Layout READY({{"tag", FIELD_TAG_W}, {"late", 1}, {"buf", BUF_W}, {"qx", QUAD_W},
                           {"qy", QUAD_W}, {"state", 6}, {"back", 1}, {"cov", 16},
                           {"z", 384}, {"shader_z", 96}, {"discard", 4}, {"color", 256}});
static const Layout REQ({{"rec_off", 32}, {"cov", 16}, {"y", 13}, {"x", 13},
                         {"state_id", 8}, {"tag", 8}});
static const Layout RSP({{"discard", 4}, {"depth", 96}, {"color", 256}, {"tag", 8}});

// ----------------------------------------------------------------------------
// Stimulus and reference
// ----------------------------------------------------------------------------

struct Quad {
  int id = -1;
  bool end = false;
  bool first = false;
  bool last = false;  // lane 0 of the beat that ends its tile
  int tile = 0;
  int buf = 0;
  bool reload = false;
  int hold_op = 0;  // op bits below reload: spill 2, store 1
  int qx = 0, qy = 0;
  uint32_t cov = 0;
  int state = 0;
  uint32_t rec_off = 0;
  uint64_t z0 = 0;
  // Filled in as it moves
  int tag = -1;
  bool late = false;
  uint32_t early_cov = 0;
  unsigned tested_px = 0;
  unsigned killed_px = 0;
  unsigned done_px = 0;
  bool registered = false;
  bool returned = false;
  bool picked = false;
  bool retired = false;
  bool target = false;
  uint64_t color_seed = 0;
  unsigned discard = 0;
};

static std::vector<Quad> quads;
static std::mt19937_64 rng;

static int rand_int(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); }
static bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng) < p; }

static unsigned pixels_of(uint32_t cov) {
  unsigned m = 0;
  for (int p = 0; p < 4; p++)
    if ((cov >> (4 * p)) & 0xF) m |= 1u << p;
  return m;
}

// Per-pixel reference: quads covering each (tile, pixel) in submission order
struct PixelState {
  std::vector<int> order;  // quad ids
  size_t done = 0;         // first not yet blended or killed
};
static std::map<std::tuple<int, int, int>, PixelState> pixels;

static PixelState& pixel(int tile, int qx, int qy, int p) {
  return pixels[std::make_tuple(tile, qx * 2 + (p & 1), qy * 2 + (p >> 1))];
}

static int errors = 0;
static uint64_t cycle = 0;

#define CHECK(cond, ...)                                  \
  do {                                                    \
    if (!(cond)) {                                        \
      if (errors < 20) {                                  \
        std::printf("ERROR cycle %llu: ", (unsigned long long)cycle); \
        std::printf(__VA_ARGS__);                         \
        std::printf("\n");                                \
      }                                                   \
      errors++;                                           \
    }                                                     \
  } while (0)

// Depth test of quad q at pixel p: every older quad there was tested
static void depth_test(Quad& q, int p) {
  PixelState& ps = pixel(q.tile, q.qx, q.qy, p);
  for (int id : ps.order) {
    if (id == q.id) break;
    CHECK((quads[id].tested_px >> p) & 1, "quad %d tested at pixel %d before older quad %d",
          q.id, p, id);
  }
  CHECK(!((q.tested_px >> p) & 1), "quad %d tested twice at pixel %d", q.id, p);
  q.tested_px |= 1u << p;
}

// Blend (or its skip) of quad q at pixel p: the oldest one left there
static void blend(Quad& q, int p) {
  PixelState& ps = pixel(q.tile, q.qx, q.qy, p);
  while (ps.done < ps.order.size() && ((quads[ps.order[ps.done]].killed_px >> p) & 1)) ps.done++;
  bool ok = ps.done < ps.order.size() && ps.order[ps.done] == q.id;
  CHECK(ok, "quad %d blended at pixel %d out of submission order (expected %d)", q.id, p,
        ps.done < ps.order.size() ? ps.order[ps.done] : -1);
  if (ok) ps.done++;
  q.done_px |= 1u << p;
}

// ----------------------------------------------------------------------------
// Stimulus
// ----------------------------------------------------------------------------

struct Beat {
  std::vector<int> lane;  // quad ids, lane 0 first
};

static std::vector<Beat> beats;

// Environment: fast and slow are random, rate runs without back pressure or
// early kills and measures requests per clock
struct Profile {
  double ready = 0.9;        // port ready probability
  double pair = 0.6;         // two quads per beat
  double kill = 0.3;         // early kill per pixel
  double reload = 0.25;      // tile reloads
  double hold = 0.2;         // tile spills or stores its depth and stencil
  double respond = 0.8;      // a due response is sent
  double retire = 0.7;       // a due retirement is sent
  int span = 8;              // quad window side
  int depth_max = 4;         // depth pipeline latency
  int shader_min = 2, shader_max = 30;
  int blend_max = 8;
  int free_max = 6;
  bool race = false;         // hold retirements for a racing successor
  int race_hold = 40;
  bool fair = false;         // directed picker fairness windows
};

static Profile profile;

// Quads sit in a 4x4-quad window that spans blocks when the tile allows it,
// so that quads collide often. A pair is in two different quad banks.
static void make_stimulus(int tiles, int max_triangles) {
  int span = std::min(profile.span, TILE_PX / 2);
  int origin = (TILE_PX / 2 - span) / 2;
  for (int t = 0; t < tiles; t++) {
    bool reload = chance(profile.reload);
    int hold_op = chance(profile.hold) ? rand_int(1, 2) : 0;
    bool first = true;
    int triangles = rand_int(0, max_triangles);
    for (int tri = 0; tri < triangles; tri++) {
      int state = rand_int(0, 3);
      int count = rand_int(1, 6);
      for (int n = 0; n < count; n++) {
        Beat beat;
        int lanes = (LANES > 1 && chance(profile.pair)) ? 2 : 1;
        int qx0 = origin + rand_int(0, span - 1), qy0 = origin + rand_int(0, span - 1);
        for (int l = 0; l < lanes; l++) {
          Quad q;
          q.id = (int)quads.size();
          q.tile = t;
          q.buf = t % TILE_BUFS;
          q.reload = reload;
          q.hold_op = hold_op;
          q.first = first && l == 0;
          q.state = state;
          q.qx = qx0;
          q.qy = qy0;
          if (l == 1) {
            // Other quad bank: flip x parity, stay in the window
            q.qx = (qx0 & 1) ? qx0 - 1 : qx0 + 1;
            if (chance(0.5)) q.qy = (qy0 & 1) ? qy0 - 1 : qy0 + 1;
          }
          do {
            q.cov = 0;
            for (int p = 0; p < 4; p++)
              if (chance(0.6)) q.cov |= (uint32_t)rand_int(1, 15) << (4 * p);
          } while (q.cov == 0);
          q.rec_off = (uint32_t)rng();
          q.z0 = rng();
          first = false;
          for (int p = 0; p < 4; p++)
            if ((pixels_of(q.cov) >> p) & 1) pixel(q.tile, q.qx, q.qy, p).order.push_back(q.id);
          beat.lane.push_back(q.id);
          quads.push_back(q);
        }
        beats.push_back(beat);
      }
    }
    // The end rides on the tile's last beat or follows as a beat of its own
    if (!first && chance(0.5)) {
      quads[beats.back().lane[0]].last = true;
      continue;
    }
    Beat end;
    Quad q;
    q.id = (int)quads.size();
    q.end = true;
    q.tile = t;
    q.buf = t % TILE_BUFS;
    q.reload = reload;
    q.hold_op = hold_op;
    q.first = first;
    quads.push_back(q);
    end.lane.push_back(q.id);
    beats.push_back(end);
  }
}

// ----------------------------------------------------------------------------
// Picker fairness
// ----------------------------------------------------------------------------

static const int BANKS = 4;
static const int FAIR_POOL = 12;
static const int FAIR_BOUND = BANKS + 1;

static int bank_of(int qx, int qy) { return ((qy & 1) << 1) | (qx & 1); }

static int lane_of(int tag) { return LANES > 1 ? (tag & 1) : 0; }

// One tile per ordered pair of banks. Each lane gets a pool of quads in the
// busy bank followed by one target quad in the other bank. Every quad has its
// own position, so no quad waits on another.
static int make_fair_stimulus() {
  int side = TILE_PX / 4;
  int tile = 0;
  for (int busy = 0; busy < BANKS; busy++) {
    for (int other = 0; other < BANKS; other++) {
      if (other == busy) continue;
      int count = LANES * (FAIR_POOL + 1);
      for (int n = 0; n < count; n++) {
        bool target = n >= LANES * FAIR_POOL;
        int bank = target ? other : busy;
        int slot = target ? n - LANES * FAIR_POOL : n;
        Quad q;
        q.id = (int)quads.size();
        q.tile = tile;
        q.buf = tile % TILE_BUFS;
        q.first = n == 0;
        q.target = target;
        q.qx = 2 * (slot % side) + (bank & 1);
        q.qy = 2 * (slot / side) + (bank >> 1);
        q.cov = 0xFFFF;
        q.rec_off = (uint32_t)rng();
        q.z0 = rng();
        for (int p = 0; p < 4; p++) pixel(q.tile, q.qx, q.qy, p).order.push_back(q.id);
        Beat beat;
        beat.lane.push_back(q.id);
        beats.push_back(beat);
        quads.push_back(q);
      }
      Beat end;
      Quad q;
      q.id = (int)quads.size();
      q.end = true;
      q.tile = tile;
      q.buf = tile % TILE_BUFS;
      quads.push_back(q);
      end.lane.push_back(q.id);
      beats.push_back(end);
      tile++;
    }
  }
  return tile;
}

// ----------------------------------------------------------------------------
// Port packing
// ----------------------------------------------------------------------------

// Render states: 0 early, 1 writes depth, 2 may discard with depth writes,
// 3 may discard without depth writes (early)
static void drive_states(Vhy_quad_order* top) {
  for (int s = 0; s < 64; s++) {
    int base = s * STATE_W;
    put(top->i_state_table, base + 0, 1, 1);           // depth_test
    put(top->i_state_table, base + 4, 1, s != 3);      // depth_write
    put(top->i_state_table, base + 8, 1, s == 1);      // shader_writes_depth
    put(top->i_state_table, base + 9, 1, s == 2 || s == 3);  // shader_may_discard
  }
}

static bool state_late(int s) { return s == 1 || s == 2; }

template <typename T>
static void pack_quad(T& port, int base, const Quad& q) {
  int info = base + QUAD.lsb.at("info");
  put(port, base + QUAD.lsb.at("kind_end"), 1, q.end);
  put(port, base + QUAD.lsb.at("tile_first"), 1, q.first);
  put(port, base + QUAD.lsb.at("tile_last"), 1, q.end || q.last);
  put(port, info + INFO.lsb.at("tx"), 8, q.tile & 0xFF);
  put(port, info + INFO.lsb.at("ty"), 8, (q.tile >> 8) & 0xFF);
  put(port, info + INFO.lsb.at("buf"), BUF_W, q.buf);
  put(port, info + INFO.lsb.at("seq"), 8, q.tile & 0xFF);
  put(port, info + INFO.lsb.at("op"), 3, (q.reload ? 4 : 0) | q.hold_op);
  put(port, base + QUAD.lsb.at("qx"), QUAD_W, q.qx);
  put(port, base + QUAD.lsb.at("qy"), QUAD_W, q.qy);
  put(port, base + QUAD.lsb.at("cov"), 16, q.cov);
  for (int k = 0; k < 6; k++) put(port, base + QUAD.lsb.at("z") + 64 * k, 64, q.z0 + k);
  put(port, base + QUAD.lsb.at("state"), 6, q.state);
  put(port, base + QUAD.lsb.at("rec_off"), 32, q.rec_off);
}

// ----------------------------------------------------------------------------
// Harness
// ----------------------------------------------------------------------------

struct Pending {
  int id;
  uint64_t due;
};

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  int tiles = 40;
  int triangles = 12;
  std::string mode = "fast";
  double min_rate = 0.0;
  for (int i = 1; i < argc; i++) {
    if (!std::strncmp(argv[i], "--seed=", 7)) seed = std::strtoull(argv[i] + 7, nullptr, 0);
    if (!std::strncmp(argv[i], "--tiles=", 8)) tiles = std::atoi(argv[i] + 8);
    if (!std::strncmp(argv[i], "--triangles=", 12)) triangles = std::atoi(argv[i] + 12);
    if (!std::strcmp(argv[i], "--slow")) mode = "slow";
    if (!std::strcmp(argv[i], "--rate")) mode = "rate";
    if (!std::strcmp(argv[i], "--race")) mode = "race";
    if (!std::strcmp(argv[i], "--fair")) mode = "fair";
    if (!std::strncmp(argv[i], "--min-rate=", 11)) min_rate = std::atof(argv[i] + 11);
  }
  if (mode == "slow") {
    profile.ready = 0.5;
    profile.depth_max = 12;
    profile.shader_min = 20;
    profile.shader_max = 120;
    profile.blend_max = 20;
    profile.free_max = 30;
  } else if (mode == "race") {
    profile.race = true;
    profile.retire = 1.0;
    profile.span = 2;
  } else if (mode == "rate") {
    profile.ready = 1.0;
    profile.pair = 1.0;
    profile.kill = 0.0;
    profile.reload = 0.0;
    profile.hold = 0.0;
    profile.respond = 1.0;
    profile.retire = 1.0;
    profile.span = TILE_PX / 2;
    profile.shader_min = 40;
    profile.shader_max = 120;
  } else if (mode == "fair") {
    profile.fair = true;
    profile.hold = 0.0;
    profile.kill = 0.0;
    profile.respond = 1.0;
  }
  rng.seed(seed);
  if (profile.fair) {
    tiles = make_fair_stimulus();
  } else {
    make_stimulus(tiles, triangles);
  }

  Vhy_quad_order* top = new Vhy_quad_order;
  drive_states(top);

  // Environment state
  size_t next_beat = 0;
  std::deque<Beat> reserved;
  std::deque<std::pair<uint64_t, std::vector<int>>> depth_pipe;  // due, quad ids
  std::vector<std::vector<Pending>> shader(LANES);
  std::vector<Pending> blend_pipe;
  std::vector<int> tag_owner(TAGS, -1);
  std::deque<std::pair<int, uint64_t>> reloads;  // due
  std::deque<int> ended;                         // tiles whose end passed
  std::set<int> ended_tiles;
  std::vector<bool> reload_wait(TILE_BUFS, false);
  int tiles_freed = 0;
  int free_due_buf = -1;
  uint64_t free_due = 0;
  uint64_t last_progress = 0;
  uint64_t races = 0;
  uint64_t quads_retired = 0, quads_killed = 0, requests = 0, picks_paired = 0;
  std::vector<int> buf_tile(TILE_BUFS, -1);
  int next_claim = 0;

  // Fairness window, one tile and lane at a time
  enum { FILL, SETTLE, OPEN };
  int window_tile = 0, window_lane = 0, window_step = FILL, window_beats = 0;
  int windows = 0, longest_wait = 0;
  uint64_t settle_end = 0;
  int pool_ready = 0, pool_size = 0;
  bool tile_reserved = false;

  // A tile of the fairness run needs a pool in each lane. With fewer tags
  // than two tiles' pools per lane, a lone quad would find its lane empty and
  // take the other one, so a tile enters only after the tiles before it are
  // freed.
  const bool fair_one_tile = profile.fair && TAGS / LANES < 2 * (FAIR_POOL + 1);

  // Only the window's lane returns, and its target after the whole pool
  auto fair_release = [&](const Quad& q) {
    if (window_step != FILL || q.tile != window_tile || lane_of(q.tag) != window_lane) return false;
    return !q.target || (tile_reserved && pool_ready == pool_size);
  };

  auto tick = [&](bool rst) {
    top->i_rst_n = !rst;
    top->i_clk = 0;
    top->eval();
    top->i_clk = 1;
    top->eval();
  };

  for (int i = 0; i < 4; i++) tick(true);

  const double ready_p = profile.ready;
  uint64_t first_request = 0, last_request = 0;
  while (tiles_freed < tiles) {
    cycle++;
    if (cycle - last_progress > 20000) {
      CHECK(false, "no progress for 20000 clocks (deadlock), %d of %d tiles freed", tiles_freed,
            tiles);
      break;
    }

    // Fairness window ------------------------------------------------------
    if (profile.fair && window_tile < tiles) {
      int targets = 0, targets_ready = 0, picked = 0, members = 0;
      pool_ready = pool_size = 0;
      tile_reserved = true;
      for (const Quad& q : quads) {
        if (q.tile != window_tile || q.end) continue;
        if (q.tag < 0) {
          tile_reserved = false;
          continue;
        }
        if (lane_of(q.tag) != window_lane) continue;
        members++;
        picked += q.picked;
        if (q.target) {
          targets++;
          targets_ready += q.returned;
        } else {
          pool_size++;
          pool_ready += q.returned;
        }
      }

      if (window_step == FILL && tile_reserved && (targets != 1 || pool_size <= 2 * BANKS)) {
        CHECK(false, "fairness tile %d lane %d has %d pool and %d target quads", window_tile,
              window_lane, pool_size, targets);
        window_step = OPEN;
      } else if (window_step == FILL && tile_reserved && targets_ready == targets) {
        window_step = SETTLE;
        settle_end = cycle + 4;
      } else if (window_step == SETTLE && cycle >= settle_end) {
        window_step = OPEN;
        window_beats = 0;
        windows++;
      } else if (window_step == OPEN && picked == members) {
        window_step = FILL;
        tile_reserved = false;
        if (++window_lane == LANES) {
          window_lane = 0;
          window_tile++;
        }
      }
    }

    // Inputs ---------------------------------------------------------------
    top->i_quad_valid = 0;
    std::memset(&top->i_quad, 0, sizeof(top->i_quad));
    if (next_beat < beats.size() &&
        !(fair_one_tile && quads[beats[next_beat].lane[0]].tile > tiles_freed)) {
      const Beat& b = beats[next_beat];
      for (size_t l = 0; l < b.lane.size(); l++) {
        top->i_quad_valid |= 1u << l;
        pack_quad(top->i_quad, (int)l * QUAD.total, quads[b.lane[l]]);
      }
    }
    top->i_tquad_ready = chance(ready_p);

    top->i_early_valid = 0;
    std::memset(&top->i_early, 0, sizeof(top->i_early));
    if (!depth_pipe.empty() && depth_pipe.front().first <= cycle) {
      auto& ids = depth_pipe.front().second;
      for (size_t l = 0; l < ids.size(); l++) {
        Quad& q = quads[ids[l]];
        int base = (int)l * TQUAD.total;
        top->i_early_valid |= 1u << l;
        pack_quad(top->i_early, base + TQUAD.lsb.at("q"), q);
        put(top->i_early, base + TQUAD.lsb.at("q") + QUAD.lsb.at("cov"), 16, q.early_cov);
        put(top->i_early, base + TQUAD.lsb.at("tag"), FIELD_TAG_W, q.tag < 0 ? 0 : q.tag);
        put(top->i_early, base + TQUAD.lsb.at("late"), 1, q.late);
      }
    }

    for (int l = 0; l < LANES; l++) {
      bool ready = chance(ready_p);
      top->i_shd_req_ready = (top->i_shd_req_ready & ~(1u << l)) | (ready << l);
    }

    top->i_shd_rsp_valid = 0;
    std::memset(&top->i_shd_rsp, 0, sizeof(top->i_shd_rsp));
    std::vector<int> rsp_id(LANES, -1);
    for (int l = 0; l < LANES; l++) {
      auto& pend = shader[l];
      std::vector<size_t> due;
      for (size_t i = 0; i < pend.size(); i++)
        if (pend[i].due <= cycle && (!profile.fair || fair_release(quads[pend[i].id])))
          due.push_back(i);
      if (!due.empty() && chance(profile.respond)) {
        size_t pick = due[rand_int(0, (int)due.size() - 1)];
        Quad& q = quads[pend[pick].id];
        rsp_id[l] = q.id;
        pend.erase(pend.begin() + (long)pick);
        q.color_seed = rng();
        q.discard = chance(0.2) ? (unsigned)rand_int(0, 15) : 0;
        int base = l * RSP.total;
        top->i_shd_rsp_valid |= 1u << l;
        put(top->i_shd_rsp, base + RSP.lsb.at("tag"), 8, q.tag);
        for (int k = 0; k < 4; k++)
          put(top->i_shd_rsp, base + RSP.lsb.at("color") + 64 * k, 64, q.color_seed + k);
        put(top->i_shd_rsp, base + RSP.lsb.at("discard"), 4, q.discard);
      }
    }

    top->i_ready_ready = chance(ready_p);
    if (profile.fair) top->i_ready_ready = window_step == OPEN;

    // In race mode a quad waits in the blender until a later quad sharing a
    // pixel is offered at the early port, and then retires in that clock, so
    // registration and retirement meet on one predecessor.
    std::vector<int> offered;
    if (top->i_early_valid & 1) offered = depth_pipe.front().second;
    auto racing = [&](const Quad& q) {
      for (int id : offered) {
        const Quad& c = quads[id];
        if (!c.end && c.tile == q.tile && c.qx == q.qx && c.qy == q.qy &&
            (pixels_of(c.early_cov) & pixels_of(q.early_cov)) != 0)
          return true;
      }
      return false;
    };
    top->i_retire_valid = 0;
    std::memset(&top->i_retire_tag, 0, sizeof(top->i_retire_tag));
    {
      int lane = 0;
      for (size_t i = 0; i < blend_pipe.size() && lane < LANES;) {
        Quad& q = quads[blend_pipe[i].id];
        bool go = blend_pipe[i].due <= cycle && chance(profile.retire);
        if (profile.race && go) go = racing(q) || blend_pipe[i].due + profile.race_hold <= cycle;
        if (go) {
          top->i_retire_valid |= 1u << lane;
          put(top->i_retire_tag, lane * TAG_W, TAG_W, q.tag);
          q.retired = true;
          tag_owner[q.tag] = -1;
          quads_retired++;
          races += racing(q);
          last_progress = cycle;
          blend_pipe.erase(blend_pipe.begin() + (long)i);
          lane++;
        } else {
          i++;
        }
      }
    }

    top->i_reload_done = 0;
    if (!reloads.empty() && reloads.front().second <= cycle) {
      top->i_reload_done = 1;
      reload_wait[reloads.front().first] = false;
      reloads.pop_front();
    }

    top->i_buf_free_valid = 0;
    if (free_due_buf >= 0 && free_due <= cycle) {
      top->i_buf_free_valid = 1;
      top->i_buf_free_id = free_due_buf;
      buf_tile[free_due_buf] = -1;
      free_due_buf = -1;
      tiles_freed++;
      last_progress = cycle;
    }

    top->i_clk = 0;
    top->i_rst_n = 1;
    top->eval();

    // Transfers at this edge -----------------------------------------------
    if ((top->i_quad_valid & 1) && top->o_quad_ready) reserved.push_back(beats[next_beat++]);

    if ((top->o_tquad_valid & 1) && top->i_tquad_ready) {
      std::vector<int> ids;
      for (int l = 0; l < LANES; l++) {
        if (!((top->o_tquad_valid >> l) & 1)) continue;
        int base = l * TQUAD.total;
        bool end = get(top->o_tquad, base + TQUAD.lsb.at("q") + QUAD.lsb.at("kind_end"), 1);
        bool last = get(top->o_tquad, base + TQUAD.lsb.at("q") + QUAD.lsb.at("tile_last"), 1);
        int tile = (int)get(top->o_tquad, base + TQUAD.lsb.at("q") + QUAD.lsb.at("info") +
                                             INFO.lsb.at("tx"), 8);
        int qx = (int)get(top->o_tquad, base + TQUAD.lsb.at("q") + QUAD.lsb.at("qx"), QUAD_W);
        int qy = (int)get(top->o_tquad, base + TQUAD.lsb.at("q") + QUAD.lsb.at("qy"), QUAD_W);
        // Beats leave reservation in the order they entered
        int id = l < (int)reserved.front().lane.size() ? reserved.front().lane[l] : -1;
        CHECK(id >= 0 && quads[id].end == end && (quads[id].end || quads[id].last) == last &&
                  (quads[id].tile & 0xFF) == tile &&
                  (end || (quads[id].qx == qx && quads[id].qy == qy)),
              "depth port lane %d does not match the raster beat", l);
        if (id < 0) continue;
        Quad& q = quads[id];
        CHECK(!reload_wait[q.buf], "quad of tile %d entered the depth pipeline before its reload",
              q.tile);
        CHECK(buf_tile[q.buf] == q.tile, "quad of tile %d in buffer %d held by tile %d", q.tile,
              q.buf, buf_tile[q.buf]);
        if (!end) {
          int tag = (int)get(top->o_tquad, base + TQUAD.lsb.at("tag"), FIELD_TAG_W);
          q.late = get(top->o_tquad, base + TQUAD.lsb.at("late"), 1);
          CHECK(tag < TAGS, "tag %d reserved beyond the %d tags", tag, TAGS);
          if (tag >= TAGS) return 1;
          CHECK(tag_owner[tag] < 0, "tag %d reserved while owned by quad %d", tag, tag_owner[tag]);
          tag_owner[tag] = id;
          q.tag = tag;
          if (state_late(q.state)) CHECK(q.late, "quad %d of a late state tested early", id);
          // Early test now, in raster order
          q.early_cov = q.cov;
          if (!q.late) {
            for (int p = 0; p < 4; p++) {
              if (!((pixels_of(q.cov) >> p) & 1)) continue;
              depth_test(q, p);
              if (chance(profile.kill)) {
                q.killed_px |= 1u << p;
                q.early_cov &= ~(0xFu << (4 * p));
              }
            }
          }
        } else {
          q.tag = 0;
        }
        ids.push_back(id);
      }
      reserved.pop_front();
      if (!ids.empty()) depth_pipe.push_back({cycle + (uint64_t)rand_int(1, profile.depth_max), ids});
    }

    if ((top->i_early_valid & 1) && top->o_early_ready) {
      for (int id : depth_pipe.front().second) {
        Quad& q = quads[id];
        if (q.end) {
          continue;
        } else if (q.early_cov == 0) {
          tag_owner[q.tag] = -1;
          quads_killed++;
          last_progress = cycle;
        } else {
          q.registered = true;
        }
      }
      depth_pipe.pop_front();
    }

    for (int l = 0; l < LANES; l++) {
      if (((top->o_shd_req_valid >> l) & 1) && ((top->i_shd_req_ready >> l) & 1)) {
        int base = l * REQ.total;
        int tag = (int)get(top->o_shd_req, base + REQ.lsb.at("tag"), 8);
        int id = tag < TAGS ? tag_owner[tag] : -1;
        CHECK(id >= 0 && quads[id].registered, "request for tag %d not registered", tag);
        if (id < 0) continue;
        Quad& q = quads[id];
        CHECK(LANES == 1 || (tag & 1) == l, "request of tag %d on lane %d", tag, l);
        CHECK(get(top->o_shd_req, base + REQ.lsb.at("cov"), 16) == q.early_cov,
              "request coverage of quad %d", id);
        CHECK(get(top->o_shd_req, base + REQ.lsb.at("x"), 13) ==
                  (uint64_t)((q.tile & 0xFF) * TILE_PX + 2 * q.qx),
              "request x of quad %d", id);
        CHECK(get(top->o_shd_req, base + REQ.lsb.at("rec_off"), 32) == q.rec_off,
              "request record of quad %d", id);
        shader[l].push_back(
            {id, cycle + (uint64_t)rand_int(profile.shader_min, profile.shader_max)});
        if (requests == 0) first_request = cycle;
        last_request = cycle;
        requests++;
      }
    }

    for (int l = 0; l < LANES; l++)
      if (rsp_id[l] >= 0) quads[rsp_id[l]].returned = true;

    if ((top->o_ready_valid & 1) && top->i_ready_ready) {
      std::vector<int> banks;
      int n = 0;
      for (int l = 0; l < LANES; l++) {
        if (!((top->o_ready_valid >> l) & 1)) continue;
        n++;
        int base = l * READY.total;
        int tag = (int)get(top->o_ready, base + READY.lsb.at("tag"), FIELD_TAG_W);
        int id = tag < TAGS ? tag_owner[tag] : -1;
        CHECK(id >= 0 && quads[id].returned && !quads[id].picked,
              "ready quad with tag %d not returned", tag);
        if (id < 0) continue;
        Quad& q = quads[id];
        q.picked = true;
        CHECK(q.tile - TILE_RAMS < tiles_freed,
              "quad %d of tile %d picked before tile %d freed its RAM buffer", id, q.tile,
              q.tile - TILE_RAMS);
        if (profile.fair && window_step == OPEN && q.tile == window_tile) {
          window_beats++;
          if (q.target) {
            longest_wait = std::max(longest_wait, window_beats);
            CHECK(window_beats <= FAIR_BOUND,
                  "quad %d in bank %d picked at beat %d of its window, bound %d", id,
                  bank_of(q.qx, q.qy), window_beats, FAIR_BOUND);
          }
        }
        CHECK(get(top->o_ready, base + READY.lsb.at("cov"), 16) == q.early_cov,
              "ready coverage of quad %d", id);
        CHECK(get(top->o_ready, base + READY.lsb.at("late"), 1) == q.late, "ready late of %d", id);
        CHECK(get(top->o_ready, base + READY.lsb.at("qx"), QUAD_W) == (uint64_t)q.qx &&
                  get(top->o_ready, base + READY.lsb.at("qy"), QUAD_W) == (uint64_t)q.qy,
              "ready position of quad %d", id);
        CHECK(get(top->o_ready, base + READY.lsb.at("z"), 64) == q.z0, "ready depth of %d", id);
        CHECK(get(top->o_ready, base + READY.lsb.at("color"), 64) == q.color_seed,
              "ready color of quad %d", id);
        CHECK(get(top->o_ready, base + READY.lsb.at("discard"), 4) == q.discard,
              "ready discard of quad %d", id);
        banks.push_back(((q.qy & 1) << 1) | (q.qx & 1));
        for (int p = 0; p < 4; p++) {
          if (!((pixels_of(q.early_cov) >> p) & 1)) continue;
          if (q.late) depth_test(q, p);
          blend(q, p);
        }
        blend_pipe.push_back({id, cycle + (uint64_t)rand_int(1, profile.blend_max)});
        last_progress = cycle;
      }
      if (n == 2) {
        picks_paired++;
        CHECK(banks.size() < 2 || banks[0] != banks[1], "two picks in one quad bank");
      }
    }

    if (top->o_rsp_err) CHECK(false, "shader response error flagged");

    // Clock edge -----------------------------------------------------------
    top->i_clk = 1;
    top->eval();

    // Registered pulses
    if (top->o_tile_start_valid) {
      // Tiles claim their buffers in order
      int b = next_claim % TILE_BUFS;
      CHECK(get(top->o_tile_start, INFO.lsb.at("tx"), 8) == (uint64_t)(next_claim & 0xFF) &&
                get(top->o_tile_start, INFO.lsb.at("buf"), BUF_W) == (uint64_t)b,
            "tile start does not name tile %d in buffer %d", next_claim, b);
      CHECK(buf_tile[b] < 0, "tile %d claims buffer %d held by tile %d", next_claim, b,
            buf_tile[b]);
      buf_tile[b] = next_claim;
      bool reload = false;
      for (const Quad& q : quads)
        if (q.tile == next_claim) {
          reload = q.reload;
          break;
        }
      // Tile t shares its RAM buffer with tile t - TILE_RAMS. Unless that
      // tile is freed, it must be done with depth and stencil: no late quad
      // in flight, no store or spill, and the new tile does not reload.
      int previous = next_claim - TILE_RAMS;
      if (TILE_BUFS > TILE_RAMS && previous >= tiles_freed) {
        CHECK(!reload, "tile %d reloads into the RAM buffer of tile %d, not yet freed",
              next_claim, previous);
        for (const Quad& q : quads) {
          if (q.tile != previous) continue;
          CHECK(q.hold_op == 0, "tile %d claims while tile %d still has a store or spill",
                next_claim, previous);
          CHECK(q.end || !q.late || q.retired,
                "tile %d claims with late quad %d of tile %d in flight", next_claim, q.id,
                previous);
          if (q.hold_op != 0) break;
        }
      }
      if (reload) {
        reload_wait[b] = true;
        reloads.push_back({b, cycle + (uint64_t)rand_int(2, 20)});
      }
      next_claim++;
    }
    if (top->o_tile_end_valid) {
      int t = (int)get(top->o_tile_end, INFO.lsb.at("tx"), 8);
      CHECK(!ended_tiles.count(t), "second end of tile %d", t);
      ended_tiles.insert(t);
      ended.push_back(t);
      last_progress = cycle;
    }

    // Writeback: frees a buffer once its tile ended and its blocks drained
    if (free_due_buf < 0 && !ended.empty()) {
      int t = ended.front();
      int b = t % TILE_BUFS;
      bool busy = false;
      for (int k = 0; k < BLOCKS; k++) busy |= get(top->o_blk_busy, b * BLOCKS + k, 1);
      if (!busy) {
        for (const Quad& q : quads) {
          if (q.tile != t || q.end) continue;
          bool gone = q.retired || q.early_cov == 0;
          CHECK(gone, "buffer %d of tile %d free with quad %d in flight", b, t, q.id);
        }
        free_due_buf = b;
        free_due = cycle + (uint64_t)rand_int(1, profile.free_max);
        ended.pop_front();
      }
    }
  }

  // Final checks -------------------------------------------------------------
  for (auto& kv : pixels) {
    PixelState& ps = kv.second;
    for (int id : ps.order) {
      const Quad& q = quads[id];
      int x = std::get<1>(kv.first), y = std::get<2>(kv.first);
      int p = (x & 1) | ((y & 1) << 1);
      bool done = ((q.killed_px >> p) & 1) || ((q.done_px >> p) & 1);
      CHECK(done, "quad %d never finished pixel %d", id, p);
    }
  }
  for (int t = 0; t < TAGS; t++) CHECK(tag_owner[t] < 0, "tag %d never released", t);
  CHECK(next_beat == beats.size(), "only %zu of %zu beats taken", next_beat, beats.size());

  top->final();
  delete top;
  double rate = last_request > first_request
                    ? double(requests) / double(last_request - first_request + 1)
                    : 0.0;
  CHECK(rate >= min_rate, "request rate %.3f below %.3f per clock", rate, min_rate);
  if (profile.race) CHECK(races > 0, "no retirement met a registration");
  if (profile.fair)
    CHECK(windows == tiles * LANES, "only %d of %d fairness windows opened", windows,
          tiles * LANES);
  std::printf("%s seed %llu %s: %zu quads, %llu killed, %llu requests (%.3f per clock), "
              "%llu retired, %llu paired picks, %llu races, %llu clocks",
              errors ? "FAIL" : "PASS", (unsigned long long)seed, mode.c_str(), quads.size(),
              (unsigned long long)quads_killed, (unsigned long long)requests, rate,
              (unsigned long long)quads_retired, (unsigned long long)picks_paired,
              (unsigned long long)races, (unsigned long long)cycle);
  if (profile.fair)
    std::printf(", %d windows, longest target wait %d beats (bound %d)", windows, longest_wait,
                FAIR_BOUND);
  std::printf("\n");
  return errors ? 1 : 0;
}
