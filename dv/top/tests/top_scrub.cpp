#include <cstdint>
#include <cstdio>
#include <cstring>
#include <map>
#include <string>
#include <vector>

#include "../top_bench.h"
#include "../top_jobs.h"
#include "../top_keys.h"
#include "../top_keyslot.h"
#include "../top_ops.h"
#include "../top_ports.h"
#include "../top_probe.h"
#include "../top_software.h"

namespace {

using namespace top;

constexpr uint64_t WATCHDOG = 4000000;
constexpr uint64_t JOB_LIMIT = 60000;
constexpr int IMPORT_SLOT = 2;
constexpr size_t CHUNK = 4;  // z is searched for in 32-bit pieces, the narrowest word path
constexpr int QUEUED_SLOT = 3;
constexpr int PLACEMENT_TRIALS = 6;

struct Hit {
  std::string where;
  size_t offset;
};

// STOPPED IMPORTS
// s-hat and z of these dk repeat a four-byte mark each, so any four bytes of them read as one
// of four rotations of the mark, and no other value of the engine is likely to match.
constexpr uint8_t S_MARK[4] = {0xA7, 0x3C, 0xD9, 0x5E};
constexpr uint8_t Z_MARK[4] = {0x6B, 0xF2, 0x1D, 0x94};

enum class Cause { DMA_READ, HASH_MISMATCH, ABORT, SOFT_RESET, FATAL, RST_N };
enum class Phase { LOAD_S, STREAM_S, LOAD_HZ, STREAM_HZ };

struct StopCase {
  int pset;
  bool reference;  // the IMPORT that ends OK, which locates the phases
  Cause cause;
  Phase phase;

  std::string name() const {
    static const char* causes[] = {"dma_read", "hash_mismatch", "abort", "soft_reset", "fatal", "rst_n"};
    static const char* phases[] = {"load_s", "stream_s", "load_hz", "stream_hz"};
    std::string out = std::string("dk") + size_name(pset) + "_";
    if (reference) return out + "ok";
    return out + causes[int(cause)] + "_" + phases[int(phase)];
  }
};

// Cycles from the cycle the doorbell of the IMPORT took effect, from the ports of the IMPORT
// that ends OK
struct Profile {
  uint64_t s_first = 0;       // first AR of PART_DK_S
  uint64_t s_first_beat = 0;  // its first read beat
  uint64_t s_last = 0;        // and its last
  uint64_t ek_first = 0;
  uint64_t hz_first = 0;
  uint64_t hz_first_beat = 0;
  uint64_t hz_last = 0;
  uint64_t hz_items_end = 0;  // last word of the H(ek) and z stream on o_word of dhk_dma
  uint64_t record = 0;        // AW of the record
};

class ScrubTest {
 public:
  ScrubTest(int argc, char** argv)
      : bench("top_scrub", argc, argv, WATCHDOG), tb_checks(bench.tb_checks), sw(bench), jobs(bench, sw),
        ports(bench),
        signals(bench.context()),
        stores(signals) {
    keyslot = signals.outermost_scope({"o_s_valid", "o_s", "i_key_valid", "i_key", "o_key_mem_valid", "o_key_mem"});
    dma = signals.outermost_scope({"i_cmd_valid", "i_cmd", "i_ring_hold", "o_desc_req_ready", "o_comp_req_ready"});
    split = signals.outermost_scope({"i_valid", "i_word", "o_valid", "o_word", "high_r"});
    field = signals.find(dma + ".u_unpack", "field_r");
    word = signals.find(dma + ".u_unpack", "word_r");
    reservoir = signals.find(dma + ".u_unpack", "reservoir_r");
    split_fifo = signals.find(split, "fifo_r");
    for (const auto& ref : signals.all()) {
      if (!under_scope(ref.scope, dma + ".u_buffer")) continue;
      if (ref.name == "mem") buffer = ref;
      if (ref.name == "held_r") held = ref;
      if (ref.name == "rd_out") ram_out = ref;
    }
    std::string seq = signals.outermost_scope({"o_unit_en", "o_ring_hold", "o_ctrl_done", "i_hash_valid"});
    word_valid = signals.find(dma, "o_word_valid");
    ctrl_done = signals.find(seq, "o_ctrl_done");
    hash_valid = signals.find(seq, "i_hash_valid");
    for (int r = 0; r < 4; ++r) {
      uint32_t s_piece = 0, z_piece = 0;
      for (int b = 0; b < 4; ++b) {
        s_piece |= uint32_t(S_MARK[(r + b) % 4]) << (8 * b);
        z_piece |= uint32_t(Z_MARK[(r + b) % 4]) << (8 * b);
      }
      s_pieces[r] = s_piece;
      z_pieces[r] = z_piece;
    }
    bench.monitors.push_back([this] { watch(); });
  }

  Bench bench;
  long& tb_checks;
  Software sw;
  Jobs jobs;
  PortLog ports;
  Signals signals;
  KeyslotImage stores;
  std::string keyslot, dma, split;
  SignalRef field, word, reservoir, split_fifo, buffer, held, ram_out;
  SignalRef word_valid, ctrl_done, hash_valid;
  uint32_t s_pieces[4] = {}, z_pieces[4] = {};
  std::map<int, Profile> profiles;
  uint64_t lite_latency = 0;

  // Cycles of the dhk_dma word stream, of every read beat and every one with an error
  // response, of the control done of dhk_seq and of the H(ek) verdict
  std::vector<uint64_t> word_cycles, read_beats, error_beats, ctrl_done_cycles, hash_cycles;

  void watch() {
    Vdhk_top* top = bench.top;
    if (!top->i_rst_n) return;
    if (word_valid.value()) word_cycles.push_back(bench.cycle);
    if (top->i_axi_rvalid && top->o_axi_rready) read_beats.push_back(bench.cycle);
    if (top->i_axi_rvalid && top->o_axi_rready && top->i_axi_rresp != AXI_OKAY) error_beats.push_back(bench.cycle);
    if (ctrl_done.value()) ctrl_done_cycles.push_back(bench.cycle);
    if (hash_valid.value()) hash_cycles.push_back(bench.cycle);
  }

  void start() {
    bench.begin_case("import512");
    sw.power_up_and_configure();
    TB_CHECK(!keyslot.empty() && !dma.empty() && !split.empty(), "scope of dhk_keyslot ('%s'), dhk_dma ('%s') or "
             "the keyslot word split ('%s') not found", keyslot.c_str(), dma.c_str(), split.c_str());
    TB_CHECK(field.found() && word.found() && reservoir.found(),
             "field_r, word_r or reservoir_r of the dhk_dma stream engine not found");
    TB_CHECK(split_fifo.found(), "fifo_r of the keyslot word split not found");
    TB_CHECK(buffer.found() && held.found() && ram_out.found(),
             "words, output register or held word of the dhk_dma buffer not found");
    TB_CHECK(stores.found(), "keyslot stores not found among the public signals");
    TB_CHECK(word_valid.found() && ctrl_done.found() && hash_valid.found(),
             "o_word_valid of dhk_dma, or o_ctrl_done or i_hash_valid of dhk_seq not found");
    lite_latency = sw.write_latency();
  }

  // WHERE Z IS LEFT
  // Every register (a name ending in _r, as the RTL names them) and every RAM word outside
  // dhk_keyslot is searched for each 32-bit piece of z at every byte offset.
  std::vector<Hit> find_z(const Bytes& z) {
    std::vector<Hit> hits;
    for (const auto& ref : signals.all()) {
      bool is_register = ref.name.size() > 2 && ref.name.compare(ref.name.size() - 2, 2, "_r") == 0;
      bool is_memory = ref.name == "mem" || ref.name == "rd_out";
      if (!is_register && !is_memory) continue;
      if (ref.scope == keyslot || under_scope(ref.scope, keyslot)) continue;
      for (size_t piece = 0; piece + CHUNK <= z.size(); piece += CHUNK) {
        for (size_t at = 0; at + CHUNK <= ref.bytes; ++at) {
          if (std::memcmp(ref.data + at, z.data() + piece, CHUNK) == 0) {
            hits.push_back({ref.scope + "." + ref.name, at});
            break;
          }
        }
      }
    }
    return hits;
  }

  // The probes named in the review of this weakness, checked one by one
  void check_named(const Bytes& z, const char* name) {
    auto holds = [&](const SignalRef& ref) {
      for (size_t piece = 0; piece + CHUNK <= z.size(); piece += CHUNK) {
        for (size_t at = 0; at + CHUNK <= ref.bytes; ++at) {
          if (std::memcmp(ref.data + at, z.data() + piece, CHUNK) == 0) return true;
        }
      }
      return false;
    };
    TB_CHECK(!holds(field), "%s: field_r of the stream engine holds a piece of z", name);
    TB_CHECK(!holds(word), "%s: word_r of the stream engine holds a piece of z", name);
    TB_CHECK(!holds(reservoir), "%s: reservoir_r of the stream engine holds a piece of z", name);
    TB_CHECK(!holds(held) && !holds(ram_out), "%s: the output of the dhk_dma buffer holds a piece of z", name);
    TB_CHECK(!holds(split_fifo), "%s: the keyslot word split holds a piece of z", name);

    // H(ek) and z land in buffer words 0 to 3
    const size_t word_bytes = 16;
    TB_CHECK(buffer.bytes >= 4 * word_bytes, "%s: buffer of %zu bytes", name, buffer.bytes);
    for (size_t index = 2; index < 4 && buffer.bytes >= 4 * word_bytes; ++index) {
      const uint8_t* at = buffer.data + index * word_bytes;
      bool same = std::memcmp(at, z.data() + 16 * (index - 2), 16) == 0;
      TB_CHECK(!same, "%s: buffer word %zu holds z bytes %zu to %zu", name, index, 16 * (index - 2),
               16 * (index - 2) + 15);
    }
  }

  void check_clean(const Bytes& z, const char* name) {
    check_named(z, name);
    std::vector<Hit> hits = find_z(z);
    for (const Hit& hit : hits) std::printf("%s: z piece in %s at byte %zu\n", name, hit.where.c_str(), hit.offset);
    TB_CHECK(hits.empty(), "%s: %zu registers or RAM words outside dhk_keyslot hold a piece of z", name, hits.size());
  }

  void settle() {
    bench.wait_for([&] { return (sw.status() & DHK_STATUS_BUSY_MASK) == 0; }, 20000, "engine idle");
    bench.ticks(64);
  }

  // IMPORT and nothing after it
  void import_only(int pset, uint64_t seed, const char* name) {
    if (std::string(name) != "import512") bench.begin_case(name);
    ModelKey key = model_key(pset, seed);
    jobs.import_ok(pset, IMPORT_SLOT, key.pair.dk);
    settle();
    TB_CHECK(sw.slot_valid() >> IMPORT_SLOT & 1u, "%s: slot %d not valid after the IMPORT", name, IMPORT_SLOT);
    check_clean(key.z, name);
  }

  // IMPORT, then ZEROIZE of the slot
  void import_zeroize() {
    const char* name = "import768-zeroize";
    bench.begin_case(name);
    ModelKey key = model_key(DHK_PSET_768, 0x5C2B);
    jobs.import_ok(DHK_PSET_768, IMPORT_SLOT, key.pair.dk);
    Descriptor desc;
    desc.opcode = DHK_OP_ZEROIZE;
    desc.slot = IMPORT_SLOT;
    desc.tag = jobs.next_tag();
    JobResult result = sw.run(desc, JOB_LIMIT);
    TB_CHECK(result.completed && result.record.status == DHK_ST_OK, "%s: ZEROIZE status %s", name,
             status_name(result.record.status));
    settle();
    TB_CHECK((sw.slot_valid() >> IMPORT_SLOT & 1u) == 0, "%s: slot %d valid after the ZEROIZE", name, IMPORT_SLOT);
    check_clean(key.z, name);
  }

  // IMPORT, then a soft reset that zeroizes the slot
  void import_soft_reset() {
    const char* name = "import1024-soft_reset";
    bench.begin_case(name);
    ModelKey key = model_key(DHK_PSET_1024, 0x5C2C);
    jobs.import_ok(DHK_PSET_1024, IMPORT_SLOT, key.pair.dk);
    bench.write_ok(DHK_REG_CTRL, DHK_CTRL_SOFT_RESET_MASK | (1u << IMPORT_SLOT) << DHK_CTRL_ZEROIZE_SHIFT);
    settle();
    sw.forget_counts();
    TB_CHECK((sw.slot_valid() >> IMPORT_SLOT & 1u) == 0, "%s: slot %d valid after the soft reset", name,
             IMPORT_SLOT);
    check_clean(key.z, name);
  }

  // MARKED KEYS
  static ModelKey marked_key(int pset) {
    ModelKey key = model_key(pset, 0x5C40 + uint64_t(pset));
    Bytes& dk = key.pair.dk;
    for (size_t i = 0; i < dk_ek_offset(pset); ++i) dk[i] = S_MARK[i % 4];
    size_t z_at = dk_hash_offset(pset) + 32;
    for (size_t i = 0; i < 32; ++i) dk[z_at + i] = Z_MARK[i % 4];
    key.z.assign(dk.begin() + long(z_at), dk.end());
    return key;
  }

  static uint32_t dk_addr(int pset) { return DK_AREA + 0x80000u + 0x1000u * uint32_t(pset); }

  Descriptor import_desc(int pset) {
    Descriptor desc;
    desc.opcode = DHK_OP_IMPORT;
    desc.pset = uint32_t(pset);
    desc.slot = IMPORT_SLOT;
    desc.tag = jobs.next_tag();
    desc.in_addr = dk_addr(pset);
    return desc;
  }

  // WHERE THE MARKS ARE LEFT
  // Every register and RAM word outside dhk_keyslot, at every byte offset. The buffer words of
  // dhk_dma that hold a mark are listed by index.
  std::vector<std::string> find_marks() {
    std::vector<std::string> found;
    for (const auto& ref : signals.all()) {
      bool is_register = ref.name.size() > 2 && ref.name.compare(ref.name.size() - 2, 2, "_r") == 0;
      bool is_memory = ref.name == "mem" || ref.name == "rd_out";
      if (!is_register && !is_memory) continue;
      if (ref.scope == keyslot || under_scope(ref.scope, keyslot)) continue;
      size_t s_hits = 0, z_hits = 0, first = 0;
      std::string words;
      for (size_t at = 0; at + CHUNK <= ref.bytes; ++at) {
        uint32_t value = 0;
        std::memcpy(&value, ref.data + at, CHUNK);
        bool s_hit = false, z_hit = false;
        for (int r = 0; r < 4; ++r) {
          s_hit = s_hit || value == s_pieces[r];
          z_hit = z_hit || value == z_pieces[r];
        }
        if (!s_hit && !z_hit) continue;
        if (s_hits + z_hits == 0) first = at;
        s_hits += s_hit;
        z_hits += z_hit;
        if (ref.data == buffer.data && at % 16 == 0) words += " " + std::to_string(at / 16);
      }
      if (s_hits + z_hits == 0) continue;
      char text[300];
      std::snprintf(text, sizeof text, "%s.%s: %zu s-hat and %zu z offsets from byte %zu%s%s", ref.scope.c_str(),
                    ref.name.c_str(), s_hits, z_hits, first, words.empty() ? "" : ", buffer words",
                    words.c_str());
      found.push_back(text);
    }
    return found;
  }

  void check_marks(const char* name, const char* when) {
    std::vector<std::string> found = find_marks();
    for (const auto& where : found) std::printf("%s: %s: %s\n", name, when, where.c_str());
    TB_CHECK(found.empty(), "%s: %s, %zu registers or RAMs outside dhk_keyslot hold s-hat or z bytes", name, when,
             found.size());
  }

  void tick_to(uint64_t cycle) {
    while (bench.cycle < cycle) bench.tick();
  }

  // REFERENCE RUN
  // The marked IMPORT from idle, which must end OK, fill the slot with the dk and leave no mark.
  // Its ports give the phases. The following job of every stopped case is the same run.
  void import_ok_marked(int pset, const char* name, Profile* prof) {
    ModelKey key = marked_key(pset);
    settle();
    sw.clear_irq();
    bench.mem->write_bytes(dk_addr(pset), key.pair.dk);
    Descriptor desc = import_desc(pset);
    size_t from = ports.size();
    size_t words_from = word_cycles.size();
    size_t beats_from = read_beats.size();
    JobResult result = sw.run(desc, JOB_LIMIT);
    TB_CHECK(result.completed && result.record.status == DHK_ST_OK, "%s: IMPORT status %s", name,
             status_name(result.record.status));
    settle();
    std::string why = slot_matches_key(stores.slot(IMPORT_SLOT), key);
    TB_CHECK(why.empty(), "%s: slot %d against the dk: %s", name, IMPORT_SLOT, why.c_str());
    check_marks(name, "after the IMPORT");

    const uint32_t in = desc.in_addr;
    const uint32_t ek_at = in + uint32_t(dk_ek_offset(pset));
    const uint32_t hz_at = in + uint32_t(dk_hash_offset(pset));
    auto rel = [&](uint64_t cycle) { return cycle ? cycle - result.doorbell_cycle : 0; };
    Profile seen;
    seen.s_first = rel(ports.first(from, PortEvent::AR, in, ek_at));
    seen.s_last = rel(ports.last(from, PortEvent::R_LAST, in, ek_at));
    seen.ek_first = rel(ports.first(from, PortEvent::AR, ek_at, hz_at));
    seen.hz_first = rel(ports.first(from, PortEvent::AR, hz_at, hz_at + 64));
    seen.hz_last = rel(ports.last(from, PortEvent::R_LAST, hz_at, hz_at + 64));
    uint16_t number = uint16_t(sw.comp_head - 1);
    seen.record = rel(ports.first(from, PortEvent::AW, sw.comp_entry(number), sw.comp_entry(number) + 16));
    // H(ek) and z leave the buffer as eight words after the last beat of their part
    std::vector<uint64_t> items;
    for (size_t i = words_from; i < word_cycles.size(); ++i) {
      uint64_t at = rel(word_cycles[i]);
      if (at > seen.hz_last && at < seen.record) items.push_back(at);
    }
    if (items.size() == 8) seen.hz_items_end = items.back();
    for (size_t i = beats_from; i < read_beats.size(); ++i) {
      uint64_t at = rel(read_beats[i]);
      if (!seen.s_first_beat && at > seen.s_first && at <= seen.s_last) seen.s_first_beat = at;
      if (!seen.hz_first_beat && at > seen.hz_first && at <= seen.hz_last) seen.hz_first_beat = at;
    }
    TB_CHECK(seen.s_first && seen.s_first_beat && seen.s_last >= seen.s_first_beat && seen.ek_first > seen.s_last &&
                 seen.hz_first > seen.ek_first && seen.hz_first_beat && seen.hz_last >= seen.hz_first_beat &&
                 seen.hz_items_end > seen.hz_last && seen.record > seen.hz_items_end,
             "%s: phases not found on the ports (S %lu to %lu, ek from %lu, H(ek) and z %lu to %lu, %zu words after "
             "them, record %lu)",
             name, (unsigned long)seen.s_first, (unsigned long)seen.s_last, (unsigned long)seen.ek_first,
             (unsigned long)seen.hz_first, (unsigned long)seen.hz_last, items.size(), (unsigned long)seen.record);
    if (prof) {
      *prof = seen;
      std::printf("%s: S read %lu to %lu (beats from %lu), ek read from %lu, H(ek) and z read %lu to %lu (beats "
                  "from %lu) and streamed to %lu, record %lu\n",
                  name, (unsigned long)seen.s_first, (unsigned long)seen.s_last, (unsigned long)seen.s_first_beat,
                  (unsigned long)seen.ek_first, (unsigned long)seen.hz_first, (unsigned long)seen.hz_last,
                  (unsigned long)seen.hz_first_beat, (unsigned long)seen.hz_items_end, (unsigned long)seen.record);
    }
  }

  const Profile& profile(int pset) {
    auto found = profiles.find(pset);
    if (found != profiles.end()) return found->second;
    std::string name = std::string("dk") + size_name(pset) + " reference";
    import_ok_marked(pset, name.c_str(), &profiles[pset]);
    return profiles[pset];
  }

  // A load runs from its first AR to its last read beat. The stop is aimed at the middle of
  // the read beats of s-hat, so that part of it is in the buffer, at the last beat of H(ek) and
  // z, whose first z beat is then in, and at the middle of a stream.
  static void window(const Profile& prof, Phase phase, uint64_t& lo, uint64_t& hi, uint64_t& target) {
    switch (phase) {
      case Phase::LOAD_S:
        lo = prof.s_first;
        hi = prof.s_last;
        target = (prof.s_first_beat + hi) / 2;
        return;
      case Phase::STREAM_S: lo = prof.s_last + 1; hi = prof.ek_first - 1; break;
      case Phase::LOAD_HZ:
        lo = prof.hz_first;
        hi = prof.hz_last;
        target = hi;
        return;
      case Phase::STREAM_HZ: lo = prof.hz_last + 1; hi = prof.hz_items_end; break;
    }
    target = (lo + hi) / 2;
  }

  // READ ERRORS
  // An error is a response on a read of the dk, so it cannot fall in a stream, where no read of
  // the job runs. For the streams it goes on the last beat of the part that is streamed next,
  // the last read before the stream. For the loads it goes on the middle beat of s-hat, with
  // words already in the buffer, and on the first beat of H(ek) and z.
  static uint32_t error_offset(int pset, Phase phase) {
    const uint32_t s_bytes = uint32_t(dk_ek_offset(pset));
    const uint32_t hz_at = uint32_t(dk_hash_offset(pset));
    switch (phase) {
      case Phase::LOAD_S: return s_bytes / 32 * 16;
      case Phase::STREAM_S: return s_bytes - 16;
      case Phase::LOAD_HZ: return hz_at;
      case Phase::STREAM_HZ: return hz_at + 48;
    }
    return 0;
  }

  // QUEUED FETCH
  // A doorbell written during the IMPORT makes dhk_host fetch the next descriptor. Where its
  // response lands depends on the reads of the dk ahead of it, so the doorbell cycle is found by
  // trial runs in which the queued descriptor, a ZEROIZE of an empty slot, is fetched without
  // error. Returns the cycle of its last read beat, counted from the doorbell of the IMPORT.
  // The bursts of s-hat are issued in consecutive cycles and answered in order, so a fetch
  // answers either before the first beat of s-hat or after its last. In the load of s-hat the
  // FATAL therefore lands before the first beat, with every burst of s-hat in flight.
  uint64_t fetch_trial(int pset, uint64_t ring_at, const char* name) {
    ModelKey key = marked_key(pset);
    settle();
    sw.clear_irq();
    bench.mem->write_bytes(dk_addr(pset), key.pair.dk);
    size_t from = ports.size();
    sw.post(import_desc(pset));
    uint64_t doorbell = sw.doorbell();
    Descriptor queued;
    queued.opcode = DHK_OP_ZEROIZE;
    queued.slot = QUEUED_SLOT;
    queued.tag = jobs.next_tag();
    uint16_t second = sw.post(queued);
    tick_to(doorbell + ring_at);
    sw.doorbell();
    std::vector<Record> records;
    uint64_t end = bench.cycle + 4 * JOB_LIMIT;
    while (records.size() < 2 && bench.cycle < end) {
      if (!sw.wait_irq(JOB_LIMIT, "interrupt in a fetch trial")) break;
      std::vector<Record> more = sw.collect();
      sw.clear_irq();
      records.insert(records.end(), more.begin(), more.end());
    }
    TB_CHECK(records.size() == 2 && records[0].status == DHK_ST_OK && records[1].status == DHK_ST_OK,
             "%s: fetch trial gave %zu records, expected IMPORT and ZEROIZE OK", name, records.size());
    uint64_t beat = ports.first(from, PortEvent::R_LAST, sw.desc_entry(second), sw.desc_entry(second) + 32);
    return beat ? beat - doorbell : 0;
  }

  // The doorbell cycle whose fetch response lands nearest the target inside the window
  uint64_t place_fetch(int pset, uint64_t target, uint64_t lo, uint64_t hi, const char* name) {
    int64_t ring_at = int64_t(target) - 110;
    int64_t best = -1;
    uint64_t best_gap = ~uint64_t(0);
    for (int trial = 0; trial < PLACEMENT_TRIALS; ++trial) {
      if (ring_at < 1) ring_at = 1;
      uint64_t seen = fetch_trial(pset, uint64_t(ring_at), name);
      uint64_t gap = seen > target ? seen - target : target - seen;
      std::printf("%s: doorbell at %ld, queued fetch answered at %lu\n", name, (long)ring_at, (unsigned long)seen);
      if (seen >= lo && seen <= hi && gap < best_gap) {
        best = ring_at;
        best_gap = gap;
      }
      if (gap <= 2 && best == ring_at) break;
      int64_t step = int64_t(target) - int64_t(seen);
      if (step == 0) break;
      ring_at += step;
    }
    return best < 0 ? uint64_t(ring_at) : uint64_t(best);
  }

  // THE STOPPED CASE
  void run_stop(const StopCase& c) {
    std::string name_text = c.name();
    const char* name = name_text.c_str();
    bench.begin_case(name_text);
    if (c.reference) {
      profiles.erase(c.pset);
      profile(c.pset);
      return;
    }
    const Profile prof = profile(c.pset);
    uint64_t lo = 0, hi = 0, target = 0;
    window(prof, c.phase, lo, hi, target);
    uint64_t ring_at = c.cause == Cause::FATAL ? place_fetch(c.pset, target, lo, hi, name) : 0;

    settle();
    sw.clear_irq();
    ModelKey key = marked_key(c.pset);
    Bytes dk = key.pair.dk;
    if (c.cause == Cause::HASH_MISMATCH) dk[dk_hash_offset(c.pset)] ^= 0x01;
    bench.mem->write_bytes(dk_addr(c.pset), dk);
    Descriptor desc = import_desc(c.pset);
    if (c.cause == Cause::DMA_READ) {
      uint32_t beat_addr = desc.in_addr + error_offset(c.pset, c.phase);
      bench.mem->read_beat_rule = [beat_addr](const tb::AxiTxn& txn, int beat) -> uint8_t {
        return txn.addr + 16u * uint32_t(beat) == beat_addr ? AXI_SLVERR : 0;
      };
    }
    size_t from = ports.size();
    size_t errors_from = error_beats.size();
    size_t done_from = ctrl_done_cycles.size();
    size_t hash_from = hash_cycles.size();
    uint16_t count_before = sw.comp_head;
    uint16_t number = sw.post(desc);
    uint64_t doorbell = sw.doorbell();

    // The stop
    uint64_t event = 0;
    switch (c.cause) {
      case Cause::ABORT:
      case Cause::SOFT_RESET:
        tick_to(doorbell + target - lite_latency);
        bench.write_ok(DHK_REG_CTRL, c.cause == Cause::ABORT ? DHK_CTRL_ABORT_MASK : DHK_CTRL_SOFT_RESET_MASK);
        event = bench.write_accept_cycle - doorbell;
        break;
      case Cause::RST_N:
        tick_to(doorbell + target);
        event = bench.cycle - doorbell;
        bench.reset(8);
        ports.reset();
        break;
      case Cause::FATAL: {
        Descriptor queued;
        queued.opcode = DHK_OP_ZEROIZE;
        queued.slot = QUEUED_SLOT;
        queued.tag = jobs.next_tag();
        uint32_t entry = sw.desc_entry(sw.post(queued));
        bench.mem->read_error_rule = [entry](const tb::AxiTxn& txn) -> uint8_t {
          return txn.addr == entry ? AXI_SLVERR : 0;
        };
        tick_to(doorbell + ring_at);
        sw.doorbell();
        break;
      }
      default: break;
    }

    // The point from which no mark may remain
    uint32_t expected = c.cause == Cause::DMA_READ        ? DHK_ST_DMA_READ
                        : c.cause == Cause::HASH_MISMATCH ? DHK_ST_HASH_MISMATCH
                                                          : DHK_ST_ABORTED;
    switch (c.cause) {
      case Cause::DMA_READ:
      case Cause::HASH_MISMATCH:
      case Cause::ABORT: {
        bool ended = sw.wait_irq(JOB_LIMIT, "interrupt after the stop");
        check_marks(name, "once the record is written");
        bench.ticks(2);
        std::vector<Record> records = sw.collect();
        sw.clear_irq();
        TB_CHECK(ended && records.size() == 1, "%s: %zu records, expected one", name, records.size());
        if (!records.empty()) {
          TB_CHECK(records[0].status == expected && records[0].seq == number && records[0].tag == desc.tag,
                   "%s: record status %s seq %u tag 0x%x, expected %s seq %u tag 0x%x", name,
                   status_name(records[0].status), records[0].seq, records[0].tag, status_name(expected), number,
                   desc.tag);
        }
        break;
      }
      case Cause::SOFT_RESET:
        bench.wait_for([&] { return (sw.status() & DHK_STATUS_BUSY_MASK) == 0; }, JOB_LIMIT, "end of the soft reset");
        check_marks(name, "once STATUS.BUSY falls");
        sw.forget_counts();
        TB_CHECK(sw.comp_count() == 0, "%s: COMP_COUNT not zero after the soft reset", name);
        break;
      case Cause::RST_N:
        sw.wait_sweep();
        check_marks(name, "once STATUS.SWEEP falls");
        sw.forget_counts();
        sw.configure();
        break;
      case Cause::FATAL: {
        // FATAL writes no record. The marks are looked for once dhk_seq has carried out the clear
        // program of the stop, and again once the soft reset that leaves FATAL has ended.
        bench.wait_for([&] { return (sw.status() & DHK_STATUS_FATAL_MASK) != 0; }, JOB_LIMIT, "FATAL");
        bench.wait_for([&] { return ctrl_done_cycles.size() > done_from; }, JOB_LIMIT, "clear program after FATAL");
        bench.tick();
        check_marks(name, "once the clear program of FATAL has ended");
        bench.mem->read_error_rule = nullptr;
        TB_CHECK(sw.comp_count() == count_before, "%s: a record was written in FATAL", name);
        TB_CHECK(bench.read(DHK_REG_IRQ_STATUS) == DHK_IRQ_FATAL_MASK, "%s: IRQ_STATUS not FATAL alone", name);
        bench.write_ok(DHK_REG_CTRL, DHK_CTRL_SOFT_RESET_MASK);
        bench.wait_for([&] { return (sw.status() & DHK_STATUS_BUSY_MASK) == 0; }, JOB_LIMIT, "soft reset out of FATAL");
        check_marks(name, "once the soft reset out of FATAL has ended");
        sw.forget_counts();
        sw.clear_irq();
        break;
      }
    }
    bench.mem->read_beat_rule = nullptr;
    bench.mem->read_error_rule = nullptr;

    // Placement against the reference run
    uint64_t s_first = ports.first(from, PortEvent::AR, desc.in_addr, desc.in_addr + uint32_t(dk_ek_offset(c.pset)));
    TB_CHECK(s_first && s_first - doorbell == prof.s_first, "%s: first read of s-hat at another cycle than in the "
             "reference run", name);
    if (c.cause == Cause::DMA_READ || c.cause == Cause::FATAL) {
      event = error_beats.size() > errors_from ? error_beats[errors_from] - doorbell : 0;
    } else if (c.cause == Cause::HASH_MISMATCH) {
      event = hash_cycles.size() > hash_from ? hash_cycles[hash_from] - doorbell : 0;
    }
    if (c.cause == Cause::DMA_READ && c.phase == Phase::STREAM_S) {
      TB_CHECK(event == prof.s_last, "%s: error beat at %lu, expected the last beat of s-hat at %lu", name,
               (unsigned long)event, (unsigned long)prof.s_last);
    } else if (c.cause == Cause::DMA_READ && c.phase == Phase::STREAM_HZ) {
      TB_CHECK(event == prof.hz_last, "%s: error beat at %lu, expected the last beat of H(ek) and z at %lu", name,
               (unsigned long)event, (unsigned long)prof.hz_last);
    } else {
      TB_CHECK(event >= lo && event <= hi, "%s: stop at cycle %lu of the job, outside the phase (%lu to %lu)", name,
               (unsigned long)event, (unsigned long)lo, (unsigned long)hi);
    }
    std::printf("%s: stop at cycle %lu of the job, phase %lu to %lu\n", name, (unsigned long)event,
                (unsigned long)lo, (unsigned long)hi);

    // The slot of a job stopped before its commit is left empty, and the next job runs normally
    settle();
    TB_CHECK((sw.slot_valid() >> IMPORT_SLOT & 1u) == 0 && stores.slot(IMPORT_SLOT).all_zero(),
             "%s: slot %d not zeroized and empty after the stop", name, IMPORT_SLOT);
    std::string next = name_text + " next job";
    import_ok_marked(c.pset, next.c_str(), nullptr);
  }
};

// CASE LIST
// HASH_MISMATCH arises only when the stored H(ek) is compared, as it is streamed after the load
// of H(ek) and z, so it has the one case in that stream at each size.
std::vector<StopCase> stop_matrix() {
  std::vector<StopCase> cases;
  for (int pset : {DHK_PSET_512, DHK_PSET_768, DHK_PSET_1024}) {
    cases.push_back({pset, true, Cause::ABORT, Phase::LOAD_S});
    for (Cause cause : {Cause::DMA_READ, Cause::ABORT, Cause::SOFT_RESET, Cause::FATAL, Cause::RST_N}) {
      for (Phase phase : {Phase::LOAD_S, Phase::STREAM_S, Phase::LOAD_HZ, Phase::STREAM_HZ}) {
        cases.push_back({pset, false, cause, phase});
      }
    }
    cases.push_back({pset, false, Cause::HASH_MISMATCH, Phase::STREAM_HZ});
  }
  return cases;
}

}  // namespace

TOP_TEST(top_scrub) {
  ScrubTest test(argc, argv);
  std::vector<StopCase> stops = select_cases(stop_matrix(), argc, argv);
  std::vector<std::string> names = {"import512", "import768", "import1024", "import768-zeroize",
                                    "import1024-soft_reset"};
  for (const StopCase& c : stops) names.push_back(c.name());
  test.bench.plan(names);
  test.start();
  test.import_only(DHK_PSET_512, 0x5C28, "import512");
  test.import_only(DHK_PSET_768, 0x5C29, "import768");
  test.import_only(DHK_PSET_1024, 0x5C2A, "import1024");
  test.import_zeroize();
  test.import_soft_reset();
  for (const StopCase& c : stops) test.run_stop(c);
  return test.bench.finish();
}
