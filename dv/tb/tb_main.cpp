// ============================================================================
// tb_main.cpp : top-level testbench entry point
// ============================================================================

#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <string>

#include "tb_tests.h"
#include "verilated.h"

using namespace tb;

namespace {

const char* plus_argument(int argc, char** argv, const char* name) {
  size_t length = strlen(name);
  for (int index = 1; index < argc; index++) {
    if (strncmp(argv[index], name, length) == 0) return argv[index] + length;
  }
  return nullptr;
}

std::vector<TestEntry> every_test() {
  std::vector<TestEntry> joined = tests();
  for (const auto* more : {&random_tests(), &measure_tests(), &directed_tests(), &rule_tests(), &pass_tests()}) {
    joined.insert(joined.end(), more->begin(), more->end());
  }
  return joined;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);

  if (plus_argument(argc, argv, "+list")) {
    for (const TestEntry& entry : every_test()) {
      printf("%s%s\n", entry.name, entry.measurement ? " (measurement)" : "");
    }
    return 0;
  }

  const char* name       = plus_argument(argc, argv, "+test=");
  const char* seed_text  = plus_argument(argc, argv, "+seed=");
  const char* trace_path = plus_argument(argc, argv, "+trace=");
  uint64_t    seed       = seed_text ? strtoull(seed_text, nullptr, 0) : 1;
  if (!name) {
    fprintf(stderr, "usage: %s +test=NAME [+seed=N] [+trace=FILE] [+axi_trace] [+stall=N] "
                    "[+shader_latency=MIN:MAX] [+check_on_hang] [+dump_frames=PREFIX] "
                    "[+frames=FILE,FILE] [+backpressure] [+list]\n", argv[0]);
    return 2;
  }

  const TestEntry*       chosen = nullptr;
  std::vector<TestEntry> entries = every_test();
  for (const TestEntry& entry : entries) {
    if (std::string(entry.name) == name) chosen = &entry;
  }
  if (!chosen) {
    fprintf(stderr, "unknown test %s\n", name);
    return 2;
  }

  // Every run starts the design from random register contents
  if (context->randReset() != 2) {
    fprintf(stderr, "FAIL %s: run with +verilator+rand+reset+2\n", name);
    return 1;
  }

  auto start = std::chrono::steady_clock::now();
  Harness harness(context.get(), seed * 0x9E3779B97F4A7C15ull + 17);
  Session session(harness);
  if (trace_path) harness.open_trace(trace_path);
  session.check_on_hang = plus_argument(argc, argv, "+check_on_hang") != nullptr;
  if (const char* prefix = plus_argument(argc, argv, "+dump_frames=")) session.dump_prefix = prefix;
  if (const char* files = plus_argument(argc, argv, "+frames=")) frame_files = files;
  harness.memory.trace = plus_argument(argc, argv, "+axi_trace") != nullptr;
  if (const char* latency = plus_argument(argc, argv, "+shader_latency=")) {
    int low = 40, high = 120;
    if (sscanf(latency, "%d:%d", &low, &high) == 2) {
      for (auto& lane : harness.lanes) {
        lane.config().latency_min = low;
        lane.config().latency_max = high;
      }
    }
  }
  if (const char* stall = plus_argument(argc, argv, "+stall=")) harness.stall_limit = strtoull(stall, nullptr, 0);
  harness.reset();

  if (plus_argument(argc, argv, "+backpressure")) randomize_backpressure(harness);
  TestContext test{harness, session, seed};
  bool        good = chosen->function(test);
  good           = good && Log::errors() == 0;
  double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
  printf("%s %s %s seed %llu: %llu clocks, %.1f s, %d error(s)\n", good ? "PASS" : "FAIL",
         build().name, name, static_cast<unsigned long long>(seed),
         static_cast<unsigned long long>(harness.now()), seconds, Log::errors());
  return good ? 0 : 1;
}
