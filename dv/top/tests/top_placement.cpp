#include <algorithm>
#include <cstdint>
#include <cstdio>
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

constexpr uint64_t WATCHDOG = 8000000;
constexpr uint64_t JOB_LIMIT = 60000;
constexpr int SET = DHK_PSET_512;
constexpr uint8_t POISON = 0xC3;
constexpr uint64_t SPACE = 0x100000000ull;
constexpr uint32_t SLOT_FIELDS = DHK_STATUS_SLOT_VALID_MASK | DHK_STATUS_SLOT_POLICY_MASK;
constexpr uint32_t HOME_DESC_RING = 0x00010000;
constexpr uint32_t HOME_COMP_RING = 0x00020000;

// Buffers of the ring cases, one c and one K a DECAPS
constexpr uint32_t RING_C = 0x00A00000;
constexpr uint32_t RING_K = 0x00B00000;

// Buffers of the overlap cases
constexpr uint32_t AREA = 0x00C00000;
constexpr uint32_t AREA_BYTES = 0x4000;
constexpr uint32_t SPARE_K = 0x00D00000;
constexpr uint32_t SPARE_C = 0x00D10000;
constexpr uint32_t SPARE_EK = 0x00D20000;

// A job of a ring case with its expected record
struct RingJob {
  Descriptor desc;
  uint16_t number = 0;
  uint32_t status = DHK_ST_OK;
  Bytes k;  // DECAPS only
};

class PlacementTest {
 public:
  PlacementTest(int argc, char** argv)
      : bench("top_placement", argc, argv, WATCHDOG), tb_checks(bench.tb_checks), sw(bench), jobs(bench, sw),
        ports(bench) {
    key_home = model_key(SET, 0x71AC0);
    key_spare = model_key(SET, 0x71AC3);
    key_768 = model_key(DHK_PSET_768, 0x71AC7);
  }

  Bench bench;
  long& tb_checks;
  Software sw;
  Jobs jobs;
  PortLog ports;
  ModelKey key_home;   // slot 0, memory policy
  ModelKey key_spare;  // slot 3, memory policy, and the peer ek of ENCAPS
  ModelKey key_768;    // slot 2 in the top-of-memory case

  // HELPERS
  uint32_t status() { return sw.status(); }

  void restore_slots() {
    uint32_t valid = sw.slot_valid();
    if (!(valid & 1u)) jobs.import_ok(SET, 0, key_home.pair.dk, DHK_POLICY_MEMORY);
    if (!(valid & 8u)) jobs.import_ok(SET, 3, key_spare.pair.dk, DHK_POLICY_MEMORY);
  }

  void set_rings(uint32_t desc_base, uint32_t desc_log2, uint32_t comp_base, uint32_t comp_log2, const char* what) {
    sw.wait_idle(JOB_LIMIT);
    sw.desc_base = desc_base;
    sw.desc_log2 = desc_log2;
    sw.comp_base = comp_base;
    sw.comp_log2 = comp_log2;
    sw.configure();
    TB_CHECK(bench.read(DHK_REG_DESC_BASE) == desc_base && bench.read(DHK_REG_DESC_SIZE) == desc_log2 &&
                 bench.read(DHK_REG_COMP_BASE) == comp_base && bench.read(DHK_REG_COMP_SIZE) == comp_log2,
             "%s: ring geometry not taken", what);
  }

  // Writes of the job since a point in the log that fall outside the completion ring and
  // outside every allowed range.
  std::vector<tb::AxiTxn> stray_writes(size_t log_before, const std::vector<std::pair<uint32_t, size_t>>& allowed) {
    std::vector<tb::AxiTxn> stray;
    const auto& log = bench.mem->write_log();
    uint64_t ring_end = uint64_t(sw.comp_base) + (uint64_t(DHK_COMP_BYTES) << sw.comp_log2);
    for (size_t i = log_before; i < log.size(); ++i) {
      uint64_t low = log[i].addr;
      uint64_t high = low + 16u * uint64_t(log[i].len + 1);
      bool inside = low >= sw.comp_base && high <= ring_end;
      for (const auto& range : allowed) {
        inside = inside || (low >= range.first && high <= uint64_t(range.first) + range.second);
      }
      if (!inside) stray.push_back(log[i]);
    }
    return stray;
  }

  // A descriptor refused by its checks: the record, and no input read, no entropy, no output
  // and the slots as they were.
  void expect_refused(const Descriptor& desc, const char* what) {
    uint32_t slots_before = status() & SLOT_FIELDS;
    size_t writes_before = bench.mem->write_log().size();
    size_t reads_before = bench.mem->read_log().size();
    size_t words_before = bench.entropy->taken().size();
    JobResult result = sw.run(desc, JOB_LIMIT);
    TB_CHECK(result.completed && result.record.status == DHK_ST_BAD_DESCRIPTOR, "%s: status %s, expected BAD_DESCRIPTOR",
             what, status_name(result.record.status));
    TB_CHECK(stray_writes(writes_before, {}).empty(), "%s: write bursts outside the completion ring", what);
    size_t input_reads = job_reads(bench, sw, reads_before);
    TB_CHECK(input_reads == 0, "%s: %zu input reads", what, input_reads);
    TB_CHECK(bench.entropy->taken().size() == words_before, "%s: %zu entropy words taken", what,
             bench.entropy->taken().size() - words_before);
    uint32_t slots_after = status() & SLOT_FIELDS;
    TB_CHECK(slots_after == slots_before, "%s: slot fields of STATUS went from 0x%04x to 0x%04x", what, slots_before,
             slots_after);
  }

  // SET-UP
  void start() {
    sw.power_up_and_configure([this] { ports.reset(); });
    restore_slots();
    uint32_t st = status();
    TB_CHECK(DHK_FIELD(st, STATUS_SLOT_VALID) == 0x9 && DHK_FIELD(st, STATUS_SLOT_POLICY) == 0,
             "STATUS 0x%08x after importing slots 0 and 3", st);
  }

  // RINGS OF 32 TO 128 ENTRIES
  // Software posts groups of random size into whatever room the descriptor ring has, and
  // consumes records in random numbers. Now and then it leaves the completion ring full until
  // the engine stops taking descriptors. DECAPS jobs sit on both sides of the first wrap of
  // each ring and of the last wrap of the descriptor ring, the rest are refused descriptors and
  // ZEROIZE jobs of an empty slot.
  void ring_case(uint32_t desc_base, uint32_t desc_log2, uint32_t comp_base, uint32_t comp_log2, const char* what) {
    restore_slots();
    set_rings(desc_base, desc_log2, comp_base, comp_log2, what);
    const uint32_t desc_entries = 1u << desc_log2;
    const uint32_t comp_entries = 1u << comp_log2;
    const uint32_t larger = std::max(desc_entries, comp_entries);
    const size_t total = 3 * larger + 5;
    const uint16_t first = sw.tail;
    std::mt19937_64& rng = jobs.rng();

    // Indices next to a wrap of either ring
    auto wrap_at = [&](uint32_t entries, int which) -> size_t {
      int seen = 0;
      for (size_t i = 1; i < total; ++i) {
        if (uint16_t(first + i) % entries == 0 && ++seen == which) return i;
      }
      return 0;
    };
    std::vector<size_t> decaps_at;
    for (size_t at : {wrap_at(desc_entries, 1), wrap_at(comp_entries, 1), wrap_at(desc_entries, 3)}) {
      if (at == 0) continue;
      decaps_at.push_back(at - 1);
      decaps_at.push_back(at);
    }

    std::vector<RingJob> plan(total);
    size_t decaps_jobs = 0;
    for (size_t i = 0; i < total; ++i) {
      RingJob& job = plan[i];
      job.desc.tag = uint16_t(0x9000 + jobs.next_tag());
      if (std::find(decaps_at.begin(), decaps_at.end(), i) != decaps_at.end()) {
        dhk::EncapsResult encapsulated = jobs.encaps_fresh(SET, key_home);
        uint32_t c_addr = RING_C + 0x400u * uint32_t(decaps_jobs);
        uint32_t k_addr = RING_K + 0x20u * uint32_t(decaps_jobs);
        ++decaps_jobs;
        bench.mem->write_bytes(c_addr, encapsulated.c);
        bench.mem->write_bytes(k_addr, Bytes(DHK_K_BYTES, POISON));
        job.desc.opcode = DHK_OP_DECAPS;
        job.desc.pset = SET;
        job.desc.slot = 0;
        job.desc.in_addr = c_addr;
        job.desc.key_addr = k_addr;
        job.k = encapsulated.K;
      } else if (rng() % 3 == 0) {
        job.desc.opcode = DHK_OP_ZEROIZE;
        job.desc.slot = 2;
      } else {
        job.desc.opcode = 0;
        job.desc.slot = uint32_t(rng() % 4);
        job.status = DHK_ST_BAD_DESCRIPTOR;
      }
    }

    size_t reads_before = bench.mem->read_log().size();
    size_t writes_before = bench.mem->write_log().size();
    bench.mem->clear_written();
    size_t posted = 0;
    size_t consumed = 0;
    int holds = 0;
    bool holding = false;
    const size_t hold_points[] = {total / 4, 2 * total / 3};
    long bad_records = 0;
    long reservation_breaks = 0;
    uint32_t max_queued = 0;
    uint64_t end = bench.cycle + 40 * JOB_LIMIT;
    while (consumed < total && bench.cycle < end) {
      uint16_t head = uint16_t(bench.read(DHK_REG_DESC_HEAD));
      if (uint16_t(head - sw.comp_head) > comp_entries) ++reservation_breaks;
      max_queued = std::max(max_queued, DHK_FIELD(status(), STATUS_QUEUED));
      uint32_t room = desc_entries - uint16_t(sw.tail - head);
      size_t group = std::min<size_t>({size_t(room), total - posted, size_t(1 + rng() % desc_entries)});
      for (size_t k = 0; k < group; ++k, ++posted) plan[posted].number = sw.post(plan[posted].desc);
      if (group) sw.doorbell();

      // Twice a case, software stops consuming until the completion ring is full, and then
      // nothing more may be taken.
      if (!holding && holds < 2 && consumed >= hold_points[holds] && total - consumed >= comp_entries) holding = true;
      if (holding && uint16_t(sw.tail - sw.comp_head) < comp_entries) {
        bench.ticks(300);
        continue;
      }
      if (holding) {
        bench.wait_for([&] { return uint16_t(sw.comp_count() - sw.comp_head) == comp_entries; }, 20 * JOB_LIMIT,
                       "full completion ring");
        bench.ticks(1500);
        uint32_t st = status();
        uint16_t held_head = uint16_t(bench.read(DHK_REG_DESC_HEAD));
        TB_CHECK(uint16_t(sw.comp_count() - sw.comp_head) == comp_entries &&
                     uint16_t(held_head - sw.comp_head) == comp_entries && DHK_FIELD(st, STATUS_QUEUED) == 0 &&
                     (st & DHK_STATUS_BUSY_MASK) == 0,
                 "%s: with %u records unread, COMP_COUNT - COMP_HEAD %u, DESC_HEAD - COMP_HEAD %u, STATUS 0x%08x", what,
                 comp_entries, uint16_t(sw.comp_count() - sw.comp_head), uint16_t(held_head - sw.comp_head), st);
        holding = false;
        ++holds;
      } else {
        bench.wait_for([&] { return sw.comp_count() != sw.comp_head; }, 20 * JOB_LIMIT, "a record");
        bench.ticks(rng() % 1500);
      }

      uint16_t ready = uint16_t(sw.comp_count() - sw.comp_head);
      uint16_t take = ready == 0 ? 0 : uint16_t(1 + rng() % ready);
      for (uint16_t k = 0; k < take && consumed < total; ++k) {
        const RingJob& job = plan[consumed];
        Record r = sw.record_at(sw.comp_head);
        bool ok = r.seq == job.number && r.tag == job.desc.tag && r.opcode == job.desc.opcode &&
                  r.slot == job.desc.slot && r.status == job.status && r.reserved_zero;
        if (ok && job.desc.opcode == DHK_OP_DECAPS) {
          ok = bench.mem->written_in(job.desc.key_addr, DHK_K_BYTES) == DHK_K_BYTES &&
               bench.mem->read_bytes(job.desc.key_addr, DHK_K_BYTES) == job.k;
        }
        if (!ok && bad_records++ < 5) {
          TB_CHECK(false,
                   "%s: record %u at entry %u is seq %u tag 0x%04x opcode %u slot %u status %s, expected seq %u tag "
                   "0x%04x opcode %u slot %u status %s%s",
                   what, sw.comp_head, sw.comp_head % comp_entries, r.seq, r.tag, r.opcode, r.slot,
                   status_name(r.status), job.number, job.desc.tag, job.desc.opcode, job.desc.slot,
                   status_name(job.status), job.desc.opcode == DHK_OP_DECAPS ? " (or K differs from the model)" : "");
        }
        sw.poison_record(sw.comp_head);
        ++sw.comp_head;
        ++consumed;
      }
      if (take) bench.write_ok(DHK_REG_COMP_HEAD, sw.comp_head);
    }
    TB_CHECK(consumed == total, "%s: %zu of %zu records consumed", what, consumed, total);
    TB_CHECK(bad_records == 0, "%s: %ld records differ from the plan", what, bad_records);
    TB_CHECK(reservation_breaks == 0, "%s: DESC_HEAD ran more than %u ahead of COMP_HEAD %ld times", what,
             comp_entries, reservation_breaks);
    TB_CHECK(max_queued <= DHK_QUEUE_DEPTH, "%s: STATUS.QUEUED read %u", what, max_queued);
    TB_CHECK(holds == 2, "%s: the completion ring was left full %d times, expected twice", what, holds);
    sw.wait_idle(JOB_LIMIT);
    sw.clear_irq();
    TB_CHECK(uint16_t(bench.read(DHK_REG_DESC_HEAD)) == sw.tail && sw.comp_count() == sw.tail,
             "%s: DESC_HEAD 0x%04x and COMP_COUNT 0x%04x at the end, DESC_TAIL 0x%04x", what,
             uint16_t(bench.read(DHK_REG_DESC_HEAD)), sw.comp_count(), sw.tail);

    // Every fetch at its own entry, in ring order, and every record write likewise
    uint64_t desc_end = uint64_t(desc_base) + DHK_DESC_BYTES * desc_entries;
    uint64_t comp_end = uint64_t(comp_base) + DHK_COMP_BYTES * comp_entries;
    size_t fetches = 0;
    long misplaced = 0;
    const auto& reads = bench.mem->read_log();
    for (size_t i = reads_before; i < reads.size(); ++i) {
      if (reads[i].addr < desc_base || reads[i].addr >= desc_end) continue;
      uint32_t expected = sw.desc_entry(uint16_t(first + fetches));
      if ((reads[i].addr != expected || reads[i].len != 1) && misplaced++ < 5) {
        TB_CHECK(false, "%s: fetch %zu at 0x%08x of %d beats, expected 0x%08x of two", what, fetches, reads[i].addr,
                 reads[i].len + 1, expected);
      }
      ++fetches;
    }
    size_t records = 0;
    std::vector<std::pair<uint32_t, size_t>> keys;
    for (const RingJob& job : plan) {
      if (job.desc.opcode == DHK_OP_DECAPS) keys.push_back({job.desc.key_addr, DHK_K_BYTES});
    }
    const auto& writes = bench.mem->write_log();
    for (size_t i = writes_before; i < writes.size(); ++i) {
      if (writes[i].addr < comp_base || writes[i].addr >= comp_end) continue;
      uint32_t expected = sw.comp_entry(uint16_t(first + records));
      if ((writes[i].addr != expected || writes[i].len != 0) && misplaced++ < 5) {
        TB_CHECK(false, "%s: record write %zu at 0x%08x of %d beats, expected 0x%08x of one", what, records,
                 writes[i].addr, writes[i].len + 1, expected);
      }
      ++records;
    }
    TB_CHECK(fetches == total && records == total, "%s: %zu fetches and %zu record writes for %zu descriptors", what,
             fetches, records, total);
    TB_CHECK(misplaced == 0, "%s: %ld fetches or records away from their entries", what, misplaced);
    std::vector<tb::AxiTxn> stray = stray_writes(writes_before, keys);
    TB_CHECK(stray.empty(), "%s: %zu write bursts outside the completion ring and the K buffers, first at 0x%08x", what,
             stray.size(), stray.empty() ? 0u : stray[0].addr);
    std::printf("%s: %zu jobs, %zu DECAPS, %d holds of a full completion ring, QUEUED up to %u, counts 0x%04x to 0x%04x\n",
                what, total, decaps_jobs, holds, max_queued, first, sw.tail);

    set_rings(HOME_DESC_RING, 3, HOME_COMP_RING, 3, what);
  }

  // OVERLAPPING BUFFERS OF ONE JOB
  // The whole input is read before any output is written, and c before K, so the area must end
  // as its first image with c and then K written over it.
  void encaps_overlap(uint32_t policy, uint32_t in_off, uint32_t out_off, uint32_t key_off, const char* what) {
    const dhk::Params p = dhk::params(SET);
    const Bytes& ek = key_spare.pair.ek;
    Bytes image(AREA_BYTES, POISON);
    std::copy(ek.begin(), ek.end(), image.begin() + in_off);
    bench.mem->write_bytes(AREA, image);

    Descriptor desc;
    desc.opcode = DHK_OP_ENCAPS;
    desc.pset = SET;
    desc.policy = policy;
    desc.tag = jobs.next_tag();
    desc.in_addr = AREA + in_off;
    desc.out_addr = AREA + out_off;
    desc.key_addr = AREA + key_off;
    size_t words = bench.entropy->taken().size();
    size_t writes_before = bench.mem->write_log().size();
    size_t offers_before = bench.keybus->offers().size();
    JobResult result = sw.run(desc, JOB_LIMIT);
    TB_CHECK(result.completed && result.record.status == DHK_ST_OK, "%s: status %s", what,
             status_name(result.record.status));
    SeedDraw draw = draw_seeds(bench.entropy->taken(), words, 1);
    TB_CHECK(draw.complete, "%s: entropy words missing", what);
    dhk::EncapsResult expected = dhk::mlkem_encaps(SET, ek, draw.seeds[0].data());

    std::copy(expected.c.begin(), expected.c.end(), image.begin() + out_off);
    std::vector<std::pair<uint32_t, size_t>> allowed = {{desc.out_addr, p.ct_bytes}};
    if (policy == DHK_POLICY_MEMORY) {
      std::copy(expected.K.begin(), expected.K.end(), image.begin() + key_off);
      allowed.push_back({desc.key_addr, DHK_K_BYTES});
    }
    Bytes got = bench.mem->read_bytes(AREA, AREA_BYTES);
    size_t differ = 0;
    size_t first_differ = 0;
    for (size_t i = 0; i < got.size(); ++i) {
      if (got[i] != image[i] && differ++ == 0) first_differ = i;
    }
    TB_CHECK(differ == 0, "%s: %zu bytes of the area differ from ek, then c, then K written over it, first at +0x%zx",
             what, differ, first_differ);
    std::vector<tb::AxiTxn> stray = stray_writes(writes_before, allowed);
    TB_CHECK(stray.empty(), "%s: %zu write bursts outside c and K", what, stray.size());
    const auto& offers = bench.keybus->offers();
    if (policy == DHK_POLICY_KEYBUS) {
      TB_CHECK(offers.size() == offers_before + 1 && offers.back().taken && offers.back().key == expected.K &&
                   offers.back().tag == desc.tag,
               "%s: K not offered once with the model's value", what);
    } else {
      TB_CHECK(offers.size() == offers_before, "%s: a key-bus offer under the memory policy", what);
    }
  }

  // DECAPS with K written inside its own c
  void decaps_key_in_input(uint32_t key_off, const char* what) {
    dhk::EncapsResult encapsulated = jobs.encaps_fresh(SET, key_home);
    Bytes image(AREA_BYTES, POISON);
    std::copy(encapsulated.c.begin(), encapsulated.c.end(), image.begin());
    bench.mem->write_bytes(AREA, image);
    Descriptor desc = jobs.decaps_descriptor(SET, 0, AREA, AREA + key_off);
    size_t writes_before = bench.mem->write_log().size();
    JobResult result = sw.run(desc, JOB_LIMIT);
    TB_CHECK(result.completed && result.record.status == DHK_ST_OK, "%s: status %s", what,
             status_name(result.record.status));
    std::copy(encapsulated.K.begin(), encapsulated.K.end(), image.begin() + key_off);
    TB_CHECK(bench.mem->read_bytes(AREA, AREA_BYTES) == image, "%s: the area is not c with the model's K over it", what);
    TB_CHECK(stray_writes(writes_before, {{desc.key_addr, DHK_K_BYTES}}).empty(), "%s: writes outside K", what);
  }

  void overlap_in_one_job() {
    restore_slots();
    const dhk::Params p = dhk::params(SET);
    const uint32_t ek = uint32_t(p.ek_bytes);
    const uint32_t ct = uint32_t(p.ct_bytes);
    // c inside ek, ending on its last byte, and K apart
    encaps_overlap(DHK_POLICY_MEMORY, 0x400, 0x400 + ek - ct, 0x2000, "c inside ek");
    // c from the middle of ek to past its end
    encaps_overlap(DHK_POLICY_MEMORY, 0x400, 0x400 + 0x100, 0x2000, "c over the end of ek");
    // c ending inside the start of ek
    encaps_overlap(DHK_POLICY_MEMORY, 0x400 + 0x200, 0x400, 0x2000, "c over the start of ek");
    // K inside ek, c apart
    encaps_overlap(DHK_POLICY_MEMORY, 0x400, 0x1000, 0x400 + 0x160, "K inside ek");
    // K over the start and over the middle of c
    encaps_overlap(DHK_POLICY_MEMORY, 0x400, 0x1000, 0x1000, "K at the start of c");
    encaps_overlap(DHK_POLICY_MEMORY, 0x400, 0x1000, 0x1000 + 0x160, "K in the middle of c");
    // ek, c and K all in one place, K on the last 32 bytes of c and inside ek
    encaps_overlap(DHK_POLICY_MEMORY, 0x400, 0x400, 0x400 + ct - 32, "ek, c and K in one buffer");
    // key_addr inside c under the key-bus policy is unused, so c stays whole
    encaps_overlap(DHK_POLICY_KEYBUS, 0x400, 0x1000, 0x1000 + 0x40, "key-bus K with key_addr inside c");
    decaps_key_in_input(0x160, "DECAPS K in the middle of c");
    decaps_key_in_input(ct - 32, "DECAPS K on the last 32 bytes of c");
  }

  // BUFFERS SHARED BY TWO QUEUED JOBS
  // Both descriptors go behind one doorbell, and the second must be fetched before the first
  // record, so that the jobs were queued together.
  std::vector<Record> run_pair(const Descriptor& a, const Descriptor& b, const char* what) {
    size_t from = ports.size();
    uint16_t na = sw.post(a);
    uint16_t nb = sw.post(b);
    sw.doorbell();
    bench.wait_for([&] { return sw.comp_count() == uint16_t(nb + 1); }, 4 * JOB_LIMIT, what);
    std::vector<Record> records = sw.collect();
    sw.clear_irq();
    TB_CHECK(records.size() == 2 && records[0].seq == na && records[0].tag == a.tag && records[1].seq == nb &&
                 records[1].tag == b.tag,
             "%s: records out of order or missing", what);
    uint32_t entry = sw.desc_entry(nb);
    uint64_t fetched = ports.first(from, PortEvent::R_LAST, entry, entry + DHK_DESC_BYTES);
    uint64_t first_record = ports.first(from, PortEvent::B, sw.comp_base, sw.comp_base + (DHK_COMP_BYTES << sw.comp_log2));
    TB_CHECK(fetched != 0 && first_record != 0 && fetched < first_record,
             "%s: the second descriptor was not fetched before the first record", what);
    return records;
  }

  // A later ENCAPS writes its c over the c that the DECAPS ahead of it reads.
  void later_output_over_earlier_input() {
    const char* what = "later_output_over_earlier_input";
    restore_slots();
    const dhk::Params p = dhk::params(SET);
    dhk::EncapsResult encapsulated = jobs.encaps_fresh(SET, key_home);
    bench.mem->write_bytes(AREA, Bytes(AREA_BYTES, POISON));
    bench.mem->write_bytes(AREA + 0x100, encapsulated.c);
    bench.mem->write_bytes(SPARE_EK, key_spare.pair.ek);
    bench.mem->write_bytes(SPARE_K, Bytes(64, POISON));
    Descriptor decaps = jobs.decaps_descriptor(SET, 0, AREA + 0x100, SPARE_K);
    Descriptor encaps;
    encaps.opcode = DHK_OP_ENCAPS;
    encaps.pset = SET;
    encaps.tag = jobs.next_tag();
    encaps.in_addr = SPARE_EK;
    encaps.out_addr = AREA;
    encaps.key_addr = SPARE_K + 32;
    size_t words = bench.entropy->taken().size();
    std::vector<Record> records = run_pair(decaps, encaps, what);
    if (records.size() != 2) return;
    TB_CHECK(records[0].status == DHK_ST_OK && records[1].status == DHK_ST_OK, "%s: statuses %s and %s", what,
             status_name(records[0].status), status_name(records[1].status));
    TB_CHECK(bench.mem->read_bytes(SPARE_K, 32) == encapsulated.K,
             "%s: DECAPS K differs from the model's K of the c it was given", what);
    SeedDraw draw = draw_seeds(bench.entropy->taken(), words + RESEED_WORDS, 1);
    dhk::EncapsResult expected = dhk::mlkem_encaps(SET, key_spare.pair.ek, draw.seeds[0].data());
    TB_CHECK(draw.complete && bench.mem->read_bytes(AREA, p.ct_bytes) == expected.c &&
                 bench.mem->read_bytes(SPARE_K + 32, 32) == expected.K,
             "%s: ENCAPS c or K differs from the model", what);
  }

  // The DECAPS ahead writes its K into the c of the DECAPS behind, which must decapsulate the
  // changed c.
  void earlier_output_in_later_input() {
    const char* what = "earlier_output_in_later_input";
    restore_slots();
    dhk::EncapsResult first = jobs.encaps_fresh(SET, key_home);
    dhk::EncapsResult second = jobs.encaps_fresh(SET, key_home);
    bench.mem->write_bytes(SPARE_C, first.c);
    bench.mem->write_bytes(AREA, second.c);
    bench.mem->write_bytes(SPARE_K, Bytes(32, POISON));
    Descriptor a = jobs.decaps_descriptor(SET, 0, SPARE_C, AREA + 0x100);
    Descriptor b = a;
    b.tag = jobs.next_tag();
    b.in_addr = AREA;
    b.key_addr = SPARE_K;
    std::vector<Record> records = run_pair(a, b, what);
    if (records.size() != 2) return;
    TB_CHECK(records[0].status == DHK_ST_OK && records[1].status == DHK_ST_OK, "%s: statuses %s and %s", what,
             status_name(records[0].status), status_name(records[1].status));
    Bytes changed = second.c;
    std::copy(first.K.begin(), first.K.end(), changed.begin() + 0x100);
    Bytes expected = dhk::mlkem_decaps(SET, key_home.pair.dk, changed);
    TB_CHECK(bench.mem->read_bytes(AREA + 0x100, 32) == first.K, "%s: first K differs from the model", what);
    TB_CHECK(expected != second.K && bench.mem->read_bytes(SPARE_K, 32) == expected,
             "%s: second K is not the model's K of the c with the first K in it", what);
  }

  // BUFFERS PAST 0xFFFFFFFF
  // Every used buffer of every set one beat past the top, half its size past and on the last
  // beat of the address space. DECAPS of the larger sets names an empty slot, so a check in the
  // wrong order would give SLOT_EMPTY.
  void refuse_buffers_past_top() {
    restore_slots();
    for (int pset : {DHK_PSET_512, DHK_PSET_768, DHK_PSET_1024}) {
      const dhk::Params p = dhk::params(pset);
      struct Buffer {
        const char* name;
        uint32_t opcode;
        size_t bytes;
        uint32_t Descriptor::*field;
      };
      const Buffer buffers[] = {{"IMPORT dk", DHK_OP_IMPORT, p.dk_bytes, &Descriptor::in_addr},
                                {"KEYGEN ek", DHK_OP_KEYGEN, p.ek_bytes, &Descriptor::out_addr},
                                {"ENCAPS ek", DHK_OP_ENCAPS, p.ek_bytes, &Descriptor::in_addr},
                                {"ENCAPS c", DHK_OP_ENCAPS, p.ct_bytes, &Descriptor::out_addr},
                                {"DECAPS c", DHK_OP_DECAPS, p.ct_bytes, &Descriptor::in_addr}};
      for (const Buffer& buffer : buffers) {
        uint32_t top_fit = uint32_t(SPACE - buffer.bytes);
        const uint32_t starts[] = {top_fit + 16, top_fit + uint32_t(buffer.bytes / 2 & ~size_t(15)), 0xFFFFFFF0u};
        for (uint32_t start : starts) {
          Descriptor desc;
          desc.opcode = buffer.opcode;
          desc.pset = uint32_t(pset);
          desc.slot = buffer.opcode == DHK_OP_DECAPS ? (pset == SET ? 0u : 2u) : 3u;
          desc.tag = jobs.next_tag();
          desc.in_addr = SPARE_EK;
          desc.out_addr = SPARE_C;
          desc.key_addr = SPARE_K;
          desc.*buffer.field = start;
          char what[96];
          std::snprintf(what, sizeof what, "%s of set %d at 0x%08x", buffer.name, pset, start);
          expect_refused(desc, what);
        }
      }
    }
    TB_CHECK((sw.slot_valid() & 0xDu) == 0x9u, "slots after the refusals: valid 0x%x", sw.slot_valid());
    jobs.decaps_fresh(SET, 3, key_spare, "slot 3 after the refusals");
  }

  // Buffers of ML-KEM-768 and ML-KEM-1024 that end on byte 0xFFFFFFFF: an IMPORT and a DECAPS
  // at 768, then at 1024 a KEYGEN, an ENCAPS that reads ek and writes c in the same place with K
  // over the last 32 bytes, and a DECAPS of that c, which must give the ENCAPS K.
  void larger_sets_at_top_of_memory() {
    restore_slots();
    bench.mem->write_bytes(0xFFFFE000u, Bytes(0x2000, 0));

    const dhk::Params p768 = dhk::params(DHK_PSET_768);
    uint32_t dk_top = uint32_t(SPACE - p768.dk_bytes);
    bench.mem->write_bytes(dk_top, key_768.pair.dk);
    Descriptor import;
    import.opcode = DHK_OP_IMPORT;
    import.pset = DHK_PSET_768;
    import.slot = 2;
    import.tag = jobs.next_tag();
    import.in_addr = dk_top;
    JobResult result = sw.run(import, JOB_LIMIT);
    TB_CHECK(result.completed && result.record.status == DHK_ST_OK, "IMPORT-768 with dk ending at 0xFFFFFFFF: %s",
             status_name(result.record.status));
    dhk::EncapsResult encapsulated = jobs.encaps_fresh(DHK_PSET_768, key_768);
    uint32_t c_top = uint32_t(SPACE - p768.ct_bytes);
    bench.mem->write_bytes(c_top, encapsulated.c);
    bench.mem->write_bytes(SPARE_K, Bytes(32, POISON));
    Descriptor decaps = jobs.decaps_descriptor(DHK_PSET_768, 2, c_top, SPARE_K);
    result = sw.run(decaps, JOB_LIMIT);
    TB_CHECK(result.completed && result.record.status == DHK_ST_OK && bench.mem->read_bytes(SPARE_K, 32) == encapsulated.K,
             "DECAPS-768 with c ending at 0xFFFFFFFF: status %s", status_name(result.record.status));

    // KEYGEN-1024 with its unused addresses past the top
    const dhk::Params p1024 = dhk::params(DHK_PSET_1024);
    uint32_t ek_top = uint32_t(SPACE - p1024.ek_bytes);
    Descriptor keygen;
    keygen.opcode = DHK_OP_KEYGEN;
    keygen.pset = DHK_PSET_1024;
    keygen.slot = 2;
    keygen.tag = jobs.next_tag();
    keygen.in_addr = 0xFFFFFFF0;
    keygen.out_addr = ek_top;
    keygen.key_addr = 0xFFFFFFF8;
    size_t words = bench.entropy->taken().size();
    result = sw.run(keygen, JOB_LIMIT);
    SeedDraw draw = draw_seeds(bench.entropy->taken(), words, 2);
    dhk::KeyPair pair = dhk::mlkem_keygen(DHK_PSET_1024, draw.seeds[0].data(), draw.seeds[1].data());
    TB_CHECK(result.completed && result.record.status == DHK_ST_OK && draw.complete &&
                 bench.mem->read_bytes(ek_top, pair.ek.size()) == pair.ek,
             "KEYGEN-1024 with ek ending at 0xFFFFFFFF: status %s, or ek differs from the model",
             status_name(result.record.status));

    // c is as long as ek at 1024, so it replaces ek exactly, and K lands on its last 32 bytes
    Descriptor encaps;
    encaps.opcode = DHK_OP_ENCAPS;
    encaps.pset = DHK_PSET_1024;
    encaps.tag = jobs.next_tag();
    encaps.in_addr = ek_top;
    encaps.out_addr = ek_top;
    encaps.key_addr = 0xFFFFFFE0;
    words = bench.entropy->taken().size();
    size_t writes_before = bench.mem->write_log().size();
    result = sw.run(encaps, JOB_LIMIT);
    draw = draw_seeds(bench.entropy->taken(), words, 1);
    dhk::EncapsResult expected = dhk::mlkem_encaps(DHK_PSET_1024, pair.ek, draw.seeds[0].data());
    TB_CHECK(result.completed && result.record.status == DHK_ST_OK && draw.complete,
             "ENCAPS-1024 with ek, c and K at the top: status %s", status_name(result.record.status));
    Bytes image = expected.c;
    std::copy(expected.K.begin(), expected.K.end(), image.end() - 32);
    TB_CHECK(bench.mem->read_bytes(ek_top, image.size()) == image,
             "ENCAPS-1024 with ek, c and K at the top: memory is not c with K over its last 32 bytes");
    TB_CHECK(stray_writes(writes_before, {{ek_top, p1024.ct_bytes}}).empty(),
             "ENCAPS-1024 at the top: writes outside c");

    bench.mem->write_bytes(ek_top, expected.c);
    bench.mem->write_bytes(SPARE_K, Bytes(32, POISON));
    decaps.pset = DHK_PSET_1024;
    decaps.tag = jobs.next_tag();
    decaps.in_addr = ek_top;
    result = sw.run(decaps, JOB_LIMIT);
    TB_CHECK(result.completed && result.record.status == DHK_ST_OK && bench.mem->read_bytes(SPARE_K, 32) == expected.K,
             "DECAPS-1024 of the ENCAPS c at the top: status %s, or K is not the ENCAPS K",
             status_name(result.record.status));

    JobResult cleared = sw.run(jobs.zeroize_descriptor(2), JOB_LIMIT);
    TB_CHECK(cleared.completed && cleared.record.status == DHK_ST_OK && (sw.slot_valid() & 4u) == 0,
             "ZEROIZE of slot 2 after the top-of-memory jobs");
  }
};

}  // namespace

TOP_TEST(top_placement) {
  PlacementTest test(argc, argv);
  std::vector<NamedCase> cases = {
      {"start", [&] { test.start(); }},
      {"rings_desc32_comp128_top", [&] { test.ring_case(0x00040000, 5, 0xFFFFF800, 7, "rings_desc32_comp128_top"); }},
      {"rings_desc64_comp32", [&] { test.ring_case(0x00044000, 6, 0x00048000, 5, "rings_desc64_comp32"); }},
      {"rings_desc128_top_comp64", [&] { test.ring_case(0xFFFFF000, 7, 0xFFFFEC00, 6, "rings_desc128_top_comp64"); }},
      {"overlap_in_one_job", [&] { test.overlap_in_one_job(); }},
      {"later_output_over_earlier_input", [&] { test.later_output_over_earlier_input(); }},
      {"earlier_output_in_later_input", [&] { test.earlier_output_in_later_input(); }},
      {"refuse_buffers_past_top", [&] { test.refuse_buffers_past_top(); }},
      {"larger_sets_at_top_of_memory", [&] { test.larger_sets_at_top_of_memory(); }},
  };
  cases = select_cases(cases, argc, argv, [](const NamedCase& c) { return std::string(c.name); });
  return run_cases(test.bench, cases);
}
