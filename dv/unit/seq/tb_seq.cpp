#include <algorithm>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vdhk_seq.h"
#include "tb_check.h"
#include "tb_seed.h"
#include "tb_wide.h"
#include "verilated.h"

long tb_checks = 0;

namespace {

// UNITS, in the order of o_unit_en
enum Unit { DMA, POLY, PAMS, DECODE, MKECCAK, XOF, RNG, CBD, KEYSLOT, UNITS };
const char* const UNIT_NAMES[UNITS] = {"dma", "poly", "pams", "decode", "mkeccak",
                                       "xof", "rng",  "cbd",  "keyslot"};

enum Opcode { OP_KEYGEN = 1, OP_IMPORT = 2, OP_ENCAPS = 3, OP_DECAPS = 4, OP_ZEROIZE = 5 };
enum Status {
  ST_OK = 0,
  ST_ABORTED = 1,
  ST_DMA_READ = 4,
  ST_DMA_WRITE = 5,
  ST_EK_MODULUS = 6,
  ST_HASH_MISMATCH = 7,
  ST_KEYBUS_TIMEOUT = 8,
  ST_ES_FAILURE = 9,
  ST_RNG_UNDERFLOW = 10,
  ST_XOF_LIMIT = 11,
};

struct ParamSet {
  int code, k, eta1, eta2, du, dv, j_blocks, j_words;
};
const ParamSet PSETS[3] = {{0, 2, 3, 2, 10, 4, 6, 96}, {1, 3, 2, 2, 10, 4, 9, 136},
                           {2, 4, 2, 2, 11, 5, 12, 196}};

// COMMAND NAMES, as the unit packages number them
const char* const DMA_OPS[] = {"LOAD", "WRITE", "STORE_K", "STREAM", "PACK", "ABORT", "?", "?"};
const char* const DMA_PARTS[] = {"C", "EK", "DK_S", "DK_EK", "DK_HZ", "?", "?", "?"};
const char* const DMA_FORMATS[] = {"WORD",   "RAW",      "DECOMPRESS", "DECODE_CHECK",
                                   "DECODE_REDUCE", "COMPRESS", "ENCODE", "?"};
const char* const POLY_OPS[] = {"NTT", "INTT", "MUL", "ADD", "SUB", "NEG", "LOAD", "STORE", "CLEAR",
                                "?",   "?",    "?",   "?",   "?",   "?",   "?"};
const char* const MK_OPS[] = {"?", "G", "J", "PRF", "CLEAR", "?", "?", "?"};
const char* const XOF_OPS[] = {"?", "RHO", "SAMPLE", "DRAIN", "HASH", "CLEAR", "?", "?"};
const char* const KS_OPS[] = {"NOP",      "IMPORT",  "OPEN",     "LOAD_EK",  "FILL_S",  "FILL_T",
                              "FILL_RHO", "FILL_HEK", "FILL_Z",  "COMMIT",   "DISCARD", "ZEROIZE",
                              "READ_S",   "READ_Z",  "READ_T",   "READ_RHO", "READ_HEK", "KEY_OUT"};
const char* const RNG_OPS[] = {"?", "RESEED", "SECRET", "CLEAR"};

std::string fmt(const char* format, ...) {
  char buffer[256];
  va_list args;
  va_start(args, format);
  std::vsnprintf(buffer, sizeof buffer, format, args);
  va_end(args);
  return buffer;
}

// EXPECTED SCHEDULE
// A segment starts at a base cycle and holds commands at fixed offsets from it. The first
// segment of a job starts two cycles after the job is taken. A segment that ends on a wait
// gives the next base as max(issue of its last step + 2, event + 1).
enum Anchor { AFTER_COUNT, AFTER_DMA, AFTER_RNG, AFTER_KEYSLOT };

struct Command {
  long offset;
  int unit;
  std::string text;
};

struct Segment {
  std::vector<Command> commands;
  Anchor end = AFTER_COUNT;
  long end_offset = 0;  // AFTER_COUNT: the next base
  long last_step = 0;   // offset of the step that waits
};

struct Listing {
  std::vector<Segment> segments;
  Segment& add(Anchor end) {
    segments.emplace_back();
    segments.back().end = end;
    return segments.back();
  }
};

void put(Segment& s, long offset, int unit, const std::string& text) {
  s.commands.push_back({offset, unit, text});
}

std::string poly_text(const char* op, int dst = 0, int src_a = 0, int src_b = 0, int acc = 0,
                      int stream = 0, int addend = 0, int unmask = 0) {
  return fmt("%s dst=%d a=%d b=%d acc=%d stream=%d addend=%d unmask=%d", op, dst, src_a, src_b, acc,
             stream, addend, unmask);
}

std::string stream_text(const char* format, int width, int word, int count) {
  return fmt("STREAM format=%s width=%d word=%d count=%d", format, width, word, count);
}

std::string load_text(const char* part, uint32_t addr) {
  return fmt("LOAD part=%s addr=%08x", part, addr);
}

// Poly latencies, DMA and keyslot stream offsets from the unit documents
constexpr long POLY_NTT = 460, POLY_MUL = 273, POLY_LANES = 69, POLY_LOAD = 266, POLY_STORE = 263;
constexpr long POLY_IN = 7, DMA_ITEM = 4, KS_S_OUT = 4, KS_Z_OUT = 2, MK_SEED = 1, MK_BLOCK = 282;

// dhk_cbd: extraction in cycles 1, 3, 5 and so on after the command, each coefficient 21
// cycles after its extraction, o_done 23 cycles after the last one. An eta 3 stream pauses
// 224 cycles before coefficient 181 while the second PRF block is permuted. Half-rate
// loads take coefficient k in cycle 7 + 2k (stream 5) or with that pause (stream 6).
constexpr long CBD_LEAD = 15, CBD_DONE = 23, CBD_SPLIT_INDEX = 181, CBD_SPLIT_PAUSE = 224;
constexpr long POLY_LOAD_HALF = 521, POLY_LOAD_SPLIT = 745;

long cbd_extraction(bool eta3, long k) { return 1 + 2 * k + (eta3 && k >= CBD_SPLIT_INDEX ? CBD_SPLIT_PAUSE : 0); }

// Cycles from a CBD command to its o_done, where the next one may go out
long cbd_busy(bool eta3) { return cbd_extraction(eta3, 255) + CBD_DONE; }

// Enables of the clear commands, printed by the microcode generator from the unit packages
std::map<std::string, long> load_clear_enables() {
  std::string file = __FILE__;
  std::string root = file.substr(0, file.rfind("dv/unit/seq/"));
  std::string command = "python3 " + root + "rtl/seq/dhk_seq_rom_gen.py --clear-enables";
  std::map<std::string, long> enables;
  FILE* pipe = popen(command.c_str(), "r");
  if (pipe) {
    char unit[32];
    long cycles;
    while (std::fscanf(pipe, "%31s %ld", unit, &cycles) == 2) enables[unit] = cycles;
    if (pclose(pipe) != 0) enables.clear();
  }
  return enables;
}

const std::map<std::string, long> CLEAR_ENABLES = load_clear_enables();

long clear_enable(int unit) {
  auto it = CLEAR_ENABLES.find(UNIT_NAMES[unit]);
  return it == CLEAR_ENABLES.end() ? -1 : it->second;
}

// Figures the sequencer requires of dhk_decode and dhk_pams

// dhk_decode gives m' 35 cycles after its last coefficient, dhk_pams runs each lane
// command until its last result is in the match flag and gives K 47 cycles after SELECT
constexpr long SWEEP_CYCLES = 1926;  // reset sweep, the keyslot sweep of 1,925 cycles and one
constexpr long DECODE_CYCLES = 5 + 256 + 35, PAMS_ROW = 5 + 256 + 36, PAMS_SELECT = 48;

// Lane draw windows. dhk_poly gives coefficient k 5 + k cycles after POLY_STORE, a lane
// coefficient draws in cycles 5 to 31 after it enters, and an allocation reaches its consumer
// one cycle later. The match flag of dhk_pams draws from its first coefficient until its
// command ends.
constexpr long POLY_OUT = 5, LANE_DRAW_FIRST = 5, LANE_DRAW_LAST = 31, RNG_ALLOC_LEAD = 1;

struct Window {
  long first, last;
  long length() const { return last - first + 1; }
};

Window decode_window(long start) {
  return {start + POLY_OUT + LANE_DRAW_FIRST - RNG_ALLOC_LEAD, start + POLY_OUT + 255 + LANE_DRAW_LAST - RNG_ALLOC_LEAD};
}

Window pams_row_window(long command) {
  return {command + POLY_OUT - RNG_ALLOC_LEAD, command + PAMS_ROW - 1 - RNG_ALLOC_LEAD};
}

struct Job {
  int opcode, pset, slot, policy;
  uint16_t tag;
  uint32_t in_addr, out_addr, key_addr;
};

// SHA3-256 of ek from the word bursts of IMPORT: the words of burst b arrive at
// 5 + 24 b + i after the HASH command, a block is absorbed the cycle after its last word but
// no sooner than 24 cycles after the previous one, and the hash is done 24 cycles later.
long hash_latency(const ParamSet& p) {
  int words = 48 * p.k + 4;
  std::vector<long> arrival;
  for (int w = 0; w < words; ++w) arrival.push_back(5 + 24 * (w / 16) + w % 16);
  long absorb = -1;
  for (int block = 0; 17 * block < words; ++block) {
    long last = arrival[std::min(17 * block + 16, words - 1)] + 1;
    absorb = absorb < 0 ? last : std::max(last, absorb + 24);
  }
  return absorb + 24;
}

// An IMPORT opens its slot in the first cycle of the load
Segment& load_with_reseed(Listing& l, const char* part, uint32_t addr, int open_slot = -1) {
  Segment& s = l.add(AFTER_DMA);
  if (open_slot >= 0) put(s, 0, KEYSLOT, fmt("OPEN region=%d", open_slot));
  put(s, 0, RNG, "RESEED");
  put(s, 1, DMA, load_text(part, addr));
  s.last_step = 1;
  Segment& wait = l.add(AFTER_RNG);
  return wait;
}

Listing import_listing(const Job& job) {
  const ParamSet& p = PSETS[job.pset];
  Listing l;
  load_with_reseed(l, "DK_S", job.in_addr, job.slot);

  // s, one stream a polynomial from buffer word 24 j
  Segment& s = l.add(AFTER_DMA);
  put(s, 0, KEYSLOT, fmt("IMPORT region=%d", job.slot));
  for (int j = 0; j < p.k; ++j) put(s, 1 + 260 * j, DMA, stream_text("DECODE_REDUCE", 0, 24 * j, 256));
  s.last_step = 1 + 260 * (p.k - 1);

  Segment& ek = l.add(AFTER_DMA);
  put(ek, 0, DMA, load_text("DK_EK", job.in_addr));

  // H(ek) in bursts of 16 words, 24 cycles apart
  Segment& hash = l.add(AFTER_DMA);
  int words = 48 * p.k + 4;
  put(hash, 0, XOF, "HASH");
  int bursts = (words + 15) / 16;
  for (int b = 0; b < bursts; ++b) {
    put(hash, 1 + 24 * b, DMA, stream_text("WORD", 0, 8 * b, std::min(16, words - 16 * b)));
  }
  hash.last_step = 1 + 24 * (bursts - 1);

  Segment& t = l.add(AFTER_DMA);
  for (int j = 0; j < p.k; ++j) put(t, 260 * j, DMA, stream_text("DECODE_CHECK", 0, 24 * j, 256));
  put(t, 260 * p.k, DMA, stream_text("WORD", 0, 24 * p.k, 4));
  t.last_step = 260 * p.k;

  Segment& hz = l.add(AFTER_DMA);
  put(hz, 0, DMA, load_text("DK_HZ", job.in_addr));
  Segment& hz_stream = l.add(AFTER_DMA);
  put(hz_stream, 0, DMA, stream_text("WORD", 0, 0, 8));
  l.add(AFTER_KEYSLOT);
  Segment& commit = l.add(AFTER_COUNT);
  put(commit, 0, RNG, "CLEAR");
  put(commit, 0, KEYSLOT, fmt("COMMIT region=%d", job.slot));
  commit.end_offset = 2;
  return l;
}

// dhk_poly takes one command a cycle: a command that would meet one already listed goes
// a cycle later. POLY_LOAD runs on its own channel beside the other commands.
long poly_free(const Segment& s, long cycle) {
  for (bool moved = true; moved;) {
    moved = false;
    for (const Command& c : s.commands) {
      if (c.unit == POLY && c.offset == cycle) {
        ++cycle;
        moved = true;
      }
    }
  }
  return cycle;
}

// Free cycles of the sponge, dhk_cbd and the poly load channel, and the first cycle after
// the last lane draw
struct Free {
  long mk = 0, cbd = 0, load = 0, quiet = 0;
};

// A CBD run and its half-rate load: the CBD command 15 cycles ahead of the load, no sooner
// than the o_done of the CBD run before it, and the first CBD draw after every lane draw
long cbd_load(Segment& s, long after, Free& f, const std::string& cbd_text, bool eta3, int dst) {
  long load = poly_free(s, std::max({after, f.cbd + CBD_LEAD, f.quiet + CBD_LEAD - 1, f.load}));
  put(s, load - CBD_LEAD, CBD, cbd_text);
  put(s, load, POLY, poly_text("LOAD", dst, 0, 0, 0, eta3 ? 6 : 5, 0));
  f.cbd = load - CBD_LEAD + cbd_busy(eta3);
  f.load = load + (eta3 ? POLY_LOAD_SPLIT : POLY_LOAD_HALF);
  return f.load;
}

// A sampled polynomial: its MK_PRF 298 cycles before the load (lane 0 one cycle after
// CBD_SAMPLE) with lane_gap 31 for eta 2 and 19 for eta 3
long sample_listing(Segment& s, long after, int nonce, int eta, int dst, Free& f) {
  int gap = eta == 2 ? 32 : 20;
  long prf_length = eta == 2 ? 284 + 15 * gap : 549 + 22 * gap;
  long load = poly_free(s, std::max({after, f.mk + 298, f.cbd + CBD_LEAD, f.quiet + CBD_LEAD - 1, f.load}));
  put(s, load - 298, MKECCAK, fmt("PRF eta3=%d nonce=%d gap=%d", eta == 3, nonce, gap - 1));
  f.mk = load - 298 + prf_length;
  return cbd_load(s, load, f, fmt("SAMPLE eta3=%d", eta == 3), eta == 3, dst);
}

// Encryption from r on. Slots: r-hat 0 to k - 1, accumulator 4, e1 and e2 in 6, m in 7.
// Every r_j is loaded as early as the sponge allows, e1_i and e2 once slot 6 is free.
long reencrypt_listing(Segment& s, const ParamSet& p, const Job& job, long t, long ready_m, Free& f,
                       long* last_store, const std::function<long(long, int)>& output, int scratch) {
  std::vector<long> ready;
  for (int j = 0; j < p.k; ++j) ready.push_back(sample_listing(s, t, j, p.eta1, j, f));
  for (int j = 0; j < p.k; ++j) {
    t = poly_free(s, std::max(t, ready[j]));
    put(s, t, POLY, poly_text("NTT", j));
    t += POLY_NTT;
  }

  // Rows of u', the XOF one polynomial ahead of the products, with alternating buffers
  int buffer = 0;
  long slot6_free = 0;
  for (int row = 0; row < p.k; ++row) {
    long ready_e = sample_listing(s, slot6_free, p.k + row, p.eta2, 6, f);
    t = poly_free(s, t);
    put(s, t + 4 - 262, XOF, fmt("SAMPLE row=0 column=%d buffer=%d drain=0", row, buffer));
    for (int j = 0; j < p.k; ++j) {
      t = poly_free(s, t);
      if (j + 1 < p.k) {
        put(s, t + 4, XOF, fmt("SAMPLE row=%d column=%d buffer=%d drain=1", j + 1, row, 1 - buffer));
      } else {
        put(s, t + 4, XOF, fmt("DRAIN row=0 column=0 buffer=%d drain=0", buffer));
      }
      buffer = 1 - buffer;
      put(s, t, POLY, poly_text("MUL", 4, 0, j, j > 0, 1, 0));
      t += POLY_MUL;
    }
    t = poly_free(s, t);
    put(s, t, POLY, poly_text("INTT", 4));
    t += POLY_NTT;
    t = poly_free(s, std::max(t, ready_e));
    put(s, t, POLY, poly_text("ADD", 4, 4, 6));
    t += POLY_LANES;
    slot6_free = t;
    t = output(poly_free(s, t), row);
  }

  // v'
  int region = scratch ? 4 : job.slot;
  long ready_e = sample_listing(s, slot6_free, 2 * p.k, p.eta2, 6, f);
  for (int j = 0; j < p.k; ++j) {
    t = poly_free(s, t);
    put(s, t + 4, KEYSLOT, fmt("READ_T region=%d poly=%d", region, j));
    put(s, t, POLY, poly_text("MUL", 4, 0, j, j > 0, 2, 0));
    t += POLY_MUL;
  }
  t = poly_free(s, t);
  put(s, t, POLY, poly_text("INTT", 4));
  t += POLY_NTT;
  t = poly_free(s, std::max(t, ready_e));
  put(s, t, POLY, poly_text("ADD", 4, 4, 6));
  t += POLY_LANES;
  t = poly_free(s, std::max(t, ready_m));
  put(s, t, POLY, poly_text("ADD", 4, 4, 7));
  t += POLY_LANES;
  *last_store = poly_free(s, t);
  return output(*last_store, p.k);
}

void key_listing(Listing& l, const Job& job, bool pams) {
  Segment& key = l.add(AFTER_KEYSLOT);
  put(key, 0, KEYSLOT, fmt("KEY_OUT region=%d", job.slot));
  Segment& store = l.add(AFTER_DMA);
  if (pams) put(store, 0, PAMS, "CLEAR");
  put(store, 0, RNG, "CLEAR");
  if (job.policy == 0) put(store, 1, DMA, fmt("STORE_K part=C addr=%08x", job.key_addr));
  store.last_step = 1;
}

Listing decaps_listing(const Job& job) {
  const ParamSet& p = PSETS[job.pset];
  Listing l;
  load_with_reseed(l, "C", job.in_addr);

  // u_j and v back to back on the poly load channel, each NTT after its load
  Segment& s = l.add(AFTER_COUNT);
  std::vector<long> ready;
  for (int j = 0; j <= p.k; ++j) {
    long load = j * POLY_LOAD;
    put(s, load + POLY_IN - DMA_ITEM, DMA,
        stream_text("DECOMPRESS", j < p.k ? p.du : p.dv, 2 * p.du * j, 256));
    put(s, load, POLY, poly_text("LOAD", j < p.k ? j : 5, 0, 0, 0, 0, j == p.k));
    ready.push_back(load + POLY_LOAD);
  }

  // J after the last poly load from the buffer, seeded with z from the keyslot
  long z = ready[p.k];
  put(s, z, KEYSLOT, fmt("READ_Z region=%d", job.slot));
  long j_start = z + KS_Z_OUT + 8 - MK_SEED;
  long j_end = j_start + MK_BLOCK * p.j_blocks + 2;
  put(s, j_start, MKECCAK, "J");
  int first = 0;
  for (int b = 0; b < p.j_blocks; ++b) {
    int slot0 = b == 0 ? 4 : 0;
    int count = std::min(17 - slot0, p.j_words - first);
    int last = first + count - 1;
    int low = first & ~1, high = last | 1;
    long take = j_start + MK_BLOCK * b + slot0 + 2 - (first - low);
    put(s, take - DMA_ITEM, DMA, stream_text("WORD", 0, low / 2, high - low + 1));
    first = last + 1;
  }

  // rho into the XOF and h for G
  put(s, z + 10, KEYSLOT, fmt("READ_RHO region=%d", job.slot));
  put(s, z + 13, XOF, "RHO");
  put(s, z + 20, KEYSLOT, fmt("READ_HEK region=%d", job.slot));

  long t = 0;
  for (int j = 0; j < p.k; ++j) {
    t = poly_free(s, std::max(t, ready[j]));
    put(s, t, POLY, poly_text("NTT", j));
    t += POLY_NTT;
  }
  for (int j = 0; j < p.k; ++j) {
    t = poly_free(s, t);
    put(s, t + POLY_IN - KS_S_OUT, KEYSLOT, fmt("READ_S region=%d poly=%d", job.slot, j));
    put(s, t, POLY, poly_text("MUL", 4, 0, j, j > 0, 4, 0));
    t += POLY_MUL;
  }
  t = poly_free(s, t);
  put(s, t, POLY, poly_text("INTT", 4));
  t += POLY_NTT;
  t = poly_free(s, std::max(t, ready[p.k]));
  put(s, t, POLY, poly_text("SUB", 4, 5, 4));
  t += POLY_LANES;

  // Decode of w, G once both m' and the sponge are free, m into slot 7
  t = poly_free(s, t);
  put(s, t, DECODE, "START");
  put(s, t, POLY, poly_text("STORE", 0, 4));
  long m_ready = t + DECODE_CYCLES;
  t += POLY_STORE;
  long g = std::max(m_ready, j_end - 1);
  put(s, g, MKECCAK, "G keygen=0 rho=0");
  Free f;
  f.mk = g + 275;
  f.load = ready[p.k];
  long ready_m = cbd_load(s, m_ready + CBD_LEAD, f, "MESSAGE", false, 7);

  // A lane draws in cycles 4 to 295 of its store, and no CBD draw may meet it
  auto compare = [&](long store, int index) {
    f.quiet = store + PAMS_ROW - 1;
    put(s, store, PAMS, fmt("%s d=%d", index == 0 ? "BEGIN" : "WIDTH", index < p.k ? p.du : p.dv));
    put(s, store + 1, DMA, stream_text("RAW", index < p.k ? p.du : p.dv, 2 * p.du * index, 256));
    put(s, store, POLY, poly_text("STORE", 0, 4));
    return store + POLY_STORE;
  };
  long last_store = 0;
  t = reencrypt_listing(s, p, job, t, ready_m, f, &last_store, compare, 0);
  long select = last_store + 5 + 256;
  put(s, select, PAMS, "SELECT");
  // K reaches the keyslot 47 cycles later, and a NOP opens the keyslot for it
  put(s, select + 47, KEYSLOT, fmt("NOP region=%d", job.slot));
  put(s, t, POLY, poly_text("CLEAR"));
  put(s, t, DECODE, "CLEAR");
  put(s, f.mk, MKECCAK, "CLEAR");
  s.end_offset = std::max(select + PAMS_SELECT, t + 66);

  // Output: K through the keyslot, to memory as one burst when the policy says so
  key_listing(l, job, true);
  return l;
}

Listing keygen_listing(const Job& job) {
  const ParamSet& p = PSETS[job.pset];
  Listing l;
  Segment& open = l.add(AFTER_RNG);
  put(open, 0, KEYSLOT, fmt("OPEN region=%d", job.slot));
  put(open, 1, RNG, "RESEED");
  open.last_step = 1;
  // d and z in one draw, the share groups of both in entropy order
  Segment& d = l.add(AFTER_RNG);
  put(d, 0, RNG, "SECRET pair=1");

  // G, then rho to the XOF, the keyslot and the ek buffer at once
  Segment& s = l.add(AFTER_COUNT);
  put(s, 0, MKECCAK, "G keygen=1 rho=1");
  long rho = 278;
  put(s, rho, XOF, "RHO");
  put(s, rho, KEYSLOT, fmt("FILL_RHO region=%d", job.slot));
  put(s, rho, DMA, fmt("PACK format=WORD width=0 word=%d count=4", 24 * p.k));
  Free f;
  f.mk = 277;
  auto sample = [&](long after, int nonce, int dst) { return sample_listing(s, after, nonce, p.eta1, dst, f); };

  // s-hat_j: sample, NTT, store into the keyslot
  // A load from the CBD waits until 15 cycles after the last residue of a fill (cycle
  // 260 of its store), so that the CBD draw never meets the keyslot residues
  long t = 0;
  long residues_end = 0;
  for (int j = 0; j < p.k; ++j) {
    long ready = sample(residues_end + 15, j, j);
    t = poly_free(s, std::max(t, ready));
    put(s, t, POLY, poly_text("NTT", j));
    t += POLY_NTT;
    t = poly_free(s, t);
    put(s, t, KEYSLOT, fmt("FILL_S region=%d", job.slot));
    put(s, t, POLY, poly_text("STORE", 0, j));
    residues_end = t + 261;
    t += POLY_STORE;
  }

  // t-hat rows: products of A-hat[i][j] with s-hat_j while e_i loads into slot 5, then
  // NTT of e_i, the sum and the unmasked store
  int buffer = 0;
  long slot5_free = 0;
  for (int row = 0; row < p.k; ++row) {
    long ready = sample(std::max(slot5_free, residues_end + 15), p.k + row, 5);
    t = poly_free(s, t);
    put(s, t + 4 - 262, XOF, fmt("SAMPLE row=%d column=0 buffer=%d drain=0", row, buffer));
    for (int j = 0; j < p.k; ++j) {
      t = poly_free(s, t);
      if (j + 1 < p.k) {
        put(s, t + 4, XOF, fmt("SAMPLE row=%d column=%d buffer=%d drain=1", row, j + 1, 1 - buffer));
      } else {
        put(s, t + 4, XOF, fmt("DRAIN row=0 column=0 buffer=%d drain=0", buffer));
      }
      buffer = 1 - buffer;
      put(s, t, POLY, poly_text("MUL", 4, 0, j, j > 0, 1, 0));
      t += POLY_MUL;
    }
    t = poly_free(s, std::max(t, ready));
    put(s, t, POLY, poly_text("NTT", 5));
    t += POLY_NTT;
    t = poly_free(s, t);
    put(s, t, POLY, poly_text("ADD", 4, 4, 5));
    t += POLY_LANES;
    slot5_free = t;
    t = poly_free(s, t);
    put(s, t, KEYSLOT, fmt("FILL_T region=%d", job.slot));
    put(s, t, DMA, fmt("PACK format=ENCODE width=0 word=%d count=256", 24 * row));
    put(s, t, POLY, poly_text("STORE", 0, 4, 0, 0, 0, 0, 1));
    t += POLY_STORE;
  }
  put(s, t, POLY, poly_text("CLEAR"));
  put(s, f.mk, MKECCAK, "CLEAR");

  // H(ek) from the buffer once the last PACK is done (264 after its store), then into the keyslot
  long hash = t - POLY_STORE + 264 + 1;
  int words = 48 * p.k + 4;
  put(s, hash, XOF, "HASH");
  for (int b = 0; b < (words + 15) / 16; ++b) {
    put(s, hash + 1 + 24 * b, DMA, stream_text("WORD", 0, 8 * b, std::min(16, words - 16 * b)));
  }
  long hash_done = hash + hash_latency(p);
  put(s, hash_done + 1, KEYSLOT, fmt("FILL_HEK region=%d", job.slot));
  s.end_offset = std::max(hash_done + 12, t + 66);

  // ek to memory, z, commit
  Segment& write = l.add(AFTER_DMA);
  put(write, 0, DMA, fmt("WRITE part=EK addr=%08x", job.out_addr));
  Segment& fill_z = l.add(AFTER_KEYSLOT);
  put(fill_z, 0, KEYSLOT, fmt("FILL_Z region=%d", job.slot));
  Segment& commit = l.add(AFTER_COUNT);
  put(commit, 0, RNG, "CLEAR");
  put(commit, 0, KEYSLOT, fmt("COMMIT region=%d", job.slot));
  commit.end_offset = 2;
  return l;
}

Listing encaps_listing(const Job& job) {
  const ParamSet& p = PSETS[job.pset];
  Listing l;
  load_with_reseed(l, "EK", job.in_addr);
  Segment& secret = l.add(AFTER_RNG);
  put(secret, 0, RNG, "SECRET pair=0");

  // t-hat and rho into the scratch region through the modulus check
  Segment& ek = l.add(AFTER_DMA);
  put(ek, 0, KEYSLOT, "LOAD_EK region=4");
  for (int j = 0; j < p.k; ++j) put(ek, 1 + 260 * j, DMA, stream_text("DECODE_CHECK", 0, 24 * j, 256));
  put(ek, 1 + 260 * p.k, DMA, stream_text("WORD", 0, 24 * p.k, 4));
  ek.last_step = 1 + 260 * p.k;
  l.add(AFTER_KEYSLOT);

  // H(ek) in bursts, ending when the hash is done
  Segment& hash = l.add(AFTER_COUNT);
  int words = 48 * p.k + 4;
  put(hash, 0, XOF, "HASH");
  for (int b = 0; b < (words + 15) / 16; ++b) {
    put(hash, 1 + 24 * b, DMA, stream_text("WORD", 0, 8 * b, std::min(16, words - 16 * b)));
  }
  hash.end_offset = hash_latency(p) + 1;

  // G, m into slot 7, then the encryption with u and v unmasked into Compress
  Segment& s = l.add(AFTER_COUNT);
  put(s, 0, MKECCAK, "G keygen=0 rho=0");
  put(s, 275, KEYSLOT, fmt("NOP region=%d", job.slot));  // K of G into the keyslot
  Free f;
  f.mk = 275;
  long ready_m = cbd_load(s, CBD_LEAD, f, "MESSAGE", false, 7);
  auto publish = [&](long store, int index) {
    put(s, store, DMA, fmt("PACK format=COMPRESS width=%d word=%d count=256", index < p.k ? p.du : p.dv,
                           2 * p.du * index));
    put(s, store, POLY, poly_text("STORE", 0, 4, 0, 0, 0, 0, 1));
    return store + POLY_STORE;
  };
  long last_store = 0;
  long t = reencrypt_listing(s, p, job, 0, ready_m, f, &last_store, publish, 1);
  put(s, t, POLY, poly_text("CLEAR"));
  put(s, f.mk, MKECCAK, "CLEAR");
  s.end_offset = std::max(t + 66, last_store + 6 + 255 + 3 + 1);

  Segment& write = l.add(AFTER_DMA);
  put(write, 0, DMA, fmt("WRITE part=C addr=%08x", job.out_addr));
  key_listing(l, job, false);
  return l;
}

// STAND-IN UNITS AND RECORDS
struct Issue {
  long cycle;
  int unit;
  std::string text;
  long done = -1;  // cycle of the unit's done for commands that end on one
};

// Enable of a command of a unit that runs on its own schedule, from the unit documents
long scheduled_enable(const Issue& issue, const ParamSet& p, int opcode);

// o_busy of those units rises the cycle after a command and falls by the end of its enable:
// in the o_done cycle for dhk_mkeccak, dhk_xof and dhk_cbd, in the cycle after the last
// enabled one for the others. A late command stays busy for the extra cycles given.
struct Lateness {
  int unit = -1;
  int nth = -1;  // the unit's command of the job that runs late, counted from 0
  long extra = 0;
};

// A command that a unit drops (no done, o_fault the cycle after), or one that never ends
struct Drop {
  int unit = -1;
  const char* prefix = "";
  int nth = -1;
  bool stuck = false;  // taken, but runs without end
};

struct Injection {
  int status = ST_OK;  // error to raise
  int at_issue = -1;  // on the done of the DMA command with this issue index, -2 STORE_K, -3 WRITE
  long at_cycle = -1;  // or at this cycle after the job start (RNG, XOF limit, key bus)
};

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed) {
    context_.reset(new VerilatedContext);
    top_.reset(new Vdhk_seq(context_.get()));
  }

  Vdhk_seq& top() { return *top_; }
  long cycle() const { return cycle_; }

  // Runs one cycle: inputs from the stand-ins, checks of this cycle's outputs, clock edge.
  void step() {
    Vdhk_seq& t = *top_;
    t.i_dma_done = at(dma_done_, cycle_);
    t.i_dma_status = t.i_dma_done ? dma_status_[cycle_] : 0;
    t.i_rng_done = at(rng_done_, cycle_);
    // The RNG flags stay set until the next reseed
    bool rng_flag = rng_error_at_ >= 0 && cycle_ >= rng_error_at_;
    t.i_rng_es_failure = rng_flag && rng_error_status_ == ST_ES_FAILURE;
    t.i_rng_underflow = rng_flag && rng_error_status_ == ST_RNG_UNDERFLOW;
    t.i_xof_limit = xof_limit_from_ >= 0 && cycle_ >= xof_limit_from_;
    t.i_ks_load_done = at(ks_load_done_, cycle_);
    t.i_ks_key_done = at(ks_key_done_, cycle_);
    t.i_ks_kb_timeout = kb_timeout_at_ == cycle_;
    t.i_hash_valid = hash_at_ == cycle_;
    t.i_hash_equal = !hash_bad_;
    t.i_ks_busy = ks_busy(cycle_);
    // dhk_dma is busy with its buffer scrub after reset, and later with ring traffic that
    // the sequencer must not wait for
    t.i_dma_busy = cycle_ < dma_busy_until_ || (!t.o_sweep_busy && (dma_noise_(noise_rng_) & 1));
    t.i_unit_fault = unit_fault_at_ >= 0 && cycle_ >= unit_fault_at_ && cycle_ < unit_fault_at_ + unit_fault_len_;
    t.i_poly_busy = unit_busy(POLY);
    t.i_pams_busy = unit_busy(PAMS);
    t.i_decode_busy = unit_busy(DECODE);
    t.i_mk_busy = unit_busy(MKECCAK);
    t.i_xof_busy = unit_busy(XOF);
    t.i_cbd_busy = unit_busy(CBD);
    t.i_mk_rand_req = mk_rand_(rng_) & 1;
    // dhk_host drops its request in the cycle after the done
    if (!ctrl_done_.empty() && ctrl_done_.back() == cycle_ - 1) t.i_ctrl_valid = 0;
    t.i_clk = 0;
    t.eval();

    record();

    t.i_clk = 1;
    t.eval();
    ++cycle_;
  }

  // The keyslot reports busy for a zeroize, from the cycle after its request
  void busy_from(long from, long until) {
    ks_busy_.push_back({from, until});
    ks_busy_until_ = std::max(ks_busy_until_, until);
  }
  bool ks_busy(long cycle) const {
    for (auto& span : ks_busy_) {
      if (cycle >= span.first && cycle < span.second) return true;
    }
    return false;
  }
  std::vector<std::pair<long, long>> ks_busy_;

  void reset() {
    Vdhk_seq& t = *top_;
    t.i_rst_n = 0;
    t.i_job_valid = 0;
    t.i_ctrl_valid = 0;
    t.i_ctrl_zeroize = 0;
    for (int i = 0; i < 4; ++i) step();
    t.i_rst_n = 1;
    reset_cycle_ = cycle_;
    busy_from(0, cycle_ + 1925);  // keyslot sweep
    dma_busy_until_ = cycle_ + dma_scrub_;
    issues_.clear();
    dma_done_.clear();
    dma_status_.clear();
  }

  static bool at(const std::map<long, int>& events, long cycle) { return events.count(cycle) != 0; }

  bool unit_busy(int unit) const {
    for (auto& span : busy_spans_[unit]) {
      if (cycle_ >= span.first && cycle_ < span.second) return true;
    }
    return false;
  }
  std::vector<std::pair<long, long>> busy_spans_[UNITS];

  // Job fields in the layout of job_t
  void set_job(const Job& job) {
    VlWide<4>& w = top_->i_job;
    for (int i = 0; i < 4; ++i) w[i] = 0;
    tb::set_wide_bits(w, 0, 4, job.opcode);
    tb::set_wide_bits(w, 4, 2, job.pset);
    tb::set_wide_bits(w, 6, 2, job.slot);
    tb::set_wide_bits(w, 8, 1, job.policy);
    tb::set_wide_bits(w, 9, 16, job.tag);
    tb::set_wide_bits(w, 25, 32, job.in_addr);
    tb::set_wide_bits(w, 57, 32, job.out_addr);
    tb::set_wide_bits(w, 89, 32, job.key_addr);
  }

  std::vector<Issue> issues_;
  std::map<long, int> dma_done_;
  std::map<long, int> dma_status_;
  std::map<long, int> rng_done_;
  std::map<long, int> ks_load_done_;
  std::map<long, int> ks_key_done_;
  long rng_error_at_ = -1;
  int rng_error_status_ = 0;
  long xof_limit_from_ = -1;
  long kb_timeout_at_ = -1;
  long hash_at_ = -1;
  bool hash_bad_ = false;
  bool kb_timeout_ = false;
  bool kb_never_ = false;
  long ks_busy_until_ = 0;
  long reset_cycle_ = 0;
  long dma_scrub_ = 100;  // buffer words zeroed by dhk_dma after reset, and a margin
  long dma_busy_until_ = 0;
  long unit_fault_at_ = -1;
  long unit_fault_len_ = 1;  // a gated unit holds its o_fault
  Injection inject_;
  Lateness late_;
  Drop drops_[2];
  bool rng_stalled_ = false;  // a draw that only the abort ends
  size_t stalled_issue_ = 0;
  int pset_ = 0;
  int unit_commands_[UNITS] = {};
  long memory_latency_ = 100;
  long reseed_latency_ = 60;
  long secret_latency_ = 30;

  // Observed per cycle
  std::vector<uint32_t> enables_;
  std::vector<uint32_t> allocs_;
  uint32_t alloc_before_ = 0;  // allocation in the cycle before the records start
  std::vector<long> job_done_;
  std::vector<int> job_status_;
  std::vector<long> ctrl_done_;
  std::vector<long> ks_abort_;
  std::vector<long> ks_stop_;
  std::vector<long> sweep_done_;
  long sweep_busy_cycles_ = 0;
  bool ks_en_in_sweep_ = true;
  bool dma_en_in_sweep_ = true;
  std::vector<long> fault_;
  long rand_mismatch_ = 0;
  long hold_cycles_ = 0;
  long max_draw_ = 0;
  int over_reported_ = 0;
  long hold_first_ = 0;
  long hold_last_ = 0;

 private:
  std::string decode_command(int unit) {
    Vdhk_seq& t = *top_;
    switch (unit) {
      case DMA: {
        uint64_t c = t.o_dma_cmd;
        int op = int(c >> 60 & 7);
        if (op == 0 || op == 1 || op == 2) {
          const char* part = DMA_PARTS[c >> 57 & 7];
          return fmt("%s part=%s addr=%08x", DMA_OPS[op], part, unsigned(c >> 23 & 0xFFFFFFFFu));
        }
        if (op == 3) {
          return fmt("STREAM format=%s width=%d word=%d count=%d", DMA_FORMATS[c >> 20 & 7],
                     int(c >> 16 & 15), int(c >> 9 & 127), int(c & 511));
        }
        if (op == 4) {
          return fmt("PACK format=%s width=%d word=%d count=%d", DMA_FORMATS[c >> 20 & 7],
                     int(c >> 16 & 15), int(c >> 9 & 127), int(c & 511));
        }
        return DMA_OPS[op];
      }
      case POLY: {
        uint32_t c = t.o_poly_cmd;
        return fmt("%s dst=%d a=%d b=%d acc=%d stream=%d addend=%d unmask=%d", POLY_OPS[c >> 15 & 15],
                   c >> 12 & 7, c >> 9 & 7, c >> 6 & 7, c >> 5 & 1, c >> 2 & 7, c >> 1 & 1, c & 1);
      }
      case MKECCAK: {
        uint32_t c = t.o_mk_cmd;
        std::string s = MK_OPS[c >> 18 & 7];
        if ((c >> 18 & 7) == 3) s += fmt(" eta3=%d nonce=%d gap=%d", c >> 13 & 1, c >> 5 & 255, c & 31);
        if ((c >> 18 & 7) == 1) s += fmt(" keygen=%d rho=%d", c >> 15 & 1, c >> 14 & 1);
        return s;
      }
      case XOF: {
        uint32_t c = t.o_xof_cmd;
        int op = c >> 8 & 7;
        if (op == 2 || op == 3) {
          return fmt("%s row=%d column=%d buffer=%d drain=%d", XOF_OPS[op], c >> 4 & 3, c >> 2 & 3,
                     c >> 1 & 1, c & 1);
        }
        return XOF_OPS[op];
      }
      case RNG: {
        uint32_t c = t.o_rng_cmd;
        if ((c & 3) == 2) return fmt("SECRET pair=%d", c >> 2 & 1);
        return RNG_OPS[c & 3];
      }
      case CBD: {
        uint32_t c = t.o_cbd_cmd;
        int op = c >> 1 & 3;
        if (op == 1) return fmt("SAMPLE eta3=%d", c & 1);
        return op == 2 ? "MESSAGE" : op == 3 ? "CLEAR" : "?";
      }
      case PAMS: {
        const char* const names[] = {"BEGIN", "WIDTH", "SELECT", "CLEAR"};
        int op = t.o_pams_cmd >> 4 & 3;
        if (op < 2) return fmt("%s d=%d", names[op], t.o_pams_cmd & 15);
        return names[op];
      }
      case DECODE:
        return (t.o_decode_cmd & 1) ? "CLEAR" : "START";
      case KEYSLOT: {
        uint32_t c = t.o_ks_cmd;
        int op = c >> 24 & 31;
        std::string s = fmt("%s region=%d", op < 18 ? KS_OPS[op] : "?", c >> 21 & 7);
        if (op == 12 || op == 14) s += fmt(" poly=%d", c >> 19 & 3);
        return s;
      }
      default:
        return "?";
    }
  }

  void record() {
    Vdhk_seq& t = *top_;
    if (!t.i_rst_n) return;
    long now = cycle_;
    bool valid[UNITS] = {bool(t.o_dma_cmd_valid), bool(t.o_poly_cmd_valid), bool(t.o_pams_cmd_valid),
                         bool(t.o_decode_cmd_valid), bool(t.o_mk_cmd_valid), bool(t.o_xof_cmd_valid),
                         bool(t.o_rng_cmd_valid), bool(t.o_cbd_cmd_valid), bool(t.o_ks_cmd_valid)};
    for (int u = 0; u < UNITS; ++u) {
      if (!valid[u]) continue;
      Issue issue{now, u, decode_command(u)};
      react(issue);
      issues_.push_back(issue);
    }
    enables_.push_back(t.o_unit_en);
    allocs_.push_back(t.o_rand_alloc);
    uint32_t a = t.o_rand_alloc;
    long bits = (a >> 7 & 1) * 600 + (a >> 6 & 1) * 117 + (a >> 5 & 1) * 114 + (a >> 4 & 1) * 12 +
                (a >> 3 & 1) * 64 + ((a >> 1 & 3) != 0) * 48 + (a & 1) * 144;
    max_draw_ = std::max(max_draw_, bits);
    if (bits > 768 && over_reported_++ < 3) {
      std::fprintf(stderr, "cycle %ld: allocation %02x is %ld bits\n", now, a, bits);
      for (const Issue& issue : issues_) {
        if (issue.cycle > now - 800 && issue.cycle <= now) {
          std::fprintf(stderr, "  %ld %s %s\n", issue.cycle, UNIT_NAMES[issue.unit], issue.text.c_str());
        }
      }
    }
    if (t.o_ring_hold) {
      if (hold_cycles_ == 0) hold_first_ = now;
      hold_last_ = now;
      ++hold_cycles_;
    }
    if (t.o_job_done) {
      job_done_.push_back(now);
      job_status_.push_back(t.o_job_completion);
    }
    if (t.o_ctrl_done) ctrl_done_.push_back(now);
    if (t.o_ks_abort) ks_abort_.push_back(now);
    if (t.o_ks_stop) ks_stop_.push_back(now);
    if (t.o_sweep_done) sweep_done_.push_back(now);
    if (t.o_fault) fault_.push_back(now);
    if (t.o_rng_abort && rng_stalled_) {
      rng_done_[now + 1] = 1;
      rng_stalled_ = false;
      if (stalled_issue_ < issues_.size()) issues_[stalled_issue_].done = now + 1;
    }
    if (t.o_sweep_busy) {
      ++sweep_busy_cycles_;
      if (!(t.o_unit_en >> KEYSLOT & 1)) ks_en_in_sweep_ = false;
      if (!(t.o_unit_en >> DMA & 1)) dma_en_in_sweep_ = false;
    }
    if ((t.o_rand_alloc >> 7 & 1) != t.i_mk_rand_req) ++rand_mismatch_;
  }

  // Stand-in units answer the commands they are given
  void react(Issue& issue) {
    const std::string& s = issue.text;
    long now = issue.cycle;
    int nth = unit_commands_[issue.unit]++;
    bool clear = s.rfind("CLEAR", 0) == 0;
    if (issue.unit == POLY || issue.unit == PAMS || issue.unit == DECODE || issue.unit == MKECCAK ||
        issue.unit == XOF || issue.unit == CBD) {
      auto& spans = busy_spans_[issue.unit];
      while (!spans.empty() && spans.front().second < now - 2) spans.erase(spans.begin());
      if (clear) {
        for (auto& span : spans) span.second = std::min(span.second, now + 1);
      } else {
        long length = scheduled_enable(issue, PSETS[pset_], opcode_);
        bool done_cycle = issue.unit == MKECCAK || issue.unit == XOF || issue.unit == CBD;
        long until = now + length - (done_cycle ? 1 : 0);
        if (issue.unit == late_.unit && nth == late_.nth) until += late_.extra;
        spans.push_back({now + 1, until});
      }
    }
    for (int d = 0; d < 2; ++d) {
      const Drop& drop = drops_[d];
      if (issue.unit != drop.unit || s.rfind(drop.prefix, 0) != 0 || drop_count_[d]++ != drop.nth) continue;
      if (!drop.stuck) unit_fault_at_ = now + 1;
      // dhk_rng drops a reseed only while an earlier draw runs, which the abort ends
      if (issue.unit == RNG) {
        rng_stalled_ = true;
        stalled_issue_ = issues_.size();
      }
      return;
    }
    if (issue.unit == DMA) {
      int index = dma_index_++;
      long done;
      if (s.rfind("STREAM", 0) == 0) {
        int count = std::stoi(s.substr(s.find("count=") + 6));
        done = now + 3 + count;
        // The keyslot reports a load two cycles after its last beat
        bool import_end = s.find("count=8") != std::string::npos && s.find("word=0 ") != std::string::npos;
        bool ek_end = s.find("format=WORD") != std::string::npos && s.find("count=4") != std::string::npos;
        if ((import_end && import_open_) || (ek_end && ek_open_)) {
          ks_load_done_[done + 2] = 1;
          import_open_ = false;
          ek_open_ = false;
        }
      } else if (s.rfind("PACK", 0) == 0) {
        done = now + 264;
      } else if (s.rfind("ABORT", 0) == 0) {
        // Pending dones are dropped and the abort ends once the bursts have drained
        for (auto it = dma_done_.begin(); it != dma_done_.end();) {
          it = it->first > now ? dma_done_.erase(it) : std::next(it);
        }
        done = now + 5;
        // A command cut by the abort holds the DMA enable up to the abort's done
        for (Issue& earlier : issues_) {
          if (earlier.unit == DMA && (earlier.done > done || earlier.done < 0)) {
            earlier.done = done;
          }
        }
      } else {
        done = now + memory_latency_ + 2 * index % 7;
      }
      int status = ST_OK;
      if (inject_.at_issue == index) status = inject_.status;
      if (inject_.at_issue == -2 && s.rfind("STORE_K", 0) == 0) status = inject_.status;
      if (inject_.at_issue == -3 && s.rfind("WRITE", 0) == 0) status = inject_.status;
      dma_done_[done] = 1;
      dma_status_[done] = status;
      issue.done = done;
    } else if (issue.unit == RNG && s == "RESEED") {
      // An entropy error ends the reseed at once
      long done = now + reseed_latency_;
      if (rng_error_at_ > now && rng_error_at_ < done) done = rng_error_at_;
      rng_done_[done] = 1;
      issue.done = done;
    } else if (issue.unit == RNG && s.rfind("SECRET", 0) == 0) {
      rng_done_[now + secret_latency_] = 1;
      issue.done = now + secret_latency_;
    } else if (issue.unit == XOF && s == "HASH") {
      hash_at_ = now + 230;
    } else if (issue.unit == KEYSLOT) {
      if (s.rfind("IMPORT", 0) == 0) import_open_ = true;
      if (s.rfind("LOAD_EK", 0) == 0) ek_open_ = true;
      // Fills from poly end two cycles after their last beat, word fills after eight words
      if (s.rfind("FILL_S", 0) == 0) ks_load_done_[now + 262] = 1;
      if (s.rfind("FILL_T", 0) == 0) ks_load_done_[now + 263] = 1;
      if (s.rfind("FILL_RHO", 0) == 0 || s.rfind("FILL_HEK", 0) == 0 || s.rfind("FILL_Z", 0) == 0) {
        ks_load_done_[now + 10] = 1;
      }
      // A key-bus sink that never takes K leaves the offer to the abort
      if (s.rfind("KEY_OUT", 0) == 0 && !kb_never_) {
        long done = now + (kb_timeout_ ? 50 : 3);
        ks_key_done_[done] = 1;
        if (kb_timeout_) kb_timeout_at_ = done;
      }
      if (s.rfind("ZEROIZE", 0) == 0 || s.rfind("DISCARD", 0) == 0) busy_from(now + 1, now + 386);
    }
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vdhk_seq> top_;
  std::mt19937_64 rng_;
  std::uniform_int_distribution<int> mk_rand_{0, 1};
  std::mt19937_64 noise_rng_{7};
  std::uniform_int_distribution<int> dma_noise_{0, 1};
  long cycle_ = 0;
  int dma_index_ = 0;
  int drop_count_[2] = {};
  bool import_open_ = false;
  bool ek_open_ = false;

 public:
  void clear_records() {
    issues_.clear();
    enables_.clear();
    alloc_before_ = allocs_.empty() ? 0 : allocs_.back();
    allocs_.clear();
    enables_base_ = cycle_;
    job_done_.clear();
    job_status_.clear();
    ctrl_done_.clear();
    ks_abort_.clear();
    ks_stop_.clear();
    fault_.clear();
    hold_cycles_ = 0;
    dma_index_ = 0;
    drop_count_[0] = 0;
    drop_count_[1] = 0;
    for (int& count : unit_commands_) count = 0;
  }
  long enables_base_ = 0;
  int opcode_ = 0;
};

// ENABLE WINDOWS from the unit documents: poly for its latency, mkeccak and xof up to and
// including their done cycle, keyslot reads until the store is free, DMA and reseed up to
// their done, and the keyslot while it reports busy.
long enable_length(const Issue& issue) {
  const std::string& s = issue.text;
  auto starts = [&](const char* prefix) { return s.rfind(prefix, 0) == 0; };
  switch (issue.unit) {
    case POLY:
      if (starts("NTT") || starts("INTT")) return POLY_NTT;
      if (starts("MUL")) return POLY_MUL;
      if (starts("LOAD")) {
        int stream = std::stoi(s.substr(s.find("stream=") + 7));
        return stream == 6 ? POLY_LOAD_SPLIT : stream == 5 ? POLY_LOAD_HALF : POLY_LOAD;
      }
      if (starts("STORE")) return POLY_STORE;
      if (starts("CLEAR")) return clear_enable(POLY);
      return POLY_LANES;
    case MKECCAK:
      if (starts("CLEAR")) return clear_enable(MKECCAK);
      return -1;
    case PAMS:
      if (starts("BEGIN") || starts("WIDTH")) return PAMS_ROW;
      if (starts("SELECT")) return PAMS_SELECT;
      return clear_enable(PAMS);
    case DECODE:
      return starts("START") ? DECODE_CYCLES : clear_enable(DECODE);
    case CBD:
      if (starts("CLEAR")) return clear_enable(CBD);
      return cbd_busy(s.find("eta3=1") != std::string::npos) + 1;
    case RNG:
      return starts("CLEAR") ? clear_enable(RNG) : 0;
    case KEYSLOT:
      if (starts("READ_S")) return 260;
      if (starts("READ_T")) return 258;
      if (starts("READ_Z") || starts("READ_HEK") || starts("READ_RHO")) return 10;
      if (starts("KEY_OUT")) return 0;
      if (starts("ZEROIZE")) return 386;
      if (starts("COMMIT") || starts("DISCARD") || starts("OPEN")) return 1;
      return 0;
    default:
      return 0;
  }
}

long mk_latency(const std::string& s, const ParamSet& p) {
  if (s == "J") return MK_BLOCK * p.j_blocks + 1;
  if (s.rfind("G", 0) == 0) return s.find("rho=1") != std::string::npos ? 277 : 275;
  if (s.rfind("PRF", 0) == 0) {
    int eta3 = std::stoi(s.substr(s.find("eta3=") + 5));
    long gap = std::stol(s.substr(s.find("gap=") + 4)) + 1;
    return eta3 ? 549 + 22 * gap : 284 + 15 * gap;
  }
  return 0;
}

long scheduled_enable(const Issue& issue, const ParamSet& p, int opcode) {
  if (issue.unit == MKECCAK && issue.text != "CLEAR") return mk_latency(issue.text, p) + 1;
  if (issue.unit == XOF) {
    if (issue.text == "HASH") return hash_latency(p) + 1;
    // rho comes from the keyslot in pairs of words, or from the G register in key generation
    if (issue.text == "RHO") return opcode == OP_KEYGEN ? 6 : 9;
    if (issue.text == "CLEAR") return clear_enable(XOF);
    return issue.text.rfind("SAMPLE", 0) == 0 ? 263 : 259;
  }
  return enable_length(issue);
}



// A keyslot read stays enabled until its last beat has left, one cycle past the store's
// free cycle for READ_T, READ_RHO and READ_HEK. The NOP opens the keyslot for a K beat.
long keyslot_enable(const Issue& issue) {
  const std::string& s = issue.text;
  if (s.rfind("READ_T", 0) == 0) return 3 + 256;
  if (s.rfind("READ_RHO", 0) == 0 || s.rfind("READ_HEK", 0) == 0) return 3 + 8;
  if (s.rfind("NOP", 0) == 0) return 1;
  return enable_length(issue);
}

void check_enables(Bench& b, const ParamSet& p, const char* name) {
  long base = b.enables_base_;
  long n = long(b.enables_.size());
  std::vector<uint32_t> want(n, 0);
  auto mark = [&](int unit, long from, long to) {
    for (long c = std::max(from, base); c <= to && c - base < n; ++c) want[c - base] |= 1u << unit;
  };
  std::map<int, long> open_until;  // keyslot commands that end on a done
  for (const Issue& issue : b.issues_) {
    long length = issue.unit == KEYSLOT ? keyslot_enable(issue) : scheduled_enable(issue, p, b.opcode_);
    if (issue.unit == DMA) {
      mark(issue.unit, issue.cycle, issue.done);
    } else if (issue.unit == RNG && length == 0) {
      mark(issue.unit, issue.cycle, issue.done);
    } else if (issue.unit == KEYSLOT && length == 0) {
      long done = -1;
      for (auto& e : b.ks_load_done_) {
        if (e.first > issue.cycle) {
          done = e.first;
          break;
        }
      }
      for (auto& e : b.ks_key_done_) {
        if (e.first > issue.cycle && (done < 0 || e.first < done)) done = e.first;
      }
      // A load cut short by a stop holds the enable until the clear starts, two cycles
      // ahead of the DMA abort that opens the clear step
      long abort = -1;
      for (const Issue& other : b.issues_) {
        if (other.unit == DMA && other.text == "ABORT" && other.cycle > issue.cycle) {
          abort = other.cycle;
          break;
        }
      }
      if (abort >= 0 && (done < 0 || done > abort - 2)) done = abort - 2;
      for (long request : b.ks_abort_) {
        if (request >= issue.cycle && (done < 0 || done > request)) done = request;
      }
      mark(KEYSLOT, issue.cycle, done < 0 ? issue.cycle : done);
    } else if (length > 0) {
      mark(issue.unit, issue.cycle, issue.cycle + length - 1);
    } else {
      mark(issue.unit, issue.cycle, issue.cycle);
    }
  }
  for (long c = base; c < base + n; ++c) {
    if (b.ks_busy(c)) want[c - base] |= 1u << KEYSLOT;
  }
  // dhk_keyslot is clocked in the cycle of its abort, which it may meet while gated
  for (long request : b.ks_abort_) {
    if (request >= base && request < base + n) want[request - base] |= 1u << KEYSLOT;
  }
  // dhk_rng in every allocation cycle and the cycle after it
  if (b.alloc_before_ != 0 && n > 0) want[0] |= 1u << RNG;
  for (long i = 0; i < n && i < long(b.allocs_.size()); ++i) {
    if (b.allocs_[size_t(i)] == 0) continue;
    want[i] |= 1u << RNG;
    if (i + 1 < n) want[i + 1] |= 1u << RNG;
  }
  long bad = 0;
  for (long i = 0; i < n; ++i) {
    uint32_t got = b.enables_[i];
    if (got != want[i]) {
      if (bad < 5) {
        std::fprintf(stderr, "%s: cycle %ld enables %03x, expected %03x\n", name, base + i, got,
                     want[i]);
      }
      ++bad;
    }
  }
  TB_CHECK(bad == 0, "%s: %ld cycles with wrong clock enables", name, bad);
}

// Unit rules from the unit documents, checked on every issued command independently of
// the listing: no command reaches a unit before it can take one, and every stream meets
// its consumer at the documented offsets.
void check_resources(Bench& b, const ParamSet& p, const char* name) {
  long bad = 0;
  auto fail = [&](const Issue& issue, const char* why) {
    if (bad < 5) {
      std::fprintf(stderr, "%s: %s %s at %ld: %s\n", name, UNIT_NAMES[issue.unit], issue.text.c_str(),
                   issue.cycle, why);
    }
    ++bad;
  };
  auto starts = [](const Issue& issue, const char* prefix) { return issue.text.rfind(prefix, 0) == 0; };
  std::map<int, long> free_at;    // first cycle a unit takes its next command
  std::map<std::string, long> store_free;  // keyslot stores
  for (const Issue& issue : b.issues_) {
    long c = issue.cycle;
    int u = issue.unit;
    if (u == DMA && starts(issue, "ABORT")) continue;
    if (u != POLY && free_at.count(u) && c < free_at[u]) fail(issue, "unit still busy");
    switch (u) {
      case POLY:
        break;
      case MKECCAK:
        free_at[u] = c + (starts(issue, "CLEAR") ? 1 : mk_latency(issue.text, p));
        break;
      case XOF:
        free_at[u] = c + (starts(issue, "SAMPLE") ? 262 : starts(issue, "DRAIN") ? 258 :
                          starts(issue, "RHO") ? (b.opcode_ == OP_KEYGEN ? 5 : 8) : hash_latency(p));
        break;
      case DMA:
      case RNG:
        free_at[u] = issue.done >= 0 ? issue.done + 1 : c + 1;
        break;
      case CBD:
        free_at[u] = c + cbd_busy(issue.text.find("eta3=1") != std::string::npos);
        break;
      case KEYSLOT: {
        const char* store = starts(issue, "READ_S") || starts(issue, "FILL_S") ? "secret"
                            : starts(issue, "READ_Z") || starts(issue, "FILL_Z") ? "z"
                            : starts(issue, "KEY_OUT") ? "key" : "public";
        if (store_free.count(store) && c < store_free[store]) fail(issue, "keyslot store busy");
        store_free[store] = c + std::max(1L, enable_length(issue));
        break;
      }
      default:
        break;
    }
  }

  // Streams into poly: coefficient k is taken 7 + k after POLY_LOAD or POLY_MUL
  auto producer = [&](long at, int unit, const char* prefix) {
    for (const Issue& other : b.issues_) {
      if (other.cycle == at && other.unit == unit && starts(other, prefix)) return true;
    }
    return false;
  };
  auto has_gap = [&](long at, int gap) {
    for (const Issue& other : b.issues_) {
      if (other.cycle == at && other.unit == MKECCAK &&
          other.text.find(fmt("gap=%d", gap)) != std::string::npos) {
        return true;
      }
    }
    return false;
  };
  for (const Issue& issue : b.issues_) {
    if (issue.unit != POLY || !(starts(issue, "LOAD") || starts(issue, "MUL"))) continue;
    long c = issue.cycle;
    int stream = std::stoi(issue.text.substr(issue.text.find("stream=") + 7));
    bool ok = true;
    switch (stream) {
      case 0: ok = producer(c + 7 - 4, DMA, "STREAM"); break;  // DMA item j at 4 + j
      case 1: ok = producer(c + 7 - 3, XOF, "SAMPLE") || producer(c + 7 - 3, XOF, "DRAIN"); break;
      case 2: ok = producer(c + 7 - 3, KEYSLOT, "READ_T"); break;  // t-hat n at 3 + n
      case 5:  // every second cycle, from a message or an eta 2 PRF one cycle after CBD_SAMPLE
        ok = producer(c - CBD_LEAD, CBD, "MESSAGE") ||
             (producer(c - CBD_LEAD, CBD, "SAMPLE eta3=0") &&
              producer(c - CBD_LEAD - 283, MKECCAK, "PRF eta3=0") && has_gap(c - CBD_LEAD - 283, 31));
        break;
      case 6:
        ok = producer(c - CBD_LEAD, CBD, "SAMPLE eta3=1") &&
             producer(c - CBD_LEAD - 283, MKECCAK, "PRF eta3=1") && has_gap(c - CBD_LEAD - 283, 19);
        break;
      case 4: ok = producer(c + 7 - 4, KEYSLOT, "READ_S"); break;  // s-hat n at 4 + n
      default: ok = false;
    }
    if (!ok) fail(issue, "no producer at the stream offset");
  }
  // dhk_poly runs POLY_LOAD on one channel and every other command on the other, each one
  // at a time, and two commands side by side never share a slot
  auto slots_of = [](const std::string& t) {
    auto field = [&](const char* name) { return std::stoi(t.substr(t.find(name) + std::strlen(name))); };
    if (t.rfind("CLEAR", 0) == 0) return 0xFFu;
    uint32_t used = 0;
    if (t.rfind("STORE", 0) == 0) return 1u << field("a=");
    used |= 1u << field("dst=");
    if (t.rfind("MUL", 0) == 0 || t.rfind("ADD", 0) == 0 || t.rfind("SUB", 0) == 0) used |= 1u << field("b=");
    if (t.rfind("ADD", 0) == 0 || t.rfind("SUB", 0) == 0 || t.rfind("NEG", 0) == 0) used |= 1u << field("a=");
    return used;
  };
  for (size_t i = 0; i < b.issues_.size(); ++i) {
    const Issue& first = b.issues_[i];
    if (first.unit != POLY) continue;
    for (size_t j = i + 1; j < b.issues_.size(); ++j) {
      const Issue& second = b.issues_[j];
      if (second.unit != POLY || second.cycle >= first.cycle + enable_length(first)) continue;
      if (starts(first, "LOAD") == starts(second, "LOAD")) fail(second, "poly channel still busy");
      if (slots_of(first.text) & slots_of(second.text)) fail(second, "slot in use beside it");
    }
  }
  // Streams out of poly: o_out coefficient k at 5 + k, c fields of the lane at the same cycle
  for (const Issue& issue : b.issues_) {
    if (issue.unit != POLY || !starts(issue, "STORE")) continue;
    long c = issue.cycle;
    bool lane = producer(c, PAMS, "BEGIN") || producer(c, PAMS, "WIDTH");
    bool ok = producer(c, DECODE, "START") || (lane && producer(c + 5 - 4, DMA, "STREAM")) ||
              producer(c, DMA, "PACK") || producer(c, KEYSLOT, "FILL_S");
    if (!ok) fail(issue, "no consumer for the store");
  }
  TB_CHECK(bad == 0, "%s: %ld commands break a unit rule", name, bad);
}

// Draw windows: bits of rand_alloc_t below mkeccak (pams 6, decode 5, cbd 4, keyslot 3,
// residues 2:1, cbd residues 0) that each command asks for, from its issue cycle
void check_draws(Bench& b, const char* name) {
  long base = b.enables_base_;
  long n = long(b.allocs_.size());
  std::vector<uint32_t> want(n, 0);
  // Residue counts of overlapping windows add, consumer bits do not
  auto mark = [&](uint32_t bits, long from, long to) {
    for (long c = std::max(from, base); c <= to && c - base < n; ++c) {
      want[c - base] = (bits & 6u) ? want[c - base] + bits : (want[c - base] | bits);
    }
  };
  long end = b.job_done_.empty() ? base + n : b.job_done_[0];
  for (const Issue& issue : b.issues_) {
    const std::string& t = issue.text;
    long c = issue.cycle;
    if (issue.unit == KEYSLOT && t.rfind("READ_S", 0) == 0) mark(3u << 1, c + 2, c + 257);
    if (issue.unit == KEYSLOT && t.rfind("READ_Z", 0) == 0) mark(1u << 3, c, c + 7);
    // The IMPORT window closes in the step of the closing RNG_CLEAR, so its last draw is in the
    // cycle before the clear
    if (issue.unit == KEYSLOT && t.rfind("IMPORT", 0) == 0) {
      long close = end;
      for (const Issue& later : b.issues_) {
        if (later.unit == RNG && later.text == "CLEAR" && later.cycle > c) close = std::min(close, later.cycle - 1);
      }
      mark(1u << 3 | 3u << 1, c, close);
    }
    if (issue.unit == KEYSLOT && t.rfind("FILL_S", 0) == 0) mark(3u << 1, c + 5, c + 260);
    if (issue.unit == KEYSLOT && t.rfind("FILL_Z", 0) == 0) mark(1u << 3, c, c + 7);
    // CBD: every phase-0 cycle up to 10 after the last extraction, skipping the eta 3 pause
    if (issue.unit == CBD && t != "CLEAR") {
      bool eta3 = t.find("eta3=1") != std::string::npos;
      for (long k = 0; k < 256; ++k) {
        long e = c + cbd_extraction(eta3, k);
        long until = k == 255 || cbd_extraction(eta3, k + 1) > cbd_extraction(eta3, k) + 2 ? e + 10 : e;
        for (long d = e; d <= until; d += 2) mark(1u << 4 | 1u, d, d);
      }
    }
    if (issue.unit == DECODE && t == "START") mark(1u << 5, decode_window(c).first, decode_window(c).last);
    if (issue.unit == PAMS && (t.rfind("BEGIN", 0) == 0 || t.rfind("WIDTH", 0) == 0)) {
      mark(1u << 6, pams_row_window(c).first, pams_row_window(c).last);
    }
    if (issue.unit == PAMS && t == "SELECT") mark(1u << 6, c, c + PAMS_SELECT - 2);
  }
  long bad = 0;
  for (long i = 0; i < n; ++i) {
    uint32_t got = b.allocs_[i] & 0x7F;
    if (got != want[i]) {
      if (bad < 5) std::fprintf(stderr, "%s: cycle %ld allocation %02x, expected %02x\n", name, base + i, got, want[i]);
      ++bad;
    }
  }
  TB_CHECK(bad == 0, "%s: %ld cycles with a wrong random allocation", name, bad);
}

// Compares the issued commands with the listing, walking the segments in time
bool check_listing(Bench& b, const Listing& l, long first_base, const char* name,
                   size_t* matched_out = nullptr, bool prefix_only = false) {
  std::vector<Issue> got = b.issues_;
  std::stable_sort(got.begin(), got.end(), [](const Issue& x, const Issue& y) {
    return x.cycle != y.cycle ? x.cycle < y.cycle : x.unit < y.unit;
  });
  size_t index = 0;
  long base = first_base;
  bool ok = true;
  const Issue* last_dma = nullptr;
  const Issue* last_rng = nullptr;
  const Issue* last_ks = nullptr;
  for (const Segment& seg : l.segments) {
    std::vector<Command> want = seg.commands;
    std::stable_sort(want.begin(), want.end(), [](const Command& x, const Command& y) {
      return x.offset != y.offset ? x.offset < y.offset : x.unit < y.unit;
    });
    for (const Command& c : want) {
      if (index >= got.size()) {
        if (!prefix_only) {
          TB_CHECK(false, "%s: missing %s %s at %ld", name, UNIT_NAMES[c.unit], c.text.c_str(),
                   base + c.offset);
        }
        if (matched_out) *matched_out = index;
        return prefix_only ? ok : false;
      }
      const Issue& g = got[index];
      bool same = g.cycle == base + c.offset && g.unit == c.unit && g.text == c.text;
      if (!same) {
        if (prefix_only) {
          if (matched_out) *matched_out = index;
          return ok;
        }
        TB_CHECK(false, "%s: command %zu is %s %s at %ld, expected %s %s at %ld", name, index,
                 UNIT_NAMES[g.unit], g.text.c_str(), g.cycle, UNIT_NAMES[c.unit], c.text.c_str(),
                 base + c.offset);
        return false;
      }
      if (g.unit == DMA) last_dma = &got[index];
      if (g.unit == RNG) last_rng = &got[index];
      if (g.unit == KEYSLOT && enable_length(g) == 0) last_ks = &got[index];
      ++index;
    }
    long last_step = base + seg.last_step;
    switch (seg.end) {
      case AFTER_COUNT:
        base += seg.end_offset;
        break;
      case AFTER_DMA:
        base = std::max(last_step + 2, (last_dma ? last_dma->done : 0) + 1);
        break;
      case AFTER_RNG:
        base = std::max(last_step + 2, (last_rng ? last_rng->done : 0) + 1);
        break;
      case AFTER_KEYSLOT: {
        // The first load or key done after the last keyslot command that ends on one
        long done = 0;
        if (last_ks) {
          done = -1;
          for (auto& e : b.ks_load_done_) {
            if (e.first > last_ks->cycle && (done < 0 || e.first < done)) done = e.first;
          }
          for (auto& e : b.ks_key_done_) {
            if (e.first > last_ks->cycle && (done < 0 || e.first < done)) done = e.first;
          }
        }
        base = std::max(last_step + 2, done + 1);
        break;
      }
    }
  }
  if (matched_out) *matched_out = index;
  if (!prefix_only) {
    TB_CHECK(index == got.size() || got[index].cycle >= base, "%s: extra command %s %s at %ld", name,
             index < got.size() ? UNIT_NAMES[got[index].unit] : "", index < got.size() ? got[index].text.c_str() : "",
             index < got.size() ? got[index].cycle : 0);
    TB_CHECK(!b.job_done_.empty() && b.job_done_[0] == base - 1, "%s: completion at %ld, expected %ld",
             name, b.job_done_.empty() ? -1L : b.job_done_[0], base - 1);

  }
  return ok;
}


// JOB RUNS
Job make_job(int opcode, int pset, int slot, int policy, uint16_t tag) {
  return Job{opcode, pset, slot, policy, tag, 0x1000'0000u + tag * 0x100u, 0x2000'0000u + tag * 0x100u,
             0x3000'0000u + tag * 0x20u};
}

// Offers the job and runs until it completes or the limit passes. Returns the accept cycle.
long run_job(Bench& b, const Job& job, long limit = 40000, std::function<void(long)> each = nullptr) {
  b.clear_records();
  b.opcode_ = job.opcode;
  b.pset_ = job.pset;
  b.set_job(job);
  b.top().i_job_valid = 1;
  long accept = -1;
  for (long i = 0; i < limit; ++i) {
    if (each) each(b.cycle());
    b.top().eval();
    bool taken = b.top().i_job_valid && b.top().o_job_ready;
    if (taken) accept = b.cycle();
    b.step();
    if (taken) b.top().i_job_valid = 0;
    if (accept >= 0 && (!b.job_done_.empty() || !b.ctrl_done_.empty())) break;
  }
  for (int i = 0; i < 4; ++i) b.step();
  return accept;
}

Listing listing_of(const Job& job) {
  if (job.opcode == OP_IMPORT) return import_listing(job);
  if (job.opcode == OP_KEYGEN) return keygen_listing(job);
  return job.opcode == OP_ENCAPS ? encaps_listing(job) : decaps_listing(job);
}

const char* op_name(int opcode) {
  return opcode == OP_IMPORT ? "import" : opcode == OP_ENCAPS ? "encaps" : opcode == OP_KEYGEN ? "keygen" : "decaps";
}

// Clear commands after an error or a control request, in issue order
void check_clear(Bench& b, size_t from, bool target, const char* name) {
  std::vector<std::string> want = {"dma ABORT",    "poly " + poly_text("CLEAR"), "pams CLEAR",
                                   "decode CLEAR", "mkeccak CLEAR",              "xof CLEAR",
                                   "rng CLEAR",    "cbd CLEAR"};
  if (target) want.push_back("keyslot DISCARD region=" + std::string("*"));
  std::vector<std::string> got;
  for (size_t i = from; i < b.issues_.size(); ++i) {
    std::string text = std::string(UNIT_NAMES[b.issues_[i].unit]) + " " + b.issues_[i].text;
    if (text.rfind("keyslot DISCARD", 0) == 0) text = "keyslot DISCARD region=*";
    got.push_back(text);
  }
  bool same = got == want;
  TB_CHECK(same, "%s: clear step issued %zu commands, expected %zu", name, got.size(), want.size());
  if (!same) {
    for (size_t i = 0; i < b.issues_.size(); ++i) {
      std::fprintf(stderr, "  %s%ld %s %s\n", i < from ? "" : "clear ", b.issues_[i].cycle,
                   UNIT_NAMES[b.issues_[i].unit], b.issues_[i].text.c_str());
    }
    for (long c : b.ctrl_done_) std::fprintf(stderr, "  ctrl done %ld\n", c);
    for (long c : b.ks_abort_) std::fprintf(stderr, "  keyslot abort %ld\n", c);
  }
}

void run_sweep(Bench& b) {
  b.reset();
  b.clear_records();
  for (long i = 0; i < 3000 && b.sweep_done_.empty(); ++i) b.step();
  TB_CHECK(b.sweep_done_.size() == 1, "sweep: %zu sweep done pulses", b.sweep_done_.size());
  bool sweep_ok = b.issues_.size() == 7;
  const int sweep_units[7] = {POLY, PAMS, DECODE, MKECCAK, XOF, RNG, CBD};
  for (size_t i = 0; sweep_ok && i < 7; ++i) {
    sweep_ok = b.issues_[i].unit == sweep_units[i] && b.issues_[i].cycle == b.reset_cycle_ + 1 &&
               b.issues_[i].text.find("CLEAR") != std::string::npos;
  }
  TB_CHECK(sweep_ok, "sweep: poly, pams, decode, mkeccak, xof, rng and cbd clears expected in the first cycle");
  // The sweep length of the seq notes, from the first cycle with i_rst_n high as cycle 0
  long length = b.sweep_done_.empty() ? -1L : b.sweep_done_[0] - b.reset_cycle_;
  TB_CHECK(length == SWEEP_CYCLES && length <= 2048, "sweep: done in cycle %ld, expected %ld", length,
           SWEEP_CYCLES);
  TB_CHECK(b.dma_en_in_sweep_, "sweep: DMA clock enable low during the sweep");
  TB_CHECK(!b.sweep_done_.empty() && b.sweep_done_[0] == b.ks_busy_until_ + 1,
           "sweep: done at %ld, keyslot sweep ends at %ld", b.sweep_done_.empty() ? -1L : b.sweep_done_[0],
           b.ks_busy_until_);
  TB_CHECK(b.ks_en_in_sweep_, "sweep: keyslot clock enable low during the sweep");
  TB_CHECK(!b.top().o_job_ready || !b.sweep_done_.empty(), "sweep: job port ready during the sweep");
}

// A buffer scrub of dhk_dma that outlasts the keyslot sweep holds the sweep until it ends
void sweep_waits_for_dma(Bench& b) {
  b.dma_scrub_ = 2000;
  b.reset();
  b.clear_records();
  b.sweep_done_.clear();
  b.dma_en_in_sweep_ = true;
  for (long i = 0; i < 3000 && b.sweep_done_.empty(); ++i) b.step();
  TB_CHECK(b.sweep_done_.size() == 1 && b.sweep_done_[0] == b.dma_busy_until_ + 1,
           "long scrub: sweep done at %ld, DMA busy until %ld", b.sweep_done_.empty() ? -1L : b.sweep_done_[0],
           b.dma_busy_until_);
  TB_CHECK(b.dma_en_in_sweep_, "long scrub: DMA clock enable low during the sweep");
  b.dma_scrub_ = 100;
}

// An internal fault with no job running, and one in the clear program of an abort, only
// pulses o_fault
void idle_faults(Bench& b) {
  b.clear_records();
  b.unit_fault_at_ = b.cycle() + 3;
  for (int i = 0; i < 60; ++i) b.step();
  TB_CHECK(b.fault_.size() == 1 && b.fault_[0] == b.unit_fault_at_ + 1, "idle fault: %zu pulses, first at %ld",
           b.fault_.size(), b.fault_.empty() ? -1L : b.fault_[0]);
  TB_CHECK(b.issues_.empty() && b.job_done_.empty() && b.ctrl_done_.empty(), "idle fault: sequencer acted");

  // A fault held over several cycles, as from a unit gated after the dropped command, is one
  b.clear_records();
  b.unit_fault_at_ = b.cycle() + 3;
  b.unit_fault_len_ = 6;
  for (int i = 0; i < 60; ++i) b.step();
  TB_CHECK(b.fault_.size() == 1 && b.fault_[0] == b.unit_fault_at_ + 1, "held fault: %zu pulses", b.fault_.size());
  b.unit_fault_len_ = 1;

  b.clear_records();
  b.top().i_ctrl_valid = 1;
  b.unit_fault_at_ = b.cycle() + 4;
  for (int i = 0; i < 600 && b.ctrl_done_.empty(); ++i) b.step();
  for (int i = 0; i < 4; ++i) b.step();
  TB_CHECK(b.fault_.size() == 1 && b.fault_[0] == b.unit_fault_at_ + 1, "fault in clear: %zu pulses",
           b.fault_.size());
  TB_CHECK(b.ctrl_done_.size() == 1 && b.job_done_.empty(), "fault in clear: %zu control done pulses",
           b.ctrl_done_.size());
  check_clear(b, 0, false, "fault in clear");
  b.unit_fault_at_ = -1;
}

void normal_jobs(Bench& b) {
  const int opcodes[4] = {OP_IMPORT, OP_DECAPS, OP_ENCAPS, OP_KEYGEN};
  for (int opcode : opcodes) {
    for (int pset = 0; pset < 3; ++pset) {
      long first_length = -1;
      for (int run = 0; run < 3; ++run) {
        Job job = make_job(opcode, pset, run, run & 1, uint16_t(0x100 * pset + 16 * run + opcode));
        std::string name = fmt("%s-%d run %d", op_name(opcode), pset, run);
        long accept = run_job(b, job);
        TB_CHECK(accept >= 0, "%s: job not taken", name.c_str());
        check_listing(b, listing_of(job), accept + 2, name.c_str());
        check_enables(b, PSETS[pset], name.c_str());
        check_draws(b, name.c_str());
        check_resources(b, PSETS[pset], name.c_str());
        TB_CHECK(b.job_status_.size() == 1 && b.job_status_[0] == ST_OK, "%s: status %d", name.c_str(),
                 b.job_status_.empty() ? -1 : b.job_status_[0]);
        TB_CHECK(b.rand_mismatch_ == 0, "%s: mkeccak allocation does not follow its request", name.c_str());
        TB_CHECK(b.ks_stop_.empty(), "%s: keyslot stop in a job that ran to its end", name.c_str());
        TB_CHECK(b.fault_.empty(), "%s: %zu fault pulses in a job on schedule", name.c_str(), b.fault_.size());
        // Runs 0 and 2 use the memory policy and must take the same time
        long length = b.job_done_.empty() ? -1 : b.job_done_[0] - accept;
        if (run == 0) first_length = length;
        if (run == 2) {
          TB_CHECK(length == first_length, "%s: %ld cycles, first run %ld", name.c_str(), length,
                   first_length);
        }
        if (run == 0) {
          long counts[UNITS] = {};
          for (uint32_t e : b.enables_) {
            for (int u = 0; u < UNITS; ++u) counts[u] += e >> u & 1;
          }
          long load = b.hold_cycles_ ? b.hold_first_ - accept : length;
          long output = b.hold_cycles_ ? b.job_done_[0] - b.hold_last_ : 0;
          std::printf("%s: %ld cycles from job to completion, load %ld, compute %ld, output %ld\n  enabled:",
                      name.c_str(), length, load, b.hold_cycles_, output);
          for (int u = 0; u < UNITS; ++u) std::printf(" %s %ld", UNIT_NAMES[u], counts[u]);
          std::printf("\n");
        }
      }
    }
  }
}

// ZEROIZE clears one slot and completes once the keyslot is idle again
void zeroize_job(Bench& b) {
  Job job = make_job(OP_ZEROIZE, 0, 3, 0, 0x7700);
  long accept = run_job(b, job);
  long base = accept + 2;
  TB_CHECK(b.issues_.size() == 1 && b.issues_[0].unit == KEYSLOT && b.issues_[0].text == "ZEROIZE region=3" &&
               b.issues_[0].cycle == base,
           "zeroize: expected one KS_ZEROIZE of slot 3 at %ld", base);
  TB_CHECK(b.job_done_.size() == 1 && b.job_done_[0] == base + 386 && b.job_status_[0] == ST_OK,
           "zeroize: completion at %ld, expected %ld", b.job_done_.empty() ? -1L : b.job_done_[0], base + 386);
  check_enables(b, PSETS[0], "zeroize");
}

// An error in each phase stops the job at a barrier, runs the clear step and reports
struct ErrorCase {
  int opcode, pset;
  const char* what;
  int status;
  int dma_issue;   // DMA command whose done carries the error
  long rng_after;  // cycles after the job start for an RNG error
  bool hash;
  long ks_abort_after;  // cycles after the job start for an abort
  long xof_limit_after;
  bool kb_timeout;
  long fault_after = -1;  // cycles after the job start for an internal fault
};

void error_jobs(Bench& b) {
  const ErrorCase cases[] = {
      {OP_IMPORT, 1, "read error on dk", ST_DMA_READ, 0, -1, false, -1, -1, false},
      {OP_IMPORT, 2, "ek modulus", ST_EK_MODULUS, 6, -1, false, -1, -1, false},
      {OP_IMPORT, 0, "ek modulus on the first t-hat", ST_EK_MODULUS, 11, -1, false, -1, -1, false},
      {OP_IMPORT, 1, "ek modulus on the last t-hat", ST_EK_MODULUS, 17, -1, false, -1, -1, false},
      {OP_IMPORT, 0, "hash mismatch", ST_HASH_MISMATCH, -1, -1, true, -1, -1, false},
      {OP_IMPORT, 1, "entropy failure", ST_ES_FAILURE, -1, 20, false, -1, -1, false},
      {OP_DECAPS, 1, "read error on c", ST_DMA_READ, 0, -1, false, -1, -1, false},
      {OP_DECAPS, 1, "entropy failure", ST_ES_FAILURE, -1, 30, false, -1, -1, false},
      {OP_DECAPS, 0, "residue underflow", ST_RNG_UNDERFLOW, -1, 900, false, -1, -1, false},
      {OP_DECAPS, 2, "residue underflow late", ST_RNG_UNDERFLOW, -1, 3500, false, -1, -1, false},
      {OP_DECAPS, 1, "XOF limit", ST_XOF_LIMIT, -1, -1, false, -1, 9000, false},
      {OP_DECAPS, 0, "key-bus timeout", ST_KEYBUS_TIMEOUT, -1, -1, false, -1, -1, true},
      {OP_DECAPS, 2, "write error on K", ST_DMA_WRITE, -2, -1, false, -1, -1, false},
      {OP_DECAPS, 1, "abort in compute", -1, -1, -1, false, 1500, -1, false},
      {OP_DECAPS, 0, "abort in key-bus wait", -1, -1, -1, false, 0, -1, true},
      {OP_IMPORT, 1, "abort in load", -1, -1, -1, false, 50, -1, false},
      {OP_ENCAPS, 1, "ek modulus", ST_EK_MODULUS, 2, -1, false, -1, -1, false},
      {OP_ENCAPS, 0, "read error on ek", ST_DMA_READ, 0, -1, false, -1, -1, false},
      {OP_ENCAPS, 2, "write error on c", ST_DMA_WRITE, -3, -1, false, -1, -1, false},
      {OP_ENCAPS, 1, "residue underflow", ST_RNG_UNDERFLOW, -1, 4000, false, -1, -1, false},
      {OP_ENCAPS, 1, "abort in compute", -1, -1, -1, false, 2500, -1, false},
      {OP_KEYGEN, 1, "write error on ek", ST_DMA_WRITE, -3, -1, false, -1, -1, false},
      {OP_KEYGEN, 2, "residue underflow", ST_RNG_UNDERFLOW, -1, 3000, false, -1, -1, false},
      {OP_KEYGEN, 0, "abort in compute", -1, -1, -1, false, 2000, -1, false},
      // dhk_host answers an internal fault with FATAL, whose request reaches the sequencer
      // three cycles after the unit reported the fault
      {OP_DECAPS, 2, "internal fault in compute", ST_ABORTED, -1, -1, false, -1, -1, false, 2000},
      {OP_IMPORT, 1, "internal fault in load", ST_ABORTED, -1, -1, false, -1, -1, false, 60},
      {OP_ENCAPS, 0, "internal fault in output", ST_ABORTED, -1, -1, false, -1, -1, false, 7800},
      {OP_KEYGEN, 1, "internal fault and FATAL", -1, -1, -1, false, 3003, -1, false, 3000},
      {OP_DECAPS, 1, "internal fault and FATAL", -1, -1, -1, false, 603, -1, false, 600},
  };
  for (const ErrorCase& e : cases) {
    Job job = make_job(e.opcode, e.pset, 2, e.kb_timeout ? 1 : 0, 0x5A00);
    std::string name = fmt("%s-%d %s", op_name(e.opcode), e.pset, e.what);
    b.inject_ = Injection{};
    if (e.dma_issue != -1) b.inject_ = Injection{e.status, e.dma_issue, -1};
    b.kb_timeout_ = e.kb_timeout && e.ks_abort_after < 0;
    b.kb_never_ = e.kb_timeout && e.ks_abort_after >= 0;
    b.xof_limit_from_ = e.xof_limit_after >= 0 ? b.cycle() + e.xof_limit_after : -1;
    b.hash_bad_ = e.hash;
    long start = b.cycle();
    b.rng_error_at_ = e.rng_after >= 0 ? start + e.rng_after : -1;
    b.rng_error_status_ = e.status;
    long abort_at = e.ks_abort_after > 0 ? start + e.ks_abort_after : -1;
    b.unit_fault_at_ = e.fault_after >= 0 ? start + e.fault_after : -1;
    bool abort_in_wait = e.ks_abort_after == 0;
    long accept = run_job(b, job, 40000, [&](long now) {
      if (abort_in_wait && abort_at < 0) {
        for (const Issue& issue : b.issues_) {
          if (issue.text.rfind("KEY_OUT", 0) == 0) abort_at = issue.cycle + 20;
        }
      }
      if (abort_at < 0) return;
      if (now == abort_at) b.top().i_ctrl_valid = 1;
    });
    b.top().i_ctrl_valid = 0;
    b.kb_timeout_ = false;
    b.kb_never_ = false;
    b.kb_timeout_at_ = -1;
    b.xof_limit_from_ = -1;
    b.hash_bad_ = false;
    b.inject_ = Injection{};
    size_t matched = 0;
    check_listing(b, listing_of(job), accept + 2, name.c_str(), &matched, true);
    TB_CHECK(matched > 0 && matched < b.issues_.size(), "%s: %zu commands of the listing, %zu issued",
             name.c_str(), matched, b.issues_.size());
    check_clear(b, matched, e.opcode == OP_IMPORT || e.opcode == OP_KEYGEN, name.c_str());
    check_enables(b, PSETS[e.pset], name.c_str());
    // The keyslot stop is one unbroken run between the last command of the job and the first
    // of the clear step. From its first cycle an IMPORT draws no refresh bits and no residues.
    {
      long last_job = matched > 0 ? b.issues_[matched - 1].cycle : -1;
      long first_clear = matched < b.issues_.size() ? b.issues_[matched].cycle : -1;
      bool stop_ok = !b.ks_stop_.empty() && b.ks_stop_.front() > last_job && b.ks_stop_.back() < first_clear &&
                     b.ks_stop_.back() - b.ks_stop_.front() + 1 == long(b.ks_stop_.size());
      TB_CHECK(stop_ok, "%s: keyslot stop in %zu cycles from %ld, job commands up to %ld, clear from %ld",
               name.c_str(), b.ks_stop_.size(), b.ks_stop_.empty() ? -1L : b.ks_stop_.front(), last_job,
               first_clear);
      if (e.opcode == OP_IMPORT && !b.ks_stop_.empty()) {
        long drawn = 0;
        for (long c = b.ks_stop_.front(); c - b.enables_base_ < long(b.allocs_.size()); ++c) {
          drawn += (b.allocs_[size_t(c - b.enables_base_)] & 0xEu) != 0;
        }
        TB_CHECK(drawn == 0, "%s: %ld cycles of keyslot or residue draws after the stop", name.c_str(), drawn);
      }
    }
    // A bad ek value of IMPORT stops the job only after the load of H(ek) and z is done
    {
      int dma_seen = 0;
      const Issue* checked = nullptr;
      const Issue* hz_load = nullptr;
      for (size_t i = 0; i < matched; ++i) {
        const Issue& issue = b.issues_[i];
        if (issue.unit != DMA) continue;
        if (dma_seen++ == e.dma_issue) checked = &issue;
        if (issue.text.rfind("LOAD part=DK_HZ", 0) == 0) hz_load = &issue;
      }
      if (e.opcode == OP_IMPORT && std::strstr(e.what, "t-hat")) {
        long stop = b.ks_stop_.empty() ? -1 : b.ks_stop_.front();
        TB_CHECK(checked && checked->text.find("DECODE_CHECK") != std::string::npos,
                 "%s: DMA command %d is not a t-hat stream", name.c_str(), e.dma_issue);
        TB_CHECK(hz_load && hz_load->done >= 0 && hz_load->done < stop,
                 "%s: H(ek) and z not loaded ahead of the stop at %ld", name.c_str(), stop);
      }
    }
    b.rng_error_at_ = -1;
    if (e.fault_after >= 0) {
      TB_CHECK(b.fault_.size() == 1 && b.fault_[0] == b.unit_fault_at_ + 1, "%s: %zu fault pulses, first at %ld",
               name.c_str(), b.fault_.size(), b.fault_.empty() ? -1L : b.fault_[0]);
    } else {
      TB_CHECK(b.fault_.empty(), "%s: fault pulse without a fault", name.c_str());
    }
    b.unit_fault_at_ = -1;
    if (abort_at >= 0) {
      TB_CHECK(b.job_done_.empty(), "%s: completion reported for an aborted job", name.c_str());
      TB_CHECK(b.ctrl_done_.size() == 1, "%s: %zu control done pulses", name.c_str(), b.ctrl_done_.size());
      TB_CHECK(b.ks_abort_.size() == 1 && b.ks_abort_[0] == abort_at,
               "%s: keyslot abort not passed on in the request cycle", name.c_str());
    } else {
      TB_CHECK(b.job_status_.size() == 1 && b.job_status_[0] == e.status, "%s: status %d, expected %d",
               name.c_str(), b.job_status_.empty() ? -1 : b.job_status_[0], e.status);
      TB_CHECK(b.ctrl_done_.empty(), "%s: control done without a request", name.c_str());
    }
    // Streams are closed in pairs at the stop: every poly product or load from a stream has
    // its producer in the issued prefix
    std::map<std::string, int> consumers, producers;
    for (size_t i = 0; i < matched; ++i) {
      const Issue& issue = b.issues_[i];
      const std::string& t = issue.text;
      if (issue.unit == POLY && (t.rfind("LOAD", 0) == 0 || t.rfind("MUL", 0) == 0)) {
        std::string key = t.substr(t.find("stream=") + 7, 1);
        ++consumers[key == "5" || key == "6" ? "3" : key];
      }
      if (issue.unit == POLY && t.rfind("STORE", 0) == 0) ++producers["store"];
      if (issue.unit == DMA && t.find("DECOMPRESS") != std::string::npos) ++producers["0"];
      if (issue.unit == XOF && (t.find("drain=1") != std::string::npos || t.rfind("DRAIN", 0) == 0)) {
        ++producers["1"];
      }
      if (issue.unit == KEYSLOT && t.rfind("READ_T", 0) == 0) ++producers["2"];
      if (issue.unit == CBD) ++producers["3"];
      if (issue.unit == KEYSLOT && t.rfind("READ_S", 0) == 0) ++producers["4"];
      if ((issue.unit == DECODE && t == "START") ||
          (issue.unit == PAMS && (t.rfind("BEGIN", 0) == 0 || t.rfind("WIDTH", 0) == 0)) ||
          (issue.unit == KEYSLOT && t.rfind("FILL_S", 0) == 0) ||
          (issue.unit == DMA && t.rfind("PACK", 0) == 0 && t.find("ENCODE") == std::string::npos &&
           t.find("format=WORD") == std::string::npos) ||
          (issue.unit == DMA && t.find("ENCODE") != std::string::npos)) {
        ++consumers["store"];
      }
    }
    bool paired = true;
    for (const char* key : {"0", "1", "2", "3", "4", "store"}) paired = paired && consumers[key] == producers[key];
    TB_CHECK(paired, "%s: a stream was cut at the stop", name.c_str());
  }
}

// STOPS AT LANE WINDOWS
// dhk_decode and the lane of dhk_pams run on after a stop, so an abort that falls between a
// lane command and the load of its draw window must still let the window load in full.
void lane_window_stops(Bench& b) {
  struct StopCase {
    int unit;
    const char* command;
    long after;  // abort this many cycles after the command
  };
  const StopCase cases[] = {{DECODE, "START", 1}, {DECODE, "START", 8}, {PAMS, "BEGIN", 1},
                            {PAMS, "BEGIN", 3},   {PAMS, "WIDTH", 2}};
  for (const StopCase& s : cases) {
    std::string name = fmt("decaps-0 abort %ld cycles after %s %s", s.after, UNIT_NAMES[s.unit], s.command);
    Job job = make_job(OP_DECAPS, 0, 1, 0, 0x7700);
    long issued = -1;
    long abort_at = -1;
    long accept = run_job(b, job, 40000, [&](long now) {
      for (const Issue& issue : b.issues_) {
        if (issued < 0 && issue.unit == s.unit && issue.text.rfind(s.command, 0) == 0) {
          issued = issue.cycle;
          abort_at = issued + s.after;
        }
      }
      if (now == abort_at) b.top().i_ctrl_valid = 1;
    });
    b.top().i_ctrl_valid = 0;
    Window window = s.unit == DECODE ? decode_window(issued) : pams_row_window(issued);
    TB_CHECK(issued >= 0 && abort_at < window.first && b.ctrl_done_.size() == 1 && b.job_done_.empty(),
             "%s: no stop ahead of the window", name.c_str());

    // Every cycle of the window draws, and the unit draws nowhere else
    const int bit = s.unit == DECODE ? 5 : 6;
    long in_window = 0;
    long drawn = 0;
    for (size_t i = 0; i < b.allocs_.size(); ++i) {
      long cycle = b.enables_base_ + long(i);
      if (cycle < issued || !(b.allocs_[i] >> bit & 1)) continue;
      ++drawn;
      if (cycle >= window.first && cycle <= window.last) ++in_window;
    }
    TB_CHECK(in_window == window.length() && drawn == window.length(),
             "%s: %ld of %ld window cycles drawn, %ld draws in all", name.c_str(), in_window, window.length(),
             drawn);

    // The stop comes before the next lane command, and the usual stop checks hold
    long later = 0;
    for (const Issue& issue : b.issues_) {
      bool lane = issue.unit == PAMS && (issue.text.rfind("BEGIN", 0) == 0 || issue.text.rfind("WIDTH", 0) == 0);
      if (issue.cycle > issued && lane) ++later;
    }
    TB_CHECK(later == 0, "%s: %ld lane commands after the stop", name.c_str(), later);
    size_t matched = 0;
    check_listing(b, listing_of(job), accept + 2, name.c_str(), &matched, true);
    check_clear(b, matched, false, name.c_str());
    check_enables(b, PSETS[0], name.c_str());
    check_draws(b, name.c_str());
  }
}

// STOPS AT RESIDUE WINDOWS
// The residue window of READ_S opens 2 cycles after the command and that of FILL_S 5 cycles
// after it. An abort in between must still let the window load in full.
void residue_window_stops(Bench& b) {
  struct StopCase {
    int opcode;
    const char* command;
    long offset;  // window start from the command
    long after;   // abort this many cycles after the command
  };
  const StopCase cases[] = {
      {OP_DECAPS, "READ_S", 2, 1}, {OP_KEYGEN, "FILL_S", 5, 1}, {OP_KEYGEN, "FILL_S", 5, 4}};
  for (const StopCase& s : cases) {
    std::string name = fmt("%s-0 abort %ld cycles after keyslot %s", op_name(s.opcode), s.after, s.command);
    Job job = make_job(s.opcode, 0, 1, 0, 0x7800);
    long issued = -1;
    long abort_at = -1;
    long accept = run_job(b, job, 40000, [&](long now) {
      for (const Issue& issue : b.issues_) {
        if (issued < 0 && issue.unit == KEYSLOT && issue.text.rfind(s.command, 0) == 0) {
          issued = issue.cycle;
          abort_at = issued + s.after;
        }
      }
      if (now == abort_at) b.top().i_ctrl_valid = 1;
    });
    b.top().i_ctrl_valid = 0;
    Window window{issued + s.offset, issued + s.offset + 255};
    TB_CHECK(issued >= 0 && abort_at < window.first && b.ctrl_done_.size() == 1 && b.job_done_.empty(),
             "%s: no stop ahead of the window", name.c_str());

    // Every cycle of the window draws residues
    long in_window = 0;
    for (size_t i = 0; i < b.allocs_.size(); ++i) {
      long cycle = b.enables_base_ + long(i);
      if (cycle >= window.first && cycle <= window.last && (b.allocs_[i] >> 1 & 3) != 0) ++in_window;
    }
    TB_CHECK(in_window == window.length(), "%s: %ld of %ld window cycles drew residues", name.c_str(), in_window,
             window.length());

    size_t matched = 0;
    check_listing(b, listing_of(job), accept + 2, name.c_str(), &matched, true);
    check_clear(b, matched, s.opcode == OP_KEYGEN, name.c_str());
    check_enables(b, PSETS[0], name.c_str());
    check_draws(b, name.c_str());
  }
}

// STOP AT THE LONGEST STRETCH
// An abort whose request reaches the sequencer in the compute cycle where the longest
// barrier-free stretch starts waits the whole stretch. From the stop-bound table of the
// interface specification, o_ctrl_done comes Fixed - 5 cycles after the request (two cycles
// from the CTRL write to the request, three from o_ctrl_done to the record address), plus the
// three cycles by which the DMA stand-in answers DMA_ABORT later than dhk_dma. The DECAPS
// stretch sets the bound of its program, and for the others the stop must come within it.
void stretch_stops(Bench& b) {
  struct StretchCase {
    int opcode, pset;
    long start, cycles, fixed;
  };
  const StretchCase cases[] = {
      {OP_DECAPS, 0, 798, 1464, 1779},   {OP_DECAPS, 1, 1064, 2548, 2839}, {OP_DECAPS, 2, 1330, 3394, 3471},
      {OP_ENCAPS, 0, 2253, 1060, 1136},  {OP_ENCAPS, 1, 2567, 1334, 1410}, {OP_ENCAPS, 2, 3331, 1607, 1683},
      {OP_KEYGEN, 0, 277, 1043, 1503},   {OP_KEYGEN, 1, 4048, 1104, 1501}, {OP_KEYGEN, 2, 5305, 1377, 1774},
  };
  const long stand_in_abort = 3;
  for (const StretchCase& c : cases) {
    std::string name = fmt("%s-%d abort at the longest stretch", op_name(c.opcode), c.pset);
    Job job = make_job(c.opcode, c.pset, 1, 0, 0x7900);
    long compute = -1;
    long request = -1;
    long accept = run_job(b, job, 40000, [&](long now) {
      if (compute < 0 && b.top().o_ring_hold) {
        compute = now;
        request = compute + c.start;
      }
      if (now == request) b.top().i_ctrl_valid = 1;
    });
    b.top().i_ctrl_valid = 0;
    TB_CHECK(request >= 0 && b.ctrl_done_.size() == 1 && b.job_done_.empty(), "%s: no abort", name.c_str());
    if (b.ctrl_done_.empty() || request < 0) continue;
    long done = b.ctrl_done_[0] - request;
    long bound = c.fixed - 5 + stand_in_abort;
    // The last command of the job comes before the barrier that ends the stretch
    long last_job = -1;
    size_t matched = 0;
    check_listing(b, listing_of(job), accept + 2, name.c_str(), &matched, true);
    if (matched > 0) last_job = b.issues_[matched - 1].cycle - compute;
    TB_CHECK(last_job >= c.start && last_job < c.start + c.cycles, "%s: last command in compute cycle %ld",
             name.c_str(), last_job);
    if (c.opcode == OP_DECAPS) {
      TB_CHECK(done == bound, "%s: control done %ld cycles after the request, bound gives %ld", name.c_str(), done,
               bound);
    } else {
      TB_CHECK(done <= bound && done >= c.cycles, "%s: control done %ld cycles after the request, bound %ld",
               name.c_str(), done, bound);
    }
    std::printf("%s: control done %ld cycles after the request\n", name.c_str(), done);
    check_clear(b, matched, c.opcode == OP_KEYGEN, name.c_str());
  }
}

}  // namespace

// Issue of the nth command of a unit, or null
const Issue* nth_issue(const Bench& b, int unit, int nth) {
  int seen = 0;
  for (const Issue& issue : b.issues_) {
    if (issue.unit == unit && seen++ == nth) return &issue;
  }
  return nullptr;
}

// Commands of a unit in the listing, and the index of its last one other than a clear
int last_work(const Listing& l, int unit) {
  int count = 0, last = -1;
  for (const Segment& s : l.segments) {
    std::vector<Command> commands = s.commands;
    std::stable_sort(commands.begin(), commands.end(),
                     [](const Command& a, const Command& c) { return a.offset < c.offset; });
    for (const Command& c : commands) {
      if (c.unit != unit) continue;
      if (c.text.rfind("CLEAR", 0) != 0) last = count;
      ++count;
    }
  }
  return last;
}

// Index of the DMA ABORT that opens the clear program after a fault, or the end
size_t clear_start(const Bench& b, long fault) {
  for (size_t i = 0; i < b.issues_.size(); ++i) {
    if (b.issues_[i].cycle >= fault && b.issues_[i].unit == DMA && b.issues_[i].text == "ABORT") return i;
  }
  return b.issues_.size();
}

bool output_issued(const Bench& b, long from) {
  for (const Issue& issue : b.issues_) {
    if (issue.cycle < from) continue;
    const std::string& t = issue.text;
    if ((issue.unit == KEYSLOT && (t.rfind("KEY_OUT", 0) == 0 || t.rfind("COMMIT", 0) == 0)) ||
        (issue.unit == DMA && (t.rfind("WRITE", 0) == 0 || t.rfind("STORE_K", 0) == 0))) {
      return true;
    }
  }
  return false;
}

// LATE UNITS
// A unit still busy when its enable runs out, or when a clear follows its last command,
// raises the internal fault in that job, before K, c, ek or the commit, and the job stops.
void late_units(Bench& b) {
  struct LateCase {
    int opcode, pset, unit;
    long extra;
    const char* what;
  };
  const LateCase cases[] = {
      {OP_DECAPS, 1, CBD, 32, "e2 sampler 16 coefficients behind"},
      {OP_ENCAPS, 0, CBD, 32, "e2 sampler 16 coefficients behind"},
      {OP_KEYGEN, 2, CBD, 32, "last e sampler behind"},
      {OP_DECAPS, 0, POLY, 1, "last poly store one cycle long"},
      {OP_ENCAPS, 2, MKECCAK, 1, "last PRF one cycle long"},
      {OP_IMPORT, 1, XOF, 24, "hash of ek one permutation long"},
      {OP_KEYGEN, 0, XOF, 2, "hash of ek two cycles long"},
      {OP_DECAPS, 2, PAMS, 1, "selection one cycle long"},
      {OP_DECAPS, 1, DECODE, 1, "message one cycle long"},
  };
  for (const LateCase& c : cases) {
    Job job = make_job(c.opcode, c.pset, 1, 0, 0x4C00);
    Listing listing = listing_of(job);
    std::string name = fmt("%s-%d %s", op_name(c.opcode), c.pset, c.what);
    b.late_ = Lateness{c.unit, last_work(listing, c.unit), c.extra};
    long accept = run_job(b, job);
    b.late_ = Lateness{};
    const Issue* late = nth_issue(b, c.unit, last_work(listing, c.unit));
    TB_CHECK(late != nullptr, "%s: late command not issued", name.c_str());
    if (!late) continue;
    // A clear right after the command checks it at its issue, otherwise the enable's end does
    long expected = late->cycle + scheduled_enable(*late, PSETS[c.pset], c.opcode) + 1;
    for (const Issue& issue : b.issues_) {
      if (issue.unit == c.unit && issue.cycle > late->cycle && issue.text.rfind("CLEAR", 0) == 0 &&
          issue.cycle < expected) {
        expected = issue.cycle + 1;
        break;
      }
    }
    TB_CHECK(b.fault_.size() == 1 && b.fault_[0] == expected, "%s: %zu fault pulses, first at %ld, expected %ld",
             name.c_str(), b.fault_.size(), b.fault_.empty() ? -1L : b.fault_[0], expected);
    TB_CHECK(!output_issued(b, accept), "%s: an output command was issued after the fault", name.c_str());
    // The job runs to its next barrier, where waits end at once, and then clears
    check_clear(b, clear_start(b, expected), c.opcode == OP_IMPORT || c.opcode == OP_KEYGEN, name.c_str());
    TB_CHECK(b.job_status_.size() == 1 && b.job_status_[0] == ST_ABORTED, "%s: status %d", name.c_str(),
             b.job_status_.empty() ? -1 : b.job_status_[0]);
  }
}

// WAITS AFTER A FAULT
// A unit that dropped its command never reports its done. The job must still reach the
// clear program, whose DMA ABORT also ends a PACK left running by a lost beat.
void fault_waits(Bench& b) {
  struct WaitCase {
    int opcode, pset;
    Drop first, second;
    const char* what;
  };
  const WaitCase cases[] = {
      {OP_ENCAPS, 1, {DMA, "PACK", 3, true}, {DMA, "WRITE", 0, false}, "c write dropped behind a PACK"},
      {OP_IMPORT, 0, {RNG, "RESEED", 0, false}, {}, "reseed dropped"},
      {OP_KEYGEN, 2, {KEYSLOT, "FILL_Z", 0, false}, {}, "z fill dropped"},
  };
  for (const WaitCase& c : cases) {
    Job job = make_job(c.opcode, c.pset, 2, 0, 0x4D00);
    std::string name = fmt("%s-%d %s", op_name(c.opcode), c.pset, c.what);
    b.drops_[0] = c.first;
    b.drops_[1] = c.second;
    long accept = run_job(b, job, 40000);
    b.drops_[0] = Drop{};
    b.drops_[1] = Drop{};
    b.rng_stalled_ = false;
    long fault = b.unit_fault_at_;
    b.unit_fault_at_ = -1;
    TB_CHECK(b.fault_.size() == 1 && fault >= 0 && b.fault_[0] == fault + 1, "%s: %zu fault pulses",
             name.c_str(), b.fault_.size());
    // The clear program of IMPORT and KEYGEN waits for the zeroize of the target
    TB_CHECK(b.job_done_.size() == 1 && b.job_done_[0] < fault + 600,
             "%s: job not completed within 600 cycles of the fault", name.c_str());
    TB_CHECK(!output_issued(b, fault), "%s: an output command was issued after the fault", name.c_str());
    size_t matched = 0;
    check_listing(b, listing_of(job), accept + 2, name.c_str(), &matched, true);
    TB_CHECK(matched == clear_start(b, fault), "%s: commands between the listing and the clear program", name.c_str());
    check_clear(b, matched, c.opcode == OP_IMPORT || c.opcode == OP_KEYGEN, name.c_str());
    check_enables(b, PSETS[c.pset], name.c_str());
  }
}

int main(int argc, char** argv) {
  uint64_t seed = tb::seed_from_args(argc, argv, 1);
  Verilated::commandArgs(argc, argv);
  TB_CHECK(CLEAR_ENABLES.size() == 7, "clear enables: %zu units from the microcode generator",
           CLEAR_ENABLES.size());
  if (CLEAR_ENABLES.size() != 7) return tb::finish("seq", tb_checks);
  Bench b(seed);
  run_sweep(b);
  idle_faults(b);
  normal_jobs(b);
  zeroize_job(b);
  error_jobs(b);
  lane_window_stops(b);
  residue_window_stops(b);
  stretch_stops(b);
  late_units(b);
  fault_waits(b);

  // A flag left set by an earlier job is not a new error
  b.rng_error_at_ = b.cycle();
  b.rng_error_status_ = ST_RNG_UNDERFLOW;
  b.xof_limit_from_ = b.cycle();
  b.step();
  run_job(b, make_job(OP_DECAPS, 1, 0, 0, 0x6600));
  TB_CHECK(b.job_status_.size() == 1 && b.job_status_[0] == ST_OK, "held flags: status %d",
           b.job_status_.empty() ? -1 : b.job_status_[0]);
  b.rng_error_at_ = -1;
  b.xof_limit_from_ = -1;
  sweep_waits_for_dma(b);
  std::printf("largest allocation in one cycle: %ld bits\n", b.max_draw_);
  TB_CHECK(b.max_draw_ <= 768, "allocation above 768 bits");
  return tb::finish("seq", tb_checks);
}
