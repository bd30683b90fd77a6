#pragma once

#include <cstdint>
#include <random>
#include <string>

#include "top_bench.h"
#include "top_keys.h"
#include "top_software.h"

namespace top {

// Buffers in memory, apart from the rings
constexpr uint32_t DK_AREA = 0x00100000;
constexpr uint32_t CT_AREA = 0x00200000;
constexpr uint32_t K_AREA = 0x00300000;
constexpr uint32_t OUT_AREA = 0x00400000;

class Jobs {
 public:
  Jobs(Bench& bench, Software& sw) : bench_(bench), sw_(sw), rng_(bench.seed() * 11 + 7) {}

  std::mt19937_64& rng() { return rng_; }

  uint16_t next_tag() { return tag_++; }

  // DECAPS of the c at in_addr, with K to key_addr under the memory policy
  Descriptor decaps_descriptor(int pset, int slot, uint32_t in_addr, uint32_t key_addr) {
    Descriptor desc;
    desc.opcode = DHK_OP_DECAPS;
    desc.pset = uint32_t(pset);
    desc.slot = uint32_t(slot);
    desc.tag = next_tag();
    desc.in_addr = in_addr;
    desc.key_addr = key_addr;
    return desc;
  }

  Descriptor zeroize_descriptor(uint32_t slot) {
    Descriptor desc;
    desc.opcode = DHK_OP_ZEROIZE;
    desc.slot = slot;
    desc.tag = next_tag();
    return desc;
  }

  // Opcode 0, refused with BAD_DESCRIPTOR
  Descriptor refused_descriptor() {
    Descriptor desc;
    desc.opcode = 0;
    desc.tag = next_tag();
    return desc;
  }

  JobResult import(int pset, int slot, const Bytes& dk, uint32_t policy = DHK_POLICY_MEMORY) {
    uint32_t addr = DK_AREA + 0x1000u * (dk_index_++ % 64);
    bench_.mem->write_bytes(addr, dk);
    Descriptor desc;
    desc.opcode = DHK_OP_IMPORT;
    desc.pset = uint32_t(pset);
    desc.slot = uint32_t(slot);
    desc.policy = policy;
    desc.tag = next_tag();
    desc.in_addr = addr;
    last_ = desc;
    return sw_.run(desc);
  }

  void import_ok(int pset, int slot, const Bytes& dk, uint32_t policy = DHK_POLICY_MEMORY) {
    long& tb_checks = bench_.tb_checks;
    JobResult result = import(pset, slot, dk, policy);
    TB_CHECK(result.completed && result.record.status == DHK_ST_OK, "IMPORT set %d slot %d: status %s", pset, slot,
             status_name(result.record.status));
  }

  // DECAPS of c under the memory policy. The expected K is checked when the status is OK, and
  // under any other status nothing may be written at the key address.
  JobResult decaps(int pset, int slot, const Bytes& c, const Bytes& expected_k, uint32_t expected_status,
                   const char* what) {
    long& tb_checks = bench_.tb_checks;
    uint32_t c_addr = CT_AREA + 0x1000u * (c_index_++ % 64);
    uint32_t key_addr = K_AREA + 32u * (k_index_++ % 1024);
    bench_.mem->write_bytes(c_addr, c);
    bench_.mem->write_bytes(key_addr, Bytes(32, 0x5A));
    bench_.mem->clear_written();
    Descriptor desc = decaps_descriptor(pset, slot, c_addr, key_addr);
    last_ = desc;
    JobResult result = sw_.run(desc);
    TB_CHECK(result.completed && result.record.status == expected_status, "%s: DECAPS status %s, expected %s", what,
             status_name(result.record.status), status_name(expected_status));
    if (expected_status == DHK_ST_OK) {
      TB_CHECK(bench_.mem->read_bytes(key_addr, 32) == expected_k, "%s: K differs from the model", what);
    } else {
      TB_CHECK(bench_.mem->written_in(key_addr, 32) == 0, "%s: K written under status %s", what,
               status_name(result.record.status));
    }
    return result;
  }

  // A model encapsulation to the key, with m from the generator of the jobs
  dhk::EncapsResult encaps_fresh(int pset, const ModelKey& key) {
    Bytes m = random_bytes(rng_, 32);
    return dhk::mlkem_encaps(pset, key.pair.ek, m.data());
  }

  JobResult decaps_fresh(int pset, int slot, const ModelKey& key, const char* what) {
    dhk::EncapsResult encapsulated = encaps_fresh(pset, key);
    return decaps(pset, slot, encapsulated.c, encapsulated.K, DHK_ST_OK, what);
  }

  const Descriptor& last() const { return last_; }

 private:
  Bench& bench_;
  Software& sw_;
  std::mt19937_64 rng_;
  Descriptor last_;
  uint16_t tag_ = 1;
  uint32_t dk_index_ = 0;
  uint32_t c_index_ = 0;
  uint32_t k_index_ = 0;
};

}  // namespace top
