#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <set>
#include <unordered_map>
#include <vector>

#include "Vdhk_host.h"
#include "axil_driver.h"
#include "tb_check.h"
#include "tb_seed.h"
#include "tb_wide.h"
#include "verilated.h"

namespace {

// REGISTER MAP
constexpr uint32_t REG_ID = 0x000;
constexpr uint32_t REG_CTRL = 0x004;
constexpr uint32_t REG_STATUS = 0x008;
constexpr uint32_t REG_IRQ_STATUS = 0x00C;
constexpr uint32_t REG_IRQ_ENABLE = 0x010;
constexpr uint32_t REG_DESC_BASE = 0x014;
constexpr uint32_t REG_DESC_SIZE = 0x018;
constexpr uint32_t REG_DESC_TAIL = 0x01C;
constexpr uint32_t REG_DESC_HEAD = 0x020;
constexpr uint32_t REG_COMP_BASE = 0x024;
constexpr uint32_t REG_COMP_SIZE = 0x028;
constexpr uint32_t REG_COMP_HEAD = 0x02C;
constexpr uint32_t REG_COMP_COUNT = 0x030;
constexpr uint32_t REG_KEYBUS_TIMEOUT = 0x034;
constexpr uint32_t REG_KEYBUS_LOCK = 0x038;

constexpr uint32_t ID_VALUE = 0x44484B31;
constexpr uint32_t KEYBUS_TIMEOUT_RESET = 0x00010000;
constexpr uint32_t STATUS_BUSY = 1u << 0;
constexpr uint32_t STATUS_FATAL = 1u << 1;
constexpr uint32_t STATUS_SWEEP = 1u << 2;
constexpr uint32_t STATUS_FAULT = 1u << 3;
constexpr uint32_t IRQ_DONE = 1u << 0;
constexpr uint32_t IRQ_ERROR = 1u << 1;
constexpr uint32_t IRQ_FATAL = 1u << 2;
constexpr uint32_t CTRL_ABORT = 1u << 0;
constexpr uint32_t CTRL_SOFT_RESET = 1u << 1;

constexpr uint8_t OKAY = 0;
constexpr uint8_t SLVERR = 2;

enum Opcode { OP_KEYGEN = 1, OP_IMPORT = 2, OP_ENCAPS = 3, OP_DECAPS = 4, OP_ZEROIZE = 5 };
enum Status {
  ST_OK = 0,
  ST_ABORTED = 1,
  ST_BAD_DESCRIPTOR = 2,
  ST_SLOT_EMPTY = 3,
  ST_DMA_READ = 4,
  ST_DMA_WRITE = 5,
  ST_EK_MODULUS = 6,
  ST_KEYBUS_TIMEOUT = 8,
};

constexpr uint32_t DESC_BASE = 0x8000'0000;
constexpr uint32_t COMP_BASE = 0x8001'0000;

struct Desc {
  uint32_t word[8] = {};
  int opcode() const { return word[0] & 0xF; }
  int pset() const { return word[0] >> 4 & 3; }
  int slot() const { return word[0] >> 8 & 3; }
  uint16_t tag() const { return word[0] >> 16; }
};

Desc make_desc(int opcode, int pset, int slot, int policy, uint16_t tag) {
  Desc d;
  d.word[0] = uint32_t(opcode) | uint32_t(pset) << 4 | uint32_t(slot) << 8 | uint32_t(policy) << 12 |
              uint32_t(tag) << 16;
  d.word[1] = 0x1000'0000 + tag * 0x1000u;
  d.word[2] = 0x2000'0000 + tag * 0x1000u;
  d.word[3] = 0x3000'0000 + tag * 0x1000u;
  return d;
}

struct SlotInfo {
  bool valid = false;
  int policy = 0;
  int pset = 0;
};

// Descriptor checks as the descriptor format and opcode tables give them
bool reserved_set(const Desc& d) {
  if (d.word[0] & 0x0000'ECC0) return true;
  for (int i = 4; i < 8; ++i) {
    if (d.word[i]) return true;
  }
  return false;
}

uint64_t ek_bytes(int pset) { return 384u * uint64_t(pset + 2) + 32; }
uint64_t dk_bytes(int pset) { return 768u * uint64_t(pset + 2) + 96; }
uint64_t ct_bytes(int pset) {
  const int du[3] = {10, 10, 11};
  const int dv[3] = {4, 4, 5};
  return 32u * uint64_t(du[pset] * (pset + 2) + dv[pset]);
}

bool buffer_bad(uint32_t addr, uint64_t bytes) { return (addr & 15) || uint64_t(addr) + bytes > (1ull << 32); }

int effective_policy(const Desc& d, const SlotInfo slots[4], bool lock) {
  if (lock) return 1;
  if (d.opcode() == OP_DECAPS) return slots[d.slot()].valid ? slots[d.slot()].policy : 0;
  return int(d.word[0] >> 12 & 1);
}

int host_status(const Desc& d, const SlotInfo slots[4], bool lock = false) {
  int op = d.opcode();
  int pset = d.pset();
  bool bad = op < OP_KEYGEN || op > OP_ZEROIZE || reserved_set(d) || (pset == 3 && op != OP_ZEROIZE);
  if (!bad) {
    uint32_t in = d.word[1], out = d.word[2], key = d.word[3];
    switch (op) {
      case OP_KEYGEN: bad = buffer_bad(out, ek_bytes(pset)); break;
      case OP_IMPORT: bad = buffer_bad(in, dk_bytes(pset)); break;
      case OP_ENCAPS: bad = buffer_bad(in, ek_bytes(pset)) || buffer_bad(out, ct_bytes(pset)); break;
      case OP_DECAPS: bad = buffer_bad(in, ct_bytes(pset)); break;
      default: break;
    }
    if ((op == OP_ENCAPS || op == OP_DECAPS) && effective_policy(d, slots, lock) == 0 && (key & 31)) bad = true;
  }
  if (bad) return ST_BAD_DESCRIPTOR;
  if (op == OP_DECAPS) {
    const SlotInfo& s = slots[d.slot()];
    if (!s.valid) return ST_SLOT_EMPTY;
    if (s.pset != pset) return ST_BAD_DESCRIPTOR;
  }
  return ST_OK;
}

struct Record {
  uint16_t tag;
  int status;
  int opcode;
  int slot;
  uint16_t seq;
  uint32_t addr;
};

struct JobSeen {
  uint16_t tag;
  int opcode;
  int policy;
  uint32_t in_addr, out_addr, key_addr;
};

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed)
      : top(new Vdhk_host{context}), axil(top, seed * 7 + 1), rng(seed) {}
  ~Bench() {
    top->final();
    delete top;
  }

  Vdhk_host* top;
  tb::AxilDriver<Vdhk_host> axil;
  std::mt19937_64 rng;
  uint64_t cycle = 0;
  long tb_checks = 0;
  bool in_reset = false;

  // RING MEMORY
  std::unordered_map<uint32_t, uint8_t> mem;
  uint32_t mem32(uint32_t addr) {
    uint32_t v = 0;
    for (int i = 0; i < 4; ++i) v |= uint32_t(mem[addr + i]) << (8 * i);
    return v;
  }
  void put32(uint32_t addr, uint32_t v) {
    for (int i = 0; i < 4; ++i) mem[addr + i] = uint8_t(v >> (8 * i));
  }

  // DMA RING STAND-IN
  struct Fetch {
    uint32_t addr;
    uint64_t due;
    bool error;
  };
  std::deque<Fetch> fetches;
  std::set<uint64_t> desc_errors;  // by fetch index
  std::set<uint64_t> comp_errors;  // by record attempt index
  uint64_t fetch_index = 0;
  uint64_t comp_index = 0;
  bool comp_busy = false;
  bool comp_error = false;
  uint64_t comp_due = 0;
  uint32_t comp_addr = 0;
  uint8_t comp_bytes[16] = {};
  std::vector<Record> records;  // as written to memory, in order
  std::vector<uint32_t> fetch_addrs;
  int ring_ready_percent = 70;
  bool comp_stall = false;  // hold record requests
  bool desc_hold = false;   // hold descriptors that have arrived
  uint64_t ctrl_cycle = 0;  // last CTRL write accepted
  uint64_t take_cycle = 0;  // last record request taken
  uint64_t desc_error_cycle = 0;
  int ring_latency_max = 40;
  bool desc_shown = false;
  bool comp_shown = false;

  // SEQUENCER STAND-IN
  bool seq_stall = false;
  int seq_ready_percent = 60;
  bool job_running = false;
  bool job_hold = false;  // keep the running job until released or aborted
  int job_left = 0;
  int job_status = 0;
  std::map<uint16_t, int> status_by_tag;
  std::vector<JobSeen> jobs;
  bool ctrl_seen = false;
  int ctrl_left = 0;
  struct Ctrl {
    bool soft;
    int zeroize;
  };
  std::vector<Ctrl> ctrls;
  bool sweep_pending = true;
  int sweep_left = 10;
  bool job_done_shown = false;
  bool ctrl_done_shown = false;
  bool sweep_done_shown = false;
  std::set<uint64_t> seq_faults;  // cycles of an internal fault from the sequencer
  bool seq_fault_shown = false;
  SlotInfo slots[4];
  bool lock = false;  // KEYBUS_LOCK as written by the test
  int ctrl_delay_max = 30;
  int job_length_max = 40;
  long gate_violations = 0;

  // DMA STOP MONITOR
  // Every accepted abort or soft reset and every FATAL event must raise o_dma_stop in the
  // next cycle, and the stop is held while the sequencer stand-in carries out a request.
  bool aw_have = false;
  bool w_have = false;
  uint32_t aw_addr_seen = 0;
  uint32_t w_data_seen = 0;
  uint32_t w_strb_seen = 0;
  bool fatal_model = false;  // a FATAL event since the last soft reset
  std::vector<uint64_t> stop_events;  // cycles T of every event the stop must follow
  uint64_t stop_due = 0;  // cycle T + 1 of the last event, 0 for none
  long stop_late = 0;     // events without the stop in the next cycle
  long stop_dropped = 0;  // cycles with a request active and the stop low
  long stop_in_job = 0;   // jobs taken with the stop high
  std::vector<uint8_t> stop_history;  // o_dma_stop by cycle
  uint64_t last_write_cycle = 0;
  uint32_t last_write_addr = 0;
  uint32_t last_write_data = 0;

  int rand(int lo, int hi) { return lo + int(rng() % uint64_t(hi - lo + 1)); }
  bool chance(int percent) { return int(rng() % 100) < percent; }

  void drive_slots() {
    uint32_t packed = 0;
    for (int i = 0; i < 4; ++i) {
      uint32_t info = (slots[i].valid ? 8u : 0u) | (slots[i].policy ? 4u : 0u) | uint32_t(slots[i].pset & 3);
      packed |= info << (4 * i);
    }
    top->i_slot_info = packed;
  }

  void drive() {
    axil.drive();
    drive_slots();

    // ring
    top->i_desc_req_ready = chance(ring_ready_percent);
    desc_shown = !desc_hold && !fetches.empty() && fetches.front().due <= cycle;
    top->i_desc_valid = desc_shown;
    top->i_desc_error = desc_shown && fetches.front().error;
    if (desc_shown) {
      uint8_t bytes[32];
      for (int i = 0; i < 32; ++i) bytes[i] = mem[fetches.front().addr + i];
      tb::bytes_to_wide(bytes, 32, top->i_desc);
    }
    top->i_comp_req_ready = !comp_busy && !comp_stall && chance(ring_ready_percent);
    comp_shown = comp_busy && comp_due <= cycle;
    top->i_comp_done = comp_shown;
    top->i_comp_error = comp_shown && comp_error;

    // sequencer
    top->i_job_ready = !seq_stall && !job_running && chance(seq_ready_percent);
    job_done_shown = job_running && !job_hold && job_left == 0;
    top->i_job_done = job_done_shown;
    top->i_job_status = job_status;
    ctrl_done_shown = ctrl_seen && ctrl_left == 0;
    top->i_ctrl_done = ctrl_done_shown;
    sweep_done_shown = sweep_pending && sweep_left == 0;
    top->i_sweep_done = sweep_done_shown;
    top->i_seq_dma_en = 0;
    seq_fault_shown = seq_faults.count(cycle) != 0;
    top->i_seq_fault = seq_fault_shown;
  }

  // A register write takes effect in the cycle its second half is accepted
  void track_write() {
    bool aw = top->i_axil_awvalid && top->o_axil_awready;
    bool w = top->i_axil_wvalid && top->o_axil_wready;
    if (aw) {
      aw_have = true;
      aw_addr_seen = top->i_axil_awaddr & 0xFFC;
    }
    if (w) {
      w_have = true;
      w_data_seen = top->i_axil_wdata;
      w_strb_seen = top->i_axil_wstrb;
    }
    if ((aw || w) && aw_have && w_have) {
      aw_have = false;
      w_have = false;
      bool full = w_strb_seen == 0xF;
      last_write_cycle = cycle;
      last_write_addr = aw_addr_seen;
      last_write_data = w_data_seen;
      bool soft = w_data_seen & CTRL_SOFT_RESET;
      bool abort = w_data_seen & CTRL_ABORT;
      if (full && aw_addr_seen == REG_CTRL && !sweep_pending && (soft || (abort && !fatal_model))) {
        stop_event();
      }
    }
  }

  void stop_event() {
    stop_events.push_back(cycle);
    stop_due = cycle + 1;
  }

  void check_stop() {
    bool stop = top->o_dma_stop;
    if (stop_history.size() <= cycle) stop_history.resize(cycle + 1, 0);
    stop_history[cycle] = stop;
    if (stop_due != 0 && cycle == stop_due) {
      if (!stop) {
        ++stop_late;
        std::fprintf(stderr, "cycle %lu: no DMA stop after the event of cycle %lu\n", (unsigned long)cycle,
                     (unsigned long)(cycle - 1));
      }
      stop_due = 0;
    }
    if ((top->o_ctrl_valid || ctrl_seen) && !stop) ++stop_dropped;
    if (top->o_job_valid && top->i_job_ready && stop) ++stop_in_job;
  }

  void sample() {
    axil.sample();
    if (in_reset) return;
    check_stop();
    track_write();
    bool desc_fatal = desc_shown && fetches.front().error;
    bool comp_fatal = comp_busy && comp_due <= cycle && comp_error;
    if (desc_fatal || comp_fatal || seq_fault_shown) {
      fatal_model = true;
      stop_event();
    }

    // Every stand-in action needs its unit's clock
    bool dma_work = !fetches.empty() || comp_busy || top->o_desc_req_valid || top->o_comp_req_valid;
    if (dma_work && !top->o_dma_clk_en) ++gate_violations;
    bool seq_work = job_running || ctrl_seen || sweep_pending || top->o_job_valid || top->o_ctrl_valid;
    if (seq_work && !top->o_seq_clk_en) ++gate_violations;

    if (top->o_desc_req_valid && top->i_desc_req_ready) {
      uint64_t due = cycle + uint64_t(rand(1, ring_latency_max));
      if (!fetches.empty() && due < fetches.back().due) due = fetches.back().due;
      fetches.push_back({uint32_t(top->o_desc_req_addr), due, desc_errors.count(fetch_index) != 0});
      fetch_addrs.push_back(top->o_desc_req_addr);
      ++fetch_index;
    }
    if (desc_shown && fetches.front().error) desc_error_cycle = cycle;
    if (desc_shown) fetches.pop_front();
    if (top->i_axil_awvalid && top->o_axil_awready && top->i_axil_wvalid && top->o_axil_wready &&
        top->i_axil_awaddr == REG_CTRL) {
      ctrl_cycle = cycle;
    }

    if (top->o_comp_req_valid && top->i_comp_req_ready) {
      take_cycle = cycle;
      comp_busy = true;
      comp_due = cycle + uint64_t(rand(1, ring_latency_max));
      comp_addr = top->o_comp_req_addr;
      tb::wide_to_bytes(top->o_comp_req_data, comp_bytes, 16);
      comp_error = comp_errors.count(comp_index) != 0;
      ++comp_index;
    }
    if (comp_shown) {
      comp_busy = false;
      if (!comp_error) {
        for (int i = 0; i < 16; ++i) mem[comp_addr + i] = comp_bytes[i];
        uint32_t w0 = mem32(comp_addr);
        uint32_t w1 = mem32(comp_addr + 4);
        records.push_back({uint16_t(w0 >> 16), int(w0 & 0xFF), int(w0 >> 8 & 0xF), int(w0 >> 12 & 3),
                           uint16_t(w1 & 0xFFFF), comp_addr});
        TB_CHECK((w0 & 0xC000) == 0 && (w1 >> 16) == 0 && mem32(comp_addr + 8) == 0 &&
                     mem32(comp_addr + 12) == 0,
                 "completion record reserved bits not zero");
      }
    }

    if (top->o_job_valid && top->i_job_ready) {
      // job_t from the least significant bit: opcode 4, pset 2, slot 2, policy 1, tag 16, addresses
      auto bits = [&](int lsb, int width) { return uint32_t(tb::wide_bits(top->o_job, lsb, width)); };
      JobSeen job{uint16_t(bits(9, 16)), int(bits(0, 4)), int(bits(8, 1)), bits(25, 32), bits(57, 32),
                  bits(89, 32)};
      jobs.push_back(job);
      job_running = true;
      job_left = rand(2, job_length_max);
      auto found = status_by_tag.find(job.tag);
      job_status = found == status_by_tag.end() ? ST_OK : found->second;
    } else if (job_done_shown) {
      job_running = false;
    } else if (job_running && job_left > 0) {
      --job_left;
    }

    if (top->o_ctrl_valid && !ctrl_seen) {
      ctrl_seen = true;
      ctrl_left = rand(2, ctrl_delay_max);
      ctrls.push_back({bool(top->o_ctrl_soft_reset), int(top->o_ctrl_zeroize)});
      if (!job_done_shown) job_running = false;
      job_hold = false;
    } else if (ctrl_done_shown) {
      ctrl_seen = false;
      if (ctrls.back().soft) fatal_model = false;
    } else if (ctrl_seen && ctrl_left > 0) {
      --ctrl_left;
    }

    if (sweep_done_shown) {
      sweep_pending = false;
    } else if (sweep_pending && sweep_left > 0) {
      --sweep_left;
    }
  }

  void tick() {
    drive();
    top->i_clk = 0;
    top->eval();
    sample();
    top->i_clk = 1;
    top->eval();
    ++cycle;
  }

  void reset_stand_ins() {
    fetches.clear();
    aw_have = false;
    w_have = false;
    fatal_model = false;
    stop_due = 0;
    desc_hold = false;
    comp_busy = false;
    job_running = false;
    job_hold = false;
    ctrl_seen = false;
    sweep_pending = true;
    sweep_left = rand(40, 60);
    axil.reset();
  }

  void reset(int cycles = 4) {
    in_reset = true;
    top->i_rst_n = 0;
    reset_stand_ins();
    for (int i = 0; i < cycles; ++i) {
      tick();
      TB_CHECK(!top->o_axil_awready && !top->o_axil_wready && !top->o_axil_arready,
               "AXI4-Lite ready asserted in reset");
      TB_CHECK(!top->o_axil_bvalid && !top->o_axil_rvalid && !top->o_irq, "response or interrupt in reset");
    }
    reset_stand_ins();
    top->i_rst_n = 1;
    in_reset = false;
  }

  bool run_until(const std::function<bool()>& done, int limit = 20000) {
    for (int i = 0; i < limit; ++i) {
      if (done()) return true;
      tick();
    }
    return done();
  }

  tb::AxilResult access_wait() {
    bool ok = run_until([&] { return axil.has_result(); }, 2000);
    TB_CHECK(ok, "register access did not finish");
    if (!ok) return {false, 0, 0, 0xFF};
    return axil.pop_result();
  }

  uint32_t read(uint32_t addr, uint8_t expect_resp = OKAY) {
    axil.read(addr);
    tb::AxilResult r = access_wait();
    TB_CHECK(r.resp == expect_resp, "read 0x%03x: resp %d, expected %d", addr, r.resp, expect_resp);
    return r.data;
  }

  void write(uint32_t addr, uint32_t data, uint8_t expect_resp = OKAY, uint8_t strb = 0xF,
             tb::AxilDriver<Vdhk_host>::Order order = tb::AxilDriver<Vdhk_host>::Order::TOGETHER) {
    axil.write(addr, data, strb, order);
    tb::AxilResult r = access_wait();
    TB_CHECK(r.resp == expect_resp, "write 0x%03x: resp %d, expected %d", addr, r.resp, expect_resp);
  }

  // RING SET-UP
  int desc_size = 4;
  int comp_size = 4;
  uint32_t tail = 0;
  uint32_t comp_head = 0;
  std::vector<Desc> posted;

  void configure(int dsize, int csize) {
    desc_size = dsize;
    comp_size = csize;
    write_geometry(DESC_BASE, dsize, COMP_BASE, csize);
    rewind();
  }

  void rewind() {
    tail = 0;
    comp_head = 0;
    posted.clear();
    records.clear();
  }

  // Fresh rings after reset and sweep, with no sequencer status forced
  void start(int dsize, int csize) {
    reset();
    wait_sweep();
    configure(dsize, csize);
    status_by_tag.clear();
    jobs.clear();
    ctrls.clear();
  }

  void soft_reset() {
    write(REG_CTRL, CTRL_SOFT_RESET);
    tail = 0;
    wait_idle();
  }

  void write_geometry(uint32_t desc_base, int dsize, uint32_t comp_base, int csize) {
    write(REG_DESC_BASE, desc_base);
    write(REG_DESC_SIZE, uint32_t(dsize));
    write(REG_COMP_BASE, comp_base);
    write(REG_COMP_SIZE, uint32_t(csize));
  }

  bool geometry_is(uint32_t desc_base, int dsize, uint32_t comp_base, int csize) {
    return read(REG_DESC_BASE) == desc_base && read(REG_DESC_SIZE) == uint32_t(dsize) &&
           read(REG_COMP_BASE) == comp_base && read(REG_COMP_SIZE) == uint32_t(csize);
  }

  void post(const Desc& d) {
    uint32_t index = tail % (1u << desc_size);
    for (int i = 0; i < 8; ++i) put32(DESC_BASE + index * 32 + i * 4, d.word[i]);
    posted.push_back(d);
    ++tail;
  }

  void doorbell() { write(REG_DESC_TAIL, tail & 0xFFFF); }

  // Abort while the record of a finished job is held back
  void abort_held_record(const Desc& d, const char* what) {
    comp_stall = true;
    post(d);
    doorbell();
    bool ok = run_until([&] { return bool(top->o_comp_req_valid); }, 3000);
    TB_CHECK(ok && records.empty(), "%s record not requested", what);
    write(REG_CTRL, CTRL_ABORT);
    for (int i = 0; i < 200; ++i) tick();
    comp_stall = false;
  }

  void consume(size_t upto) {
    comp_head = uint32_t(upto);
    write(REG_COMP_HEAD, comp_head & 0xFFFF);
  }

  void wait_sweep(int limit = 1000) {
    bool ok = run_until([&] { return !sweep_pending; }, limit);
    TB_CHECK(ok, "sweep did not end");
  }

  void wait_idle(int limit = 40000) {
    bool ok = run_until([&] { return axil.idle(); }, 100);
    // Idle means nothing taken and, outside FATAL, every posted descriptor taken
    for (int i = 0; i < limit / 50 && ok; ++i) {
      uint32_t status = read(REG_STATUS);
      bool drained = (status & STATUS_FATAL) || read(REG_DESC_HEAD) == (tail & 0xFFFF);
      if ((status & STATUS_BUSY) == 0 && drained) return;
      for (int j = 0; j < 40; ++j) tick();
    }
    TB_CHECK(false, "engine did not go idle");
  }

  // Checks records [first, first + count) against the posted descriptors, with the
  // status given by the host rules or the stand-in sequencer, or the forced one.
  void check_records(size_t first, size_t count, uint16_t seq_base, int forced = -1) {
    TB_CHECK(records.size() >= first + count, "only %zu records, expected %zu", records.size(), first + count);
    for (size_t i = first; i < first + count && i < records.size() && i < posted.size(); ++i) {
      const Desc& d = posted[i];
      const Record& r = records[i];
      int expect = forced;
      if (expect < 0) {
        expect = host_status(d, slots, lock);
        if (expect == ST_OK) {
          auto found = status_by_tag.find(d.tag());
          expect = found == status_by_tag.end() ? ST_OK : found->second;
        }
      }
      uint16_t seq = uint16_t(seq_base + (i - first));
      TB_CHECK(r.tag == d.tag(), "record %zu: tag 0x%04x, expected 0x%04x", i, r.tag, d.tag());
      TB_CHECK(r.status == expect, "record %zu (tag 0x%04x): status %d, expected %d", i, r.tag, r.status, expect);
      TB_CHECK(r.opcode == d.opcode(), "record %zu: opcode %d, expected %d", i, r.opcode, d.opcode());
      TB_CHECK(r.slot == d.slot(), "record %zu: slot %d", i, r.slot);
      TB_CHECK(r.seq == seq, "record %zu: sequence %u, expected %u", i, r.seq, seq);
      uint32_t addr = COMP_BASE + (seq % (1u << comp_size)) * 16;
      TB_CHECK(r.addr == addr, "record %zu: address 0x%08x, expected 0x%08x", i, r.addr, addr);
    }
  }

  void check_fetch_addrs(size_t count) {
    for (size_t i = 0; i < fetch_addrs.size() && i < count; ++i) {
      uint32_t addr = DESC_BASE + uint32_t(i % (1u << desc_size)) * 32;
      TB_CHECK(fetch_addrs[i] == addr, "fetch %zu at 0x%08x, expected 0x%08x", i, fetch_addrs[i], addr);
    }
  }

  void check_zeroize_request(int mask, const char* what) {
    TB_CHECK(ctrls.size() == 1 && ctrls[0].zeroize == mask, "%s: %zu requests, mask 0x%x", what, ctrls.size(),
             ctrls.empty() ? -1 : ctrls[0].zeroize);
  }
};

// ======================================================================
// TESTS
// ======================================================================
using Order = tb::AxilDriver<Vdhk_host>::Order;

void test_registers(Bench& b) {
  long& tb_checks = b.tb_checks;
  b.reset();
  // An access in the first cycle after reset
  b.axil.read(REG_ID);
  tb::AxilResult first = b.access_wait();
  TB_CHECK(first.resp == OKAY && first.data == ID_VALUE, "ID after reset: 0x%08x", first.data);

  TB_CHECK(b.read(REG_KEYBUS_TIMEOUT) == KEYBUS_TIMEOUT_RESET, "KEYBUS_TIMEOUT reset value");
  for (uint32_t reg : {REG_CTRL, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_DESC_BASE, REG_DESC_SIZE, REG_DESC_TAIL,
                       REG_DESC_HEAD, REG_COMP_BASE, REG_COMP_SIZE, REG_COMP_HEAD, REG_COMP_COUNT,
                       REG_KEYBUS_LOCK}) {
    TB_CHECK(b.read(reg) == 0, "register 0x%03x not zero after reset", reg);
  }
  TB_CHECK(b.read(REG_STATUS) & STATUS_SWEEP, "STATUS.SWEEP clear right after reset");
  b.wait_sweep();
  TB_CHECK((b.read(REG_STATUS) & (STATUS_SWEEP | STATUS_BUSY)) == 0, "STATUS after sweep");

  // Read and write back in every channel order
  const Order orders[] = {Order::TOGETHER, Order::ADDRESS_FIRST, Order::DATA_FIRST};
  b.axil.max_gap = 3;
  for (int round = 0; round < 12; ++round) {
    Order order = orders[round % 3];
    uint32_t value = uint32_t(b.rng());
    b.write(REG_DESC_BASE, value, OKAY, 0xF, order);
    TB_CHECK(b.read(REG_DESC_BASE) == (value & ~31u), "DESC_BASE keeps bits 31:5");
    b.write(REG_COMP_BASE, value, OKAY, 0xF, order);
    TB_CHECK(b.read(REG_COMP_BASE) == (value & ~15u), "COMP_BASE keeps bits 31:4");
    b.write(REG_KEYBUS_TIMEOUT, value, OKAY, 0xF, order);
    TB_CHECK(b.read(REG_KEYBUS_TIMEOUT) == value, "KEYBUS_TIMEOUT");
    TB_CHECK(b.top->o_keybus_timeout == value, "o_keybus_timeout follows the register");
    b.write(REG_COMP_HEAD, value, OKAY, 0xF, order);
    TB_CHECK(b.read(REG_COMP_HEAD) == (value & 0xFFFF), "COMP_HEAD is 16 bits");
    b.write(REG_COMP_HEAD, 0, OKAY, 0xF, order);  // drained again, so the next base write counts
    b.write(REG_IRQ_ENABLE, value, OKAY, 0xF, order);
    TB_CHECK(b.read(REG_IRQ_ENABLE) == (value & 7), "IRQ_ENABLE is 3 bits");
  }
  b.axil.max_gap = 0;
  b.write(REG_COMP_HEAD, 0);
  b.write(REG_IRQ_ENABLE, 0);

  // Ring sizes from 0 to 8, larger values refused with no effect
  for (uint32_t size = 0; size <= 8; ++size) {
    b.write(REG_DESC_SIZE, size);
    TB_CHECK(b.read(REG_DESC_SIZE) == size, "DESC_SIZE %u", size);
    b.write(REG_COMP_SIZE, size);
    TB_CHECK(b.read(REG_COMP_SIZE) == size, "COMP_SIZE %u", size);
  }
  b.write(REG_DESC_SIZE, 9);
  b.write(REG_COMP_SIZE, 0x100);
  TB_CHECK(b.read(REG_DESC_SIZE) == 8 && b.read(REG_COMP_SIZE) == 8, "refused size write changed the register");

  // Partial strobes are refused with no effect
  b.write(REG_KEYBUS_TIMEOUT, 0x1234'5678);
  for (uint8_t strb : {0x0, 0x1, 0x7, 0xE, 0x8}) {
    b.write(REG_KEYBUS_TIMEOUT, 0xFFFF'FFFF, SLVERR, strb);
  }
  TB_CHECK(b.read(REG_KEYBUS_TIMEOUT) == 0x1234'5678, "partial strobe changed KEYBUS_TIMEOUT");
  b.write(REG_CTRL, CTRL_ABORT, SLVERR, 0x1);
  TB_CHECK(b.ctrls.empty(), "partial strobe on CTRL started an abort");

  // Unmapped offsets, address bits 1:0 and read-only registers
  for (uint32_t addr : {0x03Cu, 0x040u, 0x100u, 0xFFCu, 0x03Fu}) {
    TB_CHECK(b.read(addr, SLVERR) == 0, "unmapped 0x%03x reads non-zero", addr);
    b.write(addr, 0xFFFF'FFFF, SLVERR);
  }
  TB_CHECK(b.read(REG_ID + 3) == ID_VALUE, "address bits 1:0 not ignored on read");
  b.write(REG_KEYBUS_TIMEOUT + 2, 0x0BAD'CAFE);
  TB_CHECK(b.read(REG_KEYBUS_TIMEOUT + 1) == 0x0BAD'CAFE, "address bits 1:0 not ignored on write");
  for (uint32_t addr : {REG_ID, REG_STATUS, REG_DESC_HEAD, REG_COMP_COUNT}) {
    b.write(addr, 0x5555'5555);
  }
  TB_CHECK(b.read(REG_ID) == ID_VALUE && b.read(REG_DESC_HEAD) == 0 && b.read(REG_COMP_COUNT) == 0,
           "read-only register changed");

  // Key-bus lock sets once and stays
  b.write(REG_KEYBUS_LOCK, 0);
  TB_CHECK(b.read(REG_KEYBUS_LOCK) == 0, "KEYBUS_LOCK set by writing 0");
  b.write(REG_KEYBUS_LOCK, 1);
  TB_CHECK(b.read(REG_KEYBUS_LOCK) == 1, "KEYBUS_LOCK not set");
  b.write(REG_KEYBUS_LOCK, 0);
  TB_CHECK(b.read(REG_KEYBUS_LOCK) == 1, "KEYBUS_LOCK cleared by software");

  // Slot metadata in STATUS
  b.slots[1] = {true, 1, 2};
  b.slots[3] = {true, 0, 0};
  uint32_t status = b.read(REG_STATUS);
  TB_CHECK((status >> 8 & 0xF) == 0xA && (status >> 12 & 0xF) == 0x2, "STATUS slot fields 0x%08x", status);
  b.slots[0] = {false, 1, 0};
  status = b.read(REG_STATUS);
  TB_CHECK((status >> 8 & 0xF) == 0xA && (status >> 12 & 0xF) == 0x2, "empty slot shows a policy");
  b.slots[0] = b.slots[1] = b.slots[3] = SlotInfo{};

  // Random back-to-back traffic with response backpressure
  b.axil.ready_percent = 40;
  b.axil.max_gap = 2;
  std::map<uint32_t, uint32_t> expect;
  for (int i = 0; i < 200; ++i) {
    uint32_t value = uint32_t(b.rng());
    b.axil.write(REG_KEYBUS_TIMEOUT, value, 0xF, orders[i % 3]);
    b.axil.read(REG_KEYBUS_TIMEOUT);
    expect[uint32_t(i)] = value;
  }
  for (int i = 0; i < 200; ++i) {
    tb::AxilResult w = b.access_wait();
    tb::AxilResult r = b.access_wait();
    TB_CHECK(w.write && w.resp == OKAY, "back-to-back write %d", i);
    TB_CHECK(!r.write && r.data == expect[uint32_t(i)], "back-to-back read %d: 0x%08x", i, r.data);
  }
  b.axil.ready_percent = 100;
  b.axil.max_gap = 0;
  b.write(REG_KEYBUS_TIMEOUT, KEYBUS_TIMEOUT_RESET);
}

// A mixed ring of good, malformed and refused descriptors, with the ring wrapping
void test_ring_order(Bench& b) {
  long& tb_checks = b.tb_checks;
  b.reset();
  b.wait_sweep();
  b.configure(3, 3);
  b.slots[0] = {true, 0, 1};
  b.slots[2] = {true, 1, 2};
  b.status_by_tag.clear();

  int total = 60;
  for (int i = 0; i < total; ++i) {
    uint16_t tag = uint16_t(0x100 + i);
    int kind = b.rand(0, 13);
    Desc d = make_desc(b.rand(1, 5), b.rand(0, 2), b.rand(0, 3), b.rand(0, 1), tag);
    switch (kind) {
      case 0: d.word[0] = (d.word[0] & ~0xFu) | uint32_t(b.rand(0, 1) ? 0 : b.rand(6, 15)); break;
      case 1: d.word[0] |= 3u << 4; break;
      case 2: d.word[0] |= 1u << (b.rand(0, 1) ? 6 : 13); break;
      case 3: d.word[b.rand(4, 7)] = 1u << b.rand(0, 31); break;
      case 4: d.word[b.rand(1, 2)] += 8; break;
      case 5: d.word[3] += 16; break;
      case 6: d.word[0] = (d.word[0] & ~0x3Fu) | OP_DECAPS | uint32_t(b.rand(0, 2)) << 4; break;
      case 7: b.status_by_tag[tag] = b.rand(4, 11); break;
      case 8: d.word[b.rand(1, 2)] = 0xFFFF'F000u + 16u * uint32_t(b.rand(0, 255)); break;
      case 9: d.word[0] = (d.word[0] & ~0xFu) | OP_ZEROIZE | 3u << 4; break;
      default: break;
    }
    b.posted.push_back(d);
  }

  // Post in bursts, consuming records as software would
  std::vector<Desc> all = b.posted;
  b.posted.clear();
  size_t next = 0;
  while (next < all.size() || b.records.size() < all.size()) {
    uint32_t free = (1u << b.desc_size) - (b.tail - uint32_t(b.read(REG_DESC_HEAD)));
    int burst = b.rand(1, 6);
    bool posted_any = false;
    while (burst-- > 0 && next < all.size() && free > 0) {
      b.post(all[next++]);
      --free;
      posted_any = true;
    }
    if (posted_any) b.doorbell();
    for (int i = 0; i < b.rand(10, 200); ++i) b.tick();
    if (b.records.size() > b.comp_head) b.consume(b.records.size());
    if (b.cycle > 4'000'000) break;
  }
  b.wait_idle();
  b.check_records(0, all.size(), 0);
  TB_CHECK(b.read(REG_DESC_HEAD) == all.size(), "DESC_HEAD after the run");
  TB_CHECK(b.read(REG_COMP_COUNT) == all.size(), "COMP_COUNT after the run");
  b.check_fetch_addrs(all.size());

  // Only the descriptors that pass the host checks reach the sequencer, in ring order
  size_t seen = 0;
  for (const Desc& d : all) {
    if (host_status(d, b.slots, b.lock) != ST_OK) continue;
    TB_CHECK(seen < b.jobs.size() && b.jobs[seen].tag == d.tag(), "job %zu out of order", seen);
    if (seen < b.jobs.size()) {
      const JobSeen& job = b.jobs[seen];
      TB_CHECK(job.opcode == d.opcode() && job.in_addr == d.word[1] && job.out_addr == d.word[2] &&
                   job.key_addr == d.word[3],
               "job %zu fields", seen);
      TB_CHECK(job.policy == effective_policy(d, b.slots, b.lock), "job %zu policy", seen);
    }
    ++seen;
  }
  TB_CHECK(seen == b.jobs.size(), "%zu jobs reached the sequencer, expected %zu", b.jobs.size(), seen);
  TB_CHECK(b.gate_violations == 0, "%ld cycles of stand-in work with the clock enable low", b.gate_violations);
  b.slots[0] = b.slots[2] = SlotInfo{};
}

// The queue stops at eight jobs while the sequencer takes none
void test_queue_full(Bench& b) {
  long& tb_checks = b.tb_checks;
  b.start(4, 5);
  b.seq_stall = true;
  for (int i = 0; i < 12; ++i) b.post(make_desc(OP_ZEROIZE, 0, i & 3, 0, uint16_t(0x200 + i)));
  b.doorbell();
  for (int i = 0; i < 3000; ++i) b.tick();
  TB_CHECK(b.read(REG_DESC_HEAD) == 8, "DESC_HEAD with a full queue");
  uint32_t status = b.read(REG_STATUS);
  TB_CHECK((status >> 4 & 0xF) == 8 && (status & STATUS_BUSY), "STATUS with a full queue 0x%08x", status);
  TB_CHECK(b.top->o_job_valid && b.jobs.empty(), "first job not offered and held");
  b.write_geometry(0x1234'5600, 1, 0x1234'5600, 7);
  TB_CHECK(b.geometry_is(DESC_BASE, 4, COMP_BASE, 5), "ring configuration changed while busy");
  b.seq_stall = false;
  b.wait_idle();
  b.check_records(0, 12, 0);
}

// Fetches wait for a completion entry to be reserved
void test_reservation(Bench& b) {
  long& tb_checks = b.tb_checks;
  b.start(5, 2);
  for (int i = 0; i < 10; ++i) b.post(make_desc(OP_ZEROIZE, 0, 0, 0, uint16_t(0x300 + i)));
  b.doorbell();
  for (int i = 0; i < 3000; ++i) b.tick();
  TB_CHECK(b.records.size() == 4, "%zu records in a ring of four", b.records.size());
  TB_CHECK(b.read(REG_DESC_HEAD) == 4 && b.read(REG_COMP_COUNT) == 4, "fetch ran past the reservation");
  b.consume(2);
  for (int i = 0; i < 3000; ++i) b.tick();
  TB_CHECK(b.read(REG_DESC_HEAD) == 6 && b.records.size() == 6, "two entries freed, two more fetched");
  b.consume(6);
  for (int i = 0; i < 3000; ++i) b.tick();
  b.consume(10);
  b.wait_idle();
  b.check_records(0, 10, 0);
}

// The ring geometry takes writes only with both rings drained
void test_geometry(Bench& b) {
  long& tb_checks = b.tb_checks;
  b.start(3, 3);
  auto geometry_kept = [&](const char* what) {
    b.write_geometry(0x4000'0000, 5, 0x4001'0000, 6);
    TB_CHECK(b.geometry_is(DESC_BASE, 3, COMP_BASE, 3), "ring geometry changed %s", what);
  };

  // Posted and not fetched, with STATUS.BUSY still clear
  b.ring_ready_percent = 0;
  b.post(make_desc(OP_ZEROIZE, 0, 0, 0, 0xA00));
  b.doorbell();
  for (int i = 0; i < 20; ++i) b.tick();
  TB_CHECK(b.read(REG_DESC_HEAD) == 0 && !(b.read(REG_STATUS) & STATUS_BUSY), "descriptor not left waiting");
  geometry_kept("with a descriptor posted");

  // Job running, then its record owed
  b.ring_ready_percent = 70;
  b.job_hold = true;
  bool ok = b.run_until([&] { return b.job_running; }, 2000);
  TB_CHECK(ok, "job did not start");
  TB_CHECK(!b.fetch_addrs.empty() && b.fetch_addrs.back() == DESC_BASE, "descriptor fetched from 0x%08x",
           b.fetch_addrs.empty() ? 0u : b.fetch_addrs.back());
  geometry_kept("with a job running");
  b.comp_stall = true;
  b.job_hold = false;
  ok = b.run_until([&] { return bool(b.top->o_comp_req_valid); }, 2000);
  TB_CHECK(ok, "record not requested");
  geometry_kept("with a record owed");
  b.comp_stall = false;
  ok = b.run_until([&] { return b.records.size() == 1; }, 2000);
  TB_CHECK(ok && b.records[0].addr == COMP_BASE, "record not written at the old base");

  // Written and not consumed
  TB_CHECK((b.read(REG_STATUS) & STATUS_BUSY) == 0, "STATUS.BUSY after the record");
  geometry_kept("with a record not consumed");

  // Both rings drained
  b.consume(1);
  b.write_geometry(0x4000'0000, 5, 0x4001'0000, 6);
  TB_CHECK(b.geometry_is(0x4000'0000, 5, 0x4001'0000, 6), "ring geometry refused with both rings drained");
}

// IRQ_STATUS is write-one-to-clear and o_irq is its enabled OR
void test_interrupt(Bench& b) {
  long& tb_checks = b.tb_checks;
  b.start(3, 3);
  b.post(make_desc(OP_ZEROIZE, 0, 0, 0, 0x400));
  b.post(make_desc(9, 0, 0, 0, 0x401));
  b.doorbell();
  b.wait_idle();
  TB_CHECK(b.read(REG_IRQ_STATUS) == (IRQ_DONE | IRQ_ERROR), "IRQ_STATUS after one good and one bad job");
  TB_CHECK(!b.top->o_irq, "o_irq with every source disabled");
  b.write(REG_IRQ_ENABLE, IRQ_ERROR);
  b.tick();
  TB_CHECK(b.top->o_irq, "o_irq with ERROR enabled");
  b.write(REG_IRQ_STATUS, IRQ_DONE | IRQ_FATAL);
  TB_CHECK(b.read(REG_IRQ_STATUS) == IRQ_ERROR && b.top->o_irq, "clearing DONE cleared ERROR");
  b.write(REG_IRQ_STATUS, IRQ_ERROR);
  b.tick();
  TB_CHECK(b.read(REG_IRQ_STATUS) == 0 && !b.top->o_irq, "o_irq after clearing");
  b.write(REG_IRQ_ENABLE, IRQ_DONE);
  b.consume(2);
  b.post(make_desc(OP_ZEROIZE, 0, 0, 0, 0x402));
  b.doorbell();
  b.wait_idle();
  TB_CHECK(b.read(REG_IRQ_STATUS) == IRQ_DONE && b.top->o_irq, "DONE raises o_irq");
  b.write(REG_IRQ_ENABLE, 0);
  b.tick();
  TB_CHECK(!b.top->o_irq, "o_irq after disabling");
  b.write(REG_IRQ_STATUS, 7);
  b.post(make_desc(OP_KEYGEN, 3, 0, 0, 0x403));
  b.doorbell();
  b.wait_idle();
  uint32_t irq = b.read(REG_IRQ_STATUS);
  TB_CHECK(irq == (IRQ_DONE | IRQ_ERROR), "a failed record sets DONE and ERROR: 0x%x, %zu records, status 0x%08x",
           irq, b.records.size(), b.read(REG_STATUS));
  b.write(REG_IRQ_STATUS, 7);
}

// Abort with a job running and seven queued: every one completes as ABORTED, in order
void test_abort(Bench& b) {
  long& tb_checks = b.tb_checks;
  b.start(4, 4);
  for (int i = 0; i < 12; ++i) b.post(make_desc(OP_ZEROIZE, 0, 0, 0, uint16_t(0x500 + i)));
  b.job_hold = true;
  b.doorbell();
  bool ok = b.run_until([&] { return b.job_running; }, 2000);
  TB_CHECK(ok, "first job did not start");
  b.seq_stall = true;
  for (int i = 0; i < 2000; ++i) b.tick();
  TB_CHECK(b.read(REG_DESC_HEAD) == 8, "queue not full before the abort");
  b.write(REG_CTRL, CTRL_ABORT | 0x5u << 8);
  b.seq_stall = false;
  for (int i = 0; i < 3000; ++i) b.tick();
  TB_CHECK(b.ctrls.size() == 1 && !b.ctrls[0].soft && b.ctrls[0].zeroize == 0x5, "abort request and mask");
  b.wait_idle();
  b.check_records(0, 8, 0, ST_ABORTED);
  b.check_records(8, 4, 8);
  TB_CHECK(b.jobs.size() == 5, "%zu jobs started, expected the aborted one and four after", b.jobs.size());
  TB_CHECK(b.read(REG_IRQ_STATUS) & IRQ_ERROR, "ABORTED records raise ERROR");
  b.write(REG_IRQ_STATUS, 7);
}

// A job that ended OK but whose record is still waiting is reported ABORTED
void test_abort_unwritten(Bench& b) {
  b.start(3, 3);
  b.abort_held_record(make_desc(OP_ZEROIZE, 0, 0, 0, 0x580), "first");
  b.post(make_desc(OP_ZEROIZE, 0, 0, 0, 0x581));
  b.doorbell();
  b.wait_idle();
  b.check_records(0, 1, 0, ST_ABORTED);
  b.check_records(1, 1, 1);
  b.write(REG_IRQ_STATUS, 7);
}

// An IMPORT or KEYGEN that ended OK owns its slot until its record has been issued. An
// abort or a record write error before then clears the slot, and one after it does not.
void test_abort_uncommitted(Bench& b) {
  long& tb_checks = b.tb_checks;

  // Abort with the record held back
  b.start(3, 3);
  b.abort_held_record(make_desc(OP_IMPORT, 1, 2, 0, 0x590), "IMPORT");
  b.wait_idle();
  b.check_zeroize_request(0x4, "abort before the IMPORT record");
  b.check_records(0, 1, 0, ST_ABORTED);

  // Abort with the record already issued
  b.ctrls.clear();
  b.ring_latency_max = 300;
  b.post(make_desc(OP_KEYGEN, 1, 1, 0, 0x591));
  b.doorbell();
  bool ok = b.run_until([&] { return b.comp_busy; }, 3000);
  TB_CHECK(ok, "KEYGEN record not issued");
  b.write(REG_CTRL, CTRL_ABORT);
  b.wait_idle();
  b.ring_latency_max = 40;
  b.check_zeroize_request(0, "abort after the KEYGEN record");
  b.check_records(1, 1, 1);

  // Write error on the record
  b.ctrls.clear();
  b.comp_errors = {b.comp_index};
  b.post(make_desc(OP_IMPORT, 0, 3, 0, 0x592));
  b.doorbell();
  for (int i = 0; i < 3000; ++i) b.tick();
  TB_CHECK(b.read(REG_STATUS) & STATUS_FATAL, "FATAL not set after the IMPORT record write error");
  b.check_zeroize_request(0x8, "record write error");
  b.comp_errors.clear();
  b.soft_reset();
  b.write(REG_IRQ_STATUS, 7);
}

// An abort or a descriptor read error lands at each cycle from three before to three after
// the IMPORT record request is taken. The record and the slot must agree in every alignment:
// a stop ahead of the take gives no OK record and zeroizes the target, one in or after the
// take cycle leaves the OK record and keeps the slot.
void test_stop_at_take(Bench& b) {
  long& tb_checks = b.tb_checks;
  constexpr int IMPORT_SLOT = 1;
  constexpr int TAKE_TICK = 3;

  for (int fatal = 0; fatal < 2; ++fatal) {
    for (int offset = -TAKE_TICK; offset <= TAKE_TICK; ++offset) {
      const char* stop = fatal ? "descriptor read error" : "abort";
      b.reset();
      b.wait_sweep();
      b.configure(3, 3);
      b.status_by_tag.clear();
      b.ctrls.clear();
      b.ring_ready_percent = 100;
      b.comp_stall = true;
      b.post(make_desc(OP_IMPORT, 1, IMPORT_SLOT, 0, uint16_t(0x5A0 + offset)));
      b.doorbell();
      bool ok = b.run_until([&] { return b.top->o_comp_req_valid; }, 3000);
      TB_CHECK(ok, "%s at %+d: IMPORT record not requested", stop, offset);

      // A failing fetch waits in the stand-in until its cycle
      if (fatal) {
        b.desc_errors = {b.fetch_index};
        b.desc_hold = true;
        b.post(make_desc(OP_ZEROIZE, 0, 0, 0, 0x5B0));
        b.doorbell();
        ok = b.run_until([&] { return !b.fetches.empty() && b.fetches.front().due <= b.cycle; }, 3000);
        TB_CHECK(ok, "%s at %+d: failing fetch not issued", stop, offset);
      }

      // Sweep ticks
      uint64_t first = b.cycle;
      for (int tick = 0; tick <= 2 * TAKE_TICK; ++tick) {
        if (tick == TAKE_TICK) b.comp_stall = false;
        if (tick == TAKE_TICK + offset) {
          if (fatal) {
            b.desc_hold = false;
          } else {
            b.axil.write(REG_CTRL, CTRL_ABORT);
          }
        }
        b.tick();
      }
      b.comp_stall = false;
      b.desc_hold = false;
      if (!fatal) {
        tb::AxilResult result = b.access_wait();
        TB_CHECK(result.resp == OKAY, "abort at %+d: CTRL write resp %d", offset, result.resp);
      }
      for (int i = 0; i < 3000; ++i) b.tick();
      b.desc_errors.clear();

      // Aim of the sweep
      uint64_t stop_cycle = fatal ? b.desc_error_cycle : b.ctrl_cycle;
      bool taken = b.take_cycle >= first;
      TB_CHECK(stop_cycle >= first && stop_cycle == first + uint64_t(TAKE_TICK + offset),
               "%s at %+d: stop landed at cycle %ld of the sweep", stop, offset, long(stop_cycle - first));
      if (!fatal || offset >= 0) {
        TB_CHECK(taken && b.take_cycle == first + TAKE_TICK, "%s at %+d: record taken at cycle %ld of the sweep",
                 stop, offset, long(b.take_cycle - first));
      }

      // Record against slot
      bool record_ok = b.records.size() == 1 && b.records[0].status == ST_OK;
      bool record_aborted = b.records.size() == 1 && b.records[0].status == ST_ABORTED;
      int mask = b.ctrls.size() == 1 ? b.ctrls[0].zeroize : -1;
      TB_CHECK(b.ctrls.size() == 1, "%s at %+d: %zu stop requests at the sequencer", stop, offset, b.ctrls.size());
      if (offset < 0) {
        TB_CHECK(fatal ? b.records.empty() : record_aborted, "%s at %+d: %zu records, status %d", stop, offset,
                 b.records.size(), b.records.empty() ? -1 : b.records[0].status);
        TB_CHECK(mask == 1 << IMPORT_SLOT, "%s at %+d: zeroize mask 0x%x, expected 0x%x", stop, offset, mask,
                 1 << IMPORT_SLOT);
      } else {
        TB_CHECK(record_ok, "%s at %+d: %zu records, status %d, expected OK", stop, offset, b.records.size(),
                 b.records.empty() ? -1 : b.records[0].status);
        TB_CHECK(mask == 0, "%s at %+d: zeroize mask 0x%x with the OK record", stop, offset, mask);
      }
    }
  }
  b.ring_ready_percent = 70;
  b.reset();
}

// Soft reset with jobs queued writes no records and rewinds the rings
void test_soft_reset(Bench& b) {
  long& tb_checks = b.tb_checks;
  b.start(4, 4);
  b.write(REG_IRQ_ENABLE, 5);
  b.write(REG_KEYBUS_TIMEOUT, 777);
  for (int i = 0; i < 10; ++i) b.post(make_desc(OP_ZEROIZE, 0, 0, 0, uint16_t(0x600 + i)));
  b.job_hold = true;
  b.doorbell();
  b.run_until([&] { return b.job_running; }, 2000);
  b.seq_stall = true;
  for (int i = 0; i < 2000; ++i) b.tick();
  size_t before = b.records.size();
  b.ctrl_delay_max = 300;
  b.write(REG_CTRL, CTRL_SOFT_RESET | 0xFu << 8);
  b.write(REG_DESC_TAIL, 3);
  b.write(REG_COMP_HEAD, 5);
  TB_CHECK(b.read(REG_DESC_TAIL) == 10 && b.read(REG_COMP_HEAD) == 0, "ring counts written during soft reset");
  b.ctrl_delay_max = 30;
  b.seq_stall = false;
  b.tail = 0;
  b.wait_idle();
  TB_CHECK(b.records.size() == before, "soft reset wrote %zu records", b.records.size() - before);
  TB_CHECK(b.ctrls.size() == 1 && b.ctrls[0].soft && b.ctrls[0].zeroize == 0xF, "soft reset request");
  for (uint32_t reg : {REG_DESC_TAIL, REG_DESC_HEAD, REG_COMP_HEAD, REG_COMP_COUNT}) {
    TB_CHECK(b.read(reg) == 0, "pointer 0x%03x after soft reset", reg);
  }
  TB_CHECK(b.read(REG_DESC_BASE) == DESC_BASE && b.read(REG_COMP_SIZE) == 4 && b.read(REG_IRQ_ENABLE) == 5 &&
               b.read(REG_KEYBUS_TIMEOUT) == 777,
           "configuration lost by soft reset");
  TB_CHECK(b.jobs.size() == 1, "a queued job started during soft reset");

  // The rings start again from entry zero
  b.rewind();
  for (int i = 0; i < 3; ++i) b.post(make_desc(OP_ZEROIZE, 0, 0, 0, uint16_t(0x680 + i)));
  b.doorbell();
  b.wait_idle();
  b.check_records(0, 3, 0);
  b.write(REG_IRQ_ENABLE, 0);
  b.write(REG_IRQ_STATUS, 7);
}

// Descriptor read error: FATAL, no further records, left by soft reset
void test_fatal_read(Bench& b) {
  long& tb_checks = b.tb_checks;
  b.start(4, 4);
  b.seq_stall = true;
  b.desc_errors = {b.fetch_index + 3};
  for (int i = 0; i < 6; ++i) b.post(make_desc(OP_ZEROIZE, 0, 0, 0, uint16_t(0x700 + i)));
  b.doorbell();
  for (int i = 0; i < 2000; ++i) b.tick();
  b.seq_stall = false;
  for (int i = 0; i < 3000; ++i) b.tick();
  uint32_t status = b.read(REG_STATUS);
  TB_CHECK(status & STATUS_FATAL, "FATAL not set after a descriptor read error");
  TB_CHECK(b.read(REG_IRQ_STATUS) & IRQ_FATAL, "IRQ_STATUS.FATAL");
  TB_CHECK(b.records.empty() && b.jobs.empty(), "records or jobs after FATAL");
  TB_CHECK(b.ctrls.size() == 1 && !b.ctrls[0].soft, "FATAL did not clear the sequencer");
  uint32_t head = b.read(REG_DESC_HEAD);
  for (int i = 0; i < 1000; ++i) b.tick();
  TB_CHECK(b.read(REG_DESC_HEAD) == head, "fetches continued after FATAL");
  TB_CHECK((status >> 4 & 0xF) == 0, "STATUS.QUEUED in FATAL");
  TB_CHECK((b.read(REG_STATUS) & STATUS_BUSY) == 0, "STATUS.BUSY stays set in FATAL");
  b.write(REG_CTRL, CTRL_ABORT);
  for (int i = 0; i < 200; ++i) b.tick();
  TB_CHECK(b.ctrls.size() == 1, "ABORT acted on in FATAL");
  b.desc_errors.clear();

  b.soft_reset();
  TB_CHECK((b.read(REG_STATUS) & STATUS_FATAL) == 0, "soft reset did not leave FATAL");
  b.rewind();
  b.post(make_desc(OP_ZEROIZE, 0, 0, 0, 0x780));
  b.doorbell();
  b.wait_idle();
  b.check_records(0, 1, 0);
  b.write(REG_IRQ_STATUS, 7);
}

// Completion write error: FATAL, the failed record is not counted, nothing after it
void test_fatal_write(Bench& b) {
  long& tb_checks = b.tb_checks;
  b.start(4, 4);
  b.comp_errors = {b.comp_index + 2};
  for (int i = 0; i < 6; ++i) b.post(make_desc(OP_ZEROIZE, 0, 0, 0, uint16_t(0x800 + i)));
  b.doorbell();
  for (int i = 0; i < 5000; ++i) b.tick();
  TB_CHECK(b.read(REG_STATUS) & STATUS_FATAL, "FATAL not set after a completion write error");
  TB_CHECK(b.records.size() == 2 && b.read(REG_COMP_COUNT) == 2, "records around the failed write");
  b.check_records(0, 2, 0);
  b.comp_errors.clear();
  b.soft_reset();
  TB_CHECK((b.read(REG_STATUS) & STATUS_FATAL) == 0 && b.read(REG_COMP_COUNT) == 0, "soft reset after FATAL");
  b.write(REG_IRQ_STATUS, 7);
}

// An internal fault from the sequencer is a FATAL event that also sets STATUS.FAULT. The
// running job and the queued ones get no record, and a soft reset leaves FATAL and clears
// FAULT. A fault with no job taken enters FATAL as well, and a descriptor read error leaves
// FAULT clear.
void test_seq_fault(Bench& b) {
  long& tb_checks = b.tb_checks;
  b.start(4, 4);
  for (int i = 0; i < 5; ++i) b.post(make_desc(OP_ZEROIZE, 0, 0, 0, uint16_t(0x880 + i)));
  b.job_hold = true;
  b.doorbell();
  bool ok = b.run_until([&] { return b.job_running; }, 2000);
  TB_CHECK(ok, "fault: first job did not start");
  for (int i = 0; i < 300; ++i) b.tick();
  TB_CHECK(b.read(REG_DESC_HEAD) == 5 && (b.read(REG_STATUS) & (STATUS_FATAL | STATUS_FAULT)) == 0,
           "fault: state before the fault");
  b.seq_faults = {b.cycle + 5};
  for (int i = 0; i < 3000; ++i) b.tick();
  uint32_t status = b.read(REG_STATUS);
  TB_CHECK((status & STATUS_FATAL) && (status & STATUS_FAULT), "fault: STATUS 0x%08x after the fault", status);
  TB_CHECK((status >> 4 & 0xF) == 0, "fault: STATUS.QUEUED %u in FATAL", status >> 4 & 0xF);
  TB_CHECK(b.read(REG_IRQ_STATUS) & IRQ_FATAL, "fault: IRQ_STATUS.FATAL");
  TB_CHECK(b.records.empty() && b.read(REG_COMP_COUNT) == 0, "fault: %zu records written", b.records.size());
  // The running ZEROIZE has passed its checks, so its slot is named
  TB_CHECK(b.ctrls.size() == 1 && !b.ctrls[0].soft && b.ctrls[0].zeroize == 1, "fault: sequencer request");
  TB_CHECK(b.jobs.size() == 1, "fault: %zu jobs started", b.jobs.size());

  // A second fault in FATAL keeps both bits, and an ABORT is still ignored
  b.seq_faults = {b.cycle + 3};
  for (int i = 0; i < 300; ++i) b.tick();
  b.write(REG_CTRL, CTRL_ABORT);
  for (int i = 0; i < 300; ++i) b.tick();
  status = b.read(REG_STATUS);
  TB_CHECK((status & STATUS_FATAL) && (status & STATUS_FAULT), "fault: STATUS 0x%08x after a second fault", status);
  TB_CHECK(b.records.empty(), "fault: records after the second fault");
  b.write(REG_IRQ_STATUS, 7);

  b.soft_reset();
  status = b.read(REG_STATUS);
  TB_CHECK((status & (STATUS_FATAL | STATUS_FAULT)) == 0, "fault: STATUS 0x%08x after the soft reset", status);
  b.rewind();
  b.post(make_desc(OP_ZEROIZE, 0, 0, 0, 0x8A0));
  b.doorbell();
  b.wait_idle();
  b.check_records(0, 1, 0);

  // With no job taken
  b.seq_faults = {b.cycle + 2};
  for (int i = 0; i < 500; ++i) b.tick();
  status = b.read(REG_STATUS);
  TB_CHECK((status & STATUS_FATAL) && (status & STATUS_FAULT), "fault: STATUS 0x%08x after an idle fault", status);
  b.soft_reset();
  TB_CHECK((b.read(REG_STATUS) & (STATUS_FATAL | STATUS_FAULT)) == 0, "fault: idle fault not left");

  // A descriptor read error enters FATAL without FAULT
  b.rewind();
  b.desc_errors = {b.fetch_index};
  b.post(make_desc(OP_ZEROIZE, 0, 0, 0, 0x8B0));
  b.doorbell();
  for (int i = 0; i < 500; ++i) b.tick();
  status = b.read(REG_STATUS);
  TB_CHECK((status & STATUS_FATAL) && !(status & STATUS_FAULT), "fault: STATUS 0x%08x after a read error", status);
  b.desc_errors.clear();
  b.soft_reset();
  b.write(REG_IRQ_STATUS, 7);
}

// o_dma_stop follows each kind of stop from a quiet engine: low in the cycle of the event,
// high from the next one until the sequencer stand-in has answered, and low again before the
// next job is taken.
void test_dma_stop(Bench& b) {
  long& tb_checks = b.tb_checks;
  enum Kind { ABORT, SOFT, DESC_ERROR, COMP_ERROR, FAULT };
  const char* const names[] = {"abort", "soft reset", "descriptor read error", "record write error",
                               "internal fault"};
  for (int kind = ABORT; kind <= FAULT; ++kind) {
    const char* what = names[kind];
    b.start(4, 4);
    b.ctrl_delay_max = 60;
    uint16_t tag = uint16_t(0x900 + 0x10 * kind);
    if (kind == COMP_ERROR) b.comp_errors = {b.comp_index};
    b.post(make_desc(OP_ZEROIZE, 0, 0, 0, tag));
    b.job_hold = kind != COMP_ERROR;
    b.doorbell();
    bool ok = b.run_until([&] { return b.job_running; }, 2000);
    TB_CHECK(ok, "%s: job did not start", what);
    for (int i = 0; i < 20; ++i) b.tick();
    TB_CHECK(!b.top->o_dma_stop, "%s: DMA stop high with a job running", what);
    size_t events = b.stop_events.size();
    uint64_t event = 0;
    if (kind == ABORT || kind == SOFT) {
      // The write takes effect with its second half, here the data of the abort and the
      // address of the soft reset
      auto order = kind == ABORT ? tb::AxilDriver<Vdhk_host>::Order::ADDRESS_FIRST
                                 : tb::AxilDriver<Vdhk_host>::Order::DATA_FIRST;
      b.write(REG_CTRL, kind == ABORT ? CTRL_ABORT : CTRL_SOFT_RESET, OKAY, 0xF, order);
      event = b.last_write_cycle;
    } else if (kind == FAULT) {
      event = b.cycle + 7;
      b.seq_faults = {event};
    } else {
      // A second fetch returns with an error while the first job runs, or the record fails
      if (kind == DESC_ERROR) {
        b.desc_errors = {b.fetch_index};
        b.post(make_desc(OP_ZEROIZE, 0, 0, 0, uint16_t(tag + 1)));
        b.doorbell();
      }
      b.run_until([&] { return b.stop_events.size() > events; }, 2000);
      event = b.stop_events.empty() ? 0 : b.stop_events.back();
      if (kind == DESC_ERROR) {
        TB_CHECK(event == b.desc_error_cycle, "%s: event %lu, read error in %lu", what, (unsigned long)event,
                 (unsigned long)b.desc_error_cycle);
      }
    }
    // The stop from the event cycle to the end of the request, from the history of the monitor
    uint64_t done_cycle = 0;
    bool seen_request = false;
    for (int i = 0; i < 2000; ++i) {
      if (b.top->o_ctrl_valid) seen_request = true;
      if (seen_request && b.ctrl_done_shown && done_cycle == 0) done_cycle = b.cycle;
      b.tick();
      if (done_cycle != 0 && b.cycle > done_cycle + 20) break;
    }
    std::vector<int> trace;
    for (uint64_t c = event; c < b.cycle && c < b.stop_history.size(); ++c) trace.push_back(b.stop_history[c]);
    TB_CHECK(b.stop_events.size() > events && b.stop_events[events] == event,
             "%s: event in cycle %lu not seen by the monitor", what, (unsigned long)event);
    TB_CHECK(seen_request && done_cycle > event, "%s: no request to the sequencer", what);
    TB_CHECK(trace.size() > 2 && trace[0] == 0 && trace[1] == 1,
             "%s: DMA stop %d in the event cycle and %d in the next", what, trace.empty() ? -1 : trace[0],
             trace.size() < 2 ? -1 : trace[1]);
    bool held = true;
    for (uint64_t c = event + 1; c <= done_cycle && c - event < trace.size(); ++c) held = held && trace[c - event];
    TB_CHECK(held, "%s: DMA stop fell before the sequencer answered in cycle %lu", what,
             (unsigned long)done_cycle);
    TB_CHECK(!trace.empty() && trace.back() == 0, "%s: DMA stop still high 20 cycles after the request", what);
    b.desc_errors.clear();
    b.comp_errors.clear();
    b.seq_faults.clear();
    b.job_hold = false;
    b.ctrl_delay_max = 30;
    if (kind == ABORT) {
      b.wait_idle();
      b.check_records(0, 1, 0, ST_ABORTED);
    } else {
      b.soft_reset();
    }
    TB_CHECK(!b.top->o_dma_stop, "%s: DMA stop high once idle", what);
    b.write(REG_IRQ_STATUS, 7);
  }
}

// A doorbell in the sweep waits for its end, and CTRL writes in the sweep are ignored
void test_sweep(Bench& b) {
  long& tb_checks = b.tb_checks;
  b.reset();
  b.sweep_left = 400;
  b.configure(3, 3);
  b.status_by_tag.clear();
  b.ctrls.clear();
  size_t fetched = b.fetch_addrs.size();
  for (int i = 0; i < 3; ++i) b.post(make_desc(OP_ZEROIZE, 3, i, 0, uint16_t(0xA00 + i)));
  b.doorbell();
  b.write(REG_CTRL, CTRL_ABORT | 0xFu << 8);
  for (int i = 0; i < 100; ++i) b.tick();
  TB_CHECK(b.sweep_pending && b.fetch_addrs.size() == fetched, "descriptor taken during the sweep");
  TB_CHECK(b.read(REG_STATUS) & STATUS_SWEEP, "STATUS.SWEEP during the sweep");
  TB_CHECK(b.read(REG_DESC_TAIL) == 3, "doorbell during the sweep not recorded");
  b.wait_sweep();
  b.wait_idle();
  TB_CHECK(b.ctrls.empty(), "CTRL write during the sweep acted on");
  b.check_records(0, 3, 0);
}

// KEYBUS_LOCK forces the key bus on every job and frees key_addr from its check
void test_lock(Bench& b) {
  long& tb_checks = b.tb_checks;
  b.start(3, 4);
  b.slots[1] = {true, 0, 1};
  b.slots[2] = {true, 1, 0};
  // Before the lock: DECAPS follows the slot and a misaligned key_addr is refused
  Desc decaps_memory = make_desc(OP_DECAPS, 1, 1, 1, 0xB00);
  Desc decaps_keybus = make_desc(OP_DECAPS, 0, 2, 0, 0xB01);
  decaps_keybus.word[3] += 16;
  Desc encaps_bad = make_desc(OP_ENCAPS, 2, 0, 0, 0xB02);
  encaps_bad.word[3] += 16;
  for (const Desc& d : {decaps_memory, decaps_keybus, encaps_bad}) b.post(d);
  b.doorbell();
  b.wait_idle();
  b.check_records(0, 3, 0);
  TB_CHECK(b.jobs.size() == 2 && b.jobs[0].policy == 0 && b.jobs[1].policy == 1, "policies without the lock");

  b.write(REG_KEYBUS_LOCK, 1);
  b.lock = true;
  b.consume(3);
  size_t first_job = b.jobs.size();
  for (int op : {OP_KEYGEN, OP_IMPORT, OP_ENCAPS}) {
    Desc d = make_desc(op, 1, 0, 0, uint16_t(0xB10 + op));
    d.word[3] += 16;
    b.post(d);
  }
  b.post(decaps_memory);
  b.doorbell();
  b.wait_idle();
  b.check_records(3, 4, 3);
  TB_CHECK(b.jobs.size() == first_job + 4, "jobs with the lock");
  for (size_t i = first_job; i < b.jobs.size(); ++i) TB_CHECK(b.jobs[i].policy == 1, "job %zu not on the key bus", i);
  b.lock = false;
  b.slots[1] = b.slots[2] = SlotInfo{};
}

// i_rst_n in mid-traffic, then an access in the first cycle after it
void test_reset_traffic(Bench& b) {
  long& tb_checks = b.tb_checks;
  for (int round = 0; round < 6; ++round) {
    b.start(3, 3);
    for (int i = 0; i < 8; ++i) b.post(make_desc(OP_ZEROIZE, 0, 0, 0, uint16_t(0x900 + i)));
    b.doorbell();
    b.write(REG_IRQ_ENABLE, 7);
    for (int i = 0; i < b.rand(5, 400); ++i) b.tick();
    b.write(REG_CTRL, round % 2 ? CTRL_ABORT : 0u);
    for (int i = 0; i < b.rand(0, 40); ++i) b.tick();

    b.reset(b.rand(1, 5));
    if (round % 2) {
      b.axil.write(REG_DESC_BASE, 0x1234'5660, 0xF, Order::TOGETHER);
    } else {
      b.axil.read(REG_DESC_HEAD);
    }
    tb::AxilResult r = b.access_wait();
    TB_CHECK(r.resp == OKAY && (r.write || r.data == 0), "first access after reset (round %d)", round);
    TB_CHECK(b.read(REG_DESC_TAIL) == 0 && b.read(REG_COMP_COUNT) == 0, "pointers after reset");
    TB_CHECK(!b.top->o_desc_req_valid && !b.top->o_comp_req_valid && !b.top->o_job_valid,
             "requests after reset");
    TB_CHECK(b.read(REG_STATUS) & STATUS_SWEEP, "no sweep after reset");
  }
  // A clean run after the last reset
  b.wait_sweep();
  b.configure(3, 3);
  b.status_by_tag.clear();
  for (int i = 0; i < 4; ++i) b.post(make_desc(OP_ZEROIZE, 0, 0, 0, uint16_t(0x980 + i)));
  b.doorbell();
  b.wait_idle();
  b.check_records(0, 4, 0);
}

// DESC_HEAD and COMP_COUNT step from 0xFFFF to 0 with jobs in flight, and records keep
// their ring order, sequence numbers and addresses across the wrap.
void test_count_wrap(Bench& b) {
  long& tb_checks = b.tb_checks;
  b.start(8, 8);
  b.fetch_addrs.clear();
  b.ring_latency_max = 6;
  b.job_length_max = 6;
  const uint32_t total = 0x10000 + 300;
  const size_t wrap = 0x10000;
  const uint64_t fetch_base = b.fetch_index;
  bool head_wrapped = false;
  bool count_wrapped = false;
  size_t last_records = 0;
  uint64_t last_progress = b.cycle;
  while (b.records.size() < total) {
    if (b.records.size() != last_records) {
      last_records = b.records.size();
      last_progress = b.cycle;
    } else if (b.cycle - last_progress > 20000) {
      TB_CHECK(false, "no record for 20,000 cycles after %zu records", last_records);
      break;
    }
    uint32_t room = (1u << b.desc_size) - (b.tail - b.comp_head);
    int burst = b.rand(16, 96);
    bool posted_any = false;
    while (burst-- > 0 && b.tail < total && room > 0) {
      b.post(make_desc(OP_ZEROIZE, 0, int(b.tail & 3), 0, uint16_t(b.tail)));
      --room;
      posted_any = true;
    }
    if (posted_any) b.doorbell();
    for (int i = b.rand(100, 400); i > 0; --i) {
      b.tick();
      size_t arrived = size_t(b.fetch_index - fetch_base) - b.fetches.size();
      if (!head_wrapped && arrived == wrap + 1) {
        head_wrapped = true;
        TB_CHECK(b.records.size() < wrap, "no job in flight when DESC_HEAD wrapped (%zu records)", b.records.size());
      }
      if (!count_wrapped && b.records.size() == wrap) {
        count_wrapped = true;
        TB_CHECK(arrived > wrap, "no job in flight when COMP_COUNT wrapped (%zu arrived)", arrived);
      }
    }
    if (b.records.size() > b.comp_head) b.consume(b.records.size());
  }
  b.wait_idle();
  TB_CHECK(head_wrapped && count_wrapped, "counts did not wrap: %zu records", b.records.size());
  b.check_records(0, total, 0);
  TB_CHECK(b.read(REG_DESC_HEAD) == (total & 0xFFFF) && b.read(REG_COMP_COUNT) == (total & 0xFFFF) &&
               b.read(REG_DESC_TAIL) == (total & 0xFFFF),
           "counts after the wrap");
  b.check_fetch_addrs(total);
  TB_CHECK(b.jobs.size() == total, "%zu jobs reached the sequencer, expected %u", b.jobs.size(), total);
  b.ring_latency_max = 40;
  b.job_length_max = 40;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  uint64_t seed = tb::seed_from_args(argc, argv);
  Bench b(context.get(), seed);
  long& tb_checks = b.tb_checks;

  test_registers(b);
  test_ring_order(b);
  test_queue_full(b);
  test_reservation(b);
  test_geometry(b);
  test_interrupt(b);
  test_abort(b);
  test_abort_unwritten(b);
  test_abort_uncommitted(b);
  test_stop_at_take(b);
  test_soft_reset(b);
  test_fatal_read(b);
  test_fatal_write(b);
  test_seq_fault(b);
  test_dma_stop(b);
  test_sweep(b);
  test_lock(b);
  test_reset_traffic(b);
  test_count_wrap(b);

  TB_CHECK(b.axil.protocol_errors() == 0, "%ld AXI4-Lite protocol errors", b.axil.protocol_errors());
  TB_CHECK(b.stop_late == 0, "%ld stop events without o_dma_stop in the next cycle", b.stop_late);
  TB_CHECK(b.stop_dropped == 0, "%ld cycles of a control request with o_dma_stop low", b.stop_dropped);
  TB_CHECK(b.stop_in_job == 0, "%ld jobs taken with o_dma_stop high", b.stop_in_job);
  TB_CHECK(b.stop_events.size() > 20, "only %zu stop events seen", b.stop_events.size());
  TB_CHECK(b.gate_violations == 0, "%ld cycles of work with a clock enable low", b.gate_violations);
  std::printf("host: %lu cycles\n", (unsigned long)b.cycle);
  return tb::finish("host", tb_checks);
}
