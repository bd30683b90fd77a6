#include <sys/types.h>
#include <sys/wait.h>
#include <unistd.h>

#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <map>
#include <string>
#include <vector>

#include "../top_bench.h"
#include "../top_entropy.h"
#include "../top_jobs.h"
#include "../top_keys.h"
#include "../top_keyslot.h"
#include "../top_ops.h"
#include "../top_probe.h"
#include "../top_software.h"
#include "verilated_cov.h"

namespace {

using namespace top;

constexpr uint64_t WATCHDOG = 40000000;
constexpr uint64_t JOB_LIMIT = 100000;
constexpr uint64_t STOP_LIMIT = 20000;  // cycles from the stop to its records or to BUSY low
constexpr int BEFORE_OFFER = 16;        // first stop, cycles ahead of the offer
constexpr int NEXT_JOB_FROM = -1;       // stops from O-1 on are followed by a DECAPS
constexpr int QUEUED_SLOT = 3;          // empty, so the queued DECAPS ends in SLOT_EMPTY
constexpr uint8_t K_FILL = 0x3C;
constexpr uint8_t OUT_FILL = 0xA5;

enum class Op { ENCAPS, DECAPS };
enum class Stop { ABORT, SOFT_RESET };

struct Sweep {
  Op op;
  int pset;

  std::string name() const { return std::string(op == Op::ENCAPS ? "encaps" : "decaps") + size_name(pset); }
};

// Stop cycle T relative to O, the first cycle of the offer in the unstopped run
std::string point_name(const Sweep& sweep, Stop stop, long offset) {
  char text[16];
  std::snprintf(text, sizeof text, "_O%+ld", offset);
  return sweep.name() + (stop == Stop::ABORT ? "_abort" : "_soft_reset") + text;
}

struct Job {
  Descriptor desc;
  uint16_t number = 0;
  Bytes peer_ek;  // ENCAPS
  Bytes c;        // DECAPS input, or the model's c of an ENCAPS once m is known
  Bytes k;        // model K, for an ENCAPS once m is known
  uint32_t c_bytes = 0;
  long words = 0;  // entropy words of the job
};

// State at the doorbell, shared by the unstopped run and every stopped one
struct Start {
  std::array<SlotImage, KEYSLOTS> slots;
  uint32_t slot_policy = 0;
  size_t words = 0;
  size_t bursts = 0;
  size_t offers = 0;
  uint16_t comp_head = 0;
  long memory_errors = 0, lite_errors = 0, keybus_errors = 0, port_errors = 0;
};

// Cycles from the doorbell of the unstopped run
struct Profile {
  uint64_t doorbell = 0;  // absolute, to check that the runs line up
  uint64_t offer = 0;     // O
  uint64_t record = 0;    // first AWVALID of the record of the first job
  int passed = 0;
};

// AXI4 WRITE ADDRESSES
struct Burst {
  uint32_t addr = 0;
  int beats = 0;
  uint64_t valid_cycle = 0;
};

class AddressWatch {
 public:
  explicit AddressWatch(Bench& bench) : bench_(bench) {
    bench.monitors.push_back([this] { sample(); });
  }

  std::vector<Burst> bursts;
  uint64_t lite_aw_cycle = 0, lite_w_cycle = 0;

  const Burst* first_at(size_t from, uint32_t addr) const {
    for (size_t i = from; i < bursts.size(); ++i) {
      if (bursts[i].addr == addr) return &bursts[i];
    }
    return nullptr;
  }

 private:
  void sample() {
    Vdhk_top* top = bench_.top;
    if (!top->i_rst_n) return;
    if (top->o_axi_awvalid && !waiting_) bursts.push_back({top->o_axi_awaddr, int(top->o_axi_awlen) + 1, bench_.cycle});
    waiting_ = top->o_axi_awvalid && !top->i_axi_awready;
    if (top->i_axil_awvalid && top->o_axil_awready) lite_aw_cycle = bench_.cycle;
    if (top->i_axil_wvalid && top->o_axil_wready) lite_w_cycle = bench_.cycle;
  }

  Bench& bench_;
  bool waiting_ = false;
};

// COVERAGE OF THE CHILDREN
// A forked child would take its counts with it. Each child starts from zero and writes its
// own counts, which the parent reads back and adds to the test's file after its own write.
// The coverage report sums the lines of one point wherever they stand. A child keeps only the
// cover properties, because writing every line point from each child would add about half
// again to the CPU time of the test.
class ChildCoverage {
 public:
  explicit ChildCoverage(VerilatedContext* context) : context_(context) {
    if (const char* path = std::getenv("DHK_COVERAGE_FILE")) path_ = path;
  }

  void child_start() {
    if (path_.empty()) return;
    context_->coveragep()->clearNonMatch("dv/coverage/");
    context_->coveragep()->zero();
  }

  void child_end() {
    if (!path_.empty()) context_->coveragep()->write(child_path());
  }

  // In the parent once the child has ended
  bool collect() {
    if (path_.empty()) return true;
    std::ifstream in(child_path());
    if (!in) return false;
    std::string line;
    while (std::getline(in, line)) {
      if (line.compare(0, 3, "C '") != 0) continue;
      size_t quote = line.rfind('\'');
      if (quote == std::string::npos || quote < 3) return false;
      unsigned long long count = std::strtoull(line.c_str() + quote + 1, nullptr, 10);
      if (count) totals_[line.substr(0, quote + 1)] += count;
    }
    in.close();
    std::remove(child_path().c_str());
    return true;
  }

  // After the test has written its own counts
  void append() const {
    if (path_.empty()) return;
    std::ofstream out(path_, std::ios::app);
    for (const auto& point : totals_) out << point.first << ' ' << point.second << '\n';
  }

 private:
  std::string child_path() const { return path_ + ".child"; }

  VerilatedContext* context_;
  std::string path_;
  std::map<std::string, unsigned long long> totals_;
};

class KbstopTest {
 public:
  KbstopTest(int argc, char** argv)
      : bench("top_kbstop", argc, argv, WATCHDOG),
        tb_checks(bench.tb_checks),
        sw(bench),
        jobs(bench, sw),
        watch(bench),
        signals(bench.context()),
        stores(signals),
        coverage(bench.context()) {
    for (int pset = 0; pset < 3; ++pset) {
      home[size_t(pset)] = model_key(pset, 0x7C00 + uint64_t(pset));
      peer[size_t(pset)] = model_key(pset, 0x7C10 + uint64_t(pset));
    }
  }

  Bench bench;
  long& tb_checks;
  Software sw;
  Jobs jobs;
  AddressWatch watch;
  Signals signals;
  KeyslotImage stores;
  ChildCoverage coverage;
  std::array<ModelKey, 3> home;  // slot i holds the key of set i, under the key-bus policy
  std::array<ModelKey, 3> peer;  // ek of the ENCAPS jobs
  uint64_t lite_latency = 0;
  int sweep_index = 0;

  // Every ready is held high and the memory answers 100 cycles after each burst, so the
  // cycle counts from the doorbell repeat exactly. The consumer takes every offer in its
  // first cycle.
  void start() {
    bench.begin_case("import");
    bench.mem->config().latency = 100;
    bench.mem->config().ready_percent = 100;
    bench.mem->config().valid_percent = 100;
    bench.lite->ready_percent = 100;
    bench.random_write_order = false;
    bench.entropy->valid_percent = 100;
    bench.keybus->mode = KeyBusSink::Mode::ALWAYS;
    sw.power_up_and_configure();
    lite_latency = sw.write_latency();
    std::printf("register write accepted %lu cycles after it is shown\n", (unsigned long)lite_latency);
    TB_CHECK(stores.found(), "keyslot stores not found among the public signals");
    for (int pset = 0; pset < 3; ++pset) jobs.import_ok(pset, pset, home[size_t(pset)].pair.dk, DHK_POLICY_KEYBUS);
    wait_settled();
    for (int pset = 0; pset < 3; ++pset) {
      std::string why = slot_matches_key(stores.slot(pset), home[size_t(pset)]);
      TB_CHECK(why.empty(), "slot %d after its IMPORT: %s", pset, why.c_str());
    }
    uint32_t status = sw.status();
    TB_CHECK(DHK_FIELD(status, STATUS_SLOT_VALID) == 7u && DHK_FIELD(status, STATUS_SLOT_POLICY) == 7u,
             "STATUS 0x%08x after the key-bus IMPORTs", status);
  }

  void wait_settled() {
    bench.wait_for([&] { return (sw.status() & DHK_STATUS_BUSY_MASK) == 0 && !stores.zeroize_busy(); }, 20000,
                   "engine idle");
    bench.ticks(4);
  }

  // JOBS
  // Two jobs are posted with one doorbell. The first, of the sweep's program, is the one the
  // stop meets. The second is a DECAPS of the empty slot, still queued at the stop, which
  // ends at its descriptor checks when it runs. A DECAPS takes the key-bus policy from its
  // slot, an ENCAPS from its descriptor.
  Job make_job(const Sweep& sweep, int which) {
    Job job;
    Descriptor& d = job.desc;
    const dhk::Params p = dhk::params(sweep.pset);
    uint32_t area = 0x10000u * uint32_t(sweep_index) + 0x4000u * uint32_t(which);
    d.pset = uint32_t(sweep.pset);
    d.tag = uint16_t(0x7C00 + jobs.next_tag());
    d.key_addr = K_AREA + 0x60000u + 0x100u * uint32_t(2 * sweep_index + which);
    job.c_bytes = uint32_t(p.ct_bytes);
    if (which == 1) {
      d.opcode = DHK_OP_DECAPS;
      d.slot = QUEUED_SLOT;
      d.in_addr = CT_AREA + 0x60000u + area;
      bench.mem->write_bytes(d.in_addr, Bytes(job.c_bytes, OUT_FILL));
    } else if (sweep.op == Op::DECAPS) {
      d.opcode = DHK_OP_DECAPS;
      d.policy = DHK_POLICY_MEMORY;
      d.slot = uint32_t(sweep.pset);
      dhk::EncapsResult encapsulated = jobs.encaps_fresh(sweep.pset, home[size_t(sweep.pset)]);
      job.c = encapsulated.c;
      job.k = encapsulated.K;
      d.in_addr = CT_AREA + 0x60000u + area;
      bench.mem->write_bytes(d.in_addr, job.c);
      job.words = long(RESEED_WORDS);
    } else {
      d.opcode = DHK_OP_ENCAPS;
      d.policy = DHK_POLICY_KEYBUS;
      d.slot = 0;
      job.peer_ek = peer[size_t(sweep.pset)].pair.ek;
      d.in_addr = DK_AREA + 0x60000u + area;
      d.out_addr = OUT_AREA + 0x60000u + area;
      bench.mem->write_bytes(d.in_addr, job.peer_ek);
      bench.mem->write_bytes(d.out_addr, Bytes(job.c_bytes, OUT_FILL));
      job.words = long(seed_job_words(1));
    }
    bench.mem->write_bytes(d.key_addr, Bytes(32, K_FILL));
    return job;
  }

  // The model's c and K of an ENCAPS, from the m it took from the entropy port
  void encaps_model(std::array<Job, 2>& pair, const Start& at, int count) {
    size_t first = at.words;
    for (int i = 0; i < count; ++i) {
      Job& job = pair[size_t(i)];
      if (job.desc.opcode != DHK_OP_ENCAPS) continue;
      Bytes m = draw_seeds(bench.entropy->taken(), first, 1).seeds[0];
      dhk::EncapsResult expected = dhk::mlkem_encaps(int(job.desc.pset), job.peer_ek, m.data());
      job.c = expected.c;
      job.k = expected.K;
      first += size_t(job.words);
    }
  }

  Start snapshot() {
    Start at;
    at.slots = stores.all();
    at.slot_policy = DHK_FIELD(sw.status(), STATUS_SLOT_POLICY);
    at.words = bench.entropy->taken().size();
    at.bursts = watch.bursts.size();
    at.offers = bench.keybus->offers().size();
    at.comp_head = sw.comp_head;
    at.memory_errors = bench.mem->protocol_errors();
    at.lite_errors = bench.lite->protocol_errors();
    at.keybus_errors = bench.keybus->protocol_errors();
    at.port_errors = bench.port_errors;
    return at;
  }

  bool in_ring(uint32_t addr) const {
    return addr >= sw.comp_base && addr < sw.comp_base + (DHK_COMP_BYTES << sw.comp_log2);
  }

  void check_offer(const char* what, const KeyOffer& offer, const Job& job, uint64_t start) {
    TB_CHECK(offer.start == start && offer.taken && offer.end == offer.start + 1,
             "%s: offer of tag 0x%x from cycle %lu to %lu, taken %d, expected a transfer in cycle %lu", what, offer.tag,
             (unsigned long)offer.start, (unsigned long)offer.end, offer.taken, (unsigned long)start);
    TB_CHECK(offer.tag == job.desc.tag && offer.key == job.k, "%s: offer tag 0x%x (job 0x%x), K %s the model", what,
             offer.tag, job.desc.tag, offer.key == job.k ? "matches" : "differs from");
  }

  // CHECKS SHARED BY EVERY RUN
  // Port rules, the write bursts, the K buffers, c, the entropy count and the slots. `stop`
  // is the cycle the stop took effect, or 0 for the unstopped run.
  void check_run(const char* what, const Sweep& sweep, const std::array<Job, 2>& pair, const Start& at,
                 uint64_t stop, Stop kind) {
    TB_CHECK(bench.mem->protocol_errors() == at.memory_errors, "%s: AXI4 memory model saw %ld protocol errors", what,
             bench.mem->protocol_errors() - at.memory_errors);
    TB_CHECK(bench.lite->protocol_errors() == at.lite_errors, "%s: AXI4-Lite driver saw protocol errors", what);
    TB_CHECK(bench.keybus->protocol_errors() == at.keybus_errors, "%s: key-bus sink saw %ld protocol errors", what,
             bench.keybus->protocol_errors() - at.keybus_errors);
    TB_CHECK(bench.port_errors == at.port_errors, "%s: port monitor saw %ld errors", what,
             bench.port_errors - at.port_errors);
    TB_CHECK(!bench.keybus->offering(), "%s: key-bus offer still open", what);

    // Records and c only, c never after the stop and no record after a soft reset
    for (size_t i = at.bursts; i < watch.bursts.size(); ++i) {
      const Burst& burst = watch.bursts[i];
      bool ring = in_ring(burst.addr) && burst.beats == 1;
      bool output = false;
      for (const Job& job : pair) {
        output = output || (job.desc.opcode == DHK_OP_ENCAPS && burst.addr >= job.desc.out_addr &&
                            burst.addr + 16u * uint32_t(burst.beats) <= job.desc.out_addr + job.c_bytes);
      }
      TB_CHECK(ring || output, "%s: write burst at 0x%08x of %d beats", what, burst.addr, burst.beats);
      if (stop && output) {
        TB_CHECK(burst.valid_cycle <= stop, "%s: c burst at 0x%08x issued %ld cycles after the stop took effect", what,
                 burst.addr, long(burst.valid_cycle) - long(stop));
      }
      if (stop && ring && kind == Stop::SOFT_RESET) {
        TB_CHECK(false, "%s: record burst at 0x%08x after the soft reset", what, burst.addr);
      }
    }
    for (const Job& job : pair) {
      TB_CHECK(bench.mem->written_in(job.desc.key_addr, 32) == 0 &&
                   bench.mem->read_bytes(job.desc.key_addr, 32) == Bytes(32, K_FILL),
               "%s: K buffer of tag 0x%x written under the key-bus policy", what, job.desc.tag);
    }

    // c of an ENCAPS, written whole before its offer
    if (sweep.op == Op::ENCAPS) {
      const Job& first = pair[0];
      TB_CHECK(bench.mem->read_bytes(first.desc.out_addr, first.c_bytes) == first.c, "%s: c differs from the model",
               what);
    }

    // The queued job takes no entropy, whether it runs or is aborted
    long taken = long(bench.entropy->taken().size() - at.words);
    TB_CHECK(taken == pair[0].words, "%s: %ld entropy words taken, expected %ld", what, taken, pair[0].words);

    // A DECAPS refreshes its slot and keeps it, the other slots keep every word
    std::array<SlotImage, KEYSLOTS> after = stores.all();
    uint32_t status = sw.status();
    uint32_t valid_bits = DHK_FIELD(status, STATUS_SLOT_VALID);
    for (int s = 0; s < KEYSLOTS; ++s) {
      bool refreshed = sweep.op == Op::DECAPS && s == sweep.pset;
      std::string why = slot_same(at.slots[size_t(s)], after[size_t(s)], refreshed);
      TB_CHECK(why.empty(), "%s: slot %d: %s", what, s, why.c_str());
      TB_CHECK(((valid_bits >> s) & 1u) == uint32_t(after[size_t(s)].valid),
               "%s: STATUS.SLOT_VALID bit %d differs from the slot", what, s);
    }
    TB_CHECK(valid_bits == 7u && DHK_FIELD(status, STATUS_SLOT_POLICY) == at.slot_policy,
             "%s: STATUS 0x%08x, slots 0 to 2 valid under the key-bus policy expected", what, status);
    if (sweep.op == Op::DECAPS) {
      std::string why = slot_matches_key(after[size_t(sweep.pset)], home[size_t(sweep.pset)]);
      TB_CHECK(why.empty(), "%s: slot %d against its key: %s", what, sweep.pset, why.c_str());
    }
  }

  void check_record(const char* what, const Record& r, const Job& job, uint32_t status) {
    TB_CHECK(r.status == status, "%s: record %u status %s, expected %s", what, job.number, status_name(r.status),
             status_name(status));
    TB_CHECK(r.seq == job.number && r.tag == job.desc.tag && r.opcode == job.desc.opcode && r.slot == job.desc.slot &&
                 r.reserved_zero,
             "%s: record fields seq %u tag 0x%x opcode %u slot %u", what, r.seq, r.tag, r.opcode, r.slot);
  }

  // UNSTOPPED RUN
  // Both jobs to their records. Gives O, the first cycle of the offer of the first job, and
  // the first AWVALID of its record, in cycles from the doorbell.
  Profile finish_unstopped(const char* what, const Sweep& sweep, std::array<Job, 2>& pair, const Start& at,
                           uint64_t doorbell, const Profile* expected) {
    Profile prof;
    prof.doorbell = doorbell;
    bool ended = sw.wait_irq(JOB_LIMIT, "interrupt after the first job");
    bench.wait_for([&] { return sw.comp_count() == uint16_t(at.comp_head + 2); }, JOB_LIMIT,
                   "record of the second job");
    bench.ticks(2);
    uint32_t irq = bench.read(DHK_REG_IRQ_STATUS);
    std::vector<Record> records = sw.collect();
    sw.clear_irq();
    wait_settled();
    TB_CHECK(ended && records.size() == 2, "%s: %zu records, expected two", what, records.size());
    if (records.size() == 2) {
      check_record(what, records[0], pair[0], DHK_ST_OK);
      check_record(what, records[1], pair[1], DHK_ST_SLOT_EMPTY);
    }
    uint32_t want_irq = DHK_IRQ_DONE_MASK | DHK_IRQ_ERROR_MASK;
    TB_CHECK(irq == want_irq, "%s: IRQ_STATUS 0x%x, expected 0x%x", what, irq, want_irq);

    encaps_model(pair, at, 1);
    const std::vector<KeyOffer>& offers = bench.keybus->offers();
    const Burst* record = watch.first_at(at.bursts, sw.comp_entry(pair[0].number));
    TB_CHECK(offers.size() == at.offers + 1 && record, "%s: %zu offers, expected one, record burst %sseen", what,
             offers.size() - at.offers, record ? "" : "not ");
    if (offers.size() == at.offers + 1 && record) {
      const KeyOffer& first = offers[at.offers];
      check_offer(what, first, pair[0], first.start);
      TB_CHECK(record->valid_cycle >= first.end, "%s: record of the first job issued before its offer ended", what);
      prof.offer = first.start - doorbell;
      prof.record = record->valid_cycle - doorbell;
    }
    if (expected) {
      TB_CHECK(prof.offer == expected->offer && prof.record == expected->record,
               "%s: offer at %lu and record at %lu, the first unstopped run had %lu and %lu", what,
               (unsigned long)prof.offer, (unsigned long)prof.record, (unsigned long)expected->offer,
               (unsigned long)expected->record);
    }
    check_run(what, sweep, pair, at, 0, Stop::ABORT);
    std::printf("%s: offer at O = %lu and record AWVALID at %lu cycles after the doorbell\n", what,
                (unsigned long)prof.offer, (unsigned long)prof.record);
    return prof;
  }

  // NEXT JOB
  // A DECAPS of ML-KEM-512 on slot 0, which must offer the model's K. The smallest set keeps
  // the cost of the points down, and the slot of a stopped DECAPS is compared with its key.
  void next_decaps(const char* what) {
    Descriptor desc;
    desc.opcode = DHK_OP_DECAPS;
    desc.pset = DHK_PSET_512;
    desc.slot = 0;
    desc.tag = uint16_t(0x7D00 + jobs.next_tag());
    desc.in_addr = CT_AREA + 0xF0000u;
    desc.key_addr = K_AREA + 0x70000u;
    dhk::EncapsResult encapsulated = jobs.encaps_fresh(DHK_PSET_512, home[0]);
    bench.mem->write_bytes(desc.in_addr, encapsulated.c);
    bench.mem->write_bytes(desc.key_addr, Bytes(32, K_FILL));
    size_t offers_before = bench.keybus->offers().size();
    JobResult result = sw.run(desc, JOB_LIMIT);
    TB_CHECK(result.completed && result.record.status == DHK_ST_OK, "%s: next DECAPS status %s", what,
             status_name(result.record.status));
    const std::vector<KeyOffer>& offers = bench.keybus->offers();
    TB_CHECK(offers.size() == offers_before + 1 && offers.back().taken && offers.back().tag == desc.tag &&
                 offers.back().key == encapsulated.K,
             "%s: next DECAPS gave %zu offers, K or tag differs from the model", what, offers.size() - offers_before);
    TB_CHECK(bench.mem->written_in(desc.key_addr, 32) == 0, "%s: next DECAPS wrote K to memory", what);
  }

  // STOPPED RUN
  void stop_at(const Sweep& sweep, Stop kind, std::array<Job, 2>& pair, const Start& at, uint64_t doorbell,
               const Profile& prof, long offset) {
    std::string name = point_name(sweep, kind, offset);
    const char* what = name.c_str();
    uint64_t offer = doorbell + prof.offer;
    uint64_t stop = uint64_t(long(offer) + offset);
    bench.ticks(stop - lite_latency - bench.cycle);
    uint32_t ctrl = kind == Stop::ABORT ? DHK_CTRL_ABORT_MASK : DHK_CTRL_SOFT_RESET_MASK;
    bench.write_ok(DHK_REG_CTRL, ctrl);
    TB_CHECK(watch.lite_aw_cycle == stop && watch.lite_w_cycle == stop && bench.write_accept_cycle == stop &&
                 (bench.write_accept_addr & 0xFFCu) == DHK_REG_CTRL,
             "%s: CTRL write handshakes AW in cycle %lu and W in cycle %lu, aimed at %lu", what,
             (unsigned long)watch.lite_aw_cycle, (unsigned long)watch.lite_w_cycle, (unsigned long)stop);

    const char* outcome = "";
    if (kind == Stop::ABORT) {
      bool ended = sw.wait_irq(STOP_LIMIT, "interrupt after the abort");
      uint32_t irq_first = bench.read(DHK_REG_IRQ_STATUS);
      bench.wait_for([&] { return sw.comp_count() == uint16_t(at.comp_head + 2); }, STOP_LIMIT,
                     "record of the queued job");
      bench.ticks(2);
      uint32_t irq_all = bench.read(DHK_REG_IRQ_STATUS);
      std::vector<Record> records = sw.collect();
      uint32_t status = sw.status();
      TB_CHECK(ended && records.size() == 2, "%s: %zu records, expected two", what, records.size());
      if (records.size() == 2) {
        check_record(what, records[0], pair[0], DHK_ST_ABORTED);
        check_record(what, records[1], pair[1], DHK_ST_ABORTED);
        outcome = status_name(records[0].status);
      }
      uint32_t want = DHK_IRQ_DONE_MASK | DHK_IRQ_ERROR_MASK;
      TB_CHECK(irq_first == want && irq_all == want, "%s: IRQ_STATUS 0x%x after the first record and 0x%x after both",
               what, irq_first, irq_all);
      TB_CHECK((status & (DHK_STATUS_BUSY_MASK | DHK_STATUS_FATAL_MASK | DHK_STATUS_QUEUED_MASK)) == 0,
               "%s: STATUS 0x%08x after the records", what, status);
      TB_CHECK(uint16_t(bench.read(DHK_REG_DESC_HEAD)) == sw.tail, "%s: DESC_HEAD not at DESC_TAIL", what);
      sw.clear_irq();
    } else {
      bool ended = bench.wait_for([&] { return (sw.status() & DHK_STATUS_BUSY_MASK) == 0; }, STOP_LIMIT,
                                  "STATUS.BUSY low after the soft reset");
      uint32_t status = sw.status();
      uint32_t counts[4] = {bench.read(DHK_REG_DESC_TAIL), bench.read(DHK_REG_DESC_HEAD),
                            bench.read(DHK_REG_COMP_HEAD), bench.read(DHK_REG_COMP_COUNT)};
      uint32_t irq = bench.read(DHK_REG_IRQ_STATUS);
      TB_CHECK(ended && (status & (DHK_STATUS_FATAL_MASK | DHK_STATUS_QUEUED_MASK | DHK_STATUS_SWEEP_MASK)) == 0,
               "%s: STATUS 0x%08x after the soft reset", what, status);
      TB_CHECK(counts[0] == 0 && counts[1] == 0 && counts[2] == 0 && counts[3] == 0,
               "%s: DESC_TAIL %u DESC_HEAD %u COMP_HEAD %u COMP_COUNT %u after the soft reset", what, counts[0],
               counts[1], counts[2], counts[3]);
      TB_CHECK(irq == 0, "%s: IRQ_STATUS 0x%x after the soft reset, expected 0", what, irq);
      Bytes poison(DHK_COMP_BYTES, 0xEE);
      for (const Job& job : pair) {
        TB_CHECK(bench.mem->read_bytes(sw.comp_entry(job.number), DHK_COMP_BYTES) == poison,
                 "%s: record of tag 0x%x written", what, job.desc.tag);
      }
      outcome = "no record";
    }
    bench.wait_for([&] { return bench.mem->idle(); }, STOP_LIMIT, "memory idle");
    wait_settled();

    // No offer after a stop that took effect before it. A transfer in the cycle of the stop stands.
    encaps_model(pair, at, 1);
    const std::vector<KeyOffer>& offers = bench.keybus->offers();
    size_t seen = offers.size() - at.offers;
    if (offset < 0) {
      TB_CHECK(seen == 0, "%s: %zu offers after a stop %ld cycles ahead of O, first from cycle O%+ld", what, seen,
               -offset, seen ? long(offers[at.offers].start) - long(offer) : 0L);
    } else {
      TB_CHECK(seen == 1, "%s: %zu offers, expected the transfer in the cycle of the stop", what, seen);
      if (seen == 1) check_offer(what, offers[at.offers], pair[0], offer);
    }
    check_run(what, sweep, pair, at, stop, kind);
    std::printf("%s: CTRL write accepted in cycle %lu, T = O%+ld, %zu offer%s, %s\n", what, (unsigned long)stop,
                offset, seen, seen == 1 ? " taken" : "s", outcome);

    if (offset >= NEXT_JOB_FROM) {
      if (kind == Stop::SOFT_RESET) sw.forget_counts();
      next_decaps(what);
    }
  }

  // FORKED RUNS
  // Every run of a sweep starts from one state, so each is a child process forked from the
  // bench at that state. A child reports through its exit status and prints its own messages.
  template <typename Body>
  bool forked(const Body& body) {
    std::fflush(stdout);
    std::fflush(stderr);
    pid_t pid = fork();
    if (pid < 0) {
      TB_CHECK(false, "fork failed");
      return false;
    }
    if (pid == 0) {
      coverage.child_start();
      tb::cases().open = false;
      int failures = tb::failures();
      long errors = tb::assertion_errors();
      body();
      bool passed = tb::failures() == failures && tb::assertion_errors() == errors;
      if (tb::assertion_errors() != errors) {
        std::printf("%ld RTL assertion failures\n", tb::assertion_errors() - errors);
      }
      coverage.child_end();
      std::fflush(stdout);
      std::fflush(stderr);
      _exit(passed ? 0 : 1);
    }
    int status = 0;
    waitpid(pid, &status, 0);
    TB_CHECK(coverage.collect(), "coverage counts of the child not found");
    return WIFEXITED(status) && WEXITSTATUS(status) == 0;
  }

  // THE SWEEP
  void run(const Sweep& sweep) {
    std::string base = sweep.name();
    bench.begin_case(base + "_unstopped");
    wait_settled();
    sw.clear_irq();
    std::array<Job, 2> pair = {make_job(sweep, 0), make_job(sweep, 1)};
    ++sweep_index;
    bench.mem->clear_written();
    Start at = snapshot();
    for (Job& job : pair) job.number = sw.post(job.desc);

    int pipe_ends[2];
    TB_CHECK(pipe(pipe_ends) == 0, "pipe failed");
    bool clean = forked([&] {
      uint64_t doorbell = sw.doorbell();
      Profile prof = finish_unstopped((base + "_unstopped").c_str(), sweep, pair, at, doorbell, nullptr);
      prof.passed = 1;
      ssize_t written = write(pipe_ends[1], &prof, sizeof prof);
      (void)written;
    });
    close(pipe_ends[1]);
    Profile prof;
    ssize_t got = read(pipe_ends[0], &prof, sizeof prof);
    close(pipe_ends[0]);
    TB_CHECK(clean && got == ssize_t(sizeof prof) && prof.passed, "%s: the unstopped run failed", base.c_str());

    uint64_t doorbell = sw.doorbell();
    bool profiled = got == ssize_t(sizeof prof) && prof.offer > uint64_t(BEFORE_OFFER) + lite_latency + 1 &&
                    prof.doorbell == doorbell;
    TB_CHECK(profiled, "%s: no O from the unstopped run, or its doorbell at cycle %lu and not %lu", base.c_str(),
             (unsigned long)prof.doorbell, (unsigned long)doorbell);
    if (profiled) {
      std::vector<std::string> names;
      for (Stop kind : {Stop::ABORT, Stop::SOFT_RESET}) {
        for (long offset = -BEFORE_OFFER; offset <= 0; ++offset) names.push_back(point_name(sweep, kind, offset));
      }
      tb::plan_cases("top_kbstop", names);
      bench.ticks(doorbell + prof.offer - uint64_t(BEFORE_OFFER) - lite_latency - 1 - bench.cycle);
      for (Stop kind : {Stop::ABORT, Stop::SOFT_RESET}) {
        for (long offset = -BEFORE_OFFER; offset <= 0; ++offset) {
          std::string name = point_name(sweep, kind, offset);
          bench.begin_case(name);
          bool passed = forked([&] { stop_at(sweep, kind, pair, at, doorbell, prof, offset); });
          TB_CHECK(passed, "%s: the stopped run failed, see the messages above", name.c_str());
        }
      }
    }

    // The bench itself runs on unstopped and must repeat the first run
    bench.begin_case(base + "_repeat");
    finish_unstopped((base + "_repeat").c_str(), sweep, pair, at, doorbell, profiled ? &prof : nullptr);
  }
};

std::vector<Sweep> sweeps() {
  std::vector<Sweep> out;
  for (Op op : {Op::DECAPS, Op::ENCAPS}) {
    for (int pset = 0; pset < 3; ++pset) out.push_back({op, pset});
  }
  return out;
}

}  // namespace

TOP_TEST(top_kbstop) {
  KbstopTest test(argc, argv);
  std::vector<Sweep> chosen = select_cases(sweeps(), argc, argv);
  std::vector<std::string> names = {"import"};
  for (const Sweep& sweep : chosen) {
    names.push_back(sweep.name() + "_unstopped");
    names.push_back(sweep.name() + "_repeat");
  }
  test.bench.plan(names);
  test.start();
  for (const Sweep& sweep : chosen) test.run(sweep);
  int result = test.bench.finish();
  test.coverage.append();
  return result;
}
