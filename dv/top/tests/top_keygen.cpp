#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "../top_bench.h"
#include "../top_entropy.h"
#include "../top_keys.h"
#include "../top_ops.h"
#include "../top_probe.h"
#include "../top_software.h"

namespace {

using namespace top;

constexpr uint64_t WATCHDOG = 900000;
constexpr int SEEDS_PER_SET = 4;
constexpr uint32_t EK_BASE = 0x00400000;
constexpr uint32_t CT_BASE = 0x00200000;
constexpr uint32_t K_BASE = 0x00300000;

// One KEYGEN as it was seen: the rebuilt seeds, the model key and the engine's ek.
struct KeyGenRun {
  JobResult result;
  SeedDraw draw;
  dhk::KeyPair model;
  dhk::KeyGenTrace trace;
  Bytes ek;  // as written by the engine
  uint64_t bits_loaded = 0;
  uint64_t bits_generated = 0;
};

class KeyGenTest : public ProbedTest {
 public:
  KeyGenTest(int argc, char** argv) : ProbedTest("top_keygen", argc, argv, WATCHDOG) {}

  uint16_t tag = 0x1000;
  uint32_t buffer = 0;

  // KEYGEN into a slot, with every probe running and the seeds rebuilt from the entropy log.
  KeyGenRun keygen(int pset, int slot, uint32_t policy, const std::string& what) {
    KeyGenRun run;
    dhk::Params params = dhk::params(pset);
    Descriptor desc;
    desc.opcode = DHK_OP_KEYGEN;
    desc.pset = uint32_t(pset);
    desc.slot = uint32_t(slot);
    desc.policy = policy;
    desc.tag = tag++;
    desc.out_addr = EK_BASE + 0x1000u * (buffer++ % 256);
    bench.mem->write_bytes(desc.out_addr, Bytes(0x1000, 0xC3));
    bench.mem->clear_written();
    size_t log_before = bench.mem->write_log().size();
    size_t offers_before = bench.keybus->offers().size();
    size_t words_before = bench.entropy->taken().size();
    uint64_t loaded_before = probes.bits_loaded.value();
    uint64_t generated_before = probes.bits_generated.value();

    probes.clear();
    counting = true;
    run.result = sw.run(desc);
    counting = false;
    run.bits_loaded = probes.bits_loaded.value() - loaded_before;
    run.bits_generated = probes.bits_generated.value() - generated_before;
    run.ek = bench.mem->read_bytes(desc.out_addr, params.ek_bytes);

    TB_CHECK(run.result.completed && run.result.record.status == DHK_ST_OK, "%s: status %s", what.c_str(),
             status_name(run.result.record.status));
    TB_CHECK(size_t(run.result.entropy_words) == seed_job_words(2), "%s: %ld entropy words taken, expected %zu",
             what.c_str(), run.result.entropy_words, seed_job_words(2));
    run.draw = draw_seeds(bench.entropy->taken(), words_before, 2);
    run.model = dhk::mlkem_keygen(pset, run.draw.seeds[0].data(), run.draw.seeds[1].data(), &run.trace);

    // ek is the only output, and it is written once in full
    TB_CHECK(run.ek == run.model.ek, "%s: ek differs from the model for the seeds in the entropy log", what.c_str());
    TB_CHECK(bench.mem->written_in(desc.out_addr, params.ek_bytes) == params.ek_bytes &&
                 bench.mem->written_in(desc.out_addr + uint32_t(params.ek_bytes), 0x1000 - params.ek_bytes) == 0,
             "%s: ek buffer not written exactly", what.c_str());
    for (const auto& txn : job_writes(bench, sw, log_before)) {
      TB_CHECK(txn.addr >= desc.out_addr && txn.addr + 16u * uint32_t(txn.len + 1) <= desc.out_addr + params.ek_bytes,
               "%s: write burst at 0x%08x outside ek", what.c_str(), txn.addr);
    }
    TB_CHECK(bench.keybus->offers().size() == offers_before, "%s: key-bus offer during KEYGEN", what.c_str());
    uint32_t status = sw.status();
    TB_CHECK((DHK_FIELD(status, STATUS_SLOT_VALID) >> slot & 1u) == 1u &&
                 (DHK_FIELD(status, STATUS_SLOT_POLICY) >> slot & 1u) == policy,
             "%s: STATUS 0x%08x, slot %d should be valid with policy %s", what.c_str(), status, slot,
             policy_name(policy));

    check_boundaries(run, params.k, what);
    return run;
  }

  // Recombined shares at the unit ports against the model's trace.
  void check_boundaries(const KeyGenRun& run, int k, const std::string& what) {
    if (!probes.found()) return;
    const dhk::KeyGenTrace& trace = run.trace;
    const char* name = what.c_str();
    TB_CHECK(probes.share_range_errors() == 0, "%s: %ld arithmetic shares at or above q", name,
             probes.share_range_errors());

    // Seed shares, each in its own domain: d into dhk_mkeccak, z into dhk_keyslot
    check_g_seed(run.draw.shares[0], "d", name);
    TB_CHECK(probes.z_words.size() == SEED_WORDS, "%s: %zu z words on dhk_keyslot i_word_sh, expected 8", name,
             probes.z_words.size());
    if (probes.z_words.size() == SEED_WORDS) {
      for (int share = 0; share < SHARES; ++share) {
        Bytes got;
        for (const auto& word : probes.z_words) {
          for (int b = 0; b < 4; ++b) got.push_back(uint8_t(word[size_t(share)] >> (8 * b)));
        }
        TB_CHECK(got == run.draw.shares[1][size_t(share)],
                 "%s: share %d of z on dhk_keyslot i_word_sh differs from share group %d of the entropy log", name,
                 share, share);
      }
    }

    // G(d || k)
    TB_CHECK(KemProbes::contains(probes.key_low_values, trace.rho) &&
                 KemProbes::contains(probes.key_high_values, trace.sigma),
             "%s: rho or sigma not seen on dhk_mkeccak o_key_low and o_key_high", name);
    TB_CHECK(probes.rho_values.size() == 1 && probes.rho_values[0] == trace.rho,
             "%s: %zu values on dhk_mkeccak o_rho, expected one equal to rho", name, probes.rho_values.size());

    // Samples, matrix and products in dhk_poly
    for (int i = 0; i < k; ++i) {
      size_t row = size_t(i);
      TB_CHECK(probes.cbd_in.contains(trace.s[row]), "%s: s_%d not seen on dhk_poly i_cbd_coef", name, i);
      TB_CHECK(probes.cbd_in.contains(trace.e[row]), "%s: e_%d not seen on dhk_poly i_cbd_coef", name, i);
      for (int j = 0; j < k; ++j) {
        TB_CHECK(probes.xof_in.contains(trace.a_hat_rows[row][size_t(j)]),
                 "%s: A-hat[%d][%d] not seen on dhk_poly i_xof_coef", name, i, j);
      }
      TB_CHECK(KemProbes::contains(probes.mul_operands, trace.s_hat[row]),
               "%s: s-hat_%d not in the bank operand of a POLY_MUL", name, i);
      TB_CHECK(KemProbes::contains(probes.add_operands, trace.e_hat[row]),
               "%s: e-hat_%d not in a bank operand of a POLY_ADD", name, i);
      TB_CHECK(KemProbes::contains(probes.add_operands, trace.as_hat[row]),
               "%s: (A-hat o s-hat)_%d not in a bank operand of a POLY_ADD", name, i);
      TB_CHECK(probes.poly_out.contains(trace.s_hat[row]) && probes.poly_out.contains(trace.t_hat[row]),
               "%s: s-hat_%d or t-hat_%d not seen on dhk_poly o_out_coef", name, i, i);
      TB_CHECK(probes.poly_pub.contains(trace.t_hat[row]), "%s: t-hat_%d not seen on dhk_poly o_pub_coef", name, i);
    }
    TB_CHECK(!probes.poly_pub.contains(trace.s_hat[0]), "%s: s-hat_0 left through the unmask point of dhk_poly",
             name);

    // Into dhk_keyslot, in order
    TB_CHECK(probes.ks_coef_sh.polys == trace.s_hat, "%s: %zu polynomials on dhk_keyslot i_coef_sh, not s-hat", name,
             probes.ks_coef_sh.polys.size());
    TB_CHECK(probes.ks_coef.polys == trace.t_hat, "%s: %zu polynomials on dhk_keyslot i_coef, not t-hat", name,
             probes.ks_coef.polys.size());
    TB_CHECK(probes.keys_unmasked.empty() && probes.key_mem_idle_errors == 0,
             "%s: dhk_keyslot o_key_mem unmasked %zu values during KEYGEN", name, probes.keys_unmasked.size());
    std::printf("%s: %zu loads of dhk_keyslot i_key, %zu of them rho\n", name, probes.keys_in.size(),
                size_t(std::count(probes.keys_in.begin(), probes.keys_in.end(), trace.rho)));
  }

  // OpenSSL takes the engine's ek and encapsulates to it, and a DECAPS on the slot agrees.
  void check_openssl(int pset, int slot, uint32_t policy, const Bytes& ek, const std::string& what) {
    Bytes c, k;
    bool imported = openssl_encaps(pset, ek, c, k);
    TB_CHECK(imported, "%s: OpenSSL refuses the engine's ek", what.c_str());
    if (!imported) return;
    Delivery delivery;
    uint16_t decaps_tag = tag++;
    JobResult result = run_decaps(bench, sw, pset, slot, c, CT_BASE + 0x1000u * uint32_t(slot),
                                  K_BASE + 0x40u * uint32_t(slot), decaps_tag, delivery);
    TB_CHECK(result.completed && result.record.status == DHK_ST_OK, "%s: DECAPS of the OpenSSL c, status %s",
             what.c_str(), status_name(result.record.status));
    check_delivery(tb_checks, delivery, policy, k, decaps_tag, what + ": DECAPS of the OpenSSL c");
  }

  // A c made for the key in the slot, then KEYGEN over it: the DECAPS gives the new key's K-bar.
  void over_key(int pset, int slot, const Bytes& old_ek, std::vector<uint64_t>& cycles, const std::string& what) {
    Bytes old_c, old_k;
    TB_CHECK(openssl_encaps(pset, old_ek, old_c, old_k), "%s: OpenSSL refuses the old ek", what.c_str());
    if (old_c.empty()) return;
    KeyGenRun run = keygen(pset, slot, DHK_POLICY_MEMORY, what);
    cycles.push_back(run.result.cycles);

    dhk::DecapsTrace trace;
    Bytes expected = dhk::mlkem_decaps(pset, run.model.dk, old_c, &trace);
    TB_CHECK(!trace.match && expected == trace.K_bar, "%s: the model accepts the old c under the new key",
             what.c_str());
    Bytes ossl_bar;
    TB_CHECK(openssl_decaps(pset, run.model.dk, old_c, ossl_bar) && ossl_bar == expected,
             "%s: OpenSSL and the model disagree on K-bar", what.c_str());
    Delivery delivery;
    uint16_t decaps_tag = tag++;
    JobResult result = run_decaps(bench, sw, pset, slot, old_c, CT_BASE + 0x8000, K_BASE + 0x800, decaps_tag,
                                  delivery);
    TB_CHECK(result.completed && result.record.status == DHK_ST_OK, "%s: DECAPS of the old c, status %s",
             what.c_str(), status_name(result.record.status));
    check_delivery(tb_checks, delivery, DHK_POLICY_MEMORY, expected, decaps_tag, what + ": DECAPS of the old c");
    TB_CHECK(delivery.k_in_memory != old_k, "%s: the old key's K came back", what.c_str());
  }
};

}  // namespace

TOP_TEST(top_keygen) {
  KeyGenTest test(argc, argv);
  long& tb_checks = test.tb_checks;

  std::vector<std::string> names;
  for (int pset = 0; pset < 3; ++pset) {
    for (int n = 0; n < SEEDS_PER_SET; ++n) {
      uint32_t policy = n % 2 ? DHK_POLICY_KEYBUS : DHK_POLICY_MEMORY;
      names.push_back(std::string("keygen_") + size_name(pset) + "_" + policy_name(policy) + "_seed" +
                      std::to_string(n));
    }
    names.push_back(std::string("keygen_") + size_name(pset) + "_over_key");
    names.push_back(std::string("keygen_") + size_name(pset) + "_latency");
  }
  tb::plan_cases("top_keygen", names);
  test.start();

  for (int pset = 0; pset < 3; ++pset) {
    std::vector<uint64_t> cycles;
    std::vector<uint64_t> loaded;
    std::vector<uint64_t> generated;
    Bytes slot0_ek;

    for (int n = 0; n < SEEDS_PER_SET; ++n) {
      uint32_t policy = n % 2 ? DHK_POLICY_KEYBUS : DHK_POLICY_MEMORY;
      std::string name = std::string("keygen_") + size_name(pset) + "_" + policy_name(policy) + "_seed" +
                         std::to_string(n);
      tb::begin_case("top_keygen", name);
      KeyGenRun run = test.keygen(pset, n, policy, name);
      test.check_openssl(pset, n, policy, run.ek, name);
      cycles.push_back(run.result.cycles);
      loaded.push_back(run.bits_loaded);
      generated.push_back(run.bits_generated);
      if (n == 0) slot0_ek = run.ek;
      std::printf("KEYGEN-%s %s seed %d: %lu cycles, %lu fresh bits loaded, %lu generated\n", size_name(pset),
                  policy_name(policy), n, (unsigned long)run.result.cycles, (unsigned long)run.bits_loaded,
                  (unsigned long)run.bits_generated);
    }

    std::string name = std::string("keygen_") + size_name(pset) + "_over_key";
    tb::begin_case("top_keygen", name);
    test.over_key(pset, 0, slot0_ek, cycles, name);

    // Doorbell to interrupt, for every KEYGEN of the set
    name = std::string("keygen_") + size_name(pset) + "_latency";
    tb::begin_case("top_keygen", name);
    uint64_t low = *std::min_element(cycles.begin(), cycles.end());
    uint64_t high = *std::max_element(cycles.begin(), cycles.end());
    std::printf("measured: KEYGEN-%s doorbell to interrupt %lu to %lu cycles over %zu jobs\n", size_name(pset),
                (unsigned long)low, (unsigned long)high, cycles.size());
    std::printf("measured: KEYGEN-%s fresh bits loaded %lu to %lu, generated %lu to %lu\n", size_name(pset),
                (unsigned long)*std::min_element(loaded.begin(), loaded.end()),
                (unsigned long)*std::max_element(loaded.begin(), loaded.end()),
                (unsigned long)*std::min_element(generated.begin(), generated.end()),
                (unsigned long)*std::max_element(generated.begin(), generated.end()));
    TB_CHECK(cycles.size() == SEEDS_PER_SET + 1 && low == high, "KEYGEN-%s takes %lu to %lu cycles", size_name(pset),
             (unsigned long)low, (unsigned long)high);
  }
  tb::end_case();
  return test.bench.finish();
}
