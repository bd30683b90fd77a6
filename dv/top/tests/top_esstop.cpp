#include <array>
#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "../top_forcing.h"
#include "../top_kburst.h"
#include "../top_ports.h"

namespace {

using namespace top;
using namespace top::kburst;

constexpr long AROUND = 3;            // stops ahead of the first entropy word and past the last
constexpr long PAUSE_STEP = 8;        // stride of the stops inside the ENCAPS pause
constexpr int TARGET_SLOT = 0;        // KEYGEN target, holds the ML-KEM-512 key before the sweep
constexpr int QUEUED_SLOT = 3;        // empty, so the queued DECAPS ends in SLOT_EMPTY
constexpr uint32_t REGION = 0x50000;  // of every buffer area

// Cycles from the CTRL write to the first AWVALID of the ABORTED record, the larger column of
// the stop bound table at L = 100
constexpr uint64_t KEYGEN512_BOUND = 1503;
constexpr uint64_t ENCAPS512_BOUND = 1136;

// STOPS IN THE ENTROPY LOAD
// The source offers a word in every cycle. The unstopped run gives E, the cycle of the first
// entropy word of the first job, the cycle of its last one and the longest pause between two
// words. Every cycle from E - AROUND to AROUND past the last word is then stopped once by an
// abort and once by a soft reset. The pause of ENCAPS between its reseed and its seed words is
// about 150 cycles long, so inside it only every PAUSE_STEP-th cycle more than AROUND from a word
// is stopped, to keep the cost down.
class EsstopTest : public KSweep {
 public:
  EsstopTest(int argc, char** argv) : KSweep("top_esstop", argc, argv, 0x4500), ports(bench), state(signals) {
    slot_valid = signals.find(stores.scope(), "o_slot_valid");
    bench.monitors.push_back([this] { sample(); });
  }

  PortLog ports;
  WorkingState state;
  SignalRef slot_valid;
  size_t events_at = 0;     // port events before the doorbell of the sweep
  uint64_t ready_last = 0;  // last cycle with o_es_ready high
  uint64_t valid_low = 0;   // first cycle with the target valid bit low since the snapshot
  uint64_t last_read = 0;   // AR handshake of the last register read

  void sample() {
    Vdhk_top* top = bench.top;
    if (!top->i_rst_n) return;
    if (top->o_es_ready) ready_last = bench.cycle;
    if (top->i_axil_arvalid && top->o_axil_arready) last_read = bench.cycle;
    if (!valid_low && !((slot_valid.value() >> TARGET_SLOT) & 1u)) valid_low = bench.cycle;
  }

  bool ready() override {
    TB_CHECK(slot_valid.found(), "o_slot_valid of dhk_keyslot not found");
    TB_CHECK(state.found(), "working state not found:%s", state.missing().c_str());
    return slot_valid.found() && state.found();
  }

  Start snapshot() override {
    events_at = ports.size();
    valid_low = 0;
    return KSweep::snapshot();
  }

  static uint32_t output_bytes(const Job& job) {
    const dhk::Params p = dhk::params(int(job.desc.pset));
    if (job.desc.opcode == DHK_OP_KEYGEN) return uint32_t(p.ek_bytes);
    return job.desc.opcode == DHK_OP_ENCAPS ? uint32_t(p.ct_bytes) : 0;
  }

  static uint64_t stop_bound(const Sweep& sweep) {
    return sweep.op == Op::KEYGEN ? KEYGEN512_BOUND : ENCAPS512_BOUND;
  }

  // JOBS
  // The first job, of the sweep's program, is the one the stop meets. The second is a DECAPS of
  // the empty slot, still queued at the stop, which ends at its descriptor checks when it runs.
  Job make_job(const Sweep& sweep, int which) override {
    if (which == 1) {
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
      bench.mem->write_bytes(d.key_addr, k_pattern(1));
      return job;
    }
    if (sweep.op != Op::KEYGEN) return program_job(sweep, 0, REGION, DHK_POLICY_MEMORY, k_pattern(0));
    Job job;
    Descriptor& d = job.desc;
    d.opcode = DHK_OP_KEYGEN;
    d.pset = uint32_t(sweep.pset);
    d.slot = TARGET_SLOT;
    d.tag = uint16_t(tag_base + jobs.next_tag());
    d.out_addr = OUT_AREA + job_area(REGION, 0);
    bench.mem->write_bytes(d.out_addr, Bytes(output_bytes(job), OUT_FILL));
    job.words = long(seed_job_words(2));
    return job;
  }

  // Cycles of the entropy words since the snapshot
  std::vector<uint64_t> word_cycles() const {
    std::vector<uint64_t> out;
    const std::vector<PortEvent>& events = ports.events();
    for (size_t i = events_at; i < events.size(); ++i) {
      if (events[i].kind == PortEvent::ES_WORD) out.push_back(events[i].cycle);
    }
    return out;
  }

  // MODEL
  // ek and the target slot of a KEYGEN, c and K of an ENCAPS, from the words the job took from
  // `first` on. Every other slot keeps every word of `before`.
  void check_model(const char* what, const Job& job, size_t first, const std::array<SlotImage, KEYSLOTS>& before) {
    const Descriptor& d = job.desc;
    int pset = int(d.pset);
    const std::vector<uint32_t>& taken = bench.entropy->taken();
    int target = -1;
    ModelKey generated;
    if (d.opcode == DHK_OP_KEYGEN) {
      std::vector<Bytes> seeds = draw_seeds(taken, first, 2).seeds;
      generated.pset = pset;
      generated.d = seeds[0];
      generated.z = seeds[1];
      generated.pair = dhk::mlkem_keygen(pset, seeds[0].data(), seeds[1].data());
      TB_CHECK(bench.mem->read_bytes(d.out_addr, output_bytes(job)) == generated.pair.ek,
               "%s: ek differs from the model", what);
      target = int(d.slot);
    } else {
      Bytes m = draw_seeds(taken, first, 1).seeds[0];
      dhk::EncapsResult expected = dhk::mlkem_encaps(pset, job.peer_ek, m.data());
      TB_CHECK(bench.mem->read_bytes(d.out_addr, output_bytes(job)) == expected.c, "%s: c differs from the model",
               what);
      TB_CHECK(bench.mem->read_bytes(d.key_addr, 32) == expected.K, "%s: K differs from the model", what);
    }
    std::array<SlotImage, KEYSLOTS> after = stores.all();
    uint32_t valid_bits = sw.slot_valid();
    for (int s = 0; s < KEYSLOTS; ++s) {
      std::string why = s == target ? slot_matches_key(after[size_t(s)], generated)
                                    : slot_same(before[size_t(s)], after[size_t(s)], false);
      TB_CHECK(why.empty(), "%s: slot %d: %s", what, s, why.c_str());
      TB_CHECK(((valid_bits >> s) & 1u) == uint32_t(after[size_t(s)].valid),
               "%s: STATUS.SLOT_VALID bit %d differs from the slot", what, s);
    }
  }

  // Every burst complete and in the ring, or an output of the first job when it was not stopped.
  // `stop` is the cycle the stop took effect, or 0 for the unstopped run.
  void check_bursts(const char* what, const Start& at, const Job& job, uint64_t stop, Stop kind) {
    bool stopped = stop != 0;
    int records = 0;
    for (size_t i = at.bursts; i < watch.bursts.size(); ++i) {
      const Burst& burst = watch.bursts[i];
      uint32_t end = burst.addr + 16u * uint32_t(burst.beats_expected);
      TB_CHECK(burst.beats == burst.beats_expected && burst.last_ok, "%s: burst at 0x%08x got %d of %d beats%s", what,
               burst.addr, burst.beats, burst.beats_expected, burst.last_ok ? "" : ", WLAST misplaced");
      bool ring = in_ring(burst.addr) && burst.beats_expected == 1;
      bool output = !stopped && burst.addr >= job.desc.out_addr && end <= job.desc.out_addr + output_bytes(job);
      bool key = !stopped && job.desc.opcode == DHK_OP_ENCAPS && burst.addr == job.desc.key_addr &&
                 burst.beats_expected == 2;
      records += ring;
      TB_CHECK(ring || output || key, "%s: write burst at 0x%08x of %d beats, AWVALID in cycle T%+ld", what,
               burst.addr, burst.beats_expected, long(burst.valid_cycle) - long(stop));
    }
    int want = stopped && kind == Stop::SOFT_RESET ? 0 : 2;
    TB_CHECK(records == want, "%s: %d record bursts, expected %d", what, records, want);
    TB_CHECK(watch.stray_beats == at.stray_beats, "%s: %ld W beats without a burst", what,
             watch.stray_beats - at.stray_beats);
  }

  // UNSTOPPED RUN
  // Both jobs to their records. Gives E and the last entropy word of the first job, the first
  // AWVALID of its record and, for KEYGEN, the cycle its target valid bit fell.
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

    // The queued job takes no entropy
    std::vector<uint64_t> words = word_cycles();
    long taken = long(bench.entropy->taken().size() - at.words);
    TB_CHECK(taken == pair[0].words && long(words.size()) == taken, "%s: %ld entropy words taken (%zu on the port), "
             "expected %ld", what, taken, words.size(), pair[0].words);
    const Burst* record = watch.first_at(at.bursts, sw.comp_entry(pair[0].number));
    TB_CHECK(record, "%s: record burst of the first job not seen", what);
    if (!words.empty() && record) {
      prof.entropy_first = words.front() - doorbell;
      prof.entropy_last = words.back() - doorbell;
      prof.record = record->valid_cycle - doorbell;
      prof.pause_from = prof.pause_to = prof.entropy_first;
      for (size_t i = 1; i < words.size(); ++i) {
        if (words[i] - words[i - 1] > prof.pause_to - prof.pause_from) {
          prof.pause_from = words[i - 1] - doorbell;
          prof.pause_to = words[i] - doorbell;
        }
      }
    }
    if (sweep.op == Op::KEYGEN) {
      TB_CHECK(valid_low > doorbell, "%s: valid bit of the target slot never fell", what);
      if (valid_low > doorbell) prof.slot_clear = valid_low - doorbell;
    }
    if (expected) {
      TB_CHECK(prof.entropy_first == expected->entropy_first && prof.entropy_last == expected->entropy_last &&
                   prof.record == expected->record && prof.slot_clear == expected->slot_clear &&
                   prof.pause_from == expected->pause_from && prof.pause_to == expected->pause_to,
               "%s: entropy words %lu to %lu, record %lu and valid bit low %lu, the first unstopped run had %lu to "
               "%lu, %lu and %lu", what, (unsigned long)prof.entropy_first, (unsigned long)prof.entropy_last,
               (unsigned long)prof.record, (unsigned long)prof.slot_clear, (unsigned long)expected->entropy_first,
               (unsigned long)expected->entropy_last, (unsigned long)expected->record,
               (unsigned long)expected->slot_clear);
    }

    check_ports(what, at);
    TB_CHECK(bench.keybus->offers().size() == at.offers, "%s: key-bus offer under the memory policy", what);
    check_bursts(what, at, pair[0], 0, Stop::ABORT);
    TB_CHECK(bench.mem->written_in(pair[1].desc.key_addr, 32) == 0, "%s: K buffer of the queued DECAPS written", what);
    check_model(what, pair[0], at.words, at.slots);

    // Runs of words in consecutive cycles
    std::string runs;
    for (size_t i = 0; i < words.size(); ++i) {
      if (i > 0 && words[i] == words[i - 1] + 1) continue;
      size_t end = i;
      while (end + 1 < words.size() && words[end + 1] == words[end] + 1) ++end;
      char text[48];
      std::snprintf(text, sizeof text, " E+%lu to E+%lu (%zu),", (unsigned long)(words[i] - words.front()),
                    (unsigned long)(words[end] - words.front()), end - i + 1);
      runs += text;
    }
    char valid_text[64] = "";
    if (sweep.op == Op::KEYGEN) {
      std::snprintf(valid_text, sizeof valid_text, ", target valid bit low from %lu", (unsigned long)prof.slot_clear);
    }
    std::printf("%s: entropy words in cycles%s E = %lu cycles after the doorbell%s, record AWVALID at %lu\n", what,
                runs.c_str(), (unsigned long)prof.entropy_first, valid_text, (unsigned long)prof.record);
    return prof;
  }

  // POINTS OF THE SWEEP
  uint64_t origin(const Profile& prof) const override { return prof.entropy_first; }

  bool profile_ok(const std::string& base, bool received, const Profile& prof, uint64_t doorbell) override {
    bool profiled = received && prof.entropy_first > uint64_t(AROUND) + lite_latency + 1 &&
                    prof.entropy_last > prof.entropy_first && prof.record > prof.entropy_last &&
                    prof.doorbell == doorbell;
    TB_CHECK(profiled, "%s: no entropy words from the unstopped run, or its doorbell at cycle %lu and not %lu",
             base.c_str(), (unsigned long)prof.doorbell, (unsigned long)doorbell);
    return profiled;
  }

  std::vector<Point> points(const Sweep& sweep, const Profile& prof) const override {
    std::vector<Point> out;
    long last = long(prof.entropy_last - prof.entropy_first) + AROUND;
    long pause_from = long(prof.pause_from - prof.entropy_first) + AROUND;
    long pause_to = long(prof.pause_to - prof.entropy_first) - AROUND;
    for (Stop kind : {Stop::ABORT, Stop::SOFT_RESET}) {
      Sweep stopped = {sweep.op, sweep.pset, kind};
      for (long offset = -AROUND; offset <= last; ++offset) {
        bool paused = offset > pause_from && offset < pause_to && (offset - pause_from) % PAUSE_STEP != 0;
        if (sweep.op == Op::ENCAPS && paused) continue;
        out.push_back({kind, offset, point_name(stopped, 'E', offset)});
      }
    }
    return out;
  }

  // NEXT JOB
  // The stopped job again with fresh entropy, against the model
  void run_next(const char* what_text, const Job& stopped) {
    std::string name = std::string(what_text) + " next job";
    const char* what = name.c_str();
    Job job = stopped;
    Descriptor& d = job.desc;
    d.tag = uint16_t(tag_base + jobs.next_tag());
    bench.mem->write_bytes(d.out_addr, Bytes(output_bytes(job), OUT_FILL));
    if (d.opcode == DHK_OP_ENCAPS) bench.mem->write_bytes(d.key_addr, k_pattern(0));
    bench.mem->clear_written();
    std::array<SlotImage, KEYSLOTS> before = stores.all();
    size_t first = bench.entropy->taken().size();
    JobResult result = sw.run(d, JOB_LIMIT);
    TB_CHECK(result.completed && result.record.status == DHK_ST_OK, "%s: status %s", what,
             status_name(result.record.status));
    TB_CHECK(result.entropy_words == job.words, "%s: %ld entropy words taken, expected %ld", what,
             result.entropy_words, job.words);
    wait_settled();
    check_model(what, job, first, before);
  }

  // STOPPED RUN
  void stop_at(const Sweep& sweep, const Point& point, std::array<Job, 2>& pair, const Start& at, uint64_t doorbell,
               const Profile& prof) override {
    const char* what = point.name.c_str();
    Stop kind = point.stop;
    long offset = point.offset;
    uint64_t stop = uint64_t(long(doorbell + prof.entropy_first) + offset);
    bench.ticks(stop - lite_latency - bench.cycle);
    uint32_t ctrl = kind == Stop::ABORT ? DHK_CTRL_ABORT_MASK : DHK_CTRL_SOFT_RESET_MASK;
    bench.write_ok(DHK_REG_CTRL, ctrl);
    TB_CHECK(watch.lite_aw_cycle == stop && watch.lite_w_cycle == stop && bench.write_accept_cycle == stop &&
                 (bench.write_accept_addr & 0xFFCu) == DHK_REG_CTRL,
             "%s: CTRL write handshakes AW in cycle %lu and W in cycle %lu, aimed at %lu", what,
             (unsigned long)watch.lite_aw_cycle, (unsigned long)watch.lite_w_cycle, (unsigned long)stop);

    // The job has stopped by the first AWVALID of its ABORTED record, or once STATUS.BUSY reads
    // low after a soft reset
    uint64_t stopped_by = 0;
    if (kind == Stop::ABORT) {
      Aborted ended = wait_abort(what, at);
      if (ended.records.size() == 2) {
        check_record(what, ended.records[0], pair[0], DHK_ST_ABORTED);
        check_record(what, ended.records[1], pair[1], DHK_ST_ABORTED);
      }
      uint32_t want = DHK_IRQ_DONE_MASK | DHK_IRQ_ERROR_MASK;
      TB_CHECK(ended.irq_first == want && ended.irq_all == want,
               "%s: IRQ_STATUS 0x%x after the first record and 0x%x after both", what, ended.irq_first, ended.irq_all);
      sw.clear_irq();
      const Burst* record = watch.first_at(at.bursts, sw.comp_entry(pair[0].number));
      TB_CHECK(record, "%s: record burst of the stopped job not seen", what);
      stopped_by = record ? record->valid_cycle : 0;
      TB_CHECK(!record || stopped_by - stop <= stop_bound(sweep),
               "%s: ABORTED record AWVALID %lu cycles after the CTRL write, bound %lu", what,
               (unsigned long)(stopped_by - stop), (unsigned long)stop_bound(sweep));
    } else {
      bench.wait_for([&] { return (sw.status() & DHK_STATUS_BUSY_MASK) == 0; }, STOP_LIMIT,
                     "STATUS.BUSY low after the soft reset");
      stopped_by = last_read;
      uint32_t irq = wait_soft_reset(what);
      TB_CHECK(irq == 0, "%s: IRQ_STATUS 0x%x after the soft reset, expected 0", what, irq);
      Bytes poison(DHK_COMP_BYTES, 0xEE);
      for (const Job& job : pair) {
        TB_CHECK(bench.mem->read_bytes(sw.comp_entry(job.number), DHK_COMP_BYTES) == poison,
                 "%s: record of tag 0x%x written", what, job.desc.tag);
      }
    }
    bench.wait_for([&] { return bench.mem->idle(); }, STOP_LIMIT, "memory idle");
    wait_settled();

    // Writes: the records of an abort and nothing else
    const Job& job = pair[0];
    check_ports(what, at);
    TB_CHECK(bench.keybus->offers().size() == at.offers, "%s: key-bus offer under the memory policy", what);
    check_bursts(what, at, job, stop, kind);
    TB_CHECK(bench.mem->written_in(job.desc.out_addr, output_bytes(job)) == 0 &&
                 bench.mem->read_bytes(job.desc.out_addr, output_bytes(job)) == Bytes(output_bytes(job), OUT_FILL),
             "%s: output buffer of the stopped job written", what);
    if (job.desc.opcode == DHK_OP_ENCAPS) {
      TB_CHECK(bench.mem->written_in(job.desc.key_addr, 32) == 0 &&
                   bench.mem->read_bytes(job.desc.key_addr, 32) == k_pattern(0),
               "%s: K buffer of the stopped job written", what);
    }
    TB_CHECK(bench.mem->written_in(pair[1].desc.key_addr, 32) == 0, "%s: K buffer of the queued DECAPS written", what);

    // Entropy: no more words than the job's own, none once it has stopped, and o_es_ready low
    // from then on
    std::vector<uint64_t> words = word_cycles();
    long taken = long(bench.entropy->taken().size() - at.words);
    long before_stop = 0;
    for (uint64_t cycle : words) before_stop += cycle < stop;
    long after_stop = long(words.size()) - before_stop;
    uint64_t first_word = doorbell + prof.entropy_first;
    uint64_t last_word = doorbell + prof.entropy_last;
    TB_CHECK(long(words.size()) == taken, "%s: %ld words taken by the source model, %zu on the port", what, taken,
             words.size());
    TB_CHECK(taken <= job.words, "%s: %ld entropy words taken, the job has %ld", what, taken, job.words);
    TB_CHECK(stop > first_word || before_stop == 0, "%s: %ld entropy words before a stop at E%+ld", what,
             before_stop, offset);
    TB_CHECK(stop <= last_word || (before_stop == job.words && after_stop == 0),
             "%s: %ld entropy words before and %ld after a stop past the last word", what, before_stop, after_stop);
    TB_CHECK(words.empty() || words.back() < stopped_by, "%s: entropy word in cycle %lu, the job had stopped by %lu",
             what, (unsigned long)(words.empty() ? 0 : words.back()), (unsigned long)stopped_by);
    TB_CHECK(ready_last < stopped_by, "%s: o_es_ready high in cycle T%+ld, the job had stopped by T%+ld", what,
             long(ready_last) - long(stop), long(stopped_by) - long(stop));

    // Working state
    long bank_words = state.bank_words();
    std::string live = state.live_registers();
    TB_CHECK(bank_words == 0, "%s: %ld bank words not zero after the stop", what, bank_words);
    TB_CHECK(live.empty(), "%s: not zero after the stop:%s", what, live.c_str());

    // Keyslots: the KEYGEN target zeroized once its valid bit has fallen, and kept or zeroized
    // before that. The others keep every word.
    std::array<SlotImage, KEYSLOTS> after = stores.all();
    uint32_t valid_bits = sw.slot_valid();
    const char* target_state = "";
    for (int s = 0; s < KEYSLOTS; ++s) {
      const SlotImage& now = after[size_t(s)];
      std::string kept = slot_same(at.slots[size_t(s)], now, false);
      if (job.desc.opcode == DHK_OP_KEYGEN && s == int(job.desc.slot)) {
        bool zeroized = now.all_zero() && !now.valid && now.policy == 0;
        bool may_keep = stop < doorbell + prof.slot_clear;
        target_state = zeroized ? "zeroized" : kept.empty() ? "kept" : "changed";
        TB_CHECK(zeroized || (may_keep && kept.empty()), "%s: target slot %d %s, a stop at V%+ld must zeroize it (%s)",
                 what, s, target_state, long(stop) - long(doorbell + prof.slot_clear), now.census().c_str());
      } else {
        TB_CHECK(kept.empty(), "%s: slot %d: %s", what, s, kept.c_str());
      }
      TB_CHECK(((valid_bits >> s) & 1u) == uint32_t(now.valid), "%s: STATUS.SLOT_VALID bit %d differs from the slot",
               what, s);
    }
    std::printf("%s: CTRL write accepted in cycle %lu, T = E%+ld, %ld words before T and %ld from T on, stopped by "
                "T%+ld%s%s\n",
                what, (unsigned long)stop, offset, before_stop, after_stop, long(stopped_by) - long(stop),
                *target_state ? ", target slot " : "", target_state);

    if (kind == Stop::SOFT_RESET) sw.forget_counts();
    run_next(what, job);
  }
};

}  // namespace

TOP_TEST(top_esstop) {
  EsstopTest test(argc, argv);
  std::vector<Sweep> sweeps = {{Op::KEYGEN, DHK_PSET_512, Stop::EACH_CTRL},
                               {Op::ENCAPS, DHK_PSET_512, Stop::EACH_CTRL}};
  return test.run_all(sweeps, argc, argv);
}
