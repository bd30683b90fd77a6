#pragma once

#include <cstdint>
#include <cstring>
#include <memory>
#include <string>
#include <utility>
#include <vector>

#include "top_internal.h"
#include "top_probe.h"

namespace top {

// Bits 11 and 10 forced to one leave candidates from 3072 to 4095, of which about one in four
// is below q, so five blocks give about 140 values.
constexpr uint16_t XOF_FORCE = 0xC00;

// FORCING
// The top-level build marks the chunk buses of dhk_rng, the candidate register of dhk_xof and three
// unit inputs forceable (dv/top/forceable.vlt). Each is reached through its __VforceEn and
// __VforceVal pair.
class Forcing {
 public:
  explicit Forcing(const Signals& signals) {
    rng_scope = signals.outermost_scope({"i_alloc", "o_rand_mkeccak", "o_seed", "o_rng_underflow"});
    xof_scope = signals.outermost_scope({"o_coef_valid", "o_coef", "o_hash_valid", "o_limit"});
    cbd_scope = signals.outermost_scope({"i_lane_valid", "i_lane", "i_bit_valid", "i_res_underflow", "o_coef"});
    dma_scope = signals.outermost_scope({"i_coef_valid", "i_coef", "i_word_valid", "i_key", "i_ring_hold", "i_stop"});
    seq_scope = signals.outermost_scope({"i_unit_fault", "o_unit_en", "o_ring_hold", "o_rand_alloc"});
    chunks_en_ = signals.find(rng_scope, "stream_chunks__VforceEn");
    chunks_val_ = signals.find(rng_scope, "stream_chunks__VforceVal");
    cbd_en_ = signals.find(rng_scope, "stream_cbd_chunks__VforceEn");
    cbd_val_ = signals.find(rng_scope, "stream_cbd_chunks__VforceVal");
    cand_en_ = signals.find(xof_scope, "cand_r__VforceEn");
    cand_val_ = signals.find(xof_scope, "cand_r__VforceVal");
    lane_valid_en_ = signals.find(cbd_scope, "i_lane_valid__VforceEn");
    lane_valid_val_ = signals.find(cbd_scope, "i_lane_valid__VforceVal");
    alloc_en_ = signals.find(rng_scope, "i_alloc__VforceEn");
    alloc_val_ = signals.find(rng_scope, "i_alloc__VforceVal");
    coef_valid_en_ = signals.find(dma_scope, "i_coef_valid__VforceEn");
    coef_valid_val_ = signals.find(dma_scope, "i_coef_valid__VforceVal");
    unit_fault_en_ = signals.find(seq_scope, "i_unit_fault__VforceEn");
    unit_fault_val_ = signals.find(seq_scope, "i_unit_fault__VforceVal");
  }

  std::string rng_scope, xof_scope, cbd_scope, dma_scope, seq_scope;

  bool found() const {
    return chunks_en_.found() && chunks_val_.found() && cbd_en_.found() && cbd_val_.found() && cand_en_.found() &&
           cand_val_.found();
  }

  // Every chunk reads 0xFFF, which both samplers reject.
  void reject_chunks(bool on) {
    for (const SignalRef* ref : {&chunks_en_, &chunks_val_, &cbd_en_, &cbd_val_}) fill(*ref, on, 0xFFF);
  }

  void raise_candidates(bool on) {
    for (const SignalRef* ref : {&cand_en_, &cand_val_}) fill(*ref, on, XOF_FORCE);
  }

  bool inputs_found() const {
    return lane_valid_en_.found() && lane_valid_val_.found() && alloc_en_.found() && alloc_val_.found();
  }

  // i_lane_valid of dhk_cbd reads low.
  void drop_lane(bool on) {
    set(lane_valid_en_, on ? 1 : 0);
    set(lane_valid_val_, 0);
  }

  bool coef_valid_found() const { return coef_valid_en_.found() && coef_valid_val_.found(); }

  // i_coef_valid of dhk_dma reads low.
  void drop_coef(bool on) {
    set(coef_valid_en_, on ? 1 : 0);
    set(coef_valid_val_, 0);
  }

  // i_alloc of dhk_rng reads `alloc`, a rand_alloc_t with the mkeccak field in bit 7.
  void force_alloc(bool on, uint8_t alloc) {
    set(alloc_en_, on ? 0xFF : 0);
    set(alloc_val_, on ? alloc : 0);
  }

  bool unit_fault_found() const { return unit_fault_en_.found() && unit_fault_val_.found(); }

  // i_unit_fault of dhk_seq, the OR of the unit faults, reads high.
  void raise_unit_fault(bool on) {
    set(unit_fault_en_, on ? 1 : 0);
    set(unit_fault_val_, on ? 1 : 0);
  }

  void release() {
    reject_chunks(false);
    raise_candidates(false);
    drop_lane(false);
    drop_coef(false);
    force_alloc(false, 0);
    raise_unit_fault(false);
  }

 private:
  // Sets the same 12-bit pattern in every 12-bit lane of the signal, or clears it.
  static void fill(const SignalRef& ref, bool on, uint16_t lane) {
    uint8_t* data = const_cast<uint8_t*>(ref.data);
    std::memset(data, 0, ref.bytes);
    if (!on) return;
    for (uint32_t bit = 0; bit < ref.bits; ++bit) {
      if (lane >> (bit % 12) & 1u) data[bit / 8] = uint8_t(data[bit / 8] | 1u << (bit % 8));
    }
  }

  // Sets the low bits of a signal of at most eight bits.
  static void set(const SignalRef& ref, uint8_t bits) {
    if (!ref.found()) return;
    uint8_t* data = const_cast<uint8_t*>(ref.data);
    std::memset(data, 0, ref.bytes);
    data[0] = uint8_t(bits & ((1u << ref.bits) - 1));
  }

  SignalRef chunks_en_, chunks_val_, cbd_en_, cbd_val_, cand_en_, cand_val_;
  SignalRef lane_valid_en_, lane_valid_val_, alloc_en_, alloc_val_, coef_valid_en_, coef_valid_val_;
  SignalRef unit_fault_en_, unit_fault_val_;
};

// WORKING STATE
// The polynomial banks and the unit outputs that the clear program of the unit documents
// sets to zero.
class WorkingState {
 public:
  explicit WorkingState(const Signals& signals) {
    std::string poly = signals.outermost_scope({"i_cbd_valid", "i_xof_valid", "o_out_valid", "o_pub_valid", "i_cmd"});
    banks.reset(new PolyBanks(signals, poly));
    std::string mkeccak = signals.outermost_scope({"i_seed", "o_key_low", "o_key_high", "o_rho_valid", "o_lane"});
    std::string decode = signals.outermost_scope({"o_bit_valid", "o_bit", "o_msg_valid", "o_msg", "i_coef_valid"});
    std::string pams = signals.outermost_scope({"i_key_prime", "i_key_bar", "i_code", "o_key_valid", "o_key"});
    std::string rng = signals.outermost_scope({"i_alloc", "o_rand_mkeccak", "o_seed", "o_rng_underflow"});
    std::string keyslot =
        signals.outermost_scope({"o_s_valid", "o_s", "i_key_valid", "i_key", "o_key_mem_valid", "o_key_mem"});
    add(signals, mkeccak, {"o_key_low", "o_key_high", "o_lane"});
    add(signals, decode, {"o_msg"});
    add(signals, pams, {"o_key"});
    add(signals, rng, {"o_seed", "o_seed_second", "o_rand_mkeccak", "o_rand_pams", "o_rand_decode", "o_rand_cbd",
                       "o_rand_keyslot", "o_res", "o_res_cbd"});
    add(signals, keyslot, {"o_key_mem"});
  }

  std::unique_ptr<PolyBanks> banks;

  bool found() const {
    if (!banks->found()) return false;
    for (const auto& entry : registers_) {
      if (!entry.second.found()) return false;
    }
    return true;
  }

  std::string missing() const {
    std::string out = banks->found() ? "" : " poly banks";
    for (const auto& entry : registers_) {
      if (!entry.second.found()) out += " " + entry.first;
    }
    return out;
  }

  // Bank words that are not zero, over every slot of every engine.
  long bank_words() const {
    long count = 0;
    for (int slot = 0; slot < PolyBanks::SLOTS; ++slot) {
      PolyBanks::Transform now = banks->read(PolyBanks::OP_NTT, slot);
      for (const auto& copy : now.copies) {
        for (uint16_t value : copy) count += value != 0;
      }
    }
    return count;
  }

  // Names of the outputs that are not zero.
  std::string live_registers() const {
    std::string out;
    for (const auto& entry : registers_) {
      if (!all_zero(entry.second)) out += " " + entry.first;
    }
    return out;
  }

 private:
  void add(const Signals& signals, const std::string& scope, const std::vector<std::string>& names) {
    std::string unit = scope.substr(scope.rfind('.') + 1);
    for (const auto& name : names) registers_.push_back({unit + "." + name, signals.find(scope, name)});
  }

  std::vector<std::pair<std::string, SignalRef>> registers_;
};

}  // namespace top
