#pragma once

#include <string>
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
// Closes the open case of the test, if any, and opens the next one.
inline void begin_case(const std::string& test, const std::string& name) { tb::begin_case(test, name); }

}  // namespace top

#define TOP_TEST(name)                                                     \
  static int name##_main(int argc, char** argv);                           \
  static const top::TestRegistration name##_registration(#name, name##_main); \
  static int name##_main(int argc, char** argv)
