#include <algorithm>
#include <cstdio>

#include "../rng/rng_bench.h"

namespace {
long tb_checks = 0;

// The build marks the two chunk buses forceable (reject.vlt). Forcing every bit to one
// gives chunks of 0xFFF, which the samplers reject, as the model does with reject_all.
void reject_all(rngtb::Bench& b, bool on) {
  auto* root = b.top.rootp;
  uint64_t mask = on ? ~uint64_t(0) >> (64 - rngtb::kChunkBits) : 0;
  root->dhk_rng__DOT__stream_chunks__VforceEn = mask;
  root->dhk_rng__DOT__stream_chunks__VforceVal = mask;
  for (int w = 0; w < (rngtb::kCbdChunkBits + 31) / 32; ++w) {
    int bits = std::min(32, rngtb::kCbdChunkBits - 32 * w);
    uint32_t word = on ? uint32_t(~uint64_t(0) >> (64 - bits)) : 0;
    root->dhk_rng__DOT__stream_cbd_chunks__VforceEn[w] = word;
    root->dhk_rng__DOT__stream_cbd_chunks__VforceVal[w] = word;
  }
  b.model.reject_all = on;
  b.model.cbd_keep = 0;
}

// Rejects every chunk except the first keep chunks of the CBD bus, which read 1.
void reject_but(rngtb::Bench& b, int keep) {
  reject_all(b, true);
  auto* root = b.top.rootp;
  for (int c = 0; c < keep; ++c) {
    for (int i = 0; i < 12; ++i) {
      int bit = 12 * c + i;
      uint32_t mask = uint32_t(1) << (bit % 32);
      if (i == 0) root->dhk_rng__DOT__stream_cbd_chunks__VforceVal[bit / 32] |= mask;
      else root->dhk_rng__DOT__stream_cbd_chunks__VforceVal[bit / 32] &= ~mask;
    }
  }
  b.model.cbd_keep = keep;
}

// DRY BOUNDARY, THREE-LANE BUFFER
// A draw of exactly the level left does not run dry, and a draw of one more than the level
// does. From the full 82: one draw of two, 26 of three, then two from two left and one from
// none.
void residue_dry_boundary(rngtb::Bench& b) {
  using namespace rngtb;
  tb::begin_case("rng_reject", "residue_dry_boundary");
  b.reset();
  b.model = Model();
  b.reseed(tb_checks);
  TB_CHECK(b.model.buffer.size() == static_cast<size_t>(kDepth), "buffer not full after the fill");
  reject_all(b, true);
  std::vector<int> pops = {2};
  pops.insert(pops.end(), 26, 3);
  pops.push_back(2);
  for (size_t i = 0; i < pops.size(); ++i) {
    Alloc a;
    a.residues = pops[i];
    b.draw(a, tb_checks);
    TB_CHECK(!b.top.o_rng_underflow, "dry at draw %zu with %zu entries left", i, b.model.buffer.size());
  }
  TB_CHECK(b.model.buffer.empty(), "model buffer not empty at the boundary");
  Alloc last;
  last.residues = 1;
  b.draw(last, tb_checks);
  TB_CHECK(b.top.o_rng_underflow, "a draw of one from an empty buffer did not run dry");
  reject_all(b, false);
}

// DRY BOUNDARY, CBD RING
// Seventeen or eighteen chunks kept in the first draw leave 17 or 18 entries at the
// seventh draw, which runs dry only with 17.
void cbd_dry_boundary(rngtb::Bench& b) {
  using namespace rngtb;
  tb::begin_case("rng_reject", "cbd_dry_boundary");
  for (int kept : {17, 18}) {
    b.reset();
    b.model = Model();
    b.reseed(tb_checks);
    TB_CHECK(b.model.cbd_buffer.size() == static_cast<size_t>(kCbdDepth), "CBD buffer not full after the fill");
    int first_dry = -1;
    for (int i = 0; i < 9; ++i) {
      Alloc a;
      a.cbd_residues = true;
      reject_but(b, i == 0 ? 12 : 0);
      b.draw(a, tb_checks);
      if (first_dry < 0 && b.top.o_rng_underflow) first_dry = i;
      reject_but(b, i == 0 ? kept - 12 : 0);
      b.draw(Alloc{}, tb_checks);
    }
    int expected = kept == 17 ? 6 : 7;
    TB_CHECK(first_dry == expected, "%d chunks kept: CBD underflow at draw %d, expected %d", kept, first_dry,
             expected);
    reject_all(b, false);
  }
}
}  // namespace

int main(int argc, char** argv) {
  using namespace rngtb;
  Verilated::commandArgs(argc, argv);
  Bench b(seed_from_args(argc, argv));
  b.context.commandArgs(argc, argv);
  reject_all(b, false);
  b.reset();
  b.reseed(tb_checks);
  TB_CHECK(b.model.buffer.size() == static_cast<size_t>(kDepth), "buffer not full after the fill");

  // With all chunks rejected, the full buffer lasts 27 draws of three and the 28th runs dry.
  reject_all(b, true);
  int first_dry = -1;
  for (int i = 0; i < 60; ++i) {
    Alloc a;
    a.use[2] = true;
    a.residues = 3;
    b.draw(a, tb_checks);
    if (first_dry < 0 && b.top.o_rng_underflow) first_dry = i;
  }
  TB_CHECK(first_dry == 27, "underflow at draw %d, expected 27", first_dry);
  std::printf("all chunks rejected: RNG_UNDERFLOW raised at draw %d\n", first_dry);

  // The flag holds until the next reseed, which clears it.
  reject_all(b, false);
  TB_CHECK(b.top.o_rng_underflow, "underflow flag dropped before reseed");
  b.reseed(tb_checks);
  TB_CHECK(!b.top.o_rng_underflow, "underflow flag kept after reseed");
  for (int i = 0; i < 200; ++i) {
    Alloc a;
    a.residues = 3;
    b.draw(a, tb_checks);
  }

  // CBD PATH
  // A full buffer holds six draws of 18, so with every chunk rejected the seventh draw runs dry.
  b.reseed(tb_checks);
  TB_CHECK(b.model.cbd_buffer.size() == static_cast<size_t>(kCbdDepth),
           "CBD buffer not full after the fill");
  reject_all(b, true);
  int cbd_first_dry = -1;
  for (int i = 0; i < 20; ++i) {
    Alloc a;
    a.use[0] = true;
    a.use[3] = true;
    a.cbd_residues = true;
    b.draw(a, tb_checks);
    if (cbd_first_dry < 0 && b.top.o_rng_underflow) cbd_first_dry = i;
    b.draw(Alloc{}, tb_checks);
  }
  TB_CHECK(cbd_first_dry == 6, "CBD underflow at draw %d, expected 6", cbd_first_dry);
  TB_CHECK(b.model.cbd_buffer.empty(), "CBD buffer not empty after the underflow");
  std::printf("all CBD chunks rejected: RNG_UNDERFLOW raised at draw %d\n", cbd_first_dry);

  reject_all(b, false);
  TB_CHECK(b.top.o_rng_underflow, "underflow flag dropped before reseed");
  b.reseed(tb_checks);
  TB_CHECK(!b.top.o_rng_underflow, "underflow flag kept after reseed");
  for (int i = 0; i < 400; ++i) {
    Alloc a;
    a.cbd_residues = (i % 2) == 0;
    b.draw(a, tb_checks);
  }
  TB_CHECK(!b.top.o_rng_underflow, "CBD draws after the reseed ran dry");

  tb::plan_cases("rng_reject", {"residue_dry_boundary", "cbd_dry_boundary"});
  residue_dry_boundary(b);
  cbd_dry_boundary(b);

  b.top.final();
  return tb::finish("rng_reject", tb_checks);
}
