#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <functional>
#include <initializer_list>
#include <string>
#include <vector>

#include "../top_bench.h"
#include "../top_entropy.h"
#include "../top_jobs.h"
#include "../top_keys.h"
#include "../top_ports.h"
#include "../top_software.h"

namespace {

using namespace top;

constexpr uint64_t WATCHDOG = 4000000;
constexpr uint64_t JOB_LIMIT = 60000;
constexpr int SET = DHK_PSET_512;
constexpr uint32_t BUFFER_BASE = 0x00500000;
constexpr uint32_t BUFFER_END = 0x00F00000;
constexpr uint32_t OTHER_DESC_RING = 0x00018000;
constexpr uint32_t OTHER_COMP_RING = 0x00028000;
constexpr uint8_t POISON = 0xA5;
constexpr uint32_t ALL_IRQ = DHK_IRQ_DONE_MASK | DHK_IRQ_ERROR_MASK | DHK_IRQ_FATAL_MASK;

using Mode = KeyBusSink::Mode;

// A job with its expected record and K.
struct Planned {
  Descriptor desc;
  uint16_t number = 0;
  uint32_t status = DHK_ST_OK;
  Bytes k;                // K of the job, expected at key_addr or on the key bus when it ends OK
  bool keybus = false;    // K goes to the key bus, so nothing may land at key_addr
  bool k_checked = true;  // cleared where the case judges key_addr itself
};

class MeetTest {
 public:
  MeetTest(int argc, char** argv)
      : bench("top_meet", argc, argv, WATCHDOG), tb_checks(bench.tb_checks), sw(bench), jobs(bench, sw), ports(bench) {
    for (int s = 0; s < 4; ++s) home[size_t(s)] = model_key(SET, 0x3EE70u + uint64_t(s));
    bench.monitors.push_back([this] { watch(); });
  }

  Bench bench;
  long& tb_checks;
  Software sw;
  Jobs jobs;
  PortLog ports;
  std::array<ModelKey, 4> home;
  std::array<ModelKey, 4> held;
  std::array<bool, 4> known{};
  const uint32_t home_policy[4] = {DHK_POLICY_MEMORY, DHK_POLICY_MEMORY, DHK_POLICY_KEYBUS, DHK_POLICY_MEMORY};
  uint64_t lite_latency = 0;
  uint32_t next_buffer = BUFFER_BASE;

  // READ ISSUE WATCH
  // A descriptor is taken in the cycle its read is issued, which is the first cycle of o_axi_arvalid.
  struct Issue {
    uint64_t cycle;
    uint32_t addr;
  };
  std::vector<Issue> read_issues;
  bool ar_waiting = false;
  uint64_t register_read_cycle = 0;  // last AXI4-Lite read accepted

  void watch() {
    Vdhk_top* top = bench.top;
    if (!top->i_rst_n) {
      ar_waiting = false;
      return;
    }
    if (top->o_axi_arvalid && !ar_waiting) read_issues.push_back({bench.cycle, top->o_axi_araddr});
    if (top->i_axil_arvalid && top->o_axil_arready) register_read_cycle = bench.cycle;
    ar_waiting = top->o_axi_arvalid && !top->i_axi_arready;
  }

  uint64_t issue_of(uint32_t addr, size_t from) const {
    for (size_t i = from; i < read_issues.size(); ++i) {
      if (read_issues[i].addr == addr) return read_issues[i].cycle;
    }
    return 0;
  }

  // SET-UP
  void start() {
    sw.power_up_and_configure([this] { ports.reset(); });
    lite_latency = sw.write_latency();
    bench.keybus->mode = Mode::ALWAYS;
    restore({0, 1, 2, 3});
    uint32_t status = sw.status();
    TB_CHECK(DHK_FIELD(status, STATUS_SLOT_VALID) == 0xF && DHK_FIELD(status, STATUS_SLOT_POLICY) == 0x4,
             "STATUS 0x%08x after importing the four keys", status);
  }

  // Slots a case uses are brought back to their own key when a case left them unknown or empty.
  void restore(std::initializer_list<int> slots) {
    uint32_t valid = sw.slot_valid();
    for (int s : slots) {
      if (known[size_t(s)] && (valid >> s & 1u)) continue;
      jobs.import_ok(SET, s, home[size_t(s)].pair.dk, home_policy[s]);
      held[size_t(s)] = home[size_t(s)];
      known[size_t(s)] = true;
    }
  }

  void forget(int slot) { known[size_t(slot)] = false; }

  void hold(int slot, const ModelKey& key) {
    held[size_t(slot)] = key;
    known[size_t(slot)] = true;
  }

  bool slot_is_valid(int slot) { return (sw.slot_valid() >> slot & 1u) != 0; }

  void wait_idle() {
    bench.wait_for([&] { return (sw.status() & DHK_STATUS_BUSY_MASK) == 0; }, JOB_LIMIT, "engine idle");
  }

  // RING ENTRIES
  uint32_t comp_ring_end() const { return sw.comp_base + (DHK_COMP_BYTES << sw.comp_log2); }

  // Record write responses seen in a window of cycles.
  int records_between(size_t from, uint64_t after, uint64_t before) const {
    int count = 0;
    for (size_t i = from; i < ports.events().size(); ++i) {
      const PortEvent& e = ports.events()[i];
      if (e.kind == PortEvent::B && e.addr >= sw.comp_base && e.addr < comp_ring_end() && e.cycle > after &&
          e.cycle < before) {
        ++count;
      }
    }
    return count;
  }

  // BUFFERS
  uint32_t buffer(size_t bytes, uint32_t align = 32) {
    uint32_t addr = (next_buffer + align - 1) & ~(align - 1);
    if (addr + bytes > BUFFER_END) addr = BUFFER_BASE;
    next_buffer = addr + uint32_t(bytes);
    return addr;
  }

  // JOBS
  uint16_t tag() { return uint16_t(0x6000 + jobs.next_tag()); }

  Planned decaps(int slot, int pset, const Bytes& c, const Bytes& k, uint32_t status) {
    Planned p;
    p.desc.opcode = DHK_OP_DECAPS;
    p.desc.pset = uint32_t(pset);
    p.desc.slot = uint32_t(slot);
    p.desc.tag = tag();
    p.desc.in_addr = buffer(c.size());
    p.desc.key_addr = buffer(DHK_K_BYTES);
    bench.mem->write_bytes(p.desc.in_addr, c);
    bench.mem->write_bytes(p.desc.key_addr, Bytes(DHK_K_BYTES, POISON));
    p.status = status;
    p.k = k;
    return p;
  }

  // DECAPS of a fresh model ciphertext to a key, with K as the model gives it.
  Planned decaps_of(int slot, const ModelKey& key, uint32_t status = DHK_ST_OK) {
    Bytes m = random_bytes(jobs.rng(), 32);
    dhk::EncapsResult encapsulated = dhk::mlkem_encaps(key.pset, key.pair.ek, m.data());
    return decaps(slot, key.pset, encapsulated.c, encapsulated.K, status);
  }

  Planned import(int slot, int pset, const Bytes& dk, uint32_t policy, uint32_t status = DHK_ST_OK) {
    Planned p;
    p.desc.opcode = DHK_OP_IMPORT;
    p.desc.pset = uint32_t(pset);
    p.desc.slot = uint32_t(slot);
    p.desc.policy = policy;
    p.desc.tag = tag();
    p.desc.in_addr = buffer(dk.size());
    bench.mem->write_bytes(p.desc.in_addr, dk);
    p.status = status;
    return p;
  }

  Planned keygen(int slot, uint32_t status = DHK_ST_OK) {
    Planned p;
    p.desc.opcode = DHK_OP_KEYGEN;
    p.desc.pset = SET;
    p.desc.slot = uint32_t(slot);
    p.desc.tag = tag();
    p.desc.out_addr = buffer(dhk::params(SET).ek_bytes, 16);
    bench.mem->write_bytes(p.desc.out_addr, Bytes(dhk::params(SET).ek_bytes, POISON));
    p.status = status;
    return p;
  }

  Planned encaps(uint32_t in_addr, uint32_t out_addr, uint32_t key_addr) {
    Planned p;
    p.desc.opcode = DHK_OP_ENCAPS;
    p.desc.pset = SET;
    p.desc.tag = tag();
    p.desc.in_addr = in_addr;
    p.desc.out_addr = out_addr;
    p.desc.key_addr = key_addr;
    p.k_checked = false;
    return p;
  }

  Planned zeroize(int slot, uint32_t status = DHK_ST_OK) {
    Planned p;
    p.desc.opcode = DHK_OP_ZEROIZE;
    p.desc.slot = uint32_t(slot);
    p.desc.tag = tag();
    p.status = status;
    return p;
  }

  // Opcode 0 fails the first descriptor check, so the job costs a fetch and a record.
  Planned refused(uint32_t status = DHK_ST_BAD_DESCRIPTOR) {
    Planned p;
    p.desc.opcode = 0;
    p.desc.pset = SET;
    p.desc.tag = tag();
    p.status = status;
    return p;
  }

  // RUNS
  void post(std::vector<Planned>& list) {
    for (auto& p : list) p.number = sw.post(p.desc);
  }

  // Posts the jobs behind one doorbell and waits for every record.
  std::vector<Record> run(std::vector<Planned>& list, const char* what, uint64_t limit = 6 * JOB_LIMIT) {
    post(list);
    bench.mem->clear_written();
    sw.doorbell();
    return finish_jobs(list, what, limit);
  }

  std::vector<Record> finish_jobs(const std::vector<Planned>& list, const char* what,
                                  uint64_t limit = 6 * JOB_LIMIT) {
    uint16_t target = uint16_t(list.back().number + 1);
    bench.wait_for([&] { return sw.comp_count() == target; }, limit, what);
    std::vector<Record> records = sw.collect();
    sw.clear_irq();
    check_records(records, list, what);
    return records;
  }

  void check_records(const std::vector<Record>& records, const std::vector<Planned>& list, const char* what) {
    TB_CHECK(records.size() == list.size(), "%s: %zu records for %zu jobs", what, records.size(), list.size());
    for (size_t i = 0; i < records.size() && i < list.size(); ++i) {
      const Record& r = records[i];
      const Planned& p = list[i];
      TB_CHECK(r.seq == p.number && r.tag == p.desc.tag && r.opcode == p.desc.opcode && r.slot == p.desc.slot &&
                   r.reserved_zero,
               "%s: record %zu is seq %u tag 0x%04x opcode %u slot %u, expected seq %u tag 0x%04x opcode %u slot %u",
               what, i, r.seq, r.tag, r.opcode, r.slot, p.number, p.desc.tag, p.desc.opcode, p.desc.slot);
      TB_CHECK(r.status == p.status, "%s: job %zu (tag 0x%04x, opcode %u, slot %u) status %s, expected %s", what, i,
               p.desc.tag, p.desc.opcode, p.desc.slot, status_name(r.status), status_name(p.status));
      check_key(p, r.status, what);
    }
  }

  void check_key(const Planned& p, uint32_t status, const char* what) {
    bool uses_key = p.desc.opcode == DHK_OP_DECAPS || p.desc.opcode == DHK_OP_ENCAPS;
    if (!uses_key || !p.k_checked || p.desc.key_addr == 0) return;
    size_t written = bench.mem->written_in(p.desc.key_addr, DHK_K_BYTES);
    if (status == DHK_ST_OK && !p.keybus) {
      TB_CHECK(written == DHK_K_BYTES && bench.mem->read_bytes(p.desc.key_addr, DHK_K_BYTES) == p.k,
               "%s: K of tag 0x%04x differs from the model (%zu bytes written)", what, p.desc.tag, written);
    } else {
      TB_CHECK(written == 0, "%s: %zu bytes written at key_addr of tag 0x%04x under %s%s", what, written, p.desc.tag,
               status_name(status), p.keybus ? " and the key-bus policy" : "");
    }
  }

  // Every descriptor of the list was fetched before the first record was written, so the jobs
  // were in the queue together.
  void check_queued_together(size_t from, const std::vector<Planned>& list, const char* what) {
    uint64_t last_fetch = 0;
    for (const auto& p : list) {
      uint32_t entry = sw.desc_entry(p.number);
      last_fetch = std::max(last_fetch, ports.first(from, PortEvent::R_LAST, entry, entry + DHK_DESC_BYTES));
    }
    uint64_t first_record = ports.first(from, PortEvent::B, sw.comp_base, comp_ring_end());
    TB_CHECK(last_fetch != 0 && first_record != 0 && last_fetch < first_record,
             "%s: the jobs were not queued together (last descriptor at cycle %lu, first record at %lu)", what,
             (unsigned long)last_fetch, (unsigned long)first_record);
  }

  static size_t input_size(const Descriptor& desc) {
    const dhk::Params p = dhk::params(int(desc.pset));
    return desc.opcode == DHK_OP_IMPORT ? p.dk_bytes : desc.opcode == DHK_OP_ENCAPS ? p.ek_bytes : p.ct_bytes;
  }

  // The first job runs into its compute phase: its input has been read and some cycles passed.
  void wait_compute(const Planned& running, size_t from, const char* what) {
    uint32_t in_bytes = uint32_t(input_size(running.desc));
    bench.wait_for(
        [&] {
          return ports.last(from, PortEvent::R_LAST, running.desc.in_addr, running.desc.in_addr + in_bytes) != 0 &&
                 bench.mem->idle();
        },
        JOB_LIMIT, what);
    bench.ticks(300);
  }

  uint64_t write_ctrl(uint32_t value) {
    bench.write_ok(DHK_REG_CTRL, value);
    return bench.write_accept_cycle;
  }

  // Ring counts restart from zero after a soft reset, and every entry is poisoned again.
  void after_soft_reset() {
    sw.forget_counts();
    sw.clear_irq();
    sw.configure();
  }

  // A DECAPS on a key-bus slot: K offered once, taken, with the tag, and nothing at key_addr.
  void decaps_on_bus(int slot, const char* what) {
    bench.keybus->mode = Mode::ALWAYS;
    Planned p = decaps_of(slot, held[size_t(slot)]);
    p.keybus = true;
    size_t offers_before = bench.keybus->offers().size();
    std::vector<Planned> list = {p};
    run(list, what);
    const auto& offers = bench.keybus->offers();
    TB_CHECK(offers.size() == offers_before + 1, "%s: %zu key-bus offers, expected one", what,
             offers.size() - offers_before);
    if (offers.size() == offers_before + 1) {
      TB_CHECK(offers.back().taken && offers.back().key == p.k && offers.back().tag == list[0].desc.tag,
               "%s: offer taken %d, tag 0x%04x, K %s the model", what, offers.back().taken, offers.back().tag,
               offers.back().key == p.k ? "equal to" : "differs from");
    }
  }

  // TWO JOBS ON ONE SLOT
  void decaps_queued_around_import() {
    const char* what = "decaps_queued_around_import";
    restore({1});
    ModelKey next = model_key(SET, 0x3EE80);
    std::vector<Planned> list = {decaps_of(1, held[1]), import(1, SET, next.pair.dk, DHK_POLICY_MEMORY),
                                 decaps_of(1, next)};
    size_t from = ports.size();
    run(list, what);
    check_queued_together(from, list, what);
    hold(1, next);
    TB_CHECK(slot_is_valid(1), "%s: slot 1 empty after the IMPORT", what);
  }

  void decaps_behind_failed_import() {
    const char* what = "decaps_behind_failed_import";
    restore({1});
    Bytes bad = model_key(SET, 0x3EE83).pair.dk;
    bad[dk_hash_offset(SET) + 3] ^= 0x40;
    TB_CHECK(!dhk::dk_hash_ok(SET, bad), "%s: the model accepts the altered H(ek)", what);
    std::vector<Planned> list = {import(1, SET, bad, DHK_POLICY_MEMORY, DHK_ST_HASH_MISMATCH),
                                 decaps_of(1, held[1], DHK_ST_SLOT_EMPTY)};
    size_t from = ports.size();
    run(list, what);
    check_queued_together(from, list, what);
    forget(1);
    TB_CHECK(!slot_is_valid(1), "%s: slot 1 still valid after HASH_MISMATCH", what);
  }

  void decaps_around_zeroize() {
    const char* what = "decaps_around_zeroize";
    restore({0});
    std::vector<Planned> list = {decaps_of(0, held[0]), zeroize(0), decaps_of(0, held[0], DHK_ST_SLOT_EMPTY)};
    size_t from = ports.size();
    run(list, what);
    check_queued_together(from, list, what);
    forget(0);
    TB_CHECK(!slot_is_valid(0), "%s: slot 0 still valid after ZEROIZE", what);
  }

  // The DECAPS names the set of the key that the slot held before the IMPORT.
  void decaps_behind_import_other_set() {
    const char* what = "decaps_behind_import_other_set";
    ModelKey wide = model_key(DHK_PSET_768, 0x3EE81);
    std::vector<Planned> list = {import(0, DHK_PSET_768, wide.pair.dk, DHK_POLICY_MEMORY),
                                 decaps_of(0, home[0], DHK_ST_BAD_DESCRIPTOR)};
    size_t from = ports.size();
    run(list, what);
    check_queued_together(from, list, what);
    forget(0);
  }

  void decaps_behind_keygen() {
    const char* what = "decaps_behind_keygen";
    restore({3});
    Bytes m = random_bytes(jobs.rng(), 32);
    dhk::EncapsResult old = dhk::mlkem_encaps(SET, held[3].pair.ek, m.data());
    std::vector<Planned> list = {keygen(3), decaps(3, SET, old.c, {}, DHK_ST_OK)};
    list[1].k_checked = false;
    size_t words = bench.entropy->taken().size();
    size_t from = ports.size();
    run(list, what);
    check_queued_together(from, list, what);

    SeedDraw draw = draw_seeds(bench.entropy->taken(), words, 2);
    TB_CHECK(bench.entropy->taken().size() - words == seed_job_words(2) + RESEED_WORDS,
             "%s: %zu entropy words taken, expected %zu", what, bench.entropy->taken().size() - words,
             seed_job_words(2) + RESEED_WORDS);
    ModelKey generated;
    generated.pset = SET;
    generated.d = draw.seeds[0];
    generated.z = draw.seeds[1];
    generated.pair = dhk::mlkem_keygen(SET, generated.d.data(), generated.z.data());
    const size_t ek_bytes = dhk::params(SET).ek_bytes;
    TB_CHECK(bench.mem->read_bytes(list[0].desc.out_addr, ek_bytes) == generated.pair.ek,
             "%s: ek differs from the model", what);
    Bytes expected = dhk::mlkem_decaps(SET, generated.pair.dk, old.c);
    TB_CHECK(expected != old.K, "%s: the model gives the old K under the new key", what);
    TB_CHECK(bench.mem->read_bytes(list[1].desc.key_addr, DHK_K_BYTES) == expected,
             "%s: K is not the new key's implicit-rejection K%s", what,
             bench.mem->read_bytes(list[1].desc.key_addr, DHK_K_BYTES) == old.K ? " (the old key was used)" : "");
    hold(3, generated);
  }

  void decaps_behind_failed_keygen() {
    const char* what = "decaps_behind_failed_keygen";
    restore({3});
    std::vector<Planned> list = {keygen(3, DHK_ST_DMA_WRITE), decaps_of(3, held[3], DHK_ST_SLOT_EMPTY)};
    uint32_t lo = list[0].desc.out_addr;
    uint32_t hi = lo + uint32_t(dhk::params(SET).ek_bytes);
    bench.mem->write_error_rule = [lo, hi](const tb::AxiTxn& txn) -> uint8_t {
      return txn.addr >= lo && txn.addr < hi ? AXI_SLVERR : 0;
    };
    size_t from = ports.size();
    run(list, what);
    bench.mem->write_error_rule = nullptr;
    check_queued_together(from, list, what);
    forget(3);
    TB_CHECK(!slot_is_valid(3), "%s: slot 3 still valid after DMA_WRITE", what);
  }

  // BUFFERS SHARED BETWEEN JOBS AND WITHIN ONE JOB
  // KEYGEN writes ek, the ENCAPS behind it reads that ek and writes c, and the DECAPS behind
  // that reads c with the new key.
  void output_read_by_later_job() {
    const char* what = "output_read_by_later_job";
    const dhk::Params p = dhk::params(SET);
    Planned gen = keygen(3);
    uint32_t c_addr = buffer(p.ct_bytes, 16);
    uint32_t k_encaps = buffer(DHK_K_BYTES);
    uint32_t k_decaps = buffer(DHK_K_BYTES);
    bench.mem->write_bytes(c_addr, Bytes(p.ct_bytes, POISON));
    bench.mem->write_bytes(k_encaps, Bytes(DHK_K_BYTES, POISON));
    bench.mem->write_bytes(k_decaps, Bytes(DHK_K_BYTES, POISON));
    Planned enc = encaps(gen.desc.out_addr, c_addr, k_encaps);
    Planned dec;
    dec.desc.opcode = DHK_OP_DECAPS;
    dec.desc.pset = SET;
    dec.desc.slot = 3;
    dec.desc.tag = tag();
    dec.desc.in_addr = c_addr;
    dec.desc.key_addr = k_decaps;
    dec.k_checked = false;
    std::vector<Planned> list = {gen, enc, dec};
    size_t words = bench.entropy->taken().size();
    size_t from = ports.size();
    run(list, what);
    check_queued_together(from, list, what);

    SeedDraw seeds = draw_seeds(bench.entropy->taken(), words, 2);
    dhk::KeyPair pair = dhk::mlkem_keygen(SET, seeds.seeds[0].data(), seeds.seeds[1].data());
    Bytes m = draw_seeds(bench.entropy->taken(), words + seed_job_words(2), 1).seeds[0];
    dhk::EncapsResult expected = dhk::mlkem_encaps(SET, pair.ek, m.data());
    TB_CHECK(bench.mem->read_bytes(gen.desc.out_addr, p.ek_bytes) == pair.ek, "%s: ek differs from the model", what);
    TB_CHECK(bench.mem->read_bytes(c_addr, p.ct_bytes) == expected.c,
             "%s: c differs from the model's encapsulation to the generated ek", what);
    TB_CHECK(bench.mem->read_bytes(k_encaps, DHK_K_BYTES) == expected.K, "%s: ENCAPS K differs from the model", what);
    TB_CHECK(bench.mem->read_bytes(k_decaps, DHK_K_BYTES) == expected.K,
             "%s: DECAPS of the written c does not give the ENCAPS K", what);
    ModelKey generated;
    generated.pset = SET;
    generated.d = seeds.seeds[0];
    generated.z = seeds.seeds[1];
    generated.pair = pair;
    hold(3, generated);
  }

  // ENCAPS reads ek from the buffer that it writes c into.
  void encaps_input_is_output() {
    const char* what = "encaps_input_is_output";
    const dhk::Params p = dhk::params(SET);
    const Bytes& ek = home[1].pair.ek;
    uint32_t shared = buffer(ek.size());
    uint32_t key_addr = buffer(DHK_K_BYTES);
    bench.mem->write_bytes(shared, ek);
    bench.mem->write_bytes(key_addr, Bytes(DHK_K_BYTES, POISON));
    std::vector<Planned> list = {encaps(shared, shared, key_addr)};
    size_t words = bench.entropy->taken().size();
    run(list, what);
    Bytes m = draw_seeds(bench.entropy->taken(), words, 1).seeds[0];
    dhk::EncapsResult expected = dhk::mlkem_encaps(SET, ek, m.data());
    TB_CHECK(bench.mem->read_bytes(shared, p.ct_bytes) == expected.c,
             "%s: c differs from the model's encapsulation to the ek that was in the buffer", what);
    TB_CHECK(bench.mem->read_bytes(shared + uint32_t(p.ct_bytes), ek.size() - p.ct_bytes) ==
                 Bytes(ek.begin() + long(p.ct_bytes), ek.end()),
             "%s: ek bytes past the end of c changed", what);
    TB_CHECK(bench.mem->read_bytes(key_addr, DHK_K_BYTES) == expected.K, "%s: K differs from the model", what);
  }

  // K of ENCAPS covers the last 16 bytes of c and 16 bytes past it.
  void encaps_key_inside_c() {
    const char* what = "encaps_key_inside_c";
    const dhk::Params p = dhk::params(SET);
    const Bytes& ek = home[3].pair.ek;
    uint32_t in_addr = buffer(ek.size());
    uint32_t out_addr = buffer(p.ct_bytes + 48) + 16;
    uint32_t key_addr = out_addr + uint32_t(p.ct_bytes) - 16;
    bench.mem->write_bytes(in_addr, ek);
    bench.mem->write_bytes(out_addr, Bytes(p.ct_bytes + 16, POISON));
    std::vector<Planned> list = {encaps(in_addr, out_addr, key_addr)};
    size_t words = bench.entropy->taken().size();
    run(list, what);
    Bytes m = draw_seeds(bench.entropy->taken(), words, 1).seeds[0];
    dhk::EncapsResult expected = dhk::mlkem_encaps(SET, ek, m.data());
    TB_CHECK(bench.mem->read_bytes(out_addr, p.ct_bytes - 16) ==
                 Bytes(expected.c.begin(), expected.c.end() - 16),
             "%s: c outside the K bytes differs from the model", what);
    TB_CHECK(bench.mem->read_bytes(key_addr, DHK_K_BYTES) == expected.K,
             "%s: the overlapping bytes do not hold K%s", what,
             bench.mem->read_bytes(key_addr, 16) == Bytes(expected.c.end() - 16, expected.c.end())
                 ? " (c was written after K)"
                 : "");
  }

  // DECAPS writes K over the first 32 bytes of its own c.
  void decaps_key_over_input() {
    const char* what = "decaps_key_over_input";
    restore({3});
    const dhk::Params p = dhk::params(SET);
    Bytes m = random_bytes(jobs.rng(), 32);
    dhk::EncapsResult encapsulated = dhk::mlkem_encaps(SET, held[3].pair.ek, m.data());
    Planned dec = decaps(3, SET, encapsulated.c, encapsulated.K, DHK_ST_OK);
    dec.desc.key_addr = dec.desc.in_addr;
    dec.k_checked = false;
    std::vector<Planned> list = {dec};
    run(list, what);
    TB_CHECK(bench.mem->read_bytes(dec.desc.in_addr, DHK_K_BYTES) == encapsulated.K,
             "%s: K over the input differs from the model", what);
    TB_CHECK(bench.mem->read_bytes(dec.desc.in_addr + DHK_K_BYTES, p.ct_bytes - DHK_K_BYTES) ==
                 Bytes(encapsulated.c.begin() + DHK_K_BYTES, encapsulated.c.end()),
             "%s: c past the K bytes changed", what);
  }

  // Two jobs write K to one address, and the later job's K remains.
  void two_jobs_write_one_key_address() {
    const char* what = "two_jobs_write_one_key_address";
    restore({3});
    std::vector<Planned> list = {decaps_of(3, held[3]), decaps_of(3, held[3])};
    list[1].desc.key_addr = list[0].desc.key_addr;
    list[0].k_checked = false;
    TB_CHECK(list[0].k != list[1].k, "%s: the two ciphertexts give one K", what);
    size_t from = ports.size();
    run(list, what);
    check_queued_together(from, list, what);
  }

  // RING ENTRIES MET BY SOFTWARE AND ENGINE
  // A descriptor written past DESC_TAIL is not read. Once the doorbell passes it, the bytes there
  // at that time are used.
  void descriptor_entry_behind_tail() {
    const char* what = "descriptor_entry_behind_tail";
    restore({3});
    wait_idle();
    Planned early = decaps_of(3, held[3]);
    uint32_t entry = sw.desc_entry(sw.tail);
    bench.mem->write_bytes(entry, early.desc.bytes());
    size_t issues_before = read_issues.size();
    uint16_t head = uint16_t(bench.read(DHK_REG_DESC_HEAD));
    bench.mem->clear_written();
    bench.ticks(3000);
    TB_CHECK(issue_of(entry, issues_before) == 0, "%s: the entry past DESC_TAIL was read", what);
    TB_CHECK(uint16_t(bench.read(DHK_REG_DESC_HEAD)) == head && DHK_FIELD(sw.status(), STATUS_QUEUED) == 0,
             "%s: a descriptor was taken with DESC_TAIL unchanged", what);
    std::vector<Planned> list = {refused()};
    run(list, what);
    TB_CHECK(bench.mem->written_in(early.desc.key_addr, DHK_K_BYTES) == 0,
             "%s: the DECAPS that was overwritten before the doorbell wrote K", what);
  }

  // One descriptor entry. Each descriptor is written over the entry once DESC_HEAD has passed
  // the one before, while that job is still queued or running.
  void descriptor_ring_of_one() {
    const char* what = "descriptor_ring_of_one";
    restore({3});
    wait_idle();
    sw.desc_log2 = 0;
    sw.configure();
    TB_CHECK(bench.read(DHK_REG_DESC_SIZE) == 0, "%s: DESC_SIZE did not take 0", what);
    std::vector<Planned> list = {decaps_of(3, held[3]), refused(), refused()};
    bench.mem->clear_written();
    for (size_t i = 0; i < list.size(); ++i) {
      list[i].number = sw.post(list[i].desc);
      sw.doorbell();
      bench.wait_for([&] { return uint16_t(bench.read(DHK_REG_DESC_HEAD)) == sw.tail; }, 2000,
                     "DESC_HEAD past the entry");
      if (i == 1) {
        TB_CHECK(sw.comp_count() == sw.comp_head, "%s: the DECAPS ended before its entry was reused", what);
      }
    }
    finish_jobs(list, what);
    wait_idle();
    sw.desc_log2 = 3;
    sw.configure();
  }

  // Four descriptor entries and eight queued jobs. The second four are written over the entries
  // of the first four while those jobs are still in the queue, and a ninth waits for room.
  void descriptor_ring_wrap_full_queue() {
    const char* what = "descriptor_ring_wrap_full_queue";
    restore({3});
    wait_idle();
    sw.desc_log2 = 2;
    sw.comp_log2 = 4;
    sw.configure();
    std::vector<Planned> list = {decaps_of(3, held[3])};
    for (int i = 0; i < 8; ++i) list.push_back(refused());
    bench.mem->clear_written();
    for (size_t i = 0; i < 4; ++i) list[i].number = sw.post(list[i].desc);
    sw.doorbell();
    bench.wait_for([&] { return uint16_t(bench.read(DHK_REG_DESC_HEAD)) == sw.tail; }, 2000, "first four fetched");
    for (size_t i = 4; i < 8; ++i) list[i].number = sw.post(list[i].desc);
    sw.doorbell();
    bench.wait_for([&] { return uint16_t(bench.read(DHK_REG_DESC_HEAD)) == sw.tail; }, 2000, "second four fetched");
    uint32_t queued = DHK_FIELD(sw.status(), STATUS_QUEUED);
    TB_CHECK(queued == 8 && sw.comp_count() == sw.comp_head, "%s: STATUS.QUEUED %u with the DECAPS running, expected 8",
             what, queued);
    list[8].number = sw.post(list[8].desc);
    sw.doorbell();
    bench.ticks(1000);
    TB_CHECK(uint16_t(bench.read(DHK_REG_DESC_HEAD)) == uint16_t(sw.tail - 1) &&
                 DHK_FIELD(sw.status(), STATUS_QUEUED) == 8,
             "%s: a ninth descriptor was taken with eight queued", what);
    finish_jobs(list, what);
    wait_idle();
    sw.desc_log2 = 3;
    sw.comp_log2 = 3;
    sw.configure();
  }

  // One completion entry. Only one descriptor is taken until software consumes its record.
  void completion_ring_of_one() {
    const char* what = "completion_ring_of_one";
    wait_idle();
    sw.comp_log2 = 0;
    sw.configure();
    std::vector<Planned> list = {refused(), refused(), refused()};
    post(list);
    sw.doorbell();
    std::vector<Record> records;
    for (size_t i = 0; i < list.size(); ++i) {
      bench.wait_for([&] { return sw.comp_count() == uint16_t(sw.comp_head + 1); }, JOB_LIMIT, "one record");
      bench.ticks(1500);
      uint16_t taken = uint16_t(uint16_t(bench.read(DHK_REG_DESC_HEAD)) - list[0].number);
      TB_CHECK(sw.comp_count() == uint16_t(sw.comp_head + 1) && taken == i + 1,
               "%s: with record %zu unread, COMP_COUNT %u and %u descriptors taken", what, i, sw.comp_count(), taken);
      records.push_back(sw.record_at(sw.comp_head));
      sw.poison_record(sw.comp_head);
      ++sw.comp_head;
      bench.write_ok(DHK_REG_COMP_HEAD, sw.comp_head);
    }
    check_records(records, list, what);
    sw.clear_irq();
    wait_idle();
    sw.comp_log2 = 3;
    sw.configure();
  }

  // REGISTER WRITES MEETING RING USE
  // The geometry writes land while the posted descriptor has not been fetched.
  void ring_base_write_meets_doorbell() {
    const char* what = "ring_base_write_meets_doorbell";
    wait_idle();
    std::vector<Planned> list = {refused()};
    post(list);
    sw.doorbell();
    bench.write_ok(DHK_REG_DESC_BASE, OTHER_DESC_RING);
    bench.write_ok(DHK_REG_COMP_BASE, OTHER_COMP_RING);
    bench.write_ok(DHK_REG_DESC_SIZE, 1);
    TB_CHECK(bench.read(DHK_REG_DESC_BASE) == sw.desc_base && bench.read(DHK_REG_COMP_BASE) == sw.comp_base &&
                 bench.read(DHK_REG_DESC_SIZE) == sw.desc_log2,
             "%s: a ring register took a write behind the doorbell", what);
    finish_jobs(list, what);
  }

  // The engine is idle but a record has not been consumed.
  void ring_base_write_meets_unread_record() {
    const char* what = "ring_base_write_meets_unread_record";
    wait_idle();
    std::vector<Planned> list = {refused()};
    post(list);
    sw.doorbell();
    bench.wait_for([&] { return sw.comp_count() == uint16_t(list[0].number + 1); }, JOB_LIMIT, "the record");
    wait_idle();
    TB_CHECK(uint16_t(bench.read(DHK_REG_COMP_HEAD)) != sw.comp_count(), "%s: no unread record", what);
    bench.write_ok(DHK_REG_COMP_BASE, OTHER_COMP_RING);
    TB_CHECK(bench.read(DHK_REG_COMP_BASE) == sw.comp_base, "%s: COMP_BASE took a write with a record unread", what);
    finish_jobs(list, what);
    bench.write_ok(DHK_REG_COMP_BASE, OTHER_COMP_RING);
    TB_CHECK(bench.read(DHK_REG_COMP_BASE) == OTHER_COMP_RING, "%s: COMP_BASE ignores writes once consumed", what);
    bench.write_ok(DHK_REG_COMP_BASE, sw.comp_base);
  }

  // Software writes 1 to IRQ_STATUS in the cycle a record write response arrives. A refused
  // descriptor sets the causes first, and the time from its doorbell to its record gives the
  // time of the next one, because the engine is idle before each.
  void irq_clear_meets_record() {
    const char* what = "irq_clear_meets_record";
    const uint32_t causes = DHK_IRQ_DONE_MASK | DHK_IRQ_ERROR_MASK;
    wait_idle();
    sw.clear_irq();
    int64_t lead = 0;
    bool met = false;
    for (int attempt = 0; attempt < 5 && !met; ++attempt) {
      std::vector<Planned> setter = {refused()};
      post(setter);
      size_t from = ports.size();
      uint64_t doorbell = sw.doorbell();
      bench.wait_for([&] { return sw.comp_count() == uint16_t(setter[0].number + 1); }, JOB_LIMIT, "the record");
      uint32_t entry = sw.comp_entry(setter[0].number);
      if (attempt == 0) lead = int64_t(ports.first(from, PortEvent::B, entry, entry + DHK_COMP_BYTES) - doorbell);
      check_records(sw.collect(), setter, what);
      wait_idle();
      TB_CHECK(bench.read(DHK_REG_IRQ_STATUS) == causes, "%s: causes not set before the clear", what);

      std::vector<Planned> job = {refused()};
      post(job);
      from = ports.size();
      doorbell = sw.doorbell();
      uint64_t issue = uint64_t(int64_t(doorbell) + lead - int64_t(lite_latency));
      if (bench.cycle > issue) {
        TB_CHECK(false, "%s: the record comes too soon after the doorbell to time the clear", what);
        break;
      }
      while (bench.cycle < issue) bench.tick();
      bench.write(DHK_REG_IRQ_STATUS, causes);
      uint64_t accepted = bench.write_accept_cycle;
      bench.wait_for([&] { return sw.comp_count() == uint16_t(job[0].number + 1); }, JOB_LIMIT, "the record");
      entry = sw.comp_entry(job[0].number);
      uint64_t record = ports.first(from, PortEvent::B, entry, entry + DHK_COMP_BYTES);
      std::printf("%s: attempt %d, clear at cycle %lu, record response at %lu\n", what, attempt,
                  (unsigned long)accepted, (unsigned long)record);
      if (record && accepted == record) {
        met = true;
        uint32_t irq = bench.read(DHK_REG_IRQ_STATUS);
        TB_CHECK(irq == causes, "%s: IRQ_STATUS 0x%x after a clear in the cycle of the record, expected 0x%x", what,
                 irq, causes);
        TB_CHECK(bench.top->o_irq, "%s: o_irq low after a clear in the cycle of the record", what);
      } else if (record) {
        lead += int64_t(record) - int64_t(accepted);
      }
      check_records(sw.collect(), job, what);
      sw.clear_irq();
    }
    TB_CHECK(met, "%s: the clear never met the record write response in one cycle", what);
  }

  // A read of KEYBUS_TIMEOUT shown in the same cycle as a write to it. Which value such a read
  // returns is not stated yet. The case expects a read to return the register as it was in the
  // cycle the read was accepted, before a write accepted in that cycle takes effect.
  void register_read_meets_write() {
    const char* what = "register_read_meets_write";
    wait_idle();
    const uint32_t before = 0x111, after = 0x222;
    bench.write_ok(DHK_REG_KEYBUS_TIMEOUT, before);
    bench.lite->write_and_read(DHK_REG_KEYBUS_TIMEOUT, after, DHK_REG_KEYBUS_TIMEOUT);
    std::vector<tb::AxilResult> results;
    bench.wait_for(
        [&] {
          while (bench.lite->has_result()) results.push_back(bench.lite->pop_result());
          return results.size() == 2;
        },
        2000, "write and read responses");
    uint64_t written = bench.write_accept_cycle;
    uint64_t read = register_read_cycle;
    std::printf("%s: write accepted at cycle %lu, read at %lu\n", what, (unsigned long)written, (unsigned long)read);
    for (const auto& result : results) {
      TB_CHECK(result.resp == AXI_OKAY, "%s: %s answered %d", what, result.write ? "write" : "read", result.resp);
      if (result.write) continue;
      uint32_t expected = read <= written ? before : after;
      TB_CHECK(result.data == expected, "%s: read accepted %s the write returned 0x%x, expected 0x%x", what,
               read == written ? "in the cycle of" : read < written ? "before" : "after", result.data, expected);
    }
    TB_CHECK(bench.read(DHK_REG_KEYBUS_TIMEOUT) == after, "%s: the write was lost", what);
    bench.write_ok(DHK_REG_KEYBUS_TIMEOUT, DHK_KEYBUS_TIMEOUT_RESET);
  }

  // ABORT AGAINST QUEUED AND RUNNING JOBS
  // An IMPORT and a KEYGEN behind a running DECAPS are aborted before their checks, so their
  // slots keep the old keys.
  void abort_keeps_queued_slot_jobs() {
    const char* what = "abort_keeps_queued_slot_jobs";
    restore({2, 3});
    ModelKey other = model_key(SET, 0x3EE84);
    std::vector<Planned> list = {decaps_of(3, held[3], DHK_ST_ABORTED),
                                 import(2, SET, other.pair.dk, DHK_POLICY_MEMORY, DHK_ST_ABORTED),
                                 keygen(3, DHK_ST_ABORTED)};
    post(list);
    bench.mem->clear_written();
    size_t started = ports.size();
    sw.doorbell();
    wait_compute(list[0], started, "DECAPS in its compute phase");
    TB_CHECK(DHK_FIELD(sw.status(), STATUS_QUEUED) == 3 && sw.comp_count() == sw.comp_head,
             "%s: the three jobs are not queued at the abort", what);
    write_ctrl(DHK_CTRL_ABORT_MASK);
    finish_jobs(list, what);
    uint32_t status = sw.status();
    TB_CHECK((DHK_FIELD(status, STATUS_SLOT_VALID) & 0xC) == 0xC && (DHK_FIELD(status, STATUS_SLOT_POLICY) & 0x4),
             "%s: STATUS 0x%08x, slots 2 and 3 should keep their keys and slot 2 its policy", what, status);
    TB_CHECK(bench.mem->written_in(list[2].desc.out_addr, dhk::params(SET).ek_bytes) == 0,
             "%s: the queued KEYGEN wrote ek", what);
    std::vector<Planned> check = {decaps_of(3, held[3])};
    run(check, what);
    decaps_on_bus(2, what);
  }

  // A ZEROIZE aborted while still queued has not passed its checks, so its slot is kept.
  void abort_queued_zeroize() {
    const char* what = "abort_queued_zeroize";
    restore({2, 3});
    std::vector<Planned> list = {decaps_of(3, held[3], DHK_ST_ABORTED), zeroize(2, DHK_ST_ABORTED)};
    post(list);
    bench.mem->clear_written();
    size_t started = ports.size();
    sw.doorbell();
    wait_compute(list[0], started, "DECAPS in its compute phase");
    TB_CHECK(DHK_FIELD(sw.status(), STATUS_QUEUED) == 2, "%s: the ZEROIZE is not queued at the abort", what);
    write_ctrl(DHK_CTRL_ABORT_MASK);
    finish_jobs(list, what);
    bool kept = slot_is_valid(2);
    TB_CHECK(kept, "%s: slot 2 emptied by a ZEROIZE aborted while queued", what);
    if (kept) {
      decaps_on_bus(2, what);
    } else {
      forget(2);
    }
  }

  // Eight jobs are taken and a ninth is posted when the abort lands. The ninth and a job
  // posted after the abort run normally.
  void abort_meets_posted_and_new_descriptors() {
    const char* what = "abort_meets_posted_and_new_descriptors";
    restore({0, 3});
    wait_idle();
    sw.desc_log2 = 4;
    sw.comp_log2 = 4;
    sw.configure();
    std::vector<Planned> list = {decaps_of(3, held[3], DHK_ST_ABORTED)};
    for (int i = 0; i < 7; ++i) list.push_back(refused(DHK_ST_ABORTED));
    list.push_back(zeroize(0));
    post(list);
    bench.mem->clear_written();
    size_t issues_before = read_issues.size();
    sw.doorbell();
    bench.wait_for(
        [&] {
          return DHK_FIELD(sw.status(), STATUS_QUEUED) == 8 &&
                 uint16_t(bench.read(DHK_REG_DESC_HEAD)) == list[8].number;
        },
        3000, "eight descriptors taken");
    uint64_t abort = write_ctrl(DHK_CTRL_ABORT_MASK);
    Planned later = decaps_of(3, held[3]);
    later.number = sw.post(later.desc);
    sw.doorbell();
    list.push_back(later);
    finish_jobs(list, what);
    uint64_t ninth = issue_of(sw.desc_entry(list[8].number), issues_before);
    TB_CHECK(ninth > abort, "%s: the ninth descriptor was taken at cycle %lu, the abort took effect at %lu", what,
             (unsigned long)ninth, (unsigned long)abort);
    TB_CHECK(!slot_is_valid(0), "%s: slot 0 still valid after the ZEROIZE taken after the abort", what);
    forget(0);
    wait_idle();
    sw.desc_log2 = 3;
    sw.comp_log2 = 3;
    sw.configure();
  }

  // The abort lands while the descriptor read is in flight, so the job was taken and is aborted.
  void abort_during_descriptor_fetch() {
    const char* what = "abort_during_descriptor_fetch";
    restore({3});
    wait_idle();
    std::vector<Planned> list = {decaps_of(3, held[3], DHK_ST_ABORTED)};
    post(list);
    bench.mem->clear_written();
    uint32_t entry = sw.desc_entry(list[0].number);
    size_t issues_before = read_issues.size();
    size_t from = ports.size();
    sw.doorbell();
    bench.wait_for([&] { return issue_of(entry, issues_before) != 0; }, 200, "descriptor read issued");
    uint64_t abort = write_ctrl(DHK_CTRL_ABORT_MASK);
    finish_jobs(list, what);
    uint64_t issued = issue_of(entry, issues_before);
    uint64_t fetched = ports.first(from, PortEvent::R_LAST, entry, entry + DHK_DESC_BYTES);
    TB_CHECK(issued && issued < abort && fetched > abort,
             "%s: descriptor read issued at %lu and returned at %lu, abort at %lu, so the read was not in flight",
             what, (unsigned long)issued, (unsigned long)fetched, (unsigned long)abort);
  }

  // Whether a job taken after an abort sees the slots that the abort zeroizes is not stated
  // yet. The case expects it to, so the DECAPS finds its slot empty.
  void abort_mask_meets_later_decaps() {
    const char* what = "abort_mask_meets_later_decaps";
    restore({1});
    wait_idle();
    std::vector<Planned> list = {decaps_of(1, held[1], DHK_ST_SLOT_EMPTY)};
    post(list);
    bench.mem->clear_written();
    write_ctrl(DHK_CTRL_ABORT_MASK | (0x2u << DHK_CTRL_ZEROIZE_SHIFT));
    sw.doorbell();
    finish_jobs(list, what);
    TB_CHECK(!slot_is_valid(1), "%s: slot 1 still valid after the abort named it", what);
    forget(1);
  }

  // A second abort lands while the first is carried out. A descriptor taken between the two is
  // aborted by the second, and its zeroize mask is carried out.
  void second_abort_during_first() {
    const char* what = "second_abort_during_first";
    restore({0, 3});
    std::vector<Planned> list = {decaps_of(3, held[3], DHK_ST_ABORTED), refused(DHK_ST_ABORTED),
                                 refused(DHK_ST_ABORTED)};
    post(list);
    bench.mem->clear_written();
    size_t started = ports.size();
    sw.doorbell();
    wait_compute(list[0], started, "DECAPS in its compute phase");
    size_t from = ports.size();
    uint64_t first = write_ctrl(DHK_CTRL_ABORT_MASK);
    Planned between = refused(DHK_ST_ABORTED);
    between.number = sw.post(between.desc);
    size_t issues_before = read_issues.size();
    sw.doorbell();
    uint32_t entry = sw.desc_entry(between.number);
    bench.wait_for([&] { return issue_of(entry, issues_before) != 0; }, 400, "descriptor taken during the abort");
    uint64_t second = write_ctrl(DHK_CTRL_ABORT_MASK | (0x1u << DHK_CTRL_ZEROIZE_SHIFT));
    list.push_back(between);
    finish_jobs(list, what);
    TB_CHECK(records_between(from, first, second) == 0,
             "%s: the first abort had written records before the second landed", what);
    TB_CHECK(!slot_is_valid(0) && slot_is_valid(3), "%s: slot valid bits 0x%x, expected slot 0 empty and 3 kept",
             what, sw.slot_valid());
    forget(0);
  }

  // A soft reset lands while an abort is carried out. The abort ends first and writes its
  // records, then the soft reset clears the counts.
  void soft_reset_during_abort() {
    const char* what = "soft_reset_during_abort";
    restore({3});
    std::vector<Planned> list = {decaps_of(3, held[3], DHK_ST_ABORTED), refused(DHK_ST_ABORTED),
                                 refused(DHK_ST_ABORTED)};
    post(list);
    bench.mem->clear_written();
    sw.clear_irq();
    size_t started = ports.size();
    sw.doorbell();
    wait_compute(list[0], started, "DECAPS in its compute phase");
    size_t from = ports.size();
    uint64_t abort = write_ctrl(DHK_CTRL_ABORT_MASK);
    uint64_t soft = write_ctrl(DHK_CTRL_SOFT_RESET_MASK);
    wait_idle();
    TB_CHECK(records_between(from, abort, soft) == 0, "%s: the abort had written records before the soft reset",
             what);
    std::vector<Record> records;
    for (const auto& p : list) records.push_back(sw.record_at(p.number));
    check_records(records, list, what);
    uint32_t irq = bench.read(DHK_REG_IRQ_STATUS);
    TB_CHECK(irq == (DHK_IRQ_DONE_MASK | DHK_IRQ_ERROR_MASK), "%s: IRQ_STATUS 0x%x after ABORTED records", what, irq);
    for (uint32_t reg : {DHK_REG_DESC_TAIL, DHK_REG_DESC_HEAD, DHK_REG_COMP_HEAD, DHK_REG_COMP_COUNT}) {
      TB_CHECK(bench.read(reg) == 0, "%s: register 0x%03x not zero after the soft reset", what, reg);
    }
    after_soft_reset();
  }

  void abort_and_soft_reset_in_one_write() {
    const char* what = "abort_and_soft_reset_in_one_write";
    restore({3});
    std::vector<Planned> list = {decaps_of(3, held[3]), refused()};
    post(list);
    bench.mem->clear_written();
    sw.clear_irq();
    size_t started = ports.size();
    sw.doorbell();
    wait_compute(list[0], started, "DECAPS in its compute phase");
    size_t from = ports.size();
    write_ctrl(DHK_CTRL_ABORT_MASK | DHK_CTRL_SOFT_RESET_MASK);
    wait_idle();
    TB_CHECK(records_between(from, 0, ~uint64_t(0)) == 0, "%s: a record was written", what);
    TB_CHECK(bench.read(DHK_REG_IRQ_STATUS) == 0 && !bench.top->o_irq, "%s: an interrupt cause was set", what);
    for (uint32_t reg : {DHK_REG_DESC_TAIL, DHK_REG_DESC_HEAD, DHK_REG_COMP_HEAD, DHK_REG_COMP_COUNT}) {
      TB_CHECK(bench.read(reg) == 0, "%s: register 0x%03x not zero after the soft reset", what, reg);
    }
    TB_CHECK(bench.mem->written_in(list[0].desc.key_addr, DHK_K_BYTES) == 0, "%s: K written", what);
    TB_CHECK(slot_is_valid(3), "%s: slot 3 lost its key", what);
    after_soft_reset();
  }

  // DESC_TAIL and COMP_HEAD writes land while a soft reset waits for a slow memory.
  void doorbell_during_soft_reset() {
    const char* what = "doorbell_during_soft_reset";
    restore({3});
    wait_idle();
    bench.mem->config().latency = 400;
    std::vector<Planned> list = {decaps_of(3, held[3])};
    post(list);
    bench.mem->clear_written();
    size_t issues_before = read_issues.size();
    sw.doorbell();
    bench.wait_for([&] { return issue_of(list[0].desc.in_addr, issues_before) != 0; }, 2000, "load of c");
    uint64_t soft = write_ctrl(DHK_CTRL_SOFT_RESET_MASK);
    bench.write_ok(DHK_REG_DESC_TAIL, uint16_t(sw.tail + 3));
    bench.write_ok(DHK_REG_COMP_HEAD, 5);
    uint32_t status = sw.status();
    TB_CHECK(status & DHK_STATUS_BUSY_MASK, "%s: the soft reset ended before the writes, STATUS 0x%08x", what, status);
    wait_idle();
    for (uint32_t reg : {DHK_REG_DESC_TAIL, DHK_REG_DESC_HEAD, DHK_REG_COMP_HEAD, DHK_REG_COMP_COUNT}) {
      TB_CHECK(bench.read(reg) == 0, "%s: register 0x%03x is 0x%x after the soft reset", what, reg, bench.read(reg));
    }
    bench.ticks(500);
    bool fetched = false;
    for (size_t i = issues_before; i < read_issues.size(); ++i) {
      const Issue& issue = read_issues[i];
      bool ring = issue.addr >= sw.desc_base && issue.addr < sw.desc_base + (DHK_DESC_BYTES << sw.desc_log2);
      if (ring && issue.cycle > soft) fetched = true;
    }
    TB_CHECK(!fetched, "%s: a descriptor was fetched after the soft reset", what);
    bench.mem->config().latency = 100;
    after_soft_reset();
  }

  // The record write of a refused job fails with an IMPORT and a DECAPS queued behind it. They
  // get no record and the IMPORT never touches its slot.
  void fatal_meets_queued_jobs() {
    const char* what = "fatal_meets_queued_jobs";
    restore({1});
    wait_idle();
    ModelKey other = model_key(SET, 0x3EE85);
    std::vector<Planned> list = {refused(), import(1, SET, other.pair.dk, DHK_POLICY_MEMORY), decaps_of(1, held[1])};
    post(list);
    bench.mem->clear_written();
    sw.clear_irq();
    uint32_t entry = sw.comp_entry(list[0].number);
    bench.mem->write_error_rule = [entry](const tb::AxiTxn& txn) -> uint8_t {
      return txn.addr == entry ? AXI_SLVERR : 0;
    };
    sw.doorbell();
    bench.wait_for([&] { return (sw.status() & DHK_STATUS_FATAL_MASK) != 0; }, JOB_LIMIT, "FATAL");
    bench.ticks(2000);
    bench.mem->write_error_rule = nullptr;
    uint32_t status = sw.status();
    TB_CHECK(DHK_FIELD(status, STATUS_QUEUED) == 0 && sw.comp_count() == sw.comp_head,
             "%s: STATUS 0x%08x, COMP_COUNT %u, expected nothing queued and no record", what, status,
             sw.comp_count());
    TB_CHECK(bench.read(DHK_REG_IRQ_STATUS) == DHK_IRQ_FATAL_MASK, "%s: IRQ_STATUS not FATAL alone", what);
    TB_CHECK(bench.mem->written_in(list[2].desc.key_addr, DHK_K_BYTES) == 0, "%s: the queued DECAPS wrote K", what);
    TB_CHECK(slot_is_valid(1), "%s: slot 1 emptied by the IMPORT queued behind FATAL", what);

    // A doorbell in FATAL is recorded and takes nothing
    Planned late = refused();
    late.number = sw.post(late.desc);
    size_t issues_before = read_issues.size();
    sw.doorbell();
    bench.ticks(1000);
    TB_CHECK(uint16_t(bench.read(DHK_REG_DESC_TAIL)) == sw.tail &&
                 issue_of(sw.desc_entry(late.number), issues_before) == 0 && sw.comp_count() == sw.comp_head,
             "%s: a doorbell in FATAL was not recorded, or a descriptor was taken", what);
    write_ctrl(DHK_CTRL_SOFT_RESET_MASK);
    wait_idle();
    TB_CHECK((sw.status() & DHK_STATUS_FATAL_MASK) == 0, "%s: FATAL kept after the soft reset", what);
    after_soft_reset();
    std::vector<Planned> check = {decaps_of(1, held[1])};
    run(check, what);
  }

  // KEY BUS
  // The consumer raises i_kb_ready in the cycle that the CTRL write is accepted. The outcome
  // under a soft reset is not stated yet, and the case expects the transfer to stand as under
  // an abort, with no record.
  void keybus_transfer_meets(uint32_t ctrl, const char* what) {
    restore({2});
    wait_idle();
    bench.keybus->mode = Mode::NEVER;
    bool soft = ctrl & DHK_CTRL_SOFT_RESET_MASK;
    std::vector<Planned> list = {decaps_of(2, held[2], DHK_ST_ABORTED)};
    list[0].keybus = true;
    Bytes k = list[0].k;
    post(list);
    bench.mem->clear_written();
    sw.clear_irq();
    size_t offers_before = bench.keybus->offers().size();
    size_t from = ports.size();
    sw.doorbell();
    bench.wait_for([&] { return bench.keybus->offering(); }, JOB_LIMIT, "key-bus offer");
    uint64_t start = ports.last(from, PortEvent::KB_START);
    bench.keybus->ready_after = int(bench.cycle + lite_latency - start);
    bench.keybus->mode = Mode::AFTER;
    uint64_t accepted = write_ctrl(ctrl);
    if (soft) {
      wait_idle();
      TB_CHECK(records_between(from, 0, ~uint64_t(0)) == 0, "%s: a record was written", what);
      TB_CHECK(bench.read(DHK_REG_COMP_COUNT) == 0 && bench.read(DHK_REG_DESC_HEAD) == 0,
               "%s: counts not zero after the soft reset", what);
      TB_CHECK(bench.mem->written_in(list[0].desc.key_addr, DHK_K_BYTES) == 0, "%s: K written", what);
    } else {
      finish_jobs(list, what);
    }
    const auto& offers = bench.keybus->offers();
    TB_CHECK(offers.size() == offers_before + 1, "%s: %zu offers, expected one", what, offers.size() - offers_before);
    if (offers.size() == offers_before + 1) {
      const KeyOffer& offer = offers.back();
      TB_CHECK(offer.taken && offer.end == accepted + 1,
               "%s: offer taken %d ending at %lu, the CTRL write took effect at %lu, so they did not meet", what,
               offer.taken, (unsigned long)offer.end, (unsigned long)accepted);
      TB_CHECK(offer.key == k && offer.tag == list[0].desc.tag, "%s: the transferred K or tag differs from the model",
               what);
    }
    bench.keybus->mode = Mode::ALWAYS;
    TB_CHECK(slot_is_valid(2), "%s: slot 2 lost its key", what);
    if (soft) after_soft_reset();
  }

  // KEYBUS_TIMEOUT written during an offer applies from the next offer.
  void keybus_timeout_written_during_offer() {
    const char* what = "keybus_timeout_written_during_offer";
    restore({2});
    wait_idle();
    bench.keybus->mode = Mode::NEVER;
    bench.write_ok(DHK_REG_KEYBUS_TIMEOUT, 200);
    std::vector<Planned> list = {decaps_of(2, held[2], DHK_ST_KEYBUS_TIMEOUT)};
    list[0].keybus = true;
    post(list);
    bench.mem->clear_written();
    sw.doorbell();
    bench.wait_for([&] { return bench.keybus->offering(); }, JOB_LIMIT, "key-bus offer");
    bench.ticks(20);
    bench.write_ok(DHK_REG_KEYBUS_TIMEOUT, 40);
    finish_jobs(list, what);
    TB_CHECK(bench.keybus->offers().back().end - bench.keybus->offers().back().start == 200,
             "%s: the offer lasted %lu cycles, KEYBUS_TIMEOUT was 200 when it started", what,
             (unsigned long)(bench.keybus->offers().back().end - bench.keybus->offers().back().start));

    std::vector<Planned> next = {decaps_of(2, held[2], DHK_ST_KEYBUS_TIMEOUT)};
    next[0].keybus = true;
    run(next, what);
    TB_CHECK(bench.keybus->offers().back().end - bench.keybus->offers().back().start == 40,
             "%s: the next offer lasted %lu cycles, expected the 40 written during the previous one", what,
             (unsigned long)(bench.keybus->offers().back().end - bench.keybus->offers().back().start));
  }

  // Which value an offer uses when KEYBUS_TIMEOUT is written in its first cycle is not stated
  // yet. The case expects the write to apply from the next offer, as for any later write.
  // A first DECAPS gives the time from doorbell to offer, which is the same for the second.
  void keybus_timeout_written_at_offer_start() {
    const char* what = "keybus_timeout_written_at_offer_start";
    restore({2});
    wait_idle();
    size_t lead_from = ports.size();
    bench.keybus->mode = Mode::ALWAYS;
    Planned first = decaps_of(2, held[2]);
    first.keybus = true;
    std::vector<Planned> measured = {first};
    post(measured);
    uint64_t lead_doorbell = sw.doorbell();
    finish_jobs(measured, what);
    uint64_t offer_lead = ports.first(lead_from, PortEvent::KB_START) - lead_doorbell;
    wait_idle();
    bench.keybus->mode = Mode::NEVER;
    bench.write_ok(DHK_REG_KEYBUS_TIMEOUT, 200);
    std::vector<Planned> list = {decaps_of(2, held[2], DHK_ST_KEYBUS_TIMEOUT)};
    list[0].keybus = true;
    post(list);
    bench.mem->clear_written();
    size_t from = ports.size();
    uint64_t doorbell = sw.doorbell();
    uint64_t issue = doorbell + offer_lead - lite_latency;
    while (bench.cycle < issue) bench.tick();
    bench.write_ok(DHK_REG_KEYBUS_TIMEOUT, 40);
    uint64_t accepted = bench.write_accept_cycle;
    finish_jobs(list, what);
    uint64_t start = ports.last(from, PortEvent::KB_START);
    TB_CHECK(start == accepted, "%s: the offer started at %lu and the write took effect at %lu, so they did not meet",
             what, (unsigned long)start, (unsigned long)accepted);
    uint64_t length = bench.keybus->offers().back().end - bench.keybus->offers().back().start;
    TB_CHECK(length == 200, "%s: the offer lasted %lu cycles, expected 200", what, (unsigned long)length);
    bench.write_ok(DHK_REG_KEYBUS_TIMEOUT, DHK_KEYBUS_TIMEOUT_RESET);
    bench.keybus->mode = Mode::ALWAYS;
  }

  // A descriptor fetch behind the offering job gets an error response, so the engine enters
  // FATAL. The offer is withdrawn and no record is written.
  void keybus_offer_meets_fatal() {
    const char* what = "keybus_offer_meets_fatal";
    restore({2});
    wait_idle();
    bench.keybus->mode = Mode::NEVER;
    std::vector<Planned> list = {decaps_of(2, held[2])};
    list[0].keybus = true;
    post(list);
    bench.mem->clear_written();
    sw.clear_irq();
    size_t offers_before = bench.keybus->offers().size();
    sw.doorbell();
    bench.wait_for([&] { return bench.keybus->offering(); }, JOB_LIMIT, "key-bus offer");
    Planned bad = refused();
    bad.number = sw.post(bad.desc);
    uint32_t entry = sw.desc_entry(bad.number);
    bench.mem->read_error_rule = [entry](const tb::AxiTxn& txn) -> uint8_t {
      return txn.addr == entry ? AXI_SLVERR : 0;
    };
    sw.doorbell();
    bench.wait_for([&] { return (sw.status() & DHK_STATUS_FATAL_MASK) != 0; }, 2000, "FATAL");
    bench.wait_for([&] { return !bench.keybus->offering(); }, 200, "withdrawal of the offer");
    bench.ticks(500);
    bench.mem->read_error_rule = nullptr;
    const auto& offers = bench.keybus->offers();
    TB_CHECK(offers.size() == offers_before + 1 && !offers.back().taken, "%s: offer not withdrawn", what);
    TB_CHECK(sw.comp_count() == sw.comp_head && DHK_FIELD(sw.status(), STATUS_QUEUED) == 0,
             "%s: a record was written or jobs stay queued in FATAL", what);
    TB_CHECK(bench.read(DHK_REG_IRQ_STATUS) == DHK_IRQ_FATAL_MASK, "%s: IRQ_STATUS not FATAL alone", what);
    TB_CHECK(uint16_t(bench.read(DHK_REG_DESC_HEAD)) == bad.number, "%s: DESC_HEAD passed the failed fetch", what);
    TB_CHECK(bench.mem->written_in(list[0].desc.key_addr, DHK_K_BYTES) == 0, "%s: K written", what);
    TB_CHECK(slot_is_valid(2), "%s: slot 2 lost its key", what);
    write_ctrl(DHK_CTRL_SOFT_RESET_MASK);
    wait_idle();
    after_soft_reset();
    bench.keybus->mode = Mode::ALWAYS;
    decaps_on_bus(2, what);
  }

  // KEYBUS_LOCK is set with one DECAPS past its checks and another queued behind it.
  void keybus_lock_meets_queued_decaps() {
    const char* what = "keybus_lock_meets_queued_decaps";
    restore({1});
    wait_idle();
    bench.keybus->mode = Mode::ALWAYS;
    std::vector<Planned> list = {decaps_of(1, held[1]), decaps_of(1, held[1])};
    list[1].keybus = true;
    post(list);
    bench.mem->clear_written();
    size_t offers_before = bench.keybus->offers().size();
    size_t from = ports.size();
    sw.doorbell();
    wait_compute(list[0], from, "first DECAPS in its compute phase");
    bench.write_ok(DHK_REG_KEYBUS_LOCK, 1);
    uint64_t lock = bench.write_accept_cycle;
    TB_CHECK(records_between(from, 0, lock) == 0, "%s: the first record was written before the lock", what);
    finish_jobs(list, what);
    const auto& offers = bench.keybus->offers();
    for (size_t i = offers_before; i < offers.size(); ++i) {
      std::printf("%s: offer of tag 0x%04x, taken %d, K %s\n", what, offers[i].tag, offers[i].taken,
                  offers[i].key == list[0].k   ? "of the first job"
                  : offers[i].key == list[1].k ? "of the second job"
                                               : "of neither job");
    }
    Bytes first_k = bench.mem->read_bytes(list[0].desc.key_addr, DHK_K_BYTES);
    std::printf("%s: key_addr of the first job holds %s (bytes 0 to 3: %02x %02x %02x %02x)\n", what,
                first_k == list[0].k ? "its K" : first_k == list[1].k ? "the second job's K" : "neither K",
                first_k[0], first_k[1], first_k[2], first_k[3]);
    TB_CHECK(offers.size() == offers_before + 1, "%s: %zu offers, expected one for the second job", what,
             offers.size() - offers_before);
    if (offers.size() == offers_before + 1) {
      TB_CHECK(offers.back().tag == list[1].desc.tag && offers.back().taken && offers.back().key == list[1].k,
               "%s: offer of tag 0x%04x, expected the second job's K with tag 0x%04x", what, offers.back().tag,
               list[1].desc.tag);
    }
    TB_CHECK((DHK_FIELD(sw.status(), STATUS_SLOT_POLICY) & 0x2) == 0, "%s: the lock changed the stored policy", what);
  }

  // i_rst_n while K is offered. The offer is withdrawn and no record is written.
  void keybus_offer_meets_rst_n() {
    const char* what = "keybus_offer_meets_rst_n";
    restore({2});
    wait_idle();
    bench.keybus->mode = Mode::NEVER;
    std::vector<Planned> list = {decaps_of(2, held[2])};
    post(list);
    bench.mem->clear_written();
    sw.clear_irq();
    size_t offers_before = bench.keybus->offers().size();
    sw.doorbell();
    bench.wait_for([&] { return bench.keybus->offering(); }, JOB_LIMIT, "key-bus offer");
    bench.ticks(10);
    bench.reset(8);
    ports.reset();
    sw.wait_sweep();
    const auto& offers = bench.keybus->offers();
    TB_CHECK(offers.size() == offers_before + 1 && !offers.back().taken && offers.back().tag == list[0].desc.tag,
             "%s: offer not withdrawn by i_rst_n", what);
    TB_CHECK(bench.mem->written_in(list[0].desc.key_addr, DHK_K_BYTES) == 0, "%s: K written", what);
    TB_CHECK(bench.read(DHK_REG_KEYBUS_LOCK) == 0 && sw.slot_valid() == 0 && bench.read(DHK_REG_COMP_COUNT) == 0,
             "%s: lock, slots or counts not at reset values", what);
    for (int s = 0; s < 4; ++s) forget(s);
    bench.keybus->mode = Mode::ALWAYS;
    sw.forget_counts();
    sw.configure();
  }
};

}  // namespace

TOP_TEST(top_meet) {
  MeetTest test(argc, argv);
  Bench& bench = test.bench;
  struct Case {
    const char* name;
    std::function<void()> run;
  };
  // The lock case runs last in its part, because only i_rst_n clears the lock.
  std::vector<Case> cases = {
      {"decaps_queued_around_import", [&] { test.decaps_queued_around_import(); }},
      {"decaps_behind_failed_import", [&] { test.decaps_behind_failed_import(); }},
      {"decaps_around_zeroize", [&] { test.decaps_around_zeroize(); }},
      {"decaps_behind_import_other_set", [&] { test.decaps_behind_import_other_set(); }},
      {"decaps_behind_keygen", [&] { test.decaps_behind_keygen(); }},
      {"decaps_behind_failed_keygen", [&] { test.decaps_behind_failed_keygen(); }},
      {"output_read_by_later_job", [&] { test.output_read_by_later_job(); }},
      {"encaps_input_is_output", [&] { test.encaps_input_is_output(); }},
      {"encaps_key_inside_c", [&] { test.encaps_key_inside_c(); }},
      {"decaps_key_over_input", [&] { test.decaps_key_over_input(); }},
      {"two_jobs_write_one_key_address", [&] { test.two_jobs_write_one_key_address(); }},
      {"descriptor_entry_behind_tail", [&] { test.descriptor_entry_behind_tail(); }},
      {"descriptor_ring_of_one", [&] { test.descriptor_ring_of_one(); }},
      {"descriptor_ring_wrap_full_queue", [&] { test.descriptor_ring_wrap_full_queue(); }},
      {"completion_ring_of_one", [&] { test.completion_ring_of_one(); }},
      {"ring_base_write_meets_doorbell", [&] { test.ring_base_write_meets_doorbell(); }},
      {"ring_base_write_meets_unread_record", [&] { test.ring_base_write_meets_unread_record(); }},
      {"irq_clear_meets_record", [&] { test.irq_clear_meets_record(); }},
      {"register_read_meets_write", [&] { test.register_read_meets_write(); }},
      {"abort_keeps_queued_slot_jobs", [&] { test.abort_keeps_queued_slot_jobs(); }},
      {"abort_queued_zeroize", [&] { test.abort_queued_zeroize(); }},
      {"abort_meets_posted_and_new_descriptors", [&] { test.abort_meets_posted_and_new_descriptors(); }},
      {"abort_during_descriptor_fetch", [&] { test.abort_during_descriptor_fetch(); }},
      {"abort_mask_meets_later_decaps", [&] { test.abort_mask_meets_later_decaps(); }},
      {"second_abort_during_first", [&] { test.second_abort_during_first(); }},
      {"soft_reset_during_abort", [&] { test.soft_reset_during_abort(); }},
      {"abort_and_soft_reset_in_one_write", [&] { test.abort_and_soft_reset_in_one_write(); }},
      {"doorbell_during_soft_reset", [&] { test.doorbell_during_soft_reset(); }},
      {"fatal_meets_queued_jobs", [&] { test.fatal_meets_queued_jobs(); }},
      {"keybus_transfer_meets_abort",
       [&] { test.keybus_transfer_meets(DHK_CTRL_ABORT_MASK, "keybus_transfer_meets_abort"); }},
      {"keybus_transfer_meets_soft_reset",
       [&] { test.keybus_transfer_meets(DHK_CTRL_SOFT_RESET_MASK, "keybus_transfer_meets_soft_reset"); }},
      {"keybus_timeout_written_during_offer", [&] { test.keybus_timeout_written_during_offer(); }},
      {"keybus_timeout_written_at_offer_start", [&] { test.keybus_timeout_written_at_offer_start(); }},
      {"keybus_offer_meets_fatal", [&] { test.keybus_offer_meets_fatal(); }},
      {"keybus_offer_meets_rst_n", [&] { test.keybus_offer_meets_rst_n(); }},
      {"keybus_lock_meets_queued_decaps", [&] { test.keybus_lock_meets_queued_decaps(); }},
  };

  cases = select_cases(cases, argc, argv, [](const Case& c) { return std::string(c.name); });
  std::vector<std::string> names;
  for (const Case& c : cases) names.push_back(c.name);
  bench.plan(names);

  test.start();
  for (const Case& c : cases) {
    bench.begin_case(c.name);
    c.run();
  }
  return bench.finish();
}
