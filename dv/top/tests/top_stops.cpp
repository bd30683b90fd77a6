#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <map>
#include <string>
#include <vector>

#include "../top_bench.h"
#include "../top_entropy.h"
#include "../top_forcing.h"
#include "../top_jobs.h"
#include "../top_keys.h"
#include "../top_keyslot.h"
#include "../top_ops.h"
#include "../top_ports.h"
#include "../top_probe.h"
#include "../top_software.h"

namespace {

using namespace top;

constexpr uint64_t WATCHDOG = 60000000;
constexpr uint64_t JOB_LIMIT = 120000;
constexpr int OTHER_SLOT = 3;

enum class Op { IMPORT, KEYGEN, ENCAPS, DECAPS };
enum class Stop { ABORT, RST_N, DMA_READ, DMA_WRITE, ES_FAILURE, EK_MODULUS, HASH_MISMATCH, RNG_UNDERFLOW, XOF_LIMIT };

// Where an error is placed in the job
enum class Where {
  POINT,  // a percentage of the clean run, or an entropy word
  INPUT_FIRST,
  INPUT_LAST,
  OUTPUT_FIRST,
  OUTPUT_LAST,
  K_BURST,
  FIRST_COEF,
  LAST_COEF,
  STALE_HASH,
  HASH_FIRST_BYTE,
  HASH_LAST_BYTE,
  RHO_BYTE,
  T_COEF,
  CBD_FIRST,
  CBD_LATE,
  RESIDUE_FIRST,
  RESIDUE_LATE,
  ENTRY_FIRST,
  ENTRY_LATE
};

const char* op_name(Op op) {
  static const char* names[] = {"import", "keygen", "encaps", "decaps"};
  return names[int(op)];
}

uint32_t opcode_of(Op op) {
  static const uint32_t codes[] = {DHK_OP_IMPORT, DHK_OP_KEYGEN, DHK_OP_ENCAPS, DHK_OP_DECAPS};
  return codes[int(op)];
}

struct StopCase {
  Op op;
  int pset;
  Stop stop;
  Where where = Where::POINT;
  int point = 0;  // percent of the clean run (ABORT, RST_N) or entropy word (ES_FAILURE)

  std::string name() const {
    static const char* stops[] = {"abort",      "rst_n",         "dma_read",      "dma_write", "es_failure",
                                  "ek_modulus", "hash_mismatch", "rng_underflow", "xof_limit"};
    static const char* wheres[] = {"",           "input_first",  "input_last",  "output_first", "output_last",
                                   "k_burst",    "first_coef",   "last_coef",   "stale_hash",   "hash_byte0",
                                   "hash_byte31", "rho_byte",    "t_coef",      "cbd_first",    "cbd_late",
                                   "residue_first", "residue_late", "entry_first", "entry_late"};
    std::string out = std::string(op_name(op)) + size_name(pset) + "-" + stops[int(stop)] + "-";
    if (stop == Stop::ABORT || stop == Stop::RST_N) return out + std::to_string(point) + "pct";
    if (stop == Stop::ES_FAILURE) return out + "word" + std::to_string(point);
    return out + wheres[int(where)];
  }

  bool timed() const { return stop == Stop::ABORT || stop == Stop::RST_N; }
  bool forced() const { return stop == Stop::RNG_UNDERFLOW || stop == Stop::XOF_LIMIT; }
};

// Cycles of a clean run from the cycle the doorbell took effect, and the draw counts of the job.
struct Profile {
  uint64_t fetch = 0;
  uint64_t fetch_data = 0;
  uint64_t load_first = 0;  // first input read or entropy word
  uint64_t k_burst = 0;
  uint64_t record = 0;  // AW of the record
  uint64_t record_response = 0;
  long cbd_draws = 0;
  long residue_draws = 0;  // cycles with general residues
  long coefs = 0;          // A-hat coefficients from dhk_xof
};

// A slot after the stop, as the specification allows it.
enum class SlotRule { KEEP, KEEP_REFRESHED, ZERO, NEW_KEY, KEEP_OR_ZERO };

const char* rule_name(SlotRule rule) {
  static const char* names[] = {"kept", "kept (refreshed)", "zeroized", "the new key", "kept or zeroized"};
  return names[int(rule)];
}

struct Job {
  Descriptor desc;
  uint32_t in_size = 0;
  uint32_t out_size = 0;
  Bytes dk;
  Bytes peer_ek;
  Bytes c;
  Bytes expected_k;  // DECAPS, and ENCAPS once its m is known
  long entropy_words = 0;
};

class StopTest {
 public:
  StopTest(int argc, char** argv)
      : bench("top_stops", argc, argv, WATCHDOG),
        tb_checks(bench.tb_checks),
        sw(bench),
        jobs(bench, sw),
        ports(bench),
        signals(bench.context()),
        stores(signals),
        forcing(signals),
        state(signals) {
    home[0] = model_key(DHK_PSET_768, 0x5700);
    home[1] = model_key(DHK_PSET_512, 0x5701);
    home[2] = model_key(DHK_PSET_768, 0x5702);
    home[3] = model_key(DHK_PSET_512, 0x5703);
    fresh[DHK_PSET_768] = model_key(DHK_PSET_768, 0x5710);
    fresh[DHK_PSET_512] = model_key(DHK_PSET_512, 0x5711);
    std::string seq = signals.outermost_scope({"o_unit_en", "o_ring_hold", "o_rand_alloc", "o_sweep_busy"});
    alloc = signals.find(seq, "o_rand_alloc");
    coef_valid = signals.find(forcing.xof_scope, "o_coef_valid");
    bench.monitors.push_back([this] { watch(); });
  }

  Bench bench;
  long& tb_checks;
  Software sw;
  Jobs jobs;
  PortLog ports;
  Signals signals;
  KeyslotImage stores;
  Forcing forcing;
  WorkingState state;
  std::array<ModelKey, 4> home;
  std::map<int, ModelKey> fresh;
  std::map<std::string, Profile> profiles;
  SignalRef alloc, coef_valid;
  uint64_t lite_latency = 0;

  // DRAW COUNTS AND FORCE TRIGGER
  // rand_alloc_t holds the CBD residue draw in bit 0 and the general residue count in bits 2:1.
  enum class Count { CBD, RESIDUE, COEF };
  long cbd_count = 0, residue_count = 0, coef_count = 0;
  bool armed = false;
  Count armed_count = Count::CBD;
  long force_at = 0;  // events from arming
  long armed_base = 0;
  uint64_t forced_cycle = 0;

  long count_of(Count kind) const {
    return kind == Count::CBD ? cbd_count : kind == Count::RESIDUE ? residue_count : coef_count;
  }

  void watch() {
    if (!bench.top->i_rst_n) return;
    uint64_t a = alloc.value();
    cbd_count += long(a & 1u);
    residue_count += long((a >> 1 & 3u) != 0);
    coef_count += long(coef_valid.value() != 0);
    if (!armed || count_of(armed_count) - armed_base < force_at) return;
    if (armed_count == Count::COEF) {
      forcing.raise_candidates(true);
    } else {
      forcing.reject_chunks(true);
    }
    forced_cycle = bench.cycle;
    armed = false;
  }

  void start() {
    bench.begin_case("sweep_and_import");
    forcing.release();
    sw.power_up_and_configure([this] { ports.reset(); });
    lite_latency = sw.write_latency();
    TB_CHECK(stores.found(), "keyslot stores not found among the public signals");
    TB_CHECK(forcing.found(), "forceable chunk buses or candidates not found (dhk_rng '%s', dhk_xof '%s')",
             forcing.rng_scope.c_str(), forcing.xof_scope.c_str());
    TB_CHECK(state.found(), "working state not found:%s", state.missing().c_str());
    TB_CHECK(alloc.found() && coef_valid.found(), "o_rand_alloc of dhk_seq or o_coef_valid of dhk_xof not found");
    restore_home();
    for (int s = 0; s < 4; ++s) {
      std::string why = slot_matches_key(stores.slot(s), home[size_t(s)]);
      TB_CHECK(why.empty(), "slot %d after its IMPORT: %s", s, why.c_str());
    }
  }

  // HOME STATE
  void restore_home() {
    for (int s = 0; s < 4; ++s) {
      if (slot_matches_key(stores.slot(s), home[size_t(s)]).empty()) continue;
      jobs.import_ok(home[size_t(s)].pset, s, home[size_t(s)].pair.dk);
    }
  }

  void wait_settled() {
    bench.wait_for([&] { return (sw.status() & DHK_STATUS_BUSY_MASK) == 0 && !stores.zeroize_busy(); }, 20000,
                   "engine idle");
    bench.ticks(4);
  }

  static int target_slot(int pset) { return pset == DHK_PSET_768 ? 0 : 1; }

  // JOB SETUP
  Job make_job(Op op, int pset) {
    Job job;
    Descriptor& d = job.desc;
    d.opcode = opcode_of(op);
    d.pset = uint32_t(pset);
    d.slot = op == Op::ENCAPS ? 0 : uint32_t(target_slot(pset));
    d.tag = uint16_t(0x5000 + jobs.next_tag());
    const dhk::Params p = dhk::params(pset);
    switch (op) {
      case Op::IMPORT:
        job.dk = fresh[pset].pair.dk;
        d.in_addr = DK_AREA + 0x70000;
        job.in_size = uint32_t(job.dk.size());
        job.entropy_words = long(RESEED_WORDS);
        break;
      case Op::KEYGEN:
        d.out_addr = OUT_AREA + 0x70000;
        job.out_size = uint32_t(p.ek_bytes);
        bench.mem->write_bytes(d.out_addr, Bytes(job.out_size, 0xA5));
        job.entropy_words = long(seed_job_words(2));
        break;
      case Op::ENCAPS:
        job.peer_ek = fresh[pset].pair.ek;
        d.in_addr = DK_AREA + 0x78000;
        d.out_addr = OUT_AREA + 0x78000;
        d.key_addr = K_AREA + 0x70000;
        job.in_size = uint32_t(job.peer_ek.size());
        job.out_size = uint32_t(p.ct_bytes);
        bench.mem->write_bytes(d.in_addr, job.peer_ek);
        bench.mem->write_bytes(d.out_addr, Bytes(job.out_size, 0xA5));
        job.entropy_words = long(seed_job_words(1));
        break;
      case Op::DECAPS: {
        const ModelKey& key = home[d.slot];
        dhk::EncapsResult encapsulated = jobs.encaps_fresh(pset, key);
        job.c = encapsulated.c;
        job.expected_k = encapsulated.K;
        d.in_addr = CT_AREA + 0x70000;
        d.key_addr = K_AREA + 0x70100;
        job.in_size = uint32_t(job.c.size());
        bench.mem->write_bytes(d.in_addr, job.c);
        job.entropy_words = long(RESEED_WORDS);
        break;
      }
    }
    if (d.key_addr) bench.mem->write_bytes(d.key_addr, Bytes(32, 0x5A));
    return job;
  }

  // CLEAN RUN
  // The job unstopped, checked against the model. It gives the profile of its program and is
  // also the following job on the same slot after every stop.
  Profile run_clean(Op op, int pset, const std::string& what_text) {
    const char* what = what_text.c_str();
    Job job = make_job(op, pset);
    if (op == Op::IMPORT) bench.mem->write_bytes(job.desc.in_addr, job.dk);
    bench.mem->clear_written();
    std::array<SlotImage, 4> before = stores.all();
    size_t from = ports.size();
    size_t words_before = bench.entropy->taken().size();
    long cbd_before = cbd_count, residue_before = residue_count, coef_before = coef_count;
    JobResult result = sw.run(job.desc, JOB_LIMIT);
    TB_CHECK(result.completed && result.record.status == DHK_ST_OK, "%s: status %s", what,
             status_name(result.record.status));
    TB_CHECK(result.entropy_words == job.entropy_words, "%s: %ld entropy words, expected %ld", what,
             result.entropy_words, job.entropy_words);

    Profile prof;
    auto rel = [&](uint64_t cycle) { return cycle ? cycle - result.doorbell_cycle : 0; };
    uint16_t number = uint16_t(sw.comp_head - 1);
    const Descriptor& d = job.desc;
    prof.fetch = rel(ports.first(from, PortEvent::AR, sw.desc_entry(number), sw.desc_entry(number) + 32));
    prof.fetch_data = rel(ports.first(from, PortEvent::R_LAST, sw.desc_entry(number), sw.desc_entry(number) + 32));
    uint64_t input = job.in_size ? ports.first(from, PortEvent::AR, d.in_addr, d.in_addr + job.in_size) : 0;
    uint64_t word = ports.first(from, PortEvent::ES_WORD);
    prof.load_first = rel(input && (!word || input < word) ? input : word);
    if (d.key_addr) prof.k_burst = rel(ports.first(from, PortEvent::AW, d.key_addr, d.key_addr + 32));
    prof.record = rel(ports.first(from, PortEvent::AW, sw.comp_entry(number), sw.comp_entry(number) + 16));
    prof.record_response = rel(ports.first(from, PortEvent::B, sw.comp_entry(number), sw.comp_entry(number) + 16));
    prof.cbd_draws = cbd_count - cbd_before;
    prof.residue_draws = residue_count - residue_before;
    prof.coefs = coef_count - coef_before;
    TB_CHECK(prof.fetch && prof.fetch_data && prof.load_first > prof.fetch_data && prof.record &&
                 prof.record_response > prof.record && (!d.key_addr || prof.k_burst),
             "%s: phases not found on the ports", what);

    // Outputs and slots against the model
    const auto& taken = bench.entropy->taken();
    int target = int(d.slot);
    ModelKey generated;
    if (op == Op::KEYGEN) {
      std::vector<Bytes> seeds = draw_seeds(taken, words_before, 2).seeds;
      generated.pset = pset;
      generated.d = seeds[0];
      generated.z = seeds[1];
      generated.pair = dhk::mlkem_keygen(pset, seeds[0].data(), seeds[1].data());
      TB_CHECK(bench.mem->read_bytes(d.out_addr, job.out_size) == generated.pair.ek, "%s: ek differs from the model",
               what);
    }
    if (op == Op::ENCAPS) {
      Bytes m = draw_seeds(taken, words_before, 1).seeds[0];
      dhk::EncapsResult expected = dhk::mlkem_encaps(pset, job.peer_ek, m.data());
      job.expected_k = expected.K;
      TB_CHECK(bench.mem->read_bytes(d.out_addr, job.out_size) == expected.c, "%s: c differs from the model", what);
    }
    if (d.key_addr) {
      TB_CHECK(bench.mem->read_bytes(d.key_addr, 32) == job.expected_k, "%s: K differs from the model", what);
    }
    wait_settled();
    std::array<SlotImage, 4> after = stores.all();
    for (int s = 0; s < 4; ++s) {
      std::string why;
      if (s == target && op == Op::IMPORT) {
        why = slot_matches_key(after[size_t(s)], fresh[pset]);
      } else if (s == target && op == Op::KEYGEN) {
        why = slot_matches_key(after[size_t(s)], generated);
      } else {
        why = slot_same(before[size_t(s)], after[size_t(s)], s == target && op == Op::DECAPS);
      }
      TB_CHECK(why.empty(), "%s: slot %d: %s", what, s, why.c_str());
    }
    return prof;
  }

  const Profile& profile(Op op, int pset) {
    std::string key = std::string(op_name(op)) + size_name(pset);
    auto found = profiles.find(key);
    if (found != profiles.end()) return found->second;
    restore_home();
    Profile prof = run_clean(op, pset, key + " clean run");
    std::printf("%s clean run: fetch %lu to %lu, load from %lu, K burst %lu, record %lu to %lu, %ld CBD draws, "
                "%ld residue cycles, %ld A-hat coefficients\n",
                key.c_str(), (unsigned long)prof.fetch, (unsigned long)prof.fetch_data,
                (unsigned long)prof.load_first, (unsigned long)prof.k_burst, (unsigned long)prof.record,
                (unsigned long)prof.record_response, prof.cbd_draws, prof.residue_draws, prof.coefs);
    return profiles[key] = prof;
  }

  // INPUT FAULTS
  // Each altered dk must still differ from the clean one in the way the case names, by the model.
  void alter_input(const StopCase& c, Job& job) {
    if (c.op != Op::IMPORT) return;
    const int pset = c.pset;
    const size_t ek_at = dk_ek_offset(pset);
    const size_t hash_at = dk_hash_offset(pset);
    const size_t coefs = size_t(256) * size_t(dhk::params(pset).k);
    Bytes& dk = job.dk;
    auto rehash = [&] {
      Bytes ek(dk.begin() + long(ek_at), dk.begin() + long(hash_at));
      Bytes hash = dhk::sha3_256(ek);
      std::copy(hash.begin(), hash.end(), dk.begin() + long(hash_at));
    };
    switch (c.where) {
      case Where::FIRST_COEF: put12(dk, ek_at, 0, 3329); rehash(); break;
      case Where::LAST_COEF: put12(dk, ek_at, coefs - 1, 4095); rehash(); break;
      case Where::STALE_HASH: put12(dk, ek_at, coefs / 2, 3329); break;
      case Where::HASH_FIRST_BYTE: dk[hash_at] ^= 0x01; break;
      case Where::HASH_LAST_BYTE: dk[hash_at + 31] ^= 0x80; break;
      case Where::RHO_BYTE: dk[hash_at - 1] ^= 0x10; break;
      case Where::T_COEF: put12(dk, ek_at, 0, uint16_t((get12(dk, ek_at, 0) + 1) % dhk::Q)); break;
      default: break;
    }
    Bytes ek(dk.begin() + long(ek_at), dk.begin() + long(hash_at));
    bool modulus_ok = dhk::ek_modulus_ok(pset, ek);
    bool hash_ok = dhk::dk_hash_ok(pset, dk);
    if (c.stop == Stop::EK_MODULUS) {
      TB_CHECK(!modulus_ok && hash_ok == (c.where != Where::STALE_HASH), "%s: model view of the altered ek",
               c.name().c_str());
    }
    if (c.stop == Stop::HASH_MISMATCH) {
      TB_CHECK(modulus_ok && !hash_ok, "%s: model view of the altered dk", c.name().c_str());
    }
  }

  void arm_errors(const StopCase& c, const Job& job, const Profile& prof) {
    const Descriptor& d = job.desc;
    uint32_t byte = 0;
    switch (c.where) {
      case Where::INPUT_FIRST: byte = d.in_addr; break;
      case Where::INPUT_LAST: byte = d.in_addr + job.in_size - 1; break;
      case Where::OUTPUT_FIRST: byte = d.out_addr; break;
      case Where::OUTPUT_LAST: byte = d.out_addr + job.out_size - 1; break;
      case Where::K_BURST: byte = d.key_addr; break;
      default: break;
    }
    auto rule = [byte](const tb::AxiTxn& txn) -> uint8_t {
      return (byte >= txn.addr && byte < txn.addr + 16u * uint32_t(txn.len + 1)) ? AXI_SLVERR : 0;
    };
    if (c.stop == Stop::DMA_READ) bench.mem->read_error_rule = rule;
    if (c.stop == Stop::DMA_WRITE) bench.mem->write_error_rule = rule;
    if (c.stop == Stop::ES_FAILURE) bench.entropy->fail_after(c.point);

    forced_cycle = 0;
    if (!c.forced()) return;
    // A late force leaves more draws than a full buffer holds, so the buffer still runs dry. The
    // XOF force starts an entry ahead of the last, because dhk_xof samples ahead of its output.
    switch (c.where) {
      case Where::CBD_FIRST: armed_count = Count::CBD; force_at = 1; break;
      case Where::CBD_LATE: armed_count = Count::CBD; force_at = prof.cbd_draws - 48; break;
      case Where::RESIDUE_FIRST: armed_count = Count::RESIDUE; force_at = 1; break;
      case Where::RESIDUE_LATE: armed_count = Count::RESIDUE; force_at = prof.residue_draws - 96; break;
      case Where::ENTRY_FIRST: armed_count = Count::COEF; force_at = 1; break;
      case Where::ENTRY_LATE: armed_count = Count::COEF; force_at = prof.coefs - 2 * dhk::N + 1; break;
      default: break;
    }
    TB_CHECK(force_at >= 1, "%s: the clean run has too few draws for the force point", c.name().c_str());
    if (c.stop == Stop::XOF_LIMIT) {
      long entries = long(dhk::params(c.pset).k) * dhk::params(c.pset).k;
      TB_CHECK(prof.coefs == entries * dhk::N, "%s: %ld A-hat coefficients in the clean run, expected %ld",
               c.name().c_str(), prof.coefs, entries * dhk::N);
    }
    armed_base = count_of(armed_count);
    armed = true;
  }

  void disarm() {
    armed = false;
    forcing.release();
    bench.mem->read_error_rule = nullptr;
    bench.mem->write_error_rule = nullptr;
    bench.entropy->clear_failure();
  }

  uint32_t error_status(Stop stop) const {
    switch (stop) {
      case Stop::DMA_READ: return DHK_ST_DMA_READ;
      case Stop::DMA_WRITE: return DHK_ST_DMA_WRITE;
      case Stop::ES_FAILURE: return DHK_ST_ES_FAILURE;
      case Stop::EK_MODULUS: return DHK_ST_EK_MODULUS;
      case Stop::HASH_MISMATCH: return DHK_ST_HASH_MISMATCH;
      case Stop::RNG_UNDERFLOW: return DHK_ST_RNG_UNDERFLOW;
      case Stop::XOF_LIMIT: return DHK_ST_XOF_LIMIT;
      default: return DHK_ST_ABORTED;
    }
  }

  bool slot_ok(SlotRule rule, const SlotImage& before, const SlotImage& after, const ModelKey* new_key,
               std::string& why) const {
    bool zero = after.all_zero() && !after.valid && after.policy == 0;
    switch (rule) {
      case SlotRule::KEEP: why = slot_same(before, after, false); break;
      case SlotRule::KEEP_REFRESHED: why = slot_same(before, after, true); break;
      case SlotRule::ZERO: why = zero ? "" : "not zeroized and empty, " + after.census(); break;
      case SlotRule::NEW_KEY: why = new_key ? slot_matches_key(after, *new_key) : "no model key"; break;
      case SlotRule::KEEP_OR_ZERO: why = zero ? "" : slot_same(before, after, false); break;
    }
    return why.empty();
  }

  // THE CASE
  void run(const StopCase& c) {
    std::string name = c.name();
    const char* what = name.c_str();
    bench.begin_case(name);
    const Profile& prof = profile(c.op, c.pset);
    restore_home();
    wait_settled();
    sw.clear_irq();
    bench.keybus->mode = KeyBusSink::Mode::ALWAYS;

    Job job = make_job(c.op, c.pset);
    alter_input(c, job);
    if (c.op == Op::IMPORT) bench.mem->write_bytes(job.desc.in_addr, job.dk);
    const Descriptor& d = job.desc;
    std::array<SlotImage, 4> before = stores.all();
    bench.mem->clear_written();
    size_t writes_before = bench.mem->write_log().size();
    size_t offers_before = bench.keybus->offers().size();
    size_t words_before = bench.entropy->taken().size();
    long errors_before = bench.entropy->error_cycles();
    uint16_t count_before = sw.comp_head;

    uint16_t number = sw.post(d);
    arm_errors(c, job, prof);
    uint64_t doorbell = sw.doorbell();

    // Timed stops
    uint64_t event = 0;
    if (c.timed()) {
      uint64_t at = prof.record_response * uint64_t(c.point) / 100;
      uint64_t issue = doorbell + at - (c.stop == Stop::RST_N ? 0 : lite_latency);
      while (bench.cycle < issue) bench.tick();
      if (c.stop == Stop::RST_N) {
        event = bench.cycle - doorbell;
        bench.reset(8);
        ports.reset();
      } else {
        bench.write_ok(DHK_REG_CTRL, DHK_CTRL_ABORT_MASK);
        event = bench.write_accept_cycle - doorbell;
      }
      TB_CHECK(event + 4 >= at && event <= at + 4, "%s: stop at cycle %lu of the job, planned at %lu", what,
               (unsigned long)event, (unsigned long)at);
    }

    // Record
    uint32_t status = 0xFF;
    if (c.stop == Stop::RST_N) {
      sw.wait_sweep();
      sw.forget_counts();
      TB_CHECK(bench.read(DHK_REG_IRQ_STATUS) == 0 && bench.read(DHK_REG_COMP_COUNT) == 0 &&
                   bench.read(DHK_REG_DESC_HEAD) == 0 && bench.read(DHK_REG_DESC_TAIL) == 0,
               "%s: registers not at reset values after i_rst_n", what);
      sw.configure();
    } else {
      bool ended = sw.wait_irq(JOB_LIMIT, "interrupt after the stop");
      bench.ticks(2);
      uint32_t irq = bench.read(DHK_REG_IRQ_STATUS);
      std::vector<Record> records = sw.collect();
      sw.clear_irq();
      TB_CHECK(ended && records.size() == 1, "%s: %zu records, expected one", what, records.size());
      // An abort that meets a record burst already issued leaves its OK
      uint32_t expected = error_status(c.stop);
      bool stopped_allowed = c.stop != Stop::ABORT || event <= prof.record;
      bool ok_allowed = c.stop == Stop::ABORT && event + 8 >= prof.record;
      if (!records.empty()) {
        const Record& r = records.front();
        status = r.status;
        TB_CHECK((r.status == expected && stopped_allowed) || (r.status == DHK_ST_OK && ok_allowed),
                 "%s: status %s, expected %s", what, status_name(r.status),
                 stopped_allowed ? status_name(expected) : "OK");
        TB_CHECK(r.seq == number && r.tag == d.tag && r.opcode == d.opcode && r.slot == d.slot && r.reserved_zero,
                 "%s: record fields seq %u tag 0x%x opcode %u slot %u", what, r.seq, r.tag, r.opcode, r.slot);
        uint32_t want_irq = DHK_IRQ_DONE_MASK | (r.status == DHK_ST_OK ? 0 : DHK_IRQ_ERROR_MASK);
        TB_CHECK(irq == want_irq, "%s: IRQ_STATUS 0x%x, expected 0x%x", what, irq, want_irq);
      }
      TB_CHECK(sw.comp_count() == uint16_t(count_before + 1), "%s: COMP_COUNT %u, expected %u", what,
               sw.comp_count(), uint16_t(count_before + 1));
      uint32_t st = sw.status();
      TB_CHECK((st & (DHK_STATUS_FATAL_MASK | DHK_STATUS_QUEUED_MASK)) == 0, "%s: STATUS 0x%08x", what, st);
      TB_CHECK(uint16_t(bench.read(DHK_REG_DESC_HEAD)) == sw.tail, "%s: DESC_HEAD not at DESC_TAIL", what);
    }
    bool was_forced = forced_cycle != 0;
    disarm();
    wait_settled();
    const char* outcome = c.stop == Stop::RST_N ? "no record" : status_name(status);
    if (c.timed() || was_forced) {
      std::printf("%s: %s at cycle %lu of the job, %s\n", what, c.timed() ? "stop" : "force",
                  (unsigned long)(c.timed() ? event : forced_cycle - doorbell), outcome);
    } else {
      std::printf("%s: %s\n", what, outcome);
    }

    // Entropy
    long taken = long(bench.entropy->taken().size() - words_before);
    if (c.stop == Stop::ES_FAILURE) {
      TB_CHECK(bench.entropy->error_cycles() > errors_before, "%s: i_es_error never met o_es_ready", what);
      TB_CHECK(taken == c.point, "%s: %ld entropy words taken, the error came after %d", what, taken, c.point);
    } else if (!c.timed() && c.stop != Stop::DMA_READ) {
      TB_CHECK(taken == job.entropy_words, "%s: %ld entropy words taken, expected %ld", what, taken,
               job.entropy_words);
    }
    if (c.forced()) {
      TB_CHECK(was_forced, "%s: the force point (event %ld) was not reached before the job ended", what, force_at);
    }
    if (c.op == Op::ENCAPS && taken >= job.entropy_words) {
      Bytes m = draw_seeds(bench.entropy->taken(), words_before, 1).seeds[0];
      dhk::EncapsResult expected = dhk::mlkem_encaps(c.pset, job.peer_ek, m.data());
      job.expected_k = expected.K;
      if (status == DHK_ST_OK) {
        TB_CHECK(bench.mem->read_bytes(d.out_addr, job.out_size) == expected.c, "%s: c differs from the model", what);
      }
    }

    // Memory: a load or compute error writes only its record, a later stop only the public
    // outputs and a whole K from a burst that began before it
    bool outputs_allowed = c.timed() || c.stop == Stop::DMA_WRITE;
    const auto& log = bench.mem->write_log();
    for (size_t i = writes_before; i < log.size(); ++i) {
      uint32_t a = log[i].addr;
      uint32_t end = a + 16u * uint32_t(log[i].len + 1);
      bool ring = a >= sw.comp_base && end <= sw.comp_base + (16u << sw.comp_log2);
      bool out = outputs_allowed && job.out_size && a >= d.out_addr && end <= d.out_addr + job.out_size;
      bool key = outputs_allowed && d.key_addr && a == d.key_addr && log[i].len == 1;
      TB_CHECK(ring || out || key, "%s: write burst at 0x%08x of %d beats under %s", what, a, log[i].len + 1,
               status_name(status));
    }
    if (d.key_addr) {
      size_t written = bench.mem->written_in(d.key_addr, 32);
      Bytes k = bench.mem->read_bytes(d.key_addr, 32);
      if (status == DHK_ST_OK) {
        TB_CHECK(k == job.expected_k, "%s: K differs from the model", what);
      } else {
        bool started = c.timed() && event >= prof.k_burst;
        TB_CHECK(written == 0 || (started && written == 32 && k == job.expected_k), "%s: %zu bytes of K written",
                 what, written);
        if (written) std::printf("%s: K written whole by a burst that began before the stop\n", what);
      }
    }
    TB_CHECK(bench.keybus->offers().size() == offers_before, "%s: key-bus offer under the memory policy", what);

    // Working state
    std::string live = state.live_registers();
    long bank_words = state.bank_words();
    TB_CHECK(bank_words == 0, "%s: %ld bank words not zero after the stop", what, bank_words);
    TB_CHECK(live.empty(), "%s: not zero after the stop:%s", what, live.c_str());

    // Keyslots
    std::array<SlotImage, 4> after = stores.all();
    int target = int(d.slot);
    bool target_owned = c.op == Op::IMPORT || c.op == Op::KEYGEN;
    // The general residues of a DECAPS feed only its s-hat passes, so a dry buffer there empties the slot
    bool dry_read_s = c.op == Op::DECAPS && c.stop == Stop::RNG_UNDERFLOW &&
                      (c.where == Where::RESIDUE_FIRST || c.where == Where::RESIDUE_LATE);
    ModelKey generated;
    const ModelKey* new_key = c.op == Op::IMPORT ? &fresh[c.pset] : nullptr;
    if (c.op == Op::KEYGEN && status == DHK_ST_OK) {
      std::vector<Bytes> seeds = draw_seeds(bench.entropy->taken(), words_before, 2).seeds;
      generated.pset = c.pset;
      generated.pair = dhk::mlkem_keygen(c.pset, seeds[0].data(), seeds[1].data());
      new_key = &generated;
      TB_CHECK(bench.mem->read_bytes(d.out_addr, job.out_size) == generated.pair.ek, "%s: ek differs from the model",
               what);
    }
    for (int s = 0; s < 4; ++s) {
      SlotRule rule = SlotRule::KEEP;
      if (c.stop == Stop::RST_N) {
        rule = SlotRule::ZERO;
      } else if (s == target && c.op == Op::DECAPS) {
        rule = dry_read_s ? SlotRule::ZERO : SlotRule::KEEP_REFRESHED;
      } else if (s == target && target_owned) {
        if (status == DHK_ST_OK) {
          rule = SlotRule::NEW_KEY;
        } else if (c.stop != Stop::ABORT || event >= prof.load_first) {
          rule = SlotRule::ZERO;
        } else {
          rule = event <= prof.fetch_data ? SlotRule::KEEP : SlotRule::KEEP_OR_ZERO;
        }
      }
      std::string why;
      bool ok = slot_ok(rule, before[size_t(s)], after[size_t(s)], new_key, why);
      TB_CHECK(ok, "%s: slot %d should be %s: %s", what, s, rule_name(rule), why.c_str());
    }
    uint32_t st = sw.status();
    for (int s = 0; s < 4; ++s) {
      TB_CHECK(((DHK_FIELD(st, STATUS_SLOT_VALID) >> s) & 1u) == uint32_t(after[size_t(s)].valid),
               "%s: STATUS.SLOT_VALID bit %d differs from the slot", what, s);
    }

    // Following jobs, the same job on its own slot and an IMPORT of another key on another slot
    if (c.stop == Stop::RST_N || dry_read_s) restore_home();
    run_clean(c.op, c.pset, name + " next job");
    const ModelKey& other = fresh[DHK_PSET_512];
    JobResult imported = jobs.import(other.pset, OTHER_SLOT, other.pair.dk);
    TB_CHECK(imported.completed && imported.record.status == DHK_ST_OK, "%s other slot: IMPORT status %s", what,
             status_name(imported.record.status));
    wait_settled();
    std::string why = slot_matches_key(stores.slot(OTHER_SLOT), other);
    TB_CHECK(why.empty(), "%s other slot: slot %d against the model key: %s", what, OTHER_SLOT, why.c_str());
  }
};

// CASE LIST
// Aborts sweep every job over its clean run. The errors sit where top_faults, top_import_errors,
// top_encaps and top_entropy_errors do not already place them: first and last bursts, the first and
// last entropy words and the words at a share-group edge, first and late forced draws.
std::vector<StopCase> matrix(int abort_points, int reset_points) {
  std::vector<StopCase> cases;
  const int small = DHK_PSET_512;
  const int large = DHK_PSET_768;
  const std::vector<std::pair<Op, int>> jobs_swept = {{Op::KEYGEN, small}, {Op::IMPORT, small}, {Op::IMPORT, large},
                                                      {Op::ENCAPS, small}, {Op::DECAPS, small}, {Op::DECAPS, large}};
  for (const auto& job : jobs_swept) {
    for (int i = 1; i <= abort_points; ++i) {
      cases.push_back({job.first, job.second, Stop::ABORT, Where::POINT, 100 * i / (abort_points + 1)});
    }
    for (int i = 1; i <= reset_points; ++i) {
      cases.push_back({job.first, job.second, Stop::RST_N, Where::POINT, 100 * i / (reset_points + 1)});
    }
  }
  auto add = [&](Op op, int pset, Stop stop, Where where, int point = 0) {
    cases.push_back({op, pset, stop, where, point});
  };

  // Bursts
  for (Where where : {Where::INPUT_FIRST, Where::INPUT_LAST}) {
    add(Op::IMPORT, small, Stop::DMA_READ, where);
    add(Op::ENCAPS, small, Stop::DMA_READ, where);
    add(Op::DECAPS, small, Stop::DMA_READ, where);
    add(Op::DECAPS, large, Stop::DMA_READ, where);
  }
  for (Where where : {Where::OUTPUT_FIRST, Where::OUTPUT_LAST}) {
    add(Op::KEYGEN, small, Stop::DMA_WRITE, where);
    add(Op::ENCAPS, small, Stop::DMA_WRITE, where);
  }
  add(Op::ENCAPS, small, Stop::DMA_WRITE, Where::K_BURST);

  // Entropy words: the first and last reseed words, and for the seeds the first seed word, the
  // discarded word after share 0 and the last word. The reseed is the same at every size.
  for (int word : {0, 9}) add(Op::IMPORT, small, Stop::ES_FAILURE, Where::POINT, word);
  add(Op::DECAPS, small, Stop::ES_FAILURE, Where::POINT, 9);
  for (int word : {10, 26, 59}) add(Op::KEYGEN, small, Stop::ES_FAILURE, Where::POINT, word);
  for (int word : {0, 18, 35}) add(Op::ENCAPS, small, Stop::ES_FAILURE, Where::POINT, word);

  // Import checks
  for (int pset : {small, large}) {
    for (Where where : {Where::FIRST_COEF, Where::LAST_COEF, Where::STALE_HASH}) {
      add(Op::IMPORT, pset, Stop::EK_MODULUS, where);
    }
    for (Where where : {Where::HASH_FIRST_BYTE, Where::HASH_LAST_BYTE, Where::RHO_BYTE, Where::T_COEF}) {
      add(Op::IMPORT, pset, Stop::HASH_MISMATCH, where);
    }
  }

  // Forced draws
  for (int pset : {small, large}) {
    for (Where where : {Where::RESIDUE_FIRST, Where::RESIDUE_LATE}) add(Op::IMPORT, pset, Stop::RNG_UNDERFLOW, where);
  }
  for (Where where : {Where::CBD_FIRST, Where::CBD_LATE, Where::RESIDUE_FIRST, Where::RESIDUE_LATE}) {
    add(Op::KEYGEN, small, Stop::RNG_UNDERFLOW, where);
    add(Op::DECAPS, small, Stop::RNG_UNDERFLOW, where);
  }
  add(Op::DECAPS, large, Stop::RNG_UNDERFLOW, Where::CBD_FIRST);
  add(Op::DECAPS, large, Stop::RNG_UNDERFLOW, Where::RESIDUE_LATE);
  for (Where where : {Where::CBD_FIRST, Where::CBD_LATE}) add(Op::ENCAPS, small, Stop::RNG_UNDERFLOW, where);
  for (Where where : {Where::ENTRY_FIRST, Where::ENTRY_LATE}) {
    add(Op::KEYGEN, small, Stop::XOF_LIMIT, where);
    add(Op::ENCAPS, small, Stop::XOF_LIMIT, where);
    add(Op::DECAPS, small, Stop::XOF_LIMIT, where);
    add(Op::DECAPS, large, Stop::XOF_LIMIT, where);
  }
  return cases;
}

}  // namespace

TOP_TEST(top_stops) {
  StopTest test(argc, argv);
  std::vector<StopCase> cases = select_cases(matrix(8, 2), argc, argv);
  std::vector<std::string> names = {"sweep_and_import"};
  for (const StopCase& c : cases) names.push_back(c.name());
  test.bench.plan(names);
  test.start();
  for (const StopCase& c : cases) test.run(c);
  return test.bench.finish();
}
