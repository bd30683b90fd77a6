#include <cstdint>
#include <deque>
#include <random>

#include "Vdhk_host_check.h"
#include "tb_check.h"
#include "tb_seed.h"
#include "verilated.h"

#ifndef TEST_NAME
#define TEST_NAME "host_sva"
#endif

// Drives dhk_host through its checker with random legal software, memory and sequencer
// behaviour. The checker asserts the ring, queue, abort and FATAL properties. The harness
// checks that records leave in descriptor order and counts the cases it reached.
namespace {

constexpr uint32_t REG_CTRL = 0x004;
constexpr uint32_t REG_DESC_BASE = 0x014;
constexpr uint32_t REG_DESC_SIZE = 0x018;
constexpr uint32_t REG_DESC_TAIL = 0x01C;
constexpr uint32_t REG_COMP_BASE = 0x024;
constexpr uint32_t REG_COMP_SIZE = 0x028;
constexpr uint32_t REG_COMP_HEAD = 0x02C;
constexpr int SWEEP_CYCLES = 40;

struct Pending {
  int delay;
  bool error;
  uint16_t tag;
  long era;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  long tb_checks = 0;
  std::mt19937_64 rng(tb::seed_from_args(argc, argv));
  auto chance = [&](int one_in) { return rng() % uint64_t(one_in) == 0; };
  // Faults draw from their own stream, so the traffic of the other inputs is unchanged
  std::mt19937_64 fault_rng(tb::seed_from_args(argc, argv) * 3 + 1);
  Vdhk_host_check dut;

  std::deque<Pending> fetches;   // descriptor reads in flight
  std::deque<uint16_t> expected; // tags of arrived descriptors awaiting a record
  int comp_delay = -1;
  bool comp_error = false;
  int job_delay = -1;
  int ctrl_delay = -1;
  int sweep_left = SWEEP_CYCLES;
  long era = 0;  // advanced by a soft reset rewind or FATAL, which strand every taken descriptor
  bool era_end = false;
  int desc_size = 3;
  long records = 0;
  long aborts = 0;
  long soft_resets = 0;
  long fatals = 0;
  long faults = 0;
  long jobs = 0;

  auto reset_state = [&]() {
    fetches.clear();
    expected.clear();
    comp_delay = -1;
    job_delay = -1;
    ctrl_delay = -1;
    sweep_left = SWEEP_CYCLES;
    ++era;
    desc_size = 3;
  };

  dut.i_rst_n = 0;
  dut.i_track_index = 0;
  for (int cycle = 0; cycle < 400000; ++cycle) {
    dut.i_clk = 0;
    dut.eval();

    const bool in_reset = cycle < 2 || chance(60000);
    if (in_reset) {
      dut.i_rst_n = 0;
      dut.i_track_index = uint16_t(rng() % 24);
      reset_state();
    } else {
      dut.i_rst_n = 1;
    }

    // Records an abort owes may still leave after a soft reset is written, in order, so the
    // expected tags are dropped only when the rings are rewound.
    if (!in_reset && dut.o_rewind) era_end = true;

    // SOFTWARE
    dut.i_axil_awvalid = 0;
    dut.i_axil_wvalid = 0;
    dut.i_axil_bready = 1;
    dut.i_axil_arvalid = 0;
    dut.i_axil_rready = 1;
    dut.i_axil_wstrb = 0xF;
    if (!in_reset && dut.o_axil_awready && dut.o_axil_wready && chance(3)) {
      const bool drained = dut.o_desc_tail == dut.o_desc_head && dut.o_comp_head == dut.o_comp_count;
      uint32_t addr = 0;
      uint32_t data = 0;
      const int pick = int(rng() % 100);
      if (pick < 45) {
        const uint16_t posted = uint16_t(dut.o_desc_tail - dut.o_desc_head);
        if (posted < (1u << desc_size)) {
          addr = REG_DESC_TAIL;
          data = uint16_t(dut.o_desc_tail + 1 + rng() % 2);
          if (uint16_t(data - dut.o_desc_head) > (1u << desc_size)) data = uint16_t(dut.o_desc_tail + 1);
        }
      } else if (pick < 85) {
        const uint16_t written = uint16_t(dut.o_comp_count - dut.o_comp_head);
        addr = REG_COMP_HEAD;
        data = uint16_t(dut.o_comp_head + (written ? rng() % (written + 1) : 0));
      } else if (pick < 88 && sweep_left == 0) {
        addr = REG_CTRL;
        data = 1u | uint32_t(rng() % 16) << 8;
        ++aborts;
      } else if (pick < 89 && sweep_left == 0) {
        addr = REG_CTRL;
        data = 2u;
        ++soft_resets;
      } else if (drained) {
        const int which = int(rng() % 4);
        if (which == 0) {
          addr = REG_DESC_SIZE;
          desc_size = int(rng() % 5);
          data = uint32_t(desc_size);
        } else if (which == 1) {
          addr = REG_COMP_SIZE;
          data = uint32_t(rng() % 5);
        } else if (which == 2) {
          addr = REG_DESC_BASE;
          data = uint32_t(rng()) & ~0x1Fu;
        } else {
          addr = REG_COMP_BASE;
          data = uint32_t(rng()) & ~0xFu;
        }
      }
      if (addr != 0) {
        dut.i_axil_awvalid = 1;
        dut.i_axil_wvalid = 1;
        dut.i_axil_awaddr = addr;
        dut.i_axil_wdata = data;
      }
    }

    // DESCRIPTOR READS
    for (auto& fetch : fetches) fetch.delay--;
    dut.i_desc_valid = 0;
    dut.i_desc_error = 0;
    if (!fetches.empty() && fetches.front().delay <= 0) {
      const Pending fetch = fetches.front();
      fetches.pop_front();
      dut.i_desc_valid = 1;
      dut.i_desc_error = fetch.error;
      for (int word = 0; word < 8; ++word) dut.i_desc[word] = 0;
      const uint32_t opcode = 1 + uint32_t(rng() % 6);
      dut.i_desc[0] = opcode | uint32_t(rng() % 4) << 4 | uint32_t(rng() % 4) << 8 |
                      uint32_t(rng() % 2) << 12 | uint32_t(fetch.tag) << 16;
      dut.i_desc[1] = uint32_t(rng() % 4096) << 4;
      dut.i_desc[2] = uint32_t(rng() % 4096) << 4;
      dut.i_desc[3] = uint32_t(rng() % 4096) << 5;
      if (chance(40)) dut.i_desc[5] = 1;
      if (fetch.error) {
        ++fatals;
        era_end = true;
      } else if (fetch.era == era) {
        expected.push_back(fetch.tag);
      }
    }
    dut.i_desc_req_ready = !in_reset && chance(2);
    if (dut.o_desc_req_valid && dut.i_desc_req_ready) {
      fetches.push_back({1 + int(rng() % 6), chance(3000), uint16_t(rng()), era});
    }

    // COMPLETION RECORDS
    dut.i_comp_done = 0;
    dut.i_comp_error = 0;
    if (comp_delay > 0 && --comp_delay == 0) {
      dut.i_comp_done = 1;
      dut.i_comp_error = comp_error;
      if (comp_error) {
        ++fatals;
        era_end = true;
      }
      comp_delay = -1;
    }
    dut.i_comp_req_ready = !in_reset && chance(2);
    if (dut.o_comp_req_valid && dut.i_comp_req_ready) {
      TB_CHECK(!expected.empty() && dut.o_comp_tag == expected.front(),
               "record at cycle %d carries tag %04x", cycle, unsigned(dut.o_comp_tag));
      if (!expected.empty()) expected.pop_front();
      comp_delay = 1 + int(rng() % 4);
      comp_error = chance(5000);
      ++records;
    }

    // SEQUENCER
    dut.i_job_done = 0;
    dut.i_ctrl_done = 0;
    dut.i_sweep_done = 0;
    if (sweep_left > 0 && --sweep_left == 0) dut.i_sweep_done = 1;
    if (job_delay > 0 && --job_delay == 0) {
      dut.i_job_done = 1;
      dut.i_job_status = uint8_t(chance(4) ? rng() % 12 : 0);
      job_delay = -1;
    }
    if (dut.o_ctrl_valid && ctrl_delay < 0) ctrl_delay = 1 + int(rng() % 8);
    if (ctrl_delay > 0 && --ctrl_delay == 0) {
      if (dut.o_ctrl_valid) {
        dut.i_ctrl_done = 1;
        job_delay = -1;
      }
      ctrl_delay = -1;
    }
    dut.i_job_ready = !in_reset && chance(3);
    if (dut.o_job_valid && dut.i_job_ready) {
      job_delay = 2 + int(rng() % 20);
      ++jobs;
    }
    for (int slot = 0; slot < 4; ++slot) {
      if (chance(500)) dut.i_slot_info = uint8_t(rng() % 256);
    }

    // INTERNAL FAULTS of the sequencer, which strand every taken descriptor as FATAL does
    dut.i_seq_fault = !in_reset && fault_rng() % 8000 == 0;
    if (dut.i_seq_fault) {
      ++faults;
      era_end = true;
    }

    if (era_end) {
      ++era;
      expected.clear();
      era_end = false;
    }

    dut.eval();
    dut.i_clk = 1;
    dut.eval();
  }

  TB_CHECK(records > 1000, "only %ld records", records);
  TB_CHECK(jobs > 500, "only %ld jobs", jobs);
  TB_CHECK(aborts > 10 && soft_resets > 10 && fatals > 5 && faults > 5,
           "aborts %ld, soft resets %ld, FATAL %ld, faults %ld", aborts, soft_resets, fatals, faults);
  std::printf("records %ld, jobs %ld, aborts %ld, soft resets %ld, FATAL %ld, faults %ld\n", records, jobs,
              aborts, soft_resets, fatals, faults);
  dut.final();
  return tb::finish(TEST_NAME, tb_checks);
}
