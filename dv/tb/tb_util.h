// ============================================================================
// tb_util.h : testbench random source, error log and bit helpers
// ============================================================================

#pragma once

#include <cstdarg>
#include <cstdint>
#include <random>
#include <string>

namespace tb {

// ============================================================================
// Random source
// ============================================================================

class Random {
 public:
  explicit Random(uint64_t seed = 1) : engine_(seed) {}

  void     seed(uint64_t value) { engine_.seed(value); }
  uint64_t next() { return engine_(); }
  uint32_t below(uint32_t bound) { return bound ? static_cast<uint32_t>(engine_() % bound) : 0; }
  int64_t  range(int64_t low, int64_t high) {
    return low + static_cast<int64_t>(engine_() % static_cast<uint64_t>(high - low + 1));
  }
  bool     chance(double probability) { return real() < probability; }
  double   real() { return static_cast<double>(engine_() >> 11) * (1.0 / 9007199254740992.0); }

 private:
  std::mt19937_64 engine_;
};

// ============================================================================
// Error log
// ============================================================================

std::string format(const char* fmt, ...) __attribute__((format(printf, 1, 2)));

class Log {
 public:
  static void     error(const char* source, const std::string& message);
  static void     note(const char* source, const std::string& message);
  static int      errors() { return errors_; }
  static void     clear() { errors_ = 0; }
  static void     set_cycle(uint64_t cycle) { cycle_ = cycle; }
  static uint64_t cycle() { return cycle_; }
  static void     set_print_limit(int limit) { print_limit_ = limit; }
  static void     set_quiet(bool quiet) { quiet_ = quiet; }

 private:
  static int      errors_;
  static int      print_limit_;
  static uint64_t cycle_;
  static bool     quiet_;
};

// ============================================================================
// Bit fields of little-endian word arrays
// ============================================================================

inline uint64_t get_field(const uint32_t* words, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; bit++) {
    int position = lsb + bit;
    value |= static_cast<uint64_t>((words[position >> 5] >> (position & 31)) & 1u) << bit;
  }
  return value;
}

inline void set_field(uint32_t* words, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; bit++) {
    int      position = lsb + bit;
    uint32_t mask     = 1u << (position & 31);
    if ((value >> bit) & 1u) {
      words[position >> 5] |= mask;
    } else {
      words[position >> 5] &= ~mask;
    }
  }
}

}  // namespace tb
