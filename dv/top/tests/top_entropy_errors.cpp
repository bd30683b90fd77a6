#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <memory>
#include <string>
#include <vector>

#include "../top_bench.h"
#include "../top_entropy.h"
#include "../top_forcing.h"
#include "../top_internal.h"
#include "../top_jobs.h"
#include "../top_keys.h"
#include "../top_keyslot.h"
#include "../top_ops.h"
#include "../top_probe.h"
#include "../top_software.h"

namespace {

using namespace top;

constexpr uint64_t WATCHDOG = 6000000;
constexpr uint64_t JOB_LIMIT = 120000;
constexpr int KEYGEN_SLOT = 3;

constexpr size_t XOF_BYTES = 5 * 168;

enum class Fault { RNG, XOF };
enum class Op { KEYGEN, ENCAPS, DECAPS };

struct ErrorCase {
  Fault fault;
  Op op;
  int pset;
  bool held = false;  // the forced job follows an XOF_LIMIT job with no RHO between

  std::string name() const {
    static const char* ops[] = {"keygen", "encaps", "decaps"};
    const char* kind = fault == Fault::RNG ? "rng_underflow-" : held ? "xof_limit_held-" : "xof_limit-";
    return std::string(kind) + ops[int(op)] + size_name(pset);
  }

  uint32_t status() const { return fault == Fault::RNG ? DHK_ST_RNG_UNDERFLOW : DHK_ST_XOF_LIMIT; }
};

// Values SampleNTT accepts from SHAKE128(rho || j || i) over five blocks when every candidate
// has the bits of `force` set, stopping at 256.
int accepted_candidates(const Bytes& rho, int i, int j, uint16_t force) {
  Bytes seed = rho;
  seed.push_back(uint8_t(j));
  seed.push_back(uint8_t(i));
  Bytes stream = dhk::shake128(seed, XOF_BYTES);
  int accepted = 0;
  for (size_t b = 0; b + 2 < stream.size() && accepted < dhk::N; b += 3) {
    uint16_t first = uint16_t(stream[b] | (stream[b + 1] & 0x0F) << 8) | force;
    uint16_t second = uint16_t(stream[b + 1] >> 4 | stream[b + 2] << 4) | force;
    if (first < dhk::Q) ++accepted;
    if (second < dhk::Q && accepted < dhk::N) ++accepted;
  }
  return accepted;
}

class EntropyErrorTest {
 public:
  EntropyErrorTest(int argc, char** argv)
      : bench("top_entropy_errors", argc, argv, WATCHDOG),
        tb_checks(bench.tb_checks),
        sw(bench),
        jobs(bench, sw),
        signals(bench.context()),
        stores(signals),
        forcing(signals),
        state(signals) {
    home[0] = model_key(DHK_PSET_768, 0xE770);
    home[1] = model_key(DHK_PSET_512, 0xE771);
    home[2] = model_key(DHK_PSET_1024, 0xE772);
    home[3] = model_key(DHK_PSET_768, 0xE773);
    for (int pset = 0; pset < 3; ++pset) peer[size_t(pset)] = model_key(pset, 0xE780u + uint64_t(pset));
    std::string seq = signals.outermost_scope({"o_unit_en", "o_ring_hold", "o_rand_alloc", "o_sweep_busy"});
    alloc = signals.find(seq, "o_rand_alloc");
    xof_coef_valid = signals.find(forcing.xof_scope, "o_coef_valid");
    underflow = signals.find(forcing.rng_scope, "o_rng_underflow");
    limit = signals.find(forcing.xof_scope, "o_limit");
    bench.monitors.push_back([this] { watch(); });
  }

  Bench bench;
  long& tb_checks;
  Software sw;
  Jobs jobs;
  Signals signals;
  KeyslotImage stores;
  Forcing forcing;
  WorkingState state;
  std::array<ModelKey, 4> home;
  std::array<ModelKey, 3> peer;
  SignalRef alloc, xof_coef_valid, underflow, limit;

  // FORCE TRIGGER
  // The force is applied when the job has made `force_at` CBD draws (RNG) or streamed
  // `force_at` A-hat coefficients (XOF), and is held until the record.
  bool armed = false;
  Fault armed_fault = Fault::RNG;
  long force_at = 0;
  long events = 0;
  uint64_t forced_cycle = 0;
  long bank_words_at_force = 0;
  long assertions_at_force = 0;

  // First rise of the unit flag of the fault in the job
  Fault watching = Fault::RNG;
  bool flag_before = false;
  uint64_t flag_cycle = 0;

  void watch() {
    if (!bench.top->i_rst_n) return;
    bool flag = (watching == Fault::RNG ? underflow.value() : limit.value()) != 0;
    if (flag && !flag_before && !flag_cycle) flag_cycle = bench.cycle;
    flag_before = flag;
    if (!armed) return;
    bool event = armed_fault == Fault::RNG ? (alloc.value() & 1u) != 0 : xof_coef_valid.value() != 0;
    if (event) ++events;
    if (events < force_at) return;
    if (armed_fault == Fault::RNG) {
      forcing.reject_chunks(true);
    } else {
      forcing.raise_candidates(true);
    }
    forced_cycle = bench.cycle;
    bank_words_at_force = state.bank_words();
    assertions_at_force = long(bench.context()->errorCount());
    armed = false;
  }

  void start() {
    bench.begin_case("sweep_and_import");
    forcing.release();
    sw.power_up_and_configure();
    TB_CHECK(stores.found(), "keyslot stores not found among the public signals");
    TB_CHECK(forcing.found(), "forceable chunk buses or candidates not found (dhk_rng '%s', dhk_xof '%s')",
             forcing.rng_scope.c_str(), forcing.xof_scope.c_str());
    TB_CHECK(state.found(), "working state not found:%s", state.missing().c_str());
    TB_CHECK(alloc.found() && xof_coef_valid.found() && underflow.found() && limit.found(),
             "o_rand_alloc of dhk_seq, or o_coef_valid or o_limit of dhk_xof, or o_rng_underflow of dhk_rng not found");
    restore_home();
    for (int s = 0; s < 4; ++s) {
      std::string why = slot_matches_key(stores.slot(s), home[size_t(s)]);
      TB_CHECK(why.empty(), "slot %d after its IMPORT: %s", s, why.c_str());
    }
  }

  void restore_home() {
    for (int s = 0; s < 4; ++s) {
      if (slot_matches_key(stores.slot(s), home[size_t(s)]).empty()) continue;
      jobs.import_ok(home[size_t(s)].pset, s, home[size_t(s)].pair.dk);
    }
  }

  void wait_settled() {
    bench.wait_for([&] { return (sw.status() & DHK_STATUS_BUSY_MASK) == 0 && !stores.zeroize_busy(); }, 20000,
                   "engine idle");
  }

  static int decaps_slot(int pset) { return pset == DHK_PSET_768 ? 0 : pset == DHK_PSET_512 ? 1 : 2; }

  Descriptor make_job(const ErrorCase& c, Bytes& expected_k) {
    Descriptor d;
    d.pset = uint32_t(c.pset);
    d.tag = uint16_t(0xE000 + jobs.next_tag());
    dhk::Params p = dhk::params(c.pset);
    switch (c.op) {
      case Op::KEYGEN:
        d.opcode = DHK_OP_KEYGEN;
        d.slot = KEYGEN_SLOT;
        d.out_addr = OUT_AREA;
        bench.mem->write_bytes(d.out_addr, Bytes(p.ek_bytes, 0xA5));
        break;
      case Op::ENCAPS:
        d.opcode = DHK_OP_ENCAPS;
        d.in_addr = DK_AREA;
        d.out_addr = OUT_AREA + 0x10000;
        d.key_addr = K_AREA;
        bench.mem->write_bytes(d.in_addr, peer[size_t(c.pset)].pair.ek);
        bench.mem->write_bytes(d.out_addr, Bytes(p.ct_bytes, 0xA5));
        bench.mem->write_bytes(d.key_addr, Bytes(32, 0x5A));
        break;
      case Op::DECAPS: {
        d.opcode = DHK_OP_DECAPS;
        d.slot = uint32_t(decaps_slot(c.pset));
        Bytes m = random_bytes(jobs.rng(), 32);
        dhk::EncapsResult encapsulated = dhk::mlkem_encaps(c.pset, home[d.slot].pair.ek, m.data());
        expected_k = encapsulated.K;
        d.in_addr = CT_AREA;
        d.key_addr = K_AREA + 0x100;
        bench.mem->write_bytes(d.in_addr, encapsulated.c);
        bench.mem->write_bytes(d.key_addr, Bytes(32, 0x5A));
        break;
      }
    }
    return d;
  }

  static long entropy_words(Op op) {
    if (op == Op::KEYGEN) return long(seed_job_words(2));
    if (op == Op::ENCAPS) return long(seed_job_words(1));
    return long(RESEED_WORDS);
  }

  // rho of the matrix the job expands
  Bytes job_rho(const ErrorCase& c, const Descriptor& d, size_t words_before) const {
    const Bytes* ek = nullptr;
    dhk::KeyPair generated;
    if (c.op == Op::KEYGEN) {
      std::vector<Bytes> seeds = draw_seeds(bench.entropy->taken(), words_before, 2).seeds;
      generated = dhk::mlkem_keygen(c.pset, seeds[0].data(), seeds[1].data());
      ek = &generated.ek;
    } else if (c.op == Op::ENCAPS) {
      ek = &peer[size_t(c.pset)].pair.ek;
    } else {
      ek = &home[d.slot].pair.ek;
    }
    return Bytes(ek->end() - 32, ek->end());
  }

  // THE CASE
  void run(const ErrorCase& c) {
    bench.begin_case(c.name());
    Descriptor d = forced_job(c, c.name());
    next_job(c, d);
  }

  // Neither ENCAPS nor IMPORT issues RHO. Each forced ENCAPS here follows an XOF_LIMIT job and
  // must report a limit of its own.
  void run_held(const ErrorCase& c) {
    std::string name = c.name();
    bench.begin_case(name);
    forced_job(c, name + " first");
    forced_job(c, name + " second");

    // IMPORT between two limits
    std::string what = name + " import";
    wait_settled();
    const ModelKey& key = home[KEYGEN_SLOT];
    jobs.import_ok(key.pset, KEYGEN_SLOT, key.pair.dk);
    wait_settled();
    std::string why = slot_matches_key(stores.slot(KEYGEN_SLOT), key);
    TB_CHECK(why.empty(), "%s: slot %d against the model key: %s", what.c_str(), KEYGEN_SLOT, why.c_str());

    Descriptor d = forced_job(c, name + " after import");
    next_job(c, d);
  }

  Descriptor forced_job(const ErrorCase& c, const std::string& name) {
    const char* what = name.c_str();
    restore_home();
    wait_settled();
    sw.clear_irq();
    const int k = dhk::params(c.pset).k;

    Bytes expected_k;
    Descriptor d = make_job(c, expected_k);
    std::array<SlotImage, 4> before = stores.all();
    bench.mem->clear_written();
    size_t log_before = bench.mem->write_log().size();
    size_t offers_before = bench.keybus->offers().size();
    size_t words_before = bench.entropy->taken().size();

    // Mid-compute: after the first k polynomials of CBD draws, or half of the A-hat entries
    armed_fault = c.fault;
    watching = c.fault;
    flag_cycle = 0;
    force_at = c.fault == Fault::RNG ? long(dhk::N) * k : long(dhk::N) * (k * k / 2);
    events = 0;
    forced_cycle = 0;
    bank_words_at_force = 0;
    long assertions_before = long(bench.context()->errorCount());
    assertions_at_force = assertions_before;
    armed = true;

    uint16_t number = sw.post(d);
    uint64_t doorbell = sw.doorbell();
    bool ended = sw.wait_irq(JOB_LIMIT, "interrupt after the forced job");
    uint64_t irq_cycle = bench.cycle;
    armed = false;
    uint32_t irq = bench.read(DHK_REG_IRQ_STATUS);
    std::vector<Record> records = sw.collect();
    sw.clear_irq();
    forcing.release();

    std::string live = state.live_registers();
    long bank_words = state.bank_words();
    std::printf("%s: force at cycle %lu of the job (%s event %ld), record at cycle %lu\n", what,
                (unsigned long)(forced_cycle ? forced_cycle - doorbell : 0),
                c.fault == Fault::RNG ? "CBD draw" : "A-hat coefficient", force_at,
                (unsigned long)(irq_cycle - doorbell));
    std::printf("%s: %s rose at cycle %lu of the job\n", what, c.fault == Fault::RNG ? "o_rng_underflow" : "o_limit",
                (unsigned long)(flag_cycle ? flag_cycle - doorbell : 0));
    std::printf("%s: RTL assertion failures in the job, %ld before the force and %ld after it\n", what,
                assertions_at_force - assertions_before, long(bench.context()->errorCount()) - assertions_at_force);

    // Record
    TB_CHECK(ended && forced_cycle != 0, "%s: the force point was not reached before the job ended (%ld of %ld events)",
             what, events, force_at);
    TB_CHECK(records.size() == 1, "%s: %zu records, expected one", what, records.size());
    if (!records.empty()) {
      const Record& r = records.front();
      TB_CHECK(r.status == c.status(), "%s: status %s, expected %s", what, status_name(r.status),
               status_name(c.status()));
      TB_CHECK(r.seq == number && r.tag == d.tag && r.opcode == d.opcode && r.slot == d.slot && r.reserved_zero,
               "%s: record fields seq %u tag 0x%x opcode %u slot %u", what, r.seq, r.tag, r.opcode, r.slot);
    }
    TB_CHECK(irq == (DHK_IRQ_DONE_MASK | DHK_IRQ_ERROR_MASK), "%s: IRQ_STATUS 0x%x, expected DONE and ERROR", what,
             irq);

    // Entropy, all of it in the load phase
    long taken = long(bench.entropy->taken().size() - words_before);
    TB_CHECK(taken == entropy_words(c.op), "%s: %ld entropy words taken, expected %ld", what, taken,
             entropy_words(c.op));

    // XOF premise from the model: with the force, no A-hat entry reaches 256 values in five blocks
    if (c.fault == Fault::XOF) {
      Bytes rho = job_rho(c, d, words_before);
      int shortest = dhk::N, longest = 0;
      for (int i = 0; i < k; ++i) {
        for (int j = 0; j < k; ++j) {
          int forced = accepted_candidates(rho, i, j, XOF_FORCE);
          dhk::Poly unused;
          bool model_full = dhk::sample_ntt(rho.data(), uint8_t(j), uint8_t(i), unused);
          TB_CHECK((accepted_candidates(rho, i, j, 0) == dhk::N) == model_full,
                   "%s: candidate count of A-hat[%d][%d] disagrees with the model's SampleNTT", what, i, j);
          shortest = std::min(shortest, forced);
          longest = std::max(longest, forced);
        }
      }
      TB_CHECK(longest < dhk::N, "%s: a forced A-hat entry still reaches 256 values (%d)", what, longest);
      std::printf("%s: forced SampleNTT accepts %d to %d values per entry\n", what, shortest, longest);
    }

    // Nothing written but the record, and no offer
    wait_settled();
    for (const auto& txn : job_writes(bench, sw, log_before)) {
      TB_CHECK(false, "%s: write burst at 0x%08x under %s", what, txn.addr, status_name(c.status()));
    }
    if (d.key_addr) {
      TB_CHECK(bench.mem->written_in(d.key_addr, 32) == 0, "%s: %zu bytes of K written", what,
               bench.mem->written_in(d.key_addr, 32));
    }
    TB_CHECK(bench.keybus->offers().size() == offers_before, "%s: key-bus offer under %s", what,
             status_name(c.status()));

    // Working state
    TB_CHECK(bank_words_at_force > 0, "%s: the banks held no data when the force was applied", what);
    TB_CHECK(bank_words == 0, "%s: %ld bank words not zero at the record", what, bank_words);
    TB_CHECK(live.empty(), "%s: not zero at the record:%s", what, live.c_str());

    // Slots
    std::array<SlotImage, 4> after = stores.all();
    for (int s = 0; s < 4; ++s) {
      std::string why;
      if (c.op == Op::KEYGEN && s == KEYGEN_SLOT) {
        bool zero = after[size_t(s)].all_zero() && !after[size_t(s)].valid && after[size_t(s)].policy == 0;
        TB_CHECK(zero, "%s: KEYGEN target slot %d not zeroized and empty: %s", what, s,
                 after[size_t(s)].census().c_str());
        continue;
      }
      bool used = c.op == Op::DECAPS && s == int(d.slot);
      why = slot_same(before[size_t(s)], after[size_t(s)], used);
      if (why.empty() && used) why = slot_matches_key(after[size_t(s)], home[size_t(s)]);
      TB_CHECK(why.empty(), "%s: slot %d not intact: %s", what, s, why.c_str());
    }
    uint32_t st = sw.status();
    for (int s = 0; s < 4; ++s) {
      TB_CHECK((DHK_FIELD(st, STATUS_SLOT_VALID) >> s & 1u) == uint32_t(after[size_t(s)].valid),
               "%s: STATUS.SLOT_VALID bit %d differs from the slot", what, s);
    }
    return d;
  }

  // The same job again, unforced, against the model.
  void next_job(const ErrorCase& c, Descriptor d) {
    std::string name = c.name() + " next job";
    const char* what = name.c_str();
    dhk::Params p = dhk::params(c.pset);
    d.tag = uint16_t(0xE000 + jobs.next_tag());
    if (c.op == Op::DECAPS) {
      jobs.decaps_fresh(c.pset, int(d.slot), home[d.slot], what);
      return;
    }
    if (d.out_addr) bench.mem->write_bytes(d.out_addr, Bytes(c.op == Op::KEYGEN ? p.ek_bytes : p.ct_bytes, 0xA5));
    if (d.key_addr) bench.mem->write_bytes(d.key_addr, Bytes(32, 0x5A));
    size_t words_before = bench.entropy->taken().size();
    JobResult result = sw.run(d, JOB_LIMIT);
    TB_CHECK(result.completed && result.record.status == DHK_ST_OK, "%s: status %s", what,
             status_name(result.record.status));
    if (c.op == Op::ENCAPS) {
      Bytes m = draw_seeds(bench.entropy->taken(), words_before, 1).seeds[0];
      dhk::EncapsResult expected = dhk::mlkem_encaps(c.pset, peer[size_t(c.pset)].pair.ek, m.data());
      TB_CHECK(bench.mem->read_bytes(d.out_addr, p.ct_bytes) == expected.c, "%s: c differs from the model", what);
      TB_CHECK(bench.mem->read_bytes(d.key_addr, 32) == expected.K, "%s: K differs from the model", what);
      return;
    }
    std::vector<Bytes> seeds = draw_seeds(bench.entropy->taken(), words_before, 2).seeds;
    ModelKey generated;
    generated.pset = c.pset;
    generated.d = seeds[0];
    generated.z = seeds[1];
    generated.pair = dhk::mlkem_keygen(c.pset, seeds[0].data(), seeds[1].data());
    TB_CHECK(bench.mem->read_bytes(d.out_addr, p.ek_bytes) == generated.pair.ek, "%s: ek differs from the model", what);
    wait_settled();
    std::string why = slot_matches_key(stores.slot(KEYGEN_SLOT), generated);
    TB_CHECK(why.empty(), "%s: slot %d against the model key: %s", what, KEYGEN_SLOT, why.c_str());
  }
};

std::vector<ErrorCase> cases() {
  std::vector<ErrorCase> out;
  for (int pset : {DHK_PSET_768, DHK_PSET_512, DHK_PSET_1024}) {
    for (Fault fault : {Fault::RNG, Fault::XOF}) {
      for (Op op : {Op::KEYGEN, Op::ENCAPS, Op::DECAPS}) out.push_back({fault, op, pset});
    }
  }
  out.push_back({Fault::XOF, Op::ENCAPS, DHK_PSET_768, true});
  return out;
}

}  // namespace

TOP_TEST(top_entropy_errors) {
  EntropyErrorTest test(argc, argv);
  std::vector<ErrorCase> list = select_cases(cases(), argc, argv);
  std::vector<std::string> names = {"sweep_and_import"};
  for (const ErrorCase& c : list) names.push_back(c.name());
  tb::plan_cases("top_entropy_errors", names);
  test.start();
  for (const ErrorCase& c : list) {
    if (c.held) {
      test.run_held(c);
    } else {
      test.run(c);
    }
  }
  return test.bench.finish();
}
