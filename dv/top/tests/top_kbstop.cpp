#include <array>
#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "../top_kburst.h"

namespace {

using namespace top;
using namespace top::kburst;

constexpr int BEFORE_OFFER = 16;   // first stop, cycles ahead of the offer
constexpr int NEXT_JOB_FROM = -1;  // stops from O-1 on are followed by a DECAPS
constexpr int QUEUED_SLOT = 3;     // empty, so the queued DECAPS ends in SLOT_EMPTY
constexpr uint8_t K_FILL = 0x3C;
constexpr uint32_t REGION = 0x60000;  // of every buffer area

// KEY-BUS STOPS BEFORE THE OFFER
// The three slots hold their keys under the key-bus policy. Every point of a sweep is stopped
// once by an abort and once by a soft reset, from BEFORE_OFFER cycles ahead of O up to O.
class KbstopTest : public KSweep {
 public:
  KbstopTest(int argc, char** argv) : KSweep("top_kbstop", argc, argv, 0x7C00) {}

  // The consumer takes every offer in its first cycle
  void start() override {
    power_up_and_import(DHK_POLICY_KEYBUS);
    uint32_t status = sw.status();
    TB_CHECK(DHK_FIELD(status, STATUS_SLOT_VALID) == 7u && DHK_FIELD(status, STATUS_SLOT_POLICY) == 7u,
             "STATUS 0x%08x after the key-bus IMPORTs", status);
  }

  // JOBS
  // The first job, of the sweep's program, is the one the stop meets. The second is a DECAPS
  // of the empty slot, still queued at the stop, which ends at its descriptor checks when it
  // runs. A DECAPS takes the key-bus policy from its slot, an ENCAPS from its descriptor.
  Job make_job(const Sweep& sweep, int which) override {
    if (which == 0) return program_job(sweep, 0, REGION, DHK_POLICY_KEYBUS, Bytes(32, K_FILL));
    Job job;
    Descriptor& d = job.desc;
    d.opcode = DHK_OP_DECAPS;
    d.pset = uint32_t(sweep.pset);
    d.slot = QUEUED_SLOT;
    d.tag = uint16_t(tag_base + jobs.next_tag());
    d.in_addr = CT_AREA + job_area(REGION, 1);
    d.key_addr = k_buffer(REGION, 1);
    job.c_bytes = uint32_t(dhk::params(sweep.pset).ct_bytes);
    bench.mem->write_bytes(d.in_addr, Bytes(job.c_bytes, OUT_FILL));
    bench.mem->write_bytes(d.key_addr, Bytes(32, K_FILL));
    return job;
  }

  Start snapshot() override {
    uint32_t slot_policy = DHK_FIELD(sw.status(), STATUS_SLOT_POLICY);
    Start at = KSweep::snapshot();
    at.slot_policy = slot_policy;
    return at;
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
  void check_keybus_run(const char* what, const Sweep& sweep, const std::array<Job, 2>& pair, const Start& at,
                        uint64_t stop, Stop kind) {
    check_ports(what, at);
    TB_CHECK(!bench.keybus->offering(), "%s: key-bus offer still open", what);

    // Records and c only, c never after the stop and no record after a soft reset
    for (size_t i = at.bursts; i < watch.bursts.size(); ++i) {
      const Burst& burst = watch.bursts[i];
      bool ring = in_ring(burst.addr) && burst.beats_expected == 1;
      bool output = false;
      for (const Job& job : pair) {
        output = output || (job.desc.opcode == DHK_OP_ENCAPS && burst.addr >= job.desc.out_addr &&
                            burst.addr + 16u * uint32_t(burst.beats_expected) <= job.desc.out_addr + job.c_bytes);
      }
      TB_CHECK(ring || output, "%s: write burst at 0x%08x of %d beats", what, burst.addr, burst.beats_expected);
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

    std::array<SlotImage, KEYSLOTS> after = stores.all();
    uint32_t status = sw.status();
    check_slots(what, sweep, at, after, DHK_FIELD(status, STATUS_SLOT_VALID));
    TB_CHECK(DHK_FIELD(status, STATUS_SLOT_VALID) == 7u && DHK_FIELD(status, STATUS_SLOT_POLICY) == at.slot_policy,
             "%s: STATUS 0x%08x, slots 0 to 2 valid under the key-bus policy expected", what, status);
  }

  // UNSTOPPED RUN
  // Both jobs to their records. Gives O, the first cycle of the offer of the first job, and
  // the first AWVALID of its record, in cycles from the doorbell.
  Profile finish_unstopped(const char* what, const Sweep& sweep, std::array<Job, 2>& pair, const Start& at,
                           uint64_t doorbell, const Profile* expected) override {
    Profile prof;
    prof.doorbell = doorbell;
    Records ended = wait_records(what, at);
    if (ended.list.size() == 2) {
      check_record(what, ended.list[0], pair[0], DHK_ST_OK);
      check_record(what, ended.list[1], pair[1], DHK_ST_SLOT_EMPTY);
    }
    uint32_t want_irq = DHK_IRQ_DONE_MASK | DHK_IRQ_ERROR_MASK;
    TB_CHECK(ended.irq == want_irq, "%s: IRQ_STATUS 0x%x, expected 0x%x", what, ended.irq, want_irq);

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
    check_keybus_run(what, sweep, pair, at, 0, Stop::ABORT);
    std::printf("%s: offer at O = %lu and record AWVALID at %lu cycles after the doorbell\n", what,
                (unsigned long)prof.offer, (unsigned long)prof.record);
    return prof;
  }

  // POINTS OF THE SWEEP
  uint64_t origin(const Profile& prof) const override { return prof.offer; }

  bool profile_ok(const std::string& base, bool received, const Profile& prof, uint64_t doorbell) override {
    bool profiled = received && prof.offer > uint64_t(BEFORE_OFFER) + lite_latency + 1 && prof.doorbell == doorbell;
    TB_CHECK(profiled, "%s: no O from the unstopped run, or its doorbell at cycle %lu and not %lu", base.c_str(),
             (unsigned long)prof.doorbell, (unsigned long)doorbell);
    return profiled;
  }

  std::vector<Point> points(const Sweep& sweep, const Profile&) const override {
    std::vector<Point> out;
    for (Stop kind : {Stop::ABORT, Stop::SOFT_RESET}) {
      Sweep stopped = {sweep.op, sweep.pset, kind};
      for (long offset = -BEFORE_OFFER; offset <= 0; ++offset) {
        out.push_back({kind, offset, point_name(stopped, 'O', offset)});
      }
    }
    return out;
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
  void stop_at(const Sweep& sweep, const Point& point, std::array<Job, 2>& pair, const Start& at, uint64_t doorbell,
               const Profile& prof) override {
    const char* what = point.name.c_str();
    Stop kind = point.stop;
    long offset = point.offset;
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
      Aborted ended = wait_abort(what, at);
      if (ended.records.size() == 2) {
        check_record(what, ended.records[0], pair[0], DHK_ST_ABORTED);
        check_record(what, ended.records[1], pair[1], DHK_ST_ABORTED);
        outcome = status_name(ended.records[0].status);
      }
      uint32_t want = DHK_IRQ_DONE_MASK | DHK_IRQ_ERROR_MASK;
      TB_CHECK(ended.irq_first == want && ended.irq_all == want,
               "%s: IRQ_STATUS 0x%x after the first record and 0x%x after both", what, ended.irq_first, ended.irq_all);
      sw.clear_irq();
    } else {
      uint32_t irq = wait_soft_reset(what);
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
    check_keybus_run(what, sweep, pair, at, stop, kind);
    std::printf("%s: CTRL write accepted in cycle %lu, T = O%+ld, %zu offer%s, %s\n", what, (unsigned long)stop,
                offset, seen, seen == 1 ? " taken" : "s", outcome);

    if (offset >= NEXT_JOB_FROM) {
      if (kind == Stop::SOFT_RESET) sw.forget_counts();
      next_decaps(what);
    }
  }
};

}  // namespace

TOP_TEST(top_kbstop) {
  KbstopTest test(argc, argv);
  return test.run_all(sweeps_of({Stop::EACH_CTRL}), argc, argv);
}
