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
constexpr int BUFFER_WORDS = 98;  // 1568 bytes of 16
constexpr int WORD_BITS = 128;
constexpr int ST_OK = 0;
constexpr int ST_EK_MODULUS = 6;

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

// BUFFER MODEL
// What both copies are known to hold in a buffer word. A checked stream is issued only where
// this decides its verdict, so that m_ek_modulus_public holds. Every 12-bit field of a stream
// has its top bit at a position of 3 mod 4, which is clear in a low word, and an encoded word
// read at the phase it was packed at holds only values below q.
enum Kind { KIND_UNKNOWN, KIND_LOW, KIND_FLAGGED, KIND_ENCODED };  // encoded plus phase

// Read data of one LOAD in both copies: free, bits 3 mod 4 clear, or bits 0 to 23 set
enum Fill { FILL_FREE, FILL_LOW, FILL_FLAGGED };

constexpr uint32_t LOW_MASK = 0x77777777u;
constexpr uint32_t FLAG_BITS = 0x00FFFFFFu;

int part_beats(int part, int pset) {
  const int k = pset + 2;
  const int du = pset == 2 ? 11 : 10;
  const int dv = pset == 2 ? 5 : 4;
  switch (part) {
    case 0: return 32 * (du * k + dv) / 16;
    case 2: return 384 * k / 16;
    case 4: return 4;
    default: return (384 * k + 32) / 16;
  }
}

int item_bits(int format, int width) {
  if (format == FMT_WORD) return 64;
  if (format == FMT_DECODE_CHECK || format == FMT_DECODE_REDUCE || format == FMT_ENCODE) return 12;
  return width;
}

int words_of(int format, int width, int count) {
  return (item_bits(format, width) * count + WORD_BITS - 1) / WORD_BITS;
}

// Both copies flag a field (1), neither does (0), or the model cannot tell (-1)
int verdict(const int* kind, int first, int count) {
  bool all_low = true;
  for (int k = 0; k < count; ++k) {
    const int start = first * WORD_BITS + 12 * k;
    const int low = kind[start / WORD_BITS];
    const int high = kind[(start + 11) / WORD_BITS];
    if (low == KIND_FLAGGED && start % WORD_BITS + 12 <= 24) return 1;
    const bool aligned = low == KIND_ENCODED + first % 3 && high == low;
    if (high != KIND_LOW && !aligned) all_low = false;
  }
  return all_low ? 0 : -1;
}

struct Region {
  int first;
  int words;
  int kind;
};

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

  int kind[BUFFER_WORDS];
  int open_op = -1;
  bool aborting = false;
  bool read_error = false;
  bool buffer_secret = false;
  int fill = FILL_FREE;
  int expect = -1;  // verdict of an open checked stream
  Region written = {0, 0, KIND_UNKNOWN};
  long verdicts[2] = {};
  long undecided = 0;

  // Words an open command may write take its kind only once it ends cleanly
  auto claim = [&](Region region) {
    for (int w = region.first; w < region.first + region.words; ++w) {
      if (kind[w] != region.kind) kind[w] = KIND_UNKNOWN;
    }
    written = region;
  };

  auto reset_state = [&]() {
    // The reset wipe clears every word
    for (int w = 0; w < BUFFER_WORDS; ++w) kind[w] = KIND_LOW;
    open_op = -1;
    aborting = false;
    buffer_secret = false;
    fill = FILL_FREE;
    expect = -1;
    written.words = 0;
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
    if (!in_reset && (dut.o_done & 1)) {
      if (!aborting && !(open_op == DMA_LOAD && read_error)) {
        for (int w = written.first; w < written.first + written.words; ++w) kind[w] = written.kind;
      }
      if (!aborting && open_op == DMA_STREAM && expect >= 0) {
        TB_CHECK((dut.o_status & 0xFF) == (expect ? ST_EK_MODULUS : ST_OK),
                 "checked stream status %d, expected %d at %d", dut.o_status & 0xFF, expect, cycle);
        ++verdicts[expect];
      }
      open_op = -1;
      aborting = false;
      fill = FILL_FREE;
      expect = -1;
      written.words = 0;
    }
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
      // The wipe clears words and a cut command leaves its words part written
      for (int w = 0; w < BUFFER_WORDS; ++w) {
        if (kind[w] != KIND_LOW) kind[w] = KIND_UNKNOWN;
      }
      aborting = true;
      buffer_secret = false;
    } else if (!in_reset && wipe_left == 0 && !cmd_open && !(dut.o_done & 1) && chance(20)) {
      const int op = int(rng() % 5);
      uint32_t addr = uint32_t(rng()) & 0xFFFF0000u;
      addr |= uint32_t(rng() % 4096) & (op == DMA_STORE_K ? ~0x1Fu : ~0xFu);
      int format = 0;
      int width = 0;
      int count = 0;
      int word = 0;
      const int part = int(rng() % 5);
      const int pset = int(rng() % 3);
      if (op == DMA_STREAM) {
        format = chance(4) ? FMT_DECODE_CHECK : int(rng() % 5);
        width = WIDTHS[rng() % 5];
        count = format == FMT_WORD ? 1 + int(rng() % 150) : 1 + int(rng() % 256);
        word = int(rng() % 16);
        // A checked stream starts where the model knows that both copies flag a field or
        // that neither does, as m_ek_modulus_public needs
        if (format == FMT_DECODE_CHECK) {
          expect = verdict(kind, word, count);
          for (int tries = 0; expect < 0 && tries < 16; ++tries) {
            word = int(rng() % 16);
            expect = verdict(kind, word, count);
          }
          if (expect < 0) {
            format = FMT_DECODE_REDUCE;
            ++undecided;
          }
        }
        // The stream of a secret buffer zeroes every word it reads
        if (buffer_secret) claim({word, words_of(format, width, count), KIND_LOW});
        stream_items += count;
      } else if (op == DMA_PACK) {
        const int pick = int(rng() % 3);
        format = pick == 0 ? FMT_WORD : pick == 1 ? FMT_COMPRESS : FMT_ENCODE;
        width = WIDTHS[rng() % 5];
        count = format == FMT_WORD ? 2 * (1 + int(rng() % 50)) : 256;
        word = int(rng() % 40);
        const int packed = format == FMT_ENCODE ? KIND_ENCODED + word % 3 : KIND_UNKNOWN;
        claim({word, words_of(format, width, count), packed});
      } else if (op == DMA_LOAD) {
        fill = int(rng() % 3);
        read_error = false;
        const int loaded = fill == FILL_LOW ? KIND_LOW : fill == FILL_FLAGGED ? KIND_FLAGGED : KIND_UNKNOWN;
        claim({0, part_beats(part, pset), loaded});
      }
      if (op != DMA_STREAM) buffer_secret = op == DMA_LOAD && (part == 2 || part == 4);
      open_op = op;
      dut.i_cmd_valid = 1;
      dut.i_cmd = pack(op, part, pset, addr, format, width, word, count);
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
    for (int w = 0; w < 8; ++w) {
      dut.i_axi_rdata[w] = uint32_t(rng()) & (fill == FILL_LOW ? LOW_MASK : ~0u);
    }
    if (fill == FILL_FLAGGED) {
      dut.i_axi_rdata[0] |= FLAG_BITS;
      dut.i_axi_rdata[4] |= FLAG_BITS;
    }
    if (!reads.empty()) {
      if (reads.front().delay > 0) {
        --reads.front().delay;
      } else if (chance(2)) {
        dut.i_axi_rvalid = 1;
        dut.i_axi_rlast = read_beat == reads.front().beats - 1;
        dut.i_axi_rresp = chance(3000) ? 2 : 0;
        if (dut.i_axi_rresp) read_error = true;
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
  TB_CHECK(verdicts[0] > 10 && verdicts[1] > 10, "checked streams %ld OK, %ld EK_MODULUS", verdicts[0],
           verdicts[1]);
  std::printf("LOAD %ld, WRITE %ld, STORE_K %ld, STREAM %ld, PACK %ld, ABORT %ld, bursts %ld, "
              "stream items %ld, checked streams %ld OK and %ld EK_MODULUS, %ld left unchecked\n",
              issued[0], issued[1], issued[2], issued[3], issued[4], issued[5], bursts, stream_items,
              verdicts[0], verdicts[1], undecided);
  dut.final();
  return tb::finish("dma_miter_sva", tb_checks);
}
