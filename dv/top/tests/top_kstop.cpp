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
  KstopTest(int argc, char** argv) : KSweep("top_kstop", argc, argv) {}

  // STOPPED RUN
  void stop_at(const Sweep& sweep, std::array<Job, 2>& pair, const Start& at, uint64_t doorbell, const Profile& prof,
               long offset) override {
    std::string name = point_name(sweep, offset);
    const char* what = name.c_str();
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
        check_record(what, records[0], pair[0], first_status);
        check_record(what, records[1], pair[1], DHK_ST_ABORTED);
        outcome = status_name(records[0].status);
      }
      uint32_t want_first = DHK_IRQ_DONE_MASK | (first_status == DHK_ST_OK ? 0 : DHK_IRQ_ERROR_MASK);
      TB_CHECK(irq_first == want_first, "%s: IRQ_STATUS 0x%x after the first record, expected 0x%x", what, irq_first,
               want_first);
      TB_CHECK(irq_all == (DHK_IRQ_DONE_MASK | DHK_IRQ_ERROR_MASK), "%s: IRQ_STATUS 0x%x after both records", what,
               irq_all);
      TB_CHECK((status & (DHK_STATUS_BUSY_MASK | DHK_STATUS_FATAL_MASK | DHK_STATUS_QUEUED_MASK)) == 0,
               "%s: STATUS 0x%08x after the records", what, status);
      TB_CHECK(uint16_t(bench.read(DHK_REG_DESC_HEAD)) == sw.tail, "%s: DESC_HEAD not at DESC_TAIL", what);
    } else {
      uint64_t from = bench.cycle;
      bool ended = bench.wait_for([&] { return (sw.status() & DHK_STATUS_BUSY_MASK) == 0; }, STOP_LIMIT,
                                  "STATUS.BUSY low after the soft reset");
      uint64_t busy_low = bench.cycle - from;
      uint32_t status = sw.status();
      uint32_t counts[4] = {bench.read(DHK_REG_DESC_TAIL), bench.read(DHK_REG_DESC_HEAD),
                            bench.read(DHK_REG_COMP_HEAD), bench.read(DHK_REG_COMP_COUNT)};
      uint32_t irq = bench.read(DHK_REG_IRQ_STATUS);
      TB_CHECK(ended && (status & (DHK_STATUS_FATAL_MASK | DHK_STATUS_QUEUED_MASK | DHK_STATUS_SWEEP_MASK)) == 0,
               "%s: STATUS 0x%08x after the soft reset", what, status);
      TB_CHECK(counts[0] == 0 && counts[1] == 0 && counts[2] == 0 && counts[3] == 0,
               "%s: DESC_TAIL %u DESC_HEAD %u COMP_HEAD %u COMP_COUNT %u after the soft reset", what, counts[0],
               counts[1], counts[2], counts[3]);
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

std::vector<Sweep> sweeps() {
  std::vector<Sweep> out;
  for (Stop stop : {Stop::ABORT, Stop::SOFT_RESET}) {
    for (Op op : {Op::DECAPS, Op::ENCAPS}) {
      for (int pset = 0; pset < 3; ++pset) out.push_back({op, pset, stop});
    }
  }
  return out;
}

}  // namespace

TOP_TEST(top_kstop) {
  KstopTest test(argc, argv);
  std::vector<Sweep> chosen = select_cases(sweeps(), argc, argv);
  std::vector<std::string> names = {"import"};
  for (const Sweep& sweep : chosen) {
    names.push_back(sweep.name() + "_unstopped");
    names.push_back(sweep.name() + "_repeat");
  }
  test.bench.plan(names);
  test.start();
  for (const Sweep& sweep : chosen) test.run(sweep);
  return test.bench.finish();
}
