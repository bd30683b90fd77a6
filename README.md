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
  that forces the key bus from the next descriptor check and a timeout on the
  offer.
- Two unrolled Trivium instances reseeded per job, and a rejection sampler
  for residues (82 entries) and a CBD residue path (108 entries).
- Per-unit clock enables, so no flop outside `dhk_host` toggles while idle.
- Internal-fault stop: a command that reaches a busy unit, a draw from
  `dhk_rng` before a completed reseed, or a unit still busy after its
  scheduled window stops the job with no output and puts the engine in FATAL
  with STATUS.FAULT set. A soft reset returns every unit to idle.
- No K burst starts and no key-bus offer rises after an abort, a soft reset
  or FATAL has taken effect, and no s-hat or z byte stays in an engine buffer
  outside the keyslots once a stopped job has ended.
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

`make ci` runs lint, elaboration, the proofs, the mutants and the tests side by
side in one make, each stage logged to `build/ci/<stage>.log`. The logs are
printed once every stage has ended, the tests last, so the closing line is the
pass and fail count. A failed stage fails the run. Tests and proofs listed in
`dv/known_issues.txt` are reported but do not fail the run.

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every build in `rtl/filelists`, and a check that the committed microcode table equals its generator's output |
| `make elab` | Yosys elaboration: no unintended latch, loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs and SMT-LIB lemmas in `dv/formal`, each with its own time-out, longest first |
| `make mutants` | the mutant table in `dv/mutants` against the test that catches each row, and the deliberate test bugs of `dv/mutants/test_bugs.tsv`; a top-level row builds only its own model and reuses the testbench objects of the main build |
| `make test` | unit and top-level tests on fixed seeds, built with line, branch and cover-point coverage; the coverage report comes just before the closing pass and fail count |
| `make coverage` | the coverage report again from the counts of the last `make test` |
| `make seq-rom` | regenerates the sequencer microcode table from its generator |
| `make seq-enables` | prints the enabled cycles of every unit in one job of every program, from the microcode listing |
| `make seq-stop-bound` | prints the longest time from an abort to the ABORTED record of every program, and the longest stretch without a stopping point, from the microcode listing |
| `make synth DESIGN=<block>` | ORFS synthesis on ASAP7, timing at both corners, a summary by unit and the gadget instance check (not in CI) |
| `make pnr DESIGN=<block>` | the stock ORFS flow to a routed block with its checks (not in CI); blocks over 40,000 cells run unit by unit, as `doc/physical.rst` describes |
| `make gate-reset DESIGN=<block>` | the synthesized netlist from X in Icarus with the ASAP7 cell models; fails on any unknown control output bit after reset, and on a data bit that is unknown while its valid (`syn/gate_reset_pairs.txt`) is not low (not in CI) |
| `make gate-top` | the synthesized `dhk_top` netlist, flattened by Yosys to generic gates from the ASAP7 Liberty cell functions (clock gates from the platform's Verilog model), built by Verilator and run with the ports-only top-level test `top_gate` (IMPORT and DECAPS at ML-KEM-512) through the same harness (not in CI) |
| `make netlist-check DESIGN=<block>` | random-bit fan-out and share-domain query on the synthesized netlist (not in CI) |
| `make soak` | the random job mix on every seed of `dv/tests/cases/soak_seeds.txt`, `SOAK_JOBS` runs at a time, three by default (not in CI) |

Every top-level test links into one simulator, `build/top/sim`, which runs the test
named by `+test=NAME`. A top-level test reports each named case on its own line,
and a failing case passes CI only when `dv/known_issues.txt` lists it as
`test:case`.

Build outputs go to `build/`, or to the folder given by `BUILD=`.

## Release 1.0

Release 1.0 is not yet met. Every feature of the requirements is built and
runs in the top-level tests, no listed case shows data corruption, a hang or a
masking fault, and the tests, proofs, mutants, whole-engine synthesis, netlist
and gate-level runs pass on the sign-off commit e8d02c3. The port budgets of
`syn/constraint.sdc` add up to one cycle on every path between units, and
every unit and part meets them in synthesis. Layout is what is missing:
`make pnr` passes for every block but `dhk_rng_cbd`, which routes clean but
misses setup by 33.3 ps at the slow corner after two attempts (see the known
issues).

## Measured results

Every figure below comes from the sources of commit e8d02c3 (the commits after
it change `README.md` and `doc/` only) and names the make target that produced
it. The test, coverage, proof and mutant figures come from `.ci/run` on a clean
clone, with the memory model at 100 cycles of latency and the fixed seeds of
`dv/tests/cases/seeds.txt`. The figures of `make synth`, `make netlist-check`,
`make gate-reset` and `make gate-top` come from runs whose RTL equals that of
the sign-off commit. Each layout ran on the RTL of the sign-off commit and was
timed under its constraints. The physical notes give every figure.

| figure | target | result | measured by |
|---|---|---|---|
| ML-KEM-768 DECAPS, cycles from doorbell to interrupt | under 14,000 | 13,772 | `make test` (`top_decaps`) |
| ML-KEM-512 and -1024 DECAPS, cycles | | 9,953 and 18,654 | `make test` (`top_decaps`) |
| cycle spread across keys and valid or altered ciphertexts | zero | zero at every set | `make test` (`top_decaps`) |
| K against the model and OpenSSL, valid and one-bit-altered u and v | equal | equal | `make test` (`top_decaps`, `top_smoke`) |
| KEYGEN at 512, 768 and 1024, cycles, spread over five seeds | | 7,096, 9,949 and 14,008, zero spread | `make test` (`top_keygen`) |
| ENCAPS at 512, 768 and 1024, cycles (memory policy), spread over four ek and m | | 8,294, 11,418 and 15,547, zero spread | `make test` (`top_encaps`) |
| ek of KEYGEN against the model, imported by OpenSSL | equal | equal at every set | `make test` (`top_keygen`) |
| c and K of ENCAPS against the model, c decapsulated by OpenSSL | equal | equal at every set | `make test` (`top_encaps`) |
| ML-KEM-768 DECAPS, fresh bits loaded, counted at each consumer and by `dhk_rng` | under 3,000,000 | 2,797,088 (equal counts) | `make test` (`top_decaps`) |
| unit clock-enable cycles against the table of every program | equal | equal | `make test` (`top_enables`, `top_decaps`) |
| bit toggles outside `dhk_host` over 10,000 idle cycles | zero | zero | `make test` (`top_decaps`) |
| gadget instances under the fresh-draw rule (no operand change under a held draw, no nonzero b operand under gated fresh bits) in every top-level test | all | 281 of 281 HPC2 AND, 6 of 6 arithmetic multiply, 1 of 1 arithmetic refresh, 1 of 1 Boolean refresh; fires in no case outside the forced lost-beat windows of `top_unit_faults` | `make test` (every top-level test) |
| single-share chi-square (s-hat after refresh, m', CBD outputs, K shares) | below threshold at 0.001 overall | pass | `make test` (`top_shares`) |
| joint chi-square of every pair of shares (s-hat after refresh, m', CBD outputs, K shares) for two fixed secrets, and the two secrets against each other | below threshold at 0.001 overall | pass, 54 of 54 tests | `make test` (`top_share_pairs`) |
| fault matrix, resets, entropy and XOF errors, stops across every job, requests that meet on one resource | pass | pass: `top_faults` 134 of 134, `top_stops` 128 of 128, `top_meet` 36 of 36, `top_stop_edges` 17 of 17, `top_reset` 24 of 24, `top_entropy_errors` 20 of 20, `top_import_errors` 39 of 39, `top_replay` | `make test` (`top_faults`, `top_stops`, `top_meet`, `top_stop_edges`, `top_reset`, `top_entropy_errors`, `top_import_errors`, `top_replay`) |
| abort and soft reset in every cycle of the entropy load of ML-KEM-512 KEYGEN and around the entropy words of ENCAPS: records, no output, no entropy word after the stop, working state, slots, the same job again against the model | pass | pass, 366 cases | `make test` (`top_esstop`) |
| random job mix with interrupt service and KEYBUS_LOCK under traffic | pass | pass: 39 batches of `top_random` and 35 of `top_random_b` | `make test` (`top_random`, `top_random_b`) |
| random job mix on the 79 seeds of `dv/tests/cases/soak_seeds.txt` | pass | not run on the sign-off commit (listed) | `make soak` |
| abort and soft reset in every cycle from 12 before the first AWVALID of the K burst to that of the record, DECAPS and ENCAPS at every set: K whole exactly when its AWVALID came by the stop, records, IRQ_STATUS, slots | pass | pass, 1,456 cases | `make test` (`top_kstop`) |
| abort and soft reset in every cycle from 16 before the key-bus offer to the offer, DECAPS and ENCAPS at every set: no offer after the stop, the transfer in the cycle of the stop, records, IRQ_STATUS, slots | pass | pass, 218 cases | `make test` (`top_kbstop`) |
| internal fault in every cycle from 12 before the first AWVALID of the K burst to that of the record, DECAPS and ENCAPS at every set: FATAL with STATUS.FAULT, K whole exactly when its AWVALID came by the fault, recovery by soft reset | pass | pass, 729 cases | `make test` (`top_kfault`) |
| internal faults in the compute phase: a lost CBD lane beat, a lost store beat, lost lane beats under the last CBD run of DECAPS, ENCAPS and KEYGEN, draws before a completed reseed; no record or output, recovery by soft reset; write bursts at one beat a cycle | pass | pass, 8 of 8 cases | `make test` (`top_unit_faults`) |
| abort in the first cycle of the longest stretch without a stopping point, every program at every set, cycles to the ABORTED record | within the bound of the interface specification | within it at every program | `make test` (`top_stop_bound`) |
| statements of the interface specification checked from the ports alone (register access rules, EXOKAY and single-beat errors, unused descriptor fields, buffers and rings at the top of memory, FATAL and soft-reset registers, interrupt timing) | pass | pass: `top_spec` 38 of 38 | `make test` (`top_spec`) |
| further statements of the interface specification checked from the ports alone (register field widths, geometry in use, split writes, unused fields, port order of queued jobs, EK_MODULUS input reads, entropy errors and a slow source, register timing, latency per program, stops that meet stops, CTRL at the end of the sweep, interrupt clears around a record) | pass | pass: `top_spec_b` 24 of 24 | `make test` (`top_spec_b`) |
| rings of 32, 64 and 128 entries through several wraps, buffers that overlap in one job and across queued jobs, buffers at and past the top of memory at every set | pass | pass: `top_placement` 9 of 9 | `make test` (`top_placement`) |
| no s-hat or z word of an IMPORT in any register or RAM outside `dhk_keyslot` after the job, a ZEROIZE, a soft reset, and IMPORTs stopped by a read error, HASH_MISMATCH, an abort, a soft reset, FATAL or `i_rst_n` in the load and stream of both secret parts at every set | none found | none found, `top_scrub` 71 of 71 | `make test` (`top_scrub`) |
| lane gadgets and fresh bits a coefficient | at most 40 and 120 | 39 and 117 (decoder 38 and 114) | `make test` (`lane`, `pams`, `decode`) |
| masked Keccak-f, cycles and fresh bits a permutation | | 264 and 115,200 | `make test` (`mkeccak`) |
| NTT, inverse NTT and product, cycles | | 460, 460 and 273 | `make test` (`poly_engine`) |
| tests | all pass or listed | 3,670 passed, 0 failed, none listed | `make test` |
| line and branch coverage of `rtl/` | 90% | 99.9% of lines (1,815 of 1,817), 99.8% of branches (1,214 of 1,216) | `make test` |
| test-plan cover points hit | all | 113 of 113 | `make test` |
| lane and message decoding proofs | proved | proved in composed parts (`lane` tasks `compare`, `stages`, `decode`; lemmas `lane_error`, `lane_window`, `lane_interval`); the single end-to-end property is undecided in 900 s and kept in `dv/formal/long` | `make formal` |
| sequencer miter | | proved unbounded by k-induction | `make formal` (`seq_miter`) |
| unit miters of `dhk_dma`, `dhk_keyslot`, `dhk_poly`, `dhk_xof`, `dhk_rng` (two copies, shared port timing, free data in each, every valid, ready, done, busy, fault and error output equal) | | proved unbounded by k-induction at depth 4 | `make formal` (`*_miter`) |
| unit miters of `dhk_cbd`, `dhk_mkeccak`, `dhk_decode`, `dhk_pams` | | proved unbounded by k-induction at depth 2 | `make formal` (`*_miter`) |
| buffer wipe of `dhk_dma`: every word of s-hat, H(ek) and z loaded from memory zeroed by the wipe | proved | proved unbounded by k-induction at depth 3 | `make formal` (`dma_axi` task `wipe`) |
| engine handshakes independent of keys and ciphertexts | | composition of the unit miters and `seq_miter` through the top-level wiring, argued in the formal notes, not machine-checked; rests on named assumptions | `doc/formal.rst` |
| engine miter, two `dhk_top` copies with their own keys, ciphertexts, entropy and RAM contents | | bounded to depth 8 (the reset cycle and three cycles after it), pass; inside the reset sweep, so no job falls in the bound | `make formal` (`top_miter`) |
| `dhk_host` abort: every descriptor taken before an abort completes as ABORTED | proved | proved unbounded by k-induction at depth 4 | `make formal` (`host_abort` task `wrap`) |
| all proofs of `make formal` | proved | 34 of 34 proved (every task and lemma) | `make formal` |
| mutants of 30 drawn | at most 2 waived | 27 killed (M24 proved equivalent by eqy), 2 waived as equivalent (M17, M18), 0 survived, 0 unusable; deliberate test bugs 8 of 8 caught | `make mutants` |
| `.ci/run` on eight cores | 30 minutes | 14 minutes 6 s on a clean clone with an empty HOME, with two layouts running on the machine; the mutant stage took 1,220 CPU-s and the top-level test runs 1,232 CPU-s | `.ci/run` (`make ci`) |
| setup slack at the slow corner, 400 MHz, before placement | no negative | `dhk_top` +55.0 ps; every unit and part alone positive under its port budgets | `make synth DESIGN=<block>` |
| hold slack at the fast corner, before placement | | `dhk_top` +1.5 ps | `make synth DESIGN=dhk_top` |
| `i_rst_n` into the ten clock-gate test enables and the 797 output bits it masks, before placement | no negative | `dhk_top` setup +304.7 ps at WC, hold +12.2 ps at BC | `make synth DESIGN=dhk_top` |
| whole engine, cells, area and macros | | 394,933 cells, 69,629 µm², 46 macros | `make synth DESIGN=dhk_top` |
| gadget instances kept through synthesis | equal to the RTL | equal (281 HPC2 AND, 1 arithmetic refresh, 6 arithmetic multiply, 1 Boolean refresh, 12 share gates) | `make synth DESIGN=dhk_top` |
| netlist query on `dhk_top`: random-bit fan-out (A), output-share cones (B), share cones of every cell (C), gadget count (D) | pass | pass (1,159 random bits, 289 gadgets, 9 unmask gates); each check fails on a netlist copy with a fault aimed at it | `make netlist-check DESIGN=dhk_top` |
| netlist query per unit | pass | pass on `dhk_keyslot`, `dhk_cbd`, `dhk_mkeccak`, `dhk_decode`, `dhk_pams`; `dhk_poly` passes B to D; `dhk_rng`, `dhk_xof`, `dhk_seq`, `dhk_host` and `dhk_dma` have nothing to check (listed) | `make netlist-check` |
| layout under the port budgets of the sign-off commit: unrouted nets, router DRC, setup and hold WNS at WC and BC | routed, no DRC, no negative slack, every block | pass for `dhk_host` (0, 0, setup +105.2 and +329.9 ps, hold +58.9 and +34.0 ps); `dhk_dma` (0, 0, setup +104.5 and +296.0 ps, hold +47.1 and +30.4 ps); `dhk_mkeccak_share` (0, 0, setup +474.8 and +787.1 ps, hold +86.7 and +30.5 ps); `dhk_poly_engine` (0, 0, setup +150.3 and +845.8 ps, hold +44.7 and +24.5 ps); `dhk_pams` (0, 0, setup +386.2 and +656.7 ps, hold +36.3 and +24.1 ps); `dhk_decode` (0, 0, setup +399.8 and +724.5 ps, hold +37.4 and +25.3 ps); `dhk_cbd` (0, 0, setup +163.8 and +559.7 ps, hold +42.1 and +27.9 ps); `dhk_xof` (0, 0, setup +292.6 and +480.9 ps, hold +40.4 and +6.8 ps); `dhk_rng_consumer` (0, 0, setup +280.2 and +634.6 ps, hold +80.4 and +34.8 ps); `dhk_seq` (0, 0, setup +15.1 and +50.4 ps, hold +43.1 and +26.0 ps); `dhk_keyslot` (0, 0, setup +63.1 and +275.7 ps, hold +53.0 and +20.6 ps); `dhk_rng_residue` (0, 0, setup +5.2 and +373.1 ps, hold +44.8 and +34.3 ps); `dhk_trivium` (0, 0, setup +23.2 and +366.1 ps, hold +50.0 and +34.7 ps, laid out under an output budget 50 ps looser and timed under the sign-off one; a second layout under the sign-off budget misses setup by 30.4 ps) | `make pnr DESIGN=<block>` |
| layout of `dhk_rng_cbd` | as above | not met after two attempts: at 25 % utilization 0, 0, setup -33.3 and +398.1 ps, hold +49.1 and +35.3 ps; at 40 % detailed routing did not finish (listed) | `make pnr DESIGN=dhk_rng_cbd` |
| control outputs known after reset from X, data outputs known or under a low valid | every block | every unit and `dhk_top` on the synthesized netlist, and `dhk_dma` and `dhk_xof` on the routed netlist | `make gate-reset` |
| top-level test on the synthesized netlist | K equal to the model | equal (694 checks, 13,786 cycles) | `make gate-top` |

Probing security was not measured. It rests on HPC2 PINI composition, the
fresh-draw rule asserted at every gadget, and the structural netlist check
(`make netlist-check`).

## Known issues

Open items are listed in [doc/known_issues.rst](doc/known_issues.rst).
