// Runner of a unit testbench's cases: --seed=N and --test=NAME
#pragma once

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <string>

// Each case runs on its own seed, base * 1000 plus its place in the list.
// Returns the exit status: 0 only when every case that ran passed.
template <typename Case, std::size_t N>
int run_unit_cases(int argc, char **argv, const Case (&tests)[N]) {
  uint64_t base_seed = 1;
  std::string only;
  for (int arg = 1; arg < argc; arg++) {
    std::string text = argv[arg];
    if (text.rfind("--seed=", 0) == 0) base_seed = std::strtoull(text.c_str() + 7, nullptr, 0);
    if (text.rfind("--test=", 0) == 0) only = text.substr(7);
  }

  int passed = 0;
  int failed = 0;
  uint64_t index = 0;
  for (const Case &test : tests) {
    index++;
    if (!only.empty() && only != test.name) continue;
    uint64_t seed = base_seed * 1000 + index;
    std::printf("%s (seed %llu)\n", test.name, static_cast<unsigned long long>(seed));
    std::fflush(stdout);
    int errors = test.run(seed);
    std::printf("%s %s\n", errors == 0 ? "PASS" : "FAIL", test.name);
    if (errors == 0) {
      passed++;
    } else {
      failed++;
    }
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
