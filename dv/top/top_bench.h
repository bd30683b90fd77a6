#pragma once

#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "../../sw/include/dhk_regs.h"
#include "Vdhk_top.h"
#include "axi_mem.h"
#include "axil_driver.h"
#include "tb_check.h"
#include "tb_seed.h"
#include "tb_wide.h"
#include "top_tests.h"
#include "verilated.h"

namespace top {

using Bytes = std::vector<uint8_t>;
using Memory = tb::AxiMemory<Vdhk_top>;
using Lite = tb::AxilDriver<Vdhk_top>;

constexpr uint8_t AXI_OKAY = 0;
constexpr uint8_t AXI_SLVERR = 2;
constexpr uint8_t AXI_DECERR = 3;

// ENTROPY SOURCE
// Words come from a fixed-seed generator. A word shown on i_es_valid stays until it is taken.
class EntropySource {
 public:
  EntropySource(Vdhk_top* top, uint64_t seed) : top_(top), rng_(seed) {}

  int valid_percent = 100;

  // Raises i_es_error, as a level, once `words` more words have been taken.
  void fail_after(long words) { fail_at_ = long(taken_.size()) + words; }
  void clear_failure() { fail_at_ = -1; }
  bool failing() const { return fail_at_ >= 0 && long(taken_.size()) >= fail_at_; }

  const std::vector<uint32_t>& taken() const { return taken_; }
  long error_cycles() const { return error_cycles_; }

  void drive() {
    if (!shown_ && (valid_percent >= 100 || int(rng_() % 100) < valid_percent)) {
      shown_ = true;
      word_ = uint32_t(rng_());
    }
    top_->i_es_valid = shown_;
    top_->i_es_data = shown_ ? word_ : uint32_t(rng_());
    top_->i_es_error = failing();
  }

  void sample() {
    if (!top_->o_es_ready) return;
    if (top_->i_es_error) {
      ++error_cycles_;
      return;
    }
    if (shown_) {
      taken_.push_back(word_);
      shown_ = false;
    }
  }

 private:
  Vdhk_top* top_;
  std::mt19937_64 rng_;
  bool shown_ = false;
  uint32_t word_ = 0;
  long fail_at_ = -1;
  long error_cycles_ = 0;
  std::vector<uint32_t> taken_;
};

// KEY-BUS SINK
struct KeyOffer {
  uint64_t start = 0;  // first cycle with o_kb_valid high
  uint64_t end = 0;    // first cycle with it low again
  bool taken = false;
  uint16_t tag = 0;
  std::array<Bytes, 3> shares;
  Bytes key;  // XOR of the three shares, byte j from bits [8j+7:8j]
};

class KeyBusSink {
 public:
  enum class Mode { ALWAYS, NEVER, RANDOM, AFTER };

  KeyBusSink(Vdhk_top* top, uint64_t seed) : top_(top), rng_(seed) {}

  Mode mode = Mode::ALWAYS;
  int ready_percent = 50;  // RANDOM
  int ready_after = 0;     // AFTER: ready from this cycle of the offer on, counting from 0

  const std::vector<KeyOffer>& offers() const { return offers_; }
  bool offering() const { return in_offer_; }
  long protocol_errors() const { return errors_; }

  void drive(uint64_t cycle) {
    bool ready = false;
    switch (mode) {
      case Mode::ALWAYS: ready = true; break;
      case Mode::NEVER: ready = false; break;
      case Mode::RANDOM: ready = int(rng_() % 100) < ready_percent; break;
      case Mode::AFTER: {
        uint64_t age = in_offer_ ? cycle - current_.start : 0;
        ready = top_->o_kb_valid && age >= uint64_t(ready_after);
        break;
      }
    }
    top_->i_kb_ready = ready;
  }

  void sample(uint64_t cycle) {
    bool valid = top_->o_kb_valid;
    if (fall_due_ && valid) error(cycle, "o_kb_valid still high in the cycle after a transfer");
    fall_due_ = false;

    if (!valid) {
      check_quiet(cycle, "key-bus shares or tag not zero while o_kb_valid is low");
      if (in_offer_) {
        current_.end = cycle;
        offers_.push_back(current_);
        in_offer_ = false;
      }
      return;
    }

    if (!in_offer_) {
      in_offer_ = true;
      current_ = KeyOffer{};
      current_.start = cycle;
      current_.tag = top_->o_kb_tag;
      current_.shares = {tb::wide_bytes(top_->o_kb_share0), tb::wide_bytes(top_->o_kb_share1),
                         tb::wide_bytes(top_->o_kb_share2)};
      current_.key.assign(32, 0);
      for (int j = 0; j < 32; ++j) {
        current_.key[j] = current_.shares[0][j] ^ current_.shares[1][j] ^ current_.shares[2][j];
      }
    } else if (top_->o_kb_tag != current_.tag || tb::wide_bytes(top_->o_kb_share0) != current_.shares[0] ||
               tb::wide_bytes(top_->o_kb_share1) != current_.shares[1] ||
               tb::wide_bytes(top_->o_kb_share2) != current_.shares[2]) {
      error(cycle, "key-bus shares or tag changed during an offer");
    }

    if (top_->i_kb_ready) {
      current_.taken = true;
      current_.end = cycle + 1;
      offers_.push_back(current_);
      in_offer_ = false;
      fall_due_ = true;
    }
  }

  // The consumer need not be reset with the engine, so the shares and tag must read zero in
  // every reset cycle as well.
  void sample_reset(uint64_t cycle) { check_quiet(cycle, "key-bus shares or tag not zero in reset"); }

  // A reset withdraws the offer without a transfer.
  void reset(uint64_t cycle) {
    if (in_offer_) {
      current_.end = cycle;
      offers_.push_back(current_);
      in_offer_ = false;
    }
    fall_due_ = false;
  }

 private:
  void error(uint64_t cycle, const char* what) {
    if (errors_ < 20) std::fprintf(stderr, "keybus: cycle %lu: %s\n", (unsigned long)cycle, what);
    ++errors_;
  }

  void check_quiet(uint64_t cycle, const char* what) {
    if (tb::wide_hash(top_->o_kb_share0) != zero_hash_ || tb::wide_hash(top_->o_kb_share1) != zero_hash_ ||
        tb::wide_hash(top_->o_kb_share2) != zero_hash_ || top_->o_kb_tag != 0) {
      error(cycle, what);
    }
  }

  Vdhk_top* top_;
  std::mt19937_64 rng_;
  bool in_offer_ = false;
  bool fall_due_ = false;
  KeyOffer current_;
  std::vector<KeyOffer> offers_;
  long errors_ = 0;
  const uint64_t zero_hash_ = tb::wide_hash(VlWide<8>{});
};

// CLOCKED BENCH
class Bench {
 public:
  Bench(const char* name, int argc, char** argv, uint64_t watchdog_cycles)
      : name_(name),
        seed_(tb::seed_from_args(argc, argv)),
        context_(new VerilatedContext),
        watchdog_(watchdog_cycles) {
    context_->commandArgs(argc, argv);
    // An assertion failure fails the running case and the bench carries on.
    context_->errorLimit(1 << 30);
    tb::cases().assertion_errors = [context = context_.get()] { return long(context->errorCount()); };
    top = new Vdhk_top{context_.get()};
    mem.reset(new Memory(top, seed_ * 7 + 1));
    lite.reset(new Lite(top, seed_ * 7 + 2));
    entropy.reset(new EntropySource(top, seed_ * 7 + 3));
    keybus.reset(new KeyBusSink(top, seed_ * 7 + 4));
    rng.seed(seed_ * 7 + 5);
    mem->config().max_reads = 16;  // the manager must keep itself to eight
    mem->config().max_writes = 16;
    mem->config().data_after_address = true;
    top->i_clk = 0;
    top->i_rst_n = 0;
    top->eval();
  }

  ~Bench() {
    top->final();
    delete top;
  }

  uint64_t seed() const { return seed_; }
  const char* name() const { return name_; }
  VerilatedContext* context() const { return context_.get(); }

  Vdhk_top* top = nullptr;
  std::unique_ptr<Memory> mem;
  std::unique_ptr<Lite> lite;
  std::unique_ptr<EntropySource> entropy;
  std::unique_ptr<KeyBusSink> keybus;
  std::mt19937_64 rng;
  uint64_t cycle = 0;
  long tb_checks = 0;

  // OBSERVATIONS
  std::vector<uint64_t> irq_rises;
  uint64_t write_accept_cycle = 0;  // cycle in which the last register write took effect
  uint32_t write_accept_addr = 0;
  int max_writes_outstanding = 0;
  long port_errors = 0;

  // Hooks that run in every cycle after eval with the clock low, for probes of a test.
  std::vector<std::function<void()>> monitors;

  // Holds every input at its last value, for the quiet window of the idle check.
  bool freeze_inputs = false;

  // CLOCK
  void tick() {
    if (!freeze_inputs) {
      mem->drive(cycle);
      lite->drive();
      entropy->drive();
      keybus->drive(cycle);
    }
    top->i_clk = 0;
    top->eval();
    sample();
    for (auto& monitor : monitors) monitor();
    top->i_clk = 1;
    top->eval();
    ++cycle;
    if (cycle >= watchdog_) {
      ++tb_checks;
      tb::fail(__FILE__, __LINE__, "watchdog: %lu cycles passed, test stopped", (unsigned long)cycle);
      std::fflush(stderr);
      std::exit(finish());
    }
  }

  void ticks(uint64_t count) {
    for (uint64_t i = 0; i < count; ++i) tick();
  }

  bool wait_for(const std::function<bool()>& pred, uint64_t limit, const char* what) {
    uint64_t end = cycle + limit;
    while (!pred()) {
      if (cycle >= end) {
        TB_CHECK(false, "%s: not seen within %lu cycles", what, (unsigned long)limit);
        return false;
      }
      tick();
    }
    return true;
  }

  // RESET
  // The memory model and the register driver are reset alongside, as the fabric reset must be.
  void reset(int cycles, const std::function<void()>& first_cycle_access = nullptr) {
    top->i_rst_n = 0;
    mem->reset();
    lite->reset();
    keybus->reset(cycle);
    reset_tracking();
    for (int i = 0; i < cycles; ++i) tick();
    mem->reset();
    keybus->reset(cycle);
    top->i_rst_n = 1;
    reset_tracking();
    if (first_cycle_access) first_cycle_access();
  }

  // REGISTER ACCESS
  uint32_t read(uint32_t addr, uint8_t* resp = nullptr) {
    lite->read(addr);
    if (!wait_for([&] { return lite->has_result(); }, 2000, "AXI4-Lite read response")) {
      lite->reset();
      return 0;
    }
    tb::AxilResult result = lite->pop_result();
    if (resp) {
      *resp = result.resp;
    } else {
      TB_CHECK(result.resp == AXI_OKAY, "read of 0x%03x answered %d", addr, result.resp);
    }
    return result.data;
  }

  // Picks the order of address and data at random for every write that does not name one.
  bool random_write_order = false;

  uint8_t write(uint32_t addr, uint32_t data, uint8_t strb = 0xF) {
    Lite::Order order = Lite::Order::TOGETHER;
    if (random_write_order) order = Lite::Order(rng() % 3);
    return write(addr, data, strb, order);
  }

  uint8_t write(uint32_t addr, uint32_t data, uint8_t strb, Lite::Order order) {
    lite->write(addr, data, strb, order);
    if (!wait_for([&] { return lite->has_result(); }, 2000, "AXI4-Lite write response")) {
      lite->reset();
      return 0xFF;
    }
    return lite->pop_result().resp;
  }

  void write_ok(uint32_t addr, uint32_t data) {
    uint8_t resp = write(addr, data);
    TB_CHECK(resp == AXI_OKAY, "write of 0x%08x to 0x%03x answered %d", data, addr, resp);
  }

  // CASES
  void plan(const std::vector<std::string>& cases) { tb::plan_cases(name_, cases); }

  // Port rules broken since the last case boundary fail the case that is closing.
  void begin_case(const std::string& name) {
    check_ports();
    top::begin_case(name_, name);
  }

  // VERDICT
  int finish() {
    check_ports();
    std::printf("cycles run: %lu\n", (unsigned long)cycle);
    return top::finish(name_, tb_checks);
  }

 private:
  void port_error(const char* what) {
    if (port_errors < 20) std::fprintf(stderr, "ports: cycle %lu: %s\n", (unsigned long)cycle, what);
    ++port_errors;
  }

  void check_ports() {
    PortCounts now{mem->protocol_errors(), lite->protocol_errors(), keybus->protocol_errors(), port_errors,
                   mem->max_reads_in_flight(), max_writes_outstanding};
    TB_CHECK(now.memory == checked_.memory, "AXI4 memory model saw %ld protocol errors", now.memory - checked_.memory);
    TB_CHECK(now.lite == checked_.lite, "AXI4-Lite driver saw %ld protocol errors", now.lite - checked_.lite);
    TB_CHECK(now.keybus == checked_.keybus, "key-bus sink saw %ld protocol errors", now.keybus - checked_.keybus);
    TB_CHECK(now.ports == checked_.ports, "port monitor saw %ld errors", now.ports - checked_.ports);
    TB_CHECK(now.reads <= 8 || checked_.reads > 8, "%d reads in flight, more than eight", now.reads);
    TB_CHECK(now.writes <= 8 || checked_.writes > 8, "%d writes awaiting response, more than eight", now.writes);
    checked_ = now;
  }

  void reset_tracking() {
    lite_addr_done_ = lite_data_done_ = lite_accepted_ = false;
    writes_outstanding_ = 0;
    irq_prev_ = false;
  }

  // PORT RULES
  void sample() {
    if (!top->i_rst_n) {
      if (top->o_axil_awready || top->o_axil_wready || top->o_axil_arready) port_error("AXI4-Lite ready high in reset");
      if (top->o_axil_bvalid || top->o_axil_rvalid) port_error("AXI4-Lite response valid high in reset");
      if (top->o_axi_awvalid || top->o_axi_wvalid || top->o_axi_arvalid) port_error("AXI4 valid high in reset");
      if (top->o_axi_bready || top->o_axi_rready) port_error("AXI4 ready high in reset");
      if (top->o_es_ready) port_error("o_es_ready high in reset");
      if (top->o_kb_valid) port_error("o_kb_valid high in reset");
      if (top->o_irq) port_error("o_irq high in reset");
      keybus->sample_reset(cycle);
      return;
    }

    mem->sample();
    lite->sample();
    entropy->sample();
    keybus->sample(cycle);

    // Fixed AXI4 attributes
    if (top->o_axi_arvalid && (top->o_axi_arcache != 2 || top->o_axi_arprot != 1)) port_error("AR cache or prot");
    if (top->o_axi_awvalid && (top->o_axi_awcache != 2 || top->o_axi_awprot != 1)) port_error("AW cache or prot");
    if (top->o_axi_wvalid && top->o_axi_wstrb != 0xFFFF) port_error("write strobe not all ones");

    if (top->o_axi_awvalid && top->i_axi_awready) ++writes_outstanding_;
    if (top->i_axi_bvalid && top->o_axi_bready) --writes_outstanding_;
    if (writes_outstanding_ > max_writes_outstanding) max_writes_outstanding = writes_outstanding_;

    // A register write takes effect once its address and data are both in
    if (top->i_axil_awvalid && top->o_axil_awready) {
      lite_addr_done_ = true;
      lite_addr_ = top->i_axil_awaddr;
    }
    if (top->i_axil_wvalid && top->o_axil_wready) lite_data_done_ = true;
    if (lite_addr_done_ && lite_data_done_ && !lite_accepted_) {
      lite_accepted_ = true;
      write_accept_cycle = cycle;
      write_accept_addr = lite_addr_;
    }
    if (top->o_axil_bvalid && top->i_axil_bready) lite_addr_done_ = lite_data_done_ = lite_accepted_ = false;

    if (top->o_irq && !irq_prev_) irq_rises.push_back(cycle);
    irq_prev_ = top->o_irq;
  }

  struct PortCounts {
    long memory = 0;
    long lite = 0;
    long keybus = 0;
    long ports = 0;
    int reads = 0;
    int writes = 0;
  };

  const char* name_;
  uint64_t seed_;
  PortCounts checked_;
  std::unique_ptr<VerilatedContext> context_;
  uint64_t watchdog_;
  bool lite_addr_done_ = false;
  bool lite_data_done_ = false;
  bool lite_accepted_ = false;
  uint32_t lite_addr_ = 0;
  int writes_outstanding_ = 0;
  bool irq_prev_ = false;
};

// CASE LISTS
// A test of fixed cases runs them in order, each opening its own case
struct NamedCase {
  const char* name;
  std::function<void()> run;
};

inline int run_cases(Bench& bench, const std::vector<NamedCase>& cases) {
  std::vector<std::string> names;
  for (const NamedCase& c : cases) names.push_back(c.name);
  bench.plan(names);
  for (const NamedCase& c : cases) {
    bench.begin_case(c.name);
    c.run();
  }
  return bench.finish();
}

}  // namespace top
