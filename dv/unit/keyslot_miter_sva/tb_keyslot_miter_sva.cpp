#include <cstdint>
#include <cstdio>
#include <random>

#include "Vdhk_keyslot_miter.h"
#include "tb_check.h"
#include "tb_seed.h"
#include "tb_wide.h"
#include "verilated.h"

// Imports, opens, reads, zeroizes and key-bus offers into both copies of the miter at
// random, each copy with its own dk streams, residues, refresh bits and keys, and reads and
// key outputs issued beside a load, which the unit drops or takes by the store they need.
// The miter asserts that the handshakes and the control registers agree, and the harness
// compares the status outputs itself.
namespace {

constexpr int Q = 3329;
constexpr int SLOTS = 4;
constexpr int CYCLES = 400000;

enum Op {
  KS_IMPORT = 1,
  KS_OPEN = 2,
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

uint32_t pack(int op, int region, int poly, int pset, int policy, int tag) {
  return uint32_t(op) << 24 | uint32_t(region) << 21 | uint32_t(poly) << 19 |
         uint32_t(pset) << 17 | uint32_t(policy) << 16 | uint32_t(tag & 0xFFFF);
}

template <std::size_t WORDS>
void randomize(VlWide<WORDS>& wide, std::mt19937_64& rng) {
  for (std::size_t w = 0; w < WORDS; ++w) wide[w] = uint32_t(rng());
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  long tb_checks = 0;
  std::mt19937_64 rng(tb::seed_from_args(argc, argv));
  auto chance = [&](int one_in) { return rng() % uint64_t(one_in) == 0; };
  auto same = [](uint32_t pair, int width) {
    return (pair & ((1u << width) - 1)) == (pair >> width);
  };
  Vdhk_keyslot_miter dut;

  int open_slot = -1;
  bool open_import = false;
  bool hash_sent = false;
  bool stopped = false;  // the load was stopped, and the slot is discarded next
  int coefs_left = 0;
  int words_left = 0;
  long imports = 0;
  long commits = 0;
  long reads = 0;
  long offers = 0;
  long aborts = 0;
  long hashes = 0;
  long stops = 0;
  long busy_commands = 0;  // reads and key outputs issued beside a load
  long faults = 0;
  long valid_cycles = 0;  // cycles with a committed slot

  dut.i_rst_n = 0;
  for (int cycle = 0; cycle < CYCLES; ++cycle) {
    dut.i_clk = 0;
    dut.eval();

    // HANDSHAKES OF THE PREVIOUS EDGE
    const bool in_reset = cycle < 2 || chance(150000);
    if (dut.i_rst_n) {
      TB_CHECK(same(dut.o_busy, 1), "busy apart at %d", cycle);
      TB_CHECK(same(dut.o_sweep_done, 1), "sweep done apart at %d", cycle);
      TB_CHECK(same(dut.o_load_done, 1), "load done apart at %d", cycle);
      TB_CHECK(same(dut.o_kb_valid, 1), "key-bus valid apart at %d", cycle);
      TB_CHECK(same(dut.o_slot_valid, SLOTS), "slot valid apart at %d", cycle);
      TB_CHECK(same(dut.o_fault, 1), "fault apart at %d", cycle);
      faults += dut.o_fault & 1;
      valid_cycles += (dut.o_slot_valid & 0xF) != 0;
    }
    const bool busy = dut.o_busy & 1;
    const bool sweep_done = dut.o_sweep_done & 1;
    const bool kb_valid = dut.o_kb_valid & 1;

    // NEXT INPUTS
    dut.i_rst_n = !in_reset;
    dut.i_cmd_valid = 0;
    dut.i_abort = 0;
    dut.i_abort_zeroize = 0;
    dut.i_stop = 0;
    dut.i_kb_ready = chance(10);
    dut.i_coef_valid = 0;
    dut.i_coef_sh_valid = 0;
    dut.i_word_valid = 0;
    dut.i_word_sh_valid = 0;
    dut.i_hash_valid = 0;
    dut.i_key_valid = 0;
    dut.i_res_valid = 1;
    dut.i_res_dry = 0;  // the dry path has its own cases in dv/unit/keyslot
    dut.i_coef = uint32_t(rng() % Q) | uint32_t(rng() % Q) << 12;
    dut.i_word = rng();
    randomize(dut.i_coef_sh, rng);
    randomize(dut.i_word_sh, rng);
    randomize(dut.i_rand, rng);
    for (int share = 0; share < 6; ++share) tb::set_wide_bits(dut.i_res, 12 * share, 12, rng() % Q);
    if (in_reset) {
      open_slot = -1;
      coefs_left = 0;
      words_left = 0;
      stopped = false;
    }

    if (!in_reset && sweep_done) {
      if (chance(20000)) {
        dut.i_abort = 1;
        dut.i_abort_zeroize = chance(4) ? uint8_t(1 << (rng() % SLOTS)) : 0;
        open_slot = -1;
        coefs_left = 0;
        words_left = 0;
        stopped = false;
        ++aborts;
      } else if ((coefs_left > 0 || words_left > 0) && !stopped && chance(2000)) {
        // The stream runs on after a stop, as the DMA words already buffered do
        dut.i_stop = 1;
        stopped = true;
        ++stops;
      } else if ((coefs_left > 0 || words_left > 0) && !stopped && !kb_valid && chance(400)) {
        // A read or key output beside a load is dropped when its store is the one being
        // written, and taken otherwise
        const int ops[] = {KS_READ_S, KS_READ_Z, KS_READ_T, KS_READ_RHO, KS_READ_HEK, KS_KEY_OUT};
        const int op = ops[rng() % 6];
        const int region = op == KS_READ_S || op == KS_READ_Z ? int(rng() % SLOTS) : int(rng() % 5);
        dut.i_cmd_valid = 1;
        dut.i_cmd = pack(op, region, int(rng() % 4), 0, 1, int(rng()));
        dut.i_kb_timeout = uint32_t(rng() % 24);
        ++busy_commands;
      } else if (coefs_left > 0 || words_left > 0) {
        // s and t-hat beats first, then rho, H(ek) and z
        if (chance(2)) {
          if (coefs_left > 0) {
            dut.i_coef_valid = 1;
            --coefs_left;
          } else {
            dut.i_word_valid = 1;
            --words_left;
          }
        }
      } else if (open_slot >= 0 && open_import && !hash_sent && chance(20)) {
        dut.i_hash_valid = 1;
        dut.i_hash_equal = chance(4) ? 0 : 3;
        hash_sent = true;
        ++hashes;
      } else if (!busy && chance(5)) {
        const int slot = int(rng() % SLOTS);
        const int pick = int(rng() % 12);
        uint32_t cmd = 0;
        if (pick < 2 && open_slot < 0) {
          const int pset = int(rng() % 3);
          cmd = pack(KS_IMPORT, slot, 0, pset, int(rng() % 2), 0);
          open_slot = slot;
          open_import = true;
          hash_sent = false;
          coefs_left = 2 * (pset + 2) * 256;
          words_left = 24;
          ++imports;
        } else if (pick < 3 && open_slot < 0) {
          cmd = pack(KS_OPEN, slot, 0, int(rng() % 3), int(rng() % 2), 0);
          open_slot = slot;
          open_import = false;
        } else if (pick < 5 && open_slot >= 0) {
          cmd = pack(stopped || chance(4) ? KS_DISCARD : KS_COMMIT, open_slot, 0, 0, 0, 0);
          open_slot = -1;
          stopped = false;
          ++commits;
        } else if (pick < 6 && chance(4)) {
          cmd = pack(KS_ZEROIZE, slot, 0, 0, 0, 0);
        } else if (pick < 9) {
          const int ops[] = {KS_READ_S, KS_READ_Z, KS_READ_T, KS_READ_RHO, KS_READ_HEK};
          const int op = ops[rng() % 5];
          const int region = op == KS_READ_S || op == KS_READ_Z ? slot : int(rng() % 5);
          cmd = pack(op, region, int(rng() % 4), 0, 0, 0);
          ++reads;
        } else if (pick < 11) {
          dut.i_key_valid = 1;
          randomize(dut.i_key, rng);
        } else if (!kb_valid) {
          cmd = pack(KS_KEY_OUT, slot, 0, 0, 1, int(rng()));
          dut.i_kb_timeout = uint32_t(rng() % 24);
          ++offers;
        }
        if (cmd != 0) {
          dut.i_cmd_valid = 1;
          dut.i_cmd = cmd;
        }
      }
    }

    dut.eval();
    dut.i_clk = 1;
    dut.eval();
  }

  TB_CHECK(busy_commands > 100 && faults > 20 && faults < busy_commands,
           "%ld commands while busy, %ld faults", busy_commands, faults);
  TB_CHECK(imports > 20 && commits > 50 && reads > 200 && offers > 50 && hashes > 10 && stops > 2 &&
               valid_cycles > 10000,
           "imports %ld, commits %ld, reads %ld, offers %ld, hashes %ld, stops %ld, valid cycles %ld",
           imports, commits, reads, offers, hashes, stops, valid_cycles);
  std::printf("imports %ld, commits %ld, reads %ld, offers %ld, hashes %ld, aborts %ld, stops %ld, "
              "valid cycles %ld, commands while busy %ld, faults %ld\n",
              imports, commits, reads, offers, hashes, aborts, stops, valid_cycles, busy_commands, faults);
  dut.final();
  return tb::finish("keyslot_miter_sva", tb_checks);
}
