#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>

#include "Vdhk_poly.h"
#include "dhk_model.h"
#include "tb_check.h"
#include "tb_seed.h"
#include "verilated.h"

long tb_checks = 0;

namespace {

using dhk::N;
using dhk::Poly;
using dhk::Q;

constexpr int SHARES = 3;
constexpr int SLOTS = 8;
constexpr int RANDOM_COMMANDS = 600;
constexpr int MASK_COINCIDENCE_LIMIT = 4;  // coefficients of one share equal to the plain value

// COMMAND ENCODING
enum Op : uint32_t {
  POLY_NTT = 0,
  POLY_INTT = 1,
  POLY_MUL = 2,
  POLY_ADD = 3,
  POLY_SUB = 4,
  POLY_NEG = 5,
  POLY_LOAD = 6,
  POLY_STORE = 7,
  POLY_CLEAR = 8,
};

enum Stream : uint32_t {
  STREAM_DMA = 0,
  STREAM_XOF = 1,
  STREAM_KEYSLOT_PUB = 2,
  STREAM_CBD = 3,
  STREAM_KEYSLOT = 4,
};

const char* const OP_NAMES[] = {"NTT", "INTT", "MUL", "ADD", "SUB", "NEG", "LOAD", "STORE", "CLEAR"};
const int LATENCY[] = {460, 460, 273, 69, 69, 69, 266, 263, 66};

constexpr int STREAM_FIRST = 7;  // input coefficient k in cycle 7 + k
constexpr int OUT_FIRST = 5;     // o_out coefficient k in cycle 5 + k
constexpr int PUB_FIRST = 6;     // o_pub coefficient k in cycle 6 + k

struct Command {
  Op op = POLY_CLEAR;
  int dst = 0;
  int src_a = 0;
  int src_b = 0;
  bool accumulate = false;
  Stream stream = STREAM_DMA;
  bool addend = false;
  bool unmask = false;

  uint32_t encode() const {
    return (uint32_t(op) << 15) | (uint32_t(dst) << 12) | (uint32_t(src_a) << 9) | (uint32_t(src_b) << 6) |
           (uint32_t(accumulate) << 5) | (uint32_t(stream) << 2) | (uint32_t(addend) << 1) | uint32_t(unmask);
  }
  bool streamed() const { return op == POLY_LOAD || op == POLY_MUL; }
  bool shared_stream() const { return stream == STREAM_CBD || stream == STREAM_KEYSLOT; }
};

using Shares = std::array<Poly, SHARES>;

Poly sum_shares(const Shares& s) {
  return dhk::poly_add(dhk::poly_add(s[0], s[1]), s[2]);
}

Poly neg(const Poly& a) { return dhk::poly_sub(Poly{}, a); }

Poly scale3(const Poly& a) { return dhk::poly_add(dhk::poly_add(a, a), a); }

int coincidences(const Poly& a, const Poly& b) {
  int count = 0;
  for (int n = 0; n < N; ++n) count += a[n] == b[n];
  return count;
}

// What the recombined content of a slot is known to be, from the plain operations alone.
struct SlotView {
  Poly plain{};         // recombined value
  bool known = true;    // false after a product of two sharings
  bool masked = false;  // derived from a shared input
  bool public_copy = true;  // the same public value in every engine
  Poly public_value{};
};

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed) : context_(context), top_(new Vdhk_poly{context}), rng_(seed) {}
  ~Bench() { top_->final(); }

  // STIMULUS
  Poly random_poly() {
    Poly p;
    for (auto& x : p) x = static_cast<uint16_t>(rng_() % Q);
    return p;
  }

  Shares share(const Poly& x) {
    Shares s;
    s[0] = random_poly();
    s[1] = random_poly();
    s[2] = dhk::poly_sub(dhk::poly_sub(x, s[0]), s[1]);
    return s;
  }

  // CLOCK
  // Inputs set for a cycle are sampled at the rising edge that ends it. Outputs are read
  // before that edge, so they belong to the same cycle.
  // o_fault must follow a dropped command by one cycle and come at no other time.
  void cycle() {
    top_->i_clk = 0;
    top_->eval();
    check_outputs();
    if (top_->i_rst_n) {
      TB_CHECK(bool(top_->o_fault) == fault_due_, "%s: cycle %d of %s, o_fault %d", label_, cycle_in_command_,
               OP_NAMES[command_.op], top_->o_fault);
      faults_ += top_->o_fault;
    }
    fault_due_ = slip_now_ && top_->i_rst_n;
    slip_now_ = false;
    top_->i_clk = 1;
    top_->eval();
    context_->timeInc(1);
    ++cycle_count_;
  }

  void drive_idle_streams() {
    // Idle stream ports carry legal junk so that a sampling slip shows up as a wrong value.
    // Streams the command does not read also get random valids, since other units may be
    // streaming elsewhere at the same time.
    auto junk_valid = [this](Stream stream) {
      bool selected = command_.streamed() && command_.stream == stream;
      return static_cast<uint8_t>(!selected && (rng_() & 1));
    };
    top_->i_dma_valid = junk_valid(STREAM_DMA);
    top_->i_xof_valid = junk_valid(STREAM_XOF);
    top_->i_keyslot_pub_valid = junk_valid(STREAM_KEYSLOT_PUB);
    top_->i_cbd_valid = junk_valid(STREAM_CBD);
    top_->i_keyslot_valid = junk_valid(STREAM_KEYSLOT);
    top_->i_dma_coef = static_cast<uint16_t>(rng_() % Q);
    top_->i_xof_coef = static_cast<uint16_t>(rng_() % Q);
    top_->i_keyslot_pub_coef = static_cast<uint16_t>(rng_() % Q);
    top_->i_cbd_coef = pack(random_triplet());
    top_->i_keyslot_coef = pack(random_triplet());
  }

  void reset(int cycles) {
    top_->i_rst_n = 0;
    top_->i_cmd_valid = 0;
    top_->i_cmd = 0;
    expect_out_ = false;
    expect_pub_ = false;
    for (int c = 0; c < cycles; ++c) {
      drive_idle_streams();
      cycle();
    }
    top_->i_rst_n = 1;
    for (auto& bank : banks_) {
      for (auto& slot : bank) slot.fill(0);
    }
    for (auto& v : views_) v = SlotView{};
    defined_.fill(false);
  }

  // One command from its issue cycle to the cycle before the next may be issued.
  // stream_shares[i] is what engine i is to receive, public streams use stream_public.
  // With slip set, that command goes in cycle slip_at of the run and must be dropped. With
  // clear_at set, POLY_CLEAR goes in that cycle and the run ends as the clear does, with every
  // slot zero.
  void run(const Command& cmd, const Poly& stream_public = Poly{}, const Shares& stream_shares = Shares{},
           int slip_at = -1, const Command& slip = Command{}, int clear_at = -1) {
    const int latency = clear_at >= 0 ? clear_at + LATENCY[POLY_CLEAR] : LATENCY[cmd.op];
    Shares out{};
    Poly pub{};
    out_seen_ = 0;
    pub_seen_ = 0;
    out_dest_ = &out;
    pub_dest_ = &pub;
    command_ = cmd;
    const long errors_before = protocol_errors_;

    for (int c = 0; c < latency; ++c) {
      drive_idle_streams();
      top_->i_cmd_valid = c == 0;
      top_->i_cmd = c == 0 ? cmd.encode() : static_cast<uint32_t>(rng_() & 0x7ffff);
      if (c == slip_at || c == clear_at) {
        Command clear;
        top_->i_cmd_valid = 1;
        top_->i_cmd = c == clear_at ? clear.encode() : slip.encode();
        slip_now_ = c == slip_at;
      }

      // A clear ends the input streams, the slot stream one cycle after it and the public
      // stream two cycles after it, with the coefficients the unit had already read out.
      const bool cut = clear_at >= 0 && c > clear_at;
      const int k = c - STREAM_FIRST;
      if (cmd.streamed() && k >= 0 && k < N && !cut) {
        switch (cmd.stream) {
          case STREAM_DMA:
            top_->i_dma_valid = 1;
            top_->i_dma_coef = stream_public[k];
            break;
          case STREAM_XOF:
            top_->i_xof_valid = 1;
            top_->i_xof_coef = stream_public[k];
            break;
          case STREAM_KEYSLOT_PUB:
            top_->i_keyslot_pub_valid = 1;
            top_->i_keyslot_pub_coef = stream_public[k];
            break;
          case STREAM_CBD:
            top_->i_cbd_valid = 1;
            top_->i_cbd_coef = pack({stream_shares[0][k], stream_shares[1][k], stream_shares[2][k]});
            break;
          case STREAM_KEYSLOT:
            top_->i_keyslot_valid = 1;
            top_->i_keyslot_coef = pack({stream_shares[0][k], stream_shares[1][k], stream_shares[2][k]});
            break;
        }
      }

      cycle_in_command_ = c;
      expect_out_ = cmd.op == POLY_STORE && c >= OUT_FIRST && c < OUT_FIRST + N &&
                    !(clear_at >= 0 && c > clear_at + 1);
      expect_pub_ = cmd.op == POLY_STORE && cmd.unmask && c >= PUB_FIRST && c < PUB_FIRST + N &&
                    !(clear_at >= 0 && c > clear_at + 2);
      expect_busy_ = c >= 1;
      check_busy_ = true;
      cycle();
    }

    top_->i_cmd_valid = 0;
    expect_out_ = false;
    expect_pub_ = false;
    expect_busy_ = false;
    out_dest_ = nullptr;
    pub_dest_ = nullptr;
    TB_CHECK(protocol_errors_ == errors_before, "%s: port timing errors in %s", label_, OP_NAMES[cmd.op]);

    if (clear_at >= 0) {
      apply(Command{}, Poly{}, Shares{});
      ++commands_[POLY_CLEAR];
      return;
    }
    if (cmd.op == POLY_STORE) {
      TB_CHECK(out_seen_ == N, "STORE slot %d: %d coefficients on o_out", cmd.src_a, out_seen_);
      TB_CHECK(pub_seen_ == (cmd.unmask ? N : 0), "STORE slot %d: %d coefficients on o_pub", cmd.src_a, pub_seen_);
      check_store(cmd, out, pub);
    }
    apply(cmd, stream_public, stream_shares);
    ++commands_[cmd.op];
  }

  // Cycles with no command, o_busy low and every output quiet.
  void idle(int cycles) {
    top_->i_cmd_valid = 0;
    for (int c = 0; c < cycles; ++c) {
      drive_idle_streams();
      expect_busy_ = false;
      check_busy_ = true;
      cycle();
    }
  }

  // REFERENCE OF EACH ENGINE
  void apply(const Command& cmd, const Poly& p, const Shares& s) {
    Shares stream;
    if (!cmd.streamed()) {
      stream = Shares{};
    } else if (cmd.shared_stream()) {
      stream = s;
    } else if (cmd.addend) {
      stream = {p, Poly{}, Poly{}};
    } else {
      stream = {p, p, p};
    }

    for (int i = 0; i < SHARES; ++i) {
      auto& bank = banks_[i];
      switch (cmd.op) {
        case POLY_NTT: bank[cmd.dst] = dhk::ntt(bank[cmd.dst]); break;
        case POLY_INTT: bank[cmd.dst] = dhk::intt(bank[cmd.dst]); break;
        case POLY_MUL: {
          Poly product = dhk::basemul(bank[cmd.src_b], stream[i]);
          bank[cmd.dst] = cmd.accumulate ? dhk::poly_add(bank[cmd.dst], product) : product;
          break;
        }
        case POLY_ADD: bank[cmd.dst] = dhk::poly_add(bank[cmd.src_a], bank[cmd.src_b]); break;
        case POLY_SUB: bank[cmd.dst] = dhk::poly_sub(bank[cmd.src_a], bank[cmd.src_b]); break;
        case POLY_NEG: bank[cmd.dst] = neg(bank[cmd.src_a]); break;
        case POLY_LOAD: bank[cmd.dst] = stream[i]; break;
        case POLY_STORE: break;
        case POLY_CLEAR:
          for (auto& slot : bank) slot.fill(0);
          break;
      }
    }

    // recombined view, from the plain values only
    SlotView result;
    const SlotView a = views_[cmd.src_a];
    const SlotView b = views_[cmd.src_b];
    const SlotView d = views_[cmd.dst];
    switch (cmd.op) {
      case POLY_NTT:
      case POLY_INTT: {
        auto transform = cmd.op == POLY_NTT ? dhk::ntt : dhk::intt;
        result = d;
        result.plain = transform(d.plain);
        result.public_value = transform(d.public_value);
        break;
      }
      case POLY_MUL:
        if (!cmd.shared_stream()) {
          Poly product = dhk::basemul(b.plain, p);
          result.plain = cmd.accumulate ? dhk::poly_add(d.plain, product) : product;
          result.known = b.known && (!cmd.accumulate || d.known);
          result.masked = b.masked || (cmd.accumulate && d.masked);
          result.public_copy = b.public_copy && (!cmd.accumulate || d.public_copy);
          Poly public_product = dhk::basemul(b.public_value, p);
          result.public_value = cmd.accumulate ? dhk::poly_add(d.public_value, public_product) : public_product;
        } else {
          Poly product = dhk::basemul(b.public_value, sum_shares(s));
          result.plain = cmd.accumulate ? dhk::poly_add(d.plain, product) : product;
          result.known = b.public_copy && (!cmd.accumulate || d.known);
          result.masked = true;
          result.public_copy = false;
        }
        break;
      case POLY_ADD:
      case POLY_SUB: {
        auto combine = cmd.op == POLY_ADD ? dhk::poly_add : dhk::poly_sub;
        result.plain = combine(a.plain, b.plain);
        result.known = a.known && b.known;
        result.masked = a.masked || b.masked;
        result.public_copy = a.public_copy && b.public_copy;
        result.public_value = combine(a.public_value, b.public_value);
        break;
      }
      case POLY_NEG:
        result = a;
        result.plain = neg(a.plain);
        result.public_value = neg(a.public_value);
        break;
      case POLY_LOAD:
        if (cmd.shared_stream()) {
          result.plain = sum_shares(s);
          result.masked = true;
          result.public_copy = false;
        } else if (cmd.addend) {
          result.plain = p;
          result.public_copy = false;
        } else {
          result.plain = scale3(p);
          result.public_value = p;
        }
        break;
      case POLY_STORE:
        return;
      case POLY_CLEAR:
        for (auto& v : views_) v = SlotView{};
        defined_.fill(true);
        return;
    }
    views_[cmd.dst] = result;
    defined_[cmd.dst] = true;
  }

  // CHECKS
  void check_store(const Command& cmd, const Shares& out, const Poly& pub) {
    const int slot = cmd.src_a;
    if (!defined_[slot]) return;
    const SlotView& view = views_[slot];

    bool canonical = true;
    for (int i = 0; i < SHARES; ++i) {
      for (int n = 0; n < N; ++n) canonical &= out[i][n] < Q;
    }
    TB_CHECK(canonical, "STORE slot %d: a share at or above q", slot);

    for (int i = 0; i < SHARES; ++i) {
      int wrong = N - coincidences(out[i], banks_[i][slot]);
      int first = 0;
      while (first < N && out[i][first] == banks_[i][slot][first]) ++first;
      TB_CHECK(wrong == 0, "%s: engine %d slot %d has %d wrong coefficients, first [%d] seen %u expected %u",
               label_, i, slot, wrong, first, first < N ? out[i][first] : 0, first < N ? banks_[i][slot][first] : 0);
    }

    Poly recombined = sum_shares(out);
    last_store_ = recombined;
    last_pub_ = pub;
    if (view.known) {
      int wrong = N - coincidences(recombined, view.plain);
      TB_CHECK(wrong == 0, "%s: slot %d recombined differs from the model in %d coefficients", label_, slot, wrong);
      ++recombined_checks_;
    }

    // Where the reference shares are well masked the stored shares must be too.
    if (view.masked) {
      for (int i = 0; i < SHARES; ++i) {
        if (coincidences(banks_[i][slot], view.plain) >= MASK_COINCIDENCE_LIMIT) continue;
        int same = coincidences(out[i], view.plain);
        TB_CHECK(same < MASK_COINCIDENCE_LIMIT, "%s: engine %d of slot %d equals the plain value in %d coefficients",
                 label_, i, slot, same);
        ++mask_checks_;
      }
    }

    if (cmd.unmask) {
      int wrong = N - coincidences(pub, recombined);
      TB_CHECK(wrong == 0, "%s: o_pub of slot %d differs from the sum of the shares in %d coefficients", label_, slot,
               wrong);
      if (view.known) TB_CHECK(pub == view.plain, "%s: o_pub of slot %d differs from the model", label_, slot);
    }
  }

  void check_outputs() {
    if (!top_->i_rst_n) return;
    const long failures_before = tb::failures();
    const bool out_valid = top_->o_out_valid;
    const bool pub_valid = top_->o_pub_valid;
    const uint64_t out_coef = top_->o_out_coef;
    const uint16_t pub_coef = top_->o_pub_coef;

    if (out_valid != expect_out_ || pub_valid != expect_pub_) {
      TB_CHECK(false, "%s: cycle %d of %s, o_out_valid %d (expected %d), o_pub_valid %d (expected %d)", label_,
               cycle_in_command_, OP_NAMES[command_.op], out_valid, expect_out_, pub_valid, expect_pub_);
    }
    if (!out_valid && out_coef != 0) TB_CHECK(false, "%s: o_out_coef nonzero while o_out_valid is low", label_);
    if (!pub_valid && pub_coef != 0) TB_CHECK(false, "%s: o_pub_coef nonzero while o_pub_valid is low", label_);
    if (check_busy_ && top_->i_rst_n && bool(top_->o_busy) != expect_busy_) {
      TB_CHECK(false, "%s: cycle %d of %s, o_busy %d", label_, cycle_in_command_, OP_NAMES[command_.op],
               top_->o_busy);
    }

    if (out_valid && out_dest_ != nullptr && out_seen_ < N) {
      for (int i = 0; i < SHARES; ++i) {
        (*out_dest_)[i][out_seen_] = static_cast<uint16_t>((out_coef >> (12 * i)) & 0xfff);
      }
      ++out_seen_;
    }
    if (pub_valid && pub_dest_ != nullptr && pub_seen_ < N) (*pub_dest_)[pub_seen_++] = pub_coef;
    if (tb::failures() != failures_before) ++protocol_errors_;
  }

  // HELPERS
  static uint64_t pack(const std::array<uint16_t, SHARES>& t) {
    return uint64_t{t[0]} | (uint64_t{t[1]} << 12) | (uint64_t{t[2]} << 24);
  }

  std::array<uint16_t, SHARES> random_triplet() {
    return {static_cast<uint16_t>(rng_() % Q), static_cast<uint16_t>(rng_() % Q), static_cast<uint16_t>(rng_() % Q)};
  }

  void store(int slot, bool unmask = false) {
    Command cmd;
    cmd.op = POLY_STORE;
    cmd.src_a = slot;
    cmd.unmask = unmask;
    run(cmd);
  }

  void load_shared(int slot, const Shares& s, Stream stream = STREAM_CBD) {
    Command cmd;
    cmd.op = POLY_LOAD;
    cmd.dst = slot;
    cmd.stream = stream;
    run(cmd, Poly{}, s);
  }

  void load_public(int slot, const Poly& p, Stream stream, bool addend) {
    Command cmd;
    cmd.op = POLY_LOAD;
    cmd.dst = slot;
    cmd.stream = stream;
    cmd.addend = addend;
    run(cmd, p);
  }

  void simple(Op op, int dst, int src_a = 0, int src_b = 0) {
    Command cmd;
    cmd.op = op;
    cmd.dst = dst;
    cmd.src_a = src_a;
    cmd.src_b = src_b;
    run(cmd);
  }

  void multiply(int dst, int src_b, Stream stream, bool accumulate, const Poly& p, const Shares& s = Shares{}) {
    Command cmd;
    cmd.op = POLY_MUL;
    cmd.dst = dst;
    cmd.src_b = src_b;
    cmd.stream = stream;
    cmd.accumulate = accumulate;
    run(cmd, p, s);
  }

  const SlotView& view(int slot) const { return views_[slot]; }
  const Poly& last_store() const { return last_store_; }
  const Poly& last_pub() const { return last_pub_; }
  void set_label(const char* label) { label_ = label; }
  std::mt19937_64& rng() { return rng_; }
  long recombined_checks() const { return recombined_checks_; }
  long mask_checks() const { return mask_checks_; }
  uint64_t cycles() const { return cycle_count_; }
  const std::array<long, 9>& commands() const { return commands_; }
  long faults() const { return faults_; }

  // Reset while a command runs, then a command in the first cycle after reset.
  void reset_mid_command(const Command& cmd, int at_cycle) {
    command_ = cmd;
    for (int c = 0; c < at_cycle; ++c) {
      drive_idle_streams();
      top_->i_cmd_valid = c == 0;
      top_->i_cmd = cmd.encode();
      cycle_in_command_ = c;
      check_busy_ = false;
      expect_out_ = false;
      expect_pub_ = false;
      cycle();
    }
    check_busy_ = false;
    reset(2);
  }

 private:
  VerilatedContext* context_;
  std::unique_ptr<Vdhk_poly> top_;
  std::mt19937_64 rng_;

  std::array<std::array<Poly, SLOTS>, SHARES> banks_{};
  std::array<SlotView, SLOTS> views_{};
  std::array<bool, SLOTS> defined_{};

  Command command_;
  const char* label_ = "";
  int cycle_in_command_ = 0;
  bool expect_out_ = false;
  bool expect_pub_ = false;
  bool expect_busy_ = false;
  bool check_busy_ = false;
  bool slip_now_ = false;  // the command of this cycle must be dropped
  bool fault_due_ = false;
  long faults_ = 0;
  Shares* out_dest_ = nullptr;
  Poly* pub_dest_ = nullptr;
  int out_seen_ = 0;
  int pub_seen_ = 0;
  long protocol_errors_ = 0;
  Poly last_store_{};
  Poly last_pub_{};

  long recombined_checks_ = 0;
  long mask_checks_ = 0;
  uint64_t cycle_count_ = 0;
  std::array<long, 9> commands_{};
};

// DIRECTED SEQUENCES
void directed(Bench& b) {
  // clear in the first cycle after reset, then every slot reads zero
  b.set_label("clear after reset");
  b.reset(4);
  b.simple(POLY_CLEAR, 0);
  for (int slot = 0; slot < SLOTS; ++slot) b.store(slot, slot == 3);

  // shared loads on both shared streams, stored with and without unmask
  b.set_label("shared load and store");
  Poly x = b.random_poly();
  Poly y = b.random_poly();
  b.load_shared(0, b.share(x), STREAM_CBD);
  b.load_shared(1, b.share(y), STREAM_KEYSLOT);
  b.store(0);
  b.store(1, true);

  // transforms
  b.set_label("NTT");
  b.simple(POLY_NTT, 0);
  b.store(0);
  b.set_label("INTT");
  b.simple(POLY_INTT, 0);
  b.store(0);
  b.set_label("INTT of NTT");
  TB_CHECK(b.view(0).plain == x, "NTT then INTT did not return the loaded polynomial in the model view");

  // decryption shape: w = v - INTT(sum s_hat o u_hat)
  b.set_label("decryption products");
  Poly u0 = b.random_poly();
  Poly u1 = b.random_poly();
  Poly v = b.random_poly();
  Poly s0 = b.random_poly();
  Poly s1 = b.random_poly();
  b.load_public(2, u0, STREAM_DMA, false);
  b.load_public(3, u1, STREAM_DMA, false);
  b.simple(POLY_NTT, 2);
  b.simple(POLY_NTT, 3);
  b.store(2);
  Shares s0_shares = b.share(s0);
  Shares s1_shares = b.share(s1);
  b.multiply(4, 2, STREAM_KEYSLOT, false, Poly{}, s0_shares);
  b.store(4);
  b.multiply(4, 3, STREAM_KEYSLOT, true, Poly{}, s1_shares);
  b.store(4);
  b.simple(POLY_INTT, 4);
  b.load_public(5, v, STREAM_DMA, true);
  b.store(5);
  b.simple(POLY_SUB, 5, 5, 4);
  b.store(5);
  Poly w_expected = dhk::poly_sub(
      v, dhk::intt(dhk::poly_add(dhk::basemul(s0, dhk::ntt(u0)), dhk::basemul(s1, dhk::ntt(u1)))));
  TB_CHECK(b.view(5).plain == w_expected, "decryption shape: model view of w differs from dhk model");

  // re-encryption shape: u' = INTT(A-hat^T o r-hat) + e1, rows streamed from the XOF
  b.set_label("re-encryption products");
  Poly r = b.random_poly();
  Poly e1 = b.random_poly();
  Poly a0 = b.random_poly();
  Poly a1 = b.random_poly();
  b.load_shared(0, b.share(r), STREAM_CBD);
  b.simple(POLY_NTT, 0);
  b.load_shared(1, b.share(b.random_poly()), STREAM_CBD);
  b.simple(POLY_NTT, 1);
  b.multiply(6, 0, STREAM_XOF, false, a0);
  b.multiply(6, 1, STREAM_XOF, true, a1);
  b.store(6);
  b.simple(POLY_INTT, 6);
  b.load_shared(7, b.share(e1), STREAM_CBD);
  b.simple(POLY_ADD, 6, 6, 7);
  b.store(6, true);

  // t-hat from the keyslot public stream
  b.set_label("public multiplicand products");
  Poly t = b.random_poly();
  b.multiply(2, 0, STREAM_KEYSLOT_PUB, false, t);
  b.store(2);
  b.multiply(2, 2, STREAM_KEYSLOT_PUB, true, b.random_poly());
  b.store(2);

  // in-place forms
  b.set_label("in-place forms");
  b.multiply(0, 0, STREAM_XOF, false, b.random_poly());
  b.store(0);
  b.simple(POLY_NEG, 1, 1);
  b.store(1);
  b.simple(POLY_ADD, 1, 1, 0);
  b.store(1);
  b.simple(POLY_SUB, 0, 1, 0);
  b.store(0);
  b.simple(POLY_NEG, 3, 0);
  b.store(3);

  // extreme coefficients on every stream
  b.set_label("edge coefficients");
  Poly edge;
  for (int n = 0; n < N; ++n) edge[n] = n % 3 == 0 ? Q - 1 : n % 3 == 1 ? 0 : 1;
  Shares edge_shares = {edge, edge, edge};
  b.load_shared(4, edge_shares, STREAM_KEYSLOT);
  b.simple(POLY_NTT, 4);
  b.store(4);
  b.multiply(4, 4, STREAM_DMA, true, edge);
  b.store(4);
  b.simple(POLY_INTT, 4);
  b.store(4, true);

  // reset in the middle of a transform, then a clear in the first cycle after it
  b.set_label("reset mid command");
  Command ntt;
  ntt.op = POLY_NTT;
  ntt.dst = 6;
  b.reset_mid_command(ntt, 200);
  b.simple(POLY_CLEAR, 0);
  b.idle(3);
  b.load_shared(6, b.share(x), STREAM_CBD);
  b.simple(POLY_NTT, 6);
  b.store(6, true);
}

// ML-KEM FLOW
// Decryption and re-encryption of one decapsulation in the order of the engine program,
// compared with the intermediates of the reference model.
void model_flow(Bench& b, int pset) {
  b.set_label("ML-KEM flow");
  const dhk::Params p = dhk::params(pset);
  const int k = p.k;
  auto& rng = b.rng();
  uint8_t d[32];
  uint8_t z[32];
  uint8_t m[32];
  for (int i = 0; i < 32; ++i) {
    d[i] = static_cast<uint8_t>(rng());
    z[i] = static_cast<uint8_t>(rng());
    m[i] = static_cast<uint8_t>(rng());
  }
  dhk::KeyPair kp = dhk::mlkem_keygen(pset, d, z);
  dhk::EncapsResult enc = dhk::mlkem_encaps(pset, kp.ek, m);
  dhk::DecapsTrace trace;
  dhk::mlkem_decaps(pset, kp.dk, enc.c, &trace);
  TB_CHECK(trace.match, "model flow: valid ciphertext rejected, set %d", pset);

  auto decoded = [](const dhk::Bytes& bytes, int index) {
    return dhk::byte_decode(dhk::Bytes(bytes.begin() + 384 * index, bytes.begin() + 384 * (index + 1)), 12);
  };
  constexpr int ACC = 4;
  constexpr int TERM = 5;

  // DECRYPTION
  for (int i = 0; i < k; ++i) {
    b.load_public(i, trace.u[i], STREAM_DMA, false);
    b.simple(POLY_NTT, i);
  }
  b.store(0);
  TB_CHECK(b.last_store() == scale3(trace.u_hat[0]), "model flow: u-hat copies, set %d", pset);
  for (int i = 0; i < k; ++i) b.multiply(ACC, i, STREAM_KEYSLOT, i > 0, Poly{}, b.share(decoded(kp.dk, i)));
  b.simple(POLY_INTT, ACC);
  b.load_public(TERM, trace.v, STREAM_DMA, true);
  b.simple(POLY_SUB, TERM, TERM, ACC);
  b.store(TERM);
  TB_CHECK(b.last_store() == trace.w, "model flow: w differs from the model, set %d", pset);

  // RE-ENCRYPTION, u' row by row, then v'
  for (int j = 0; j < k; ++j) {
    b.load_shared(j, b.share(trace.r_vec[j]), STREAM_CBD);
    b.simple(POLY_NTT, j);
  }
  for (int i = 0; i < k; ++i) {
    for (int j = 0; j < k; ++j) b.multiply(ACC, j, STREAM_XOF, j > 0, trace.a_hat_rows[j][i]);
    b.simple(POLY_INTT, ACC);
    b.load_shared(TERM, b.share(trace.e1[i]), STREAM_CBD);
    b.simple(POLY_ADD, ACC, ACC, TERM);
    b.store(ACC, true);
    TB_CHECK(b.last_store() == trace.u_prime[i], "model flow: u'[%d] differs from the model, set %d", i, pset);
    TB_CHECK(b.last_pub() == trace.u_prime[i], "model flow: unmasked u'[%d] differs, set %d", i, pset);
  }

  for (int j = 0; j < k; ++j) b.multiply(ACC, j, STREAM_KEYSLOT_PUB, j > 0, decoded(kp.ek, j));
  b.simple(POLY_INTT, ACC);
  b.load_shared(TERM, b.share(trace.e2), STREAM_CBD);
  b.simple(POLY_ADD, ACC, ACC, TERM);
  Poly mu = dhk::byte_decode(trace.m_prime, 1);
  for (auto& x : mu) x = dhk::decompress(x, 1);
  b.load_shared(TERM, b.share(mu), STREAM_CBD);
  b.simple(POLY_ADD, ACC, ACC, TERM);
  b.store(ACC);
  TB_CHECK(b.last_store() == trace.v_prime, "model flow: v' differs from the model, set %d", pset);
}

// RANDOM SEQUENCE
// Commands for a busy channel are dropped with no effect, and POLY_CLEAR in a command of
// either channel zeroes every slot and leaves the unit idle for the next command.
void slips_and_clears(Bench& b) {
  b.set_label("slips");
  const long faults_before = b.faults();
  Poly x = b.random_poly();
  Poly y = b.random_poly();
  Command second;
  second.op = POLY_NTT;
  second.dst = 0;
  Command load;
  load.op = POLY_LOAD;
  load.dst = 0;
  load.stream = STREAM_CBD;
  b.run(load, Poly{}, b.share(x), 30, load);
  Command ntt;
  ntt.op = POLY_NTT;
  ntt.dst = 0;
  b.run(ntt, Poly{}, Shares{}, 10, second);
  Command store;
  store.op = POLY_STORE;
  store.src_a = 0;
  store.unmask = true;
  Command mul;
  mul.op = POLY_MUL;
  mul.dst = 1;
  b.run(store, Poly{}, Shares{}, 50, mul);
  TB_CHECK(b.last_pub() == dhk::ntt(x), "slips: NTT of the loaded slot differs from the model");
  TB_CHECK(b.faults() - faults_before == 3, "slips: %ld o_fault pulses", b.faults() - faults_before);

  b.set_label("clear in a load");
  b.load_shared(1, b.share(y));
  b.run(load, Poly{}, b.share(x), -1, Command{}, 100);
  for (int slot = 0; slot < SLOTS; ++slot) b.store(slot);
  b.set_label("clear in a transform");
  b.load_shared(2, b.share(y));
  ntt.dst = 2;
  b.run(ntt, Poly{}, Shares{}, -1, Command{}, 200);
  b.store(2, true);
  TB_CHECK(b.last_pub() == Poly{}, "clear in a transform: slot 2 is not zero");
  b.set_label("clear in a store");
  b.load_shared(3, b.share(y));
  store.src_a = 3;
  b.run(store, Poly{}, Shares{}, -1, Command{}, 100);
  b.set_label("after clears");
  b.load_shared(4, b.share(x));
  b.simple(POLY_NTT, 4);
  b.store(4, true);
  TB_CHECK(b.last_pub() == dhk::ntt(x), "after clears: NTT differs from the model");
}

void random_sequence(Bench& b) {
  b.set_label("random sequence");
  auto& rng = b.rng();
  auto pick = [&rng](int bound) { return static_cast<int>(rng() % bound); };

  for (int slot = 0; slot < SLOTS; ++slot) {
    b.load_shared(slot, b.share(b.random_poly()), pick(2) ? STREAM_CBD : STREAM_KEYSLOT);
  }

  for (int n = 0; n < RANDOM_COMMANDS; ++n) {
    Command cmd;
    cmd.op = static_cast<Op>(pick(9));
    if (cmd.op == POLY_CLEAR && pick(8) != 0) cmd.op = POLY_STORE;
    cmd.dst = pick(SLOTS);
    cmd.src_a = pick(SLOTS);
    cmd.src_b = pick(SLOTS);
    if ((cmd.op == POLY_ADD || cmd.op == POLY_SUB) && cmd.src_a == cmd.src_b) {
      cmd.src_b = (cmd.src_a + 1 + pick(SLOTS - 1)) % SLOTS;
    }
    cmd.accumulate = pick(2);
    cmd.stream = static_cast<Stream>(pick(5));
    cmd.addend = cmd.op == POLY_LOAD && !cmd.shared_stream() && pick(2);
    cmd.unmask = cmd.op == POLY_STORE && pick(4) == 0;

    // a shared product needs a public copy in src_b to stay linear
    if (cmd.op == POLY_MUL && cmd.shared_stream() && !b.view(cmd.src_b).public_copy && pick(4) != 0) {
      cmd.stream = static_cast<Stream>(pick(3));
    }
    b.run(cmd, b.random_poly(), b.share(b.random_poly()));
    if (pick(4) == 0) b.store(pick(SLOTS), pick(3) == 0);
  }
  for (int slot = 0; slot < SLOTS; ++slot) b.store(slot, true);
  b.idle(4);
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  const uint64_t seed = tb::seed_from_args(argc, argv);
  Bench bench(context.get(), seed);

  directed(bench);
  for (int pset = 0; pset < 3; ++pset) model_flow(bench, pset);
  slips_and_clears(bench);
  random_sequence(bench);

  std::printf("tb_poly: seed %llu, %llu cycles, %ld recombined comparisons, %ld masking checks\n",
              (unsigned long long)seed, (unsigned long long)bench.cycles(), bench.recombined_checks(),
              bench.mask_checks());
  std::printf("tb_poly: commands");
  for (int op = 0; op < 9; ++op) std::printf(" %s %ld", OP_NAMES[op], bench.commands()[op]);
  std::printf("\n");
  TB_CHECK(bench.recombined_checks() > 100, "only %ld recombined comparisons ran", bench.recombined_checks());
  TB_CHECK(bench.mask_checks() > 100, "only %ld masking checks ran", bench.mask_checks());
  return tb::finish("tb_poly", tb_checks);
}
