#pragma once

#include <string>
#include <vector>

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

}  // namespace top

#define TOP_TEST(name)                                                     \
  static int name##_main(int argc, char** argv);                           \
  static const top::TestRegistration name##_registration(#name, name##_main); \
  static int name##_main(int argc, char** argv)
