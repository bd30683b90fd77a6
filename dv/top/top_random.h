#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "dhk_model.h"
#include "top_bench.h"
#include "top_keys.h"
#include "top_scoreboard.h"
#include "top_software.h"

namespace top {

// Random job mix on one seed, checked job by job against the model by the scoreboard.
class RandomRun {
 public:
  static constexpr int MIN_JOBS = 300;
  static constexpr uint64_t WATCHDOG = 60000000;
  static constexpr uint64_t BATCH_LIMIT = 4000000;  // cycles one batch may take
  static constexpr uint32_t DESC_RING = 0x00010000;
  static constexpr uint32_t COMP_RING = 0x00020000;
  static constexpr uint32_t BUFFERS = 0x01000000;
  static constexpr uint32_t KEYS = 0x00800000;

  RandomRun(const char* test, const char* label, int argc, char** argv)
      : bench(test, argc, argv, WATCHDOG),
        tb_checks(bench.tb_checks),
        sw(bench),
        test_(test),
        label_(label),
        rng_(bench.seed() * 13 + 3),
        host_rng_(bench.seed() * 29 + 11) {
    for (int i = 1; i < argc; ++i) verbose_ = verbose_ || std::string(argv[i]) == "+trace_jobs";
    for (int pset = 0; pset < 3; ++pset) {
      for (int i = 0; i < 3; ++i) pool_[size_t(pset)].push_back(model_key(pset, bench.seed() * 100 + uint64_t(pset * 10 + i)));
    }
    worlds_.push_back(Slots{});
    plan_ = Slots{};

    // Batch sizes, drawn up front so that every case is named before the run
    int total = 0;
    while (total < MIN_JOBS) {
      int size = 4 + int(rng_() % 9);
      sizes_.push_back(size);
      total += size;
    }
    std::vector<std::string> names;
    for (size_t b = 0; b < sizes_.size(); ++b) names.push_back(case_name(b));
    tb::plan_cases(test_, names);
  }

  Bench bench;
  long& tb_checks;
  Software sw;

  int run() {
    sw.power_up();
    sw.desc_base = DESC_RING;
    sw.comp_base = COMP_RING;
    entropy_base_ = long(bench.entropy->taken().size());
    bench.monitors.push_back([this] { watch(); });
    bench.mem->read_error_rule = [this](const tb::AxiTxn& txn) { return fault_rule(txn, read_faults_); };
    bench.mem->write_error_rule = [this](const tb::AxiTxn& txn) { return fault_rule(txn, write_faults_); };
    bench.random_write_order = true;

    long jobs_run = 0;
    for (size_t b = 0; b < sizes_.size(); ++b) {
      top::begin_case(test_, case_name(b));
      batch(sizes_[b]);
      jobs_run += sizes_[b];
    }
    print_case_time();
    tb::end_case();
    std::printf("%s: %ld jobs in %zu batches, statuses:", label_.c_str(), jobs_run, sizes_.size());
    for (int s = 0; s < 12; ++s) std::printf(" %s %ld", status_name(uint32_t(s)), status_counts_[size_t(s)]);
    std::printf("\n%s: %ld aborts, %ld soft resets, %ld key-bus offers, at most %ld jobs fetched and not completed\n",
                label_.c_str(), aborts_, soft_resets_, long(bench.keybus->offers().size()), max_queued_);
    std::printf("%s: %ld batches with KEYBUS_LOCK, %ld jobs judged under it and %ld either way, %ld interrupt rises, "
                "%ld IRQ_STATUS reads, %ld clears, %ld IRQ_ENABLE writes, o_irq moved by a write %ld times at once "
                "and %ld times a cycle later\n",
                label_.c_str(), lock_batches_, locked_jobs_, either_lock_jobs_, long(bench.irq_rises.size()),
                irq_reads_, irq_clears_, irq_enable_writes_, irq_write_prompt_, irq_write_late_);
    return bench.finish();
  }

 private:
  struct FaultPoint {
    uint32_t addr;
    uint8_t resp;
  };
  struct Stop {
    bool soft;
    uint64_t cycle;
    uint32_t mask;
    bool zeroized;
  };
  struct Write {
    uint32_t addr;
    uint64_t cycle;
    uint32_t status;  // first byte of the first beat, the status of a record
  };

  std::string case_name(size_t batch) const {
    char text[32];
    std::snprintf(text, sizeof text, "%s_batch%02zu", label_.c_str(), batch);
    return text;
  }

  uint32_t pick(uint32_t count) { return uint32_t(rng_() % count); }
  bool chance(int percent) { return int(rng_() % 100) < percent; }

  // The interrupt service and the lock draw from their own generator, so that they shift no
  // draw of the job stream.
  uint32_t host_pick(uint32_t count) { return uint32_t(host_rng_() % count); }
  bool host_chance(int percent) { return int(host_rng_() % 100) < percent; }

  // MONITOR
  bool in_desc_ring(uint32_t addr) const { return addr >= DESC_RING && addr < DESC_RING + 256 * DHK_DESC_BYTES; }
  bool in_comp_ring(uint32_t addr) const { return addr >= COMP_RING && addr < COMP_RING + 256 * DHK_COMP_BYTES; }

  void watch() {
    Vdhk_top* top = bench.top;
    if (!top->i_rst_n) {
      irq_status_ = irq_enable_ = irq_set_due_ = 0;
      irq_level_before_ = false;
      return;
    }
    watch_irq();
    if (top->o_axi_arvalid && top->i_axi_arready && in_desc_ring(top->o_axi_araddr)) {
      fetches_.push_back(bench.cycle);
      long queued = long(fetches_.size()) - long(record_b_.size());
      batch_queued_ = std::max(batch_queued_, queued);
    }
    if (top->o_axi_awvalid && top->i_axi_awready) writes_.push_back({top->o_axi_awaddr, bench.cycle, 0xFF});
    // W beats follow the address order, and no beat comes before its address
    if (top->o_axi_wvalid && top->i_axi_wready && w_burst_ < writes_.size()) {
      if (!w_beat_) writes_[w_burst_].status = top->o_axi_wdata[0] & 0xFF;
      w_beat_ = true;
      if (top->o_axi_wlast) {
        ++w_burst_;
        w_beat_ = false;
      }
    }
    if (top->i_axi_bvalid && top->o_axi_bready && !writes_.empty()) {
      Write write = writes_.front();
      writes_.pop_front();
      if (w_burst_ > 0) --w_burst_;
      if (in_comp_ring(write.addr)) {
        // IRQ_STATUS takes the causes of the record in the next cycle
        irq_set_due_ = DHK_IRQ_DONE_MASK | (write.status != DHK_ST_OK ? DHK_IRQ_ERROR_MASK : 0);
        record_aw_.push_back(write.cycle);
        record_b_.push_back(bench.cycle);
        marks_.push_back(long(bench.entropy->taken().size()));
        arm_entropy();
      }
    }
  }

  // INTERRUPT
  // The IRQ_STATUS seen by a read accepted in this cycle, and the enables, are those left by the
  // cycles before it. A record sets its causes in the cycle after its write response, and a
  // register write changes them in the cycle it is accepted, with a cause winning over a clear
  // in the same cycle. o_irq must show the new condition from the cycle a record's causes read
  // back, and within one cycle of the readback after a register write.
  void watch_irq() {
    Vdhk_top* top = bench.top;
    uint64_t now = bench.cycle;
    bool level = (irq_status_ & irq_enable_) != 0;
    bool lag = level != irq_level_before_ && irq_write_cycle_ + 1 == now;
    bool irq = top->o_irq != 0;
    if (lag) ++(irq == level ? irq_write_prompt_ : irq_write_late_);
    if (irq != level && !(lag && irq == irq_level_before_) && irq_line_errors_++ < 10) {
      TB_CHECK(false, "o_irq %d in cycle %lu, IRQ_STATUS 0x%x and IRQ_ENABLE 0x%x give %d", int(irq),
               (unsigned long)now, irq_status_, irq_enable_, int(level));
    }
    irq_level_before_ = level;

    if (top->i_axil_arvalid && top->o_axil_arready && (top->i_axil_araddr & 0xFFC) == DHK_REG_IRQ_STATUS) {
      irq_read_want_ = irq_status_;
    }
    if (top->i_axil_wvalid && top->o_axil_wready) lite_wdata_ = top->i_axil_wdata;
    uint32_t clear = 0;
    if (bench.write_accept_cycle == now) {
      uint32_t addr = bench.write_accept_addr & 0xFFC;
      if (addr == DHK_REG_IRQ_STATUS) clear = lite_wdata_;
      if (addr == DHK_REG_IRQ_ENABLE) irq_enable_ = lite_wdata_ & IRQ_BITS;
      if (addr == DHK_REG_IRQ_STATUS || addr == DHK_REG_IRQ_ENABLE) irq_write_cycle_ = now;
    }
    irq_status_ = ((irq_status_ & ~clear) | irq_set_due_) & IRQ_BITS;
    irq_set_due_ = 0;
  }

  // Software reads IRQ_STATUS, checks it against the causes so far and clears some of them.
  void service_irq() {
    uint32_t seen = bench.read(DHK_REG_IRQ_STATUS);
    ++irq_reads_;
    TB_CHECK(seen == irq_read_want_, "IRQ_STATUS read 0x%x, records and clears give 0x%x", seen, irq_read_want_);
    if (host_chance(70)) {
      uint32_t roll = host_pick(4);
      uint32_t clear = roll == 0 ? IRQ_BITS : roll == 1 ? host_pick(8) : seen;
      bench.write_ok(DHK_REG_IRQ_STATUS, clear | (host_chance(10) ? 0xFFFFFFF8u : 0));
      ++irq_clears_;
    }
    if (host_chance(4)) {
      bench.write_ok(DHK_REG_IRQ_ENABLE, host_pick(8));
      ++irq_enable_writes_;
    }
  }

  // The next job to run takes its entropy fault, if it has one, from its first word on.
  void arm_entropy() {
    size_t next = record_b_.size();
    if (armed_ == long(next)) return;
    RandomJob* job = find(uint16_t(next));
    if (!job || !job->posted) {
      bench.entropy->clear_failure();
      return;
    }
    armed_ = long(next);
    if (job->fault == Fault::ENTROPY) {
      bench.entropy->fail_after(job->entropy_after);
    } else {
      bench.entropy->clear_failure();
    }
  }

  RandomJob* find(uint16_t number) {
    for (auto& job : batch_) {
      if (job.posted && !job.resolved && job.number == number) return &job;
    }
    return nullptr;
  }

  static bool within(uint32_t first, uint64_t end, uint32_t base, size_t bytes) {
    return bytes != 0 && first >= base && end <= uint64_t(base) + bytes;
  }

  static uint8_t fault_rule(const tb::AxiTxn& txn, const std::vector<FaultPoint>& faults) {
    uint32_t end = txn.addr + 16u * uint32_t(txn.len + 1);
    for (const auto& fault : faults) {
      if (fault.addr >= txn.addr && fault.addr < end) return fault.resp;
    }
    return 0;
  }

  // BUFFERS
  uint32_t buffer(size_t bytes) {
    uint32_t addr = (next_buffer_ + 16u * pick(256)) & ~15u;
    next_buffer_ = addr + uint32_t(bytes) + 16;
    if (next_buffer_ > BUFFERS + 0x00C00000) next_buffer_ = BUFFERS;
    return addr;
  }

  uint32_t key_address() {
    uint32_t addr = next_key_;
    next_key_ += 64;
    if (next_key_ >= KEYS + 0x00100000) next_key_ = KEYS;
    return addr;
  }

  // GENERATION
  RandomJob make_job() {
    RandomJob job;
    Descriptor& d = job.desc;
    d.tag = tag_++;
    d.slot = pick(4);
    d.policy = pick(2);
    d.pset = pick(3);
    uint32_t roll = pick(100);
    d.opcode = roll < 36 ? DHK_OP_DECAPS : roll < 56 ? DHK_OP_ENCAPS : roll < 74 ? DHK_OP_IMPORT
               : roll < 88 ? DHK_OP_KEYGEN : DHK_OP_ZEROIZE;
    SlotKey& planned = plan_[d.slot];
    const ModelKey& key = pool_[d.pset][pick(3)];

    switch (d.opcode) {
      case DHK_OP_DECAPS: {
        if (planned.valid) d.pset = uint32_t(planned.pset);
        if (chance(6)) d.pset = (d.pset + 1 + pick(2)) % 3;
        size_t bytes = dhk::params(int(d.pset)).ct_bytes;
        uint32_t kind = pick(100);
        if (planned.valid && !planned.dk.empty() && int(d.pset) == planned.pset && kind < 70) {
          Bytes m = random_bytes(rng_, 32);
          Bytes ek(planned.dk.begin() + long(dk_ek_offset(planned.pset)),
                   planned.dk.begin() + long(dk_hash_offset(planned.pset)));
          job.input = dhk::mlkem_encaps(planned.pset, ek, m.data()).c;
          if (kind < 15) job.input = flip_bit(planned.pset, job.input, chance(50), rng_);
        } else {
          job.input = random_bytes(rng_, bytes);
        }
        break;
      }
      case DHK_OP_ENCAPS:
        job.input = key.pair.ek;
        if (chance(8)) put12(job.input, 0, pick(256 * uint32_t(dhk::params(int(d.pset)).k)), uint16_t(3329 + pick(767)));
        break;
      case DHK_OP_IMPORT: {
        job.input = key.pair.dk;
        int k = dhk::params(int(d.pset)).k;
        uint32_t kind = pick(100);
        if (kind < 12) {
          job.input[dk_hash_offset(int(d.pset)) + pick(32)] ^= uint8_t(1 + pick(255));
        } else if (kind < 17) {
          put12(job.input, dk_ek_offset(int(d.pset)), pick(256 * uint32_t(k)), uint16_t(3329 + pick(767)));
        } else if (kind < 27) {
          // s values from q to 4095 reduce to the same key
          for (size_t i = 0; i < size_t(256 * k); ++i) {
            uint16_t value = get12(job.input, 0, i);
            if (value < 4096 - dhk::Q && chance(30)) put12(job.input, 0, i, uint16_t(value + dhk::Q));
          }
        }
        break;
      }
      default:
        break;
    }

    // Buffers
    size_t in_size = input_bytes(d);
    size_t out_size = output_bytes(d);
    if (in_size) d.in_addr = buffer(in_size);
    if (out_size) d.out_addr = buffer(out_size);
    d.key_addr = key_address();
    if (in_size) bench.mem->write_bytes(d.in_addr, job.input);
    if (out_size) bench.mem->write_bytes(d.out_addr, Bytes(out_size, 0xC3));
    bench.mem->write_bytes(d.key_addr, Bytes(DHK_K_BYTES, 0x3C));

    // Faults, at most one a job
    uint32_t fault = pick(100);
    job.fault_resp = chance(50) ? AXI_SLVERR : AXI_DECERR;
    if (fault < 6 && in_size) {
      job.fault = Fault::READ;
      job.fault_addr = d.in_addr + 16u * pick(uint32_t(in_size / 16));
    } else if (fault < 12 && out_size) {
      job.fault = Fault::WRITE_OUT;
      job.fault_addr = d.out_addr + 16u * pick(uint32_t(out_size / 16));
    } else if (fault < 17 && (d.opcode == DHK_OP_ENCAPS || d.opcode == DHK_OP_DECAPS)) {
      job.fault = Fault::WRITE_KEY;
      job.fault_addr = d.key_addr;
    } else if (fault < 22 && entropy_words(d.opcode) > 0) {
      job.fault = Fault::ENTROPY;
      job.entropy_after = long(pick(uint32_t(entropy_words(d.opcode))));
    }

    // Descriptor faults
    if (chance(9)) {
      switch (pick(8)) {
        case 0: d.opcode = chance(20) ? 0 : 6 + pick(10); break;
        case 1: {
          uint32_t bit;
          do bit = pick(16); while (!(DHK_DESC_RSVD_MASK >> bit & 1));
          d.word0_extra = 1u << bit;
          break;
        }
        case 2: d.reserved[pick(4)] = 1u << pick(32); break;
        case 3: d.pset = 3; break;
        case 4: d.in_addr += 8; break;
        case 5: d.out_addr += 8; break;
        case 6: d.key_addr += 16; break;
        default: d.in_addr = 0xFFFFFFF0u; break;
      }
    }

    // Planned slot state, for the choice of later ciphertexts
    bool clean = job.fault == Fault::NONE && d.word0_extra == 0 && d.pset != 3 && d.opcode <= DHK_OP_ZEROIZE &&
                 d.opcode >= DHK_OP_KEYGEN;
    if (d.opcode == DHK_OP_IMPORT || d.opcode == DHK_OP_KEYGEN) {
      planned = clean && d.opcode == DHK_OP_IMPORT && dhk::dk_hash_ok(int(d.pset), job.input)
                    ? SlotKey{true, int(d.pset), d.policy, job.input}
                    : SlotKey{};
    }
    if (d.opcode == DHK_OP_ZEROIZE) planned = SlotKey{};

    if (job.fault == Fault::READ || job.fault == Fault::WRITE_OUT || job.fault == Fault::WRITE_KEY) {
      (job.fault == Fault::READ ? read_faults_ : write_faults_).push_back({job.fault_addr, job.fault_resp});
    }
    return job;
  }

  // Per-batch timing of memory, register port, entropy source and key bus
  void configure_batch() {
    tb::AxiMemConfig& mem = bench.mem->config();
    mem.latency = 1 + int(pick(200));
    mem.ready_percent = 25 + int(pick(76));
    mem.valid_percent = 25 + int(pick(76));
    bench.lite->ready_percent = 30 + int(pick(71));
    bench.lite->max_gap = int(pick(4));
    bench.entropy->valid_percent = 20 + int(pick(81));
    bench.keybus->mode = KeyBusSink::Mode::RANDOM;
    static const int READY[] = {100, 60, 10, 2, 0};
    static const uint32_t TIMEOUT[] = {0, 1, 7, 40, 300, DHK_KEYBUS_TIMEOUT_RESET};
    bench.keybus->ready_percent = READY[pick(5)];
    keybus_timeout_ = TIMEOUT[pick(bench.keybus->ready_percent == 0 ? 5 : 6)];
    bench.write_ok(DHK_REG_KEYBUS_TIMEOUT, keybus_timeout_);
    bench.write_ok(DHK_REG_IRQ_ENABLE, host_pick(8));
    ++irq_enable_writes_;

    sw.desc_log2 = chance(15) ? 8 : pick(5);
    sw.comp_log2 = chance(15) ? 8 : pick(5);
    bench.write_ok(DHK_REG_DESC_BASE, sw.desc_base);
    bench.write_ok(DHK_REG_DESC_SIZE, sw.desc_log2);
    bench.write_ok(DHK_REG_COMP_BASE, sw.comp_base);
    bench.write_ok(DHK_REG_COMP_SIZE, sw.comp_log2);
    for (uint32_t i = 0; i < (1u << sw.comp_log2); ++i) sw.poison_record(uint16_t(sw.comp_head + i));
  }

  // BATCH
  void batch(int size) {
    long errors_before = bench.mem->protocol_errors() + bench.lite->protocol_errors() +
                         bench.keybus->protocol_errors() + bench.port_errors;
    offers_start_ = bench.keybus->offers().size();
    writes_start_ = bench.mem->write_log().size();
    batch_queued_ = 0;
    read_faults_.clear();
    write_faults_.clear();
    stops_.clear();
    batch_.clear();
    configure_batch();
    for (int i = 0; i < size; ++i) batch_.push_back(make_job());
    if (verbose_) {
      std::printf("  batch of %d: latency %d ready %d valid %d, key-bus ready %d timeout %u, rings %u %u\n", size,
                  bench.mem->config().latency, bench.mem->config().ready_percent, bench.mem->config().valid_percent,
                  bench.keybus->ready_percent, keybus_timeout_, sw.desc_log2, sw.comp_log2);
    }

    // One abort or soft reset in some batches, at a random time after the first doorbell
    uint32_t roll = pick(100);
    bool stop_planned = roll < 25;
    bool stop_soft = roll < 10;
    uint64_t stop_after = pick(60000);
    uint32_t stop_mask = chance(50) ? 0 : pick(16);
    uint64_t first_doorbell = NEVER;

    // KEYBUS_LOCK under traffic in some batches, drawn apart from the job stream
    bool lock_planned = host_chance(LOCK_PERCENT);
    uint64_t lock_after = host_pick(20000);

    uint64_t deadline = bench.cycle + BATCH_LIMIT;
    size_t posted = 0;
    uint64_t next_post = bench.cycle;
    while (std::any_of(batch_.begin(), batch_.end(), [](const RandomJob& j) { return !j.resolved; })) {
      if (bench.cycle > deadline) {
        TB_CHECK(false, "batch of %d jobs not finished within %lu cycles", size, (unsigned long)BATCH_LIMIT);
        recover();
        break;
      }

      if (posted < batch_.size() && bench.cycle >= next_post) {
        uint16_t head = uint16_t(bench.read(DHK_REG_DESC_HEAD));
        uint32_t room = (1u << sw.desc_log2) - uint16_t(sw.tail - head);
        uint32_t count = std::min<uint32_t>(room, 1 + pick(uint32_t(batch_.size() - posted)));
        for (uint32_t i = 0; i < count; ++i) {
          RandomJob& job = batch_[posted++];
          job.number = sw.post(job.desc);
          job.posted = true;
        }
        if (count) {
          arm_entropy();
          uint64_t accepted = sw.doorbell();
          for (auto& job : batch_) {
            if (job.posted && job.doorbell_cycle == NEVER) job.doorbell_cycle = accepted;
          }
          if (first_doorbell == NEVER) first_doorbell = accepted;
        }
        next_post = bench.cycle + pick(1200);
      }

      if (stop_planned && first_doorbell != NEVER && bench.cycle >= first_doorbell + stop_after) {
        stop_planned = false;
        if (stop_soft) {
          soft_reset(stop_mask, false);
        } else {
          bench.write_ok(DHK_REG_CTRL, DHK_CTRL_ABORT_MASK | stop_mask << DHK_CTRL_ZEROIZE_SHIFT);
          stops_.push_back({false, bench.write_accept_cycle, stop_mask, false});
          ++aborts_;
          if (verbose_) std::printf("  abort mask 0x%x at cycle %lu\n", stop_mask, (unsigned long)bench.write_accept_cycle);
        }
      }

      if (lock_planned && first_doorbell != NEVER && bench.cycle >= first_doorbell + lock_after) {
        lock_planned = false;
        set_lock();
      }

      collect();
      if (bench.top->o_irq || host_chance(10)) service_irq();
      bench.ticks(50 + pick(400));
    }

    // Quiet engine, then the slot bits against every state the scoreboard allows
    bench.wait_for(
        [&] {
          uint32_t status = sw.status();
          return (status & DHK_STATUS_BUSY_MASK) == 0 && DHK_FIELD(status, STATUS_QUEUED) == 0 &&
                 !bench.keybus->offering();
        },
        BATCH_LIMIT, "idle engine at the end of a batch");
    for (auto& stop : stops_) zeroize(stop);
    service_irq();
    uint32_t status = sw.status();
    uint32_t valid = DHK_FIELD(status, STATUS_SLOT_VALID);
    if (verbose_) std::printf("  batch end: STATUS 0x%08x, %zu states\n", status, worlds_.size());
    uint32_t policy = DHK_FIELD(status, STATUS_SLOT_POLICY);
    std::vector<Slots> kept;
    for (const auto& world : worlds_) {
      uint32_t want_valid = 0, want_policy = 0;
      for (uint32_t s = 0; s < DHK_KEYSLOTS; ++s) {
        if (world[s].valid) want_valid |= 1u << s;
        if (world[s].valid && world[s].policy == DHK_POLICY_KEYBUS) want_policy |= 1u << s;
      }
      if (want_valid == valid && want_policy == policy) kept.push_back(world);
    }
    TB_CHECK(!kept.empty(), "STATUS slot valid 0x%x policy 0x%x, scoreboard expects valid 0x%x policy 0x%x", valid,
             policy, slot_bits(worlds_.front(), false), slot_bits(worlds_.front(), true));
    if (kept.empty()) {
      zeroize_all();
      kept.push_back(Slots{});
    }
    worlds_ = kept;
    plan_ = worlds_.front();

    // Every offer belongs to a job of this batch
    const auto& offers = bench.keybus->offers();
    for (size_t i = offers_start_; i < offers.size(); ++i) {
      bool known = std::any_of(batch_.begin(), batch_.end(),
                               [&](const RandomJob& job) { return job.desc.tag == offers[i].tag; });
      TB_CHECK(known, "key-bus offer with tag 0x%04x that no job of the batch carries", offers[i].tag);
    }
    // Writes outside the buffers
    const auto& write_log = bench.mem->write_log();
    uint64_t ring_end = COMP_RING + (uint64_t(DHK_COMP_BYTES) << sw.comp_log2);
    for (size_t i = writes_start_; i < write_log.size(); ++i) {
      uint32_t first = write_log[i].addr;
      uint64_t end = first + 16u * uint64_t(write_log[i].len + 1);
      bool inside = first >= COMP_RING && end <= ring_end;
      for (const auto& job : batch_) {
        const Descriptor& d = job.desc;
        inside = inside || within(first, end, d.out_addr, output_bytes(d)) ||
                 within(first, end, d.key_addr, DHK_K_BYTES);
      }
      TB_CHECK(inside, "write burst of %d beats at 0x%08x outside the completion ring and the buffers of the batch",
               write_log[i].len + 1, first);
    }

    TB_CHECK(batch_queued_ <= long(DHK_QUEUE_DEPTH), "%ld descriptors fetched and not completed, queue depth %u",
             batch_queued_, DHK_QUEUE_DEPTH);
    max_queued_ = std::max(max_queued_, batch_queued_);
    long errors_after = bench.mem->protocol_errors() + bench.lite->protocol_errors() +
                        bench.keybus->protocol_errors() + bench.port_errors;
    TB_CHECK(errors_after == errors_before, "%ld protocol errors on the ports in this batch",
             errors_after - errors_before);
    bench.mem->clear_written();

    uint32_t lock = bench.read(DHK_REG_KEYBUS_LOCK);
    TB_CHECK(lock == (lock_cycle_ != NEVER ? DHK_KEYBUS_LOCK_MASK : 0), "KEYBUS_LOCK reads 0x%x at the end of a batch %s",
             lock, lock_cycle_ != NEVER ? "that set it" : "that never set it");
    if (lock_cycle_ != NEVER) clear_lock();
  }

  // KEYBUS LOCK
  // Set once in a batch, and kept through soft resets until i_rst_n at the end of the batch.
  void set_lock() {
    bench.write_ok(DHK_REG_KEYBUS_LOCK, host_chance(50) ? DHK_KEYBUS_LOCK_MASK : 0xFFFFFFFFu);
    lock_cycle_ = bench.write_accept_cycle;
    ++lock_batches_;
    if (verbose_) std::printf("  KEYBUS_LOCK set at cycle %lu\n", (unsigned long)lock_cycle_);
    uint32_t lock = bench.read(DHK_REG_KEYBUS_LOCK);
    TB_CHECK(lock == DHK_KEYBUS_LOCK_MASK, "KEYBUS_LOCK reads 0x%x after it was set", lock);
  }

  // Only i_rst_n clears the lock. The engine is idle, so the fabric reset loses nothing, and the
  // next batch starts from empty slots.
  void clear_lock() {
    bench.write_ok(DHK_REG_KEYBUS_LOCK, 0);
    uint32_t lock = bench.read(DHK_REG_KEYBUS_LOCK);
    TB_CHECK(lock == DHK_KEYBUS_LOCK_MASK, "KEYBUS_LOCK reads 0x%x after a write of zero", lock);
    sw.power_up();
    lock_cycle_ = NEVER;
    uint32_t status = sw.status();
    TB_CHECK(bench.read(DHK_REG_KEYBUS_LOCK) == 0 && bench.read(DHK_REG_IRQ_STATUS) == 0 &&
                 bench.read(DHK_REG_IRQ_ENABLE) == 0 && status == 0 && !bench.top->o_irq,
             "after i_rst_n: KEYBUS_LOCK, IRQ_STATUS, IRQ_ENABLE or STATUS (0x%08x) not at reset, or o_irq high", status);
    new_epoch();
    worlds_.assign(1, Slots{});
    plan_ = Slots{};
  }

  enum class LockClass { OFF, ON, EITHER };

  // The lock applies to a job whose checks run after the write. They run after the record of
  // the job ahead and before the job's own record is issued.
  LockClass lock_class(const RandomJob& job) const {
    if (lock_cycle_ == NEVER) return LockClass::OFF;
    size_t n = job.number;
    uint64_t previous_b = n == 0 ? 0 : (n - 1 < record_b_.size() ? record_b_[n - 1] : NEVER);
    uint64_t aw = n < record_aw_.size() ? record_aw_[n] : NEVER;
    if (job.doorbell_cycle > lock_cycle_ || (previous_b != NEVER && previous_b >= lock_cycle_)) return LockClass::ON;
    if (aw < lock_cycle_) return LockClass::OFF;
    return LockClass::EITHER;
  }

  // Four ZEROIZE jobs start the next batch from empty slots, so that it is judged on its own.
  void zeroize_all() {
    uint16_t first = sw.tail;
    for (uint32_t slot = 0; slot < DHK_KEYSLOTS; ++slot) {
      while (uint16_t(sw.tail - uint16_t(bench.read(DHK_REG_DESC_HEAD))) >= (1u << sw.desc_log2)) bench.ticks(100);
      Descriptor desc;
      desc.opcode = DHK_OP_ZEROIZE;
      desc.slot = slot;
      desc.tag = tag_++;
      sw.post(desc);
      sw.doorbell();
    }
    bench.wait_for(
        [&] {
          uint16_t count = sw.comp_count();
          while (sw.comp_head != count) {
            Record record = sw.record_at(sw.comp_head);
            sw.poison_record(sw.comp_head);
            TB_CHECK(record.status == DHK_ST_OK && record.opcode == DHK_OP_ZEROIZE,
                     "ZEROIZE %u before the next batch: status %s", uint16_t(sw.comp_head - first),
                     status_name(record.status));
            ++sw.comp_head;
          }
          bench.write_ok(DHK_REG_COMP_HEAD, sw.comp_head);
          return sw.comp_head == sw.tail;
        },
        200000, "four ZEROIZE records");
    TB_CHECK(sw.slot_valid() == 0, "slots still valid after four ZEROIZE jobs");
  }

  static uint32_t slot_bits(const Slots& slots, bool policy) {
    uint32_t bits = 0;
    for (uint32_t s = 0; s < DHK_KEYSLOTS; ++s) {
      if (slots[s].valid && (!policy || slots[s].policy == DHK_POLICY_KEYBUS)) bits |= 1u << s;
    }
    return bits;
  }

  void zeroize(Stop& stop) {
    if (stop.zeroized) return;
    stop.zeroized = true;
    for (auto& world : worlds_) {
      for (uint32_t s = 0; s < DHK_KEYSLOTS; ++s) {
        if (stop.mask >> s & 1) world[s] = SlotKey{};
      }
    }
    std::vector<Slots> unique;
    for (const auto& world : worlds_) add_unique(unique, world);
    worlds_ = unique;
  }

  // RECORDS
  void collect() {
    uint16_t count = sw.comp_count();
    if (count == sw.comp_head) return;
    while (sw.comp_head != count) {
      Record record = sw.record_at(sw.comp_head);
      sw.poison_record(sw.comp_head);
      RandomJob* job = find(sw.comp_head);
      TB_CHECK(job != nullptr, "record %u (tag 0x%04x status %s) for no posted job", sw.comp_head, record.tag,
               status_name(record.status));
      if (job) resolve(*job, &record);
      ++sw.comp_head;
    }
    bench.write_ok(DHK_REG_COMP_HEAD, sw.comp_head);
  }

  Observed observe(const RandomJob& job, const Record* record) {
    const Descriptor& d = job.desc;
    Observed seen;
    if (record) seen.record = *record;
    size_t n = job.number;
    long begin = n == 0 ? entropy_base_ : (n - 1 < marks_.size() ? marks_[n - 1] : entropy_base_);
    long end = n < marks_.size() ? marks_[n] : long(bench.entropy->taken().size());
    const auto& taken = bench.entropy->taken();
    if (begin <= end) seen.words.assign(taken.begin() + begin, taken.begin() + end);
    const auto& offers = bench.keybus->offers();
    for (size_t i = offers_start_; i < offers.size(); ++i) {
      if (offers[i].tag != d.tag) continue;
      ++seen.offers_with_tag;
      seen.offer = &offers[i];
    }
    seen.key_written = bench.mem->written_in(d.key_addr, DHK_K_BYTES);
    seen.key_bytes = bench.mem->read_bytes(d.key_addr, DHK_K_BYTES);
    size_t out_size = output_bytes(d);
    if (out_size) seen.out_bytes = bench.mem->read_bytes(d.out_addr, out_size);
    seen.keybus_timeout = keybus_timeout_;
    return seen;
  }

  AbortClass classify(const RandomJob& job, bool& running, Stop** after) {
    size_t n = job.number;
    uint64_t b = n < record_b_.size() ? record_b_[n] : NEVER;
    uint64_t aw = n < record_aw_.size() ? record_aw_[n] : NEVER;
    uint64_t fetch = n < fetches_.size() ? fetches_[n] : NEVER;
    uint64_t previous_b = n == 0 ? 0 : (n - 1 < record_b_.size() ? record_b_[n - 1] : NEVER);
    AbortClass result = AbortClass::NONE;
    running = false;
    *after = nullptr;
    for (auto& stop : stops_) {
      if (stop.soft) continue;
      if (aw > stop.cycle && !stop.zeroized && !*after) *after = &stop;
      if (b < stop.cycle) continue;
      if (previous_b < stop.cycle && job.doorbell_cycle <= stop.cycle) running = true;
      if (aw <= stop.cycle) {
        result = std::max(result, AbortClass::EITHER);
      } else if (fetch < stop.cycle) {
        result = AbortClass::MUST;
      } else if (job.doorbell_cycle <= stop.cycle) {
        result = std::max(result, AbortClass::EITHER);
      }
    }
    return result;
  }

  void resolve(RandomJob& job, const Record* record) {
    job.resolved = true;
    const Descriptor& d = job.desc;
    char what[96];
    std::snprintf(what, sizeof what, "job %u tag 0x%04x %s set %u slot %u", job.number, d.tag, opcode_name(d.opcode),
                  d.pset, d.slot);

    TB_CHECK(record->tag == d.tag && record->seq == job.number && record->opcode == (d.opcode & 0xF) &&
                 record->slot == d.slot && record->reserved_zero,
             "%s: record tag 0x%04x seq %u opcode %u slot %u reserved zero %d", what, record->tag, record->seq,
             record->opcode, record->slot, record->reserved_zero);
    if (record->status < 12) ++status_counts_[record->status];

    bool running = false;
    Stop* after = nullptr;
    AbortClass abort_class = classify(job, running, &after);
    // A job that runs after an abort sees the abort's zeroize
    if (after && record->status != DHK_ST_ABORTED) zeroize(*after);

    LockClass lock = lock_class(job);
    if (lock == LockClass::ON) ++locked_jobs_;
    if (lock == LockClass::EITHER) ++either_lock_jobs_;
    job.keybus_lock = lock == LockClass::ON;
    std::vector<RandomJob> variants(1, job);
    if (lock == LockClass::EITHER) {
      variants.push_back(job);
      variants.back().keybus_lock = true;
    }

    Observed seen = observe(job, record);
    if (verbose_) {
      Outcome want = predict(job, worlds_.front(), seen);
      std::printf("  %s policy %u fault %d/%ld: %s, expected %s, abort class %d, running %d, lock %d, %zu states, %zu words, cycle %lu\n",
                  what, d.policy, int(job.fault), job.entropy_after, status_name(record->status), status_name(want.status),
                  int(abort_class), int(running), int(lock), worlds_.size(), seen.words.size(), (unsigned long)bench.cycle);
    }
    std::vector<Slots> next;
    Findings first;
    for (const auto& world : worlds_) {
      for (const auto& variant : variants) {
        Outcome want = predict(variant, world, seen);
        Findings found = compare(variant, want, seen, abort_class);
        if (found.empty()) {
          for (const auto& slots : apply(variant, want, seen, running, world)) add_unique(next, slots);
        } else if (&world == &worlds_.front() && &variant == &variants.front()) {
          first = found;
        }
      }
    }
    if (next.empty()) {
      for (const auto& text : first.list) TB_CHECK(false, "%s: %s", what, text.c_str());
      Outcome want = predict(job, worlds_.front(), seen);
      next = apply(job, want, seen, running, worlds_.front());
    }
    worlds_ = next;
    if (worlds_.size() > 16) worlds_.resize(16);
  }

  static const char* opcode_name(uint32_t opcode) {
    static const char* names[] = {"bad opcode", "KEYGEN", "IMPORT", "ENCAPS", "DECAPS", "ZEROIZE"};
    return opcode <= DHK_OP_ZEROIZE ? names[opcode] : "bad opcode";
  }

  // SOFT RESET
  // Records written before it are judged as usual. The jobs left get none, and only the
  // running one may have touched its slot.
  void soft_reset(uint32_t mask, bool lost) {
    ++soft_resets_;
    bench.write_ok(DHK_REG_CTRL, DHK_CTRL_SOFT_RESET_MASK | mask << DHK_CTRL_ZEROIZE_SHIFT);
    uint64_t at = bench.write_accept_cycle;
    if (verbose_) std::printf("  soft reset mask 0x%x at cycle %lu\n", mask, (unsigned long)at);
    bench.wait_for([&] { return (sw.status() & DHK_STATUS_BUSY_MASK) == 0; }, 200000, "end of the soft reset");
    TB_CHECK(bench.read(DHK_REG_COMP_COUNT) == 0 && bench.read(DHK_REG_DESC_HEAD) == 0,
             "COMP_COUNT or DESC_HEAD not zero after a soft reset");

    while (sw.comp_head < record_b_.size()) {
      Record record = sw.record_at(sw.comp_head);
      RandomJob* job = find(sw.comp_head);
      if (job) resolve(*job, &record);
      ++sw.comp_head;
    }
    size_t running = record_b_.size();
    for (auto& job : batch_) {
      if (!job.posted || job.resolved) continue;
      job.resolved = true;
      if (lost) continue;
      Observed seen = observe(job, nullptr);
      bool ok = seen.key_written == 0 || seen.key_written == DHK_K_BYTES;
      if (seen.key_written == DHK_K_BYTES && !worlds_.empty()) {
        Outcome want = predict(job, worlds_.front(), seen);
        ok = want.key_known ? seen.key_bytes == want.key : true;
      }
      TB_CHECK(ok, "job %u tag 0x%04x dropped by a soft reset left %zu bytes of K or a wrong K", job.number,
               job.desc.tag, seen.key_written);
      TB_CHECK(lock_class(job) != LockClass::ON || seen.key_written == 0,
               "job %u tag 0x%04x under KEYBUS_LOCK dropped by a soft reset left %zu bytes of K in memory", job.number,
               job.desc.tag, seen.key_written);
      bool clears = job.desc.opcode == DHK_OP_IMPORT || job.desc.opcode == DHK_OP_KEYGEN ||
                    job.desc.opcode == DHK_OP_ZEROIZE;
      if (clears && job.number == running && job.doorbell_cycle <= at) {
        std::vector<Slots> next;
        for (const auto& world : worlds_) {
          add_unique(next, world);
          Slots cleared = world;
          cleared[job.desc.slot & 3] = SlotKey{};
          add_unique(next, cleared);
        }
        worlds_ = next;
      }
    }
    Stop stop{true, at, mask, false};
    zeroize(stop);

    new_epoch();
    for (auto& s : stops_) s.zeroized = true;
  }

  // New ring epoch
  void new_epoch() {
    sw.forget_counts();
    for (uint32_t i = 0; i < (1u << sw.comp_log2); ++i) sw.poison_record(uint16_t(i));
    fetches_.clear();
    writes_.clear();
    w_burst_ = 0;
    w_beat_ = false;
    record_aw_.clear();
    record_b_.clear();
    marks_.clear();
    armed_ = -1;
    bench.entropy->clear_failure();
    entropy_base_ = long(bench.entropy->taken().size());
  }

  void recover() {
    soft_reset(0, true);
    for (auto& job : batch_) job.resolved = true;
    zeroize_all();
    worlds_.assign(1, Slots{});
  }

  std::string test_;
  std::string label_;
  std::mt19937_64 rng_;
  std::mt19937_64 host_rng_;
  std::array<std::vector<ModelKey>, 3> pool_;
  std::vector<int> sizes_;
  std::vector<Slots> worlds_;
  Slots plan_;
  std::vector<RandomJob> batch_;
  std::vector<FaultPoint> read_faults_, write_faults_;
  std::vector<Stop> stops_;
  size_t offers_start_ = 0;
  size_t writes_start_ = 0;
  uint32_t keybus_timeout_ = DHK_KEYBUS_TIMEOUT_RESET;
  uint16_t tag_ = 1;
  uint32_t next_buffer_ = BUFFERS;
  uint32_t next_key_ = KEYS;

  // Monitor, per ring epoch
  std::vector<uint64_t> fetches_;
  std::deque<Write> writes_;
  size_t w_burst_ = 0;  // bursts of writes_ whose data is all sent
  bool w_beat_ = false;
  std::vector<uint64_t> record_aw_, record_b_;
  std::vector<long> marks_;
  long armed_ = -1;
  long entropy_base_ = 0;

  long batch_queued_ = 0;
  long max_queued_ = 0;
  bool verbose_ = false;
  std::array<long, 12> status_counts_{};
  long aborts_ = 0;
  long soft_resets_ = 0;

  // Interrupt and lock, over the whole run
  static constexpr uint32_t IRQ_BITS = DHK_IRQ_DONE_MASK | DHK_IRQ_ERROR_MASK | DHK_IRQ_FATAL_MASK;
  static constexpr int LOCK_PERCENT = 20;
  uint32_t irq_status_ = 0;
  uint32_t irq_enable_ = 0;
  uint32_t irq_set_due_ = 0;
  uint32_t irq_read_want_ = 0;
  uint32_t lite_wdata_ = 0;
  uint64_t irq_write_cycle_ = NEVER;
  bool irq_level_before_ = false;
  long irq_line_errors_ = 0;
  long irq_write_prompt_ = 0;  // register writes that moved o_irq in the cycle they read back
  long irq_write_late_ = 0;    // and one cycle later
  long irq_reads_ = 0;
  long irq_clears_ = 0;
  long irq_enable_writes_ = 0;
  uint64_t lock_cycle_ = NEVER;
  long lock_batches_ = 0;
  long locked_jobs_ = 0;
  long either_lock_jobs_ = 0;
};

}  // namespace top
