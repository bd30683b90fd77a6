#include <cstdint>
#include <cstdio>
#include <set>
#include <string>
#include <vector>

#include "../top_bench.h"
#include "../top_jobs.h"
#include "../top_keys.h"
#include "../top_probe.h"
#include "../top_software.h"

namespace {

using namespace top;

constexpr uint64_t WATCHDOG = 2500000;

// A refused or failed job writes nothing but its record.
bool only_record_written(Bench& bench, const Software& sw, size_t writes_before) {
  const auto& log = bench.mem->write_log();
  for (size_t i = writes_before; i < log.size(); ++i) {
    if (log[i].addr < sw.comp_base || log[i].addr >= sw.comp_base + (16u << sw.comp_log2)) return false;
  }
  return true;
}

bool signal_zero(const SignalRef& ref) {
  for (size_t bit = 0; bit < ref.bits; bit += 64) {
    if (field(ref, bit, 64) != 0) return false;
  }
  return true;
}

}  // namespace

TOP_TEST(top_import_errors) {
  Bench bench("top_import_errors", argc, argv, WATCHDOG);
  long& tb_checks = bench.tb_checks;
  Software sw(bench);
  Jobs jobs(bench, sw);

  std::vector<std::string> planned = {"sweep", "draws_closed_512", "draws_closed_768", "draws_closed_1024",
                                      "hash_mismatch", "ek_modulus_3329", "ek_modulus_4095", "encaps_ek_modulus"};
  for (const char* set : {"512", "768", "1024"}) {
    for (const char* key : {"key0", "key1"}) planned.push_back(std::string("unreduced_s_") + set + "_" + key);
  }
  for (const char* name : {"dma_read_first", "dma_read_middle", "dma_read_last", "ek_modulus_then_dma_read", "es_failure", "refusal_setup",
                           "refuse_opcode_0", "refuse_opcode_6", "refuse_opcode_15", "refuse_import_pset_3",
                           "refuse_reserved_word5", "refuse_reserved_word7", "refuse_word0_bit6",
                           "refuse_word0_bit7", "refuse_word0_bit10", "refuse_word0_bit11", "refuse_word0_bit13",
                           "refuse_word0_bit14", "refuse_word0_bit15", "refuse_import_in_addr_8",
                           "refuse_decaps_key_addr_16", "refuse_decaps_pset_3", "refuse_decaps_wrong_pset",
                           "refuse_decaps_c_past_end", "slot0_after_refusals"}) {
    planned.push_back(name);
  }
  bench.plan(planned);

  bench.begin_case("sweep");
  bench.mem->config().ready_percent = 70;
  bench.mem->config().valid_percent = 70;
  bench.entropy->valid_percent = 80;

  sw.power_up_and_configure();

  ModelKey key_a = model_key(1, 0xA11CE);
  ModelKey key_b = model_key(1, 0xB0B);

  // DRAWS AFTER THE CLOSING CLEAR
  // The RNG_CLEAR at the end of an IMPORT zeroes the keyslot and residue registers of dhk_rng,
  // and no draw may refill them before the next job.
  {
    Signals signals(bench.context());
    std::string rng = signals.outermost_scope({"i_alloc", "o_rand_keyslot", "o_res", "o_res_valid"});
    SignalRef rand_keyslot = signals.find(rng, "o_rand_keyslot");
    SignalRef res = signals.find(rng, "o_res");
    SignalRef res_valid = signals.find(rng, "o_res_valid");
    const char* set_names[3] = {"512", "768", "1024"};
    for (int pset = 0; pset < 3; ++pset) {
      bench.begin_case(std::string("draws_closed_") + set_names[pset]);
      TB_CHECK(rand_keyslot.found() && res.found() && res_valid.found(),
               "o_rand_keyslot, o_res and o_res_valid of dhk_rng not found");
      if (!rand_keyslot.found() || !res.found() || !res_valid.found()) continue;
      ModelKey key = model_key(pset, 0xC105Eu + uint64_t(pset));
      jobs.import_ok(pset, 2, key.pair.dk);
      TB_CHECK(signal_zero(rand_keyslot), "set %s: o_rand_keyslot holds %016llx after IMPORT", set_names[pset],
               static_cast<unsigned long long>(rand_keyslot.value()));
      TB_CHECK(signal_zero(res) && signal_zero(res_valid), "set %s: residues %09llx, valid %llx after IMPORT",
               set_names[pset], static_cast<unsigned long long>(res.value()),
               static_cast<unsigned long long>(res_valid.value()));
    }
  }

  // HASH MISMATCH OVER A VALID SLOT
  bench.begin_case("hash_mismatch");
  jobs.import_ok(1, 0, key_a.pair.dk);
  jobs.decaps_fresh(1, 0, key_a, "slot 0 after IMPORT");
  {
    Bytes bad = key_b.pair.dk;
    bad[dk_hash_offset(1) + 5] ^= 0x10;
    TB_CHECK(!dhk::dk_hash_ok(1, bad), "model accepts the altered H(ek)");
    size_t writes_before = bench.mem->write_log().size();
    JobResult result = jobs.import(1, 0, bad);
    TB_CHECK(result.record.status == DHK_ST_HASH_MISMATCH, "wrong H(ek): status %s",
             status_name(result.record.status));
    TB_CHECK(only_record_written(bench, sw, writes_before), "HASH_MISMATCH job wrote more than its record");
    TB_CHECK((sw.slot_valid() & 1u) == 0, "slot 0 still valid after HASH_MISMATCH");
    jobs.decaps(1, 0, Bytes(dhk::params(1).ct_bytes, 0x33), {}, DHK_ST_SLOT_EMPTY, "slot 0 after HASH_MISMATCH");
  }

  // EK COEFFICIENT AT OR ABOVE Q
  // H(ek) is recomputed over the altered ek, so that the modulus check alone refuses it.
  for (uint16_t value : {uint16_t(3329), uint16_t(4095)}) {
    bench.begin_case("ek_modulus_" + std::to_string(value));
    jobs.import_ok(1, 1, key_a.pair.dk);
    Bytes bad = key_b.pair.dk;
    size_t index = jobs.rng()() % (256 * dhk::params(1).k);
    put12(bad, dk_ek_offset(1), index, value);
    Bytes ek(bad.begin() + long(dk_ek_offset(1)), bad.begin() + long(dk_hash_offset(1)));
    Bytes hash = dhk::sha3_256(ek);
    std::copy(hash.begin(), hash.end(), bad.begin() + long(dk_hash_offset(1)));
    TB_CHECK(!dhk::ek_modulus_ok(1, ek) && dhk::dk_hash_ok(1, bad), "model view of the altered ek");
    size_t writes_before = bench.mem->write_log().size();
    JobResult result = jobs.import(1, 1, bad);
    TB_CHECK(result.record.status == DHK_ST_EK_MODULUS, "ek value %u at %zu: status %s", value, index,
             status_name(result.record.status));
    TB_CHECK(only_record_written(bench, sw, writes_before), "EK_MODULUS job wrote more than its record");
    TB_CHECK((sw.slot_valid() & 2u) == 0, "slot 1 still valid after EK_MODULUS");
    jobs.decaps(1, 1, Bytes(dhk::params(1).ct_bytes, 0x44), {}, DHK_ST_SLOT_EMPTY, "slot 1 after EK_MODULUS");
  }

  // ENCAPS OF AN EK WITH A VALUE OF Q
  bench.begin_case("encaps_ek_modulus");
  {
    Bytes bad = key_b.pair.ek;
    size_t index = jobs.rng()() % (256 * dhk::params(1).k);
    put12(bad, 0, index, 3329);
    TB_CHECK(!dhk::ek_modulus_ok(1, bad), "model accepts the altered ek");
    Descriptor desc;
    desc.opcode = DHK_OP_ENCAPS;
    desc.pset = 1;
    desc.tag = jobs.next_tag();
    desc.in_addr = DK_AREA + 0x1000u * 61;
    desc.out_addr = OUT_AREA;
    desc.key_addr = K_AREA + 0x9000;
    bench.mem->write_bytes(desc.in_addr, bad);
    bench.mem->clear_written();
    size_t writes_before = bench.mem->write_log().size();
    JobResult result = sw.run(desc);
    TB_CHECK(result.record.status == DHK_ST_EK_MODULUS, "ENCAPS of an ek with q at %zu: status %s", index,
             status_name(result.record.status));
    TB_CHECK(only_record_written(bench, sw, writes_before), "ENCAPS with EK_MODULUS wrote more than its record");
  }

  // S VALUES FROM 3329 TO 4095
  // Each s-hat value below 767 is written as itself plus q. The model reduces it in ByteDecode_12.
  std::set<uint16_t> covered;
  for (int pset = 0; pset < 3; ++pset) {
    for (int key_number = 0; key_number < 2; ++key_number) {
      const char* set_names[3] = {"512", "768", "1024"};
      bench.begin_case(std::string("unreduced_s_") + set_names[pset] + "_key" + std::to_string(key_number));
      ModelKey key = model_key(pset, 0x5000u + uint64_t(pset) * 8 + key_number);
      Bytes dk = key.pair.dk;
      size_t count = size_t(256) * dhk::params(pset).k;
      for (size_t i = 0; i < count; ++i) {
        uint16_t value = get12(dk, 0, i);
        if (value + 3329 <= 4095) {
          put12(dk, 0, i, uint16_t(value + 3329));
          covered.insert(uint16_t(value + 3329));
        }
      }
      jobs.import_ok(pset, 2, dk);

      Bytes m = random_bytes(jobs.rng(), 32);
      dhk::EncapsResult encapsulated = dhk::mlkem_encaps(pset, key.pair.ek, m.data());
      Bytes model_k = dhk::mlkem_decaps(pset, dk, encapsulated.c);
      TB_CHECK(model_k == encapsulated.K, "model decapsulation with unreduced s, set %d", pset);
      jobs.decaps(pset, 2, encapsulated.c, model_k, DHK_ST_OK, "unreduced s, valid c");

      Bytes altered = flip_bit(pset, encapsulated.c, false, jobs.rng());
      jobs.decaps(pset, 2, altered, dhk::mlkem_decaps(pset, dk, altered), DHK_ST_OK, "unreduced s, altered c");
    }
  }
  std::printf("s values from 3329 to 4095 imported: %zu of 767 distinct\n", covered.size());

  // DMA READ ERROR DURING IMPORT
  // The error hits the burst that holds the first, a middle or the last byte of the dk.
  {
    const size_t dk_bytes = key_b.pair.dk.size();
    for (size_t target : {size_t(0), dk_bytes / 2, dk_bytes - 1}) {
      bench.begin_case(target == 0 ? "dma_read_first" : target == dk_bytes - 1 ? "dma_read_last" : "dma_read_middle");
      jobs.import_ok(1, 3, key_a.pair.dk);
      TB_CHECK((sw.slot_valid() & 8u) != 0, "slot 3 not valid after IMPORT");
      uint32_t dk_addr = DK_AREA + 0x1000u * 63;
      bench.mem->write_bytes(dk_addr, key_b.pair.dk);
      bench.mem->read_error_rule = [&](const tb::AxiTxn& txn) -> uint8_t {
        uint32_t byte = dk_addr + uint32_t(target);
        return (byte >= txn.addr && byte < txn.addr + 16u * uint32_t(txn.len + 1)) ? AXI_SLVERR : 0;
      };
      Descriptor desc;
      desc.opcode = DHK_OP_IMPORT;
      desc.pset = 1;
      desc.slot = 3;
      desc.tag = jobs.next_tag();
      desc.in_addr = dk_addr;
      size_t writes_before = bench.mem->write_log().size();
      JobResult result = sw.run(desc);
      bench.mem->read_error_rule = nullptr;
      TB_CHECK(result.record.status == DHK_ST_DMA_READ, "read error at dk byte %zu: status %s", target,
               status_name(result.record.status));
      TB_CHECK(only_record_written(bench, sw, writes_before), "DMA_READ job wrote more than its record");
      TB_CHECK((sw.slot_valid() & 8u) == 0, "slot 3 still valid after DMA_READ at dk byte %zu", target);
      jobs.decaps(1, 3, Bytes(dhk::params(1).ct_bytes, 0x55), {}, DHK_ST_SLOT_EMPTY, "slot 3 after DMA_READ");
    }
  }

  // EK_MODULUS AND A READ ERROR IN ONE IMPORT
  // The ek holds a value of q in its first coefficient, and the burst that holds the last dk
  // byte fails. EK_MODULUS is reported only when the whole input was read without error, so
  // the job must still read the H(ek) and z part and report DMA_READ.
  bench.begin_case("ek_modulus_then_dma_read");
  {
    jobs.import_ok(1, 3, key_a.pair.dk);
    Bytes bad = key_b.pair.dk;
    put12(bad, dk_ek_offset(1), 0, 3329);
    Bytes ek(bad.begin() + long(dk_ek_offset(1)), bad.begin() + long(dk_hash_offset(1)));
    Bytes hash = dhk::sha3_256(ek);
    std::copy(hash.begin(), hash.end(), bad.begin() + long(dk_hash_offset(1)));
    TB_CHECK(!dhk::ek_modulus_ok(1, ek) && dhk::dk_hash_ok(1, bad), "model view of the altered ek");
    uint32_t dk_addr = DK_AREA + 0x1000u * 61;
    uint32_t last_byte = dk_addr + uint32_t(bad.size() - 1);
    uint32_t hash_byte = dk_addr + uint32_t(dk_hash_offset(1));
    bench.mem->write_bytes(dk_addr, bad);
    auto covers = [](const tb::AxiTxn& txn, uint32_t byte) {
      return byte >= txn.addr && byte < txn.addr + 16u * uint32_t(txn.len + 1);
    };
    bench.mem->read_error_rule = [&](const tb::AxiTxn& txn) -> uint8_t {
      return covers(txn, last_byte) ? AXI_SLVERR : 0;
    };
    Descriptor desc;
    desc.opcode = DHK_OP_IMPORT;
    desc.pset = 1;
    desc.slot = 3;
    desc.tag = jobs.next_tag();
    desc.in_addr = dk_addr;
    size_t reads_before = bench.mem->read_log().size();
    JobResult result = sw.run(desc);
    bench.mem->read_error_rule = nullptr;
    bool hash_read = false;
    for (size_t i = reads_before; i < bench.mem->read_log().size(); ++i) {
      hash_read = hash_read || covers(bench.mem->read_log()[i], hash_byte);
    }
    TB_CHECK(hash_read, "the H(ek) and z part of the dk was never read after the bad ek coefficient");
    TB_CHECK(result.record.status == DHK_ST_DMA_READ, "bad ek coefficient and a read error on the last dk byte: "
             "status %s, expected DMA_READ", status_name(result.record.status));
    TB_CHECK((sw.slot_valid() & 8u) == 0, "slot 3 still valid after the failed IMPORT");
  }

  // ENTROPY FAILURE DURING IMPORT
  bench.begin_case("es_failure");
  {
    jobs.import_ok(1, 3, key_a.pair.dk);
    bench.entropy->fail_after(4);
    JobResult result = jobs.import(1, 3, key_b.pair.dk);
    bench.entropy->clear_failure();
    TB_CHECK(result.record.status == DHK_ST_ES_FAILURE, "i_es_error in IMPORT: status %s",
             status_name(result.record.status));
    TB_CHECK(bench.entropy->error_cycles() > 0, "i_es_error never sampled with o_es_ready high");
    TB_CHECK((sw.slot_valid() & 8u) == 0, "slot 3 still valid after ES_FAILURE");

    // The next job must run clean, since i_es_error is low again
    long errors_before = bench.entropy->error_cycles();
    jobs.import_ok(1, 3, key_a.pair.dk);
    TB_CHECK(bench.entropy->error_cycles() == errors_before, "i_es_error sampled after it was cleared");
  }

  // DESCRIPTOR CHECKS
  // Each refused IMPORT names slot 0, which holds key A. The slot must come through unchanged.
  bench.begin_case("refusal_setup");
  jobs.import_ok(1, 0, key_a.pair.dk);
  uint32_t dk_addr = DK_AREA + 0x1000u * 62;
  bench.mem->write_bytes(dk_addr, key_b.pair.dk);
  struct Refusal {
    std::string name;
    const char* what;
    Descriptor desc;
  };
  std::vector<Refusal> refusals;
  {
    Descriptor base;
    base.opcode = DHK_OP_IMPORT;
    base.pset = 1;
    base.slot = 0;
    base.in_addr = dk_addr;

    Descriptor d = base;
    d.opcode = 0;
    refusals.push_back({"refuse_opcode_0", "opcode 0", d});
    d = base;
    d.opcode = 6;
    refusals.push_back({"refuse_opcode_6", "opcode 6", d});
    d = base;
    d.opcode = 15;
    refusals.push_back({"refuse_opcode_15", "opcode 15", d});
    d = base;
    d.pset = 3;
    refusals.push_back({"refuse_import_pset_3", "IMPORT with parameter set 3", d});
    d = base;
    d.reserved[1] = 1;
    refusals.push_back({"refuse_reserved_word5", "reserved word 5 non-zero", d});
    d = base;
    d.reserved[3] = 0x80000000u;
    refusals.push_back({"refuse_reserved_word7", "reserved word 7 non-zero", d});
    for (uint32_t bit : {6u, 7u, 10u, 11u, 13u, 14u, 15u}) {
      d = base;
      d.word0_extra = 1u << bit;
      refusals.push_back({"refuse_word0_bit" + std::to_string(bit), "reserved bit of word 0", d});
    }
    d = base;
    d.in_addr = dk_addr + 8;
    refusals.push_back({"refuse_import_in_addr_8", "IMPORT in_addr 8 mod 16", d});

    Descriptor decaps = base;
    decaps.opcode = DHK_OP_DECAPS;
    decaps.in_addr = CT_AREA + 0x3F000;
    decaps.key_addr = K_AREA + 0x8000 + 16;
    refusals.push_back({"refuse_decaps_key_addr_16", "DECAPS key_addr 16 mod 32", decaps});
    d = decaps;
    d.key_addr = K_AREA + 0x8000;
    d.pset = 3;
    refusals.push_back({"refuse_decaps_pset_3", "DECAPS with parameter set 3", d});
    d.pset = 0;
    refusals.push_back({"refuse_decaps_wrong_pset", "DECAPS with the wrong parameter set", d});
    d.pset = 1;
    d.in_addr = 0xFFFFFC00u;
    refusals.push_back({"refuse_decaps_c_past_end", "DECAPS c running past 0xFFFFFFFF", d});
  }
  for (Refusal& refusal : refusals) {
    bench.begin_case(refusal.name);
    refusal.desc.tag = jobs.next_tag();
    bench.mem->write_bytes(K_AREA + 0x8000, Bytes(32, 0x66));
    bench.mem->clear_written();
    size_t writes_before = bench.mem->write_log().size();
    size_t reads_before = bench.mem->read_log().size();
    JobResult result = sw.run(refusal.desc);
    TB_CHECK(result.completed && result.record.status == DHK_ST_BAD_DESCRIPTOR, "%s: status %s", refusal.what,
             status_name(result.record.status));
    TB_CHECK(result.entropy_words == 0, "%s: took %ld entropy words", refusal.what, result.entropy_words);
    TB_CHECK(only_record_written(bench, sw, writes_before), "%s: wrote more than its record", refusal.what);
    // Only the descriptor fetch may be read
    TB_CHECK(bench.mem->read_log().size() == reads_before + 1, "%s: %zu reads, expected the descriptor alone",
             refusal.what, bench.mem->read_log().size() - reads_before);
    TB_CHECK((sw.slot_valid() & 1u) == 1u, "%s: slot 0 lost its key", refusal.what);
  }
  bench.begin_case("slot0_after_refusals");
  jobs.decaps_fresh(1, 0, key_a, "slot 0 after the refused descriptors");

  return bench.finish();
}
