// ============================================================================
// tb_tests.h : top-level test and measurement registry
// ============================================================================

#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "tb_frame.h"
#include "tb_harness.h"

namespace tb {

struct TestContext {
  Harness& harness;
  Session& session;
  uint64_t seed;
};

using TestFunction = bool (*)(TestContext&);

struct TestEntry {
  const char*  name;
  TestFunction function;
  bool         measurement;
};

const std::vector<TestEntry>& tests();

extern std::string frame_files;

// Directed cases of the design review record
const std::vector<TestEntry>& review_tests();

// Random frames at tile edges, large and sparse frames
const std::vector<TestEntry>& random_tests();

// Figures reported beside the targets
const std::vector<TestEntry>& measure_tests();

// Directed cases for planted faults
const std::vector<TestEntry>& directed_tests();

// Register, interrupt, shader field and error rules of the specification
const std::vector<TestEntry>& rule_tests();

// Surfaces, frame sequencing and counters across passes
const std::vector<TestEntry>& pass_tests();

// ============================================================================
// Shared generators
// ============================================================================

hy_ref::Beat triangle(double x0, double y0, uint32_t z0, double x1, double y1, uint32_t z1,
                      double x2, double y2, uint32_t z2, uint32_t state);
hy_ref::Beat random_triangle(Random& random, const hy_ref::Desc& desc, double min_area,
                             double max_area, uint32_t state, double margin = 8.0);
hy_ref::StateWords random_state(Random& random, bool allow_late);
hy_ref::StateWords counter_state(Random& random, bool exact);
hy_ref::Frame      small_random_frame(Random& random, uint32_t width, uint32_t height, int triangles, int slot);
void               randomize_backpressure(Harness& harness);
bool               run_frames(TestContext& test, const std::vector<hy_ref::Frame>& frames,
                              double gap = 0.0, bool counters = false);
uint64_t           cycle_budget(const FrameCase& entry);

constexpr uint32_t FUNC_LESS   = 1;
constexpr uint32_t FUNC_EQUAL  = 2;
constexpr uint32_t FUNC_ALWAYS = 7;

uint32_t           depth(double value);
hy_ref::StateWords depth_state(uint32_t func, bool write);
hy_ref::StateWords over_state();
hy_ref::Beat       square_cover(double x, double y, double side, uint32_t z, uint32_t state);
hy_ref::Beat       random_inside(Random& random, double x0, double y0, double x1, double y1,
                                 uint32_t state);
void               shader_latency(Harness& harness, int low, int high);
uint64_t           shader_requests(const Harness& harness);
size_t             add_beat(hy_ref::Frame& frame, const hy_ref::Beat& beat);
bool               model_needs(const hy_ref::Frame& frame, const std::vector<size_t>& beats,
                               const char* what);
bool               model_differs(const hy_ref::Frame& frame, const hy_ref::Frame& other,
                                 const char* what);
uint64_t           read_register(Harness& harness, uint32_t address);
uint64_t           read_counter(Harness& harness, int counter);
bool               account_failed_writes(TestContext& test, int index);
void               expect_error_status(Harness& harness, uint32_t bit, uint32_t forbidden,
                                       const char* what);

}  // namespace tb
