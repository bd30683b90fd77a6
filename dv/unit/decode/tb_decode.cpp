#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <vector>

#include "Vdhk_decode_check.h"
#include "dhk_model.h"
#include "tb_check.h"
#include "tb_seed.h"
#include "verilated.h"

namespace {

constexpr int Q = dhk::Q;
constexpr int N = dhk::N;
constexpr long BIT_LATENCY = 34;
constexpr long MSG_LATENCY = 35;
constexpr int KEY_WORDS = 8;
constexpr int RAND_WORDS = 4;  // 114 bits
constexpr int DRAW_FIRST = 5;  // LANE_DRAW_FIRST and LANE_DRAW_LAST of dhk_lane_pkg
constexpr int DRAW_LAST = 31;

enum Op { DECODE_OP_START = 0, DECODE_OP_CLEAR = 1 };

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed) : top_(new Vdhk_decode_check{context}), rng_(seed) {}

  long tb_checks = 0;

  void reset() {
    top_->i_rst_n = 0;
    top_->i_coef_valid = 0;
    top_->i_cmd_valid = 0;
    for (int i = 0; i < 4; ++i) step();
    top_->i_rst_n = 1;
  }

  void command(int op) {
    top_->i_cmd_valid = 1;
    top_->i_cmd = uint8_t(op);
    step();
    top_->i_cmd_valid = 0;
  }

  // Streams w, checks every bit against Compress_1 and its latency, then m' against the
  // expected bytes. With slip_at set, a second START comes with that coefficient, while the
  // lane holds the ones before it, and must be dropped with one o_fault pulse.
  void run(const dhk::Poly& w, const dhk::Bytes& expect, bool gaps, const char* name, int slip_at = -1) {
    command(DECODE_OP_START);
    const long faults_before = faults_;
    std::deque<std::pair<long, bool>> pending;
    size_t next = 0;
    long last_sent = 0;
    bool msg_seen = false;
    int received = 0;
    const long limit = cycle_ + 4 * N + 200;
    while ((next < size_t(N) || !pending.empty() || !msg_seen) && cycle_ < limit) {
      const bool send = next < size_t(N) && !(gaps && rng_() % 5 == 0);
      top_->i_coef_valid = send;
      if (send && int(next) == slip_at) {
        top_->i_cmd_valid = 1;
        top_->i_cmd = DECODE_OP_START;
        slip_ = true;
      }
      if (send) {
        const uint16_t x = w[next++];
        top_->i_coef = pack(split(x));
        pending.push_back({cycle_, dhk::lane_match(x, 1, 1)});
        last_sent = cycle_;
      } else {
        top_->i_coef = rng_() & ((uint64_t{1} << 36) - 1);
      }
      step();
      top_->i_cmd_valid = 0;
      if (top_->o_bit_valid) {
        TB_CHECK(!pending.empty(), "%s: bit with nothing in flight", name);
        if (pending.empty()) break;
        const auto [sent, bit] = pending.front();
        pending.pop_front();
        TB_CHECK(cycle_ - sent == BIT_LATENCY, "%s: bit latency %ld", name, cycle_ - sent);
        TB_CHECK(parity(top_->o_bit) == bit, "%s: bit %d", name, received);
        ++received;
      }
      if (top_->o_msg_valid) {
        TB_CHECK(!msg_seen, "%s: o_msg_valid twice", name);
        TB_CHECK(cycle_ - last_sent == MSG_LATENCY, "%s: message latency %ld", name, cycle_ - last_sent);
        msg_seen = true;
        check_message(expect, name);
      }
    }
    TB_CHECK(msg_seen, "%s: no o_msg_valid", name);
    TB_CHECK(faults_ - faults_before == (slip_at >= 0 ? 1 : 0), "%s: %ld o_fault pulses", name,
             faults_ - faults_before);
  }

  // CLEAR with coefficients in flight: no result and no message comes out afterwards, and the
  // message register stays zero.
  void cut(int count) {
    command(DECODE_OP_START);
    for (int n = 0; n < count; ++n) {
      top_->i_coef_valid = 1;
      top_->i_coef = pack(split(uint16_t(rng_() % Q)));
      top_->i_cmd_valid = n == count - 1;
      top_->i_cmd = DECODE_OP_CLEAR;
      step();
    }
    top_->i_coef_valid = 0;
    top_->i_cmd_valid = 0;
    sent_ = 0;
    int late = 0;
    for (long n = 0; n < 2 * BIT_LATENCY; ++n) {
      step();
      late += top_->o_bit_valid + top_->o_msg_valid;
    }
    TB_CHECK(late == 0, "%d results after CLEAR", late);
    bool zero = true;
    for (int w = 0; w < 3 * KEY_WORDS; ++w) zero &= top_->o_msg[w] == 0;
    TB_CHECK(zero, "message register not zero after CLEAR in flight");
  }

  long faults() const { return faults_; }

  void check_message(const dhk::Bytes& expect, const char* name) {
    std::array<uint8_t, 32> got{};
    bool share_is_message = true;
    for (int i = 0; i < 3; ++i) {
      std::array<uint8_t, 32> share{};
      for (int b = 0; b < 32; ++b) {
        share[b] = uint8_t(top_->o_msg[i * KEY_WORDS + b / 4] >> (8 * (b % 4)));
        got[b] ^= share[b];
      }
      share_is_message &= std::equal(share.begin(), share.end(), expect.begin());
    }
    TB_CHECK(std::equal(got.begin(), got.end(), expect.begin()), "%s: m' differs from the model", name);
    TB_CHECK(!share_is_message, "%s: a share equals m'", name);
  }

  void clear_and_check() {
    command(DECODE_OP_CLEAR);
    bool zero = true;
    for (int w = 0; w < 3 * KEY_WORDS; ++w) zero &= top_->o_msg[w] == 0;
    TB_CHECK(zero, "message register not cleared");
  }

  // A partial stream that is abandoned, as after an abort, before the next START.
  void partial(int count) {
    for (int n = 0; n < count; ++n) {
      top_->i_coef_valid = 1;
      top_->i_coef = pack(split(uint16_t(rng_() % Q)));
      step();
    }
    top_->i_coef_valid = 0;
    for (long n = 0; n < BIT_LATENCY + 2; ++n) step();
  }

  std::mt19937_64& rng() { return rng_; }

 private:
  std::array<uint16_t, 3> split(uint16_t x) {
    std::array<uint16_t, 3> share;
    share[1] = uint16_t(rng_() % Q);
    share[2] = uint16_t(rng_() % Q);
    share[0] = uint16_t((uint32_t(x) + 2 * Q - share[1] - share[2]) % Q);
    return share;
  }

  static uint64_t pack(const std::array<uint16_t, 3>& share) {
    return uint64_t(share[0]) | (uint64_t(share[1]) << 12) | (uint64_t(share[2]) << 24);
  }

  static bool parity(uint8_t bits) { return ((bits ^ (bits >> 1) ^ (bits >> 2)) & 1) != 0; }

  // i_rand is held, as dhk_rng holds its registers, except in cycles in which a coefficient
  // sent DRAW_FIRST to DRAW_LAST cycles earlier is at a gadget step.
  // o_fault must follow a dropped command by one cycle and come at no other time.
  void step() {
    const bool slip = slip_;
    slip_ = false;
    sent_ = (sent_ << 1) | uint64_t(top_->i_coef_valid & 1);
    if ((sent_ >> DRAW_FIRST) & ((uint64_t{1} << (DRAW_LAST - DRAW_FIRST + 1)) - 1)) {
      for (int w = 0; w < RAND_WORDS; ++w) top_->i_rand[w] = uint32_t(rng_());
      top_->i_rand[RAND_WORDS - 1] &= (1u << (114 - 96)) - 1;
    }
    top_->i_clk = 0;
    top_->eval();
    top_->i_clk = 1;
    top_->eval();
    ++cycle_;
    TB_CHECK(bool(top_->o_fault) == slip, "o_fault %d in cycle %ld", int(top_->o_fault), cycle_);
    faults_ += top_->o_fault;
  }

  std::unique_ptr<Vdhk_decode_check> top_;
  std::mt19937_64 rng_;
  long cycle_ = 0;
  uint64_t sent_ = 0;  // bit j: a coefficient sent j cycles ago
  bool slip_ = false;  // the command of this cycle must be dropped
  long faults_ = 0;
};

// ByteEncode_1 of the Compress_1 bits, from the model's own functions.
dhk::Bytes message_of(const dhk::Poly& w) {
  dhk::Poly bits;
  for (int n = 0; n < N; ++n) bits[n] = dhk::compress(w[n], 1);
  return dhk::byte_encode(bits, 1);
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  Bench bench(context.get(), tb::seed_from_args(argc, argv));
  long& tb_checks = bench.tb_checks;
  auto& rng = bench.rng();

  bench.reset();

  // w from real decapsulations at every size, checked against the model's m'
  for (int pset = 0; pset < 3; ++pset) {
    uint8_t d[32];
    uint8_t z[32];
    uint8_t m[32];
    for (int i = 0; i < 32; ++i) {
      d[i] = uint8_t(rng());
      z[i] = uint8_t(rng());
      m[i] = uint8_t(rng());
    }
    const dhk::KeyPair pair = dhk::mlkem_keygen(pset, d, z);
    const dhk::EncapsResult enc = dhk::mlkem_encaps(pset, pair.ek, m);
    dhk::DecapsTrace trace;
    dhk::mlkem_decaps(pset, pair.dk, enc.c, &trace);
    char name[64];
    std::snprintf(name, sizeof name, "decaps pset %d", pset);
    bench.run(trace.w, trace.m_prime, pset == 1, name);
    TB_CHECK(trace.m_prime == dhk::Bytes(m, m + 32), "%s: model m' is not m", name);
  }

  // Both sides of both edges of [833, 2496], then random w
  {
    dhk::Poly w{};
    const uint16_t edges[] = {832, 833, 834, 2495, 2496, 2497, 0, 3328, 1664, 1665};
    for (int n = 0; n < N; ++n) w[n] = edges[n % 10];
    bench.run(w, message_of(w), false, "edges");
  }
  bench.partial(100);
  for (int round = 0; round < 4; ++round) {
    dhk::Poly w;
    for (auto& x : w) x = uint16_t(rng() % Q);
    bench.run(w, message_of(w), round % 2 == 0, "random");
  }

  bench.clear_and_check();

  // A START while the lane is busy, then CLEAR in flight, then a normal stream
  {
    dhk::Poly w;
    for (auto& x : w) x = uint16_t(rng() % Q);
    bench.run(w, message_of(w), false, "slip", 100);
    bench.cut(50);
    for (auto& x : w) x = uint16_t(rng() % Q);
    bench.run(w, message_of(w), true, "after clear");
  }
  TB_CHECK(bench.faults() == 1, "%ld o_fault pulses in the test", bench.faults());
  return tb::finish("decode", tb_checks);
}
