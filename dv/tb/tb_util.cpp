// ============================================================================
// tb_util.cpp : testbench error log
// ============================================================================

#include "tb_util.h"

#include <cstdio>

namespace tb {

int      Log::errors_      = 0;
int      Log::print_limit_ = 20;
uint64_t Log::cycle_       = 0;
bool     Log::quiet_       = false;

std::string format(const char* fmt, ...) {
  char    buffer[1024];
  va_list args;
  va_start(args, fmt);
  vsnprintf(buffer, sizeof buffer, fmt, args);
  va_end(args);
  return buffer;
}

void Log::error(const char* source, const std::string& message) {
  errors_++;
  if (errors_ <= print_limit_ && !quiet_) {
    printf("ERROR %-8s @%llu %s\n", source, static_cast<unsigned long long>(cycle_),
           message.c_str());
  } else if (errors_ == print_limit_ + 1 && !quiet_) {
    printf("ERROR %-8s further errors are counted only\n", source);
  }
}

void Log::note(const char* source, const std::string& message) {
  if (!quiet_) {
    printf("      %-8s @%llu %s\n", source, static_cast<unsigned long long>(cycle_),
           message.c_str());
  }
}

}  // namespace tb
