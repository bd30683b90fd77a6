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
* ``top_import_errors`` stops at the ``dhk_keyslot_public`` assertion
  ``a_coef_canonical`` when a dk carries an ek coefficient at or above q,
  because the coefficient reaches the public store before EK_MODULUS ends the
  job. With the stop lifted, an IMPORT ended by DMA_READ or ES_FAILURE leaves
  its target slot valid, which breaks the rule of review row R3.
* ``top_host`` stops at the ``dhk_poly`` assertion ``a_stream_on_time`` in its
  abort section. The abort bookkeeping bugs it first found in ``dhk_host``
  (a job accepted after an abort, and the retire distance not wrapping) are
  fixed, and the bounded task ``run`` of ``host_abort.sby`` passes.
* ``top_keybus`` finds KEYGEN drawing each seed as its own share-grouped run
  of entropy words, as ``dhk_seq`` does, where the interface specification
  groups d and z together, so the ek of KEYGEN differs from the model's for
  the same entropy words.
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
  against a published proof. It does not cover transitions.
* The message conversion takes 18 residues a bit although it uses six, and the
  key selection of ``dhk_pams`` draws 936 bits against 768 in the original
  budget. The decapsulation total stays under 3,000,000.
* Three rules live in ``rtl/top`` glue rather than in ``dhk_seq``: the
  ``dhk_rng`` clock is held open in allocation cycles, the ``dhk_keyslot``
  clock is held one cycle longer after word reads and opened on every K beat.
  The enable counts of ``dhk_seq`` therefore understate those two units.
* ``i_es_error`` passes a two-flop synchronizer, so an error is seen two
  cycles late and a word can still be taken in those cycles, where the
  interface specification says no word is taken in the cycle of an error.
* A stop on error waits for the next step with no open stream pair, which
  during decryption can be up to the end of J, about 2,500 cycles.
* Software must change DESC_BASE, DESC_SIZE, COMP_BASE and COMP_SIZE only with
  both rings drained. The formal proof of ``dhk_host`` assumes this, and the
  interface specification does not yet state it.
* The XOF_LIMIT path is reached only by a test build with a lowered acceptance
  bound (parameter ``ACCEPT_BOUND``), and RNG_UNDERFLOW only by a test build
  that rejects every chunk (define ``DHK_RNG_TEST_REJECT``). Both hooks default
  to the product behaviour.
* Two equivalent mutants (M17, M18) are waived with a written reason, because
  their equivalence proofs did not finish in time. M24 is proved equivalent
  with eqy.
