#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "dhk_model.h"
#include "top_bench.h"
#include "top_boundary.h"
#include "top_entropy.h"
#include "top_internal.h"
#include "top_keys.h"
#include "top_probe.h"
#include "top_software.h"

namespace top {

inline const char* size_name(int pset) {
  static const char* names[] = {"512", "768", "1024"};
  return names[pset];
}

inline const char* policy_name(uint32_t policy) { return policy == DHK_POLICY_KEYBUS ? "keybus" : "memory"; }

// UNIT BOUNDARIES OF KEYGEN AND ENCAPS
// Found by the port names of the unit documents. Streams are recombined as they pass, and
// the Keccak, seed, key and bank values are taken at the events that define them.
class KemProbes {
 public:
  explicit KemProbes(const Signals& signals)
      : cbd_in(3), xof_in(1), t_in(1), poly_out(3), poly_pub(1), ks_coef_sh(3), ks_coef(1) {
    poly_scope = signals.outermost_scope({"i_cbd_valid", "i_xof_valid", "o_out_valid", "o_pub_valid", "i_cmd"});
    mkeccak_scope = signals.outermost_scope({"i_seed", "o_key_low", "o_key_high", "o_rho_valid", "o_done"});
    keyslot_scope = signals.outermost_scope({"i_coef_sh_valid", "i_word_sh_valid", "i_key_valid", "o_key_mem"});
    rng_scope = signals.outermost_scope({"i_alloc", "o_seed_valid", "o_seed", "bits_loaded"});

    bind(cbd_in, signals, poly_scope, "i_cbd_valid", "i_cbd_coef");
    bind(xof_in, signals, poly_scope, "i_xof_valid", "i_xof_coef");
    bind(t_in, signals, poly_scope, "i_keyslot_pub_valid", "i_keyslot_pub_coef");
    bind(poly_out, signals, poly_scope, "o_out_valid", "o_out_coef");
    bind(poly_pub, signals, poly_scope, "o_pub_valid", "o_pub_coef");
    bind(ks_coef_sh, signals, keyslot_scope, "i_coef_sh_valid", "i_coef_sh");
    bind(ks_coef, signals, keyslot_scope, "i_coef_valid", "i_coef");
    poly_cmd_valid = signals.find(poly_scope, "i_cmd_valid");
    poly_cmd = signals.find(poly_scope, "i_cmd");
    mk_cmd_valid = signals.find(mkeccak_scope, "i_cmd_valid");
    mk_cmd = signals.find(mkeccak_scope, "i_cmd");
    mk_done = signals.find(mkeccak_scope, "o_done");
    seed = signals.find(mkeccak_scope, "i_seed");
    key_low = signals.find(mkeccak_scope, "o_key_low");
    key_high = signals.find(mkeccak_scope, "o_key_high");
    rho_valid = signals.find(mkeccak_scope, "o_rho_valid");
    rho = signals.find(mkeccak_scope, "o_rho");
    word_sh_valid = signals.find(keyslot_scope, "i_word_sh_valid");
    word_sh = signals.find(keyslot_scope, "i_word_sh");
    key_in_valid = signals.find(keyslot_scope, "i_key_valid");
    key_in = signals.find(keyslot_scope, "i_key");
    key_mem_valid = signals.find(keyslot_scope, "o_key_mem_valid");
    key_mem = signals.find(keyslot_scope, "o_key_mem");
    bits_loaded = signals.find(rng_scope, "bits_loaded");
    bits_generated = signals.find(rng_scope, "bits_generated");
    banks.reset(new PolyBanks(signals, poly_scope));
  }

  std::string poly_scope, mkeccak_scope, keyslot_scope, rng_scope;
  CoefStream cbd_in, xof_in, t_in;     // into dhk_poly
  CoefStream poly_out, poly_pub;       // out of dhk_poly, shares and the unmasked sum
  CoefStream ks_coef_sh, ks_coef;      // into dhk_keyslot, s-hat shares and t-hat
  SignalRef poly_cmd_valid, poly_cmd, mk_cmd_valid, mk_cmd, mk_done, seed, key_low, key_high, rho_valid, rho;
  SignalRef word_sh_valid, word_sh, key_in_valid, key_in, key_mem_valid, key_mem;
  SignalRef bits_loaded, bits_generated;
  std::unique_ptr<PolyBanks> banks;

  // Per job
  std::vector<std::array<Bytes, SHARES>> g_seeds;  // i_seed of dhk_mkeccak at each MK_G, per share
  std::vector<Bytes> key_low_values, key_high_values;  // at each o_done of dhk_mkeccak
  std::vector<Bytes> rho_values;                    // o_rho with its valid
  std::vector<std::array<uint32_t, SHARES>> z_words;  // i_word_sh of dhk_keyslot
  std::vector<Bytes> keys_in;                       // i_key of dhk_keyslot, recombined
  std::vector<Bytes> keys_unmasked;                 // o_key_mem with its valid
  long key_mem_idle_errors = 0;
  std::vector<dhk::Poly> add_operands;              // both sources of every POLY_ADD, from the banks
  std::vector<dhk::Poly> mul_operands;              // src_b of every POLY_MUL, from the banks
  long bank_range_errors = 0;

  bool found() const {
    return cbd_in.found() && xof_in.found() && t_in.found() && poly_out.found() && poly_pub.found() &&
           ks_coef_sh.found() && ks_coef.found() && poly_cmd.found() && mk_cmd.found() && mk_done.found() &&
           seed.found() && key_low.found() && key_high.found() && rho.found() && word_sh.found() &&
           key_in.found() && key_mem.found() && bits_loaded.found() && banks->found();
  }

  std::string describe() const {
    return "dhk_poly '" + poly_scope + "', dhk_mkeccak '" + mkeccak_scope + "', dhk_keyslot '" + keyslot_scope +
           "', dhk_rng '" + rng_scope + "', poly banks " + (banks->found() ? "found" : "missing");
  }

  long share_range_errors() const {
    return cbd_in.share_range_errors + poly_out.share_range_errors + ks_coef_sh.share_range_errors +
           bank_range_errors;
  }

  void clear() {
    for (CoefStream* stream : streams()) stream->clear();
    g_seeds.clear();
    key_low_values.clear();
    key_high_values.clear();
    rho_values.clear();
    z_words.clear();
    keys_in.clear();
    keys_unmasked.clear();
    key_mem_idle_errors = 0;
    add_operands.clear();
    mul_operands.clear();
    bank_range_errors = 0;
    mk_op_last_ = 0;
  }

  // Called once a cycle with the clock low, after the inputs of the cycle settled.
  void step() {
    for (CoefStream* stream : streams()) stream->step();

    // Masked Keccak, the seed of MK_G is sampled in the cycles after the command
    if (mk_op_last_ == MK_G) g_seeds.push_back(key_shares(seed));
    mk_op_last_ = mk_cmd_valid.value() ? int(field(mk_cmd, 18, 3)) : 0;
    if (mk_done.value()) {
      key_low_values.push_back(recombine_key(key_low));
      key_high_values.push_back(recombine_key(key_high));
    }
    if (rho_valid.value()) {
      Bytes value(32);
      for (size_t j = 0; j < 32; ++j) value[j] = uint8_t(field(rho, 8 * j, 8));
      rho_values.push_back(value);
    }

    // z into dhk_keyslot
    if (word_sh_valid.value()) {
      std::array<uint32_t, SHARES> word{};
      for (int share = 0; share < SHARES; ++share) word[size_t(share)] = uint32_t(field(word_sh, 32 * size_t(share), 32));
      z_words.push_back(word);
    }

    // K into dhk_keyslot and out of its unmask point
    if (key_in_valid.value()) keys_in.push_back(recombine_key(key_in));
    if (key_mem_valid.value()) {
      Bytes key(32);
      for (size_t j = 0; j < 32; ++j) key[j] = uint8_t(field(key_mem, 8 * j, 8));
      keys_unmasked.push_back(key);
    } else if (!all_zero(key_mem)) {
      ++key_mem_idle_errors;
    }

    // Bank operands at the issue of POLY_ADD and POLY_MUL
    if (poly_cmd_valid.value() && banks->found()) {
      int op = int(field(poly_cmd, 15, 4));
      int src_a = int(field(poly_cmd, 9, 3));
      int src_b = int(field(poly_cmd, 6, 3));
      if (op == POLY_ADD) {
        add_operands.push_back(banks->recombined(src_a, bank_range_errors));
        add_operands.push_back(banks->recombined(src_b, bank_range_errors));
      } else if (op == POLY_MUL) {
        mul_operands.push_back(banks->recombined(src_b, bank_range_errors));
      }
    }
  }

  static std::array<Bytes, SHARES> key_shares(const SignalRef& ref) {
    std::array<Bytes, SHARES> shares;
    for (int share = 0; share < SHARES; ++share) {
      shares[size_t(share)].resize(32);
      for (size_t j = 0; j < 32; ++j) shares[size_t(share)][j] = uint8_t(field(ref, 256 * size_t(share) + 8 * j, 8));
    }
    return shares;
  }

  static bool contains(const std::vector<dhk::Poly>& polys, const dhk::Poly& poly) {
    return std::find(polys.begin(), polys.end(), poly) != polys.end();
  }

  static bool contains(const std::vector<Bytes>& values, const Bytes& value) {
    return std::find(values.begin(), values.end(), value) != values.end();
  }

 private:
  static constexpr int MK_G = 1;
  static constexpr int POLY_MUL = 2;
  static constexpr int POLY_ADD = 3;

  std::vector<CoefStream*> streams() {
    return {&cbd_in, &xof_in, &t_in, &poly_out, &poly_pub, &ks_coef_sh, &ks_coef};
  }

  static void bind(CoefStream& stream, const Signals& signals, const std::string& scope, const char* valid,
                   const char* coef) {
    stream.valid = signals.find(scope, valid);
    stream.coef = signals.find(scope, coef);
  }

  int mk_op_last_ = 0;
};

// K DELIVERY
// Where K went in one job: the bytes written at key_addr and the key-bus offers it made.
struct Delivery {
  size_t k_bytes_written = 0;
  Bytes k_in_memory;
  std::vector<KeyOffer> offers;
};

inline Delivery delivery_since(Bench& bench, uint32_t key_addr, size_t offers_before) {
  Delivery out;
  out.k_bytes_written = bench.mem->written_in(key_addr, 32);
  out.k_in_memory = bench.mem->read_bytes(key_addr, 32);
  const auto& offers = bench.keybus->offers();
  for (size_t i = offers_before; i < offers.size(); ++i) out.offers.push_back(offers[i]);
  return out;
}

// K under the policy of the job: 32 bytes at key_addr and no offer, or one offer taken with
// K and the tag and no byte at key_addr.
inline void check_delivery(long& tb_checks, const Delivery& got, uint32_t policy, const Bytes& expected, uint16_t tag,
                           const std::string& what) {
  if (policy == DHK_POLICY_MEMORY) {
    TB_CHECK(got.k_bytes_written == 32 && got.k_in_memory == expected,
             "%s: K in memory differs from the expected K (%zu bytes written)", what.c_str(), got.k_bytes_written);
    TB_CHECK(got.offers.empty(), "%s: %zu key-bus offers under the memory policy", what.c_str(), got.offers.size());
    return;
  }
  TB_CHECK(got.k_bytes_written == 0, "%s: %zu bytes written at key_addr under the key-bus policy", what.c_str(),
           got.k_bytes_written);
  TB_CHECK(got.offers.size() == 1, "%s: %zu key-bus offers, expected one", what.c_str(), got.offers.size());
  if (got.offers.size() != 1) return;
  TB_CHECK(got.offers[0].taken && got.offers[0].key == expected && got.offers[0].tag == tag,
           "%s: offer taken %d, tag 0x%04x (expected 0x%04x), K %s", what.c_str(), got.offers[0].taken,
           got.offers[0].tag, tag, got.offers[0].key == expected ? "equal" : "differs");
}

// DECAPS of c on a slot, with K poisoned first. The slot policy decides where K goes.
inline JobResult run_decaps(Bench& bench, Software& sw, int pset, int slot, const Bytes& c, uint32_t c_addr,
                            uint32_t key_addr, uint16_t tag, Delivery& delivery) {
  bench.mem->write_bytes(c_addr, c);
  bench.mem->write_bytes(key_addr, Bytes(32, 0xA5));
  bench.mem->clear_written();
  size_t offers_before = bench.keybus->offers().size();
  Descriptor desc;
  desc.opcode = DHK_OP_DECAPS;
  desc.pset = uint32_t(pset);
  desc.slot = uint32_t(slot);
  desc.tag = tag;
  desc.in_addr = c_addr;
  desc.key_addr = key_addr;
  JobResult result = sw.run(desc);
  delivery = delivery_since(bench, key_addr, offers_before);
  return result;
}

// Writes outside the completion ring since a point in the write log.
inline std::vector<tb::AxiTxn> job_writes(Bench& bench, const Software& sw, size_t log_before) {
  std::vector<tb::AxiTxn> out;
  const auto& log = bench.mem->write_log();
  uint32_t ring_end = sw.comp_base + (uint32_t(DHK_COMP_BYTES) << sw.comp_log2);
  for (size_t i = log_before; i < log.size(); ++i) {
    if (log[i].addr >= sw.comp_base && log[i].addr < ring_end) continue;
    out.push_back(log[i]);
  }
  return out;
}

// Reads since a point in the log outside the descriptor ring
inline size_t job_reads(Bench& bench, const Software& sw, size_t log_before) {
  size_t reads = 0;
  const auto& log = bench.mem->read_log();
  uint64_t ring_end = uint64_t(sw.desc_base) + (uint64_t(DHK_DESC_BYTES) << sw.desc_log2);
  for (size_t i = log_before; i < log.size(); ++i) reads += log[i].addr < sw.desc_base || log[i].addr >= ring_end;
  return reads;
}

// PROBED TEST
// A test of single jobs whose unit ports are followed while counting is set.
class ProbedTest {
 public:
  ProbedTest(const char* name, int argc, char** argv, uint64_t watchdog)
      : bench(name, argc, argv, watchdog), tb_checks(bench.tb_checks), sw(bench), signals(bench.context()),
        probes(signals) {
    bench.monitors.push_back([this] {
      if (counting && bench.top->i_rst_n) probes.step();
    });
  }

  Bench bench;
  long& tb_checks;
  Software sw;
  Signals signals;
  KemProbes probes;
  bool counting = false;

  void start() {
    sw.power_up_and_configure();
    TB_CHECK(probes.found(), "unit ports not found by their documented names: %s", probes.describe().c_str());
  }

  // The seed of the single MK_G of the job, share by share
  void check_g_seed(const std::array<Bytes, SHARES>& shares, const char* seed, const char* name) {
    TB_CHECK(probes.g_seeds.size() == 1, "%s: %zu MK_G commands, expected one", name, probes.g_seeds.size());
    if (probes.g_seeds.empty()) return;
    for (int share = 0; share < SHARES; ++share) {
      TB_CHECK(probes.g_seeds[0][size_t(share)] == shares[size_t(share)],
               "%s: share %d of %s on dhk_mkeccak i_seed differs from share group %d of the entropy log", name, share,
               seed, share);
    }
  }
};

}  // namespace top
