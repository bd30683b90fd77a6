#include "../top_random.h"

TOP_TEST(top_random) {
  top::RandomRun run("top_random", "seed1", argc, argv);
  return run.run();
}
