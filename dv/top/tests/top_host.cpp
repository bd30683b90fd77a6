#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <vector>

#include "../top_bench.h"
#include "../top_jobs.h"
#include "../top_keys.h"
#include "../top_software.h"

namespace {

using namespace top;

constexpr uint64_t WATCHDOG = 3000000;
constexpr int PSET = DHK_PSET_768;
constexpr uint64_t JOB_LIMIT = 60000;

// A job posted to the ring with what the model expects from it.
struct Posted {
  uint16_t number;
  uint16_t tag;
  uint32_t opcode;
  uint32_t slot;
  uint32_t key_addr;
  Bytes expected_k;
};

class HostTest {
 public:
  HostTest(int argc, char** argv)
      : bench("top_host", argc, argv, WATCHDOG), tb_checks(bench.tb_checks), sw(bench), jobs(bench, sw) {
    for (int slot = 0; slot < 4; ++slot) keys.push_back(model_key(PSET, 0x4057u + uint64_t(slot)));
  }

  Bench bench;
  long& tb_checks;
  Software sw;
  Jobs jobs;
  std::vector<ModelKey> keys;
  uint32_t key_index = 0;

  void start() {
    sw.power_up_and_configure();
  }

  void import_all() {
    for (int slot = 0; slot < 4; ++slot) jobs.import_ok(PSET, slot, keys[slot].pair.dk);
    TB_CHECK(sw.slot_valid() == 0xF, "slots after IMPORT: 0x%x", sw.slot_valid());
  }

  // Posts a DECAPS of a fresh model c without ringing the doorbell.
  Posted post_decaps(int slot) {
    Bytes m = random_bytes(jobs.rng(), 32);
    dhk::EncapsResult encapsulated = dhk::mlkem_encaps(PSET, keys[slot].pair.ek, m.data());
    uint32_t c_addr = CT_AREA + 0x1000u * (key_index % 64);
    uint32_t key_addr = K_AREA + 32u * key_index++;
    bench.mem->write_bytes(c_addr, encapsulated.c);
    bench.mem->write_bytes(key_addr, Bytes(32, 0xC3));
    Descriptor desc;
    desc.opcode = DHK_OP_DECAPS;
    desc.pset = PSET;
    desc.slot = uint32_t(slot);
    desc.tag = jobs.next_tag();
    desc.in_addr = c_addr;
    desc.key_addr = key_addr;
    uint16_t number = sw.post(desc);
    return {number, desc.tag, desc.opcode, desc.slot, key_addr, encapsulated.K};
  }

  // Posts a descriptor that fails its checks (opcode 0), so it costs no compute.
  Posted post_refused(int slot) {
    Descriptor desc;
    desc.opcode = 0;
    desc.slot = uint32_t(slot);
    desc.tag = jobs.next_tag();
    uint16_t number = sw.post(desc);
    return {number, desc.tag, 0, desc.slot, 0, {}};
  }

  // Waits until COMP_COUNT has reached count.
  bool wait_count(uint16_t count, uint64_t limit, const char* what) {
    return bench.wait_for([&] { return sw.comp_count() == count; }, limit, what);
  }

  // Records against the posted jobs, in ring order, with the status each should carry.
  void check_records(const std::vector<Record>& records, const std::vector<Posted>& posted,
                     const std::vector<uint32_t>& statuses, const char* what) {
    TB_CHECK(records.size() == posted.size(), "%s: %zu records for %zu jobs", what, records.size(), posted.size());
    for (size_t i = 0; i < records.size() && i < posted.size(); ++i) {
      const Record& r = records[i];
      const Posted& p = posted[i];
      TB_CHECK(r.seq == p.number && r.tag == p.tag && r.opcode == p.opcode && r.slot == p.slot && r.reserved_zero,
               "%s: record %zu is seq %u tag 0x%x opcode %u, expected seq %u tag 0x%x opcode %u", what, i, r.seq,
               r.tag, r.opcode, p.number, p.tag, p.opcode);
      TB_CHECK(r.status == statuses[i], "%s: record %zu status %s, expected %s", what, i, status_name(r.status),
               status_name(statuses[i]));
      if (p.opcode == DHK_OP_DECAPS && statuses[i] == DHK_ST_OK) {
        TB_CHECK(bench.mem->read_bytes(p.key_addr, 32) == p.expected_k, "%s: K of tag 0x%x differs from the model",
                 what, p.tag);
      } else if (p.opcode == DHK_OP_DECAPS) {
        TB_CHECK(bench.mem->read_bytes(p.key_addr, 32) == Bytes(32, 0xC3), "%s: K of tag 0x%x written under %s",
                 what, p.tag, status_name(r.status));
      }
    }
  }

  // EIGHT QUEUED JOBS
  // Ten descriptors are posted at once into rings of sixteen. The queue must stop at eight.
  void queue_depth() {
    sw.desc_log2 = 4;
    sw.comp_log2 = 4;
    sw.configure();
    std::vector<Posted> posted;
    std::vector<uint32_t> statuses;
    const int pattern[10] = {0, -1, 1, -1, -1, 2, -1, -1, -1, 3};
    for (int slot : pattern) {
      posted.push_back(slot < 0 ? post_refused(0) : post_decaps(slot));
      statuses.push_back(slot < 0 ? DHK_ST_BAD_DESCRIPTOR : DHK_ST_OK);
    }
    sw.doorbell();
    uint32_t max_queued = 0;
    uint16_t expected = uint16_t(sw.comp_head + posted.size());
    bench.wait_for(
        [&] {
          uint32_t status = sw.status();
          max_queued = std::max(max_queued, uint32_t(DHK_FIELD(status, STATUS_QUEUED)));
          return sw.comp_count() == expected;
        },
        10 * JOB_LIMIT, "ten queued jobs");
    std::printf("queue: STATUS.QUEUED peaked at %u\n", max_queued);
    TB_CHECK(max_queued == 8, "STATUS.QUEUED peaked at %u, expected 8", max_queued);
    TB_CHECK(uint16_t(bench.read(DHK_REG_DESC_HEAD)) == sw.tail, "DESC_HEAD after the queue drained");
    check_records(sw.collect(), posted, statuses, "queued jobs");
    sw.clear_irq();
    sw.desc_log2 = 3;
    sw.comp_log2 = 3;
    sw.configure();
  }

  // COMPLETION RING FULL
  // With four completion entries and COMP_HEAD held, only four descriptors may be taken.
  void completion_ring_full() {
    uint16_t head_before = sw.comp_head;
    sw.comp_log2 = 2;
    sw.configure();
    std::vector<Posted> posted;
    std::vector<uint32_t> statuses;
    const int pattern[8] = {0, -1, -1, 1, -1, 2, -1, -1};
    for (int slot : pattern) {
      posted.push_back(slot < 0 ? post_refused(1) : post_decaps(slot));
      statuses.push_back(slot < 0 ? DHK_ST_BAD_DESCRIPTOR : DHK_ST_OK);
    }
    sw.doorbell();
    wait_count(uint16_t(head_before + 4), 6 * JOB_LIMIT, "first four records");
    bench.ticks(3000);
    uint16_t taken = uint16_t(bench.read(DHK_REG_DESC_HEAD) - (sw.tail - posted.size()));
    TB_CHECK(taken == 4, "%u descriptors taken with the completion ring full", taken);
    TB_CHECK(sw.comp_count() == uint16_t(head_before + 4), "records written past a full completion ring");
    TB_CHECK(DHK_FIELD(sw.status(), STATUS_QUEUED) == 0, "STATUS.QUEUED not zero with the ring full");

    // Consume two records, then the rest
    std::vector<Record> records;
    for (int i = 0; i < 2; ++i) {
      records.push_back(sw.record_at(sw.comp_head));
      sw.poison_record(sw.comp_head);
      ++sw.comp_head;
    }
    bench.write_ok(DHK_REG_COMP_HEAD, sw.comp_head);
    wait_count(uint16_t(head_before + 6), 4 * JOB_LIMIT, "two records after COMP_HEAD advanced by two");
    bench.ticks(2000);
    TB_CHECK(sw.comp_count() == uint16_t(head_before + 6), "more than two records after COMP_HEAD advanced by two");
    for (int i = 0; i < 4; ++i) {
      records.push_back(sw.record_at(sw.comp_head));
      sw.poison_record(sw.comp_head);
      ++sw.comp_head;
    }
    bench.write_ok(DHK_REG_COMP_HEAD, sw.comp_head);
    wait_count(uint16_t(head_before + 8), 4 * JOB_LIMIT, "last two records");
    std::vector<Record> rest = sw.collect();
    records.insert(records.end(), rest.begin(), rest.end());
    check_records(records, posted, statuses, "full completion ring");
    sw.clear_irq();
    sw.comp_log2 = 3;
    sw.configure();
  }

  // DOORBELL AFTER A LONG IDLE
  void long_idle() {
    bench.ticks(10500);
    Posted job = post_decaps(1);
    uint64_t doorbell = sw.doorbell();
    bool done = sw.wait_irq(JOB_LIMIT, "interrupt after 10,500 idle cycles");
    std::printf("after idle: doorbell to interrupt %lu cycles\n", (unsigned long)(bench.cycle - doorbell));
    if (done) check_records(sw.collect(), {job}, {DHK_ST_OK}, "after idle");
    sw.clear_irq();
  }

  // ABORT WITH JOBS QUEUED
  void abort_queued() {
    const uint32_t mask = 0x4;  // zeroize slot 2
    std::vector<Posted> posted;
    for (int slot : {0, 1, 2, 3, 0, 1}) posted.push_back(post_decaps(slot));
    size_t writes_before = bench.mem->write_log().size();
    sw.doorbell();
    bench.ticks(2500);
    TB_CHECK(DHK_FIELD(sw.status(), STATUS_QUEUED) == 6, "STATUS.QUEUED before the abort");
    bench.write_ok(DHK_REG_CTRL, DHK_CTRL_ABORT_MASK | (mask << DHK_CTRL_ZEROIZE_SHIFT));
    wait_count(uint16_t(sw.comp_head + posted.size()), JOB_LIMIT, "ABORTED records");
    check_records(sw.collect(), posted, std::vector<uint32_t>(posted.size(), DHK_ST_ABORTED), "abort");
    const auto& log = bench.mem->write_log();
    for (size_t i = writes_before; i < log.size(); ++i) {
      TB_CHECK(log[i].addr >= sw.comp_base && log[i].addr < sw.comp_base + (16u << sw.comp_log2),
               "write burst at 0x%08x during the aborted jobs", log[i].addr);
    }
    uint32_t irq = bench.read(DHK_REG_IRQ_STATUS);
    TB_CHECK((irq & (DHK_IRQ_DONE_MASK | DHK_IRQ_ERROR_MASK)) == (DHK_IRQ_DONE_MASK | DHK_IRQ_ERROR_MASK),
             "IRQ_STATUS 0x%x after ABORTED records", irq);
    sw.clear_irq();
    TB_CHECK(sw.slot_valid() == (0xFu & ~mask), "slots after abort with mask 0x%x: 0x%x", mask, sw.slot_valid());

    // Slots outside the mask keep their keys
    bench.begin_case("slots_after_abort");
    for (int slot : {0, 1, 3}) jobs.decaps_fresh(PSET, slot, keys[slot], "slot kept through the abort");
    jobs.decaps(PSET, 2, Bytes(dhk::params(PSET).ct_bytes, 0x21), {}, DHK_ST_SLOT_EMPTY, "zeroized slot");
    jobs.import_ok(PSET, 2, keys[2].pair.dk);
  }

  // ABORT WITH NO JOB TAKEN
  // The named slot must be empty, and the erase finished, within 2,048 cycles of the write.
  void abort_idle() {
    const uint32_t mask = 0x4;
    TB_CHECK(sw.slot_valid() == 0xF && (sw.status() & DHK_STATUS_BUSY_MASK) == 0, "engine not idle with four keys");
    uint64_t start = bench.cycle;
    bench.write_ok(DHK_REG_CTRL, DHK_CTRL_ABORT_MASK | (mask << DHK_CTRL_ZEROIZE_SHIFT));
    bool idle = bench.wait_for([&] { return (sw.status() & DHK_STATUS_BUSY_MASK) == 0; }, 2048,
                               "end of the abort with no job");
    std::printf("abort with no job: idle again after %lu cycles\n", (unsigned long)(bench.cycle - start));
    TB_CHECK(idle && sw.slot_valid() == (0xFu & ~mask), "slots after an abort with no job: 0x%x", sw.slot_valid());
    jobs.decaps(PSET, 2, Bytes(dhk::params(PSET).ct_bytes, 0x21), {}, DHK_ST_SLOT_EMPTY, "slot zeroized while idle");
    jobs.import_ok(PSET, 2, keys[2].pair.dk);
  }

  // SOFT RESET
  void soft_reset() {
    std::vector<Posted> posted;
    for (int slot : {3, 2, 1, 0}) posted.push_back(post_decaps(slot));
    sw.doorbell();
    bench.ticks(2500);
    size_t writes_before = bench.mem->write_log().size();
    uint16_t count_before = sw.comp_count();
    bench.write_ok(DHK_REG_KEYBUS_TIMEOUT, 0x1234);
    bench.write_ok(DHK_REG_CTRL, DHK_CTRL_SOFT_RESET_MASK);
    bench.wait_for([&] { return (sw.status() & DHK_STATUS_BUSY_MASK) == 0; }, JOB_LIMIT, "end of the soft reset");
    TB_CHECK(count_before == sw.comp_head, "a record was written before the soft reset");
    const auto& log = bench.mem->write_log();
    TB_CHECK(log.size() == writes_before, "%zu write bursts during the soft reset", log.size() - writes_before);
    for (const Posted& p : posted) {
      TB_CHECK(bench.mem->read_bytes(p.key_addr, 32) == Bytes(32, 0xC3), "K of tag 0x%x written", p.tag);
    }
    for (uint32_t reg : {DHK_REG_DESC_TAIL, DHK_REG_DESC_HEAD, DHK_REG_COMP_HEAD, DHK_REG_COMP_COUNT}) {
      TB_CHECK(bench.read(reg) == 0, "register 0x%03x not zero after the soft reset", reg);
    }
    TB_CHECK(bench.read(DHK_REG_DESC_BASE) == sw.desc_base && bench.read(DHK_REG_COMP_BASE) == sw.comp_base &&
                 bench.read(DHK_REG_DESC_SIZE) == sw.desc_log2 && bench.read(DHK_REG_COMP_SIZE) == sw.comp_log2 &&
                 bench.read(DHK_REG_IRQ_ENABLE) == 7 && bench.read(DHK_REG_KEYBUS_TIMEOUT) == 0x1234,
             "configuration registers changed by the soft reset");
    bench.write_ok(DHK_REG_KEYBUS_TIMEOUT, DHK_KEYBUS_TIMEOUT_RESET);
    TB_CHECK(sw.slot_valid() == 0xF, "slots after soft reset without zeroize: 0x%x", sw.slot_valid());
    TB_CHECK(!bench.top->o_irq, "interrupt after a soft reset");

    // A clean job starts the rings from zero
    sw.forget_counts();
    Posted job = post_decaps(2);
    TB_CHECK(job.number == 0, "first descriptor after soft reset");
    sw.doorbell();
    if (sw.wait_irq(JOB_LIMIT, "job after soft reset")) {
      check_records(sw.collect(), {job}, {DHK_ST_OK}, "after soft reset");
    }
    sw.clear_irq();
  }

  // I_RST_N IN MID-JOB
  // The first cycle after reset carries a STATUS read, and the doorbell of the next job lands in the sweep.
  void reset_mid_job(uint64_t delay, const char* phase) {
    Posted job = post_decaps(0);
    sw.doorbell();
    bench.ticks(delay);
    bench.reset(8, [&] { bench.lite->read(DHK_REG_STATUS); });
    bench.wait_for([&] { return bench.lite->has_result(); }, 100, "STATUS read in the first cycle after reset");
    if (bench.lite->has_result()) {
      tb::AxilResult result = bench.lite->pop_result();
      TB_CHECK(result.resp == AXI_OKAY && result.data == DHK_STATUS_SWEEP_MASK,
               "reset in the %s: STATUS 0x%08x in the first cycle after reset", phase, result.data);
    }
    TB_CHECK(bench.mem->read_bytes(job.key_addr, 32) == Bytes(32, 0xC3), "reset in the %s: K written", phase);
    TB_CHECK(bench.read(DHK_REG_KEYBUS_TIMEOUT) == DHK_KEYBUS_TIMEOUT_RESET && bench.read(DHK_REG_DESC_BASE) == 0 &&
                 bench.read(DHK_REG_IRQ_ENABLE) == 0 && bench.read(DHK_REG_COMP_COUNT) == 0,
             "reset in the %s: registers not at their reset values", phase);

    sw.forget_counts();
    sw.configure();
    Descriptor desc;
    desc.opcode = DHK_OP_IMPORT;
    desc.pset = PSET;
    desc.slot = 0;
    desc.tag = jobs.next_tag();
    desc.in_addr = DK_AREA + 0x1000u * 60;
    bench.mem->write_bytes(desc.in_addr, keys[0].pair.dk);
    sw.post(desc);
    sw.doorbell();
    bool in_sweep = (sw.status() & DHK_STATUS_SWEEP_MASK) != 0;
    std::printf("reset in the %s: doorbell %s the sweep\n", phase, in_sweep ? "during" : "after");
    if (sw.wait_irq(JOB_LIMIT, "IMPORT after reset")) {
      std::vector<Record> records = sw.collect();
      TB_CHECK(records.size() == 1 && records[0].status == DHK_ST_OK && records[0].tag == desc.tag,
               "reset in the %s: IMPORT after reset", phase);
    }
    sw.clear_irq();
    TB_CHECK(sw.slot_valid() == 1, "reset in the %s: slots after reset and one IMPORT: 0x%x", phase, sw.slot_valid());
    jobs.decaps_fresh(PSET, 0, keys[0], "DECAPS after reset");
    for (int slot = 1; slot < 4; ++slot) jobs.import_ok(PSET, slot, keys[slot].pair.dk);
  }

  // W1C INTERRUPT
  void interrupt() {
    jobs.decaps_fresh(PSET, 1, keys[1], "before the interrupt checks");

    // Masked cause: the record sets DONE but o_irq stays low
    bench.write_ok(DHK_REG_IRQ_ENABLE, 0);
    Posted job = post_decaps(1);
    sw.doorbell();
    wait_count(uint16_t(sw.comp_head + 1), JOB_LIMIT, "record with interrupts disabled");
    bench.ticks(4);
    TB_CHECK(!bench.top->o_irq, "o_irq high with IRQ_ENABLE zero");
    TB_CHECK(bench.read(DHK_REG_IRQ_STATUS) == DHK_IRQ_DONE_MASK, "IRQ_STATUS after an OK record");
    bench.write_ok(DHK_REG_IRQ_ENABLE, DHK_IRQ_DONE_MASK);
    bench.ticks(1);
    TB_CHECK(bench.top->o_irq, "o_irq low after enabling a pending cause");
    check_records(sw.collect(), {job}, {DHK_ST_OK}, "masked interrupt");

    // Writing zero clears nothing, writing one clears the bit
    bench.write_ok(DHK_REG_IRQ_STATUS, 0);
    TB_CHECK(bench.read(DHK_REG_IRQ_STATUS) == DHK_IRQ_DONE_MASK && bench.top->o_irq, "IRQ_STATUS cleared by a zero");
    bench.write_ok(DHK_REG_IRQ_STATUS, DHK_IRQ_DONE_MASK);
    TB_CHECK(!bench.top->o_irq, "o_irq still high after W1C");
    TB_CHECK(bench.read(DHK_REG_IRQ_STATUS) == 0, "IRQ_STATUS after W1C");

    // A non-OK record sets ERROR as well
    bench.write_ok(DHK_REG_IRQ_ENABLE, DHK_IRQ_ERROR_MASK);
    Posted refused = post_refused(1);
    sw.doorbell();
    sw.wait_irq(JOB_LIMIT, "ERROR interrupt");
    TB_CHECK(bench.read(DHK_REG_IRQ_STATUS) == (DHK_IRQ_DONE_MASK | DHK_IRQ_ERROR_MASK),
             "IRQ_STATUS after a refused descriptor");
    check_records(sw.collect(), {refused}, {DHK_ST_BAD_DESCRIPTOR}, "error interrupt");
    bench.write_ok(DHK_REG_IRQ_STATUS, DHK_IRQ_ERROR_MASK);
    TB_CHECK(!bench.top->o_irq, "o_irq high with only the masked DONE left");
    sw.clear_irq();
    sw.configure();
  }

  // BACKPRESSURE ON EVERY CHANNEL
  void backpressure() {
    bench.mem->config().ready_percent = 25;
    bench.mem->config().valid_percent = 25;
    bench.lite->ready_percent = 40;
    bench.lite->max_gap = 3;
    bench.random_write_order = true;
    bench.entropy->valid_percent = 40;

    std::vector<Posted> posted;
    for (int slot : {0, 1, 2, 3}) posted.push_back(post_decaps(slot));
    sw.doorbell();
    wait_count(uint16_t(sw.comp_head + posted.size()), 6 * JOB_LIMIT, "jobs under backpressure");
    check_records(sw.collect(), posted, std::vector<uint32_t>(posted.size(), DHK_ST_OK), "backpressure");
    sw.clear_irq();
    jobs.import_ok(PSET, 3, keys[3].pair.dk);
    jobs.decaps_fresh(PSET, 3, keys[3], "DECAPS under backpressure");

    bench.mem->config().ready_percent = 100;
    bench.mem->config().valid_percent = 100;
    bench.lite->ready_percent = 100;
    bench.lite->max_gap = 0;
    bench.random_write_order = false;
    bench.entropy->valid_percent = 100;
    std::printf("reads in flight: at most %d\n", bench.mem->max_reads_in_flight());
  }
};

}  // namespace

TOP_TEST(top_host) {
  HostTest test(argc, argv);
  Bench& bench = test.bench;
  bench.plan({"sweep", "import_768_slots", "queue_depth", "completion_ring_full", "doorbell_after_idle",
              "abort_queued", "slots_after_abort", "abort_idle", "soft_reset", "reset_load_phase", "reset_compute_phase",
              "interrupt", "backpressure"});
  bench.begin_case("sweep");
  test.start();
  bench.begin_case("import_768_slots");
  test.import_all();
  bench.begin_case("queue_depth");
  test.queue_depth();
  bench.begin_case("completion_ring_full");
  test.completion_ring_full();
  bench.begin_case("doorbell_after_idle");
  test.long_idle();
  bench.begin_case("abort_queued");
  test.abort_queued();
  bench.begin_case("abort_idle");
  test.abort_idle();
  bench.begin_case("soft_reset");
  test.soft_reset();
  bench.begin_case("reset_load_phase");
  test.reset_mid_job(150, "load phase");
  bench.begin_case("reset_compute_phase");
  test.reset_mid_job(3000, "compute phase");
  bench.begin_case("interrupt");
  test.interrupt();
  bench.begin_case("backpressure");
  test.backpressure();
  return bench.finish();
}
