// Unit test of dhk_rng against dhk::Trivium and the steering rule.
#include <cstdio>

#include "rng_bench.h"

namespace {
long tb_checks = 0;

using rngtb::Alloc;
using rngtb::Bench;

long assertions(Bench& b) { return long(b.context.errorCount()); }

void restart(Bench& b) {
  b.reset();
  b.model = rngtb::Model();
  b.reseed(tb_checks);
}

void check_counters(Bench& b, const char* where) {
  TB_CHECK(b.loaded() == b.model.loaded, "%s: %lu bits loaded, expected %lu", where, b.loaded(),
           b.model.loaded);
  TB_CHECK(b.generated() == b.model.generated, "%s: %lu bits generated, expected %lu", where,
           b.generated(), b.model.generated);
}

// Every output of the unit that a consumer reads, as one string of words.
std::vector<uint32_t> outputs(Bench& b) {
  std::vector<uint32_t> all;
  auto add = [&all](const uint32_t* words, int count) { all.insert(all.end(), words, words + count); };
  add(b.top.o_rand_mkeccak.data(), (rngtb::kWidth[0] + 31) / 32);
  add(b.top.o_rand_pams.data(), (rngtb::kWidth[1] + 31) / 32);
  add(b.top.o_rand_decode.data(), (rngtb::kWidth[2] + 31) / 32);
  add(b.top.o_res_cbd.data(), (12 * rngtb::kCbdResidues + 31) / 32);
  all.push_back(b.top.o_rand_cbd);
  all.push_back(static_cast<uint32_t>(b.top.o_rand_keyslot));
  all.push_back(static_cast<uint32_t>(b.top.o_rand_keyslot >> 32));
  all.push_back(static_cast<uint32_t>(b.top.o_res));
  all.push_back(static_cast<uint32_t>(b.top.o_res >> 32));
  return all;
}

// FLAG TABLE
// Every legal set of the seven draw flags, with the CBD chunks once from a draw and once
// from the cycle after it, against the model. A wrong table entry moves the keystream by the
// wrong number of blocks, which the counters and every later draw show.
void flag_table(Bench& b) {
  tb::begin_case("rng", "flag_table");
  long fired = assertions(b);
  restart(b);
  int combinations = 0;
  for (int consumers = 0; consumers < 32; ++consumers) {
    for (int residues : {0, 1 + consumers % 3}) {
      for (int cbd = 0; cbd < 3; ++cbd) {  // none, CBD draw, cycle after a CBD draw
        Alloc a;
        for (int c = 0; c < 5; ++c) a.use[c] = (consumers >> c) & 1;
        a.residues = residues;
        a.cbd_residues = cbd == 1;
        if (cbd != 0 && (a.use[1] || a.use[2] || residues != 0)) continue;
        if (a.total(cbd == 2) > rngtb::kCap) continue;

        while (b.model.cbd_tail) b.draw(Alloc{}, tb_checks);
        if (cbd == 2) {
          Alloc lead;
          lead.cbd_residues = true;
          b.draw(lead, tb_checks);
        }
        b.draw(a, tb_checks);
        check_counters(b, "flag table");
        ++combinations;
      }
    }
  }
  for (int i = 0; i < 200; ++i) b.draw(b.random_alloc(), tb_checks);
  check_counters(b, "after the flag table");
  TB_CHECK(assertions(b) == fired, "assertion fired in the flag table");
  std::printf("flag table: %d legal allocations\n", combinations);
}

// RESEED IN A DRAW CYCLE
// A draw in the cycle that accepts RNG_RESEED still takes the old keystream, and the new
// seed then starts from the full fill.
void reseed_with_draw(Bench& b) {
  tb::begin_case("rng", "reseed_with_draw");
  long fired = assertions(b);
  restart(b);
  for (int trial = 0; trial < 6; ++trial) {
    for (int i = 0; i < 50; ++i) b.draw(b.random_alloc(), tb_checks);
    while (b.model.cbd_tail) b.draw(Alloc{}, tb_checks);
    Alloc a;
    a.use[0] = true;
    if (trial < 3) {
      a.use[1] = true;
      a.residues = 1 + trial;
    } else {
      a.use[3] = true;
      a.cbd_residues = true;
    }

    std::array<uint32_t, 10> words;
    for (auto& w : words) w = static_cast<uint32_t>(b.rng());
    b.top.i_alloc = a.pack();
    b.command(1);
    b.top.i_alloc = 0;
    b.model.draw(a);
    for (int c = 0; c < 5; ++c) TB_CHECK(b.reg_matches(c), "consumer %d loaded in the reseed cycle", c);
    b.feed(std::vector<uint32_t>(words.begin(), words.end()), tb_checks);
    b.model.seed(words);
    while (b.top.o_busy) b.step();
    for (int i = 0; i < rngtb::kFillCycles; ++i) b.model.fill_cycle();
    TB_CHECK(!b.top.o_rng_underflow, "underflow after a reseed with a draw in its first cycle");
    TB_CHECK(b.model.buffer.size() == rngtb::kDepth && b.model.cbd_buffer.size() == rngtb::kCbdDepth,
             "model buffers not full after the fill");
    for (int i = 0; i < 300; ++i) b.draw(b.random_alloc(), tb_checks);
  }
  TB_CHECK(assertions(b) == fired, "assertion fired around a reseed with a draw");
}

// ENTROPY STALLS
// Long gaps before the words of a reseed, the last one included, and words offered through
// the warm-up and the fill, where none may be taken.
void reseed_stall(Bench& b) {
  tb::begin_case("rng", "reseed_stall");
  long fired = assertions(b);
  restart(b);
  for (int trial = 0; trial < 3; ++trial) {
    std::array<uint32_t, 10> words;
    for (auto& w : words) w = static_cast<uint32_t>(b.rng());
    b.command(1);
    int taken = 0;
    bool early = false;
    for (int w = 0; w < 10; ++w) {
      int gap = (w == 9 || w == trial) ? 200 : static_cast<int>(b.rng() % 20);
      b.top.i_es_valid = 0;
      for (int i = 0; i < gap; ++i) {
        b.top.i_es_data = static_cast<uint32_t>(b.rng());
        b.step();
        early = early || b.top.o_done || !b.top.o_busy;
      }
      b.top.i_es_valid = 1;
      b.top.i_es_data = words[w];
      b.top.eval();
      TB_CHECK(b.top.o_es_ready, "word %d not taken after a stall", w);
      b.step();
      ++taken;
      if (w < 9) early = early || b.top.o_done || !b.top.o_busy;
    }
    int offered_late = 0;
    for (int guard = 0; guard < 200 && !b.top.o_done; ++guard) {
      b.top.i_es_valid = 1;
      b.top.i_es_data = static_cast<uint32_t>(b.rng());
      b.top.eval();
      offered_late += b.top.o_es_ready;
      b.step();
    }
    b.top.i_es_valid = 0;
    TB_CHECK(!early, "reseed ended before its tenth word");
    TB_CHECK(taken == 10 && offered_late == 0, "words taken in the warm-up or the fill: %d", offered_late);
    TB_CHECK(b.top.o_done, "stalled reseed did not finish");
    b.model.seed(words);
    for (int i = 0; i < rngtb::kFillCycles; ++i) b.model.fill_cycle();
    for (int i = 0; i < 500; ++i) b.draw(b.random_alloc(), tb_checks);
    check_counters(b, "stalled reseed");
  }
  TB_CHECK(assertions(b) == fired, "assertion fired around a stalled reseed");
}

// RESET IN THE WARM-UP AND THE FILL
// The CBD chunk stage holds chunks during the fill. A reset there must leave nothing that
// the next reseed writes into its buffers.
void reset_in_fill(Bench& b) {
  tb::begin_case("rng", "reset_in_fill");
  long fired = assertions(b);
  restart(b);
  for (int stop : {1, 3, 10, 17, 18, 19, 43}) {
    std::vector<uint32_t> words(10);
    for (auto& w : words) w = static_cast<uint32_t>(b.rng());
    b.command(1);
    for (uint32_t w : words) {
      b.top.i_es_valid = 1;
      b.top.i_es_data = w;
      b.step();
    }
    b.top.i_es_valid = 0;
    for (int i = 0; i < stop; ++i) b.step();
    TB_CHECK(b.top.o_busy, "reseed over before the reset at %d", stop);
    b.top.i_rst_n = 0;
    b.step();
    b.step();
    b.top.i_rst_n = 1;
    TB_CHECK(!b.top.o_busy && !b.top.o_done && !b.top.o_rng_underflow, "state after a reset at %d", stop);
    bool zero = b.top.o_res == 0 && b.top.o_rand_keyslot == 0 && b.top.o_rand_cbd == 0;
    for (uint32_t w : outputs(b)) zero = zero && w == 0;
    TB_CHECK(zero, "outputs not zero after a reset at %d", stop);
    b.model = rngtb::Model();
    b.reseed(tb_checks);
    for (int i = 0; i < 400; ++i) b.draw(b.random_alloc(), tb_checks);
    check_counters(b, "reset in the fill");
  }
  TB_CHECK(assertions(b) == fired, "assertion fired around a reset in the fill");
}

// ABORT IN A STALLED DRAW
// A job that stops on an abort holds i_abort high while the source stalls. A reseed or a
// secret draw, also one accepted under the abort, must end with its done and leave the seed
// shares zero, and the next reseed must give the stream of its own words. Ready stays up in
// the first cycle of the abort, and the word or error flag offered in it is dropped. A
// command accepted under the abort never raises ready.
bool seeds_zero(Bench& b) {
  bool zero = true;
  for (int i = 0; i < 24; ++i) zero = zero && b.top.o_seed[i] == 0 && b.top.o_seed_second[i] == 0;
  return zero;
}

void abort_in_draw(Bench& b) {
  tb::begin_case("rng", "abort_in_draw");
  long fired = assertions(b);
  restart(b);
  const int reseed = 1, secret = 2, secret_pair = 6;
  for (int op : {reseed, secret, secret_pair}) {
    for (bool under_abort : {false, true}) {
      b.top.i_abort = under_abort;
      b.command(op);
      int taken = 0;
      for (int w = 0; w < 12 && !under_abort; ++w) {
        b.top.i_es_valid = 1;
        b.top.i_es_data = static_cast<uint32_t>(b.rng()) | 1u;
        b.top.eval();
        taken += b.top.o_es_ready;
        b.step();
        if (op == reseed && taken == 5) break;
      }
      b.top.i_es_valid = 0;
      for (int i = 0; i < 50 && !under_abort; ++i) b.step();
      TB_CHECK(b.top.o_busy && !b.top.o_done, "command %d ended before the abort", op);
      TB_CHECK(under_abort || op == reseed || !seeds_zero(b), "command %d: no seed word taken before the abort",
               op);

      b.top.i_abort = 1;
      b.top.i_es_valid = 1;
      b.top.i_es_error = op == secret;
      b.top.i_es_data = static_cast<uint32_t>(b.rng());
      b.top.eval();
      TB_CHECK(b.top.o_es_ready == !under_abort, "command %d: ready %s beside the abort", op,
               under_abort ? "raised" : "fell");
      b.step();
      b.top.i_es_valid = 0;
      b.top.i_es_error = 0;
      TB_CHECK(b.top.o_done && !b.top.o_busy, "command %d did not end on the abort", op);
      TB_CHECK(!b.top.o_es_failure && !b.top.o_seed_valid, "command %d: failure or seed flag after the abort", op);
      TB_CHECK(seeds_zero(b), "command %d: seed shares left after the abort", op);
      for (int i = 0; i < 3; ++i) {
        b.step();
        TB_CHECK(!b.top.o_busy && !b.top.o_done && !b.top.o_es_ready, "command %d: activity after the abort", op);
      }
      b.top.i_abort = 0;
    }
  }

  b.reseed(tb_checks);
  for (int i = 0; i < 500; ++i) b.draw(b.random_alloc(), tb_checks);
  check_counters(b, "reseed after the aborts");
  TB_CHECK(assertions(b) == fired, "assertion fired around an abort");
}

// OUTPUTS HELD WHILE BUSY
// No consumer draws during RNG_RESEED or RNG_SECRET, so nothing a consumer reads may move
// from the command to its done.
void held_while_busy(Bench& b) {
  tb::begin_case("rng", "held_while_busy");
  long fired = assertions(b);
  restart(b);
  for (int op : {1, 2, 1}) {
    for (int i = 0; i < 100; ++i) b.draw(b.random_alloc(), tb_checks);
    Alloc last;
    last.use[0] = last.use[1] = true;
    b.draw(last, tb_checks);
    last = Alloc{};
    last.use[2] = last.use[3] = last.use[4] = true;
    last.residues = 3;
    b.draw(last, tb_checks);
    Alloc cbd;
    cbd.cbd_residues = true;
    b.draw(cbd, tb_checks);
    b.draw(Alloc{}, tb_checks);
    std::vector<uint32_t> before = outputs(b);
    int moved = 0;
    std::vector<uint32_t> words(op == 1 ? 10 : 26);
    for (auto& w : words) w = static_cast<uint32_t>(b.rng());
    b.command(op);
    size_t next = 0;
    for (int guard = 0; guard < 2000 && !b.top.o_done; ++guard) {
      bool offer = next < words.size() && b.rng() % 2 == 0;
      b.top.i_es_valid = offer;
      b.top.i_es_data = offer ? words[next] : static_cast<uint32_t>(b.rng());
      b.top.eval();
      bool take = offer && b.top.o_es_ready;
      b.step();
      next += take;
      moved += outputs(b) != before;
    }
    b.top.i_es_valid = 0;
    TB_CHECK(b.top.o_done, "command %d did not finish", op);
    TB_CHECK(moved == 0, "consumer outputs moved in %d cycles of command %d", moved, op);
    if (op == 1) {
      std::array<uint32_t, 10> seed;
      std::copy(words.begin(), words.end(), seed.begin());
      b.model.seed(seed);
      while (b.top.o_busy) b.step();
      for (int i = 0; i < rngtb::kFillCycles; ++i) b.model.fill_cycle();
    }
    b.model.res_valid = {false, false, false};
  }
  for (int i = 0; i < 200; ++i) b.draw(b.random_alloc(), tb_checks);
  TB_CHECK(assertions(b) == fired, "assertion fired around a held command");
}

// CLEAR IN A DRAW CYCLE
// A consumer that draws in the cycle of RNG_CLEAR uses its register in the next cycle. The
// draw advances the keystream and pops the buffers, so the unit must either refuse the pair
// with an assertion or load the fresh bits.
void clear_with_draw(Bench& b) {
  tb::begin_case("rng", "clear_with_draw");
  const char* names[7] = {"mkeccak", "pams", "decode", "cbd", "keyslot", "residues", "CBD residues"};
  for (int consumer = 0; consumer < 7; ++consumer) {
    restart(b);
    for (int i = 0; i < 20; ++i) b.draw(b.random_alloc(), tb_checks);
    while (b.model.cbd_tail) b.draw(Alloc{}, tb_checks);
    Alloc a;
    if (consumer < 5) a.use[consumer] = true;
    a.residues = consumer == 5 ? 3 : 0;
    a.cbd_residues = consumer == 6;
    long fired = assertions(b);
    b.top.i_alloc = a.pack();
    b.command(3);
    b.top.i_alloc = 0;
    b.model.draw(a);
    bool refused = assertions(b) != fired;
    bool fresh;
    if (consumer < 5) {
      fresh = b.reg_matches(consumer);
    } else if (consumer == 5) {
      fresh = (b.top.o_res_valid & 7) == 7;
      for (int l = 0; l < 3; ++l) fresh = fresh && ((b.top.o_res >> (12 * l)) & 0xFFF) == b.model.res[l];
    } else {
      fresh = true;
      for (int l = 0; l < rngtb::kCbdResidues; ++l) {
        fresh = fresh && Bench::field(b.top.o_res_cbd.data(), 12 * l, 12) == b.model.cbd_res[l];
      }
    }
    TB_CHECK(refused || fresh, "%s drawn in the RNG_CLEAR cycle: the consumer sees zeros and no assertion fired",
             names[consumer]);
  }
  restart(b);
}

// CBD DRAW UNDER A COMMAND
// A CBD draw takes its second set of chunks in the next cycle. When the same cycle accepts
// RNG_SECRET, that cycle is busy, so the unit must either refuse the pair or still take
// the chunks that the buffer sizing counts on.
void cbd_tail_under_command(Bench& b) {
  tb::begin_case("rng", "cbd_tail_under_command");
  restart(b);
  for (int i = 0; i < 20; ++i) b.draw(b.random_alloc(), tb_checks);
  while (b.model.cbd_tail) b.draw(Alloc{}, tb_checks);
  long fired = assertions(b);
  Alloc a;
  a.cbd_residues = true;
  std::vector<uint32_t> words(26);
  for (auto& w : words) w = static_cast<uint32_t>(b.rng());
  b.top.i_alloc = a.pack();
  b.command(2);
  b.top.i_alloc = 0;
  b.model.draw(a);
  b.feed(words, tb_checks);
  b.step();
  // The model takes the second chunks at its next cycle, from the keystream that did not
  // move during the command.
  b.draw(Alloc{}, tb_checks);
  bool refused = assertions(b) != fired;
  TB_CHECK(refused || (b.loaded() == b.model.loaded && b.generated() == b.model.generated),
           "CBD draw in the RNG_SECRET cycle: %lu bits loaded against %lu, and no assertion fired",
           b.loaded(), b.model.loaded);
  restart(b);
}

// UNDERFLOW IN THE RESEED CYCLE
// RNG_RESEED clears o_rng_underflow. The residue buffer is empty after a reset, so a
// residue draw in the cycle that accepts the reseed runs dry in that cycle.
void underflow_in_reseed_cycle(Bench& b) {
  tb::begin_case("rng", "underflow_in_reseed_cycle");
  long fired = assertions(b);
  b.reset();
  b.model = rngtb::Model();
  Alloc a;
  a.residues = 1;
  std::array<uint32_t, 10> words;
  for (auto& w : words) w = static_cast<uint32_t>(b.rng());
  b.top.i_alloc = a.pack();
  b.command(1);
  b.top.i_alloc = 0;
  b.feed(std::vector<uint32_t>(words.begin(), words.end()), tb_checks);
  TB_CHECK(!b.top.o_rng_underflow, "o_rng_underflow set at the done of RNG_RESEED");
  TB_CHECK(assertions(b) == fired, "assertion fired around the reseed");
  restart(b);
}

// SEEDED STATE
// Without a completed reseed the instances hold zero (after a reset) or the state of the
// last job, so a draw must load nothing, advance neither instance and raise o_fault once.
// Each allocation below is one cycle, followed by idle cycles in which o_fault must stay low.
void refused_draws(Bench& b, const char* where) {
  std::vector<Alloc> draws(7);
  for (int c = 0; c < 5; ++c) draws[c].use[c] = true;
  draws[5].residues = 3;
  draws[5].use[0] = true;
  draws[6].cbd_residues = true;
  draws[6].use[3] = true;
  for (size_t d = 0; d < draws.size(); ++d) {
    std::vector<uint32_t> before = outputs(b);
    uint32_t res_valid = b.top.o_res_valid;
    uint64_t loaded = b.loaded();
    uint64_t generated = b.generated();
    bool underflow = b.top.o_rng_underflow;
    b.top.i_alloc = draws[d].pack();
    b.step();
    b.top.i_alloc = 0;
    int pulses = b.top.o_fault;
    for (int i = 0; i < 4; ++i) {
      b.step();
      pulses += b.top.o_fault;
    }
    TB_CHECK(pulses == 1, "%s: draw %zu gave %d fault pulses", where, d, pulses);
    TB_CHECK(outputs(b) == before && b.top.o_res_valid == res_valid,
             "%s: draw %zu changed a consumer output", where, d);
    TB_CHECK(b.loaded() == loaded && b.generated() == generated,
             "%s: draw %zu moved the keystream (%lu loaded, %lu generated)", where, d,
             b.loaded() - loaded, b.generated() - generated);
    TB_CHECK(b.top.o_rng_underflow == underflow, "%s: draw %zu changed o_rng_underflow", where, d);
  }
}

void unseeded_after_reset(Bench& b) {
  tb::begin_case("rng", "unseeded_after_reset");
  long fired = assertions(b);
  b.reset();
  b.model = rngtb::Model();
  refused_draws(b, "after reset");
  // A reseed accepted in a cycle with a draw takes that draw from the unseeded state too
  Alloc a;
  a.use[4] = true;
  a.residues = 2;
  std::vector<uint32_t> before = outputs(b);
  std::array<uint32_t, 10> words;
  for (auto& w : words) w = static_cast<uint32_t>(b.rng());
  b.top.i_alloc = a.pack();
  b.command(1);
  b.top.i_alloc = 0;
  TB_CHECK(b.top.o_fault && outputs(b) == before, "draw beside the first reseed was not refused");
  b.feed(std::vector<uint32_t>(words.begin(), words.end()), tb_checks);
  b.model.seed(words);
  while (b.top.o_busy) b.step();
  for (int i = 0; i < rngtb::kFillCycles; ++i) b.model.fill_cycle();
  int pulses = 0;
  for (int i = 0; i < 500; ++i) {
    b.draw(b.random_alloc(), tb_checks);
    pulses += b.top.o_fault;
  }
  TB_CHECK(pulses == 0, "after reset: %d fault pulses from draws after a good reseed", pulses);
  check_counters(b, "after reset");
  TB_CHECK(assertions(b) == fired, "assertion fired around unseeded draws after reset");
}

void unseeded_after_error(Bench& b) {
  tb::begin_case("rng", "unseeded_after_error");
  long fired = assertions(b);
  for (int op : {1, 2}) {
    restart(b);
    for (int i = 0; i < 100; ++i) b.draw(b.random_alloc(), tb_checks);
    while (b.model.cbd_tail) b.draw(Alloc{}, tb_checks);
    b.draw(Alloc{}, tb_checks);
    std::vector<uint32_t> words(op == 1 ? 10 : 26, 0x3C3C3C3C);
    b.command(op);
    b.feed(words, tb_checks, 4);
    TB_CHECK(b.top.o_es_failure, "no o_es_failure after an error in command %d", op);
    b.step();
    refused_draws(b, op == 1 ? "after an error in RNG_RESEED" : "after an error in RNG_SECRET");
    b.reseed(tb_checks);
    TB_CHECK(!b.top.o_es_failure, "o_es_failure kept after the next reseed");
    int pulses = 0;
    for (int i = 0; i < 500; ++i) {
      b.draw(b.random_alloc(), tb_checks);
      pulses += b.top.o_fault;
    }
    TB_CHECK(pulses == 0, "after an error: %d fault pulses from draws after a good reseed", pulses);
  }
  TB_CHECK(assertions(b) == fired, "assertion fired around unseeded draws after an error");
}

void unseeded_after_abort(Bench& b) {
  tb::begin_case("rng", "unseeded_after_abort");
  long fired = assertions(b);
  for (int taken_words : {0, 5, 9}) {
    restart(b);
    for (int i = 0; i < 100; ++i) b.draw(b.random_alloc(), tb_checks);
    while (b.model.cbd_tail) b.draw(Alloc{}, tb_checks);
    b.draw(Alloc{}, tb_checks);
    b.command(1);
    for (int w = 0; w < taken_words; ++w) {
      b.top.i_es_valid = 1;
      b.top.i_es_data = static_cast<uint32_t>(b.rng());
      b.step();
    }
    b.top.i_es_valid = 0;
    b.top.i_abort = 1;
    b.step();
    TB_CHECK(b.top.o_done && !b.top.o_busy, "aborted reseed after %d words did not end", taken_words);
    b.step();
    refused_draws(b, "after an aborted reseed");
    b.top.i_abort = 0;
    b.reseed(tb_checks);
    int pulses = 0;
    for (int i = 0; i < 500; ++i) {
      b.draw(b.random_alloc(), tb_checks);
      pulses += b.top.o_fault;
    }
    TB_CHECK(pulses == 0, "after an abort: %d fault pulses from draws after a good reseed", pulses);
  }
  TB_CHECK(assertions(b) == fired, "assertion fired around unseeded draws after an abort");
}

// RNG_CLEAR ends the seeded state as well, since no program draws between its closing clear
// and the reseed of the next job
void unseeded_after_clear(Bench& b) {
  tb::begin_case("rng", "unseeded_after_clear");
  long fired = assertions(b);
  restart(b);
  for (int i = 0; i < 100; ++i) b.draw(b.random_alloc(), tb_checks);
  while (b.model.cbd_tail) b.draw(Alloc{}, tb_checks);
  b.draw(Alloc{}, tb_checks);
  b.command(3);
  TB_CHECK(!b.top.o_fault, "RNG_CLEAR raised o_fault");
  b.step();
  refused_draws(b, "after RNG_CLEAR");
  TB_CHECK(assertions(b) == fired, "assertion fired around unseeded draws after a clear");
  restart(b);
}

// COMMAND SLIP
// A command that meets a busy unit is dropped with one o_fault pulse. The command under way
// must finish as if the second one had not come.
int fault_pulses(Bench& b, int cycles) {
  int pulses = 0;
  for (int i = 0; i < cycles; ++i) {
    b.step();
    pulses += b.top.o_fault;
  }
  return pulses;
}

void command_slip(Bench& b) {
  tb::begin_case("rng", "command_slip");
  long fired = assertions(b);
  restart(b);
  for (int i = 0; i < 100; ++i) b.draw(b.random_alloc(), tb_checks);
  while (b.model.cbd_tail) b.draw(Alloc{}, tb_checks);
  b.draw(Alloc{}, tb_checks);

  // RNG_SECRET and RNG_RESEED in the words, the warm-up and the fill of a reseed
  for (int at : {3, 10, 11, 30}) {
    std::array<uint32_t, 10> words;
    for (auto& w : words) w = static_cast<uint32_t>(b.rng());
    b.command(1);
    int pulses = 0;
    size_t next = 0;
    for (int cycle = 0; cycle < 200 && !b.top.o_done; ++cycle) {
      bool slip = cycle == at;
      b.top.i_cmd_valid = slip;
      b.top.i_cmd = (at % 2) ? 1 : 2 | 4;
      b.top.i_es_valid = !slip && next < words.size();
      b.top.i_es_data = next < words.size() ? words[next] : 0;
      b.top.eval();
      TB_CHECK(!slip || b.top.o_busy, "slip at %d found the unit idle", at);
      bool take = b.top.i_es_valid && b.top.o_es_ready;
      b.step();
      next += take;
      pulses += b.top.o_fault;
    }
    b.top.i_cmd_valid = 0;
    b.top.i_es_valid = 0;
    pulses += fault_pulses(b, 3);
    TB_CHECK(pulses == 1, "slip at cycle %d of a reseed: %d fault pulses", at, pulses);
    TB_CHECK(!b.top.o_busy && next == 10 && !b.top.o_seed_valid && seeds_zero(b),
             "slip at cycle %d changed the reseed", at);
    b.model.seed(words);
    for (int i = 0; i < rngtb::kFillCycles; ++i) b.model.fill_cycle();
    for (int i = 0; i < 300; ++i) b.draw(b.random_alloc(), tb_checks);
    check_counters(b, "slip in a reseed");
  }

  // RNG_RESEED and RNG_SECRET in the words of a secret draw
  for (int at : {0, 8, 25}) {
    std::vector<uint32_t> words(26);
    for (auto& w : words) w = static_cast<uint32_t>(b.rng());
    b.command(2);
    int pulses = 0;
    size_t next = 0;
    for (int cycle = 0; cycle < 200 && !b.top.o_done; ++cycle) {
      bool slip = static_cast<int>(next) == at && b.top.i_cmd_valid == 0 && pulses == 0;
      b.top.i_cmd_valid = slip;
      b.top.i_cmd = (at % 2) ? 2 : 1;
      b.top.i_es_valid = next < words.size();
      b.top.i_es_data = next < words.size() ? words[next] : 0;
      b.top.eval();
      bool take = b.top.i_es_valid && b.top.o_es_ready;
      b.step();
      next += take;
      pulses += b.top.o_fault;
    }
    b.top.i_cmd_valid = 0;
    b.top.i_es_valid = 0;
    TB_CHECK(b.top.o_seed_valid, "secret draw with a slip at word %d gave no seed", at);
    for (int s = 0; s < 3; ++s) {
      for (int w = 0; w < 8; ++w) {
        TB_CHECK(b.top.o_seed[8 * s + w] == words[9 * s + w], "slip at word %d: seed share %d word %d",
                 at, s, w);
      }
    }
    pulses += fault_pulses(b, 3);
    TB_CHECK(pulses == 1, "slip at word %d of a secret draw: %d fault pulses", at, pulses);
    for (int i = 0; i < 300; ++i) b.draw(b.random_alloc(), tb_checks);
    check_counters(b, "slip in a secret draw");
  }

  // A draw while a reseed runs is refused with the unseeded state
  {
    std::vector<uint32_t> before = outputs(b);
    uint64_t loaded = b.loaded();
    b.command(1);
    Alloc a;
    a.use[1] = true;
    a.residues = 1;
    b.top.i_alloc = a.pack();
    b.step();
    b.top.i_alloc = 0;
    int pulses = b.top.o_fault + fault_pulses(b, 3);
    TB_CHECK(pulses == 1, "draw in a reseed: %d fault pulses", pulses);
    TB_CHECK(outputs(b) == before && b.loaded() == loaded, "draw in a reseed loaded a register");
    b.command(3);
    b.step();
  }
  TB_CHECK(assertions(b) == fired, "assertion fired around a command slip");
}

// CLEAR WHILE BUSY
// RNG_CLEAR ends a reseed in its words, its warm-up or its fill and a secret draw, with the
// unit idle in the next cycle, no fault, zero seeds and no further word taken. A reseed
// after it gives the model's stream.
void clear_while_busy(Bench& b) {
  tb::begin_case("rng", "clear_while_busy");
  long fired = assertions(b);
  restart(b);
  for (int trial = 0; trial < 6; ++trial) {
    for (int i = 0; i < 100; ++i) b.draw(b.random_alloc(), tb_checks);
    while (b.model.cbd_tail) b.draw(Alloc{}, tb_checks);
    b.draw(Alloc{}, tb_checks);
    int op = trial < 4 ? 1 : 2;
    int at = std::array<int, 6>{4, 10, 12, 40, 5, 27}[trial];  // cycles after the command
    b.command(op | (trial == 5 ? 4 : 0));
    for (int cycle = 0; cycle < at; ++cycle) {
      b.top.i_es_valid = 1;
      b.top.i_es_data = static_cast<uint32_t>(b.rng()) | 1u;
      b.step();
    }
    TB_CHECK(b.top.o_busy, "trial %d: command ended before the clear", trial);
    b.top.i_cmd_valid = 1;
    b.top.i_cmd = 3;
    b.step();
    b.top.i_cmd_valid = 0;
    TB_CHECK(!b.top.o_busy && b.top.o_done && !b.top.o_fault, "trial %d: clear did not end the command",
             trial);
    TB_CHECK(seeds_zero(b) && !b.top.o_seed_valid && b.top.o_rand_keyslot == 0 && b.top.o_res == 0,
             "trial %d: clear left seeds or registers set", trial);
    int ready = 0;
    for (int i = 0; i < 60; ++i) {
      b.top.eval();
      ready += b.top.o_es_ready;
      b.step();
      TB_CHECK(!b.top.o_busy && !b.top.o_fault, "trial %d: activity after the clear", trial);
    }
    b.top.i_es_valid = 0;
    TB_CHECK(ready == 0, "trial %d: %d words offered after the clear", trial, ready);
    refused_draws(b, "after a clear while busy");
    // The model has no partial fill, so its counters restart from the unit's
    b.model.loaded = b.loaded();
    b.model.generated = b.generated();
    for (auto& reg : b.model.reg) std::fill(reg.begin(), reg.end(), 0);
    b.model.res = {};
    b.model.cbd_res = {};
    b.reseed(tb_checks);
    for (int i = 0; i < 300; ++i) b.draw(b.random_alloc(), tb_checks);
    check_counters(b, "clear while busy");
  }
  TB_CHECK(assertions(b) == fired, "assertion fired around a clear while busy");
}
}  // namespace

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
    restart(b);
  }

  // DIRECTED CASES
  // Each case starts from a reset and a reseed. An RTL assertion counts against the case
  // unless the case names it as an allowed outcome.
  b.context.errorLimit(1 << 30);
  tb::plan_cases("rng", {"flag_table", "reseed_with_draw", "reseed_stall", "reset_in_fill",
                         "held_while_busy", "clear_with_draw", "cbd_tail_under_command",
                         "underflow_in_reseed_cycle", "abort_in_draw", "unseeded_after_reset",
                         "unseeded_after_error", "unseeded_after_abort", "unseeded_after_clear",
                         "command_slip", "clear_while_busy"});
  flag_table(b);
  reseed_with_draw(b);
  reseed_stall(b);
  reset_in_fill(b);
  held_while_busy(b);
  clear_with_draw(b);
  cbd_tail_under_command(b);
  underflow_in_reseed_cycle(b);
  abort_in_draw(b);
  unseeded_after_reset(b);
  unseeded_after_error(b);
  unseeded_after_abort(b);
  unseeded_after_clear(b);
  command_slip(b);
  clear_while_busy(b);

  b.top.final();
  return tb::finish("rng", tb_checks);
}
