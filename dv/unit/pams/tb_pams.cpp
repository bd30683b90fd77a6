#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vdhk_pams.h"
#include "dhk_model.h"
#include "tb_check.h"
#include "tb_seed.h"
#include "verilated.h"

namespace {

constexpr int Q = dhk::Q;
constexpr int N = dhk::N;
constexpr long SELECT_LATENCY = 47;
constexpr int KEY_WORDS = 8;  // 32-bit words in one 256-bit share
constexpr int RAND_WORDS = 4;  // 117 bits
constexpr int DRAW_FIRST = 5;  // LANE_DRAW_FIRST of dhk_lane_pkg
constexpr int DRAW_LAST = 34;  // the flag gadget, LANE_LATENCY

enum Op { PAMS_OP_BEGIN = 0, PAMS_OP_WIDTH = 1, PAMS_OP_SELECT = 2, PAMS_OP_CLEAR = 3 };

using Key = std::array<uint8_t, 32>;

// One comparison job: the re-encrypted coefficients, the public codes and both keys.
struct Job {
  int du;
  int dv;
  std::vector<uint16_t> u;  // k * 256 coefficients of u'
  std::vector<uint16_t> v;
  std::vector<uint16_t> code_u;
  std::vector<uint16_t> code_v;
  Key key_prime;
  Key key_bar;
};

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed) : top_(new Vdhk_pams{context}), rng_(seed) {}

  long tb_checks = 0;

  void reset() {
    top_->i_rst_n = 0;
    idle();
    for (int i = 0; i < 4; ++i) step();
    top_->i_rst_n = 1;
  }

  Key random_key() {
    Key key;
    for (auto& byte : key) byte = uint8_t(rng_());
    return key;
  }

  // Expected outcome from the model's lane rule over every coefficient.
  static bool model_match(const Job& job) {
    bool match = true;
    for (size_t n = 0; n < job.u.size(); ++n) match &= dhk::lane_match(job.u[n], job.code_u[n], job.du);
    for (size_t n = 0; n < job.v.size(); ++n) match &= dhk::lane_match(job.v[n], job.code_v[n], job.dv);
    return match;
  }

  // Streams the job, selects and checks K against the model and the latency. Returns the
  // recombined key. With slips, a BEGIN comes with coefficient 40, while the lane holds the
  // ones before it, and a SELECT and a BEGIN come during the selection. Each one must be
  // dropped with one o_fault pulse.
  Key run(const Job& job, bool gaps, const char* name, bool slips = false) {
    const long faults_before = faults_;
    load_keys(job);
    command(PAMS_OP_BEGIN, job.du);
    for (size_t n = 0; n < job.u.size(); ++n) {
      while (gaps && rng_() % 6 == 0) step();
      send(job.u[n], job.code_u[n]);
      if (slips && n == 40) {
        drive_slip(PAMS_OP_BEGIN, job.dv);
        step();
        top_->i_cmd_valid = 0;
      } else if (n + 1 == job.u.size() && rng_() % 2 == 0) {
        top_->i_cmd_valid = 1;
        top_->i_cmd = cmd_bits(PAMS_OP_WIDTH, job.dv);
        step();
        top_->i_cmd_valid = 0;
      } else {
        step();
        if (n + 1 == job.u.size()) command(PAMS_OP_WIDTH, job.dv);
      }
    }
    for (size_t n = 0; n < job.v.size(); ++n) {
      while (gaps && rng_() % 6 == 0) step();
      send(job.v[n], job.code_v[n]);
      step();
    }
    idle();
    const int wait = gaps ? int(rng_() % 3) : 0;
    for (int i = 0; i < wait; ++i) step();

    command(PAMS_OP_SELECT, 0);
    long cycles = 1;
    while (!top_->o_key_valid && cycles < 200) {
      if (slips && (cycles == 10 || cycles == 30)) {
        drive_slip(cycles == 10 ? PAMS_OP_SELECT : PAMS_OP_BEGIN, job.du);
      }
      step();
      top_->i_cmd_valid = 0;
      ++cycles;
    }
    TB_CHECK(cycles == SELECT_LATENCY, "%s: SELECT to o_key_valid took %ld cycles", name, cycles);

    const bool match = model_match(job);
    const Key& expect = match ? job.key_prime : job.key_bar;
    Key got{};
    bool share_is_key = true;
    for (int i = 0; i < 3; ++i) {
      Key share = key_share(i);
      for (int b = 0; b < 32; ++b) got[b] ^= share[b];
      share_is_key &= share == expect;
    }
    TB_CHECK(got == expect, "%s: K is %s, expected %s", name, describe(got, job).c_str(),
             match ? "K'" : "K-bar");
    TB_CHECK(!share_is_key, "%s: a share equals K", name);
    step();
    TB_CHECK(!top_->o_key_valid, "%s: o_key_valid longer than one cycle", name);
    TB_CHECK(faults_ - faults_before == (slips ? 3 : 0), "%s: %ld o_fault pulses", name,
             faults_ - faults_before);
    return got;
  }

  // CLEAR in the middle of a selection: no key comes out and the key register stays zero.
  void cut_select(const Job& job) {
    load_keys(job);
    command(PAMS_OP_BEGIN, job.du);
    for (size_t n = 0; n < job.u.size(); ++n) {
      send(job.u[n], job.code_u[n]);
      step();
    }
    command(PAMS_OP_WIDTH, job.dv);
    for (size_t n = 0; n < job.v.size(); ++n) {
      send(job.v[n], job.code_v[n]);
      step();
    }
    command(PAMS_OP_SELECT, 0);
    for (int n = 0; n < 40; ++n) step();
    command(PAMS_OP_CLEAR, 0);
    select_draws_ = 0;
    int keys = 0;
    for (long n = 0; n < 2 * SELECT_LATENCY; ++n) {
      step();
      keys += top_->o_key_valid;
    }
    TB_CHECK(keys == 0, "%d keys after CLEAR in a selection", keys);
    bool zero = true;
    for (int w = 0; w < 3 * KEY_WORDS; ++w) zero &= top_->o_key[w] == 0;
    TB_CHECK(zero, "key register not zero after CLEAR in a selection");
  }

  // CLEAR with coefficients in the lane. BEGIN needs an empty lane, so the run after it only
  // passes if the clear emptied the lane.
  void cut_lane(const Job& job) {
    command(PAMS_OP_BEGIN, job.du);
    for (int n = 0; n < 50; ++n) {
      send(job.u[size_t(n)], job.code_u[size_t(n)]);
      step();
    }
    command(PAMS_OP_CLEAR, 0);
    sent_ = 0;
  }

  long faults() const { return faults_; }

  void clear_and_check() {
    command(PAMS_OP_CLEAR, 0);
    step();
    bool zero = true;
    for (int w = 0; w < 3 * KEY_WORDS; ++w) zero &= top_->o_key[w] == 0;
    TB_CHECK(zero, "key register not cleared");
  }

  std::array<uint16_t, 3> split(uint16_t x) {
    std::array<uint16_t, 3> share;
    share[1] = uint16_t(rng_() % Q);
    share[2] = uint16_t(rng_() % Q);
    share[0] = uint16_t((uint32_t(x) + 2 * Q - share[1] - share[2]) % Q);
    return share;
  }

  std::mt19937_64& rng() { return rng_; }

 private:
  static uint32_t cmd_bits(int op, int d) { return uint32_t(op << 4) | uint32_t(d & 15); }

  static std::string describe(const Key& got, const Job& job) {
    if (got == job.key_prime) return "K'";
    if (got == job.key_bar) return "K-bar";
    return "neither key";
  }

  // A command that must be dropped, driven for the next step
  void drive_slip(int op, int d) {
    top_->i_cmd_valid = 1;
    top_->i_cmd = cmd_bits(op, d);
    slip_ = true;
  }

  void command(int op, int d) {
    top_->i_cmd_valid = 1;
    top_->i_cmd = cmd_bits(op, d);
    step();
    top_->i_cmd_valid = 0;
    if (op == PAMS_OP_SELECT) select_draws_ = SELECT_LATENCY;
  }

  void send(uint16_t x, uint16_t code) {
    const auto share = split(x);
    top_->i_coef_valid = 1;
    top_->i_coef = uint64_t(share[0]) | (uint64_t(share[1]) << 12) | (uint64_t(share[2]) << 24);
    top_->i_code = code;
  }

  void idle() {
    top_->i_coef_valid = 0;
    top_->i_cmd_valid = 0;
    top_->i_coef = rng_() & ((uint64_t{1} << 36) - 1);
    top_->i_code = uint16_t(rng_() & 0x7ff);
  }

  // Each key enters as three random shares.
  void load_keys(const Job& job) {
    load_key(job.key_prime, top_->i_key_prime);
    load_key(job.key_bar, top_->i_key_bar);
  }

  template <typename Wide>
  void load_key(const Key& key, Wide& port) {
    Key last = key;
    for (int i = 0; i < 2; ++i) {
      Key share = random_key();
      for (int b = 0; b < 32; ++b) last[b] ^= share[b];
      put_share(port, i, share);
    }
    put_share(port, 2, last);
  }

  template <typename Wide>
  static void put_share(Wide& port, int share, const Key& bytes) {
    for (int w = 0; w < KEY_WORDS; ++w) {
      uint32_t word = 0;
      for (int b = 0; b < 4; ++b) word |= uint32_t(bytes[4 * w + b]) << (8 * b);
      port[share * KEY_WORDS + w] = word;
    }
  }

  Key key_share(int share) const {
    Key bytes;
    for (int w = 0; w < KEY_WORDS; ++w) {
      for (int b = 0; b < 4; ++b) bytes[4 * w + b] = uint8_t(top_->o_key[share * KEY_WORDS + w] >> (8 * b));
    }
    return bytes;
  }

  // i_rand is held, as dhk_rng holds its registers, except in cycles in which a coefficient
  // sent DRAW_FIRST to DRAW_LAST cycles earlier is at a gadget step, and in the cycles after
  // SELECT up to o_key_valid.
  // o_fault must follow a dropped command by one cycle and come at no other time.
  void step() {
    const bool slip = slip_;
    slip_ = false;
    sent_ = (sent_ << 1) | uint64_t(top_->i_coef_valid & 1);
    const bool lane_draw = ((sent_ >> DRAW_FIRST) & ((uint64_t{1} << (DRAW_LAST - DRAW_FIRST + 1)) - 1)) != 0;
    if (lane_draw || select_draws_ > 0) {
      for (int w = 0; w < RAND_WORDS; ++w) top_->i_rand[w] = uint32_t(rng_());
      top_->i_rand[RAND_WORDS - 1] &= (1u << (117 - 96)) - 1;
    }
    if (select_draws_ > 0) --select_draws_;
    top_->i_clk = 0;
    top_->eval();
    top_->i_clk = 1;
    top_->eval();
    TB_CHECK(bool(top_->o_fault) == slip, "o_fault %d after a %s command", int(top_->o_fault),
             slip ? "dropped" : "taken or no");
    faults_ += top_->o_fault;
    if (!top_->i_coef_valid) idle();
    top_->i_coef_valid = 0;
  }

  std::unique_ptr<Vdhk_pams> top_;
  std::mt19937_64 rng_;
  uint64_t sent_ = 0;  // bit j: a coefficient sent j cycles ago
  long select_draws_ = 0;
  bool slip_ = false;  // the command of this step must be dropped
  long faults_ = 0;
};

std::vector<uint16_t> decode_codes(const dhk::Bytes& bytes, size_t offset, int d, int polys) {
  std::vector<uint16_t> codes;
  for (int p = 0; p < polys; ++p) {
    dhk::Bytes chunk(bytes.begin() + long(offset) + long(p) * 32 * d,
                     bytes.begin() + long(offset) + long(p + 1) * 32 * d);
    const dhk::Poly poly = dhk::byte_decode(chunk, d);
    codes.insert(codes.end(), poly.begin(), poly.end());
  }
  return codes;
}

// A decapsulation of c traced through the model, turned into a comparison job.
Job job_from_decaps(int pset, const dhk::KeyPair& pair, const dhk::Bytes& c, bool& match, Key& key) {
  const dhk::Params p = dhk::params(pset);
  dhk::DecapsTrace trace;
  const dhk::Bytes k = dhk::mlkem_decaps(pset, pair.dk, c, &trace);
  Job job;
  job.du = p.du;
  job.dv = p.dv;
  for (const auto& poly : trace.u_prime) job.u.insert(job.u.end(), poly.begin(), poly.end());
  job.v.assign(trace.v_prime.begin(), trace.v_prime.end());
  job.code_u = decode_codes(c, 0, p.du, p.k);
  job.code_v = decode_codes(c, size_t(32 * p.du * p.k), p.dv, 1);
  std::copy(trace.K_prime.begin(), trace.K_prime.end(), job.key_prime.begin());
  std::copy(trace.K_bar.begin(), trace.K_bar.end(), job.key_bar.begin());
  std::copy(k.begin(), k.end(), key.begin());
  match = trace.match;
  return job;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  Bench bench(context.get(), tb::seed_from_args(argc, argv));
  long& tb_checks = bench.tb_checks;
  auto& rng = bench.rng();

  bench.reset();

  // Real decapsulations at every size: a valid ciphertext and one bit flipped in u and in v.
  for (int pset = 0; pset < 3; ++pset) {
    const dhk::Params p = dhk::params(pset);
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
    const size_t u_bytes = size_t(32 * p.du * p.k);
    for (int variant = 0; variant < 3; ++variant) {
      dhk::Bytes c = enc.c;
      if (variant == 1) c[rng() % u_bytes] ^= uint8_t(1u << (rng() % 8));
      if (variant == 2) c[u_bytes + rng() % (c.size() - u_bytes)] ^= uint8_t(1u << (rng() % 8));
      bool match = false;
      Key model_key;
      const Job job = job_from_decaps(pset, pair, c, match, model_key);
      TB_CHECK(match == (variant == 0), "pset %d variant %d: model match %d", pset, variant, match);
      TB_CHECK(Bench::model_match(job) == match, "pset %d variant %d: lane rule and model disagree",
               pset, variant);
      char name[64];
      std::snprintf(name, sizeof name, "decaps pset %d variant %d", pset, variant);
      const Key got = bench.run(job, variant == 2, name);
      TB_CHECK(got == model_key, "%s: K differs from the model's decapsulation", name);
    }
  }

  // A single wrong code anywhere, at ML-KEM-1024, including both ends of each polynomial.
  {
    const int pset = 2;
    uint8_t d[32] = {1};
    uint8_t z[32] = {2};
    uint8_t m[32] = {3};
    const dhk::KeyPair pair = dhk::mlkem_keygen(pset, d, z);
    const dhk::EncapsResult enc = dhk::mlkem_encaps(pset, pair.ek, m);
    bool match = false;
    Key key;
    const Job valid = job_from_decaps(pset, pair, enc.c, match, key);
    const int total = int(valid.u.size() + valid.v.size());
    std::vector<int> positions = {0, 1, 2, total - 1, total - 2, total - 3};
    for (int row = 1; row <= 4; ++row) {
      positions.push_back(row * N - 1);
      positions.push_back(row * N);
    }
    for (int n = 0; n < 40; ++n) positions.push_back(int(rng() % uint64_t(total)));
    for (int pos : positions) {
      if (pos < 0 || pos >= total) continue;
      Job job = valid;
      if (pos < int(job.u.size())) {
        job.code_u[size_t(pos)] = uint16_t((job.code_u[size_t(pos)] + 1) & ((1u << job.du) - 1));
      } else {
        auto& code = job.code_v[size_t(pos) - job.u.size()];
        code = uint16_t((code + 1 + rng() % 30) & ((1u << job.dv) - 1));
      }
      char name[64];
      std::snprintf(name, sizeof name, "mismatch at %d", pos);
      TB_CHECK(!Bench::model_match(job), "%s: model still matches", name);
      bench.run(job, pos % 2 == 1, name);
    }
    bench.run(valid, false, "valid after mismatches");

    // Dropped commands, then CLEAR in a selection and in a stream, each followed by a run
    Job wrong = valid;
    wrong.code_u[0] = uint16_t((wrong.code_u[0] + 1) & ((1u << wrong.du) - 1));
    bench.run(wrong, false, "slips", true);
    bench.cut_select(valid);
    bench.run(valid, false, "after CLEAR in a selection");
    bench.cut_lane(wrong);
    bench.run(wrong, false, "after CLEAR in a stream");
    TB_CHECK(bench.faults() == 3, "%ld o_fault pulses in the test", bench.faults());
  }

  bench.clear_and_check();
  bench.reset();

  // Random coefficients whose codes all match, then a reset in the middle of nothing.
  for (int k : {2, 3}) {
    Job job;
    job.du = 10;
    job.dv = 4;
    for (int n = 0; n < k * N; ++n) {
      job.u.push_back(uint16_t(rng() % Q));
      job.code_u.push_back(dhk::compress(job.u.back(), job.du));
    }
    for (int n = 0; n < N; ++n) {
      job.v.push_back(uint16_t(rng() % Q));
      job.code_v.push_back(dhk::compress(job.v.back(), job.dv));
    }
    job.key_prime = bench.random_key();
    job.key_bar = bench.random_key();
    bench.run(job, true, "random matching");
  }

  return tb::finish("pams", tb_checks);
}
