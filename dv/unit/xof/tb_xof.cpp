#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdlib>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <vector>

#include "Vdhk_xof.h"
#include "Vdhk_xof___024root.h"
#include "dhk_model.h"
#include "tb_check.h"
#include "tb_seed.h"
#include "verilated.h"

// The XOF_LIMIT build marks the candidate register forceable (dv/unit/xof_limit/limit.vlt).
// The bench forces high bits of each candidate lane to one, which lowers the acceptance
// rate so that short polynomials happen at a useful rate.
#ifdef XOF_LIMIT_BUILD
constexpr bool LIMIT_BUILD = true;
#else
constexpr bool LIMIT_BUILD = false;
#endif

namespace {

constexpr int N = 256;
constexpr int LANES = 4;  // candidates a cycle, lane c takes every fourth candidate
using Force = std::array<uint16_t, LANES>;  // bits forced to one in each lane
constexpr long SAMPLE_LATENCY = 262;
constexpr long FIRST_COEF = 3;  // cycles from a draining command to coefficient 0
constexpr int BLOCK_PERIOD_MIN = 24;

enum Op { XOF_RHO = 1, XOF_SAMPLE = 2, XOF_DRAIN = 3, XOF_HASH = 4, XOF_CLEAR = 5 };

struct Command {
  int op = 0;
  int pset = 0;
  int row = 0;
  int column = 0;
  int buffer = 0;
  bool drain = false;

  uint32_t pack() const {
    return (uint32_t(op) << 8) | (uint32_t(pset) << 6) | (uint32_t(row) << 4) |
           (uint32_t(column) << 2) | (uint32_t(buffer) << 1) | uint32_t(drain);
  }
};

uint64_t lane_of(const dhk::Bytes& bytes, size_t lane) {
  uint64_t v = 0;
  for (int b = 0; b < 8; ++b) v |= uint64_t(bytes[lane * 8 + b]) << (8 * b);
  return v;
}

// Rejection sampling of SHAKE128(rho || j || i) over five blocks, written here so that the
// forced candidates of the XOF_LIMIT build can be checked. Returns the accepted count, and
// found counts every candidate below q.
int parse_candidates(const uint8_t rho[32], int j, int i, const Force& force, std::vector<uint16_t>& out,
                     int* found = nullptr) {
  dhk::Bytes seed(rho, rho + 32);
  seed.push_back(uint8_t(j));
  seed.push_back(uint8_t(i));
  dhk::Bytes stream = dhk::shake128(seed, 168 * 5);
  out.clear();
  size_t index = 0;
  if (found) *found = 0;
  for (size_t pos = 0; pos + 3 <= stream.size(); pos += 3) {
    uint16_t pair[2] = {uint16_t(stream[pos] | ((stream[pos + 1] & 0x0f) << 8)),
                        uint16_t((stream[pos + 1] >> 4) | (stream[pos + 2] << 4))};
    for (uint16_t d : pair) {
      d |= force[index++ % LANES];
      if (d < dhk::Q && found) ++*found;
      if (d < dhk::Q && out.size() < size_t(N)) out.push_back(d);
    }
  }
  return int(out.size());
}

// Forces the chosen bits of cand_r to one, or releases it with all masks zero.
void force_candidates(Vdhk_xof* top, const Force& force) {
#ifdef XOF_LIMIT_BUILD
  uint64_t bits = 0;
  for (int c = 0; c < LANES; ++c) bits |= uint64_t(force[c]) << (12 * c);
  top->rootp->dhk_xof__DOT__cand_r__VforceEn = bits;
  top->rootp->dhk_xof__DOT__cand_r__VforceVal = bits;
#else
  (void)top;
  (void)force;
#endif
}

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed) : top_(new Vdhk_xof{context}), rng_(seed) {}
  ~Bench() {
    top_->final();
    delete top_;
  }

  long tb_checks = 0;
  long cycle = 0;
  long faults = 0;  // cycles with o_fault high
  std::vector<std::pair<long, uint16_t>> coefs;  // cycle and value of every streamed coefficient

  uint64_t rand64() { return rng_(); }
  Vdhk_xof* top() { return top_; }

  // Without idle_after, the next command goes in the first cycle after reset.
  void reset(bool idle_after = true) {
    top_->i_rst_n = 0;
    top_->i_cmd_valid = 0;
    top_->i_word_valid = 0;
    for (int i = 0; i < 4; ++i) tick();
    top_->i_rst_n = 1;
    if (idle_after) tick();
  }

  // First half of a cycle: inputs are those set by the caller, outputs are sampled.
  // A cycle left open by a chained command is evaluated again with the new inputs.
  void low() {
    top_->i_clk = 0;
    top_->eval();
    if (!open_ && top_->i_rst_n && top_->o_coef_valid) {
      coefs.emplace_back(cycle, uint16_t(top_->o_coef));
    }
    if (!open_ && top_->i_rst_n && top_->o_fault) ++faults;
    done_ = top_->o_done;
    hash_valid_ = top_->o_hash_valid;
    open_ = true;
  }

  void edge() {
    top_->i_clk = 1;
    top_->eval();
    top_->i_cmd_valid = 0;
    top_->i_word_valid = 0;
    ++cycle;
    open_ = false;
  }

  void tick() {
    low();
    edge();
  }

  // Issues a command and optional words at given offsets, then clocks until o_done.
  // Returns the latency from the command cycle to the done cycle. With chain set, the
  // o_done cycle is left open so that the next command is issued in it.
  // A second command at second_at drives the port while the first one runs.
  long run(const Command& cmd, const std::vector<std::pair<long, uint64_t>>& words = {},
           bool chain = false, long stop_at = -1, const Command* second = nullptr,
           long second_at = -1) {
    long start = cycle;
    size_t next = 0;
    top_->i_cmd = cmd.pack();
    top_->i_cmd_valid = 1;
    for (long offset = 0; offset < 20000; ++offset) {
      if (second && offset == second_at) {
        top_->i_cmd = second->pack();
        top_->i_cmd_valid = 1;
        slip_busy = top_->o_busy;
      }
      if (next < words.size() && words[next].first == offset) {
        top_->i_word_valid = 1;
        top_->i_word = words[next].second;
        ++next;
      }
      low();
      if (offset == stop_at) {
        edge();
        return -1;
      }
      bool done = done_ && offset > 0;
      if (done && chain) return cycle - start;
      edge();
      if (done) return cycle - 1 - start;
    }
    TB_CHECK(false, "command %d never finished", cmd.op);
    return -1;
  }

  bool hash_valid() const { return hash_valid_; }
  bool slip_busy = false;  // o_busy in the cycle of the second command

  dhk::Bytes hash() {
    dhk::Bytes out(32);
    for (int i = 0; i < 32; ++i) out[i] = uint8_t(top_->o_hash[i / 4] >> (8 * (i % 4)));
    return out;
  }

  void idle(int cycles) {
    for (int i = 0; i < cycles; ++i) tick();
  }

 private:
  Vdhk_xof* top_;
  std::mt19937_64 rng_;
  bool done_ = false;
  bool hash_valid_ = false;
  bool open_ = false;
};

// Loads rho through four words with random gaps.
void load_rho(Bench& bench, const uint8_t rho[32]) {
  long& tb_checks = bench.tb_checks;
  std::vector<std::pair<long, uint64_t>> words;
  long at = 1;
  for (int w = 0; w < 4; ++w) {
    at += long(bench.rand64() % 3);
    words.emplace_back(at, lane_of(dhk::Bytes(rho, rho + 32), w));
    ++at;
  }
  Command cmd;
  cmd.op = XOF_RHO;
  long latency = bench.run(cmd, words);
  TB_CHECK(latency == words.back().first + 1, "RHO: done %ld after the command", latency);
  TB_CHECK(!bench.top()->o_limit, "RHO: limit not cleared");
}

struct Poly {
  int row;
  int column;
  int buffer;
  long stream_start;  // cycle of the command that drains it
  int accepted;
  std::vector<uint16_t> expected;
};

// Samples every (i, j) up to k = 4 in row order with the drain of each polynomial overlapped
// with the sampling of the next, and checks each stream against the expected values.
void sample_matrix(Bench& bench, const uint8_t rho[32], int k) {
  long& tb_checks = bench.tb_checks;
  std::vector<Poly> polys;
  for (int i = 0; i < k; ++i) {
    for (int j = 0; j < k; ++j) {
      Poly p;
      p.row = i;
      p.column = j;
      p.buffer = int(polys.size() % 2);
      p.accepted = parse_candidates(rho, j, i, Force{}, p.expected);
      if (!LIMIT_BUILD) {
        dhk::Poly model{};
        bool ok = dhk::sample_ntt(rho, uint8_t(j), uint8_t(i), model, 5);
        TB_CHECK(ok && p.accepted == N, "model and bench disagree on the acceptance count");
        TB_CHECK(std::equal(p.expected.begin(), p.expected.end(), model.begin()),
                 "model and bench disagree on A-hat[%d][%d]", i, j);
      }
      polys.push_back(p);
    }
  }

  bench.coefs.clear();
  for (size_t n = 0; n <= polys.size(); ++n) {
    Command cmd;
    if (n < polys.size()) {
      cmd.op = XOF_SAMPLE;
      cmd.row = polys[n].row;
      cmd.column = polys[n].column;
      cmd.buffer = polys[n].buffer;
      cmd.drain = n > 0;
    } else {
      cmd.op = XOF_DRAIN;
      cmd.buffer = polys[n - 1].buffer;
    }
    if (n > 0) polys[n - 1].stream_start = bench.cycle;
    bool chain = (n < polys.size()) && (bench.rand64() % 2);
    long latency = bench.run(cmd, {}, chain);
    if (cmd.op == XOF_SAMPLE) {
      TB_CHECK(latency == SAMPLE_LATENCY, "SAMPLE: latency %ld", latency);
      bool short_poly = polys[n].accepted < N;
      TB_CHECK(bool(bench.top()->o_limit) == short_poly, "SAMPLE: limit %d with %d accepted",
               bench.top()->o_limit, polys[n].accepted);
    } else {
      TB_CHECK(latency == FIRST_COEF + N - 1, "DRAIN: latency %ld", latency);
    }
    if (!chain) bench.idle(int(bench.rand64() % 3));
  }

  // Every coefficient comes at its fixed cycle, one a cycle.
  TB_CHECK(bench.coefs.size() == polys.size() * N, "%zu coefficients streamed",
           bench.coefs.size());
  for (size_t n = 0; n < polys.size() && (n + 1) * N <= bench.coefs.size(); ++n) {
    const Poly& p = polys[n];
    bool timing = true;
    bool values = true;
    for (int c = 0; c < N; ++c) {
      const auto& got = bench.coefs[n * N + c];
      if (got.first != p.stream_start + FIRST_COEF + c) timing = false;
      // A short polynomial is checked on its written words only.
      int checked = p.accepted >= N ? N : (p.accepted / 4) * 4;
      if (c < checked && got.second != p.expected[c]) values = false;
    }
    TB_CHECK(timing, "A-hat[%d][%d]: stream timing off", p.row, p.column);
    TB_CHECK(values, "A-hat[%d][%d]: coefficients differ", p.row, p.column);
  }
}

// SHA3-256 of ek over a word stream. A block may start no sooner than 24 cycles after the
// previous one; within a block the words come with random gaps, or back to back.
void hash_ek(Bench& bench, int pset, bool full_rate, const Command* second = nullptr,
             long second_at = -1) {
  long& tb_checks = bench.tb_checks;
  dhk::Params p = dhk::params(pset);
  dhk::Bytes ek(p.ek_bytes);
  for (auto& b : ek) b = uint8_t(bench.rand64());

  std::vector<std::pair<long, uint64_t>> words;
  size_t count = ek.size() / 8;
  long at = 1;
  long block_start = 1;
  long absorb = -1000;
  for (size_t w = 0; w < count; ++w) {
    if (w % 17 == 0) {
      at = std::max(at, block_start + (w ? BLOCK_PERIOD_MIN : 0));
      if (!full_rate) at += long(bench.rand64() % 4);
      block_start = at;
    } else if (!full_rate) {
      at += long(bench.rand64() % 3);
    }
    words.emplace_back(at, lane_of(ek, w));
    bool block_end = (w % 17 == 16) || (w == count - 1);
    if (block_end) absorb = std::max(at + 1, absorb + BLOCK_PERIOD_MIN);
    ++at;
  }

  Command cmd;
  cmd.op = XOF_HASH;
  cmd.pset = pset;
  long latency = bench.run(cmd, words, false, -1, second, second_at);
  TB_CHECK(bench.hash_valid(), "HASH: o_hash_valid missing at o_done");
  TB_CHECK(bench.hash() == dhk::sha3_256(ek), "HASH: H(ek) differs, set %d", pset);
  TB_CHECK(latency == absorb + BLOCK_PERIOD_MIN, "HASH: latency %ld, expected %ld", latency,
           absorb + BLOCK_PERIOD_MIN);

  // The last 32 bytes of ek are rho, and the unit keeps them for SampleNTT.
  const uint8_t* rho = ek.data() + ek.size() - 32;
  Poly poly;
  poly.accepted = parse_candidates(rho, 1, 0, Force{}, poly.expected);
  Command sample;
  sample.op = XOF_SAMPLE;
  sample.column = 1;
  sample.buffer = 1;
  bench.run(sample);
  bench.coefs.clear();
  Command drain;
  drain.op = XOF_DRAIN;
  drain.buffer = 1;
  bench.run(drain);
  bool equal = bench.coefs.size() == size_t(N);
  int checked = poly.accepted >= N ? N : (poly.accepted / 4) * 4;
  for (int c = 0; c < checked && equal; ++c) equal = bench.coefs[c].second == poly.expected[c];
  TB_CHECK(equal, "HASH: rho taken from ek gives a different A-hat[0][1]");
}


// Streams one buffer and compares it with the values of A-hat[i][j] for rho.
bool drained_equals(Bench& bench, int buffer, const uint8_t rho[32], int i, int j) {
  std::vector<uint16_t> expected;
  int accepted = parse_candidates(rho, j, i, Force{}, expected);
  bench.coefs.clear();
  Command drain;
  drain.op = XOF_DRAIN;
  drain.buffer = buffer;
  bench.run(drain);
  bool equal = bench.coefs.size() == size_t(N) && accepted == N;
  for (int c = 0; c < N && equal; ++c) equal = bench.coefs[c].second == expected[c];
  return equal;
}

// COMMAND SLIP
// A command issued while the unit is busy is dropped with one o_fault pulse, and the command
// under way ends at its usual cycle with the model's values. A dropped RHO or HASH is
// followed by its words, as the stream from dhk_dma would be. Afterwards the dropped command
// has left no trace: rho, both buffers and the sponge are those of the command that ran.
void command_slip(Bench& bench) {
  long& tb_checks = bench.tb_checks;
  tb::begin_case("xof", "command_slip");
  uint8_t rho[32];
  for (auto& b : rho) b = uint8_t(bench.rand64());
  load_rho(bench, rho);
  Command fill;
  fill.op = XOF_SAMPLE;
  fill.row = 1;
  fill.column = 2;
  fill.buffer = 1;
  bench.run(fill);

  std::vector<Command> slips(4);
  slips[0].op = XOF_RHO;
  slips[1].op = XOF_SAMPLE;
  slips[1].row = 3;
  slips[1].column = 3;
  slips[1].buffer = 0;
  slips[2].op = XOF_DRAIN;
  slips[2].buffer = 1;
  slips[3].op = XOF_HASH;
  for (size_t n = 0; n < slips.size(); ++n) {
    for (long at : {1L, 100L, 261L}) {
      // SAMPLE of A-hat[0][1] into buffer 0 while buffer 1 streams, with the slip at offset at
      long before = bench.faults;
      Command sample;
      sample.op = XOF_SAMPLE;
      sample.column = 1;
      sample.buffer = 0;
      sample.drain = true;
      // The dropped RHO or HASH still gets its words, which must go nowhere
      std::vector<std::pair<long, uint64_t>> stray;
      int stray_words = slips[n].op == XOF_RHO ? 4 : slips[n].op == XOF_HASH ? 100 : 0;
      for (int w = 0; w < stray_words; ++w) {
        long offset = at + 1 + w + 7 * (w / 17);
        if (offset < SAMPLE_LATENCY) stray.emplace_back(offset, bench.rand64());
      }
      bench.coefs.clear();
      long latency = bench.run(sample, stray, false, -1, &slips[n], at);
      bench.idle(2);
      TB_CHECK(bench.slip_busy, "slip %zu at %ld found the unit idle", n, at);
      TB_CHECK(latency == SAMPLE_LATENCY, "SAMPLE with slip %zu at %ld: latency %ld", n, at, latency);
      TB_CHECK(bench.faults - before == 1, "slip %zu at %ld: %ld fault pulses", n, at, bench.faults - before);
      std::vector<uint16_t> streamed;
      parse_candidates(rho, 2, 1, Force{}, streamed);
      bool equal = bench.coefs.size() == size_t(N);
      for (int c = 0; c < N && equal; ++c) equal = bench.coefs[c].second == streamed[c];
      TB_CHECK(equal, "slip %zu at %ld: stream of the other buffer differs", n, at);
      TB_CHECK(drained_equals(bench, 0, rho, 0, 1), "slip %zu at %ld: A-hat[0][1] differs", n, at);
      TB_CHECK(drained_equals(bench, 1, rho, 1, 2), "slip %zu at %ld: buffer 1 changed", n, at);
      TB_CHECK(bench.faults - before == 1, "slip %zu at %ld: fault after the slip", n, at);
    }
  }

  // A slip into a DRAIN and a HASH
  {
    long before = bench.faults;
    Command drain;
    drain.op = XOF_DRAIN;
    drain.buffer = 1;
    bench.coefs.clear();
    bench.run(drain, {}, false, -1, &slips[1], 50);
    TB_CHECK(bench.faults - before == 1, "slip into DRAIN: %ld fault pulses", bench.faults - before);
    std::vector<uint16_t> streamed;
    parse_candidates(rho, 2, 1, Force{}, streamed);
    bool equal = bench.coefs.size() == size_t(N);
    for (int c = 0; c < N && equal; ++c) equal = bench.coefs[c].second == streamed[c];
    TB_CHECK(equal, "slip into DRAIN: stream differs");
    TB_CHECK(drained_equals(bench, 0, rho, 0, 1), "slip into DRAIN: buffer 0 changed");

    for (int pset = 0; pset < 3; ++pset) {
      before = bench.faults;
      Command sample;
      sample.op = XOF_SAMPLE;
      sample.row = 2;
      hash_ek(bench, pset, pset == 2, &sample, 5 + 40 * pset);
      TB_CHECK(bench.faults - before == 1, "slip into HASH %d: %ld fault pulses", pset,
               bench.faults - before);
    }
  }
}

// CLEAR
// XOF_CLEAR stops RHO, SAMPLE, DRAIN and HASH at any cycle. The unit is idle one cycle
// later with no done, no fault and no further coefficient, and the next commands give the
// model's values.
void clear_while_busy(Bench& bench) {
  long& tb_checks = bench.tb_checks;
  tb::begin_case("xof", "clear_while_busy");
  Command clear;
  clear.op = XOF_CLEAR;
  for (int op : {XOF_RHO, XOF_SAMPLE, XOF_DRAIN, XOF_HASH}) {
    for (long at : {1L, 2L, 30L, 200L}) {
      if (op == XOF_RHO && at > 2) continue;
      Command cmd;
      cmd.op = op;
      cmd.drain = op == XOF_SAMPLE;
      cmd.pset = 1;
      std::vector<std::pair<long, uint64_t>> words;
      if (op == XOF_RHO) words.emplace_back(1, bench.rand64());
      if (op == XOF_HASH) {
        for (long w = 0; w < 17 + 17 * (at > 2); ++w) words.emplace_back(1 + w + 7 * (w / 17), bench.rand64());
      }
      long before = bench.faults;
      bench.run(cmd, words, false, at - 1);
      TB_CHECK(bench.top()->o_busy, "op %d ended before the clear at %ld", op, at);
      bench.top()->i_cmd = clear.pack();
      bench.top()->i_cmd_valid = 1;
      bench.tick();
      bench.top()->eval();
      TB_CHECK(!bench.top()->o_busy && !bench.top()->o_done, "op %d: busy or done after the clear at %ld", op, at);
      bench.coefs.clear();
      bool quiet = true;
      for (int i = 0; i < 300; ++i) {
        bench.tick();
        quiet = quiet && !bench.top()->o_busy && !bench.top()->o_done && !bench.top()->o_hash_valid;
      }
      TB_CHECK(quiet && bench.coefs.empty(), "op %d: activity after the clear at %ld (%zu coefficients)", op, at,
               bench.coefs.size());
      TB_CHECK(bench.faults == before, "op %d: fault pulse around the clear at %ld", op, at);

      uint8_t rho[32];
      for (auto& b : rho) b = uint8_t(bench.rand64());
      load_rho(bench, rho);
      Command sample;
      sample.op = XOF_SAMPLE;
      sample.row = 3;
      sample.column = 2;
      long latency = bench.run(sample);
      TB_CHECK(latency == SAMPLE_LATENCY, "SAMPLE after a clear: latency %ld", latency);
      TB_CHECK(drained_equals(bench, 0, rho, 3, 2), "op %d: A-hat[3][2] after the clear at %ld differs", op, at);
    }
  }
  hash_ek(bench, 0, false);
  // A clear from idle is also silent
  long before = bench.faults;
  bench.top()->i_cmd = clear.pack();
  bench.top()->i_cmd_valid = 1;
  bench.tick();
  bench.idle(3);
  TB_CHECK(bench.faults == before && !bench.top()->o_busy, "clear from idle raised o_fault or o_busy");
}
}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  Bench bench(context.get(), tb::seed_from_args(argc, argv));
  long& tb_checks = bench.tb_checks;
  bench.reset();
  TB_CHECK(!bench.top()->o_limit, "limit set after reset");

  long shorts = 0;
  long near = 0;  // forced polynomials within eight values of N
  long polys = 0;
  int rounds = LIMIT_BUILD ? 4 : 6;
  for (int round = 0; round < rounds; ++round) {
    uint8_t rho[32];
    for (auto& b : rho) b = uint8_t(bench.rand64());
    int k = (round % 2) ? 3 : 4;
    if (LIMIT_BUILD) {
      // One polynomial per rho, because the limit flag holds until the next RHO or HASH command.
      for (int n = 0; n < 8; ++n) {
        for (auto& b : rho) b = uint8_t(bench.rand64());
        load_rho(bench, rho);
        std::vector<uint16_t> expected;
        int i = int(bench.rand64() % 4);
        int j = int(bench.rand64() % 4);
        // 0x800, 0x900 and 0xC00 accept 62.5, 50.1 and 25.1 percent of candidates
        static const uint16_t kMasks[3] = {0x800, 0x900, 0xC00};
        Force force;
        for (auto& m : force) m = kMasks[bench.rand64() % 3];
        force_candidates(bench.top(), force);
        int found = 0;
        int accepted = parse_candidates(rho, j, i, force, expected, &found);
        near += std::abs(found - N) <= 8;
        shorts += accepted < N;
        ++polys;
        Command sample;
        sample.op = XOF_SAMPLE;
        sample.row = i;
        sample.column = j;
        long latency = bench.run(sample);
        TB_CHECK(latency == SAMPLE_LATENCY, "SAMPLE: latency %ld", latency);
        TB_CHECK(bool(bench.top()->o_limit) == (accepted < N), "limit %d with %d accepted",
                 bench.top()->o_limit, accepted);
        bench.coefs.clear();
        Command drain;
        drain.op = XOF_DRAIN;
        bench.run(drain);
        int checked = accepted >= N ? N : (accepted / 4) * 4;
        bool equal = bench.coefs.size() == size_t(N);
        for (int c = 0; c < checked && equal; ++c) equal = bench.coefs[c].second == expected[c];
        TB_CHECK(equal, "A-hat[%d][%d] differs with %d accepted", i, j, accepted);
        force_candidates(bench.top(), Force{});

        // HASH loads rho from ek, so it must clear the flag as RHO does
        if (accepted < N) {
          hash_ek(bench, n % 3, false);
          TB_CHECK(!bench.top()->o_limit, "limit still set after HASH and a full SAMPLE");
        }
      }
    } else {
      load_rho(bench, rho);
      sample_matrix(bench, rho, k);
      polys += k * k;
    }
    if (!LIMIT_BUILD) {
      hash_ek(bench, round % 3, round >= 3);
    }
  }

  // Reset in the middle of SAMPLE and of HASH, then a command in the first cycle after it.
  if (!LIMIT_BUILD) {
    for (int n = 0; n < 2; ++n) {
      Command sample;
      sample.op = XOF_SAMPLE;
      sample.drain = true;
      bench.run(sample, {}, false, 1 + long(bench.rand64() % 260));
      bench.reset(false);
      uint8_t rho[32];
      for (auto& b : rho) b = uint8_t(bench.rand64());
      load_rho(bench, rho);
      sample_matrix(bench, rho, 2);
      polys += 4;

      Command hash;
      hash.op = XOF_HASH;
      hash.pset = n;
      std::vector<std::pair<long, uint64_t>> words;
      for (long w = 0; w < 40; ++w) words.emplace_back(1 + w + 7 * (w / 17), bench.rand64());
      bench.run(hash, words, false, 1 + long(bench.rand64() % 60));
      bench.reset(false);
      hash_ek(bench, 2 - n, n == 1);
    }
  }

  if (!LIMIT_BUILD) {
    tb::plan_cases("xof", {"command_slip", "clear_while_busy"});
    command_slip(bench);
    clear_while_busy(bench);
  }

  if (LIMIT_BUILD) {
    std::printf("forced candidates: %ld of %ld polynomials short, %ld within 8 of %d\n", shorts, polys,
                near, N);
    TB_CHECK(shorts > 0 && shorts < polys, "the bound gave no mix of short and full polynomials");
  } else {
    std::printf("polynomials sampled %ld, SAMPLE latency %ld cycles\n", polys, SAMPLE_LATENCY);
  }
  return tb::finish(LIMIT_BUILD ? "xof_limit" : "xof", tb_checks);
}
