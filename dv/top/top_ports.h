#pragma once

#include <cstdint>
#include <deque>
#include <string>
#include <vector>

#include "top_bench.h"

namespace top {

// PORT EVENT LOG
// Every handshake on the AXI4 port, the entropy port and the key bus, with its cycle. Read data
// is matched to its burst by order, since every transfer uses ID 0.
struct PortEvent {
  enum Kind { AR, R_LAST, AW, B, ES_WORD, KB_START };
  Kind kind;
  uint64_t cycle;
  uint32_t addr;
  uint8_t resp;
};

class PortLog {
 public:
  explicit PortLog(Bench& bench) : bench_(bench) {
    bench.monitors.push_back([this] { sample(); });
  }

  const std::vector<PortEvent>& events() const { return events_; }
  size_t size() const { return events_.size(); }

  // Forgets the bursts in flight, as the fabric reset does.
  void reset() {
    reads_.clear();
    writes_.clear();
    kb_prev_ = false;
  }

  // First or last event of a kind at or after `from`, inside [lo, hi), or 0 when none.
  uint64_t first(size_t from, PortEvent::Kind kind, uint32_t lo = 0, uint32_t hi = 0xFFFFFFFFu) const {
    for (size_t i = from; i < events_.size(); ++i) {
      const PortEvent& e = events_[i];
      if (e.kind == kind && e.addr >= lo && e.addr < hi) return e.cycle;
    }
    return 0;
  }
  uint64_t last(size_t from, PortEvent::Kind kind, uint32_t lo = 0, uint32_t hi = 0xFFFFFFFFu) const {
    uint64_t found = 0;
    for (size_t i = from; i < events_.size(); ++i) {
      const PortEvent& e = events_[i];
      if (e.kind == kind && e.addr >= lo && e.addr < hi) found = e.cycle;
    }
    return found;
  }

 private:
  void sample() {
    Vdhk_top* top = bench_.top;
    if (!top->i_rst_n) return;
    uint64_t cycle = bench_.cycle;
    if (top->o_axi_arvalid && top->i_axi_arready) {
      reads_.push_back(top->o_axi_araddr);
      events_.push_back({PortEvent::AR, cycle, top->o_axi_araddr, 0});
    }
    if (top->i_axi_rvalid && top->o_axi_rready && top->i_axi_rlast && !reads_.empty()) {
      events_.push_back({PortEvent::R_LAST, cycle, reads_.front(), uint8_t(top->i_axi_rresp)});
      reads_.pop_front();
    }
    if (top->o_axi_awvalid && top->i_axi_awready) {
      writes_.push_back(top->o_axi_awaddr);
      events_.push_back({PortEvent::AW, cycle, top->o_axi_awaddr, 0});
    }
    if (top->i_axi_bvalid && top->o_axi_bready && !writes_.empty()) {
      events_.push_back({PortEvent::B, cycle, writes_.front(), uint8_t(top->i_axi_bresp)});
      writes_.pop_front();
    }
    if (top->i_es_valid && top->o_es_ready && !top->i_es_error) events_.push_back({PortEvent::ES_WORD, cycle, 0, 0});
    if (top->o_kb_valid && !kb_prev_) events_.push_back({PortEvent::KB_START, cycle, 0, 0});
    kb_prev_ = top->o_kb_valid;
  }

  Bench& bench_;
  std::vector<PortEvent> events_;
  std::deque<uint32_t> reads_;
  std::deque<uint32_t> writes_;
  bool kb_prev_ = false;
};

}  // namespace top
