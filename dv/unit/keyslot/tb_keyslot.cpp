#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <random>
#include <utility>
#include <vector>

#include "Vdhk_keyslot.h"
#include "dhk_model.h"
#include "tb_check.h"
#include "verilated.h"

namespace {

long tb_checks = 0;

// COMMAND ENCODING, as in dhk_keyslot_pkg
enum Op : uint32_t {
  KS_NOP = 0,
  KS_IMPORT = 1,
  KS_OPEN = 2,
  KS_LOAD_EK = 3,
  KS_FILL_S = 4,
  KS_FILL_T = 5,
  KS_FILL_RHO = 6,
  KS_FILL_HEK = 7,
  KS_FILL_Z = 8,
  KS_COMMIT = 9,
  KS_DISCARD = 10,
  KS_ZEROIZE = 11,
  KS_READ_S = 12,
  KS_READ_Z = 13,
  KS_READ_T = 14,
  KS_READ_RHO = 15,
  KS_READ_HEK = 16,
  KS_KEY_OUT = 17
};

constexpr int SCRATCH = 4;
constexpr int SHARES = 3;

// Latencies and cycle counts from doc/units/dhk_keyslot.rst
constexpr int READ_S_FIRST = 4;
constexpr int READ_Z_FIRST = 2;
constexpr int READ_T_FIRST = 3;
constexpr int READ_WORD_FIRST = 3;
constexpr int KEY_MEM_LATENCY = 3;
constexpr int KEY_BUS_LATENCY = 1;
constexpr int SWEEP_CYCLES = 1925;
constexpr int ZEROIZE_CYCLES = 386;
constexpr int READ_S_BUSY = 260;
constexpr int READ_Z_BUSY = 10;
constexpr int READ_T_BUSY = 258;
constexpr int READ_WORD_BUSY = 10;
constexpr int KEY_MEM_BUSY = 4;

uint32_t encode_cmd(uint32_t op, uint32_t region, uint32_t poly = 0, uint32_t pset = 0,
                    uint32_t policy = 0, uint32_t tag = 0) {
  return (op << 24) | (region << 21) | (poly << 19) | (pset << 17) | (policy << 16) | (tag & 0xFFFF);
}

using Words = std::vector<uint32_t>;
using KeyWords = std::array<uint32_t, 8>;
const KeyWords kZeroKey{};

Words to_words(const dhk::Bytes& bytes) {
  Words words(bytes.size() / 4);
  for (size_t i = 0; i < words.size(); ++i) {
    words[i] = uint32_t(bytes[4 * i]) | uint32_t(bytes[4 * i + 1]) << 8 |
               uint32_t(bytes[4 * i + 2]) << 16 | uint32_t(bytes[4 * i + 3]) << 24;
  }
  return words;
}

// One stored key as the stimulus defines it.
struct SlotKey {
  int pset = 0;
  int k = 0;
  std::vector<dhk::Poly> s_hat;
  std::vector<dhk::Poly> t_hat;
  Words rho;
  Words hek;
  Words z;
  int raw_over_q = 0;  // s coefficients that byte_decode reduced
};

struct CoefSh {
  std::array<uint16_t, SHARES> share;
};

struct ZSh {
  std::array<uint32_t, SHARES> share;
};

class Bench {
 public:
  explicit Bench(VerilatedContext* context)
      : context_(context), top_(new Vdhk_keyslot(context)), rng_(0) {}
  ~Bench() {
    top_->final();
    delete top_;
  }

  void seed(uint64_t value) { rng_.seed(value); }
  std::mt19937_64& rng() { return rng_; }
  Vdhk_keyslot* top() { return top_; }
  uint64_t cycle() const { return cycle_; }

  // STIMULUS HELPERS
  uint16_t residue() { return uint16_t(rng_() % dhk::Q); }

  void drive_randomness() {
    top_->i_res_dry = dry_residues;
    if (zero_randomness) {
      top_->i_res = 0;
      top_->i_rand = 0;
      top_->i_res_valid = 1;
      return;
    }
    // Three distinct residues, so a ring refresh moves every share.
    uint16_t r0 = residue();
    uint16_t r1;
    uint16_t r2;
    do r1 = residue(); while (r1 == r0);
    do r2 = residue(); while (r2 == r0 || r2 == r1);
    top_->i_res = dry_residues ? 0 : uint64_t(r0) | uint64_t(r1) << 12 | uint64_t(r2) << 24;
    top_->i_res_valid = 1;
    uint64_t rand = 0;
    do rand = rng_(); while (uint32_t(rand) == 0 || uint32_t(rand >> 32) == 0);
    top_->i_rand = rand;
  }

  void clear_inputs() {
    top_->i_cmd_valid = 0;
    top_->i_cmd = 0;
    top_->i_coef_valid = 0;
    top_->i_coef = 0;
    top_->i_coef_sh_valid = 0;
    top_->i_coef_sh = 0;
    top_->i_word_valid = 0;
    top_->i_word = 0;
    top_->i_word_sh_valid = 0;
    for (int i = 0; i < 3; ++i) top_->i_word_sh[i] = 0;
    top_->i_hash_valid = 0;
    top_->i_hash_equal = 0;
    top_->i_key_valid = 0;
    for (int i = 0; i < 24; ++i) top_->i_key[i] = 0;
    top_->i_abort = 0;
    top_->i_abort_zeroize = 0;
    top_->i_stop = 0;
  }

  // One rising edge. Inputs set by the caller are sampled at this edge, and the
  // monitors see the outputs of the following cycle.
  void tick() {
    drive_randomness();
    top_->i_kb_ready = sink_ready();
    // Settle the new inputs with the clock low, so the assertions sample them.
    top_->eval();
    context_->timeInc(1);
    top_->i_clk = 1;
    top_->eval();
    ++cycle_;
    monitor();
    context_->timeInc(1);
    top_->i_clk = 0;
    top_->eval();
    clear_inputs();
  }

  void reset() {
    clear_inputs();
    top_->i_clk = 0;
    top_->i_rst_n = 0;
    top_->eval();
    top_->i_kb_timeout = 0x10000;
    for (int i = 0; i < 5; ++i) tick();
    top_->i_rst_n = 1;
  }

  // Issues a command at the next edge and returns that edge's number.
  uint64_t command(uint32_t cmd) {
    top_->i_cmd_valid = 1;
    top_->i_cmd = cmd;
    tick();
    return cycle_;
  }

  void idle(int cycles) {
    for (int i = 0; i < cycles; ++i) tick();
  }

  // Idles for a number of cycles after a command issued in cycle `issued` and
  // returns the first cycle with o_busy low, or 0 if it stayed high.
  uint64_t idle_after(uint64_t issued, int cycles) {
    uint64_t free_at = 0;
    if (!top_->o_busy) free_at = cycle_ + 1;
    for (int i = 0; i < cycles; ++i) {
      tick();
      if (!top_->o_busy && free_at == 0) free_at = cycle_ + 1;
    }
    return free_at == 0 ? 0 : free_at - issued;
  }

  void wait_not_busy(int limit = 5000) {
    int waited = 0;
    while (top_->o_busy && waited < limit) {
      tick();
      ++waited;
    }
    TB_CHECK(!top_->o_busy, "unit still busy after %d cycles", limit);
  }

  // OBSERVED STREAMS
  std::vector<std::pair<uint64_t, CoefSh>> s_beats;
  std::vector<std::pair<uint64_t, ZSh>> z_beats;
  std::vector<std::pair<uint64_t, uint16_t>> t_beats;
  std::vector<std::pair<uint64_t, uint32_t>> word_beats;
  std::vector<std::pair<uint64_t, std::array<uint32_t, 8>>> key_mem_beats;
  uint64_t kb_first_valid = 0;
  int kb_valid_cycles = 0;
  int kb_transfers = 0;
  int kb_timeouts = 0;
  int key_done_pulses = 0;
  std::vector<uint64_t> load_done;
  uint64_t last_beat = 0;
  std::array<std::array<uint32_t, 8>, SHARES> kb_shares_taken{};
  uint32_t kb_tag_taken = 0;

  // Key-bus sink behaviour
  int sink_delay = 0;  // ready rises in this cycle of an offer, -1 never
  bool zero_randomness = false;
  bool dry_residues = false;  // zero residues with i_res_dry high, as dhk_rng gives them once dry

  void clear_streams() {
    s_beats.clear();
    z_beats.clear();
    t_beats.clear();
    word_beats.clear();
    key_mem_beats.clear();
    kb_first_valid = 0;
    kb_valid_cycles = 0;
    kb_transfers = 0;
    kb_timeouts = 0;
    key_done_pulses = 0;
    load_done.clear();
  }

 private:
  bool sink_ready() {
    if (!top_->o_kb_valid || sink_delay < 0) return false;
    return kb_valid_cycles >= sink_delay;
  }

  void monitor() {
    Vdhk_keyslot* t = top_;
    if (t->o_s_valid) {
      CoefSh beat;
      for (int i = 0; i < SHARES; ++i) beat.share[i] = uint16_t((t->o_s >> (12 * i)) & 0xFFF);
      s_beats.push_back({cycle_, beat});
    } else {
      TB_CHECK(t->o_s == 0, "o_s not zero while idle");
    }
    if (!t->o_t_valid) TB_CHECK(t->o_t == 0, "o_t not zero while idle");
    if (!t->o_word_valid) TB_CHECK(t->o_word == 0, "o_word not zero while idle");
    if (t->o_z_valid) {
      ZSh beat;
      for (int i = 0; i < SHARES; ++i) beat.share[i] = t->o_z[i];
      z_beats.push_back({cycle_, beat});
    } else {
      TB_CHECK(t->o_z[0] == 0 && t->o_z[1] == 0 && t->o_z[2] == 0, "o_z not zero while idle");
    }
    if (t->o_t_valid) t_beats.push_back({cycle_, uint16_t(t->o_t)});
    if (t->o_word_valid) word_beats.push_back({cycle_, t->o_word});

    // The unmask output is zero in every cycle but the memory-policy beat.
    bool mem_nonzero = false;
    std::array<uint32_t, 8> mem{};
    for (int i = 0; i < 8; ++i) {
      mem[i] = t->o_key_mem[i];
      mem_nonzero |= mem[i] != 0;
    }
    if (t->o_key_mem_valid) {
      key_mem_beats.push_back({cycle_, mem});
    } else if (mem_nonzero) {
      ++mem_leaks;
      TB_CHECK(false, "unmask output non-zero at cycle %llu", (unsigned long long)cycle_ + 1);
    }

    // Key bus: zero while idle, stable while waiting.
    std::array<std::array<uint32_t, 8>, SHARES> shares{};
    for (int i = 0; i < 8; ++i) {
      shares[0][i] = t->o_kb_share0[i];
      shares[1][i] = t->o_kb_share1[i];
      shares[2][i] = t->o_kb_share2[i];
    }
    if (t->o_kb_valid) {
      if (kb_valid_cycles == 0) kb_first_valid = cycle_;
      if (kb_was_waiting) {
        TB_CHECK(shares == kb_last_shares && t->o_kb_tag == kb_last_tag,
                 "key-bus payload changed while waiting at cycle %llu",
                 (unsigned long long)cycle_);
      }
      ++kb_valid_cycles;
      bool ready = sink_ready();
      if (ready) {
        ++kb_transfers;
        kb_shares_taken = shares;
        kb_tag_taken = t->o_kb_tag;
      }
      kb_was_waiting = !ready;
      kb_last_shares = shares;
      kb_last_tag = t->o_kb_tag;
    } else {
      bool quiet = t->o_kb_tag == 0;
      for (auto& share : shares)
        for (uint32_t w : share) quiet &= w == 0;
      TB_CHECK(quiet, "key-bus payload not zero while valid is low");
      kb_was_waiting = false;
    }
    if (t->o_load_done) load_done.push_back(cycle_ + 1);
    if (t->o_kb_timeout) ++kb_timeouts;
    if (t->o_key_done) ++key_done_pulses;
    if (t->o_fault) ++faults;
  }

 public:
  long mem_leaks = 0;
  long faults = 0;  // cycles with o_fault high

 private:
  VerilatedContext* context_;
  Vdhk_keyslot* top_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  bool kb_was_waiting = false;
  std::array<std::array<uint32_t, 8>, SHARES> kb_last_shares{};
  uint32_t kb_last_tag = 0;
};

// KEY CONSTRUCTION
SlotKey make_key(std::mt19937_64& rng, int pset) {
  SlotKey key;
  key.pset = pset;
  key.k = dhk::params(pset).k;
  for (int j = 0; j < key.k; ++j) {
    // Raw 12-bit values, with the edges and the reduced range forced in.
    dhk::Poly raw{};
    for (int i = 0; i < dhk::N; ++i) raw[i] = uint16_t(rng() & 0xFFF);
    raw[0] = 4095;
    raw[1] = 3329;
    raw[2] = 3328;
    raw[3] = 0;
    for (int i = 4; i < 40; ++i) raw[i] = uint16_t(3329 + rng() % (4096 - 3329));
    dhk::Bytes encoded(384, 0);
    for (int i = 0; i < dhk::N; ++i) {
      for (int b = 0; b < 12; ++b) {
        size_t bit = size_t(12 * i + b);
        encoded[bit / 8] |= uint8_t(((raw[i] >> b) & 1) << (bit % 8));
      }
      if (raw[i] >= dhk::Q) ++key.raw_over_q;
    }
    key.s_hat.push_back(dhk::byte_decode(encoded, 12));

    dhk::Poly t{};
    for (int i = 0; i < dhk::N; ++i) t[i] = uint16_t(rng() % dhk::Q);
    key.t_hat.push_back(t);
  }
  dhk::Bytes ek;
  for (int j = 0; j < key.k; ++j) {
    dhk::Bytes part = dhk::byte_encode(key.t_hat[j], 12);
    ek.insert(ek.end(), part.begin(), part.end());
  }
  dhk::Bytes rho(32);
  for (auto& b : rho) b = uint8_t(rng());
  ek.insert(ek.end(), rho.begin(), rho.end());
  key.rho = to_words(rho);
  key.hek = to_words(dhk::sha3_256(ek));
  dhk::Bytes z(32);
  for (auto& b : z) b = uint8_t(rng());
  key.z = to_words(z);
  return key;
}

// IMPORT DRIVER
// Presents the dk stream with random gaps, as the DMA would, and then the hash flag.
void drive_import(Bench& bench, const SlotKey& key, double density, bool hash_equal,
                  int stop_after_beats = -1, bool abort_instead = false,
                  uint32_t abort_mask = 0) {
  struct Beat {
    bool is_word;
    uint32_t value;
  };
  std::deque<Beat> beats;
  for (auto& poly : key.s_hat)
    for (uint16_t c : poly) beats.push_back({false, c});
  for (auto& poly : key.t_hat)
    for (uint16_t c : poly) beats.push_back({false, c});
  for (uint32_t w : key.rho) beats.push_back({true, w});
  for (uint32_t w : key.hek) beats.push_back({true, w});
  for (uint32_t w : key.z) beats.push_back({true, w});

  std::bernoulli_distribution present(density);
  int sent = 0;
  while (!beats.empty()) {
    if (stop_after_beats >= 0 && sent == stop_after_beats) {
      if (abort_instead) {
        bench.top()->i_abort = 1;
        bench.top()->i_abort_zeroize = abort_mask;
        bench.tick();
      }
      return;
    }
    bool presented = present(bench.rng());
    if (presented) {
      Beat beat = beats.front();
      beats.pop_front();
      if (beat.is_word) {
        bench.top()->i_word_valid = 1;
        bench.top()->i_word = beat.value;
      } else {
        bench.top()->i_coef_valid = 1;
        bench.top()->i_coef = uint16_t(beat.value);
      }
      ++sent;
    }
    bench.tick();
    if (presented && beats.empty()) bench.last_beat = bench.cycle();
  }
  if (stop_after_beats >= 0) return;
  bench.idle(3);
  bench.top()->i_hash_valid = 1;
  bench.top()->i_hash_equal = hash_equal;
  bench.tick();
}

// The load ends with one o_load_done pulse within three cycles of its last beat.
void check_load_done(Bench& bench, const char* what) {
  TB_CHECK(bench.load_done.size() == 1, "%s: %zu load-done pulses", what, bench.load_done.size());
  if (bench.load_done.size() != 1) return;
  uint64_t after = bench.load_done[0] - bench.last_beat;
  TB_CHECK(after >= 1 && after <= 3, "%s: load done %llu cycles after the last beat", what,
           (unsigned long long)after);
}

bool import_key(Bench& bench, int slot, const SlotKey& key, int policy, bool hash_equal = true) {
  bench.clear_streams();
  bench.command(encode_cmd(KS_IMPORT, slot, 0, key.pset, policy));
  TB_CHECK(!(bench.top()->o_slot_valid >> slot & 1), "slot %d valid during its import", slot);
  drive_import(bench, key, 0.6, hash_equal);
  int waited = 0;
  while (bench.top()->o_busy && waited < 100) {
    bench.tick();
    ++waited;
  }
  check_load_done(bench, "import");
  bench.command(encode_cmd(KS_COMMIT, slot));
  bench.idle(2);
  return bench.top()->o_slot_valid >> slot & 1;
}

// READ-BACK CHECKS
struct ReadS {
  std::vector<CoefSh> beats;
  bool timing_ok = true;
};

ReadS read_s(Bench& bench, int slot, int poly) {
  bench.clear_streams();
  uint64_t issued = bench.command(encode_cmd(KS_READ_S, slot, poly));
  uint64_t busy = bench.idle_after(issued, 270);
  TB_CHECK(busy == READ_S_BUSY, "READ_S busy for %llu cycles", (unsigned long long)busy);
  ReadS out;
  for (size_t i = 0; i < bench.s_beats.size(); ++i) {
    // The monitor sees cycle c + 1 after edge c.
    uint64_t cycle_seen = bench.s_beats[i].first + 1;
    if (cycle_seen != issued + READ_S_FIRST + i) out.timing_ok = false;
    out.beats.push_back(bench.s_beats[i].second);
  }
  return out;
}

uint16_t recombine(const CoefSh& beat) {
  return uint16_t((beat.share[0] + beat.share[1] + beat.share[2]) % dhk::Q);
}

// Checks a slot's s-hat over two passes: value, canonical shares, no share equal to
// the value beyond chance, and every share moved by the refresh.
void check_s(Bench& bench, int slot, const SlotKey& key, const char* what) {
  for (int j = 0; j < key.k; ++j) {
    ReadS first = read_s(bench, slot, j);
    ReadS second = read_s(bench, slot, j);
    TB_CHECK(first.beats.size() == 256 && second.beats.size() == 256,
             "%s: slot %d poly %d gave %zu and %zu beats", what, slot, j, first.beats.size(),
             second.beats.size());
    TB_CHECK(first.timing_ok && second.timing_ok, "%s: slot %d poly %d stream timing", what, slot,
             j);
    if (first.beats.size() != 256 || second.beats.size() != 256) continue;
    int wrong = 0;
    int over_q = 0;
    int unchanged = 0;
    std::array<int, SHARES> equal_value{};
    for (int i = 0; i < 256; ++i) {
      uint16_t want = key.s_hat[j][i];
      for (const ReadS* pass : {&first, &second}) {
        const CoefSh& beat = pass->beats[i];
        if (recombine(beat) != want) ++wrong;
        for (int d = 0; d < SHARES; ++d) {
          if (beat.share[d] >= dhk::Q) ++over_q;
          if (beat.share[d] == want) ++equal_value[d];
        }
      }
      for (int d = 0; d < SHARES; ++d) {
        if (first.beats[i].share[d] == second.beats[i].share[d]) ++unchanged;
      }
    }
    TB_CHECK(wrong == 0, "%s: slot %d poly %d, %d coefficients recombine wrong", what, slot, j,
             wrong);
    TB_CHECK(over_q == 0, "%s: slot %d poly %d, %d shares at or above q", what, slot, j, over_q);
    TB_CHECK(unchanged == 0, "%s: slot %d poly %d, %d shares not moved by the refresh", what, slot,
             j, unchanged);
    // 512 beats a share at 1/q each: expected 0.15, so five or more is not chance.
    for (int d = 0; d < SHARES; ++d) {
      TB_CHECK(equal_value[d] < 5, "%s: slot %d poly %d, share %d equals the value %d times",
               what, slot, j, d, equal_value[d]);
    }
  }
}

std::vector<ZSh> read_z(Bench& bench, int slot, bool* timing_ok) {
  bench.clear_streams();
  uint64_t issued = bench.command(encode_cmd(KS_READ_Z, slot));
  uint64_t busy = bench.idle_after(issued, 15);
  TB_CHECK(busy == READ_Z_BUSY, "READ_Z busy for %llu cycles", (unsigned long long)busy);
  std::vector<ZSh> out;
  *timing_ok = true;
  for (size_t i = 0; i < bench.z_beats.size(); ++i) {
    if (bench.z_beats[i].first + 1 != issued + READ_Z_FIRST + i) *timing_ok = false;
    out.push_back(bench.z_beats[i].second);
  }
  return out;
}

void check_z(Bench& bench, int slot, const Words& want, const char* what) {
  bool timing_a = false;
  bool timing_b = false;
  std::vector<ZSh> first = read_z(bench, slot, &timing_a);
  std::vector<ZSh> second = read_z(bench, slot, &timing_b);
  TB_CHECK(first.size() == 8 && second.size() == 8, "%s: z of slot %d gave %zu and %zu beats",
           what, slot, first.size(), second.size());
  TB_CHECK(timing_a && timing_b, "%s: z stream timing of slot %d", what, slot);
  if (first.size() != 8 || second.size() != 8) return;
  for (int w = 0; w < 8; ++w) {
    for (const auto* pass : {&first, &second}) {
      const ZSh& beat = (*pass)[w];
      TB_CHECK((beat.share[0] ^ beat.share[1] ^ beat.share[2]) == want[w],
               "%s: z word %d of slot %d recombines to %08x, want %08x", what, w, slot,
               beat.share[0] ^ beat.share[1] ^ beat.share[2], want[w]);
      for (int d = 0; d < SHARES; ++d) {
        TB_CHECK(want[w] == 0 || beat.share[d] != want[w],
                 "%s: z word %d share %d equals the value", what, w, d);
      }
    }
    for (int d = 0; d < SHARES; ++d) {
      TB_CHECK(first[w].share[d] != second[w].share[d], "%s: z word %d share %d not refreshed",
               what, w, d);
    }
  }
}

void check_public(Bench& bench, int region, const SlotKey& key, const char* what) {
  for (int j = 0; j < key.k; ++j) {
    bench.clear_streams();
    uint64_t issued = bench.command(encode_cmd(KS_READ_T, region, j));
    uint64_t busy = bench.idle_after(issued, 265);
    TB_CHECK(busy == READ_T_BUSY, "READ_T busy for %llu cycles", (unsigned long long)busy);
    TB_CHECK(bench.t_beats.size() == 256, "%s: t-hat %d of region %d gave %zu beats", what, j,
             region, bench.t_beats.size());
    int wrong = 0;
    bool timing = true;
    for (size_t i = 0; i < bench.t_beats.size() && i < 256; ++i) {
      if (bench.t_beats[i].second != key.t_hat[j][i]) ++wrong;
      if (bench.t_beats[i].first + 1 != issued + READ_T_FIRST + i) timing = false;
    }
    TB_CHECK(wrong == 0, "%s: t-hat %d of region %d, %d coefficients wrong", what, j, region,
             wrong);
    TB_CHECK(timing, "%s: t-hat stream timing", what);
  }
  for (int part = 0; part < 2; ++part) {
    bench.clear_streams();
    uint64_t issued = bench.command(encode_cmd(part ? KS_READ_HEK : KS_READ_RHO, region));
    uint64_t busy = bench.idle_after(issued, 15);
    TB_CHECK(busy == READ_WORD_BUSY, "word read busy for %llu cycles", (unsigned long long)busy);
    const Words& want = part ? key.hek : key.rho;
    TB_CHECK(bench.word_beats.size() == 8, "%s: %s of region %d gave %zu beats", what,
             part ? "H(ek)" : "rho", region, bench.word_beats.size());
    bool timing = true;
    for (size_t i = 0; i < bench.word_beats.size() && i < 8; ++i) {
      TB_CHECK(bench.word_beats[i].second == want[i], "%s: %s word %zu of region %d wrong", what,
               part ? "H(ek)" : "rho", i, region);
      if (bench.word_beats[i].first + 1 != issued + READ_WORD_FIRST + i) timing = false;
    }
    TB_CHECK(timing, "%s: word stream timing", what);
  }
}

// Reads a region with zero randomness, so the raw stored shares come out.
void check_region_zero(Bench& bench, int region, const char* what) {
  bench.zero_randomness = true;
  int nonzero = 0;
  if (region != SCRATCH) {
    for (int j = 0; j < 4; ++j) {
      ReadS pass = read_s(bench, region, j);
      TB_CHECK(pass.beats.size() == 256, "%s: slot %d poly %d gave %zu beats", what, region, j,
               pass.beats.size());
      for (auto& beat : pass.beats)
        for (int d = 0; d < SHARES; ++d) nonzero += beat.share[d] != 0;
    }
    bool timing = false;
    std::vector<ZSh> z = read_z(bench, region, &timing);
    TB_CHECK(z.size() == 8, "%s: z of slot %d gave %zu beats", what, region, z.size());
    for (auto& beat : z)
      for (int d = 0; d < SHARES; ++d) nonzero += beat.share[d] != 0;
  }
  for (int j = 0; j < 4; ++j) {
    bench.clear_streams();
    bench.command(encode_cmd(KS_READ_T, region, j));
    bench.idle(265);
    for (auto& beat : bench.t_beats) nonzero += beat.second != 0;
  }
  for (int part = 0; part < 2; ++part) {
    bench.clear_streams();
    bench.command(encode_cmd(part ? KS_READ_HEK : KS_READ_RHO, region));
    bench.idle(15);
    for (auto& beat : bench.word_beats) nonzero += beat.second != 0;
  }
  bench.zero_randomness = false;
  TB_CHECK(nonzero == 0, "%s: region %d holds %d non-zero values", what, region, nonzero);
}

// KEY OUTPUT
std::array<std::array<uint32_t, 8>, SHARES> random_key_shares(std::mt19937_64& rng) {
  std::array<std::array<uint32_t, 8>, SHARES> shares{};
  for (auto& share : shares)
    for (auto& w : share) w = uint32_t(rng());
  return shares;
}

void load_key(Bench& bench, const std::array<std::array<uint32_t, 8>, SHARES>& shares) {
  bench.top()->i_key_valid = 1;
  for (int d = 0; d < SHARES; ++d)
    for (int w = 0; w < 8; ++w) bench.top()->i_key[8 * d + w] = shares[d][w];
  bench.tick();
}

std::array<uint32_t, 8> combine_key(const std::array<std::array<uint32_t, 8>, SHARES>& shares) {
  std::array<uint32_t, 8> out{};
  for (int w = 0; w < 8; ++w) out[w] = shares[0][w] ^ shares[1][w] ^ shares[2][w];
  return out;
}


// COMMAND SLIP
// A command whose store, load or key output is still busy with an earlier command is
// dropped with one o_fault pulse. The command under way keeps its values and its timing,
// and the dropped one leaves no trace in the stores or the slot state.
long faults_in(Bench& bench, int cycles) {
  long before = bench.faults;
  bench.idle(cycles);
  return bench.faults - before;
}

void command_slip(Bench& bench, int slot, const SlotKey& key) {
  tb::begin_case("keyslot", "command_slip");
  uint8_t valid = bench.top()->o_slot_valid;

  // READ_S into READ_S: 256 beats of the first polynomial at their cycles, free at 260
  for (int at : {1, 100, 259}) {
    bench.clear_streams();
    long before = bench.faults;
    uint64_t issued = bench.command(encode_cmd(KS_READ_S, slot, 0));
    bench.idle(at - 1);
    bench.command(encode_cmd(KS_READ_S, slot, 1));
    TB_CHECK(bench.top()->o_fault, "READ_S slip at %d: no fault in the next cycle", at);
    uint64_t free_at = bench.idle_after(issued, 270 - at);
    TB_CHECK(bench.faults - before == 1, "READ_S slip at %d: %ld fault pulses", at, bench.faults - before);
    TB_CHECK(free_at == READ_S_BUSY, "READ_S slip at %d: free after %llu cycles", at,
             (unsigned long long)free_at);
    bool right = bench.s_beats.size() == 256;
    for (size_t i = 0; i < bench.s_beats.size() && right; ++i) {
      right = recombine(bench.s_beats[i].second) == key.s_hat[0][i] &&
              bench.s_beats[i].first + 1 == issued + READ_S_FIRST + i;
    }
    TB_CHECK(right, "READ_S slip at %d: stream of %zu beats differs", at, bench.s_beats.size());
  }

  // READ_RHO into READ_T, READ_T into READ_HEK and READ_Z into READ_Z
  {
    bench.clear_streams();
    long before = bench.faults;
    uint64_t issued = bench.command(encode_cmd(KS_READ_T, slot, 1));
    bench.idle(49);
    bench.command(encode_cmd(KS_READ_RHO, slot));
    uint64_t free_at = bench.idle_after(issued, 265);
    TB_CHECK(bench.faults - before == 1 && free_at == READ_T_BUSY, "READ_T slip: %ld faults, free after %llu",
             bench.faults - before, (unsigned long long)free_at);
    bool right = bench.t_beats.size() == 256 && bench.word_beats.empty();
    for (size_t i = 0; i < bench.t_beats.size() && right; ++i) right = bench.t_beats[i].second == key.t_hat[1][i];
    TB_CHECK(right, "READ_T slip: %zu t-hat and %zu word beats", bench.t_beats.size(), bench.word_beats.size());

    bench.clear_streams();
    before = bench.faults;
    issued = bench.command(encode_cmd(KS_READ_HEK, slot));
    bench.command(encode_cmd(KS_READ_T, slot, 0));
    free_at = bench.idle_after(issued, 15);
    TB_CHECK(bench.faults - before == 1 && free_at == READ_WORD_BUSY, "READ_HEK slip: %ld faults, free after %llu",
             bench.faults - before, (unsigned long long)free_at);
    right = bench.word_beats.size() == 8 && bench.t_beats.empty();
    for (size_t i = 0; i < bench.word_beats.size() && right; ++i) right = bench.word_beats[i].second == key.hek[i];
    TB_CHECK(right, "READ_HEK slip: %zu word and %zu t-hat beats", bench.word_beats.size(), bench.t_beats.size());

    bench.clear_streams();
    before = bench.faults;
    issued = bench.command(encode_cmd(KS_READ_Z, slot));
    bench.idle(4);
    bench.command(encode_cmd(KS_READ_Z, slot));
    free_at = bench.idle_after(issued, 15);
    TB_CHECK(bench.faults - before == 1 && free_at == READ_Z_BUSY, "READ_Z slip: %ld faults, free after %llu",
             bench.faults - before, (unsigned long long)free_at);
    right = bench.z_beats.size() == 8;
    for (size_t w = 0; w < bench.z_beats.size() && right; ++w) {
      const ZSh& beat = bench.z_beats[w].second;
      right = (beat.share[0] ^ beat.share[1] ^ beat.share[2]) == key.z[w];
    }
    TB_CHECK(right, "READ_Z slip: %zu z beats", bench.z_beats.size());
  }

  // Loads and reads beside LOAD_EK: a second load and a read of the public store are
  // dropped, while a read of the secret store, which is free, is taken
  SlotKey peer = make_key(bench.rng(), 2);
  {
    bench.clear_streams();
    long before = bench.faults;
    bench.command(encode_cmd(KS_LOAD_EK, SCRATCH, 0, peer.pset));
    size_t total = size_t(peer.k) * 256;
    size_t coef = 0;
    size_t word = 0;
    int cycle = 0;
    long expected = 0;
    while (word < 8) {
      if (cycle == 20 || cycle == 300 || cycle == 600 || cycle == 900) {
        static const uint32_t kDropped[4] = {KS_FILL_Z, KS_READ_T, KS_FILL_T, KS_IMPORT};
        int n = cycle == 20 ? 0 : cycle == 300 ? 1 : cycle == 600 ? 2 : 3;
        uint32_t region = n == 0 ? (slot + 1) % 4 : n == 1 ? SCRATCH : n == 2 ? SCRATCH : (slot + 2) % 4;
        bench.top()->i_cmd_valid = 1;
        bench.top()->i_cmd = encode_cmd(kDropped[n], region, 0, peer.pset);
        ++expected;
      } else if (cycle == 400) {
        bench.top()->i_cmd_valid = 1;
        bench.top()->i_cmd = encode_cmd(KS_READ_S, slot, 2);
      }
      if (coef < total) {
        bench.top()->i_coef_valid = 1;
        bench.top()->i_coef = peer.t_hat[coef / 256][coef % 256];
        ++coef;
      } else {
        bench.top()->i_word_valid = 1;
        bench.top()->i_word = peer.rho[word++];
      }
      bench.tick();
      ++cycle;
    }
    bench.wait_not_busy();
    TB_CHECK(bench.faults - before == expected, "beside LOAD_EK: %ld fault pulses, %ld commands dropped",
             bench.faults - before, expected);
    TB_CHECK(bench.load_done.size() == 1, "LOAD_EK with slips gave %zu load-done pulses", bench.load_done.size());
    bool right = bench.s_beats.size() == 256;
    for (size_t i = 0; i < bench.s_beats.size() && right; ++i) right = recombine(bench.s_beats[i].second) == key.s_hat[2][i];
    TB_CHECK(right, "READ_S beside LOAD_EK: %zu beats", bench.s_beats.size());
    TB_CHECK(bench.top()->o_slot_valid == valid && !bench.top()->o_zeroize_busy,
             "dropped loads changed the slots: valid %x, zeroize %d", bench.top()->o_slot_valid,
             bench.top()->o_zeroize_busy);
    for (int j = 0; j < peer.k; ++j) {
      bench.clear_streams();
      bench.command(encode_cmd(KS_READ_T, SCRATCH, j));
      bench.idle(265);
      bool equal = bench.t_beats.size() == 256;
      for (size_t i = 0; i < bench.t_beats.size() && equal; ++i) equal = bench.t_beats[i].second == peer.t_hat[j][i];
      TB_CHECK(equal, "scratch t-hat %d after the dropped loads", j);
    }
    bench.clear_streams();
    bench.command(encode_cmd(KS_READ_RHO, SCRATCH));
    bench.idle(15);
    bool equal = bench.word_beats.size() == 8;
    for (size_t i = 0; i < bench.word_beats.size() && equal; ++i) equal = bench.word_beats[i].second == peer.rho[i];
    TB_CHECK(equal, "scratch rho after the dropped loads");
  }

  // KEY_OUT into an offer: the offer keeps its shares and its timeout, nothing is unmasked
  {
    auto shares = random_key_shares(bench.rng());
    load_key(bench, shares);
    bench.clear_streams();
    bench.sink_delay = -1;
    bench.top()->i_kb_timeout = 30;
    long before = bench.faults;
    bench.command(encode_cmd(KS_KEY_OUT, slot, 0, 0, 1, 0x5A5A));
    bench.idle(10);
    bench.command(encode_cmd(KS_KEY_OUT, slot, 0, 0, 0));
    bench.idle(40);
    TB_CHECK(bench.faults - before == 1, "KEY_OUT slip: %ld fault pulses", bench.faults - before);
    TB_CHECK(bench.kb_valid_cycles == 30 && bench.kb_timeouts == 1 && bench.key_mem_beats.empty(),
             "KEY_OUT slip: offer of %d cycles, %d timeouts, %zu memory beats", bench.kb_valid_cycles,
             bench.kb_timeouts, bench.key_mem_beats.size());
    bench.sink_delay = 0;
    bench.top()->i_kb_timeout = 0x10000;
  }

  // Dropped by the abort rule, not reported: a load in the abort cycle. A read in that
  // cycle is taken when its store is free.
  {
    long before = bench.faults;
    bench.top()->i_abort = 1;
    bench.command(encode_cmd(KS_FILL_T, SCRATCH));
    bench.clear_streams();
    bench.top()->i_abort = 1;
    bench.command(encode_cmd(KS_READ_RHO, slot));
    bench.idle(15);
    TB_CHECK(bench.faults == before, "commands in the cycle of an abort raised o_fault");
    TB_CHECK(bench.word_beats.size() == 8, "READ_RHO in the abort cycle gave %zu beats", bench.word_beats.size());
    bench.wait_not_busy();
  }

  // A read that meets the zeroize of an abort mask takes the store and is not reported
  {
    int other = (slot + 3) % 4;
    long before = bench.faults;
    bench.top()->i_abort = 1;
    bench.top()->i_abort_zeroize = 1u << other;
    bench.tick();
    bench.idle(30);
    TB_CHECK(bench.top()->o_zeroize_busy, "no zeroize running for the read");
    bench.clear_streams();
    bench.command(encode_cmd(KS_READ_T, slot, 0));
    bench.idle(265);
    bench.wait_not_busy();
    bool equal = bench.t_beats.size() == 256;
    for (size_t i = 0; i < bench.t_beats.size() && equal; ++i) equal = bench.t_beats[i].second == key.t_hat[0][i];
    TB_CHECK(equal && bench.faults == before, "READ_T during a zeroize: %zu beats, %ld faults",
             bench.t_beats.size(), bench.faults - before);
  }

  // Normal commands afterwards
  TB_CHECK(bench.top()->o_slot_valid >> slot & 1, "slot %d lost its key in the slips", slot);
  check_s(bench, slot, key, "after the slips");
  check_z(bench, slot, key.z, "after the slips");
  check_public(bench, slot, key, "after the slips");
  TB_CHECK(faults_in(bench, 10) == 0, "fault pulse without a slip");
}

// KS_DISCARD AS THE CLEAR
// DISCARD is taken in any state and never reported. It ends an open load at once and
// queues the zeroize of its slot. A read under way runs to its end, so the unit is idle
// once the read and the zeroize are done.
void discard_while_busy(Bench& bench, int slot) {
  tb::begin_case("keyslot", "discard_while_busy");
  SlotKey key = make_key(bench.rng(), 0);
  long before = bench.faults;

  // In the s beats of an IMPORT
  bench.clear_streams();
  bench.command(encode_cmd(KS_IMPORT, slot, 0, key.pset, 0));
  drive_import(bench, key, 0.7, true, 100);
  bench.command(encode_cmd(KS_DISCARD, slot));
  for (int w = 0; w < 20; ++w) {
    bench.top()->i_coef_valid = 1;
    bench.top()->i_coef = key.s_hat[0][w];
    bench.tick();
  }
  uint64_t waited = 0;
  while (bench.top()->o_busy && waited < 2000) {
    bench.tick();
    ++waited;
  }
  TB_CHECK(!bench.top()->o_busy && waited <= ZEROIZE_CYCLES, "unit busy %llu cycles after DISCARD in an IMPORT",
           (unsigned long long)waited);
  TB_CHECK(bench.load_done.empty() && !(bench.top()->o_slot_valid >> slot & 1),
           "DISCARD in an IMPORT: %zu load-done pulses, slot valid %d", bench.load_done.size(),
           bench.top()->o_slot_valid >> slot & 1);
  check_region_zero(bench, slot, "DISCARD in an IMPORT");

  // In a READ_S of another slot
  TB_CHECK(import_key(bench, slot, key, 0), "slot %d not valid after import", slot);
  int other = (slot + 1) % 4;
  bench.clear_streams();
  uint64_t issued = bench.command(encode_cmd(KS_READ_S, slot, 1));
  bench.idle(60);
  bench.command(encode_cmd(KS_DISCARD, other));
  waited = 0;
  while (bench.top()->o_busy && waited < 2000) {
    bench.tick();
    ++waited;
  }
  TB_CHECK(!bench.top()->o_busy && bench.cycle() - issued <= READ_S_BUSY + ZEROIZE_CYCLES + 2,
           "unit busy %llu cycles after a READ_S with a DISCARD", (unsigned long long)(bench.cycle() - issued));
  bool right = bench.s_beats.size() == 256;
  for (size_t i = 0; i < bench.s_beats.size() && right; ++i) right = recombine(bench.s_beats[i].second) == key.s_hat[1][i];
  TB_CHECK(right, "READ_S with a DISCARD: %zu beats", bench.s_beats.size());
  TB_CHECK(bench.faults == before, "DISCARD raised o_fault");
  check_s(bench, slot, key, "after a DISCARD of another slot");
}
}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  Bench bench(context.get());
  bench.seed(uint64_t(context->randSeed()) * 0x9E3779B97F4A7C15ull + 1);

  // RESET SWEEP
  bench.reset();
  TB_CHECK(!bench.top()->o_sweep_done, "sweep done right after reset");
  int sweep = 0;
  while (!bench.top()->o_sweep_done && sweep < 4000) {
    TB_CHECK(bench.top()->o_slot_valid == 0, "slot valid during the sweep");
    bench.tick();
    ++sweep;
  }
  std::printf("sweep: %d cycles after reset release\n", sweep);
  TB_CHECK(sweep == SWEEP_CYCLES, "sweep took %d cycles, documented %d", sweep, SWEEP_CYCLES);
  TB_CHECK(sweep <= 2048, "sweep over 2,048 cycles");
  for (int region = 0; region <= SCRATCH; ++region) check_region_zero(bench, region, "after sweep");

  // IMPORT AND READ-BACK
  std::array<SlotKey, 4> keys;
  keys[0] = make_key(bench.rng(), 1);
  keys[1] = make_key(bench.rng(), 0);
  keys[2] = make_key(bench.rng(), 2);
  keys[3] = make_key(bench.rng(), 1);
  int reduced = 0;
  for (auto& key : keys) reduced += key.raw_over_q;
  std::printf("import: %d of the s coefficients were reduced from 3329..4095\n", reduced);

  TB_CHECK(import_key(bench, 0, keys[0], 0), "slot 0 not valid after import");
  TB_CHECK(import_key(bench, 1, keys[1], 1), "slot 1 not valid after import");
  TB_CHECK(import_key(bench, 2, keys[2], 0), "slot 2 not valid after import");
  TB_CHECK(bench.top()->o_slot_valid == 0x7, "valid bits %x after three imports",
           bench.top()->o_slot_valid);
  TB_CHECK(bench.top()->o_slot_pset == (1u | 0u << 2 | 2u << 4), "pset bits %x",
           bench.top()->o_slot_pset);
  TB_CHECK(bench.top()->o_slot_policy == 0x2, "policy bits %x", bench.top()->o_slot_policy);
  for (int slot = 0; slot < 3; ++slot) {
    check_s(bench, slot, keys[slot], "import");
    check_z(bench, slot, keys[slot].z, "import");
    check_public(bench, slot, keys[slot], "import");
  }

  // VALID-BIT RULES
  // Hash mismatch: the slot ends zeroized and empty.
  TB_CHECK(!import_key(bench, 3, keys[3], 0, false), "slot 3 valid after a hash mismatch");
  bench.wait_not_busy();
  check_region_zero(bench, 3, "hash mismatch");

  // Commit without any hash result is refused.
  bench.command(encode_cmd(KS_IMPORT, 3, 0, keys[3].pset, 0));
  drive_import(bench, keys[3], 0.8, true, 2 * keys[3].k * 256 + 24);
  bench.idle(4);
  bench.command(encode_cmd(KS_COMMIT, 3));
  bench.idle(2);
  TB_CHECK(!(bench.top()->o_slot_valid >> 3 & 1), "slot 3 valid after a commit without hash");
  bench.wait_not_busy();
  check_region_zero(bench, 3, "commit without hash");

  // Abort in mid-load over a valid slot: the target is zeroized, the rest kept.
  TB_CHECK(import_key(bench, 3, keys[3], 0), "slot 3 not valid after import");
  bench.command(encode_cmd(KS_IMPORT, 3, 0, keys[0].pset, 0));
  TB_CHECK(!(bench.top()->o_slot_valid >> 3 & 1), "slot 3 valid once its import started");
  drive_import(bench, keys[0], 0.7, true, 300, true, 0);
  bench.idle(2);
  TB_CHECK(!(bench.top()->o_slot_valid >> 3 & 1), "slot 3 valid after an aborted import");
  int zero_wait = 0;
  while (bench.top()->o_zeroize_busy && zero_wait < 2000) {
    bench.tick();
    ++zero_wait;
  }
  std::printf("zeroize after abort: %d cycles\n", zero_wait);
  TB_CHECK(!bench.top()->o_zeroize_busy, "zeroize after abort did not end");
  check_region_zero(bench, 3, "abort during import");
  TB_CHECK(bench.top()->o_slot_valid == 0x7, "other slots changed by the abort: %x",
           bench.top()->o_slot_valid);
  check_s(bench, 0, keys[0], "after abort");

  // Discard in mid-load.
  bench.command(encode_cmd(KS_IMPORT, 3, 0, keys[3].pset, 0));
  drive_import(bench, keys[3], 0.7, true, 1000);
  bench.command(encode_cmd(KS_DISCARD, 3));
  bench.idle(2);
  TB_CHECK(!(bench.top()->o_slot_valid >> 3 & 1), "slot 3 valid after discard");
  bench.wait_not_busy();
  check_region_zero(bench, 3, "discard");

  // A stop in the z words of an IMPORT, as the sequencer gives it after a hash mismatch: the
  // load ends at the stop, and the words still on their way, one of them in the stop cycle
  // itself, are dropped. The stop leaves the slot to the discard that follows it.
  {
    bench.clear_streams();
    const SlotKey& key = keys[3];
    bench.command(encode_cmd(KS_IMPORT, 3, 0, key.pset, 0));
    const int z_first = 2 * key.k * 256 + 16;
    drive_import(bench, key, 0.8, false, z_first + 3);
    bench.top()->i_hash_valid = 1;
    bench.top()->i_hash_equal = 0;
    bench.tick();
    for (int w = 3; w < 8; ++w) {
      bench.top()->i_stop = w < 5;
      bench.top()->i_word_valid = 1;
      bench.top()->i_word = key.z[size_t(w)];
      bench.tick();
    }
    TB_CHECK(!bench.top()->o_busy, "unit busy after a stop in the z words");
    TB_CHECK(bench.load_done.empty(), "load done after a stop in the z words");
    TB_CHECK(!(bench.top()->o_slot_valid >> 3 & 1), "slot 3 valid after a stop in the z words");
    bench.command(encode_cmd(KS_DISCARD, 3));
    bench.wait_not_busy();
    check_region_zero(bench, 3, "stop in the z words");
    TB_CHECK(bench.top()->o_slot_valid == 0x7, "stop in the z words changed other slots: %x",
             bench.top()->o_slot_valid);
  }

  // A discard with no load open still zeroizes the slot it names. A job can fail in its
  // first load, before the IMPORT command has reached the unit.
  TB_CHECK(import_key(bench, 3, keys[3], 0), "slot 3 not valid after import");
  bench.wait_not_busy();
  bench.command(encode_cmd(KS_DISCARD, 3));
  bench.idle(1);
  TB_CHECK(!(bench.top()->o_slot_valid >> 3 & 1), "slot 3 valid after a discard with no load open");
  bench.wait_not_busy();
  check_region_zero(bench, 3, "discard with no load open");
  TB_CHECK(bench.top()->o_slot_valid == 0x7, "discard with no load open changed other slots: %x",
           bench.top()->o_slot_valid);

  // An IMPORT may follow the OPEN of its own slot, and commits as usual
  bench.command(encode_cmd(KS_OPEN, 3, 0, keys[3].pset, 0));
  bench.idle(1);
  TB_CHECK(import_key(bench, 3, keys[3], 0), "IMPORT after OPEN of its slot not valid");
  check_s(bench, 3, keys[3], "IMPORT after OPEN");
  bench.command(encode_cmd(KS_ZEROIZE, 3));
  bench.wait_not_busy();
  TB_CHECK(bench.top()->o_slot_valid == 0x7, "valid bits %x after IMPORT after OPEN", bench.top()->o_slot_valid);

  // Abort with no load: only the masked slots change.
  bench.top()->i_abort = 1;
  bench.top()->i_abort_zeroize = 0;
  bench.tick();
  bench.wait_not_busy();
  TB_CHECK(bench.top()->o_slot_valid == 0x7, "abort without mask changed slots: %x",
           bench.top()->o_slot_valid);
  check_s(bench, 1, keys[1], "abort without mask");

  // Reads run to their end through an abort, because their consumers were commanded beside
  // them. The slot stays whole and the streamed values are the key's.
  bench.clear_streams();
  bench.command(encode_cmd(KS_READ_S, 2, 1));
  bench.idle(100);
  bench.top()->i_abort = 1;
  bench.command(encode_cmd(KS_NOP, 0));
  bench.wait_not_busy();
  TB_CHECK(bench.s_beats.size() == 256, "READ_S gave %zu beats around an abort", bench.s_beats.size());
  {
    bool values = bench.s_beats.size() == 256;
    for (size_t n = 0; values && n < 256; ++n) {
      const CoefSh& beat = bench.s_beats[n].second;
      uint32_t sum = (uint32_t(beat.share[0]) + beat.share[1] + beat.share[2]) % dhk::Q;
      values = sum == keys[2].s_hat[1][n];
    }
    TB_CHECK(values, "READ_S values across an abort differ from the key");
  }
  TB_CHECK(bench.top()->o_slot_valid == 0x7, "abort during READ_S changed slots");
  check_s(bench, 2, keys[2], "abort during READ_S");
  check_z(bench, 2, keys[2].z, "abort during READ_S");

  bench.clear_streams();
  bench.command(encode_cmd(KS_READ_Z, 0));
  bench.idle(3);
  bench.top()->i_abort = 1;
  bench.command(encode_cmd(KS_NOP, 0));
  bench.wait_not_busy();
  TB_CHECK(bench.z_beats.size() == 8, "READ_Z gave %zu beats around an abort", bench.z_beats.size());
  {
    bool values = bench.z_beats.size() == 8;
    for (size_t w = 0; values && w < 8; ++w) {
      const ZSh& beat = bench.z_beats[w].second;
      values = (beat.share[0] ^ beat.share[1] ^ beat.share[2]) == keys[0].z[w];
    }
    TB_CHECK(values, "READ_Z values across an abort differ from the key");
  }
  check_z(bench, 0, keys[0].z, "abort during READ_Z");

  bench.clear_streams();
  bench.command(encode_cmd(KS_READ_T, 0, 0));
  bench.idle(40);
  bench.top()->i_abort = 1;
  bench.command(encode_cmd(KS_NOP, 0));
  bench.wait_not_busy();
  TB_CHECK(bench.t_beats.size() == 256, "READ_T gave %zu beats around an abort", bench.t_beats.size());
  {
    bool values = bench.t_beats.size() == 256;
    for (size_t n = 0; values && n < 256; ++n) values = bench.t_beats[n].second == keys[0].t_hat[0][n];
    TB_CHECK(values, "READ_T values across an abort differ from the key");
  }

  // A read issued in the cycle of an abort is taken and runs in full
  bench.clear_streams();
  bench.top()->i_abort = 1;
  bench.command(encode_cmd(KS_READ_RHO, 1));
  bench.wait_not_busy();
  TB_CHECK(bench.word_beats.size() == 8, "READ_RHO in the cycle of an abort gave %zu words",
           bench.word_beats.size());
  {
    bool values = bench.word_beats.size() == 8;
    for (size_t w = 0; values && w < 8; ++w) values = bench.word_beats[w].second == keys[1].rho[w];
    TB_CHECK(values, "READ_RHO in the cycle of an abort gave wrong words");
  }

  // An IMPORT in the cycle of an abort does not start, so its slot stays valid.
  bench.top()->i_abort = 1;
  bench.command(encode_cmd(KS_IMPORT, 0, 0, keys[0].pset, 0));
  bench.wait_not_busy();
  TB_CHECK(bench.top()->o_slot_valid == 0x7, "IMPORT with an abort changed slots: %x",
           bench.top()->o_slot_valid);
  check_z(bench, 0, keys[0].z, "IMPORT with an abort");

  // A commit while the load is still running is refused.
  bench.clear_streams();
  bench.command(encode_cmd(KS_IMPORT, 3, 0, keys[3].pset, 0));
  drive_import(bench, keys[3], 0.8, true, 2 * keys[3].k * 256 + 20);
  bench.top()->i_hash_valid = 1;
  bench.top()->i_hash_equal = 1;
  bench.tick();
  bench.command(encode_cmd(KS_COMMIT, 3));
  bench.idle(2);
  TB_CHECK(!(bench.top()->o_slot_valid >> 3 & 1), "slot 3 valid after a commit in mid-load");
  bench.wait_not_busy();
  check_region_zero(bench, 3, "commit in mid-load");

  // Abort with a zeroize mask naming slot 1.
  bench.top()->i_abort = 1;
  bench.top()->i_abort_zeroize = 0x2;
  bench.tick();
  TB_CHECK(bench.top()->o_slot_valid == 0x5, "mask abort left valid bits %x",
           bench.top()->o_slot_valid);
  TB_CHECK(!(bench.top()->o_slot_policy >> 1 & 1), "mask abort kept the policy of slot 1");
  bench.wait_not_busy();
  check_region_zero(bench, 1, "abort mask");
  check_s(bench, 0, keys[0], "beside abort mask");
  check_public(bench, 2, keys[2], "beside abort mask");

  // ZEROIZE command, with its documented length.
  uint64_t issued = bench.command(encode_cmd(KS_ZEROIZE, 2));
  TB_CHECK(!(bench.top()->o_slot_valid >> 2 & 1), "slot 2 valid after ZEROIZE");
  while (bench.top()->o_zeroize_busy && bench.cycle() < issued + 2000) bench.tick();
  int zeroize_cycles = int(bench.cycle() + 1 - issued);
  std::printf("zeroize: %d cycles\n", zeroize_cycles);
  TB_CHECK(zeroize_cycles == ZEROIZE_CYCLES, "ZEROIZE took %d cycles, documented %d",
           zeroize_cycles, ZEROIZE_CYCLES);
  check_region_zero(bench, 2, "zeroize");
  check_z(bench, 0, keys[0].z, "beside zeroize");

  // A store command during a zeroize takes the store, and the zeroize starts again after it.
  // After an abort the job runs on to its next barrier, so its reads can meet the zeroize
  // that the abort started: READ_S while the secret store is being cleared, then READ_T
  // while the public region is.
  TB_CHECK(import_key(bench, 3, keys[3], 0), "slot 3 not valid after import");
  bench.wait_not_busy();
  bench.clear_streams();
  bench.top()->i_abort = 1;
  bench.top()->i_abort_zeroize = 0x8;
  bench.tick();
  bench.idle(20);
  TB_CHECK(bench.top()->o_zeroize_busy, "no zeroize under way before READ_S");
  bench.command(encode_cmd(KS_READ_S, 0, 0));
  bench.idle(400);
  TB_CHECK(bench.top()->o_zeroize_busy, "zeroize did not start again after READ_S");
  bench.command(encode_cmd(KS_READ_T, 0, 0));
  bench.wait_not_busy();
  TB_CHECK(bench.s_beats.size() == 256 && bench.t_beats.size() == 256, "reads during a zeroize gave %zu and %zu beats",
           bench.s_beats.size(), bench.t_beats.size());
  {
    bool values = bench.s_beats.size() == 256 && bench.t_beats.size() == 256;
    for (size_t n = 0; values && n < 256; ++n) {
      const CoefSh& beat = bench.s_beats[n].second;
      uint32_t sum = (uint32_t(beat.share[0]) + beat.share[1] + beat.share[2]) % dhk::Q;
      values = sum == keys[0].s_hat[0][n] && bench.t_beats[n].second == keys[0].t_hat[0][n];
    }
    TB_CHECK(values, "reads during a zeroize differ from the key");
  }
  TB_CHECK(bench.top()->o_slot_valid == 0x1, "valid bits %x after reads during a zeroize",
           bench.top()->o_slot_valid);
  check_region_zero(bench, 3, "zeroize that gave way to reads");
  check_s(bench, 0, keys[0], "read during a zeroize");
  check_public(bench, 0, keys[0], "read during a zeroize");

  // KEY GENERATION FILL, shares from the compute streams
  SlotKey generated = make_key(bench.rng(), 2);
  bench.command(encode_cmd(KS_OPEN, 1, 0, generated.pset, 1));
  for (int j = 0; j < generated.k; ++j) {
    bench.clear_streams();
    bench.command(encode_cmd(KS_FILL_S, 1, j));
    for (int i = 0; i < 256; ++i) {
      uint16_t a = bench.residue();
      uint16_t b = bench.residue();
      uint16_t c = uint16_t((generated.s_hat[j][i] + 2 * dhk::Q - a - b) % dhk::Q);
      bench.top()->i_coef_sh_valid = 1;
      bench.top()->i_coef_sh = uint64_t(c) | uint64_t(a) << 12 | uint64_t(b) << 24;
      bench.tick();
    }
    bench.last_beat = bench.cycle();
    bench.wait_not_busy();
    check_load_done(bench, "FILL_S");
    bench.clear_streams();
    bench.command(encode_cmd(KS_FILL_T, 1, j));
    for (int i = 0; i < 256; ++i) {
      bench.top()->i_coef_valid = 1;
      bench.top()->i_coef = generated.t_hat[j][i];
      bench.tick();
    }
    bench.last_beat = bench.cycle();
    bench.wait_not_busy();
    check_load_done(bench, "FILL_T");
  }
  for (int part = 0; part < 2; ++part) {
    bench.command(encode_cmd(part ? KS_FILL_HEK : KS_FILL_RHO, 1));
    for (int w = 0; w < 8; ++w) {
      bench.top()->i_word_valid = 1;
      bench.top()->i_word = part ? generated.hek[w] : generated.rho[w];
      bench.tick();
    }
    bench.wait_not_busy();
  }
  bench.clear_streams();
  bench.command(encode_cmd(KS_FILL_Z, 1));
  for (int w = 0; w < 8; ++w) {
    uint32_t a = uint32_t(bench.rng()()) | 1;
    uint32_t b = uint32_t(bench.rng()()) | 1;
    bench.top()->i_word_sh_valid = 1;
    bench.top()->i_word_sh[0] = generated.z[w] ^ a ^ b;
    bench.top()->i_word_sh[1] = a;
    bench.top()->i_word_sh[2] = b;
    bench.tick();
  }
  bench.last_beat = bench.cycle();
  bench.wait_not_busy();
  check_load_done(bench, "FILL_Z");
  TB_CHECK(!(bench.top()->o_slot_valid >> 1 & 1), "slot 1 valid before its commit");
  bench.command(encode_cmd(KS_COMMIT, 1));
  bench.idle(2);
  TB_CHECK(bench.top()->o_slot_valid >> 1 & 1, "slot 1 not valid after key generation commit");
  TB_CHECK(((bench.top()->o_slot_pset >> 2) & 3) == 2, "slot 1 pset after key generation");
  TB_CHECK(bench.top()->o_slot_policy >> 1 & 1, "slot 1 policy after key generation");
  check_s(bench, 1, generated, "key generation");
  check_z(bench, 1, generated.z, "key generation");
  check_public(bench, 1, generated, "key generation");

  // SCRATCH REGION
  SlotKey peer = make_key(bench.rng(), 0);
  bench.command(encode_cmd(KS_LOAD_EK, SCRATCH, 0, peer.pset));
  {
    std::bernoulli_distribution present(0.5);
    size_t coef = 0;
    size_t word = 0;
    size_t total = size_t(peer.k) * 256;
    while (word < 8) {
      if (present(bench.rng())) {
        if (coef < total) {
          bench.top()->i_coef_valid = 1;
          bench.top()->i_coef = peer.t_hat[coef / 256][coef % 256];
          ++coef;
        } else {
          bench.top()->i_word_valid = 1;
          bench.top()->i_word = peer.rho[word++];
        }
      }
      bench.tick();
    }
  }
  bench.wait_not_busy();
  bench.command(encode_cmd(KS_FILL_HEK, SCRATCH));
  for (int w = 0; w < 8; ++w) {
    bench.top()->i_word_valid = 1;
    bench.top()->i_word = peer.hek[w];
    bench.tick();
  }
  bench.wait_not_busy();
  check_public(bench, SCRATCH, peer, "scratch");
  TB_CHECK(bench.top()->o_slot_valid == 0x3, "scratch load changed slots: %x",
           bench.top()->o_slot_valid);

  // THREE STORES AT ONCE
  // s-hat, z and t-hat of one slot stream side by side, as J and the products overlap.
  bench.clear_streams();
  bench.command(encode_cmd(KS_READ_S, 0, 2));
  bench.command(encode_cmd(KS_READ_Z, 0));
  bench.command(encode_cmd(KS_READ_T, 0, 1));
  bench.idle(270);
  {
    int wrong = 0;
    TB_CHECK(bench.s_beats.size() == 256 && bench.z_beats.size() == 8 &&
                 bench.t_beats.size() == 256,
             "side-by-side streams gave %zu, %zu and %zu beats", bench.s_beats.size(),
             bench.z_beats.size(), bench.t_beats.size());
    for (size_t i = 0; i < bench.s_beats.size() && i < 256; ++i) {
      if (recombine(bench.s_beats[i].second) != keys[0].s_hat[2][i]) ++wrong;
      if (bench.t_beats[i].second != keys[0].t_hat[1][i]) ++wrong;
    }
    for (size_t w = 0; w < bench.z_beats.size() && w < 8; ++w) {
      const ZSh& beat = bench.z_beats[w].second;
      if ((beat.share[0] ^ beat.share[1] ^ beat.share[2]) != keys[0].z[w]) ++wrong;
    }
    TB_CHECK(wrong == 0, "side-by-side streams: %d values wrong", wrong);
  }
  check_s(bench, 0, keys[0], "after side-by-side streams");

  // SHARED SECRET, MEMORY POLICY
  auto key_a = random_key_shares(bench.rng());
  load_key(bench, key_a);
  bench.clear_streams();
  issued = bench.command(encode_cmd(KS_KEY_OUT, 0, 0, 0, 0, 0x1234));
  uint64_t key_busy = bench.idle_after(issued, 6);
  TB_CHECK(key_busy == KEY_MEM_BUSY, "memory K output busy for %llu cycles",
           (unsigned long long)key_busy);
  TB_CHECK(bench.key_mem_beats.size() == 1, "memory policy gave %zu K beats",
           bench.key_mem_beats.size());
  if (!bench.key_mem_beats.empty()) {
    TB_CHECK(bench.key_mem_beats[0].first + 1 == issued + KEY_MEM_LATENCY,
             "K reached memory after %llu cycles",
             (unsigned long long)(bench.key_mem_beats[0].first + 1 - issued));
    TB_CHECK(bench.key_mem_beats[0].second == combine_key(key_a), "unmasked K wrong");
  }
  TB_CHECK(bench.kb_valid_cycles == 0, "memory policy offered K on the key bus");
  TB_CHECK(bench.key_done_pulses == 1, "memory policy gave %d done pulses",
           bench.key_done_pulses);

  // K is cleared after the unmask: a second output unmasks zero.
  bench.clear_streams();
  bench.command(encode_cmd(KS_KEY_OUT, 0));
  bench.idle(6);
  TB_CHECK(bench.key_mem_beats.size() == 1 &&
               bench.key_mem_beats[0].second == kZeroKey,
           "K not cleared after the memory output");

  // SHARED SECRET, KEY BUS WITH A WILLING SINK
  auto key_b = random_key_shares(bench.rng());
  load_key(bench, key_b);
  bench.clear_streams();
  bench.sink_delay = 7;
  issued = bench.command(encode_cmd(KS_KEY_OUT, 1, 0, 0, 1, 0xBEEF));
  bench.idle(20);
  TB_CHECK(bench.kb_first_valid + 1 == issued + KEY_BUS_LATENCY, "key-bus offer latency");
  TB_CHECK(bench.kb_transfers == 1, "key bus gave %d transfers", bench.kb_transfers);
  TB_CHECK(bench.kb_valid_cycles == 7, "key bus valid for %d cycles with ready in the seventh",
           bench.kb_valid_cycles);
  TB_CHECK(bench.kb_shares_taken == key_b, "key-bus shares differ from the shares presented");
  TB_CHECK(bench.kb_tag_taken == 0xBEEF, "key-bus tag %x", bench.kb_tag_taken);
  TB_CHECK(bench.key_mem_beats.empty(), "key-bus policy unmasked K");
  TB_CHECK(bench.kb_timeouts == 0 && bench.key_done_pulses == 1, "key-bus transfer status");

  // SHARED SECRET, SINK HOLDING READY LOW: TIMEOUT
  auto key_c = random_key_shares(bench.rng());
  load_key(bench, key_c);
  bench.clear_streams();
  bench.sink_delay = -1;
  bench.top()->i_kb_timeout = 50;
  bench.command(encode_cmd(KS_KEY_OUT, 1, 0, 0, 1, 0x0042));
  bench.idle(80);
  TB_CHECK(bench.kb_valid_cycles == 50, "offer lasted %d cycles, timeout 50",
           bench.kb_valid_cycles);
  TB_CHECK(bench.kb_timeouts == 1, "timeout pulses %d", bench.kb_timeouts);
  TB_CHECK(bench.key_done_pulses == 1, "done pulses after timeout %d", bench.key_done_pulses);
  TB_CHECK(bench.kb_transfers == 0, "transfer during a held-off offer");
  bench.clear_streams();
  bench.command(encode_cmd(KS_KEY_OUT, 0));
  bench.idle(6);
  TB_CHECK(bench.key_mem_beats.size() == 1 &&
               bench.key_mem_beats[0].second == kZeroKey,
           "K not cleared after the timeout");

  // Timeout of zero counts as one.
  load_key(bench, key_c);
  bench.clear_streams();
  bench.top()->i_kb_timeout = 0;
  bench.command(encode_cmd(KS_KEY_OUT, 1, 0, 0, 1));
  bench.idle(5);
  TB_CHECK(bench.kb_valid_cycles == 1 && bench.kb_timeouts == 1, "zero timeout offer: %d cycles",
           bench.kb_valid_cycles);

  // SINK HOLDING READY LOW: WITHDRAWAL ON ABORT
  auto key_d = random_key_shares(bench.rng());
  load_key(bench, key_d);
  bench.clear_streams();
  bench.top()->i_kb_timeout = 1000;
  bench.command(encode_cmd(KS_KEY_OUT, 1, 0, 0, 1));
  bench.idle(19);
  bench.top()->i_abort = 1;
  bench.tick();
  bench.idle(5);
  TB_CHECK(bench.kb_valid_cycles == 20, "offer withdrawn after %d cycles, abort at 20",
           bench.kb_valid_cycles);
  TB_CHECK(bench.kb_timeouts == 0 && bench.kb_transfers == 0, "abort reported as timeout");
  TB_CHECK(bench.key_done_pulses == 0, "abort reported as a delivered K");
  TB_CHECK(bench.key_mem_beats.empty(), "withdrawn K reached the unmask point");
  bench.clear_streams();
  bench.command(encode_cmd(KS_KEY_OUT, 0));
  bench.idle(6);
  TB_CHECK(bench.key_mem_beats.size() == 1 &&
               bench.key_mem_beats[0].second == kZeroKey,
           "K not cleared after the withdrawal");
  bench.wait_not_busy();

  // K DROPPED AT A STOP
  // A K held at a stop keeps the unit busy for the stop cycle, which clears it. A K that
  // arrives in a stop cycle is not kept either.
  auto key_f = random_key_shares(bench.rng());
  load_key(bench, key_f);
  TB_CHECK(!bench.top()->o_busy, "busy with K held and no stop");
  bench.top()->i_stop = 1;
  bench.top()->eval();
  TB_CHECK(bench.top()->o_busy, "not busy in a stop cycle with K held");
  bench.tick();
  TB_CHECK(!bench.top()->o_busy, "still busy after the stop cycle");
  bench.clear_streams();
  bench.command(encode_cmd(KS_KEY_OUT, 0));
  bench.idle(6);
  TB_CHECK(bench.key_mem_beats.size() == 1 && bench.key_mem_beats[0].second == kZeroKey,
           "K kept through a stop");
  bench.top()->i_stop = 1;
  load_key(bench, key_f);
  bench.clear_streams();
  bench.command(encode_cmd(KS_KEY_OUT, 0));
  bench.idle(6);
  TB_CHECK(bench.key_mem_beats.size() == 1 && bench.key_mem_beats[0].second == kZeroKey,
           "K taken in a stop cycle");
  bench.wait_not_busy();

  // POLICY OF THE COMMAND
  // K goes where the command says, whatever the policy stored in the slot it names.
  bench.top()->i_kb_timeout = 100;
  bench.sink_delay = 2;
  auto key_e = random_key_shares(bench.rng());
  load_key(bench, key_e);
  bench.clear_streams();
  bench.command(encode_cmd(KS_KEY_OUT, 0, 0, 0, 1, 0x0E0E));
  bench.idle(10);
  TB_CHECK(bench.kb_transfers == 1 && bench.key_mem_beats.empty(),
           "key-bus command on a memory-policy slot did not use the key bus");
  TB_CHECK(bench.kb_shares_taken == key_e && bench.kb_tag_taken == 0x0E0E,
           "key-bus shares or tag wrong");
  load_key(bench, key_e);
  bench.clear_streams();
  bench.command(encode_cmd(KS_KEY_OUT, 1, 0, 0, 0));
  bench.idle(10);
  TB_CHECK(bench.kb_valid_cycles == 0 && bench.key_mem_beats.size() == 1 &&
               bench.key_mem_beats[0].second == combine_key(key_e),
           "memory command on a key-bus slot did not unmask K to memory");
  // An IMPORT stores the policy of its command.
  TB_CHECK(import_key(bench, 3, keys[3], 1), "slot 3 not valid after import");
  TB_CHECK(bench.top()->o_slot_policy >> 3 & 1, "import stored the memory policy");

  // The unmask output stayed zero outside its own beats through the whole run.
  TB_CHECK(bench.mem_leaks == 0, "unmask output non-zero in %ld cycles", bench.mem_leaks);

  // RESIDUE UNDERFLOW
  // The residues run dry 36 cycles into a READ_S pass. The stream keeps its timing, the beats
  // from the dry residues on carry zero shares, and the slot is emptied and zeroized, because
  // the pass has zeroed words it could not write back. Other slots are kept.
  {
    uint32_t others = bench.top()->o_slot_valid & ~0x8u;
    bench.clear_streams();
    bench.command(encode_cmd(KS_READ_S, 3, 0));
    bench.idle(36);
    bench.dry_residues = true;
    bench.idle(250);
    size_t fresh = 0;
    while (fresh < bench.s_beats.size() &&
           recombine(bench.s_beats[fresh].second) == keys[3].s_hat[0][fresh] &&
           (bench.s_beats[fresh].second.share[0] | bench.s_beats[fresh].second.share[1] |
            bench.s_beats[fresh].second.share[2]) != 0)
      ++fresh;
    size_t shared_after = 0;
    for (size_t n = fresh; n < bench.s_beats.size(); ++n) {
      const CoefSh& beat = bench.s_beats[n].second;
      shared_after += (beat.share[0] | beat.share[1] | beat.share[2]) != 0;
    }
    std::printf("underflow: READ_S gave %zu beats, %zu of the key before the dry residues\n",
                bench.s_beats.size(), fresh);
    TB_CHECK(bench.s_beats.size() == 256, "READ_S gave %zu beats under dry residues", bench.s_beats.size());
    TB_CHECK(fresh >= 30 && fresh <= 36, "READ_S gave %zu key beats before the dry residues, expected 30 to 36",
             fresh);
    TB_CHECK(shared_after == 0, "%zu beats carried shares after the residues ran dry", shared_after);
    TB_CHECK(!(bench.top()->o_slot_valid >> 3 & 1), "slot 3 valid after a dry READ_S");
    bench.wait_not_busy();
    bench.dry_residues = false;
    TB_CHECK((bench.top()->o_slot_valid & ~0x8u) == others, "dry READ_S changed other slots: %x",
             bench.top()->o_slot_valid);
    check_region_zero(bench, 3, "dry READ_S");

    // An IMPORT under dry residues stores no s-hat word, and its COMMIT is refused.
    bench.clear_streams();
    bench.command(encode_cmd(KS_IMPORT, 3, 0, keys[3].pset, 0));
    bench.dry_residues = true;
    drive_import(bench, keys[3], 0.6, true);
    bench.wait_not_busy();
    check_load_done(bench, "dry import");
    bench.command(encode_cmd(KS_COMMIT, 3));
    bench.idle(2);
    TB_CHECK(!(bench.top()->o_slot_valid >> 3 & 1), "slot 3 valid after an IMPORT under dry residues");
    bench.wait_not_busy();
    bench.dry_residues = false;
    check_region_zero(bench, 3, "dry import");
    TB_CHECK(import_key(bench, 3, keys[3], 0), "slot 3 not valid after import");
    check_s(bench, 3, keys[3], "import after a dry import");

    // The residues run dry in the first word of the first polynomial and in the last word of
    // the last one. Either pass empties the slot, and no beat from the flag on carries a share.
    const int last = keys[3].k - 1;
    for (const auto& [poly, delay] : {std::pair<int, size_t>{0, 4}, std::pair<int, size_t>{last, 250}}) {
      bench.clear_streams();
      bench.command(encode_cmd(KS_READ_S, 3, poly));
      bench.idle(int(delay));
      bench.dry_residues = true;
      bench.idle(int(270 - delay));
      size_t fresh = 0;
      while (fresh < bench.s_beats.size() &&
             recombine(bench.s_beats[fresh].second) == keys[3].s_hat[size_t(poly)][fresh] &&
             (bench.s_beats[fresh].second.share[0] | bench.s_beats[fresh].second.share[1] |
              bench.s_beats[fresh].second.share[2]) != 0)
        ++fresh;
      size_t shared_after = 0;
      for (size_t n = fresh; n < bench.s_beats.size(); ++n) {
        const CoefSh& beat = bench.s_beats[n].second;
        shared_after += (beat.share[0] | beat.share[1] | beat.share[2]) != 0;
      }
      std::printf("underflow: poly %d dry %zu cycles into READ_S, %zu key beats before the flag\n", poly, delay, fresh);
      TB_CHECK(bench.s_beats.size() == 256, "poly %d: READ_S gave %zu beats", poly, bench.s_beats.size());
      TB_CHECK(fresh + 6 >= delay && fresh <= delay, "poly %d: %zu key beats before dry residues at %zu cycles", poly,
               fresh, delay);
      TB_CHECK(shared_after == 0, "poly %d: %zu beats carried shares after the residues ran dry", poly, shared_after);
      TB_CHECK(!(bench.top()->o_slot_valid >> 3 & 1), "slot 3 valid after a dry READ_S of poly %d", poly);
      bench.wait_not_busy();
      bench.dry_residues = false;
      check_region_zero(bench, 3, "dry READ_S");
      TB_CHECK(import_key(bench, 3, keys[3], 0), "slot 3 not valid after import");
    }
    check_s(bench, 3, keys[3], "import after the dry first and last words");
  }

  // RESET IN MID-STREAM, then the sweep again
  bench.command(encode_cmd(KS_READ_S, 0, 0));
  bench.idle(40);
  bench.reset();
  bench.idle(1);
  TB_CHECK(bench.top()->o_slot_valid == 0 && !bench.top()->o_kb_valid, "state after reset");
  sweep = 0;
  while (!bench.top()->o_sweep_done && sweep < 4000) {
    bench.tick();
    ++sweep;
  }
  TB_CHECK(sweep + 1 == SWEEP_CYCLES, "second sweep took %d cycles", sweep + 1);
  for (int region = 0; region <= SCRATCH; ++region) check_region_zero(bench, region, "second sweep");
  TB_CHECK(bench.faults == 0, "%ld fault pulses before the slip cases", bench.faults);

  // NAMED CASES
  tb::plan_cases("keyslot", {"command_slip", "discard_while_busy"});
  {
    SlotKey key = make_key(bench.rng(), 1);
    TB_CHECK(import_key(bench, 2, key, 0), "slot 2 not valid after import");
    command_slip(bench, 2, key);
  }
  discard_while_busy(bench, 0);

  return tb::finish("keyslot", tb_checks);
}
