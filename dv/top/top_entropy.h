#pragma once

#include <array>
#include <cstdint>
#include <vector>

namespace top {

using Bytes = std::vector<uint8_t>;

constexpr size_t RESEED_WORDS = 10;
constexpr size_t SEED_WORDS = 8;
constexpr int SHARES = 3;

// SEEDS FROM THE ENTROPY LOG
// Ten reseed words, then one share group per domain with a discarded word between groups.
// A group holds every seed of the job, d before z, eight words each.
struct SeedDraw {
  std::vector<std::array<Bytes, SHARES>> shares;  // [seed][share]
  std::vector<Bytes> seeds;                        // XOR of the three shares
  bool complete = false;                           // every word of the job was taken
};

inline size_t seed_job_words(int seeds) { return RESEED_WORDS + size_t(SHARES) * SEED_WORDS * size_t(seeds) + 2; }

// Words past the end of the log are read as zero, so a job cut short by an entropy
// fault still gives the seeds of the words it took.
inline SeedDraw draw_seeds(const std::vector<uint32_t>& words, size_t first, int seeds) {
  SeedDraw draw;
  draw.complete = words.size() >= first + seed_job_words(seeds);
  draw.shares.assign(size_t(seeds), {Bytes(32, 0), Bytes(32, 0), Bytes(32, 0)});
  draw.seeds.assign(size_t(seeds), Bytes(32, 0));
  size_t group_words = SEED_WORDS * size_t(seeds);
  for (int share = 0; share < SHARES; ++share) {
    size_t group = first + RESEED_WORDS + size_t(share) * (group_words + 1);
    for (int seed = 0; seed < seeds; ++seed) {
      for (size_t j = 0; j < SEED_WORDS; ++j) {
        size_t at = group + size_t(seed) * SEED_WORDS + j;
        uint32_t word = at < words.size() ? words[at] : 0;
        for (size_t b = 0; b < 4; ++b) {
          uint8_t value = uint8_t(word >> (8 * b));
          draw.shares[size_t(seed)][size_t(share)][4 * j + b] = value;
          draw.seeds[size_t(seed)][4 * j + b] ^= value;
        }
      }
    }
  }
  return draw;
}

}  // namespace top
