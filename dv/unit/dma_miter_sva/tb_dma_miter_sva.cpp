#include <cstdint>
#include <cstdio>
#include <deque>
#include <random>

#include "Vdhk_dma_miter.h"
#include "tb_check.h"
#include "tb_seed.h"
#include "verilated.h"

// Runs LOAD, WRITE, STORE_K, STREAM, PACK and ABORT commands, host stops and ring traffic
// through both copies of the miter against one in-order memory with random stalls and rare
// error responses. Each copy reads its own data and packs its own coefficients, words and keys.
// The miter asserts that the handshakes and the control registers agree, and the harness
// compares the handshake outputs itself.
namespace {

constexpr int Q = 3329;
constexpr int CYCLES = 300000;

enum Op { DMA_LOAD = 0, DMA_WRITE = 1, DMA_STORE_K = 2, DMA_STREAM = 3, DMA_PACK = 4, DMA_ABORT = 5 };
enum Format {
  FMT_WORD = 0,
  FMT_RAW = 1,
  FMT_DECOMPRESS = 2,
  FMT_DECODE_CHECK = 3,
  FMT_DECODE_REDUCE = 4,
  FMT_COMPRESS = 5,
  FMT_ENCODE = 6
};

const int WIDTHS[] = {1, 4, 5, 10, 11};

uint64_t pack(int op, int part, int pset, uint32_t addr, int format, int width, int word, int count) {
  return uint64_t(op) << 60 | uint64_t(part) << 57 | uint64_t(pset) << 55 | uint64_t(addr) << 23 |
         uint64_t(format) << 20 | uint64_t(width) << 16 | uint64_t(word) << 9 | uint64_t(count);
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
  auto same = [](uint32_t pair) { return (pair & 1) == (pair >> 1); };
  Vdhk_dma_miter dut;

  std::deque<Burst> reads;  // accepted read bursts, in order
  int read_beat = 0;
  std::deque<int> writes;   // beats of accepted write bursts still owed data
  std::deque<int> answers;  // delays of write bursts whose data is complete
  int write_beat = 0;
  bool cmd_open = false;
  bool desc_wait = false;
  bool comp_wait = false;
  long issued[6] = {};
  long stream_items = 0;
  long bursts = 0;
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
  };

  dut.i_rst_n = 0;
  for (int cycle = 0; cycle < CYCLES; ++cycle) {
    dut.i_clk = 0;
    dut.eval();

    const bool in_reset = cycle < 2 || chance(60000);

    // HANDSHAKES OF THE PREVIOUS EDGE
    if (dut.i_rst_n) {
      TB_CHECK(same(dut.o_done) && same(dut.o_busy) && same(dut.o_fault), "done, busy or fault apart at %d", cycle);
      TB_CHECK(same(dut.o_desc_req_ready) && same(dut.o_desc_valid), "descriptor apart at %d",
               cycle);
      TB_CHECK(same(dut.o_comp_req_ready) && same(dut.o_comp_done), "record apart at %d", cycle);
      TB_CHECK(same(dut.o_axi_arvalid) && same(dut.o_axi_awvalid) && same(dut.o_axi_wvalid),
               "AXI valid apart at %d", cycle);
      if (dut.o_axi_arvalid & 1) {
        TB_CHECK((dut.o_axi_arlen & 0xFF) == (dut.o_axi_arlen >> 8), "AR length apart at %d", cycle);
      }
      if (dut.o_axi_awvalid & 1) {
        TB_CHECK((dut.o_axi_awlen & 0xFF) == (dut.o_axi_awlen >> 8), "AW length apart at %d", cycle);
      }
      if (dut.o_axi_wvalid & 1) TB_CHECK(same(dut.o_axi_wlast), "WLAST apart at %d", cycle);
    }

    dut.i_rst_n = !in_reset;
    if (in_reset) reset_state();
    if (dut.o_done & 1) cmd_open = false;
    if (in_reset) wipe_left = 100;
    if (!in_reset && wipe_left > 0) --wipe_left;

    // A stop from the host, held for a few cycles or one cycle alone
    if (stop_left > 0) --stop_left;
    if (!in_reset && stop_left == 0 && chance(400)) {
      stop_left = chance(2) ? 1 : 1 + int(rng() % 30);
      ++stops;
    }
    dut.i_stop = stop_left > 0;

    // COMMANDS
    dut.i_cmd_valid = 0;
    if (!in_reset && chance(6000)) {
      dut.i_cmd_valid = 1;
      dut.i_cmd = pack(DMA_ABORT, 0, 0, 0, 0, 0, 0, 0);
      cmd_open = true;
      ++issued[DMA_ABORT];
    } else if (!in_reset && wipe_left == 0 && !cmd_open && !(dut.o_done & 1) && chance(20)) {
      const int op = int(rng() % 5);
      uint32_t addr = uint32_t(rng()) & 0xFFFF0000u;
      addr |= uint32_t(rng() % 4096) & (op == DMA_STORE_K ? ~0x1Fu : ~0xFu);
      int format = 0;
      int width = 0;
      int count = 0;
      int word = 0;
      if (op == DMA_STREAM) {
        // A checked stream is long enough that both copies hold a field of q or more, as
        // m_ek_modulus_public needs
        format = int(rng() % 5);
        width = WIDTHS[rng() % 5];
        count = format == FMT_WORD ? 1 + int(rng() % 150) : 1 + int(rng() % 256);
        if (format == FMT_DECODE_CHECK) count = 192 + int(rng() % 65);
        word = int(rng() % 16);
        stream_items += count;
      } else if (op == DMA_PACK) {
        const int pick = int(rng() % 3);
        format = pick == 0 ? FMT_WORD : pick == 1 ? FMT_COMPRESS : FMT_ENCODE;
        width = WIDTHS[rng() % 5];
        count = format == FMT_WORD ? 2 * (1 + int(rng() % 50)) : 256;
        word = int(rng() % 40);
      }
      dut.i_cmd_valid = 1;
      dut.i_cmd = pack(op, int(rng() % 5), int(rng() % 3), addr, format, width, word, count);
      if (op == DMA_STORE_K) {
        for (int w = 0; w < 16; ++w) dut.i_key[w] = uint32_t(rng());
      }
      cmd_open = true;
      ++issued[op];
    }

    // JOB STREAMS INTO PACK
    dut.i_coef_valid = chance(2);
    dut.i_word_valid = chance(2);
    dut.i_coef = uint32_t(rng() % Q) | uint32_t(rng() % Q) << 12;
    for (int w = 0; w < 4; ++w) dut.i_word[w] = uint32_t(rng());

    // Address and data ready first, because the ring ready depends on them
    dut.i_axi_arready = !in_reset && chance(2);
    dut.i_axi_awready = !in_reset && chance(2);
    dut.i_axi_wready = !in_reset && chance(2);

    // RING REQUESTS
    if (!desc_wait && chance(30)) {
      desc_wait = true;
      dut.i_desc_req_addr = uint32_t(rng()) & ~0x1Fu;
    }
    if (!comp_wait && chance(30)) {
      comp_wait = true;
      dut.i_comp_req_addr = uint32_t(rng()) & ~0xFu;
      for (int w = 0; w < 8; ++w) dut.i_comp_req_data[w] = uint32_t(rng());
    }
    dut.i_desc_req_valid = desc_wait && !in_reset;
    dut.i_comp_req_valid = comp_wait && !in_reset;
    dut.i_ring_hold = chance(50);

    // READ DATA, in order, never in the cycle of its own address
    dut.i_axi_rvalid = 0;
    dut.i_axi_rlast = 0;
    dut.i_axi_rresp = 0;
    for (int w = 0; w < 8; ++w) dut.i_axi_rdata[w] = uint32_t(rng());
    if (!reads.empty()) {
      if (reads.front().delay > 0) {
        --reads.front().delay;
      } else if (chance(2)) {
        dut.i_axi_rvalid = 1;
        dut.i_axi_rlast = read_beat == reads.front().beats - 1;
        dut.i_axi_rresp = chance(3000) ? 2 : 0;
      }
    }

    // WRITE RESPONSES, after the last data beat
    dut.i_axi_bvalid = 0;
    dut.i_axi_bresp = 0;
    if (!answers.empty()) {
      if (answers.front() > 0) {
        --answers.front();
      } else if (chance(2)) {
        dut.i_axi_bvalid = 1;
        dut.i_axi_bresp = chance(3000) ? 2 : 0;
      }
    }

    dut.eval();

    // HANDSHAKES OF THIS EDGE, from copy 0
    if (dut.i_rst_n) {
      if ((dut.o_axi_arvalid & 1) && dut.i_axi_arready) {
        reads.push_back({int(dut.o_axi_arlen & 0xFF) + 1, int(rng() % 4)});
        ++bursts;
      }
      if ((dut.o_axi_awvalid & 1) && dut.i_axi_awready) {
        writes.push_back(int(dut.o_axi_awlen & 0xFF) + 1);
        ++bursts;
      }
      if (dut.i_axi_rvalid) {
        if (dut.i_axi_rlast) {
          reads.pop_front();
          read_beat = 0;
        } else {
          ++read_beat;
        }
      }
      if ((dut.o_axi_wvalid & 1) && dut.i_axi_wready && !writes.empty()) {
        if (++write_beat == writes.front()) {
          writes.pop_front();
          answers.push_back(1 + int(rng() % 4));
          write_beat = 0;
        }
      }
      if (dut.i_axi_bvalid) answers.pop_front();
      if (dut.o_desc_req_ready & 1) desc_wait = false;
      if (dut.o_comp_req_ready & 1) comp_wait = false;
    }

    dut.i_clk = 1;
    dut.eval();
  }

  for (int op = 0; op < 6; ++op) TB_CHECK(issued[op] > 20, "op %d issued %ld times", op, issued[op]);
  TB_CHECK(bursts > 1000, "%ld bursts", bursts);
  TB_CHECK(stops > 100, "%ld stops", stops);
  std::printf("LOAD %ld, WRITE %ld, STORE_K %ld, STREAM %ld, PACK %ld, ABORT %ld, bursts %ld, "
              "stream items %ld\n",
              issued[0], issued[1], issued[2], issued[3], issued[4], issued[5], bursts, stream_items);
  dut.final();
  return tb::finish("dma_miter_sva", tb_checks);
}
