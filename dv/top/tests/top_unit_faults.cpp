#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <string>
#include <utility>
#include <vector>

#include "../top_bench.h"
#include "../top_enables.h"
#include "../top_entropy.h"
#include "../top_forcing.h"
#include "../top_jobs.h"
#include "../top_keys.h"
#include "../top_keyslot.h"
#include "../top_ops.h"
#include "../top_probe.h"
#include "../top_software.h"

namespace {

using namespace top;

constexpr uint64_t WATCHDOG = 3000000;
constexpr uint64_t JOB_LIMIT = 60000;
constexpr uint64_t FATAL_LIMIT = 20000;
constexpr uint64_t IDLE_LIMIT = 20000;
constexpr uint64_t QUIET_CYCLES = 3000;  // after FATAL, for a late record or K burst

constexpr int DECAPS_SLOT = 1;
constexpr int KEYGEN_SLOT = 3;

// The slip falls on the eighth lane of the second PRF polynomial of the re-encryption.
constexpr long SLIP_BEAT = 24;

// LOST BEATS
// An eta 2 polynomial takes 16 PRF lanes. The lost lane is the eighth of the last CBD_SAMPLE of
// the job, and the lost coefficient is the 128th of the v PACK of ENCAPS.
constexpr long SAMPLE_LANES = 16;
constexpr long LOST_LANE = 8;
constexpr long LOST_COEF = 128;
constexpr uint64_t CBD_OP_SAMPLE = 1;   // cbd_op_e of dhk_cbd_pkg
constexpr uint64_t CBD_OP_MESSAGE = 2;
constexpr uint64_t DMA_OP_PACK = 4;     // dma_op_e of dhk_dma_pkg, the top three bits of dma_cmd_t
constexpr size_t DMA_CMD_WORD_LSB = 9;  // word field of dma_cmd_t, above the COUNT_W bits of count
constexpr size_t DMA_CMD_WORD_BITS = 7;
constexpr uint32_t SECOND_JOB = 0x1000;  // offset of the output buffers of the queued job

constexpr uint32_t STATUS_FAULT_MASK = 1u << 3;  // STATUS_FAULT_BIT of dhk_pkg
constexpr uint8_t ALLOC_MKECCAK = 0x80;          // rand_alloc_t with only the mkeccak field set
constexpr int DRAW_WATCH_CYCLES = 16;

// CONSUMER REGISTERS OF DHK_RNG
class RandRegisters {
 public:
  RandRegisters(const Signals& signals, const std::string& scope) {
    for (const char* name : {"o_rand_mkeccak", "o_rand_pams", "o_rand_decode", "o_rand_cbd", "o_rand_keyslot"}) {
      refs_.push_back({name, signals.find(scope, name)});
    }
  }

  using Snapshot = std::vector<Bytes>;

  bool found() const {
    for (const auto& entry : refs_) {
      if (!entry.second.found()) return false;
    }
    return true;
  }

  Snapshot take() const {
    Snapshot out;
    for (const auto& entry : refs_) out.emplace_back(entry.second.data, entry.second.data + entry.second.bytes);
    return out;
  }

  // Registers that differ from the snapshot, or only those that differ and are not zero.
  std::string changed(const Snapshot& before, bool zero_allowed) const {
    std::string out;
    Snapshot now = take();
    for (size_t i = 0; i < refs_.size(); ++i) {
      if (now[i] == before[i]) continue;
      if (zero_allowed && all_zero(refs_[i].second)) continue;
      out += std::string(" ") + refs_[i].first;
    }
    return out;
  }

 private:
  std::vector<std::pair<const char*, SignalRef>> refs_;
};

// WRITE BURSTS AT THE AXI4 PORT
// Bursts are matched to their addresses in AW order. A gap is a cycle without a W beat between
// the first and the last beat of a burst.
struct WriteBurst {
  uint32_t addr = 0;
  int len = -1;  // AWLEN, or -1 when W came ahead of its address
  int beats = 0;
  uint64_t first_cycle = 0;
  uint64_t last_cycle = 0;
  long gap_cycles = 0;
  int first_gap_beat = -1;  // beats sent before the first gap
  uint64_t first_gap_cycle = 0;
};

class WriteRate {
 public:
  explicit WriteRate(Bench& bench) : bench_(bench) {
    bench.monitors.push_back([this] { sample(); });
  }

  bool watching = false;
  std::vector<WriteBurst> bursts;

  void clear() {
    bursts.clear();
    addresses_.clear();
    open_ = false;
  }

 private:
  void sample() {
    Vdhk_top* top = bench_.top;
    if (!watching || !top->i_rst_n) return;
    if (top->o_axi_awvalid && top->i_axi_awready) addresses_.push_back({top->o_axi_awaddr, int(top->o_axi_awlen)});
    bool beat = top->o_axi_wvalid && top->i_axi_wready;
    if (!beat) {
      if (open_) {
        if (current_.first_gap_beat < 0) {
          current_.first_gap_beat = current_.beats;
          current_.first_gap_cycle = bench_.cycle;
        }
        ++current_.gap_cycles;
      }
      return;
    }
    if (!open_) {
      current_ = WriteBurst{};
      current_.first_cycle = bench_.cycle;
      if (!addresses_.empty()) {
        current_.addr = addresses_.front().first;
        current_.len = addresses_.front().second;
        addresses_.pop_front();
      }
      open_ = true;
    }
    ++current_.beats;
    current_.last_cycle = bench_.cycle;
    if (top->o_axi_wlast) {
      bursts.push_back(current_);
      open_ = false;
    }
  }

  Bench& bench_;
  std::deque<std::pair<uint32_t, int>> addresses_;
  WriteBurst current_;
  bool open_ = false;
};

class UnitFaultTest {
 public:
  UnitFaultTest(int argc, char** argv)
      : bench("top_unit_faults", argc, argv, WATCHDOG),
        tb_checks(bench.tb_checks),
        sw(bench),
        jobs(bench, sw),
        signals(bench.context()),
        forcing(signals),
        rand_registers(signals, forcing.rng_scope),
        rate(bench),
        stores(signals) {
    lane_valid = signals.find(forcing.cbd_scope, "i_lane_valid");
    lane_valid_read = signals.forced_read(forcing.cbd_scope, "i_lane_valid");
    coef_valid = signals.find(forcing.dma_scope, "i_coef_valid");
    coef_valid_read = signals.forced_read(forcing.dma_scope, "i_coef_valid");
    alloc_read = signals.forced_read(forcing.rng_scope, "i_alloc");
    unit_en = signals.find(signals.outermost_scope({"o_unit_en", "o_ring_hold", "o_rand_alloc"}), "o_unit_en");
    cbd_cmd_valid = signals.find(forcing.cbd_scope, "i_cmd_valid");
    cbd_cmd = signals.find(forcing.cbd_scope, "i_cmd");
    dma_cmd_valid = signals.find(forcing.dma_scope, "i_cmd_valid");
    dma_cmd = signals.find(forcing.dma_scope, "i_cmd");
    std::string host = signals.outermost_scope({"i_seq_fault", "o_dma_stop", "i_job_done"});
    seq_fault = signals.find(host, "i_seq_fault");
    home = model_key(DHK_PSET_768, 0xF417);
    peer = model_key(DHK_PSET_1024, 0xF418);
    bench.monitors.push_back([this] { slip(); });
    bench.monitors.push_back([this] { watch_stop(); });
  }

  Bench bench;
  long& tb_checks;
  Software sw;
  Jobs jobs;
  Signals signals;
  Forcing forcing;
  RandRegisters rand_registers;
  WriteRate rate;
  KeyslotImage stores;
  // Driven values, and the values dhk_cbd, dhk_dma or dhk_rng read
  SignalRef lane_valid, lane_valid_read, coef_valid, coef_valid_read, alloc_read;
  SignalRef cbd_cmd_valid, cbd_cmd, dma_cmd_valid, dma_cmd, seq_fault;
  SignalRef unit_en;  // o_unit_en of dhk_seq
  ModelKey home, peer;

  // LANE OR COEFFICIENT SLIP
  // Counts the beats driven to i_lane_valid of dhk_cbd, or to i_coef_valid of dhk_dma from the
  // PACK at buffer word pack_word on, and holds the input low over the edge of beat slip_beat
  // only. The model is evaluated again at once, so the edge samples the forced value.
  enum class Slip { OFF, ARMED, HELD, DONE };
  enum class Stream { LANE, COEF };
  Slip slip_state = Slip::OFF;
  Stream slip_stream = Stream::LANE;
  long slip_beat = SLIP_BEAT;
  uint64_t pack_word = 0;
  long lane_beats = 0;
  long coef_beats = 0;  // from the chosen PACK
  long coef_total = 0;  // from the doorbell
  long coef_before_pack = -1;
  uint64_t slip_cycle = 0;

  // Commands at the unit ports while the slip is armed
  long cbd_samples = 0, cbd_messages = 0, dma_packs = 0;
  std::vector<long> sample_lanes;  // lane beats ahead of each CBD_SAMPLE
  long samples_at_slip = -1, packs_at_slip = -1;
  long cbd_after_slip = 0, packs_after_slip = 0;

  void start_slip(Stream stream, long beat, uint64_t word = 0) {
    slip_stream = stream;
    slip_beat = beat;
    pack_word = word;
    lane_beats = coef_beats = coef_total = 0;
    coef_before_pack = -1;
    slip_cycle = 0;
    cbd_samples = cbd_messages = dma_packs = 0;
    sample_lanes.clear();
    samples_at_slip = packs_at_slip = -1;
    cbd_after_slip = packs_after_slip = 0;
    slip_state = Slip::ARMED;
  }

  void count_commands() {
    bool done = slip_state == Slip::DONE;
    if (cbd_cmd_valid.value()) {
      uint64_t op = field(cbd_cmd, 1, 2);
      if (op == CBD_OP_SAMPLE) {
        sample_lanes.push_back(lane_beats);
        ++cbd_samples;
      }
      if (op == CBD_OP_MESSAGE) ++cbd_messages;
      if (done && (op == CBD_OP_SAMPLE || op == CBD_OP_MESSAGE)) ++cbd_after_slip;
    }
    if (dma_cmd_valid.value() && dma_cmd.bits > 3 && field(dma_cmd, dma_cmd.bits - 3, 3) == DMA_OP_PACK) {
      ++dma_packs;
      if (done) ++packs_after_slip;
      bool chosen = field(dma_cmd, DMA_CMD_WORD_LSB, DMA_CMD_WORD_BITS) == pack_word;
      if (slip_stream == Stream::COEF && slip_state == Slip::ARMED && chosen && coef_before_pack < 0) {
        coef_before_pack = coef_total;
        coef_beats = 0;
      }
    }
  }

  void slip() {
    if (slip_state == Slip::OFF || !bench.top->i_rst_n) return;
    if (slip_state == Slip::HELD) {
      forcing.drop_lane(false);
      forcing.drop_coef(false);
      bench.top->eval();
      slip_state = Slip::DONE;
    }
    count_commands();
    bool lane = lane_valid.value() != 0;
    bool coef = coef_valid.found() && coef_valid.value() != 0;
    if (lane) ++lane_beats;
    if (coef) ++coef_total;
    if (coef && coef_before_pack >= 0) ++coef_beats;
    if (slip_state != Slip::ARMED) return;
    if (slip_stream == Stream::LANE && (!lane || lane_beats != slip_beat)) return;
    if (slip_stream == Stream::COEF && (!coef || coef_before_pack < 0 || coef_beats != slip_beat)) return;
    if (slip_stream == Stream::LANE) {
      forcing.drop_lane(true);
      bench.top->eval();
      TB_CHECK(lane_valid_read.value() == 0, "i_lane_valid of dhk_cbd still reads high under the force");
    } else {
      forcing.drop_coef(true);
      bench.top->eval();
      TB_CHECK(coef_valid_read.value() == 0, "i_coef_valid of dhk_dma still reads high under the force");
    }
    samples_at_slip = cbd_samples;
    packs_at_slip = dma_packs;
    slip_cycle = bench.cycle;
    slip_state = Slip::HELD;
  }

  // FATAL EVENT AND WRITE ADDRESSES
  // The first cycle of i_seq_fault at dhk_host is the cycle T of the FATAL event, and each write
  // burst is kept with the cycle its AWVALID first rose. The fault and every rise of o_irq are
  // logged as they happen, so that assertion messages in the log can be placed against them.
  std::string watch_name;
  bool irq_before = false;
  bool stop_watching = false;
  uint64_t fault_cycle = 0;
  long fault_pulses = 0;
  std::vector<std::pair<uint32_t, uint64_t>> aw_first;
  bool aw_shown = false;

  void watch_stop() {
    Vdhk_top* top = bench.top;
    if (!stop_watching || !top->i_rst_n) return;
    if (seq_fault.value()) {
      if (!fault_cycle) {
        fault_cycle = bench.cycle;
        std::printf("%s: i_seq_fault at cycle %lu\n", watch_name.c_str(), (unsigned long)bench.cycle);
      }
      ++fault_pulses;
    }
    if (top->o_irq && !irq_before) {
      std::printf("%s: o_irq rises at cycle %lu\n", watch_name.c_str(), (unsigned long)bench.cycle);
    }
    irq_before = top->o_irq;
    if (top->o_axi_awvalid && !aw_shown) {
      aw_first.push_back({top->o_axi_awaddr, bench.cycle});
      aw_shown = true;
    }
    if (top->o_axi_awvalid && top->i_axi_awready) aw_shown = false;
  }

  // Cycle the AWVALID of the first burst to addr rose, 0 when none did
  uint64_t first_aw(uint32_t addr) const {
    for (const auto& entry : aw_first) {
      if (entry.first == addr) return entry.second;
    }
    return 0;
  }

  // COMMON STEPS
  void fresh_engine() {
    forcing.release();
    slip_state = Slip::OFF;
    rate.watching = false;
    bench.entropy->clear_failure();
    bench.mem->config() = tb::AxiMemConfig{};
    bench.mem->config().max_reads = 16;
    bench.mem->config().max_writes = 16;
    bench.mem->config().data_after_address = true;
    sw.forget_counts();
    sw.power_up_and_configure();
  }

  bool wait_status(uint32_t mask, uint32_t value, uint64_t limit, const char* what) {
    return bench.wait_for([&] { return (sw.status() & mask) == value; }, limit, what);
  }

  // FATAL with STATUS.FAULT and IRQ_STATUS.FATAL, within the limit.
  uint64_t expect_fatal(const std::string& what) {
    uint64_t start = bench.cycle;
    bool fatal = bench.wait_for([&] { return (sw.status() & DHK_STATUS_FATAL_MASK) != 0; }, FATAL_LIMIT,
                                (what + ": STATUS.FATAL").c_str());
    uint64_t cycles = bench.cycle - start;
    uint32_t status = sw.status();
    uint32_t irq = bench.read(DHK_REG_IRQ_STATUS);
    TB_CHECK(fatal && (status & STATUS_FAULT_MASK) != 0, "%s: STATUS 0x%04x, expected FATAL and FAULT", what.c_str(),
             status);
    TB_CHECK((irq & DHK_IRQ_FATAL_MASK) != 0, "%s: IRQ_STATUS 0x%x without FATAL", what.c_str(), irq);
    std::printf("%s: STATUS.FATAL %s after %lu cycles, STATUS 0x%04x, IRQ_STATUS 0x%x\n", what.c_str(),
                fatal ? "set" : "not set", (unsigned long)cycles, status, irq);
    return cycles;
  }

  // Soft reset out of FATAL. Every ring count returns to zero, so the software counts do too.
  void soft_reset(const std::string& what) {
    bench.write_ok(DHK_REG_CTRL, DHK_CTRL_SOFT_RESET_MASK);
    uint64_t start = bench.cycle;
    bool idle = wait_status(DHK_STATUS_BUSY_MASK | DHK_STATUS_FATAL_MASK, 0, IDLE_LIMIT,
                            (what + ": STATUS.BUSY and FATAL clear").c_str());
    uint32_t status = sw.status();
    std::printf("%s: STATUS.BUSY and FATAL %s %lu cycles after the soft reset, STATUS 0x%04x\n", what.c_str(),
                idle ? "clear" : "not both clear", (unsigned long)(bench.cycle - start), status);
    TB_CHECK((status & (DHK_STATUS_FATAL_MASK | STATUS_FAULT_MASK)) == 0,
             "%s: STATUS 0x%04x after the soft reset, FATAL or FAULT still set", what.c_str(), status);
    sw.forget_counts();
    for (uint32_t i = 0; i < (1u << sw.comp_log2); ++i) sw.poison_record(uint16_t(i));
    sw.clear_irq();
  }

  JobResult run_limited(const Descriptor& desc, const char* what) {
    JobResult result = sw.run(desc, JOB_LIMIT);
    TB_CHECK(result.completed, "%s: no record within %lu cycles", what, (unsigned long)JOB_LIMIT);
    return result;
  }

  // KEYGEN from the entropy log, ek against the model.
  void keygen(int pset, const std::string& what, uint32_t expected_status = DHK_ST_OK) {
    dhk::Params p = dhk::params(pset);
    Descriptor d;
    d.opcode = DHK_OP_KEYGEN;
    d.pset = uint32_t(pset);
    d.slot = KEYGEN_SLOT;
    d.tag = jobs.next_tag();
    d.out_addr = OUT_AREA;
    bench.mem->write_bytes(d.out_addr, Bytes(p.ek_bytes, 0xA5));
    size_t words_before = bench.entropy->taken().size();
    JobResult result = run_limited(d, what.c_str());
    TB_CHECK(result.completed && result.record.status == expected_status, "%s: KEYGEN status %s, expected %s",
             what.c_str(), status_name(result.record.status), status_name(expected_status));
    if (!result.completed || expected_status != DHK_ST_OK) return;
    SeedDraw draw = draw_seeds(bench.entropy->taken(), words_before, 2);
    dhk::KeyPair expected = dhk::mlkem_keygen(pset, draw.seeds[0].data(), draw.seeds[1].data());
    TB_CHECK(draw.complete, "%s: the entropy log lacks words of the KEYGEN", what.c_str());
    TB_CHECK(bench.mem->read_bytes(d.out_addr, p.ek_bytes) == expected.ek, "%s: ek differs from the model",
             what.c_str());
  }

  void decaps(const std::string& what) {
    dhk::EncapsResult encapsulated = jobs.encaps_fresh(DHK_PSET_768, home);
    uint32_t key_addr = K_AREA + 0x200;
    bench.mem->write_bytes(CT_AREA, encapsulated.c);
    bench.mem->write_bytes(key_addr, Bytes(32, 0x5A));
    Descriptor d;
    d.opcode = DHK_OP_DECAPS;
    d.pset = DHK_PSET_768;
    d.slot = DECAPS_SLOT;
    d.tag = jobs.next_tag();
    d.in_addr = CT_AREA;
    d.key_addr = key_addr;
    JobResult result = run_limited(d, what.c_str());
    TB_CHECK(result.completed && result.record.status == DHK_ST_OK, "%s: DECAPS status %s", what.c_str(),
             status_name(result.record.status));
    TB_CHECK(bench.mem->read_bytes(key_addr, 32) == encapsulated.K, "%s: K differs from the model", what.c_str());
  }

  void encaps(int pset, const Bytes& ek, const std::string& what) {
    dhk::Params p = dhk::params(pset);
    Descriptor d;
    d.opcode = DHK_OP_ENCAPS;
    d.pset = uint32_t(pset);
    d.tag = jobs.next_tag();
    d.in_addr = DK_AREA;
    d.out_addr = OUT_AREA + 0x10000;
    d.key_addr = K_AREA + 0x400;
    bench.mem->write_bytes(d.in_addr, ek);
    bench.mem->write_bytes(d.out_addr, Bytes(p.ct_bytes, 0xA5));
    bench.mem->write_bytes(d.key_addr, Bytes(32, 0x5A));
    size_t words_before = bench.entropy->taken().size();
    JobResult result = run_limited(d, what.c_str());
    TB_CHECK(result.completed && result.record.status == DHK_ST_OK, "%s: ENCAPS status %s", what.c_str(),
             status_name(result.record.status));
    if (!result.completed) return;
    Bytes m = draw_seeds(bench.entropy->taken(), words_before, 1).seeds[0];
    dhk::EncapsResult expected = dhk::mlkem_encaps(pset, ek, m.data());
    TB_CHECK(bench.mem->read_bytes(d.out_addr, p.ct_bytes) == expected.c, "%s: c differs from the model",
             what.c_str());
    TB_CHECK(bench.mem->read_bytes(d.key_addr, 32) == expected.K, "%s: K differs from the model", what.c_str());
  }

  // CBD SLIP
  void cbd_slip() {
    bench.begin_case("cbd_slip");
    fresh_engine();
    bool found = forcing.inputs_found() && lane_valid.found() && lane_valid_read.found();
    TB_CHECK(found, "i_lane_valid of dhk_cbd or its force signals not found (dhk_cbd '%s')", forcing.cbd_scope.c_str());
    if (!found) return;
    jobs.import_ok(DHK_PSET_768, DECAPS_SLOT, home.pair.dk);
    TB_CHECK((sw.slot_valid() >> DECAPS_SLOT & 1u) != 0, "slot %d not valid after its IMPORT", DECAPS_SLOT);

    // The forced DECAPS, a DECAPS and a KEYGEN queued behind it, on one doorbell
    dhk::EncapsResult encapsulated = jobs.encaps_fresh(DHK_PSET_768, home);
    bench.mem->write_bytes(CT_AREA, encapsulated.c);
    std::vector<Descriptor> posted(3);
    for (int i = 0; i < 2; ++i) {
      Descriptor& d = posted[size_t(i)];
      d.opcode = DHK_OP_DECAPS;
      d.pset = DHK_PSET_768;
      d.slot = DECAPS_SLOT;
      d.in_addr = CT_AREA;
      d.key_addr = K_AREA + 32u * uint32_t(i);
    }
    posted[2].opcode = DHK_OP_KEYGEN;
    posted[2].pset = DHK_PSET_768;
    posted[2].slot = KEYGEN_SLOT;
    posted[2].out_addr = OUT_AREA;
    bench.mem->write_bytes(K_AREA, Bytes(64, 0x5A));
    bench.mem->write_bytes(OUT_AREA, Bytes(dhk::params(DHK_PSET_768).ek_bytes, 0xA5));
    bench.mem->clear_written();
    size_t log_before = bench.mem->write_log().size();
    uint16_t count_before = sw.comp_count();
    std::vector<uint16_t> numbers;
    for (Descriptor& d : posted) {
      d.tag = jobs.next_tag();
      numbers.push_back(sw.post(d));
    }
    sw.clear_irq();

    start_slip(Stream::LANE, SLIP_BEAT);
    long assertion_mark = tb::assertion_errors();
    uint64_t doorbell = sw.doorbell();
    bench.wait_for([&] { return slip_state == Slip::DONE; }, JOB_LIMIT, "lane beat of the slip");
    TB_CHECK(slip_cycle != 0, "the DECAPS made %ld lane beats, the slip needs %ld", lane_beats, SLIP_BEAT);
    if (slip_cycle) {
      std::printf("cbd_slip: lane beat %ld dropped at cycle %lu of the DECAPS (cycle %lu)\n", SLIP_BEAT,
                  (unsigned long)(slip_cycle - doorbell), (unsigned long)slip_cycle);
    }

    // The lost beat puts dhk_cbd behind the schedule, so the stream and fresh-draw assertions
    // of dhk_poly and dhk_cbd fire until the job stops
    expect_fatal("cbd_slip");
    bench.ticks(QUIET_CYCLES);
    tb::excuse_assertions_since(assertion_mark, "cbd_slip");
    slip_state = Slip::OFF;
    std::printf("cbd_slip: %ld lane beats in all\n", lane_beats);

    // No record, no K and no ek, for the running job and the queued ones
    uint32_t status = sw.status();
    TB_CHECK(DHK_FIELD(status, STATUS_QUEUED) == 0, "cbd_slip: STATUS.QUEUED %u in FATAL",
             DHK_FIELD(status, STATUS_QUEUED));
    uint16_t count = sw.comp_count();
    TB_CHECK(count == count_before, "cbd_slip: COMP_COUNT went from %u to %u", count_before, count);
    for (size_t i = 0; i < numbers.size(); ++i) {
      Bytes entry = bench.mem->read_bytes(sw.comp_entry(numbers[i]), DHK_COMP_BYTES);
      TB_CHECK(entry == Bytes(DHK_COMP_BYTES, 0xEE), "cbd_slip: record of descriptor %u written, status %s",
               numbers[i], status_name(Record::parse(entry).status));
    }
    for (int i = 0; i < 2; ++i) {
      uint32_t key_addr = posted[size_t(i)].key_addr;
      TB_CHECK(bench.mem->written_in(key_addr, 32) == 0, "cbd_slip: %zu bytes of K written for descriptor %u",
               bench.mem->written_in(key_addr, 32), numbers[size_t(i)]);
    }
    for (const auto& txn : job_writes(bench, sw, log_before)) {
      TB_CHECK(false, "cbd_slip: write burst at 0x%08x after the slip", txn.addr);
    }
    if (bench.mem->written_in(posted[0].key_addr, 32) != 0) {
      dhk::DecapsTrace trace;
      dhk::mlkem_decaps(DHK_PSET_768, home.pair.dk, encapsulated.c, &trace);
      Bytes k = bench.mem->read_bytes(posted[0].key_addr, 32);
      const char* which = k == encapsulated.K ? "the model's K" : k == trace.K_bar ? "the model's K-bar" : "neither";
      std::printf("cbd_slip: the K written for the slipped DECAPS is %s\n", which);
    }
    forcing.release();

    // Out of FATAL with the key kept
    soft_reset("cbd_slip");
    TB_CHECK((sw.slot_valid() >> DECAPS_SLOT & 1u) != 0, "cbd_slip: slot %d not valid after the soft reset",
             DECAPS_SLOT);
    decaps("cbd_slip DECAPS after the soft reset");
    keygen(DHK_PSET_768, "cbd_slip KEYGEN after the DECAPS");
  }

  // LOST STREAM BEAT
  // One beat lost between two units leaves the consumer behind its schedule, an internal fault.
  // The running job must stop in FATAL with none of its outputs written, the job queued behind it
  // must not run, and the engine must recover on a soft reset. The lane under the last CBD_SAMPLE
  // is found by counting lane beats from the doorbell and is checked against the CBD_SAMPLE
  // commands at dhk_cbd. The v store of ENCAPS is found by its DMA_PACK at buffer word 2 du k on
  // the command port of dhk_dma, and its coefficient beats are counted from that command.
  void lost_beat(const std::string& name, uint32_t opcode, Stream stream) {
    bench.begin_case(name);
    fresh_engine();
    const int pset = DHK_PSET_768;
    dhk::Params p = dhk::params(pset);
    bool lane = stream == Stream::LANE;
    bool forced = lane ? forcing.inputs_found() && lane_valid.found() && lane_valid_read.found()
                       : forcing.coef_valid_found() && coef_valid.found() && coef_valid_read.found();
    TB_CHECK(forced, "%s: %s or its force signals not found (scope '%s')", name.c_str(),
             lane ? "i_lane_valid of dhk_cbd" : "i_coef_valid of dhk_dma",
             (lane ? forcing.cbd_scope : forcing.dma_scope).c_str());
    bool probes = cbd_cmd_valid.found() && cbd_cmd.found() && dma_cmd_valid.found() && dma_cmd.found() &&
                  seq_fault.found() && stores.found();
    TB_CHECK(probes, "%s: command ports of dhk_cbd or dhk_dma, i_seq_fault of dhk_host or the keyslot stores not found",
             name.c_str());
    if (!forced || !probes) return;

    // The job under test and a second one of the same kind queued behind it
    bool decaps_job = opcode == DHK_OP_DECAPS, keygen_job = opcode == DHK_OP_KEYGEN;
    dhk::EncapsResult encapsulated;
    if (decaps_job) {
      jobs.import_ok(pset, DECAPS_SLOT, home.pair.dk);
      encapsulated = jobs.encaps_fresh(pset, home);
      bench.mem->write_bytes(CT_AREA, encapsulated.c);
    } else if (keygen_job) {
      jobs.import_ok(pset, KEYGEN_SLOT, home.pair.dk);
    } else {
      bench.mem->write_bytes(DK_AREA, home.pair.ek);
    }
    size_t out_bytes = keygen_job ? p.ek_bytes : p.ct_bytes;
    std::vector<Descriptor> posted(2);
    for (uint32_t i = 0; i < 2; ++i) {
      Descriptor& d = posted[i];
      d.opcode = opcode;
      d.pset = uint32_t(pset);
      d.slot = decaps_job ? DECAPS_SLOT : keygen_job ? uint32_t(KEYGEN_SLOT - i) : 0;
      d.in_addr = decaps_job ? CT_AREA : keygen_job ? 0 : DK_AREA;
      d.out_addr = decaps_job ? 0 : OUT_AREA + SECOND_JOB * i;
      d.key_addr = keygen_job ? 0 : K_AREA + 32u * i;
    }
    bench.mem->write_bytes(K_AREA, Bytes(64, 0x5A));
    for (uint32_t i = 0; i < 2; ++i) bench.mem->write_bytes(OUT_AREA + SECOND_JOB * i, Bytes(out_bytes, 0xA5));
    std::array<SlotImage, KEYSLOTS> slots_before = stores.all();
    bench.mem->clear_written();
    size_t log_before = bench.mem->write_log().size();
    uint16_t count_before = sw.comp_count();
    std::vector<uint16_t> numbers;
    for (Descriptor& d : posted) {
      d.tag = jobs.next_tag();
      numbers.push_back(sw.post(d));
    }
    sw.clear_irq();

    // The lost beat
    long samples = keygen_job ? 2 * p.k : 2 * p.k + 1;
    if (lane) {
      start_slip(Stream::LANE, SAMPLE_LANES * (samples - 1) + LOST_LANE);
    } else {
      start_slip(Stream::COEF, LOST_COEF, uint64_t(2 * p.du * p.k));
    }
    watch_name = name;
    irq_before = false;
    fault_cycle = 0;
    fault_pulses = 0;
    aw_first.clear();
    aw_shown = false;
    stop_watching = true;
    size_t words_before = bench.entropy->taken().size();
    long assertion_mark = tb::assertion_errors();
    uint64_t doorbell = sw.doorbell();
    bench.wait_for([&] { return slip_state == Slip::DONE; }, JOB_LIMIT, (name + ": beat of the slip").c_str());
    TB_CHECK(slip_cycle != 0, "%s: the job made %ld lane beats and %ld v coefficients, the slip needs beat %ld",
             name.c_str(), lane_beats, coef_beats, slip_beat);
    if (slip_cycle && lane) {
      std::printf("%s: lane beat %ld dropped at cycle %lu of the job (cycle %lu), under CBD_SAMPLE %ld of %ld, %ld "
                  "lane beats ahead of it\n",
                  name.c_str(), slip_beat, (unsigned long)(slip_cycle - doorbell), (unsigned long)slip_cycle,
                  samples_at_slip, samples, sample_lanes.empty() ? -1L : sample_lanes.back());
      TB_CHECK(samples_at_slip == samples && sample_lanes.size() == size_t(samples) &&
                   sample_lanes.back() == SAMPLE_LANES * (samples - 1),
               "%s: the lost lane is not under the last CBD_SAMPLE (%ld commands, expected %ld)", name.c_str(),
               samples_at_slip, samples);
    }
    if (slip_cycle && !lane) {
      std::printf("%s: coefficient %ld of the v PACK (word %lu) dropped at cycle %lu of the job (cycle %lu), PACK "
                  "%ld, %ld coefficient beats ahead of the PACK\n",
                  name.c_str(), slip_beat, (unsigned long)pack_word, (unsigned long)(slip_cycle - doorbell),
                  (unsigned long)slip_cycle, packs_at_slip, coef_before_pack);
      TB_CHECK(packs_at_slip == p.k + 1, "%s: the v PACK is PACK %ld of the job, expected %d", name.c_str(),
               packs_at_slip, p.k + 1);
    }

    // As in cbd_slip, the unit behind its schedule fires the stream and fresh-draw assertions
    // until the job stops
    expect_fatal(name);
    size_t words_at_fatal = bench.entropy->taken().size();
    bench.ticks(QUIET_CYCLES);
    tb::excuse_assertions_since(assertion_mark, name.c_str());
    slip_state = Slip::OFF;
    stop_watching = false;
    std::printf("%s: i_seq_fault %s, %ld cycles high in all, %ld lane beats and %ld coefficient beats in all, "
                "%ld CBD_SAMPLE, %ld CBD_MESSAGE and %ld DMA_PACK commands in all\n",
                name.c_str(),
                fault_cycle ? ("first at cycle " + std::to_string(fault_cycle - slip_cycle) + " after the slip").c_str()
                            : "never high",
                fault_pulses, lane_beats, coef_total, cbd_samples, cbd_messages, dma_packs);
    TB_CHECK(lane ? cbd_after_slip == 0 : packs_after_slip == 0,
             "%s: %ld %s commands after the slip, so a later job ran or the beat was not under the last one",
             name.c_str(), lane ? cbd_after_slip : packs_after_slip, lane ? "CBD" : "DMA_PACK");

    // No record, no output of either job, and the queued job not started
    uint32_t status = sw.status();
    TB_CHECK(DHK_FIELD(status, STATUS_QUEUED) == 0, "%s: STATUS.QUEUED %u in FATAL", name.c_str(),
             DHK_FIELD(status, STATUS_QUEUED));
    uint16_t count = sw.comp_count();
    TB_CHECK(count == count_before, "%s: COMP_COUNT went from %u to %u", name.c_str(), count_before, count);
    for (size_t i = 0; i < numbers.size(); ++i) {
      Bytes entry = bench.mem->read_bytes(sw.comp_entry(numbers[i]), DHK_COMP_BYTES);
      TB_CHECK(entry == Bytes(DHK_COMP_BYTES, 0xEE), "%s: record of descriptor %u written, status %s", name.c_str(),
               numbers[i], status_name(Record::parse(entry).status));
    }
    TB_CHECK(bench.entropy->taken().size() == words_at_fatal, "%s: %zu entropy words taken in FATAL", name.c_str(),
             bench.entropy->taken().size() - words_at_fatal);
    for (size_t i = 0; i < posted.size(); ++i) {
      const Descriptor& d = posted[i];
      if (d.out_addr) {
        TB_CHECK(bench.mem->written_in(d.out_addr, out_bytes) == 0, "%s: %zu bytes of %s written for descriptor %u",
                 name.c_str(), bench.mem->written_in(d.out_addr, out_bytes), keygen_job ? "ek" : "c", numbers[i]);
      }
    }

    // K only from a burst whose AWVALID rose by the cycle of the FATAL event
    for (const auto& txn : job_writes(bench, sw, log_before)) {
      uint64_t shown = first_aw(txn.addr);
      bool k_burst = !keygen_job && txn.addr == posted[0].key_addr && txn.len == 1;
      bool allowed = k_burst && shown && fault_cycle && shown <= fault_cycle;
      TB_CHECK(allowed, "%s: write burst at 0x%08x (AWVALID at cycle %ld from the FATAL event) after the slip",
               name.c_str(), txn.addr, fault_cycle ? long(shown) - long(fault_cycle) : -1L);
      if (allowed) {
        std::printf("%s: K burst shown %lu cycles before the FATAL event, written under the rule of output commit\n",
                    name.c_str(), (unsigned long)(fault_cycle - shown));
      }
    }
    // What the job left in memory, against the model
    if (keygen_job && bench.mem->written_in(posted[0].out_addr, out_bytes) != 0) {
      SeedDraw draw = draw_seeds(bench.entropy->taken(), words_before, 2);
      dhk::KeyPair expected = dhk::mlkem_keygen(pset, draw.seeds[0].data(), draw.seeds[1].data());
      bool same = bench.mem->read_bytes(posted[0].out_addr, out_bytes) == expected.ek;
      std::printf("%s: the ek written for the job is %s\n", name.c_str(),
                  same ? "the model's ek" : "not the model's ek");
    }
    if (!keygen_job) {
      Bytes model_k, model_c, k_bar;
      if (decaps_job) {
        dhk::DecapsTrace trace;
        dhk::mlkem_decaps(pset, home.pair.dk, encapsulated.c, &trace);
        model_k = encapsulated.K;
        k_bar = trace.K_bar;
      } else {
        Bytes m = draw_seeds(bench.entropy->taken(), words_before, 1).seeds[0];
        dhk::EncapsResult expected = dhk::mlkem_encaps(pset, home.pair.ek, m.data());
        model_k = expected.K;
        model_c = expected.c;
      }
      if (bench.mem->written_in(posted[0].key_addr, 32) != 0) {
        Bytes k = bench.mem->read_bytes(posted[0].key_addr, 32);
        const char* which = k == model_k ? "the model's K" : k == k_bar ? "the model's K-bar" : "not the model's K";
        std::printf("%s: the K written for the job is %s\n", name.c_str(), which);
      }
      if (!decaps_job && bench.mem->written_in(posted[0].out_addr, out_bytes) != 0) {
        bool same = bench.mem->read_bytes(posted[0].out_addr, out_bytes) == model_c;
        std::printf("%s: the c written for the job is %s\n", name.c_str(),
                    same ? "the model's c" : "not the model's c");
      }
    }

    // Slots: a KEYGEN target zeroized and empty, every other slot as it was
    std::array<SlotImage, KEYSLOTS> slots_after = stores.all();
    uint32_t slot_valid = DHK_FIELD(status, STATUS_SLOT_VALID);
    for (int s = 0; s < KEYSLOTS; ++s) {
      const SlotImage& after = slots_after[size_t(s)];
      std::string why;
      if (keygen_job && s == KEYGEN_SLOT) {
        why = after.all_zero() && !after.valid && after.policy == 0 ? "" : "not zeroized and empty, " + after.census();
      } else {
        why = slot_same(slots_before[size_t(s)], after, decaps_job && s == DECAPS_SLOT);
      }
      TB_CHECK(why.empty(), "%s: slot %d %s", name.c_str(), s, why.c_str());
      TB_CHECK((slot_valid >> s & 1u) == uint32_t(after.valid), "%s: STATUS.SLOT_VALID bit %d reads %u, the slot %s",
               name.c_str(), s, slot_valid >> s & 1u, after.valid ? "is valid" : "is empty");
    }
    forcing.release();

    // Recovery, and the same kind of job against the model
    soft_reset(name);
    if (decaps_job) {
      TB_CHECK((sw.slot_valid() >> DECAPS_SLOT & 1u) != 0, "%s: slot %d not valid after the soft reset", name.c_str(),
               DECAPS_SLOT);
      decaps(name + " DECAPS after the soft reset");
    } else if (keygen_job) {
      keygen(pset, name + " KEYGEN after the soft reset");
    } else {
      encaps(pset, home.pair.ek, name + " ENCAPS after the soft reset");
    }
  }

  void encaps_lost_store_beat() { lost_beat("encaps_lost_store_beat", DHK_OP_ENCAPS, Stream::COEF); }
  void decaps_lost_lane_last_cbd() { lost_beat("decaps_lost_lane_last_cbd", DHK_OP_DECAPS, Stream::LANE); }
  void keygen_lost_lane_last_cbd() { lost_beat("keygen_lost_lane_last_cbd", DHK_OP_KEYGEN, Stream::LANE); }
  void encaps_lost_lane_last_cbd() { lost_beat("encaps_lost_lane_last_cbd", DHK_OP_ENCAPS, Stream::LANE); }

  // DRAW WHILE UNSEEDED
  // dhk_rng is clocked only while the sequencer enables it, so a draw forced while the engine
  // is idle never reaches it. The draw is forced instead in the first cycle of a KEYGEN in which
  // dhk_rng is enabled, the start of its reseed, when no completed reseed has yet seeded it.
  // No consumer register may load, neither at that edge nor later apart from a clear to zero,
  // and the KEYGEN must stop in FATAL without a record or an ek.
  void unseeded_draw(const std::string& what) {
    TB_CHECK((sw.status() & (DHK_STATUS_BUSY_MASK | DHK_STATUS_FATAL_MASK)) == 0,
             "%s: STATUS 0x%04x before the KEYGEN, expected idle", what.c_str(), sw.status());
    sw.clear_irq();
    dhk::Params p = dhk::params(DHK_PSET_768);
    Descriptor d;
    d.opcode = DHK_OP_KEYGEN;
    d.pset = DHK_PSET_768;
    d.slot = KEYGEN_SLOT;
    d.tag = jobs.next_tag();
    d.out_addr = OUT_AREA;
    Bytes poison(p.ek_bytes, 0xA5);
    bench.mem->write_bytes(d.out_addr, poison);
    uint16_t number = sw.post(d);
    sw.doorbell();
    bool enabled = bench.wait_for([&] { return (rng_enable() & 1u) != 0; }, JOB_LIMIT,
                                  (what + ": dhk_rng enabled in the KEYGEN").c_str());
    RandRegisters::Snapshot before = rand_registers.take();
    forcing.force_alloc(true, ALLOC_MKECCAK);
    bench.top->eval();
    uint64_t forced = alloc_read.value();
    bool clocked = (rng_enable() & 1u) != 0;
    bench.tick();
    forcing.force_alloc(false, 0);
    std::printf("%s: draw forced in cycle %lu, the first cycle of the KEYGEN with dhk_rng enabled\n",
                what.c_str(), (unsigned long)bench.cycle);
    TB_CHECK(enabled && clocked, "%s: dhk_rng not enabled in the cycle of the forced draw", what.c_str());
    TB_CHECK(forced == ALLOC_MKECCAK, "%s: i_alloc of dhk_rng read 0x%02lx under the force", what.c_str(),
             (unsigned long)forced);
    std::string loaded = rand_registers.changed(before, false);
    TB_CHECK(loaded.empty(), "%s: loaded at the allocation edge:%s", what.c_str(), loaded.c_str());
    std::string later;
    for (int i = 0; i < DRAW_WATCH_CYCLES && later.empty(); ++i) {
      bench.tick();
      later = rand_registers.changed(before, true);
    }
    TB_CHECK(later.empty(), "%s: loaded after the allocation edge:%s", what.c_str(), later.c_str());
    expect_fatal(what);
    bench.ticks(QUIET_CYCLES);
    TB_CHECK(sw.comp_count() == 0 || sw.record_at(number).status != DHK_ST_OK,
             "%s: the KEYGEN wrote an OK record", what.c_str());
    TB_CHECK(bench.mem->read_bytes(d.out_addr, p.ek_bytes) == poison, "%s: the KEYGEN wrote ek", what.c_str());
    TB_CHECK((sw.slot_valid() >> KEYGEN_SLOT & 1u) == 0, "%s: slot %d valid after the stopped KEYGEN", what.c_str(),
             KEYGEN_SLOT);
    soft_reset(what);
  }

  uint64_t rng_enable() const { return unit_en.found() ? unit_en.value() >> UNIT_RNG : 0; }

  bool draw_signals_found() {
    bool found = forcing.inputs_found() && alloc_read.found() && rand_registers.found() && unit_en.found();
    TB_CHECK(found, "i_alloc of dhk_rng, its force signals, o_unit_en or an o_rand output not found (dhk_rng '%s')",
             forcing.rng_scope.c_str());
    return found;
  }

  void rng_unseeded() {
    bench.begin_case("rng_unseeded");
    fresh_engine();
    if (!draw_signals_found()) return;
    unseeded_draw("rng_unseeded");
    keygen(DHK_PSET_768, "rng_unseeded KEYGEN after the soft reset");
  }

  void rng_unseeded_es_error() {
    bench.begin_case("rng_unseeded_es_error");
    fresh_engine();
    if (!draw_signals_found()) return;

    // Seeded by a clean KEYGEN, then an entropy error halfway through the reseed of the next
    keygen(DHK_PSET_768, "rng_unseeded_es_error first KEYGEN");
    bench.entropy->fail_after(long(RESEED_WORDS / 2));
    keygen(DHK_PSET_768, "rng_unseeded_es_error KEYGEN with i_es_error", DHK_ST_ES_FAILURE);
    bench.entropy->clear_failure();
    wait_status(DHK_STATUS_BUSY_MASK, 0, IDLE_LIMIT, "idle after ES_FAILURE");

    unseeded_draw("rng_unseeded_es_error");
    keygen(DHK_PSET_768, "rng_unseeded_es_error KEYGEN after the soft reset");
  }

  // WRITE RATE
  void write_rate() {
    bench.begin_case("write_rate");
    fresh_engine();
    bench.mem->config().ready_percent = 100;
    bench.mem->config().valid_percent = 100;
    rate.clear();
    rate.watching = true;

    keygen(DHK_PSET_1024, "write_rate KEYGEN");
    encaps(DHK_PSET_1024, peer.pair.ek, "write_rate ENCAPS");
    bench.ticks(200);
    rate.watching = false;

    long beats = 0, gaps = 0, gapped = 0;
    for (size_t i = 0; i < rate.bursts.size(); ++i) {
      const WriteBurst& b = rate.bursts[i];
      beats += b.beats;
      gaps += b.gap_cycles;
      TB_CHECK(b.len + 1 == b.beats, "write_rate: burst %zu at 0x%08x has %d beats for AWLEN %d", i, b.addr, b.beats,
               b.len);
      if (b.gap_cycles == 0) continue;
      ++gapped;
      TB_CHECK(false,
               "write_rate: burst %zu at 0x%08x (%d beats) has %ld cycles without a beat, the first after beat %d "
               "at cycle %lu, %lu cycles from first to last beat",
               i, b.addr, b.beats, b.gap_cycles, b.first_gap_beat, (unsigned long)b.first_gap_cycle,
               (unsigned long)(b.last_cycle - b.first_cycle + 1));
    }
    TB_CHECK(rate.bursts.size() >= 4, "write_rate: %zu write bursts seen, expected ek, c, K and records",
             rate.bursts.size());
    std::printf("write_rate: %zu write bursts, %ld beats, %ld bursts with gaps, %ld gap cycles\n", rate.bursts.size(),
                beats, gapped, gaps);
  }
};

}  // namespace

TOP_TEST(top_unit_faults) {
  UnitFaultTest test(argc, argv);
  test.bench.plan({"cbd_slip", "rng_unseeded", "rng_unseeded_es_error", "write_rate", "encaps_lost_store_beat",
                   "decaps_lost_lane_last_cbd", "keygen_lost_lane_last_cbd", "encaps_lost_lane_last_cbd"});
  test.cbd_slip();
  test.rng_unseeded();
  test.rng_unseeded_es_error();
  test.write_rate();
  test.encaps_lost_store_beat();
  test.decaps_lost_lane_last_cbd();
  test.keygen_lost_lane_last_cbd();
  test.encaps_lost_lane_last_cbd();
  return test.bench.finish();
}
