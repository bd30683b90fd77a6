#include <array>
#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "../top_forcing.h"
#include "../top_kburst.h"

namespace {

using namespace top;
using namespace top::kburst;

constexpr uint64_t FATAL_LIMIT = 20000;
// A stop in the output phase ends within 187 + L cycles (L = 100 here), so a record or K burst
// that FATAL failed to hold back would come well inside the quiet window.
constexpr uint64_t QUIET_CYCLES = 1000;
constexpr int RECOVERY_PSET = DHK_PSET_512;

// INTERNAL FAULT AT THE K BURST
// No unit can be made to drop a command at the K burst, so the fault is raised by forcing
// i_unit_fault of dhk_seq, the OR of the unit faults, high for the one cycle F. The sequencer
// registers its rise and passes it on as o_fault in the next cycle, so dhk_host takes the
// fault as its FATAL event in cycle T = F + 1, as it would for a command dropped in cycle F - 1.
class KfaultTest : public KSweep {
 public:
  KfaultTest(int argc, char** argv) : KSweep("top_kfault", argc, argv, 0x6B00), forcing(signals) {
    seq_fault = signals.find(signals.outermost_scope({"i_seq_fault", "o_dma_stop", "i_job_done"}), "i_seq_fault");
    bench.monitors.push_back([this] { pulse(); });
  }

  Forcing forcing;
  SignalRef seq_fault;  // i_seq_fault of dhk_host

  bool probes_found() {
    bool found = forcing.unit_fault_found() && seq_fault.found();
    TB_CHECK(found, "force signals of i_unit_fault of dhk_seq ('%s') or i_seq_fault of dhk_host not found",
             forcing.seq_scope.c_str());
    return found;
  }

  bool ready() override { return probes_found(); }

  // FAULT PULSE
  // Forced in the monitor of cycle F and evaluated at once, so the edge that ends F samples it.
  uint64_t raise_cycle = 0;
  uint64_t fault_cycle = 0;  // first cycle of i_seq_fault from F on
  bool fault_before = false;

  void pulse() {
    if (!raise_cycle || !bench.top->i_rst_n) return;
    if (bench.cycle == raise_cycle) {
      fault_before = seq_fault.value() != 0;
      forcing.raise_unit_fault(true);
      bench.top->eval();
    } else if (bench.cycle == raise_cycle + 1) {
      forcing.raise_unit_fault(false);
      bench.top->eval();
    }
    if (bench.cycle >= raise_cycle && !fault_cycle && seq_fault.value()) fault_cycle = bench.cycle;
  }

  // FAULTED RUN
  void stop_at(const Sweep& sweep, const Point& point, std::array<Job, 2>& pair, const Start& at, uint64_t doorbell,
               const Profile& prof) override {
    const std::string& name = point.name;
    const char* what = name.c_str();
    long offset = point.offset;
    if (!probes_found()) return;
    uint64_t raise = doorbell + uint64_t(long(prof.k_burst) + offset);
    bench.ticks(raise - bench.cycle);
    raise_cycle = raise;
    fault_cycle = 0;

    bool fatal = bench.wait_for([&] { return (sw.status() & DHK_STATUS_FATAL_MASK) != 0; }, FATAL_LIMIT,
                                (name + ": STATUS.FATAL").c_str());
    uint64_t stop = fault_cycle;
    TB_CHECK(!fault_before && stop == raise + 1,
             "%s: i_seq_fault of dhk_host first high in cycle F%+ld, expected F+1 (high ahead of F: %d)", what,
             stop ? long(stop) - long(raise) : -1L, int(fault_before));
    if (!stop) stop = raise + 1;
    uint32_t status = sw.status();
    uint32_t irq = bench.read(DHK_REG_IRQ_STATUS);
    TB_CHECK(fatal && (status & DHK_STATUS_FAULT_MASK) != 0, "%s: STATUS 0x%08x, expected FATAL and FAULT", what,
             status);
    TB_CHECK((irq & DHK_IRQ_FATAL_MASK) != 0, "%s: IRQ_STATUS 0x%x without FATAL", what, irq);

    // Late bursts would come within the quiet window
    bench.ticks(QUIET_CYCLES);
    bench.wait_for([&] { return bench.mem->idle(); }, STOP_LIMIT, "memory idle");
    status = sw.status();
    irq = bench.read(DHK_REG_IRQ_STATUS);
    uint16_t count = sw.comp_count();
    bool fatal_held = (status & DHK_STATUS_FATAL_MASK) && (status & DHK_STATUS_FAULT_MASK);
    TB_CHECK(fatal_held && DHK_FIELD(status, STATUS_QUEUED) == 0,
             "%s: STATUS 0x%08x after the quiet window, expected FATAL, FAULT and QUEUED zero", what, status);

    // The record of the first job only if taken by T, one cycle ahead of its AWVALID
    bool record_taken = doorbell + prof.record <= stop + 1;
    Bytes poison(DHK_COMP_BYTES, 0xEE);
    bool first_written = bench.mem->read_bytes(sw.comp_entry(pair[0].number), DHK_COMP_BYTES) != poison;
    bool second_written = bench.mem->read_bytes(sw.comp_entry(pair[1].number), DHK_COMP_BYTES) != poison;
    TB_CHECK(!second_written, "%s: record of the queued job written in FATAL", what);
    if (record_taken) {
      const Burst* record = watch.first_at(at.bursts, sw.comp_entry(pair[0].number));
      TB_CHECK(record && record->valid_cycle == doorbell + prof.record,
               "%s: the record taken by T was not issued in cycle R", what);
      check_record(what, sw.record_at(pair[0].number), pair[0], DHK_ST_OK);
    } else {
      TB_CHECK(!first_written, "%s: record of the faulted job written, status %s", what,
               status_name(sw.record_at(pair[0].number).status));
    }
    wait_settled_fatal();
    encaps_model(pair, at, 1);
    check_run(what, sweep, pair, at, doorbell, prof, stop);
    const Burst* k_burst = watch.first_at(at.bursts, pair[0].desc.key_addr);
    std::printf("%s: fault raised in cycle F = A%+ld, T = F+%ld = A%+ld = R%+ld, K burst %s, %s, STATUS 0x%08x "
                "IRQ_STATUS 0x%x COMP_COUNT %u\n",
                what, offset, long(stop - raise), long(stop - doorbell) - long(prof.k_burst),
                long(stop - doorbell) - long(prof.record),
                k_burst ? (k_burst->valid_cycle <= stop ? "issued by T and written whole" : "issued after T")
                        : "not issued, buffer untouched",
                first_written ? "record written" : "no record", status, irq, count);

    // The DECAPS after recovery runs only at the ends of the sweep and on both sides of the K and
    // record edges, because it costs many times the rest of a point
    long last = long(prof.record - prof.k_burst);
    bool decaps_point = offset == -BEFORE_K || offset == -2 || offset == -1 || offset == last - 3 ||
                        offset == last - 2 || offset == last;
    recover(name, decaps_point);
  }

  // The keyslot zeroizer may still run once the job is cleared, the engine stays in FATAL
  void wait_settled_fatal() {
    bench.wait_for([&] { return !stores.zeroize_busy(); }, STOP_LIMIT, "zeroizer idle");
    bench.ticks(4);
  }

  // Out of FATAL by soft reset, then a DECAPS against the model
  void recover(const std::string& name, bool decaps) {
    const char* what = name.c_str();
    forcing.release();
    raise_cycle = 0;
    bench.write_ok(DHK_REG_CTRL, DHK_CTRL_SOFT_RESET_MASK);
    bool idle = bench.wait_for(
        [&] { return (sw.status() & (DHK_STATUS_BUSY_MASK | DHK_STATUS_FATAL_MASK)) == 0; }, STOP_LIMIT,
        (name + ": STATUS.BUSY and FATAL clear after the soft reset").c_str());
    uint32_t status = sw.status();
    uint32_t counts[4] = {bench.read(DHK_REG_DESC_TAIL), bench.read(DHK_REG_DESC_HEAD), bench.read(DHK_REG_COMP_HEAD),
                          bench.read(DHK_REG_COMP_COUNT)};
    TB_CHECK(idle && (status & (DHK_STATUS_FATAL_MASK | DHK_STATUS_FAULT_MASK | DHK_STATUS_QUEUED_MASK)) == 0,
             "%s: STATUS 0x%08x after the soft reset", what, status);
    TB_CHECK(counts[0] == 0 && counts[1] == 0 && counts[2] == 0 && counts[3] == 0,
             "%s: DESC_TAIL %u DESC_HEAD %u COMP_HEAD %u COMP_COUNT %u after the soft reset", what, counts[0],
             counts[1], counts[2], counts[3]);
    sw.forget_counts();
    for (uint32_t i = 0; i < (1u << sw.comp_log2); ++i) sw.poison_record(uint16_t(i));
    sw.clear_irq();
    wait_settled();
    if (!decaps) return;
    JobResult result = jobs.decaps_fresh(RECOVERY_PSET, RECOVERY_PSET, home[size_t(RECOVERY_PSET)],
                                         (name + " DECAPS after the soft reset").c_str());
    std::printf("%s: DECAPS after the soft reset, status %s in %lu cycles\n", what,
                result.completed ? status_name(result.record.status) : "none", (unsigned long)result.cycles);
  }
};

}  // namespace

TOP_TEST(top_kfault) {
  KfaultTest test(argc, argv);
  return test.run_all(sweeps_of({Stop::FAULT}), argc, argv);
}
