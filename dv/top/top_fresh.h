#pragma once

#include <array>
#include <cstdint>
#include <cstring>
#include <string>
#include <vector>

#include "top_probe.h"

namespace top {

// FRESH BITS
// Bits drawn by each consumer of dhk_rng, counted from the sequencer's allocation and the
// consumer's own random input, never from inside dhk_rng. The widths and the chunk rules
// are those of the dhk_rng unit document.
class FreshBits {
 public:
  enum Consumer { MKECCAK, PAMS, DECODE, CBD, KEYSLOT, RESIDUES, CBD_RESIDUES, CONSUMERS };
  static constexpr const char* NAMES[CONSUMERS] = {"dhk_mkeccak", "dhk_pams",         "dhk_decode",
                                                   "dhk_cbd",     "dhk_keyslot",      "residue chunks",
                                                   "CBD residue chunks"};
  static constexpr uint64_t WIDTHS[CONSUMERS] = {600, 117, 114, 12, 64, 4 * 12, 12 * 12};

  // Bit of each register consumer in rand_alloc_t, most significant field first
  static constexpr int ALLOC_BITS[5] = {7, 6, 5, 4, 3};

  // RNG_RESEED fills both residue buffers after the warm-up, 44 cycles of residue chunks of
  // which the first 18 also carry CBD chunks. These bits reach no consumer input.
  static constexpr uint64_t FILL_CYCLES = 44;
  static constexpr uint64_t FILL_CBD_CYCLES = 18;
  static constexpr uint64_t BLOCK_BITS = 64;
  static constexpr uint64_t INSTANCE_BITS = 384;

  FreshBits(const Signals& signals, const std::string& seq_scope) {
    if (!seq_scope.empty()) alloc_ = signals.find(seq_scope, "o_rand_alloc");
    bind(signals, MKECCAK, {"i_seed", "o_key_low", "o_key_high", "o_rand_req", "i_rand"});
    bind(signals, PAMS, {"i_key_prime", "i_key_bar", "i_code", "i_rand"});
    bind(signals, DECODE, {"o_bit_valid", "o_bit", "o_msg_valid", "o_msg", "i_rand"});
    bind(signals, CBD, {"i_lane_valid", "i_lane", "i_bit_valid", "i_res", "i_rand"});
    bind(signals, KEYSLOT, {"o_s_valid", "i_key_valid", "i_res", "i_rand"});
  }

  bool found() const {
    if (!alloc_.found()) return false;
    for (int c = 0; c < 5; ++c) {
      if (!inputs_[size_t(c)].found()) return false;
    }
    return true;
  }

  std::string missing() const {
    std::string out = alloc_.found() ? "" : " o_rand_alloc";
    for (int c = 0; c < 5; ++c) {
      if (!inputs_[size_t(c)].found()) out += std::string(" ") + NAMES[c];
    }
    return out;
  }

  // Per job
  std::array<uint64_t, CONSUMERS> bits{};
  uint64_t keystream_bits = 0;  // blocks of both instances that the allocations advance
  long unallocated_loads = 0;   // a consumer input took a new non-zero value without its allocation

  void clear() {
    bits.fill(0);
    keystream_bits = 0;
    unallocated_loads = 0;
    cbd_second_ = false;
    previous_alloc_ = 0;
    snapshot();
  }

  uint64_t total() const {
    uint64_t sum = 0;
    for (uint64_t b : bits) sum += b;
    return sum;
  }

  static uint64_t fill_loaded() { return FILL_CYCLES * WIDTHS[RESIDUES] + FILL_CBD_CYCLES * WIDTHS[CBD_RESIDUES]; }

  static uint64_t fill_generated() {
    return FILL_CBD_CYCLES * advanced(WIDTHS[RESIDUES] + WIDTHS[CBD_RESIDUES]) +
           (FILL_CYCLES - FILL_CBD_CYCLES) * advanced(WIDTHS[RESIDUES]);
  }

  // Called once a cycle with the clock low. A register allocated in cycle t shows its new
  // value in cycle t + 1.
  void step() {
    if (!found()) return;
    for (int c = 0; c < 5; ++c) {
      const SignalRef& input = inputs_[size_t(c)];
      std::vector<uint8_t>& before = last_[size_t(c)];
      bool changed = std::memcmp(input.data, before.data(), before.size()) != 0;
      bool zero = true;
      for (size_t i = 0; i < input.bytes; ++i) zero = zero && input.data[i] == 0;
      bool allocated = (previous_alloc_ >> ALLOC_BITS[c] & 1) != 0;
      if (changed && !zero && !allocated) ++unallocated_loads;
    }
    snapshot();

    uint64_t alloc = alloc_.value();
    uint64_t width = 0;
    for (int c = 0; c < 5; ++c) {
      if (alloc >> ALLOC_BITS[c] & 1) {
        bits[size_t(c)] += WIDTHS[c];
        width += WIDTHS[c];
      }
    }
    if ((alloc >> 1 & 3) != 0) {
      bits[RESIDUES] += WIDTHS[RESIDUES];
      width += WIDTHS[RESIDUES];
    }
    bool cbd_draw = (alloc & 1) != 0;
    if (cbd_draw || cbd_second_) {
      bits[CBD_RESIDUES] += WIDTHS[CBD_RESIDUES];
      width += WIDTHS[CBD_RESIDUES];
    }
    cbd_second_ = cbd_draw;
    keystream_bits += advanced(width);
    previous_alloc_ = alloc;
  }

 private:
  // Keystream bits that the two instances produce for a cycle that allocates `width` bits.
  static uint64_t advanced(uint64_t width) {
    uint64_t a = width < INSTANCE_BITS ? width : INSTANCE_BITS;
    uint64_t b = width > INSTANCE_BITS ? width - INSTANCE_BITS : 0;
    return BLOCK_BITS * ((a + BLOCK_BITS - 1) / BLOCK_BITS + (b + BLOCK_BITS - 1) / BLOCK_BITS);
  }

  void bind(const Signals& signals, Consumer consumer, const std::vector<std::string>& ports) {
    std::string scope = signals.outermost_scope(ports);
    if (scope.empty()) return;
    inputs_[size_t(consumer)] = signals.find(scope, "i_rand");
    const SignalRef& input = inputs_[size_t(consumer)];
    last_[size_t(consumer)].assign(input.data, input.data + input.bytes);
  }

  void snapshot() {
    for (int c = 0; c < 5; ++c) {
      const SignalRef& input = inputs_[size_t(c)];
      if (input.found()) last_[size_t(c)].assign(input.data, input.data + input.bytes);
    }
  }

  SignalRef alloc_;
  std::array<SignalRef, 5> inputs_{};
  std::array<std::vector<uint8_t>, 5> last_{};
  uint64_t previous_alloc_ = 0;
  bool cbd_second_ = false;
};

}  // namespace top
