#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <random>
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

constexpr uint64_t WATCHDOG = 6000000;
constexpr int PSET = DHK_PSET_512;
constexpr uint64_t JOB_LIMIT = 60000;
constexpr int SECRETS = 2;
constexpr std::array<uint16_t, SECRETS> S_VALUES = {1234, 0};  // every s-hat coefficient of each dk
constexpr int JOBS = 60;                                       // DECAPS per secret

// STATISTICS
// Each share is cut into 16 bins, so a pair has 256 cells. Residues are binned twice, by
// magnitude (v * 16 / q) and by their four low bits (v mod 16), because a relation between
// shares can show in one and average out in the other. Bins of 208 or 209 residues keep the
// cell weights within one percent of each other. Sixty ML-KEM-512 DECAPS give 30,720 s-hat
// pairs (120 expected in a cell), 92,160 CBD pairs and 3,840 nibble pairs of m' and of K
// (15 expected in a cell). The nibbles of m' and K are pooled over their 64 positions, whose
// secrets differ. A leak that the pooling hides in one pair shows in another, because the
// third share carries the secret.
constexpr double SIGNIFICANCE = 0.001;  // overall, shared by every pair test of the run
constexpr int BINS = 16;
constexpr double MIN_EXPECTED = 5.0;
constexpr std::array<std::array<int, 2>, 3> PAIRS = {{{0, 1}, {0, 2}, {1, 2}}};

// BINNING OF ONE SHARE
struct Binning {
  uint32_t range = 0;
  std::vector<int> bin_of;  // one entry per value below range
  std::vector<long> weight;  // values in each bin

  int bins() const { return int(weight.size()); }
};

Binning make_binning(uint32_t range, int bins, bool low_bits) {
  Binning binning;
  binning.range = range;
  binning.weight.assign(size_t(bins), 0);
  for (uint32_t value = 0; value < range; ++value) {
    int bin = low_bits ? int(value % uint32_t(bins)) : int(uint64_t(value) * uint64_t(bins) / range);
    binning.bin_of.push_back(bin);
    ++binning.weight[size_t(bin)];
  }
  return binning;
}

const Binning& residue_high() {
  static const Binning binning = make_binning(dhk::Q, BINS, false);
  return binning;
}

const Binning& residue_low() {
  static const Binning binning = make_binning(dhk::Q, BINS, true);
  return binning;
}

const Binning& nibble() {
  static const Binning binning = make_binning(16, BINS, true);
  return binning;
}

// JOINT HISTOGRAM OF TWO SHARES
// Under the null hypothesis cell (a, b) has probability weight[a] weight[b] / range^2.
class PairHistogram {
 public:
  PairHistogram() = default;
  explicit PairHistogram(const Binning& binning)
      : binning_(&binning), count_(size_t(binning.bins() * binning.bins()), 0) {}

  void add(uint32_t first, uint32_t second) {
    if (first >= binning_->range || second >= binning_->range) {
      ++out_of_range_;
      return;
    }
    int bins = binning_->bins();
    ++count_[size_t(binning_->bin_of[first] * bins + binning_->bin_of[second])];
    ++samples_;
  }

  void add_nibbles(const Bytes& first, const Bytes& second) {
    for (size_t j = 0; j < first.size() && j < second.size(); ++j) {
      add(first[j] & 0xFu, second[j] & 0xFu);
      add(uint32_t(first[j] >> 4), uint32_t(second[j] >> 4));
    }
  }

  int cells() const { return int(count_.size()); }
  long samples() const { return samples_; }
  long out_of_range() const { return out_of_range_; }
  long count(size_t cell) const { return count_[cell]; }

  double probability(size_t cell) const {
    int bins = binning_->bins();
    double range = double(binning_->range);
    return double(binning_->weight[cell / size_t(bins)]) * double(binning_->weight[cell % size_t(bins)]) /
           (range * range);
  }

  double min_expected() const {
    double low = 1e300;
    for (size_t cell = 0; cell < count_.size(); ++cell) low = std::min(low, double(samples_) * probability(cell));
    return low;
  }

  double statistic() const {
    double sum = 0;
    for (size_t cell = 0; cell < count_.size(); ++cell) {
      double expected = double(samples_) * probability(cell);
      double diff = double(count_[cell]) - expected;
      sum += diff * diff / expected;
    }
    return sum;
  }

 private:
  const Binning* binning_ = nullptr;
  std::vector<long> count_;
  long samples_ = 0;
  long out_of_range_ = 0;
};

// Two-sample chi-square over the cells of two histograms of one binning. Cells that are
// empty in both samples carry no information and each one removes a degree of freedom.
double two_sample_statistic(const PairHistogram& first, const PairHistogram& second, int& freedom) {
  double scale_first = std::sqrt(double(second.samples()) / double(first.samples()));
  double scale_second = std::sqrt(double(first.samples()) / double(second.samples()));
  double sum = 0;
  int used = 0;
  for (size_t cell = 0; cell < size_t(first.cells()); ++cell) {
    long total = first.count(cell) + second.count(cell);
    if (total == 0) continue;
    double diff = scale_first * double(first.count(cell)) - scale_second * double(second.count(cell));
    sum += diff * diff / double(total);
    ++used;
  }
  freedom = used - 1;
  return sum;
}

// CHI-SQUARE QUANTILE
// Upper tail Q(a, x) of the regularized incomplete gamma function, by its power series below
// x = a + 1 and by the continued fraction (modified Lentz) above.
double upper_gamma(double a, double x) {
  if (x <= 0) return 1.0;
  double log_prefix = a * std::log(x) - x - std::lgamma(a);
  if (x < a + 1) {
    double term = 1.0 / a;
    double sum = term;
    for (int n = 1; n < 100000; ++n) {
      term *= x / (a + n);
      sum += term;
      if (term < sum * 1e-17) break;
    }
    return 1.0 - sum * std::exp(log_prefix);
  }
  constexpr double TINY = 1e-300;
  double b = x + 1 - a;
  double c = 1 / TINY;
  double d = 1 / b;
  double fraction = d;
  for (int n = 1; n < 100000; ++n) {
    double an = -double(n) * (double(n) - a);
    b += 2;
    d = an * d + b;
    if (std::fabs(d) < TINY) d = TINY;
    c = b + an / c;
    if (std::fabs(c) < TINY) c = TINY;
    d = 1 / d;
    double step = d * c;
    fraction *= step;
    if (std::fabs(step - 1) < 1e-16) break;
  }
  return std::exp(log_prefix) * fraction;
}

// The value that a chi-square variable with `freedom` degrees exceeds with probability `tail`
double chi_square_quantile(double tail, int freedom) {
  double low = 0;
  double high = double(freedom) + 100.0 * std::sqrt(2.0 * freedom) + 100.0;
  for (int step = 0; step < 200; ++step) {
    double middle = 0.5 * (low + high);
    if (upper_gamma(0.5 * freedom, 0.5 * middle) > tail) {
      low = middle;
    } else {
      high = middle;
    }
  }
  return 0.5 * (low + high);
}

// QUANTITIES
enum Quantity { S_HAT_HIGH, S_HAT_LOW, CBD_HIGH, CBD_LOW, MESSAGE, KEY, QUANTITIES };

struct QuantityInfo {
  const char* what;
  const char* cells;
  const Binning& binning;
};

const QuantityInfo& info(int quantity) {
  static const std::array<QuantityInfo, QUANTITIES> table = {{
      {"s-hat on dhk_keyslot o_s", "high", residue_high()},
      {"s-hat on dhk_keyslot o_s", "low", residue_low()},
      {"dhk_cbd o_coef", "high", residue_high()},
      {"dhk_cbd o_coef", "low", residue_low()},
      {"m' nibbles on dhk_decode o_msg", "nibble", nibble()},
      {"K nibbles on o_kb_share", "nibble", nibble()},
  }};
  return table[size_t(quantity)];
}

// Uniformity of each secret and the fixed-vs-fixed comparison, for every quantity and pair
constexpr int TESTS = QUANTITIES * int(PAIRS.size()) * (SECRETS + 1);

double per_test_tail() { return SIGNIFICANCE / TESTS; }

struct PairSets {
  std::array<std::array<std::array<PairHistogram, 3>, SECRETS>, QUANTITIES> sets;

  PairSets() {
    for (int quantity = 0; quantity < QUANTITIES; ++quantity) {
      for (auto& secret : sets[size_t(quantity)]) {
        for (auto& pair : secret) pair = PairHistogram(info(quantity).binning);
      }
    }
  }

  std::array<PairHistogram, 3>& of(int quantity, int secret) { return sets[size_t(quantity)][size_t(secret)]; }
};

void add_residue_pairs(std::array<PairHistogram, 3>& high, std::array<PairHistogram, 3>& low,
                       const std::array<std::vector<uint16_t>, 3>& shares) {
  for (size_t pair = 0; pair < PAIRS.size(); ++pair) {
    const auto& first = shares[size_t(PAIRS[pair][0])];
    const auto& second = shares[size_t(PAIRS[pair][1])];
    for (size_t i = 0; i < first.size() && i < second.size(); ++i) {
      high[pair].add(first[i], second[i]);
      low[pair].add(first[i], second[i]);
    }
  }
}

void add_nibble_pairs(std::array<PairHistogram, 3>& sets, const std::array<Bytes, 3>& shares) {
  for (size_t pair = 0; pair < PAIRS.size(); ++pair) {
    sets[pair].add_nibbles(shares[size_t(PAIRS[pair][0])], shares[size_t(PAIRS[pair][1])]);
  }
}

// CHECKS
bool uniform(const PairHistogram& h, double& chi, double& threshold) {
  chi = h.statistic();
  threshold = chi_square_quantile(per_test_tail(), h.cells() - 1);
  return chi < threshold;
}

bool alike(const PairHistogram& first, const PairHistogram& second, double& chi, double& threshold, int& freedom) {
  chi = two_sample_statistic(first, second, freedom);
  threshold = chi_square_quantile(per_test_tail(), freedom);
  return chi < threshold;
}

// One line a test, as in "dhk_cbd o_coef, low cells, secret 1, shares (0,2)"
std::string label(int quantity, int secret, size_t pair) {
  std::string text = std::string(info(quantity).what) + ", " + info(quantity).cells + " cells, ";
  if (secret >= 0) text += "secret " + std::to_string(secret) + ", ";
  return text + "shares (" + std::to_string(PAIRS[pair][0]) + "," + std::to_string(PAIRS[pair][1]) + ")";
}

void check_uniform(long& tb_checks, PairSets& sets, int quantity) {
  for (int secret = 0; secret < SECRETS; ++secret) {
    for (size_t pair = 0; pair < PAIRS.size(); ++pair) {
      const PairHistogram& h = sets.of(quantity, secret)[pair];
      std::string what = label(quantity, secret, pair);
      double chi = 0;
      double threshold = 0;
      bool passed = uniform(h, chi, threshold);
      std::printf("  %s: %ld samples, chi-square %.1f, threshold %.2f\n", what.c_str(), h.samples(), chi, threshold);
      TB_CHECK(h.out_of_range() == 0, "%s: %ld values outside the bins", what.c_str(), h.out_of_range());
      TB_CHECK(h.min_expected() >= MIN_EXPECTED, "%s: %ld samples, fewest expected in a cell %.1f", what.c_str(),
               h.samples(), h.min_expected());
      TB_CHECK(passed, "%s: chi-square %.1f over %d cells, threshold %.2f", what.c_str(), chi, h.cells(), threshold);
    }
  }
}

void check_alike(long& tb_checks, PairSets& sets, int quantity) {
  for (size_t pair = 0; pair < PAIRS.size(); ++pair) {
    const PairHistogram& first = sets.of(quantity, 0)[pair];
    const PairHistogram& second = sets.of(quantity, 1)[pair];
    std::string what = label(quantity, -1, pair);
    double chi = 0;
    double threshold = 0;
    int freedom = 0;
    bool passed = alike(first, second, chi, threshold, freedom);
    double fewest = std::min(first.min_expected(), second.min_expected());
    std::printf("  %s: %ld against %ld samples, chi-square %.1f, %d degrees, threshold %.2f\n", what.c_str(),
                first.samples(), second.samples(), chi, freedom, threshold);
    TB_CHECK(fewest >= MIN_EXPECTED, "%s: fewest expected in a cell %.1f", what.c_str(), fewest);
    TB_CHECK(passed, "%s: the secrets differ, chi-square %.1f over %d degrees, threshold %.2f", what.c_str(), chi,
             freedom, threshold);
  }
}

// SELF-CHECK
// Software samples with the sizes of the hardware run:
//  - leaky: the pairs (x, s - x) and (x, s ^ x) of a two-share sharing, third share zero,
//  - reused: residue sharings (r, r, s - 2r), one mask in two shares,
//  - sound: three-share sharings with independent masks.
// Each secret's message repeats one byte, so that the pooled nibble cells see one secret value.
enum class Kind { LEAKY, REUSED, SOUND };

struct SoftwareSample {
  std::array<PairHistogram, 3> high, low, bytes;
  std::array<Histogram, 3> single;
};

SoftwareSample software_sample(std::mt19937_64& rng, uint16_t secret, const Bytes& message, Kind kind) {
  SoftwareSample sample;
  for (size_t pair = 0; pair < PAIRS.size(); ++pair) {
    sample.high[pair] = PairHistogram(residue_high());
    sample.low[pair] = PairHistogram(residue_low());
    sample.bytes[pair] = PairHistogram(nibble());
  }
  for (auto& h : sample.single) h = Histogram::residues(BINS);

  std::uniform_int_distribution<int> residue(0, dhk::Q - 1);
  std::array<std::vector<uint16_t>, 3> shares;
  long count = long(JOBS) * dhk::N * dhk::params(PSET).k;
  for (long i = 0; i < count; ++i) {
    std::array<int, 3> x{};
    x[0] = residue(rng);
    switch (kind) {
      case Kind::LEAKY: x[1] = (secret + dhk::Q - x[0]) % dhk::Q; break;
      case Kind::REUSED: x[1] = x[0]; break;
      case Kind::SOUND: x[1] = residue(rng); break;
    }
    x[2] = (2 * dhk::Q + secret - x[0] - x[1]) % dhk::Q;
    for (int share = 0; share < 3; ++share) {
      shares[size_t(share)].push_back(uint16_t(x[size_t(share)]));
      sample.single[size_t(share)].add(uint32_t(x[size_t(share)]));
    }
  }
  add_residue_pairs(sample.high, sample.low, shares);

  for (int job = 0; job < JOBS; ++job) {
    std::array<Bytes, 3> bytes;
    for (uint8_t byte : message) {
      uint8_t first = uint8_t(rng());
      uint8_t second = kind == Kind::LEAKY ? uint8_t(byte ^ first) : uint8_t(rng());
      bytes[0].push_back(first);
      bytes[1].push_back(second);
      bytes[2].push_back(uint8_t(byte ^ first ^ second));
    }
    add_nibble_pairs(sample.bytes, bytes);
  }
  return sample;
}

void self_check(long& tb_checks, uint64_t seed) {
  // Table values of the chi-square distribution
  struct TableValue {
    double tail;
    int freedom;
    double quantile;
  };
  for (const TableValue& row : {TableValue{0.05, 1, 3.841}, TableValue{0.001, 10, 29.588},
                                TableValue{0.01, 100, 135.807}, TableValue{0.001, 100, 149.449}}) {
    double quantile = chi_square_quantile(row.tail, row.freedom);
    std::printf("  chi-square quantile at %g, %d degrees: %.3f, table %.3f\n", row.tail, row.freedom, quantile,
                row.quantile);
    TB_CHECK(std::fabs(quantile - row.quantile) < 0.002, "chi-square quantile at %g, %d degrees: %.4f, table %.3f",
             row.tail, row.freedom, quantile, row.quantile);
  }
  std::printf("  per-test tail %.3g over %d tests, threshold %.2f at 255 degrees\n", per_test_tail(), TESTS,
              chi_square_quantile(per_test_tail(), 255));

  std::mt19937_64 rng(seed);
  const std::array<Bytes, SECRETS> messages = {Bytes(32, 0x00), Bytes(32, 0x3C)};
  double single_threshold = chi_square_quantile(per_test_tail(), BINS - 1);
  struct Cells {
    const char* name;
    std::array<PairHistogram, 3> SoftwareSample::*member;
  };
  const std::array<Cells, 3> cell_sets = {{{"high", &SoftwareSample::high},
                                           {"low", &SoftwareSample::low},
                                           {"nibble", &SoftwareSample::bytes}}};

  for (Kind kind : {Kind::LEAKY, Kind::REUSED, Kind::SOUND}) {
    const char* name = kind == Kind::LEAKY ? "leaky" : kind == Kind::REUSED ? "reused" : "sound";
    std::array<SoftwareSample, SECRETS> samples;
    for (int secret = 0; secret < SECRETS; ++secret) {
      samples[size_t(secret)] = software_sample(rng, S_VALUES[size_t(secret)], messages[size_t(secret)], kind);
    }

    // Every share alone is accepted, except share 2 of the leaky sample, which is zero
    for (int share = 0; share < 3; ++share) {
      if (kind == Kind::LEAKY && share == 2) continue;
      double chi = samples[0].single[size_t(share)].statistic();
      std::printf("  %s sample, share %d alone: chi-square %.1f, threshold %.2f\n", name, share, chi,
                  single_threshold);
      TB_CHECK(chi < single_threshold, "%s sample: share %d alone rejected, chi-square %.1f", name, share, chi);
    }

    // Verdicts expected of each pair. The reused pair (r, r) does not depend on the secret, so
    // only its uniformity is judged. The reused sample draws its nibbles as the sound one does.
    for (size_t pair = 0; pair < PAIRS.size(); ++pair) {
      if (kind == Kind::LEAKY && pair != 0) continue;
      for (const Cells& cells : cell_sets) {
        if (kind == Kind::REUSED && cells.member == &SoftwareSample::bytes) continue;
        bool expect_accept = kind == Kind::SOUND;
        bool judge_secrets = !(kind == Kind::REUSED && pair == 0);
        double chi = 0;
        double threshold = 0;
        for (int secret = 0; secret < SECRETS; ++secret) {
          bool accepted = uniform((samples[size_t(secret)].*cells.member)[pair], chi, threshold);
          std::printf("  %s sample, %s cells, secret %d, shares (%d,%d): chi-square %.1f, threshold %.2f\n", name,
                      cells.name, secret, PAIRS[pair][0], PAIRS[pair][1], chi, threshold);
          TB_CHECK(accepted == expect_accept, "%s sample, %s cells, secret %d, shares (%d,%d): %s, chi-square %.1f",
                   name, cells.name, secret, PAIRS[pair][0], PAIRS[pair][1], accepted ? "accepted" : "rejected", chi);
        }
        if (!judge_secrets) continue;
        int freedom = 0;
        bool accepted = alike((samples[0].*cells.member)[pair], (samples[1].*cells.member)[pair], chi, threshold,
                              freedom);
        std::printf("  %s sample, %s cells, shares (%d,%d), two secrets: chi-square %.1f, %d degrees, threshold %.2f\n",
                    name, cells.name, PAIRS[pair][0], PAIRS[pair][1], chi, freedom, threshold);
        TB_CHECK(accepted == expect_accept, "%s sample, %s cells, shares (%d,%d), two secrets: %s, chi-square %.1f",
                 name, cells.name, PAIRS[pair][0], PAIRS[pair][1], accepted ? "accepted" : "rejected", chi);
      }
    }
  }
}

}  // namespace

TOP_TEST(top_share_pairs) {
  Bench bench("top_share_pairs", argc, argv, WATCHDOG);
  long& tb_checks = bench.tb_checks;
  Software sw(bench);
  Jobs jobs(bench, sw);
  Signals signals(bench.context());
  ShareProbes probes(signals);
  bench.monitors.push_back([&] { probes.step(); });
  tb::plan_cases("top_share_pairs",
                 {"self_check", "import", "decaps", "s_hat", "m_prime", "cbd", "key_bus", "fixed_vs_fixed"});

  // SELF-CHECK OF THE STATISTICS
  top::begin_case("top_share_pairs", "self_check");
  self_check(tb_checks, bench.seed() * 17 + 3);

  // IMPORT
  top::begin_case("top_share_pairs", "import");
  ModelKey key = model_key(PSET, bench.seed() * 3 + 5);
  std::mt19937_64 rng(bench.seed() * 13 + 1);
  std::array<FixedSecret, SECRETS> secrets;
  for (int secret = 0; secret < SECRETS; ++secret) {
    secrets[size_t(secret)] = fixed_secret(key, PSET, secret, S_VALUES[size_t(secret)], rng);
  }
  TB_CHECK(probes.found(), "share probes not found (keyslot '%s', decode '%s', cbd '%s')", probes.keyslot.c_str(),
           probes.decode.c_str(), probes.cbd.c_str());
  sw.power_up_and_configure();
  bench.keybus->mode = KeyBusSink::Mode::ALWAYS;
  for (const FixedSecret& fixed : secrets) jobs.import_ok(PSET, fixed.slot, fixed.dk, DHK_POLICY_KEYBUS);

  // DECAPS, THE TWO SECRETS IN TURN
  top::begin_case("top_share_pairs", "decaps");
  PairSets sets;
  std::array<long, SECRETS> value_errors{};
  for (int job = 0; job < SECRETS * JOBS; ++job) {
    int secret = job % SECRETS;
    uint16_t s_value = S_VALUES[size_t(secret)];
    std::string label = "DECAPS " + std::to_string(job) + " (secret " + std::to_string(secret) + ")";
    FixedDecaps run =
        run_fixed_decaps(bench, sw, jobs, probes, secrets[size_t(secret)], PSET, s_value, job, label, JOB_LIMIT);
    value_errors[size_t(secret)] += run.value_errors;

    // Pair samples
    add_residue_pairs(sets.of(S_HAT_HIGH, secret), sets.of(S_HAT_LOW, secret), probes.secret.shares);
    add_residue_pairs(sets.of(CBD_HIGH, secret), sets.of(CBD_LOW, secret), probes.noise.shares);
    if (run.message_ok) add_nibble_pairs(sets.of(MESSAGE, secret), probes.messages.front());
    if (run.offered) add_nibble_pairs(sets.of(KEY, secret), bench.keybus->offers().back().shares);
  }
  for (int secret = 0; secret < SECRETS; ++secret) {
    TB_CHECK(value_errors[size_t(secret)] == 0, "%ld s-hat coefficients on o_s recombine to a value other than %u",
             value_errors[size_t(secret)], S_VALUES[size_t(secret)]);
  }

  // JOINT UNIFORMITY
  top::begin_case("top_share_pairs", "s_hat");
  check_uniform(tb_checks, sets, S_HAT_HIGH);
  check_uniform(tb_checks, sets, S_HAT_LOW);
  top::begin_case("top_share_pairs", "m_prime");
  check_uniform(tb_checks, sets, MESSAGE);
  top::begin_case("top_share_pairs", "cbd");
  check_uniform(tb_checks, sets, CBD_HIGH);
  check_uniform(tb_checks, sets, CBD_LOW);
  top::begin_case("top_share_pairs", "key_bus");
  check_uniform(tb_checks, sets, KEY);

  // FIXED AGAINST FIXED
  top::begin_case("top_share_pairs", "fixed_vs_fixed");
  for (int quantity = 0; quantity < QUANTITIES; ++quantity) check_alike(tb_checks, sets, quantity);
  tb::end_case();
  return bench.finish();
}
