#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <random>
#include <vector>

#include "Vdhk_mkeccak.h"
#include "Vdhk_mkeccak___024root.h"
#include "dhk_model.h"
#include "tb_check.h"
#include "tb_seed.h"
#include "verilated.h"

namespace {

constexpr int SHARES = 3;
constexpr int PARKED_ROTATION = 16;
constexpr int PERM_CYCLES = 264;
constexpr int RAND_BITS = 600;
constexpr long DRAWS_PER_PERM = 24 * 8;

// Phase encoding of the unit's sequencer.
constexpr int PH_PERMUTE = 2;

enum Op { MK_G = 1, MK_J = 2, MK_PRF = 3, MK_CLEAR = 4 };

struct Command {
  int op = 0;
  int pset = 0;
  bool keygen = false;
  bool unmask_rho = false;
  bool eta3 = false;
  int nonce = 0;
  int lane_gap = 0;

  uint32_t pack() const {
    return (uint32_t(op) << 18) | (uint32_t(pset) << 16) | (uint32_t(keygen) << 15) |
           (uint32_t(unmask_rho) << 14) | (uint32_t(eta3) << 13) | (uint32_t(nonce & 0xff) << 5) |
           uint32_t(lane_gap & 0x1f);
  }
};

uint64_t rotl(uint64_t x, int n) { return n == 0 ? x : (x << n) | (x >> (64 - n)); }

template <class W>
uint64_t get64(const W& wide, int bit) {
  return uint64_t(wide[bit / 32]) | (uint64_t(wide[bit / 32 + 1]) << 32);
}

template <class W>
void set64(W& wide, int bit, uint64_t value) {
  wide[bit / 32] = uint32_t(value);
  wide[bit / 32 + 1] = uint32_t(value >> 32);
}

uint64_t lane_of(const dhk::Bytes& bytes, size_t lane) {
  uint64_t v = 0;
  for (int b = 0; b < 8; ++b) {
    size_t pos = lane * 8 + b;
    if (pos < bytes.size()) v |= uint64_t(bytes[pos]) << (8 * b);
  }
  return v;
}

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed) : top_(new Vdhk_mkeccak{context}), rng_(seed) {}
  ~Bench() {
    top_->final();
    delete top_;
  }

  long tb_checks = 0;
  long faults = 0;
  long perms = 0;
  long draws = 0;
  long perm_cycles_min = 1L << 30;
  long perm_cycles_max = 0;
  long perm_draws_min = 1L << 30;
  long perm_draws_max = 0;

  uint64_t rand64() { return rng_(); }

  // Without idle_after, the next command goes in the first cycle after reset.
  void reset(bool idle_after = true) {
    top_->i_rst_n = 0;
    top_->i_cmd_valid = 0;
    top_->i_pub_valid = 0;
    for (int i = 0; i < 4; ++i) tick();
    top_->i_rst_n = 1;
    if (idle_after) tick();
  }

  // Shares a 32-byte secret three ways at random and drives i_seed.
  void drive_seed(const dhk::Bytes& secret) {
    for (int l = 0; l < 4; ++l) {
      uint64_t plain = lane_of(secret, l);
      uint64_t s1 = rand64();
      uint64_t s2 = rand64();
      set64(top_->i_seed, 0 * 256 + 64 * l, plain ^ s1 ^ s2);
      set64(top_->i_seed, 1 * 256 + 64 * l, s1);
      set64(top_->i_seed, 2 * 256 + 64 * l, s2);
    }
  }

  // Runs one command to o_done. Public words are served from pub_words on request, and the
  // sponge state after each permutation is compared with the model's state in expected_states.
  struct Result {
    long latency = 0;
    long draws = 0;
    std::vector<std::array<uint64_t, 3>> lanes;
    std::vector<long> lane_cycles;
    bool rho_seen = false;
    dhk::Bytes rho;
  };

  // With chain set, the o_done cycle is left open so that the next command is issued in it.
  // With slip_at set, a G goes in that cycle and must be dropped with one o_fault pulse. With
  // clear_at set, MK_CLEAR goes in that cycle and the run ends on its o_done.
  Result run(const Command& cmd, const std::vector<uint64_t>& pub_words,
             const std::vector<std::array<uint64_t, 25>>& expected_states, const char* what,
             bool chain = false, long stop_at = -1, long slip_at = -1, long clear_at = -1) {
    Result result;
    bool cleared = false;
    size_t next_word = 0;
    size_t next_state = 0;
    bool pub_pending = false;
    bool rand_pending = false;
    bool was_permuting = false;
    long perm_start = 0;
    long perm_draws = 0;

    top_->i_cmd = cmd.pack();
    top_->i_cmd_valid = 1;
    long cycle = 0;
    for (;;) {
      // Inputs of this cycle, from the requests seen in the last one.
      top_->i_pub_valid = pub_pending;
      if (pub_pending) {
        uint64_t w = next_word < pub_words.size() ? pub_words[next_word] : 0;
        ++next_word;
        top_->i_pub_word = w;
      } else {
        top_->i_pub_word = rand64();  // ignored when not valid
      }
      if (rand_pending) {
        for (int i = 0; i < (RAND_BITS + 31) / 32; ++i) top_->i_rand[i] = uint32_t(rand64());
        top_->i_rand[RAND_BITS / 32] &= (1u << (RAND_BITS % 32)) - 1;
        ++result.draws;
        ++perm_draws;
      }
      if (cycle == slip_at || cycle == clear_at) {
        Command other;
        other.op = cycle == clear_at ? MK_CLEAR : MK_G;
        top_->i_cmd = other.pack();
        top_->i_cmd_valid = 1;
        cleared |= cycle == clear_at;
      }
      top_->i_clk = 0;
      top_->eval();

      auto* root = top_->rootp;
      bool permuting = root->dhk_mkeccak__DOT__phase_r == PH_PERMUTE;
      if (permuting && !was_permuting) {
        perm_start = cycle;
        perm_draws = rand_pending ? 1 : 0;
      }
      if (!permuting && was_permuting && !cleared) {
        long length = cycle - perm_start;
        perm_cycles_min = std::min(perm_cycles_min, length);
        perm_cycles_max = std::max(perm_cycles_max, length);
        TB_CHECK(length == PERM_CYCLES, "%s: permutation took %ld cycles", what, length);
        perm_draws_min = std::min(perm_draws_min, perm_draws);
        perm_draws_max = std::max(perm_draws_max, perm_draws);
        TB_CHECK(perm_draws == DRAWS_PER_PERM, "%s: permutation drew %ld times", what, perm_draws);
        ++perms;
        check_state(expected_states, next_state, what);
        ++next_state;
      }
      was_permuting = permuting;

      pub_pending = top_->o_pub_req;
      rand_pending = top_->o_rand_req;
      // Outputs in cycle 0 belong to the last command when it was chained.
      TB_CHECK(!(cleared && cycle > clear_at && top_->o_lane_valid), "%s: PRF lane after MK_CLEAR",
               what);
      if (top_->o_lane_valid && cycle > 0) {
        std::array<uint64_t, 3> lane{};
        for (int s = 0; s < SHARES; ++s) lane[s] = get64(top_->o_lane, 64 * s);
        result.lanes.push_back(lane);
        result.lane_cycles.push_back(cycle);
      }
      if (top_->o_rho_valid && cycle > 0) {
        result.rho_seen = true;
        result.rho.resize(32);
        for (int i = 0; i < 32; ++i) result.rho[i] = uint8_t(top_->o_rho[i / 4] >> (8 * (i % 4)));
      }
      bool done = top_->o_done && cycle > 0;
      if (cycle == stop_at) return result;
      if (done && chain) {
        result.latency = cycle;
        break;
      }

      top_->i_clk = 1;
      top_->eval();
      top_->i_cmd_valid = 0;
      TB_CHECK(bool(top_->o_fault) == (cycle == slip_at), "%s: o_fault %d in cycle %ld", what,
               int(top_->o_fault), cycle + 1);
      faults += top_->o_fault;
      if (done) {
        result.latency = cycle;
        break;
      }
      ++cycle;
      TB_CHECK(cycle < 10000, "%s: no o_done", what);
      if (cycle >= 10000) break;
    }
    if (cleared) {
      TB_CHECK(!top_->o_busy, "%s: busy after MK_CLEAR", what);
      return result;
    }
    TB_CHECK(next_state == expected_states.size(), "%s: %zu permutations seen, %zu expected", what,
             next_state, expected_states.size());
    TB_CHECK(next_word == pub_words.size(), "%s: %zu public words taken, %zu expected", what,
             next_word, pub_words.size());
    draws += result.draws;
    return result;
  }

  // Recombines a 256-bit output port and checks that no share carries the plain value.
  dhk::Bytes recombine_key(bool high, const char* what) {
    top_->eval();
    dhk::Bytes plain(32);
    for (int l = 0; l < 4; ++l) {
      uint64_t shares[3];
      for (int s = 0; s < SHARES; ++s) {
        shares[s] = high ? get64(top_->o_key_high, 256 * s + 64 * l)
                         : get64(top_->o_key_low, 256 * s + 64 * l);
      }
      uint64_t v = shares[0] ^ shares[1] ^ shares[2];
      for (int s = 0; s < SHARES; ++s) {
        TB_CHECK(shares[s] != v, "%s: share %d of key lane %d equals the plain value", what, s, l);
      }
      for (int b = 0; b < 8; ++b) plain[8 * l + b] = uint8_t(v >> (8 * b));
    }
    return plain;
  }

  bool state_is_zero() {
    top_->eval();
    for (int s = 0; s < SHARES; ++s) {
      const auto& state = share_state(s);
      for (int i = 0; i < 1600 / 32; ++i) {
        if (state[i] != 0) return false;
      }
    }
    return true;
  }

  void idle(int cycles) {
    for (int i = 0; i < cycles; ++i) tick();
  }

 private:
  void tick() {
    top_->i_clk = 0;
    top_->eval();
    top_->i_clk = 1;
    top_->eval();
  }

  // State register of one share domain, parked as in the RTL.
  const VlWide<50>& share_state(int share) const {
    auto* root = top_->rootp;
    switch (share) {
      case 0:
        return root->dhk_mkeccak__DOT__g_domain__BRA__0__KET____DOT__u_share__DOT__state_r;
      case 1:
        return root->dhk_mkeccak__DOT__g_domain__BRA__1__KET____DOT__u_share__DOT__state_r;
      default:
        return root->dhk_mkeccak__DOT__g_domain__BRA__2__KET____DOT__u_share__DOT__state_r;
    }
  }

  void check_state(const std::vector<std::array<uint64_t, 25>>& expected, size_t index,
                   const char* what) {
    if (index >= expected.size()) return;
    bool equal = true;
    bool share_plain[SHARES] = {true, true, true};
    for (int l = 0; l < 25; ++l) {
      uint64_t shares[3];
      for (int s = 0; s < SHARES; ++s) {
        shares[s] = rotl(get64(share_state(s), 64 * l), PARKED_ROTATION);
      }
      uint64_t v = shares[0] ^ shares[1] ^ shares[2];
      if (v != expected[index][l]) equal = false;
      for (int s = 0; s < SHARES; ++s) {
        if (shares[s] != v) share_plain[s] = false;
      }
    }
    TB_CHECK(equal, "%s: recombined state after permutation %zu differs from the model", what,
             index);
    for (int s = 0; s < SHARES; ++s) {
      TB_CHECK(!share_plain[s], "%s: share %d equals the plain state after permutation %zu", what,
               s, index);
    }
  }

  Vdhk_mkeccak* top_;
  std::mt19937_64 rng_;
};

// Sponge of the model's permutation, keeping the state after every permutation.
struct Sponge {
  size_t rate;
  uint8_t domain;
  std::array<uint64_t, 25> a{};
  std::vector<std::array<uint64_t, 25>> states;

  Sponge(size_t rate_bytes, uint8_t domain_byte) : rate(rate_bytes), domain(domain_byte) {}

  void permute() {
    dhk::keccak_f1600(a.data());
    states.push_back(a);
  }

  void absorb(const dhk::Bytes& in) {
    size_t offset = 0;
    auto xor_byte = [this](size_t pos, uint8_t b) { a[pos / 8] ^= uint64_t(b) << (8 * (pos % 8)); };
    while (in.size() - offset >= rate) {
      for (size_t i = 0; i < rate; ++i) xor_byte(i, in[offset + i]);
      permute();
      offset += rate;
    }
    size_t tail = in.size() - offset;
    for (size_t i = 0; i < tail; ++i) xor_byte(i, in[offset + i]);
    xor_byte(tail, domain);
    xor_byte(rate - 1, 0x80);
    permute();
  }
};

dhk::Bytes random_bytes(Bench& bench, size_t n) {
  dhk::Bytes out(n);
  for (auto& b : out) b = uint8_t(bench.rand64());
  return out;
}

dhk::Bytes concat(const dhk::Bytes& a, const dhk::Bytes& b) {
  dhk::Bytes out = a;
  out.insert(out.end(), b.begin(), b.end());
  return out;
}

std::vector<uint64_t> words_of(const dhk::Bytes& bytes) {
  std::vector<uint64_t> words(bytes.size() / 8);
  for (size_t i = 0; i < words.size(); ++i) words[i] = lane_of(bytes, i);
  return words;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  Bench bench(context.get(), tb::seed_from_args(argc, argv));
  long& tb_checks = bench.tb_checks;
  bench.reset();

  const int J_BLOCKS[3] = {6, 9, 12};
  long latency_g = -1;
  long latency_g_rho = -1;

  for (int iteration = 0; iteration < 4; ++iteration) {
    for (int pset = 0; pset < 3; ++pset) {
      dhk::Params p = dhk::params(pset);

      // J(z || c) first, as in decapsulation
      {
        dhk::Bytes z = random_bytes(bench, 32);
        dhk::Bytes c = random_bytes(bench, p.ct_bytes);
        dhk::Bytes in = concat(z, c);
        Sponge sponge(136, 0x1f);
        sponge.absorb(in);
        Command cmd;
        cmd.op = MK_J;
        cmd.pset = pset;
        bench.drive_seed(z);
        auto r = bench.run(cmd, words_of(c), sponge.states, "J");
        dhk::Bytes expected = dhk::shake256(in, 32);
        TB_CHECK(bench.recombine_key(false, "J") == expected, "J: K-bar differs, set %d", pset);
        long want = 282L * J_BLOCKS[pset] + 1;
        TB_CHECK(r.latency == want, "J: latency %ld, expected %ld", r.latency, want);
        TB_CHECK(r.draws == DRAWS_PER_PERM * J_BLOCKS[pset], "J: %ld draws", r.draws);
      }

      // G(m || h) or G(d || k), then the PRF calls on its second half
      bool keygen = (iteration % 2) == 1;
      dhk::Bytes seed = random_bytes(bench, 32);
      dhk::Bytes h = random_bytes(bench, 32);
      dhk::Bytes in = keygen ? concat(seed, dhk::Bytes{uint8_t(p.k)}) : concat(seed, h);
      Sponge sponge(72, 0x06);
      sponge.absorb(in);
      Command cmd;
      cmd.op = MK_G;
      cmd.pset = pset;
      cmd.keygen = keygen;
      cmd.unmask_rho = keygen;
      bench.drive_seed(seed);
      auto r = bench.run(cmd, keygen ? std::vector<uint64_t>{} : words_of(h), sponge.states, "G",
                         true);
      dhk::Bytes expected = dhk::sha3_512(in);
      dhk::Bytes low(expected.begin(), expected.begin() + 32);
      dhk::Bytes high(expected.begin() + 32, expected.end());
      TB_CHECK(bench.recombine_key(false, "G") == low, "G: first half differs, set %d", pset);
      TB_CHECK(bench.recombine_key(true, "G") == high, "G: second half differs, set %d", pset);
      TB_CHECK(r.rho_seen == keygen, "G: rho valid %d with keygen %d", r.rho_seen, keygen);
      if (keygen) {
        TB_CHECK(r.rho == low, "G: unmasked rho differs");
        if (latency_g_rho < 0) latency_g_rho = r.latency;
        TB_CHECK(r.latency == 277, "G: latency %ld with the rho unmask", r.latency);
      } else {
        if (latency_g < 0) latency_g = r.latency;
        TB_CHECK(r.latency == 275, "G: latency %ld", r.latency);
      }
      TB_CHECK(r.draws == DRAWS_PER_PERM, "G: %ld draws", r.draws);

      // PRF with both output lengths and several lane gaps
      for (int call = 0; call < 3; ++call) {
        Command prf;
        prf.op = MK_PRF;
        prf.eta3 = (call == 1) || (keygen && pset == 0 && call == 0);
        prf.nonce = int(bench.rand64() & 0xff);
        prf.lane_gap = (call == 2) ? int(bench.rand64() % 32) : int(bench.rand64() % 4);
        int eta = prf.eta3 ? 3 : 2;
        dhk::Bytes prf_in = concat(high, dhk::Bytes{uint8_t(prf.nonce)});
        Sponge prf_sponge(136, 0x1f);
        prf_sponge.absorb(prf_in);
        if (prf.eta3) prf_sponge.permute();
        auto out = bench.run(prf, {}, prf_sponge.states, "PRF", call < 2);
        dhk::Bytes want = dhk::prf(eta, high.data(), uint8_t(prf.nonce));
        size_t lanes = size_t(64 * eta / 8);
        TB_CHECK(out.lanes.size() == lanes, "PRF: %zu lanes", out.lanes.size());
        bool plain_share = false;
        bool equal = out.lanes.size() == lanes;
        for (size_t l = 0; l < out.lanes.size() && l < lanes; ++l) {
          uint64_t v = out.lanes[l][0] ^ out.lanes[l][1] ^ out.lanes[l][2];
          if (v != lane_of(want, l)) equal = false;
          for (int s = 0; s < SHARES; ++s) plain_share |= (out.lanes[l][s] == v);
        }
        TB_CHECK(equal, "PRF: output lanes differ (eta %d, nonce %d)", eta, prf.nonce);
        TB_CHECK(!plain_share, "PRF: an output share equals the plain lane");

        // Lane timing: one lane every gap + 1 cycles, with one permutation before lane 17.
        long first = 283 + 1;
        long step = prf.lane_gap + 1;
        bool timing = true;
        for (size_t l = 0; l < out.lane_cycles.size(); ++l) {
          long at = (l < 17) ? first + long(l) * step : first + 16 * step + 265 + long(l - 17) * step;
          if (out.lane_cycles[l] != at) timing = false;
        }
        TB_CHECK(timing, "PRF: lane timing off (gap %d, eta %d)", prf.lane_gap, eta);
        long done_at = out.lane_cycles.empty() ? -1 : out.lane_cycles.back();
        TB_CHECK(out.latency == done_at, "PRF: done %ld, last lane %ld", out.latency, done_at);
        TB_CHECK(out.draws == DRAWS_PER_PERM * (prf.eta3 ? 2 : 1), "PRF: %ld draws", out.draws);
      }
      bench.idle(int(bench.rand64() % 5));
    }
  }

  // Reset in the middle of J, then G in the first cycle after reset.
  for (int n = 0; n < 3; ++n) {
    int pset = int(bench.rand64() % 3);
    dhk::Bytes z = random_bytes(bench, 32);
    dhk::Bytes c = random_bytes(bench, dhk::params(pset).ct_bytes);
    Command j;
    j.op = MK_J;
    j.pset = pset;
    bench.drive_seed(z);
    bench.run(j, words_of(c), {}, "J before reset", false, 1 + long(bench.rand64() % 1500));
    bench.reset(false);

    dhk::Bytes m = random_bytes(bench, 32);
    dhk::Bytes h = random_bytes(bench, 32);
    dhk::Bytes in = concat(m, h);
    Sponge sponge(72, 0x06);
    sponge.absorb(in);
    Command g;
    g.op = MK_G;
    bench.drive_seed(m);
    auto r = bench.run(g, words_of(h), sponge.states, "G after reset");
    dhk::Bytes expected = dhk::sha3_512(in);
    TB_CHECK(bench.recombine_key(false, "G after reset") ==
                 dhk::Bytes(expected.begin(), expected.begin() + 32),
             "G after reset: output differs");
    TB_CHECK(r.latency == 275, "G after reset: latency %ld", r.latency);
  }

  // CLEAR zeroes the state and the saved seed, so a PRF afterwards hashes a zero seed.
  {
    Command clear;
    clear.op = MK_CLEAR;
    auto r = bench.run(clear, {}, {}, "CLEAR");
    TB_CHECK(r.latency == 1, "CLEAR: latency %ld", r.latency);
    TB_CHECK(bench.state_is_zero(), "CLEAR: state not zero");
    Command prf;
    prf.op = MK_PRF;
    prf.nonce = 7;
    uint8_t zero[32] = {};
    dhk::Bytes want = dhk::prf(2, zero, 7);
    Sponge sponge(136, 0x1f);
    sponge.absorb(concat(dhk::Bytes(32, 0), dhk::Bytes{7}));
    auto out = bench.run(prf, {}, sponge.states, "PRF after CLEAR");
    bool equal = out.lanes.size() == 16;
    for (size_t l = 0; l < out.lanes.size(); ++l) {
      uint64_t v = out.lanes[l][0] ^ out.lanes[l][1] ^ out.lanes[l][2];
      if (v != lane_of(want, l)) equal = false;
    }
    TB_CHECK(equal, "PRF after CLEAR: seed was not cleared");
  }

  // A G while busy in J and in PRF is dropped, and MK_CLEAR in the absorb, the permutation and
  // the squeeze returns the unit to idle with a zero state. The commands after each are checked
  // against the model.
  {
    const long faults_before = bench.faults;
    int pset = int(bench.rand64() % 3);
    dhk::Bytes z = random_bytes(bench, 32);
    dhk::Bytes c = random_bytes(bench, dhk::params(pset).ct_bytes);
    dhk::Bytes in = concat(z, c);
    Sponge sponge(136, 0x1f);
    sponge.absorb(in);
    Command j;
    j.op = MK_J;
    j.pset = pset;
    bench.drive_seed(z);
    auto r = bench.run(j, words_of(c), sponge.states, "J with a slip", false, -1, 100);
    TB_CHECK(bench.recombine_key(false, "J with a slip") == dhk::shake256(in, 32),
             "J with a slip: K-bar differs");
    TB_CHECK(r.latency == 282L * J_BLOCKS[pset] + 1, "J with a slip: latency %ld", r.latency);

    const long clear_at[3] = {3, 150, 290};
    for (int n = 0; n < 3; ++n) {
      Command prf;
      prf.op = MK_PRF;
      prf.nonce = int(bench.rand64() & 0xff);
      prf.lane_gap = 1;
      bench.drive_seed(random_bytes(bench, 32));
      auto cut = bench.run(n == 0 ? j : prf, n == 0 ? words_of(c) : std::vector<uint64_t>{}, {},
                           "MK_CLEAR in a run", false, -1, n == 2 ? 288 : -1, clear_at[n]);
      TB_CHECK(cut.latency == clear_at[n] + 1, "MK_CLEAR in a run: done %ld cycles after the start",
               cut.latency);
      TB_CHECK(bench.state_is_zero(), "MK_CLEAR at %ld: state not zero", clear_at[n]);

      dhk::Bytes m = random_bytes(bench, 32);
      dhk::Bytes h = random_bytes(bench, 32);
      dhk::Bytes g_in = concat(m, h);
      Sponge g_sponge(72, 0x06);
      g_sponge.absorb(g_in);
      Command g;
      g.op = MK_G;
      bench.drive_seed(m);
      auto after = bench.run(g, words_of(h), g_sponge.states, "G after MK_CLEAR");
      dhk::Bytes expected = dhk::sha3_512(g_in);
      TB_CHECK(bench.recombine_key(false, "G after MK_CLEAR") ==
                   dhk::Bytes(expected.begin(), expected.begin() + 32),
               "G after MK_CLEAR: output differs");
      TB_CHECK(after.latency == 275, "G after MK_CLEAR: latency %ld", after.latency);
    }
    TB_CHECK(bench.faults - faults_before == 2, "%ld o_fault pulses", bench.faults - faults_before);
  }

  std::printf("permutations %ld, cycles per permutation %ld to %ld\n", bench.perms,
              bench.perm_cycles_min, bench.perm_cycles_max);
  std::printf("fresh bits per permutation %ld to %ld, %ld in all\n",
              bench.perm_draws_min * RAND_BITS, bench.perm_draws_max * RAND_BITS,
              bench.draws * RAND_BITS);
  std::printf("G latency %ld, with rho unmask %ld\n", latency_g, latency_g_rho);
  return tb::finish("mkeccak", tb_checks);
}
