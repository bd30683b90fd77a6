#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <string>
#include <vector>

#include "../top_bench.h"
#include "../top_jobs.h"
#include "../top_keys.h"
#include "../top_keyslot.h"
#include "../top_ports.h"
#include "../top_probe.h"
#include "../top_software.h"

namespace {

using namespace top;

constexpr uint64_t WATCHDOG = 6000000;
constexpr uint64_t JOB_LIMIT = 60000;
constexpr int PSET = DHK_PSET_768;

enum class Op { NONE, IMPORT, KEYGEN, ENCAPS, DECAPS, ZEROIZE };

const char* op_name(Op op) {
  static const char* names[] = {"idle", "import768", "keygen768", "encaps768", "decaps768", "zeroize768"};
  return names[int(op)];
}

class ResetTest {
 public:
  ResetTest(int argc, char** argv)
      : bench("top_reset", argc, argv, WATCHDOG),
        tb_checks(bench.tb_checks),
        sw(bench),
        jobs(bench, sw),
        ports(bench),
        signals(bench.context()),
        stores(signals) {
    for (int s = 0; s < 4; ++s) keys[size_t(s)] = model_key(PSET, 0x2E50u + uint64_t(s));
    peer = model_key(PSET, 0x2E5F);
    bench.monitors.push_back([this] { watch(); });
  }

  Bench bench;
  long& tb_checks;
  Software sw;
  Jobs jobs;
  PortLog ports;
  Signals signals;
  KeyslotImage stores;
  std::array<ModelKey, 4> keys;
  ModelKey peer;
  Bytes decaps_k;  // K of the last DECAPS posted

  // PORT WATCH
  // While sweep_window is set, no transfer may be offered on the AXI4 manager, the entropy port
  // or the key bus, and o_irq stays low. Any word taken while i_es_error is high is counted.
  bool sweep_window = false;
  long sweep_violations = 0;
  long es_error_ready_cycles = 0;  // cycles with o_es_ready and i_es_error both high
  long es_taken_in_error = 0;      // of those, cycles where i_es_valid was high as well
  uint64_t ar_lite_cycle = 0;      // last AXI4-Lite read address accepted

  // KEY-BUS PORT LOG
  struct KeyBusCycle {
    uint64_t cycle = 0;
    bool rst_n = false;
    bool valid = false;
    uint16_t tag = 0;
    int share_words = 0;  // non-zero 32-bit words of the three shares
  };
  bool keybus_logging = false;
  std::vector<KeyBusCycle> keybus_log;

  void log_keybus() {
    Vdhk_top* top = bench.top;
    KeyBusCycle entry;
    entry.cycle = bench.cycle;
    entry.rst_n = top->i_rst_n;
    entry.valid = top->o_kb_valid;
    entry.tag = top->o_kb_tag;
    for (int w = 0; w < 8; ++w) {
      entry.share_words += (top->o_kb_share0[w] != 0) + (top->o_kb_share1[w] != 0) + (top->o_kb_share2[w] != 0);
    }
    keybus_log.push_back(entry);
  }

  void watch() {
    Vdhk_top* top = bench.top;
    if (keybus_logging) log_keybus();
    if (!top->i_rst_n) return;
    bool offered = top->o_axi_arvalid || top->o_axi_awvalid || top->o_axi_wvalid || top->o_es_ready ||
                   top->o_kb_valid || top->o_irq;
    if (sweep_window && !stores.sweep_done() && offered) {
      if (sweep_violations < 10) {
        std::fprintf(stderr, "cycle %lu: transfer offered during the sweep (ar %d aw %d w %d es %d kb %d irq %d)\n",
                     (unsigned long)bench.cycle, top->o_axi_arvalid, top->o_axi_awvalid, top->o_axi_wvalid,
                     top->o_es_ready, top->o_kb_valid, top->o_irq);
      }
      ++sweep_violations;
    }
    if (top->o_es_ready && top->i_es_error) {
      ++es_error_ready_cycles;
      if (top->i_es_valid) ++es_taken_in_error;
    }
    if (top->i_axil_arvalid && top->o_axil_arready) ar_lite_cycle = bench.cycle;
  }

  void start() {
    TB_CHECK(stores.found(), "keyslot stores not found among the public signals");
    sw.power_up_and_configure([this] { ports.reset(); });
  }

  void restore_keys() {
    for (int s = 0; s < 4; ++s) {
      if (slot_matches_key(stores.slot(s), keys[size_t(s)]).empty()) continue;
      jobs.import_ok(PSET, s, keys[size_t(s)].pair.dk);
    }
  }

  void wait_idle() {
    bench.wait_for([&] { return (sw.status() & DHK_STATUS_BUSY_MASK) == 0 && !stores.zeroize_busy(); }, JOB_LIMIT,
                   "engine idle");
  }

  // Posts the job of an operation on slot 0, or nothing for NONE.
  Descriptor post_job(Op op) {
    Descriptor d;
    d.pset = PSET;
    d.slot = 0;
    d.tag = jobs.next_tag();
    switch (op) {
      case Op::NONE: return d;
      case Op::IMPORT:
        d.opcode = DHK_OP_IMPORT;
        d.in_addr = DK_AREA + 0x60000;
        bench.mem->write_bytes(d.in_addr, keys[0].pair.dk);
        break;
      case Op::KEYGEN:
        d.opcode = DHK_OP_KEYGEN;
        d.out_addr = OUT_AREA + 0x60000;
        break;
      case Op::ENCAPS:
        d.opcode = DHK_OP_ENCAPS;
        d.in_addr = DK_AREA + 0x70000;
        d.out_addr = OUT_AREA + 0x70000;
        d.key_addr = K_AREA + 0x60000;
        bench.mem->write_bytes(d.in_addr, peer.pair.ek);
        bench.mem->write_bytes(d.key_addr, Bytes(32, 0x3C));
        break;
      case Op::DECAPS: {
        Bytes m = random_bytes(jobs.rng(), 32);
        dhk::EncapsResult encapsulated = dhk::mlkem_encaps(PSET, keys[0].pair.ek, m.data());
        d.opcode = DHK_OP_DECAPS;
        d.in_addr = CT_AREA + 0x60000;
        d.key_addr = K_AREA + 0x60100;
        decaps_k = encapsulated.K;
        bench.mem->write_bytes(d.in_addr, encapsulated.c);
        bench.mem->write_bytes(d.key_addr, Bytes(32, 0x3C));
        break;
      }
      case Op::ZEROIZE: d.opcode = DHK_OP_ZEROIZE; break;
    }
    sw.post(d);
    return d;
  }

  // Ticks until the job is in mid-traffic: input reads in flight, output writes in flight, or
  // for ZEROIZE, the zeroize running. Returns false if that point never came.
  bool reach_traffic(Op op, const Descriptor& d, size_t from) {
    auto seen = [&](PortEvent::Kind kind, uint32_t lo, uint32_t hi) { return ports.first(from, kind, lo, hi) != 0; };
    std::function<bool()> ready;
    switch (op) {
      case Op::NONE: return true;
      case Op::IMPORT:
      case Op::DECAPS: ready = [&] { return seen(PortEvent::AR, d.in_addr + 0x200, d.in_addr + 0x10000); }; break;
      case Op::KEYGEN:
      case Op::ENCAPS: ready = [&] { return seen(PortEvent::AW, d.out_addr, d.out_addr + 0x10000); }; break;
      case Op::ZEROIZE: ready = [&] { return seen(PortEvent::R_LAST, sw.desc_base, sw.desc_base + 0x1000); }; break;
    }
    bool reached = bench.wait_for(ready, JOB_LIMIT, "mid-traffic point");
    bench.ticks(op == Op::ZEROIZE ? 120 : 3);
    return reached;
  }

  // I_RST_N
  // The first cycle after reset carries a STATUS read or a DESC_BASE write, the rest of the
  // ring set-up and a doorbell go in during the sweep, and the job must wait for its end.
  void rst_n(Op op, bool read_first) {
    std::string name = std::string("rst_n-") + op_name(op) + (read_first ? "-read_first" : "-write_first");
    tb::begin_case("top_reset", name);
    const char* what = name.c_str();
    restore_keys();
    wait_idle();
    bench.mem->clear_written();
    size_t from = ports.size();
    Descriptor d = post_job(op);
    if (op != Op::NONE) sw.doorbell();
    reach_traffic(op, d, from);

    const uint32_t new_desc_base = 0x00011000;
    bench.reset(8, [&] {
      if (read_first) {
        bench.lite->read(DHK_REG_STATUS);
      } else {
        bench.lite->write(DHK_REG_DESC_BASE, new_desc_base);
      }
    });
    uint64_t released = bench.cycle;
    ports.reset();
    sweep_window = true;
    TB_CHECK(!stores.sweep_done(), "%s: keyslot sweep marked done at reset release", what);
    long violations_before = sweep_violations;
    bench.wait_for([&] { return bench.lite->has_result(); }, 100, "access in the first cycle after reset");
    if (bench.lite->has_result()) {
      tb::AxilResult result = bench.lite->pop_result();
      if (read_first) {
        TB_CHECK(ar_lite_cycle == released, "%s: read accepted in cycle %lu, reset ended at %lu", what,
                 (unsigned long)ar_lite_cycle, (unsigned long)released);
        TB_CHECK(result.resp == AXI_OKAY && result.data == DHK_STATUS_SWEEP_MASK,
                 "%s: STATUS 0x%08x resp %d in the first cycle after reset", what, result.data, result.resp);
      } else {
        TB_CHECK(bench.write_accept_cycle == released, "%s: write accepted in cycle %lu, reset ended at %lu", what,
                 (unsigned long)bench.write_accept_cycle, (unsigned long)released);
        TB_CHECK(result.resp == AXI_OKAY, "%s: DESC_BASE write in the first cycle answered %d", what, result.resp);
      }
    }

    // Ring set-up and a doorbell during the sweep
    sw.forget_counts();
    sw.desc_base = new_desc_base;
    if (read_first) bench.write_ok(DHK_REG_DESC_BASE, new_desc_base);
    TB_CHECK(bench.read(DHK_REG_DESC_BASE) == new_desc_base, "%s: DESC_BASE write during the sweep lost", what);
    bench.write_ok(DHK_REG_DESC_SIZE, sw.desc_log2);
    bench.write_ok(DHK_REG_COMP_BASE, sw.comp_base);
    bench.write_ok(DHK_REG_COMP_SIZE, sw.comp_log2);
    bench.write_ok(DHK_REG_IRQ_ENABLE, DHK_IRQ_DONE_MASK | DHK_IRQ_ERROR_MASK | DHK_IRQ_FATAL_MASK);
    for (uint32_t i = 0; i < (1u << sw.comp_log2); ++i) sw.poison_record(uint16_t(i));
    bench.write_ok(DHK_REG_CTRL, DHK_CTRL_ABORT_MASK | (0xFu << DHK_CTRL_ZEROIZE_SHIFT));
    Descriptor import;
    import.opcode = DHK_OP_IMPORT;
    import.pset = PSET;
    import.slot = 1;
    import.tag = jobs.next_tag();
    import.in_addr = DK_AREA + 0x68000;
    bench.mem->write_bytes(import.in_addr, keys[1].pair.dk);
    sw.post(import);
    sw.doorbell();
    uint32_t status = sw.status();
    TB_CHECK(status & DHK_STATUS_SWEEP_MASK, "%s: the sweep ended before the doorbell (STATUS 0x%08x)", what, status);
    TB_CHECK(bench.read(DHK_REG_DESC_TAIL) == 1, "%s: doorbell during the sweep not recorded", what);

    sw.wait_sweep();
    sweep_window = false;
    uint64_t sweep_cycles = bench.cycle - released;
    TB_CHECK(sweep_cycles <= 2048 + 16, "%s: sweep took %lu cycles", what, (unsigned long)sweep_cycles);
    TB_CHECK(sweep_violations == violations_before, "%s: %ld cycles with a transfer offered during the sweep", what,
             sweep_violations - violations_before);

    if (sw.wait_irq(JOB_LIMIT, "IMPORT doorbelled during the sweep")) {
      std::vector<Record> records = sw.collect();
      TB_CHECK(records.size() == 1 && records[0].status == DHK_ST_OK && records[0].seq == 0 &&
                   records[0].tag == import.tag,
               "%s: IMPORT doorbelled during the sweep", what);
    }
    sw.clear_irq();

    // Every slot but the one imported is empty and zero, K is untouched, registers are at reset
    for (int s = 0; s < 4; ++s) {
      SlotImage image = stores.slot(s);
      if (s == 1) {
        std::string why = slot_matches_key(image, keys[1]);
        TB_CHECK(why.empty(), "%s: slot 1 after the IMPORT: %s", what, why.c_str());
      } else {
        TB_CHECK(image.all_zero() && !image.valid, "%s: slot %d not zeroized by the sweep: %s", what, s,
                 image.census().c_str());
      }
    }
    if (d.key_addr) TB_CHECK(bench.mem->written_in(d.key_addr, 32) == 0, "%s: K written", what);
    TB_CHECK(bench.read(DHK_REG_KEYBUS_TIMEOUT) == DHK_KEYBUS_TIMEOUT_RESET && bench.read(DHK_REG_KEYBUS_LOCK) == 0,
             "%s: key-bus registers not at reset values", what);
    restore_keys();
    jobs.decaps_fresh(PSET, 1, keys[1], what);
    tb::end_case();
  }

  // DOORBELL IN THE FIRST CYCLE
  // The rings keep their reset values, one entry each at address 0, so the descriptor is put
  // at address 0 beforehand and its record is written over its first 16 bytes. The job waits
  // for the sweep, and the key it imports is then checked against the model.
  void rst_n_doorbell() {
    const char* what = "rst_n-doorbell_first";
    tb::begin_case("top_reset", what);
    restore_keys();
    wait_idle();
    bench.mem->clear_written();
    size_t from = ports.size();
    Descriptor d = post_job(Op::DECAPS);
    sw.doorbell();
    reach_traffic(Op::DECAPS, d, from);

    Descriptor import;
    import.opcode = DHK_OP_IMPORT;
    import.pset = PSET;
    import.slot = 1;
    import.tag = jobs.next_tag();
    import.in_addr = DK_AREA + 0x6C000;
    bench.mem->write_bytes(import.in_addr, keys[1].pair.dk);
    bench.mem->write_bytes(0, import.bytes());
    bench.reset(8, [&] { bench.lite->write(DHK_REG_DESC_TAIL, 1); });
    uint64_t released = bench.cycle;
    ports.reset();
    sweep_window = true;
    long violations_before = sweep_violations;
    if (bench.wait_for([&] { return bench.lite->has_result(); }, 100, "doorbell in the first cycle after reset")) {
      tb::AxilResult result = bench.lite->pop_result();
      TB_CHECK(bench.write_accept_cycle == released, "%s: doorbell accepted in cycle %lu, reset ended at %lu", what,
               (unsigned long)bench.write_accept_cycle, (unsigned long)released);
      TB_CHECK(result.resp == AXI_OKAY, "%s: DESC_TAIL write in the first cycle answered %d", what, result.resp);
    }
    TB_CHECK(bench.read(DHK_REG_DESC_TAIL) == 1 && bench.read(DHK_REG_DESC_BASE) == 0 &&
                 bench.read(DHK_REG_COMP_BASE) == 0,
             "%s: ring registers after the doorbell", what);
    bench.write_ok(DHK_REG_IRQ_ENABLE, DHK_IRQ_DONE_MASK | DHK_IRQ_ERROR_MASK | DHK_IRQ_FATAL_MASK);
    uint32_t status = sw.status();
    TB_CHECK(status & DHK_STATUS_SWEEP_MASK, "%s: the sweep ended before the doorbell was checked (STATUS 0x%08x)",
             what, status);

    sw.wait_sweep();
    sweep_window = false;
    TB_CHECK(sweep_violations == violations_before, "%s: %ld cycles with a transfer offered during the sweep", what,
             sweep_violations - violations_before);
    if (sw.wait_irq(JOB_LIMIT, "IMPORT doorbelled in the first cycle")) {
      Record record = Record::parse(bench.mem->read_bytes(0, DHK_COMP_BYTES));
      TB_CHECK(record.status == DHK_ST_OK && record.seq == 0 && record.tag == import.tag &&
                   record.opcode == DHK_OP_IMPORT && record.slot == 1 && record.reserved_zero,
               "%s: record status %s seq %u tag %u opcode %u slot %u", what, status_name(record.status), record.seq,
               record.tag, record.opcode, record.slot);
      TB_CHECK(bench.read(DHK_REG_COMP_COUNT) == 1 && bench.read(DHK_REG_DESC_HEAD) == 1,
               "%s: counts after the record", what);
    }
    bench.write_ok(DHK_REG_COMP_HEAD, 1);
    sw.clear_irq();
    std::string why = slot_matches_key(stores.slot(1), keys[1]);
    TB_CHECK(why.empty(), "%s: slot 1 after the IMPORT: %s", what, why.c_str());
    TB_CHECK(bench.mem->written_in(d.key_addr, 32) == 0, "%s: K of the DECAPS cut by reset written", what);

    // Back to the usual rings, which take the geometry once both are drained
    wait_idle();
    sw.tail = 1;
    sw.comp_head = 1;
    sw.configure();
    jobs.decaps_fresh(PSET, 1, keys[1], what);
    tb::end_case();
  }

  // KEY-BUS OFFER CUT BY I_RST_N
  // A DECAPS of a key-bus slot offers K to a consumer that holds i_kb_ready low, and i_rst_n
  // falls a few cycles into the offer, in cycle R. The consumer is not reset with the engine, so
  // the whole port must read zero from R on, and through the sweep that follows.
  void rst_n_keybus_offer() {
    const char* what = "rst_n-decaps768-keybus_offer";
    tb::begin_case("top_reset", what);
    const uint32_t offer_timeout = 1000;
    const int reset_cycles = 8;
    restore_keys();
    wait_idle();
    jobs.import_ok(PSET, 0, keys[0].pair.dk, DHK_POLICY_KEYBUS);
    TB_CHECK(DHK_FIELD(sw.status(), STATUS_SLOT_POLICY) & 1u, "%s: slot 0 not under the key-bus policy", what);
    bench.write_ok(DHK_REG_KEYBUS_TIMEOUT, offer_timeout);
    bench.keybus->mode = KeyBusSink::Mode::NEVER;
    bench.mem->clear_written();
    size_t offers_before = bench.keybus->offers().size();
    long sink_errors = bench.keybus->protocol_errors();
    long port_errors = bench.port_errors;

    Descriptor d = post_job(Op::DECAPS);
    sw.doorbell();
    bench.wait_for([&] { return bench.keybus->offering(); }, JOB_LIMIT, "key-bus offer");
    bench.ticks(3);
    keybus_log.clear();
    keybus_logging = true;
    bench.tick();
    uint64_t cut = bench.cycle;
    bench.reset(reset_cycles);
    uint64_t released = bench.cycle;
    ports.reset();
    sw.wait_sweep();
    keybus_logging = false;

    // The cycle ahead of the reset shows the offer itself
    const KeyBusCycle& before = keybus_log.front();
    TB_CHECK(before.cycle == cut - 1 && before.valid && before.tag == d.tag && before.share_words > 0,
             "%s: cycle R-1: o_kb_valid %d o_kb_tag 0x%04x (job 0x%04x), %d of 24 share words non-zero", what,
             before.valid, before.tag, d.tag, before.share_words);
    const auto& offers = bench.keybus->offers();
    uint64_t offer_start = 0;
    TB_CHECK(offers.size() == offers_before + 1, "%s: %zu offers, expected one", what, offers.size() - offers_before);
    if (offers.size() == offers_before + 1) {
      const KeyOffer& offer = offers.back();
      offer_start = offer.start;
      TB_CHECK(!offer.taken && offer.tag == d.tag && offer.key == decaps_k && offer.end == cut,
               "%s: offer taken %d tag 0x%04x, K %s the model, ended in cycle %lu with i_rst_n low from %lu", what,
               offer.taken, offer.tag, offer.key == decaps_k ? "equal to" : "differs from", (unsigned long)offer.end,
               (unsigned long)cut);
    }

    // Every cycle from R on, in reset and after it
    long reset_seen = 0;
    long quiet_in_reset = 0;
    long quiet_after = 0;
    long loud = 0;
    for (const KeyBusCycle& entry : keybus_log) {
      if (entry.cycle < cut) continue;
      bool in_reset = entry.cycle < released;
      TB_CHECK(entry.rst_n == !in_reset, "%s: i_rst_n %d in cycle R+%lu", what, entry.rst_n,
               (unsigned long)(entry.cycle - cut));
      bool quiet = !entry.valid && entry.tag == 0 && entry.share_words == 0;
      if (in_reset) ++reset_seen;
      if (quiet) ++(in_reset ? quiet_in_reset : quiet_after);
      if (quiet) continue;
      if (++loud <= 10) {
        std::printf("%s: cycle R+%lu (%s): o_kb_valid %d o_kb_tag 0x%04x, %d of 24 share words non-zero\n", what,
                    (unsigned long)(entry.cycle - cut), in_reset ? "i_rst_n low" : "i_rst_n high", entry.valid,
                    entry.tag, entry.share_words);
      }
    }
    TB_CHECK(reset_seen == reset_cycles, "%s: %ld reset cycles logged, expected %d", what, reset_seen, reset_cycles);
    TB_CHECK(loud == 0, "%s: key-bus port not zero in %ld cycles from R on", what, loud);
    std::printf("%s: offer of tag 0x%04x up from cycle %lu, i_rst_n low in cycles %lu to %lu, port zero in %ld of %ld "
                "reset cycles and %ld cycles after\n",
                what, d.tag, (unsigned long)offer_start, (unsigned long)cut,
                (unsigned long)(released - 1), quiet_in_reset, reset_seen, quiet_after);
    TB_CHECK(bench.keybus->protocol_errors() == sink_errors, "%s: key-bus sink saw %ld errors", what,
             bench.keybus->protocol_errors() - sink_errors);
    TB_CHECK(bench.port_errors == port_errors, "%s: port monitor saw %ld errors", what,
             bench.port_errors - port_errors);
    TB_CHECK(bench.mem->written_in(d.key_addr, 32) == 0, "%s: K written", what);
    TB_CHECK(bench.read(DHK_REG_KEYBUS_TIMEOUT) == DHK_KEYBUS_TIMEOUT_RESET && sw.slot_valid() == 0 &&
                 bench.read(DHK_REG_COMP_COUNT) == 0,
             "%s: KEYBUS_TIMEOUT, slots or COMP_COUNT not at reset values", what);

    // Rings and keys as before, K in memory again
    bench.keybus->mode = KeyBusSink::Mode::ALWAYS;
    sw.forget_counts();
    sw.configure();
    restore_keys();
    jobs.decaps_fresh(PSET, 0, keys[0], what);
    tb::end_case();
  }

  // SOFT RESET
  // The cycle STATUS.BUSY falls is found by replaying the same run, since memory and entropy
  // timing are fixed. The last replay writes a doorbell in that cycle.
  struct SoftRun {
    uint64_t ctrl = 0;         // cycle the soft reset took effect
    uint64_t busy_low = 0;     // first read seen with BUSY clear, relative to ctrl
    uint64_t busy_high = 0;    // last read seen with BUSY set, relative to ctrl
    bool probe_busy = false;
    uint8_t probe_resp = 0;
    bool probe_on_time = false;
  };

  enum class Probe { POLL, READ, DOORBELL };

  SoftRun soft_run(Op op, Probe probe, uint64_t offset, const char* what) {
    SoftRun run;
    restore_keys();
    wait_idle();
    sw.clear_irq();
    bench.mem->clear_written();
    size_t from = ports.size();
    Descriptor d = post_job(op);
    if (op != Op::NONE) sw.doorbell();
    reach_traffic(op, d, from);
    bench.write_ok(DHK_REG_CTRL, DHK_CTRL_SOFT_RESET_MASK);
    run.ctrl = bench.write_accept_cycle;

    // After the soft reset every count is zero, so the next descriptor is entry 0
    Descriptor next;
    Bytes expected_k;
    if (probe == Probe::DOORBELL) {
      Bytes m = random_bytes(jobs.rng(), 32);
      dhk::EncapsResult encapsulated = dhk::mlkem_encaps(PSET, keys[2].pair.ek, m.data());
      next.opcode = DHK_OP_DECAPS;
      next.pset = PSET;
      next.slot = 2;
      next.tag = jobs.next_tag();
      next.in_addr = CT_AREA + 0x68000;
      next.key_addr = K_AREA + 0x68000;
      expected_k = encapsulated.K;
      bench.mem->write_bytes(next.in_addr, encapsulated.c);
      bench.mem->write_bytes(next.key_addr, Bytes(32, 0x3C));
      bench.mem->write_bytes(sw.desc_base, next.bytes());
    }

    switch (probe) {
      case Probe::POLL:
        for (;;) {
          uint32_t status = bench.read(DHK_REG_STATUS);
          uint64_t at = ar_lite_cycle - run.ctrl;
          if (status & DHK_STATUS_BUSY_MASK) {
            run.busy_high = at;
          } else {
            run.busy_low = at;
            break;
          }
          if (bench.cycle - run.ctrl > JOB_LIMIT) break;
        }
        break;
      case Probe::READ:
      case Probe::DOORBELL: {
        while (bench.cycle < run.ctrl + offset) bench.tick();
        uint64_t issued = bench.cycle;
        if (probe == Probe::READ) {
          uint8_t resp = 0;
          run.probe_busy = bench.read(DHK_REG_STATUS, &resp) & DHK_STATUS_BUSY_MASK;
          run.probe_resp = resp;
          run.probe_on_time = ar_lite_cycle == issued;
        } else {
          uint8_t resp = bench.write(DHK_REG_DESC_TAIL, 1);
          run.probe_resp = resp;
          run.probe_on_time = bench.write_accept_cycle == issued;
        }
        break;
      }
    }
    bench.wait_for([&] { return (sw.status() & DHK_STATUS_BUSY_MASK) == 0; }, JOB_LIMIT, "end of the soft reset");
    sw.forget_counts();

    if (probe == Probe::DOORBELL) {
      sw.tail = 1;
      if (sw.wait_irq(JOB_LIMIT, "DECAPS doorbelled in the first cycle after the soft reset")) {
        std::vector<Record> records = sw.collect();
        TB_CHECK(records.size() == 1 && records[0].status == DHK_ST_OK && records[0].tag == next.tag &&
                     records[0].seq == 0,
                 "%s: doorbell in the first cycle after the soft reset not handled", what);
        TB_CHECK(bench.mem->read_bytes(next.key_addr, 32) == expected_k, "%s: K differs from the model", what);
      }
      sw.clear_irq();
    } else {
      TB_CHECK(bench.read(DHK_REG_COMP_COUNT) == 0 && bench.read(DHK_REG_DESC_TAIL) == 0 &&
                   bench.read(DHK_REG_DESC_HEAD) == 0,
               "%s: ring counts not zero after the soft reset", what);
    }
    if (d.key_addr) {
      size_t written = bench.mem->written_in(d.key_addr, 32);
      TB_CHECK(written == 0 || written == 32, "%s: %zu bytes of K written", what, written);
    }
    return run;
  }

  void soft_reset(Op op) {
    std::string name = std::string("soft_reset-") + op_name(op);
    tb::begin_case("top_reset", name);
    const char* what = name.c_str();
    SoftRun poll = soft_run(op, Probe::POLL, 0, what);
    TB_CHECK(poll.busy_low > poll.busy_high, "%s: STATUS.BUSY never seen clear", what);

    // The first cycle whose read sees BUSY clear
    uint64_t first = 0;
    for (uint64_t t = poll.busy_high + 1; t <= poll.busy_low && !first; ++t) {
      SoftRun probe = soft_run(op, Probe::READ, t, what);
      TB_CHECK(probe.probe_on_time && probe.probe_resp == AXI_OKAY, "%s: STATUS read not taken in its cycle", what);
      if (!probe.probe_busy) first = t;
    }
    TB_CHECK(first != 0, "%s: replays disagree on the cycle STATUS.BUSY falls", what);
    std::printf("%s: STATUS.BUSY clear from cycle %lu after the soft reset took effect\n", what, (unsigned long)first);
    if (first) {
      SoftRun doorbell = soft_run(op, Probe::DOORBELL, first, what);
      TB_CHECK(doorbell.probe_on_time && doorbell.probe_resp == AXI_OKAY,
               "%s: DESC_TAIL write not taken in the first cycle after the soft reset", what);
    }
    // Only slot 0, the target of IMPORT and KEYGEN, may be lost to a soft reset without a mask
    TB_CHECK((sw.slot_valid() & 0xEu) == 0xEu, "%s: slots 0x%x valid after the soft resets", what, sw.slot_valid());
    tb::end_case();
  }

  // ENTROPY ERROR AT THE PORT
  // i_es_error rises in a cycle where o_es_ready is high. That cycle takes no word, and
  // o_es_ready is low from the next cycle on.
  void es_error_level() {
    tb::begin_case("top_reset", "es_error-level_in_load");
    const char* what = "es_error-level_in_load";
    restore_keys();
    wait_idle();
    Descriptor d = post_job(Op::DECAPS);
    long ready_before = es_error_ready_cycles;
    long taken_before = es_taken_in_error;
    size_t words_before = bench.entropy->taken().size();
    sw.doorbell();
    bench.wait_for([&] { return bench.entropy->taken().size() >= words_before + 4; }, JOB_LIMIT, "entropy words");
    bench.wait_for([&] { return bench.top->o_es_ready != 0; }, JOB_LIMIT, "o_es_ready");
    bench.entropy->fail_after(0);
    if (sw.wait_irq(JOB_LIMIT, "ES_FAILURE record")) {
      std::vector<Record> records = sw.collect();
      TB_CHECK(records.size() == 1 && records[0].status == DHK_ST_ES_FAILURE, "%s: status %s", what,
               records.empty() ? "none" : status_name(records[0].status));
    }
    bench.entropy->clear_failure();
    sw.clear_irq();
    long ready_cycles = es_error_ready_cycles - ready_before;
    long taken_cycles = es_taken_in_error - taken_before;
    std::printf("%s: o_es_ready high in %ld cycles with i_es_error high, %ld of them with a word shown\n", what,
                ready_cycles, taken_cycles);
    TB_CHECK(ready_cycles == 1, "%s: o_es_ready high in %ld cycles with i_es_error high, expected the first alone",
             what, ready_cycles);
    TB_CHECK(bench.mem->written_in(d.key_addr, 32) == 0, "%s: K written", what);
    jobs.decaps_fresh(PSET, 0, keys[0], what);
    tb::end_case();
  }

  // A one-cycle pulse while o_es_ready is high fails the job.
  void es_error_pulse() {
    tb::begin_case("top_reset", "es_error-pulse_in_load");
    const char* what = "es_error-pulse_in_load";
    restore_keys();
    wait_idle();
    post_job(Op::DECAPS);
    size_t words_before = bench.entropy->taken().size();
    sw.doorbell();
    bench.wait_for([&] { return bench.entropy->taken().size() >= words_before + 3; }, JOB_LIMIT, "entropy words");
    bench.wait_for([&] { return bench.top->o_es_ready != 0; }, JOB_LIMIT, "o_es_ready");
    bench.entropy->fail_after(0);
    bench.tick();
    bench.entropy->clear_failure();
    if (sw.wait_irq(JOB_LIMIT, "ES_FAILURE record")) {
      std::vector<Record> records = sw.collect();
      TB_CHECK(records.size() == 1 && records[0].status == DHK_ST_ES_FAILURE, "%s: status %s", what,
               records.empty() ? "none" : status_name(records[0].status));
    }
    sw.clear_irq();
    jobs.decaps_fresh(PSET, 0, keys[0], what);
    tb::end_case();
  }

  // i_es_error high only while o_es_ready is low has no effect. The level is raised in the
  // compute phase of one job, held while the engine idles, and dropped one cycle before the
  // next doorbell, so a stale copy of it would fail the second job.
  void es_error_outside() {
    tb::begin_case("top_reset", "es_error-outside_load");
    const char* what = "es_error-outside_load";
    restore_keys();
    wait_idle();
    Descriptor d = post_job(Op::DECAPS);
    size_t words_before = bench.entropy->taken().size();
    sw.doorbell();
    bench.wait_for([&] { return bench.entropy->taken().size() >= words_before + 10; }, JOB_LIMIT, "reseed words");
    bench.ticks(50);
    long ready_before = es_error_ready_cycles;
    bench.entropy->fail_after(0);
    if (sw.wait_irq(JOB_LIMIT, "record of the first job")) {
      std::vector<Record> records = sw.collect();
      TB_CHECK(records.size() == 1 && records[0].status == DHK_ST_OK, "%s: first job status %s", what,
               records.empty() ? "none" : status_name(records[0].status));
    }
    sw.clear_irq();
    wait_idle();
    bench.ticks(200);
    Bytes m = random_bytes(jobs.rng(), 32);
    dhk::EncapsResult encapsulated = dhk::mlkem_encaps(PSET, keys[0].pair.ek, m.data());
    bench.mem->write_bytes(d.in_addr, encapsulated.c);
    bench.mem->write_bytes(d.key_addr, Bytes(32, 0x3C));
    d.tag = jobs.next_tag();
    sw.post(d);
    bench.entropy->clear_failure();
    bench.tick();
    JobResult second;
    second.doorbell_cycle = sw.doorbell();
    if (sw.wait_irq(JOB_LIMIT, "record of the second job")) {
      std::vector<Record> records = sw.collect();
      TB_CHECK(records.size() == 1 && records[0].status == DHK_ST_OK, "%s: job after the error level dropped: %s",
               what, records.empty() ? "none" : status_name(records[0].status));
      TB_CHECK(bench.mem->read_bytes(d.key_addr, 32) == encapsulated.K, "%s: K differs from the model", what);
    }
    sw.clear_irq();
    TB_CHECK(es_error_ready_cycles == ready_before, "%s: o_es_ready high with i_es_error high in %ld cycles", what,
             es_error_ready_cycles - ready_before);
    tb::end_case();
  }

  // RING REGISTERS WHILE BUSY
  void ring_registers_busy() {
    tb::begin_case("top_reset", "ring_registers-written_while_busy");
    const char* what = "ring_registers-written_while_busy";
    restore_keys();
    wait_idle();
    sw.clear_irq();
    Bytes m = random_bytes(jobs.rng(), 32);
    dhk::EncapsResult encapsulated = dhk::mlkem_encaps(PSET, keys[3].pair.ek, m.data());
    Descriptor d;
    d.opcode = DHK_OP_DECAPS;
    d.pset = PSET;
    d.slot = 3;
    d.tag = jobs.next_tag();
    d.in_addr = CT_AREA + 0x78000;
    d.key_addr = K_AREA + 0x78000;
    bench.mem->write_bytes(d.in_addr, encapsulated.c);
    bench.mem->write_bytes(d.key_addr, Bytes(32, 0x3C));
    uint16_t number = sw.post(d);
    sw.doorbell();
    bench.ticks(3000);
    TB_CHECK(sw.status() & DHK_STATUS_BUSY_MASK, "%s: engine not busy mid-job", what);
    const uint32_t other_desc = 0x00018000, other_comp = 0x00028000;
    bench.write_ok(DHK_REG_DESC_BASE, other_desc);
    bench.write_ok(DHK_REG_DESC_SIZE, 2);
    bench.write_ok(DHK_REG_COMP_BASE, other_comp);
    bench.write_ok(DHK_REG_COMP_SIZE, 2);
    TB_CHECK(bench.read(DHK_REG_DESC_BASE) == sw.desc_base && bench.read(DHK_REG_DESC_SIZE) == sw.desc_log2 &&
                 bench.read(DHK_REG_COMP_BASE) == sw.comp_base && bench.read(DHK_REG_COMP_SIZE) == sw.comp_log2,
             "%s: a ring register took a write while STATUS.BUSY was set", what);
    if (sw.wait_irq(JOB_LIMIT, "record of the job")) {
      Record record = sw.record_at(number);
      TB_CHECK(record.status == DHK_ST_OK && record.tag == d.tag && record.seq == number,
               "%s: record in the old completion ring: status %s tag 0x%x", what, status_name(record.status),
               record.tag);
      TB_CHECK(bench.mem->read_bytes(d.key_addr, 32) == encapsulated.K, "%s: K differs from the model", what);
      sw.collect();
    }
    sw.clear_irq();
    wait_idle();

    // Once idle the same writes are taken
    bench.write_ok(DHK_REG_DESC_BASE, other_desc);
    bench.write_ok(DHK_REG_COMP_BASE, other_comp);
    TB_CHECK(bench.read(DHK_REG_DESC_BASE) == other_desc && bench.read(DHK_REG_COMP_BASE) == other_comp,
             "%s: ring registers ignore writes while idle", what);
    bench.write_ok(DHK_REG_DESC_BASE, sw.desc_base);
    bench.write_ok(DHK_REG_COMP_BASE, sw.comp_base);
    jobs.decaps_fresh(PSET, 3, keys[3], what);
    tb::end_case();
  }
};

}  // namespace

TOP_TEST(top_reset) {
  ResetTest test(argc, argv);
  const Op ops[] = {Op::NONE, Op::IMPORT, Op::KEYGEN, Op::ENCAPS, Op::DECAPS, Op::ZEROIZE};
  std::vector<std::string> names;
  for (Op op : ops) {
    names.push_back(std::string("rst_n-") + op_name(op) + "-read_first");
    names.push_back(std::string("rst_n-") + op_name(op) + "-write_first");
  }
  names.push_back("rst_n-doorbell_first");
  for (Op op : ops) names.push_back(std::string("soft_reset-") + op_name(op));
  for (const char* name : {"es_error-level_in_load", "es_error-pulse_in_load", "es_error-outside_load",
                           "ring_registers-written_while_busy", "rst_n-decaps768-keybus_offer"}) {
    names.push_back(name);
  }
  tb::plan_cases("top_reset", names);

  test.start();
  for (Op op : ops) {
    test.rst_n(op, true);
    test.rst_n(op, false);
  }
  test.rst_n_doorbell();
  for (Op op : ops) test.soft_reset(op);
  test.es_error_level();
  test.es_error_pulse();
  test.es_error_outside();
  test.ring_registers_busy();
  test.rst_n_keybus_offer();
  return test.bench.finish();
}
