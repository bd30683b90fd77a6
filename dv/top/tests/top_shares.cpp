#include <array>
#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "../top_bench.h"
#include "../top_boundary.h"
#include "../top_jobs.h"
#include "../top_keys.h"
#include "../top_probe.h"
#include "../top_software.h"
#include "../top_stats.h"

namespace {

using namespace top;

constexpr uint64_t WATCHDOG = 2000000;
constexpr int PSET = DHK_PSET_512;
constexpr uint64_t JOB_LIMIT = 60000;
constexpr uint16_t S_VALUE = 1234;  // every s-hat coefficient of the imported dk
constexpr int JOBS = 40;

// STATISTICS
// Twelve tests (four quantities, three shares each) at an overall significance of 0.001,
// Bonferroni-corrected to 0.001 / 12 per test. The thresholds are the chi-square quantiles
// at 1 - 0.001 / 12. Forty ML-KEM-512 DECAPS of one c give per share 20,480 s-hat
// samples, 61,440 CBD outputs, 2,560 nibbles of m' and 2,560 nibbles of K.
constexpr int RESIDUE_BINS = 128;
constexpr double RESIDUE_THRESHOLD = 195.95;  // 127 degrees of freedom
constexpr int NIBBLE_BINS = 16;
constexpr double NIBBLE_THRESHOLD = 44.77;  // 15 degrees of freedom
constexpr double MIN_EXPECTED = 20.0;

struct ShareSets {
  std::array<Histogram, 3> s_hat, cbd, message, key;

  ShareSets() {
    for (int share = 0; share < 3; ++share) {
      s_hat[size_t(share)] = Histogram::residues(RESIDUE_BINS);
      cbd[size_t(share)] = Histogram::residues(RESIDUE_BINS);
      message[size_t(share)] = Histogram::words(4);
      key[size_t(share)] = Histogram::words(4);
    }
  }
};

// Share streams at the ports that the unit documents list.
struct ShareProbes {
  explicit ShareProbes(const Signals& signals) {
    keyslot = signals.outermost_scope({"o_s_valid", "o_s", "i_key_valid", "i_key", "o_key_mem_valid", "o_key_mem"});
    decode = signals.outermost_scope({"o_bit_valid", "o_bit", "o_msg_valid", "o_msg", "i_coef_valid", "i_coef"});
    cbd = signals.outermost_scope({"i_lane_valid", "i_lane", "i_bit_valid", "o_coef_valid", "o_coef", "i_res"});
    secret.valid = signals.find(keyslot, "o_s_valid");
    secret.coef = signals.find(keyslot, "o_s");
    secret.keep_shares = true;
    noise.valid = signals.find(cbd, "o_coef_valid");
    noise.coef = signals.find(cbd, "o_coef");
    noise.keep_shares = true;
    msg_valid = signals.find(decode, "o_msg_valid");
    msg = signals.find(decode, "o_msg");
  }

  bool found() const { return secret.found() && noise.found() && msg_valid.found() && msg.found(); }

  std::string keyslot, decode, cbd;
  SignalRef msg_valid, msg;

  // One job's worth of shares
  CoefStream secret;  // s-hat from dhk_keyslot
  CoefStream noise;   // dhk_cbd output
  std::vector<std::array<Bytes, 3>> messages;

  long range_errors() const { return secret.share_range_errors + noise.share_range_errors; }

  void clear() {
    secret.clear();
    noise.clear();
    messages.clear();
  }

  void step() {
    secret.step();
    noise.step();
    if (msg_valid.value()) {
      std::array<Bytes, 3> shares;
      for (int share = 0; share < 3; ++share) {
        shares[size_t(share)].assign(32, 0);
        for (size_t j = 0; j < 32; ++j) shares[size_t(share)][j] = uint8_t(field(msg, 256 * size_t(share) + 8 * j, 8));
      }
      messages.push_back(shares);
    }
  }
};

Bytes xor3(const std::array<Bytes, 3>& shares) {
  Bytes out(shares[0].size(), 0);
  for (size_t j = 0; j < out.size(); ++j) out[j] = shares[0][j] ^ shares[1][j] ^ shares[2][j];
  return out;
}

bool contains(const std::vector<dhk::Poly>& polys, const dhk::Poly& poly) {
  for (const auto& p : polys) {
    if (p == poly) return true;
  }
  return false;
}

// A dk whose s part holds S_VALUE in every coefficient. The hash covers only ek, so the
// engine accepts it, and every use of the slot samples new shares of one secret.
Bytes constant_s_dk(const Bytes& dk, int pset) {
  Bytes out = dk;
  size_t coefficients = size_t(256) * size_t(dhk::params(pset).k);
  for (size_t i = 0; i < coefficients; ++i) put12(out, 0, i, S_VALUE);
  return out;
}

void check_uniform(long& tb_checks, const std::array<Histogram, 3>& sets, double threshold, const char* what) {
  for (int share = 0; share < 3; ++share) {
    const Histogram& h = sets[size_t(share)];
    double chi = h.statistic();
    std::printf("  %s share %d: %ld samples in %d bins, chi-square %.1f, threshold %.2f\n", what, share, h.samples(),
                h.bins(), chi, threshold);
    TB_CHECK(h.out_of_range() == 0, "%s share %d: %ld values outside the bins", what, share, h.out_of_range());
    TB_CHECK(h.min_expected() >= MIN_EXPECTED, "%s share %d: %ld samples, fewest expected in a bin %.1f", what, share,
             h.samples(), h.min_expected());
    TB_CHECK(chi < threshold, "%s share %d: chi-square %.1f over %d bins, threshold %.2f", what, share, chi, h.bins(),
             threshold);
  }
}

}  // namespace

TOP_TEST(top_shares) {
  Bench bench("top_shares", argc, argv, WATCHDOG);
  long& tb_checks = bench.tb_checks;
  Software sw(bench);
  Jobs jobs(bench, sw);
  Signals signals(bench.context());
  ShareProbes probes(signals);
  bench.monitors.push_back([&] { probes.step(); });
  tb::plan_cases("top_shares", {"import", "decaps", "s_hat", "m_prime", "cbd", "key_bus"});

  const int k = dhk::params(PSET).k;
  ModelKey key = model_key(PSET, bench.seed() * 3 + 11);
  Bytes dk = constant_s_dk(key.pair.dk, PSET);
  std::mt19937_64 rng(bench.seed() * 5 + 13);
  Bytes m = random_bytes(rng, 32);
  Bytes c = dhk::mlkem_encaps(PSET, key.pair.ek, m.data()).c;
  dhk::DecapsTrace trace;
  Bytes expected_k = dhk::mlkem_decaps(PSET, dk, c, &trace);
  dhk::Poly message{};
  for (int i = 0; i < dhk::N; ++i) message[size_t(i)] = dhk::decompress(trace.m_prime[size_t(i / 8)] >> (i % 8) & 1, 1);

  // IMPORT
  tb::begin_case("top_shares", "import");
  TB_CHECK(probes.found(), "share probes not found (keyslot '%s', decode '%s', cbd '%s')", probes.keyslot.c_str(),
           probes.decode.c_str(), probes.cbd.c_str());
  sw.power_up_and_configure();
  bench.keybus->mode = KeyBusSink::Mode::ALWAYS;
  jobs.import_ok(PSET, 0, dk, DHK_POLICY_KEYBUS);
  uint32_t status = sw.status();
  TB_CHECK(DHK_FIELD(status, STATUS_SLOT_VALID) == 1 && DHK_FIELD(status, STATUS_SLOT_POLICY) == 1,
           "STATUS 0x%08x after IMPORT of the constant-s dk", status);

  // DECAPS OF ONE c
  tb::begin_case("top_shares", "decaps");
  ShareSets sets;
  long value_errors = 0;
  for (int job = 0; job < JOBS; ++job) {
    Descriptor desc;
    desc.opcode = DHK_OP_DECAPS;
    desc.pset = PSET;
    desc.slot = 0;
    desc.tag = jobs.next_tag();
    desc.in_addr = CT_AREA;
    desc.key_addr = K_AREA;
    bench.mem->write_bytes(desc.in_addr, c);
    size_t offers_before = bench.keybus->offers().size();
    probes.clear();
    JobResult result = sw.run(desc, JOB_LIMIT);
    bool ok = result.completed && result.record.status == DHK_ST_OK;
    TB_CHECK(ok, "DECAPS %d: status %s", job, status_name(result.record.status));

    // Recombined values against the model, so the samples are of the right secret
    TB_CHECK(probes.range_errors() == 0, "DECAPS %d: %ld shares at or above q", job, probes.range_errors());
    TB_CHECK(probes.secret.values.size() == size_t(256 * k), "DECAPS %d: %zu s-hat coefficients on o_s, expected %d", job,
             probes.secret.values.size(), 256 * k);
    for (uint16_t value : probes.secret.values) value_errors += value != S_VALUE;
    TB_CHECK(probes.messages.size() == 1 && xor3(probes.messages.front()) == trace.m_prime,
             "DECAPS %d: %zu messages from dhk_decode, or m' differs from the model", job, probes.messages.size());
    TB_CHECK(probes.noise.polys.size() == size_t(2 * k + 2), "DECAPS %d: %zu polynomials from dhk_cbd, expected %d", job,
             probes.noise.polys.size(), 2 * k + 2);
    bool cbd_match = contains(probes.noise.polys, trace.e2) && contains(probes.noise.polys, message);
    for (int j = 0; j < k; ++j) {
      cbd_match = cbd_match && contains(probes.noise.polys, trace.r_vec[size_t(j)]) &&
                  contains(probes.noise.polys, trace.e1[size_t(j)]);
    }
    TB_CHECK(cbd_match, "DECAPS %d: r, e1, e2 or Decompress_1(m') missing from dhk_cbd o_coef", job);
    const auto& offers = bench.keybus->offers();
    bool offered = offers.size() == offers_before + 1 && offers.back().taken && offers.back().key == expected_k &&
                   offers.back().tag == desc.tag;
    TB_CHECK(offered, "DECAPS %d: no offer with the model's K and the job tag", job);

    // Samples
    for (int share = 0; share < 3; ++share) {
      for (uint16_t value : probes.secret.shares[size_t(share)]) sets.s_hat[size_t(share)].add(value);
      for (uint16_t value : probes.noise.shares[size_t(share)]) sets.cbd[size_t(share)].add(value);
      if (probes.messages.size() == 1) sets.message[size_t(share)].add_nibbles(probes.messages.front()[size_t(share)]);
      if (offered) sets.key[size_t(share)].add_nibbles(offers.back().shares[size_t(share)]);
    }
  }
  TB_CHECK(value_errors == 0, "%ld s-hat coefficients on o_s recombine to a value other than %u", value_errors,
           S_VALUE);

  tb::begin_case("top_shares", "s_hat");
  check_uniform(tb_checks, sets.s_hat, RESIDUE_THRESHOLD, "s-hat on dhk_keyslot o_s");
  tb::begin_case("top_shares", "m_prime");
  check_uniform(tb_checks, sets.message, NIBBLE_THRESHOLD, "m' nibbles on dhk_decode o_msg");
  tb::begin_case("top_shares", "cbd");
  check_uniform(tb_checks, sets.cbd, RESIDUE_THRESHOLD, "dhk_cbd o_coef");
  tb::begin_case("top_shares", "key_bus");
  check_uniform(tb_checks, sets.key, NIBBLE_THRESHOLD, "K nibbles on o_kb_share");
  tb::end_case();
  return bench.finish();
}
