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
constexpr int MEMORY_JOBS = 4;
constexpr int KEYBUS_JOBS = 2;
constexpr uint32_t EK_BASE = 0x00100000;
constexpr uint32_t C_BASE = 0x00400000;
constexpr uint32_t K_BASE = 0x00300000;

struct Position {
  const char* name;
  int numerator;  // index of the coefficient in t, as a fraction of k x 256
  int denominator;
};

class EncapsTest : public ProbedTest {
 public:
  EncapsTest(int argc, char** argv) : ProbedTest("top_encaps", argc, argv, WATCHDOG) {}

  uint16_t tag = 0x2000;
  uint32_t buffer = 0;

  Descriptor descriptor(int pset, uint32_t policy, const Bytes& ek) {
    Descriptor desc;
    desc.opcode = DHK_OP_ENCAPS;
    desc.pset = uint32_t(pset);
    desc.slot = buffer % 4;  // ignored by ENCAPS
    desc.policy = policy;
    desc.tag = tag++;
    desc.in_addr = EK_BASE + 0x1000u * (buffer % 64);
    desc.out_addr = C_BASE + 0x1000u * (buffer % 64);
    desc.key_addr = K_BASE + 0x40u * (buffer % 64);
    ++buffer;
    bench.mem->write_bytes(desc.in_addr, ek);
    bench.mem->write_bytes(desc.out_addr, Bytes(0x1000, 0x3C));
    bench.mem->write_bytes(desc.key_addr, Bytes(32, 0xA5));
    bench.mem->clear_written();
    return desc;
  }

  // ENCAPS to a model key, checked against the model for the m in the entropy log.
  uint64_t encaps(int pset, uint32_t policy, const ModelKey& key, const std::string& what) {
    const char* name = what.c_str();
    dhk::Params params = dhk::params(pset);
    Descriptor desc = descriptor(pset, policy, key.pair.ek);
    size_t log_before = bench.mem->write_log().size();
    size_t offers_before = bench.keybus->offers().size();
    size_t words_before = bench.entropy->taken().size();
    uint32_t slots_before = sw.status() & (DHK_STATUS_SLOT_VALID_MASK | DHK_STATUS_SLOT_POLICY_MASK);

    probes.clear();
    counting = true;
    JobResult result = sw.run(desc);
    counting = false;

    TB_CHECK(result.completed && result.record.status == DHK_ST_OK, "%s: status %s", name,
             status_name(result.record.status));
    TB_CHECK(size_t(result.entropy_words) == seed_job_words(1), "%s: %ld entropy words taken, expected %zu", name,
             result.entropy_words, seed_job_words(1));
    SeedDraw draw = draw_seeds(bench.entropy->taken(), words_before, 1);
    dhk::EncapsTrace trace;
    dhk::EncapsResult expected = dhk::mlkem_encaps(pset, key.pair.ek, draw.seeds[0].data(), &trace);

    // c, then K by the policy
    Bytes c = bench.mem->read_bytes(desc.out_addr, params.ct_bytes);
    TB_CHECK(c == expected.c, "%s: c differs from the model for the m in the entropy log", name);
    TB_CHECK(bench.mem->written_in(desc.out_addr, 0x1000) == params.ct_bytes, "%s: c buffer not written exactly",
             name);
    Bytes ossl_k;
    TB_CHECK(openssl_decaps(pset, key.pair.dk, c, ossl_k) && ossl_k == expected.K,
             "%s: OpenSSL decapsulates the engine's c to another K than the model's", name);
    check_delivery(tb_checks, delivery_since(bench, desc.key_addr, offers_before), policy, expected.K, desc.tag,
                   what);
    for (const auto& txn : job_writes(bench, sw, log_before)) {
      bool in_c = txn.addr >= desc.out_addr && txn.addr + 16u * uint32_t(txn.len + 1) <= desc.out_addr + params.ct_bytes;
      bool is_k = txn.addr == desc.key_addr && txn.len == 1 && policy == DHK_POLICY_MEMORY;
      TB_CHECK(in_c || is_k, "%s: write burst at 0x%08x of %d beats outside c and K", name, txn.addr, txn.len + 1);
    }
    uint32_t slots_after = sw.status() & (DHK_STATUS_SLOT_VALID_MASK | DHK_STATUS_SLOT_POLICY_MASK);
    TB_CHECK(slots_after == slots_before, "%s: ENCAPS changed the keyslot state in STATUS", name);

    check_boundaries(draw, trace, params.k, policy, what);
    return result.cycles;
  }

  void check_boundaries(const SeedDraw& draw, const dhk::EncapsTrace& trace, int k, uint32_t policy,
                        const std::string& what) {
    if (!probes.found()) return;
    const char* name = what.c_str();
    TB_CHECK(probes.share_range_errors() == 0, "%s: %ld arithmetic shares at or above q", name,
             probes.share_range_errors());

    // m, each share in its own domain, and G(m || H(ek))
    check_g_seed(draw.shares[0], "m", name);
    TB_CHECK(KemProbes::contains(probes.key_low_values, trace.K) &&
                 KemProbes::contains(probes.key_high_values, trace.r),
             "%s: K or r not seen on dhk_mkeccak o_key_low and o_key_high", name);
    TB_CHECK(probes.rho_values.empty(), "%s: dhk_mkeccak o_rho valid during ENCAPS", name);

    // The peer key through the scratch region
    TB_CHECK(probes.ks_coef.polys == trace.t_hat, "%s: %zu polynomials on dhk_keyslot i_coef, not t-hat", name,
             probes.ks_coef.polys.size());
    TB_CHECK(probes.ks_coef_sh.polys.empty(), "%s: s-hat written to dhk_keyslot during ENCAPS", name);

    // Samples, products and results in dhk_poly
    for (int i = 0; i < k; ++i) {
      size_t row = size_t(i);
      TB_CHECK(probes.t_in.contains(trace.t_hat[row]), "%s: t-hat_%d not seen on dhk_poly i_keyslot_pub_coef", name,
               i);
      TB_CHECK(probes.cbd_in.contains(trace.r_vec[row]), "%s: r_%d not seen on dhk_poly i_cbd_coef", name, i);
      TB_CHECK(probes.cbd_in.contains(trace.e1[row]), "%s: e1_%d not seen on dhk_poly i_cbd_coef", name, i);
      TB_CHECK(KemProbes::contains(probes.mul_operands, trace.r_hat[row]),
               "%s: r-hat_%d not in the bank operand of a POLY_MUL", name, i);
      for (int j = 0; j < k; ++j) {
        TB_CHECK(probes.xof_in.contains(trace.a_hat_rows[row][size_t(j)]),
                 "%s: A-hat[%d][%d] not seen on dhk_poly i_xof_coef", name, i, j);
      }
      TB_CHECK(probes.poly_out.contains(trace.u[row]), "%s: shares of u_%d not seen on dhk_poly o_out_coef", name, i);
      TB_CHECK(probes.poly_pub.contains(trace.u[row]), "%s: u_%d not seen on dhk_poly o_pub_coef", name, i);
    }
    TB_CHECK(probes.cbd_in.contains(trace.e2), "%s: e2 not seen on dhk_poly i_cbd_coef", name);
    TB_CHECK(probes.cbd_in.contains(trace.mu), "%s: Decompress_1(m) not seen on dhk_poly i_cbd_coef", name);
    TB_CHECK(probes.poly_out.contains(trace.v), "%s: shares of v not seen on dhk_poly o_out_coef", name);
    TB_CHECK(probes.poly_pub.contains(trace.v), "%s: v not seen on dhk_poly o_pub_coef", name);
    TB_CHECK(probes.poly_pub.polys.size() == size_t(k) + 1, "%s: %zu polynomials unmasked by dhk_poly, expected %d",
             name, probes.poly_pub.polys.size(), k + 1);

    // K into dhk_keyslot, and out of its unmask point only under the memory policy
    TB_CHECK(!probes.keys_in.empty() && probes.keys_in.back() == trace.K,
             "%s: K on dhk_keyslot i_key differs from the model", name);
    size_t unmasked = policy == DHK_POLICY_MEMORY ? 1 : 0;
    TB_CHECK(probes.keys_unmasked.size() == unmasked && (unmasked == 0 || probes.keys_unmasked[0] == trace.K),
             "%s: %zu values on dhk_keyslot o_key_mem, expected %zu equal to K", name, probes.keys_unmasked.size(),
             unmasked);
    TB_CHECK(probes.key_mem_idle_errors == 0, "%s: o_key_mem not zero outside its valid", name);
  }

  // An ek with one coefficient at or above q: the job ends with EK_MODULUS and only its record.
  void ek_modulus(int pset, uint16_t value, const Position& position, uint32_t policy, const std::string& what) {
    const char* name = what.c_str();
    int k = dhk::params(pset).k;
    ModelKey key = model_key(pset, 0xEC000u + uint64_t(pset) * 16 + value);
    Bytes ek = key.pair.ek;
    size_t index = size_t(k) * dhk::N * size_t(position.numerator) / size_t(position.denominator);
    if (index >= size_t(k) * dhk::N) index = size_t(k) * dhk::N - 1;
    put12(ek, 0, index, value);
    TB_CHECK(!dhk::ek_modulus_ok(pset, ek) && get12(ek, 0, index) == value,
             "%s: the model accepts the altered ek", name);

    Descriptor desc = descriptor(pset, policy, ek);
    size_t log_before = bench.mem->write_log().size();
    size_t offers_before = bench.keybus->offers().size();
    uint32_t slots_before = sw.status() & (DHK_STATUS_SLOT_VALID_MASK | DHK_STATUS_SLOT_POLICY_MASK);
    JobResult result = sw.run(desc);

    TB_CHECK(result.completed && result.record.status == DHK_ST_EK_MODULUS,
             "%s: coefficient %zu = %u, status %s, expected EK_MODULUS", name, index, value,
             status_name(result.record.status));
    TB_CHECK(size_t(result.entropy_words) == seed_job_words(1), "%s: %ld entropy words taken, expected %zu", name,
             result.entropy_words, seed_job_words(1));
    std::vector<tb::AxiTxn> writes = job_writes(bench, sw, log_before);
    TB_CHECK(writes.empty(), "%s: %zu write bursts besides the record, the first at 0x%08x", name, writes.size(),
             writes.empty() ? 0u : writes[0].addr);
    TB_CHECK(bench.mem->written_in(desc.out_addr, 0x1000) == 0 && bench.mem->written_in(desc.key_addr, 32) == 0,
             "%s: bytes written to the c or K buffer", name);
    TB_CHECK(bench.keybus->offers().size() == offers_before, "%s: key-bus offer", name);
    uint32_t slots_after = sw.status() & (DHK_STATUS_SLOT_VALID_MASK | DHK_STATUS_SLOT_POLICY_MASK);
    TB_CHECK(slots_after == slots_before, "%s: ENCAPS changed the keyslot state in STATUS", name);
  }
};

const Position POSITIONS[3] = {{"first", 0, 1}, {"middle", 1, 2}, {"last", 1, 1}};
const uint16_t BAD_VALUES[2] = {3329, 4095};

std::string job_name(int pset, uint32_t policy, int n) {
  return std::string("encaps_") + size_name(pset) + "_" + policy_name(policy) + "_ek" + std::to_string(n);
}

std::string modulus_name(int pset, uint16_t value, const Position& position) {
  return std::string("ek_modulus_") + size_name(pset) + "_" + std::to_string(value) + "_" + position.name;
}

}  // namespace

TOP_TEST(top_encaps) {
  EncapsTest test(argc, argv);
  long& tb_checks = test.tb_checks;

  std::vector<std::string> names;
  for (int pset = 0; pset < 3; ++pset) {
    for (int n = 0; n < MEMORY_JOBS + KEYBUS_JOBS; ++n) {
      names.push_back(job_name(pset, n < MEMORY_JOBS ? DHK_POLICY_MEMORY : DHK_POLICY_KEYBUS, n));
    }
    names.push_back(std::string("encaps_") + size_name(pset) + "_latency");
    for (uint16_t value : BAD_VALUES) {
      for (const Position& position : POSITIONS) names.push_back(modulus_name(pset, value, position));
    }
  }
  tb::plan_cases("top_encaps", names);
  test.start();

  for (int pset = 0; pset < 3; ++pset) {
    std::vector<uint64_t> memory_cycles, keybus_cycles;
    for (int n = 0; n < MEMORY_JOBS + KEYBUS_JOBS; ++n) {
      uint32_t policy = n < MEMORY_JOBS ? DHK_POLICY_MEMORY : DHK_POLICY_KEYBUS;
      std::string name = job_name(pset, policy, n);
      tb::begin_case("top_encaps", name);
      ModelKey key = model_key(pset, 0xE0000u + uint64_t(pset) * 16 + uint64_t(n));
      uint64_t cycles = test.encaps(pset, policy, key, name);
      (policy == DHK_POLICY_MEMORY ? memory_cycles : keybus_cycles).push_back(cycles);
      std::printf("ENCAPS-%s %s ek %d: %lu cycles\n", size_name(pset), policy_name(policy), n,
                  (unsigned long)cycles);
    }

    // Doorbell to interrupt, per policy, since the memory policy adds the K burst
    tb::begin_case("top_encaps", std::string("encaps_") + size_name(pset) + "_latency");
    for (const auto* group : {&memory_cycles, &keybus_cycles}) {
      const char* policy = group == &memory_cycles ? "memory" : "keybus";
      uint64_t low = *std::min_element(group->begin(), group->end());
      uint64_t high = *std::max_element(group->begin(), group->end());
      std::printf("measured: ENCAPS-%s %s policy, doorbell to interrupt %lu to %lu cycles over %zu jobs\n",
                  size_name(pset), policy, (unsigned long)low, (unsigned long)high, group->size());
      TB_CHECK(low == high, "ENCAPS-%s %s policy takes %lu to %lu cycles", size_name(pset), policy,
               (unsigned long)low, (unsigned long)high);
    }

    int variant = 0;
    for (uint16_t value : BAD_VALUES) {
      for (const Position& position : POSITIONS) {
        std::string name = modulus_name(pset, value, position);
        tb::begin_case("top_encaps", name);
        test.ek_modulus(pset, value, position, variant++ % 2 ? DHK_POLICY_KEYBUS : DHK_POLICY_MEMORY, name);
      }
    }
  }
  tb::end_case();
  return test.bench.finish();
}
