Known issues
============

Each item names a feature not yet built, a target not met or not measured, a
test case that fails on the design as it stands, or a weakness found by review
or by an assertion. Failing cases stay in the suite and are listed one per line
as ``test:case`` in ``dv/known_issues.txt``, which keeps them from failing CI.

Failing cases and proofs
------------------------

* ``top_enables:keygen_512``, ``keygen_768`` and ``keygen_1024``: in KEYGEN the
  ``dhk_keyslot`` clock is enabled k cycles fewer than the enable table of the
  architecture notes gives (1,090 against 1,092 at ML-KEM-512). Each FILL_S and
  FILL_T holds the unit for 264 cycles up to its load-done, one cycle less
  than the generator's figure for one of the two fills. Every other unit and
  program matches the table exactly.
* ``top_random:seed1_batch30``: the held-draw assertions of ``dhk_cbd``
  (``a_held_draw_second``, ``a_fresh_residues_second``) fire 532 times in this
  batch of the random job mix, which aborts jobs in mid-compute. Under a
  transition model a held residue meeting a new conversion operand shows a
  share's change in another domain. The cause has not been traced yet, and
  the other top-level tests do not fire these assertions.
* ``formal/host_abort`` task ``wrap``: the abc pdr proof that every descriptor
  taken before an abort completes as ABORTED does not finish within its 240 s
  limit. The bounded task ``run`` passes.
* The end-to-end lane property (``dv/formal/long/lane_full.sby``) does not
  finish within 900 s and is kept outside ``make formal``. The claim rests on
  the composed lane proofs that ``make formal`` runs (formal notes, comparison
  lane).
* The whole-engine miter (``dv/formal/long/top_miter_full.sby``) reaches depth
  8 (four cycles after reset) in 11 minutes and is kept outside ``make
  formal``. The cut miter in ``make formal`` reaches the same depth. Both stop
  inside the reset sweep, so no job falls within the bound. The independence
  of every handshake from keys and ciphertexts during a job rests on the
  unbounded ``seq_miter`` proof, which takes the unit events as equal in both
  copies, and on the zero cycle spread that the top-level tests measure.
* ``gate_reset:dhk_host`` (``make gate-reset``, outside CI): ``o_job`` and the
  tag, slot and opcode fields of ``o_comp_req_data`` come from job queue
  entries without reset, so they are unknown after reset from X while their
  valids are low. Every control output of ``dhk_host`` is known.

Targets and measurements
------------------------

* ML-KEM-768 DECAPS meets the 14,000-cycle target with about 230 cycles to
  spare. Any schedule change must be measured again with ``make test``.
* ``make pnr`` passes for ``dhk_host`` only. One share engine of ``dhk_poly``
  reached detailed routing with 4,100 violations after the first iteration.
  Layout of every other block, and the top-level test on a synthesized netlist,
  have not been run.
* ``make synth DESIGN=dhk_top`` meets 400 MHz before placement (ideal clocks,
  no wire load). The netlist it was measured on predates the fresh-bit gating
  of ``dhk_mkeccak`` and ``dhk_cbd``, which adds AND gates only.
* The netlist query (``make netlist-check``) passes per unit on ``dhk_poly``,
  ``dhk_keyslot``, ``dhk_cbd``, ``dhk_mkeccak`` and ``dhk_decode``. On
  ``dhk_top`` checks A and B pass, and checks C and D did not finish within
  the run, so the whole-engine query has not passed.
* Three cover points of the test plan are not hit and are listed as
  ``cover:NAME`` in ``dv/known_issues.txt``: both 16-bit ring counts stepping
  from 0xFFFF to 0 with jobs running (``c_comp_count_wrap``,
  ``c_desc_count_wrap``), which takes 65,536 jobs, and a doorbell in the first
  cycle after ``i_rst_n`` rises (``c_doorbell_after_reset``).
* Of the 30 mutant rows, 19 are control lines and 11 datapath lines, because
  each unit's draw rounds its control share up.

Design weaknesses
-----------------

* Transitions in the comparison lanes. Assertions written in the style of the
  ``dhk_mkeccak`` and ``dhk_cbd`` ones (a held fresh-bit draw must never meet a
  change of a gadget's operand) fire in the lane gadgets of ``dhk_decode`` and
  ``dhk_pams`` and in the match-flag gadget of ``dhk_pams``, including while
  the lane is idle and its operands still change. Under a transition model a
  held draw meeting a new operand shows one share's change in another
  domain's register. A fix that gates the lane gadgets while the lane is empty
  removes the ``dhk_pams`` lane cases, but the decode lane needs gating per
  coefficient and the match flag needs its running value held outside its
  draw windows. Neither the assertions nor the fix are in the product yet.
* The Boolean-to-arithmetic conversion of ``dhk_cbd`` and the gadget
  ``dhk_mul_arith`` are our own construction. Their second-order argument
  (architecture notes, probing arguments) was made by hand over pairs of
  glitch-extended probes and has not been checked with a leakage tool or
  against a published proof. Of the transition effects it covers only a held
  residue meeting an operand change, which ``dhk_cbd`` gates out and asserts.
* The message conversion takes 18 residues a bit although it uses six, and the
  key selection of ``dhk_pams`` draws 936 bits against 768 in the original
  budget. The decapsulation total stays under 3,000,000.
* A stop on error waits for the next step with no open stream pair, which
  during decryption can be up to the end of J, about 2,500 cycles.
* STATUS.SLOT_VALID of an IMPORT or KEYGEN target can read 1 between the end
  of the output phase and the completion record, because the job commits only
  with an OK record. The interface specification states this, and software
  must judge the slot by the record.
* The XOF_LIMIT path is reached only by a test build with a lowered acceptance
  bound (parameter ``ACCEPT_BOUND``), and RNG_UNDERFLOW only by a test build
  that rejects every chunk (define ``DHK_RNG_TEST_REJECT``). Both hooks default
  to the product behaviour.
* Two equivalent mutants (M17, M18) are waived with a written reason, because
  their equivalence proofs did not finish in time. M24 is proved equivalent
  with eqy.
