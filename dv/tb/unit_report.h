#pragma once

#include <cstdarg>
#include <cstdint>
#include <cstdio>

// ERRORS OF A UNIT TESTBENCH
// Every error is counted, and the first max_printed are printed with the
// cycle in which they were found.
struct Report {
  uint64_t now = 0;
  int errors = 0;
  int max_printed = 30;

  void error(const char *fmt, ...) {
    errors++;
    if (errors > max_printed) return;
    char text[512];
    va_list args;
    va_start(args, fmt);
    std::vsnprintf(text, sizeof text, fmt, args);
    va_end(args);
    std::printf("  ERROR cycle %llu: %s\n", static_cast<unsigned long long>(now), text);
  }
};
