#pragma once

#include <algorithm>
#include <chrono>
#include <cstdio>
#include <cstring>
#include <string>
#include <utility>
#include <vector>

#include "tb_check.h"

namespace top {

// Every top-level test links into one simulator and is picked by +test=NAME.
struct TestEntry {
  std::string name;
  int (*run)(int argc, char** argv);
};

inline std::vector<TestEntry>& test_registry() {
  static std::vector<TestEntry> registry;
  return registry;
}

struct TestRegistration {
  TestRegistration(const char* name, int (*run)(int, char**)) { test_registry().push_back({name, run}); }
};

// NAMED CASES
// Each case's wall time goes to the log just ahead of its verdict line.
struct CaseClock {
  std::string name;
  std::chrono::steady_clock::time_point start;
  bool open = false;
};

inline CaseClock& case_clock() {
  static CaseClock clock;
  return clock;
}

inline std::chrono::steady_clock::time_point& test_start() {
  static std::chrono::steady_clock::time_point start = std::chrono::steady_clock::now();
  return start;
}

inline void print_case_time() {
  CaseClock& clock = case_clock();
  if (!clock.open) return;
  double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - clock.start).count();
  std::printf("wall time %s: %.2f s\n", clock.name.c_str(), seconds);
  clock.open = false;
}

// Closes the open case of the test, if any, and opens the next one.
inline void begin_case(const std::string& test, const std::string& name) {
  test_start();
  print_case_time();
  tb::begin_case(test, name);
  case_clock() = {test + ":" + name, std::chrono::steady_clock::now(), true};
}

// CASE SELECTION
// +cases=TEXT keeps the cases whose name contains TEXT. +shard=K/N then keeps every Nth case
// from case K, so that N processes share one matrix.
template <typename Case, typename Name>
std::vector<Case> select_cases(std::vector<Case> cases, int argc, char** argv, Name name) {
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], "+cases=", 7) != 0) continue;
    std::string text = argv[i] + 7;
    cases.erase(std::remove_if(cases.begin(), cases.end(),
                               [&](const Case& c) { return name(c).find(text) == std::string::npos; }),
                cases.end());
  }
  for (int i = 1; i < argc; ++i) {
    unsigned shard = 0, shards = 1;
    if (std::sscanf(argv[i], "+shard=%u/%u", &shard, &shards) != 2 || shards == 0) continue;
    std::vector<Case> part;
    for (size_t k = shard; k < cases.size(); k += shards) part.push_back(cases[k]);
    cases = part;
  }
  return cases;
}

template <typename Case>
std::vector<Case> select_cases(std::vector<Case> cases, int argc, char** argv) {
  return select_cases(std::move(cases), argc, argv, [](const Case& c) { return c.name(); });
}

inline int finish(const char* name, long checks) {
  print_case_time();
  double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - test_start()).count();
  std::printf("wall time %s: %.2f s from the first case\n", name, seconds);
  return tb::finish(name, checks);
}

}  // namespace top

#define TOP_TEST(name)                                                     \
  static int name##_main(int argc, char** argv);                           \
  static const top::TestRegistration name##_registration(#name, name##_main); \
  static int name##_main(int argc, char** argv)
