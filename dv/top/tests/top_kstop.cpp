#include <array>
#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "../top_kburst.h"

namespace {

using namespace top;
using namespace top::kburst;

class KstopTest : public KSweep {
 public:
  KstopTest(int argc, char** argv) : KSweep("top_kstop", argc, argv, 0x6B00) {}

  // STOPPED RUN
  void stop_at(const Sweep& sweep, const Point& point, std::array<Job, 2>& pair, const Start& at, uint64_t doorbell,
               const Profile& prof) override {
    const char* what = point.name.c_str();
    long offset = point.offset;
    uint64_t stop = doorbell + uint64_t(long(prof.k_burst) + offset);
    bench.ticks(stop - lite_latency - bench.cycle);
    uint32_t ctrl = sweep.stop == Stop::ABORT ? DHK_CTRL_ABORT_MASK : DHK_CTRL_SOFT_RESET_MASK;
    bench.write_ok(DHK_REG_CTRL, ctrl);
    TB_CHECK(watch.lite_aw_cycle == stop && watch.lite_w_cycle == stop && bench.write_accept_cycle == stop &&
                 (watch.lite_aw_addr & 0xFFCu) == DHK_REG_CTRL && watch.lite_w_data == ctrl,
             "%s: CTRL write handshakes AW in cycle %lu and W in cycle %lu, aimed at %lu", what,
             (unsigned long)watch.lite_aw_cycle, (unsigned long)watch.lite_w_cycle, (unsigned long)stop);

    // A record taken by the cycle of the stop keeps its status, and its AWVALID follows one cycle later
    const Burst* record = watch.first_at(at.bursts, sw.comp_entry(pair[0].number));
    bool record_issued = record && record->valid_cycle <= stop + 1;
    uint32_t first_status = record_issued ? DHK_ST_OK : DHK_ST_ABORTED;
    const char* outcome = "";
    if (sweep.stop == Stop::ABORT) {
      Aborted ended = wait_abort(what, at);
      const std::vector<Record>& records = ended.records;
      uint32_t irq_first = ended.irq_first;
      uint32_t irq_all = ended.irq_all;
      if (records.size() == 2) {
        check_record(what, records[0], pair[0], first_status);
        check_record(what, records[1], pair[1], DHK_ST_ABORTED);
        outcome = status_name(records[0].status);
      }
      uint32_t want_first = DHK_IRQ_DONE_MASK | (first_status == DHK_ST_OK ? 0 : DHK_IRQ_ERROR_MASK);
      TB_CHECK(irq_first == want_first, "%s: IRQ_STATUS 0x%x after the first record, expected 0x%x", what, irq_first,
               want_first);
      TB_CHECK(irq_all == (DHK_IRQ_DONE_MASK | DHK_IRQ_ERROR_MASK), "%s: IRQ_STATUS 0x%x after both records", what,
               irq_all);
    } else {
      uint64_t busy_low = 0;
      uint32_t irq = wait_soft_reset(what, &busy_low);
      uint32_t want_irq = record_issued ? DHK_IRQ_DONE_MASK : 0;
      TB_CHECK(irq == want_irq, "%s: IRQ_STATUS 0x%x, expected 0x%x", what, irq, want_irq);
      Bytes poison(DHK_COMP_BYTES, 0xEE);
      Bytes second_entry = bench.mem->read_bytes(sw.comp_entry(pair[1].number), DHK_COMP_BYTES);
      TB_CHECK(second_entry == poison, "%s: record of the queued job written", what);
      bool first_written = bench.mem->read_bytes(sw.comp_entry(pair[0].number), DHK_COMP_BYTES) != poison;
      if (record_issued) {
        check_record(what, sw.record_at(pair[0].number), pair[0], DHK_ST_OK);
      } else {
        TB_CHECK(!first_written, "%s: record of the stopped job written", what);
      }
      outcome = first_written ? "record written" : "no record";
      std::printf("%s: STATUS.BUSY low %lu cycles after the CTRL write\n", what, (unsigned long)busy_low);
    }
    bench.wait_for([&] { return bench.mem->idle(); }, STOP_LIMIT, "memory idle");
    wait_settled();

    encaps_model(pair, at, 1);
    check_run(what, sweep, pair, at, doorbell, prof, stop);
    const Burst* k_burst = watch.first_at(at.bursts, pair[0].desc.key_addr);
    std::printf("%s: CTRL write accepted in cycle %lu (AW and W handshakes), T = A%+ld = R%+ld, K burst %s, %s\n",
                what, (unsigned long)stop, offset, offset - long(prof.record - prof.k_burst),
                k_burst ? (k_burst->valid_cycle <= stop ? "issued by T and written whole" : "issued after T")
                        : "not issued, buffer untouched",
                outcome);
  }
};

}  // namespace

TOP_TEST(top_kstop) {
  KstopTest test(argc, argv);
  return test.run_all(sweeps_of({Stop::ABORT, Stop::SOFT_RESET}), argc, argv);
}
