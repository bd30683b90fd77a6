#include <cstdint>
#include <cstdio>
#include <random>

#include "Vdhk_poly_miter.h"
#include "tb_check.h"
#include "tb_seed.h"
#include "tb_wide.h"
#include "verilated.h"

// Random legal command sequences into both copies of the miter, with their own random
// coefficients on every stream. The miter asserts that the handshakes and the controller
// agree, and the harness compares the handshake outputs itself.
namespace {

constexpr int Q = 3329;
constexpr int SLOTS = 8;
constexpr int OPS = 9;
constexpr int CYCLES = 120000;

enum Op : uint32_t { POLY_ADD = 3, POLY_SUB = 4, POLY_MUL = 2, POLY_LOAD = 6, POLY_STORE = 7,
                     POLY_CLEAR = 8 };

uint32_t pack(uint32_t op, uint32_t dst, uint32_t src_a, uint32_t src_b, uint32_t accumulate,
              uint32_t stream, uint32_t addend, uint32_t unmask) {
  return op << 15 | dst << 12 | src_a << 9 | src_b << 6 | accumulate << 5 | stream << 2 |
         addend << 1 | unmask;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  long tb_checks = 0;
  std::mt19937_64 rng(tb::seed_from_args(argc, argv));
  auto coef = [&]() { return uint32_t(rng() % Q); };
  Vdhk_poly_miter dut;

  long issued[OPS] = {};
  long out_cycles = 0;
  long pub_cycles = 0;
  int cleared = 0;  // slots cleared since the last reset
  long main_at = -1000;  // issue cycle of the last command on the main channel
  long load_at = -1000;
  bool fault_due = false;  // a command of the last cycle was dropped
  long faults = 0;
  long clears_in_run = 0;

  dut.i_rst_n = 0;
  dut.i_dma_valid = 1;
  dut.i_xof_valid = 1;
  dut.i_keyslot_pub_valid = 1;
  dut.i_cbd_valid = 1;
  dut.i_keyslot_valid = 1;
  for (int cycle = 0; cycle < CYCLES; ++cycle) {
    dut.i_clk = 0;
    dut.eval();

    // HANDSHAKES OF THE PREVIOUS EDGE
    const bool in_reset = cycle < 3 || rng() % 40000 == 0;
    if (dut.i_rst_n) {
      TB_CHECK((dut.o_busy & 1) == (dut.o_busy >> 1), "busy apart at %d", cycle);
      TB_CHECK((dut.o_out_valid & 1) == (dut.o_out_valid >> 1), "out valid apart at %d", cycle);
      TB_CHECK((dut.o_pub_valid & 1) == (dut.o_pub_valid >> 1), "pub valid apart at %d", cycle);
      TB_CHECK((dut.o_fault & 1) == (dut.o_fault >> 1), "fault apart at %d", cycle);
      TB_CHECK(bool(dut.o_fault & 1) == fault_due, "o_fault %d at %d", int(dut.o_fault & 1), cycle);
      faults += dut.o_fault & 1;
      out_cycles += dut.o_out_valid & 1;
      pub_cycles += dut.o_pub_valid & 1;
    }

    // NEXT INPUTS
    dut.i_rst_n = !in_reset;
    fault_due = false;
    if (in_reset) {
      cleared = 0;
      main_at = load_at = -1000;
    }
    dut.i_dma_coef = coef() | coef() << 12;
    dut.i_xof_coef = coef() | coef() << 12;
    dut.i_keyslot_pub_coef = coef() | coef() << 12;
    for (int share = 0; share < 6; ++share) {
      tb::set_wide_bits(dut.i_cbd_coef, 12 * share, 12, coef());
      tb::set_wide_bits(dut.i_keyslot_coef, 12 * share, 12, coef());
    }
    dut.i_cmd_valid = 0;

    // Every slot is cleared first, so the banks hold canonical shares from then on
    if (!in_reset && !(dut.o_busy & 1) && rng() % 3 == 0) {
      uint32_t op = cleared < SLOTS ? uint32_t(POLY_CLEAR) : uint32_t(rng() % OPS);
      uint32_t dst = cleared < SLOTS ? uint32_t(cleared) : uint32_t(rng() % SLOTS);
      uint32_t src_a = uint32_t(rng() % SLOTS);
      uint32_t src_b = uint32_t(rng() % SLOTS);
      uint32_t stream = 0;
      uint32_t addend = 0;
      uint32_t unmask = 0;
      if ((op == POLY_ADD || op == POLY_SUB) && src_a == src_b) src_b = (src_a + 1) % SLOTS;
      if (op == POLY_MUL) stream = uint32_t(rng() % 5);
      if (op == POLY_LOAD) {
        stream = uint32_t(rng() % 7);
        addend = stream < 3 ? uint32_t(rng() % 2) : 0;
      }
      if (op == POLY_STORE) unmask = uint32_t(rng() % 2);
      dut.i_cmd_valid = 1;
      dut.i_cmd = pack(op, dst, src_a, src_b, uint32_t(rng() % 2), stream, addend, unmask);
      ++issued[op];
      if (cleared < SLOTS) ++cleared;
      (op == POLY_LOAD ? load_at : main_at) = cycle;
    } else if (!in_reset && cleared == SLOTS && rng() % 40 == 0 &&
               (cycle - main_at < 20 || cycle - load_at < 20)) {
      // A command for a channel that is busy is dropped. POLY_CLEAR is taken and ends both.
      const bool load = cycle - main_at >= 20 || (cycle - load_at < 20 && rng() % 2 == 0);
      uint32_t op = load ? uint32_t(POLY_LOAD) : uint32_t(rng() % 8);
      if (op == POLY_LOAD && !load) op = POLY_STORE;
      if (!load && rng() % 4 == 0) op = POLY_CLEAR;
      dut.i_cmd_valid = 1;
      dut.i_cmd = pack(op, uint32_t(rng() % SLOTS), 0, 1, 0, 0, 0, 0);
      if (op == POLY_CLEAR) {
        main_at = cycle;
        load_at = -1000;
        ++clears_in_run;
      } else {
        fault_due = true;
      }
    }

    dut.eval();
    dut.i_clk = 1;
    dut.eval();
  }

  for (int op = 0; op < OPS; ++op) TB_CHECK(issued[op] > 5, "op %d issued %ld times", op, issued[op]);
  TB_CHECK(faults > 20 && clears_in_run > 5, "%ld dropped commands, %ld clears while busy", faults,
           clears_in_run);
  TB_CHECK(out_cycles > 1000 && pub_cycles > 500, "out %ld, pub %ld cycles", out_cycles, pub_cycles);
  std::printf("commands");
  for (int op = 0; op < OPS; ++op) std::printf(" %ld", issued[op]);
  std::printf(", out %ld and pub %ld cycles, %ld dropped, %ld clears while busy\n", out_cycles,
              pub_cycles, faults, clears_in_run);
  dut.final();
  return tb::finish("poly_miter_sva", tb_checks);
}
