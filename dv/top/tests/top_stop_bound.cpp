#include <algorithm>
#include <cstdint>
#include <cstdio>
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

namespace {

using namespace top;

constexpr uint64_t WATCHDOG = 4000000;
constexpr uint64_t JOB_LIMIT = 120000;
constexpr int DECAPS_SLOT = 0;
constexpr int TARGET_SLOT = 1;  // IMPORT and KEYGEN
constexpr uint64_t MODE_RUN = 2;  // mode_e of dhk_seq

enum class Op { KEYGEN, ENCAPS, DECAPS, IMPORT, ZEROIZE };

const char* op_name(Op op) {
  static const char* names[] = {"keygen", "encaps", "decaps", "import", "zeroize"};
  return names[int(op)];
}

uint32_t opcode_of(Op op) {
  static const uint32_t codes[] = {DHK_OP_KEYGEN, DHK_OP_ENCAPS, DHK_OP_DECAPS, DHK_OP_IMPORT, DHK_OP_ZEROIZE};
  return codes[int(op)];
}

// ABORT BOUND
// The table of the Abort section of the interface specification. Cycle 0 is the cycle in which
// the CTRL write is accepted, and the bound is the last cycle in which AWVALID of the ABORTED
// record of the running job can first be asserted: the larger of the fixed figure and the
// figure plus L, the read and write latency of a memory that takes every address and beat at
// once. Sets in the order 512, 768, 1024.
struct Bound {
  Op op;
  uint64_t fixed[3];
  uint64_t with_latency[3];
};

const Bound BOUNDS[] = {
    {Op::KEYGEN, {1825, 1886, 2159}, {781, 781, 781}},
    {Op::ENCAPS, {1136, 1410, 1683}, {137, 159, 187}},
    {Op::DECAPS, {1779, 2839, 3471}, {133, 153, 183}},
    {Op::IMPORT, {781, 781, 822}, {1034, 1294, 1554}},
    {Op::ZEROIZE, {778, 778, 778}, {0, 0, 0}},  // no memory transfer, one program for every set
};

uint64_t bound_of(Op op, int pset, uint64_t latency) {
  for (const Bound& bound : BOUNDS) {
    if (bound.op == op) return std::max(bound.fixed[pset], bound.with_latency[pset] + latency);
  }
  return 0;
}

// LONGEST STRETCHES
// From the dhk_seq unit notes. Start counts compute cycles from the first cycle with
// o_ring_hold high, the stretch lasts the given cycles, and pc_r of dhk_seq holds the table
// address of its opening step in compute cycle Start - 1. The CTRL write accepted in compute
// cycle Start - 2 reaches i_ctrl_valid in compute cycle Start and waits the whole stretch.
struct Stretch {
  Op op;
  int pset;
  uint64_t start;
  uint64_t cycles;
  uint64_t pc;
};

const Stretch STRETCHES[] = {
    {Op::DECAPS, DHK_PSET_512, 798, 1464, 97},   {Op::DECAPS, DHK_PSET_768, 1064, 2548, 195},
    {Op::DECAPS, DHK_PSET_1024, 1330, 3394, 329}, {Op::ENCAPS, DHK_PSET_512, 2253, 1060, 515},
    {Op::ENCAPS, DHK_PSET_768, 2567, 1334, 596},  {Op::ENCAPS, DHK_PSET_1024, 3331, 1607, 706},
    {Op::KEYGEN, DHK_PSET_512, 277, 1043, 797},   {Op::KEYGEN, DHK_PSET_768, 4048, 1104, 877},
    {Op::KEYGEN, DHK_PSET_1024, 5305, 1377, 968},
};

const Stretch* stretch_of(Op op, int pset) {
  for (const Stretch& stretch : STRETCHES) {
    if (stretch.op == op && stretch.pset == pset) return &stretch;
  }
  return nullptr;
}

// SEQUENCER PROBE
// The compute phase, the table address, the mode and the control request of dhk_seq
class SeqProbe {
 public:
  explicit SeqProbe(const Signals& signals) {
    scope_ = signals.outermost_scope({"o_unit_en", "o_ring_hold", "o_ctrl_done", "i_hash_valid"});
    ring_hold_ = signals.find(scope_, "o_ring_hold");
    pc_ = signals.find(scope_, "pc_r");
    ctrl_ = signals.find(scope_, "i_ctrl_valid");
    mode_ = signals.find(scope_, "mode_r");
  }

  bool found() const { return ring_hold_.found() && pc_.found() && ctrl_.found() && mode_.found(); }
  std::string missing() const {
    return "o_ring_hold, pc_r, mode_r or i_ctrl_valid of dhk_seq ('" + scope_ + "') not found";
  }

  uint64_t ring_hold() const { return ring_hold_.value(); }
  uint64_t pc() const { return pc_.value(); }
  uint64_t ctrl() const { return ctrl_.value(); }
  bool running() const { return mode_.value() == MODE_RUN; }

 private:
  std::string scope_;
  SignalRef ring_hold_, pc_, ctrl_, mode_;
};

struct BoundCase {
  Op op;
  int pset;

  std::string name() const { return op == Op::ZEROIZE ? "zeroize" : std::string(op_name(op)) + size_name(pset); }
};

struct Job {
  Descriptor desc;
  uint32_t out_size = 0;
  Bytes peer_ek;
  Bytes c;
  Bytes expected_k;  // DECAPS
  size_t words_before = 0;
};

class BoundTest {
 public:
  BoundTest(int argc, char** argv)
      : bench("top_stop_bound", argc, argv, WATCHDOG),
        tb_checks(bench.tb_checks),
        sw(bench),
        jobs(bench, sw),
        signals(bench.context()),
        stores(signals),
        seq(signals) {
    for (int pset : {DHK_PSET_512, DHK_PSET_768, DHK_PSET_1024}) {
      home[pset] = model_key(pset, 0x5B00 + uint64_t(pset));
      peer[pset] = model_key(pset, 0x5B10 + uint64_t(pset));
    }
    bench.monitors.push_back([this] { watch(); });
  }

  Bench bench;
  long& tb_checks;
  Software sw;
  Jobs jobs;
  Signals signals;
  KeyslotImage stores;
  SeqProbe seq;
  std::map<int, ModelKey> home, peer;
  uint64_t lite_latency = 0;

  // OBSERVATIONS
  uint32_t record_addr = 0;   // entry of the record watched for its first AWVALID
  uint64_t record_valid = 0;  // first cycle with AWVALID at that entry
  uint64_t compute_start = 0;  // first cycle with o_ring_hold high in the job
  uint64_t ctrl_rise = 0;      // first cycle with i_ctrl_valid of dhk_seq high
  uint64_t run_end = 0;        // first cycle out of RUN after the request
  std::vector<uint64_t> pc_trace;  // pc_r in every watched cycle
  uint64_t trace_from = 0;         // first watched cycle
  bool watching = false;
  bool ctrl_before = false;

  uint64_t ring_aw = 0;  // first AW into the completion ring

  void watch() {
    Vdhk_top* top = bench.top;
    if (!top->i_rst_n || !watching) return;
    if (!ring_aw && top->o_axi_awvalid && top->o_axi_awaddr >= sw.comp_base &&
        top->o_axi_awaddr < sw.comp_base + (DHK_COMP_BYTES << sw.comp_log2)) {
      ring_aw = bench.cycle;
    }
    if (record_addr && !record_valid && top->o_axi_awvalid && top->o_axi_awaddr == record_addr) {
      record_valid = bench.cycle;
    }
    if (!compute_start && seq.ring_hold()) compute_start = bench.cycle;
    if (pc_trace.empty()) trace_from = bench.cycle;
    pc_trace.push_back(seq.pc());
    bool request = seq.ctrl() != 0;
    if (request && !ctrl_before && !ctrl_rise) ctrl_rise = bench.cycle;
    if (ctrl_rise && !run_end && !seq.running()) run_end = bench.cycle;
    ctrl_before = request;
  }

  void start() {
    bench.begin_case("power_up");
    // The bounds hold for a memory that takes every address and beat at once
    bench.mem->config().latency = 100;
    bench.mem->config().ready_percent = 100;
    bench.mem->config().valid_percent = 100;
    sw.power_up_and_configure();
    lite_latency = sw.write_latency();
    TB_CHECK(stores.found(), "keyslot stores not found among the public signals");
    TB_CHECK(seq.found(), "%s", seq.missing().c_str());
  }

  void settle() {
    bench.wait_for([&] { return (sw.status() & DHK_STATUS_BUSY_MASK) == 0 && !stores.zeroize_busy(); }, 40000,
                   "engine idle");
    bench.ticks(8);
  }

  // JOBS
  Job make_job(Op op, int pset) {
    Job job;
    Descriptor& d = job.desc;
    d.opcode = opcode_of(op);
    d.pset = uint32_t(pset);
    d.slot = op == Op::DECAPS ? DECAPS_SLOT : op == Op::ENCAPS ? 0 : TARGET_SLOT;
    if (op == Op::ZEROIZE) d.pset = 0;
    d.tag = jobs.next_tag();
    const dhk::Params p = dhk::params(pset);
    switch (op) {
      case Op::IMPORT:
        d.in_addr = DK_AREA + 0x60000;
        bench.mem->write_bytes(d.in_addr, home[pset].pair.dk);
        break;
      case Op::KEYGEN:
        d.out_addr = OUT_AREA + 0x60000;
        job.out_size = uint32_t(p.ek_bytes);
        bench.mem->write_bytes(d.out_addr, Bytes(job.out_size, 0xA5));
        break;
      case Op::ENCAPS:
        job.peer_ek = peer[pset].pair.ek;
        d.in_addr = DK_AREA + 0x68000;
        d.out_addr = OUT_AREA + 0x68000;
        d.key_addr = K_AREA + 0x60000;
        job.out_size = uint32_t(p.ct_bytes);
        bench.mem->write_bytes(d.in_addr, job.peer_ek);
        bench.mem->write_bytes(d.out_addr, Bytes(job.out_size, 0xA5));
        break;
      case Op::ZEROIZE:
        break;
      case Op::DECAPS: {
        dhk::EncapsResult encapsulated = jobs.encaps_fresh(pset, home[pset]);
        job.c = encapsulated.c;
        job.expected_k = encapsulated.K;
        d.in_addr = CT_AREA + 0x60000;
        d.key_addr = K_AREA + 0x60100;
        bench.mem->write_bytes(d.in_addr, job.c);
        break;
      }
    }
    if (d.key_addr) bench.mem->write_bytes(d.key_addr, Bytes(32, 0x5A));
    bench.mem->clear_written();
    job.words_before = bench.entropy->taken().size();
    return job;
  }

  // The outputs and the slot of a job that ended OK, against the model
  void check_result(Op op, int pset, const Job& job, const char* what) {
    const Descriptor& d = job.desc;
    const auto& taken = bench.entropy->taken();
    settle();
    switch (op) {
      case Op::IMPORT: {
        std::string why = slot_matches_key(stores.slot(TARGET_SLOT), home[pset]);
        TB_CHECK(why.empty(), "%s: slot %d against the model key: %s", what, TARGET_SLOT, why.c_str());
        break;
      }
      case Op::KEYGEN: {
        std::vector<Bytes> seeds = draw_seeds(taken, job.words_before, 2).seeds;
        ModelKey generated;
        generated.pset = pset;
        generated.d = seeds[0];
        generated.z = seeds[1];
        generated.pair = dhk::mlkem_keygen(pset, seeds[0].data(), seeds[1].data());
        TB_CHECK(bench.mem->read_bytes(d.out_addr, job.out_size) == generated.pair.ek, "%s: ek differs from the model",
                 what);
        std::string why = slot_matches_key(stores.slot(TARGET_SLOT), generated);
        TB_CHECK(why.empty(), "%s: slot %d against the generated key: %s", what, TARGET_SLOT, why.c_str());
        break;
      }
      case Op::ENCAPS: {
        Bytes m = draw_seeds(taken, job.words_before, 1).seeds[0];
        dhk::EncapsResult expected = dhk::mlkem_encaps(pset, job.peer_ek, m.data());
        TB_CHECK(bench.mem->read_bytes(d.out_addr, job.out_size) == expected.c, "%s: c differs from the model", what);
        TB_CHECK(bench.mem->read_bytes(d.key_addr, 32) == expected.K, "%s: K differs from the model", what);
        break;
      }
      case Op::DECAPS:
        TB_CHECK(bench.mem->read_bytes(d.key_addr, 32) == job.expected_k, "%s: K differs from the model", what);
        break;
      case Op::ZEROIZE:
        TB_CHECK((sw.slot_valid() >> TARGET_SLOT & 1u) == 0, "%s: slot %d valid after its ZEROIZE", what, TARGET_SLOT);
        break;
    }
  }

  // A job from idle that must end OK. Returns the doorbell cycle.
  uint64_t run_clean(Op op, int pset, const char* what) {
    settle();
    sw.clear_irq();
    Job job = make_job(op, pset);
    JobResult result = sw.run(job.desc, JOB_LIMIT);
    TB_CHECK(result.completed && result.record.status == DHK_ST_OK, "%s: status %s", what,
             status_name(result.record.status));
    check_result(op, pset, job, what);
    return result.doorbell_cycle;
  }

  void restore_decaps_key(int pset) {
    if (slot_matches_key(stores.slot(DECAPS_SLOT), home[pset]).empty()) return;
    settle();
    jobs.import_ok(pset, DECAPS_SLOT, home[pset].pair.dk);
  }

  void start_watch() {
    record_valid = compute_start = ctrl_rise = run_end = ring_aw = 0;
    pc_trace.clear();
    ctrl_before = false;
    watching = true;
  }

  // One aborted job, with the CTRL write accepted in the given cycle from its doorbell. Returns
  // the cycles from the acceptance to the first AWVALID of its record, 0 when none was seen.
  uint64_t abort_at(Op op, int pset, uint64_t at, const char* what) {
    settle();
    sw.clear_irq();
    Job job = make_job(op, pset);
    uint16_t number = sw.post(job.desc);
    record_addr = sw.comp_entry(number);
    start_watch();
    uint64_t doorbell = sw.doorbell();
    while (bench.cycle + lite_latency < doorbell + at) bench.tick();
    bench.write_ok(DHK_REG_CTRL, DHK_CTRL_ABORT_MASK);
    uint64_t accepted = bench.write_accept_cycle;
    bool ended = sw.wait_irq(JOB_LIMIT, "interrupt after the abort");
    watching = false;
    bench.ticks(2);
    std::vector<Record> records = sw.collect();
    sw.clear_irq();
    record_addr = 0;
    TB_CHECK(accepted == doorbell + at, "%s: abort accepted at cycle %lu of the job, aimed at %lu", what,
             (unsigned long)(accepted - doorbell), (unsigned long)at);
    TB_CHECK(ended && records.size() == 1 && records[0].status == DHK_ST_ABORTED && records[0].seq == number,
             "%s: abort at cycle %lu: %zu records, status %s", what, (unsigned long)at, records.size(),
             records.empty() ? "none" : status_name(records[0].status));
    return record_valid > accepted ? record_valid - accepted : 0;
  }

  // IMPORT runs all in its load phase, and the unit notes give no stretch for it. The abort is
  // accepted one cycle before the fetch of each step of a clean run, the cycle in which a step
  // opening a stretch makes the request wait the whole stretch, so the longest stretch is among
  // them. Each must meet the bound.
  void run_import(const BoundCase& c, const char* what) {
    start_watch();
    std::string reference = std::string(what) + " reference run";
    uint64_t doorbell = run_clean(c.op, c.pset, reference.c_str());
    watching = false;
    std::vector<uint64_t> fetches;
    for (size_t i = 0; i + 1 < pc_trace.size(); ++i) {
      uint64_t at = trace_from + i - doorbell;
      if (pc_trace[i] != pc_trace[i + 1] && at > lite_latency + 1 && trace_from + i < ring_aw) fetches.push_back(at);
    }
    TB_CHECK(ring_aw && fetches.size() > 4, "%s: %zu step fetches before the record of the reference run", what,
             fetches.size());

    uint64_t bound = bound_of(c.op, c.pset, uint64_t(bench.mem->config().latency));
    uint64_t longest = 0, longest_at = 0;
    for (uint64_t fetch : fetches) {
      uint64_t latency = abort_at(c.op, c.pset, fetch - 1, what);
      TB_CHECK(latency > 0 && latency <= bound, "%s: abort one cycle before the step fetch at cycle %lu: AWVALID of "
               "the record %lu cycles after it, bound %lu", what, (unsigned long)fetch, (unsigned long)latency,
               (unsigned long)bound);
      if (latency > longest) {
        longest = latency;
        longest_at = fetch - 1;
      }
    }
    std::printf("%s: %zu aborts, one before each step fetch, the longest accepted at cycle %lu of the job with "
                "record AWVALID %lu cycles later, bound %lu\n",
                what, fetches.size(), (unsigned long)longest_at, (unsigned long)longest, (unsigned long)bound);
    std::string next = std::string(what) + " next job";
    run_clean(c.op, c.pset, next.c_str());
  }

  // ZEROIZE is one step. An abort that reaches dhk_keyslot while the KS_ZEROIZE pass runs
  // queues the zeroize of its mask behind it, a second full pass, and the abort one cycle
  // after the command (CTRL write accepted in the fetch cycle) waits longest.
  void run_zeroize(const BoundCase& c, const char* what) {
    start_watch();
    std::string reference = std::string(what) + " reference run";
    uint64_t doorbell = run_clean(c.op, c.pset, reference.c_str());
    watching = false;
    uint64_t fetch = 0;
    for (size_t i = 0; i + 1 < pc_trace.size() && !fetch; ++i) {
      uint64_t at = trace_from + i - doorbell;
      if (pc_trace[i] != pc_trace[i + 1] && at > lite_latency + 1) fetch = at;
    }
    TB_CHECK(fetch != 0, "%s: no step fetch in the reference run", what);
    if (!fetch) return;
    uint64_t bound = bound_of(c.op, c.pset, uint64_t(bench.mem->config().latency));
    uint64_t longest = 0, longest_at = 0;
    for (uint64_t offset : {0, 1, 2, 3, 50, 300}) {
      uint64_t at = fetch - 1 + offset;
      uint64_t latency = abort_at(c.op, c.pset, at, what);
      TB_CHECK(latency > 0 && latency <= bound, "%s: abort at cycle %lu of the job: AWVALID of the record %lu cycles "
               "after it, bound %lu", what, (unsigned long)at, (unsigned long)latency, (unsigned long)bound);
      if (latency > longest) {
        longest = latency;
        longest_at = at;
      }
    }
    std::printf("%s: step fetched in cycle %lu of the job, the longest abort accepted at cycle %lu with record "
                "AWVALID %lu cycles later, bound %lu\n",
                what, (unsigned long)fetch, (unsigned long)longest_at, (unsigned long)longest, (unsigned long)bound);
  }

  // THE CASE
  void run(const BoundCase& c) {
    std::string name = c.name();
    const char* what = name.c_str();
    bench.begin_case(name);
    if (c.op == Op::IMPORT) {
      run_import(c, what);
      return;
    }
    if (c.op == Op::ZEROIZE) {
      run_zeroize(c, what);
      return;
    }
    const Stretch* stretch = stretch_of(c.op, c.pset);
    TB_CHECK(stretch != nullptr, "%s: no longest stretch given for the program", what);
    if (!stretch) return;
    if (c.op == Op::DECAPS) restore_decaps_key(c.pset);

    // The aborted job, with the CTRL write accepted in compute cycle Start - 2
    settle();
    sw.clear_irq();
    Job job = make_job(c.op, c.pset);
    uint16_t number = sw.post(job.desc);
    record_addr = sw.comp_entry(number);
    start_watch();
    uint64_t doorbell = sw.doorbell();
    bench.wait_for([&] { return compute_start != 0; }, JOB_LIMIT, "compute phase");
    uint64_t aim = compute_start + stretch->start - 2;
    TB_CHECK(aim > bench.cycle + lite_latency, "%s: the stretch starts too early to aim the abort at it", what);
    while (bench.cycle + lite_latency < aim) bench.tick();
    bench.write_ok(DHK_REG_CTRL, DHK_CTRL_ABORT_MASK);
    uint64_t accepted = bench.write_accept_cycle;
    bool ended = sw.wait_irq(JOB_LIMIT, "interrupt after the abort");
    watching = false;
    bench.ticks(2);
    std::vector<Record> records = sw.collect();
    sw.clear_irq();

    // The stretch as the unit notes place it
    uint64_t opening = compute_start + stretch->start - 1;
    uint64_t pc_open = opening - trace_from < pc_trace.size() ? pc_trace[opening - trace_from] : ~uint64_t(0);
    TB_CHECK(accepted == aim, "%s: abort accepted in compute cycle %ld, aimed at %lu", what,
             long(accepted - compute_start), (unsigned long)(stretch->start - 2));
    TB_CHECK(pc_open == stretch->pc, "%s: pc_r %lu in compute cycle %lu, the unit notes give %lu", what,
             (unsigned long)pc_open, (unsigned long)(stretch->start - 1), (unsigned long)stretch->pc);
    TB_CHECK(ctrl_rise == compute_start + stretch->start, "%s: request at dhk_seq in compute cycle %ld, expected %lu",
             what, long(ctrl_rise - compute_start), (unsigned long)stretch->start);
    uint64_t barrier = compute_start + stretch->start + stretch->cycles - 1;
    TB_CHECK(run_end > barrier, "%s: the job left RUN in compute cycle %ld, before the next barrier is fetched in %lu",
             what, long(run_end - compute_start), (unsigned long)(barrier - compute_start));

    // The record and the bound
    TB_CHECK(ended && records.size() == 1, "%s: %zu records, expected one", what, records.size());
    if (!records.empty()) {
      const Record& r = records.front();
      TB_CHECK(r.status == DHK_ST_ABORTED && r.seq == number && r.tag == job.desc.tag && r.opcode == job.desc.opcode,
               "%s: record status %s seq %u tag 0x%x opcode %u, expected ABORTED seq %u tag 0x%x opcode %u", what,
               status_name(r.status), r.seq, r.tag, r.opcode, number, job.desc.tag, job.desc.opcode);
    }
    uint64_t bound = bound_of(c.op, c.pset, uint64_t(bench.mem->config().latency));
    uint64_t latency = record_valid > accepted ? record_valid - accepted : 0;
    std::printf("%s: compute from cycle %lu of the job, abort accepted in compute cycle %ld, out of RUN in %ld, "
                "record AWVALID %lu cycles after the abort, bound %lu\n",
                what, (unsigned long)(compute_start - doorbell), long(accepted - compute_start),
                long(run_end - compute_start), (unsigned long)latency, (unsigned long)bound);
    TB_CHECK(bound > 0, "%s: no bound for the program", what);
    TB_CHECK(record_valid > accepted && latency <= bound,
             "%s: AWVALID of the record %lu cycles after the abort, bound %lu", what, (unsigned long)latency,
             (unsigned long)bound);
    record_addr = 0;
    TB_CHECK(bench.keybus->offers().empty(), "%s: key-bus offer under the memory policy", what);
    if (job.desc.key_addr) {
      TB_CHECK(bench.mem->written_in(job.desc.key_addr, 32) == 0, "%s: K written under ABORTED", what);
    }

    // The next job
    if (c.op == Op::DECAPS) restore_decaps_key(c.pset);
    std::string next = name + " next job";
    run_clean(c.op, c.pset, next.c_str());
  }
};

}  // namespace

TOP_TEST(top_stop_bound) {
  BoundTest test(argc, argv);
  std::vector<BoundCase> cases;
  for (Op op : {Op::KEYGEN, Op::ENCAPS, Op::DECAPS, Op::IMPORT}) {
    for (int pset : {DHK_PSET_512, DHK_PSET_768, DHK_PSET_1024}) cases.push_back({op, pset});
  }
  cases.push_back({Op::ZEROIZE, DHK_PSET_512});
  cases = select_cases(cases, argc, argv);
  std::vector<std::string> names = {"power_up"};
  for (const BoundCase& c : cases) names.push_back(c.name());
  test.bench.plan(names);
  test.start();
  for (const BoundCase& c : cases) test.run(c);
  return test.bench.finish();
}
