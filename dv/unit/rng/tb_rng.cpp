// Unit test of dhk_rng against dhk::Trivium and the steering rule.
#include <cstdio>

#include "rng_bench.h"

namespace {
long tb_checks = 0;
}

int main(int argc, char** argv) {
  using namespace rngtb;
  Verilated::commandArgs(argc, argv);
  Bench b(seed_from_args(argc, argv));
  b.context.commandArgs(argc, argv);
  b.reset();

  // RANDOM ALLOCATIONS OVER SEVERAL RESEEDS
  for (int job = 0; job < 4; ++job) {
    b.reseed(tb_checks);
    TB_CHECK(b.loaded() == b.model.loaded, "loaded bits %lu, expected %lu", b.loaded(), b.model.loaded);
    for (int i = 0; i < 5000; ++i) {
      Alloc a = (b.rng() % 4 == 0) ? Alloc{} : b.random_alloc();
      uint64_t generated_before = b.generated();
      bool tail = b.model.cbd_tail;
      b.draw(a, tb_checks);
      if (a.total(tail) == 0) {
        TB_CHECK(b.generated() == generated_before, "keystream advanced without a draw");
      }
    }
    TB_CHECK(b.loaded() == b.model.loaded, "loaded bits %lu, expected %lu", b.loaded(), b.model.loaded);
    TB_CHECK(b.generated() == b.model.generated, "generated bits %lu, expected %lu", b.generated(),
             b.model.generated);
  }
  std::printf("random allocations: %lu bits loaded, %lu generated (%.3f)\n", b.loaded(),
              b.generated(), double(b.generated()) / double(b.loaded()));

  // HOLDING STILL
  // Nothing may change at the outputs or in the keystream over idle cycles. The first two
  // cycles let a CBD draw finish its second chunk cycle and its write.
  {
    b.draw(Alloc{}, tb_checks);
    b.draw(Alloc{}, tb_checks);
    uint64_t loaded = b.loaded();
    uint64_t generated = b.generated();
    for (int i = 0; i < 2000; ++i) b.draw(Alloc{}, tb_checks);
    TB_CHECK(b.loaded() == loaded && b.generated() == generated, "counters moved while idle");
    Alloc a;
    a.use[0] = true;
    a.residues = 1;
    b.draw(a, tb_checks);  // the keystream continues where it stopped
  }

  // LONG RUN AT THE DESIGNED RATE
  // Three residues in every cycle, alongside the masked Keccak and a lane, which is the peak.
  b.reseed(tb_checks);
  b.model.min_fill = kDepth;
  for (int i = 0; i < 200000; ++i) {
    Alloc a;
    a.use[0] = true;
    a.use[1] = (i % 2) == 0;
    a.residues = 3;
    b.draw(a, tb_checks);
  }
  TB_CHECK(!b.top.o_rng_underflow, "residue buffer ran dry at the designed rate");
  std::printf("designed rate: 200000 cycles at 3 residues, lowest buffer level %zu of %d\n",
              b.model.min_fill, kDepth);

  // LONG CBD RUN AT THE DESIGNED RATE
  // Eighteen residues every second cycle alongside the masked Keccak, 756 and 744 bits, over
  // 100,000 draws. The stretch is restarted from a reseed so it starts from the fill alone.
  b.reseed(tb_checks);
  b.model.cbd_min_fill = kCbdDepth;
  long cbd_draws_before = b.model.cbd_draws;
  for (int i = 0; i < 200000; ++i) {
    Alloc a;
    a.use[0] = true;
    a.use[3] = (i % 2) == 0;
    a.cbd_residues = (i % 2) == 0;
    TB_CHECK(a.total(b.model.cbd_tail) <= kCap, "designed CBD allocation over the cap");
    b.draw(a, tb_checks);
  }
  TB_CHECK(!b.top.o_rng_underflow, "CBD residue buffer ran dry at the designed rate");
  std::printf("designed CBD rate: %ld draws of 18, lowest buffer level after a pop %zu of %d\n",
              b.model.cbd_draws - cbd_draws_before, b.model.cbd_min_fill, kCbdDepth);
  std::printf("totals: %lu bits loaded, %lu generated\n", b.loaded(), b.generated());

  // SECRET SEED IN SHARE GROUPS
  for (int trial = 0; trial < 3; ++trial) {
    std::vector<uint32_t> words(26);
    for (auto& w : words) w = static_cast<uint32_t>(b.rng());
    b.command(2);
    size_t next = 0;
    bool order_ok = true;
    std::array<uint32_t, 24> before{};
    for (int i = 0; i < 24; ++i) before[i] = b.top.o_seed[i];
    for (int guard = 0; guard < 400 && !b.top.o_done; ++guard) {
      bool offer = next < words.size() && (b.rng() % 2 == 0);
      b.top.i_es_valid = offer;
      b.top.i_es_data = offer ? words[next] : 0;
      b.top.eval();
      bool take = offer && b.top.o_es_ready;
      b.step();
      if (take) {
        // only the word of the group being drawn may change, and discarded words go nowhere
        int share = next < 9 ? 0 : (next < 18 ? 1 : 2);
        int word = static_cast<int>(next) - 9 * share;
        for (int i = 0; i < 24; ++i) {
          uint32_t now = b.top.o_seed[i];
          bool target = word < 8 && i == 8 * share + word;
          if (target) order_ok = order_ok && now == words[next];
          else order_ok = order_ok && now == before[i];
          before[i] = now;
        }
        ++next;
      }
    }
    b.top.i_es_valid = 0;
    TB_CHECK(order_ok, "seed words left their share group order");
    TB_CHECK(b.top.o_done && b.top.o_seed_valid, "seed not delivered");
    for (int s = 0; s < 3; ++s) {
      for (int w = 0; w < 8; ++w) {
        TB_CHECK(b.top.o_seed[8 * s + w] == words[9 * s + w], "seed share %d word %d", s, w);
      }
    }
    b.step();
  }

  // ENTROPY ERROR WHILE DRAWING
  {
    std::vector<uint32_t> words(26, 0x5A5A5A5A);
    b.command(2);
    b.feed(words, tb_checks, 12);
    TB_CHECK(b.top.o_es_failure, "no es_failure after an entropy error");
    bool cleared = true;
    for (int i = 0; i < 24; ++i) cleared = cleared && b.top.o_seed[i] == 0;
    TB_CHECK(cleared, "seed shares kept after an entropy error");
    b.step();
    b.reseed(tb_checks);
    TB_CHECK(!b.top.o_es_failure, "es_failure not cleared by the next command");
  }

  // ENTROPY ERROR IN ITS OWN CYCLE
  // i_es_error counts in the cycle it is shown with o_es_ready high, with or without a word
  // on offer. The word of that cycle goes nowhere, and o_es_ready is low from the next cycle.
  for (int with_word = 0; with_word < 2; ++with_word) {
    for (int op : {1, 2}) {
      b.command(op);
      int words_before = 3 + int(b.rng() % 5);
      for (int i = 0; i < words_before; ++i) {
        b.top.i_es_valid = 1;
        b.top.i_es_data = static_cast<uint32_t>(b.rng());
        b.step();
      }
      b.top.i_es_valid = with_word;
      b.top.i_es_data = 0xDEADBEEF;
      b.top.i_es_error = 1;
      b.top.eval();
      TB_CHECK(b.top.o_es_ready, "o_es_ready low before the error cycle");
      b.step();
      b.top.i_es_valid = 1;
      b.top.i_es_error = 0;
      b.top.eval();
      TB_CHECK(b.top.o_es_failure && b.top.o_done, "error %s a word (op %d) not reported in the next cycle",
               with_word ? "with" : "without", op);
      TB_CHECK(!b.top.o_es_ready, "o_es_ready still high after the error cycle (op %d)", op);
      bool cleared = true;
      for (int i = 0; i < 24; ++i) cleared = cleared && b.top.o_seed[i] == 0;
      TB_CHECK(cleared, "seed shares kept after an error (op %d)", op);
      for (int i = 0; i < 4; ++i) {
        b.step();
        TB_CHECK(!b.top.o_es_ready, "o_es_ready high after an error (op %d)", op);
      }
      b.top.i_es_valid = 0;
      b.step();
    }
  }
  b.reseed(tb_checks);
  TB_CHECK(!b.top.o_es_failure, "es_failure not cleared by the next command");

  // CLEAR
  {
    Alloc a;
    a.use[1] = a.use[2] = a.use[4] = true;
    b.draw(a, tb_checks);
    b.command(3);
    b.step();
    bool zero = b.top.o_rand_keyslot == 0 && b.top.o_res == 0;
    for (int i = 0; i < 24; ++i) zero = zero && b.top.o_seed[i] == 0;
    TB_CHECK(zero, "clear left registers set");
  }

  // RESET IN MID-DRAW, THEN A COMMAND IN THE FIRST CYCLE AFTER IT
  {
    b.command(1);
    for (int i = 0; i < 5; ++i) {
      b.top.i_es_valid = 1;
      b.top.i_es_data = static_cast<uint32_t>(b.rng());
      b.step();
    }
    bool ready_in_reset = false;
    b.top.i_rst_n = 0;
    for (int i = 0; i < 3; ++i) {
      b.top.eval();
      ready_in_reset = ready_in_reset || b.top.o_es_ready;
      b.step();
    }
    b.top.i_es_valid = 0;
    b.top.i_rst_n = 1;
    TB_CHECK(!ready_in_reset, "entropy word accepted during reset");
    TB_CHECK(!b.top.o_busy && !b.top.o_rng_underflow && !b.top.o_es_failure, "state after reset");
    for (int c = 0; c < 5; ++c) b.model.reg[c].assign(kWidth[c], 0);
    b.model.res = {};
    b.model.cbd_res = {};
    b.reseed(tb_checks);
    for (int i = 0; i < 500; ++i) b.draw(b.random_alloc(), tb_checks);
  }

  // CAP AND EXCLUSION ASSERTIONS
  // Each bad allocation must fire an assertion on its own: a CBD draw with a lane consumer
  // (273 bits, under the cap), two CBD draws in a row, and every consumer at once (1099 bits).
  b.context.fatalOnError(false);
  TB_CHECK(!b.context.gotError(), "an assertion fired before the cap check");
  const char* cases[3] = {"CBD draw beside dhk_pams", "CBD draws in consecutive cycles",
                          "1099-bit allocation"};
  for (int bad = 0; bad < 3; ++bad) {
    b.top.i_alloc = 0;
    b.step();
    b.step();
    TB_CHECK(!b.context.gotError(), "an assertion fired before the %s", cases[bad]);
    Alloc a;
    if (bad == 0) {
      a.cbd_residues = true;
      a.use[1] = true;
    } else if (bad == 1) {
      a.cbd_residues = true;
    } else {
      for (auto& u : a.use) u = true;
      a.residues = 3;
      a.cbd_residues = true;
    }
    b.top.i_alloc = a.pack();
    b.step();
    if (bad == 1) b.step();
    b.top.i_alloc = 0;
    b.step();
    TB_CHECK(b.context.gotError(), "no assertion fired on the %s", cases[bad]);
    // a failed assertion also sets the finish flag, which would mute the next one
    b.context.gotError(false);
    b.context.gotFinish(false);
    b.reset();
  }

  b.top.final();
  return tb::finish("rng", tb_checks);
}
