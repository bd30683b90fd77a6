#include <cstdint>
#include <cstdio>
#include <vector>

#include "../top_bench.h"
#include "../top_entropy.h"
#include "../top_jobs.h"
#include "../top_keys.h"
#include "../top_software.h"

namespace {

using namespace top;

constexpr uint64_t WATCHDOG = 2000000;
constexpr int PSET = DHK_PSET_768;
constexpr uint64_t JOB_LIMIT = 80000;
constexpr uint32_t SHORT_TIMEOUT = 300;

using Mode = KeyBusSink::Mode;

class KeyBusTest {
 public:
  KeyBusTest(int argc, char** argv)
      : bench("top_keybus", argc, argv, WATCHDOG), tb_checks(bench.tb_checks), sw(bench), jobs(bench, sw) {
    key_bus = model_key(PSET, 0xCAFE1);
    key_memory = model_key(PSET, 0xCAFE2);
  }

  Bench bench;
  long& tb_checks;
  Software sw;
  Jobs jobs;
  ModelKey key_bus;
  ModelKey key_memory;

  void start() {
    sw.power_up_and_configure();
    jobs.import_ok(PSET, 0, key_bus.pair.dk, DHK_POLICY_KEYBUS);
    jobs.import_ok(PSET, 1, key_memory.pair.dk, DHK_POLICY_MEMORY);
    uint32_t status = sw.status();
    TB_CHECK(DHK_FIELD(status, STATUS_SLOT_VALID) == 3 && DHK_FIELD(status, STATUS_SLOT_POLICY) == 1,
             "STATUS 0x%08x after IMPORT with key-bus and memory policies", status);
  }

  // Fills a DECAPS descriptor and its c for the slot, and returns the expected K.
  Bytes prepare_decaps(int slot, const ModelKey& key, Descriptor& desc) {
    Bytes m = random_bytes(jobs.rng(), 32);
    dhk::EncapsResult encapsulated = dhk::mlkem_encaps(PSET, key.pair.ek, m.data());
    desc = Descriptor{};
    desc.opcode = DHK_OP_DECAPS;
    desc.pset = PSET;
    desc.slot = uint32_t(slot);
    desc.tag = uint16_t(0xB000 + jobs.next_tag());
    desc.in_addr = CT_AREA + 0x1000u * uint32_t(desc.tag % 32);
    desc.key_addr = K_AREA + 32u * uint32_t(desc.tag % 256);
    bench.mem->write_bytes(desc.in_addr, encapsulated.c);
    bench.mem->write_bytes(desc.key_addr, Bytes(32, 0x77));
    return encapsulated.K;
  }

  // DECAPS under the key-bus policy: one offer with the model K and the job tag, nothing in memory.
  void decaps_on_bus(int slot, const ModelKey& key, Mode mode, uint32_t expected_status, const char* what,
                     int ready_after = 0) {
    bench.keybus->mode = mode;
    bench.keybus->ready_after = ready_after;
    Descriptor desc;
    Bytes expected = prepare_decaps(slot, key, desc);
    size_t offers_before = bench.keybus->offers().size();
    bench.mem->clear_written();
    JobResult result = sw.run(desc, JOB_LIMIT);
    TB_CHECK(result.completed && result.record.status == expected_status, "%s: status %s, expected %s", what,
             status_name(result.record.status), status_name(expected_status));
    TB_CHECK(bench.mem->written_in(desc.key_addr, 32) == 0, "%s: K written to memory under the key-bus policy", what);
    const auto& offers = bench.keybus->offers();
    TB_CHECK(offers.size() == offers_before + 1, "%s: %zu offers, expected one", what, offers.size() - offers_before);
    if (offers.size() != offers_before + 1) return;
    const KeyOffer& offer = offers.back();
    TB_CHECK(offer.key == expected && offer.tag == desc.tag, "%s: offered K or tag 0x%x differs from the model", what,
             offer.tag);
    TB_CHECK(offer.end <= result.irq_cycle, "%s: record written before the offer ended", what);
    bool taken_expected = expected_status == DHK_ST_OK;
    TB_CHECK(offer.taken == taken_expected, "%s: offer taken %d", what, offer.taken);
    if (mode == Mode::ALWAYS) TB_CHECK(offer.end - offer.start == 1, "%s: not taken in its first cycle", what);
    if (mode == Mode::AFTER) {
      TB_CHECK(offer.end - offer.start == uint64_t(ready_after) + 1, "%s: offer lasted %lu cycles", what,
               (unsigned long)(offer.end - offer.start));
    }
  }

  void delivery() {
    bench.begin_case("ready_always");
    decaps_on_bus(0, key_bus, Mode::ALWAYS, DHK_ST_OK, "ready always");
    bench.begin_case("ready_random");
    bench.keybus->ready_percent = 20;
    for (int i = 0; i < 3; ++i) decaps_on_bus(0, key_bus, Mode::RANDOM, DHK_ST_OK, "random ready");
  }

  // TIMEOUT
  void timeout() {
    bench.begin_case("timeout_ready_last_cycle");
    bench.write_ok(DHK_REG_KEYBUS_TIMEOUT, SHORT_TIMEOUT);
    decaps_on_bus(0, key_bus, Mode::AFTER, DHK_ST_OK, "ready in the last cycle", int(SHORT_TIMEOUT) - 1);

    bench.begin_case("timeout_ready_low");
    decaps_on_bus(0, key_bus, Mode::NEVER, DHK_ST_KEYBUS_TIMEOUT, "ready held low");
    const KeyOffer& offer = bench.keybus->offers().back();
    TB_CHECK(offer.end - offer.start == SHORT_TIMEOUT, "withdrawn offer lasted %lu cycles, timeout %u",
             (unsigned long)(offer.end - offer.start), SHORT_TIMEOUT);
    bench.begin_case("job_after_timeout");
    decaps_on_bus(0, key_bus, Mode::ALWAYS, DHK_ST_OK, "job after a timeout");

    // A timeout of zero counts as one
    bench.begin_case("timeout_zero");
    bench.write_ok(DHK_REG_KEYBUS_TIMEOUT, 0);
    decaps_on_bus(0, key_bus, Mode::NEVER, DHK_ST_KEYBUS_TIMEOUT, "timeout of zero");
    TB_CHECK(bench.keybus->offers().back().end - bench.keybus->offers().back().start == 1,
             "offer with a timeout of zero lasted more than one cycle");
    bench.write_ok(DHK_REG_KEYBUS_TIMEOUT, DHK_KEYBUS_TIMEOUT_RESET);
    decaps_on_bus(0, key_bus, Mode::ALWAYS, DHK_ST_OK, "job after a timeout of zero");
  }

  // ABORT AND SOFT RESET DURING THE OFFER
  void stop_during_offer(bool soft) {
    bench.begin_case(soft ? "soft_reset_during_offer" : "abort_during_offer");
    const char* what = soft ? "soft reset during the offer" : "abort during the offer";
    bench.keybus->mode = Mode::NEVER;
    Descriptor desc;
    prepare_decaps(0, key_bus, desc);
    size_t offers_before = bench.keybus->offers().size();
    uint16_t number = sw.post(desc);
    sw.doorbell();
    bench.wait_for([&] { return bench.keybus->offering(); }, JOB_LIMIT, "key-bus offer");
    bench.ticks(50);
    bench.write_ok(DHK_REG_CTRL, soft ? DHK_CTRL_SOFT_RESET_MASK : DHK_CTRL_ABORT_MASK);
    bench.wait_for([&] { return !bench.keybus->offering(); }, 5000, "withdrawal of the offer");
    TB_CHECK(bench.keybus->offers().size() == offers_before + 1 && !bench.keybus->offers().back().taken,
             "%s: offer not withdrawn", what);
    if (soft) {
      bench.wait_for([&] { return (sw.status() & DHK_STATUS_BUSY_MASK) == 0; }, 20000, "end of the soft reset");
      TB_CHECK(bench.read(DHK_REG_COMP_COUNT) == 0, "%s: COMP_COUNT not zero", what);
      sw.forget_counts();
    } else {
      sw.wait_irq(20000, "ABORTED record");
      std::vector<Record> records = sw.collect();
      TB_CHECK(records.size() == 1 && records[0].status == DHK_ST_ABORTED && records[0].seq == number &&
                   records[0].tag == desc.tag,
               "%s: record", what);
    }
    sw.clear_irq();
    TB_CHECK(bench.mem->written_in(desc.key_addr, 32) == 0, "%s: K written to memory", what);
    TB_CHECK((sw.slot_valid() & 1u) == 1u, "%s: slot 0 lost its key", what);
    decaps_on_bus(0, key_bus, Mode::ALWAYS, DHK_ST_OK, soft ? "job after a soft reset" : "job after an abort");
  }

  // ENCAPS WITH THE KEY-BUS POLICY
  void encaps() {
    bench.begin_case("encaps_keybus");
    bench.keybus->mode = Mode::ALWAYS;
    Descriptor desc;
    desc.opcode = DHK_OP_ENCAPS;
    desc.pset = PSET;
    desc.policy = DHK_POLICY_KEYBUS;
    desc.tag = 0xE001;
    desc.in_addr = DK_AREA + 0x20000;
    desc.out_addr = OUT_AREA;
    desc.key_addr = K_AREA + 0x4000;
    bench.mem->write_bytes(desc.in_addr, key_memory.pair.ek);
    bench.mem->write_bytes(desc.out_addr, Bytes(dhk::params(PSET).ct_bytes, 0));
    bench.mem->clear_written();
    size_t words_before = bench.entropy->taken().size();
    size_t offers_before = bench.keybus->offers().size();
    JobResult result = sw.run(desc, JOB_LIMIT);
    TB_CHECK(result.completed && result.record.status == DHK_ST_OK, "ENCAPS: status %s",
             status_name(result.record.status));
    TB_CHECK(result.entropy_words == long(seed_job_words(1)), "ENCAPS took %ld entropy words", result.entropy_words);
    Bytes m = draw_seeds(bench.entropy->taken(), words_before, 1).seeds[0];
    dhk::EncapsResult expected = dhk::mlkem_encaps(PSET, key_memory.pair.ek, m.data());
    Bytes c = bench.mem->read_bytes(desc.out_addr, expected.c.size());
    TB_CHECK(c == expected.c, "ENCAPS: c differs from the model");
    Bytes ossl_k;
    TB_CHECK(openssl_decaps(PSET, key_memory.pair.dk, c, ossl_k) && ossl_k == expected.K,
             "ENCAPS: OpenSSL decapsulates c to another K");
    const auto& offers = bench.keybus->offers();
    TB_CHECK(offers.size() == offers_before + 1 && offers.back().key == expected.K && offers.back().tag == desc.tag,
             "ENCAPS: K on the key bus differs from the model");
    TB_CHECK(bench.mem->written_in(desc.key_addr, 32) == 0, "ENCAPS: K written to memory under the key-bus policy");
  }

  // KEYGEN WITH THE KEY-BUS POLICY
  void keygen() {
    bench.begin_case("keygen_keybus");
    Descriptor desc;
    desc.opcode = DHK_OP_KEYGEN;
    desc.pset = PSET;
    desc.slot = 2;
    desc.policy = DHK_POLICY_KEYBUS;
    desc.tag = 0xD001;
    desc.out_addr = OUT_AREA + 0x10000;
    size_t words_before = bench.entropy->taken().size();
    JobResult result = sw.run(desc, JOB_LIMIT);
    TB_CHECK(result.completed && result.record.status == DHK_ST_OK, "KEYGEN: status %s",
             status_name(result.record.status));
    TB_CHECK(result.entropy_words == long(seed_job_words(2)), "KEYGEN took %ld entropy words", result.entropy_words);
    std::vector<Bytes> seeds = draw_seeds(bench.entropy->taken(), words_before, 2).seeds;
    dhk::KeyPair expected = dhk::mlkem_keygen(PSET, seeds[0].data(), seeds[1].data());
    Bytes ek = bench.mem->read_bytes(desc.out_addr, expected.ek.size());
    TB_CHECK(ek == expected.ek, "KEYGEN: ek differs from the model");
    uint32_t status = sw.status();
    TB_CHECK((DHK_FIELD(status, STATUS_SLOT_VALID) & 4u) && (DHK_FIELD(status, STATUS_SLOT_POLICY) & 4u),
             "KEYGEN: slot 2 not valid with the key-bus policy (STATUS 0x%08x)", status);

    // OpenSSL encapsulates to the new ek, and the engine decapsulates on the key bus
    bench.begin_case("decaps_generated_key");
    Bytes c, k;
    if (openssl_encaps(PSET, ek, c, k)) {
      Descriptor decaps;
      decaps.opcode = DHK_OP_DECAPS;
      decaps.pset = PSET;
      decaps.slot = 2;
      decaps.tag = 0xD002;
      decaps.in_addr = CT_AREA + 0x30000;
      decaps.key_addr = K_AREA + 0x5000;
      bench.mem->write_bytes(decaps.in_addr, c);
      size_t offers_before = bench.keybus->offers().size();
      bench.keybus->mode = Mode::ALWAYS;
      JobResult decapsulated = sw.run(decaps, JOB_LIMIT);
      TB_CHECK(decapsulated.record.status == DHK_ST_OK && bench.keybus->offers().size() == offers_before + 1 &&
                   bench.keybus->offers().back().key == k,
               "DECAPS with the generated key: K differs from OpenSSL");
    } else {
      TB_CHECK(false, "KEYGEN: OpenSSL refuses the ek");
    }
  }

  // KEY-BUS LOCK
  // Only i_rst_n clears the lock, so this runs last.
  void lock() {
    bench.begin_case("lock");
    bench.write_ok(DHK_REG_KEYBUS_LOCK, 1);
    bench.write_ok(DHK_REG_KEYBUS_LOCK, 0);
    TB_CHECK(bench.read(DHK_REG_KEYBUS_LOCK) == 1, "KEYBUS_LOCK cleared by writing 0");
    decaps_on_bus(1, key_memory, Mode::ALWAYS, DHK_ST_OK, "memory-policy slot under KEYBUS_LOCK");
    TB_CHECK((DHK_FIELD(sw.status(), STATUS_SLOT_POLICY) & 2u) == 0, "KEYBUS_LOCK changed the stored policy");

    // IMPORT under the lock stores the key-bus policy
    jobs.import_ok(PSET, 3, key_memory.pair.dk, DHK_POLICY_MEMORY);
    TB_CHECK(DHK_FIELD(sw.status(), STATUS_SLOT_POLICY) & 8u, "IMPORT under KEYBUS_LOCK stored the memory policy");

    bench.write_ok(DHK_REG_CTRL, DHK_CTRL_SOFT_RESET_MASK);
    bench.wait_for([&] { return (sw.status() & DHK_STATUS_BUSY_MASK) == 0; }, 20000, "end of the soft reset");
    sw.forget_counts();
    TB_CHECK(bench.read(DHK_REG_KEYBUS_LOCK) == 1, "soft reset cleared KEYBUS_LOCK");
    bench.reset(8);
    sw.wait_sweep();
    TB_CHECK(bench.read(DHK_REG_KEYBUS_LOCK) == 0, "KEYBUS_LOCK survived i_rst_n");
  }
};

}  // namespace

TOP_TEST(top_keybus) {
  KeyBusTest test(argc, argv);
  test.bench.plan({"sweep_and_import", "ready_always", "ready_random", "timeout_ready_last_cycle", "timeout_ready_low",
                   "job_after_timeout", "timeout_zero", "abort_during_offer", "soft_reset_during_offer",
                   "encaps_keybus", "keygen_keybus", "decaps_generated_key", "lock"});
  test.bench.begin_case("sweep_and_import");
  test.start();
  test.delivery();
  test.timeout();
  test.stop_during_offer(false);
  test.stop_during_offer(true);
  test.encaps();
  test.keygen();
  test.lock();
  return test.bench.finish();
}
