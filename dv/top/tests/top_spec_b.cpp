#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <string>
#include <vector>

#include "../top_bench.h"
#include "../top_entropy.h"
#include "../top_jobs.h"
#include "../top_keys.h"
#include "../top_ops.h"
#include "../top_ports.h"
#include "../top_software.h"

namespace {

using namespace top;

constexpr uint64_t WATCHDOG = 4000000;
constexpr uint64_t JOB_LIMIT = 60000;
constexpr int SET = DHK_PSET_512;
constexpr uint32_t ALL_IRQ = DHK_IRQ_DONE_MASK | DHK_IRQ_ERROR_MASK | DHK_IRQ_FATAL_MASK;
constexpr uint32_t STATUS_RESERVED = 0xFFFF0008;
constexpr uint32_t SLOT_FIELDS = DHK_STATUS_SLOT_VALID_MASK | DHK_STATUS_SLOT_POLICY_MASK;
constexpr uint8_t K_POISON = 0x5A;
constexpr uint32_t OTHER_DESC_RING = 0x00018000;
constexpr uint32_t OTHER_COMP_RING = 0x00028000;
constexpr uint32_t MOVED_DESC_RING = 0x00030000;
constexpr uint32_t MOVED_COMP_RING = 0x00034000;

// Job buffers, one 64 KB area each
constexpr uint32_t EK_A = 0x00700000;
constexpr uint32_t EK_B = 0x00710000;
constexpr uint32_t OUT_A = 0x00720000;
constexpr uint32_t OUT_B = 0x00730000;
constexpr uint32_t OUT_C = 0x00740000;
constexpr uint32_t C_A = 0x00750000;
constexpr uint32_t C_B = 0x00760000;
constexpr uint32_t K_A = 0x00770000;
constexpr uint32_t K_B = 0x00780000;
constexpr uint32_t DK_A = 0x00790000;

const uint32_t GEOMETRY[] = {DHK_REG_DESC_BASE, DHK_REG_DESC_SIZE, DHK_REG_COMP_BASE, DHK_REG_COMP_SIZE};
const uint32_t GEOMETRY_OTHER[] = {OTHER_DESC_RING, 2, OTHER_COMP_RING, 2};

// One AXI4-Lite read as the port saw it
struct LiteRead {
  uint64_t ar_cycle;
  uint64_t r_cycle;
  uint32_t addr;
  uint32_t data;
};

class SpecBTest {
 public:
  SpecBTest(int argc, char** argv)
      : bench("top_spec_b", argc, argv, WATCHDOG), tb_checks(bench.tb_checks), sw(bench), jobs(bench, sw), ports(bench) {
    key_memory = model_key(SET, 0x5BEB0);
    key_keybus = model_key(SET, 0x5BEB1);
    key_spare = model_key(SET, 0x5BEB3);
    bench.monitors.push_back([this] { watch(); });
  }

  Bench bench;
  long& tb_checks;
  Software sw;
  Jobs jobs;
  PortLog ports;
  ModelKey key_memory;  // slot 0, memory policy
  ModelKey key_keybus;  // slot 1, key-bus policy
  ModelKey key_spare;   // peer ek and slot 3
  uint64_t first_sweep = 0;

  // PORT WATCH
  std::deque<std::pair<uint64_t, uint32_t>> lite_pending;
  std::vector<LiteRead> lite_reads;
  bool pulse_armed = false;       // lower i_es_error after its first counted cycle
  uint64_t pulse_cycle = 0;       // that cycle
  bool ready_watch = false;       // count o_es_ready after the pulse
  long ready_after_pulse = 0;
  uint64_t aw_cycle = 0;          // last AXI4-Lite AW handshake
  uint64_t w_cycle = 0;           // last AXI4-Lite W handshake
  uint64_t irq_change = 0;        // last cycle in which o_irq changed
  bool irq_level = false;

  void watch() {
    Vdhk_top* top = bench.top;
    if (!top->i_rst_n) {
      lite_pending.clear();
      irq_level = false;
      return;
    }
    if (top->i_axil_awvalid && top->o_axil_awready) aw_cycle = bench.cycle;
    if (top->i_axil_wvalid && top->o_axil_wready) w_cycle = bench.cycle;
    if (bool(top->o_irq) != irq_level) {
      irq_level = top->o_irq;
      irq_change = bench.cycle;
    }
    if (top->i_axil_arvalid && top->o_axil_arready) lite_pending.push_back({bench.cycle, top->i_axil_araddr});
    if (top->o_axil_rvalid && top->i_axil_rready && !lite_pending.empty()) {
      lite_reads.push_back({lite_pending.front().first, bench.cycle, lite_pending.front().second, top->o_axil_rdata});
      lite_pending.pop_front();
    }
    if (pulse_armed && top->o_es_ready && top->i_es_error) {
      pulse_armed = false;
      pulse_cycle = bench.cycle;
      ready_watch = true;
      bench.entropy->clear_failure();
    } else if (ready_watch && top->o_es_ready) {
      ++ready_after_pulse;
    }
  }

  // HELPERS
  // Every STATUS read also checks the bits that the map leaves out.
  uint32_t status() {
    uint32_t st = sw.status();
    TB_CHECK((st & STATUS_RESERVED) == 0 && DHK_FIELD(st, STATUS_QUEUED) <= DHK_QUEUE_DEPTH,
             "STATUS 0x%08x has a reserved bit set or QUEUED above eight", st);
    return st;
  }

  uint32_t slots() { return status() & SLOT_FIELDS; }

  void wait_idle() {
    bench.wait_for([&] { return (status() & DHK_STATUS_BUSY_MASK) == 0; }, JOB_LIMIT, "engine idle");
  }

  void restore_slots() {
    uint32_t valid = DHK_FIELD(status(), STATUS_SLOT_VALID);
    if (!(valid & 1u)) jobs.import_ok(SET, 0, key_memory.pair.dk, DHK_POLICY_MEMORY);
    if (!(valid & 2u)) jobs.import_ok(SET, 1, key_keybus.pair.dk, DHK_POLICY_KEYBUS);
  }

  Descriptor encaps_descriptor(uint32_t ek_addr, uint32_t out_addr, uint32_t key_addr, uint32_t policy) {
    bench.mem->write_bytes(key_addr & ~31u, Bytes(64, K_POISON));
    Descriptor desc;
    desc.opcode = DHK_OP_ENCAPS;
    desc.pset = SET;
    desc.policy = policy;
    desc.tag = jobs.next_tag();
    desc.in_addr = ek_addr;
    desc.out_addr = out_addr;
    desc.key_addr = key_addr;
    return desc;
  }

  Descriptor keygen_descriptor(int slot, uint32_t out_addr, uint32_t policy) {
    Descriptor desc;
    desc.opcode = DHK_OP_KEYGEN;
    desc.pset = SET;
    desc.slot = uint32_t(slot);
    desc.policy = policy;
    desc.tag = jobs.next_tag();
    desc.out_addr = out_addr;
    return desc;
  }

  Descriptor decaps_descriptor(int slot, const Bytes& c, uint32_t c_addr, uint32_t key_addr) {
    bench.mem->write_bytes(c_addr, c);
    bench.mem->write_bytes(key_addr, Bytes(32, K_POISON));
    return jobs.decaps_descriptor(SET, slot, c_addr, key_addr);
  }

  uint32_t comp_entry(uint16_t number) const {
    return sw.comp_base + DHK_COMP_BYTES * (number & ((1u << sw.comp_log2) - 1));
  }

  // Writes each geometry register with another value and checks whether it was taken.
  void try_geometry(bool expect_taken, const char* what) {
    for (size_t i = 0; i < 4; ++i) {
      uint32_t before = bench.read(GEOMETRY[i]);
      bench.write_ok(GEOMETRY[i], GEOMETRY_OTHER[i]);
      uint32_t after = bench.read(GEOMETRY[i]);
      if (expect_taken) {
        TB_CHECK(after == GEOMETRY_OTHER[i], "%s: register 0x%03x reads 0x%08x, write of 0x%08x not taken", what,
                 GEOMETRY[i], after, GEOMETRY_OTHER[i]);
        bench.write_ok(GEOMETRY[i], before);
        TB_CHECK(bench.read(GEOMETRY[i]) == before, "%s: register 0x%03x not restored", what, GEOMETRY[i]);
      } else {
        TB_CHECK(after == before, "%s: register 0x%03x took 0x%08x with the rings in use (was 0x%08x)", what,
                 GEOMETRY[i], after, before);
      }
    }
  }

  // Beats of [lo, lo + bytes) read since a point in the read log, each counted once per burst.
  std::vector<int> beat_reads(size_t log_before, uint32_t lo, size_t bytes) {
    std::vector<int> counts(bytes / 16, 0);
    const auto& log = bench.mem->read_log();
    for (size_t i = log_before; i < log.size(); ++i) {
      for (int beat = 0; beat <= log[i].len; ++beat) {
        uint64_t addr = uint64_t(log[i].addr) + 16u * uint32_t(beat);
        if (addr >= lo && addr < uint64_t(lo) + bytes) ++counts[(addr - lo) / 16];
      }
    }
    return counts;
  }

  // SWEEP AND HOME SLOTS
  void sweep_and_import() {
    first_sweep = sw.power_up();
    std::printf("sweep: %lu cycles to STATUS.SWEEP read clear\n", (unsigned long)first_sweep);
    TB_CHECK(first_sweep <= 2048 + 16, "sweep took %lu cycles", (unsigned long)first_sweep);
    sw.configure();
    restore_slots();
    TB_CHECK(DHK_FIELD(status(), STATUS_SLOT_VALID) == 0x3 && DHK_FIELD(status(), STATUS_SLOT_POLICY) == 0x2,
             "home slots: STATUS 0x%08x", status());
  }

  // REGISTER FIELDS
  void register_widths_and_reserved_bits() {
    wait_idle();
    for (uint32_t value : {0xFFFFFFFFu, 0x80000001u, 0x5A5AA5A5u, 0u}) {
      bench.write_ok(DHK_REG_KEYBUS_TIMEOUT, value);
      uint32_t got = bench.read(DHK_REG_KEYBUS_TIMEOUT);
      TB_CHECK(got == value, "KEYBUS_TIMEOUT reads 0x%08x after a write of 0x%08x", got, value);
    }
    bench.write_ok(DHK_REG_KEYBUS_TIMEOUT, DHK_KEYBUS_TIMEOUT_RESET);

    // The strobe rule holds for read-only registers too
    for (uint32_t reg : {DHK_REG_ID, DHK_REG_STATUS, DHK_REG_DESC_HEAD, DHK_REG_COMP_COUNT}) {
      uint32_t before = bench.read(reg);
      uint8_t resp = bench.write(reg, 0xFFFFFFFF, 0x1);
      uint32_t after = bench.read(reg);
      TB_CHECK(resp == AXI_SLVERR && after == before, "read-only 0x%03x written with strobe 0x1: resp %d, 0x%08x to 0x%08x",
               reg, resp, before, after);
    }

    // Counts keep bits 15:0 only
    size_t reads_before = bench.mem->read_log().size();
    bench.write_ok(DHK_REG_DESC_TAIL, 0xABCD0000u | sw.tail);
    uint32_t tail = bench.read(DHK_REG_DESC_TAIL);
    TB_CHECK(tail == sw.tail, "DESC_TAIL reads 0x%08x after a write of 0x%08x", tail, 0xABCD0000u | sw.tail);
    bench.write_ok(DHK_REG_COMP_HEAD, 0x12340000u | sw.comp_head);
    uint32_t head = bench.read(DHK_REG_COMP_HEAD);
    TB_CHECK(head == sw.comp_head, "COMP_HEAD reads 0x%08x after a write of 0x%08x", head, 0x12340000u | sw.comp_head);
    bench.ticks(500);
    TB_CHECK(bench.mem->read_log().size() == reads_before && (status() & DHK_STATUS_BUSY_MASK) == 0,
             "a descriptor was taken after DESC_TAIL was written with upper bits only");

    // A 32-bit value above eight is ignored, whatever its low bits say
    for (uint32_t reg : {DHK_REG_DESC_SIZE, DHK_REG_COMP_SIZE}) {
      bench.write_ok(reg, 4);
      for (uint32_t value : {0x18u, 0x80000003u, 0x10u, 0x100u, 0xFFFFFFF8u}) {
        bench.write_ok(reg, value);
        uint32_t got = bench.read(reg);
        TB_CHECK(got == 4, "register 0x%03x reads 0x%x after a write of 0x%08x", reg, got, value);
      }
      for (uint32_t value = 0; value <= DHK_RING_LOG2_MAX; ++value) {
        bench.write_ok(reg, value);
        TB_CHECK(bench.read(reg) == value, "register 0x%03x does not take %u", reg, value);
      }
    }
    sw.configure();
  }

  // RING GEOMETRY IN USE
  void ring_geometry_in_use() {
    restore_slots();
    wait_idle();
    try_geometry(true, "idle with every record consumed");

    // A job running, nothing posted and nothing unread
    bench.mem->config().latency = 300;
    Bytes m = random_bytes(jobs.rng(), 32);
    dhk::EncapsResult encapsulated = dhk::mlkem_encaps(SET, key_memory.pair.ek, m.data());
    Descriptor decaps = decaps_descriptor(0, encapsulated.c, C_A, K_A);
    sw.post(decaps);
    sw.doorbell();
    bench.wait_for([&] { return uint16_t(bench.read(DHK_REG_DESC_HEAD)) == sw.tail; }, JOB_LIMIT, "descriptor fetch");
    uint32_t st = status();
    bool running = (st & DHK_STATUS_BUSY_MASK) && uint16_t(bench.read(DHK_REG_COMP_COUNT)) == sw.comp_head;
    TB_CHECK(running, "DECAPS not running with its record outstanding: STATUS 0x%08x", st);
    try_geometry(false, "job running");
    TB_CHECK(status() & DHK_STATUS_BUSY_MASK, "the job ended before the geometry writes were done");
    if (sw.wait_irq(JOB_LIMIT, "DECAPS with the geometry written")) {
      std::vector<Record> records = sw.collect();
      TB_CHECK(records.size() == 1 && records[0].status == DHK_ST_OK && bench.mem->read_bytes(K_A, 32) == encapsulated.K,
               "DECAPS with geometry writes during it");
    }
    sw.clear_irq();
    bench.mem->config().latency = 100;

    // A record unread, nothing posted, engine idle
    Descriptor refused = jobs.refused_descriptor();
    sw.post(refused);
    sw.doorbell();
    bench.wait_for([&] { return sw.comp_count() == uint16_t(sw.comp_head + 1); }, JOB_LIMIT, "refused record");
    wait_idle();
    try_geometry(false, "one record unread");
    sw.collect();
    sw.clear_irq();
    try_geometry(true, "the record consumed");

    // Completion ring of one entry, full, with a descriptor posted behind it
    sw.comp_log2 = 0;
    bench.write_ok(DHK_REG_COMP_SIZE, 0);
    sw.poison_record(0);
    refused = jobs.refused_descriptor();
    uint16_t count = sw.comp_head;
    uint16_t first = sw.post(refused);
    sw.doorbell();
    bench.wait_for([&] { return sw.comp_count() == uint16_t(count + 1); }, JOB_LIMIT, "first record");
    Descriptor second = jobs.refused_descriptor();
    sw.post(second);
    sw.doorbell();
    bench.ticks(500);
    st = status();
    uint16_t head = uint16_t(bench.read(DHK_REG_DESC_HEAD));
    TB_CHECK((st & DHK_STATUS_BUSY_MASK) == 0 && head == first + 1,
             "descriptor taken with the completion ring full: STATUS 0x%08x DESC_HEAD %u", st, head);
    try_geometry(false, "descriptor posted behind a full completion ring");
    Record record = sw.record_at(count);
    TB_CHECK(record.status == DHK_ST_BAD_DESCRIPTOR && record.tag == refused.tag, "first record of the ring of one");
    sw.poison_record(count);
    ++sw.comp_head;
    bench.write_ok(DHK_REG_COMP_HEAD, sw.comp_head);
    bench.wait_for([&] { return sw.comp_count() == uint16_t(count + 2); }, JOB_LIMIT, "second record");
    record = sw.record_at(uint16_t(count + 1));
    TB_CHECK(record.status == DHK_ST_BAD_DESCRIPTOR && record.tag == second.tag, "second record of the ring of one");
    sw.collect();
    sw.clear_irq();
    wait_idle();
    sw.comp_log2 = 3;
    sw.configure();
  }

  // SPLIT REGISTER WRITES
  // Address and data arrive up to 30 cycles apart. An IRQ_ENABLE write must move o_irq, and a
  // doorbell must start its fetch, no earlier than the cycle in which both halves are in.
  void write_takes_effect_at_acceptance() {
    restore_slots();
    wait_idle();
    sw.clear_irq();
    bench.write_ok(DHK_REG_IRQ_ENABLE, 0);
    Descriptor refused = jobs.refused_descriptor();
    sw.post(refused);
    sw.doorbell();
    bench.wait_for([&] { return sw.comp_count() == uint16_t(sw.comp_head + 1); }, JOB_LIMIT, "refused record");
    sw.collect();
    bench.ticks(4);
    TB_CHECK(!bench.top->o_irq && bench.read(DHK_REG_IRQ_STATUS) == (DHK_IRQ_DONE_MASK | DHK_IRQ_ERROR_MASK),
             "causes pending with o_irq %d", bench.top->o_irq);

    bench.lite->max_gap = 30;
    long apart = 0;
    for (int i = 0; i < 16; ++i) {
      Lite::Order order = (i / 2) % 2 ? Lite::Order::DATA_FIRST : Lite::Order::ADDRESS_FIRST;
      uint32_t enable = i % 2 ? 0 : DHK_IRQ_ERROR_MASK;
      uint64_t change_before = irq_change;
      uint8_t resp = bench.write(DHK_REG_IRQ_ENABLE, enable, 0xF, order);
      uint64_t accepted = std::max(aw_cycle, w_cycle);
      bench.ticks(4);
      apart += (aw_cycle > w_cycle ? aw_cycle - w_cycle : w_cycle - aw_cycle) >= 5;
      TB_CHECK(resp == AXI_OKAY && irq_change != change_before && irq_change >= accepted && irq_change <= accepted + 2,
               "IRQ_ENABLE 0x%x with AW in cycle %lu and W in %lu: o_irq changed in cycle %lu", enable,
               (unsigned long)aw_cycle, (unsigned long)w_cycle, (unsigned long)irq_change);
    }

    // Doorbells
    for (int i = 0; i < 4; ++i) {
      Lite::Order order = i % 2 ? Lite::Order::DATA_FIRST : Lite::Order::ADDRESS_FIRST;
      refused = jobs.refused_descriptor();
      sw.post(refused);
      size_t reads = bench.mem->read_log().size();
      bench.write(DHK_REG_DESC_TAIL, sw.tail, 0xF, order);
      uint64_t accepted = std::max(aw_cycle, w_cycle);
      apart += (aw_cycle > w_cycle ? aw_cycle - w_cycle : w_cycle - aw_cycle) >= 5;
      bench.wait_for([&] { return sw.comp_count() == uint16_t(sw.comp_head + 1); }, JOB_LIMIT, "refused record");
      const auto& log = bench.mem->read_log();
      TB_CHECK(log.size() > reads && log[reads].accept_cycle >= accepted,
               "doorbell with AW in cycle %lu and W in %lu: fetch in cycle %lu", (unsigned long)aw_cycle,
               (unsigned long)w_cycle, log.size() > reads ? (unsigned long)log[reads].accept_cycle : 0ul);
      std::vector<Record> records = sw.collect();
      TB_CHECK(records.size() == 1 && records[0].tag == refused.tag, "record of a split doorbell");
    }
    bench.lite->max_gap = 0;
    std::printf("%ld of 20 writes with address and data 5 or more cycles apart\n", apart);
    TB_CHECK(apart >= 5, "only %ld writes with address and data 5 or more cycles apart", apart);
    bench.write_ok(DHK_REG_IRQ_ENABLE, ALL_IRQ);
    sw.clear_irq();
  }

  // MISALIGNED DECAPS INPUT
  void refuse_decaps_in_addr_misaligned() {
    restore_slots();
    uint32_t slots_before = slots();
    Bytes m = random_bytes(jobs.rng(), 32);
    dhk::EncapsResult encapsulated = dhk::mlkem_encaps(SET, key_memory.pair.ek, m.data());
    const std::pair<int, uint32_t> refusals[] = {{0, C_A + 8}, {1, C_A + 1}, {0, C_A + 0xF}};
    for (const auto& [slot, in_addr] : refusals) {
      Descriptor decaps = decaps_descriptor(slot, encapsulated.c, C_A, K_A);
      decaps.in_addr = in_addr;
      size_t reads = bench.mem->read_log().size();
      size_t writes = bench.mem->write_log().size();
      size_t words = bench.entropy->taken().size();
      size_t offers_before = bench.keybus->offers().size();
      JobResult result = sw.run(decaps, JOB_LIMIT);
      TB_CHECK(result.completed && result.record.status == DHK_ST_BAD_DESCRIPTOR,
               "DECAPS of slot %d with in_addr 0x%08x: %s", slot, in_addr, status_name(result.record.status));
      size_t job_reads = 0;
      const auto& log = bench.mem->read_log();
      uint32_t ring_end = sw.desc_base + (DHK_DESC_BYTES << sw.desc_log2);
      for (size_t i = reads; i < log.size(); ++i) job_reads += log[i].addr < sw.desc_base || log[i].addr >= ring_end;
      TB_CHECK(job_reads == 0 && bench.entropy->taken().size() == words && job_writes(bench, sw, writes).empty() &&
                   bench.keybus->offers().size() == offers_before,
               "DECAPS with in_addr 0x%08x: %zu input reads, entropy taken or an output", in_addr, job_reads);
    }
    TB_CHECK(slots() == slots_before, "slots changed by refused DECAPS jobs");
    jobs.decaps_fresh(SET, 0, key_memory, "slot 0 after the refusals");
  }

  // UNUSED FIELDS OF ENCAPS AND KEYGEN
  void keygen_encaps_unused_fields() {
    restore_slots();
    JobResult cleared = sw.run(jobs.zeroize_descriptor(2), JOB_LIMIT);
    TB_CHECK(cleared.completed && cleared.record.status == DHK_ST_OK, "ZEROIZE of slot 2");
    uint32_t slots_before = slots();

    // ENCAPS naming an empty slot, key-bus policy, key_addr misaligned
    bench.mem->write_bytes(EK_A, key_spare.pair.ek);
    Descriptor encaps = encaps_descriptor(EK_A, OUT_A, K_A + 0xF1, DHK_POLICY_KEYBUS);
    encaps.slot = 2;
    size_t words = bench.entropy->taken().size();
    size_t offers_before = bench.keybus->offers().size();
    bench.mem->clear_written();
    JobResult result = sw.run(encaps, JOB_LIMIT);
    TB_CHECK(result.completed && result.record.status == DHK_ST_OK, "ENCAPS with unused fields: %s",
             status_name(result.record.status));
    TB_CHECK(size_t(result.entropy_words) == seed_job_words(1), "ENCAPS took %ld entropy words", result.entropy_words);
    Bytes m = draw_seeds(bench.entropy->taken(), words, 1).seeds[0];
    dhk::EncapsResult expected = dhk::mlkem_encaps(SET, key_spare.pair.ek, m.data());
    TB_CHECK(bench.mem->read_bytes(OUT_A, expected.c.size()) == expected.c, "ENCAPS c differs from the model");
    Delivery got = delivery_since(bench, K_A, offers_before);
    got.k_bytes_written = bench.mem->written_in(K_A, 0x200);
    check_delivery(tb_checks, got, DHK_POLICY_KEYBUS, expected.K, encaps.tag, "ENCAPS with unused fields");
    TB_CHECK(slots() == slots_before, "ENCAPS changed the slots: 0x%08x, was 0x%08x", slots(), slots_before);

    // KEYGEN with in_addr and key_addr misaligned
    Descriptor keygen = keygen_descriptor(2, OUT_B, DHK_POLICY_MEMORY);
    keygen.in_addr = 0x00000013;
    keygen.key_addr = 0xFFFFFFF9;
    words = bench.entropy->taken().size();
    result = sw.run(keygen, JOB_LIMIT);
    TB_CHECK(result.completed && result.record.status == DHK_ST_OK, "KEYGEN with unused fields: %s",
             status_name(result.record.status));
    TB_CHECK(size_t(result.entropy_words) == seed_job_words(2), "KEYGEN took %ld entropy words", result.entropy_words);
    std::vector<Bytes> seeds = draw_seeds(bench.entropy->taken(), words, 2).seeds;
    dhk::KeyPair pair = dhk::mlkem_keygen(SET, seeds[0].data(), seeds[1].data());
    TB_CHECK(bench.mem->read_bytes(OUT_B, pair.ek.size()) == pair.ek, "KEYGEN ek differs from the model");
    uint32_t st = status();
    TB_CHECK((DHK_FIELD(st, STATUS_SLOT_VALID) & 4u) && !(DHK_FIELD(st, STATUS_SLOT_POLICY) & 4u),
             "slot 2 after KEYGEN: STATUS 0x%08x", st);
    ModelKey generated;
    generated.pset = SET;
    generated.pair = pair;
    jobs.decaps_fresh(SET, 2, generated, "DECAPS of the generated key");
  }

  // PORT ORDER OF QUEUED JOBS
  struct Planned {
    Descriptor desc;
    uint16_t number = 0;
    uint32_t in_size = 0;
    uint32_t out_size = 0;
    bool k_memory = false;
    bool offer = false;
    size_t words = 0;
  };

  void ports_order_of_queued_jobs() {
    restore_slots();
    wait_idle();
    bench.keybus->mode = KeyBusSink::Mode::AFTER;
    bench.keybus->ready_after = 40;
    dhk::Params p = dhk::params(SET);
    bench.mem->write_bytes(EK_A, key_spare.pair.ek);
    bench.mem->write_bytes(EK_B, key_spare.pair.ek);
    Bytes m0 = random_bytes(jobs.rng(), 32);
    Bytes m1 = random_bytes(jobs.rng(), 32);
    dhk::EncapsResult to_memory = dhk::mlkem_encaps(SET, key_memory.pair.ek, m0.data());
    dhk::EncapsResult to_keybus = dhk::mlkem_encaps(SET, key_keybus.pair.ek, m1.data());

    std::vector<Planned> list(5);
    list[0].desc = encaps_descriptor(EK_A, OUT_A, K_A, DHK_POLICY_MEMORY);
    list[0].in_size = uint32_t(p.ek_bytes);
    list[0].out_size = uint32_t(p.ct_bytes);
    list[0].k_memory = true;
    list[0].words = seed_job_words(1);
    list[1].desc = encaps_descriptor(EK_B, OUT_B, K_B, DHK_POLICY_KEYBUS);
    list[1].in_size = uint32_t(p.ek_bytes);
    list[1].out_size = uint32_t(p.ct_bytes);
    list[1].offer = true;
    list[1].words = seed_job_words(1);
    list[2].desc = keygen_descriptor(2, OUT_C, DHK_POLICY_MEMORY);
    list[2].out_size = uint32_t(p.ek_bytes);
    list[2].words = seed_job_words(2);
    list[3].desc = decaps_descriptor(0, to_memory.c, C_A, K_A + 0x100);
    list[3].in_size = uint32_t(p.ct_bytes);
    list[3].k_memory = true;
    list[3].words = RESEED_WORDS;
    list[4].desc = decaps_descriptor(1, to_keybus.c, C_B, K_B + 0x100);
    list[4].in_size = uint32_t(p.ct_bytes);
    list[4].offer = true;
    list[4].words = RESEED_WORDS;

    size_t from = ports.size();
    size_t words_before = bench.entropy->taken().size();
    size_t offers_before = bench.keybus->offers().size();
    for (Planned& job : list) job.number = sw.post(job.desc);
    sw.doorbell();
    bench.wait_for([&] { return sw.comp_count() == uint16_t(list.back().number + 1); }, 5 * JOB_LIMIT, "five records");
    std::vector<Record> records = sw.collect();
    sw.clear_irq();
    bench.keybus->mode = KeyBusSink::Mode::ALWAYS;
    TB_CHECK(records.size() == list.size(), "%zu records for five jobs", records.size());
    for (size_t i = 0; i < records.size() && i < list.size(); ++i) {
      TB_CHECK(records[i].status == DHK_ST_OK && records[i].tag == list[i].desc.tag && records[i].seq == list[i].number,
               "record %zu: status %s tag 0x%x seq %u", i, status_name(records[i].status), records[i].tag,
               records[i].seq);
    }

    // Results against the model
    const auto& taken = bench.entropy->taken();
    size_t total = 0;
    for (const Planned& job : list) total += job.words;
    TB_CHECK(taken.size() - words_before == total, "%zu entropy words for five jobs, expected %zu",
             taken.size() - words_before, total);
    if (taken.size() - words_before == total) {
      Bytes m = draw_seeds(taken, words_before, 1).seeds[0];
      dhk::EncapsResult first = dhk::mlkem_encaps(SET, key_spare.pair.ek, m.data());
      TB_CHECK(bench.mem->read_bytes(OUT_A, first.c.size()) == first.c && bench.mem->read_bytes(K_A, 32) == first.K,
               "memory ENCAPS: c or K differs from the model");
      m = draw_seeds(taken, words_before + list[0].words, 1).seeds[0];
      dhk::EncapsResult second = dhk::mlkem_encaps(SET, key_spare.pair.ek, m.data());
      TB_CHECK(bench.mem->read_bytes(OUT_B, second.c.size()) == second.c, "key-bus ENCAPS: c differs from the model");
      std::vector<Bytes> seeds = draw_seeds(taken, words_before + list[0].words + list[1].words, 2).seeds;
      dhk::KeyPair pair = dhk::mlkem_keygen(SET, seeds[0].data(), seeds[1].data());
      TB_CHECK(bench.mem->read_bytes(OUT_C, pair.ek.size()) == pair.ek, "KEYGEN: ek differs from the model");
      TB_CHECK(bench.mem->read_bytes(K_A + 0x100, 32) == to_memory.K, "memory DECAPS: K differs from the model");
      const auto& offers = bench.keybus->offers();
      TB_CHECK(offers.size() == offers_before + 2, "%zu offers, expected two", offers.size() - offers_before);
      if (offers.size() == offers_before + 2) {
        TB_CHECK(offers[offers_before].taken && offers[offers_before].key == second.K &&
                     offers[offers_before].tag == list[1].desc.tag,
                 "key-bus ENCAPS: offer differs from the model");
        TB_CHECK(offers[offers_before + 1].taken && offers[offers_before + 1].key == to_keybus.K &&
                     offers[offers_before + 1].tag == list[4].desc.tag,
                 "key-bus DECAPS: offer differs from the model");
      }
    }

    // Order on the ports
    const auto& events = ports.events();
    const auto& offers = bench.keybus->offers();
    std::vector<uint64_t> es_cycles;
    for (size_t i = from; i < events.size(); ++i) {
      if (events[i].kind == PortEvent::ES_WORD) es_cycles.push_back(events[i].cycle);
    }
    size_t word_index = 0;
    size_t offer_index = offers_before;
    uint64_t previous_record = 0;
    for (size_t i = 0; i < list.size(); ++i) {
      const Planned& job = list[i];
      const Descriptor& d = job.desc;
      std::string what = "job " + std::to_string(i);
      uint32_t entry = comp_entry(job.number);
      uint64_t record_aw = ports.first(from, PortEvent::AW, entry, entry + DHK_COMP_BYTES);
      uint64_t record_b = ports.first(from, PortEvent::B, entry, entry + DHK_COMP_BYTES);
      TB_CHECK(record_aw && record_b, "%s: record burst not seen", what.c_str());

      uint64_t first_in = job.in_size ? ports.first(from, PortEvent::AR, d.in_addr, d.in_addr + job.in_size) : 0;
      uint64_t last_in = job.in_size ? ports.last(from, PortEvent::R_LAST, d.in_addr, d.in_addr + job.in_size) : 0;
      uint64_t first_word = word_index < es_cycles.size() ? es_cycles[word_index] : 0;
      uint64_t last_word = word_index + job.words - 1 < es_cycles.size() ? es_cycles[word_index + job.words - 1] : 0;
      word_index += job.words;
      uint64_t out_aw = job.out_size ? ports.first(from, PortEvent::AW, d.out_addr, d.out_addr + job.out_size) : 0;
      uint64_t out_b = job.out_size ? ports.last(from, PortEvent::B, d.out_addr, d.out_addr + job.out_size) : 0;
      uint64_t k_aw = job.k_memory ? ports.first(from, PortEvent::AW, d.key_addr, d.key_addr + 32) : 0;
      uint64_t k_b = job.k_memory ? ports.first(from, PortEvent::B, d.key_addr, d.key_addr + 32) : 0;
      uint64_t offer_start = 0, offer_end = 0;
      if (job.offer && offer_index < offers.size()) {
        offer_start = offers[offer_index].start;
        offer_end = offers[offer_index].end;
        ++offer_index;
      }
      uint64_t first_output = 0;
      for (uint64_t t : {out_aw, k_aw, offer_start}) {
        if (t && (!first_output || t < first_output)) first_output = t;
      }
      TB_CHECK(first_output && first_word && last_word && (!job.in_size || (first_in && last_in)),
               "%s: an input, output or entropy word not seen on the ports", what.c_str());
      std::printf("%s: input %lu to %lu, words %lu to %lu, output %lu, c done %lu, K %lu, offer %lu to %lu, record %lu to %lu\n",
                  what.c_str(), (unsigned long)first_in, (unsigned long)last_in, (unsigned long)first_word,
                  (unsigned long)last_word, (unsigned long)first_output, (unsigned long)out_b, (unsigned long)k_aw,
                  (unsigned long)offer_start, (unsigned long)offer_end, (unsigned long)record_aw,
                  (unsigned long)record_b);

      if (i > 0) {
        TB_CHECK((!first_in || first_in > previous_record) && first_word > previous_record,
                 "%s: input read at %lu or entropy word at %lu before the record response of the job ahead at %lu",
                 what.c_str(), (unsigned long)first_in, (unsigned long)first_word, (unsigned long)previous_record);
      }
      TB_CHECK(last_in < first_output && last_word < first_output,
               "%s: input at %lu or entropy at %lu after the first output at %lu", what.c_str(), (unsigned long)last_in,
               (unsigned long)last_word, (unsigned long)first_output);
      if (d.opcode == DHK_OP_ENCAPS) {
        uint64_t k_start = job.k_memory ? k_aw : offer_start;
        TB_CHECK(out_b && k_start > out_b, "%s: K at %lu before the last c response at %lu", what.c_str(),
                 (unsigned long)k_start, (unsigned long)out_b);
      }
      TB_CHECK(record_aw > out_b && record_aw > k_b && record_aw >= offer_end,
               "%s: record issued at %lu before its outputs ended (c %lu, K %lu, offer %lu)", what.c_str(),
               (unsigned long)record_aw, (unsigned long)out_b, (unsigned long)k_b, (unsigned long)offer_end);
      previous_record = record_b;
    }
  }

  // EK_MODULUS AFTER THE WHOLE INPUT
  void ek_modulus_reads_whole_input() {
    restore_slots();
    dhk::Params p = dhk::params(SET);

    // IMPORT, the first or the last ek value 4095 under a matching H(ek)
    size_t values = size_t(256) * size_t(p.k);
    for (size_t index : {size_t(0), values - 1}) {
      std::string what = "IMPORT with ek value " + std::to_string(index) + " at 4095";
      Bytes dk = key_spare.pair.dk;
      put12(dk, dk_ek_offset(SET), index, 4095);
      Bytes ek(dk.begin() + long(dk_ek_offset(SET)), dk.begin() + long(dk_ek_offset(SET) + p.ek_bytes));
      Bytes hash = dhk::sha3_256(ek);
      std::copy(hash.begin(), hash.end(), dk.begin() + long(dk_hash_offset(SET)));
      TB_CHECK(!dhk::ek_modulus_ok(SET, ek) && dhk::dk_hash_ok(SET, dk), "%s: the model does not see the dk as meant",
               what.c_str());
      bench.mem->write_bytes(DK_A, dk);
      Descriptor import;
      import.opcode = DHK_OP_IMPORT;
      import.pset = SET;
      import.slot = 3;
      import.tag = jobs.next_tag();
      import.in_addr = DK_A;
      size_t reads = bench.mem->read_log().size();
      size_t writes = bench.mem->write_log().size();
      JobResult result = sw.run(import, JOB_LIMIT);
      TB_CHECK(result.completed && result.record.status == DHK_ST_EK_MODULUS, "%s: %s", what.c_str(),
               status_name(result.record.status));
      TB_CHECK(result.entropy_words == long(RESEED_WORDS), "%s took %ld entropy words", what.c_str(),
               result.entropy_words);
      std::vector<int> counts = beat_reads(reads, DK_A, p.dk_bytes);
      long wrong = std::count_if(counts.begin(), counts.end(), [](int n) { return n != 1; });
      TB_CHECK(wrong == 0, "%s: %ld of %zu dk beats not read exactly once", what.c_str(), wrong, counts.size());
      for (size_t i = 0; i < counts.size(); ++i) {
        if (counts[i] != 1) std::printf("%s: dk bytes %zu to %zu read %d times\n", what.c_str(), 16 * i, 16 * i + 15, counts[i]);
      }
      TB_CHECK(job_writes(bench, sw, writes).empty(), "%s wrote outside the ring", what.c_str());
      uint32_t st = status();
      TB_CHECK(!(DHK_FIELD(st, STATUS_SLOT_VALID) & 8u) && !(DHK_FIELD(st, STATUS_SLOT_POLICY) & 8u),
               "%s: slot 3 left with STATUS 0x%08x", what.c_str(), st);
    }

    // ENCAPS, first ek value 3329
    Bytes ek = key_spare.pair.ek;
    put12(ek, 0, 0, 3329);
    bench.mem->write_bytes(EK_A, ek);
    Descriptor encaps = encaps_descriptor(EK_A, OUT_A, K_A, DHK_POLICY_MEMORY);
    size_t offers_before = bench.keybus->offers().size();
    size_t reads = bench.mem->read_log().size();
    size_t writes = bench.mem->write_log().size();
    JobResult result = sw.run(encaps, JOB_LIMIT);
    TB_CHECK(result.completed && result.record.status == DHK_ST_EK_MODULUS, "ENCAPS with ek value 3329: %s",
             status_name(result.record.status));
    TB_CHECK(size_t(result.entropy_words) == seed_job_words(1), "ENCAPS with ek value 3329 took %ld entropy words",
             result.entropy_words);
    std::vector<int> counts = beat_reads(reads, EK_A, p.ek_bytes);
    long wrong = std::count_if(counts.begin(), counts.end(), [](int n) { return n != 1; });
    TB_CHECK(wrong == 0, "ENCAPS with ek value 3329: %ld of %zu ek beats not read exactly once", wrong, counts.size());
    TB_CHECK(job_writes(bench, sw, writes).empty() && bench.keybus->offers().size() == offers_before,
             "ENCAPS with ek value 3329 wrote an output or offered K");
  }

  // ENTROPY ERROR OUTSIDE THE LOAD PHASE
  void es_error_outside_load_phase() {
    restore_slots();
    wait_idle();
    long error_cycles = bench.entropy->error_cycles();
    uint32_t before = status();
    bench.entropy->fail_after(0);
    bench.ticks(300);
    bench.entropy->clear_failure();
    TB_CHECK(bench.entropy->error_cycles() == error_cycles && status() == before,
             "i_es_error while idle: %ld error cycles counted, STATUS 0x%08x (was 0x%08x)",
             bench.entropy->error_cycles() - error_cycles, status(), before);

    // DECAPS with i_es_error raised after its tenth word and held to the record
    bench.entropy->fail_after(long(RESEED_WORDS));
    jobs.decaps_fresh(SET, 0, key_memory, "DECAPS with i_es_error after the load words");
    bench.entropy->clear_failure();
    TB_CHECK(bench.entropy->error_cycles() == error_cycles, "DECAPS: o_es_ready high after its ten words");

    // ENCAPS with i_es_error raised after its last word
    bench.mem->write_bytes(EK_A, key_spare.pair.ek);
    Descriptor encaps = encaps_descriptor(EK_A, OUT_A, K_A, DHK_POLICY_MEMORY);
    size_t words = bench.entropy->taken().size();
    bench.entropy->fail_after(long(seed_job_words(1)));
    JobResult result = sw.run(encaps, JOB_LIMIT);
    bench.entropy->clear_failure();
    TB_CHECK(result.completed && result.record.status == DHK_ST_OK, "ENCAPS with i_es_error after its words: %s",
             status_name(result.record.status));
    TB_CHECK(bench.entropy->error_cycles() == error_cycles, "ENCAPS: o_es_ready high after its last word");
    Bytes m = draw_seeds(bench.entropy->taken(), words, 1).seeds[0];
    dhk::EncapsResult expected = dhk::mlkem_encaps(SET, key_spare.pair.ek, m.data());
    TB_CHECK(bench.mem->read_bytes(OUT_A, expected.c.size()) == expected.c && bench.mem->read_bytes(K_A, 32) == expected.K,
             "ENCAPS with i_es_error after its words: c or K differs from the model");
  }

  // ONE-CYCLE ENTROPY ERROR
  // i_es_error is lowered after the first cycle in which it counts, so any later word would be taken.
  void es_error_pulse(const Descriptor& desc, long words_first, const char* what) {
    size_t words = bench.entropy->taken().size();
    long error_cycles = bench.entropy->error_cycles();
    size_t writes = bench.mem->write_log().size();
    size_t offers_before = bench.keybus->offers().size();
    ready_after_pulse = 0;
    pulse_cycle = 0;
    pulse_armed = true;
    bench.entropy->fail_after(words_first);
    JobResult result = sw.run(desc, JOB_LIMIT);
    ready_watch = false;
    pulse_armed = false;
    bench.entropy->clear_failure();
    TB_CHECK(pulse_cycle != 0, "%s: the error cycle never came", what);
    TB_CHECK(result.completed && result.record.status == DHK_ST_ES_FAILURE, "%s: status %s, expected ES_FAILURE", what,
             status_name(result.record.status));
    TB_CHECK(long(bench.entropy->taken().size() - words) == words_first && bench.entropy->error_cycles() == error_cycles + 1,
             "%s: %zu words taken (expected %ld), %ld error cycles", what, bench.entropy->taken().size() - words,
             words_first, bench.entropy->error_cycles() - error_cycles);
    TB_CHECK(ready_after_pulse == 0, "%s: o_es_ready high in %ld cycles after the error", what, ready_after_pulse);
    TB_CHECK(job_writes(bench, sw, writes).empty() && bench.keybus->offers().size() == offers_before,
             "%s: an output was written or K offered", what);
  }

  void es_error_pulse_ends_load() {
    restore_slots();
    if (!(DHK_FIELD(status(), STATUS_SLOT_VALID) & 8u)) jobs.import_ok(SET, 3, key_spare.pair.dk, DHK_POLICY_MEMORY);
    es_error_pulse(keygen_descriptor(3, OUT_A, DHK_POLICY_MEMORY), 5, "KEYGEN with an error after 5 words");
    uint32_t st = status();
    TB_CHECK(!(DHK_FIELD(st, STATUS_SLOT_VALID) & 8u), "slot 3 after the failed KEYGEN: STATUS 0x%08x", st);

    Bytes m = random_bytes(jobs.rng(), 32);
    dhk::EncapsResult encapsulated = dhk::mlkem_encaps(SET, key_memory.pair.ek, m.data());
    es_error_pulse(decaps_descriptor(0, encapsulated.c, C_A, K_A), 3, "DECAPS with an error after 3 words");
    TB_CHECK(bench.mem->read_bytes(K_A, 32) == Bytes(32, K_POISON), "DECAPS with an entropy error wrote K");
    TB_CHECK(DHK_FIELD(status(), STATUS_SLOT_VALID) & 1u, "slot 0 lost after the entropy error");
    jobs.decaps_fresh(SET, 0, key_memory, "DECAPS after the entropy error");
  }

  // SLOW ENTROPY
  // With the last entropy word later than every input beat, the time from that word to the
  // first output is the compute phase plus a fixed start, the same for any source rate.
  uint64_t gap_after_last_word(const Descriptor& desc, uint32_t out_lo, uint32_t out_bytes, int percent,
                               const char* what) {
    bench.entropy->valid_percent = percent;
    size_t from = ports.size();
    JobResult result = sw.run(desc, JOB_LIMIT);
    bench.entropy->valid_percent = 100;
    TB_CHECK(result.completed && result.record.status == DHK_ST_OK, "%s at %d percent: %s", what, percent,
             status_name(result.record.status));
    uint64_t last_word = ports.last(from, PortEvent::ES_WORD);
    uint64_t last_in = desc.in_addr ? ports.last(from, PortEvent::R_LAST, desc.in_addr, desc.in_addr + 0x1000) : 0;
    uint64_t first_out = ports.first(from, PortEvent::AW, out_lo, out_lo + out_bytes);
    std::printf("%s at %d percent: last input %lu, last word %lu, first output %lu\n", what, percent,
                (unsigned long)last_in, (unsigned long)last_word, (unsigned long)first_out);
    TB_CHECK(last_word > last_in && first_out > last_word, "%s at %d percent: the last word did not end the load phase",
             what, percent);
    return first_out - last_word;
  }

  void slow_entropy_keeps_compute_length() {
    restore_slots();
    std::vector<uint64_t> gaps;
    Bytes m = random_bytes(jobs.rng(), 32);
    dhk::EncapsResult encapsulated = dhk::mlkem_encaps(SET, key_memory.pair.ek, m.data());
    for (int percent : {2, 1}) {
      Descriptor decaps = decaps_descriptor(0, encapsulated.c, C_A, K_A);
      gaps.push_back(gap_after_last_word(decaps, K_A, 32, percent, "DECAPS"));
      TB_CHECK(bench.mem->read_bytes(K_A, 32) == encapsulated.K, "DECAPS with a slow source: K differs from the model");
    }
    TB_CHECK(gaps[0] == gaps[1], "DECAPS: %lu cycles from the last word to K at 2 percent, %lu at 1 percent",
             (unsigned long)gaps[0], (unsigned long)gaps[1]);

    gaps.clear();
    for (int percent : {3, 1}) {
      Descriptor keygen = keygen_descriptor(3, OUT_A, DHK_POLICY_MEMORY);
      size_t words = bench.entropy->taken().size();
      gaps.push_back(gap_after_last_word(keygen, OUT_A, uint32_t(dhk::params(SET).ek_bytes), percent, "KEYGEN"));
      std::vector<Bytes> seeds = draw_seeds(bench.entropy->taken(), words, 2).seeds;
      dhk::KeyPair pair = dhk::mlkem_keygen(SET, seeds[0].data(), seeds[1].data());
      TB_CHECK(bench.mem->read_bytes(OUT_A, pair.ek.size()) == pair.ek, "KEYGEN with a slow source: ek differs");
    }
    TB_CHECK(gaps[0] == gaps[1], "KEYGEN: %lu cycles from the last word to ek at 3 percent, %lu at 1 percent",
             (unsigned long)gaps[0], (unsigned long)gaps[1]);
  }

  // RECORD VISIBILITY
  // COMP_COUNT and IRQ_STATUS are read back to back around the record. Reads whose data is
  // shown no later than the cycle after the B handshake must see the old value, and reads
  // accepted two or more cycles after it the new one. The start is shifted one cycle per round
  // so that both edges are met exactly.
  void record_visible_from_second_cycle() {
    restore_slots();
    wait_idle();
    sw.clear_irq();
    bool old_edge[2] = {false, false};
    bool new_edge[2] = {false, false};
    const uint32_t regs[2] = {DHK_REG_COMP_COUNT, DHK_REG_IRQ_STATUS};
    for (int round = 0; round < 10; ++round) {
      uint16_t count = sw.comp_count();
      Descriptor refused = jobs.refused_descriptor();
      uint16_t number = sw.post(refused);
      uint32_t entry = comp_entry(number);
      size_t from = ports.size();
      uint64_t start = bench.cycle;
      sw.doorbell();
      bench.ticks(uint64_t(round));
      size_t reads_from = lite_reads.size();
      uint64_t response = 0;
      while (!response || bench.cycle < response + 10) {
        bench.read(regs[0]);
        bench.read(regs[1]);
        if (!response) response = ports.first(from, PortEvent::B, entry, entry + DHK_COMP_BYTES);
        if (bench.cycle > start + JOB_LIMIT) break;
      }
      TB_CHECK(response != 0, "round %d: record response not seen", round);
      for (size_t i = reads_from; i < lite_reads.size(); ++i) {
        const LiteRead& read = lite_reads[i];
        int which = read.addr == regs[0] ? 0 : 1;
        uint32_t old_value = which == 0 ? count : 0;
        uint32_t new_value = which == 0 ? uint16_t(count + 1) : (DHK_IRQ_DONE_MASK | DHK_IRQ_ERROR_MASK);
        if (read.r_cycle <= response + 1) {
          TB_CHECK(read.data == old_value, "round %d: 0x%03x shown in cycle %+ld of the B handshake reads 0x%x, old 0x%x",
                   round, read.addr, long(read.r_cycle) - long(response), read.data, old_value);
          old_edge[which] = old_edge[which] || read.r_cycle == response + 1;
        }
        if (read.ar_cycle >= response + 2) {
          TB_CHECK(read.data == new_value,
                   "round %d: 0x%03x accepted in cycle %+ld of the B handshake reads 0x%x, new 0x%x", round, read.addr,
                   long(read.ar_cycle) - long(response), read.data, new_value);
          new_edge[which] = new_edge[which] || read.ar_cycle == response + 2;
        }
      }
      std::vector<Record> records = sw.collect();
      TB_CHECK(records.size() == 1 && records[0].status == DHK_ST_BAD_DESCRIPTOR, "round %d: record", round);
      sw.clear_irq();
    }
    for (int which = 0; which < 2; ++which) {
      TB_CHECK(old_edge[which] && new_edge[which], "0x%03x: the read edges were not met (old %d, new %d)", regs[which],
               old_edge[which], new_edge[which]);
    }
  }

  // LATENCY PER PROGRAM
  // Both jobs of a pair use the same buffers, so that the bursts and the memory timing match.
  void equal_latency_per_program() {
    restore_slots();
    wait_idle();
    struct Pair {
      const char* what;
      std::function<Descriptor(int)> make;
    };
    ModelKey second_key = model_key(SET, 0x5BEB4);
    const std::vector<Pair> pairs = {
        {"IMPORT",
         [&](int run) {
           bench.mem->write_bytes(DK_A, run ? second_key.pair.dk : key_spare.pair.dk);
           Descriptor desc;
           desc.opcode = DHK_OP_IMPORT;
           desc.pset = SET;
           desc.slot = 3;
           desc.tag = jobs.next_tag();
           desc.in_addr = DK_A;
           return desc;
         }},
        {"ENCAPS",
         [&](int run) {
           bench.mem->write_bytes(EK_A, run ? second_key.pair.ek : key_spare.pair.ek);
           return encaps_descriptor(EK_A, OUT_A, K_A, DHK_POLICY_MEMORY);
         }},
        {"KEYGEN", [&](int) { return keygen_descriptor(3, OUT_B, DHK_POLICY_MEMORY); }},
        {"ZEROIZE", [&](int) { return jobs.zeroize_descriptor(3); }},
    };
    for (const Pair& pair : pairs) {
      uint64_t cycles[2] = {0, 0};
      for (int run = 0; run < 2; ++run) {
        JobResult result = sw.run(pair.make(run), JOB_LIMIT);
        TB_CHECK(result.completed && result.record.status == DHK_ST_OK, "%s run %d: %s", pair.what, run,
                 status_name(result.record.status));
        cycles[run] = result.cycles;
      }
      std::printf("%s: %lu and %lu cycles from doorbell to interrupt\n", pair.what, (unsigned long)cycles[0],
                  (unsigned long)cycles[1]);
      TB_CHECK(cycles[0] == cycles[1], "%s: %lu and %lu cycles from doorbell to interrupt", pair.what,
               (unsigned long)cycles[0], (unsigned long)cycles[1]);
    }
  }

  // DESC_HEAD AND THE FETCH DATA
  // DESC_HEAD is read back to back through a slow fetch. No read shown up to the last beat of
  // the fetch may see it advanced, and it must have advanced by the record.
  void desc_head_follows_fetch_data() {
    restore_slots();
    wait_idle();
    bench.mem->config().latency = 400;
    for (int round = 0; round < 3; ++round) {
      uint16_t head = uint16_t(bench.read(DHK_REG_DESC_HEAD));
      Descriptor refused = jobs.refused_descriptor();
      uint16_t number = sw.post(refused);
      uint32_t entry = sw.desc_base + DHK_DESC_BYTES * (number & ((1u << sw.desc_log2) - 1));
      size_t from = ports.size();
      size_t reads_from = lite_reads.size();
      sw.doorbell();
      uint64_t fetched = 0;
      uint64_t start = bench.cycle;
      while (!fetched || bench.cycle < fetched + 20) {
        bench.read(DHK_REG_DESC_HEAD);
        if (!fetched) fetched = ports.first(from, PortEvent::R_LAST, entry, entry + DHK_DESC_BYTES);
        if (bench.cycle > start + JOB_LIMIT) break;
      }
      TB_CHECK(fetched != 0, "round %d: the fetch data was not seen", round);
      long early = 0, before_data = 0;
      for (size_t i = reads_from; i < lite_reads.size(); ++i) {
        if (lite_reads[i].r_cycle > fetched || lite_reads[i].addr != DHK_REG_DESC_HEAD) continue;
        ++before_data;
        early += uint16_t(lite_reads[i].data) != head;
      }
      TB_CHECK(early == 0 && before_data > 50, "round %d: %ld of %ld reads before the fetch data saw DESC_HEAD advanced",
               round, early, before_data);
      if (sw.wait_irq(JOB_LIMIT, "record of the slow fetch")) {
        TB_CHECK(uint16_t(bench.read(DHK_REG_DESC_HEAD)) == uint16_t(head + 1), "round %d: DESC_HEAD 0x%x at the record",
                 round, bench.read(DHK_REG_DESC_HEAD));
        std::vector<Record> records = sw.collect();
        TB_CHECK(records.size() == 1 && records[0].tag == refused.tag, "round %d: record", round);
      }
      sw.clear_irq();
    }
    bench.mem->config().latency = 100;
  }

  // SOFT RESET KEEPS THE CONFIGURATION
  void soft_reset_keeps_configuration() {
    restore_slots();
    wait_idle();
    const uint32_t home_desc = sw.desc_base;
    const uint32_t home_comp = sw.comp_base;
    sw.desc_base = MOVED_DESC_RING;
    sw.desc_log2 = 4;
    sw.comp_base = MOVED_COMP_RING;
    sw.comp_log2 = 2;
    sw.collect();
    bench.write_ok(DHK_REG_DESC_BASE, sw.desc_base);
    bench.write_ok(DHK_REG_DESC_SIZE, sw.desc_log2);
    bench.write_ok(DHK_REG_COMP_BASE, sw.comp_base);
    bench.write_ok(DHK_REG_COMP_SIZE, sw.comp_log2);
    bench.write_ok(DHK_REG_IRQ_ENABLE, DHK_IRQ_DONE_MASK | DHK_IRQ_FATAL_MASK);
    bench.write_ok(DHK_REG_KEYBUS_TIMEOUT, 0x00ABCDE0);
    for (uint32_t i = 0; i < (1u << sw.comp_log2); ++i) sw.poison_record(uint16_t(i));
    JobResult refused = sw.run(jobs.refused_descriptor(), JOB_LIMIT);
    TB_CHECK(refused.completed && refused.record.status == DHK_ST_BAD_DESCRIPTOR, "refused job in the moved rings");

    // Soft reset in the load phase of a DECAPS
    bench.mem->config().latency = 300;
    Bytes m = random_bytes(jobs.rng(), 32);
    dhk::EncapsResult encapsulated = dhk::mlkem_encaps(SET, key_memory.pair.ek, m.data());
    Descriptor decaps = decaps_descriptor(0, encapsulated.c, C_A, K_A);
    uint16_t record_number = sw.comp_head;
    sw.post(decaps);
    size_t reads = bench.mem->read_log().size();
    sw.doorbell();
    bench.wait_for(
        [&] {
          const auto& log = bench.mem->read_log();
          for (size_t i = reads; i < log.size(); ++i) {
            if (log[i].addr == C_A) return true;
          }
          return false;
        },
        JOB_LIMIT, "first c read");
    bench.write_ok(DHK_REG_CTRL, DHK_CTRL_SOFT_RESET_MASK);
    wait_idle();
    bench.mem->config().latency = 100;
    bench.wait_for([&] { return bench.mem->idle(); }, 2000, "bursts complete");

    const std::pair<uint32_t, uint32_t> kept[] = {
        {DHK_REG_DESC_BASE, MOVED_DESC_RING}, {DHK_REG_DESC_SIZE, 4}, {DHK_REG_COMP_BASE, MOVED_COMP_RING},
        {DHK_REG_COMP_SIZE, 2}, {DHK_REG_IRQ_ENABLE, DHK_IRQ_DONE_MASK | DHK_IRQ_FATAL_MASK},
        {DHK_REG_KEYBUS_TIMEOUT, 0x00ABCDE0}, {DHK_REG_KEYBUS_LOCK, 0}};
    for (const auto& [reg, value] : kept) {
      uint32_t got = bench.read(reg);
      TB_CHECK(got == value, "register 0x%03x reads 0x%08x after the soft reset, expected 0x%08x", reg, got, value);
    }
    for (uint32_t reg : {DHK_REG_DESC_TAIL, DHK_REG_DESC_HEAD, DHK_REG_COMP_HEAD, DHK_REG_COMP_COUNT}) {
      TB_CHECK(bench.read(reg) == 0, "count 0x%03x reads 0x%x after the soft reset", reg, bench.read(reg));
    }
    uint32_t st = status();
    TB_CHECK((st & (DHK_STATUS_FATAL_MASK | DHK_STATUS_QUEUED_MASK)) == 0 && (DHK_FIELD(st, STATUS_SLOT_VALID) & 3u) == 3u,
             "STATUS 0x%08x after the soft reset", st);
    Record unwritten = sw.record_at(record_number);
    TB_CHECK(unwritten.status == 0xEE, "the soft reset wrote a record (status %u)", unwritten.status);

    // The next job starts at entry 0 of the moved rings
    sw.forget_counts();
    for (uint32_t i = 0; i < (1u << sw.comp_log2); ++i) sw.poison_record(uint16_t(i));
    sw.clear_irq();
    size_t writes = bench.mem->write_log().size();
    jobs.decaps_fresh(SET, 0, key_memory, "DECAPS in the moved rings after the soft reset");
    bool at_entry_0 = false;
    const auto& log = bench.mem->write_log();
    for (size_t i = writes; i < log.size(); ++i) at_entry_0 = at_entry_0 || log[i].addr == MOVED_COMP_RING;
    TB_CHECK(at_entry_0, "record after the soft reset not written at entry 0 of the moved ring");

    sw.desc_base = home_desc;
    sw.comp_base = home_comp;
    sw.desc_log2 = 3;
    sw.comp_log2 = 3;
    wait_idle();
    sw.collect();
    bench.write_ok(DHK_REG_KEYBUS_TIMEOUT, DHK_KEYBUS_TIMEOUT_RESET);
    sw.configure();
  }

  // KEYBUS_LOCK OVER ENCAPS AND KEYGEN
  // Only i_rst_n clears the lock, so the case ends with one.
  void keybus_lock_encaps_and_keygen() {
    restore_slots();
    bench.keybus->mode = KeyBusSink::Mode::ALWAYS;
    bench.write_ok(DHK_REG_KEYBUS_LOCK, 1);

    // ENCAPS under the memory policy with key_addr misaligned
    bench.mem->write_bytes(EK_A, key_spare.pair.ek);
    Descriptor encaps = encaps_descriptor(EK_A, OUT_A, K_A + 16, DHK_POLICY_MEMORY);
    size_t words = bench.entropy->taken().size();
    size_t offers_before = bench.keybus->offers().size();
    bench.mem->clear_written();
    JobResult result = sw.run(encaps, JOB_LIMIT);
    TB_CHECK(result.completed && result.record.status == DHK_ST_OK, "ENCAPS under KEYBUS_LOCK: %s",
             status_name(result.record.status));
    Bytes m = draw_seeds(bench.entropy->taken(), words, 1).seeds[0];
    dhk::EncapsResult expected = dhk::mlkem_encaps(SET, key_spare.pair.ek, m.data());
    TB_CHECK(bench.mem->read_bytes(OUT_A, expected.c.size()) == expected.c, "ENCAPS under KEYBUS_LOCK: c differs");
    Delivery got = delivery_since(bench, K_A, offers_before);
    got.k_bytes_written = bench.mem->written_in(K_A, 64);
    check_delivery(tb_checks, got, DHK_POLICY_KEYBUS, expected.K, encaps.tag, "ENCAPS under KEYBUS_LOCK");

    // KEYGEN under the memory policy stores the key-bus policy
    Descriptor keygen = keygen_descriptor(2, OUT_B, DHK_POLICY_MEMORY);
    words = bench.entropy->taken().size();
    result = sw.run(keygen, JOB_LIMIT);
    TB_CHECK(result.completed && result.record.status == DHK_ST_OK, "KEYGEN under KEYBUS_LOCK: %s",
             status_name(result.record.status));
    std::vector<Bytes> seeds = draw_seeds(bench.entropy->taken(), words, 2).seeds;
    dhk::KeyPair pair = dhk::mlkem_keygen(SET, seeds[0].data(), seeds[1].data());
    TB_CHECK(bench.mem->read_bytes(OUT_B, pair.ek.size()) == pair.ek, "KEYGEN under KEYBUS_LOCK: ek differs");
    uint32_t st = status();
    TB_CHECK((DHK_FIELD(st, STATUS_SLOT_VALID) & 4u) && (DHK_FIELD(st, STATUS_SLOT_POLICY) & 4u),
             "slot 2 after KEYGEN under KEYBUS_LOCK: STATUS 0x%08x", st);

    // The same reset and polling as at power-up, so the sweep must measure the same
    bench.reset(16);
    uint64_t sweep = sw.wait_sweep();
    TB_CHECK(sweep == first_sweep, "sweep after i_rst_n measured %lu cycles, %lu at power-up", (unsigned long)sweep,
             (unsigned long)first_sweep);
    TB_CHECK(bench.read(DHK_REG_KEYBUS_LOCK) == 0, "KEYBUS_LOCK set after i_rst_n");
    sw.forget_counts();
    sw.configure();
  }

  // I_RST_N OUT OF FATAL
  void rst_n_leaves_fatal() {
    wait_idle();
    Descriptor zeroize = jobs.zeroize_descriptor(2);
    uint16_t number = sw.post(zeroize);
    uint32_t entry = sw.desc_base + DHK_DESC_BYTES * (number & ((1u << sw.desc_log2) - 1));
    bench.mem->read_error_rule = [entry](const tb::AxiTxn& txn) -> uint8_t {
      return txn.addr == entry ? AXI_SLVERR : 0;
    };
    sw.doorbell();
    bench.wait_for([&] { return (status() & DHK_STATUS_FATAL_MASK) != 0; }, JOB_LIMIT, "FATAL after a fetch error");
    bench.ticks(200);
    bench.mem->read_error_rule = nullptr;
    uint32_t st = status();
    std::printf("STATUS 0x%08x after a fetch error\n", st);
    TB_CHECK((st & DHK_STATUS_FATAL_MASK) && bench.read(DHK_REG_IRQ_STATUS) == DHK_IRQ_FATAL_MASK,
             "fetch error: STATUS 0x%08x IRQ_STATUS 0x%x", st, bench.read(DHK_REG_IRQ_STATUS));

    bench.reset(16);
    sw.wait_sweep();
    st = status();
    TB_CHECK(st == 0 && bench.read(DHK_REG_IRQ_STATUS) == 0 && !bench.top->o_irq,
             "after i_rst_n from FATAL: STATUS 0x%08x IRQ_STATUS 0x%x", st, bench.read(DHK_REG_IRQ_STATUS));
    for (uint32_t reg : {DHK_REG_DESC_TAIL, DHK_REG_DESC_HEAD, DHK_REG_COMP_HEAD, DHK_REG_COMP_COUNT}) {
      TB_CHECK(bench.read(reg) == 0, "count 0x%03x reads 0x%x after i_rst_n", reg, bench.read(reg));
    }
    sw.forget_counts();
    sw.configure();
    JobResult result = sw.run(jobs.zeroize_descriptor(2), JOB_LIMIT);
    TB_CHECK(result.completed && result.record.status == DHK_ST_OK, "ZEROIZE after i_rst_n from FATAL: %s",
             status_name(result.record.status));
  }

  // GEOMETRY BEHIND A DOORBELL OF THE SWEEP
  // The descriptor posted in the sweep alone puts the rings in use.
  void geometry_behind_sweep_doorbell() {
    bench.reset(16);
    sw.forget_counts();
    sw.configure();
    uint32_t st = status();
    TB_CHECK(st & DHK_STATUS_SWEEP_MASK, "ring set-up did not fit in the sweep: STATUS 0x%08x", st);
    TB_CHECK(bench.read(DHK_REG_DESC_BASE) == sw.desc_base && bench.read(DHK_REG_COMP_SIZE) == sw.comp_log2,
             "ring set-up during the sweep not taken");
    Descriptor zeroize = jobs.zeroize_descriptor(2);
    uint16_t number = sw.post(zeroize);
    sw.doorbell();
    try_geometry(false, "descriptor posted during the sweep");
    st = status();
    TB_CHECK((st & DHK_STATUS_SWEEP_MASK) && (st & DHK_STATUS_BUSY_MASK) == 0 && bench.read(DHK_REG_DESC_HEAD) == 0,
             "the sweep ended before the geometry writes were done: STATUS 0x%08x", st);
    sw.wait_sweep();
    if (sw.wait_irq(JOB_LIMIT, "ZEROIZE posted during the sweep")) {
      std::vector<Record> records = sw.collect();
      TB_CHECK(records.size() == 1 && records[0].status == DHK_ST_OK && records[0].seq == number &&
                   records[0].tag == zeroize.tag,
               "ZEROIZE posted during the sweep");
    }
    sw.clear_irq();
    wait_idle();
    try_geometry(true, "after the sweep job");
  }

  // IRQ_STATUS CLEAR AROUND A RECORD
  // A record sets its causes in the cycle after its write response. A clear accepted in the
  // response cycle or the one after leaves them set, and one accepted a cycle later clears
  // them. The time from doorbell to record response of a refused descriptor on an idle engine
  // gives the cycle to aim at, and a miss corrects it for the next attempt.
  void irq_clear_around_record() {
    const char* what = "irq_clear_around_record";
    const uint32_t causes = DHK_IRQ_DONE_MASK | DHK_IRQ_ERROR_MASK;
    wait_idle();
    tb::AxiMemConfig saved = bench.mem->config();
    bench.mem->config().latency = 20;
    bench.mem->config().ready_percent = 100;
    bench.mem->config().valid_percent = 100;
    uint64_t latency = sw.write_latency();

    // Runs one refused descriptor, with a clear aimed at a cycle after the doorbell if lead is
    // not negative, and returns the doorbell and the record response
    auto run = [&](int64_t lead, uint64_t& response) {
      sw.clear_irq();
      uint16_t number = sw.post(jobs.refused_descriptor());
      uint32_t entry = comp_entry(number);
      size_t from = ports.size();
      uint64_t doorbell = sw.doorbell();
      if (lead >= 0) {
        uint64_t issue = doorbell + uint64_t(lead) - latency;
        TB_CHECK(bench.cycle <= issue, "%s: the record comes too soon after the doorbell to aim the clear", what);
        while (bench.cycle < issue) bench.tick();
        bench.write_ok(DHK_REG_IRQ_STATUS, causes);
      }
      bench.wait_for([&] { return ports.first(from, PortEvent::B, entry, entry + DHK_COMP_BYTES) != 0; }, JOB_LIMIT,
                     "record response");
      response = ports.first(from, PortEvent::B, entry, entry + DHK_COMP_BYTES);
      bench.ticks(4);
      return doorbell;
    };

    uint64_t response = 0;
    uint64_t doorbell = run(-1, response);
    int64_t to_record = int64_t(response) - int64_t(doorbell);
    sw.collect();
    for (int offset = 0; offset <= 2; ++offset) {
      bool met = false;
      int64_t lead = to_record + offset;
      for (int attempt = 0; attempt < 6 && !met; ++attempt) {
        doorbell = run(lead, response);
        uint64_t accepted = bench.write_accept_cycle;
        if (accepted == response + uint64_t(offset)) {
          met = true;
          uint32_t want = offset < 2 ? causes : 0;
          uint32_t irq = bench.read(DHK_REG_IRQ_STATUS);
          std::printf("%s: clear in cycle %+d of the record response on attempt %d, IRQ_STATUS 0x%x\n", what, offset,
                      attempt, irq);
          TB_CHECK(irq == want && bool(bench.top->o_irq) == (want != 0),
                   "%s: clear in cycle %+d of the record response leaves IRQ_STATUS 0x%x and o_irq %d, expected 0x%x",
                   what, offset, irq, int(bench.top->o_irq), want);
        } else {
          lead += int64_t(response) + offset - int64_t(accepted);
        }
        std::vector<Record> records = sw.collect();
        TB_CHECK(records.size() == 1 && records[0].status == DHK_ST_BAD_DESCRIPTOR, "%s: record of the refused job",
                 what);
      }
      TB_CHECK(met, "%s: no clear was accepted in cycle %+d of the record response", what, offset);
    }
    sw.clear_irq();
    bench.mem->config() = saved;
  }

  // CTRL WRITES THAT MEET A STOP
  void home_and_spare_slots() {
    restore_slots();
    if (!(DHK_FIELD(status(), STATUS_SLOT_VALID) & 0x8u)) jobs.import_ok(SET, 3, key_spare.pair.dk, DHK_POLICY_MEMORY);
    wait_idle();
    sw.clear_irq();
  }

  uint64_t write_ctrl(uint32_t value) {
    bench.write_ok(DHK_REG_CTRL, value);
    return bench.write_accept_cycle;
  }

  // Posts a DECAPS of slot 0 and refused descriptors behind it, and returns once the DECAPS has
  // taken its entropy, so that a stop has to wait for the compute phase.
  void start_decaps(int behind) {
    dhk::EncapsResult encapsulated = jobs.encaps_fresh(SET, key_memory);
    sw.post(decaps_descriptor(0, encapsulated.c, C_A, K_A));
    for (int i = 0; i < behind; ++i) sw.post(jobs.refused_descriptor());
    bench.mem->clear_written();
    size_t words = bench.entropy->taken().size();
    sw.doorbell();
    bench.wait_for([&] { return bench.entropy->taken().size() >= words + 10; }, JOB_LIMIT, "entropy of the DECAPS");
    bench.ticks(300);
  }

  bool comp_ring_written() const {
    return bench.mem->written_in(sw.comp_base, DHK_COMP_BYTES << sw.comp_log2) != 0;
  }

  void counts_zero(const char* what) {
    for (uint32_t reg : {DHK_REG_DESC_TAIL, DHK_REG_DESC_HEAD, DHK_REG_COMP_HEAD, DHK_REG_COMP_COUNT}) {
      uint32_t value = bench.read(reg);
      TB_CHECK(value == 0, "%s: count 0x%03x reads 0x%x after the soft reset", what, reg, value);
    }
    sw.forget_counts();
  }

  // A second stop written while a soft reset is carried out. The soft reset drops every
  // descriptor, so the second one has none left to stop and only zeroizes slot 3.
  void stop_during_soft_reset(uint32_t second, const char* what) {
    home_and_spare_slots();
    start_decaps(1);
    write_ctrl(DHK_CTRL_SOFT_RESET_MASK);
    uint32_t tail_between = bench.read(DHK_REG_DESC_TAIL);
    write_ctrl(second | (0x8u << DHK_CTRL_ZEROIZE_SHIFT));
    uint32_t tail_after = bench.read(DHK_REG_DESC_TAIL);
    TB_CHECK(tail_between != 0 && tail_after != 0,
             "%s: the soft reset had ended before the second write (DESC_TAIL %u then %u)", what, tail_between,
             tail_after);
    wait_idle();
    TB_CHECK(!comp_ring_written(), "%s: a record was written", what);
    uint32_t irq = bench.read(DHK_REG_IRQ_STATUS);
    TB_CHECK(irq == 0 && !bench.top->o_irq, "%s: IRQ_STATUS 0x%x", what, irq);
    TB_CHECK(bench.mem->written_in(K_A, DHK_K_BYTES) == 0, "%s: K of the stopped DECAPS written", what);
    counts_zero(what);
    sw.configure();

    // The second stop covers no descriptor taken after its write
    jobs.decaps_fresh(SET, 0, key_memory, what);
    uint32_t st = status();
    TB_CHECK(DHK_FIELD(st, STATUS_SLOT_VALID) == 0x3 && DHK_FIELD(st, STATUS_SLOT_POLICY) == 0x2,
             "%s: STATUS 0x%08x, expected slot 3 zeroized and the home slots kept", what, st);
  }

  void abort_during_soft_reset() { stop_during_soft_reset(DHK_CTRL_ABORT_MASK, "abort_during_soft_reset"); }

  void soft_reset_during_soft_reset() {
    stop_during_soft_reset(DHK_CTRL_SOFT_RESET_MASK, "soft_reset_during_soft_reset");
  }

  // The abort writes its three ABORTED records first, then the soft reset clears the counts and
  // zeroizes slot 3.
  void soft_reset_mask_during_abort() {
    const char* what = "soft_reset_mask_during_abort";
    home_and_spare_slots();
    uint16_t first = sw.tail;
    uint16_t count_before = sw.comp_count();
    start_decaps(2);
    write_ctrl(DHK_CTRL_ABORT_MASK);
    write_ctrl(DHK_CTRL_SOFT_RESET_MASK | (0x8u << DHK_CTRL_ZEROIZE_SHIFT));
    uint16_t count_between = sw.comp_count();
    TB_CHECK(count_between == count_before, "%s: the abort had written records before the soft reset", what);
    wait_idle();
    for (uint16_t i = 0; i < 3; ++i) {
      Record record = sw.record_at(uint16_t(first + i));
      TB_CHECK(record.status == DHK_ST_ABORTED && record.seq == uint16_t(first + i),
               "%s: record %u status %s seq %u, expected ABORTED", what, i, status_name(record.status), record.seq);
    }
    uint32_t irq = bench.read(DHK_REG_IRQ_STATUS);
    TB_CHECK(irq == (DHK_IRQ_DONE_MASK | DHK_IRQ_ERROR_MASK), "%s: IRQ_STATUS 0x%x after ABORTED records", what, irq);
    sw.clear_irq();
    counts_zero(what);
    sw.configure();
    jobs.decaps_fresh(SET, 0, key_memory, what);
    uint32_t st = status();
    TB_CHECK(DHK_FIELD(st, STATUS_SLOT_VALID) == 0x3 && DHK_FIELD(st, STATUS_SLOT_POLICY) == 0x2,
             "%s: STATUS 0x%08x, expected slot 3 zeroized and the home slots kept", what, st);
  }

  // A zeroize mask written alone, while an abort and then a soft reset are carried out, joins
  // neither of them.
  void zeroize_mask_alone_during_stops() {
    const char* what = "zeroize_mask_alone_during_stops";
    home_and_spare_slots();
    uint16_t count_before = sw.comp_count();
    start_decaps(1);
    write_ctrl(DHK_CTRL_ABORT_MASK);
    write_ctrl(DHK_CTRL_ZEROIZE_MASK);
    uint16_t count_between = sw.comp_count();
    TB_CHECK(count_between == count_before, "%s: the abort had written records before the mask", what);
    wait_idle();
    std::vector<Record> records = sw.collect();
    TB_CHECK(records.size() == 2 && records[0].status == DHK_ST_ABORTED && records[1].status == DHK_ST_ABORTED,
             "%s: %zu records after the abort, expected two ABORTED", what, records.size());
    sw.clear_irq();
    uint32_t st = status();
    TB_CHECK(DHK_FIELD(st, STATUS_SLOT_VALID) == 0xB, "%s: STATUS 0x%08x after the abort, expected slots 0, 1, 3", what,
             st);

    start_decaps(1);
    write_ctrl(DHK_CTRL_SOFT_RESET_MASK);
    uint32_t tail_between = bench.read(DHK_REG_DESC_TAIL);
    write_ctrl(DHK_CTRL_ZEROIZE_MASK);
    uint32_t tail_after = bench.read(DHK_REG_DESC_TAIL);
    TB_CHECK(tail_between != 0 && tail_after != 0, "%s: the soft reset had ended before the mask", what);
    wait_idle();
    counts_zero(what);
    sw.configure();
    st = status();
    TB_CHECK(DHK_FIELD(st, STATUS_SLOT_VALID) == 0xB && DHK_FIELD(st, STATUS_SLOT_POLICY) == 0x2,
             "%s: STATUS 0x%08x after the soft reset, expected slots 0, 1, 3 with 1 on the key bus", what, st);
    jobs.decaps_fresh(SET, 3, key_spare, what);
  }

  // CTRL AT THE END OF THE SWEEP
  // STATUS.SWEEP reads 0 from cycle 1,927 after i_rst_n. A CTRL write accepted in cycle 1,926
  // is ignored and one accepted in cycle 1,927 is carried out. A ZEROIZE posted in the sweep
  // shows which happened. The write is issued its measured latency ahead, and the case fails
  // if it was not accepted in the cycle meant.
  void ctrl_at_sweep_end() {
    const char* what = "ctrl_at_sweep_end";
    struct Round {
      uint64_t cycle;
      uint32_t value;
      bool ignored;
    };
    const Round rounds[] = {
        {1926, DHK_CTRL_ABORT_MASK | DHK_CTRL_SOFT_RESET_MASK | DHK_CTRL_ZEROIZE_MASK, true},
        {1926, DHK_CTRL_SOFT_RESET_MASK, true},
        {1927, DHK_CTRL_SOFT_RESET_MASK, false},
    };
    for (const Round& round : rounds) {
      bench.reset(16);
      uint64_t zero = bench.cycle;
      sw.forget_counts();
      sw.configure();
      uint64_t latency = sw.write_latency();
      bench.mem->clear_written();
      Descriptor zeroize = jobs.zeroize_descriptor(2);
      uint16_t number = sw.post(zeroize);
      sw.doorbell();
      uint32_t st = status();
      uint64_t target = zero + round.cycle;
      TB_CHECK((st & DHK_STATUS_SWEEP_MASK) && bench.cycle + latency < target,
               "%s: set-up did not fit in the sweep (STATUS 0x%08x)", what, st);
      while (bench.cycle + latency < target) bench.tick();
      uint8_t resp = bench.write(DHK_REG_CTRL, round.value, 0xF, Lite::Order::TOGETHER);
      TB_CHECK(resp == AXI_OKAY, "%s: CTRL write answered %d", what, resp);
      long landed = long(bench.write_accept_cycle) - long(zero);
      TB_CHECK(bench.write_accept_cycle == target, "%s: CTRL write accepted in cycle %ld, meant for %lu", what, landed,
               (unsigned long)round.cycle);
      sw.wait_sweep();
      bench.ticks(3000);
      wait_idle();
      uint32_t tail = bench.read(DHK_REG_DESC_TAIL);
      uint16_t count = sw.comp_count();
      if (round.ignored) {
        Record record = sw.record_at(number);
        TB_CHECK(tail == 1 && count == 1 && record.status == DHK_ST_OK && record.tag == zeroize.tag,
                 "%s: CTRL 0x%x in cycle %ld: DESC_TAIL %u, COMP_COUNT %u, record status %s, expected the write "
                 "ignored and the ZEROIZE done",
                 what, round.value, landed, tail, count, status_name(record.status));
      } else {
        uint32_t irq = bench.read(DHK_REG_IRQ_STATUS);
        TB_CHECK(tail == 0 && count == 0 && !comp_ring_written() && irq == 0,
                 "%s: CTRL 0x%x in cycle %ld: DESC_TAIL %u, COMP_COUNT %u, IRQ_STATUS 0x%x, expected the soft reset "
                 "carried out and no record",
                 what, round.value, landed, tail, count, irq);
      }
    }
  }
};

}  // namespace

TOP_TEST(top_spec_b) {
  SpecBTest test(argc, argv);
  std::vector<NamedCase> cases = {
      {"sweep_and_import", [&] { test.sweep_and_import(); }},
      {"register_widths_and_reserved_bits", [&] { test.register_widths_and_reserved_bits(); }},
      {"ring_geometry_ignored_while_in_use", [&] { test.ring_geometry_in_use(); }},
      {"write_takes_effect_at_acceptance", [&] { test.write_takes_effect_at_acceptance(); }},
      {"refuse_decaps_in_addr_misaligned", [&] { test.refuse_decaps_in_addr_misaligned(); }},
      {"keygen_encaps_unused_fields", [&] { test.keygen_encaps_unused_fields(); }},
      {"ports_order_of_queued_jobs", [&] { test.ports_order_of_queued_jobs(); }},
      {"ek_modulus_reads_whole_input", [&] { test.ek_modulus_reads_whole_input(); }},
      {"es_error_outside_load_phase_ignored", [&] { test.es_error_outside_load_phase(); }},
      {"es_error_pulse_ends_load", [&] { test.es_error_pulse_ends_load(); }},
      {"slow_entropy_keeps_compute_length", [&] { test.slow_entropy_keeps_compute_length(); }},
      {"record_visible_from_second_cycle", [&] { test.record_visible_from_second_cycle(); }},
      {"desc_head_follows_fetch_data", [&] { test.desc_head_follows_fetch_data(); }},
      {"equal_latency_per_program", [&] { test.equal_latency_per_program(); }},
      {"soft_reset_keeps_configuration", [&] { test.soft_reset_keeps_configuration(); }},
      {"keybus_lock_encaps_and_keygen", [&] { test.keybus_lock_encaps_and_keygen(); }},
      {"rst_n_leaves_fatal", [&] { test.rst_n_leaves_fatal(); }},
      {"geometry_ignored_behind_sweep_doorbell", [&] { test.geometry_behind_sweep_doorbell(); }},
      {"irq_clear_around_record", [&] { test.irq_clear_around_record(); }},
      {"abort_during_soft_reset", [&] { test.abort_during_soft_reset(); }},
      {"soft_reset_during_soft_reset", [&] { test.soft_reset_during_soft_reset(); }},
      {"soft_reset_mask_during_abort", [&] { test.soft_reset_mask_during_abort(); }},
      {"zeroize_mask_alone_during_stops", [&] { test.zeroize_mask_alone_during_stops(); }},
      {"ctrl_at_sweep_end", [&] { test.ctrl_at_sweep_end(); }},
  };
  return run_cases(test.bench, cases);
}
