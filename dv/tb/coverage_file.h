#pragma once

#include <atomic>
#include <cstdio>
#include <cstdlib>
#include <string>

#include <unistd.h>

#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

// Each context writes its own file into PMR_COVERAGE_DIR, because a test can
// build several benches and the counts of one context die with it.
inline void pmr_write_coverage(VerilatedContext *context) {
#if VM_COVERAGE
  static std::atomic<unsigned> count{0};
  const char *folder = std::getenv("PMR_COVERAGE_DIR");
  if (!folder || !*folder) return;
  std::string path = std::string(folder) + "/" + std::to_string(getpid()) + "_" +
                     std::to_string(count++) + ".dat";
  context->coveragep()->write(path);
#else
  (void)context;
#endif
}
