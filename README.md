# dahab-kem

dahab-kem is a second-order masked ML-KEM engine (FIPS 203) in SystemVerilog. It
runs key generation, encapsulation and decapsulation for ML-KEM-512, -768 and
-1024, chosen per job, and keeps every secret in three shares from the moment it
enters the engine until the shared secret leaves it. Software drives it through
descriptor and completion rings in memory, and four resident keyslots hold
long-term keys. The whole engine runs from one clock, targeted at 400 MHz on
ASAP7, with one synchronous active-low reset.

```
   AXI4-Lite, 32-bit                                                o_irq
         |                                                            ^
 +-------v------------------------------------------------------------+--------+
 |                                  dhk_host                                   |
 +-------+----------------------------------------------+----------------------+
         | jobs, clock enable                           | ring traffic, enable
 +-------v-------+                              +-------v-------+
 |    dhk_seq    |----------- commands -------->|    dhk_dma    |<==> AXI4 manager,
 +-------+-------+                              +-------+-------+     128-bit
         | commands, clock enables,                     | u, v, c, ek, dk, K
         | randomness allocation                        |
 +-------v----------------------------------------------v----------------------+
 |               coefficient and share streams, valid and no ready             |
 +---+---------+---------+---------+---------+---------+---------+---------+---+
     |         |         |         |         |         |         |         |
 +---+---+ +---+---+ +---+---+ +---+---+ +---+---+ +---+---+ +---+---+ +---+---+
 |  rng  | |  xof  | |mkeccak| |  cbd  | | poly  | |decode | | pams  | |keyslot|
 +---^---+ +-------+ +-------+ +-------+ +-------+ +-------+ +-------+ +---+---+
     |                                                                     |
 entropy source                                                         key bus
```

Every unit is named `dhk_<unit>`. `dhk_rng` feeds fresh bits and residues mod q
to the masked units, and `dhk_seq` schedules every stream between units by
cycle count.

## Features

- ML-KEM-512, -768 and -1024 KEYGEN, ENCAPS, DECAPS, plus IMPORT of a dk and
  ZEROIZE of a keyslot.
- Three-share masking: arithmetic shares mod q for polynomials, Boolean shares
  for Keccak, seeds, the message and K, HPC2 AND gadgets kept as their own
  modules.
- Re-encryption check kept masked from end to end through a 14-bit switching
  lane at one coefficient a cycle (39 gadgets, 117 fresh bits a coefficient).
- A fixed compute-phase length per program, with no branch on data.
- Four keyslots with refresh after every use, an eight-entry job queue, and a
  completion ring whose room is reserved before each descriptor fetch.
- K delivered to memory or as three Boolean shares on a key bus, with a lock
  that forces the key bus and a timeout on the offer.
- Two unrolled Trivium instances reseeded per job, and a rejection sampler
  for residues (82 entries) and a CBD residue path (108 entries).
- Per-unit clock enables, so no flop outside `dhk_host` toggles while idle.
- AXI4-Lite registers, AXI4 128-bit manager with eight reads in flight.

The register map, formats and behaviour at the ports are in
[doc/interface.rst](doc/interface.rst), and the C register header is
[sw/include/dhk_regs.h](sw/include/dhk_regs.h). The design notes are in
[doc/architecture.rst](doc/architecture.rst), the verification plan in
[doc/test_plan.rst](doc/test_plan.rst), and the review of the architecture in
[doc/design_review.rst](doc/design_review.rst).

## Security

Probing security rests on HPC2 PINI composition and on structural checks of the
synthesized netlist (each random bit drives one gadget, and shares meet only at
the listed unmask points). It was not verified with the leakage tools used in
the reference documents.

## Building and testing

The flow needs Verilator 5, slang, Yosys with `read_slang`, SymbiYosys, g++ and
the OpenSSL 3.5 development files (ML-KEM through EVP_PKEY).

```
make -j8 ci
```

`make ci` runs lint, elaboration, the proofs and the mutants, then the tests,
whose closing line gives the pass and fail count. Tests and proofs listed in
`dv/known_issues.txt` are reported but do not fail the run.

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every build in `rtl/filelists` |
| `make test` | unit and top-level tests on fixed seeds, with the closing pass and fail count |
| `make seq-rom` | regenerates the sequencer microcode table from its generator (lint fails while the committed table differs) |
| `make seq-enables` | prints the enabled cycles of every unit in one job of every program, from the microcode listing |
| `make elab` | Yosys elaboration: no unintended latch, loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs in `dv/formal` |
| `make mutants` | the mutant table in `dv/mutants` against the test that catches each row |
| `make synth DESIGN=<block>` | ORFS synthesis on ASAP7 and a timing report at both corners (not in CI) |
| `make pnr DESIGN=<block>` | the stock ORFS flow to a routed block with its checks (not in CI); blocks over 40,000 cells run unit by unit, as `doc/physical.rst` describes |
| `make netlist-check DESIGN=<block>` | random-bit fan-out and share-domain query on the synthesized netlist (not in CI) |

Build outputs go to `build/`, or to the folder given by `BUILD=`.

## Measured results

Each figure names the make target whose run produced it. Test figures come from
the fixed seeds in `dv/tests/cases/seeds.txt`, with the memory model at 100
cycles of latency.

| figure | target | result | measured by |
|---|---|---|---|
| ML-KEM-768 DECAPS, cycles from doorbell to interrupt | under 14,000 | 13,772 | `make test` (`top_decaps`) |
| ML-KEM-512 and -1024 DECAPS, cycles | | 9,953 and 18,654 | `make test` (`top_decaps`) |
| cycle spread across keys and valid or altered ciphertexts | zero | zero at every set | `make test` (`top_decaps`) |
| K against the model, valid and one-bit-altered u and v | equal | equal | `make test` (`top_decaps`, `top_smoke`) |
| ML-KEM-768 IMPORT, cycles | | 2,493 | `make test` (`top_smoke`) |
| ML-KEM-768 DECAPS, fresh bits loaded | under 3,000,000 | 2,794,124 | `make test` (`top_decaps`) |
| ML-KEM-768 DECAPS, keystream bits generated | | 3,103,168 | `make test` (`top_decaps`) |
| unit clock-enable cycles against each program's figure | equal | not equal, see known issues | `make test` (`top_decaps`) |
| bit toggles outside `dhk_host` over 10,000 idle cycles | zero | zero | `make test` (`top_decaps`) |
| lane gadgets and fresh bits a coefficient | at most 40 and 120 | 39 and 117 (decoder 38 and 114) | `make test` (`lane`, `pams`, `decode`) |
| masked Keccak-f, cycles and fresh bits a permutation | | 264 and 115,200 | `make test` (`mkeccak`) |
| NTT, inverse NTT and product, cycles | | 460, 460 and 273 | `make test` (`poly_engine`) |
| sequencer miter | | proved unbounded by k-induction (task `prove`), and bounded to depth 24 (task `bmc`), both pass | `make formal` (`seq_miter`) |
| lane proof, all widths and message decoding | proved | masked compare stage proved, full property undecided | `make formal` (`lane`) |
| line and branch coverage | 90% | not measured | |
| mutants of 30 drawn | at most 2 waived | 27 killed, 1 proved equivalent, 2 waived | `make mutants` |
| setup slack at the slow corner, 400 MHz | no negative | dhk_poly +688.8 ps, dhk_keyslot +228.1 ps, dhk_host +260.0 ps | `make synth` |
| layout | routed, no DRC, no negative slack | not finished for any block | `make pnr` |

Probing security was not measured. It rests on HPC2 PINI composition and the
structural netlist check (`make netlist-check`), which passes per unit on
`dhk_poly`, `dhk_keyslot`, `dhk_cbd`, `dhk_mkeccak`, `dhk_pams` and
`dhk_decode`.

## Known issues

Open items are listed in [doc/known_issues.rst](doc/known_issues.rst).
