#include <cstdint>
#include <cstdio>
#include <random>

#include "Vdhk_xof_miter.h"
#include "tb_check.h"
#include "tb_seed.h"
#include "verilated.h"

// Random RHO, SAMPLE, DRAIN and HASH commands into both copies of the miter, each copy with
// its own rho and ek words, with commands dropped while busy and XOF_CLEAR at any cycle. The
// miter asserts that the handshakes and the control registers agree, and the harness compares
// the handshake outputs itself.
namespace {

constexpr int CYCLES = 200000;

enum Op { XOF_RHO = 1, XOF_SAMPLE = 2, XOF_DRAIN = 3, XOF_HASH = 4, XOF_CLEAR = 5 };

const int EK_WORDS[] = {100, 148, 196};

uint32_t pack(int op, int pset, int row, int column, int buffer, int drain) {
  return uint32_t(op) << 8 | uint32_t(pset) << 6 | uint32_t(row) << 4 | uint32_t(column) << 2 |
         uint32_t(buffer) << 1 | uint32_t(drain);
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  long tb_checks = 0;
  std::mt19937_64 rng(tb::seed_from_args(argc, argv));
  auto chance = [&](int one_in) { return rng() % uint64_t(one_in) == 0; };
  auto same = [](uint32_t pair) { return (pair & 1) == (pair >> 1); };
  Vdhk_xof_miter dut;

  int words_left = 0;  // rho or ek words still to send
  int word_gap = 0;    // cycles to the next ek word
  bool hashing = false;
  long issued[6] = {};
  long slips = 0;
  long faults = 0;
  long busy_clears = 0;
  long coefs = 0;
  long hashes = 0;

  dut.i_rst_n = 0;
  for (int cycle = 0; cycle < CYCLES; ++cycle) {
    dut.i_clk = 0;
    dut.eval();

    // HANDSHAKES OF THE PREVIOUS EDGE
    const bool in_reset = cycle < 3 || chance(50000);
    if (dut.i_rst_n) {
      TB_CHECK(same(dut.o_busy), "busy apart at %d", cycle);
      TB_CHECK(same(dut.o_done), "done apart at %d", cycle);
      TB_CHECK(same(dut.o_fault), "fault apart at %d", cycle);
      faults += dut.o_fault & 1;
      TB_CHECK(same(dut.o_coef_valid), "coefficient valid apart at %d", cycle);
      TB_CHECK(same(dut.o_hash_valid), "hash valid apart at %d", cycle);
      TB_CHECK(same(dut.o_limit), "limit apart at %d", cycle);
      coefs += dut.o_coef_valid & 1;
      hashes += dut.o_hash_valid & 1;
    }
    const bool busy = dut.o_busy & 1;

    // NEXT INPUTS
    dut.i_rst_n = !in_reset;
    dut.i_cmd_valid = 0;
    dut.i_word_valid = 0;
    dut.i_word[0] = uint32_t(rng());
    dut.i_word[1] = uint32_t(rng());
    dut.i_word[2] = uint32_t(rng());
    dut.i_word[3] = uint32_t(rng());
    if (in_reset) words_left = 0;

    if (!in_reset && chance(400)) {
      // A clear at any cycle ends the command and its word stream
      dut.i_cmd_valid = 1;
      dut.i_cmd = pack(XOF_CLEAR, 0, 0, 0, 0, 0);
      words_left = 0;
      busy_clears += busy;
      ++issued[XOF_CLEAR];
    } else if (!in_reset && busy && chance(300)) {
      // A command while busy is dropped, so no word follows it
      dut.i_cmd_valid = 1;
      dut.i_cmd = pack(1 + int(rng() % 4), int(rng() % 3), int(rng() % 4), int(rng() % 4), int(rng() % 2),
                       int(rng() % 2));
      ++slips;
    } else if (!in_reset && words_left > 0) {
      // A HASH sends one ek word every second cycle, so a block takes longer than the
      // permutation of the one before and never waits full.
      if (!hashing || word_gap == 0) {
        dut.i_word_valid = 1;
        --words_left;
        word_gap = 1;
      } else {
        --word_gap;
      }
    } else if (!in_reset && !busy && chance(4)) {
      const int op = 1 + int(rng() % 4);
      const int pset = int(rng() % 3);
      dut.i_cmd_valid = 1;
      dut.i_cmd = pack(op, pset, int(rng() % 4), int(rng() % 4), int(rng() % 2), int(rng() % 2));
      hashing = op == XOF_HASH;
      word_gap = 0;
      words_left = op == XOF_RHO ? 4 : op == XOF_HASH ? EK_WORDS[pset] : 0;
      ++issued[op];
    }

    dut.eval();
    dut.i_clk = 1;
    dut.eval();
  }

  for (int op = 1; op <= 5; ++op) TB_CHECK(issued[op] > 20, "op %d issued %ld times", op, issued[op]);
  TB_CHECK(slips > 20 && busy_clears > 20, "%ld slips, %ld clears while busy", slips, busy_clears);
  TB_CHECK(faults == slips, "%ld fault pulses for %ld slips", faults, slips);
  TB_CHECK(coefs > 10000 && hashes > 20, "coefficients %ld, hashes %ld", coefs, hashes);
  std::printf("RHO %ld, SAMPLE %ld, DRAIN %ld, HASH %ld, CLEAR %ld (%ld busy), slips %ld, coefficients %ld, "
              "hashes %ld\n",
              issued[1], issued[2], issued[3], issued[4], issued[5], busy_clears, slips, coefs, hashes);
  dut.final();
  return tb::finish("xof_miter_sva", tb_checks);
}
