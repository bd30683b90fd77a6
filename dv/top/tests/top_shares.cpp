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

  ModelKey key = model_key(PSET, bench.seed() * 3 + 11);
  std::mt19937_64 rng(bench.seed() * 5 + 13);
  FixedSecret fixed = fixed_secret(key, PSET, 0, S_VALUE, rng);

  // IMPORT
  tb::begin_case("top_shares", "import");
  TB_CHECK(probes.found(), "share probes not found (keyslot '%s', decode '%s', cbd '%s')", probes.keyslot.c_str(),
           probes.decode.c_str(), probes.cbd.c_str());
  sw.power_up_and_configure();
  bench.keybus->mode = KeyBusSink::Mode::ALWAYS;
  jobs.import_ok(PSET, fixed.slot, fixed.dk, DHK_POLICY_KEYBUS);
  uint32_t status = sw.status();
  TB_CHECK(DHK_FIELD(status, STATUS_SLOT_VALID) == 1 && DHK_FIELD(status, STATUS_SLOT_POLICY) == 1,
           "STATUS 0x%08x after IMPORT of the constant-s dk", status);

  // DECAPS OF ONE c
  tb::begin_case("top_shares", "decaps");
  ShareSets sets;
  long value_errors = 0;
  for (int job = 0; job < JOBS; ++job) {
    std::string label = "DECAPS " + std::to_string(job);
    FixedDecaps run = run_fixed_decaps(bench, sw, jobs, probes, fixed, PSET, S_VALUE, job, label, JOB_LIMIT);
    value_errors += run.value_errors;

    // Samples
    const auto& offers = bench.keybus->offers();
    for (int share = 0; share < 3; ++share) {
      for (uint16_t value : probes.secret.shares[size_t(share)]) sets.s_hat[size_t(share)].add(value);
      for (uint16_t value : probes.noise.shares[size_t(share)]) sets.cbd[size_t(share)].add(value);
      if (probes.messages.size() == 1) sets.message[size_t(share)].add_nibbles(probes.messages.front()[size_t(share)]);
      if (run.offered) sets.key[size_t(share)].add_nibbles(offers.back().shares[size_t(share)]);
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
