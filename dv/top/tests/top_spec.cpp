#include <cstdint>
#include <cstdio>
#include <functional>
#include <string>
#include <utility>
#include <vector>

#include "../top_bench.h"
#include "../top_entropy.h"
#include "../top_jobs.h"
#include "../top_keys.h"
#include "../top_ops.h"
#include "../top_software.h"

namespace {

using namespace top;

constexpr uint64_t WATCHDOG = 3000000;
constexpr uint64_t JOB_LIMIT = 60000;
constexpr int SET = DHK_PSET_512;
constexpr uint8_t AXI_EXOKAY = 1;
constexpr uint32_t ALL_IRQ = DHK_IRQ_DONE_MASK | DHK_IRQ_ERROR_MASK | DHK_IRQ_FATAL_MASK;
constexpr uint32_t TOP_PAGE = 0xFFFFF000;
constexpr uint32_t SPARE_C = 0x00600000;
constexpr uint32_t SPARE_K = 0x00610000;
constexpr uint32_t SPARE_OUT = 0x00620000;
constexpr uint32_t SPARE_EK = 0x00630000;
constexpr uint8_t K_POISON = 0x5A;
constexpr uint32_t OTHER_DESC_RING = 0x00018000;

const uint32_t REGISTERS[] = {
    DHK_REG_ID,        DHK_REG_CTRL,      DHK_REG_STATUS,     DHK_REG_IRQ_STATUS,     DHK_REG_IRQ_ENABLE,
    DHK_REG_DESC_BASE, DHK_REG_DESC_SIZE, DHK_REG_DESC_TAIL,  DHK_REG_DESC_HEAD,      DHK_REG_COMP_BASE,
    DHK_REG_COMP_SIZE, DHK_REG_COMP_HEAD, DHK_REG_COMP_COUNT, DHK_REG_KEYBUS_TIMEOUT, DHK_REG_KEYBUS_LOCK};

class SpecTest {
 public:
  SpecTest(int argc, char** argv)
      : bench("top_spec", argc, argv, WATCHDOG), tb_checks(bench.tb_checks), sw(bench), jobs(bench, sw) {
    key_memory = model_key(SET, 0x5BEC0);
    key_keybus = model_key(SET, 0x5BEC1);
    key_spare = model_key(SET, 0x5BEC3);
    bench.monitors.push_back([this] { watch(); });
  }

  Bench bench;
  long& tb_checks;
  Software sw;
  Jobs jobs;
  ModelKey key_memory;  // slot 0, memory policy
  ModelKey key_keybus;  // slot 1, key-bus policy
  ModelKey key_spare;   // slot 3 when a case fills it

  // PORT WATCH
  uint64_t last_write_response = 0;  // cycle of the last B handshake on the AXI4 port
  uint64_t irq_fall = 0;
  bool irq_seen = false;

  void watch() {
    Vdhk_top* top = bench.top;
    if (!top->i_rst_n) {
      irq_seen = false;
      return;
    }
    if (top->i_axi_bvalid && top->o_axi_bready) last_write_response = bench.cycle;
    if (irq_seen && !top->o_irq) irq_fall = bench.cycle;
    irq_seen = top->o_irq;
  }

  // HELPERS
  uint32_t status() { return sw.status(); }

  std::vector<uint32_t> snapshot() {
    std::vector<uint32_t> values;
    for (uint32_t reg : REGISTERS) values.push_back(bench.read(reg));
    return values;
  }

  void expect_snapshot(const std::vector<uint32_t>& before, const char* what) {
    std::vector<uint32_t> after = snapshot();
    for (size_t i = 0; i < before.size(); ++i) {
      TB_CHECK(after[i] == before[i], "%s: register 0x%03x changed from 0x%08x to 0x%08x", what, REGISTERS[i],
               before[i], after[i]);
    }
  }

  // Waits the given cycles and fails if STATUS.BUSY was seen in between.
  void expect_quiet(uint64_t cycles, const char* what) {
    uint64_t end = bench.cycle + cycles;
    bool busy = false;
    while (bench.cycle < end) busy = busy || (status() & DHK_STATUS_BUSY_MASK);
    TB_CHECK(!busy, "%s: STATUS.BUSY rose", what);
  }

  void restore_slots() {
    uint32_t valid = sw.slot_valid();
    if (!(valid & 1u)) jobs.import_ok(SET, 0, key_memory.pair.dk, DHK_POLICY_MEMORY);
    if (!(valid & 2u)) jobs.import_ok(SET, 1, key_keybus.pair.dk, DHK_POLICY_KEYBUS);
  }

  // Soft reset out of FATAL
  void leave_fatal(const char* what) {
    bench.mem->read_error_rule = nullptr;
    bench.mem->write_error_rule = nullptr;
    bench.mem->read_beat_rule = nullptr;
    bench.write_ok(DHK_REG_CTRL, DHK_CTRL_SOFT_RESET_MASK);
    sw.wait_idle(JOB_LIMIT);
    uint32_t st = status();
    TB_CHECK((st & (DHK_STATUS_FATAL_MASK | DHK_STATUS_BUSY_MASK)) == 0, "%s: STATUS 0x%08x after the soft reset",
             what, st);
    sw.forget_counts();
    for (uint32_t i = 0; i < (1u << sw.comp_log2); ++i) sw.poison_record(uint16_t(i));
    sw.clear_irq();
  }

  // ENCAPS to the spare key, with ek at SPARE_EK, c to SPARE_OUT and K poisoned at SPARE_K
  Descriptor spare_encaps(uint32_t policy) {
    Descriptor desc;
    desc.opcode = DHK_OP_ENCAPS;
    desc.pset = SET;
    desc.policy = policy;
    desc.tag = jobs.next_tag();
    desc.in_addr = SPARE_EK;
    desc.out_addr = SPARE_OUT;
    desc.key_addr = SPARE_K;
    bench.mem->write_bytes(SPARE_EK, key_spare.pair.ek);
    bench.mem->write_bytes(SPARE_K, Bytes(32, K_POISON));
    return desc;
  }

  // KEYGEN into slot 3 under the key bus, ek to SPARE_OUT
  Descriptor spare_keygen() {
    Descriptor desc;
    desc.opcode = DHK_OP_KEYGEN;
    desc.pset = SET;
    desc.slot = 3;
    desc.policy = DHK_POLICY_KEYBUS;
    desc.tag = jobs.next_tag();
    desc.out_addr = SPARE_OUT;
    return desc;
  }

  Descriptor decaps_descriptor(int slot, const Bytes& c, uint32_t c_addr, uint32_t key_addr) {
    bench.mem->write_bytes(c_addr, c);
    bench.mem->write_bytes(key_addr, Bytes(32, K_POISON));
    bench.mem->clear_written();
    return jobs.decaps_descriptor(SET, slot, c_addr, key_addr);
  }

  // Runs a job that must end with the given status and write nothing but its record.
  void expect_refused_job(const Descriptor& desc, uint32_t expected, const char* what) {
    size_t writes_before = bench.mem->write_log().size();
    size_t reads_before = bench.mem->read_log().size();
    size_t words_before = bench.entropy->taken().size();
    bench.mem->clear_written();
    JobResult result = sw.run(desc, JOB_LIMIT);
    TB_CHECK(result.completed && result.record.status == expected, "%s: status %s, expected %s", what,
             status_name(result.record.status), status_name(expected));
    TB_CHECK(job_writes(bench, sw, writes_before).empty(), "%s: write bursts outside the completion ring", what);
    expect_bursts_complete(what);
    if (expected == DHK_ST_BAD_DESCRIPTOR || expected == DHK_ST_SLOT_EMPTY) {
      size_t input_reads = job_reads(bench, sw, reads_before);
      TB_CHECK(input_reads == 0, "%s: %zu input reads for a refused descriptor", what, input_reads);
      TB_CHECK(bench.entropy->taken().size() == words_before, "%s: entropy taken for a refused descriptor", what);
    }
  }

  // SOFT RESET AND ABORT DURING THE SWEEP
  // The doorbell of the sweep is kept, and the CTRL writes behind it are ignored, so the job runs.
  void ctrl_ignored_during_sweep() {
    bench.ticks(3);
    bench.reset(16);
    expect_reset_values("after the first reset");
    bench.write_ok(DHK_REG_DESC_BASE, sw.desc_base);
    bench.write_ok(DHK_REG_COMP_BASE, sw.comp_base);
    bench.write_ok(DHK_REG_DESC_SIZE, sw.desc_log2);
    bench.write_ok(DHK_REG_COMP_SIZE, sw.comp_log2);
    bench.write_ok(DHK_REG_IRQ_ENABLE, ALL_IRQ);
    for (uint32_t i = 0; i < (1u << sw.comp_log2); ++i) sw.poison_record(uint16_t(i));
    Descriptor zeroize = jobs.zeroize_descriptor(2);
    uint16_t number = sw.post(zeroize);
    sw.doorbell();
    bench.write_ok(DHK_REG_KEYBUS_TIMEOUT, 0x00000777);
    TB_CHECK(bench.read(DHK_REG_KEYBUS_TIMEOUT) == 0x777, "KEYBUS_TIMEOUT write during the sweep not taken");
    bench.write_ok(DHK_REG_KEYBUS_TIMEOUT, DHK_KEYBUS_TIMEOUT_RESET);
    uint8_t abort_resp = bench.write(DHK_REG_CTRL, DHK_CTRL_ABORT_MASK | DHK_CTRL_ZEROIZE_MASK);
    uint8_t reset_resp = bench.write(DHK_REG_CTRL, DHK_CTRL_SOFT_RESET_MASK);
    uint32_t st = status();
    TB_CHECK(st & DHK_STATUS_SWEEP_MASK, "the sweep ended before the CTRL writes were answered (STATUS 0x%08x)", st);
    TB_CHECK(abort_resp == AXI_OKAY && reset_resp == AXI_OKAY, "CTRL writes during the sweep answered %d and %d",
             abort_resp, reset_resp);
    TB_CHECK(bench.read(DHK_REG_DESC_TAIL) == 1, "DESC_TAIL 0x%x after a soft reset written during the sweep",
             bench.read(DHK_REG_DESC_TAIL));
    sw.wait_sweep();
    if (sw.wait_irq(JOB_LIMIT, "ZEROIZE doorbelled during the sweep")) {
      std::vector<Record> records = sw.collect();
      TB_CHECK(records.size() == 1 && records[0].status == DHK_ST_OK && records[0].seq == number &&
                   records[0].tag == zeroize.tag,
               "ZEROIZE doorbelled during the sweep: %zu records, first status %s", records.size(),
               records.empty() ? "none" : status_name(records[0].status));
    }
    TB_CHECK(bench.read(DHK_REG_DESC_TAIL) == 1 && bench.read(DHK_REG_DESC_HEAD) == 1 &&
                 bench.read(DHK_REG_COMP_COUNT) == 1,
             "ring counts after the job of the sweep");
    sw.clear_irq();
  }

  // Reset values, read during the sweep
  void expect_reset_values(const char* what) {
    const uint32_t reset_values[] = {DHK_ID_VALUE, 0, DHK_STATUS_SWEEP_MASK, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0,
                                     DHK_KEYBUS_TIMEOUT_RESET, 0};
    std::vector<uint32_t> values = snapshot();
    for (size_t i = 0; i < values.size(); ++i) {
      TB_CHECK(values[i] == reset_values[i], "%s: register 0x%03x reads 0x%08x, reset value 0x%08x", what,
               REGISTERS[i], values[i], reset_values[i]);
    }
  }

  // i_rst_n from a state where every register holds something other than its reset value.
  void reset_values_after_use() {
    restore_slots();
    bench.write_ok(DHK_REG_KEYBUS_TIMEOUT, 0x00000123);
    uint8_t resp = bench.write(DHK_REG_KEYBUS_LOCK, 1, 0x1);
    TB_CHECK(resp == AXI_SLVERR && bench.read(DHK_REG_KEYBUS_LOCK) == 0,
             "KEYBUS_LOCK written with strobe 0x1: resp %d, reads %u", resp, bench.read(DHK_REG_KEYBUS_LOCK));
    bench.write_ok(DHK_REG_KEYBUS_LOCK, 1);

    // Memory slot under the lock, key_addr unused
    dhk::EncapsResult encapsulated = jobs.encaps_fresh(SET, key_memory);
    Descriptor decaps = decaps_descriptor(0, encapsulated.c, SPARE_C, SPARE_K + 16);
    bench.mem->write_bytes(SPARE_K, Bytes(64, K_POISON));
    size_t offers_before = bench.keybus->offers().size();
    JobResult locked = sw.run(decaps, JOB_LIMIT);
    TB_CHECK(locked.completed && locked.record.status == DHK_ST_OK,
             "DECAPS of a memory slot under KEYBUS_LOCK with key_addr 16 mod 32: %s",
             status_name(locked.record.status));
    Delivery got = delivery_since(bench, SPARE_K, offers_before);
    got.k_bytes_written = bench.mem->written_in(SPARE_K, 64);
    check_delivery(tb_checks, got, DHK_POLICY_KEYBUS, encapsulated.K, decaps.tag,
                   "DECAPS of a memory slot under KEYBUS_LOCK with key_addr 16 mod 32");

    // Smaller rings, counts kept
    sw.desc_log2 = 2;
    sw.comp_log2 = 1;
    bench.write_ok(DHK_REG_DESC_SIZE, sw.desc_log2);
    bench.write_ok(DHK_REG_COMP_SIZE, sw.comp_log2);
    for (uint32_t i = 0; i < (1u << sw.comp_log2); ++i) sw.poison_record(uint16_t(i));
    Descriptor refused = jobs.refused_descriptor();
    uint16_t number = sw.post(refused);
    sw.doorbell();
    bench.wait_for([&] { return sw.comp_count() == uint16_t(sw.comp_head + 1); }, JOB_LIMIT, "refused record");
    Record record = sw.record_at(number);
    TB_CHECK(record.status == DHK_ST_BAD_DESCRIPTOR && record.tag == refused.tag && record.seq == number,
             "record %u after the ring sizes changed: status %s tag 0x%x seq %u", number, status_name(record.status),
             record.tag, record.seq);
    uint32_t irq = bench.read(DHK_REG_IRQ_STATUS);
    resp = bench.write(DHK_REG_IRQ_STATUS, ALL_IRQ, 0x1);
    TB_CHECK(resp == AXI_SLVERR && bench.read(DHK_REG_IRQ_STATUS) == irq,
             "IRQ_STATUS W1C with strobe 0x1: resp %d, 0x%x before, 0x%x after", resp, irq,
             bench.read(DHK_REG_IRQ_STATUS));
    uint32_t st = status();
    TB_CHECK(irq != 0 && bench.top->o_irq && bench.read(DHK_REG_DESC_HEAD) != 0 && bench.read(DHK_REG_KEYBUS_LOCK) == 1 &&
                 DHK_FIELD(st, STATUS_SLOT_VALID) != 0,
             "state before i_rst_n not set up: IRQ_STATUS 0x%x STATUS 0x%08x", irq, st);
    bench.reset(8);
    expect_reset_values("after i_rst_n");
    sw.wait_sweep();
    uint32_t after = status();
    TB_CHECK(after == 0, "STATUS 0x%08x after the sweep", after);
    sw.desc_log2 = 3;
    sw.comp_log2 = 3;
    sw.forget_counts();
    sw.configure();
  }

  // A descriptor is read as one burst of two beats at its entry, a record written as one beat at
  // its entry, and K as one burst of two beats at key_addr.
  void burst_shapes() {
    uint32_t desc_end = sw.desc_base + (DHK_DESC_BYTES << sw.desc_log2);
    uint32_t comp_end = sw.comp_base + (DHK_COMP_BYTES << sw.comp_log2);
    long fetches = 0, records = 0, keys = 0;
    for (const tb::AxiTxn& txn : bench.mem->read_log()) {
      if (txn.addr < sw.desc_base || txn.addr >= desc_end) continue;
      ++fetches;
      TB_CHECK(txn.len == 1 && (txn.addr - sw.desc_base) % DHK_DESC_BYTES == 0,
               "descriptor read at 0x%08x of %d beats", txn.addr, txn.len + 1);
    }
    for (const tb::AxiTxn& txn : bench.mem->write_log()) {
      bool in_ring = txn.addr >= sw.comp_base && txn.addr < comp_end;
      bool in_key = (txn.addr >= SPARE_K && txn.addr < SPARE_K + 64) || txn.addr >= 0xFFFFFFE0;
      if (in_ring) {
        ++records;
        TB_CHECK(txn.len == 0, "record write at 0x%08x of %d beats", txn.addr, txn.len + 1);
      } else if (in_key) {
        ++keys;
        TB_CHECK(txn.len == 1 && txn.addr % 32 == 0, "K write at 0x%08x of %d beats", txn.addr, txn.len + 1);
      }
    }
    std::printf("burst shapes: %ld descriptor reads, %ld record writes, %ld K writes\n", fetches, records, keys);
    TB_CHECK(fetches > 20 && records > 20 && keys > 5, "too few bursts to judge");
  }

  // REGISTER MAP
  void reserved_bits_read_zero() {
    bench.write_ok(DHK_REG_DESC_BASE, 0xFFFFFFFF);
    bench.write_ok(DHK_REG_COMP_BASE, 0xFFFFFFFF);
    bench.write_ok(DHK_REG_IRQ_ENABLE, 0xFFFFFFFF);
    TB_CHECK(bench.read(DHK_REG_DESC_BASE) == 0xFFFFFFE0, "DESC_BASE reads 0x%08x after all ones",
             bench.read(DHK_REG_DESC_BASE));
    TB_CHECK(bench.read(DHK_REG_COMP_BASE) == 0xFFFFFFF0, "COMP_BASE reads 0x%08x after all ones",
             bench.read(DHK_REG_COMP_BASE));
    TB_CHECK(bench.read(DHK_REG_IRQ_ENABLE) == ALL_IRQ, "IRQ_ENABLE reads 0x%08x after all ones",
             bench.read(DHK_REG_IRQ_ENABLE));

    // Only a one in bit 0 sets the lock
    bench.write_ok(DHK_REG_KEYBUS_LOCK, 0xFFFFFFFE);
    TB_CHECK(bench.read(DHK_REG_KEYBUS_LOCK) == 0, "KEYBUS_LOCK reads 0x%08x after 0xFFFFFFFE",
             bench.read(DHK_REG_KEYBUS_LOCK));
    bench.write_ok(DHK_REG_IRQ_STATUS, 0xFFFFFFFF);
    TB_CHECK(bench.read(DHK_REG_IRQ_STATUS) == 0, "IRQ_STATUS reads 0x%08x", bench.read(DHK_REG_IRQ_STATUS));
    TB_CHECK(bench.read(DHK_REG_CTRL) == 0, "CTRL reads 0x%08x", bench.read(DHK_REG_CTRL));
    bench.write_ok(DHK_REG_KEYBUS_TIMEOUT, 0xFFFFFFFF);
    std::printf("KEYBUS_TIMEOUT reads 0x%08x after all ones\n", bench.read(DHK_REG_KEYBUS_TIMEOUT));
    bench.write_ok(DHK_REG_KEYBUS_TIMEOUT, DHK_KEYBUS_TIMEOUT_RESET);
    sw.configure();
  }

  void ring_size_above_eight() {
    for (uint32_t reg : {DHK_REG_DESC_SIZE, DHK_REG_COMP_SIZE}) {
      bench.write_ok(reg, 5);
      for (uint32_t value : {9u, 12u, 15u}) {
        bench.write_ok(reg, value);
        TB_CHECK(bench.read(reg) == 5, "register 0x%03x reads %u after a write of %u", reg, bench.read(reg), value);
      }
      bench.write_ok(reg, 8);
      TB_CHECK(bench.read(reg) == 8, "register 0x%03x reads %u after a write of 8", reg, bench.read(reg));
    }
    sw.configure();
  }

  void partial_strobe() {
    std::vector<uint32_t> before = snapshot();
    for (uint8_t strb : {0x0, 0x1, 0x3, 0x7, 0x8, 0xE}) {
      for (uint32_t reg : {DHK_REG_DESC_BASE, DHK_REG_IRQ_ENABLE, DHK_REG_KEYBUS_TIMEOUT}) {
        uint8_t resp = bench.write(reg, 0x00ABCDE1, strb);
        TB_CHECK(resp == AXI_SLVERR, "write to 0x%03x with strobe 0x%x answered %d", reg, strb, resp);
      }
    }
    expect_snapshot(before, "partial strobes");

    // A posted descriptor behind a doorbell of partial strobe is not taken
    Descriptor zeroize = jobs.zeroize_descriptor(2);
    uint16_t number = sw.post(zeroize);
    uint8_t resp = bench.write(DHK_REG_DESC_TAIL, sw.tail, 0x1);
    TB_CHECK(resp == AXI_SLVERR, "DESC_TAIL write with strobe 0x1 answered %d", resp);
    size_t reads_before = bench.mem->read_log().size();
    expect_quiet(1000, "doorbell with strobe 0x1");
    TB_CHECK(bench.mem->read_log().size() == reads_before && bench.read(DHK_REG_DESC_TAIL) == number,
             "descriptor fetched after a doorbell with strobe 0x1");

    // Abort with a zeroize mask under strobe 0x3 must leave both slots
    uint32_t slots = status() & (DHK_STATUS_SLOT_VALID_MASK | DHK_STATUS_SLOT_POLICY_MASK);
    resp = bench.write(DHK_REG_CTRL, DHK_CTRL_ABORT_MASK | (0x3u << DHK_CTRL_ZEROIZE_SHIFT), 0x3);
    TB_CHECK(resp == AXI_SLVERR, "CTRL write with strobe 0x3 answered %d", resp);
    expect_quiet(2100, "abort with strobe 0x3");
    TB_CHECK((status() & (DHK_STATUS_SLOT_VALID_MASK | DHK_STATUS_SLOT_POLICY_MASK)) == slots,
             "slots changed by an abort with strobe 0x3");

    // The whole doorbell then takes the descriptor
    sw.doorbell();
    if (sw.wait_irq(JOB_LIMIT, "ZEROIZE after the whole doorbell")) {
      std::vector<Record> records = sw.collect();
      TB_CHECK(records.size() == 1 && records[0].status == DHK_ST_OK && records[0].seq == number,
               "ZEROIZE after the whole doorbell");
    }
    sw.clear_irq();
  }

  // Offsets outside the map, and aliases of registers in the upper address bits. Each alias
  // write carries a value that would show in the register it aliases.
  void unmapped_offsets() {
    std::vector<uint32_t> before = snapshot();
    const std::pair<uint32_t, uint32_t> writes[] = {
        {0x03C, 0xFFFFFFFF}, {0x040, 0xFFFFFFFF}, {0x0FC, 0xFFFFFFFF}, {0x100, 0xFFFFFFFF},
        {0x414, 0x00ABC000}, {0x808, 0xFFFFFFFF}, {0x810, 0x00000000}, {0xC04, DHK_CTRL_ABORT_MASK | DHK_CTRL_ZEROIZE_MASK},
        {0xFFC, 0xFFFFFFFF}};
    for (const auto& [offset, value] : writes) {
      uint8_t resp = 0xFF;
      uint32_t data = bench.read(offset, &resp);
      TB_CHECK(resp == AXI_SLVERR && data == 0, "read of unmapped 0x%03x gave 0x%08x resp %d", offset, data, resp);
      resp = bench.write(offset, value);
      TB_CHECK(resp == AXI_SLVERR, "write to unmapped 0x%03x answered %d", offset, resp);
    }

    // Every word offset of the 4 KB window is read once
    long wrong = 0;
    for (uint32_t offset = 0; offset < 0x1000; offset += 4) {
      bool mapped = offset <= DHK_REG_KEYBUS_LOCK;
      uint8_t resp = 0xFF;
      uint32_t data = bench.read(offset, &resp);
      if (mapped ? resp != AXI_OKAY : (resp != AXI_SLVERR || data != 0)) {
        if (wrong < 5) std::fprintf(stderr, "offset 0x%03x: data 0x%08x resp %d\n", offset, data, resp);
        ++wrong;
      }
    }
    TB_CHECK(wrong == 0, "%ld word offsets answered other than the register map says", wrong);
    expect_quiet(2100, "unmapped writes");
    expect_snapshot(before, "unmapped writes");
  }

  void read_only_writes() {
    std::vector<uint32_t> before = snapshot();
    for (uint32_t reg : {DHK_REG_ID, DHK_REG_STATUS, DHK_REG_DESC_HEAD, DHK_REG_COMP_COUNT}) {
      uint8_t resp = bench.write(reg, 0x0000FFFF);
      TB_CHECK(resp == AXI_OKAY, "write to read-only 0x%03x answered %d", reg, resp);
    }
    // The strobe rule and the read-only rule give different responses here, and neither says
    // which comes first, so only the answer is logged
    uint8_t partial = bench.write(DHK_REG_ID, 0x0000FFFF, 0x1);
    std::printf("write to ID with strobe 0x1 answered %d\n", partial);
    expect_snapshot(before, "writes to read-only registers");
  }

  void address_bits_and_prot() {
    for (uint32_t low = 1; low < 4; ++low) {
      uint8_t resp = 0xFF;
      uint32_t id = bench.read(DHK_REG_ID + low, &resp);
      TB_CHECK(resp == AXI_OKAY && id == DHK_ID_VALUE, "ID at offset %u reads 0x%08x resp %d", low, id, resp);
    }
    uint8_t resp = bench.write(DHK_REG_DESC_BASE + 3, 0x00013000);
    TB_CHECK(resp == AXI_OKAY && bench.read(DHK_REG_DESC_BASE + 1) == 0x00013000,
             "DESC_BASE written at offset 0x017: resp %d, reads 0x%08x", resp, bench.read(DHK_REG_DESC_BASE));

    for (uint8_t prot : {1, 2, 4, 7}) {
      bench.lite->prot = prot;
      uint32_t id = bench.read(DHK_REG_ID, &resp);
      TB_CHECK(resp == AXI_OKAY && id == DHK_ID_VALUE, "ID with prot %u reads 0x%08x resp %d", prot, id, resp);
      uint32_t value = 0x00014000u + 0x100u * prot;
      resp = bench.write(DHK_REG_COMP_BASE, value);
      TB_CHECK(resp == AXI_OKAY && bench.read(DHK_REG_COMP_BASE) == value, "COMP_BASE write with prot %u", prot);
    }
    bench.lite->prot = 0;
    sw.configure();
  }

  // A second write or read shown while the first response is held off must wait for it.
  void back_to_back_accesses() {
    for (int hold : {0, 6, 40}) {
      for (bool write : {true, false}) {
        uint32_t first_value = 0x00016000u + 0x20u * uint32_t(hold);
        uint32_t second_value = 0x00026000u + 0x10u * uint32_t(hold);
        if (write) {
          bench.lite->back_to_back(true, DHK_REG_DESC_BASE, first_value, DHK_REG_COMP_BASE, second_value, hold);
        } else {
          bench.lite->back_to_back(false, DHK_REG_DESC_BASE, 0, DHK_REG_ID, 0, hold);
        }
        std::vector<tb::AxilResult> results;
        bench.wait_for(
            [&] {
              while (bench.lite->has_result()) results.push_back(bench.lite->pop_result());
              return results.size() == 2;
            },
            2000, "two responses");
        const char* kind = write ? "writes" : "reads";
        if (hold > 0) {
          TB_CHECK(bench.lite->second_accepted_early() || bench.lite->second_waited() >= hold,
                   "%s: the second access was shown for %d cycles of the hold, not %d", kind,
                   bench.lite->second_waited(), hold);
        }
        TB_CHECK(!bench.lite->second_accepted_early(), "%s with the first response held %d cycles: second accepted first",
                 kind, hold);
        TB_CHECK(results.size() == 2 && results[0].resp == AXI_OKAY && results[1].resp == AXI_OKAY,
                 "%s with the first response held %d cycles: %zu responses", kind, hold, results.size());
        if (results.size() != 2) {
          bench.lite->reset();
          continue;
        }
        if (write) {
          TB_CHECK(bench.read(DHK_REG_DESC_BASE) == first_value && bench.read(DHK_REG_COMP_BASE) == second_value,
                   "back-to-back writes with the first response held %d cycles: DESC_BASE 0x%08x COMP_BASE 0x%08x",
                   hold, bench.read(DHK_REG_DESC_BASE), bench.read(DHK_REG_COMP_BASE));
        } else {
          TB_CHECK(results[0].data == 0x00016000u + 0x20u * uint32_t(hold) && results[1].data == DHK_ID_VALUE,
                   "back-to-back reads with the first response held %d cycles: 0x%08x then 0x%08x", hold,
                   results[0].data, results[1].data);
        }
      }
    }
    sw.configure();
  }

  void zeroize_mask_alone() {
    restore_slots();
    uint32_t slots = status() & (DHK_STATUS_SLOT_VALID_MASK | DHK_STATUS_SLOT_POLICY_MASK);
    bench.write_ok(DHK_REG_CTRL, DHK_CTRL_ZEROIZE_MASK);
    TB_CHECK(bench.read(DHK_REG_CTRL) == 0, "CTRL reads non-zero");
    expect_quiet(2100, "zeroize mask alone");
    TB_CHECK((status() & (DHK_STATUS_SLOT_VALID_MASK | DHK_STATUS_SLOT_POLICY_MASK)) == slots,
             "slots changed by a zeroize mask without ABORT or SOFT_RESET");
    jobs.decaps_fresh(SET, 0, key_memory, "slot 0 after a zeroize mask alone");
  }

  // AXI4 ERROR RESPONSES
  // EXOKAY on a job input, a job output, K, a descriptor fetch and a record.
  void exokay_input() {
    restore_slots();
    dhk::EncapsResult encapsulated = jobs.encaps_fresh(SET, key_memory);
    Descriptor desc = decaps_descriptor(0, encapsulated.c, SPARE_C, SPARE_K);
    uint32_t c_end = SPARE_C + uint32_t(encapsulated.c.size());
    bench.mem->read_error_rule = [&](const tb::AxiTxn& txn) -> uint8_t {
      return txn.addr >= SPARE_C && txn.addr < c_end ? AXI_EXOKAY : 0;
    };
    expect_refused_job(desc, DHK_ST_DMA_READ, "EXOKAY on c");
    bench.mem->read_error_rule = nullptr;
    TB_CHECK(bench.mem->written_in(SPARE_K, 32) == 0, "EXOKAY on c: K written");
  }

  void exokay_output() {
    Descriptor desc = spare_encaps(DHK_POLICY_MEMORY);
    uint32_t c_end = SPARE_OUT + uint32_t(dhk::params(SET).ct_bytes);
    bench.mem->write_error_rule = [&](const tb::AxiTxn& txn) -> uint8_t {
      return txn.addr >= SPARE_OUT && txn.addr < c_end ? AXI_EXOKAY : 0;
    };
    size_t offers_before = bench.keybus->offers().size();
    expect_written_error(desc, "EXOKAY on c of ENCAPS");
    TB_CHECK(bench.mem->written_in(SPARE_K, 32) == 0 && bench.keybus->offers().size() == offers_before,
             "EXOKAY on c of ENCAPS: K delivered");
    bench.mem->write_error_rule = nullptr;
  }

  void exokay_key() {
    dhk::EncapsResult encapsulated = jobs.encaps_fresh(SET, key_memory);
    Descriptor desc = decaps_descriptor(0, encapsulated.c, SPARE_C, SPARE_K);
    bench.mem->write_error_rule = [&](const tb::AxiTxn& txn) -> uint8_t {
      return txn.addr == SPARE_K ? AXI_EXOKAY : 0;
    };
    expect_written_error(desc, "EXOKAY on K");
    bench.mem->write_error_rule = nullptr;
  }

  // Output write error
  void expect_written_error(const Descriptor& desc, const char* what) {
    JobResult result = sw.run(desc, JOB_LIMIT);
    TB_CHECK(result.completed && result.record.status == DHK_ST_DMA_WRITE, "%s: status %s, expected DMA_WRITE", what,
             status_name(result.record.status));
    TB_CHECK((status() & DHK_STATUS_FATAL_MASK) == 0, "%s: FATAL", what);
    expect_bursts_complete(what);
  }

  // Every burst issued for the job is completed, its write data sent and its response taken.
  void expect_bursts_complete(const char* what) {
    bench.wait_for([&] { return bench.mem->idle(); }, 2000, "every issued burst completed");
    TB_CHECK(bench.mem->idle(), "%s: %d reads in flight or writes unanswered at the end of the job", what,
             bench.mem->reads_in_flight());
  }

  // The fetch is refused, the engine enters FATAL and DESC_HEAD stays where it was.
  void fetch_error(const std::function<uint8_t(const tb::AxiTxn&, int)>& beat_rule, const char* what) {
    Descriptor zeroize = jobs.zeroize_descriptor(2);
    uint16_t number = sw.post(zeroize);
    uint32_t entry = sw.desc_entry(number);
    bool hit = false;
    bench.mem->read_beat_rule = [&](const tb::AxiTxn& txn, int beat) -> uint8_t {
      if (txn.addr != entry) return 0;
      uint8_t resp = beat_rule(txn, beat);
      hit = hit || resp != 0;
      return resp;
    };
    uint16_t count_before = sw.comp_count();
    sw.doorbell();
    bench.wait_for([&] { return (status() & DHK_STATUS_FATAL_MASK) != 0; }, JOB_LIMIT, "FATAL after a fetch error");
    bench.ticks(500);
    uint32_t st = status();
    TB_CHECK(hit, "%s: the error response was never shown", what);
    TB_CHECK((st & DHK_STATUS_FATAL_MASK) && DHK_FIELD(st, STATUS_QUEUED) == 0, "%s: STATUS 0x%08x", what, st);
    TB_CHECK(bench.read(DHK_REG_IRQ_STATUS) == DHK_IRQ_FATAL_MASK && bench.top->o_irq, "%s: IRQ_STATUS 0x%x", what,
             bench.read(DHK_REG_IRQ_STATUS));
    TB_CHECK(uint16_t(bench.read(DHK_REG_DESC_HEAD)) == number, "%s: DESC_HEAD 0x%x, expected 0x%x", what,
             bench.read(DHK_REG_DESC_HEAD), number);
    TB_CHECK(sw.comp_count() == count_before, "%s: a record was written", what);

    // Rings in use while DESC_TAIL is ahead of DESC_HEAD
    bench.write_ok(DHK_REG_DESC_BASE, OTHER_DESC_RING);
    TB_CHECK(bench.read(DHK_REG_DESC_BASE) == sw.desc_base, "%s: DESC_BASE taken with a descriptor not fetched", what);
    leave_fatal(what);
  }

  void exokay_fetch() {
    fetch_error([](const tb::AxiTxn&, int) -> uint8_t { return AXI_EXOKAY; }, "EXOKAY on a descriptor fetch");
  }

  void fetch_error_second_beat() {
    fetch_error([](const tb::AxiTxn&, int beat) -> uint8_t { return beat == 1 ? AXI_SLVERR : 0; },
                "SLVERR on the second beat of a descriptor fetch");
  }

  void exokay_record() {
    Descriptor zeroize = jobs.zeroize_descriptor(2);
    uint16_t number = sw.post(zeroize);
    uint32_t entry = sw.comp_entry(number);
    bench.mem->write_error_rule = [&](const tb::AxiTxn& txn) -> uint8_t { return txn.addr == entry ? AXI_EXOKAY : 0; };
    uint16_t count_before = sw.comp_count();
    sw.doorbell();
    bench.wait_for([&] { return (status() & DHK_STATUS_FATAL_MASK) != 0; }, JOB_LIMIT, "FATAL after a record error");
    bench.ticks(200);
    TB_CHECK(sw.comp_count() == count_before, "EXOKAY on a record: COMP_COUNT advanced");
    TB_CHECK(bench.read(DHK_REG_IRQ_STATUS) == DHK_IRQ_FATAL_MASK, "EXOKAY on a record: IRQ_STATUS 0x%x",
             bench.read(DHK_REG_IRQ_STATUS));
    leave_fatal("EXOKAY on a record");
  }

  // In FATAL, COMP_HEAD takes writes, and the ring geometry follows the in-use rule on whatever
  // STATUS.BUSY reads.
  void registers_in_fatal() {
    Descriptor refused = jobs.refused_descriptor();
    sw.post(refused);
    sw.doorbell();
    uint16_t unread = sw.comp_head;
    bench.wait_for([&] { return sw.comp_count() == uint16_t(unread + 1); }, JOB_LIMIT, "refused record");
    sw.clear_irq();

    Descriptor zeroize = jobs.zeroize_descriptor(2);
    uint16_t number = sw.post(zeroize);
    uint32_t entry = sw.comp_entry(number);
    bench.mem->write_error_rule = [&](const tb::AxiTxn& txn) -> uint8_t { return txn.addr == entry ? AXI_SLVERR : 0; };
    sw.doorbell();
    bench.wait_for([&] { return (status() & DHK_STATUS_FATAL_MASK) != 0; }, JOB_LIMIT, "FATAL after a record error");
    bench.ticks(200);

    Record record = sw.record_at(unread);
    TB_CHECK(record.status == DHK_ST_BAD_DESCRIPTOR && record.tag == refused.tag, "record written before FATAL");
    bench.write_ok(DHK_REG_COMP_HEAD, uint16_t(unread + 1));
    TB_CHECK(bench.read(DHK_REG_COMP_HEAD) == uint16_t(unread + 1), "COMP_HEAD write in FATAL not taken");

    uint32_t st = status();
    uint32_t tail = bench.read(DHK_REG_DESC_TAIL);
    uint32_t head = bench.read(DHK_REG_DESC_HEAD);
    uint32_t comp_head = bench.read(DHK_REG_COMP_HEAD);
    uint32_t comp_count = bench.read(DHK_REG_COMP_COUNT);
    bool in_use = (st & DHK_STATUS_BUSY_MASK) || tail != head || comp_head != comp_count;
    std::printf("in FATAL after a record error: STATUS 0x%08x, DESC_TAIL %u, DESC_HEAD %u, COMP_HEAD %u, COMP_COUNT %u\n",
                st, tail, head, comp_head, comp_count);
    bench.write_ok(DHK_REG_DESC_BASE, OTHER_DESC_RING);
    bool taken = bench.read(DHK_REG_DESC_BASE) == OTHER_DESC_RING;
    TB_CHECK(taken == !in_use, "DESC_BASE write in FATAL %s with the rings %s", taken ? "taken" : "ignored",
             in_use ? "in use" : "not in use");
    bench.write_ok(DHK_REG_DESC_BASE, sw.desc_base);
    leave_fatal("registers in FATAL");
  }

  // DESCRIPTOR CHECKS
  // Refusals that the IMPORT and DECAPS cases elsewhere leave out. Slot 3 holds a key
  // throughout and must keep it.
  void more_refusals() {
    if (!(sw.slot_valid() & 8u)) jobs.import_ok(SET, 3, key_spare.pair.dk, DHK_POLICY_MEMORY);
    bench.mem->write_bytes(SPARE_EK, key_spare.pair.ek);
    Descriptor encaps;
    encaps.opcode = DHK_OP_ENCAPS;
    encaps.pset = SET;
    encaps.slot = 3;
    encaps.in_addr = SPARE_EK;
    encaps.out_addr = SPARE_OUT;
    encaps.key_addr = SPARE_K;
    Descriptor keygen;
    keygen.opcode = DHK_OP_KEYGEN;
    keygen.pset = SET;
    keygen.slot = 3;
    keygen.out_addr = SPARE_OUT;
    Descriptor zeroize;
    zeroize.opcode = DHK_OP_ZEROIZE;
    zeroize.slot = 3;

    struct Refusal {
      const char* what;
      Descriptor desc;
    };
    std::vector<Refusal> refusals;
    Descriptor d = zeroize;
    d.reserved[0] = 0x80000000;
    refusals.push_back({"ZEROIZE with bit 31 of word 4", d});
    d = zeroize;
    d.reserved[2] = 0x00000001;
    refusals.push_back({"ZEROIZE with bit 0 of word 6", d});
    d = keygen;
    d.pset = 3;
    refusals.push_back({"KEYGEN with pset 3", d});
    d = keygen;
    d.out_addr = SPARE_OUT + 8;
    refusals.push_back({"KEYGEN with out_addr 8 mod 16", d});
    d = keygen;
    d.out_addr = uint32_t(0x100000000ull - dhk::params(SET).ek_bytes + 16);
    refusals.push_back({"KEYGEN with ek running past 0xFFFFFFFF", d});
    d = encaps;
    d.pset = 3;
    refusals.push_back({"ENCAPS with pset 3", d});
    d = encaps;
    d.in_addr = SPARE_EK + 4;
    refusals.push_back({"ENCAPS with in_addr 4 mod 16", d});
    d = encaps;
    d.out_addr = SPARE_OUT + 8;
    refusals.push_back({"ENCAPS with out_addr 8 mod 16", d});
    d = encaps;
    d.key_addr = SPARE_K + 16;
    refusals.push_back({"ENCAPS under the memory policy with key_addr 16 mod 32", d});
    d = encaps;
    d.in_addr = uint32_t(0x100000000ull - dhk::params(SET).ek_bytes + 16);
    refusals.push_back({"ENCAPS with ek running past 0xFFFFFFFF", d});

    for (Refusal& refusal : refusals) {
      refusal.desc.tag = jobs.next_tag();
      expect_refused_job(refusal.desc, DHK_ST_BAD_DESCRIPTOR, refusal.what);
      TB_CHECK(sw.slot_valid() & 8u, "%s: slot 3 emptied", refusal.what);
    }
    jobs.decaps_fresh(SET, 3, key_spare, "slot 3 after the refusals");
  }

  // In FATAL an ABORT is ignored with its zeroize mask, and a soft reset leaves FATAL and acts
  // on its own mask. KEYBUS_TIMEOUT takes writes in FATAL.
  void ctrl_in_fatal() {
    restore_slots();
    if (!(sw.slot_valid() & 8u)) jobs.import_ok(SET, 3, key_spare.pair.dk, DHK_POLICY_MEMORY);
    Descriptor zeroize = jobs.zeroize_descriptor(2);
    uint16_t number = sw.post(zeroize);
    uint32_t entry = sw.desc_entry(number);
    bench.mem->read_error_rule = [&](const tb::AxiTxn& txn) -> uint8_t { return txn.addr == entry ? AXI_SLVERR : 0; };
    sw.doorbell();
    bench.wait_for([&] { return (status() & DHK_STATUS_FATAL_MASK) != 0; }, JOB_LIMIT, "FATAL after a fetch error");
    bench.mem->read_error_rule = nullptr;
    bench.ticks(200);

    bench.write_ok(DHK_REG_KEYBUS_TIMEOUT, 0x00000321);
    TB_CHECK(bench.read(DHK_REG_KEYBUS_TIMEOUT) == 0x321, "KEYBUS_TIMEOUT write in FATAL not taken");
    bench.write_ok(DHK_REG_KEYBUS_TIMEOUT, DHK_KEYBUS_TIMEOUT_RESET);

    bench.write_ok(DHK_REG_CTRL, DHK_CTRL_ABORT_MASK | (0x3u << DHK_CTRL_ZEROIZE_SHIFT));
    bench.ticks(2100);
    uint32_t st = status();
    TB_CHECK((st & DHK_STATUS_FATAL_MASK) && DHK_FIELD(st, STATUS_SLOT_VALID) == 0xB,
             "ABORT with a zeroize mask in FATAL: STATUS 0x%08x", st);

    bench.write_ok(DHK_REG_CTRL, DHK_CTRL_SOFT_RESET_MASK | (0x8u << DHK_CTRL_ZEROIZE_SHIFT));
    sw.wait_idle(JOB_LIMIT);
    st = status();
    TB_CHECK((st & DHK_STATUS_FATAL_MASK) == 0 && DHK_FIELD(st, STATUS_SLOT_VALID) == 0x3,
             "soft reset with slot 3 in its mask out of FATAL: STATUS 0x%08x", st);
    sw.forget_counts();
    for (uint32_t i = 0; i < (1u << sw.comp_log2); ++i) sw.poison_record(uint16_t(i));
    sw.clear_irq();
    jobs.decaps_fresh(SET, 0, key_memory, "slot 0 after the ABORT in FATAL");
    jobs.decaps(SET, 3, Bytes(dhk::params(SET).ct_bytes, 0x21), {}, DHK_ST_SLOT_EMPTY, "slot 3 after the soft reset");
  }

  // SLVERR on one beat of a multi-beat c burst, which the engine picks. at_last selects the last
  // beat of that burst, else its second.
  void read_error_one_beat(bool at_last) {
    restore_slots();
    dhk::EncapsResult encapsulated = jobs.encaps_fresh(SET, key_memory);
    Descriptor desc = decaps_descriptor(0, encapsulated.c, SPARE_C, SPARE_K);
    uint32_t c_end = SPARE_C + uint32_t(encapsulated.c.size());
    bool chosen = false;
    uint64_t chosen_index = 0;
    int chosen_beat = 0;
    bench.mem->read_beat_rule = [&](const tb::AxiTxn& txn, int beat) -> uint8_t {
      if (!chosen && txn.addr >= SPARE_C && txn.addr < c_end && txn.len >= (at_last ? 1 : 2)) {
        chosen = true;
        chosen_index = txn.index;
        chosen_beat = at_last ? txn.len : 1;
      }
      return chosen && txn.index == chosen_index && beat == chosen_beat ? AXI_SLVERR : 0;
    };
    expect_refused_job(desc, DHK_ST_DMA_READ, at_last ? "SLVERR on the last beat" : "SLVERR on a middle beat");
    bench.mem->read_beat_rule = nullptr;
    TB_CHECK(chosen, "no c burst of %d beats or more", at_last ? 2 : 3);
    TB_CHECK(bench.mem->written_in(SPARE_K, 32) == 0, "K written after a read error on one beat");
    jobs.decaps_fresh(SET, 0, key_memory, "DECAPS after the read error");
  }

  // DESCRIPTOR FIELDS
  void zeroize_pset_3_unused_fields() {
    jobs.import_ok(SET, 3, key_spare.pair.dk, DHK_POLICY_KEYBUS);
    TB_CHECK((sw.slot_valid() & 8u) && (DHK_FIELD(status(), STATUS_SLOT_POLICY) & 8u), "slot 3 after IMPORT");
    Descriptor zeroize;
    zeroize.opcode = DHK_OP_ZEROIZE;
    zeroize.pset = 3;
    zeroize.slot = 3;
    zeroize.policy = DHK_POLICY_KEYBUS;
    zeroize.tag = jobs.next_tag();
    zeroize.in_addr = 0xFFFFFFF3;
    zeroize.out_addr = 0x00000007;
    zeroize.key_addr = 0xFFFFFFF1;
    JobResult result = sw.run(zeroize, JOB_LIMIT);
    TB_CHECK(result.completed && result.record.status == DHK_ST_OK, "ZEROIZE with pset 3: status %s",
             status_name(result.record.status));
    uint32_t st = status();
    TB_CHECK((DHK_FIELD(st, STATUS_SLOT_VALID) & 8u) == 0 && (DHK_FIELD(st, STATUS_SLOT_POLICY) & 8u) == 0,
             "slot 3 after ZEROIZE: STATUS 0x%08x", st);
  }

  void import_unused_addresses() {
    bench.mem->write_bytes(SPARE_EK, key_spare.pair.dk);
    Descriptor desc;
    desc.opcode = DHK_OP_IMPORT;
    desc.pset = SET;
    desc.slot = 3;
    desc.tag = jobs.next_tag();
    desc.in_addr = SPARE_EK;
    desc.out_addr = 0xFFFFFFF9;
    desc.key_addr = 0x00000008;
    size_t writes_before = bench.mem->write_log().size();
    JobResult result = sw.run(desc, JOB_LIMIT);
    TB_CHECK(result.completed && result.record.status == DHK_ST_OK, "IMPORT with unused misaligned addresses: %s",
             status_name(result.record.status));
    TB_CHECK(job_writes(bench, sw, writes_before).empty(), "IMPORT wrote outside the completion ring");
    jobs.decaps_fresh(SET, 3, key_spare, "slot 3 after IMPORT with unused misaligned addresses");
  }

  // DECAPS takes its policy from the slot, and key_addr is unused under the key bus.
  void decaps_policy_field() {
    restore_slots();
    dhk::EncapsResult encapsulated = jobs.encaps_fresh(SET, key_memory);
    Descriptor desc = decaps_descriptor(0, encapsulated.c, SPARE_C, SPARE_K);
    desc.policy = DHK_POLICY_KEYBUS;
    desc.out_addr = 0xFFFFFFF7;  // unused by DECAPS
    size_t offers_before = bench.keybus->offers().size();
    JobResult result = sw.run(desc, JOB_LIMIT);
    TB_CHECK(result.completed && result.record.status == DHK_ST_OK, "DECAPS with policy 1 on a memory slot: %s",
             status_name(result.record.status));
    check_delivery(tb_checks, delivery_since(bench, SPARE_K, offers_before), DHK_POLICY_MEMORY, encapsulated.K,
                   desc.tag, "DECAPS with policy 1 on a memory slot");

    encapsulated = jobs.encaps_fresh(SET, key_keybus);
    desc = decaps_descriptor(1, encapsulated.c, SPARE_C, SPARE_K + 16);
    bench.mem->write_bytes(SPARE_K, Bytes(64, K_POISON));
    offers_before = bench.keybus->offers().size();
    result = sw.run(desc, JOB_LIMIT);
    TB_CHECK(result.completed && result.record.status == DHK_ST_OK,
             "DECAPS of a key-bus slot with key_addr 16 mod 32: %s", status_name(result.record.status));
    Delivery got = delivery_since(bench, SPARE_K, offers_before);
    got.k_bytes_written = bench.mem->written_in(SPARE_K, 64);
    check_delivery(tb_checks, got, DHK_POLICY_KEYBUS, encapsulated.K, desc.tag,
                   "DECAPS of a key-bus slot with key_addr 16 mod 32");
  }

  // An empty slot counts as memory policy for the alignment check, which comes first.
  void decaps_empty_slot_order() {
    Bytes c(dhk::params(SET).ct_bytes, 0x11);
    Descriptor desc = decaps_descriptor(2, c, SPARE_C, SPARE_K + 16);
    expect_refused_job(desc, DHK_ST_BAD_DESCRIPTOR, "DECAPS of an empty slot with key_addr 16 mod 32");
    desc = decaps_descriptor(2, c, SPARE_C, SPARE_K);
    desc.pset = DHK_PSET_768;
    expect_refused_job(desc, DHK_ST_SLOT_EMPTY, "DECAPS of an empty slot with another set");
  }

  // c and K each end on the last byte of the address space, and one beat further is refused.
  void buffers_at_top_of_memory() {
    restore_slots();
    size_t ct_bytes = dhk::params(SET).ct_bytes;
    uint32_t c_top = uint32_t(0x100000000ull - ct_bytes);
    uint32_t k_top = 0xFFFFFFE0;
    bench.mem->write_bytes(TOP_PAGE, Bytes(0x1000, 0));

    dhk::EncapsResult encapsulated = jobs.encaps_fresh(SET, key_memory);
    Descriptor desc = decaps_descriptor(0, encapsulated.c, c_top, SPARE_K);
    JobResult result = sw.run(desc, JOB_LIMIT);
    TB_CHECK(result.completed && result.record.status == DHK_ST_OK && bench.mem->read_bytes(SPARE_K, 32) == encapsulated.K,
             "DECAPS with c ending at 0xFFFFFFFF: status %s", status_name(result.record.status));

    encapsulated = jobs.encaps_fresh(SET, key_memory);
    desc = decaps_descriptor(0, encapsulated.c, SPARE_C, k_top);
    result = sw.run(desc, JOB_LIMIT);
    TB_CHECK(result.completed && result.record.status == DHK_ST_OK && bench.mem->read_bytes(k_top, 32) == encapsulated.K,
             "DECAPS with K at 0xFFFFFFE0: status %s", status_name(result.record.status));

    desc = decaps_descriptor(0, encapsulated.c, SPARE_C, SPARE_K);
    desc.in_addr = c_top + 16;
    expect_refused_job(desc, DHK_ST_BAD_DESCRIPTOR, "DECAPS with c one beat past 0xFFFFFFFF");

    // ENCAPS with c ending on the last byte, then one beat further
    Descriptor encaps;
    encaps.opcode = DHK_OP_ENCAPS;
    encaps.pset = SET;
    encaps.tag = jobs.next_tag();
    encaps.in_addr = SPARE_EK;
    encaps.out_addr = c_top;
    encaps.key_addr = SPARE_K;
    bench.mem->write_bytes(SPARE_EK, key_spare.pair.ek);
    size_t words_before = bench.entropy->taken().size();
    result = sw.run(encaps, JOB_LIMIT);
    SeedDraw draw = draw_seeds(bench.entropy->taken(), words_before, 1);
    dhk::EncapsResult expected = dhk::mlkem_encaps(SET, key_spare.pair.ek, draw.seeds[0].data());
    TB_CHECK(result.completed && result.record.status == DHK_ST_OK && draw.complete &&
                 bench.mem->read_bytes(c_top, ct_bytes) == expected.c &&
                 bench.mem->read_bytes(SPARE_K, 32) == expected.K,
             "ENCAPS with c ending at 0xFFFFFFFF: status %s", status_name(result.record.status));
    encaps.tag = jobs.next_tag();
    encaps.out_addr = c_top + 16;
    expect_refused_job(encaps, DHK_ST_BAD_DESCRIPTOR, "ENCAPS with c one beat past 0xFFFFFFFF");
  }

  // IRQ_STATUS and o_irq through a soft reset
  void soft_reset_keeps_irq_status() {
    sw.clear_irq();
    Descriptor refused = jobs.refused_descriptor();
    sw.post(refused);
    sw.doorbell();
    bench.wait_for([&] { return sw.comp_count() == uint16_t(sw.comp_head + 1); }, JOB_LIMIT, "refused record");
    bench.write_ok(DHK_REG_CTRL, DHK_CTRL_SOFT_RESET_MASK);
    sw.wait_idle(JOB_LIMIT);
    TB_CHECK(bench.read(DHK_REG_IRQ_STATUS) == (DHK_IRQ_DONE_MASK | DHK_IRQ_ERROR_MASK) && bench.top->o_irq,
             "IRQ_STATUS 0x%x and o_irq %d after the soft reset", bench.read(DHK_REG_IRQ_STATUS), bench.top->o_irq);
    TB_CHECK(bench.read(DHK_REG_COMP_COUNT) == 0 && bench.read(DHK_REG_DESC_TAIL) == 0, "ring counts after the soft reset");
    sw.forget_counts();
    for (uint32_t i = 0; i < (1u << sw.comp_log2); ++i) sw.poison_record(uint16_t(i));
    sw.clear_irq();
    TB_CHECK(!bench.top->o_irq, "o_irq high after the W1C");
    jobs.decaps_fresh(SET, 0, key_memory, "DECAPS after the soft reset");
  }

  // dk of IMPORT and ek of KEYGEN ending on byte 0xFFFFFFFF, with the unused addresses of
  // KEYGEN misaligned, then each one beat higher.
  void import_keygen_at_top_of_memory() {
    size_t dk_bytes = dhk::params(SET).dk_bytes;
    size_t ek_bytes = dhk::params(SET).ek_bytes;
    uint32_t dk_top = uint32_t(0x100000000ull - dk_bytes);
    uint32_t ek_top = uint32_t(0x100000000ull - ek_bytes);
    bench.mem->write_bytes(TOP_PAGE - 0x1000, Bytes(0x2000, 0));

    bench.mem->write_bytes(dk_top, key_spare.pair.dk);
    Descriptor import;
    import.opcode = DHK_OP_IMPORT;
    import.pset = SET;
    import.slot = 3;
    import.tag = jobs.next_tag();
    import.in_addr = dk_top;
    JobResult result = sw.run(import, JOB_LIMIT);
    TB_CHECK(result.completed && result.record.status == DHK_ST_OK, "IMPORT with dk ending at 0xFFFFFFFF: %s",
             status_name(result.record.status));
    import.tag = jobs.next_tag();
    import.in_addr = dk_top + 16;
    expect_refused_job(import, DHK_ST_BAD_DESCRIPTOR, "IMPORT with dk one beat past 0xFFFFFFFF");
    jobs.decaps_fresh(SET, 3, key_spare, "slot 3 after the IMPORT at the top and the refused one");

    Descriptor keygen;
    keygen.opcode = DHK_OP_KEYGEN;
    keygen.pset = SET;
    keygen.slot = 2;
    keygen.tag = jobs.next_tag();
    keygen.in_addr = 0x00000004;
    keygen.out_addr = ek_top;
    keygen.key_addr = 0xFFFFFFF0;
    size_t words_before = bench.entropy->taken().size();
    bench.mem->clear_written();
    result = sw.run(keygen, JOB_LIMIT);
    SeedDraw draw = draw_seeds(bench.entropy->taken(), words_before, 2);
    dhk::KeyPair expected = dhk::mlkem_keygen(SET, draw.seeds[0].data(), draw.seeds[1].data());
    TB_CHECK(result.completed && result.record.status == DHK_ST_OK && draw.complete,
             "KEYGEN with ek ending at 0xFFFFFFFF: status %s", status_name(result.record.status));
    TB_CHECK(bench.mem->read_bytes(ek_top, ek_bytes) == expected.ek && bench.mem->written_in(ek_top, ek_bytes) == ek_bytes,
             "KEYGEN with ek ending at 0xFFFFFFFF: ek differs from the model");
    TB_CHECK(sw.slot_valid() & 4u, "slot 2 empty after KEYGEN");
    ModelKey generated;
    generated.pset = SET;
    generated.pair = expected;
    jobs.decaps_fresh(SET, 2, generated, "slot 2 after KEYGEN at the top");
    keygen.tag = jobs.next_tag();
    keygen.out_addr = ek_top + 16;
    expect_refused_job(keygen, DHK_ST_BAD_DESCRIPTOR, "KEYGEN with ek one beat past 0xFFFFFFFF");
    TB_CHECK(sw.slot_valid() & 4u, "refused KEYGEN emptied slot 2");

    Descriptor zeroize = jobs.zeroize_descriptor(2);
    JobResult cleared = sw.run(zeroize, JOB_LIMIT);
    TB_CHECK(cleared.completed && cleared.record.status == DHK_ST_OK && (sw.slot_valid() & 4u) == 0,
             "ZEROIZE of slot 2 after the KEYGEN");
  }

  // A record burst issued before a soft reset completes, sets DONE and ERROR, and COMP_COUNT
  // then returns to zero with the other counts.
  void soft_reset_meets_issued_record() {
    sw.clear_irq();
    bench.mem->config().latency = 400;
    Descriptor refused = jobs.refused_descriptor();
    uint16_t number = sw.post(refused);
    uint32_t entry = sw.comp_entry(number);
    size_t writes_before = bench.mem->write_log().size();
    sw.doorbell();
    bench.wait_for([&] { return bench.mem->write_log().size() > writes_before; }, JOB_LIMIT, "record burst issued");
    bench.write_ok(DHK_REG_CTRL, DHK_CTRL_SOFT_RESET_MASK);
    uint64_t accepted = bench.write_accept_cycle;
    sw.wait_idle(JOB_LIMIT);
    bench.mem->config().latency = 100;
    bool met = bench.mem->write_log().size() == writes_before + 1 && bench.mem->write_log().back().addr == entry &&
               last_write_response > accepted;
    TB_CHECK(met, "the record response did not arrive after the soft reset was accepted");
    Record record = sw.record_at(number);
    TB_CHECK(record.status == DHK_ST_BAD_DESCRIPTOR && record.tag == refused.tag && record.seq == number,
             "record issued before the soft reset: status %s tag 0x%x", status_name(record.status), record.tag);
    uint32_t irq = bench.read(DHK_REG_IRQ_STATUS);
    TB_CHECK(irq == (DHK_IRQ_DONE_MASK | DHK_IRQ_ERROR_MASK), "IRQ_STATUS 0x%x after the record and the soft reset", irq);
    for (uint32_t reg : {DHK_REG_DESC_TAIL, DHK_REG_DESC_HEAD, DHK_REG_COMP_HEAD, DHK_REG_COMP_COUNT}) {
      TB_CHECK(bench.read(reg) == 0, "register 0x%03x reads 0x%x after the soft reset", reg, bench.read(reg));
    }
    sw.forget_counts();
    for (uint32_t i = 0; i < (1u << sw.comp_log2); ++i) sw.poison_record(uint16_t(i));
    sw.clear_irq();
  }

  // A slot emptied by a failed IMPORT or KEYGEN reads policy zero.
  void failed_jobs_clear_policy() {
    jobs.import_ok(SET, 3, key_spare.pair.dk, DHK_POLICY_KEYBUS);
    TB_CHECK(DHK_FIELD(status(), STATUS_SLOT_POLICY) & 8u, "slot 3 without the key-bus policy after IMPORT");
    Bytes bad = key_spare.pair.dk;
    bad[dk_hash_offset(SET)] ^= 0x01;
    JobResult result = jobs.import(SET, 3, bad, DHK_POLICY_KEYBUS);
    uint32_t st = status();
    TB_CHECK(result.completed && result.record.status == DHK_ST_HASH_MISMATCH, "IMPORT with a wrong H(ek): %s",
             status_name(result.record.status));
    TB_CHECK((DHK_FIELD(st, STATUS_SLOT_VALID) & 8u) == 0 && (DHK_FIELD(st, STATUS_SLOT_POLICY) & 8u) == 0,
             "slot 3 after a failed IMPORT over a key-bus key: STATUS 0x%08x", st);

    jobs.import_ok(SET, 3, key_spare.pair.dk, DHK_POLICY_KEYBUS);
    Descriptor keygen = spare_keygen();
    bench.mem->write_error_rule = [&](const tb::AxiTxn& txn) -> uint8_t {
      return txn.addr == SPARE_OUT ? AXI_SLVERR : 0;
    };
    result = sw.run(keygen, JOB_LIMIT);
    bench.mem->write_error_rule = nullptr;
    st = status();
    TB_CHECK(result.completed && result.record.status == DHK_ST_DMA_WRITE, "KEYGEN with an ek write error: %s",
             status_name(result.record.status));
    TB_CHECK((DHK_FIELD(st, STATUS_SLOT_VALID) & 8u) == 0 && (DHK_FIELD(st, STATUS_SLOT_POLICY) & 8u) == 0,
             "slot 3 after a failed KEYGEN over a key-bus key: STATUS 0x%08x", st);
  }

  // Both rings in the last 512 bytes of the address space, each wrapped twice.
  void rings_at_top_of_memory() {
    restore_slots();
    sw.desc_base = 0xFFFFFE00;
    sw.comp_base = 0xFFFFFF80;
    sw.desc_log2 = 3;
    sw.comp_log2 = 3;
    sw.configure();
    TB_CHECK(bench.read(DHK_REG_DESC_BASE) == sw.desc_base && bench.read(DHK_REG_COMP_BASE) == sw.comp_base,
             "ring bases at the top not taken");
    for (int i = 0; i < 18; ++i) {
      if (i % 6 == 5) {
        jobs.decaps_fresh(SET, 0, key_memory, "DECAPS with the rings at the top");
        continue;
      }
      Descriptor desc;
      desc.opcode = i % 2 ? DHK_OP_ZEROIZE : 0;
      desc.slot = 2;
      desc.tag = jobs.next_tag();
      JobResult result = sw.run(desc, JOB_LIMIT);
      uint32_t expected = i % 2 ? DHK_ST_OK : DHK_ST_BAD_DESCRIPTOR;
      TB_CHECK(result.completed && result.record.status == expected, "job %d with the rings at the top: %s", i,
               status_name(result.record.status));
    }
    sw.desc_base = 0x00010000;
    sw.comp_base = 0x00020000;
    sw.configure();
  }

  // The bursts that touch one buffer, in the order issued, must cover it exactly once in
  // ascending address order. Returns what went wrong, or nothing.
  static std::string split_error(const std::vector<tb::AxiTxn>& log, size_t from, uint32_t addr, size_t bytes) {
    uint64_t next = addr;
    uint64_t end = uint64_t(addr) + bytes;
    char text[96];
    for (size_t i = from; i < log.size(); ++i) {
      uint64_t low = log[i].addr;
      uint64_t high = low + 16u * uint64_t(log[i].len + 1);
      if (high <= addr || low >= end) continue;
      if (low != next) {
        std::snprintf(text, sizeof text, "burst at 0x%08lx of %d beats where 0x%08lx was next", (unsigned long)low,
                      log[i].len + 1, (unsigned long)next);
        return text;
      }
      next = high;
    }
    if (next != end) {
      std::snprintf(text, sizeof text, "covered up to 0x%08lx of 0x%08lx", (unsigned long)next, (unsigned long)end);
      return text;
    }
    return "";
  }

  void expect_split(bool read, size_t from, uint32_t addr, size_t bytes, const char* what) {
    std::string error = split_error(read ? bench.mem->read_log() : bench.mem->write_log(), from, addr, bytes);
    TB_CHECK(error.empty(), "%s: %s", what, error.c_str());
  }

  // Every job kind at ML-KEM-1024 with its buffers placed across a 4 KB boundary.
  void buffer_split_ascending_once() {
    const int large = DHK_PSET_1024;
    dhk::Params params = dhk::params(large);
    ModelKey key = model_key(large, 0x5BEC4);
    const uint32_t dk_addr = 0x00700F30, c_addr = 0x00710FA0, ek_addr = 0x00720E70, out_addr = 0x00730F50,
                   gen_addr = 0x00740FE0, k_addr = 0x00750FE0;

    size_t reads = bench.mem->read_log().size();
    bench.mem->write_bytes(dk_addr, key.pair.dk);
    Descriptor import;
    import.opcode = DHK_OP_IMPORT;
    import.pset = large;
    import.slot = 3;
    import.tag = jobs.next_tag();
    import.in_addr = dk_addr;
    JobResult result = sw.run(import, JOB_LIMIT);
    TB_CHECK(result.completed && result.record.status == DHK_ST_OK, "IMPORT at ML-KEM-1024: %s",
             status_name(result.record.status));
    expect_split(true, reads, dk_addr, params.dk_bytes, "dk read of IMPORT");

    Bytes m = random_bytes(jobs.rng(), 32);
    dhk::EncapsResult encapsulated = dhk::mlkem_encaps(large, key.pair.ek, m.data());
    Descriptor decaps = decaps_descriptor(3, encapsulated.c, c_addr, k_addr);
    decaps.pset = large;
    reads = bench.mem->read_log().size();
    result = sw.run(decaps, JOB_LIMIT);
    TB_CHECK(result.completed && result.record.status == DHK_ST_OK && bench.mem->read_bytes(k_addr, 32) == encapsulated.K,
             "DECAPS at ML-KEM-1024: %s", status_name(result.record.status));
    expect_split(true, reads, c_addr, params.ct_bytes, "c read of DECAPS");

    Descriptor encaps;
    encaps.opcode = DHK_OP_ENCAPS;
    encaps.pset = large;
    encaps.tag = jobs.next_tag();
    encaps.in_addr = ek_addr;
    encaps.out_addr = out_addr;
    encaps.key_addr = k_addr;
    bench.mem->write_bytes(ek_addr, key.pair.ek);
    reads = bench.mem->read_log().size();
    size_t writes = bench.mem->write_log().size();
    size_t words_before = bench.entropy->taken().size();
    result = sw.run(encaps, JOB_LIMIT);
    SeedDraw draw = draw_seeds(bench.entropy->taken(), words_before, 1);
    dhk::EncapsResult expected = dhk::mlkem_encaps(large, key.pair.ek, draw.seeds[0].data());
    TB_CHECK(result.completed && result.record.status == DHK_ST_OK &&
                 bench.mem->read_bytes(out_addr, params.ct_bytes) == expected.c &&
                 bench.mem->read_bytes(k_addr, 32) == expected.K,
             "ENCAPS at ML-KEM-1024: %s", status_name(result.record.status));
    expect_split(true, reads, ek_addr, params.ek_bytes, "ek read of ENCAPS");
    expect_split(false, writes, out_addr, params.ct_bytes, "c write of ENCAPS");

    Descriptor keygen;
    keygen.opcode = DHK_OP_KEYGEN;
    keygen.pset = large;
    keygen.slot = 2;
    keygen.tag = jobs.next_tag();
    keygen.out_addr = gen_addr;
    writes = bench.mem->write_log().size();
    words_before = bench.entropy->taken().size();
    result = sw.run(keygen, JOB_LIMIT);
    draw = draw_seeds(bench.entropy->taken(), words_before, 2);
    dhk::KeyPair generated = dhk::mlkem_keygen(large, draw.seeds[0].data(), draw.seeds[1].data());
    TB_CHECK(result.completed && result.record.status == DHK_ST_OK &&
                 bench.mem->read_bytes(gen_addr, params.ek_bytes) == generated.ek,
             "KEYGEN at ML-KEM-1024: %s", status_name(result.record.status));
    expect_split(false, writes, gen_addr, params.ek_bytes, "ek write of KEYGEN");

    for (int slot : {2, 3}) {
      Descriptor zeroize = jobs.zeroize_descriptor(uint32_t(slot));
      sw.run(zeroize, JOB_LIMIT);
    }
    TB_CHECK((sw.slot_valid() & 0xCu) == 0, "slots 2 and 3 not empty after ZEROIZE");
  }

  // The target of IMPORT and KEYGEN reads empty, policy included, from the load phase on, and
  // the slot of a DECAPS stays valid all through the job.
  void slot_state_during_jobs() {
    restore_slots();
    jobs.import_ok(SET, 3, key_spare.pair.dk, DHK_POLICY_KEYBUS);

    // IMPORT, judged from the first dk read on, with a slow memory
    bench.mem->config().latency = 300;
    bench.mem->write_bytes(SPARE_EK, key_spare.pair.dk);
    Descriptor import;
    import.opcode = DHK_OP_IMPORT;
    import.pset = SET;
    import.slot = 3;
    import.policy = DHK_POLICY_KEYBUS;
    import.tag = jobs.next_tag();
    import.in_addr = SPARE_EK;
    size_t reads = bench.mem->read_log().size();
    sw.post(import);
    sw.doorbell();
    bench.wait_for(
        [&] {
          const auto& log = bench.mem->read_log();
          for (size_t i = reads; i < log.size(); ++i) {
            if (log[i].addr == SPARE_EK) return true;
          }
          return false;
        },
        JOB_LIMIT, "first dk read");
    uint32_t st = status();
    TB_CHECK((DHK_FIELD(st, STATUS_SLOT_VALID) & 8u) == 0 && (DHK_FIELD(st, STATUS_SLOT_POLICY) & 8u) == 0,
             "IMPORT in its load phase: STATUS 0x%08x", st);
    if (sw.wait_irq(JOB_LIMIT, "IMPORT with a slow memory")) {
      std::vector<Record> records = sw.collect();
      TB_CHECK(records.size() == 1 && records[0].status == DHK_ST_OK, "IMPORT with a slow memory");
    }
    sw.clear_irq();
    bench.mem->config().latency = 100;
    st = status();
    TB_CHECK((DHK_FIELD(st, STATUS_SLOT_VALID) & 8u) && (DHK_FIELD(st, STATUS_SLOT_POLICY) & 8u),
             "slot 3 after the IMPORT: STATUS 0x%08x", st);

    // KEYGEN, judged from the first entropy word on, with a slow source
    bench.entropy->valid_percent = 3;
    Descriptor keygen = spare_keygen();
    size_t words = bench.entropy->taken().size();
    sw.post(keygen);
    sw.doorbell();
    bench.wait_for([&] { return bench.entropy->taken().size() > words; }, JOB_LIMIT, "first entropy word");
    st = status();
    TB_CHECK((DHK_FIELD(st, STATUS_SLOT_VALID) & 8u) == 0 && (DHK_FIELD(st, STATUS_SLOT_POLICY) & 8u) == 0,
             "KEYGEN in its load phase: STATUS 0x%08x", st);
    if (sw.wait_irq(JOB_LIMIT, "KEYGEN with a slow source")) {
      std::vector<Record> records = sw.collect();
      TB_CHECK(records.size() == 1 && records[0].status == DHK_ST_OK, "KEYGEN with a slow source");
    }
    sw.clear_irq();
    bench.entropy->valid_percent = 100;

    // DECAPS of slot 0, with STATUS read all through
    dhk::EncapsResult encapsulated = jobs.encaps_fresh(SET, key_memory);
    Descriptor decaps = decaps_descriptor(0, encapsulated.c, SPARE_C, SPARE_K);
    sw.post(decaps);
    sw.doorbell();
    long reads_of_status = 0;
    bool dropped = false;
    while (!bench.top->o_irq && reads_of_status < 20000) {
      uint32_t now = status();
      ++reads_of_status;
      dropped = dropped || (DHK_FIELD(now, STATUS_SLOT_VALID) & 1u) == 0;
    }
    TB_CHECK(!dropped, "slot 0 read empty during its DECAPS (%ld reads of STATUS)", reads_of_status);
    std::vector<Record> records = sw.collect();
    TB_CHECK(records.size() == 1 && records[0].status == DHK_ST_OK && bench.mem->read_bytes(SPARE_K, 32) == encapsulated.K,
             "DECAPS with STATUS read all through");
    sw.clear_irq();
  }

  // i_es_error counts while o_es_ready is high with no word offered, and nowhere else.
  void es_error_without_word() {
    restore_slots();
    bench.entropy->valid_percent = 0;
    bench.entropy->fail_after(0);
    size_t words = bench.entropy->taken().size();

    Descriptor refused = jobs.refused_descriptor();
    expect_refused_job(refused, DHK_ST_BAD_DESCRIPTOR, "refused descriptor with i_es_error high");
    Descriptor zeroize = jobs.zeroize_descriptor(2);
    JobResult result = sw.run(zeroize, JOB_LIMIT);
    TB_CHECK(result.completed && result.record.status == DHK_ST_OK, "ZEROIZE with i_es_error high: %s",
             status_name(result.record.status));

    dhk::EncapsResult encapsulated = jobs.encaps_fresh(SET, key_memory);
    Descriptor decaps = decaps_descriptor(0, encapsulated.c, SPARE_C, SPARE_K);
    long error_cycles = bench.entropy->error_cycles();
    expect_refused_job(decaps, DHK_ST_ES_FAILURE, "DECAPS with i_es_error high and no word offered");
    TB_CHECK(bench.entropy->taken().size() == words && bench.entropy->error_cycles() > error_cycles,
             "%zu words taken, %ld cycles of o_es_ready with i_es_error", bench.entropy->taken().size() - words,
             bench.entropy->error_cycles() - error_cycles);
    TB_CHECK(bench.mem->written_in(SPARE_K, 32) == 0, "K written after ES_FAILURE");

    bench.entropy->clear_failure();
    bench.entropy->valid_percent = 100;
    jobs.decaps_fresh(SET, 0, key_memory, "DECAPS after the entropy error");
  }

  // A write error on c of a key-bus ENCAPS leaves K unoffered.
  void encaps_keybus_output_error() {
    Descriptor desc = spare_encaps(DHK_POLICY_KEYBUS);
    uint32_t c_end = SPARE_OUT + uint32_t(dhk::params(SET).ct_bytes);
    bench.mem->write_error_rule = [&](const tb::AxiTxn& txn) -> uint8_t {
      return txn.addr + 16u * uint32_t(txn.len + 1) == c_end ? AXI_DECERR : 0;
    };
    size_t offers_before = bench.keybus->offers().size();
    expect_written_error(desc, "DECERR on the last c burst of a key-bus ENCAPS");
    bench.mem->write_error_rule = nullptr;
    TB_CHECK(bench.keybus->offers().size() == offers_before && !bench.keybus->offering(),
             "key-bus ENCAPS with a c write error offered K");
    TB_CHECK(bench.mem->written_in(SPARE_K, 32) == 0, "key-bus ENCAPS wrote K to memory");
  }

  // Register traffic and a doorbell during a key-bus offer leave the offer standing.
  void keybus_offer_through_register_writes() {
    restore_slots();
    bench.write_ok(DHK_REG_KEYBUS_TIMEOUT, 20000);
    bench.keybus->mode = KeyBusSink::Mode::NEVER;
    dhk::EncapsResult encapsulated = jobs.encaps_fresh(SET, key_keybus);
    Descriptor decaps = decaps_descriptor(1, encapsulated.c, SPARE_C, SPARE_K);
    uint16_t first = sw.post(decaps);
    size_t offers_before = bench.keybus->offers().size();
    sw.doorbell();
    bench.wait_for([&] { return bench.keybus->offering(); }, JOB_LIMIT, "key-bus offer");
    uint64_t offered = bench.cycle;

    Descriptor refused = jobs.refused_descriptor();
    sw.post(refused);
    sw.doorbell();
    bench.write_ok(DHK_REG_IRQ_ENABLE, ALL_IRQ);
    bench.write_ok(DHK_REG_IRQ_STATUS, ALL_IRQ);
    bench.write_ok(DHK_REG_CTRL, DHK_CTRL_ZEROIZE_MASK);
    bench.write_ok(DHK_REG_DESC_BASE, OTHER_DESC_RING);
    bench.write(DHK_REG_CTRL, DHK_CTRL_ABORT_MASK, 0x3);
    uint8_t unmapped = 0;
    bench.read(0x040, &unmapped);
    status();
    bench.ticks(300);
    TB_CHECK(bench.keybus->offering() && bench.keybus->offers().size() == offers_before,
             "the offer ended within %lu cycles of register writes", (unsigned long)(bench.cycle - offered));

    bench.keybus->mode = KeyBusSink::Mode::ALWAYS;
    bench.wait_for([&] { return sw.comp_count() == uint16_t(first + 2); }, JOB_LIMIT, "both records");
    std::vector<Record> records = sw.collect();
    TB_CHECK(records.size() == 2 && records[0].status == DHK_ST_OK && records[1].status == DHK_ST_BAD_DESCRIPTOR,
             "records after the offer: %zu, first %s", records.size(),
             records.empty() ? "none" : status_name(records[0].status));
    const auto& offers = bench.keybus->offers();
    TB_CHECK(offers.size() == offers_before + 1 && offers.back().taken && offers.back().key == encapsulated.K &&
                 offers.back().tag == decaps.tag,
             "the offer was not taken whole with the model's K");
    TB_CHECK(sw.slot_valid() & 2u, "slot 1 emptied by a zeroize mask alone");
    sw.clear_irq();
    bench.write_ok(DHK_REG_KEYBUS_TIMEOUT, DHK_KEYBUS_TIMEOUT_RESET);
  }

  // INTERRUPT TIMING
  // o_irq follows IRQ_STATUS & IRQ_ENABLE within one cycle of the change.
  void irq_timing() {
    sw.clear_irq();
    bench.write_ok(DHK_REG_IRQ_ENABLE, ALL_IRQ);
    bench.irq_rises.clear();
    Descriptor refused = jobs.refused_descriptor();
    sw.post(refused);
    sw.doorbell();
    bench.wait_for([&] { return bench.top->o_irq != 0; }, JOB_LIMIT, "interrupt of a refused descriptor");
    bench.tick();  // the rise is logged when the next cycle samples it
    uint64_t rise = bench.irq_rises.empty() ? 0 : bench.irq_rises.back();
    std::printf("o_irq rose %ld cycles after the record response\n", long(rise) - long(last_write_response));
    TB_CHECK(rise >= last_write_response && rise <= last_write_response + 2,
             "o_irq rose in cycle %lu, record response in cycle %lu", (unsigned long)rise,
             (unsigned long)last_write_response);
    TB_CHECK(bench.read(DHK_REG_IRQ_STATUS) == (DHK_IRQ_DONE_MASK | DHK_IRQ_ERROR_MASK), "IRQ_STATUS 0x%x",
             bench.read(DHK_REG_IRQ_STATUS));
    std::vector<Record> records = sw.collect();
    TB_CHECK(records.size() == 1 && records[0].status == DHK_ST_BAD_DESCRIPTOR, "record of the refused descriptor");

    // W1C of DONE, then of ERROR
    bench.write_ok(DHK_REG_IRQ_STATUS, DHK_IRQ_DONE_MASK);
    TB_CHECK(bench.top->o_irq, "o_irq fell with ERROR still set");
    irq_fall = 0;
    bench.write_ok(DHK_REG_IRQ_STATUS, DHK_IRQ_ERROR_MASK);
    uint64_t accepted = bench.write_accept_cycle;
    bench.ticks(3);
    std::printf("o_irq fell %ld cycles after the W1C was accepted\n", long(irq_fall) - long(accepted));
    TB_CHECK(irq_fall > 0 && irq_fall <= accepted + 2, "o_irq fell in cycle %lu, W1C accepted in cycle %lu",
             (unsigned long)irq_fall, (unsigned long)accepted);

    // A pending cause that is enabled later
    bench.write_ok(DHK_REG_IRQ_ENABLE, DHK_IRQ_FATAL_MASK);
    refused.tag = jobs.next_tag();
    sw.post(refused);
    sw.doorbell();
    bench.wait_for([&] { return sw.comp_count() == uint16_t(sw.comp_head + 1); }, JOB_LIMIT, "masked record");
    bench.ticks(4);
    TB_CHECK(!bench.top->o_irq, "o_irq high with DONE and ERROR masked");
    bench.irq_rises.clear();
    bench.write_ok(DHK_REG_IRQ_ENABLE, DHK_IRQ_ERROR_MASK);
    accepted = bench.write_accept_cycle;
    rise = bench.irq_rises.empty() ? 0 : bench.irq_rises.back();
    std::printf("o_irq rose %ld cycles after the IRQ_ENABLE write was accepted\n", long(rise) - long(accepted));
    TB_CHECK(rise > 0 && rise <= accepted + 2, "o_irq rose in cycle %lu, IRQ_ENABLE accepted in cycle %lu",
             (unsigned long)rise, (unsigned long)accepted);
    sw.collect();
    sw.clear_irq();
    bench.write_ok(DHK_REG_IRQ_ENABLE, ALL_IRQ);
  }
};

}  // namespace

TOP_TEST(top_spec) {
  SpecTest test(argc, argv);
  // The sweep case brings the engine up, and every other case needs the two home slots
  std::vector<NamedCase> cases = {
      {"ctrl_ignored_during_sweep",
       [&] {
         test.ctrl_ignored_during_sweep();
         test.restore_slots();
       }},
      {"reserved_bits_read_zero", [&] { test.reserved_bits_read_zero(); }},
      {"ring_size_above_eight_ignored", [&] { test.ring_size_above_eight(); }},
      {"partial_strobe_slverr_no_effect", [&] { test.partial_strobe(); }},
      {"unmapped_offset_slverr_reads_zero", [&] { test.unmapped_offsets(); }},
      {"read_only_write_okay_no_effect", [&] { test.read_only_writes(); }},
      {"address_low_bits_and_prot_ignored", [&] { test.address_bits_and_prot(); }},
      {"back_to_back_accesses_in_order", [&] { test.back_to_back_accesses(); }},
      {"zeroize_mask_alone_ignored", [&] { test.zeroize_mask_alone(); }},
      {"exokay_input_read", [&] { test.exokay_input(); }},
      {"exokay_output_write", [&] { test.exokay_output(); }},
      {"exokay_key_write", [&] { test.exokay_key(); }},
      {"exokay_descriptor_fetch", [&] { test.exokay_fetch(); }},
      {"slverr_descriptor_second_beat", [&] { test.fetch_error_second_beat(); }},
      {"exokay_record_write", [&] { test.exokay_record(); }},
      {"registers_in_fatal", [&] { test.registers_in_fatal(); }},
      {"ctrl_in_fatal", [&] { test.ctrl_in_fatal(); }},
      {"slverr_input_middle_beat", [&] { test.read_error_one_beat(false); }},
      {"slverr_input_last_beat", [&] { test.read_error_one_beat(true); }},
      {"es_error_with_no_word_offered", [&] { test.es_error_without_word(); }},
      {"encaps_keybus_output_error_no_offer", [&] { test.encaps_keybus_output_error(); }},
      {"keybus_offer_through_register_writes", [&] { test.keybus_offer_through_register_writes(); }},
      {"zeroize_pset_3_unused_fields", [&] { test.zeroize_pset_3_unused_fields(); }},
      {"import_unused_addresses_misaligned", [&] { test.import_unused_addresses(); }},
      {"decaps_policy_from_slot", [&] { test.decaps_policy_field(); }},
      {"decaps_empty_slot_check_order", [&] { test.decaps_empty_slot_order(); }},
      {"refuse_fields_of_keygen_encaps_zeroize", [&] { test.more_refusals(); }},
      {"buffers_at_top_of_memory", [&] { test.buffers_at_top_of_memory(); }},
      {"import_keygen_at_top_of_memory", [&] { test.import_keygen_at_top_of_memory(); }},
      {"soft_reset_keeps_irq_status", [&] { test.soft_reset_keeps_irq_status(); }},
      {"soft_reset_meets_issued_record", [&] { test.soft_reset_meets_issued_record(); }},
      {"failed_import_and_keygen_clear_policy", [&] { test.failed_jobs_clear_policy(); }},
      {"slot_state_during_jobs", [&] { test.slot_state_during_jobs(); }},
      {"descriptor_record_and_k_bursts_whole", [&] { test.burst_shapes(); }},
      {"rings_at_top_of_memory", [&] { test.rings_at_top_of_memory(); }},
      {"buffer_split_ascending_once", [&] { test.buffer_split_ascending_once(); }},
      {"irq_follows_status_and_enable", [&] { test.irq_timing(); }},
      {"reset_values_after_use", [&] { test.reset_values_after_use(); }},
  };
  return run_cases(test.bench, cases);
}
