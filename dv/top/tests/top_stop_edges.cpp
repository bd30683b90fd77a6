#include <cstdint>
#include <cstdio>
#include <cstring>
#include <functional>
#include <string>
#include <vector>

#include "../top_bench.h"
#include "../top_jobs.h"
#include "../top_keys.h"
#include "../top_keyslot.h"
#include "../top_probe.h"
#include "../top_software.h"

namespace {

using namespace top;

constexpr uint64_t WATCHDOG = 1500000;
constexpr uint64_t JOB_LIMIT = 60000;
constexpr uint64_t DEST_KEYSLOT = 5;  // dma_dest_e of dhk_seq_pkg
constexpr uint64_t MODE_IDLE = 1;     // mode_e of dhk_seq
constexpr uint64_t MODE_RUN = 2;
constexpr uint64_t MODE_DRAIN = 3;
constexpr uint64_t HOLD_LEVEL = 11;  // residue buffer level held ahead of the H(ek) and z stream
constexpr int IMPORT_SLOT = 1;
constexpr int DECAPS_SLOT = 0;
constexpr int DRY_SLOT = 2;             // slot of the DECAPS whose READ_S meets the dry residues
constexpr uint64_t KS_READ_S = 12;      // ks_op_e of dhk_keyslot_pkg
constexpr uint64_t SECRET_PASS = 1;     // mode_e of dhk_keyslot_secret
constexpr long DRY_IMPORT_BEATS = 200;  // s beats of the IMPORT before the force
constexpr uint64_t LAST_WORD_AIM = 251;  // cycle after the READ_S command that takes the residues of coefficient 248
constexpr uint64_t KS_FILL_Z = 8;
constexpr uint64_t KS_KEY_OUT = 17;
constexpr int KEYGEN_SLOT = 3;
constexpr uint64_t ABORT_LIMIT = 30000;  // cycles from the abort to its record
constexpr uint32_t EK_INPUT = DK_AREA + 0x80000;
constexpr uint32_t C_OUTPUT = OUT_AREA + 0x8000;

bool any_set(const SignalRef& ref) {
  for (size_t i = 0; i < ref.bytes; ++i) {
    if (ref.data[i]) return true;
  }
  return false;
}

// RESIDUE FORCE
// The residue chunk bus of dhk_rng is forceable in the top-level build (dv/top/forceable.vlt).
// With every chunk at 0xFFF the sampler accepts nothing and each draw of three residues
// lowers the buffer level by three.
class ResidueForce {
 public:
  explicit ResidueForce(const Signals& signals) {
    scope = signals.outermost_scope({"i_alloc", "o_rand_mkeccak", "o_seed", "o_rng_underflow"});
    enable_ = signals.find(scope, "stream_chunks__VforceEn");
    value_ = signals.find(scope, "stream_chunks__VforceVal");
    level = signals.find(scope + ".u_residue", "count_r");
    underflow = signals.find(scope, "o_rng_underflow");
  }

  std::string scope;
  SignalRef level, underflow;

  bool found() const { return enable_.found() && value_.found() && level.found() && underflow.found(); }

  void reject(bool on) {
    fill(enable_, on);
    fill(value_, on);
  }

 private:
  static void fill(const SignalRef& ref, bool on) {
    uint8_t* data = const_cast<uint8_t*>(ref.data);
    std::memset(data, on ? 0xFF : 0x00, ref.bytes);
  }

  SignalRef enable_, value_;
};

class ReviewTest {
 public:
  ReviewTest(int argc, char** argv)
      : bench("top_stop_edges", argc, argv, WATCHDOG),
        tb_checks(bench.tb_checks),
        sw(bench),
        jobs(bench, sw),
        signals(bench.context()),
        force(signals),
        stores(signals) {
    std::string seq = signals.outermost_scope({"o_unit_en", "o_ring_hold", "o_rand_alloc", "o_sweep_busy"});
    dma_cmd_valid = signals.find(seq, "o_dma_cmd_valid");
    dma_dest = signals.find(seq, "o_dma_dest");
    mode = signals.find(seq, "mode_r");
    ks_pending = signals.find(seq, "ks_pending_r");
    key_store = signals.find(seq, "key_store");
    rand_keyslot = signals.find(force.scope, "o_rand_keyslot");
    ctrl = signals.find(seq, "i_ctrl_valid");
    std::string z = signals.outermost_scope({"i_read_start", "i_write_start", "i_pub_valid", "i_sh_valid", "o_z"});
    z_take = signals.find(z, "write_take");
    key_scope = signals.outermost_scope({"i_mem_start", "i_bus_start", "o_mem_valid", "o_mem", "o_kb_shares"});
    key_unmask_en = signals.find(key_scope, "mem_en_r");
    key_unmask_out = signals.find(key_scope + ".u_unmask", "x_r");
    key_shares = signals.find(key_scope, "key_r");
    std::string keyslot =
        signals.outermost_scope({"o_s_valid", "o_s", "i_key_valid", "i_key", "o_key_mem_valid", "o_key_mem"});
    key_mem_valid = signals.find(keyslot, "o_key_mem_valid");
    std::string hold = signals.outermost_scope({"i_key_valid", "i_key", "i_dma_done", "o_key"});
    held_key = signals.find(hold, "o_key");
    ks_cmd_valid = signals.find(keyslot, "i_cmd_valid");
    ks_cmd = signals.find(keyslot, "i_cmd");
    ks_s_valid = signals.find(keyslot, "o_s_valid");
    ks_s = signals.find(keyslot, "o_s");
    key_valid = signals.find(keyslot, "i_key_valid");
    secret_beat = signals.find(keyslot, "coef_to_secret");
    std::string secret = signals.outermost_scope({"i_pass_start", "i_write_start", "i_last_poly", "o_write_done"});
    secret_we = signals.find(secret, "ram_we");
    secret_data = signals.find(secret, "ram_wr_data");
    secret_mode = signals.find(secret, "mode_r");
    std::string host = signals.outermost_scope({"o_comp_req_valid", "i_comp_req_ready", "o_job_valid", "i_job_done"});
    comp_req_valid = signals.find(host, "o_comp_req_valid");
    comp_req_ready = signals.find(host, "i_comp_req_ready");
    bench.monitors.push_back([this] { watch(); });
    bench.monitors.push_back([this] { watch_dry(); });
  }

  Bench bench;
  long& tb_checks;
  Software sw;
  Jobs jobs;
  Signals signals;
  ResidueForce force;
  KeyslotImage stores;
  SignalRef dma_cmd_valid, dma_dest, mode, ctrl, z_take, ks_pending, rand_keyslot, key_store;
  SignalRef ks_cmd_valid, ks_cmd, ks_s_valid, ks_s, secret_beat, secret_we, secret_data, secret_mode;
  std::string key_scope;
  SignalRef key_unmask_en, key_unmask_out, key_mem_valid, held_key, key_shares, key_valid;
  SignalRef comp_req_valid, comp_req_ready;
  ModelKey decaps_key;

  // OBSERVATIONS
  uint64_t job_start = 0;  // the sequencer enters MODE_RUN
  uint64_t stop_cycle = 0;  // the sequencer leaves MODE_RUN for MODE_DRAIN
  uint64_t ctrl_rise = 0;
  uint64_t unmask_cycle = 0;  // first cycle of the K unmask enable in the job
  uint64_t take_cycle = 0;    // record request taken by dhk_dma
  uint64_t watched_op = 0;    // ks_op_e whose first command in the job is timed
  uint64_t watched_cycle = 0;
  uint64_t store_cycle = 0;   // DMA_STORE_K command
  uint64_t key_cycle = 0;     // K shares on i_key of dhk_keyslot
  bool key_in_zeroize = false;  // a zeroize ran in the cycle of key_cycle
  bool watch_key_register = false;
  uint64_t held_cycle = 0;    // first cycle with shares in the key register
  uint64_t k_aw_cycle = 0;    // AW of the K burst
  uint32_t k_addr = 0;
  uint64_t mode_before = MODE_IDLE;
  bool ctrl_before = false;

  // FORCE SCHEDULE
  enum class Stage { OFF, WAIT_READ, HOLD, DRAIN };
  Stage stage = Stage::OFF;
  uint32_t hz_addr = 0;
  uint64_t read_cycle = 0;
  uint64_t stream_cycle = 0;
  uint64_t underflow_cycle = 0;
  std::vector<uint64_t> z_words;

  void watch() {
    if (!bench.top->i_rst_n) return;
    uint64_t now = mode.value();
    if (mode_before == MODE_IDLE && now == MODE_RUN) job_start = bench.cycle;
    if (mode_before == MODE_RUN && now == MODE_DRAIN) stop_cycle = bench.cycle;
    mode_before = now;
    bool request = ctrl.value() != 0;
    if (request && !ctrl_before) ctrl_rise = bench.cycle;
    ctrl_before = request;
    if (!unmask_cycle && key_unmask_en.value()) unmask_cycle = bench.cycle;
    if (comp_req_valid.value() && comp_req_ready.value()) take_cycle = bench.cycle;
    if (!store_cycle && key_store.value()) store_cycle = bench.cycle;
    if (!key_cycle && key_valid.value()) {
      key_cycle = bench.cycle;
      key_in_zeroize = stores.zeroize_busy();
    }
    if (watch_key_register && !held_cycle && any_set(key_shares)) held_cycle = bench.cycle;
    if (k_addr && !k_aw_cycle && bench.top->o_axi_awvalid && bench.top->i_axi_awready &&
        bench.top->o_axi_awaddr == k_addr)
      k_aw_cycle = bench.cycle;
    if (watched_op && !watched_cycle && ks_cmd_valid.value() && (ks_cmd.value() >> 24 & 0x1F) == watched_op)
      watched_cycle = bench.cycle;

    if (stage == Stage::OFF) return;
    if (!underflow_cycle && force.underflow.value()) underflow_cycle = bench.cycle;
    if (z_take.value()) z_words.push_back(bench.cycle);
    switch (stage) {
      case Stage::WAIT_READ:
        if (bench.top->o_axi_arvalid && bench.top->i_axi_arready && bench.top->o_axi_araddr == hz_addr) {
          read_cycle = bench.cycle;
          stage = Stage::HOLD;
        }
        break;
      case Stage::HOLD:
        force.reject(force.level.value() > HOLD_LEVEL);
        if (dma_cmd_valid.value() && dma_dest.value() == DEST_KEYSLOT) {
          stream_cycle = bench.cycle;
          force.reject(true);
          stage = Stage::DRAIN;
        }
        break;
      default:
        break;
    }
  }

  // DRY DRAW PROBE
  // Counts what the secret store writes and streams around the force. A write or an s beat
  // counts as dry when o_rng_underflow is high in its cycle, for a beat also in the cycle before,
  // because the beat leaves the refresh a cycle after its residues.
  enum class DryTrigger { OFF, SECRET_BEATS, READ_S, READ_S_LAST_WORD };
  DryTrigger dry_trigger = DryTrigger::OFF;
  bool dry_forced = false;
  long dry_beats = 0;
  uint64_t dry_force_cycle = 0;
  int dry_passes = 0;        // READ_S passes of the job before the one the force is aimed at
  int read_s_seen = 0;
  uint64_t read_s_cycle = 0;  // command of the pass the force is aimed at
  uint64_t dry_flag_cycle = 0;
  bool dry_flag_in_pass = false;
  bool flag_before = false;
  long fresh_writes = 0;  // non-zero secret RAM writes ahead of the flag
  long dry_writes = 0;    // non-zero secret RAM writes with the flag high
  long fresh_shares = 0;  // non-zero s beats ahead of the flag
  long dry_shares = 0;    // non-zero s beats after the flag

  void clear_dry() {
    dry_forced = false;
    dry_beats = 0;
    read_s_seen = 0;
    read_s_cycle = 0;
    dry_force_cycle = dry_flag_cycle = 0;
    dry_flag_in_pass = flag_before = false;
    fresh_writes = dry_writes = fresh_shares = dry_shares = 0;
  }

  void watch_dry() {
    if (!bench.top->i_rst_n || dry_trigger == DryTrigger::OFF) return;
    bool flag = force.underflow.value() != 0;
    if (!dry_forced) {
      bool start = false;
      if (dry_trigger == DryTrigger::SECRET_BEATS) {
        if (secret_beat.value()) ++dry_beats;
        start = dry_beats >= DRY_IMPORT_BEATS;
      } else if (dry_trigger == DryTrigger::READ_S) {
        start = ks_cmd_valid.value() && (ks_cmd.value() >> 24 & 0x1F) == KS_READ_S;
      } else {
        if (ks_cmd_valid.value() && (ks_cmd.value() >> 24 & 0x1F) == KS_READ_S && read_s_seen++ == dry_passes)
          read_s_cycle = bench.cycle;
        // With every chunk rejected the buffer gives up three residues a cycle, so the force
        // starts once what is left runs dry in the middle of the last word of the pass
        start = read_s_cycle && bench.cycle + force.level.value() / 3 >= read_s_cycle + LAST_WORD_AIM;
      }
      if (start) {
        force.reject(true);
        dry_forced = true;
        dry_force_cycle = bench.cycle;
      }
    }
    if (flag && !dry_flag_cycle) {
      dry_flag_cycle = bench.cycle;
      dry_flag_in_pass = secret_mode.value() == SECRET_PASS;
    }
    if (secret_we.value() && any_set(secret_data)) ++(flag ? dry_writes : fresh_writes);
    if (ks_s_valid.value() && any_set(ks_s)) ++(flag && flag_before ? dry_shares : fresh_shares);
    flag_before = flag;
  }

  void clear_observations() {
    job_start = stop_cycle = ctrl_rise = unmask_cycle = take_cycle = watched_cycle = store_cycle = k_aw_cycle = key_cycle = 0;
    held_cycle = 0;
    key_in_zeroize = false;
  }

  void settle() {
    bench.wait_for([&] { return (sw.status() & DHK_STATUS_BUSY_MASK) == 0 && mode.value() == MODE_IDLE; }, 20000,
                   "engine idle");
  }

  void start() {
    bench.begin_case("sweep");
    force.reject(false);
    sw.power_up_and_configure();
    TB_CHECK(force.found(), "forceable residue chunk bus, count_r or o_rng_underflow of dhk_rng not found ('%s')",
             force.scope.c_str());
    TB_CHECK(dma_cmd_valid.found() && dma_dest.found() && mode.found() && ctrl.found() && ks_pending.found() &&
                 rand_keyslot.found() && key_store.found(),
             "o_dma_cmd_valid, o_dma_dest, mode_r, i_ctrl_valid, ks_pending_r, key_store of dhk_seq or o_rand_keyslot of "
             "dhk_rng not found");
    TB_CHECK(z_take.found(), "write_take of the keyslot z store not found");
    TB_CHECK(key_unmask_en.found() && key_unmask_out.found() && key_mem_valid.found() && held_key.found() &&
                 key_shares.found() && key_valid.found(),
             "K unmask enable, output or key register of the keyslot ('%s'), i_key_valid, o_key_mem_valid or the K "
             "hold of dhk_top not found",
             key_scope.c_str());
    TB_CHECK(stores.found(), "keyslot stores not found among the public signals");
    TB_CHECK(ks_cmd_valid.found() && ks_cmd.found() && ks_s_valid.found() && ks_s.found() && secret_beat.found(),
             "i_cmd_valid, i_cmd, o_s_valid, o_s or coef_to_secret of dhk_keyslot not found");
    TB_CHECK(secret_we.found() && secret_data.found() && secret_mode.found(),
             "ram_we, ram_wr_data or mode_r of the keyslot secret store not found");
    decaps_key = model_key(DHK_PSET_512, 0x5EE8);
    jobs.import_ok(DHK_PSET_512, DECAPS_SLOT, decaps_key.pair.dk);
  }

  // RNG_UNDERFLOW IN THE H(EK) AND Z STREAM OF AN IMPORT
  // The IMPORT reads H(ek) and z from memory, then streams them to the keyslot in one step. The
  // force keeps the residue buffer low while that read waits on memory, so that the residues run
  // dry a few cycles after the stream command, after the last barrier ahead of the stream and
  // before its end. The dk is valid, so the residue failure is the only error of the job. The
  // stop comes at the end of the stream step, when the draw window of the keyslot closes, and
  // the z words that are still on their way must not enter the z refresh under its last draw.
  // The fresh-draw rule (dv/sva/dhk_draw_rule.sv) checks the refresh in every cycle.
  void underflow_in_hz_stream() {
    const int pset = DHK_PSET_768;
    bench.begin_case("rng_underflow-import768-hz");
    ModelKey key = model_key(pset, 0x5EE7);
    Descriptor desc;
    desc.opcode = DHK_OP_IMPORT;
    desc.pset = uint32_t(pset);
    desc.slot = IMPORT_SLOT;
    desc.policy = DHK_POLICY_MEMORY;
    desc.tag = jobs.next_tag();
    desc.in_addr = DK_AREA;
    bench.mem->write_bytes(desc.in_addr, key.pair.dk);
    hz_addr = desc.in_addr + uint32_t(dk_hash_offset(pset));
    clear_observations();
    read_cycle = stream_cycle = underflow_cycle = 0;
    z_words.clear();
    stage = Stage::WAIT_READ;

    JobResult result = sw.run(desc, JOB_LIMIT);
    stage = Stage::OFF;
    force.reject(false);

    std::printf("rng_underflow-import768-hz: H(ek) and z read at cycle %lu, stream command at %lu, o_rng_underflow "
                "at %lu, stop at %lu, interrupt at %lu\n",
                (unsigned long)read_cycle, (unsigned long)stream_cycle, (unsigned long)underflow_cycle,
                (unsigned long)stop_cycle, (unsigned long)result.irq_cycle);
    std::string words;
    for (uint64_t cycle : z_words) words += " " + std::to_string(cycle);
    std::printf("rng_underflow-import768-hz: z words into the refresh at cycles%s\n", words.c_str());
    TB_CHECK(read_cycle && stream_cycle, "the H(ek) and z read or its stream command was not seen");
    TB_CHECK(underflow_cycle > stream_cycle,
             "o_rng_underflow rose at cycle %lu, not after the stream command at %lu, so the case misses its stop",
             (unsigned long)underflow_cycle, (unsigned long)stream_cycle);
    TB_CHECK(result.completed && result.record.status == DHK_ST_RNG_UNDERFLOW, "IMPORT status %s, expected %s",
             status_name(result.record.status), status_name(DHK_ST_RNG_UNDERFLOW));
    TB_CHECK((sw.slot_valid() & (1u << IMPORT_SLOT)) == 0, "slot %d valid after the failed IMPORT", IMPORT_SLOT);
    settle();
  }

  // RNG_UNDERFLOW IN THE S STREAM OF AN IMPORT
  // The residues run dry while the secret store masks the s coefficients of the dk. No s-hat
  // word may be written under zero residues, where it would enter the RAM as (s, 0, 0). The job
  // ends RNG_UNDERFLOW and its target is left zeroized and empty.
  void underflow_in_import_s() {
    const int pset = DHK_PSET_768;
    bench.begin_case("rng_underflow-import768-s");
    ModelKey key = model_key(pset, 0x5EE9);
    std::array<SlotImage, 4> before = stores.all();
    Descriptor desc;
    desc.opcode = DHK_OP_IMPORT;
    desc.pset = uint32_t(pset);
    desc.slot = IMPORT_SLOT;
    desc.policy = DHK_POLICY_MEMORY;
    desc.tag = jobs.next_tag();
    desc.in_addr = DK_AREA;
    bench.mem->write_bytes(desc.in_addr, key.pair.dk);
    clear_dry();
    dry_trigger = DryTrigger::SECRET_BEATS;

    JobResult result = sw.run(desc, JOB_LIMIT);
    dry_trigger = DryTrigger::OFF;
    force.reject(false);
    settle();
    bench.wait_for([&] { return !stores.zeroize_busy(); }, 5000, "end of the zeroize");

    std::printf("rng_underflow-import768-s: force after %ld s beats at cycle %lu, o_rng_underflow at %lu, "
                "non-zero s-hat writes %ld before and %ld under the flag\n",
                dry_beats, (unsigned long)dry_force_cycle, (unsigned long)dry_flag_cycle, fresh_writes, dry_writes);
    TB_CHECK(dry_forced && dry_flag_cycle > dry_force_cycle, "the force or o_rng_underflow was not seen");
    TB_CHECK(fresh_writes > 0, "no s-hat word was written ahead of the flag, so the case misses the s stream");
    TB_CHECK(dry_writes == 0, "%ld non-zero s-hat words written under dry residues", dry_writes);
    TB_CHECK(result.completed && result.record.status == DHK_ST_RNG_UNDERFLOW, "IMPORT status %s, expected %s",
             status_name(result.record.status), status_name(DHK_ST_RNG_UNDERFLOW));
    std::array<SlotImage, 4> after = stores.all();
    TB_CHECK(after[IMPORT_SLOT].all_zero() && !after[IMPORT_SLOT].valid, "slot %d after the failed IMPORT: %s",
             IMPORT_SLOT, after[IMPORT_SLOT].census().c_str());
    for (int s = 0; s < 4; ++s) {
      if (s == IMPORT_SLOT) continue;
      std::string why = slot_same(before[size_t(s)], after[size_t(s)], false);
      TB_CHECK(why.empty(), "slot %d changed by the failed IMPORT: %s", s, why.c_str());
    }
  }

  // RNG_UNDERFLOW IN THE READ_S OF A DECAPS
  // The residues run dry in the first s-hat pass of a DECAPS. From then on no refreshed word
  // may be written back and no s beat may carry a share. The pass has zeroed words it cannot
  // write back, so the slot must end empty and zeroized, and the job ends RNG_UNDERFLOW with no
  // K. A new IMPORT of the key must then decapsulate against the model.
  void underflow_in_read_s() {
    const int pset = DHK_PSET_768;
    bench.begin_case("rng_underflow-decaps768-read_s");
    ModelKey key = model_key(pset, 0x5EEA);
    jobs.import_ok(pset, DRY_SLOT, key.pair.dk);
    settle();
    std::array<SlotImage, 4> before = stores.all();
    Bytes m = random_bytes(jobs.rng(), 32);
    dhk::EncapsResult encapsulated = dhk::mlkem_encaps(pset, key.pair.ek, m.data());
    clear_dry();
    dry_trigger = DryTrigger::READ_S;

    jobs.decaps(pset, DRY_SLOT, encapsulated.c, encapsulated.K, DHK_ST_RNG_UNDERFLOW, "rng_underflow-decaps768-read_s");
    dry_trigger = DryTrigger::OFF;
    force.reject(false);
    settle();
    bench.wait_for([&] { return !stores.zeroize_busy(); }, 5000, "end of the zeroize");

    std::printf("rng_underflow-decaps768-read_s: force at the READ_S command in cycle %lu, o_rng_underflow at %lu "
                "(%s a pass), non-zero s-hat writes %ld before and %ld under the flag, non-zero s beats %ld before "
                "and %ld after it\n",
                (unsigned long)dry_force_cycle, (unsigned long)dry_flag_cycle, dry_flag_in_pass ? "inside" : "outside",
                fresh_writes, dry_writes, fresh_shares, dry_shares);
    TB_CHECK(dry_forced && dry_flag_cycle > dry_force_cycle, "the force or o_rng_underflow was not seen");
    TB_CHECK(dry_flag_in_pass, "o_rng_underflow rose outside an s-hat pass, so the case misses the READ_S");
    TB_CHECK(fresh_shares > 0, "no s beat left ahead of the flag");
    TB_CHECK(dry_writes == 0, "%ld non-zero s-hat words written back under dry residues", dry_writes);
    TB_CHECK(dry_shares == 0, "%ld s beats carried shares after the residues ran dry", dry_shares);
    std::array<SlotImage, 4> after = stores.all();
    TB_CHECK(after[DRY_SLOT].all_zero() && !after[DRY_SLOT].valid, "slot %d after the dry READ_S: %s", DRY_SLOT,
             after[DRY_SLOT].census().c_str());
    TB_CHECK((sw.slot_valid() & (1u << DRY_SLOT)) == 0, "STATUS.SLOT_VALID bit %d set after the dry READ_S",
             DRY_SLOT);
    for (int s = 0; s < 4; ++s) {
      if (s == DRY_SLOT) continue;
      std::string why = slot_same(before[size_t(s)], after[size_t(s)], false);
      TB_CHECK(why.empty(), "slot %d changed by the failed DECAPS: %s", s, why.c_str());
    }

    jobs.import_ok(pset, DRY_SLOT, key.pair.dk);
    jobs.decaps_fresh(pset, DRY_SLOT, key, "DECAPS after the dry READ_S");
  }

  // ABORT DURING THE K UNMASK OF A DECAPS
  // A clean DECAPS gives the cycle, counted from the job's start, in which the unmask point of
  // dhk_keyslot is enabled for K. The same job is then aborted so that the request reaches
  // dhk_seq one cycle later, while the unmask is under way. The interface specification
  // clears the working state of an aborted job, so once the engine is idle again neither the
  // unmask output nor the K hold in front of dhk_dma may keep K, and no K is written.
  Descriptor decaps_job(uint32_t key_addr) {
    Bytes m = random_bytes(jobs.rng(), 32);
    dhk::EncapsResult encapsulated = dhk::mlkem_encaps(DHK_PSET_512, decaps_key.pair.ek, m.data());
    Descriptor desc;
    desc.opcode = DHK_OP_DECAPS;
    desc.pset = DHK_PSET_512;
    desc.slot = DECAPS_SLOT;
    desc.policy = DHK_POLICY_MEMORY;
    desc.tag = jobs.next_tag();
    desc.in_addr = CT_AREA;
    desc.key_addr = key_addr;
    bench.mem->write_bytes(desc.in_addr, encapsulated.c);
    bench.mem->write_bytes(desc.key_addr, Bytes(32, 0x5A));
    expected_k = encapsulated.K;
    return desc;
  }

  Bytes expected_k;

  void abort_in_key_unmask() {
    bench.begin_case("decaps512-abort-key_unmask");

    // Write latency of CTRL, from the call to i_ctrl_valid at dhk_seq, with no job taken
    clear_observations();
    uint64_t call = bench.cycle;
    bench.write_ok(DHK_REG_CTRL, DHK_CTRL_ABORT_MASK);
    bench.wait_for([&] { return ctrl_rise != 0; }, 1000, "abort request at dhk_seq");
    uint64_t latency = ctrl_rise - call;
    settle();

    clear_observations();
    Descriptor clean = decaps_job(K_AREA);
    JobResult result = sw.run(clean, JOB_LIMIT);
    TB_CHECK(result.completed && result.record.status == DHK_ST_OK, "clean DECAPS status %s",
             status_name(result.record.status));
    TB_CHECK(bench.mem->read_bytes(K_AREA, 32) == expected_k, "clean DECAPS: K differs from the model");
    TB_CHECK(job_start && unmask_cycle > job_start, "clean DECAPS: no K unmask seen");
    uint64_t unmask_at = unmask_cycle - job_start;
    settle();

    clear_observations();
    Descriptor aborted = decaps_job(K_AREA + 0x100);
    bench.mem->clear_written();
    sw.post(aborted);
    sw.doorbell();
    bench.wait_for([&] { return job_start != 0; }, 5000, "start of the DECAPS");
    uint64_t aim = job_start + unmask_at + 1;
    TB_CHECK(aim > bench.cycle + latency, "the K unmask comes too early to aim the abort at it");
    if (aim > bench.cycle + latency) bench.ticks(aim - latency - bench.cycle);
    bench.write_ok(DHK_REG_CTRL, DHK_CTRL_ABORT_MASK);
    bool ended = sw.wait_irq(JOB_LIMIT, "interrupt after the aborted DECAPS");
    std::vector<Record> records = sw.collect();
    sw.clear_irq();
    settle();

    std::printf("decaps512-abort-key_unmask: K unmask at cycle %lu of the job, abort request at %lu (aimed %lu), "
                "stop at %lu\n",
                (unsigned long)unmask_at, (unsigned long)(ctrl_rise ? ctrl_rise - job_start : 0),
                (unsigned long)(aim - job_start), (unsigned long)(stop_cycle ? stop_cycle - job_start : 0));
    TB_CHECK(ctrl_rise == aim, "abort request at cycle %lu of the job, aimed at %lu",
             (unsigned long)(ctrl_rise - job_start), (unsigned long)(aim - job_start));
    TB_CHECK(ended && records.size() == 1 && records.front().status == DHK_ST_ABORTED,
             "aborted DECAPS: %zu records, status %s", records.size(),
             records.empty() ? "none" : status_name(records.front().status));
    TB_CHECK(bench.mem->written_in(aborted.key_addr, 32) == 0, "K written under ABORTED");
    TB_CHECK(!any_set(key_unmask_out), "the K unmask output of dhk_keyslot is not zero after the aborted job");
    TB_CHECK(key_mem_valid.value() == 0, "o_key_mem_valid of dhk_keyslot is high after the aborted job");
    TB_CHECK(!any_set(held_key), "the K hold in front of dhk_dma is not zero after the aborted job");

    // The slot is kept, so a DECAPS after the abort still matches the model
    clear_observations();
    jobs.decaps_fresh(DHK_PSET_512, DECAPS_SLOT, decaps_key, "DECAPS after the abort");
  }

  // RNG_UNDERFLOW IN THE LAST WORD OF A SLOT
  // The force starts late in the READ_S pass of the last polynomial of a DECAPS-768, so that
  // the residues run dry inside its last word. The words ahead of it are written back, and from
  // the flag on nothing is written or streamed with a share. The slot still ends empty.
  void underflow_in_last_word() {
    const int pset = DHK_PSET_768;
    bench.begin_case("rng_underflow-decaps768-last_word");
    ModelKey key = model_key(pset, 0x5EEE);
    jobs.import_ok(pset, DRY_SLOT, key.pair.dk);
    settle();
    Bytes m = random_bytes(jobs.rng(), 32);
    dhk::EncapsResult encapsulated = dhk::mlkem_encaps(pset, key.pair.ek, m.data());
    clear_dry();
    dry_passes = 2;
    dry_trigger = DryTrigger::READ_S_LAST_WORD;

    jobs.decaps(pset, DRY_SLOT, encapsulated.c, encapsulated.K, DHK_ST_RNG_UNDERFLOW, "rng_underflow-decaps768-last_word");
    dry_trigger = DryTrigger::OFF;
    force.reject(false);
    settle();
    bench.wait_for([&] { return !stores.zeroize_busy(); }, 5000, "end of the zeroize");

    // Coefficient n of a pass takes its residues 3 + n cycles after the command
    long coefficient = dry_flag_cycle && read_s_cycle ? long(dry_flag_cycle - read_s_cycle) - 3 : -1;
    std::printf("rng_underflow-decaps768-last_word: third READ_S at cycle %lu, force at %lu, o_rng_underflow at %lu "
                "(coefficient %ld, %s a pass), non-zero s-hat writes %ld before and %ld under the flag, non-zero s "
                "beats %ld before and %ld after it\n",
                (unsigned long)read_s_cycle, (unsigned long)dry_force_cycle, (unsigned long)dry_flag_cycle, coefficient,
                dry_flag_in_pass ? "inside" : "outside", fresh_writes, dry_writes, fresh_shares, dry_shares);
    TB_CHECK(dry_forced && dry_flag_in_pass && coefficient >= 240 && coefficient <= 255,
             "o_rng_underflow at coefficient %ld of the last pass, not in its last word", coefficient);
    TB_CHECK(dry_writes == 0, "%ld non-zero s-hat words written back under dry residues", dry_writes);
    TB_CHECK(dry_shares == 0, "%ld s beats carried shares after the residues ran dry", dry_shares);
    std::array<SlotImage, 4> after = stores.all();
    TB_CHECK(after[DRY_SLOT].all_zero() && !after[DRY_SLOT].valid, "slot %d after the dry last word: %s", DRY_SLOT,
             after[DRY_SLOT].census().c_str());
  }

  // BACK-TO-BACK JOBS ON ONE SLOT
  // Both descriptors are posted with one doorbell, so the second job starts its checks right
  // after the record of the first.
  std::vector<Record> run_pair(const Descriptor& first, const Descriptor& second, const char* what) {
    sw.post(first);
    sw.post(second);
    sw.doorbell();
    std::vector<Record> records;
    while (records.size() < 2) {
      if (!sw.wait_irq(JOB_LIMIT, what)) break;
      std::vector<Record> more = sw.collect();
      sw.clear_irq();
      records.insert(records.end(), more.begin(), more.end());
    }
    return records;
  }

  // A DECAPS whose first READ_S meets dry residues empties its slot. A ZEROIZE of the same slot
  // queued behind it reports OK, and a DECAPS after that gets SLOT_EMPTY.
  void zeroize_after_dry_decaps() {
    const int pset = DHK_PSET_768;
    bench.begin_case("decaps768-dry-then-zeroize");
    ModelKey key = model_key(pset, 0x5EEB);
    jobs.import_ok(pset, DRY_SLOT, key.pair.dk);
    settle();
    std::array<SlotImage, 4> before = stores.all();
    Bytes m = random_bytes(jobs.rng(), 32);
    dhk::EncapsResult encapsulated = dhk::mlkem_encaps(pset, key.pair.ek, m.data());
    Descriptor decaps;
    decaps.opcode = DHK_OP_DECAPS;
    decaps.pset = uint32_t(pset);
    decaps.slot = DRY_SLOT;
    decaps.tag = jobs.next_tag();
    decaps.in_addr = CT_AREA;
    decaps.key_addr = K_AREA + 0x300;
    bench.mem->write_bytes(decaps.in_addr, encapsulated.c);
    bench.mem->clear_written();
    Descriptor zeroize;
    zeroize.opcode = DHK_OP_ZEROIZE;
    zeroize.pset = uint32_t(pset);
    zeroize.slot = DRY_SLOT;
    zeroize.tag = jobs.next_tag();
    clear_dry();
    dry_trigger = DryTrigger::READ_S;

    std::vector<Record> records = run_pair(decaps, zeroize, "records of the DECAPS and the ZEROIZE");
    dry_trigger = DryTrigger::OFF;
    force.reject(false);
    settle();
    bench.wait_for([&] { return !stores.zeroize_busy(); }, 5000, "end of the zeroize");

    TB_CHECK(dry_forced && dry_flag_in_pass, "o_rng_underflow did not rise inside an s-hat pass");
    TB_CHECK(records.size() == 2 && records[0].status == DHK_ST_RNG_UNDERFLOW && records[1].status == DHK_ST_OK &&
                 records[1].opcode == DHK_OP_ZEROIZE,
             "%zu records, statuses %s and %s", records.size(), records.empty() ? "none" : status_name(records[0].status),
             records.size() < 2 ? "none" : status_name(records[1].status));
    TB_CHECK(bench.mem->written_in(decaps.key_addr, 32) == 0, "K written by the dry DECAPS");
    std::array<SlotImage, 4> after = stores.all();
    TB_CHECK(after[DRY_SLOT].all_zero() && !after[DRY_SLOT].valid, "slot %d after the ZEROIZE: %s", DRY_SLOT,
             after[DRY_SLOT].census().c_str());
    for (int s = 0; s < 4; ++s) {
      if (s == DRY_SLOT) continue;
      std::string why = slot_same(before[size_t(s)], after[size_t(s)], false);
      TB_CHECK(why.empty(), "slot %d changed by the DECAPS and the ZEROIZE: %s", s, why.c_str());
    }
    jobs.decaps(pset, DRY_SLOT, encapsulated.c, encapsulated.K, DHK_ST_SLOT_EMPTY, "DECAPS after the ZEROIZE");
  }

  // An IMPORT with a wrong H(ek) over a slot that holds a key, and a DECAPS of that slot queued
  // behind it. The IMPORT reports HASH_MISMATCH and leaves the slot empty, so the DECAPS gets
  // SLOT_EMPTY and writes no K.
  void decaps_after_failed_import() {
    const int pset = DHK_PSET_512;
    bench.begin_case("import512-hash_mismatch-then-decaps");
    ModelKey old_key = model_key(pset, 0x5EEC);
    jobs.import_ok(pset, IMPORT_SLOT, old_key.pair.dk);
    settle();
    ModelKey new_key = model_key(pset, 0x5EED);
    Bytes dk = new_key.pair.dk;
    dk[dk_hash_offset(pset) + 5] ^= 0x40;
    Descriptor import;
    import.opcode = DHK_OP_IMPORT;
    import.pset = uint32_t(pset);
    import.slot = IMPORT_SLOT;
    import.policy = DHK_POLICY_MEMORY;
    import.tag = jobs.next_tag();
    import.in_addr = DK_AREA;
    bench.mem->write_bytes(import.in_addr, dk);
    Bytes m = random_bytes(jobs.rng(), 32);
    dhk::EncapsResult encapsulated = dhk::mlkem_encaps(pset, old_key.pair.ek, m.data());
    Descriptor decaps;
    decaps.opcode = DHK_OP_DECAPS;
    decaps.pset = uint32_t(pset);
    decaps.slot = IMPORT_SLOT;
    decaps.tag = jobs.next_tag();
    decaps.in_addr = CT_AREA;
    decaps.key_addr = K_AREA + 0x400;
    bench.mem->write_bytes(decaps.in_addr, encapsulated.c);
    bench.mem->clear_written();

    std::vector<Record> records = run_pair(import, decaps, "records of the IMPORT and the DECAPS");
    settle();
    bench.wait_for([&] { return !stores.zeroize_busy(); }, 5000, "end of the zeroize");
    TB_CHECK(records.size() == 2 && records[0].status == DHK_ST_HASH_MISMATCH && records[1].status == DHK_ST_SLOT_EMPTY,
             "%zu records, statuses %s and %s", records.size(), records.empty() ? "none" : status_name(records[0].status),
             records.size() < 2 ? "none" : status_name(records[1].status));
    TB_CHECK(bench.mem->written_in(decaps.key_addr, 32) == 0, "K written by the DECAPS of the emptied slot");
    std::array<SlotImage, 4> after = stores.all();
    TB_CHECK(after[IMPORT_SLOT].all_zero() && !after[IMPORT_SLOT].valid, "slot %d after the failed IMPORT: %s",
             IMPORT_SLOT, after[IMPORT_SLOT].census().c_str());
  }

  // ABORT AHEAD OF THE K BURST
  // DMA_STORE_K is issued in the last step of a DECAPS, where dhk_seq no longer stops for a
  // request. The abort is aimed so that the request reaches dhk_seq in the issue cycle of the
  // command, which puts the accepted CTRL write a few cycles ahead of the K burst. An abort that
  // takes effect before the K burst has started must leave K unwritten.
  void abort_ahead_of_k_burst() {
    bench.begin_case("decaps512-abort-store_k");

    clear_observations();
    uint64_t call = bench.cycle;
    bench.write_ok(DHK_REG_CTRL, DHK_CTRL_ABORT_MASK);
    bench.wait_for([&] { return ctrl_rise != 0; }, 1000, "abort request at dhk_seq");
    uint64_t latency = ctrl_rise - call;
    uint64_t accept_latency = ctrl_rise - bench.write_accept_cycle;
    settle();

    clear_observations();
    Descriptor clean = decaps_job(K_AREA + 0x500);
    k_addr = clean.key_addr;
    JobResult result = sw.run(clean, JOB_LIMIT);
    TB_CHECK(result.completed && result.record.status == DHK_ST_OK, "clean DECAPS status %s",
             status_name(result.record.status));
    TB_CHECK(job_start && store_cycle > job_start && k_aw_cycle > store_cycle,
             "clean DECAPS: DMA_STORE_K or the K burst not seen");
    uint64_t store_at = store_cycle - job_start;
    uint64_t burst_at = k_aw_cycle - job_start;
    settle();

    clear_observations();
    Descriptor aborted = decaps_job(K_AREA + 0x600);
    k_addr = aborted.key_addr;
    bench.mem->clear_written();
    sw.post(aborted);
    sw.doorbell();
    bench.wait_for([&] { return job_start != 0; }, 5000, "start of the DECAPS");
    uint64_t aim = job_start + store_at;
    if (aim > bench.cycle + latency) bench.ticks(aim - latency - bench.cycle);
    bench.write_ok(DHK_REG_CTRL, DHK_CTRL_ABORT_MASK);
    uint64_t accepted = bench.write_accept_cycle;
    bool ended = sw.wait_irq(JOB_LIMIT, "interrupt after the aborted DECAPS");
    std::vector<Record> records = sw.collect();
    sw.clear_irq();
    settle();
    k_addr = 0;

    std::printf("decaps512-abort-store_k: CTRL write to request %lu cycles, DMA_STORE_K at cycle %lu and K burst at "
                "%lu of the clean job; abort accepted at %lu, request at %lu, DMA_STORE_K at %lu, K burst at %lu\n",
                (unsigned long)accept_latency, (unsigned long)store_at, (unsigned long)burst_at,
                (unsigned long)(accepted - job_start), (unsigned long)(ctrl_rise - job_start),
                (unsigned long)(store_cycle ? store_cycle - job_start : 0),
                (unsigned long)(k_aw_cycle ? k_aw_cycle - job_start : 0));
    TB_CHECK(ctrl_rise == aim, "abort request at cycle %lu of the job, aimed at %lu",
             (unsigned long)(ctrl_rise - job_start), (unsigned long)(aim - job_start));
    TB_CHECK(ended && records.size() == 1 && records.front().status == DHK_ST_ABORTED,
             "aborted DECAPS: %zu records, status %s", records.size(),
             records.empty() ? "none" : status_name(records.front().status));
    size_t written = bench.mem->written_in(aborted.key_addr, 32);
    TB_CHECK(written == 0 || (k_aw_cycle && k_aw_cycle <= accepted),
             "%zu bytes of K written by a burst at cycle %lu of the job, after the abort took effect at %lu", written,
             (unsigned long)(k_aw_cycle - job_start), (unsigned long)(accepted - job_start));
  }

  // ABORT BETWEEN SELECT AND K
  // dhk_pams gives the selected K shares 47 cycles after its SELECT, in the cycle of a KS_NOP
  // that opens the keyslot enable, and the KS_NOP step is a barrier. An abort between the two
  // stops the job at that barrier while dhk_pams runs on. Its zeroize mask names another slot,
  // so the keyslot clock runs while the zeroize lasts. Once the ABORTED job is over, no share
  // of K may be left in the key register of dhk_keyslot.
  void abort_before_selected_key() {
    bench.begin_case("decaps512-abort-select_zeroize");
    const int other_slot = 3;

    clear_observations();
    uint64_t call = bench.cycle;
    bench.write_ok(DHK_REG_CTRL, DHK_CTRL_ABORT_MASK);
    bench.wait_for([&] { return ctrl_rise != 0; }, 1000, "abort request at dhk_seq");
    uint64_t latency = ctrl_rise - call;
    settle();

    clear_observations();
    JobResult result = sw.run(decaps_job(K_AREA + 0x700), JOB_LIMIT);
    TB_CHECK(result.completed && result.record.status == DHK_ST_OK, "clean DECAPS status %s",
             status_name(result.record.status));
    TB_CHECK(job_start && key_cycle > job_start, "clean DECAPS: no K on i_key of dhk_keyslot");
    uint64_t key_at = key_cycle - job_start;
    settle();

    clear_observations();
    Descriptor aborted = decaps_job(K_AREA + 0x800);
    bench.mem->clear_written();
    sw.post(aborted);
    sw.doorbell();
    bench.wait_for([&] { return job_start != 0; }, 5000, "start of the DECAPS");
    uint64_t aim = job_start + key_at - 20;
    if (aim > bench.cycle + latency) bench.ticks(aim - latency - bench.cycle);
    bench.write_ok(DHK_REG_CTRL, DHK_CTRL_ABORT_MASK | (1u << (DHK_CTRL_ZEROIZE_SHIFT + other_slot)));
    bool ended = sw.wait_irq(JOB_LIMIT, "interrupt after the aborted DECAPS");
    std::vector<Record> records = sw.collect();
    sw.clear_irq();
    settle();
    bench.wait_for([&] { return !stores.zeroize_busy(); }, 5000, "end of the zeroize");

    std::printf("decaps512-abort-select_zeroize: K on i_key at cycle %lu of the clean job; abort request at %lu, drain "
                "from %lu, K on i_key at %lu of the aborted job\n",
                (unsigned long)key_at, (unsigned long)(ctrl_rise - job_start),
                (unsigned long)(stop_cycle ? stop_cycle - job_start : 0),
                (unsigned long)(key_cycle ? key_cycle - job_start : 0));
    // The first drain cycle is the cycle the KS_NOP would have been issued in
    TB_CHECK(ctrl_rise == aim && stop_cycle && stop_cycle <= job_start + key_at,
             "abort request at cycle %lu and drain from %lu of the job, K due at %lu", (unsigned long)(ctrl_rise - job_start),
             (unsigned long)(stop_cycle - job_start), (unsigned long)key_at);
    TB_CHECK(ended && records.size() == 1 && records.front().status == DHK_ST_ABORTED,
             "aborted DECAPS: %zu records, status %s", records.size(),
             records.empty() ? "none" : status_name(records.front().status));
    TB_CHECK(bench.mem->written_in(aborted.key_addr, 32) == 0, "K written under ABORTED");
    // Share d of K sits at bits 256 d to 256 d + 255, byte i of K at bits 8 i to 8 i + 7
    Bytes combined(32, 0);
    for (size_t i = 0; i < 32; ++i) {
      for (size_t d = 0; d < 3; ++d) combined[i] ^= uint8_t(field(key_shares, 256 * d + 8 * i, 8));
    }
    std::printf("decaps512-abort-select_zeroize: key register %s, its shares %s the K of the model\n",
                any_set(key_shares) ? "not zero" : "zero", combined == expected_k ? "recombine to" : "do not give");
    TB_CHECK(!any_set(key_shares), "the key register of dhk_keyslot holds K shares after the aborted job");

    clear_observations();
    jobs.decaps_fresh(DHK_PSET_512, DECAPS_SLOT, decaps_key, "DECAPS after the abort");
  }

  // ABORT BETWEEN G AND ITS KS_NOP
  // An ENCAPS takes K from G in the cycle of a KS_NOP, which is a barrier as in DECAPS. The
  // abort comes 20 cycles ahead of K, so the job stops at that barrier while G runs on, and
  // the zeroize of another slot keeps the keyslot clock running when K arrives.
  Descriptor encaps_job(uint32_t key_addr) {
    Descriptor desc;
    desc.opcode = DHK_OP_ENCAPS;
    desc.pset = DHK_PSET_512;
    desc.policy = DHK_POLICY_MEMORY;
    desc.tag = jobs.next_tag();
    desc.in_addr = EK_INPUT;
    desc.out_addr = C_OUTPUT;
    desc.key_addr = key_addr;
    bench.mem->write_bytes(desc.in_addr, decaps_key.pair.ek);
    bench.mem->write_bytes(desc.out_addr, Bytes(0x400, 0x3C));
    bench.mem->write_bytes(desc.key_addr, Bytes(32, 0x5A));
    return desc;
  }

  void encaps_after_stop(const char* what) {
    clear_observations();
    JobResult result = sw.run(encaps_job(K_AREA + 0xB00), JOB_LIMIT);
    TB_CHECK(result.completed && result.record.status == DHK_ST_OK, "%s: status %s", what,
             status_name(result.record.status));
    TB_CHECK(bench.mem->written_in(K_AREA + 0xB00, 32) == 32, "%s: K not written", what);
    settle();
  }

  void abort_before_g_key() {
    bench.begin_case("encaps512-abort-g_zeroize");
    const int other_slot = 3;

    clear_observations();
    uint64_t call = bench.cycle;
    bench.write_ok(DHK_REG_CTRL, DHK_CTRL_ABORT_MASK);
    bench.wait_for([&] { return ctrl_rise != 0; }, 1000, "abort request at dhk_seq");
    uint64_t latency = ctrl_rise - call;
    settle();

    clear_observations();
    JobResult result = sw.run(encaps_job(K_AREA + 0x900), JOB_LIMIT);
    TB_CHECK(result.completed && result.record.status == DHK_ST_OK, "clean ENCAPS status %s",
             status_name(result.record.status));
    TB_CHECK(job_start && key_cycle > job_start, "clean ENCAPS: no K on i_key of dhk_keyslot");
    uint64_t key_at = key_cycle - job_start;
    settle();

    clear_observations();
    Descriptor aborted = encaps_job(K_AREA + 0xA00);
    bench.mem->clear_written();
    sw.post(aborted);
    sw.doorbell();
    bench.wait_for([&] { return job_start != 0; }, 5000, "start of the ENCAPS");
    uint64_t aim = job_start + key_at - 20;
    if (aim > bench.cycle + latency) bench.ticks(aim - latency - bench.cycle);
    bench.write_ok(DHK_REG_CTRL, DHK_CTRL_ABORT_MASK | (1u << (DHK_CTRL_ZEROIZE_SHIFT + other_slot)));
    bool ended = sw.wait_irq(JOB_LIMIT, "interrupt after the aborted ENCAPS");
    std::vector<Record> records = sw.collect();
    sw.clear_irq();
    settle();
    bench.wait_for([&] { return !stores.zeroize_busy(); }, 5000, "end of the zeroize");

    std::printf("encaps512-abort-g_zeroize: K on i_key at cycle %lu of the clean job; abort request at %lu, drain "
                "from %lu, K on i_key at %lu of the aborted job %s a zeroize; key register %s\n",
                (unsigned long)key_at, (unsigned long)(ctrl_rise - job_start),
                (unsigned long)(stop_cycle ? stop_cycle - job_start : 0),
                (unsigned long)(key_cycle ? key_cycle - job_start : 0), key_in_zeroize ? "during" : "outside",
                any_set(key_shares) ? "not zero" : "zero");
    TB_CHECK(ctrl_rise == aim && stop_cycle && key_cycle >= stop_cycle && key_in_zeroize,
             "abort request at cycle %lu, drain from %lu and K at %lu of the job (%s a zeroize), so the case misses "
             "K after the stop",
             (unsigned long)(ctrl_rise - job_start), (unsigned long)(stop_cycle - job_start),
             (unsigned long)(key_cycle ? key_cycle - job_start : 0), key_in_zeroize ? "during" : "outside");
    TB_CHECK(ended && records.size() == 1 && records.front().status == DHK_ST_ABORTED,
             "aborted ENCAPS: %zu records, status %s", records.size(),
             records.empty() ? "none" : status_name(records.front().status));
    TB_CHECK(bench.mem->written_in(aborted.key_addr, 32) == 0, "K written under ABORTED");
    TB_CHECK(!any_set(key_shares), "the key register of dhk_keyslot holds K shares after the aborted job");

    encaps_after_stop("ENCAPS after the abort");
  }

  // WRITE ERROR WITH K IN THE KEY REGISTER
  // An ENCAPS holds K in dhk_keyslot from G until its output phase. A write error on the first
  // c burst stops the job in between with no abort, and the record of DMA_WRITE must find the
  // key register empty.
  void write_error_with_key() {
    bench.begin_case("encaps512-write_error-key");
    clear_observations();
    Descriptor desc = encaps_job(K_AREA + 0xC00);
    bench.mem->clear_written();
    uint32_t c_start = desc.out_addr;
    bench.mem->write_error_rule = [c_start](const tb::AxiTxn& txn) -> uint8_t {
      return txn.addr == c_start ? AXI_SLVERR : 0;
    };
    watch_key_register = true;
    JobResult result = sw.run(desc, JOB_LIMIT);
    bench.mem->write_error_rule = nullptr;
    settle();
    watch_key_register = false;

    std::printf("encaps512-write_error-key: K into the key register at cycle %lu, drain from %lu of the job, key "
                "register %s after the record\n",
                (unsigned long)(held_cycle ? held_cycle - job_start : 0),
                (unsigned long)(stop_cycle ? stop_cycle - job_start : 0), any_set(key_shares) ? "not zero" : "zero");
    TB_CHECK(held_cycle && stop_cycle > held_cycle, "K not in the key register ahead of the stop, so the case misses "
             "its aim");
    TB_CHECK(result.completed && result.record.status == DHK_ST_DMA_WRITE, "ENCAPS status %s, expected DMA_WRITE",
             status_name(result.record.status));
    TB_CHECK(bench.mem->written_in(desc.key_addr, 32) == 0, "K written by the failed ENCAPS");
    TB_CHECK(!any_set(key_shares), "the key register of dhk_keyslot holds K shares after the failed job");

    encaps_after_stop("ENCAPS after the write error");
  }

  // ABORT WHILE THE ENTROPY SOURCE STALLS
  // A KEYGEN waits in its reseed for entropy words that never come. The abort must still stop
  // the job, which then completes as ABORTED with no further entropy word.
  void abort_in_entropy_stall() {
    bench.begin_case("keygen512-abort-entropy_stall");
    long words_before = long(bench.entropy->taken().size());
    bench.entropy->valid_percent = 0;
    clear_observations();
    sw.post(keygen_job());
    sw.doorbell();
    bench.wait_for([&] { return bench.top->o_es_ready != 0; }, 5000, "o_es_ready of the KEYGEN reseed");
    bench.ticks(100);
    bench.write_ok(DHK_REG_CTRL, DHK_CTRL_ABORT_MASK);
    uint64_t accepted = bench.write_accept_cycle;
    bool ended = sw.wait_irq(ABORT_LIMIT, "interrupt after the abort in the entropy stall");
    long words_taken = long(bench.entropy->taken().size()) - words_before;
    std::printf("keygen512-abort-entropy_stall: abort accepted at cycle %lu of the job, %s, sequencer mode %lu, %ld "
                "entropy words taken\n",
                (unsigned long)(accepted - job_start),
                ended ? "record written" : "no record within the limit", (unsigned long)mode.value(), words_taken);
    TB_CHECK(ended, "the aborted KEYGEN did not complete while the entropy source stalled");

    // The source comes back, and the job must end as ABORTED
    bench.entropy->valid_percent = 100;
    if (!ended) ended = sw.wait_irq(JOB_LIMIT, "interrupt once the entropy source is back");
    std::vector<Record> records = sw.collect();
    sw.clear_irq();
    settle();
    TB_CHECK(records.size() == 1 && records.front().status == DHK_ST_ABORTED, "%zu records, status %s",
             records.size(), records.empty() ? "none" : status_name(records.front().status));
  }

  // ABORT IN THE ISSUE CYCLE OF A WAITED KEYSLOT COMMAND
  // KS_KEY_OUT and KS_FILL_Z run until their done, and each is the only command of a step
  // that waits on the keyslot. dhk_keyslot drops any command other than a read in the cycle of
  // an abort. The abort is aimed so that the request reaches dhk_seq in the issue cycle of the
  // command, counted from the start of a clean run of the same job. The job must still stop and
  // complete as ABORTED, with no K written.
  Descriptor keygen_job() {
    Descriptor desc;
    desc.opcode = DHK_OP_KEYGEN;
    desc.pset = DHK_PSET_512;
    desc.slot = KEYGEN_SLOT;
    desc.policy = DHK_POLICY_MEMORY;
    desc.tag = jobs.next_tag();
    desc.out_addr = OUT_AREA;
    return desc;
  }

  void abort_at_keyslot_command(const std::string& name, uint64_t ks_op, uint64_t after,
                                const std::function<Descriptor()>& make) {
    bench.begin_case(name);
    const char* what = name.c_str();

    // Write latency of CTRL to i_ctrl_valid at dhk_seq
    clear_observations();
    uint64_t call = bench.cycle;
    bench.write_ok(DHK_REG_CTRL, DHK_CTRL_ABORT_MASK);
    bench.wait_for([&] { return ctrl_rise != 0; }, 1000, "abort request at dhk_seq");
    uint64_t latency = ctrl_rise - call;
    settle();

    // Clean run
    clear_observations();
    watched_op = ks_op;
    JobResult clean = sw.run(make(), JOB_LIMIT);
    TB_CHECK(clean.completed && clean.record.status == DHK_ST_OK, "%s: clean run status %s", what,
             status_name(clean.record.status));
    TB_CHECK(job_start && watched_cycle > job_start, "%s: keyslot command not seen in the clean run", what);
    uint64_t command_at = watched_cycle - job_start;
    settle();

    // Aborted run
    clear_observations();
    Descriptor aborted = make();
    bench.mem->clear_written();
    sw.post(aborted);
    sw.doorbell();
    bench.wait_for([&] { return job_start != 0; }, 5000, "start of the job");
    uint64_t aim = job_start + command_at + after;
    TB_CHECK(aim > bench.cycle + latency, "%s: the command comes too early to aim the abort at it", what);
    if (aim > bench.cycle + latency) bench.ticks(aim - latency - bench.cycle);
    bench.write_ok(DHK_REG_CTRL, DHK_CTRL_ABORT_MASK);
    bool ended = sw.wait_irq(ABORT_LIMIT, "interrupt after the aborted job");
    watched_op = 0;

    std::printf("%s: command at cycle %lu of the job, abort request at %lu (aimed %lu), command seen at %lu, stop "
                "at %lu, sequencer mode %lu and ks_pending_r %lu at the end\n",
                what, (unsigned long)command_at, (unsigned long)(ctrl_rise ? ctrl_rise - job_start : 0),
                (unsigned long)(aim - job_start), (unsigned long)(watched_cycle ? watched_cycle - job_start : 0),
                (unsigned long)(stop_cycle ? stop_cycle - job_start : 0), (unsigned long)mode.value(),
                (unsigned long)ks_pending.value());
    TB_CHECK(ctrl_rise == aim && watched_cycle + after == aim,
             "%s: abort request at cycle %lu and command at %lu, aimed %lu cycles after it", what,
             (unsigned long)(ctrl_rise - job_start), (unsigned long)(watched_cycle - job_start), (unsigned long)after);
    if (ended) {
      std::vector<Record> records = sw.collect();
      sw.clear_irq();
      settle();
      TB_CHECK(records.size() == 1 && records.front().status == DHK_ST_ABORTED, "%s: %zu records, status %s", what,
               records.size(), records.empty() ? "none" : status_name(records.front().status));
      TB_CHECK(aborted.key_addr == 0 || bench.mem->written_in(aborted.key_addr, 32) == 0, "%s: K written under "
               "ABORTED", what);
      // The clear program ends with RNG_CLEAR, and no draw may refill the keyslot register after it
      TB_CHECK(!any_set(rand_keyslot), "%s: o_rand_keyslot of dhk_rng holds fresh bits after the aborted job", what);
      return;
    }

    // A hung engine is brought back by i_rst_n, so that the cases after this one still run
    sw.forget_counts();
    sw.power_up_and_configure();
    jobs.import_ok(DHK_PSET_512, DECAPS_SLOT, decaps_key.pair.dk);
    settle();
  }

  // ABORT AROUND THE TAKE OF AN IMPORT RECORD
  // A clean ML-KEM-512 IMPORT gives the cycle, counted from the job's start, in which dhk_dma
  // takes its record request. The same IMPORT is then aborted with the CTRL write accepted
  // from two cycles before to two cycles after that take. An OK record must leave the slot
  // valid and an ABORTED record must leave it empty, and one run must put the abort in the
  // take cycle itself.
  void abort_at_record_take() {
    bench.begin_case("import512-abort-record_take");
    TB_CHECK(comp_req_valid.found() && comp_req_ready.found(),
             "o_comp_req_valid or i_comp_req_ready of dhk_host not found");
    ModelKey key = model_key(DHK_PSET_512, 0x5EEB);
    auto import_desc = [&] {
      Descriptor desc;
      desc.opcode = DHK_OP_IMPORT;
      desc.pset = DHK_PSET_512;
      desc.slot = IMPORT_SLOT;
      desc.policy = DHK_POLICY_MEMORY;
      desc.tag = jobs.next_tag();
      desc.in_addr = DK_AREA;
      return desc;
    };
    bench.mem->write_bytes(DK_AREA, key.pair.dk);

    // Write latency of CTRL, from the call to its acceptance
    uint64_t call = bench.cycle;
    bench.write_ok(DHK_REG_CTRL, DHK_CTRL_ABORT_MASK);
    uint64_t latency = bench.write_accept_cycle - call;
    settle();

    clear_observations();
    JobResult clean = sw.run(import_desc(), JOB_LIMIT);
    TB_CHECK(clean.completed && clean.record.status == DHK_ST_OK, "clean IMPORT status %s",
             status_name(clean.record.status));
    TB_CHECK(job_start && take_cycle > job_start, "clean IMPORT: no record take seen");
    uint64_t take_at = take_cycle - job_start;
    settle();

    bool hit = false;
    for (int offset = -2; offset <= 2; ++offset) {
      clear_observations();
      sw.post(import_desc());
      sw.doorbell();
      bench.wait_for([&] { return job_start != 0; }, 5000, "start of the IMPORT");
      uint64_t aim = job_start + take_at + uint64_t(int64_t(offset));
      TB_CHECK(aim > bench.cycle + latency, "the record take comes too early to aim the abort at it");
      if (aim > bench.cycle + latency) bench.ticks(aim - latency - bench.cycle);
      bench.write_ok(DHK_REG_CTRL, DHK_CTRL_ABORT_MASK);
      uint64_t accepted = bench.write_accept_cycle;
      bool ended = sw.wait_irq(JOB_LIMIT, "interrupt after the aborted IMPORT");
      std::vector<Record> records = sw.collect();
      sw.clear_irq();
      settle();
      bench.wait_for([&] { return !stores.zeroize_busy(); }, 5000, "end of the zeroize");

      int64_t delta = int64_t(accepted) - int64_t(take_cycle);
      if (take_cycle && delta == 0) hit = true;
      bool valid = (sw.slot_valid() >> IMPORT_SLOT & 1u) != 0;
      uint32_t status = records.empty() ? 0xFF : records.front().status;
      std::printf("import512-abort-record_take: abort accepted %+ld cycles from the record take, status %s, slot %s\n",
                  long(delta), records.empty() ? "none" : status_name(status), valid ? "valid" : "empty");
      TB_CHECK(ended && records.size() == 1, "abort %+d: %zu records", offset, records.size());
      TB_CHECK(status != DHK_ST_OK || valid, "abort %+ld cycles from the take: OK record but slot %d empty",
               long(delta), IMPORT_SLOT);
      TB_CHECK(status != DHK_ST_ABORTED || !valid, "abort %+ld cycles from the take: ABORTED record but slot %d valid",
               long(delta), IMPORT_SLOT);
      TB_CHECK(status == DHK_ST_OK || status == DHK_ST_ABORTED, "abort %+d: status %s", offset,
               status_name(status));
    }
    TB_CHECK(hit, "no abort was accepted in the cycle of the record take, so the case misses its aim");
  }
};

}  // namespace

TOP_TEST(top_stop_edges) {
  ReviewTest test(argc, argv);
  test.bench.plan({"sweep", "rng_underflow-import768-hz", "decaps512-abort-key_unmask", "import512-abort-record_take",
                   "rng_underflow-import768-s",
                   "rng_underflow-decaps768-read_s", "rng_underflow-decaps768-last_word", "decaps768-dry-then-zeroize", "import512-hash_mismatch-then-decaps",
                   "decaps512-abort-store_k", "decaps512-abort-select_zeroize", "encaps512-abort-g_zeroize",
                   "encaps512-write_error-key", "keygen512-abort-entropy_stall",
                   "keygen512-abort-fill_z_next",
                   "decaps512-abort-key_out_issue", "keygen512-abort-fill_z_issue"});
  test.start();
  test.underflow_in_hz_stream();
  test.abort_in_key_unmask();
  test.abort_at_record_take();
  test.underflow_in_import_s();
  test.underflow_in_read_s();
  test.underflow_in_last_word();
  test.zeroize_after_dry_decaps();
  test.decaps_after_failed_import();
  test.abort_ahead_of_k_burst();
  test.abort_before_selected_key();
  test.abort_before_g_key();
  test.write_error_with_key();
  test.abort_in_entropy_stall();
  test.abort_at_keyslot_command("keygen512-abort-fill_z_next", KS_FILL_Z, 1, [&test] { return test.keygen_job(); });
  test.abort_at_keyslot_command("decaps512-abort-key_out_issue", KS_KEY_OUT, 0,
                                [&test] { return test.decaps_job(K_AREA + 0x200); });
  test.abort_at_keyslot_command("keygen512-abort-fill_z_issue", KS_FILL_Z, 0, [&test] { return test.keygen_job(); });
  return test.bench.finish();
}
