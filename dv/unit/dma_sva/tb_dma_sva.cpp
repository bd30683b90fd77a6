#include <cstdint>
#include <deque>
#include <random>

#include "Vdhk_dma_check.h"
#include "tb_check.h"
#include "tb_seed.h"
#include "verilated.h"

// Runs LOAD, WRITE, STORE_K and ABORT commands, host stops and ring traffic through dhk_dma
// against an in-order memory with random stalls and rare error responses. The checker asserts the
// burst, ordering and ring properties. The harness counts bursts and checks that every
// ring request was answered once.
namespace {

enum Op { DMA_LOAD = 0, DMA_WRITE = 1, DMA_STORE_K = 2, DMA_ABORT = 5 };

uint64_t pack(int op, int part, int pset, uint32_t addr) {
  return uint64_t(addr) << 23 | uint64_t(pset) << 55 | uint64_t(part) << 57 | uint64_t(op) << 60;
}

struct Burst {
  int beats;
  int delay;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  long tb_checks = 0;
  std::mt19937_64 rng(tb::seed_from_args(argc, argv));
  auto chance = [&](int one_in) { return rng() % uint64_t(one_in) == 0; };
  Vdhk_dma_check dut;

  std::deque<Burst> reads;   // accepted read bursts, in order
  int read_beat = 0;
  std::deque<int> writes;    // beats of accepted write bursts still owed data
  std::deque<int> answers;   // delays of write bursts whose data is complete
  int write_beat = 0;
  bool cmd_open = false;
  bool desc_wait = false;
  bool comp_wait = false;
  long desc_out = 0;
  long comp_out = 0;
  long read_bursts = 0;
  long write_bursts = 0;
  long commands = 0;
  long descs = 0;
  long records = 0;
  long stops = 0;
  int wipe_left = 0;  // cycles of the buffer wipe after reset
  int stop_left = 0;

  auto reset_state = [&]() {
    reads.clear();
    writes.clear();
    answers.clear();
    read_beat = 0;
    write_beat = 0;
    cmd_open = false;
    desc_wait = false;
    comp_wait = false;
    desc_out = 0;
    comp_out = 0;
  };

  dut.i_rst_n = 0;
  for (int cycle = 0; cycle < 300000; ++cycle) {
    dut.i_clk = 0;
    dut.eval();

    const bool in_reset = cycle < 2 || chance(60000);
    dut.i_rst_n = !in_reset;

    // A stop from the host, held for a few cycles or one cycle alone
    if (stop_left > 0) --stop_left;
    if (!in_reset && stop_left == 0 && chance(400)) {
      stop_left = chance(2) ? 1 : 1 + int(rng() % 30);
      ++stops;
    }
    dut.i_stop = stop_left > 0;

    // RESULTS
    const bool settled = cycle > 2;
    if (dut.o_done) cmd_open = false;
    if (settled && dut.o_desc_valid) {
      TB_CHECK(desc_out > 0, "descriptor without a request at %d", cycle);
      --desc_out;
      ++descs;
    }
    if (settled && dut.o_comp_done) {
      TB_CHECK(comp_out > 0, "record response without a request at %d", cycle);
      --comp_out;
      ++records;
    }

    // The results above come from the edge before a reset, so the counts are cleared after them
    if (in_reset) reset_state();
    if (in_reset) wipe_left = 100;
    if (!in_reset && wipe_left > 0) --wipe_left;

    // COMMANDS
    dut.i_cmd_valid = 0;
    if (!in_reset && chance(5000)) {
      dut.i_cmd_valid = 1;
      dut.i_cmd = pack(DMA_ABORT, 0, 0, 0);
      cmd_open = true;
    } else if (!in_reset && wipe_left == 0 && !cmd_open && !dut.o_done && chance(20)) {
      const int op = int(rng() % 3);
      uint32_t addr = uint32_t(rng()) & 0xFFFF0000u;
      addr |= uint32_t(rng() % 4096) & (op == DMA_STORE_K ? ~0x1Fu : ~0xFu);
      dut.i_cmd_valid = 1;
      dut.i_cmd = pack(op, int(rng() % 5), int(rng() % 3), addr);
      if (op == DMA_STORE_K) {
        for (int word = 0; word < 8; ++word) dut.i_key[word] = uint32_t(rng());
      }
      cmd_open = true;
      ++commands;
    }

    // Address and data ready first, because the ring ready depends on them
    dut.i_axi_arready = !in_reset && chance(2);
    dut.i_axi_awready = !in_reset && chance(2);
    dut.i_axi_wready = !in_reset && chance(2);

    // RING REQUESTS
    if (!desc_wait && chance(30)) {
      desc_wait = true;
      dut.i_desc_req_addr = uint32_t(rng()) & ~0x1Fu;
    }
    if (!comp_wait && comp_out == 0 && chance(30)) {
      comp_wait = true;
      dut.i_comp_req_addr = uint32_t(rng()) & ~0xFu;
      for (int word = 0; word < 4; ++word) dut.i_comp_req_data[word] = uint32_t(rng());
    }
    dut.i_desc_req_valid = desc_wait && !in_reset;
    dut.i_comp_req_valid = comp_wait && !in_reset;
    dut.i_ring_hold = chance(10);
    dut.eval();
    if (dut.i_desc_req_valid && dut.o_desc_req_ready) {
      desc_wait = false;
      ++desc_out;
    }
    if (dut.i_comp_req_valid && dut.o_comp_req_ready) {
      comp_wait = false;
      ++comp_out;
    }

    // READ CHANNELS
    // A response never comes in the cycle of its own address or last data beat
    for (auto& burst : reads) burst.delay--;
    if (dut.o_axi_arvalid && dut.i_axi_arready) {
      reads.push_back({dut.o_axi_arlen + 1, 1 + int(rng() % 6)});
      ++read_bursts;
    }
    dut.i_axi_rvalid = 0;
    if (!reads.empty() && reads.front().delay <= 0 && !chance(4)) {
      dut.i_axi_rvalid = 1;
      dut.i_axi_rlast = read_beat + 1 == reads.front().beats;
      dut.i_axi_rresp = chance(2000) ? 2 : 0;
      for (int word = 0; word < 4; ++word) dut.i_axi_rdata[word] = uint32_t(rng());
      if (++read_beat == reads.front().beats) {
        reads.pop_front();
        read_beat = 0;
      }
    }

    // WRITE CHANNELS
    if (dut.o_axi_awvalid && dut.i_axi_awready) {
      writes.push_back(dut.o_axi_awlen + 1);
      ++write_bursts;
    }
    for (auto& delay : answers) delay--;
    if (dut.o_axi_wvalid && dut.i_axi_wready) {
      TB_CHECK(!writes.empty(), "write data before its address at %d", cycle);
      if (!writes.empty() && ++write_beat == writes.front()) {
        writes.pop_front();
        answers.push_back(1 + int(rng() % 5));
        write_beat = 0;
      }
    }
    dut.i_axi_bvalid = 0;
    if (!answers.empty() && answers.front() <= 0) {
      dut.i_axi_bvalid = 1;
      dut.i_axi_bresp = chance(2000) ? 2 : 0;
      answers.pop_front();
    }

    dut.eval();
    dut.i_clk = 1;
    dut.eval();
  }

  TB_CHECK(commands > 100 && read_bursts > 1000 && write_bursts > 1000,
           "commands %ld, read bursts %ld, write bursts %ld", commands, read_bursts, write_bursts);
  TB_CHECK(descs > 100 && records > 100, "descriptors %ld, records %ld", descs, records);
  TB_CHECK(stops > 100, "stops %ld", stops);
  std::printf("commands %ld, read bursts %ld, write bursts %ld, descriptors %ld, records %ld, stops %ld\n",
              commands, read_bursts, write_bursts, descs, records, stops);
  dut.final();
  return tb::finish("dma_sva", tb_checks);
}
