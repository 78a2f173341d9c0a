// ============================================================================
// tb_measure.cpp : target measurements of the four requirements
// ============================================================================

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <map>

#include "tb_tests.h"

namespace tb {

namespace {

struct Request {
  uint64_t cycle;
  uint32_t x;
  uint32_t y;
};

void record_requests(Harness& harness, std::vector<Request>& requests) {
  for (auto& lane : harness.lanes) {
    lane.observe = [&requests](int, const ShaderRequest& request, uint64_t now) {
      requests.push_back({now, request.x, request.y});
    };
  }
}

void memory_latency(Harness& harness, int low, int high) {
  AxiConfig& axi        = harness.memory.config();
  axi.read_latency_min  = low;
  axi.read_latency_max  = high;
  axi.write_latency_min = low;
  axi.write_latency_max = high;
}

void quiet_memory(Harness& harness) { memory_latency(harness, 10, 30); }

void report(const char* name, double value, const char* unit, const char* relation, double target,
            bool met, const std::string& note = "") {
  printf("MEASURE %-5s %-28s %8.3f %-18s target %s %g: %s%s%s\n", build().name, name, value, unit,
         relation, target, met ? "met" : "MISSED", note.empty() ? "" : ", ", note.c_str());
}

void figure(const char* name, double value, const char* unit, const std::string& note) {
  printf("MEASURE %-5s %-28s %8.3f %-18s no target: %s\n", build().name, name, value, unit,
         note.c_str());
}

// ============================================================================
// Shared measures
// ============================================================================

// Requests per clock from the first to the last request of [begin, end)
struct RequestRate {
  double   value  = 0.0;
  uint64_t clocks = 0;
  size_t   quads  = 0;
};

RequestRate request_rate(const std::vector<Request>& requests, size_t begin, size_t end) {
  RequestRate rate;
  if (end <= begin) return rate;
  rate.quads  = end - begin;
  rate.clocks = requests[end - 1].cycle - requests[begin].cycle + 1;
  rate.value  = static_cast<double>(rate.quads) / static_cast<double>(rate.clocks);
  return rate;
}

std::string rate_note(const RequestRate& rate, const hy_ref::Expected& expected) {
  return format("%zu quads issued of %llu rasterized in the model, %llu clocks", rate.quads,
                static_cast<unsigned long long>(expected.quads_rasterized),
                static_cast<unsigned long long>(rate.clocks));
}

// Clocks from the last request of one tile to the first request of the next
// in walk order, against the target. Every tile of the target must have had
// requests.
bool report_tile_gap(const char* name, const std::vector<Request>& requests,
                     const hy_ref::Desc& desc) {
  const int T = build().tile_px;
  std::map<uint32_t, std::pair<uint64_t, uint64_t>> span;
  for (const Request& request : requests) {
    uint32_t key   = (request.y / T) * 256 + request.x / T;
    auto     found = span.find(key);
    if (found == span.end()) {
      span[key] = {request.cycle, request.cycle};
    } else {
      found->second.first  = std::min(found->second.first, request.cycle);
      found->second.second = std::max(found->second.second, request.cycle);
    }
  }

  const int bounds[] = {4, 8, 16, 24, 48};
  int       histogram[6] = {};
  int64_t   worst = 0;
  uint32_t  worst_tile = 0;
  uint64_t  previous_last = 0;
  bool      have_previous = false;
  for (const auto& entry : span) {
    if (have_previous) {
      int64_t gap = static_cast<int64_t>(entry.second.first) - static_cast<int64_t>(previous_last);
      if (gap < 0) gap = 0;
      int bucket = 0;
      while (bucket < 5 && gap > bounds[bucket]) bucket++;
      histogram[bucket]++;
      if (gap > worst) {
        worst      = gap;
        worst_tile = entry.first;
      }
    }
    previous_last = entry.second.second;
    have_previous = true;
  }
  std::string note = format("at tile (%u, %u); gaps <=4: %d, 5-8: %d, 9-16: %d, 17-24: %d, "
                            "25-48: %d, >48: %d",
                            worst_tile % 256, worst_tile / 256, histogram[0], histogram[1],
                            histogram[2], histogram[3], histogram[4], histogram[5]);
  report(name, static_cast<double>(worst), "clocks", "<=", 24, worst <= 24, note);
  if (span.size() != tiles_x(desc) * tiles_y(desc)) {
    Log::error("measure", format("%zu tiles had quads, expected every tile", span.size()));
    return false;
  }
  return true;
}

// Tile entries whose triangle covers no sample of the tile, in the lists
// decoded from memory and in the model's lists of every frame of the session
bool report_empty_entries(TestContext& test, const std::string& name) {
  Harness& harness = test.harness;
  Session& session = test.session;
  uint64_t entries = 0, empty = 0, model_empty = 0, model_entries = 0;
  for (size_t index = 0; index < session.frames.size(); index++) {
    const FrameCase&    entry = session.frames[index];
    const hy_ref::Desc& desc  = entry.frame.desc;
    std::vector<const hy_ref::Beat*> by_seq;
    for (const auto& beat : entry.frame.beats) {
      if (!beat.no_triangle) by_seq.push_back(&beat);
    }
    for (const auto& list : entry.expected.tile_lists) {
      for (uint32_t seq : list.second) {
        model_entries++;
        if (!hy_ref::covers_any_sample(build().reference, desc, *by_seq[seq], list.first % 256,
                                       list.first / 256)) {
          model_empty++;
        }
      }
    }
    for (uint64_t ty = 0; ty < tiles_y(desc); ty++) {
      for (uint64_t tx = 0; tx < tiles_x(desc); tx++) {
        uint64_t header = desc.tile_hdr_base + 8 * (256 * ty + tx);
        if (!session.header_written(header)) continue;
        DecodedList list = session.decode(desc, header, desc.heap_size / 64 + 1);
        for (uint32_t value : list.entries) {
          uint32_t seq = harness.memory.memory().read32(desc.heap_base + 32ull * value + 28);
          if (seq >= by_seq.size()) continue;
          entries++;
          if (!hy_ref::covers_any_sample(build().reference, desc, *by_seq[seq],
                                         static_cast<uint32_t>(tx), static_cast<uint32_t>(ty))) {
            empty++;
          }
        }
      }
    }
  }
  double share = entries ? 100.0 * static_cast<double>(empty) / static_cast<double>(entries) : 0;
  double model_share =
      model_entries ? 100.0 * static_cast<double>(model_empty) / static_cast<double>(model_entries) : 0;
  std::string note = format("%llu of %llu decoded tile entries",
                            static_cast<unsigned long long>(empty), static_cast<unsigned long long>(entries));
  report(name.c_str(), share, "percent", "<", 5, share < 5.0, note);
  note = format("%llu of %llu tile entries in the model's lists",
                static_cast<unsigned long long>(model_empty), static_cast<unsigned long long>(model_entries));
  report((name + " model").c_str(), model_share, "percent", "<", 5, model_share < 5.0, note);
  if (empty != model_empty || entries != model_entries) {
    Log::error("measure", "decoded tile entries differ from the model's lists");
    return false;
  }
  if (!entries) Log::error("measure", "no tile entry was decoded");
  return entries > 0;
}

// Triangles with areas uniform over 64 to 512 square pixels and every vertex
// inside the target, until their areas add up to the total. Three points
// uniform in a unit square give the shape, and the square is then sized to
// the area and placed uniformly inside the target. A shape is drawn again
// only when its square would not fit the target.
void scatter_triangles(Random& random, hy_ref::Frame& frame, double total) {
  const double   min_area = 64, max_area = 512;
  const double   width = frame.desc.width, height = frame.desc.height;
  const double   max_side = std::min(width, height);
  const uint32_t z        = 0x800000;
  double         placed   = 0;
  while (placed < total) {
    double area = min_area + random.real() * (max_area - min_area);
    double x[3], y[3], shape;
    do {
      for (int vertex = 0; vertex < 3; vertex++) {
        x[vertex] = random.real();
        y[vertex] = random.real();
      }
      shape = std::fabs((x[1] - x[0]) * (y[2] - y[0]) - (x[2] - x[0]) * (y[1] - y[0])) / 2;
    } while (shape * max_side * max_side < area);

    double side = std::sqrt(area / shape);
    double left = random.real() * (width - side);
    double top  = random.real() * (height - side);
    frame.beats.push_back(triangle(left + side * x[0], top + side * y[0], z, left + side * x[1],
                                   top + side * y[1], z, left + side * x[2], top + side * y[2], z,
                                   0));
    placed += area;
  }
}

// Covered samples over the samples of the target, and of its tiles, from
// the triangles alone
struct Overdraw {
  double frame    = 0.0;
  double tile_min = 0.0;
  double tile_max = 0.0;
};

Overdraw overdraw(const hy_ref::Frame& frame) {
  const hy_ref::Desc&   desc = frame.desc;
  const int             T    = build().tile_px;
  std::vector<uint64_t> covered(tiles_x(desc) * tiles_y(desc), 0);
  for (const hy_ref::Beat& beat : frame.beats) {
    if (beat.no_triangle) continue;
    hy_ref::Triangle shape = hy_ref::decode_triangle(beat);
    if (shape.malformed || shape.area == 0) continue;
    int64_t x0 = std::max<int64_t>(0, shape.bx0 >> 8);
    int64_t x1 = std::min<int64_t>(desc.width - 1, shape.bx1 >> 8);
    int64_t y0 = std::max<int64_t>(0, shape.by0 >> 8);
    int64_t y1 = std::min<int64_t>(desc.height - 1, shape.by1 >> 8);
    for (int64_t y = y0; y <= y1; y++) {
      for (int64_t x = x0; x <= x1; x++) {
        for (int sample = 0; sample < 4; sample++) {
          covered[(y / T) * tiles_x(desc) + x / T] +=
              hy_ref::inside(shape, 256 * x + 16 * hy_ref::SAMPLE_X[sample],
                             256 * y + 16 * hy_ref::SAMPLE_Y[sample]);
        }
      }
    }
  }

  Overdraw result;
  uint64_t total = 0;
  result.tile_min = 1e9;
  for (uint64_t tile = 0; tile < covered.size(); tile++) {
    uint64_t columns = std::min<uint64_t>(T, desc.width - (tile % tiles_x(desc)) * T);
    uint64_t rows    = std::min<uint64_t>(T, desc.height - (tile / tiles_x(desc)) * T);
    double   layers  = static_cast<double>(covered[tile]) / (4.0 * columns * rows);
    result.tile_min  = std::min(result.tile_min, layers);
    result.tile_max  = std::max(result.tile_max, layers);
    total += covered[tile];
  }
  result.frame = static_cast<double>(total) / (4.0 * desc.width * desc.height);
  return result;
}

void report_overdraw(const std::string& name, const hy_ref::Frame& frame) {
  Overdraw layers = overdraw(frame);
  figure(name.c_str(), layers.frame, "layers",
         format("covered samples over target samples, tiles %.2f to %.2f", layers.tile_min,
                layers.tile_max));
}

// Tile buffer hold after the end token (the end token leaving quad ordering
// for the resolve and writeback unit, and that unit's buffer release), and
// tags from shader request to retirement
struct Occupancy {
  Net tile_end_valid{"tile_end_valid"};
  Net tile_end{"tile_end"};
  Net buf_free_valid{"buf_free_valid"};
  Net buf_free_id{"buf_free_id"};
  Net retire_valid{"retire_valid"};

  struct Sample {
    uint64_t now;
    int64_t  tags;
    int64_t  shader;
  };

  std::map<uint32_t, uint64_t> ended;
  std::vector<uint64_t>        holds;
  std::vector<Sample>          samples;
  uint64_t                     retired  = 0;
  bool                         negative = false;

  void clock(Harness& harness, uint64_t now) {
    // Tile info packs op (3 bits) and seq (8 bits) below the buffer id
    const int      buffer_lsb  = 11;
    const uint32_t buffer_mask = build().small ? 7u : 3u;
    if (tile_end_valid.value()) ended[(tile_end.value() >> buffer_lsb) & buffer_mask] = now;
    if (buf_free_valid.value()) {
      auto found = ended.find(buf_free_id.value());
      if (found != ended.end()) {
        holds.push_back(now - found->second);
        ended.erase(found);
      }
    }
    retired += __builtin_popcount(retire_valid.value());

    int64_t issued = 0, shader = 0;
    for (const auto& lane : harness.lanes) {
      issued += static_cast<int64_t>(lane.requests());
      shader += lane.in_flight();
    }
    int64_t tags = issued - static_cast<int64_t>(retired);
    negative |= tags < 0;
    samples.push_back({now, tags, shader});
  }

  // Mean and peak of one column over the clocks [first, last]
  void statistics(uint64_t first, uint64_t last, int64_t Sample::*column, double& mean,
                  int64_t& peak) const {
    int64_t sum = 0, count = 0;
    peak = 0;
    for (const Sample& sample : samples) {
      if (sample.now < first || sample.now > last) continue;
      sum += sample.*column;
      count++;
      peak = std::max(peak, sample.*column);
    }
    mean = count ? static_cast<double>(sum) / static_cast<double>(count) : 0.0;
  }
};

enum class Workload { PLAIN, RANDOM_DEPTH, SLOW_WRITES, DISCARD };

// Far-to-near order under LESS keeps every quad alive in the early test
bool throughput(TestContext& test, Workload workload) {
  Harness& harness = test.harness;
  Random&  random  = harness.random;
  bool random_depth = workload == Workload::RANDOM_DEPTH;
  quiet_memory(harness);
  if (workload == Workload::SLOW_WRITES) {
    harness.memory.config().write_latency_min = 200;
    harness.memory.config().write_latency_max = 200;
  }
  std::vector<Request> requests;
  record_requests(harness, requests);
  Occupancy occupancy;
  if (workload == Workload::PLAIN) {
    harness.on_cycle = [&occupancy, &harness](uint64_t now) { occupancy.clock(harness, now); };
  }

  uint32_t      side  = build().small ? 128 : 256;
  hy_ref::Frame frame = default_frame(side, side);
  hy_ref::State state{};
  state.color_mask  = 0xF;
  state.depth_test  = true;
  state.depth_func  = 1;
  state.depth_write = true;
  if (workload == Workload::DISCARD) state.shader_may_discard = true;
  frame.states[0] = hy_ref::encode_state(state);
  int      count = static_cast<int>(2.0 * side * side / 288.0);
  uint32_t step  = 0xE00000 / count;
  for (int index = 0; index < count; index++) {
    hy_ref::Beat beat = random_triangle(random, frame.desc, 64, 512, 0, 0);
    if (!random_depth) {
      uint32_t z = 0xF00000 - index * step;
      for (int vertex = 0; vertex < 3; vertex++) {
        int lsb = 48 + 72 * vertex;
        set_field(beat.data, lsb, 24, z - random.below(step / 2 + 1));
      }
    }
    frame.beats.push_back(beat);
  }
  close_packet(frame);
  bool good = run_frames(test, {frame}, 0.0, false);
  harness.on_cycle = nullptr;
  if (requests.empty()) return false;

  uint64_t    first    = requests.front().cycle, last = requests.back().cycle;
  RequestRate measured = request_rate(requests, 0, requests.size());
  double      rate     = measured.value;
  double      target   = build().small ? 0.9 : 1.8;
  std::string note     = rate_note(measured, test.session.frames.back().expected);
  switch (workload) {
    case Workload::SLOW_WRITES: figure("quads/clock write latency 200", rate, "quads/clock", note); break;
    case Workload::DISCARD: figure("quads/clock discard", rate, "quads/clock", note); break;
    default:
      // The target holds for the workload the early test kills nothing of
      if (random_depth) {
        figure("quads/clock random depth", rate, "quads/clock", note);
      } else {
        report("quads/clock", rate, "quads/clock", ">=", target, rate >= target, note);
      }
      break;
  }
  if (workload != Workload::PLAIN) return good;
  report_overdraw("overdraw throughput", frame);

  // Hold and occupancy of the main run
  if (occupancy.holds.empty()) {
    Log::error("measure", "no tile buffer was released after an end token");
    return false;
  }
  uint64_t hold_sum = 0, hold_max = 0;
  for (uint64_t hold : occupancy.holds) {
    hold_sum += hold;
    hold_max = std::max(hold_max, hold);
  }
  figure("buffer hold after end mean", static_cast<double>(hold_sum) / occupancy.holds.size(),
         "clocks", format("maximum %llu, %zu tiles", static_cast<unsigned long long>(hold_max),
                          occupancy.holds.size()));
  double  mean;
  int64_t peak;
  occupancy.statistics(first, last, &Occupancy::Sample::tags, mean, peak);
  figure("tags issued to retired mean", mean, "tags",
         format("peak %lld of %d, from the first to the last request", static_cast<long long>(peak),
                build().tags));
  occupancy.statistics(first, last, &Occupancy::Sample::shader, mean, peak);
  figure("shader in flight mean", mean, "quads",
         format("peak %lld, requests issued minus responses accepted", static_cast<long long>(peak)));
  if (occupancy.negative) {
    Log::error("measure", "more quads retired than were issued, so tag occupancy is not measured");
    good = false;
  }
  return good;
}

}  // namespace

bool measure_throughput(TestContext& test) { return throughput(test, Workload::PLAIN); }
bool measure_throughput_random(TestContext& test) { return throughput(test, Workload::RANDOM_DEPTH); }

// Full layer of 8x8 cells and a nearer checkerboard layer: 1.5 in every tile
bool measure_tile_gap(TestContext& test) {
  Harness& harness = test.harness;
  Random&  random  = harness.random;
  quiet_memory(harness);
  std::vector<Request> requests;
  record_requests(harness, requests);

  uint32_t      side  = build().small ? 128 : 256;
  hy_ref::Frame frame = default_frame(side, side);
  hy_ref::State state{};
  state.color_mask  = 0xF;
  state.depth_test  = true;
  state.depth_func  = 1;
  state.depth_write = true;
  frame.states[0] = hy_ref::encode_state(state);
  int cells = side / 8;
  for (int layer = 0; layer < 2; layer++) {
    uint32_t z = layer ? 0x400000 : 0x800000;
    for (int cy = 0; cy < cells; cy++) {
      for (int cx = 0; cx < cells; cx++) {
        if (layer && (cx + cy) % 2) continue;
        double x = 8 * cx, y = 8 * cy;
        uint32_t jitter = random.below(4096);
        frame.beats.push_back(triangle(x, y, z + jitter, x + 8, y, z, x, y + 8, z, 0));
        frame.beats.push_back(triangle(x + 8, y, z, x + 8, y + 8, z + jitter, x, y + 8, z, 0));
      }
    }
  }
  close_packet(frame);
  bool good = run_frames(test, {frame}, 0.0, false);
  report_overdraw("overdraw tile gap", frame);
  return report_tile_gap("largest tile gap", requests, frame.desc) && good;
}

// Tile entries whose triangle covers no sample of the tile
bool measure_empty_entries(TestContext& test) {
  Random&                    random = test.harness.random;
  std::vector<hy_ref::Frame> frames;
  for (int slot = 0; slot < 3; slot++) {
    hy_ref::Frame frame = default_frame(160 + 16 * slot, 128, slot);
    for (int index = 0; index < 1200; index++) {
      frame.beats.push_back(random_triangle(random, frame.desc, 0.2, 24, 0, 2));
    }
    close_packet(frame);
    frames.push_back(frame);
  }
  bool good = run_frames(test, frames, 0.0, false);
  return report_empty_entries(test, "entries covering no sample") && good;
}

// Triangles inside one tile or across one tile edge, stream never idle
bool measure_binning(TestContext& test) {
  Harness& harness = test.harness;
  Random&  random  = harness.random;
  quiet_memory(harness);
  std::vector<uint64_t> accepted;
  harness.stream.on_accept = [&accepted](const StreamBeat&, uint64_t now) { accepted.push_back(now); };

  const int     T     = build().tile_px;
  uint32_t      side  = build().small ? 128 : 256;
  hy_ref::Frame frame = default_frame(side, side);
  int           count = 2000;
  for (int index = 0; index < count; index++) {
    int    tiles = side / T;
    double ox    = T * (random.below(tiles - 1)) + 1;
    double oy    = T * (random.below(tiles - 1)) + 1;
    int    kind  = index % 4;
    double x = ox + random.real() * (T - 6), y = oy + random.real() * (T - 6);
    if (kind == 1) x = ox + T - 3;
    if (kind == 2) y = oy + T - 3;
    if (kind == 3) {
      x = ox + T - 2.5;
      y = oy + T - 3.5;
      frame.beats.push_back(triangle(x, y, 7, x + 4, y + 0.5, 7, x + 0.2, y + 1.0, 7, 0));
      continue;
    }
    frame.beats.push_back(triangle(x, y, 7, x + 4, y + 1, 7, x + 1, y + 4, 7, 0));
  }
  close_packet(frame);
  bool good = run_frames(test, {frame}, 0.0, false);
  if (accepted.size() < 2) return false;

  double rate = static_cast<double>(accepted.size()) /
                static_cast<double>(accepted.back() - accepted.front() + 1);
  const hy_ref::Expected& expected = test.session.frames.back().expected;
  double bound = build().small ? 0.4 : 0.8;
  std::string note = format("%zu triangles, %llu tile entries; the write port bounds the top level "
                            "near %.1f, the binner's own rate is measured by its unit testbench",
                            accepted.size(), static_cast<unsigned long long>(expected.tile_entries),
                            bound);
  figure("top-level binning triangles/clock", rate, "triangles/clock", note);
  return good;
}

// ============================================================================
// Scattered and boxed triangles
// ============================================================================

namespace {

// A mesh of 16x16 cells covers the target once, and scattered triangles
// add half a layer, so overdraw varies from tile to tile
bool tile_gap_scatter(TestContext& test) {
  Harness& harness = test.harness;
  memory_latency(harness, 4, 12);
  std::vector<Request> requests;
  record_requests(harness, requests);

  const uint32_t width = 256, height = 192, cell = 16, z = 0x800000;
  hy_ref::Frame  frame = default_frame(width, height);
  for (uint32_t top = 0; top < height; top += cell) {
    for (uint32_t left = 0; left < width; left += cell) {
      double x = left, y = top;
      frame.beats.push_back(triangle(x, y, z, x + cell, y, z, x, y + cell, z, 0));
      frame.beats.push_back(triangle(x + cell, y, z, x + cell, y + cell, z, x, y + cell, z, 0));
    }
  }
  scatter_triangles(harness.random, frame, 0.5 * width * height);
  close_packet(frame);
  bool good = run_frames(test, {frame}, 0.0, false);
  report_overdraw("overdraw scatter", frame);
  return report_tile_gap("largest tile gap scatter", requests, frame.desc) && good;
}

// Overdraw 1.5 of scattered triangles, and the target must hold on every
// frame
bool throughput_scatter(TestContext& test) {
  Harness& harness = test.harness;
  memory_latency(harness, 4, 12);
  std::vector<Request> requests;
  record_requests(harness, requests);

  const int      frames = 3;
  const uint32_t width  = build().small ? 128 : 256;
  const uint32_t height = build().small ? 96 : 192;
  const double   target = build().small ? 0.9 : 1.8;
  bool           good   = true;
  for (int slot = 0; slot < frames && good; slot++) {
    hy_ref::Frame frame = default_frame(width, height, slot);
    scatter_triangles(harness.random, frame, 1.5 * width * height);
    close_packet(frame);
    size_t begin = requests.size();
    good         = run_frames(test, {frame}, 0.0, false);
    if (requests.size() == begin) {
      Log::error("measure", format("frame %d made no shader request", slot));
      return false;
    }

    RequestRate rate = request_rate(requests, begin, requests.size());
    std::string name = format("quads/clock scatter frame %d", slot);
    report(name.c_str(), rate.value, "quads/clock", ">=", target, rate.value >= target,
           rate_note(rate, test.session.frames.back().expected));
    report_overdraw(format("overdraw scatter frame %d", slot), frame);
  }
  return good;
}

// Vertices uniform in a box of 8, 12 or 16 pixels whose corner is uniform
// over the target
bool empty_entries_boxes(TestContext& test) {
  Random&        random  = test.harness.random;
  const uint32_t side    = build().small ? 128 : 256;
  const double   boxes[] = {8, 12, 16};
  hy_ref::Frame  frame   = default_frame(side, side);
  for (int index = 0; index < 12000; index++) {
    double box = boxes[index % 3];
    double x   = random.real() * side;
    double y   = random.real() * side;
    frame.beats.push_back(random_inside(random, x, y, x + box, y + box, 0));
  }
  close_packet(frame);
  bool good = run_frames(test, {frame}, 0.0, false);
  return report_empty_entries(test, "empty entries boxes") && good;
}

}  // namespace

const std::vector<TestEntry>& measure_tests() {
  static const std::vector<TestEntry> list = {
      {"throughput_slow_writes", [](TestContext& test) { return throughput(test, Workload::SLOW_WRITES); },
       true},
      {"throughput_discard", [](TestContext& test) { return throughput(test, Workload::DISCARD); }, true},
      {"throughput_scatter", throughput_scatter, true},
      {"tile_gap_scatter", tile_gap_scatter, true},
      {"empty_entries_boxes", empty_entries_boxes, true},
  };
  return list;
}

}  // namespace tb
