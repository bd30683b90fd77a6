#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

#include "dhk_model.h"
#include "top_boundary.h"
#include "top_probe.h"

namespace top {

// POLY BANKS
// The slot RAMs of the three dhk_poly engines, read when a transform has written its last word.
// u-hat and r-hat never leave dhk_poly, so this is where they are compared.
class PolyBanks {
 public:
  static constexpr int ENGINES = 3;
  static constexpr int SLOTS = 8;
  static constexpr int WORDS = 64;
  static constexpr uint64_t OP_NTT = 0;
  static constexpr uint64_t OP_INTT = 1;
  static constexpr uint64_t TRANSFORM_LATENCY = 460;  // POLY_NTT and POLY_INTT

  struct Transform {
    uint64_t op = 0;
    int slot = 0;
    std::array<dhk::Poly, ENGINES> copies{};  // engine i holds share i, or a copy of public data
    dhk::Poly sum{};                          // shares recombined mod q
    long range_errors = 0;                    // engine words at or above q
  };

  PolyBanks(const Signals& signals, const std::string& poly_scope) {
    if (poly_scope.empty()) return;
    cmd_valid_ = signals.find(poly_scope, "i_cmd_valid");
    cmd_ = signals.find(poly_scope, "i_cmd");
    for (const auto& ref : signals.all()) {
      if (ref.name != "mem" || !under_scope(ref.scope, poly_scope)) continue;
      int engine = generate_index(ref.scope, "g_engine");
      int slot = generate_index(ref.scope, "g_slot");
      if (engine < 0 || engine >= ENGINES || slot < 0 || slot >= SLOTS || ref.bytes != 8 * WORDS) continue;
      rams_[size_t(engine)][size_t(slot)] = ref;
      ++rams_found_;
    }
  }

  bool found() const { return cmd_valid_.found() && cmd_.found() && rams_found_ == ENGINES * SLOTS; }
  int rams_found() const { return rams_found_; }

  std::vector<Transform> transforms;

  void clear() {
    transforms.clear();
    pending_.clear();
  }

  // Called once a cycle with the clock low, so a command on i_cmd is in its cycle 0.
  void step() {
    if (!found()) return;
    for (auto it = pending_.begin(); it != pending_.end();) {
      if (++it->age == TRANSFORM_LATENCY) {
        transforms.push_back(read(it->op, it->slot));
        it = pending_.erase(it);
      } else {
        ++it;
      }
    }
    if (!cmd_valid_.value()) return;
    uint64_t op = field(cmd_, 15, 4);
    if (op == OP_NTT || op == OP_INTT) pending_.push_back({op, int(field(cmd_, 12, 3)), 0});
  }

  Transform read(uint64_t op, int slot) const {
    Transform out;
    out.op = op;
    out.slot = slot;
    for (int engine = 0; engine < ENGINES; ++engine) {
      const SignalRef& ram = rams_[size_t(engine)][size_t(slot)];
      for (int index = 0; index < dhk::N; ++index) {
        uint16_t value = uint16_t(field(ram, size_t(64 * (index / 4) + 16 * (index % 4)), 16));
        if (value >= dhk::Q) ++out.range_errors;
        out.copies[size_t(engine)][size_t(index)] = value;
      }
    }
    for (int index = 0; index < dhk::N; ++index) {
      int sum = 0;
      for (int engine = 0; engine < ENGINES; ++engine) sum += out.copies[size_t(engine)][size_t(index)];
      out.sum[size_t(index)] = uint16_t(sum % dhk::Q);
    }
    return out;
  }

  // Shares of a slot as they stand, recombined, with the engine words at or above q added to the count.
  dhk::Poly recombined(int slot, long& range_errors) const {
    Transform now = read(OP_NTT, slot);
    range_errors += now.range_errors;
    return now.sum;
  }

  // A public multiplicand such as u-hat is held as the same copy in every engine.
  bool has_public(const dhk::Poly& poly, uint64_t op) const {
    for (const Transform& t : transforms) {
      if (t.op == op && t.copies[0] == poly && t.copies[1] == poly && t.copies[2] == poly) return true;
    }
    return false;
  }

  bool has_shared(const dhk::Poly& poly, uint64_t op) const {
    for (const Transform& t : transforms) {
      if (t.op == op && t.sum == poly) return true;
    }
    return false;
  }

  long range_errors() const {
    long total = 0;
    for (const Transform& t : transforms) total += t.range_errors;
    return total;
  }

 private:
  struct Pending {
    uint64_t op;
    int slot;
    uint64_t age;
  };

  SignalRef cmd_valid_, cmd_;
  std::array<std::array<SignalRef, SLOTS>, ENGINES> rams_{};
  int rams_found_ = 0;
  std::vector<Pending> pending_;
};

// COMPARISON LANE
// The lane result of every coefficient and the match bit of dhk_pams, both Boolean-shared.
class LaneProbe {
 public:
  LaneProbe(const Signals& signals) {
    std::vector<std::string> scopes = signals.scopes_with({"i_key_prime", "i_key_bar", "i_code", "o_key_valid"});
    if (scopes.size() != 1) return;
    scope = scopes.front();
    lane_valid_ = signals.find(scope, "lane_valid");
    lane_match_ = signals.find(scope, "lane_match");
    match_ = signals.find(scope, "match_r");
    key_valid_ = signals.find(scope, "o_key_valid");
  }

  std::string scope;
  std::vector<bool> results;  // recombined lane results, in stream order
  std::vector<bool> matches;  // recombined match bit, one per o_key_valid

  bool found() const { return lane_valid_.found() && lane_match_.found() && match_.found() && key_valid_.found(); }

  void clear() {
    results.clear();
    matches.clear();
  }

  void step() {
    if (!found()) return;
    if (lane_valid_.value()) results.push_back(parity(lane_match_.value() & 7));
    if (key_valid_.value()) matches.push_back(parity(match_.value() & 7));
  }

 private:
  static bool parity(uint64_t shares) { return ((shares ^ (shares >> 1) ^ (shares >> 2)) & 1) != 0; }

  SignalRef lane_valid_, lane_match_, match_, key_valid_;
};

}  // namespace top
