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
#include "../top_jobs.h"
#include "../top_keys.h"
#include "../top_keyslot.h"
#include "../top_ports.h"
#include "../top_probe.h"
#include "../top_software.h"

namespace {

using namespace top;

constexpr uint64_t WATCHDOG = 12000000;
constexpr uint64_t JOB_LIMIT = 60000;
constexpr uint32_t SHORT_TIMEOUT = 64;

enum class Op { IMPORT, KEYGEN, ENCAPS, DECAPS, ZEROIZE };
enum class Event { NONE, READ_ERROR, WRITE_ERROR, ABORT, ABORT_ZEROIZE, SOFT_RESET, RST_N, ES_ERROR, KEYBUS_TIMEOUT };
enum class Phase { FETCH, LOAD, EARLY, LATE, OUTPUT, KBURST, COMPLETION, CLEAN, DECODE_START, LANE_BEGIN };

const char* op_name(Op op) {
  static const char* names[] = {"import", "keygen", "encaps", "decaps", "zeroize"};
  return names[int(op)];
}

const char* phase_name(Phase phase) {
  static const char* names[] = {"fetch",      "load",       "compute_early", "compute_late", "output",
                                "k_burst",    "completion", "clean",         "decode_start", "lane_begin"};
  return names[int(phase)];
}

uint32_t opcode_of(Op op) {
  static const uint32_t codes[] = {DHK_OP_IMPORT, DHK_OP_KEYGEN, DHK_OP_ENCAPS, DHK_OP_DECAPS, DHK_OP_ZEROIZE};
  return codes[int(op)];
}

struct FaultCase {
  Op op;
  int pset;
  Event event;
  Phase phase;
  uint8_t resp = AXI_SLVERR;
  bool keybus = false;  // key-bus policy for the K of the job

  std::string name() const {
    static const char* sizes[] = {"512", "768", "1024"};
    std::string event_name;
    switch (event) {
      case Event::NONE: event_name = "none"; break;
      case Event::READ_ERROR: event_name = resp == AXI_DECERR ? "axi_read_decerr" : "axi_read_slverr"; break;
      case Event::WRITE_ERROR: event_name = resp == AXI_DECERR ? "axi_write_decerr" : "axi_write_slverr"; break;
      case Event::ABORT: event_name = "abort"; break;
      case Event::ABORT_ZEROIZE: event_name = "abort_zeroize"; break;
      case Event::SOFT_RESET: event_name = "soft_reset"; break;
      case Event::RST_N: event_name = "rst_n"; break;
      case Event::ES_ERROR: event_name = "es_error"; break;
      case Event::KEYBUS_TIMEOUT: event_name = "keybus_timeout"; break;
    }
    return std::string(op_name(op)) + sizes[pset] + (keybus ? "_keybus" : "") + "-" + event_name + "-" +
           phase_name(phase);
  }
};

// Cycles of a clean run, counted from the cycle the doorbell write took effect.
struct Profile {
  bool measured = false;
  uint64_t fetch = 0;       // descriptor AR
  uint64_t fetch_data = 0;  // its last read beat
  uint64_t load_first = 0;
  uint64_t load_end = 0;
  uint64_t compute_end = 0;  // first output handshake of any kind
  uint64_t output = 0;       // first AW of ek or c, or the start of the key-bus offer
  uint64_t output_end = 0;   // last B of ek or c, or the end of the offer
  uint64_t k_burst = 0;
  uint64_t k_response = 0;
  uint64_t record = 0;
  uint64_t record_response = 0;
  long entropy_words = 0;
  long late_entropy_words = 0;  // taken after the first output
  uint64_t decode_start = 0;    // DECODE_OP_START of a DECAPS
  uint64_t lane_begin = 0;      // PAMS_OP_BEGIN of a DECAPS
};

// Draw windows of the lane units, from the dhk_pams unit document
constexpr long DECODE_DRAWS = 282;
constexpr long PAMS_ROW_DRAWS = 292;

// Sequencer commands and allocations of the lane units, as seen at the outputs of dhk_seq
struct LaneEvent {
  enum Kind { DECODE_START, PAMS_BEGIN, PAMS_WIDTH, DECODE_DRAW, PAMS_DRAW, CTRL } kind;
  uint64_t cycle;
};

// A slot after the case, as the specification allows it.
enum class SlotRule { KEEP, KEEP_REFRESHED, ZERO, NEW_KEY, NEW_KEY_OR_ZERO, KEEP_OR_ZERO };

const char* rule_name(SlotRule rule) {
  static const char* names[] = {"kept", "kept (refreshed)", "zeroized", "new key", "new key or zeroized",
                                "kept or zeroized"};
  return names[int(rule)];
}

// The job of one case with its buffers.
struct Job {
  Descriptor desc;
  uint32_t in_size = 0;
  uint32_t out_size = 0;
  bool k_in_memory = false;
  Bytes dk;            // IMPORT
  Bytes peer_ek;       // ENCAPS
  Bytes c;             // DECAPS
  Bytes expected_k;    // DECAPS, and ENCAPS once the entropy words are known
  const ModelKey* new_key = nullptr;
  long entropy_words = 0;
};

class FaultTest {
 public:
  FaultTest(int argc, char** argv)
      : bench("top_faults", argc, argv, WATCHDOG),
        tb_checks(bench.tb_checks),
        sw(bench),
        jobs(bench, sw),
        ports(bench),
        signals(bench.context()),
        stores(signals) {
    home[0] = model_key(DHK_PSET_768, 0xFA0);
    home[1] = model_key(DHK_PSET_512, 0xFA1);
    home[2] = model_key(DHK_PSET_768, 0xFA2);
    home[3] = model_key(DHK_PSET_512, 0xFA3);
    fresh[DHK_PSET_768] = model_key(DHK_PSET_768, 0xFA4);
    fresh[DHK_PSET_512] = model_key(DHK_PSET_512, 0xFA5);
    std::string seq = signals.outermost_scope({"o_unit_en", "o_ring_hold", "o_rand_alloc", "o_sweep_busy", "i_job_valid"});
    seq_decode_valid = signals.find(seq, "o_decode_cmd_valid");
    seq_decode_cmd = signals.find(seq, "o_decode_cmd");
    seq_pams_valid = signals.find(seq, "o_pams_cmd_valid");
    seq_pams_cmd = signals.find(seq, "o_pams_cmd");
    seq_alloc = signals.find(seq, "o_rand_alloc");
    seq_ctrl = signals.find(seq, "i_ctrl_valid");
    bench.monitors.push_back([this] { sample_lane(); });
  }

  // LANE PROBES
  // o_decode_cmd holds the op alone, o_pams_cmd the op above a 4-bit width, and o_rand_alloc
  // has the decode draw in bit 5 and the pams draw in bit 6.
  SignalRef seq_decode_valid, seq_decode_cmd, seq_pams_valid, seq_pams_cmd, seq_alloc, seq_ctrl;
  std::vector<LaneEvent> lane_events;

  bool lane_probes_found() const {
    return seq_decode_valid.found() && seq_decode_cmd.found() && seq_pams_valid.found() && seq_pams_cmd.found() &&
           seq_alloc.found() && seq_ctrl.found();
  }

  void sample_lane() {
    if (!lane_probes_found()) return;
    uint64_t now = bench.cycle;
    if (seq_decode_valid.value() && seq_decode_cmd.value() == 0) lane_events.push_back({LaneEvent::DECODE_START, now});
    if (seq_pams_valid.value()) {
      uint64_t op = seq_pams_cmd.value() >> 4;
      if (op == 0) lane_events.push_back({LaneEvent::PAMS_BEGIN, now});
      if (op == 1) lane_events.push_back({LaneEvent::PAMS_WIDTH, now});
    }
    if (field(seq_alloc, 5, 1)) lane_events.push_back({LaneEvent::DECODE_DRAW, now});
    if (field(seq_alloc, 6, 1)) lane_events.push_back({LaneEvent::PAMS_DRAW, now});
    if (seq_ctrl.value()) lane_events.push_back({LaneEvent::CTRL, now});
  }

  uint64_t first_lane(size_t from, LaneEvent::Kind kind) const {
    for (size_t i = from; i < lane_events.size(); ++i) {
      if (lane_events[i].kind == kind) return lane_events[i].cycle;
    }
    return 0;
  }

  long count_lane(size_t from, LaneEvent::Kind kind) const {
    long count = 0;
    for (size_t i = from; i < lane_events.size(); ++i) count += lane_events[i].kind == kind;
    return count;
  }

  Bench bench;
  long& tb_checks;
  Software sw;
  Jobs jobs;
  PortLog ports;
  Signals signals;
  KeyslotImage stores;
  std::array<ModelKey, 4> home;
  std::map<int, ModelKey> fresh;
  const uint32_t home_policy[4] = {DHK_POLICY_MEMORY, DHK_POLICY_MEMORY, DHK_POLICY_KEYBUS, DHK_POLICY_MEMORY};
  std::map<std::string, Profile> profiles;
  uint64_t lite_latency = 0;

  void start() {
    sw.power_up_and_configure([this] { ports.reset(); });
    lite_latency = sw.write_latency();
    TB_CHECK(stores.found(), "keyslot stores not found among the public signals");
    TB_CHECK(lane_probes_found(), "lane command probes of dhk_seq not found among the public signals");
  }

  // HOME STATE
  // Every case starts with these four keys in place. Slots that a case changed are imported again.
  void restore_home() {
    for (int s = 0; s < 4; ++s) {
      SlotImage image = stores.slot(s);
      if (slot_matches_key(image, home[size_t(s)]).empty() && image.policy == home_policy[s]) continue;
      jobs.import_ok(home[size_t(s)].pset, s, home[size_t(s)].pair.dk, home_policy[s]);
    }
  }

  int target_slot(const FaultCase& c) const {
    if (c.op == Op::DECAPS && c.keybus) return 2;
    return c.pset == DHK_PSET_768 ? 0 : 1;
  }

  static constexpr int OTHER_SLOT = 3;

  // JOB SETUP
  Job make_job(const FaultCase& c) {
    Job job;
    Descriptor& d = job.desc;
    d.opcode = opcode_of(c.op);
    d.pset = uint32_t(c.pset);
    d.slot = uint32_t(target_slot(c));
    d.policy = c.keybus ? DHK_POLICY_KEYBUS : DHK_POLICY_MEMORY;
    d.tag = uint16_t(0xF000 + jobs.next_tag());
    const dhk::Params p = dhk::params(c.pset);
    switch (c.op) {
      case Op::IMPORT:
        job.new_key = &fresh[c.pset];
        job.dk = job.new_key->pair.dk;
        d.in_addr = DK_AREA + 0x40000;
        job.in_size = uint32_t(job.dk.size());
        bench.mem->write_bytes(d.in_addr, job.dk);
        job.entropy_words = long(RESEED_WORDS);
        break;
      case Op::KEYGEN:
        d.out_addr = OUT_AREA + 0x40000;
        job.out_size = uint32_t(p.ek_bytes);
        bench.mem->write_bytes(d.out_addr, Bytes(job.out_size, 0xA5));
        job.entropy_words = long(seed_job_words(2));
        break;
      case Op::ENCAPS:
        d.in_addr = DK_AREA + 0x50000;
        d.out_addr = OUT_AREA + 0x50000;
        d.key_addr = K_AREA + 0x40000;
        job.peer_ek = fresh[c.pset].pair.ek;
        job.in_size = uint32_t(job.peer_ek.size());
        job.out_size = uint32_t(p.ct_bytes);
        job.k_in_memory = !c.keybus;
        bench.mem->write_bytes(d.in_addr, job.peer_ek);
        bench.mem->write_bytes(d.out_addr, Bytes(job.out_size, 0xA5));
        job.entropy_words = long(seed_job_words(1));
        break;
      case Op::DECAPS: {
        const ModelKey& key = home[size_t(target_slot(c))];
        dhk::EncapsResult encapsulated = jobs.encaps_fresh(c.pset, key);
        job.c = encapsulated.c;
        job.expected_k = encapsulated.K;
        d.in_addr = CT_AREA + 0x40000;
        d.key_addr = K_AREA + 0x40100;
        job.in_size = uint32_t(job.c.size());
        job.k_in_memory = !c.keybus;
        bench.mem->write_bytes(d.in_addr, job.c);
        job.entropy_words = long(RESEED_WORDS);
        break;
      }
      case Op::ZEROIZE:
        break;
    }
    if (d.key_addr) bench.mem->write_bytes(d.key_addr, Bytes(32, 0x5A));
    return job;
  }

  static std::string profile_key(const FaultCase& c) {
    return std::string(op_name(c.op)) + std::to_string(c.pset) + (c.keybus ? "kb" : "");
  }

  Profile read_profile(const Job& job, uint16_t number, uint64_t doorbell, size_t from) {
    Profile prof;
    auto rel = [&](uint64_t cycle) { return cycle ? cycle - doorbell : 0; };
    const Descriptor& d = job.desc;
    uint32_t entry = sw.desc_entry(number);
    prof.fetch = rel(ports.first(from, PortEvent::AR, entry, entry + 32));
    prof.fetch_data = rel(ports.first(from, PortEvent::R_LAST, entry, entry + 32));
    uint32_t rec = sw.comp_entry(number);
    prof.record = rel(ports.first(from, PortEvent::AW, rec, rec + 16));
    prof.record_response = rel(ports.first(from, PortEvent::B, rec, rec + 16));
    if (job.out_size) {
      prof.output = rel(ports.first(from, PortEvent::AW, d.out_addr, d.out_addr + job.out_size));
      prof.output_end = rel(ports.last(from, PortEvent::B, d.out_addr, d.out_addr + job.out_size));
    }
    if (job.k_in_memory) {
      prof.k_burst = rel(ports.first(from, PortEvent::AW, d.key_addr, d.key_addr + 32));
      prof.k_response = rel(ports.first(from, PortEvent::B, d.key_addr, d.key_addr + 32));
    }
    uint64_t offer = rel(ports.first(from, PortEvent::KB_START));
    if (!job.out_size && offer) {
      prof.output = offer;
      prof.output_end = offer + 1;
    }
    prof.compute_end = prof.record;
    for (uint64_t t : {prof.output, prof.k_burst, offer}) {
      if (t && t < prof.compute_end) prof.compute_end = t;
    }

    // The load phase: input reads and entropy words before the first output
    for (size_t i = from; i < ports.events().size(); ++i) {
      const PortEvent& e = ports.events()[i];
      bool input = job.in_size && e.addr >= d.in_addr && e.addr < d.in_addr + job.in_size &&
                   (e.kind == PortEvent::AR || e.kind == PortEvent::R_LAST);
      if (!input && e.kind != PortEvent::ES_WORD) continue;
      uint64_t t = rel(e.cycle);
      if (e.kind == PortEvent::ES_WORD) {
        ++prof.entropy_words;
        if (t >= prof.compute_end) ++prof.late_entropy_words;
      }
      if (t >= prof.compute_end) continue;
      if (!prof.load_first || t < prof.load_first) prof.load_first = t;
      prof.load_end = std::max(prof.load_end, t);
    }
    if (!prof.load_end) prof.load_first = prof.load_end = prof.fetch_data;  // ZEROIZE has no load
    prof.measured = true;
    return prof;
  }

  // A clean run of the job gives the cycle of every phase. The job must end OK, take its
  // entropy words in the load phase, and leave its outputs and slots as the model says.
  const Profile& profile(const FaultCase& c) {
    std::string key = profile_key(c);
    auto found = profiles.find(key);
    if (found != profiles.end()) return found->second;
    std::string name = FaultCase{c.op, c.pset, Event::NONE, Phase::CLEAN, AXI_SLVERR, c.keybus}.name();
    const char* what = name.c_str();

    restore_home();
    bench.keybus->mode = KeyBusSink::Mode::ALWAYS;
    Job job = make_job(c);
    std::array<SlotImage, 4> before = stores.all();
    size_t from = ports.size();
    size_t words_before = bench.entropy->taken().size();
    size_t offers_before = bench.keybus->offers().size();
    size_t lane_from = lane_events.size();
    JobResult result = sw.run(job.desc, JOB_LIMIT);
    TB_CHECK(result.completed && result.record.status == DHK_ST_OK, "%s: status %s", what,
             status_name(result.record.status));
    Profile prof = read_profile(job, uint16_t(sw.comp_head - 1), result.doorbell_cycle, from);
    if (c.op == Op::DECAPS) {
      uint64_t decode = first_lane(lane_from, LaneEvent::DECODE_START);
      uint64_t begin = first_lane(lane_from, LaneEvent::PAMS_BEGIN);
      TB_CHECK(decode && begin, "%s: no DECODE_OP_START or PAMS_OP_BEGIN seen", what);
      prof.decode_start = decode ? decode - result.doorbell_cycle : 0;
      prof.lane_begin = begin ? begin - result.doorbell_cycle : 0;
    }
    std::printf("%s: fetch %lu, load %lu to %lu, compute to %lu, output %lu to %lu, K %lu to %lu, record %lu to %lu\n",
                what, (unsigned long)prof.fetch, (unsigned long)prof.load_first, (unsigned long)prof.load_end,
                (unsigned long)prof.compute_end, (unsigned long)prof.output, (unsigned long)prof.output_end,
                (unsigned long)prof.k_burst, (unsigned long)prof.k_response, (unsigned long)prof.record,
                (unsigned long)prof.record_response);
    TB_CHECK(prof.fetch && prof.record && prof.record_response && prof.compute_end > prof.load_end,
             "%s: phases not found on the ports", what);
    TB_CHECK(prof.entropy_words == job.entropy_words && prof.late_entropy_words == 0,
             "%s: %ld entropy words, %ld of them after the first output, expected %ld in the load phase", what,
             prof.entropy_words, prof.late_entropy_words, job.entropy_words);

    // Outputs against the model
    const auto& taken = bench.entropy->taken();
    if (c.op == Op::ENCAPS) {
      Bytes m = draw_seeds(taken, words_before, 1).seeds[0];
      dhk::EncapsResult expected = dhk::mlkem_encaps(c.pset, job.peer_ek, m.data());
      job.expected_k = expected.K;
      TB_CHECK(bench.mem->read_bytes(job.desc.out_addr, job.out_size) == expected.c, "%s: c differs from the model",
               what);
    }
    if (c.op == Op::KEYGEN) {
      std::vector<Bytes> seeds = draw_seeds(taken, words_before, 2).seeds;
      dhk::KeyPair expected = dhk::mlkem_keygen(c.pset, seeds[0].data(), seeds[1].data());
      TB_CHECK(bench.mem->read_bytes(job.desc.out_addr, job.out_size) == expected.ek, "%s: ek differs from the model",
               what);
    }
    if (job.k_in_memory) {
      TB_CHECK(bench.mem->read_bytes(job.desc.key_addr, 32) == job.expected_k, "%s: K differs from the model", what);
    } else if (c.op == Op::ENCAPS || c.op == Op::DECAPS) {
      const auto& offers = bench.keybus->offers();
      TB_CHECK(offers.size() == offers_before + 1 && offers.back().taken && offers.back().key == job.expected_k,
               "%s: K on the key bus differs from the model", what);
    }

    // Slots
    wait_settled();
    std::array<SlotImage, 4> after = stores.all();
    int target = target_slot(c);
    for (int s = 0; s < 4; ++s) {
      SlotRule rule = SlotRule::KEEP;
      if (s == target && (c.op == Op::IMPORT || c.op == Op::KEYGEN)) rule = SlotRule::NEW_KEY;
      if (s == target && c.op == Op::ZEROIZE) rule = SlotRule::ZERO;
      if (s == target && c.op == Op::DECAPS) rule = SlotRule::KEEP_REFRESHED;
      std::string why;
      TB_CHECK(slot_ok(rule, before[size_t(s)], after[size_t(s)], job.new_key, why), "%s: slot %d should be %s: %s",
               what, s, rule_name(rule), why.c_str());
    }
    profiles[key] = prof;
    return profiles[key];
  }

  // Cycle offset of the event, and the window it must land in.
  void phase_window(const Profile& prof, Phase phase, uint64_t& at, uint64_t& lo, uint64_t& hi) const {
    uint64_t span = prof.compute_end - prof.load_end;
    switch (phase) {
      case Phase::FETCH:
        at = prof.fetch + 3;
        lo = prof.fetch;
        hi = prof.fetch_data;
        break;
      case Phase::LOAD:
        at = (prof.load_first + prof.load_end) / 2;
        lo = prof.load_first;
        hi = prof.load_end;
        break;
      case Phase::EARLY:
        at = prof.load_end + std::max<uint64_t>(span / 10, 2);
        lo = prof.load_end + 1;
        hi = prof.compute_end - 1;
        break;
      case Phase::LATE:
        at = prof.compute_end - std::max<uint64_t>(span / 10, 2);
        lo = prof.load_end + 1;
        hi = prof.compute_end - 1;
        break;
      case Phase::OUTPUT:
        at = prof.output + 5;
        lo = prof.output;
        hi = prof.output_end;
        break;
      case Phase::KBURST:
        at = prof.k_burst + 5;
        lo = prof.k_burst;
        hi = prof.k_response;
        break;
      case Phase::COMPLETION:
        at = prof.record + 5;
        lo = prof.record;
        hi = prof.record_response;
        break;
      // Accepted before the lane's draw window is loaded, 9 cycles after DECODE_OP_START and 4
      // after PAMS_OP_BEGIN
      case Phase::DECODE_START:
        at = prof.decode_start + 1;
        lo = prof.decode_start;
        hi = prof.decode_start + 8;
        break;
      case Phase::LANE_BEGIN:
        at = prof.lane_begin + 1;
        lo = prof.lane_begin;
        hi = prof.lane_begin + 3;
        break;
      default:
        break;
    }
  }

  // Waits until no job, abort or zeroize is left in the engine.
  void wait_settled() {
    bench.wait_for([&] { return (sw.status() & DHK_STATUS_BUSY_MASK) == 0 && !stores.zeroize_busy(); }, 20000,
                   "engine idle");
    bench.ticks(4);
  }

  // ERROR INJECTION
  void inject(const FaultCase& c, const Job& job, uint16_t number) {
    uint32_t lo = 0;
    uint32_t size = 0;
    switch (c.phase) {
      case Phase::FETCH: lo = sw.desc_entry(number); size = 32; break;
      case Phase::LOAD: lo = job.desc.in_addr; size = job.in_size; break;
      case Phase::OUTPUT: lo = job.desc.out_addr; size = job.out_size; break;
      case Phase::KBURST: lo = job.desc.key_addr; size = 32; break;
      case Phase::COMPLETION: lo = sw.comp_entry(number); size = 16; break;
      default: break;
    }
    // The burst that holds the middle byte of the buffer
    uint32_t middle = lo + size / 2;
    uint8_t resp = c.resp;
    auto rule = [middle, resp](const tb::AxiTxn& txn) -> uint8_t {
      return (middle >= txn.addr && middle < txn.addr + 16u * uint32_t(txn.len + 1)) ? resp : 0;
    };
    if (c.event == Event::READ_ERROR) bench.mem->read_error_rule = rule;
    if (c.event == Event::WRITE_ERROR) bench.mem->write_error_rule = rule;
  }

  // EXPECTED OUTCOME
  enum class End { RECORD, FATAL, SOFT, RESET };

  End expected_end(const FaultCase& c) const {
    switch (c.event) {
      case Event::READ_ERROR: return c.phase == Phase::FETCH ? End::FATAL : End::RECORD;
      case Event::WRITE_ERROR: return c.phase == Phase::COMPLETION ? End::FATAL : End::RECORD;
      case Event::SOFT_RESET: return End::SOFT;
      case Event::RST_N: return End::RESET;
      default: return End::RECORD;
    }
  }

  // Statuses the record may carry. An abort whose record burst is already issued meets a record
  // that already says OK, and the specification gives no precedence for that case.
  std::vector<uint32_t> expected_status(const FaultCase& c) const {
    switch (c.event) {
      case Event::READ_ERROR: return {DHK_ST_DMA_READ};
      case Event::WRITE_ERROR: return {DHK_ST_DMA_WRITE};
      case Event::ES_ERROR: return {DHK_ST_ES_FAILURE};
      case Event::KEYBUS_TIMEOUT: return {DHK_ST_KEYBUS_TIMEOUT};
      case Event::ABORT:
      case Event::ABORT_ZEROIZE:
        if (c.phase == Phase::COMPLETION) return {DHK_ST_ABORTED, DHK_ST_OK};
        return {DHK_ST_ABORTED};
      default: return {};
    }
  }

  uint32_t zeroize_mask(const FaultCase& c) const {
    if (c.event != Event::ABORT_ZEROIZE) return 0;
    return (1u << target_slot(c)) | (1u << OTHER_SLOT);
  }

  std::array<SlotRule, 4> slot_rules(const FaultCase& c, End end, uint32_t status) const {
    std::array<SlotRule, 4> rules;
    rules.fill(SlotRule::KEEP);
    int target = target_slot(c);
    bool ok = end == End::RECORD && status == DHK_ST_OK;
    bool before_checks = c.phase == Phase::FETCH;
    switch (c.op) {
      case Op::IMPORT:
      case Op::KEYGEN:
        if (ok) {
          rules[size_t(target)] = SlotRule::NEW_KEY;
        } else if (before_checks) {
          rules[size_t(target)] = SlotRule::KEEP;
        } else if (c.phase == Phase::COMPLETION) {
          // The job ended OK before its record burst, so the slot may already hold the new key.
          rules[size_t(target)] = SlotRule::NEW_KEY_OR_ZERO;
        } else {
          rules[size_t(target)] = SlotRule::ZERO;
        }
        break;
      case Op::ZEROIZE:
        if (ok || c.phase == Phase::COMPLETION) {
          rules[size_t(target)] = SlotRule::ZERO;
        } else if (!before_checks) {
          rules[size_t(target)] = SlotRule::KEEP_OR_ZERO;
        }
        break;
      case Op::DECAPS:
        rules[size_t(target)] = SlotRule::KEEP_REFRESHED;
        break;
      case Op::ENCAPS:
        break;
    }
    uint32_t mask = zeroize_mask(c);
    for (int s = 0; s < 4; ++s) {
      if (mask >> s & 1u) rules[size_t(s)] = SlotRule::ZERO;
      if (end == End::RESET) rules[size_t(s)] = SlotRule::ZERO;
    }
    return rules;
  }

  bool slot_ok(SlotRule rule, const SlotImage& before, const SlotImage& after, const ModelKey* new_key,
               std::string& why) const {
    switch (rule) {
      case SlotRule::KEEP: why = slot_same(before, after, false); return why.empty();
      case SlotRule::KEEP_REFRESHED: why = slot_same(before, after, true); return why.empty();
      case SlotRule::ZERO:
        why = after.all_zero() && !after.valid && after.policy == 0 ? "" : "not zeroized and empty, " + after.census();
        return why.empty();
      case SlotRule::NEW_KEY:
        if (new_key) {
          why = slot_matches_key(after, *new_key);
        } else {
          why = after.valid && !after.all_zero() ? "" : "no generated key";
        }
        return why.empty();
      case SlotRule::NEW_KEY_OR_ZERO:
        if (after.all_zero() && !after.valid) return true;
        return slot_ok(SlotRule::NEW_KEY, before, after, new_key, why);
      case SlotRule::KEEP_OR_ZERO:
        if (after.all_zero() && !after.valid) return true;
        why = slot_same(before, after, false);
        return why.empty();
    }
    return false;
  }

  // THE CASE
  void run(const FaultCase& c) {
    std::string name = c.name();
    tb::begin_case("top_faults", name);
    const char* what = name.c_str();
    if (c.event == Event::NONE) {
      profiles.erase(profile_key(c));
      profile(c);
      tb::end_case();
      return;
    }
    bool timed = c.event == Event::ABORT || c.event == Event::ABORT_ZEROIZE || c.event == Event::SOFT_RESET ||
                 c.event == Event::RST_N;
    static const Profile untimed;
    const Profile& prof = timed ? profile(c) : untimed;
    restore_home();

    bench.keybus->mode = c.event == Event::KEYBUS_TIMEOUT ? KeyBusSink::Mode::NEVER : KeyBusSink::Mode::ALWAYS;
    if (c.event == Event::KEYBUS_TIMEOUT) bench.write_ok(DHK_REG_KEYBUS_TIMEOUT, SHORT_TIMEOUT);
    sw.clear_irq();

    Job job = make_job(c);
    std::array<SlotImage, 4> before = stores.all();
    bench.mem->clear_written();
    size_t writes_before = bench.mem->write_log().size();
    size_t events_before = ports.size();
    size_t offers_before = bench.keybus->offers().size();
    size_t words_before = bench.entropy->taken().size();
    size_t lane_from = lane_events.size();
    uint16_t count_before = sw.comp_head;

    uint16_t number = sw.post(job.desc);
    inject(c, job, number);
    if (c.event == Event::ES_ERROR) bench.entropy->fail_after(job.entropy_words / 2);
    uint64_t doorbell = sw.doorbell();

    // Timed events
    uint64_t event_cycle = 0;
    if (timed) {
      uint64_t at = 0, lo = 0, hi = 0;
      phase_window(prof, c.phase, at, lo, hi);
      uint64_t issue = doorbell + at - (c.event == Event::RST_N ? 0 : lite_latency);
      while (bench.cycle < issue) bench.tick();
      if (c.event == Event::RST_N) {
        event_cycle = bench.cycle - doorbell;
        bench.reset(8);
        ports.reset();
      } else {
        uint32_t ctrl = c.event == Event::SOFT_RESET ? DHK_CTRL_SOFT_RESET_MASK : DHK_CTRL_ABORT_MASK;
        ctrl |= zeroize_mask(c) << DHK_CTRL_ZEROIZE_SHIFT;
        bench.write_ok(DHK_REG_CTRL, ctrl);
        event_cycle = bench.write_accept_cycle - doorbell;
      }
      TB_CHECK(event_cycle >= lo && event_cycle <= hi, "%s: event at cycle %lu, outside the phase (%lu to %lu)",
               what, (unsigned long)event_cycle, (unsigned long)lo, (unsigned long)hi);
      uint64_t fetch_now = ports.first(events_before, PortEvent::AR, sw.desc_entry(number), sw.desc_entry(number) + 32);
      TB_CHECK(c.event == Event::RST_N || (fetch_now && fetch_now - doorbell == prof.fetch),
               "%s: descriptor fetch at another cycle than in the clean run", what);
    }

    // Outcome
    End end = expected_end(c);
    std::vector<Record> records;
    uint32_t status = 0xFF;
    uint32_t irq = 0;
    if (end == End::RESET) {
      sw.wait_sweep();
      sw.forget_counts();
      uint32_t irq_after = bench.read(DHK_REG_IRQ_STATUS);
      TB_CHECK(irq_after == 0 && bench.read(DHK_REG_COMP_COUNT) == 0 && bench.read(DHK_REG_DESC_HEAD) == 0 &&
                   bench.read(DHK_REG_DESC_TAIL) == 0 && bench.read(DHK_REG_DESC_BASE) == 0,
               "%s: registers not at reset values after i_rst_n", what);
      sw.configure();
    } else if (end == End::SOFT) {
      bench.wait_for([&] { return (sw.status() & DHK_STATUS_BUSY_MASK) == 0; }, JOB_LIMIT, "end of the soft reset");
      for (uint32_t reg : {DHK_REG_DESC_TAIL, DHK_REG_DESC_HEAD, DHK_REG_COMP_HEAD, DHK_REG_COMP_COUNT}) {
        TB_CHECK(bench.read(reg) == 0, "%s: register 0x%03x not zero after the soft reset", what, reg);
      }
      irq = bench.read(DHK_REG_IRQ_STATUS);
      // A record burst issued before the soft reset still completes
      uint32_t allowed = c.phase == Phase::COMPLETION ? DHK_IRQ_DONE_MASK : 0;
      TB_CHECK((irq & ~allowed) == 0, "%s: IRQ_STATUS 0x%x after a soft reset", what, irq);
      sw.forget_counts();
    } else {
      sw.wait_irq(JOB_LIMIT, "interrupt after the fault");
      bench.ticks(2);
      uint32_t st = sw.status();
      irq = bench.read(DHK_REG_IRQ_STATUS);
      if (end == End::FATAL) {
        TB_CHECK((st & DHK_STATUS_FATAL_MASK) && DHK_FIELD(st, STATUS_QUEUED) == 0,
                 "%s: STATUS 0x%08x, expected FATAL with nothing queued", what, st);
        TB_CHECK(irq == DHK_IRQ_FATAL_MASK, "%s: IRQ_STATUS 0x%x, expected FATAL alone", what, irq);
        TB_CHECK(sw.comp_count() == count_before, "%s: COMP_COUNT moved to %u in FATAL", what, sw.comp_count());
      } else {
        records = sw.collect();
        TB_CHECK(records.size() == 1, "%s: %zu records, expected one", what, records.size());
        if (!records.empty()) {
          const Record& r = records.front();
          status = r.status;
          std::vector<uint32_t> allowed = expected_status(c);
          bool status_ok = std::find(allowed.begin(), allowed.end(), r.status) != allowed.end();
          TB_CHECK(status_ok, "%s: status %s, expected %s", what, status_name(r.status), status_name(allowed[0]));
          TB_CHECK(r.seq == number && r.tag == job.desc.tag && r.opcode == job.desc.opcode &&
                       r.slot == job.desc.slot && r.reserved_zero,
                   "%s: record fields seq %u tag 0x%x opcode %u slot %u", what, r.seq, r.tag, r.opcode, r.slot);
          uint32_t want_irq = DHK_IRQ_DONE_MASK | (r.status == DHK_ST_OK ? 0 : DHK_IRQ_ERROR_MASK);
          TB_CHECK(irq == want_irq, "%s: IRQ_STATUS 0x%x, expected 0x%x", what, irq, want_irq);
        }
        TB_CHECK(sw.comp_count() == uint16_t(count_before + 1), "%s: COMP_COUNT %u, expected %u", what,
                 sw.comp_count(), uint16_t(count_before + 1));
        TB_CHECK((st & (DHK_STATUS_FATAL_MASK | DHK_STATUS_QUEUED_MASK)) == 0, "%s: STATUS 0x%08x", what, st);
      }
      // Whether a fetch answered with an error advances DESC_HEAD is not specified
      if (!(end == End::FATAL && c.phase == Phase::FETCH)) {
        TB_CHECK(uint16_t(bench.read(DHK_REG_DESC_HEAD)) == sw.tail, "%s: DESC_HEAD not at DESC_TAIL", what);
      }
    }
    std::printf("%s: event at cycle %lu of the job, %s\n", what, (unsigned long)event_cycle,
                end == End::RECORD ? status_name(status) : end == End::FATAL ? "FATAL" : "no record");
    bench.mem->read_error_rule = nullptr;
    bench.mem->write_error_rule = nullptr;
    bench.entropy->clear_failure();
    if (c.event == Event::ES_ERROR) {
      TB_CHECK(bench.entropy->error_cycles() > 0, "%s: i_es_error never met o_es_ready", what);
    }
    if (end == End::FATAL) {
      // Abort is ignored in FATAL, and a doorbell is recorded but takes nothing
      bench.write_ok(DHK_REG_CTRL, DHK_CTRL_ABORT_MASK);
      bench.ticks(300);
      TB_CHECK(sw.comp_count() == count_before && (sw.status() & DHK_STATUS_FATAL_MASK),
               "%s: abort in FATAL was acted on", what);
    }
    wait_settled();

    // The lane command in front of the abort gets its whole draw window, and no later row starts
    if (c.phase == Phase::DECODE_START || c.phase == Phase::LANE_BEGIN) {
      bool decode = c.phase == Phase::DECODE_START;
      uint64_t command = first_lane(lane_from, decode ? LaneEvent::DECODE_START : LaneEvent::PAMS_BEGIN);
      uint64_t seen = first_lane(lane_from, LaneEvent::CTRL);
      long draws = count_lane(lane_from, decode ? LaneEvent::DECODE_DRAW : LaneEvent::PAMS_DRAW);
      long window = decode ? DECODE_DRAWS : PAMS_ROW_DRAWS;
      TB_CHECK(command && command - doorbell == (decode ? prof.decode_start : prof.lane_begin) && seen > command,
               "%s: lane command not at its cycle of the clean run, or abort not after it", what);
      TB_CHECK(draws == window, "%s: %ld lane draws in the job, expected the window of %ld", what, draws, window);
      TB_CHECK(count_lane(lane_from, LaneEvent::PAMS_WIDTH) == 0 &&
                   count_lane(lane_from, LaneEvent::PAMS_BEGIN) == (decode ? 0 : 1),
               "%s: a lane row started after the abort", what);
    }

    // Memory: nothing outside the ring and the job's public output, and K whole or not at all
    const auto& log = bench.mem->write_log();
    for (size_t i = writes_before; i < log.size(); ++i) {
      uint32_t a = log[i].addr;
      uint32_t end_addr = a + 16u * uint32_t(log[i].len + 1);
      bool ring = a >= sw.comp_base && end_addr <= sw.comp_base + (16u << sw.comp_log2);
      bool out = job.out_size && a >= job.desc.out_addr && end_addr <= job.desc.out_addr + job.out_size;
      bool key = job.k_in_memory && a == job.desc.key_addr && log[i].len == 1;
      TB_CHECK(ring || out || key, "%s: write burst at 0x%08x, outside the ring and the job outputs", what, a);
    }
    if (c.op == Op::ENCAPS) {
      std::vector<Bytes> seeds = draw_seeds(bench.entropy->taken(), words_before, 1).seeds;
      long taken = long(bench.entropy->taken().size() - words_before);
      if (taken >= job.entropy_words) {
        dhk::EncapsResult expected = dhk::mlkem_encaps(c.pset, job.peer_ek, seeds[0].data());
        job.expected_k = expected.K;
        if (status == DHK_ST_OK || (end == End::FATAL && c.phase == Phase::COMPLETION)) {
          TB_CHECK(bench.mem->read_bytes(job.desc.out_addr, job.out_size) == expected.c, "%s: c differs from the model",
                   what);
        }
      }
    }
    // A record write error meets a job that had already finished
    bool finished = status == DHK_ST_OK || (end == End::FATAL && c.phase == Phase::COMPLETION);
    if (job.k_in_memory) {
      size_t written = bench.mem->written_in(job.desc.key_addr, 32);
      Bytes k = bench.mem->read_bytes(job.desc.key_addr, 32);
      if (finished) {
        TB_CHECK(k == job.expected_k, "%s: K differs from the model", what);
      } else {
        // A K burst that had started before an abort or reset is finished, and no other K may land
        bool started = prof.k_burst && event_cycle >= prof.k_burst && timed;
        TB_CHECK(written == 0 || (started && written == 32 && k == job.expected_k),
                 "%s: %zu bytes of K written under %s", what, written,
                 end == End::RECORD ? status_name(status) : "no record");
        if (written) std::printf("%s: K fully written by a burst that started before the event\n", what);
      }
    }
    const auto& offers = bench.keybus->offers();
    for (size_t i = offers_before; i < offers.size(); ++i) {
      TB_CHECK(offers[i].taken == finished, "%s: key-bus offer taken %d under %s", what,
               offers[i].taken, status_name(status));
      if (!job.expected_k.empty()) {
        TB_CHECK(offers[i].key == job.expected_k, "%s: offered K differs from the model", what);
      }
    }
    if (c.event == Event::KEYBUS_TIMEOUT) {
      TB_CHECK(offers.size() == offers_before + 1 && offers.back().end - offers.back().start == SHORT_TIMEOUT,
               "%s: expected one offer of %u cycles", what, SHORT_TIMEOUT);
      bench.write_ok(DHK_REG_KEYBUS_TIMEOUT, DHK_KEYBUS_TIMEOUT_RESET);
    }

    // Keyslots
    std::array<SlotImage, 4> after = stores.all();
    std::array<SlotRule, 4> rules = slot_rules(c, end, status);
    for (int s = 0; s < 4; ++s) {
      std::string why;
      bool ok = slot_ok(rules[size_t(s)], before[size_t(s)], after[size_t(s)], job.new_key, why);
      TB_CHECK(ok, "%s: slot %d should be %s: %s", what, s, rule_name(rules[size_t(s)]), why.c_str());
    }
    uint32_t st = sw.status();
    for (int s = 0; s < 4; ++s) {
      TB_CHECK(((DHK_FIELD(st, STATUS_SLOT_VALID) >> s) & 1u) == uint32_t(after[size_t(s)].valid),
               "%s: STATUS.SLOT_VALID bit %d differs from the slot", what, s);
    }

    // Leave FATAL
    if (end == End::FATAL) {
      bench.write_ok(DHK_REG_CTRL, DHK_CTRL_SOFT_RESET_MASK);
      bench.wait_for([&] { return (sw.status() & DHK_STATUS_BUSY_MASK) == 0; }, JOB_LIMIT, "soft reset out of FATAL");
      TB_CHECK((sw.status() & DHK_STATUS_FATAL_MASK) == 0, "%s: FATAL kept after a soft reset", what);
      sw.forget_counts();
    }
    sw.clear_irq();

    // A following DECAPS, on the slot a DECAPS used and otherwise on the ML-KEM-512 key, which is
    // the shortest
    int slot = target_slot(c);
    if (c.op != Op::DECAPS || c.keybus || !slot_matches_key(stores.slot(slot), home[size_t(slot)]).empty()) {
      slot = 1;
      if (!slot_matches_key(stores.slot(slot), home[size_t(slot)]).empty()) restore_home();
    }
    jobs.decaps_fresh(home[size_t(slot)].pset, slot, home[size_t(slot)], what);
    wait_settled();
    tb::end_case();
  }
};

std::vector<FaultCase> matrix() {
  std::vector<FaultCase> cases;
  const int full = DHK_PSET_768;
  const int reduced = DHK_PSET_512;
  auto add = [&](Op op, int pset, Event event, Phase phase, uint8_t resp = AXI_SLVERR, bool keybus = false) {
    cases.push_back({op, pset, event, phase, resp, keybus});
  };
  auto phases = [](Op op) -> std::vector<Phase> {
    switch (op) {
      case Op::IMPORT: return {Phase::FETCH, Phase::LOAD, Phase::EARLY, Phase::LATE, Phase::COMPLETION};
      case Op::KEYGEN:
        return {Phase::FETCH, Phase::LOAD, Phase::EARLY, Phase::LATE, Phase::OUTPUT, Phase::COMPLETION};
      case Op::ENCAPS:
        return {Phase::FETCH, Phase::LOAD, Phase::EARLY, Phase::LATE, Phase::OUTPUT, Phase::KBURST,
                Phase::COMPLETION};
      case Op::DECAPS:
        return {Phase::FETCH, Phase::LOAD, Phase::EARLY, Phase::LATE, Phase::KBURST, Phase::COMPLETION};
      case Op::ZEROIZE: return {Phase::FETCH, Phase::EARLY, Phase::COMPLETION};
    }
    return {};
  };
  const Op ops[] = {Op::IMPORT, Op::KEYGEN, Op::ENCAPS, Op::DECAPS, Op::ZEROIZE};

  // ML-KEM-768, every phase
  for (Op op : ops) add(op, full, Event::NONE, Phase::CLEAN);
  for (Op op : ops) add(op, reduced, Event::NONE, Phase::CLEAN);

  // ML-KEM-768, every phase. A descriptor fetch error comes before the opcode is known, so
  // DECERR there is run for one operation only. Soft reset skips the early compute phase,
  // where abort already stops the same work.
  for (Op op : ops) {
    bool has_input = op == Op::IMPORT || op == Op::ENCAPS || op == Op::DECAPS;
    bool has_entropy = op != Op::ZEROIZE;
    Phase last_output = op == Op::KEYGEN    ? Phase::OUTPUT
                        : op == Op::IMPORT  ? Phase::COMPLETION
                        : op == Op::ZEROIZE ? Phase::EARLY
                                            : Phase::KBURST;
    add(op, full, Event::READ_ERROR, Phase::FETCH, AXI_SLVERR);
    if (op == Op::IMPORT) add(op, full, Event::READ_ERROR, Phase::FETCH, AXI_DECERR);
    if (has_input) {
      add(op, full, Event::READ_ERROR, Phase::LOAD, AXI_SLVERR);
      add(op, full, Event::READ_ERROR, Phase::LOAD, AXI_DECERR);
    }
    if (op == Op::KEYGEN || op == Op::ENCAPS) {
      add(op, full, Event::WRITE_ERROR, Phase::OUTPUT, AXI_SLVERR);
      add(op, full, Event::WRITE_ERROR, Phase::OUTPUT, AXI_DECERR);
    }
    if (op == Op::ENCAPS || op == Op::DECAPS) {
      add(op, full, Event::WRITE_ERROR, Phase::KBURST, AXI_SLVERR);
      if (op == Op::DECAPS) add(op, full, Event::WRITE_ERROR, Phase::KBURST, AXI_DECERR);
    }
    add(op, full, Event::WRITE_ERROR, Phase::COMPLETION, AXI_SLVERR);
    for (Phase phase : phases(op)) add(op, full, Event::ABORT, phase);
    for (Phase phase : phases(op)) {
      if (phase != Phase::EARLY || op == Op::ZEROIZE) add(op, full, Event::SOFT_RESET, phase);
    }
    if (op == Op::ZEROIZE) {
      add(op, full, Event::ABORT_ZEROIZE, Phase::EARLY);
      add(op, full, Event::RST_N, Phase::EARLY);
    } else {
      for (Phase phase : {Phase::LOAD, Phase::LATE, last_output}) {
        add(op, full, Event::ABORT_ZEROIZE, phase);
        if (phase != Phase::COMPLETION) add(op, full, Event::RST_N, phase);
      }
    }
    if (has_entropy) add(op, full, Event::ES_ERROR, Phase::LOAD);
  }
  add(Op::ENCAPS, full, Event::KEYBUS_TIMEOUT, Phase::OUTPUT, AXI_SLVERR, true);
  add(Op::DECAPS, full, Event::KEYBUS_TIMEOUT, Phase::OUTPUT, AXI_SLVERR, true);

  // ML-KEM-512, every event once
  add(Op::IMPORT, reduced, Event::READ_ERROR, Phase::LOAD, AXI_DECERR);
  add(Op::ENCAPS, reduced, Event::READ_ERROR, Phase::LOAD, AXI_SLVERR);
  add(Op::DECAPS, reduced, Event::READ_ERROR, Phase::FETCH, AXI_SLVERR);
  add(Op::KEYGEN, reduced, Event::WRITE_ERROR, Phase::OUTPUT, AXI_SLVERR);
  add(Op::ENCAPS, reduced, Event::WRITE_ERROR, Phase::OUTPUT, AXI_DECERR);
  add(Op::DECAPS, reduced, Event::WRITE_ERROR, Phase::KBURST, AXI_SLVERR);
  add(Op::ZEROIZE, reduced, Event::WRITE_ERROR, Phase::COMPLETION, AXI_SLVERR);
  add(Op::IMPORT, reduced, Event::ABORT, Phase::LATE);
  add(Op::DECAPS, reduced, Event::ABORT, Phase::LATE);
  add(Op::KEYGEN, reduced, Event::ABORT_ZEROIZE, Phase::OUTPUT);
  add(Op::DECAPS, reduced, Event::ABORT_ZEROIZE, Phase::KBURST);
  add(Op::ENCAPS, reduced, Event::SOFT_RESET, Phase::LOAD);
  add(Op::ZEROIZE, reduced, Event::SOFT_RESET, Phase::EARLY);
  add(Op::DECAPS, reduced, Event::RST_N, Phase::KBURST);
  add(Op::KEYGEN, reduced, Event::ES_ERROR, Phase::LOAD);
  add(Op::ENCAPS, reduced, Event::KEYBUS_TIMEOUT, Phase::OUTPUT, AXI_SLVERR, true);

  // Aborts between a lane command and the load of its draw window
  add(Op::DECAPS, reduced, Event::ABORT, Phase::DECODE_START);
  add(Op::DECAPS, reduced, Event::ABORT, Phase::LANE_BEGIN);
  add(Op::DECAPS, full, Event::ABORT, Phase::LANE_BEGIN);
  return cases;
}

}  // namespace

TOP_TEST(top_faults) {
  FaultTest test(argc, argv);
  std::vector<FaultCase> cases = select_cases(matrix(), argc, argv);
  std::vector<std::string> names;
  for (const FaultCase& c : cases) names.push_back(c.name());
  tb::plan_cases("top_faults", names);
  test.start();
  for (const FaultCase& c : cases) test.run(c);
  return test.bench.finish();
}
