#pragma once

#include <cstdint>
#include <cstdio>
#include <functional>
#include <vector>

#include "top_bench.h"

namespace top {

inline uint32_t le32(const Bytes& bytes, size_t offset) {
  return uint32_t(bytes[offset]) | uint32_t(bytes[offset + 1]) << 8 | uint32_t(bytes[offset + 2]) << 16 |
         uint32_t(bytes[offset + 3]) << 24;
}

inline void put_le32(Bytes& bytes, size_t offset, uint32_t value) {
  for (int i = 0; i < 4; ++i) bytes[offset + i] = uint8_t(value >> (8 * i));
}

struct Descriptor {
  uint32_t opcode = DHK_OP_DECAPS;
  uint32_t pset = DHK_PSET_768;
  uint32_t slot = 0;
  uint32_t policy = DHK_POLICY_MEMORY;
  uint16_t tag = 0;
  uint32_t in_addr = 0;
  uint32_t out_addr = 0;
  uint32_t key_addr = 0;
  uint32_t word0_extra = 0;  // ORed into word 0, for the reserved-bit checks
  uint32_t reserved[4] = {0, 0, 0, 0};

  Bytes bytes() const {
    Bytes out(DHK_DESC_BYTES, 0);
    put_le32(out, 0, DHK_DESC_WORD0(opcode, pset, slot, policy, tag) | word0_extra);
    put_le32(out, 4, in_addr);
    put_le32(out, 8, out_addr);
    put_le32(out, 12, key_addr);
    for (int i = 0; i < 4; ++i) put_le32(out, 16 + 4 * i, reserved[i]);
    return out;
  }
};

struct Record {
  uint32_t status = 0xFF;
  uint32_t opcode = 0;
  uint32_t slot = 0;
  uint16_t tag = 0;
  uint16_t seq = 0;
  bool reserved_zero = false;

  static Record parse(const Bytes& raw) {
    Record record;
    uint32_t word0 = le32(raw, 0);
    uint32_t word1 = le32(raw, 4);
    record.status = DHK_FIELD(word0, COMP_STATUS);
    record.opcode = DHK_FIELD(word0, COMP_OPCODE);
    record.slot = DHK_FIELD(word0, COMP_SLOT);
    record.tag = uint16_t(DHK_FIELD(word0, COMP_TAG));
    record.seq = uint16_t(DHK_FIELD(word1, COMP_SEQ));
    record.reserved_zero = (word0 & 0xC000u) == 0 && (word1 >> 16) == 0 && le32(raw, 8) == 0 && le32(raw, 12) == 0;
    return record;
  }
};

struct JobResult {
  bool completed = false;
  Record record;
  uint64_t cycles = 0;  // doorbell accepted to first cycle of o_irq
  long entropy_words = 0;
  uint64_t doorbell_cycle = 0;
  uint64_t irq_cycle = 0;
};

class Software {
 public:
  explicit Software(Bench& bench) : bench_(bench) {}

  uint32_t desc_base = 0x00010000;
  uint32_t desc_log2 = 3;
  uint32_t comp_base = 0x00020000;
  uint32_t comp_log2 = 3;
  uint16_t tail = 0;       // descriptors posted
  uint16_t comp_head = 0;  // records consumed

  void configure() {
    bench_.write_ok(DHK_REG_DESC_BASE, desc_base);
    bench_.write_ok(DHK_REG_DESC_SIZE, desc_log2);
    bench_.write_ok(DHK_REG_COMP_BASE, comp_base);
    bench_.write_ok(DHK_REG_COMP_SIZE, comp_log2);
    bench_.write_ok(DHK_REG_IRQ_ENABLE, DHK_IRQ_DONE_MASK | DHK_IRQ_ERROR_MASK | DHK_IRQ_FATAL_MASK);
    for (uint32_t i = 0; i < (1u << comp_log2); ++i) poison_record(uint16_t(i));
  }

  // IRQ_ENABLE written again with its configured value, to time a register write from its
  // issue to its acceptance
  uint64_t write_latency() {
    uint64_t issued = bench_.cycle;
    bench_.write_ok(DHK_REG_IRQ_ENABLE, DHK_IRQ_DONE_MASK | DHK_IRQ_ERROR_MASK | DHK_IRQ_FATAL_MASK);
    return bench_.write_accept_cycle - issued;
  }

  void forget_counts() {
    tail = 0;
    comp_head = 0;
  }

  // RING ACCESS
  uint32_t desc_entry(uint16_t number) const {
    return desc_base + DHK_DESC_BYTES * (number & ((1u << desc_log2) - 1));
  }
  uint32_t comp_entry(uint16_t number) const {
    return comp_base + DHK_COMP_BYTES * (number & ((1u << comp_log2) - 1));
  }

  uint16_t post(const Descriptor& desc) {
    bench_.mem->write_bytes(desc_entry(tail), desc.bytes());
    return tail++;
  }

  uint64_t doorbell() {
    bench_.write_ok(DHK_REG_DESC_TAIL, tail);
    return bench_.write_accept_cycle;
  }

  bool wait_irq(uint64_t limit, const char* what) {
    return bench_.wait_for([&] { return bench_.top->o_irq != 0; }, limit, what);
  }

  uint16_t comp_count() { return uint16_t(bench_.read(DHK_REG_COMP_COUNT)); }

  // A stale entry must never read as a fresh OK record.
  void poison_record(uint16_t number) { bench_.mem->write_bytes(comp_entry(number), Bytes(DHK_COMP_BYTES, 0xEE)); }

  Record record_at(uint16_t number) {
    return Record::parse(bench_.mem->read_bytes(comp_entry(number), DHK_COMP_BYTES));
  }

  std::vector<Record> collect() {
    std::vector<Record> records;
    uint16_t count = comp_count();
    while (comp_head != count) {
      records.push_back(record_at(comp_head));
      poison_record(comp_head);
      ++comp_head;
    }
    bench_.write_ok(DHK_REG_COMP_HEAD, comp_head);
    return records;
  }

  void clear_irq() { bench_.write_ok(DHK_REG_IRQ_STATUS, DHK_IRQ_DONE_MASK | DHK_IRQ_ERROR_MASK | DHK_IRQ_FATAL_MASK); }

  // ONE JOB FROM IDLE
  JobResult run(const Descriptor& desc, uint64_t limit = 200000) {
    long &tb_checks = bench_.tb_checks;
    JobResult result;
    long words_before = long(bench_.entropy->taken().size());
    uint16_t number = post(desc);
    result.doorbell_cycle = doorbell();
    if (!wait_irq(limit, "interrupt after a job")) return result;
    result.irq_cycle = bench_.cycle;
    result.cycles = result.irq_cycle - result.doorbell_cycle;
    std::vector<Record> records = collect();
    clear_irq();
    TB_CHECK(records.size() == 1, "job tag %u: %zu records, expected one", desc.tag, records.size());
    if (records.empty()) return result;
    result.record = records.front();
    result.completed = true;
    result.entropy_words = long(bench_.entropy->taken().size()) - words_before;
    TB_CHECK(result.record.tag == desc.tag && result.record.seq == number && result.record.opcode == desc.opcode &&
                 result.record.slot == desc.slot && result.record.reserved_zero,
             "record of tag %u: tag %u seq %u (expected %u) opcode %u slot %u reserved zero %d", desc.tag,
             result.record.tag, result.record.seq, number, result.record.opcode, result.record.slot,
             result.record.reserved_zero);
    return result;
  }

  uint32_t status() { return bench_.read(DHK_REG_STATUS); }
  uint32_t slot_valid() { return DHK_FIELD(status(), STATUS_SLOT_VALID); }

  void wait_idle(uint64_t limit) {
    bench_.wait_for([&] { return (status() & DHK_STATUS_BUSY_MASK) == 0; }, limit, "engine idle");
  }

  uint64_t wait_sweep(uint64_t limit = 20000) {
    uint64_t start = bench_.cycle;
    bench_.wait_for([&] { return (bench_.read(DHK_REG_STATUS) & DHK_STATUS_SWEEP_MASK) == 0; }, limit,
                    "end of the sweep");
    return bench_.cycle - start;
  }

  // POWER-UP
  // Returns the cycles from the end of reset to the end of the sweep. after_reset runs in between.
  uint64_t power_up(const std::function<void()>& after_reset = nullptr) {
    bench_.ticks(3);
    bench_.reset(16);
    if (after_reset) after_reset();
    return wait_sweep();
  }

  void power_up_and_configure(const std::function<void()>& after_reset = nullptr) {
    power_up(after_reset);
    configure();
  }

 private:
  Bench& bench_;
};

inline const char* status_name(uint32_t status) {
  static const char* names[] = {"OK",         "ABORTED",   "BAD_DESCRIPTOR", "SLOT_EMPTY",
                                "DMA_READ",   "DMA_WRITE", "EK_MODULUS",     "HASH_MISMATCH",
                                "KEYBUS_TIMEOUT", "ES_FAILURE", "RNG_UNDERFLOW", "XOF_LIMIT"};
  return status < 12 ? names[status] : "unknown";
}

}  // namespace top
