// dhk_cbd fed by the CBD outputs of dhk_rng, checked against the reference model.
#include <array>
#include <cstdint>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "Vdhk_rng_cbd_tb.h"
#include "dhk_model.h"
#include "tb_check.h"
#include "verilated.h"

namespace {

constexpr int kShares = 3;
constexpr int kCbdResidues = 18;
constexpr uint8_t kAllocCbd = 0x11;  // cbd register and cbd_residues
constexpr int kRngReseed = 1;
constexpr int kCbdSample = 1;
constexpr int kCbdMessage = 2;

long tb_checks = 0;

using Coef = std::array<uint16_t, kShares>;

struct Bench {
  VerilatedContext context;
  Vdhk_rng_cbd_tb top{&context};
  std::mt19937_64 rng;
  uint64_t cycle = 0;
  uint64_t phase_zero = 0;
  bool running = false;  // a dhk_cbd command is in progress
  long draws = 0;
  long stale = 0;        // allocations that left the residues unchanged
  long early_changes = 0;
  long faults = 0;       // cycles with o_fault of dhk_rng high
  std::vector<Coef> out;

  explicit Bench(uint64_t seed) : rng(seed) {}

  static uint16_t field(const uint32_t* words, int lsb) {
    uint16_t v = 0;
    for (int i = 0; i < 12; ++i) v |= ((words[(lsb + i) / 32] >> ((lsb + i) % 32)) & 1) << i;
    return v;
  }

  std::array<uint16_t, kCbdResidues> residues() const {
    std::array<uint16_t, kCbdResidues> r{};
    for (int l = 0; l < kCbdResidues; ++l) r[l] = field(top.o_res_cbd.data(), 12 * l);
    return r;
  }

  bool phase0() const { return running && (cycle - phase_zero) % 2 == 0; }

  // One clock. While dhk_cbd runs, the allocation is made in every phase-0 cycle, and the
  // random inputs of dhk_cbd may change only at the edge that ends such a cycle.
  void step() {
    bool allocate = phase0() && top.o_cbd_busy;
    top.i_alloc = allocate ? kAllocCbd : 0;
    auto res_before = residues();
    uint16_t rand_before = top.o_rand_cbd;
    if (top.o_coef_valid) {
      Coef c{};
      for (int s = 0; s < kShares; ++s) c[s] = (top.o_coef >> (12 * s)) & 0xFFF;
      out.push_back(c);
    }
    top.i_clk = 0;
    top.eval();
    top.i_clk = 1;
    top.eval();
    ++cycle;
    faults += top.o_rng_fault;
    auto res_after = residues();
    for (uint16_t r : res_after) TB_CHECK(r < dhk::Q, "CBD residue %u not below q", r);
    if (allocate) {
      ++draws;
      if (res_after == res_before) ++stale;
    } else if (res_after != res_before || top.o_rand_cbd != rand_before) {
      ++early_changes;
    }
    top.i_alloc = 0;
  }

  void reset() {
    top.i_rst_n = 0;
    top.i_rng_cmd_valid = 0;
    top.i_cbd_cmd_valid = 0;
    top.i_es_valid = 0;
    top.i_alloc = 0;
    top.i_lane_valid = 0;
    top.i_bit_valid = 0;
    for (int i = 0; i < 5; ++i) step();
    top.i_rst_n = 1;
    step();
  }

  void reseed() {
    top.i_rng_cmd_valid = 1;
    top.i_rng_cmd = kRngReseed;
    step();
    top.i_rng_cmd_valid = 0;
    int words = 0;
    for (int guard = 0; guard < 2000 && top.o_rng_busy; ++guard) {
      top.i_es_valid = words < 10;
      top.i_es_data = static_cast<uint32_t>(rng());
      top.eval();
      if (top.i_es_valid && top.o_es_ready) ++words;
      step();
    }
    top.i_es_valid = 0;
    TB_CHECK(!top.o_rng_busy && words == 10, "reseed did not finish");
  }

  void command(int op, bool eta3) {
    top.i_cbd_cmd_valid = 1;
    top.i_cbd_cmd = (op << 1) | (eta3 ? 1 : 0);
    step();
    top.i_cbd_cmd_valid = 0;
    running = true;
    phase_zero = cycle;
    out.clear();
  }

  void finish_command() {
    for (int i = 0; i < 1000 && top.o_cbd_busy; ++i) step();
    TB_CHECK(!top.o_cbd_busy, "dhk_cbd still busy");
    running = false;
    step();
  }
};

uint16_t recombine(const Coef& c) {
  return static_cast<uint16_t>((uint32_t{c[0]} + c[1] + c[2]) % dhk::Q);
}

// PRF lanes as dhk_mkeccak delivers them, freshly shared, with the pause between the two
// blocks of an eta 3 output.
void run_sample(Bench& b, const dhk::Bytes& prf, int eta) {
  int lanes = static_cast<int>(prf.size() / 8);
  int gap = (eta == 3) ? 20 : 31;
  b.command(kCbdSample, eta == 3);
  for (int i = 0; i < 3; ++i) b.step();
  for (int lane = 0; lane < lanes; ++lane) {
    uint64_t value = 0;
    for (int k = 0; k < 8; ++k) value |= uint64_t{prf[8 * lane + k]} << (8 * k);
    uint64_t shares[kShares] = {0, b.rng(), b.rng()};
    shares[0] = value ^ shares[1] ^ shares[2];
    for (int s = 0; s < kShares; ++s) {
      b.top.i_lane[2 * s] = static_cast<uint32_t>(shares[s]);
      b.top.i_lane[2 * s + 1] = static_cast<uint32_t>(shares[s] >> 32);
    }
    b.top.i_lane_valid = 1;
    b.step();
    b.top.i_lane_valid = 0;
    int wait = gap + ((eta == 3 && lane == 16) ? 270 : 0);
    for (int i = 0; i < wait && lane + 1 < lanes; ++i) b.step();
  }
  b.finish_command();
}

void run_message(Bench& b, const std::vector<int>& bits) {
  b.command(kCbdMessage, false);
  size_t next = 0;
  for (int guard = 0; guard < 2000 && b.top.o_cbd_busy; ++guard) {
    b.top.i_bit_valid = 0;
    if (next < bits.size() && b.phase0()) {
      int s1 = b.rng() & 1;
      int s2 = b.rng() & 1;
      b.top.i_bit = (bits[next] ^ s1 ^ s2) | (s1 << 1) | (s2 << 2);
      b.top.i_bit_valid = 1;
      ++next;
    }
    b.step();
  }
  b.top.i_bit_valid = 0;
  b.finish_command();
}

void check_output(Bench& b, const std::vector<uint16_t>& expect, const char* what) {
  TB_CHECK(b.out.size() == expect.size(), "%s: %zu coefficients", what, b.out.size());
  long wrong = 0;
  for (size_t i = 0; i < b.out.size() && i < expect.size(); ++i) {
    for (int s = 0; s < kShares; ++s) TB_CHECK(b.out[i][s] < dhk::Q, "%s: share not below q", what);
    if (recombine(b.out[i]) != expect[i]) ++wrong;
  }
  TB_CHECK(wrong == 0, "%s: %ld coefficients differ from the model", what, wrong);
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
  b.reseed();

  // THREE POLYNOMIALS
  const int etas[3] = {2, 3, 2};
  for (int poly = 0; poly < 3; ++poly) {
    uint8_t prf_seed[32];
    for (auto& byte : prf_seed) byte = b.rng() & 0xFF;
    dhk::Bytes prf = dhk::prf(etas[poly], prf_seed, static_cast<uint8_t>(poly));
    dhk::Poly expect = dhk::sample_cbd(prf, etas[poly]);
    run_sample(b, prf, etas[poly]);
    check_output(b, std::vector<uint16_t>(expect.begin(), expect.end()),
                 etas[poly] == 3 ? "eta 3 polynomial" : "eta 2 polynomial");
  }

  // MESSAGE CONVERSION
  std::vector<int> bits(dhk::N);
  std::vector<uint16_t> expect(dhk::N);
  for (int i = 0; i < dhk::N; ++i) {
    bits[i] = b.rng() & 1;
    expect[i] = dhk::decompress(static_cast<uint16_t>(bits[i]), 1);
  }
  run_message(b, bits);
  check_output(b, expect, "message");

  // RANDOMNESS TIMING
  TB_CHECK(b.early_changes == 0, "dhk_cbd inputs changed outside an allocation edge %ld times",
           b.early_changes);
  TB_CHECK(b.stale == 0, "%ld allocations left the residues unchanged", b.stale);
  TB_CHECK(!b.top.o_rng_underflow, "CBD residue buffer ran dry");
  TB_CHECK(b.faults == 0, "dhk_rng reported %ld faults", b.faults);
  std::printf("%ld CBD draws of %d residues, no underflow\n", b.draws, kCbdResidues);

  b.top.final();
  return tb::finish("rng_cbd", tb_checks);
}
