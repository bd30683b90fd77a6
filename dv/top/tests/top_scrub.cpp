#include <cstdint>
#include <cstdio>
#include <cstring>
#include <string>
#include <vector>

#include "../top_bench.h"
#include "../top_jobs.h"
#include "../top_keys.h"
#include "../top_probe.h"
#include "../top_software.h"

namespace {

using namespace top;

constexpr uint64_t WATCHDOG = 400000;
constexpr uint64_t JOB_LIMIT = 60000;
constexpr int IMPORT_SLOT = 2;
constexpr size_t CHUNK = 4;  // z is searched for in 32-bit pieces, the narrowest word path

struct Hit {
  std::string where;
  size_t offset;
};

class ScrubTest {
 public:
  ScrubTest(int argc, char** argv)
      : bench("top_scrub", argc, argv, WATCHDOG), tb_checks(bench.tb_checks), sw(bench), jobs(bench, sw),
        signals(bench.context()) {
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
  }

  Bench bench;
  long& tb_checks;
  Software sw;
  Jobs jobs;
  Signals signals;
  std::string keyslot, dma, split;
  SignalRef field, word, reservoir, split_fifo, buffer, held, ram_out;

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
};

}  // namespace

TOP_TEST(top_scrub) {
  ScrubTest test(argc, argv);
  test.bench.plan({"import512", "import768", "import1024", "import768-zeroize", "import1024-soft_reset"});
  test.start();
  test.import_only(DHK_PSET_512, 0x5C28, "import512");
  test.import_only(DHK_PSET_768, 0x5C29, "import768");
  test.import_only(DHK_PSET_1024, 0x5C2A, "import1024");
  test.import_zeroize();
  test.import_soft_reset();
  return test.bench.finish();
}
