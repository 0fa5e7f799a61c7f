#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <exception>
#include <string>
#include <vector>

#include "bench.h"

namespace {

struct TestEntry {
  const char *name;
  TestFn fn;
};

std::vector<TestEntry> &registry() {
  static std::vector<TestEntry> tests;
  return tests;
}

// Bound for a test that sets none of its own, about 40 s of simulated clk
const uint64_t kDefaultWatchdog = 400000000ull;

int usage() {
  std::fprintf(stderr,
               "usage: pmr_tb --test NAME --seed N [--quick] "
               "[--set KEY=VALUE ...]\n"
               "       pmr_tb --list\n");
  return 1;
}

}  // namespace

TestReg::TestReg(const char *name, TestFn fn) {
  registry().push_back({name, fn});
}

double TestArgs::number(const std::string &key, double fallback) const {
  asked[key] = true;
  auto found = settings.find(key);
  if (found == settings.end()) return fallback;
  char *end = nullptr;
  double value = std::strtod(found->second.c_str(), &end);
  if (end == found->second.c_str() || *end != '\0') {
    std::printf("ERROR setting %s=%s is not a number\n", key.c_str(),
                found->second.c_str());
    std::exit(1);
  }
  return value;
}

int main(int argc, char **argv) {
  TestArgs args;
  bool list = false;
  for (int i = 1; i < argc; i++) {
    if (!std::strcmp(argv[i], "--list")) {
      list = true;
    } else if (!std::strcmp(argv[i], "--quick")) {
      args.quick = true;
    } else if (!std::strcmp(argv[i], "--test") && i + 1 < argc) {
      args.name = argv[++i];
    } else if (!std::strcmp(argv[i], "--seed") && i + 1 < argc) {
      args.seed = std::strtoull(argv[++i], nullptr, 0);
    } else if (!std::strcmp(argv[i], "--set") && i + 1 < argc) {
      std::string item = argv[++i];
      size_t equal = item.find('=');
      if (equal == std::string::npos || equal == 0) return usage();
      args.settings[item.substr(0, equal)] = item.substr(equal + 1);
    } else {
      return usage();
    }
  }

  if (list) {
    for (const TestEntry &test : registry()) std::printf("%s\n", test.name);
    return 0;
  }
  if (args.name.empty()) return usage();

  const TestEntry *found = nullptr;
  for (const TestEntry &test : registry())
    if (args.name == test.name) found = &test;
  if (!found) {
    std::printf("FAIL %s %llu (unknown test)\n", args.name.c_str(),
                static_cast<unsigned long long>(args.seed));
    return 1;
  }

  // RUN
  pmr_set_watchdog(kDefaultWatchdog);
  int errors = 0;
  try {
    errors = found->fn(args);
  } catch (const WatchdogHit &) {
    std::printf("ERROR watchdog ended the test\n");
    errors = 1;
  } catch (const std::exception &problem) {
    std::printf("ERROR exception: %s\n", problem.what());
    errors = 1;
  }

  for (const auto &setting : args.settings)
    if (!args.asked.count(setting.first)) {
      std::printf("ERROR setting %s is not taken by test %s\n",
                  setting.first.c_str(), args.name.c_str());
      errors++;
    }

  if (static_cast<unsigned>(errors) < pmr_total_errors())
    errors = static_cast<int>(pmr_total_errors());
  if (errors == 0) {
    std::printf("PASS %s %llu\n", args.name.c_str(),
                static_cast<unsigned long long>(args.seed));
    return 0;
  }
  std::printf("FAIL %s %llu (%d errors)\n", args.name.c_str(),
              static_cast<unsigned long long>(args.seed), errors);
  return 1;
}
