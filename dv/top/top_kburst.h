#pragma once

#include <sys/types.h>
#include <sys/wait.h>
#include <unistd.h>

#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <initializer_list>
#include <map>
#include <string>
#include <vector>

#include "top_bench.h"
#include "top_entropy.h"
#include "top_jobs.h"
#include "top_keys.h"
#include "top_keyslot.h"
#include "top_ops.h"
#include "top_probe.h"
#include "top_software.h"
#include "verilated_cov.h"

namespace top::kburst {

constexpr uint64_t WATCHDOG = 40000000;
constexpr uint64_t JOB_LIMIT = 100000;
constexpr uint64_t STOP_LIMIT = 20000;  // cycles from the stop to its records or to BUSY low
constexpr int BEFORE_K = 12;            // first stop, cycles ahead of the first AWVALID of the K burst
constexpr uint8_t OUT_FILL = 0xA5;

enum class Op { ENCAPS, DECAPS, KEYGEN };
enum class Stop { ABORT, SOFT_RESET, FAULT, EACH_CTRL };  // EACH_CTRL: abort and soft reset at every point

struct Sweep {
  Op op;
  int pset;
  Stop stop;

  std::string name() const {
    const char* opcode = op == Op::ENCAPS ? "encaps" : op == Op::DECAPS ? "decaps" : "keygen";
    std::string program = std::string(opcode) + size_name(pset);
    return stop == Stop::EACH_CTRL ? program : program + "_" + stop_name();
  }

  const char* stop_name() const {
    return stop == Stop::ABORT ? "abort" : stop == Stop::SOFT_RESET ? "soft_reset" : "fault";
  }
};

// The six programs of every stop, by stop, then operation, then set
inline std::vector<Sweep> sweeps_of(std::initializer_list<Stop> stops) {
  std::vector<Sweep> out;
  for (Stop stop : stops) {
    for (Op op : {Op::DECAPS, Op::ENCAPS}) {
      for (int pset = 0; pset < 3; ++pset) out.push_back({op, pset, stop});
    }
  }
  return out;
}

// A stop cycle relative to the origin of the sweep in the unstopped run, A for the first
// AWVALID of the K burst, O for the first cycle of the key-bus offer or E for the first entropy
// word
inline std::string point_name(const Sweep& sweep, char origin, long offset) {
  char text[16];
  std::snprintf(text, sizeof text, "_%c%+ld", origin, offset);
  return sweep.name() + text;
}

// One stopped run of a sweep
struct Point {
  Stop stop;
  long offset;  // from the origin
  std::string name;
};

inline Bytes k_pattern(int job) {
  Bytes out(32);
  for (int i = 0; i < 32; ++i) out[size_t(i)] = uint8_t(0x5A ^ (7 * i) ^ (job << 7));
  return out;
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
  size_t words = 0;
  size_t bursts = 0;
  long stray_beats = 0;
  size_t offers = 0;
  uint16_t comp_head = 0;
  uint32_t slot_policy = 0;  // STATUS.SLOT_POLICY, key-bus sweep
  long memory_errors = 0, lite_errors = 0, keybus_errors = 0, port_errors = 0;
};

// Cycles from the doorbell of the unstopped run
struct Profile {
  uint64_t doorbell = 0;  // absolute, to check that the runs line up
  uint64_t k_burst = 0;   // A
  uint64_t offer = 0;     // O, key-bus sweep
  uint64_t record = 0;    // R
  uint64_t entropy_first = 0, entropy_last = 0;  // E and the last entropy word, entropy sweep
  uint64_t pause_from = 0, pause_to = 0;         // words around the longest pause, entropy sweep
  uint64_t slot_clear = 0;                       // target valid bit low, entropy sweep of KEYGEN
  int passed = 0;
};

// AXI4 WRITE CHANNELS
// Every burst from its first AWVALID, with the W beats given to bursts in address order.
struct Burst {
  uint32_t addr = 0;
  int beats_expected = 0;
  uint64_t valid_cycle = 0;
  int beats = 0;
  bool last_ok = true;
};

class WriteWatch {
 public:
  explicit WriteWatch(Bench& bench) : bench_(bench) {
    bench.monitors.push_back([this] { sample(); });
  }

  std::vector<Burst> bursts;
  long stray_beats = 0;

  // AXI4-Lite handshakes, for the CTRL write
  uint64_t lite_aw_cycle = 0, lite_w_cycle = 0;
  uint32_t lite_aw_addr = 0, lite_w_data = 0;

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
    uint64_t cycle = bench_.cycle;
    if (top->o_axi_awvalid && !aw_waiting_) {
      Burst burst;
      burst.addr = top->o_axi_awaddr;
      burst.beats_expected = int(top->o_axi_awlen) + 1;
      burst.valid_cycle = cycle;
      bursts.push_back(burst);
    }
    aw_waiting_ = top->o_axi_awvalid && !top->i_axi_awready;
    if (top->o_axi_wvalid && top->i_axi_wready) {
      while (w_next_ < bursts.size() && bursts[w_next_].beats == bursts[w_next_].beats_expected) ++w_next_;
      if (w_next_ < bursts.size()) {
        Burst& burst = bursts[w_next_];
        ++burst.beats;
        if (bool(top->o_axi_wlast) != (burst.beats == burst.beats_expected)) burst.last_ok = false;
      } else {
        ++stray_beats;
      }
    }
    if (top->i_axil_awvalid && top->o_axil_awready) {
      lite_aw_cycle = cycle;
      lite_aw_addr = top->i_axil_awaddr;
    }
    if (top->i_axil_wvalid && top->o_axil_wready) {
      lite_w_cycle = cycle;
      lite_w_data = top->i_axil_wdata;
    }
  }

  Bench& bench_;
  bool aw_waiting_ = false;
  size_t w_next_ = 0;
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

// SWEEP BENCH
// The runs of a sweep share the jobs, the unstopped run and the checks. A test gives the stop.
class KSweep {
 public:
  // The model keys are seeded and the job tags counted from `series`
  KSweep(const char* test, int argc, char** argv, uint16_t series)
      : test_name(test),
        tag_base(series),
        bench(test, argc, argv, WATCHDOG),
        tb_checks(bench.tb_checks),
        sw(bench),
        jobs(bench, sw),
        watch(bench),
        signals(bench.context()),
        stores(signals),
        coverage(bench.context()) {
    for (int pset = 0; pset < 3; ++pset) {
      home[size_t(pset)] = model_key(pset, uint64_t(series) + uint64_t(pset));
      peer[size_t(pset)] = model_key(pset, uint64_t(series) + 0x10 + uint64_t(pset));
    }
  }

  virtual ~KSweep() = default;

  // One stopped run, in a child forked at the doorbell state
  virtual void stop_at(const Sweep& sweep, const Point& point, std::array<Job, 2>& pair, const Start& at,
                       uint64_t doorbell, const Profile& prof) = 0;

  // False if the test cannot reach its stop, after the imports
  virtual bool ready() { return true; }

  std::string test_name;
  uint16_t tag_base;
  Bench bench;
  long& tb_checks;
  Software sw;
  Jobs jobs;
  WriteWatch watch;
  Signals signals;
  KeyslotImage stores;
  ChildCoverage coverage;
  std::array<ModelKey, 3> home;  // slot i holds the key of set i
  std::array<ModelKey, 3> peer;  // ek of the ENCAPS jobs
  uint64_t lite_latency = 0;
  int sweep_index = 0;

  // The stop cycles are counted from the doorbell, so the timing must not vary between runs.
  // The memory model holds AWREADY, WREADY and ARREADY high and raises every B and R response
  // 100 cycles after its burst, and the register port never holds a response back.
  virtual void start() { power_up_and_import(DHK_POLICY_MEMORY); }

  void power_up_and_import(uint32_t policy) {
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
    for (int pset = 0; pset < 3; ++pset) jobs.import_ok(pset, pset, home[size_t(pset)].pair.dk, policy);
    wait_settled();
    for (int pset = 0; pset < 3; ++pset) {
      std::string why = slot_matches_key(stores.slot(pset), home[size_t(pset)]);
      TB_CHECK(why.empty(), "slot %d after its IMPORT: %s", pset, why.c_str());
    }
  }

  void wait_settled() {
    bench.wait_for([&] { return (sw.status() & DHK_STATUS_BUSY_MASK) == 0 && !stores.zeroize_busy(); }, 20000,
                   "engine idle");
    bench.ticks(4);
  }

  // JOBS
  // Two jobs of the sweep's program are posted with one doorbell. The first is the one the
  // stop meets, the second is still queued then.
  virtual Job make_job(const Sweep& sweep, int which) {
    return program_job(sweep, which, 0x40000u, DHK_POLICY_MEMORY, k_pattern(which));
  }

  // Offset of the buffers of job `which` in each area, and its K buffer
  uint32_t job_area(uint32_t region, int which) const {
    return region + 0x10000u * uint32_t(sweep_index % 16) + 0x4000u * uint32_t(which);
  }

  uint32_t k_buffer(uint32_t region, int which) const {
    return K_AREA + region + 0x100u * uint32_t(2 * (sweep_index % 16) + which);
  }

  // A job of the sweep's program. A DECAPS runs under the memory policy unless its slot holds
  // a key-bus key, an ENCAPS under `encaps_policy`.
  Job program_job(const Sweep& sweep, int which, uint32_t region, uint32_t encaps_policy, const Bytes& k_fill) {
    Job job;
    Descriptor& d = job.desc;
    const dhk::Params p = dhk::params(sweep.pset);
    uint32_t area = job_area(region, which);
    d.pset = uint32_t(sweep.pset);
    d.policy = DHK_POLICY_MEMORY;
    d.tag = uint16_t(tag_base + jobs.next_tag());
    d.key_addr = k_buffer(region, which);
    job.c_bytes = uint32_t(p.ct_bytes);
    if (sweep.op == Op::DECAPS) {
      d.opcode = DHK_OP_DECAPS;
      d.slot = uint32_t(sweep.pset);
      dhk::EncapsResult encapsulated = jobs.encaps_fresh(sweep.pset, home[size_t(sweep.pset)]);
      job.c = encapsulated.c;
      job.k = encapsulated.K;
      d.in_addr = CT_AREA + area;
      bench.mem->write_bytes(d.in_addr, job.c);
      job.words = long(RESEED_WORDS);
    } else {
      d.opcode = DHK_OP_ENCAPS;
      d.policy = encaps_policy;
      d.slot = 0;
      job.peer_ek = peer[size_t(sweep.pset)].pair.ek;
      d.in_addr = DK_AREA + area;
      d.out_addr = OUT_AREA + area;
      bench.mem->write_bytes(d.in_addr, job.peer_ek);
      bench.mem->write_bytes(d.out_addr, Bytes(job.c_bytes, OUT_FILL));
      job.words = long(seed_job_words(1));
    }
    bench.mem->write_bytes(d.key_addr, k_fill);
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

  virtual Start snapshot() {
    Start at;
    at.slots = stores.all();
    at.words = bench.entropy->taken().size();
    at.bursts = watch.bursts.size();
    at.stray_beats = watch.stray_beats;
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

  // CHECKS SHARED BY EVERY RUN
  void check_ports(const char* what, const Start& at) {
    TB_CHECK(bench.mem->protocol_errors() == at.memory_errors, "%s: AXI4 memory model saw %ld protocol errors", what,
             bench.mem->protocol_errors() - at.memory_errors);
    TB_CHECK(bench.lite->protocol_errors() == at.lite_errors, "%s: AXI4-Lite driver saw protocol errors", what);
    TB_CHECK(bench.keybus->protocol_errors() == at.keybus_errors, "%s: key-bus sink saw %ld protocol errors", what,
             bench.keybus->protocol_errors() - at.keybus_errors);
    TB_CHECK(bench.port_errors == at.port_errors, "%s: port monitor saw %ld errors", what,
             bench.port_errors - at.port_errors);
  }

  // A DECAPS refreshes its slot and keeps it, the other slots keep every word
  void check_slots(const char* what, const Sweep& sweep, const Start& at, const std::array<SlotImage, KEYSLOTS>& after,
                   uint32_t valid_bits) {
    for (int s = 0; s < KEYSLOTS; ++s) {
      bool refreshed = sweep.op == Op::DECAPS && s == sweep.pset;
      std::string why = slot_same(at.slots[size_t(s)], after[size_t(s)], refreshed);
      TB_CHECK(why.empty(), "%s: slot %d: %s", what, s, why.c_str());
      TB_CHECK(((valid_bits >> s) & 1u) == uint32_t(after[size_t(s)].valid),
               "%s: STATUS.SLOT_VALID bit %d differs from the slot", what, s);
    }
    if (sweep.op == Op::DECAPS) {
      std::string why = slot_matches_key(after[size_t(sweep.pset)], home[size_t(sweep.pset)]);
      TB_CHECK(why.empty(), "%s: slot %d against its key: %s", what, sweep.pset, why.c_str());
    }
  }

  // Port rules, the write bursts of the run, both K buffers, c, the entropy count and the
  // slots. `stop` is the cycle T the stop took effect, or 0 for the unstopped run. After a soft
  // reset or FATAL a record burst is issued only for a record taken by T.
  void check_run(const char* what, const Sweep& sweep, const std::array<Job, 2>& pair, const Start& at,
                 uint64_t doorbell, const Profile& prof, uint64_t stop) {
    check_ports(what, at);
    TB_CHECK(bench.max_writes_outstanding <= 8 && bench.mem->max_reads_in_flight() <= 8,
             "%s: %d writes awaiting response, %d reads in flight", what, bench.max_writes_outstanding,
             bench.mem->max_reads_in_flight());
    TB_CHECK(bench.keybus->offers().size() == at.offers, "%s: key-bus offer under the memory policy", what);
    TB_CHECK(watch.stray_beats == at.stray_beats, "%s: %ld W beats without a burst", what,
             watch.stray_beats - at.stray_beats);

    // Every burst issued completes, and a stop lets no job burst start after it
    for (size_t i = at.bursts; i < watch.bursts.size(); ++i) {
      const Burst& burst = watch.bursts[i];
      TB_CHECK(burst.beats == burst.beats_expected && burst.last_ok, "%s: burst at 0x%08x got %d of %d beats%s", what,
               burst.addr, burst.beats, burst.beats_expected, burst.last_ok ? "" : ", WLAST misplaced");
      bool ring = in_ring(burst.addr) && burst.beats_expected == 1;
      bool key = false, output = false;
      for (const Job& job : pair) {
        key = key || (burst.addr == job.desc.key_addr && burst.beats_expected == 2);
        output = output || (job.desc.opcode == DHK_OP_ENCAPS && burst.addr >= job.desc.out_addr &&
                            burst.addr + 16u * uint32_t(burst.beats_expected) <= job.desc.out_addr + job.c_bytes);
      }
      TB_CHECK(ring || key || output, "%s: write burst at 0x%08x of %d beats", what, burst.addr,
               burst.beats_expected);
      if (stop && key) {
        TB_CHECK(burst.valid_cycle <= stop, "%s: K burst issued after the %s took effect (AWVALID at A%+ld, T = A%+ld)",
                 what, sweep.stop_name(),
                 long(burst.valid_cycle - doorbell) - long(prof.k_burst), long(stop - doorbell) - long(prof.k_burst));
      } else if (stop && output) {
        TB_CHECK(burst.valid_cycle <= stop, "%s: c burst at 0x%08x issued %ld cycles after the stop took effect", what,
                 burst.addr, long(burst.valid_cycle) - long(stop));
      }
      if (stop && ring && sweep.stop != Stop::ABORT) {
        TB_CHECK(burst.valid_cycle <= stop + 1, "%s: record burst at 0x%08x issued %ld cycles after the %s took effect",
                 what, burst.addr, long(burst.valid_cycle) - long(stop), sweep.stop_name());
      }
    }

    // K of the running job whole or untouched, and none of the queued job
    const Job& first = pair[0];
    const Burst* k_burst = watch.first_at(at.bursts, first.desc.key_addr);
    size_t written = bench.mem->written_in(first.desc.key_addr, 32);
    Bytes k = bench.mem->read_bytes(first.desc.key_addr, 32);
    if (k_burst) {
      TB_CHECK(written == 32 && k == first.k, "%s: %zu bytes of K written, K %s the model", what, written,
               k == first.k ? "matches" : "differs from");
      if (prof.k_burst) {
        TB_CHECK(k_burst->valid_cycle == doorbell + prof.k_burst,
                 "%s: K burst at cycle %lu of the job, the unstopped run had it at %lu", what,
                 (unsigned long)(k_burst->valid_cycle - doorbell), (unsigned long)prof.k_burst);
      }
    } else {
      TB_CHECK(written == 0 && k == k_pattern(0), "%s: no K burst, but %zu bytes of the K buffer written", what,
               written);
      TB_CHECK(!stop || stop < doorbell + prof.k_burst,
               "%s: the K burst of the unstopped run at A was not seen although the stop came later", what);
    }
    const Job& second = pair[1];
    if (!stop) {
      const Burst* second_k = watch.first_at(at.bursts, second.desc.key_addr);
      TB_CHECK(second_k && bench.mem->read_bytes(second.desc.key_addr, 32) == second.k,
               "%s: K of the second job missing or differs from the model", what);
    } else {
      TB_CHECK(bench.mem->written_in(second.desc.key_addr, 32) == 0 &&
                   bench.mem->read_bytes(second.desc.key_addr, 32) == k_pattern(1),
               "%s: K buffer of the queued job written", what);
    }

    // c of an ENCAPS
    if (sweep.op == Op::ENCAPS) {
      TB_CHECK(bench.mem->read_bytes(first.desc.out_addr, first.c_bytes) == first.c, "%s: c differs from the model",
               what);
      Bytes second_c = bench.mem->read_bytes(second.desc.out_addr, second.c_bytes);
      TB_CHECK(stop ? second_c == Bytes(second.c_bytes, OUT_FILL) : second_c == second.c,
               "%s: c of the second job %s", what, stop ? "written although it was queued" : "differs from the model");
    }

    long taken = long(bench.entropy->taken().size() - at.words);
    long expected_words = first.words + (stop ? 0 : second.words);
    TB_CHECK(taken == expected_words, "%s: %ld entropy words taken, expected %ld", what, taken, expected_words);

    std::array<SlotImage, KEYSLOTS> after = stores.all();
    uint32_t valid_bits = sw.slot_valid();
    check_slots(what, sweep, at, after, valid_bits);
    if (sweep.op == Op::DECAPS) {
      TB_CHECK((valid_bits >> sweep.pset) & 1u, "%s: the DECAPS slot %d is not valid", what, sweep.pset);
    }
  }

  void check_record(const char* what, const Record& r, const Job& job, uint32_t status) {
    TB_CHECK(r.status == status, "%s: record %u status %s, expected %s", what, job.number, status_name(r.status),
             status_name(status));
    TB_CHECK(r.seq == job.number && r.tag == job.desc.tag && r.opcode == job.desc.opcode && r.slot == job.desc.slot &&
                 r.reserved_zero,
             "%s: record fields seq %u tag 0x%x opcode %u slot %u", what, r.seq, r.tag, r.opcode, r.slot);
  }

  // ENDS OF A RUN
  // Both records of a job pair, with IRQ_STATUS once they are in
  struct Records {
    std::vector<Record> list;
    uint32_t irq = 0;
  };

  Records wait_records(const char* what, const Start& at) {
    Records out;
    bool ended = sw.wait_irq(JOB_LIMIT, "interrupt after the first job");
    bench.wait_for([&] { return sw.comp_count() == uint16_t(at.comp_head + 2); }, JOB_LIMIT,
                   "record of the second job");
    bench.ticks(2);
    out.irq = bench.read(DHK_REG_IRQ_STATUS);
    out.list = sw.collect();
    sw.clear_irq();
    wait_settled();
    TB_CHECK(ended && out.list.size() == 2, "%s: %zu records, expected two", what, out.list.size());
    return out;
  }

  // Both records after an abort, with IRQ_STATUS after the first and after both
  struct Aborted {
    std::vector<Record> records;
    uint32_t irq_first = 0, irq_all = 0;
  };

  Aborted wait_abort(const char* what, const Start& at) {
    Aborted out;
    bool ended = sw.wait_irq(STOP_LIMIT, "interrupt after the abort");
    out.irq_first = bench.read(DHK_REG_IRQ_STATUS);
    bench.wait_for([&] { return sw.comp_count() == uint16_t(at.comp_head + 2); }, STOP_LIMIT,
                   "record of the queued job");
    bench.ticks(2);
    out.irq_all = bench.read(DHK_REG_IRQ_STATUS);
    out.records = sw.collect();
    uint32_t status = sw.status();
    TB_CHECK(ended && out.records.size() == 2, "%s: %zu records, expected two", what, out.records.size());
    TB_CHECK((status & (DHK_STATUS_BUSY_MASK | DHK_STATUS_FATAL_MASK | DHK_STATUS_QUEUED_MASK)) == 0,
             "%s: STATUS 0x%08x after the records", what, status);
    TB_CHECK(uint16_t(bench.read(DHK_REG_DESC_HEAD)) == sw.tail, "%s: DESC_HEAD not at DESC_TAIL", what);
    return out;
  }

  // STATUS.BUSY low after a soft reset, with the counts cleared. Gives IRQ_STATUS.
  uint32_t wait_soft_reset(const char* what, uint64_t* busy_cycles = nullptr) {
    uint64_t from = bench.cycle;
    bool ended = bench.wait_for([&] { return (sw.status() & DHK_STATUS_BUSY_MASK) == 0; }, STOP_LIMIT,
                                "STATUS.BUSY low after the soft reset");
    if (busy_cycles) *busy_cycles = bench.cycle - from;
    uint32_t status = sw.status();
    uint32_t counts[4] = {bench.read(DHK_REG_DESC_TAIL), bench.read(DHK_REG_DESC_HEAD), bench.read(DHK_REG_COMP_HEAD),
                          bench.read(DHK_REG_COMP_COUNT)};
    uint32_t irq = bench.read(DHK_REG_IRQ_STATUS);
    TB_CHECK(ended && (status & (DHK_STATUS_FATAL_MASK | DHK_STATUS_QUEUED_MASK | DHK_STATUS_SWEEP_MASK)) == 0,
             "%s: STATUS 0x%08x after the soft reset", what, status);
    TB_CHECK(counts[0] == 0 && counts[1] == 0 && counts[2] == 0 && counts[3] == 0,
             "%s: DESC_TAIL %u DESC_HEAD %u COMP_HEAD %u COMP_COUNT %u after the soft reset", what, counts[0],
             counts[1], counts[2], counts[3]);
    return irq;
  }

  // UNSTOPPED RUN
  // Both jobs to their records. Gives A and R, the first AWVALID of the K burst and of the
  // record burst of the first job, in cycles from the doorbell.
  virtual Profile finish_unstopped(const char* what, const Sweep& sweep, std::array<Job, 2>& pair, const Start& at,
                                   uint64_t doorbell, const Profile* expected) {
    Profile prof;
    prof.doorbell = doorbell;
    Records ended = wait_records(what, at);
    const std::vector<Record>& records = ended.list;
    uint32_t irq = ended.irq;
    for (size_t i = 0; i < records.size() && i < 2; ++i) check_record(what, records[i], pair[i], DHK_ST_OK);
    TB_CHECK(irq == DHK_IRQ_DONE_MASK, "%s: IRQ_STATUS 0x%x, expected 0x%x", what, irq, DHK_IRQ_DONE_MASK);

    const Burst* k_burst = watch.first_at(at.bursts, pair[0].desc.key_addr);
    const Burst* record = watch.first_at(at.bursts, sw.comp_entry(pair[0].number));
    TB_CHECK(k_burst && record && record->valid_cycle > k_burst->valid_cycle,
             "%s: K burst or record burst of the first job not seen", what);
    if (k_burst && record) {
      prof.k_burst = k_burst->valid_cycle - doorbell;
      prof.record = record->valid_cycle - doorbell;
    }
    if (expected) {
      TB_CHECK(prof.k_burst == expected->k_burst && prof.record == expected->record,
               "%s: K burst at %lu and record at %lu, the first unstopped run had %lu and %lu", what,
               (unsigned long)prof.k_burst, (unsigned long)prof.record, (unsigned long)expected->k_burst,
               (unsigned long)expected->record);
    }
    encaps_model(pair, at, 2);
    check_run(what, sweep, pair, at, doorbell, expected ? *expected : Profile{}, 0);
    std::printf("%s: K burst AWVALID at A = %lu and record AWVALID at R = %lu cycles after the doorbell\n", what,
                (unsigned long)prof.k_burst, (unsigned long)prof.record);
    return prof;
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

  // POINTS OF THE SWEEP
  // The offsets of the points count from A
  virtual uint64_t origin(const Profile& prof) const { return prof.k_burst; }

  virtual bool profile_ok(const std::string& base, bool received, const Profile& prof, uint64_t doorbell) {
    bool profiled = received && prof.k_burst > uint64_t(BEFORE_K) + lite_latency + 1 && prof.record > prof.k_burst &&
                    prof.doorbell == doorbell;
    TB_CHECK(profiled, "%s: no A and R from the unstopped run, or its doorbell at cycle %lu and not %lu",
             base.c_str(), (unsigned long)prof.doorbell, (unsigned long)doorbell);
    return profiled;
  }

  // From BEFORE_K cycles ahead of A to R, by the stop of the sweep
  virtual std::vector<Point> points(const Sweep& sweep, const Profile& prof) const {
    std::vector<Point> out;
    long last = long(prof.record - prof.k_burst);
    for (long offset = -BEFORE_K; offset <= last; ++offset) {
      out.push_back({sweep.stop, offset, point_name(sweep, 'A', offset)});
    }
    return out;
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
    bool profiled = profile_ok(base, got == ssize_t(sizeof prof), prof, doorbell);
    if (profiled) {
      std::vector<Point> stops = points(sweep, prof);
      std::vector<std::string> names;
      for (const Point& point : stops) names.push_back(point.name);
      tb::plan_cases(test_name, names);
      uint64_t first = uint64_t(long(doorbell + origin(prof)) + stops.front().offset);
      bench.ticks(first - lite_latency - 1 - bench.cycle);
      for (const Point& point : stops) {
        bench.begin_case(point.name);
        bool passed = forked([&] { stop_at(sweep, point, pair, at, doorbell, prof); });
        TB_CHECK(passed, "%s: the stopped run failed, see the messages above", point.name.c_str());
      }
    }

    // The bench itself runs on unstopped and must repeat the first run
    bench.begin_case(base + "_repeat");
    finish_unstopped((base + "_repeat").c_str(), sweep, pair, at, doorbell, profiled ? &prof : nullptr);
  }

  // Every chosen sweep after the imports, then the counts of the children behind the test's own
  int run_all(const std::vector<Sweep>& sweeps, int argc, char** argv) {
    std::vector<Sweep> chosen = select_cases(sweeps, argc, argv);
    std::vector<std::string> names = {"import"};
    for (const Sweep& sweep : chosen) {
      names.push_back(sweep.name() + "_unstopped");
      names.push_back(sweep.name() + "_repeat");
    }
    bench.plan(names);
    start();
    if (ready()) {
      for (const Sweep& sweep : chosen) run(sweep);
    }
    int result = bench.finish();
    coverage.append();
    return result;
  }
};

}  // namespace top::kburst
