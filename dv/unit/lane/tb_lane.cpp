#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <vector>

#include "Vdhk_lane_check.h"
#include "dhk_model.h"
#include "tb_check.h"
#include "tb_seed.h"
#include "verilated.h"

namespace {

constexpr int Q = dhk::Q;
constexpr long LANE_LATENCY = 34;
constexpr int RAND_WORDS = 4;  // 114 bits
constexpr int DRAW_FIRST = 5;  // LANE_DRAW_FIRST and LANE_DRAW_LAST of dhk_lane_pkg
constexpr int DRAW_LAST = 31;
constexpr int WIDTHS[] = {1, 4, 5, 10, 11};
constexpr uint32_t SWITCH_INVERSE = 676;  // inverse of 2^14 mod q

struct Coef {
  std::array<uint16_t, 3> share;
  uint16_t c;
  int d;
  bool expect;
};

uint16_t recombine(const std::array<uint16_t, 3>& share) {
  return uint16_t((uint32_t(share[0]) + share[1] + share[2]) % Q);
}

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed) : top_(new Vdhk_lane_check{context}), rng_(seed) {}

  long tb_checks = 0;

  void reset() {
    top_->i_rst_n = 0;
    top_->i_clear = 0;
    top_->i_valid = 0;
    for (int i = 0; i < 4; ++i) step();
    top_->i_rst_n = 1;
  }

  // A random split of x into three residues.
  std::array<uint16_t, 3> split(uint16_t x) {
    std::array<uint16_t, 3> share;
    share[1] = uint16_t(rng_() % Q);
    share[2] = uint16_t(rng_() % Q);
    share[0] = uint16_t((uint32_t(x) + 2 * Q - share[1] - share[2]) % Q);
    return share;
  }

  // A split whose switched shares fall short of x * 2^14 / q by exactly 'error'. The residues
  // r_i = x_i * 2^14 mod q must sum to r + error * q, where r belongs to x itself.
  bool split_with_error(uint16_t x, int error, std::array<uint16_t, 3>& share) {
    const uint32_t r = (uint32_t(x) << 14) % Q;
    const uint32_t total = r + uint32_t(error) * Q;
    for (int attempt = 0; attempt < 64; ++attempt) {
      const uint32_t r0 = rng_() % Q;
      const uint32_t r1 = rng_() % Q;
      if (r0 + r1 > total) continue;
      const uint32_t r2 = total - r0 - r1;
      if (r2 >= uint32_t(Q)) continue;
      share[0] = uint16_t(r0 * SWITCH_INVERSE % Q);
      share[1] = uint16_t(r1 * SWITCH_INVERSE % Q);
      share[2] = uint16_t(r2 * SWITCH_INVERSE % Q);
      return recombine(share) == x;
    }
    return false;
  }

  void push(uint16_t x, uint16_t c, int d, const std::array<uint16_t, 3>& share) {
    queue_.push_back({share, c, d, dhk::lane_match(x, c, d)});
  }

  void push_splits(uint16_t x, uint16_t c, int d) {
    std::array<uint16_t, 3> share;
    for (int error = 0; error < 3; ++error) {
      if (split_with_error(x, error, share)) push(x, c, d, share);
    }
    push(x, c, d, split(x));
  }

  // Both sides of every edge of every interval, for each width, each under every reachable
  // switching error.
  void add_edges() {
    for (int d : WIDTHS) {
      for (int x = 0; x < Q; ++x) {
        const uint16_t here = dhk::compress(uint16_t(x), d);
        const uint16_t before = dhk::compress(uint16_t((x + Q - 1) % Q), d);
        if (here == before) continue;
        const uint16_t prev = uint16_t((x + Q - 1) % Q);
        for (uint16_t c : {here, before}) {
          push_splits(uint16_t(x), c, d);
          push_splits(prev, c, d);
        }
        ++edges_;
      }
    }
  }

  // Every x at every width, against its own code and both neighbours.
  void add_sweep() {
    for (int d : WIDTHS) {
      const uint16_t mask = uint16_t((1u << d) - 1);
      for (int x = 0; x < Q; ++x) {
        const uint16_t own = dhk::compress(uint16_t(x), d);
        for (uint16_t c : {own, uint16_t((own + 1) & mask), uint16_t((own - 1) & mask)}) {
          push(uint16_t(x), c, d, split(uint16_t(x)));
        }
      }
    }
  }

  void add_random(int count) {
    for (int n = 0; n < count; ++n) {
      const int d = WIDTHS[rng_() % 5];
      const uint16_t x = uint16_t(rng_() % Q);
      uint16_t c = uint16_t(rng_() % (1u << d));
      if (rng_() % 4 == 0) c = dhk::compress(x, d);
      if (d < 11 && rng_() % 16 == 0) c = uint16_t((1u << d) + rng_() % 2);
      push(x, c, d, split(x));
    }
  }

  // Runs the queue through the lane with random idle cycles and checks every result and its
  // latency.
  void run(bool gaps) {
    std::deque<std::pair<long, Coef>> in_flight;
    size_t next = 0;
    const long limit = 2 * long(queue_.size()) + 1000;
    long guard = 0;
    while (next < queue_.size() || !in_flight.empty()) {
      const bool send = next < queue_.size() && !(gaps && rng_() % 8 == 0);
      top_->i_valid = send;
      if (send) {
        const Coef& coef = queue_[next++];
        top_->i_x = pack(coef.share);
        top_->i_c = coef.c;
        top_->i_d = uint8_t(coef.d);
        in_flight.push_back({cycle_, coef});
      } else {
        top_->i_x = rng_() & ((uint64_t{1} << 36) - 1);
        top_->i_c = uint16_t(rng_() & 0x7ff);
        top_->i_d = uint8_t(WIDTHS[rng_() % 5]);
      }
      step();
      if (top_->o_valid) {
        TB_CHECK(!in_flight.empty(), "output valid with nothing in flight");
        if (in_flight.empty()) break;
        const auto& [sent, coef] = in_flight.front();
        const bool got = parity(top_->o_match);
        TB_CHECK(cycle_ - sent == LANE_LATENCY, "latency %ld", cycle_ - sent);
        TB_CHECK(got == coef.expect, "x = %u (%u %u %u), c = %u, d = %d: lane %d, model %d",
                 recombine(coef.share), coef.share[0], coef.share[1], coef.share[2], coef.c, coef.d,
                 got, coef.expect);
        matches_ += coef.expect;
        in_flight.pop_front();
      }
      TB_CHECK(++guard < limit, "lane stalled");
      if (guard >= limit) break;
    }
    queue_.clear();
  }

  // The same coefficient, split the same way every time, must still give output shares that
  // change with the fresh bits.
  void check_output_masked() {
    const uint16_t x = 2000;
    const auto share = split(x);
    for (int n = 0; n < 256; ++n) push(x, 13, 4, share);
    std::array<int, 3> ones{};
    std::deque<bool> pending;
    size_t next = 0;
    int seen = 0;
    while (seen < 256) {
      top_->i_valid = next < queue_.size();
      if (top_->i_valid) {
        const Coef& coef = queue_[next++];
        top_->i_x = pack(coef.share);
        top_->i_c = coef.c;
        top_->i_d = uint8_t(coef.d);
        pending.push_back(coef.expect);
      }
      step();
      if (top_->o_valid) {
        for (int i = 0; i < 3; ++i) ones[i] += (top_->o_match >> i) & 1;
        TB_CHECK(parity(top_->o_match) == pending.front(), "fixed x result");
        pending.pop_front();
        ++seen;
      }
    }
    for (int i = 0; i < 3; ++i) {
      TB_CHECK(ones[i] > 64 && ones[i] < 192, "output share %d set %d times in 256", i, ones[i]);
    }
    queue_.clear();
  }

  // Coefficients cut off by i_clear, the last one in the clear cycle itself, never come out.
  void cut(int count) {
    for (int n = 0; n < count; ++n) {
      top_->i_valid = 1;
      top_->i_x = pack(split(uint16_t(rng_() % Q)));
      top_->i_c = uint16_t(rng_() & 0xf);
      top_->i_d = 4;
      top_->i_clear = n == count - 1;
      step();
      TB_CHECK(!top_->o_valid, "output valid before the first result");
    }
    top_->i_valid = 0;
    top_->i_clear = 0;
    sent_ = 0;
    int late = 0;
    for (long n = 0; n < 2 * LANE_LATENCY; ++n) {
      step();
      late += top_->o_valid;
    }
    TB_CHECK(late == 0, "%d results after the clear", late);
  }

  long edges() const { return edges_; }
  long matches() const { return matches_; }

 private:
  static uint64_t pack(const std::array<uint16_t, 3>& share) {
    return uint64_t(share[0]) | (uint64_t(share[1]) << 12) | (uint64_t(share[2]) << 24);
  }

  static bool parity(uint8_t bits) { return ((bits ^ (bits >> 1) ^ (bits >> 2)) & 1) != 0; }

  // i_rand is held, as dhk_rng holds its registers, except in cycles in which a coefficient
  // sent DRAW_FIRST to DRAW_LAST cycles earlier is at a gadget step.
  void step() {
    sent_ = (sent_ << 1) | uint64_t(top_->i_valid & 1);
    if ((sent_ >> DRAW_FIRST) & ((uint64_t{1} << (DRAW_LAST - DRAW_FIRST + 1)) - 1)) {
      for (int w = 0; w < RAND_WORDS; ++w) top_->i_rand[w] = uint32_t(rng_());
      top_->i_rand[RAND_WORDS - 1] &= (1u << (114 - 96)) - 1;
    }
    top_->i_clk = 0;
    top_->eval();
    top_->i_clk = 1;
    top_->eval();
    ++cycle_;
  }

  std::unique_ptr<Vdhk_lane_check> top_;
  std::mt19937_64 rng_;
  std::vector<Coef> queue_;
  long cycle_ = 0;
  uint64_t sent_ = 0;  // bit j: a coefficient sent j cycles ago
  long edges_ = 0;
  long matches_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  Bench bench(context.get(), tb::seed_from_args(argc, argv));
  long& tb_checks = bench.tb_checks;

  bench.reset();
  bench.add_edges();
  bench.run(false);
  std::printf("edges: %ld interval edges over d = 1, 4, 5, 10, 11\n", bench.edges());

  bench.add_sweep();
  bench.run(false);

  bench.add_random(20000);
  bench.run(true);

  bench.check_output_masked();
  std::printf("matches: %ld accepted coefficients\n", bench.matches());

  bench.reset();
  bench.add_random(2000);
  bench.run(true);

  bench.cut(20);
  bench.add_random(200);
  bench.run(true);

  return tb::finish("lane", tb_checks);
}
