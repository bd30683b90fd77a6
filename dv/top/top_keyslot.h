#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "dhk_model.h"
#include "top_keys.h"
#include "top_probe.h"
#include "top_software.h"

namespace top {

// KEYSLOT STORES
// Read straight from the macro models and the z flops of dhk_keyslot. The secret store holds
// word {slot, poly, w} of each share domain across six 256 x 32 macros, macro m holding bits
// 32m to 32m + 31. The public store is one 2048 x 39 macro, with region r from word 384r.
constexpr int KEYSLOTS = 4;
constexpr int SECRET_WORDS = 64;  // per slot and domain: 4 polynomials of 16 words
constexpr int SECRET_MACROS = 6;
constexpr int PUBLIC_REGION_STRIDE = 384;
constexpr int PUBLIC_REGION_WORDS = 360;  // t-hat, rho and H(ek)
constexpr int PUBLIC_WORDS = 2048;
constexpr int PUBLIC_BITS = 39;
constexpr int Z_WORDS = 8;

struct SlotImage {
  // Raw share words, by domain, word and macro
  std::array<std::vector<uint32_t>, 3> secret;
  std::vector<uint64_t> public_words;
  std::vector<uint64_t> spare_words;  // region words past H(ek), which no job writes
  std::array<std::array<uint32_t, Z_WORDS>, 3> z{};
  bool valid = false;
  uint32_t pset = 0;
  uint32_t policy = 0;

  // s-hat coefficient i of polynomial j, from the sum of the shares mod q.
  uint16_t s_hat(int j, int i) const {
    uint32_t sum = 0;
    for (int d = 0; d < 3; ++d) sum += share(d, j, i);
    return uint16_t(sum % dhk::Q);
  }

  uint16_t share(int d, int j, int i) const {
    int word = j * 16 + i / 16;
    int bit = (i % 16) * 12;
    uint32_t value = 0;
    for (int b = 0; b < 12; ++b) {
      int at = bit + b;
      value |= ((secret[size_t(d)][size_t(word * SECRET_MACROS + at / 32)] >> (at % 32)) & 1u) << b;
    }
    return uint16_t(value);
  }

  // Key words that are not zero, per store. The spare region words are not counted.
  struct Count {
    size_t secret = 0, pub = 0, z = 0;
    size_t total() const { return secret + pub + z; }
  };

  Count nonzero() const {
    Count count;
    for (const auto& domain : secret) count.secret += nonzero_words(domain);
    count.pub = nonzero_words(public_words);
    for (const auto& domain : z) count.z += nonzero_words(domain);
    return count;
  }

  bool all_zero() const { return nonzero().total() == 0; }
  size_t spare_nonzero() const { return nonzero_words(spare_words); }

  // Every stored word, spare region words included, is the same.
  bool same_storage(const SlotImage& other) const {
    return secret == other.secret && public_words == other.public_words && spare_words == other.spare_words &&
           z == other.z;
  }

  // Non-zero words per store, for failure messages.
  std::string census() const {
    Count count = nonzero();
    int first_public = -1;
    for (size_t i = 0; i < public_words.size() && first_public < 0; ++i) {
      if (public_words[i]) first_public = int(i);
    }
    char text[200];
    std::snprintf(text, sizeof text,
                  "valid %d set %u policy %u, non-zero words: s-hat %zu, public %zu (first at %d), z %zu", valid, pset,
                  policy, count.secret, count.pub, first_public, count.z);
    return text;
  }

  uint32_t z_word(int w) const { return z[0][size_t(w)] ^ z[1][size_t(w)] ^ z[2][size_t(w)]; }

 private:
  template <typename Words>
  static size_t nonzero_words(const Words& words) {
    return size_t(std::count_if(words.begin(), words.end(), [](auto w) { return w != 0; }));
  }
};

class KeyslotImage {
 public:
  explicit KeyslotImage(const Signals& signals) {
    std::vector<std::string> scopes =
        signals.scopes_with({"i_cmd_valid", "i_abort_zeroize", "o_zeroize_busy", "o_sweep_done"});
    if (scopes.size() != 1) return;
    unit_ = scopes.front();
    for (const auto& ref : signals.all()) {
      if (!under_scope(ref.scope, unit_)) continue;
      if (ref.name == "mem" && ref.bits == 32 && ref.bytes == 256 * 4) {
        int domain = generate_index(ref.scope, "g_domain");
        int macro = generate_index(ref.scope, "g_macro");
        if (domain >= 0 && domain < 3 && macro >= 0 && macro < SECRET_MACROS) {
          secret_[size_t(domain * SECRET_MACROS + macro)] = ref;
        }
      } else if (ref.name == "mem" && ref.bits == PUBLIC_BITS && ref.bytes == PUBLIC_WORDS * 8) {
        public_ = ref;
      } else if (ref.name == "z_r" && ref.bits == 3 * KEYSLOTS * Z_WORDS * 32) {
        z_ = ref;
      }
    }
    zeroize_busy_ = signals.find(unit_, "o_zeroize_busy");
    sweep_done_ = signals.find(unit_, "o_sweep_done");
    slot_valid_ = signals.find(unit_, "o_slot_valid");
    slot_pset_ = signals.find(unit_, "o_slot_pset");
    slot_policy_ = signals.find(unit_, "o_slot_policy");
  }

  bool found() const {
    for (const auto& ref : secret_) {
      if (!ref.found()) return false;
    }
    return public_.found() && z_.found() && zeroize_busy_.found() && sweep_done_.found() && slot_valid_.found() &&
           slot_pset_.found() && slot_policy_.found();
  }

  const std::string& scope() const { return unit_; }
  bool zeroize_busy() const { return zeroize_busy_.value() != 0; }
  bool sweep_done() const { return sweep_done_.value() != 0; }

  SlotImage slot(int s) const {
    SlotImage image;
    for (int d = 0; d < 3; ++d) {
      image.secret[size_t(d)].assign(size_t(SECRET_WORDS * SECRET_MACROS), 0);
      for (int w = 0; w < SECRET_WORDS; ++w) {
        for (int m = 0; m < SECRET_MACROS; ++m) {
          const uint32_t* mem = reinterpret_cast<const uint32_t*>(secret_[size_t(d * SECRET_MACROS + m)].data);
          image.secret[size_t(d)][size_t(w * SECRET_MACROS + m)] = mem[s * SECRET_WORDS + w];
        }
      }
    }
    const uint64_t* pub = reinterpret_cast<const uint64_t*>(public_.data);
    const uint64_t* region = pub + s * PUBLIC_REGION_STRIDE;
    image.public_words.assign(region, region + PUBLIC_REGION_WORDS);
    image.spare_words.assign(region + PUBLIC_REGION_WORDS, region + PUBLIC_REGION_STRIDE);
    const uint32_t* z = reinterpret_cast<const uint32_t*>(z_.data);
    for (int d = 0; d < 3; ++d) {
      for (int w = 0; w < Z_WORDS; ++w) image.z[size_t(d)][size_t(w)] = z[(d * KEYSLOTS + s) * Z_WORDS + w];
    }
    image.valid = (slot_valid_.value() >> s) & 1u;
    image.pset = uint32_t(slot_pset_.value() >> (2 * s)) & 3u;
    image.policy = (slot_policy_.value() >> s) & 1u;
    return image;
  }

  std::array<SlotImage, KEYSLOTS> all() const {
    std::array<SlotImage, KEYSLOTS> out;
    for (int s = 0; s < KEYSLOTS; ++s) out[size_t(s)] = slot(s);
    return out;
  }

 private:
  std::string unit_;
  std::array<SignalRef, 3 * SECRET_MACROS> secret_{};
  SignalRef public_;
  SignalRef z_;
  SignalRef zeroize_busy_;
  SignalRef sweep_done_;
  SignalRef slot_valid_;
  SignalRef slot_pset_;
  SignalRef slot_policy_;
};

// A slot against a model key: s-hat from the dk reduced mod q, t-hat, rho, H(ek) and z.
// Returns an empty string when it matches, else the first difference.
inline std::string slot_matches_key(const SlotImage& image, const ModelKey& key) {
  const dhk::Params p = dhk::params(key.pset);
  const Bytes& dk = key.pair.dk;
  char text[160];
  for (int j = 0; j < p.k; ++j) {
    dhk::Poly s = dhk::byte_decode(Bytes(dk.begin() + 384 * j, dk.begin() + 384 * (j + 1)), 12);
    for (int i = 0; i < 256; ++i) {
      if (image.s_hat(j, i) != s[size_t(i)]) {
        std::snprintf(text, sizeof text, "s-hat[%d][%d] is %u, the key has %u", j, i, image.s_hat(j, i), s[size_t(i)]);
        return text;
      }
      for (int d = 0; d < 3; ++d) {
        if (image.share(d, j, i) >= dhk::Q) {
          std::snprintf(text, sizeof text, "share %d of s-hat[%d][%d] is %u, not below q", d, j, i,
                        image.share(d, j, i));
          return text;
        }
      }
    }
    size_t ek_at = dk_ek_offset(key.pset) + size_t(384 * j);
    for (int i = 0; i < 256; ++i) {
      uint64_t word = image.public_words[size_t(86 * j + i / 3)];
      uint16_t stored = uint16_t((word >> (12 * (i % 3))) & 0xFFF);
      uint16_t expected = get12(dk, ek_at, size_t(i));
      if (stored != expected) {
        std::snprintf(text, sizeof text, "t-hat[%d][%d] is %u, the key has %u", j, i, stored, expected);
        return text;
      }
    }
  }
  size_t rho_at = dk_ek_offset(key.pset) + size_t(384 * p.k);
  size_t hash_at = dk_hash_offset(key.pset);
  size_t z_at = hash_at + 32;
  for (int w = 0; w < 8; ++w) {
    if (uint32_t(image.public_words[size_t(344 + w)]) != le32(dk, rho_at + size_t(4 * w))) return "rho differs";
    if (uint32_t(image.public_words[size_t(352 + w)]) != le32(dk, hash_at + size_t(4 * w))) return "H(ek) differs";
    if (image.z_word(w) != le32(dk, z_at + size_t(4 * w))) return "z differs";
  }
  if (!image.valid) return "valid bit clear";
  if (image.pset != uint32_t(key.pset)) return "parameter set differs";
  return "";
}

// The s-hat sharing of a slot in use is refreshed, so only its values are compared. Every other
// word must be bit for bit the same.
inline std::string slot_same(const SlotImage& before, const SlotImage& after, bool refreshed) {
  char text[120];
  if (before.valid != after.valid || before.pset != after.pset || before.policy != after.policy) {
    std::snprintf(text, sizeof text, "metadata valid %d set %u policy %u became %d %u %u", before.valid, before.pset,
                  before.policy, after.valid, after.pset, after.policy);
    return text;
  }
  if (before.public_words != after.public_words) return "public words changed";
  if (refreshed) {
    for (int j = 0; j < 4; ++j) {
      for (int i = 0; i < 256; ++i) {
        if (before.s_hat(j, i) != after.s_hat(j, i)) {
          std::snprintf(text, sizeof text, "s-hat[%d][%d] value changed", j, i);
          return text;
        }
      }
    }
    for (int w = 0; w < Z_WORDS; ++w) {
      if (before.z_word(w) != after.z_word(w)) return "z value changed";
    }
  } else {
    if (before.secret != after.secret) return "s-hat share words changed";
    if (before.z != after.z) return "z share words changed";
  }
  return "";
}

}  // namespace top
