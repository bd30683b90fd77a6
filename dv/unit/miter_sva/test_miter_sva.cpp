#include <cstdint>
#include <random>

#include "Vtb_miter_sva.h"
#include "tb_check.h"
#include "tb_seed.h"
#include "verilated.h"

// Legal command and handshake streams for the unit miters, with fresh data in each copy every
// cycle. The miters and the units assert on their own. From here, every compared output pair is
// checked again, and each unit must finish enough commands to show the stream did its job.
namespace {

constexpr int kCycles = 400000;
constexpr int kLaneLatency = 34;
constexpr int kSelectLatency = 47;

enum CbdOp { kCbdSample = 1, kCbdMessage = 2, kCbdClear = 3 };
enum MkOp { kMkG = 1, kMkJ = 2, kMkPrf = 3, kMkClear = 4 };
enum PamsOp { kPamsBegin = 0, kPamsWidth = 1, kPamsSelect = 2, kPamsClear = 3 };

bool same(uint8_t pair) { return (pair & 1) == ((pair >> 1) & 1); }

struct Counts {
  long cbd_done[4] = {};
  long cbd_faults = 0;
  long cbd_coefs = 0;
  long mk_done[5] = {};
  long mk_lanes = 0;
  long mk_rho = 0;
  long mk_pub = 0;
  long mk_faults = 0;
  long decode_faults = 0;
  long pams_faults = 0;
  long decode_bits = 0;
  long decode_msgs = 0;
  long pams_keys = 0;
};

// DHK_CBD
struct CbdDriver {
  int op = 0;
  int idle = 0;

  void reset() {
    op = 0;
    idle = 0;
  }

  void drive(Vtb_miter_sva& dut, std::mt19937_64& rng) {
    bool busy = dut.o_cbd_busy & 1;
    dut.i_cbd_cmd_valid = 0;
    dut.i_cbd_lane_valid = 0;
    dut.i_cbd_bit_valid = 0;
    if (!busy) {
      if (++idle > 2 && rng() % 4 == 0) {
        op = rng() % 2 ? kCbdSample : kCbdMessage;
        dut.i_cbd_cmd_valid = 1;
        dut.i_cbd_op = op;
        dut.i_cbd_eta3 = rng() % 2;
        idle = 0;
      }
      return;
    }
    // Now and then a command while busy, which is dropped unless it is CBD_CLEAR
    if (rng() % 3000 == 0) {
      dut.i_cbd_cmd_valid = 1;
      dut.i_cbd_op = rng() % 2 ? kCbdClear : kCbdSample;
      if (dut.i_cbd_op == kCbdClear) op = kCbdClear;
      return;
    }
    if (op == kCbdSample) {
      dut.i_cbd_lane_valid = dut.o_cbd_level <= 128 && rng() % 3 != 0;
    } else if (op == kCbdMessage) {
      dut.i_cbd_bit_valid = !dut.o_cbd_phase && rng() % 4 != 0;
    }
  }
};

// DHK_MKECCAK
struct MkDriver {
  int op = 0;
  bool pub_req = false;  // request of the cycle before

  void reset() {
    op = 0;
    pub_req = false;
  }

  void drive(Vtb_miter_sva& dut, std::mt19937_64& rng) {
    dut.i_mk_pub_valid = pub_req;
    pub_req = dut.o_mk_pub_req & 1;
    dut.i_mk_cmd_valid = 0;
    // Now and then a command while busy, which is dropped unless it is MK_CLEAR
    if ((dut.o_mk_busy & 1) && rng() % 3000 == 0) {
      dut.i_mk_cmd_valid = 1;
      dut.i_mk_op = rng() % 2 ? kMkClear : kMkG;
      if (dut.i_mk_op == kMkClear) op = kMkClear;
      return;
    }
    if (!(dut.o_mk_busy & 1) && rng() % 8 == 0) {
      static const int ops[] = {kMkG, kMkJ, kMkPrf, kMkClear};
      op = ops[rng() % 4];
      dut.i_mk_cmd_valid = 1;
      dut.i_mk_op = op;
      dut.i_mk_pset = rng() % 3;
      dut.i_mk_keygen = rng() % 2;
      dut.i_mk_unmask_rho = dut.i_mk_keygen && rng() % 2;
      dut.i_mk_eta3 = rng() % 2;
      dut.i_mk_nonce = rng() & 0xFF;
      dut.i_mk_lane_gap = rng() % 4 == 0 ? rng() % 32 : rng() % 3;
    }
  }
};

// DHK_DECODE
struct DecodeDriver {
  int quiet = 0;  // cycles since the last coefficient
  int left = 0;   // coefficients still to send in this run

  void reset() {
    quiet = 0;
    left = 0;
  }

  void drive(Vtb_miter_sva& dut, std::mt19937_64& rng) {
    dut.i_decode_cmd_valid = 0;
    dut.i_decode_coef_valid = 0;
    if (left > 0) {
      if (rng() % 4 != 0) {
        dut.i_decode_coef_valid = 1;
        --left;
      }
      // Now and then a START in the stream, which is dropped, or a CLEAR, which ends it. The
      // START comes between coefficients, with the lane holding one.
      if (rng() % 1500 == 0) {
        dut.i_decode_op = rng() % 2;
        dut.i_decode_cmd_valid = dut.i_decode_op == 1 || (!dut.i_decode_coef_valid && quiet < 30);
        if (dut.i_decode_op == 1) left = 0;
      }
    } else if (quiet > kLaneLatency && !(dut.o_decode_bit_valid & 1) && rng() % 8 == 0) {
      dut.i_decode_cmd_valid = 1;
      dut.i_decode_op = rng() % 5 == 0;
      if (dut.i_decode_op == 0) left = 256 + (rng() % 4 == 0 ? int(rng() % 64) : 0);
    }
    quiet = dut.i_decode_coef_valid ? 0 : quiet + 1;
  }
};

// DHK_PAMS
struct PamsDriver {
  enum Phase { kIdle, kFeed, kSettle, kSelect } phase = kIdle;
  int left = 0;
  int wait = 0;

  void reset() {
    phase = kIdle;
    left = 0;
    wait = 0;
  }

  static int width(std::mt19937_64& rng) {
    static const int widths[] = {4, 5, 10, 11};
    return widths[rng() % 4];
  }

  void drive(Vtb_miter_sva& dut, std::mt19937_64& rng) {
    dut.i_pams_cmd_valid = 0;
    dut.i_pams_coef_valid = 0;
    dut.i_pams_key_load = 0;
    switch (phase) {
      case kIdle:
        dut.i_pams_key_load = rng() % 2;
        if (rng() % 8 == 0) {
          dut.i_pams_cmd_valid = 1;
          if (rng() % 6 == 0) {
            dut.i_pams_op = kPamsClear;
          } else {
            dut.i_pams_op = kPamsBegin;
            dut.i_pams_d = width(rng);
            left = 1 + rng() % 400;
            phase = kFeed;
          }
        }
        break;
      case kFeed:
        if (left == 0) {
          phase = kSettle;
        } else if (rng() % 40 == 0) {
          dut.i_pams_cmd_valid = 1;
          dut.i_pams_op = kPamsWidth;
          dut.i_pams_d = width(rng);
        } else if (rng() % 2000 == 0) {
          // A BEGIN in the stream is dropped, a CLEAR ends the stream
          dut.i_pams_cmd_valid = 1;
          dut.i_pams_op = rng() % 2 ? kPamsClear : kPamsBegin;
          dut.i_pams_d = width(rng);
          if (dut.i_pams_op == kPamsClear) phase = kIdle;
        } else if (rng() % 3 != 0) {
          dut.i_pams_coef_valid = 1;
          --left;
        }
        break;
      case kSettle:
        // No coefficient in the cycle of SELECT, because its lane result would meet the fold.
        dut.i_pams_cmd_valid = 1;
        dut.i_pams_op = kPamsSelect;
        wait = kSelectLatency;
        phase = kSelect;
        break;
      case kSelect:
        if (--wait == 0) phase = kIdle;
        // Now and then a command during the selection, dropped unless it is a CLEAR
        if (wait > 1 && rng() % 200 == 0) {
          dut.i_pams_cmd_valid = 1;
          dut.i_pams_op = rng() % 3 == 0 ? kPamsClear : kPamsSelect;
          if (dut.i_pams_op == kPamsClear) phase = kIdle;
        }
        break;
    }
  }
};

template <std::size_t Words>
void fill(VlWide<Words>& wide, std::mt19937_64& rng) {
  for (std::size_t i = 0; i < Words; ++i) wide[i] = uint32_t(rng());
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  long tb_checks = 0;
  std::mt19937_64 rng(tb::seed_from_args(argc, argv));
  Vtb_miter_sva dut;
  Counts counts;
  CbdDriver cbd;
  MkDriver mk;
  DecodeDriver decode;
  PamsDriver pams;
  bool reset_seen = false;

  dut.i_rst_n = 0;
  for (int cycle = 0; cycle < kCycles; ++cycle) {
    dut.i_clk = 0;
    dut.eval();

    // OUTPUTS OF THE PREVIOUS EDGE
    if (reset_seen) {
      TB_CHECK(same(dut.o_cbd_fault), "dhk_cbd o_fault differs at %d", cycle);
      TB_CHECK(same(dut.o_cbd_busy), "dhk_cbd o_busy differs at %d", cycle);
      TB_CHECK(same(dut.o_cbd_done), "dhk_cbd o_done differs at %d", cycle);
      TB_CHECK(same(dut.o_cbd_coef_valid), "dhk_cbd o_coef_valid differs at %d", cycle);
      TB_CHECK(same(dut.o_mk_fault), "dhk_mkeccak o_fault differs at %d", cycle);
      TB_CHECK(same(dut.o_decode_fault), "dhk_decode o_fault differs at %d", cycle);
      TB_CHECK(same(dut.o_pams_fault), "dhk_pams o_fault differs at %d", cycle);
      TB_CHECK(same(dut.o_mk_busy), "dhk_mkeccak o_busy differs at %d", cycle);
      TB_CHECK(same(dut.o_mk_done), "dhk_mkeccak o_done differs at %d", cycle);
      TB_CHECK(same(dut.o_mk_pub_req), "dhk_mkeccak o_pub_req differs at %d", cycle);
      TB_CHECK(same(dut.o_mk_rand_req), "dhk_mkeccak o_rand_req differs at %d", cycle);
      TB_CHECK(same(dut.o_mk_lane_valid), "dhk_mkeccak o_lane_valid differs at %d", cycle);
      TB_CHECK(same(dut.o_mk_rho_valid), "dhk_mkeccak o_rho_valid differs at %d", cycle);
      TB_CHECK(same(dut.o_decode_bit_valid), "dhk_decode o_bit_valid differs at %d", cycle);
      TB_CHECK(same(dut.o_decode_msg_valid), "dhk_decode o_msg_valid differs at %d", cycle);
      TB_CHECK(same(dut.o_pams_key_valid), "dhk_pams o_key_valid differs at %d", cycle);
    }
    if (dut.i_rst_n) {
      if (dut.o_cbd_done & 1) ++counts.cbd_done[cbd.op];
      if (dut.o_mk_done & 1) ++counts.mk_done[mk.op];
      counts.cbd_coefs += dut.o_cbd_coef_valid & 1;
      counts.mk_lanes += dut.o_mk_lane_valid & 1;
      counts.mk_rho += dut.o_mk_rho_valid & 1;
      counts.mk_pub += dut.o_mk_pub_req & 1;
      counts.cbd_faults += dut.o_cbd_fault & 1;
      counts.mk_faults += dut.o_mk_fault & 1;
      counts.decode_faults += dut.o_decode_fault & 1;
      counts.pams_faults += dut.o_pams_fault & 1;
      counts.decode_bits += dut.o_decode_bit_valid & 1;
      counts.decode_msgs += dut.o_decode_msg_valid & 1;
      counts.pams_keys += dut.o_pams_key_valid & 1;
    }

    // NEXT INPUTS
    dut.i_rst_n = cycle < 4 || rng() % 100000 == 0 ? 0 : 1;
    fill(dut.i_noise, rng);
    if (!dut.i_rst_n) {
      cbd.reset();
      mk.reset();
      decode.reset();
      pams.reset();
      dut.i_cbd_cmd_valid = 0;
      dut.i_cbd_lane_valid = 0;
      dut.i_cbd_bit_valid = 0;
      dut.i_mk_cmd_valid = 0;
      dut.i_mk_pub_valid = 0;
      dut.i_decode_cmd_valid = 0;
      dut.i_decode_coef_valid = 0;
      dut.i_pams_cmd_valid = 0;
      dut.i_pams_coef_valid = 0;
      dut.i_pams_key_load = 1;
    } else {
      cbd.drive(dut, rng);
      mk.drive(dut, rng);
      decode.drive(dut, rng);
      pams.drive(dut, rng);
    }

    dut.eval();
    dut.i_clk = 1;
    dut.eval();
    if (!dut.i_rst_n) reset_seen = true;
  }

  // EXERCISE
  TB_CHECK(counts.cbd_done[kCbdSample] >= 10, "dhk_cbd finished %ld samplings", counts.cbd_done[kCbdSample]);
  TB_CHECK(counts.cbd_done[kCbdMessage] >= 10, "dhk_cbd finished %ld messages", counts.cbd_done[kCbdMessage]);
  for (int op : {kMkG, kMkJ, kMkPrf, kMkClear}) {
    TB_CHECK(counts.mk_done[op] >= 5, "dhk_mkeccak finished %ld commands of op %d", counts.mk_done[op], op);
  }
  TB_CHECK(counts.mk_lanes >= 100, "dhk_mkeccak sent %ld lanes", counts.mk_lanes);
  TB_CHECK(counts.mk_rho >= 2, "dhk_mkeccak opened rho %ld times", counts.mk_rho);
  TB_CHECK(counts.mk_pub >= 100, "dhk_mkeccak asked for %ld public words", counts.mk_pub);
  TB_CHECK(counts.decode_msgs >= 10, "dhk_decode finished %ld messages", counts.decode_msgs);
  TB_CHECK(counts.pams_keys >= 10, "dhk_pams selected %ld keys", counts.pams_keys);
  TB_CHECK(counts.cbd_faults >= 2, "dhk_cbd dropped %ld commands", counts.cbd_faults);
  TB_CHECK(counts.mk_faults >= 2, "dhk_mkeccak dropped %ld commands", counts.mk_faults);
  TB_CHECK(counts.decode_faults >= 2, "dhk_decode dropped %ld commands", counts.decode_faults);
  TB_CHECK(counts.pams_faults >= 2, "dhk_pams dropped %ld commands", counts.pams_faults);
  std::printf("cbd: %ld samplings, %ld messages, %ld coefficients\n", counts.cbd_done[kCbdSample],
              counts.cbd_done[kCbdMessage], counts.cbd_coefs);
  std::printf("mkeccak: %ld G, %ld J, %ld PRF, %ld CLEAR, %ld lanes, %ld rho, %ld public words\n",
              counts.mk_done[kMkG], counts.mk_done[kMkJ], counts.mk_done[kMkPrf], counts.mk_done[kMkClear],
              counts.mk_lanes, counts.mk_rho, counts.mk_pub);
  std::printf("decode: %ld bits, %ld messages\n", counts.decode_bits, counts.decode_msgs);
  std::printf("pams: %ld keys\n", counts.pams_keys);
  std::printf("dropped commands: %ld cbd, %ld mkeccak, %ld decode, %ld pams\n", counts.cbd_faults,
              counts.mk_faults, counts.decode_faults, counts.pams_faults);

  dut.final();
  return tb::finish("miter_sva", tb_checks);
}
