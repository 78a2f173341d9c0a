// ============================================================================
// tb_unit.cpp : self-test of the testbench bus models
// ============================================================================

#include <cstdio>
#include <cstring>
#include <deque>
#include <map>
#include <vector>

#include "tb_axi_mem.h"
#include "tb_shader.h"
#include "tb_stream.h"
#include "tb_util.h"

using namespace tb;

namespace {

int failures = 0;

void expect(bool condition, const char* what) {
  if (!condition) {
    failures++;
    printf("FAIL %s\n", what);
  }
}

// ============================================================================
// AXI memory against a simple master
// ============================================================================

struct Burst {
  uint32_t             id;
  uint64_t             address;
  uint32_t             len;
  std::vector<uint8_t> data;
};

// Writes distinct bursts, then reads them back with random IDs
void axi_traffic(int bus_bytes, bool interleave, uint64_t seed) {
  Random    random(seed);
  AxiConfig config;
  config.bus_bytes         = bus_bytes;
  config.aw_ready          = 0.6;
  config.w_ready           = 0.7;
  config.ar_ready          = 0.5;
  config.read_latency_min  = 1;
  config.read_latency_max  = 40;
  config.write_latency_min = 1;
  config.write_latency_max = 30;
  config.r_gap             = 0.2;
  config.b_gap             = 0.2;
  config.interleave        = interleave;
  AxiMemory memory(random, config);
  AxiPins   pins;
  pins.bready = pins.rready = true;
  Log::clear();

  std::vector<Burst> bursts;
  for (int index = 0; index < 200; index++) {
    Burst burst;
    burst.id      = (index % 2) ? 2 : 0;
    burst.len     = random.below(16);
    burst.address = 0x100000ull + static_cast<uint64_t>(index) * 4096;
    burst.data.resize(static_cast<size_t>(burst.len + 1) * bus_bytes);
    for (auto& byte : burst.data) byte = static_cast<uint8_t>(random.next());
    bursts.push_back(burst);
  }

  // Write phase
  size_t      next_aw = 0, next_w = 0, beat = 0;
  int         responses = 0;
  uint64_t    now       = 0;
  std::deque<size_t> data_order;
  while (responses < static_cast<int>(bursts.size()) && now < 200000) {
    AxiPins seen = pins;
    memory.clock(pins, now++, true);
    if (seen.awvalid && seen.awready) {
      data_order.push_back(next_aw);
      next_aw++;
    }
    if (seen.wvalid && seen.wready) {
      beat++;
      if (beat > bursts[data_order.front()].len) {
        data_order.pop_front();
        beat = 0;
        next_w++;
      }
    }
    if (seen.bvalid && seen.bready) responses++;

    bool aw_held = seen.awvalid && !seen.awready;
    pins.awvalid = aw_held || (next_aw < bursts.size() && memory.writes_outstanding() < 32);
    if (pins.awvalid && !aw_held) {
      pins.awid    = bursts[next_aw].id;
      pins.awaddr  = bursts[next_aw].address;
      pins.awlen   = bursts[next_aw].len;
      pins.awsize  = bus_bytes == 32 ? 5 : 4;
      pins.awburst = 1;
    }
    pins.wvalid = !data_order.empty();
    if (pins.wvalid) {
      const Burst& burst = bursts[data_order.front()];
      memcpy(pins.wdata, &burst.data[beat * bus_bytes], bus_bytes);
      pins.wstrb = bus_bytes == 32 ? 0xFFFFFFFFu : 0xFFFFu;
      pins.wlast = beat == burst.len;
    }
    pins.bready = true;
    pins.rready = true;
  }
  expect(responses == static_cast<int>(bursts.size()), "axi write phase completes");

  // Read phase
  std::map<uint32_t, std::deque<size_t>> expected;
  std::map<uint32_t, uint32_t>           received;
  size_t                                 next_ar = 0;
  size_t                                 done    = 0;
  bool                                   data_ok = true;
  bool                                   interleaved = false;
  uint32_t                               last_rid = 99;
  bool                                   mid_burst = false;
  while (done < bursts.size() && now < 400000) {
    AxiPins seen = pins;
    memory.clock(pins, now++, true);
    if (seen.arvalid && seen.arready) {
      expected[pins.arid].push_back(next_ar);
      next_ar++;
    }
    if (seen.rvalid && seen.rready) {
      if (mid_burst && seen.rid != last_rid) interleaved = true;
      auto& queue = expected[seen.rid];
      if (queue.empty()) {
        data_ok = false;
      } else {
        const Burst& burst = bursts[queue.front()];
        uint32_t     index = received[seen.rid]++;
        if (memcmp(seen.rdata, &burst.data[index * bus_bytes], bus_bytes) != 0) data_ok = false;
        if (seen.rlast != (index == burst.len)) data_ok = false;
        if (seen.rlast) {
          queue.pop_front();
          received[seen.rid] = 0;
          done++;
        }
      }
      last_rid  = seen.rid;
      mid_burst = !seen.rlast;
    }
    bool ar_held = seen.arvalid && !seen.arready;
    pins.arvalid = ar_held || (next_ar < bursts.size() && memory.reads_outstanding() < 64);
    if (pins.arvalid && !ar_held) {
      pins.arid    = random.below(3);
      pins.araddr  = bursts[next_ar].address;
      pins.arlen   = bursts[next_ar].len;
      pins.arsize  = bus_bytes == 32 ? 5 : 4;
      pins.arburst = 1;
    }
    pins.awvalid = false;
    pins.wvalid  = false;
  }
  expect(done == bursts.size(), "axi read phase completes");
  expect(data_ok, "axi read data and RLAST match");
  expect(Log::errors() == 0, "legal axi traffic raises no error");
  expect(memory.stats().max_reads_out > 8, "axi reads overlap");
  if (interleave) expect(interleaved, "axi read data interleaves across IDs");
}

// One illegal address beat must raise an error
int axi_violation(void (*setup)(AxiPins&), int cycles = 1) {
  Random    random(5);
  AxiConfig config;
  config.read_latency_min = config.read_latency_max = 1000;
  AxiMemory memory(random, config);
  AxiPins   pins;
  Log::clear();
  pins.bready = pins.rready = true;
  memory.clock(pins, 0, true);
  for (int cycle = 0; cycle < cycles; cycle++) {
    setup(pins);
    memory.clock(pins, cycle + 1, true);
  }
  return Log::errors();
}

void axi_checks() {
  int saved = failures;
  Log::set_quiet(true);
  auto legal = [](AxiPins& pins) {
    pins.arvalid = true;
    pins.arid    = 1;
    pins.araddr  = 0x1000;
    pins.arlen   = 3;
    pins.arsize  = 5;
    pins.arburst = 1;
  };
  expect(axi_violation(legal) == 0, "legal AR accepted");
  expect(axi_violation([](AxiPins& p) { p.arvalid = true; p.arid = 3; p.arsize = 5; p.arburst = 1; }) > 0,
         "AR id 3 flagged");
  expect(axi_violation([](AxiPins& p) { p.arvalid = true; p.arsize = 5; p.arburst = 2; }) > 0,
         "WRAP burst flagged");
  expect(axi_violation([](AxiPins& p) { p.arvalid = true; p.arsize = 4; p.arburst = 1; }) > 0,
         "narrow size flagged");
  expect(axi_violation([](AxiPins& p) { p.arvalid = true; p.araddr = 0x10; p.arsize = 5; p.arburst = 1; }) > 0,
         "unaligned address flagged");
  expect(axi_violation([](AxiPins& p) { p.arvalid = true; p.araddr = 0xFE0; p.arlen = 1; p.arsize = 5; p.arburst = 1; }) > 0,
         "4 KiB crossing flagged");
  expect(axi_violation([](AxiPins& p) { p.arvalid = true; p.arlen = 16; p.arsize = 5; p.arburst = 1; }) > 0,
         "17-beat burst flagged");
  expect(axi_violation([](AxiPins& p) { p.awvalid = true; p.awid = 1; p.awsize = 5; p.awburst = 1; }) > 0,
         "write with scheduler id flagged");
  expect(axi_violation([](AxiPins& p) { p.awvalid = false; p.wvalid = true; p.wlast = true; p.wstrb = 1; }) > 0,
         "W before AW flagged");
  expect(axi_violation([](AxiPins& p) { p.rready = false; }) > 0, "RREADY low flagged");
  expect(axi_violation([](AxiPins& p) {
           p.arvalid = true; p.arid = 0; p.araddr = (p.araddr + 0x40) & 0xFFFFF; p.arsize = 5; p.arburst = 1;
         }, 70) > 0,
         "65 reads outstanding flagged");

  // Unstable AR under backpressure
  {
    Random    random(5);
    AxiConfig config;
    config.ar_ready = 0.0;
    AxiMemory memory(random, config);
    AxiPins   pins;
    Log::clear();
    pins.bready = pins.rready = true;
    pins.arvalid = true; pins.arsize = 5; pins.arburst = 1; pins.araddr = 0x40;
    memory.clock(pins, 0, true);
    memory.clock(pins, 1, true);
    pins.araddr = 0x80;
    memory.clock(pins, 2, true);
    expect(Log::errors() > 0, "AR changed while stalled flagged");
  }

  // Read of bytes with a write outstanding, and two writes to one byte
  {
    Random    random(5);
    AxiConfig config;
    config.write_latency_min = config.write_latency_max = 50;
    AxiMemory memory(random, config);
    AxiPins   pins;
    Log::clear();
    pins.bready = pins.rready = true;
    memory.clock(pins, 0, true);
    pins.awvalid = true; pins.awid = 0; pins.awaddr = 0x2000; pins.awsize = 5; pins.awburst = 1;
    pins.wvalid = true; pins.wstrb = 0x0000000F; pins.wlast = true;
    memory.clock(pins, 1, true);
    pins.awvalid = false; pins.wvalid = false;
    pins.arvalid = true; pins.arid = 1; pins.araddr = 0x2000; pins.arsize = 5; pins.arburst = 1;
    memory.clock(pins, 2, true);
    expect(Log::errors() > 0, "read of an outstanding write flagged");
    Log::clear();
    pins.arvalid = false;
    pins.awvalid = true; pins.awid = 2; pins.wvalid = true; pins.wstrb = 0x000000F0;
    memory.clock(pins, 3, true);
    expect(Log::errors() == 0, "write to other bytes of the beat allowed");
    pins.wstrb = 0x00000001;
    memory.clock(pins, 4, true);
    expect(Log::errors() > 0, "second write to an outstanding byte flagged");
  }
  Log::set_quiet(false);
  if (failures == saved) printf("axi protocol checks: pass\n");
}

// ============================================================================
// Shader lanes
// ============================================================================

void shader_traffic() {
  Random       random(11);
  ShaderConfig config;
  config.ready = 0.5;
  config.lanes = 2;
  ShaderTags              tags;
  std::vector<ShaderLane> lanes;
  for (int lane = 0; lane < 2; lane++) lanes.emplace_back(lane, random, config, tags);
  ShaderPins pins[2];
  pins[0].rsp_ready = pins[1].rsp_ready = true;
  std::map<uint32_t, uint64_t> issued;
  uint32_t next_tag[2] = {0, 1};
  int      returned = 0;
  bool     timing_ok = true, lane_ok = true;
  uint64_t shortest = ~0ull, longest = 0;
  Log::clear();
  for (auto& lane : lanes) {
    lane.compute = [](int, const ShaderRequest& req, uint64_t) {
      ShaderResponse response{};
      response.depth[0] = req.x;
      return response;
    };
  }
  for (uint64_t now = 0; now < 20000; now++) {
    for (int lane = 0; lane < 2; lane++) {
      ShaderPins& pin  = pins[lane];
      ShaderPins  seen = pin;
      lanes[lane].clock(pin, now, true);
      if (seen.req_valid && seen.req_ready) {
        issued[seen.req.tag] = now;
        next_tag[lane] += 2;
      }
      if (seen.rsp_valid && seen.rsp_ready) {
        auto found = issued.find(seen.rsp.tag);
        if (found == issued.end() || seen.rsp.tag % 2 != static_cast<uint32_t>(lane)) {
          lane_ok = false;
        } else {
          uint64_t latency = now - found->second;
          shortest = std::min(shortest, latency);
          longest  = std::max(longest, latency);
          if (seen.rsp.depth[0] != (seen.rsp.tag & 0xFE)) timing_ok = false;
          issued.erase(found);
          returned++;
        }
      }
      bool free_tag = !issued.count(next_tag[lane] % 256) && now < 15000;
      if (!(seen.req_valid && !seen.req_ready)) {
        pin.req_valid = free_tag && random.chance(0.8);
        pin.req       = ShaderRequest{next_tag[lane] % 256, 3, (next_tag[lane] % 256) & 0xFE, 4, 1, 7};
      }
      pin.rsp_ready = true;
    }
  }
  expect(issued.empty() && returned > 1000, "shader returns every request");
  expect(lane_ok, "shader responses on the request's lane");
  expect(timing_ok, "shader response payload from the compute hook");
  expect(shortest >= 40, "shader latency at least 40");
  expect(Log::errors() == 0, "legal shader traffic raises no error");
  printf("shader latency seen %llu..%llu\n", static_cast<unsigned long long>(shortest),
         static_cast<unsigned long long>(longest));

  // Tag reuse and wrong lane
  Log::set_quiet(true);
  Log::clear();
  ShaderPins pin;
  pin.rsp_ready = true;
  lanes[0].clock(pin, 30000, true);
  pin.req_valid = true;
  pin.req_ready = true;
  pin.req       = ShaderRequest{8, 0, 0, 0, 1, 0};
  lanes[0].clock(pin, 30001, true);
  pin.req_ready = true;
  lanes[0].clock(pin, 30002, true);
  expect(Log::errors() > 0, "tag reuse in flight flagged");
  Log::clear();
  pin.req.tag   = 9;
  pin.req_ready = true;
  lanes[0].clock(pin, 30003, true);
  expect(Log::errors() > 0, "odd tag on lane 0 flagged");
  Log::set_quiet(false);
}

// ============================================================================
// Stream and APB drivers
// ============================================================================

void stream_and_apb() {
  Random       random(3);
  StreamDriver stream(random);
  stream.gap = 0.3;
  for (int index = 0; index < 100; index++) {
    StreamBeat beat;
    beat.data[0] = index;
    beat.last    = index == 99;
    stream.push(beat);
  }
  StreamPins pins;
  std::vector<uint32_t> seen;
  bool stable = true;
  uint32_t held = 0;
  bool stalled = false;
  for (uint64_t now = 0; now < 2000; now++) {
    if (stalled && (!pins.tvalid || pins.tdata[0] != held)) stable = false;
    if (pins.tvalid && pins.tready) seen.push_back(pins.tdata[0]);
    stalled = pins.tvalid && !pins.tready;
    held    = pins.tdata[0];
    stream.clock(pins, now, true);
    pins.tready = random.chance(0.5);
  }
  bool ordered = seen.size() == 100;
  for (size_t index = 0; ordered && index < seen.size(); index++) ordered = seen[index] == index;
  expect(ordered, "stream beats arrive in order");
  expect(stable, "stream beat held until accepted");

  ApbDriver apb(random);
  ApbPins   bus;
  std::map<uint32_t, uint32_t> registers;
  uint32_t  read_back = 0;
  int       waits     = 0;
  Log::clear();
  apb.write(0x40, 0x1234);
  apb.read(0x40, [&](uint32_t data, bool) { read_back = data; });
  apb.write(0x44, 5, true);
  for (uint64_t now = 0; now < 200; now++) {
    bus.pready  = false;
    bus.pslverr = false;
    if (bus.psel && bus.penable) {
      if (waits++ >= 3) {
        bus.pready  = true;
        waits       = 0;
        bus.pslverr = bus.paddr == 0x44;
        if (bus.pwrite) registers[bus.paddr] = bus.pwdata;
        bus.prdata = registers[bus.paddr];
      }
    }
    apb.clock(bus, now, true);
  }
  expect(apb.idle() && read_back == 0x1234, "apb write and read back");
  expect(Log::errors() == 0, "apb expected PSLVERR accepted");
}

}  // namespace

int main() {
  axi_traffic(32, false, 1);
  axi_traffic(16, true, 2);
  axi_checks();
  shader_traffic();
  stream_and_apb();
  printf("%s: %d failure(s)\n", failures ? "FAIL" : "PASS", failures);
  return failures ? 1 : 0;
}
