#pragma once

#include <algorithm>
#include <cctype>
#include <cstdint>
#include <cstring>
#include <map>
#include <string>
#include <utility>
#include <vector>

#include "verilated.h"
#include "verilated_syms.h"

namespace top {

struct SignalRef {
  std::string scope;
  std::string name;
  const uint8_t* data = nullptr;
  size_t bytes = 0;
  uint32_t bits = 0;

  bool found() const { return data != nullptr; }

  uint64_t value() const {
    uint64_t out = 0;
    for (size_t i = 0; i < bytes && i < 8; ++i) out |= uint64_t(data[i]) << (8 * i);
    if (bits < 64) out &= (uint64_t(1) << bits) - 1;
    return out;
  }
};

class Signals {
 public:
  explicit Signals(VerilatedContext* context) {
    const VerilatedScopeNameMap* scopes = context->scopeNameMap();
    if (!scopes) return;
    for (const auto& entry : *scopes) {
      const VerilatedScope* scope = entry.second;
      if (!scope->varsp()) continue;
      for (const auto& var_entry : *scope->varsp()) {
        const VerilatedVar& var = var_entry.second;
        switch (var.vltype()) {
          case VLVT_UINT8:
          case VLVT_UINT16:
          case VLVT_UINT32:
          case VLVT_UINT64:
          case VLVT_WDATA:
            break;
          default:
            continue;
        }
        SignalRef ref;
        ref.scope = entry.first;
        ref.name = var_entry.first;
        ref.data = static_cast<const uint8_t*>(var.datap());
        size_t elements = 1;
        for (int d = 0; d < var.udims(); ++d) elements *= size_t(var.unpackedRanges()[d].elements());
        ref.bytes = size_t(var.entSize()) * elements;
        ref.bits = var.entBits();
        all_.push_back(ref);
        // The name of a forceable signal reads its driven value, and the design reads __VforceRd
        if (var.isForceable() && var.forceControlSignals()) {
          const VerilatedVar& read = var.forceControlSignals()->forceReadSignal;
          ref.name = var_entry.first + std::string("__VforceRd");
          ref.data = static_cast<const uint8_t*>(read.datap());
          forced_reads_.push_back(ref);
        }
      }
    }
  }

  size_t count() const { return all_.size(); }
  const std::vector<SignalRef>& all() const { return all_; }

  // Scopes that hold every one of the names, such as the documented ports of a unit.
  std::vector<std::string> scopes_with(const std::vector<std::string>& names) const {
    std::map<std::string, size_t> hits;
    for (const auto& ref : all_) {
      if (std::find(names.begin(), names.end(), ref.name) != names.end()) ++hits[ref.scope];
    }
    std::vector<std::string> out;
    for (const auto& hit : hits) {
      if (hit.second == names.size()) out.push_back(hit.first);
    }
    return out;
  }

  // A unit's own sub-blocks may repeat some of its port names, so the match nearest the top is
  // taken. Two matches at that depth give an empty scope, and the probes of the unit are not found.
  std::string outermost_scope(const std::vector<std::string>& ports) const {
    std::string best;
    long best_depth = -1;
    bool tie = false;
    for (const auto& scope : scopes_with(ports)) {
      long depth = long(std::count(scope.begin(), scope.end(), '.'));
      if (best_depth < 0 || depth < best_depth) {
        best = scope;
        best_depth = depth;
        tie = false;
      } else if (depth == best_depth) {
        tie = true;
      }
    }
    return tie ? std::string() : best;
  }

  SignalRef find(const std::string& scope, const std::string& name) const {
    for (const auto& ref : all_) {
      if (ref.scope == scope && ref.name == name) return ref;
    }
    return SignalRef{};
  }

  // The value the design reads from a forceable signal, forced or not.
  SignalRef forced_read(const std::string& scope, const std::string& name) const {
    for (const auto& ref : forced_reads_) {
      if (ref.scope == scope && ref.name == name + "__VforceRd") return ref;
    }
    return SignalRef{};
  }

 private:
  std::vector<SignalRef> all_;
  std::vector<SignalRef> forced_reads_;
};

// Bits lsb to lsb + width - 1 of a signal, zero past its end.
inline uint64_t field(const SignalRef& ref, size_t lsb, size_t width) {
  uint64_t out = 0;
  for (size_t i = 0; i < width; ++i) {
    size_t bit = lsb + i;
    if (bit / 8 < ref.bytes) out |= uint64_t(ref.data[bit / 8] >> (bit % 8) & 1) << i;
  }
  return out;
}

// Index that follows a generate block name in a Verilator scope, as in g_engine[1] or
// g_engine__BRA__1__KET__. Returns -1 when the block is not in the scope.
inline int generate_index(const std::string& scope, const std::string& block) {
  size_t at = scope.find(block);
  if (at == std::string::npos) return -1;
  at += block.size();
  while (at < scope.size() && !std::isdigit(static_cast<unsigned char>(scope[at]))) ++at;
  if (at >= scope.size()) return -1;
  return std::stoi(scope.substr(at));
}

inline bool under_scope(const std::string& scope, const std::string& parent) {
  return !parent.empty() && scope.size() > parent.size() && scope.compare(0, parent.size(), parent) == 0 &&
         scope[parent.size()] == '.';
}

// Counts bit changes of internal signals from one cycle to the next.
class ToggleCounter {
 public:
  // Signals under any excluded scope prefix are left out, and so are the ports of the top, which
  // the testbench drives. Wires between units inside the top are kept.
  ToggleCounter(const Signals& signals, const std::vector<std::string>& excluded, bool registers_only) {
    for (const auto& ref : signals.all()) {
      bool port = ref.name.compare(0, 2, "i_") == 0 || ref.name.compare(0, 2, "o_") == 0;
      bool skip = ref.scope == "TOP" || ref.scope == "TOP.TOP" || (ref.scope == "TOP.dhk_top" && port);
      for (const auto& prefix : excluded) {
        if (ref.scope == prefix || ref.scope.compare(0, prefix.size() + 1, prefix + ".") == 0) skip = true;
      }
      if (ref.name.compare(0, 2, "__") == 0) skip = true;
      bool is_register = ref.name.size() > 2 && ref.name.compare(ref.name.size() - 2, 2, "_r") == 0;
      if (registers_only && !is_register) skip = true;
      if (skip) continue;
      watched_.push_back(ref);
    }
    for (const auto& ref : watched_) snapshot_.emplace_back(ref.data, ref.data + ref.bytes);
    toggles_.assign(watched_.size(), 0);
  }

  size_t watched() const { return watched_.size(); }

  size_t watched_bits() const {
    size_t bits = 0;
    for (const auto& ref : watched_) bits += ref.bytes * 8;
    return bits;
  }

  void step() {
    for (size_t i = 0; i < watched_.size(); ++i) {
      const uint8_t* now = watched_[i].data;
      std::vector<uint8_t>& before = snapshot_[i];
      if (std::memcmp(now, before.data(), before.size()) == 0) continue;
      for (size_t b = 0; b < before.size(); ++b) {
        toggles_[i] += uint64_t(__builtin_popcount(unsigned(now[b] ^ before[b])));
        before[b] = now[b];
      }
    }
  }

  uint64_t total() const {
    uint64_t sum = 0;
    for (uint64_t t : toggles_) sum += t;
    return sum;
  }

  // The busiest signals, for the failure message.
  std::vector<std::pair<std::string, uint64_t>> worst(size_t count) const {
    std::vector<std::pair<std::string, uint64_t>> out;
    for (size_t i = 0; i < watched_.size(); ++i) {
      if (toggles_[i]) out.emplace_back(watched_[i].scope + "." + watched_[i].name, toggles_[i]);
    }
    std::sort(out.begin(), out.end(), [](const auto& a, const auto& b) { return a.second > b.second; });
    if (out.size() > count) out.resize(count);
    return out;
  }

 private:
  std::vector<SignalRef> watched_;
  std::vector<std::vector<uint8_t>> snapshot_;
  std::vector<uint64_t> toggles_;
};

}  // namespace top
