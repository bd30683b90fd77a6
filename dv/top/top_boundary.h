#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "dhk_model.h"
#include "top_bench.h"
#include "top_jobs.h"
#include "top_keys.h"
#include "top_probe.h"
#include "top_software.h"

namespace top {

// XOR of the three 256-bit shares of a key_sh_t, share i in bits [256i+255:256i].
inline Bytes recombine_key(const SignalRef& ref) {
  Bytes out(32, 0);
  for (int share = 0; share < 3; ++share) {
    for (size_t j = 0; j < 32; ++j) out[j] ^= uint8_t(field(ref, size_t(256 * share) + 8 * j, 8));
  }
  return out;
}

inline bool all_zero(const SignalRef& ref) {
  for (size_t i = 0; i < ref.bytes; ++i) {
    if (ref.data[i]) return false;
  }
  return true;
}

// Coefficient stream cut into polynomials of 256 coefficients. With three shares (coef_sh_t)
// the shares are recombined mod q, and each share must be below q.
class CoefStream {
 public:
  CoefStream(int shares = 3) : shares_(shares) {}

  SignalRef valid;
  SignalRef coef;
  std::vector<dhk::Poly> polys;
  long share_range_errors = 0;
  bool keep_shares = false;                     // fill the two lists below
  std::array<std::vector<uint16_t>, 3> shares;  // every share, in stream order
  std::vector<uint16_t> values;                 // every recombined coefficient

  bool found() const { return valid.found() && coef.found(); }

  void clear() {
    polys.clear();
    filled_ = 0;
    share_range_errors = 0;
    for (auto& list : shares) list.clear();
    values.clear();
  }

  void step() {
    if (!valid.value()) return;
    int sum = 0;
    for (int share = 0; share < shares_; ++share) {
      int value = int(field(coef, size_t(12 * share), 12));
      if (value >= dhk::Q) ++share_range_errors;
      if (keep_shares) shares[size_t(share)].push_back(uint16_t(value));
      sum += value;
    }
    if (keep_shares) values.push_back(uint16_t(sum % dhk::Q));
    current_[size_t(filled_++)] = uint16_t(sum % dhk::Q);
    if (filled_ == dhk::N) {
      polys.push_back(current_);
      filled_ = 0;
    }
  }

  bool contains(const dhk::Poly& poly) const {
    return std::find(polys.begin(), polys.end(), poly) != polys.end();
  }

 private:
  int shares_;
  dhk::Poly current_{};
  int filled_ = 0;
};

// Probes on the ports that the unit documents of dhk_poly, dhk_mkeccak and dhk_keyslot.
class BoundaryProbes {
 public:
  explicit BoundaryProbes(const Signals& signals) : dma_in(1), xof_in(1), t_in(1) {
    poly_scope = signals.outermost_scope(
        {"i_dma_valid", "i_xof_valid", "o_out_valid", "o_out_coef", "o_pub_valid", "o_pub_coef"});
    mkeccak_scope = signals.outermost_scope({"i_seed", "o_key_low", "o_key_high", "o_rho_valid", "o_rho", "o_lane"});
    keyslot_scope =
        signals.outermost_scope({"o_s_valid", "o_s", "i_key_valid", "i_key", "o_key_mem_valid", "o_key_mem"});

    bind(dma_in, signals, poly_scope, "i_dma_valid", "i_dma_coef");
    bind(xof_in, signals, poly_scope, "i_xof_valid", "i_xof_coef");
    bind(t_in, signals, poly_scope, "i_keyslot_pub_valid", "i_keyslot_pub_coef");
    bind(cbd_in, signals, poly_scope, "i_cbd_valid", "i_cbd_coef");
    bind(s_in, signals, poly_scope, "i_keyslot_valid", "i_keyslot_coef");
    bind(poly_out, signals, poly_scope, "o_out_valid", "o_out_coef");
    bind(secret, signals, keyslot_scope, "o_s_valid", "o_s");
    poly_pub_valid = signals.find(poly_scope, "o_pub_valid");
    poly_pub = signals.find(poly_scope, "o_pub_coef");
    seed = signals.find(mkeccak_scope, "i_seed");
    key_low = signals.find(mkeccak_scope, "o_key_low");
    key_high = signals.find(mkeccak_scope, "o_key_high");
    rho_valid = signals.find(mkeccak_scope, "o_rho_valid");
    rho = signals.find(mkeccak_scope, "o_rho");
    key_in_valid = signals.find(keyslot_scope, "i_key_valid");
    key_in = signals.find(keyslot_scope, "i_key");
    key_mem_valid = signals.find(keyslot_scope, "o_key_mem_valid");
    key_mem = signals.find(keyslot_scope, "o_key_mem");
  }

  std::string poly_scope, mkeccak_scope, keyslot_scope;
  CoefStream dma_in, xof_in, t_in;  // public streams into dhk_poly
  CoefStream cbd_in, s_in;          // shared streams into dhk_poly
  CoefStream poly_out, secret;      // shared streams out of dhk_poly and dhk_keyslot
  SignalRef poly_pub_valid, poly_pub, seed, key_low, key_high, rho_valid, rho;
  SignalRef key_in_valid, key_in, key_mem_valid, key_mem;

  // Per job
  std::set<Bytes> seed_values, key_low_values, key_high_values;
  std::vector<Bytes> selected_keys;  // i_key of dhk_keyslot, one per i_key_valid
  std::vector<Bytes> unmasked_keys;  // o_key_mem, one per o_key_mem_valid
  long public_unmask_cycles = 0;     // dhk_poly o_pub or dhk_mkeccak o_rho not idle
  long key_mem_idle_errors = 0;      // o_key_mem non-zero without its valid

  bool found() const {
    return dma_in.found() && xof_in.found() && t_in.found() && cbd_in.found() && s_in.found() && poly_out.found() &&
           secret.found() && poly_pub.found() && seed.found() && key_low.found() && key_high.found() && rho.found() &&
           key_in.found() && key_mem.found();
  }

  void clear() {
    for (CoefStream* stream : {&dma_in, &xof_in, &t_in, &cbd_in, &s_in, &poly_out, &secret}) stream->clear();
    seed_values.clear();
    key_low_values.clear();
    key_high_values.clear();
    selected_keys.clear();
    unmasked_keys.clear();
    public_unmask_cycles = 0;
    key_mem_idle_errors = 0;
  }

  void step() {
    if (!found()) return;
    for (CoefStream* stream : {&dma_in, &xof_in, &t_in, &cbd_in, &s_in, &poly_out, &secret}) stream->step();
    seed_values.insert(recombine_key(seed));
    key_low_values.insert(recombine_key(key_low));
    key_high_values.insert(recombine_key(key_high));
    if (key_in_valid.value()) selected_keys.push_back(recombine_key(key_in));
    if (key_mem_valid.value()) {
      Bytes key(32);
      for (size_t j = 0; j < 32; ++j) key[j] = uint8_t(field(key_mem, 8 * j, 8));
      unmasked_keys.push_back(key);
    } else if (!all_zero(key_mem)) {
      ++key_mem_idle_errors;
    }
    if (poly_pub_valid.value() || !all_zero(poly_pub) || rho_valid.value() || !all_zero(rho)) ++public_unmask_cycles;
  }

 private:
  static void bind(CoefStream& stream, const Signals& signals, const std::string& scope, const char* valid,
                   const char* coef) {
    stream.valid = signals.find(scope, valid);
    stream.coef = signals.find(scope, coef);
  }
};

// SHARE STREAMS OF DECAPS
// s-hat out of dhk_keyslot, the dhk_cbd outputs and m' out of dhk_decode, every share kept.
struct ShareProbes {
  explicit ShareProbes(const Signals& signals) {
    keyslot = signals.outermost_scope({"o_s_valid", "o_s", "i_key_valid", "i_key", "o_key_mem_valid", "o_key_mem"});
    decode = signals.outermost_scope({"o_bit_valid", "o_bit", "o_msg_valid", "o_msg", "i_coef_valid", "i_coef"});
    cbd = signals.outermost_scope({"i_lane_valid", "i_lane", "i_bit_valid", "o_coef_valid", "o_coef", "i_res"});
    secret.valid = signals.find(keyslot, "o_s_valid");
    secret.coef = signals.find(keyslot, "o_s");
    secret.keep_shares = true;
    noise.valid = signals.find(cbd, "o_coef_valid");
    noise.coef = signals.find(cbd, "o_coef");
    noise.keep_shares = true;
    msg_valid = signals.find(decode, "o_msg_valid");
    msg = signals.find(decode, "o_msg");
  }

  bool found() const { return secret.found() && noise.found() && msg_valid.found() && msg.found(); }

  std::string keyslot, decode, cbd;
  SignalRef msg_valid, msg;

  // One job's worth of shares
  CoefStream secret;  // s-hat from dhk_keyslot
  CoefStream noise;   // dhk_cbd output
  std::vector<std::array<Bytes, 3>> messages;

  long range_errors() const { return secret.share_range_errors + noise.share_range_errors; }

  void clear() {
    secret.clear();
    noise.clear();
    messages.clear();
  }

  void step() {
    secret.step();
    noise.step();
    if (!msg_valid.value()) return;
    std::array<Bytes, 3> shares;
    for (size_t share = 0; share < 3; ++share) {
      for (size_t j = 0; j < 32; ++j) shares[share].push_back(uint8_t(field(msg, 256 * share + 8 * j, 8)));
    }
    messages.push_back(shares);
  }
};

inline Bytes xor_shares(const std::array<Bytes, 3>& shares) {
  Bytes out(shares[0].size(), 0);
  for (const Bytes& share : shares) {
    for (size_t j = 0; j < out.size(); ++j) out[j] ^= share[j];
  }
  return out;
}

inline bool holds(const std::vector<dhk::Poly>& polys, const dhk::Poly& poly) {
  return std::find(polys.begin(), polys.end(), poly) != polys.end();
}

// FIXED SECRET
// A dk whose s-hat is one value everywhere, and one c. H(ek) covers only ek, so the engine
// accepts the changed dk, and every use of the slot samples new shares of one secret.
struct FixedSecret {
  int slot = 0;
  Bytes dk, c, k;
  dhk::DecapsTrace trace;
  dhk::Poly message{};
};

inline FixedSecret fixed_secret(const ModelKey& key, int pset, int slot, uint16_t s_value, std::mt19937_64& rng) {
  FixedSecret fixed;
  fixed.slot = slot;
  fixed.dk = key.pair.dk;
  for (size_t i = 0; i < size_t(256) * size_t(dhk::params(pset).k); ++i) put12(fixed.dk, 0, i, s_value);
  Bytes m = random_bytes(rng, 32);
  fixed.c = dhk::mlkem_encaps(pset, key.pair.ek, m.data()).c;
  fixed.k = dhk::mlkem_decaps(pset, fixed.dk, fixed.c, &fixed.trace);
  for (int i = 0; i < dhk::N; ++i) {
    fixed.message[size_t(i)] = dhk::decompress(fixed.trace.m_prime[size_t(i / 8)] >> (i % 8) & 1, 1);
  }
  return fixed;
}

struct FixedDecaps {
  bool message_ok = false;
  bool offered = false;
  long value_errors = 0;  // s-hat coefficients that recombine to another value
};

// One DECAPS of the fixed secret under the key bus. The recombined values are checked against
// the model, so that the share samples are known to be of the right secret.
inline FixedDecaps run_fixed_decaps(Bench& bench, Software& sw, Jobs& jobs, ShareProbes& probes,
                                    const FixedSecret& fixed, int pset, uint16_t s_value, int job,
                                    const std::string& label, uint64_t limit) {
  long& tb_checks = bench.tb_checks;
  const int k = dhk::params(pset).k;
  Descriptor desc;
  desc.opcode = DHK_OP_DECAPS;
  desc.pset = uint32_t(pset);
  desc.slot = uint32_t(fixed.slot);
  desc.tag = jobs.next_tag();
  desc.in_addr = CT_AREA;
  desc.key_addr = K_AREA;
  bench.mem->write_bytes(desc.in_addr, fixed.c);
  size_t offers_before = bench.keybus->offers().size();
  probes.clear();
  JobResult result = sw.run(desc, limit);
  TB_CHECK(result.completed && result.record.status == DHK_ST_OK, "%s: status %s", label.c_str(),
           status_name(result.record.status));

  FixedDecaps out;
  TB_CHECK(probes.range_errors() == 0, "DECAPS %d: %ld shares at or above q", job, probes.range_errors());
  TB_CHECK(probes.secret.values.size() == size_t(256 * k), "DECAPS %d: %zu s-hat coefficients on o_s, expected %d",
           job, probes.secret.values.size(), 256 * k);
  for (uint16_t value : probes.secret.values) out.value_errors += value != s_value;
  out.message_ok = probes.messages.size() == 1 && xor_shares(probes.messages.front()) == fixed.trace.m_prime;
  TB_CHECK(out.message_ok, "DECAPS %d: %zu messages from dhk_decode, or m' differs from the model", job,
           probes.messages.size());
  TB_CHECK(probes.noise.polys.size() == size_t(2 * k + 2), "DECAPS %d: %zu polynomials from dhk_cbd, expected %d",
           job, probes.noise.polys.size(), 2 * k + 2);
  bool noise_ok = holds(probes.noise.polys, fixed.trace.e2) && holds(probes.noise.polys, fixed.message);
  for (int j = 0; j < k; ++j) {
    noise_ok = noise_ok && holds(probes.noise.polys, fixed.trace.r_vec[size_t(j)]) &&
               holds(probes.noise.polys, fixed.trace.e1[size_t(j)]);
  }
  TB_CHECK(noise_ok, "DECAPS %d: r, e1, e2 or Decompress_1(m') missing from dhk_cbd o_coef", job);
  const auto& offers = bench.keybus->offers();
  out.offered = offers.size() == offers_before + 1 && offers.back().taken && offers.back().key == fixed.k &&
                offers.back().tag == desc.tag;
  TB_CHECK(out.offered, "DECAPS %d: no offer with the model's K and the job tag", job);
  return out;
}

}  // namespace top
