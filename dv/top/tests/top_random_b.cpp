#include "../top_random.h"

TOP_TEST(top_random_b) {
  top::RandomRun run("top_random_b", "seed2", argc, argv);
  return run.run();
}
