#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <vector>

#include "Vdhk_dma.h"
#include "Vdhk_dma___024root.h"
#include "axi_mem.h"
#include "dhk_model.h"
#include "tb_check.h"
#include "tb_seed.h"
#include "tb_wide.h"
#include "verilated.h"

namespace {

using Memory = tb::AxiMemory<Vdhk_dma>;

// COMMAND SET
enum Op { DMA_LOAD = 0, DMA_WRITE = 1, DMA_STORE_K = 2, DMA_STREAM = 3, DMA_PACK = 4, DMA_ABORT = 5 };
enum Part { PART_C = 0, PART_EK = 1, PART_DK_S = 2, PART_DK_EK = 3, PART_DK_HZ = 4 };
enum Format {
  FMT_WORD = 0,
  FMT_RAW = 1,
  FMT_DECOMPRESS = 2,
  FMT_DECODE_CHECK = 3,
  FMT_DECODE_REDUCE = 4,
  FMT_COMPRESS = 5,
  FMT_ENCODE = 6
};
enum Status { ST_OK = 0, ST_DMA_READ = 4, ST_DMA_WRITE = 5, ST_EK_MODULUS = 6 };

constexpr int STREAM_LATENCY = 4;
constexpr int PACK_DONE_LATENCY = 3;
constexpr int BUFFER_WORDS = 98;
constexpr int ST_ABORTED = 1;
constexpr int RESET_BUSY = BUFFER_WORDS + 2;  // the wipe, a read of a zeroed word and its capture

struct Cmd {
  int op = 0;
  int part = 0;
  int pset = 0;
  uint32_t addr = 0;
  int format = 0;
  int width = 0;
  int word = 0;
  int count = 0;

  // dma_cmd_t from the least significant bit: count 9, word 7, width 4, format 3, addr 32, pset 2, part 3, op 3
  uint64_t pack() const {
    return uint64_t(count) | uint64_t(word) << 9 | uint64_t(width) << 16 | uint64_t(format) << 20 |
           uint64_t(addr) << 23 | uint64_t(pset) << 55 | uint64_t(part) << 57 | uint64_t(op) << 60;
  }
};

struct Done {
  int status;
  uint64_t cycle;
};

struct Beat {
  uint64_t cycle;
  bool last;
};

struct Shown {
  uint64_t cycle;
  uint32_t addr;
};

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed)
      : top(new Vdhk_dma{context}), mem(top, seed * 3 + 5), rng(seed) {}
  ~Bench() {
    top->final();
    delete top;
  }

  Vdhk_dma* top;
  Memory mem;
  std::mt19937_64 rng;
  uint64_t cycle = 0;
  long tb_checks = 0;
  bool in_reset = false;

  // Sequencer-side stimulus and capture
  bool cmd_pending = false;
  Cmd cmd;
  std::deque<uint16_t> coef_feed;
  std::deque<uint64_t> word_feed;
  int feed_gap_percent = 0;
  uint64_t last_feed_cycle = 0;
  bool feed_shown_coef = false;
  bool feed_shown_word = false;
  std::vector<uint16_t> coefs_out;
  std::vector<uint64_t> words_out;
  std::vector<uint64_t> out_cycles;
  std::vector<Done> dones;
  uint8_t key[32] = {};
  bool ring_hold = false;
  std::function<bool(uint64_t)> stop_rule;  // i_stop by cycle
  std::vector<uint64_t> fault_cycles;
  std::vector<Beat> w_beats;
  std::vector<Shown> aw_shown;  // first cycle of every address on AW
  bool aw_waiting = false;
  std::vector<uint64_t> expected_faults;

  // Host-side stimulus and capture
  std::deque<uint32_t> desc_requests;
  struct CompRequest {
    uint32_t addr;
    uint8_t data[16];
  };
  std::deque<CompRequest> comp_requests;
  std::vector<std::pair<std::vector<uint8_t>, bool>> descs;
  std::vector<bool> comp_results;
  long ring_violations = 0;

  int rand(int lo, int hi) { return lo + int(rng() % uint64_t(hi - lo + 1)); }

  void drive() {
    mem.drive(cycle);
    top->i_cmd_valid = cmd_pending;
    top->i_cmd = cmd_pending ? cmd.pack() : rng() >> 1;
    top->i_ring_hold = ring_hold;
    top->i_stop = stop_rule && stop_rule(cycle);

    // Items may follow a PACK command from the next cycle on
    feed_shown_coef = !cmd_pending && !coef_feed.empty() && rand(0, 99) >= feed_gap_percent;
    top->i_coef_valid = feed_shown_coef;
    top->i_coef = feed_shown_coef ? coef_feed.front() : uint16_t(rng() % 3329);
    feed_shown_word = !cmd_pending && !word_feed.empty() && rand(0, 99) >= feed_gap_percent;
    top->i_word_valid = feed_shown_word;
    top->i_word = feed_shown_word ? word_feed.front() : rng();
    tb::bytes_to_wide(key, 32, top->i_key);

    top->i_desc_req_valid = !desc_requests.empty();
    top->i_desc_req_addr = desc_requests.empty() ? 0 : desc_requests.front();
    top->i_comp_req_valid = !comp_requests.empty();
    top->i_comp_req_addr = comp_requests.empty() ? 0 : comp_requests.front().addr;
    if (!comp_requests.empty()) tb::bytes_to_wide(comp_requests.front().data, 16, top->i_comp_req_data);
  }

  void sample() {
    bool aw_new = top->o_axi_awvalid && !aw_waiting;
    aw_waiting = top->o_axi_awvalid && !top->i_axi_awready;
    mem.sample();
    if (in_reset) {
      aw_waiting = false;
      return;
    }
    if (aw_new) aw_shown.push_back({cycle, top->o_axi_awaddr});
    if (top->o_axi_wvalid && top->i_axi_wready) w_beats.push_back({cycle, bool(top->o_axi_wlast)});
    if (top->o_fault) fault_cycles.push_back(cycle);
    if (cmd_pending) cmd_pending = false;
    if (feed_shown_coef) coef_feed.pop_front();
    if (feed_shown_word) word_feed.pop_front();
    if (feed_shown_coef || feed_shown_word) last_feed_cycle = cycle;
    if (top->o_coef_valid) {
      coefs_out.push_back(top->o_coef);
      out_cycles.push_back(cycle);
    }
    if (top->o_word_valid) {
      words_out.push_back(top->o_word);
      out_cycles.push_back(cycle);
    }
    if (top->o_done) dones.push_back({int(top->o_status), cycle});
    if (ring_hold && (top->o_desc_req_ready || top->o_comp_req_ready)) ++ring_violations;
    if (top->i_desc_req_valid && top->o_desc_req_ready) desc_requests.pop_front();
    if (top->i_comp_req_valid && top->o_comp_req_ready) comp_requests.pop_front();
    if (top->o_desc_valid) descs.push_back({tb::wide_bytes(top->o_desc), bool(top->o_desc_error)});
    if (top->o_comp_done) comp_results.push_back(top->o_comp_error);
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

  void reset(int cycles = 3) {
    in_reset = true;
    top->i_rst_n = 0;
    mem.reset();
    for (int i = 0; i < cycles; ++i) {
      tick();
      TB_CHECK(!top->o_axi_arvalid && !top->o_axi_awvalid && !top->o_axi_wvalid && !top->o_axi_rready &&
                   !top->o_axi_bready,
               "AXI4 handshake signal asserted in reset");
    }
    mem.reset();
    cmd_pending = false;
    coef_feed.clear();
    word_feed.clear();
    desc_requests.clear();
    comp_requests.clear();
    top->i_rst_n = 1;
    in_reset = false;
  }

  bool run_until(const std::function<bool()>& done, int limit = 200000) {
    for (int i = 0; i < limit; ++i) {
      if (done()) return true;
      tick();
    }
    return done();
  }

  // Issues one command and waits for its done. Returns the status.
  int run(const Cmd& c, uint64_t* issue_cycle = nullptr) {
    cmd = c;
    cmd_pending = true;
    coefs_out.clear();
    words_out.clear();
    out_cycles.clear();
    uint64_t issued = cycle;
    if (issue_cycle) *issue_cycle = issued;
    // A done in the command cycle itself belongs to the command before
    auto after_issue = [&] {
      size_t n = 0;
      for (const Done& d : dones) n += d.cycle > issued;
      return n;
    };
    bool ok = run_until([&] { return after_issue() > 0; });
    TB_CHECK(ok, "command %d did not finish", c.op);
    TB_CHECK(after_issue() == 1, "more than one done");
    return ok ? dones.back().status : -1;
  }

  void idle_wait() {
    bool ok = run_until([&] { return !top->o_busy && mem.idle(); }, 100000);
    TB_CHECK(ok, "memory interface did not go idle");
  }

  // Cycles of o_busy after reset, with the buffer wipe
  int settle() {
    int cycles = 0;
    while (top->o_busy && cycles < 1000) {
      tick();
      ++cycles;
    }
    return cycles;
  }

  // Issues a command without waiting for its done
  void issue(const Cmd& c) {
    cmd = c;
    cmd_pending = true;
    tick();
  }

  // Buffer contents as the RAM holds them
  std::vector<uint8_t> ram_word(int index) {
    const auto& mem_words = top->rootp->dhk_dma__DOT__u_buffer__DOT__g_macro__DOT__g_256x128__DOT__u_macro__DOT__mem;
    return tb::wide_bytes(mem_words[index]);
  }
  // The macro output and the word the wrapper holds after a read
  std::vector<uint8_t> ram_output() {
    auto* root = top->rootp;
    const auto& macro_out = root->dhk_dma__DOT__u_buffer__DOT__g_macro__DOT__g_256x128__DOT__u_macro__DOT__rd_out;
    std::vector<uint8_t> out = tb::wide_bytes(macro_out);
    std::vector<uint8_t> held = tb::wide_bytes(root->dhk_dma__DOT__u_buffer__DOT__g_macro__DOT__held_r);
    out.insert(out.end(), held.begin(), held.end());
    return out;
  }
  std::vector<uint8_t> ram_bytes() {
    std::vector<uint8_t> out;
    for (int i = 0; i < BUFFER_WORDS; ++i) {
      std::vector<uint8_t> w = ram_word(i);
      out.insert(out.end(), w.begin(), w.end());
    }
    return out;
  }

  Cmd abort_cmd() {
    Cmd c;
    c.op = DMA_ABORT;
    return c;
  }
  Cmd store_k(uint32_t addr) {
    Cmd c;
    c.op = DMA_STORE_K;
    c.addr = addr;
    return c;
  }

  std::vector<uint8_t> random_bytes(size_t n) {
    std::vector<uint8_t> out(n);
    for (auto& b : out) b = uint8_t(rng());
    return out;
  }

  Cmd load(Part part, int pset, uint32_t addr) {
    Cmd c;
    c.op = DMA_LOAD;
    c.part = part;
    c.pset = pset;
    c.addr = addr;
    return c;
  }
  Cmd stream(Format format, int width, int word, int count) {
    Cmd c;
    c.op = DMA_STREAM;
    c.format = format;
    c.width = width;
    c.word = word;
    c.count = count;
    return c;
  }
  Cmd pack(Format format, int width, int word, int count) {
    Cmd c = stream(format, width, word, count);
    c.op = DMA_PACK;
    return c;
  }
  Cmd write_out(Part part, int pset, uint32_t addr) {
    Cmd c = load(part, pset, addr);
    c.op = DMA_WRITE;
    return c;
  }

  // Stream items arrive one a cycle from STREAM_LATENCY cycles after the command
  void check_stream_timing(uint64_t issued, size_t count, const char* what) {
    TB_CHECK(out_cycles.size() == count, "%s: %zu items, expected %zu", what, out_cycles.size(), count);
    for (size_t i = 0; i < out_cycles.size(); ++i) {
      if (out_cycles[i] != issued + STREAM_LATENCY + i) {
        TB_CHECK(false, "%s: item %zu at cycle offset %lu", what, i, (unsigned long)(out_cycles[i] - issued));
        break;
      }
    }
    if (!dones.empty() && !out_cycles.empty()) {
      TB_CHECK(dones.back().cycle == out_cycles.back(), "%s: done not with the last item", what);
    }
  }

  // Reads the whole buffer back through the word stream
  std::vector<uint8_t> buffer_words(int first, int words) {
    uint64_t issued = 0;
    run(stream(FMT_WORD, 0, first, words * 2), &issued);
    check_stream_timing(issued, size_t(words) * 2, "word stream");
    std::vector<uint8_t> out;
    for (uint64_t w : words_out) {
      for (int i = 0; i < 8; ++i) out.push_back(uint8_t(w >> (8 * i)));
    }
    return out;
  }
};

uint32_t region(Bench& b, bool cross) {
  // A start 16 to 512 bytes below a 4 KB boundary makes the buffer cross it
  uint32_t page = 0x4000'0000u + uint32_t(b.rand(1, 200)) * 0x1000u;
  if (cross) return page - 16u * uint32_t(b.rand(1, 32));
  return page + 16u * uint32_t(b.rand(0, 64));
}

void check_bursts(Bench& b, size_t first_log, uint32_t addr, size_t bytes, bool write) {
  long& tb_checks = b.tb_checks;
  const auto& log = write ? b.mem.write_log() : b.mem.read_log();
  uint32_t next = addr;
  for (size_t i = first_log; i < log.size(); ++i) {
    const tb::AxiTxn& t = log[i];
    if (t.addr < addr || t.addr >= addr + bytes) continue;  // ring traffic in between
    TB_CHECK(t.addr == next, "burst %zu at 0x%08x, expected 0x%08x", i, t.addr, next);
    TB_CHECK(t.len < 16, "burst of %d beats", t.len + 1);
    uint32_t page_left = (0x1000u - (t.addr & 0xFFFu)) / 16u;
    uint32_t left = uint32_t(addr + bytes - t.addr) / 16u;
    uint32_t expect = std::min<uint32_t>({16u, page_left, left});
    TB_CHECK(uint32_t(t.len + 1) == expect, "burst at 0x%08x has %d beats, expected %u", t.addr, t.len + 1, expect);
    next = t.addr + uint32_t(t.len + 1) * 16u;
  }
  TB_CHECK(next == addr + bytes, "bursts end at 0x%08x, expected 0x%08x", next, uint32_t(addr + bytes));
}

// ======================================================================
// TESTS
// ======================================================================

// LOAD of every part with 4 KB splits, read back word by word
void test_load(Bench& b) {
  long& tb_checks = b.tb_checks;
  for (int round = 0; round < 15; ++round) {
    int pset = round % 3;
    dhk::Params p = dhk::params(pset);
    Part part = Part(round % 5);
    size_t bytes = part == PART_C ? p.ct_bytes : part == PART_DK_S ? 384 * p.k : part == PART_DK_HZ ? 64 : p.ek_bytes;
    size_t offset = part == PART_DK_EK ? 384 * p.k : part == PART_DK_HZ ? 768 * p.k + 32 : 0;
    uint32_t addr = region(b, round % 2 == 0);
    std::vector<uint8_t> data = b.random_bytes(p.dk_bytes);
    b.mem.write_bytes(addr, data);
    size_t log_before = b.mem.read_log().size();
    int status = b.run(b.load(part, pset, addr));
    TB_CHECK(status == ST_OK, "LOAD status %d", status);
    check_bursts(b, log_before, uint32_t(addr + offset), bytes, false);
    std::vector<uint8_t> back = b.buffer_words(0, int(bytes / 16));
    bool same = std::equal(back.begin(), back.end(), data.begin() + long(offset));
    TB_CHECK(same, "LOAD part %d of set %d read back differently", part, pset);

    // s-hat and z are erased by the stream that reads them, public parts are kept
    bool secret = part == PART_DK_S || part == PART_DK_HZ;
    TB_CHECK(b.top->o_word == 0, "LOAD part %d of set %d: o_word not cleared after the stream", part, pset);
    std::vector<uint8_t> again = b.buffer_words(0, int(bytes / 16));
    bool kept = std::equal(again.begin(), again.end(), data.begin() + long(offset));
    bool zero = std::all_of(again.begin(), again.end(), [](uint8_t x) { return x == 0; });
    TB_CHECK(secret ? zero : kept, "LOAD part %d of set %d: second read-back %s", part, pset,
             secret ? "not zero" : "changed");

    // Words packed after a secret part are streamed as often as a job needs them
    if (secret) {
      std::vector<uint8_t> words = b.random_bytes(64);
      for (int w = 0; w < 8; ++w) {
        uint64_t v = 0;
        for (int i = 0; i < 8; ++i) v |= uint64_t(words[size_t(w * 8 + i)]) << (8 * i);
        b.word_feed.push_back(v);
      }
      TB_CHECK(b.run(b.pack(FMT_WORD, 0, 0, 8)) == ST_OK, "PACK words after part %d", part);
      for (int pass = 0; pass < 2; ++pass) {
        std::vector<uint8_t> packed = b.buffer_words(0, 4);
        TB_CHECK(packed == words, "LOAD part %d of set %d: packed words changed by read-back %d", part, pset, pass);
      }
    }
  }
}

// Decompress of u and v, raw fields of c, against the model
void test_ciphertext_streams(Bench& b) {
  long& tb_checks = b.tb_checks;
  for (int pset = 0; pset < 3; ++pset) {
    dhk::Params p = dhk::params(pset);
    std::vector<uint8_t> c = b.random_bytes(p.ct_bytes);
    uint32_t addr = region(b, pset == 1);
    b.mem.write_bytes(addr, c);
    TB_CHECK(b.run(b.load(PART_C, pset, addr)) == ST_OK, "LOAD c");
    for (int i = 0; i <= p.k; ++i) {
      bool is_v = i == p.k;
      int d = is_v ? p.dv : p.du;
      size_t start = size_t(32 * p.du * i);
      dhk::Bytes slice(c.begin() + long(start), c.begin() + long(start + 32 * d));
      dhk::Poly fields = dhk::byte_decode(slice, d);
      for (Format format : {FMT_DECOMPRESS, FMT_RAW}) {
        uint64_t issued = 0;
        int status = b.run(b.stream(format, d, int(start / 16), 256), &issued);
        TB_CHECK(status == ST_OK, "stream status");
        b.check_stream_timing(issued, 256, format == FMT_RAW ? "raw fields" : "decompress");
        for (int n = 0; n < 256 && n < int(b.coefs_out.size()); ++n) {
          uint16_t expect = format == FMT_RAW ? fields[n] : dhk::decompress(fields[n], d);
          if (b.coefs_out[n] != expect) {
            TB_CHECK(false, "set %d poly %d format %d coefficient %d: %u, expected %u", pset, i, format, n,
                     b.coefs_out[n], expect);
            break;
          }
          ++tb_checks;
        }
      }
    }
    // The whole of c as words, as J(z || c) takes it
    std::vector<uint8_t> back = b.buffer_words(0, int(p.ct_bytes / 16));
    TB_CHECK(std::equal(back.begin(), back.end(), c.begin()), "c words");
  }
  // Message-width fields and every other width the lane uses
  std::vector<uint8_t> c = b.random_bytes(BUFFER_WORDS * 16);
  uint32_t addr = region(b, false);
  b.mem.write_bytes(addr, c);
  b.run(b.load(PART_C, 2, addr));
  for (int d : {1, 4, 5, 10, 11}) {
    dhk::Poly fields = dhk::byte_decode(dhk::Bytes(c.begin(), c.begin() + 32 * d), d);
    uint64_t issued = 0;
    b.run(b.stream(FMT_DECOMPRESS, d, 0, 256), &issued);
    b.check_stream_timing(issued, 256, "decompress width");
    bool same = b.coefs_out.size() == 256;
    for (int n = 0; same && n < 256; ++n) same = b.coefs_out[n] == dhk::decompress(fields[n], d);
    TB_CHECK(same, "Decompress_%d", d);
  }
}

dhk::Poly raw12(Bench& b, int large_percent) {
  dhk::Poly f{};
  for (auto& x : f) {
    x = b.rand(0, 99) < large_percent ? uint16_t(b.rand(3329, 4095)) : uint16_t(b.rand(0, 3328));
  }
  return f;
}

// ByteDecode_12 with the modulus check for ek and the reduction for s
void test_decode12(Bench& b) {
  long& tb_checks = b.tb_checks;
  for (int round = 0; round < 9; ++round) {
    int pset = round % 3;
    dhk::Params p = dhk::params(pset);
    int bad_poly = round < 3 ? -1 : b.rand(0, p.k - 1);
    std::vector<dhk::Poly> t(size_t(p.k));
    dhk::Bytes ek;
    for (int i = 0; i < p.k; ++i) {
      t[size_t(i)] = raw12(b, 0);
      if (i == bad_poly) t[size_t(i)][size_t(b.rand(0, 255))] = uint16_t(b.rand(3329, 4095));
      dhk::Bytes enc = dhk::byte_encode(t[size_t(i)], 12);
      ek.insert(ek.end(), enc.begin(), enc.end());
    }
    dhk::Bytes rho = b.random_bytes(32);
    ek.insert(ek.end(), rho.begin(), rho.end());
    bool model_ok = dhk::ek_modulus_ok(pset, ek);
    TB_CHECK(model_ok == (bad_poly < 0), "model modulus check disagrees with the test vector");

    uint32_t addr = region(b, round % 2 == 1);
    b.mem.write_bytes(addr, ek);
    TB_CHECK(b.run(b.load(PART_EK, pset, addr)) == ST_OK, "LOAD ek");
    bool any_bad = false;
    for (int i = 0; i < p.k; ++i) {
      uint64_t issued = 0;
      int status = b.run(b.stream(FMT_DECODE_CHECK, 12, i * 24, 256), &issued);
      b.check_stream_timing(issued, 256, "decode check");
      bool poly_bad = i == bad_poly;
      any_bad |= poly_bad;
      TB_CHECK(status == (poly_bad ? ST_EK_MODULUS : ST_OK), "ek poly %d status %d", i, status);
      // Values below q pass unchanged and a value at or above q comes out as zero
      bool same = b.coefs_out.size() == 256;
      for (int n = 0; same && n < 256; ++n) {
        uint16_t value = t[size_t(i)][size_t(n)];
        same = b.coefs_out[n] == (value >= dhk::Q ? 0 : value);
      }
      TB_CHECK(same, "ek poly %d: checked values not passed on as the rule gives", i);
    }
    TB_CHECK(any_bad == !model_ok, "modulus outcome differs from the model");
    std::vector<uint8_t> rho_back = b.buffer_words(p.k * 24, 2);
    TB_CHECK(std::equal(rho_back.begin(), rho_back.end(), rho.begin()), "rho words");

    // s with every value from 3329 to 4095 somewhere
    dhk::Bytes dk;
    std::vector<dhk::Poly> s(size_t(p.k));
    int next_large = 3329;
    for (int i = 0; i < p.k; ++i) {
      s[size_t(i)] = raw12(b, 30);
      for (int n = 0; n < 256 && next_large <= 4095; n += 1) s[size_t(i)][size_t(n)] = uint16_t(next_large++);
      dhk::Bytes enc = dhk::byte_encode(s[size_t(i)], 12);
      dk.insert(dk.end(), enc.begin(), enc.end());
    }
    dk.resize(p.dk_bytes);
    b.mem.write_bytes(addr, dk);
    TB_CHECK(b.run(b.load(PART_DK_S, pset, addr)) == ST_OK, "LOAD dk s");
    for (int i = 0; i < p.k; ++i) {
      dhk::Poly expect = dhk::byte_decode(dhk::Bytes(dk.begin() + 384 * i, dk.begin() + 384 * (i + 1)), 12);
      int status = b.run(b.stream(FMT_DECODE_REDUCE, 12, i * 24, 256));
      TB_CHECK(status == ST_OK, "s decode status");
      bool same = b.coefs_out.size() == 256;
      for (int n = 0; same && n < 256; ++n) same = b.coefs_out[n] == expect[size_t(n)];
      TB_CHECK(same, "s poly %d reduction", i);
    }
  }
}

// Compress and ByteEncode into the buffer, written out and compared with the model
void test_encode(Bench& b) {
  long& tb_checks = b.tb_checks;
  for (int round = 0; round < 6; ++round) {
    int pset = round % 3;
    dhk::Params p = dhk::params(pset);
    b.feed_gap_percent = round < 3 ? 0 : 40;

    // c = Compress_du(u) || Compress_dv(v)
    dhk::Bytes expect;
    for (int i = 0; i <= p.k; ++i) {
      int d = i == p.k ? p.dv : p.du;
      dhk::Poly x = raw12(b, 0);
      dhk::Poly y{};
      for (int n = 0; n < 256; ++n) y[size_t(n)] = dhk::compress(x[size_t(n)], d);
      dhk::Bytes enc = dhk::byte_encode(y, d);
      int word = int(expect.size() / 16);
      expect.insert(expect.end(), enc.begin(), enc.end());
      for (uint16_t v : x) b.coef_feed.push_back(v);
      TB_CHECK(b.run(b.pack(FMT_COMPRESS, d, word, 256)) == ST_OK, "PACK compress");
      TB_CHECK(b.coef_feed.empty(), "PACK left coefficients");
      TB_CHECK(b.dones.back().cycle == b.last_feed_cycle + PACK_DONE_LATENCY, "PACK done %lu cycles after the last item",
               (unsigned long)(b.dones.back().cycle - b.last_feed_cycle));
    }
    uint32_t addr = region(b, round % 2 == 0);
    size_t log_before = b.mem.write_log().size();
    b.mem.clear_written();

    // A record write from the host goes out alongside the store
    Bench::CompRequest record{0x7800'0000u + uint32_t(round) * 16u, {}};
    for (auto& x : record.data) x = uint8_t(b.rng());
    b.comp_results.clear();
    b.comp_requests.push_back(record);
    TB_CHECK(b.run(b.write_out(PART_C, pset, addr)) == ST_OK, "WRITE c");
    b.run_until([&] { return !b.comp_results.empty(); }, 5000);
    TB_CHECK(b.comp_results.size() == 1 && !b.comp_results[0], "record alongside the store");
    TB_CHECK(b.mem.read_bytes(record.addr, 16) == std::vector<uint8_t>(record.data, record.data + 16),
             "record bytes alongside the store");

    check_bursts(b, log_before, addr, p.ct_bytes, true);
    TB_CHECK(b.mem.read_bytes(addr, p.ct_bytes) == expect, "c in memory differs from the model");
    TB_CHECK(b.mem.written_in(addr - 64, 64) == 0 && b.mem.written_in(addr + uint32_t(p.ct_bytes), 64) == 0,
             "WRITE c touched bytes outside c");

    // ek = ByteEncode_12(t-hat) || rho
    expect.clear();
    for (int i = 0; i < p.k; ++i) {
      dhk::Poly t = raw12(b, 0);
      dhk::Bytes enc = dhk::byte_encode(t, 12);
      expect.insert(expect.end(), enc.begin(), enc.end());
      for (uint16_t v : t) b.coef_feed.push_back(v);
      TB_CHECK(b.run(b.pack(FMT_ENCODE, 12, i * 24, 256)) == ST_OK, "PACK encode");
    }
    dhk::Bytes rho = b.random_bytes(32);
    for (int w = 0; w < 4; ++w) {
      uint64_t v = 0;
      for (int i = 0; i < 8; ++i) v |= uint64_t(rho[size_t(w * 8 + i)]) << (8 * i);
      b.word_feed.push_back(v);
    }
    TB_CHECK(b.run(b.pack(FMT_WORD, 0, p.k * 24, 4)) == ST_OK, "PACK words");
    expect.insert(expect.end(), rho.begin(), rho.end());
    addr = region(b, round % 2 == 1);
    log_before = b.mem.write_log().size();
    TB_CHECK(b.run(b.write_out(PART_EK, pset, addr)) == ST_OK, "WRITE ek");
    check_bursts(b, log_before, addr, p.ek_bytes, true);
    TB_CHECK(b.mem.read_bytes(addr, p.ek_bytes) == expect, "ek in memory differs from the model");
    TB_CHECK(dhk::ek_modulus_ok(pset, expect), "encoded ek fails the model check");
  }
  b.feed_gap_percent = 0;

  // K as one 32-byte burst
  for (int round = 0; round < 4; ++round) {
    std::vector<uint8_t> k = b.random_bytes(32);
    std::copy(k.begin(), k.end(), b.key);
    uint32_t addr = 0x5000'0000u + uint32_t(b.rand(0, 4000)) * 32u;
    size_t log_before = b.mem.write_log().size();
    Cmd c;
    c.op = DMA_STORE_K;
    c.addr = addr;
    TB_CHECK(b.run(c) == ST_OK, "STORE_K");
    TB_CHECK(b.mem.write_log().size() == log_before + 1 && b.mem.write_log().back().len == 1 &&
                 b.mem.write_log().back().addr == addr,
             "K not written as one burst of two beats");
    TB_CHECK(b.mem.read_bytes(addr, 32) == k, "K in memory");
  }
}

// Eight reads in flight and never more, with the host fetching alongside a load
void test_reads_in_flight(Bench& b) {
  long& tb_checks = b.tb_checks;
  b.mem.config().max_reads = 16;
  b.mem.config().ready_percent = 100;
  b.mem.config().valid_percent = 100;
  b.mem.config().latency = 100;
  b.idle_wait();
  uint32_t addr = 0x6000'0F80u;
  b.mem.write_bytes(addr, b.random_bytes(1568));
  std::vector<uint8_t> ring = b.random_bytes(128);
  b.mem.write_bytes(0x6100'0000u, ring);
  b.descs.clear();
  for (int i = 0; i < 4; ++i) b.desc_requests.push_back(0x6100'0000u + uint32_t(i) * 32u);
  uint64_t start = b.cycle;
  TB_CHECK(b.run(b.load(PART_C, 2, addr)) == ST_OK, "LOAD with host fetches");
  b.idle_wait();
  TB_CHECK(b.mem.max_reads_in_flight() == 8, "%d reads in flight at most, expected 8", b.mem.max_reads_in_flight());
  TB_CHECK(b.cycle - start < 400, "load of 1568 bytes took %lu cycles at latency 100", (unsigned long)(b.cycle - start));
  TB_CHECK(b.descs.size() == 4, "%zu descriptors returned alongside the load", b.descs.size());
  for (size_t i = 0; i < b.descs.size(); ++i) {
    std::vector<uint8_t> expect(ring.begin() + long(32 * i), ring.begin() + long(32 * i + 32));
    TB_CHECK(!b.descs[i].second && b.descs[i].first == expect, "descriptor %zu alongside the load", i);
  }
  b.mem.config().max_reads = 8;
}

// Error responses on job traffic and on ring traffic
void test_errors(Bench& b) {
  long& tb_checks = b.tb_checks;
  for (int round = 0; round < 6; ++round) {
    int pset = round % 3;
    dhk::Params p = dhk::params(pset);
    uint32_t addr = region(b, true);
    uint8_t resp = round % 2 ? Memory::RESP_DECERR : Memory::RESP_SLVERR;

    // One failing burst of a load
    uint32_t bad = addr + 16u * uint32_t(b.rand(0, int(p.ct_bytes / 16) - 1));
    b.mem.read_error_rule = [bad, resp](const tb::AxiTxn& t) -> uint8_t {
      return bad >= t.addr && bad < t.addr + uint32_t(t.len + 1) * 16u ? resp : 0;
    };
    TB_CHECK(b.run(b.load(PART_C, pset, addr)) == ST_DMA_READ, "read error not reported");
    b.mem.read_error_rule = nullptr;
    TB_CHECK(b.run(b.load(PART_C, pset, addr)) == ST_OK, "clean load after a read error");

    // One failing burst of a store
    b.mem.write_error_rule = [bad, resp](const tb::AxiTxn& t) -> uint8_t {
      return bad >= t.addr && bad < t.addr + uint32_t(t.len + 1) * 16u ? resp : 0;
    };
    TB_CHECK(b.run(b.write_out(PART_C, pset, addr)) == ST_DMA_WRITE, "write error not reported");
    Cmd k;
    k.op = DMA_STORE_K;
    k.addr = (bad & ~31u);
    TB_CHECK(b.run(k) == ST_DMA_WRITE, "K write error not reported");
    b.mem.write_error_rule = nullptr;
    TB_CHECK(b.run(b.write_out(PART_C, pset, addr)) == ST_OK, "clean store after a write error");
  }

  // Ring traffic: a descriptor with an error on either beat, and a failing record write
  for (int round = 0; round < 4; ++round) {
    uint32_t desc_addr = 0x7000'0000u + uint32_t(round) * 64u;
    std::vector<uint8_t> desc = b.random_bytes(32);
    b.mem.write_bytes(desc_addr, desc);
    uint64_t index = b.mem.read_log().size();
    if (round % 2) b.mem.inject_read_error(index, Memory::RESP_SLVERR);
    b.descs.clear();
    b.desc_requests.push_back(desc_addr);
    b.run_until([&] { return !b.descs.empty(); }, 5000);
    TB_CHECK(b.descs.size() == 1, "descriptor not returned");
    if (!b.descs.empty()) {
      TB_CHECK(b.descs[0].second == bool(round % 2), "descriptor error flag");
      if (!(round % 2)) TB_CHECK(b.descs[0].first == desc, "descriptor bytes");
    }

    Bench::CompRequest record{0x7100'0000u + uint32_t(round) * 16u, {}};
    for (auto& x : record.data) x = uint8_t(b.rng());
    if (round % 2) b.mem.inject_write_error(b.mem.write_log().size(), Memory::RESP_DECERR);
    b.comp_results.clear();
    b.mem.clear_written();
    b.comp_requests.push_back(record);
    b.run_until([&] { return !b.comp_results.empty(); }, 5000);
    TB_CHECK(b.comp_results.size() == 1, "record write not answered");
    if (!b.comp_results.empty()) TB_CHECK(b.comp_results[0] == bool(round % 2), "record error flag");
    if (!(round % 2)) {
      TB_CHECK(b.mem.read_bytes(record.addr, 16) == std::vector<uint8_t>(record.data, record.data + 16),
               "record bytes");
    }
  }
}

// Ring traffic waits while the sequencer holds it, then goes out
void test_ring_hold(Bench& b) {
  long& tb_checks = b.tb_checks;
  b.idle_wait();
  b.ring_hold = true;
  b.descs.clear();
  b.comp_results.clear();
  b.desc_requests.push_back(0x7200'0000u);
  b.comp_requests.push_back({0x7300'0000u, {}});
  for (int i = 0; i < 500; ++i) b.tick();
  TB_CHECK(b.descs.empty() && b.comp_results.empty() && b.ring_violations == 0, "ring traffic during hold");
  b.ring_hold = false;
  b.run_until([&] { return b.descs.size() == 1 && b.comp_results.size() == 1; }, 5000);
  TB_CHECK(b.descs.size() == 1 && b.comp_results.size() == 1, "ring traffic after hold");
}

// ABORT in the middle of loads and stores, then a clean command
void test_abort(Bench& b) {
  long& tb_checks = b.tb_checks;
  for (int round = 0; round < 8; ++round) {
    int pset = round % 3;
    dhk::Params p = dhk::params(pset);
    uint32_t addr = region(b, true);
    std::vector<uint8_t> data = b.random_bytes(p.ct_bytes);
    b.mem.write_bytes(addr, data);
    Cmd first = round % 2 ? b.write_out(PART_C, pset, addr + 0x10000u) : b.load(PART_C, pset, addr);
    b.cmd = first;
    b.cmd_pending = true;
    size_t before = b.dones.size();
    for (int i = 0; i < b.rand(1, 150); ++i) b.tick();
    if (b.dones.size() != before) continue;
    // The interrupted command may still end in the cycle the abort arrives, so only the
    // last done (the abort's) is checked.
    Cmd abort;
    abort.op = DMA_ABORT;
    b.cmd = abort;
    b.cmd_pending = true;
    b.tick();
    bool ok = b.run_until([&] { return !b.top->o_busy; }, 20000);
    TB_CHECK(ok, "busy after ABORT");
    b.tick();
    TB_CHECK(b.dones.size() >= before + 1 && b.dones.size() <= before + 2 && b.dones.back().status == ST_OK,
             "ABORT done: %zu dones after %zu, last status %d, cycle %lu", b.dones.size(), before,
             b.dones.empty() ? -1 : b.dones.back().status, (unsigned long)b.cycle);
    TB_CHECK(b.run(b.load(PART_C, pset, addr)) == ST_OK, "load after ABORT");
    std::vector<uint8_t> back = b.buffer_words(0, int(p.ct_bytes / 16));
    TB_CHECK(back == data, "buffer after ABORT and reload");
  }
}

// i_rst_n in mid-traffic with the fabric reset alongside, then traffic in the first cycle
void test_reset(Bench& b) {
  long& tb_checks = b.tb_checks;
  for (int round = 0; round < 6; ++round) {
    int pset = round % 3;
    dhk::Params p = dhk::params(pset);
    uint32_t addr = region(b, true);
    b.cmd = round % 2 ? b.write_out(PART_C, pset, addr) : b.load(PART_C, pset, addr);
    b.cmd_pending = true;
    b.desc_requests.push_back(0x7400'0000u);
    for (int i = 0; i < b.rand(2, 200); ++i) b.tick();
    b.reset(b.rand(1, 4));
    std::vector<uint8_t> data = b.random_bytes(p.ct_bytes);
    b.mem.write_bytes(addr, data);
    int wiped = b.settle();
    TB_CHECK(wiped == RESET_BUSY, "busy for %d cycles after reset, expected %d", wiped, RESET_BUSY);
    std::vector<uint8_t> ram = b.ram_bytes();
    TB_CHECK(std::all_of(ram.begin(), ram.end(), [](uint8_t x) { return x == 0; }), "buffer not zero after reset");
    TB_CHECK(b.run(b.load(PART_C, pset, addr)) == ST_OK, "load in the first cycle after the reset wipe");
    TB_CHECK(b.buffer_words(0, int(p.ct_bytes / 16)) == data, "buffer after reset");
  }
}

// WRITE of the longest ek with WREADY high: one beat a cycle inside every burst
void test_write_rate(Bench& b) {
  long& tb_checks = b.tb_checks;
  tb::AxiMemConfig saved = b.mem.config();
  b.mem.config().ready_percent = 100;
  b.mem.config().valid_percent = 100;
  b.mem.config().latency = 30;
  b.idle_wait();
  for (int round = 0; round < 4; ++round) {
    int pset = round < 2 ? 2 : round - 2;
    dhk::Params p = dhk::params(pset);
    std::vector<uint8_t> ek = b.random_bytes(p.ek_bytes);
    uint32_t source = region(b, false);
    b.mem.write_bytes(source, ek);
    TB_CHECK(b.run(b.load(PART_EK, pset, source)) == ST_OK, "LOAD ek ahead of the write rate");
    uint32_t addr = region(b, round % 2 == 1);
    size_t log_before = b.mem.write_log().size();
    b.w_beats.clear();
    TB_CHECK(b.run(b.write_out(PART_EK, pset, addr)) == ST_OK, "WRITE ek at full rate");
    check_bursts(b, log_before, addr, p.ek_bytes, true);
    TB_CHECK(b.mem.read_bytes(addr, p.ek_bytes) == ek, "ek of set %d in memory after the full-rate write", pset);
    TB_CHECK(b.w_beats.size() == p.ek_bytes / 16, "%zu W beats, expected %zu", b.w_beats.size(), p.ek_bytes / 16);
    long gaps = 0;
    for (size_t i = 1; i < b.w_beats.size(); ++i) {
      if (!b.w_beats[i - 1].last && b.w_beats[i].cycle != b.w_beats[i - 1].cycle + 1) {
        gaps += long(b.w_beats[i].cycle - b.w_beats[i - 1].cycle - 1);
      }
    }
    TB_CHECK(gaps == 0, "WRITE ek of set %d: %ld cycles without a beat inside its bursts", pset, gaps);
  }
  b.mem.config() = saved;
}

// i_stop at every cycle from 4 before a STORE_K to the end of its burst, held or as one pulse
void test_key_stop(Bench& b) {
  long& tb_checks = b.tb_checks;
  tb::AxiMemConfig saved = b.mem.config();
  for (int ready : {100, 30}) {
    b.mem.config().ready_percent = ready;
    b.mem.config().valid_percent = 100;
    b.mem.config().latency = 4;
    long written = 0;
    long kept_off = 0;
    long stalled_at_stop = 0;
    int end = 40;
    for (int pulse = 0; pulse < 2; ++pulse) {
      for (int offset = -5; offset <= end; ++offset) {
        b.idle_wait();
        if (pulse && offset < 0) continue;
        std::vector<uint8_t> k = b.random_bytes(32);
        std::copy(k.begin(), k.end(), b.key);
        uint32_t addr = 0x5800'0000u + uint32_t(b.rand(0, 4000)) * 32u;
        b.mem.clear_written();
        size_t shown_before = b.aw_shown.size();
        size_t log_before = b.mem.write_log().size();
        size_t dones_before = b.dones.size();
        uint64_t issued = b.cycle + 4;
        // offset -5 is no stop at all and sets the end of the sweep
        bool stopped = offset >= -4;
        uint64_t stop_cycle = stopped ? issued + uint64_t(int64_t(offset)) : ~0ull;
        b.stop_rule = [pulse, stop_cycle](uint64_t c) { return pulse ? c == stop_cycle : c >= stop_cycle; };
        for (int i = 0; i < 4; ++i) b.tick();
        b.issue(b.store_k(addr));
        bool done = b.run_until([&] { return b.dones.size() > dones_before; }, 5000);
        TB_CHECK(done && b.dones.size() == dones_before + 1, "STORE_K with a stop at %d: no single done", offset);
        b.stop_rule = nullptr;
        b.idle_wait();

        const Shown* rise = nullptr;
        for (size_t i = shown_before; i < b.aw_shown.size(); ++i) {
          if (b.aw_shown[i].addr == addr) rise = &b.aw_shown[i];
        }
        bool expect = rise && rise->cycle < stop_cycle;
        TB_CHECK(!rise || rise->cycle < stop_cycle, "K address first shown at %d, stop from %d",
                 int(rise ? int64_t(rise->cycle - issued) : 0), offset);
        size_t bytes = b.mem.written_in(addr, 32);
        TB_CHECK(bytes == (expect ? 32u : 0u), "stop at %d (%s): %zu bytes of K written", offset,
                 pulse ? "pulse" : "held", bytes);
        if (expect) TB_CHECK(b.mem.read_bytes(addr, 32) == k, "K in memory with a stop at %d", offset);
        if (done) {
          int status = b.dones.back().status;
          TB_CHECK(status == (expect ? ST_OK : ST_ABORTED), "STORE_K status %d with a stop at %d", status, offset);
        }
        if (!stopped) {
          end = int(b.w_beats.back().cycle - issued) + 1;
          TB_CHECK(expect, "K not written without a stop");
          continue;
        }
        written += expect;
        kept_off += !expect;
        for (size_t i = log_before; i < b.mem.write_log().size(); ++i) {
          const tb::AxiTxn& t = b.mem.write_log()[i];
          if (t.addr == addr && rise && t.accept_cycle >= stop_cycle) ++stalled_at_stop;
        }
      }
    }
    TB_CHECK(written > 0 && kept_off > 0, "K stop sweep at ready %d: %ld written, %ld kept off", ready, written,
             kept_off);
    if (ready < 100) TB_CHECK(stalled_at_stop > 0, "no K address waiting on AWREADY when the stop came");
  }
  b.mem.config() = saved;
}

// Secret words after LOAD cut by an error or ABORT, and after an ABORT of their stream
void test_wipe(Bench& b) {
  long& tb_checks = b.tb_checks;
  long secret_seen = 0;
  for (int round = 0; round < 18; ++round) {
    int pset = round % 3;
    dhk::Params p = dhk::params(pset);
    Part part = round % 2 ? PART_DK_HZ : PART_DK_S;
    int mode = (round / 2) % 3;  // read error, ABORT in the LOAD, ABORT in the STREAM
    size_t bytes = part == PART_DK_S ? 384 * p.k : 64;
    size_t offset = part == PART_DK_S ? 0 : 768 * p.k + 32;
    int words = int(bytes / 16);
    uint32_t addr = region(b, round % 4 < 2);
    std::vector<uint8_t> dk = b.random_bytes(p.dk_bytes);
    std::vector<uint8_t> secret(dk.begin() + long(offset), dk.begin() + long(offset + bytes));
    b.mem.write_bytes(addr, dk);

    // Public words ahead, so that the secret ones are not alone in the buffer
    std::vector<uint8_t> before = b.random_bytes(BUFFER_WORDS * 16);
    uint32_t other = region(b, false);
    b.mem.write_bytes(other, before);
    TB_CHECK(b.run(b.load(PART_C, 2, other)) == ST_OK, "LOAD ahead of the wipe case");

    if (mode == 0) {
      uint32_t bad = uint32_t(addr + offset) + 16u * uint32_t(b.rand(0, words - 1));
      b.mem.read_error_rule = [bad](const tb::AxiTxn& t) -> uint8_t {
        return bad >= t.addr && bad < t.addr + uint32_t(t.len + 1) * 16u ? Memory::RESP_SLVERR : 0;
      };
      TB_CHECK(b.run(b.load(part, pset, addr)) == ST_DMA_READ, "read error in a secret LOAD");
      b.mem.read_error_rule = nullptr;
    } else if (mode == 1) {
      size_t before_dones = b.dones.size();
      b.issue(b.load(part, pset, addr));
      int wait = b.rand(1, words * 3 + 110);
      for (int i = 0; i < wait && b.dones.size() == before_dones; ++i) b.tick();
    } else {
      TB_CHECK(b.run(b.load(part, pset, addr)) == ST_OK, "secret LOAD ahead of its stream");
      size_t before_dones = b.dones.size();
      if (part == PART_DK_S) {
        b.issue(b.stream(FMT_DECODE_REDUCE, 12, 24 * b.rand(0, p.k - 1), 256));
      } else {
        b.issue(b.stream(FMT_WORD, 0, 0, 8));
      }
      int wait = b.rand(0, part == PART_DK_S ? 258 : 10);
      for (int i = 0; i < wait && b.dones.size() == before_dones; ++i) b.tick();
    }

    std::vector<uint8_t> ram = b.ram_bytes();
    for (int w = 0; w < words; ++w) {
      if (std::equal(secret.begin() + 16 * w, secret.begin() + 16 * (w + 1), ram.begin() + 16 * w)) {
        ++secret_seen;
        break;
      }
    }

    uint64_t issued = 0;
    TB_CHECK(b.run(b.abort_cmd(), &issued) == ST_OK, "ABORT after a secret part");
    b.idle_wait();
    ram = b.ram_bytes();
    bool zero = std::all_of(ram.begin(), ram.begin() + 16 * words, [](uint8_t x) { return x == 0; });
    TB_CHECK(zero, "round %d part %d mode %d: words of the part not zero after ABORT", round, part, mode);
    int found = 0;
    for (int w = 0; w < BUFFER_WORDS; ++w) {
      for (int v = 0; v < words; ++v) {
        bool nonzero =
            std::any_of(secret.begin() + 16 * v, secret.begin() + 16 * (v + 1), [](uint8_t x) { return x != 0; });
        found += nonzero && std::equal(secret.begin() + 16 * v, secret.begin() + 16 * (v + 1), ram.begin() + 16 * w);
      }
    }
    TB_CHECK(found == 0, "round %d part %d mode %d: %d secret words left after ABORT", round, part, mode, found);

    // A second ABORT finds nothing secret and takes its usual two cycles
    TB_CHECK(b.run(b.abort_cmd(), &issued) == ST_OK, "second ABORT");
    TB_CHECK(b.dones.back().cycle == issued + 2, "ABORT without secret words took %lu cycles",
             (unsigned long)(b.dones.back().cycle - issued));
  }
  TB_CHECK(secret_seen > 6, "secret words in the buffer ahead of only %ld ABORTs", secret_seen);

  // After a whole s-hat at k = 4, ABORT takes the wipe of its 96 words on top
  b.idle_wait();
  std::vector<uint8_t> dk = b.random_bytes(dhk::params(2).dk_bytes);
  uint32_t addr = region(b, false);
  b.mem.write_bytes(addr, dk);
  TB_CHECK(b.run(b.load(PART_DK_S, 2, addr)) == ST_OK, "LOAD of s at k = 4");
  b.idle_wait();
  uint64_t issued = 0;
  TB_CHECK(b.run(b.abort_cmd(), &issued) == ST_OK, "ABORT after s at k = 4");
  TB_CHECK(b.dones.back().cycle == issued + 2 + 96, "ABORT after s at k = 4 took %lu cycles",
           (unsigned long)(b.dones.back().cycle - issued));

  // Streams that zero the secret words in order leave nothing to wipe, and one that stops
  // partway leaves the rest
  for (int pset = 0; pset < 3; ++pset) {
    dhk::Params p = dhk::params(pset);
    dk = b.random_bytes(p.dk_bytes);
    b.mem.write_bytes(addr, dk);
    for (int streamed = 0; streamed <= p.k; ++streamed) {
      TB_CHECK(b.run(b.load(PART_DK_S, pset, addr)) == ST_OK, "LOAD of s ahead of its streams");
      for (int i = 0; i < streamed; ++i) {
        TB_CHECK(b.run(b.stream(FMT_DECODE_REDUCE, 12, 24 * i, 256)) == ST_OK, "stream of s");
      }
      b.idle_wait();
      TB_CHECK(b.run(b.abort_cmd(), &issued) == ST_OK, "ABORT after %d streams of s", streamed);
      uint64_t expect = 2 + 24 * uint64_t(p.k - streamed);
      TB_CHECK(b.dones.back().cycle == issued + expect,
               "ABORT after %d of %d streams of s took %lu cycles, expected %lu", streamed, p.k,
               (unsigned long)(b.dones.back().cycle - issued), (unsigned long)expect);
      std::vector<uint8_t> ram = b.ram_bytes();
      TB_CHECK(std::all_of(ram.begin(), ram.begin() + 384 * p.k, [](uint8_t x) { return x == 0; }),
               "s left after %d streams and ABORT", streamed);
    }
    TB_CHECK(b.run(b.load(PART_DK_HZ, pset, addr)) == ST_OK, "LOAD of H(ek) and z");
    TB_CHECK(b.run(b.stream(FMT_WORD, 0, 0, 8)) == ST_OK, "stream of H(ek) and z");
    TB_CHECK(b.run(b.abort_cmd(), &issued) == ST_OK && b.dones.back().cycle == issued + 2,
             "ABORT after the stream of H(ek) and z took %lu cycles", (unsigned long)(b.dones.back().cycle - issued));
  }

  // Reset in the middle of a stream of s: the wipe also leaves no s-hat at the RAM output
  for (int round = 0; round < 6; ++round) {
    int pset = round % 3;
    dhk::Params p = dhk::params(pset);
    dk = b.random_bytes(p.dk_bytes);
    b.mem.write_bytes(addr, dk);
    TB_CHECK(b.run(b.load(PART_DK_S, pset, addr)) == ST_OK, "LOAD of s ahead of a reset");
    int poly = b.rand(0, p.k - 1);
    b.issue(b.stream(FMT_DECODE_REDUCE, 12, 24 * poly, 256));
    for (int i = 0; i < b.rand(3, 250); ++i) b.tick();
    b.reset(b.rand(1, 3));
    int wiped = b.settle();
    TB_CHECK(wiped == RESET_BUSY, "busy for %d cycles after a reset in a stream", wiped);
    std::vector<uint8_t> ram = b.ram_bytes();
    std::vector<uint8_t> out = b.ram_output();
    TB_CHECK(std::all_of(ram.begin(), ram.end(), [](uint8_t x) { return x == 0; }) &&
                 std::all_of(out.begin(), out.end(), [](uint8_t x) { return x == 0 || x == 0xFF; }),
             "round %d: reset in a stream of s left words in the buffer or at its output", round);
    int found = 0;
    for (int w = 0; w < 2; ++w) {
      for (int v = 0; v < 24 * p.k; ++v) {
        found += std::equal(dk.begin() + 16 * v, dk.begin() + 16 * (v + 1), out.begin() + 16 * w);
      }
    }
    TB_CHECK(found == 0, "round %d: a word of s at the RAM output after reset", round);
  }

  // Reset zeroes the whole buffer while busy is high
  std::vector<uint8_t> data = b.random_bytes(BUFFER_WORDS * 16);
  b.mem.write_bytes(addr, data);
  TB_CHECK(b.run(b.load(PART_C, 2, addr)) == ST_OK, "LOAD ahead of reset");
  b.idle_wait();
  TB_CHECK(b.ram_bytes() == data, "buffer contents ahead of reset");
  b.reset(b.rand(1, 4));
  int wiped = b.settle();
  TB_CHECK(wiped == RESET_BUSY, "busy for %d cycles after reset", wiped);
  std::vector<uint8_t> ram = b.ram_bytes();
  TB_CHECK(std::all_of(ram.begin(), ram.end(), [](uint8_t x) { return x == 0; }), "buffer not zero after reset");
}

// Commands that meet a running command or the reset wipe are dropped and reported
void test_slip(Bench& b) {
  long& tb_checks = b.tb_checks;
  tb::AxiMemConfig saved = b.mem.config();
  b.mem.config().latency = 60;
  for (int round = 0; round < 6; ++round) {
    int pset = round % 3;
    dhk::Params p = dhk::params(pset);
    b.idle_wait();
    uint32_t addr = region(b, round % 2 == 0);
    std::vector<uint8_t> data = b.random_bytes(p.ct_bytes);
    b.mem.write_bytes(addr, data);
    uint32_t key_addr = 0x5900'0000u + uint32_t(round) * 64u;
    b.mem.clear_written();
    b.words_out.clear();
    size_t dones_before = b.dones.size();
    size_t faults_before = b.fault_cycles.size();
    b.issue(b.load(PART_C, pset, addr));
    for (int i = 0; i < b.rand(0, 20); ++i) b.tick();

    // Second command while the LOAD runs
    Cmd second = round % 3 == 0 ? b.store_k(key_addr)
                 : round % 3 == 1 ? b.stream(FMT_WORD, 0, 0, 8)
                                  : b.write_out(PART_C, pset, addr + 0x20000u);
    uint64_t slip = b.cycle;
    b.expected_faults.push_back(slip + 1);
    b.issue(second);
    b.run_until([&] { return b.dones.size() > dones_before; }, 5000);
    b.idle_wait();
    TB_CHECK(b.fault_cycles.size() == faults_before + 1 && b.fault_cycles.back() == slip + 1,
             "round %d: %zu faults after a dropped command", round, b.fault_cycles.size() - faults_before);
    TB_CHECK(b.dones.size() == dones_before + 1 && b.dones.back().status == ST_OK,
             "round %d: LOAD with a dropped command gave %zu dones", round, b.dones.size() - dones_before);
    TB_CHECK(b.words_out.empty() && b.mem.written_in(key_addr, 32) == 0 && b.mem.written_in(addr + 0x20000u, 2048) == 0,
             "round %d: the dropped command had an effect", round);

    // The clear, then a normal command
    TB_CHECK(b.run(b.abort_cmd()) == ST_OK, "ABORT after a dropped command");
    b.idle_wait();
    TB_CHECK(b.buffer_words(0, int(p.ct_bytes / 16)) == data, "round %d: buffer after the dropped command", round);

    // A command during the wipe of an ABORT is dropped as well
    std::vector<uint8_t> dk = b.random_bytes(p.dk_bytes);
    b.mem.write_bytes(addr, dk);
    TB_CHECK(b.run(b.load(PART_DK_S, pset, addr)) == ST_OK, "LOAD of s ahead of a slip in the wipe");
    b.issue(b.abort_cmd());
    dones_before = b.dones.size();
    for (int i = 0; i < b.rand(1, 20); ++i) b.tick();
    slip = b.cycle;
    b.expected_faults.push_back(slip + 1);
    b.issue(b.load(PART_C, pset, addr));
    b.run_until([&] { return b.dones.size() > dones_before; }, 5000);
    b.idle_wait();
    TB_CHECK(b.dones.size() == dones_before + 1, "ABORT with a dropped LOAD gave %zu dones",
             b.dones.size() - dones_before);
    TB_CHECK(!b.fault_cycles.empty() && b.fault_cycles.back() == slip + 1, "no fault for a LOAD in the wipe");
    std::vector<uint8_t> ram = b.ram_bytes();
    TB_CHECK(std::all_of(ram.begin(), ram.begin() + 384 * p.k, [](uint8_t x) { return x == 0; }),
             "dropped LOAD wrote into the wipe");
    std::vector<uint8_t> fresh = b.random_bytes(p.ct_bytes);
    b.mem.write_bytes(addr, fresh);
    TB_CHECK(b.run(b.load(PART_C, pset, addr)) == ST_OK, "LOAD after the wipe");
    TB_CHECK(b.buffer_words(0, int(p.ct_bytes / 16)) == fresh, "buffer after a slip in the wipe");
  }

  // A command during the reset wipe, and an ABORT there, which is taken
  b.reset(2);
  for (int i = 0; i < 5; ++i) b.tick();
  size_t dones_before = b.dones.size();
  size_t reads_before = b.mem.read_log().size();
  b.expected_faults.push_back(b.cycle + 1);
  b.issue(b.load(PART_C, 2, 0x4100'0000u));
  for (int i = 0; i < 5; ++i) b.tick();
  b.issue(b.abort_cmd());
  b.run_until([&] { return b.dones.size() > dones_before; }, 500);
  TB_CHECK(b.dones.size() == dones_before + 1 && b.dones.back().status == ST_OK, "ABORT in the reset wipe");
  TB_CHECK(!b.top->o_busy, "busy after an ABORT in the reset wipe ended");
  TB_CHECK(b.mem.read_log().size() == reads_before, "LOAD dropped in the reset wipe read memory");
  std::vector<uint8_t> ram = b.ram_bytes();
  TB_CHECK(std::all_of(ram.begin(), ram.end(), [](uint8_t x) { return x == 0; }), "buffer after the reset wipe");
  b.mem.config() = saved;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  uint64_t seed = tb::seed_from_args(argc, argv);
  Bench b(context.get(), seed);
  long& tb_checks = b.tb_checks;
  b.mem.config().data_after_address = true;

  b.reset();
  test_reads_in_flight(b);
  test_write_rate(b);
  test_key_stop(b);
  test_wipe(b);
  test_slip(b);

  // Each pass runs with different channel delays; the last has backpressure everywhere
  const int ready[] = {100, 60, 25};
  for (int pass = 0; pass < 3; ++pass) {
    b.mem.config().ready_percent = ready[pass];
    b.mem.config().valid_percent = ready[pass];
    b.mem.config().latency = pass == 0 ? 100 : b.rand(1, 60);
    test_load(b);
    test_ciphertext_streams(b);
    test_decode12(b);
    test_encode(b);
    test_errors(b);
    test_ring_hold(b);
    test_abort(b);
    test_reset(b);
  }

  b.idle_wait();
  TB_CHECK(b.fault_cycles == b.expected_faults, "%zu faults, %zu expected", b.fault_cycles.size(),
           b.expected_faults.size());
  TB_CHECK(b.mem.protocol_errors() == 0, "%ld AXI4 protocol errors", b.mem.protocol_errors());
  std::printf("dma: %lu cycles, at most %d reads in flight\n", (unsigned long)b.cycle, b.mem.max_reads_in_flight());
  return tb::finish("dma", tb_checks);
}
