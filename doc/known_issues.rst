Known issues
============

Each line names a feature not yet built, a target not met or not measured, a
test that fails on the design as it stands, or a weakness found by review. The
failing tests stay in the suite and are listed by name in
``dv/known_issues.txt``, which keeps them from failing CI.

Failing tests and proofs
------------------------

* ``top_decaps`` compares each unit's enabled cycles with a table that predates
  the rescheduled microcode, and it has a check that fails on purpose because
  u-hat, r-hat and the per-coefficient lane results are not visible at a named
  boundary (they stay inside the polynomial banks and ``dhk_pams``). K, the
  latency and the fresh-bit figures in that test pass.
* ``formal/host_abort`` task ``wrap``: the abc pdr proof that every descriptor
  taken before an abort completes as ABORTED does not finish within its 240 s
  limit. The bounded task ``run`` passes.
* The end-to-end lane property (``dv/formal/long/lane_full.sby``) does not finish
  within its 900 s limit and is kept outside ``make formal``. The claim rests on the
  composed lane proofs in ``make formal`` (doc/formal.rst, comparison lane).

Targets and measurements
------------------------

* ML-KEM-768 DECAPS meets the 14,000-cycle target with about 230 cycles to
  spare. Any schedule change must be measured again with ``make test``.
* Line and branch coverage (``make coverage``) is not built, so the 90 % figure
  is not measured.
* No layout has finished. One share engine of ``dhk_poly`` reached detailed
  routing with 2,800 violations left. ``make pnr`` has not passed for any
  block, and the gate-level simulation from X in Icarus has not been run.
* ``make synth`` has been run for ``dhk_poly``, ``dhk_keyslot`` and
  ``dhk_host`` only, not for the whole design.
* The netlist query (``make netlist-check``) has been run per unit on
  ``dhk_poly``, ``dhk_keyslot``, ``dhk_cbd``, ``dhk_mkeccak``, ``dhk_pams``
  and ``dhk_decode``. On ``dhk_top`` checks A and B passed and checks C and D
  did not finish within the run, so the whole-engine query has not passed.
* Of the 30 mutant rows, 19 are control lines and 11 datapath lines, because
  each unit's draw rounds its control share up.

Design weaknesses
-----------------

* The Boolean-to-arithmetic conversion of ``dhk_cbd`` and the gadget
  ``dhk_mul_arith`` are our own construction. Their second-order argument
  (architecture notes, probing arguments) was made by hand over pairs of
  glitch-extended probes and has not been checked with a leakage tool or
  against a published proof. Of the transition effects it covers only a held
  residue meeting an operand change, which ``dhk_cbd`` gates out and asserts.
* The message conversion takes 18 residues a bit although it uses six, and the
  key selection of ``dhk_pams`` draws 936 bits against 768 in the original
  budget. The decapsulation total stays under 3,000,000.
* Three rules live in ``rtl/top`` glue rather than in ``dhk_seq``: the
  ``dhk_rng`` clock is held open in allocation cycles, the ``dhk_keyslot``
  clock is held one cycle longer after word reads and opened on every K beat.
  The enable counts of ``dhk_seq`` therefore understate those two units.
* ``dhk_top`` still passes ``i_es_error`` through a two-flop synchronizer, so
  an error reaches ``dhk_rng`` two cycles late and a word can still be taken
  in those cycles. The interface specification makes the port synchronous
  with no word taken in the cycle of an error, and ``dhk_rng`` follows it
  (unit test ``rng``). The synchronizer has to go for the engine to follow it.
* The IMPORT program of ``dhk_seq`` issues KS_IMPORT after the first load and
  the reseed, so STATUS.SLOT_VALID of the target reads 1 until then, where the
  interface specification clears it as the load phase starts. A failure in
  that window still leaves the slot zeroized and empty, because the clear
  program's KS_DISCARD zeroizes the named slot with or without a load open.
  ``dhk_keyslot`` accepts KS_IMPORT after a KS_OPEN of the same slot, so a
  KS_OPEN at the start of the IMPORT program, as KEYGEN has, would close the
  gap.
* The clock enable of ``dhk_keyslot`` (the ``dhk_seq`` enable widened by
  ``dhk_top_keyslot_enable``) does not include the abort pulse ``o_ks_abort``.
  An abort that arrives while the keyslot clock is gated is never seen by the
  unit, so the slots of its zeroize mask keep their keys. A DECAPS aborted at
  steps of 450 cycles with a mask, in a probe outside the suite, had the
  masked slot zeroized only where the keyslot happened to be clocked.
  ``top_host`` aborts while the keyslot is clocked, so it does not show this.
* A stop on error waits for the next step with no open stream pair, which
  during decryption can be up to the end of J, about 2,500 cycles.
* The XOF_LIMIT path is reached only by a test build with a lowered acceptance
  bound (parameter ``ACCEPT_BOUND``), and RNG_UNDERFLOW only by a test build
  that rejects every chunk (define ``DHK_RNG_TEST_REJECT``). Both hooks default
  to the product behaviour.
* Two equivalent mutants (M17, M18) are waived with a written reason, because
  their equivalence proofs did not finish in time. M24 is proved equivalent
  with eqy.
