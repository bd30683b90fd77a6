// Unit test of dhk_cbd against the reference model.
#include <cstdint>
#include <cstdio>
#include <random>
#include <vector>

#include "Vdhk_cbd.h"
#include "dhk_model.h"
#include "tb_check.h"
#include "verilated.h"

namespace {

constexpr int kLatency = 21;  // extraction cycle to output
constexpr int kResLanes = 18;
constexpr int kShares = 3;
constexpr int kClearLatency = 21;  // CBD_CLEAR to o_busy low
constexpr int kSample = 1;
constexpr int kMessage = 2;
constexpr int kClear = 3;

long tb_checks = 0;

struct Bench {
  VerilatedContext context;
  Vdhk_cbd top{&context};
  std::mt19937_64 rng;
  uint64_t cycle = 0;
  bool phase_known = false;
  uint64_t phase_zero = 0;  // a cycle in which phase_r is 0
  long fresh_bits = 0;      // Boolean bits plus residues at 14.8 bits, in tenths
  long residues = 0;
  long boolean_bits = 0;
  uint64_t fail_at = UINT64_MAX;  // residue failure from this cycle on
  std::vector<uint64_t> out_cycles;
  bool slip_now = false;  // the command of this cycle must be dropped
  long faults = 0;

  explicit Bench(uint64_t seed) : rng(seed) {}

  static void set_bits(VlWide<7>& w, int lsb, int width, uint64_t value) {
    for (int i = 0; i < width; ++i) {
      int b = lsb + i;
      uint32_t mask = 1u << (b % 32);
      if ((value >> i) & 1) w[b / 32] |= mask; else w[b / 32] &= ~mask;
    }
  }

  // Fresh randomness is loaded at the edge that ends a phase-0 cycle, as the random source
  // does when the allocation is made in that cycle.
  void refresh_randomness() {
    top.i_rand = rng() & 0xFFF;
    boolean_bits += 12;
    for (int l = 0; l < kResLanes; ++l) {
      uint64_t r = rng() % dhk::Q;
      for (int i = 0; i < 12; ++i) {
        int b = 12 * l + i;
        uint32_t mask = 1u << (b % 32);
        if ((r >> i) & 1) top.i_res[b / 32] |= mask; else top.i_res[b / 32] &= ~mask;
      }
    }
    residues += kResLanes;
  }

  bool phase0() const { return phase_known && ((cycle - phase_zero) % 2 == 0); }

  // o_fault must follow a dropped command by one cycle and come at no other time.
  void step() {
    bool reload = phase0();
    const bool slip = slip_now && top.i_rst_n;
    slip_now = false;
    top.i_clk = 0;
    top.eval();
    top.i_clk = 1;
    top.eval();
    ++cycle;
    TB_CHECK(bool(top.o_fault) == slip, "o_fault %d in cycle %llu", int(top.o_fault),
             static_cast<unsigned long long>(cycle));
    faults += top.o_fault;
    if (reload) refresh_randomness();
    // As dhk_rng does, the flag and the zero residues appear at the same edge and stay.
    if (cycle >= fail_at) {
      top.i_res_underflow = 1;
      for (int w = 0; w < 7; ++w) top.i_res[w] = 0;
    }
  }

  void reset() {
    top.i_rst_n = 0;
    top.i_cmd_valid = 0;
    top.i_lane_valid = 0;
    top.i_bit_valid = 0;
    top.i_res_underflow = 0;
    for (int i = 0; i < 5; ++i) step();
    top.i_rst_n = 1;
    step();
  }

  void command(int op, bool eta3) {
    top.i_cmd_valid = 1;
    top.i_cmd = (op << 1) | (eta3 ? 1 : 0);
    phase_known = true;
    phase_zero = cycle + 1;
    step();
    top.i_cmd_valid = 0;
  }

  // A command for the next step that the unit must drop, or CBD_CLEAR
  void drive(int op, bool drop) {
    top.i_cmd_valid = 1;
    top.i_cmd = op << 1;
    slip_now = drop;
  }

  void set_lane(const uint64_t shares[kShares]) {
    for (int s = 0; s < kShares; ++s) {
      top.i_lane[2 * s] = static_cast<uint32_t>(shares[s]);
      top.i_lane[2 * s + 1] = static_cast<uint32_t>(shares[s] >> 32);
    }
  }

  // Collects one output coefficient if it is valid in the current cycle.
  void sample_output(std::vector<std::array<uint16_t, kShares>>& out) {
    if (top.o_coef_valid) {
      std::array<uint16_t, kShares> c{};
      for (int s = 0; s < kShares; ++s) c[s] = (top.o_coef >> (12 * s)) & 0xFFF;
      out.push_back(c);
      out_cycles.push_back(cycle);
    }
  }
};

// Runs one CBD polynomial with freshly shared lanes. The lanes come every gap + 1 cycles,
// with a pause after lane 16 for eta 3 as the masked Keccak permutes between blocks. With
// slip_lane set, a CBD_MESSAGE comes with that lane and must be dropped. With skip_lane set,
// that lane never comes, and the run is left waiting for it.
std::vector<std::array<uint16_t, kShares>> run_sample(Bench& b, const dhk::Bytes& prf, int eta,
                                                      int slip_lane = -1, int skip_lane = -1) {
  std::vector<std::array<uint16_t, kShares>> out;
  int lanes = static_cast<int>(prf.size() / 8);
  int gap = (eta == 3) ? 20 : 31;
  b.command(1, eta == 3);
  for (int i = 0; i < 3; ++i) {
    b.sample_output(out);
    b.step();
  }
  for (int lane = 0; lane < lanes; ++lane) {
    uint64_t value = 0;
    for (int k = 0; k < 8; ++k) value |= uint64_t{prf[8 * lane + k]} << (8 * k);
    uint64_t shares[kShares] = {0, b.rng(), b.rng()};
    shares[0] = value ^ shares[1] ^ shares[2];
    b.set_lane(shares);
    b.top.i_lane_valid = lane != skip_lane;
    if (lane == slip_lane) b.drive(kMessage, true);
    b.sample_output(out);
    b.step();
    b.top.i_lane_valid = 0;
    b.top.i_cmd_valid = 0;
    int wait = gap + ((eta == 3 && lane == 16) ? 270 : 0);
    for (int i = 0; i < wait && lane + 1 < lanes; ++i) {
      b.sample_output(out);
      b.step();
    }
  }
  for (int i = 0; i < 700 && b.top.o_busy; ++i) {
    b.sample_output(out);
    b.step();
  }
  TB_CHECK(!b.top.o_busy == (skip_lane < 0), "sampler busy %d after the last lane", b.top.o_busy);
  return out;
}

std::vector<std::array<uint16_t, kShares>> run_message(Bench& b, const std::vector<int>& bits,
                                                       std::vector<uint64_t>* latencies) {
  std::vector<std::array<uint16_t, kShares>> out;
  std::vector<uint64_t> issued;
  b.command(2, false);
  size_t next = 0;
  while (b.top.o_busy) {
    b.top.i_bit_valid = 0;
    if (next < bits.size() && b.phase0()) {
      int s1 = b.rng() & 1;
      int s2 = b.rng() & 1;
      int s0 = bits[next] ^ s1 ^ s2;
      b.top.i_bit = s0 | (s1 << 1) | (s2 << 2);
      b.top.i_bit_valid = 1;
      issued.push_back(b.cycle);
      ++next;
    }
    size_t before = out.size();
    b.sample_output(out);
    if (out.size() != before && latencies) latencies->push_back(b.cycle - issued[out.size() - 1]);
    b.step();
    if (b.cycle > 100000) break;
  }
  b.top.i_bit_valid = 0;
  return out;
}

// CBD_CLEAR: no coefficient after it, and o_busy low exactly kClearLatency cycles later.
void clear(Bench& b, const char* what) {
  b.drive(kClear, false);
  b.step();
  b.top.i_cmd_valid = 0;
  int busy = 0;
  int outputs = 0;
  for (int i = 1; i < 2 * kClearLatency; ++i) {
    busy += b.top.o_busy;
    outputs += b.top.o_coef_valid;
    TB_CHECK(bool(b.top.o_busy) == (i < kClearLatency), "%s: o_busy %d %d cycles after CBD_CLEAR", what,
             b.top.o_busy, i);
    b.step();
  }
  TB_CHECK(outputs == 0, "%s: %d coefficients after CBD_CLEAR", what, outputs);
  TB_CHECK(!b.top.o_done, "%s: o_done after CBD_CLEAR", what);
}

uint16_t recombine(const std::array<uint16_t, kShares>& c) {
  return static_cast<uint16_t>((uint32_t{c[0]} + c[1] + c[2]) % dhk::Q);
}

// Pearson statistic of the values against the uniform distribution on [0, q), in 64 bins.
double chi_square(const std::vector<uint16_t>& values) {
  constexpr int kBins = 64;
  std::vector<double> count(kBins, 0.0);
  for (uint16_t v : values) count[static_cast<size_t>(v) * kBins / dhk::Q] += 1.0;
  double stat = 0.0;
  for (int bin = 0; bin < kBins; ++bin) {
    int low = (bin * dhk::Q + kBins - 1) / kBins;
    int high = ((bin + 1) * dhk::Q + kBins - 1) / kBins;
    double expect = static_cast<double>(values.size()) * (high - low) / dhk::Q;
    stat += (count[bin] - expect) * (count[bin] - expect) / expect;
  }
  return stat;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg.rfind("+verilator+seed+", 0) == 0) seed = std::stoull(arg.substr(16));
  }
  Bench b(seed);
  b.context.commandArgs(argc, argv);
  b.reset();

  // RANDOM POLYNOMIALS AT BOTH ETA
  for (int trial = 0; trial < 6; ++trial) {
    int eta = (trial % 2) ? 3 : 2;
    uint8_t prf_seed[32];
    for (auto& byte : prf_seed) byte = b.rng() & 0xFF;
    dhk::Bytes prf = dhk::prf(eta, prf_seed, static_cast<uint8_t>(trial));
    dhk::Poly expect = dhk::sample_cbd(prf, eta);
    auto out = run_sample(b, prf, eta);
    TB_CHECK(out.size() == dhk::N, "eta %d: %zu coefficients", eta, out.size());
    for (size_t i = 0; i < out.size() && i < dhk::N; ++i) {
      for (int s = 0; s < kShares; ++s) TB_CHECK(out[i][s] < dhk::Q, "share %d not below q", s);
      TB_CHECK(recombine(out[i]) == expect[i], "eta %d coefficient %zu: %u, expected %u", eta, i,
               recombine(out[i]), expect[i]);
    }
  }

  // RESET IN MID-RUN, THEN A COMMAND IN THE FIRST CYCLE AFTER IT
  {
    b.command(1, false);
    uint64_t shares[kShares] = {b.rng(), b.rng(), b.rng()};
    b.set_lane(shares);
    b.top.i_lane_valid = 1;
    b.step();
    b.top.i_lane_valid = 0;
    for (int i = 0; i < 30; ++i) b.step();
    b.top.i_rst_n = 0;
    b.step();
    b.step();
    TB_CHECK(!b.top.o_busy && !b.top.o_coef_valid, "busy or valid in reset");
    b.top.i_rst_n = 1;
    uint8_t prf_seed[32];
    for (auto& byte : prf_seed) byte = b.rng() & 0xFF;
    dhk::Bytes prf = dhk::prf(2, prf_seed, 0);
    dhk::Poly expect = dhk::sample_cbd(prf, 2);
    auto out = run_sample(b, prf, 2);
    TB_CHECK(out.size() == dhk::N, "after reset: %zu coefficients", out.size());
    bool match = out.size() == dhk::N;
    for (size_t i = 0; i < out.size() && i < dhk::N; ++i) match = match && recombine(out[i]) == expect[i];
    TB_CHECK(match, "polynomial after reset");
  }

  // RESIDUE FAILURE IN MID-RUN
  // Two polynomials from different PRF output fail at the same cycle. A coefficient
  // extracted at or after the failure must not depend on its PRF bits, and the run must still
  // deliver every coefficient.
  {
    std::vector<uint16_t> tails[2];
    for (int run = 0; run < 2; ++run) {
      uint8_t prf_seed[32];
      for (auto& byte : prf_seed) byte = b.rng() & 0xFF;
      dhk::Bytes prf = dhk::prf(2, prf_seed, static_cast<uint8_t>(run));
      b.out_cycles.clear();
      b.fail_at = b.cycle + 300;
      uint64_t fail_at = b.fail_at;
      auto out = run_sample(b, prf, 2);
      b.fail_at = UINT64_MAX;
      b.top.i_res_underflow = 0;
      TB_CHECK(out.size() == dhk::N, "residue failure: %zu coefficients", out.size());
      for (size_t i = 0; i < out.size(); ++i) {
        for (int s = 0; s < kShares; ++s) TB_CHECK(out[i][s] < dhk::Q, "share %d not below q", s);
        if (b.out_cycles[i] - kLatency >= fail_at) tails[run].push_back(recombine(out[i]));
      }
      for (int i = 0; i < 4; ++i) b.step();
    }
    TB_CHECK(!tails[0].empty(), "no coefficient extracted after the residue failure");
    TB_CHECK(tails[0] == tails[1], "coefficients after the residue failure depend on the PRF bits");
  }

  // MESSAGE BITS
  std::vector<uint64_t> latencies;
  for (int trial = 0; trial < 3; ++trial) {
    std::vector<int> bits(dhk::N);
    for (auto& bit : bits) bit = b.rng() & 1;
    auto out = run_message(b, bits, &latencies);
    TB_CHECK(out.size() == dhk::N, "message: %zu coefficients", out.size());
    for (size_t i = 0; i < out.size() && i < dhk::N; ++i) {
      for (int s = 0; s < kShares; ++s) TB_CHECK(out[i][s] < dhk::Q, "share %d not below q", s);
      TB_CHECK(recombine(out[i]) == dhk::decompress(static_cast<uint16_t>(bits[i]), 1),
               "message bit %zu", i);
    }
  }
  bool fixed = !latencies.empty();
  for (uint64_t l : latencies) fixed = fixed && (l == kLatency);
  TB_CHECK(fixed, "message latency is not %d cycles", kLatency);

  // FRESH BITS A COEFFICIENT
  // Randomness is loaded in every phase-0 cycle of these runs, so the figure includes the
  // pipeline drain and the idle cycles of the eta 3 pause.
  long coefficients = 7 * dhk::N + 3 * dhk::N;
  std::printf("fresh bits loaded: %ld Boolean, %ld residues over %ld coefficients\n",
              b.boolean_bits, b.residues, coefficients);
  std::printf("per coefficient, by design: 12 Boolean + 18 residues = %.1f bits at 14.8 a residue\n",
              12 + 18 * 14.8);

  // UNIFORMITY OF SINGLE SHARES
  // Fixed input: every coefficient is x - y = 0 (all PRF bytes zero) and the message is all
  // ones. Critical value of chi-square with 63 degrees of freedom at p = 0.001 is 103.4.
  std::vector<uint16_t> cbd_shares[kShares];
  dhk::Bytes zero(128, 0);
  for (int trial = 0; trial < 20; ++trial) {
    auto out = run_sample(b, zero, 2);
    for (auto& c : out) {
      for (int s = 0; s < kShares; ++s) cbd_shares[s].push_back(c[s]);
      TB_CHECK(recombine(c) == 0, "fixed input coefficient");
    }
  }
  std::vector<uint16_t> msg_shares[kShares];
  std::vector<int> ones(dhk::N, 1);
  for (int trial = 0; trial < 20; ++trial) {
    auto out = run_message(b, ones, nullptr);
    for (auto& c : out) {
      for (int s = 0; s < kShares; ++s) msg_shares[s].push_back(c[s]);
    }
  }
  for (int s = 0; s < kShares; ++s) {
    double stat_cbd = chi_square(cbd_shares[s]);
    double stat_msg = chi_square(msg_shares[s]);
    std::printf("chi-square share %d: cbd %.1f (%zu samples), message %.1f (%zu samples)\n", s,
                stat_cbd, cbd_shares[s].size(), stat_msg, msg_shares[s].size());
    TB_CHECK(stat_cbd < 103.4, "cbd share %d not uniform: %.1f", s, stat_cbd);
    TB_CHECK(stat_msg < 103.4, "message share %d not uniform: %.1f", s, stat_msg);
  }

  // IDLE
  // With no command and no allocation, the outputs settle and then hold still.
  b.phase_known = false;
  for (int i = 0; i < 100; ++i) b.step();
  uint64_t settled = b.top.o_coef;
  bool still = true;
  for (int i = 0; i < 1000; ++i) {
    b.step();
    still = still && b.top.o_coef == settled && !b.top.o_coef_valid && !b.top.o_busy;
  }
  TB_CHECK(still, "outputs moved while idle");

  // DROPPED COMMANDS AND CBD_CLEAR
  // A command while busy is dropped with one o_fault pulse and leaves the run as it was. A
  // missing lane leaves the unit busy, where a command is dropped too, and CBD_CLEAR returns it
  // to idle. So does CBD_CLEAR with coefficients in flight. Each run after a clear is checked
  // against the model.
  {
    const long faults_before = b.faults;
    auto check_poly = [](const std::vector<std::array<uint16_t, kShares>>& out, const dhk::Poly& expect,
                         const char* what) {
      bool match = out.size() == dhk::N;
      for (size_t i = 0; i < out.size() && i < dhk::N; ++i) match = match && recombine(out[i]) == expect[i];
      TB_CHECK(match, "%s: %zu coefficients, or one differs from the model", what, out.size());
    };
    uint8_t prf_seed[32];
    for (auto& byte : prf_seed) byte = b.rng() & 0xFF;
    dhk::Bytes prf2 = dhk::prf(2, prf_seed, 1);
    dhk::Bytes prf3 = dhk::prf(3, prf_seed, 2);
    check_poly(run_sample(b, prf3, 3, 5), dhk::sample_cbd(prf3, 3), "command while sampling");

    auto stuck = run_sample(b, prf2, 2, -1, 7);
    TB_CHECK(stuck.size() < dhk::N, "missing lane: %zu coefficients", stuck.size());
    b.drive(kSample, true);
    b.step();
    b.top.i_cmd_valid = 0;
    for (int i = 0; i < 100; ++i) {
      TB_CHECK(b.top.o_busy && !b.top.o_coef_valid, "missing lane: the dropped command ran");
      b.step();
    }
    clear(b, "missing lane");
    check_poly(run_sample(b, prf2, 2), dhk::sample_cbd(prf2, 2), "sample after a missing lane");

    b.command(kSample, true);
    for (int i = 0; i < 200; ++i) {
      const uint64_t shares[kShares] = {b.rng(), b.rng(), b.rng()};
      b.set_lane(shares);
      b.top.i_lane_valid = i % 21 == 0;
      b.step();
    }
    b.top.i_lane_valid = 0;
    clear(b, "coefficients in flight");
    std::vector<int> bits(dhk::N);
    for (auto& bit : bits) bit = b.rng() & 1;
    auto out = run_message(b, bits, nullptr);
    bool match = out.size() == dhk::N;
    for (size_t i = 0; i < out.size() && i < dhk::N; ++i) {
      match = match && recombine(out[i]) == dhk::decompress(static_cast<uint16_t>(bits[i]), 1);
    }
    TB_CHECK(match, "message after CBD_CLEAR in flight");
    check_poly(run_sample(b, prf3, 3), dhk::sample_cbd(prf3, 3), "sample after CBD_CLEAR in flight");
    TB_CHECK(b.faults - faults_before == 2, "%ld o_fault pulses", b.faults - faults_before);
  }

  b.top.final();
  return tb::finish("cbd", tb_checks);
}
