#include <array>
#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "../top_bench.h"
#include "../top_jobs.h"
#include "../top_keys.h"
#include "../top_keyslot.h"
#include "../top_ops.h"
#include "../top_probe.h"
#include "../top_software.h"

namespace {

using namespace top;

constexpr uint64_t WATCHDOG = 300000;
constexpr uint32_t EK_OUT = 0x00400000;
constexpr uint32_t C_ADDR = 0x00200000;
constexpr uint32_t K_ADDR = 0x00300000;

struct HeldKey {
  int pset;
  uint32_t policy;
  ModelKey key;
};

class ZeroizeTest {
 public:
  ZeroizeTest(int argc, char** argv)
      : bench("top_zeroize", argc, argv, WATCHDOG),
        tb_checks(bench.tb_checks),
        sw(bench),
        jobs(bench, sw),
        signals(bench.context()),
        stores(signals) {}

  Bench bench;
  long& tb_checks;
  Software sw;
  Jobs jobs;
  Signals signals;
  KeyslotImage stores;
  std::vector<HeldKey> slots;
  uint16_t tag = 0x3000;

  // Three imported keys of every size and policy, and one generated key.
  void start() {
    sw.power_up_and_configure();
    TB_CHECK(stores.found(), "keyslot stores or slot flags not found under '%s'", stores.scope().c_str());

    slots = {{DHK_PSET_512, DHK_POLICY_MEMORY, model_key(DHK_PSET_512, 0x2E0)},
             {DHK_PSET_768, DHK_POLICY_KEYBUS, model_key(DHK_PSET_768, 0x2E1)},
             {DHK_PSET_1024, DHK_POLICY_MEMORY, model_key(DHK_PSET_1024, 0x2E2)},
             {DHK_PSET_768, DHK_POLICY_MEMORY, ModelKey{}}};
    for (int slot = 0; slot < 3; ++slot) {
      jobs.import_ok(slots[size_t(slot)].pset, slot, slots[size_t(slot)].key.pair.dk, slots[size_t(slot)].policy);
    }

    Descriptor desc;
    desc.opcode = DHK_OP_KEYGEN;
    desc.pset = DHK_PSET_768;
    desc.slot = 3;
    desc.tag = tag++;
    desc.out_addr = EK_OUT;
    JobResult result = sw.run(desc);
    TB_CHECK(result.completed && result.record.status == DHK_ST_OK, "KEYGEN into slot 3: status %s",
             status_name(result.record.status));
    uint32_t status = sw.status();
    TB_CHECK(DHK_FIELD(status, STATUS_SLOT_VALID) == 0xF && DHK_FIELD(status, STATUS_SLOT_POLICY) == 0x2,
             "STATUS 0x%08x after filling the four slots", status);
  }

  JobResult zeroize_job(int slot, const char* name, size_t& writes, size_t& offers, long& words) {
    Descriptor desc;
    desc.opcode = DHK_OP_ZEROIZE;
    desc.slot = uint32_t(slot);
    desc.tag = tag++;
    size_t log_before = bench.mem->write_log().size();
    size_t offers_before = bench.keybus->offers().size();
    JobResult result = sw.run(desc);
    TB_CHECK(result.completed && result.record.status == DHK_ST_OK, "%s: ZEROIZE status %s", name,
             status_name(result.record.status));
    writes = job_writes(bench, sw, log_before).size();
    offers = bench.keybus->offers().size() - offers_before;
    words = result.entropy_words;
    return result;
  }

  using Images = std::array<SlotImage, KEYSLOTS>;

  void check_others(const Images& before, const Images& after, int slot, const char* name) {
    for (int other = 0; other < KEYSLOTS; ++other) {
      if (other == slot) continue;
      TB_CHECK(before[size_t(other)].same_storage(after[size_t(other)]), "%s: storage words of slot %d changed", name,
               other);
    }
  }

  // ZEROIZE of a slot that holds a key.
  void zeroize_valid(int slot, const std::string& what) {
    const char* name = what.c_str();
    Images before = stores.all();
    SlotImage::Count held = before[size_t(slot)].nonzero();
    TB_CHECK(held.secret > 0 && held.pub > 0 && held.z > 0,
             "%s: slot %d holds %zu s-hat, %zu public and %zu z words that are not zero before ZEROIZE, so the "
             "store probes do not see the key",
             name, slot, held.secret, held.pub, held.z);
    uint32_t status_before = sw.status();

    size_t writes = 0, offers = 0;
    long words = 0;
    JobResult result = zeroize_job(slot, name, writes, offers, words);
    std::printf("%s: ZEROIZE of slot %d took %lu cycles\n", name, slot, (unsigned long)result.cycles);
    TB_CHECK(writes == 0 && offers == 0 && words == 0,
             "%s: ZEROIZE made %zu write bursts besides its record, %zu key-bus offers and took %ld entropy words",
             name, writes, offers, words);

    Images after = stores.all();
    SlotImage::Count left = after[size_t(slot)].nonzero();
    TB_CHECK(left.total() == 0, "%s: %zu s-hat, %zu public and %zu z words of slot %d are not zero", name,
             left.secret, left.pub, left.z, slot);
    std::printf("%s: %zu of the 24 spare words past H(ek) in region %d are not zero\n", name,
                after[size_t(slot)].spare_nonzero(), slot);
    check_others(before, after, slot, name);

    uint32_t status = sw.status();
    uint32_t mask = ~(1u << slot) & 0xF;
    TB_CHECK((DHK_FIELD(status, STATUS_SLOT_VALID) >> slot & 1u) == 0 &&
                 (DHK_FIELD(status, STATUS_SLOT_POLICY) >> slot & 1u) == 0,
             "%s: STATUS 0x%08x keeps the valid or policy bit of slot %d", name, status, slot);
    TB_CHECK((DHK_FIELD(status, STATUS_SLOT_VALID) & mask) == (DHK_FIELD(status_before, STATUS_SLOT_VALID) & mask) &&
                 (DHK_FIELD(status, STATUS_SLOT_POLICY) & mask) ==
                     (DHK_FIELD(status_before, STATUS_SLOT_POLICY) & mask),
             "%s: STATUS 0x%08x, other slots changed from 0x%08x", name, status, status_before);

    decaps_empty(slot, what);
  }

  // DECAPS on the cleared slot ends with SLOT_EMPTY, and K goes nowhere.
  void decaps_empty(int slot, const std::string& what) {
    const HeldKey& held = slots[size_t(slot)];
    Bytes c(dhk::params(held.pset).ct_bytes, 0x5C);
    if (!held.key.pair.ek.empty()) {
      Bytes m(32, uint8_t(slot));
      c = dhk::mlkem_encaps(held.pset, held.key.pair.ek, m.data()).c;
    }
    Delivery delivery;
    JobResult result = run_decaps(bench, sw, held.pset, slot, c, C_ADDR, K_ADDR, tag++, delivery);
    TB_CHECK(result.completed && result.record.status == DHK_ST_SLOT_EMPTY,
             "%s: DECAPS on the zeroized slot, status %s, expected SLOT_EMPTY", what.c_str(),
             status_name(result.record.status));
    TB_CHECK(delivery.k_bytes_written == 0 && delivery.offers.empty(),
             "%s: DECAPS on the zeroized slot wrote %zu bytes of K and made %zu offers", what.c_str(),
             delivery.k_bytes_written, delivery.offers.size());
    TB_CHECK(result.entropy_words == 0, "%s: DECAPS refused by its checks took %ld entropy words", what.c_str(),
             result.entropy_words);
  }

  void zeroize_empty(int slot, const std::string& what) {
    const char* name = what.c_str();
    Images before = stores.all();
    uint32_t status_before = sw.status();
    TB_CHECK((DHK_FIELD(status_before, STATUS_SLOT_VALID) >> slot & 1u) == 0, "%s: slot %d is not empty", name, slot);
    size_t writes = 0, offers = 0;
    long words = 0;
    zeroize_job(slot, name, writes, offers, words);
    TB_CHECK(writes == 0 && offers == 0 && words == 0,
             "%s: ZEROIZE made %zu write bursts besides its record, %zu key-bus offers and took %ld entropy words",
             name, writes, offers, words);
    Images after = stores.all();
    TB_CHECK(after[size_t(slot)].nonzero().total() == 0, "%s: words of the empty slot are not zero", name);
    check_others(before, after, slot, name);
    TB_CHECK(sw.status() == status_before, "%s: STATUS changed from 0x%08x to 0x%08x", name, status_before,
             sw.status());
  }

  // A slot next to the cleared ones still decapsulates to the model's K.
  void decaps_kept(int slot, const std::string& what) {
    const HeldKey& held = slots[size_t(slot)];
    Bytes m(32, 0x77);
    dhk::EncapsResult encapsulated = dhk::mlkem_encaps(held.pset, held.key.pair.ek, m.data());
    Delivery delivery;
    uint16_t decaps_tag = tag++;
    JobResult result = run_decaps(bench, sw, held.pset, slot, encapsulated.c, C_ADDR, K_ADDR, decaps_tag, delivery);
    TB_CHECK(result.completed && result.record.status == DHK_ST_OK, "%s: DECAPS status %s", what.c_str(),
             status_name(result.record.status));
    check_delivery(tb_checks, delivery, held.policy, encapsulated.K, decaps_tag, what);
  }
};

}  // namespace

TOP_TEST(top_zeroize) {
  ZeroizeTest test(argc, argv);
  tb::plan_cases("top_zeroize", {"zeroize_slot1_768_keybus", "zeroize_slot3_768_keygen", "zeroize_slot0_512",
                                 "zeroize_empty_slot1", "decaps_slot2_after_zeroize", "zeroize_slot2_1024"});
  test.start();

  tb::begin_case("top_zeroize", "zeroize_slot1_768_keybus");
  test.zeroize_valid(1, "zeroize_slot1_768_keybus");
  tb::begin_case("top_zeroize", "zeroize_slot3_768_keygen");
  test.zeroize_valid(3, "zeroize_slot3_768_keygen");
  tb::begin_case("top_zeroize", "zeroize_slot0_512");
  test.zeroize_valid(0, "zeroize_slot0_512");
  tb::begin_case("top_zeroize", "zeroize_empty_slot1");
  test.zeroize_empty(1, "zeroize_empty_slot1");
  tb::begin_case("top_zeroize", "decaps_slot2_after_zeroize");
  test.decaps_kept(2, "decaps_slot2_after_zeroize");
  tb::begin_case("top_zeroize", "zeroize_slot2_1024");
  test.zeroize_valid(2, "zeroize_slot2_1024");
  tb::end_case();
  return test.bench.finish();
}
