// Bench and transaction model of dhk_rng shared by the random-source tests.
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "Vdhk_rng.h"
#include "Vdhk_rng___024root.h"
#include "dhk_model.h"
#include "tb_check.h"
#include "verilated.h"

namespace rngtb {

constexpr int kWidth[5] = {600, 117, 114, 12, 64};  // mkeccak, pams, decode, cbd, keyslot
constexpr int kChunkBits = 48;
constexpr int kDepth = 82;
constexpr int kFillCycles = 44;
constexpr int kCap = 768;
constexpr int kCbdResidues = 18;
constexpr int kCbdChunks = 12;
constexpr int kCbdChunkBits = 12 * kCbdChunks;
constexpr int kCbdDepth = 108;
constexpr int kCbdFillCycles = 18;

struct Alloc {
  bool use[5] = {false, false, false, false, false};
  int residues = 0;
  bool cbd_residues = false;

  uint8_t pack() const {
    uint8_t v = static_cast<uint8_t>(cbd_residues) | static_cast<uint8_t>((residues & 3) << 1);
    for (int c = 0; c < 5; ++c) v |= static_cast<uint8_t>(use[c]) << (7 - c);
    return v;
  }
  // Bits drawn in this cycle, with tail set in the cycle after a CBD draw.
  int total(bool tail = false) const {
    int t = residues ? kChunkBits : 0;
    for (int c = 0; c < 5; ++c) t += use[c] ? kWidth[c] : 0;
    if (cbd_residues || tail) t += kCbdChunkBits;
    return t;
  }
};

using Bits = std::vector<uint8_t>;

// Expected state, built from dhk::Trivium and the packing rule written in the unit document.
struct Model {
  dhk::Trivium inst[2];
  std::deque<uint16_t> buffer;
  Bits reg[5];
  std::array<uint16_t, 3> res{};
  std::array<bool, 3> res_valid{};
  bool underflow = false;
  uint64_t loaded = 0;
  uint64_t generated = 0;
  size_t min_fill = kDepth;
  bool reject_all = false;
  int cbd_keep = 0;  // leading CBD chunks forced to 1 instead of 0xFFF while reject_all is set

  // CBD path: chunks are ranked and written one cycle after they are drawn.
  std::deque<uint16_t> cbd_buffer;
  std::vector<uint16_t> cbd_pending;
  std::array<uint16_t, kCbdResidues> cbd_res{};
  bool cbd_tail = false;
  size_t cbd_min_fill = kCbdDepth;
  long cbd_draws = 0;
  int fill_count = 0;

  Model() {
    for (int c = 0; c < 5; ++c) reg[c].assign(kWidth[c], 0);
  }

  void seed(const std::array<uint32_t, 10>& words) {
    Bits v(320);
    for (int i = 0; i < 320; ++i) v[i] = (words[i / 32] >> (i % 32)) & 1;
    for (int k = 0; k < 2; ++k) {
      std::array<uint8_t, 10> key{}, iv{};
      for (int i = 0; i < 80; ++i) {
        key[i / 8] |= v[160 * k + i] << (i % 8);
        iv[i / 8] |= v[160 * k + 80 + i] << (i % 8);
      }
      inst[k].init(key, iv);
    }
    buffer.clear();
    underflow = false;
    cbd_buffer.clear();
    cbd_pending.clear();
    cbd_tail = false;
    fill_count = 0;
  }

  Bits stream(int blocks_a, int blocks_b) {
    Bits z(kCap, 0);
    for (int b = 0; b < blocks_a; ++b) {
      uint64_t w = inst[0].next64();
      for (int i = 0; i < 64; ++i) z[64 * b + i] = (w >> i) & 1;
    }
    for (int b = 0; b < blocks_b; ++b) {
      uint64_t w = inst[1].next64();
      for (int i = 0; i < 64; ++i) z[384 + 64 * b + i] = (w >> i) & 1;
    }
    generated += 64 * (blocks_a + blocks_b);
    return z;
  }

  void push_chunks(const Bits& z, int offset) {
    for (int c = 0; c < 4; ++c) {
      uint16_t v = 0;
      for (int i = 0; i < 12; ++i) v |= z[offset + 12 * c + i] << i;
      if (reject_all) v = 0xFFF;
      if (v < dhk::Q && buffer.size() < kDepth) buffer.push_back(v);
    }
  }

  void write_cbd_pending(bool dropped) {
    for (uint16_t v : cbd_pending) {
      if (!dropped && v < dhk::Q && cbd_buffer.size() < kCbdDepth) cbd_buffer.push_back(v);
    }
    cbd_pending.clear();
  }

  void take_cbd_chunks(const Bits& z, int offset) {
    for (int c = 0; c < kCbdChunks; ++c) {
      uint16_t v = 0;
      for (int i = 0; i < 12; ++i) v |= z[offset + 12 * c + i] << i;
      if (reject_all) v = c < cbd_keep ? 1 : 0xFFF;
      cbd_pending.push_back(v);
    }
  }

  void fill_cycle() {
    bool cbd = fill_count++ < kCbdFillCycles;
    write_cbd_pending(false);
    Bits z = stream(cbd ? 3 : 1, 0);
    push_chunks(z, 0);
    if (cbd) take_cbd_chunks(z, kChunkBits);
    loaded += kChunkBits + (cbd ? kCbdChunkBits : 0);
  }

  Bits blocks_for(int t) {
    int blocks_a = std::min(6, (std::min(t, 384) + 63) / 64);
    int blocks_b = t > 384 ? (t - 384 + 63) / 64 : 0;
    return stream(blocks_a, blocks_b);
  }

  void draw(const Alloc& a) {
    res_valid = {false, false, false};
    bool tail = cbd_tail;
    cbd_tail = a.cbd_residues;
    int t = a.total(tail);

    // CBD pop reads the buffer before this cycle's write lands
    bool cbd_dry = false;
    if (a.cbd_residues) {
      ++cbd_draws;
      cbd_dry = cbd_buffer.size() < static_cast<size_t>(kCbdResidues);
      for (int l = 0; l < kCbdResidues; ++l) cbd_res[l] = cbd_dry ? 0 : cbd_buffer[l];
      if (cbd_dry) {
        underflow = true;
        cbd_buffer.clear();
      } else {
        cbd_buffer.erase(cbd_buffer.begin(), cbd_buffer.begin() + kCbdResidues);
      }
      cbd_min_fill = std::min(cbd_min_fill, cbd_buffer.size());
    }
    write_cbd_pending(cbd_dry);

    if (t == 0) return;
    Bits z = blocks_for(t);
    loaded += t;
    int offset = 0;
    for (int c = 0; c < 5; ++c) {
      if (!a.use[c]) continue;
      for (int i = 0; i < kWidth[c]; ++i) reg[c][i] = z[offset + i];
      offset += kWidth[c];
    }
    if (a.residues) {
      bool dry = buffer.size() < static_cast<size_t>(a.residues);
      for (int l = 0; l < a.residues; ++l) {
        res_valid[l] = true;
        res[l] = dry ? 0 : buffer[l];
      }
      if (dry) {
        underflow = true;
        buffer.clear();
      } else {
        for (int l = 0; l < a.residues; ++l) buffer.pop_front();
      }
      min_fill = std::min(min_fill, buffer.size());
      push_chunks(z, offset);
      offset += kChunkBits;
    }
    if (a.cbd_residues || tail) take_cbd_chunks(z, offset);
  }
};

struct Bench {
  VerilatedContext context;
  Vdhk_rng top{&context};
  std::mt19937_64 rng;
  Model model;
  uint64_t cycle = 0;

  explicit Bench(uint64_t seed) : rng(seed) {}

  void step() {
    top.i_clk = 0;
    top.eval();
    top.i_clk = 1;
    top.eval();
    ++cycle;
  }

  void reset() {
    top.i_rst_n = 0;
    top.i_cmd_valid = 0;
    top.i_abort = 0;
    top.i_es_valid = 0;
    top.i_es_error = 0;
    top.i_alloc = 0;
    for (int i = 0; i < 5; ++i) step();
    top.i_rst_n = 1;
    step();
  }

  uint64_t loaded() { return top.rootp->dhk_rng__DOT__bits_loaded; }
  uint64_t generated() { return top.rootp->dhk_rng__DOT__bits_generated; }

  void command(int op) {
    top.i_cmd_valid = 1;
    top.i_cmd = op;
    step();
    top.i_cmd_valid = 0;
  }

  // Offers entropy words with random idle cycles until the unit finishes the command.
  void feed(const std::vector<uint32_t>& words, long& tb_checks, int error_at = -1) {
    size_t next = 0;
    for (int guard = 0; guard < 1000; ++guard) {
      bool offer = next < words.size() && (rng() % 3 != 0);
      top.i_es_valid = offer;
      top.i_es_data = offer ? words[next] : static_cast<uint32_t>(rng());
      top.i_es_error = offer && static_cast<int>(next) == error_at;
      top.eval();
      bool take = offer && top.o_es_ready && !top.i_es_error;
      step();
      if (take) ++next;
      if (top.o_done) break;
    }
    top.i_es_valid = 0;
    top.i_es_error = 0;
    TB_CHECK(top.o_done, "command did not finish");
  }

  void reseed(long& tb_checks) {
    std::array<uint32_t, 10> words;
    for (auto& w : words) w = static_cast<uint32_t>(rng());
    command(1);
    feed(std::vector<uint32_t>(words.begin(), words.end()), tb_checks);
    model.seed(words);
    while (top.o_busy) step();
    for (int i = 0; i < kFillCycles; ++i) model.fill_cycle();
  }

  static uint16_t field(const uint32_t* words, int lsb, int width) {
    uint16_t v = 0;
    for (int i = 0; i < width; ++i) v |= ((words[(lsb + i) / 32] >> ((lsb + i) % 32)) & 1) << i;
    return v;
  }

  static bool equal(const Bits& expect, const uint32_t* words) {
    for (size_t i = 0; i < expect.size(); ++i) {
      if (((words[i / 32] >> (i % 32)) & 1) != expect[i]) return false;
    }
    return true;
  }

  template <typename T>
  static const uint32_t* words_of(const T& wide) {
    return wide.data();
  }

  bool reg_matches(int c) {
    uint32_t keyslot[2] = {static_cast<uint32_t>(top.o_rand_keyslot),
                           static_cast<uint32_t>(top.o_rand_keyslot >> 32)};
    switch (c) {
      case 0: return equal(model.reg[0], top.o_rand_mkeccak.data());
      case 1: return equal(model.reg[1], top.o_rand_pams.data());
      case 2: return equal(model.reg[2], top.o_rand_decode.data());
      case 3: {
        uint32_t cbd = top.o_rand_cbd;
        return equal(model.reg[3], &cbd);
      }
      default: return equal(model.reg[4], keyslot);
    }
  }

  // One allocation cycle, then every register and residue lane against the model.
  void draw(const Alloc& a, long& tb_checks) {
    top.i_alloc = a.pack();
    step();
    top.i_alloc = 0;
    model.draw(a);
    for (int c = 0; c < 5; ++c) TB_CHECK(reg_matches(c), "consumer %d register at cycle %lu", c, cycle);
    bool cbd_ok = true;
    for (int l = 0; l < kCbdResidues; ++l) {
      uint16_t value = field(top.o_res_cbd.data(), 12 * l, 12);
      TB_CHECK(value < dhk::Q, "CBD residue %d out of range", l);
      cbd_ok = cbd_ok && value == model.cbd_res[l];
    }
    TB_CHECK(cbd_ok, "CBD residues differ from the model at cycle %lu", cycle);
    for (int l = 0; l < 3; ++l) {
      bool valid = (top.o_res_valid >> l) & 1;
      uint16_t value = (top.o_res >> (12 * l)) & 0xFFF;
      TB_CHECK(valid == model.res_valid[l], "residue lane %d valid at cycle %lu", l, cycle);
      TB_CHECK(value < dhk::Q, "residue lane %d out of range", l);
      if (model.res_valid[l]) {
        TB_CHECK(value == model.res[l], "residue lane %d: %u, expected %u", l, value, model.res[l]);
      }
    }
    TB_CHECK(top.o_rng_underflow == model.underflow, "underflow flag at cycle %lu", cycle);
  }

  // Random allocation within the rules: at most 768 bits, CBD draws at least two cycles apart,
  // and no lane consumer or three-lane residue draw in a CBD chunk cycle.
  Alloc random_alloc() {
    for (;;) {
      Alloc a;
      for (int c = 0; c < 5; ++c) a.use[c] = rng() % 3 == 0;
      a.use[0] = rng() % 4 == 0;
      a.residues = static_cast<int>(rng() % 4);
      a.cbd_residues = !model.cbd_tail && rng() % 3 == 0;
      bool cbd_cycle = a.cbd_residues || model.cbd_tail;
      if (cbd_cycle && (a.use[1] || a.use[2] || a.residues)) continue;
      if (a.total(model.cbd_tail) <= kCap) return a;
    }
  }
};

inline uint64_t seed_from_args(int argc, char** argv) {
  uint64_t seed = 1;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg.rfind("+verilator+seed+", 0) == 0) seed = std::stoull(arg.substr(16));
  }
  return seed;
}

}  // namespace rngtb
