#include <cstdio>
#include <cstring>

#include "top_tests.h"

int main(int argc, char** argv) {
  const char* name = nullptr;
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], "+test=", 6) == 0) name = argv[i] + 6;
  }
  for (const auto& entry : top::test_registry()) {
    if (name && entry.name == name) return entry.run(argc, argv);
  }
  std::printf("no top-level test named %s\nFAIL\n", name ? name : "(none given, use +test=NAME)");
  return 1;
}
