Known issues
============

Each item names a feature not yet built, a target not met or not measured, a
test case that fails on the design as it stands, or a weakness found by review
or by an assertion. Failing cases stay in the suite and are listed one per line
as ``test:case`` in ``dv/known_issues.txt``, which keeps them from failing CI.

Release 1.0 is not yet met, because ``dhk_rng_cbd`` has no passing layout
(targets and measurements below). No listed case shows data corruption, a
hang or a masking fault.

Failing cases and proofs
------------------------

* ``netlist_check:dhk_rng``, ``netlist_check:dhk_xof``,
  ``netlist_check:dhk_seq``, ``netlist_check:dhk_host`` and
  ``netlist_check:dhk_dma`` (make netlist-check, outside CI): none of these
  blocks has a shared input port, a random input or a gadget, so every check
  has nothing to look at and fails rather than pass vacuously. The seed shares
  of ``dhk_rng`` are kept apart by schedule, which a structural check cannot
  show. ``netlist_check:dhk_poly`` fails check A for the same
  reason (no random input). Its checks B, C and D pass.

Targets and measurements
------------------------

* make pnr passes under the port budgets of the sign-off commit for
  ``dhk_host``, ``dhk_dma``, ``dhk_mkeccak_share``, ``dhk_poly_engine``,
  ``dhk_pams``, ``dhk_decode``, ``dhk_cbd``, ``dhk_xof``, ``dhk_seq``,
  ``dhk_keyslot``, ``dhk_rng_consumer``, ``dhk_rng_residue`` and
  ``dhk_trivium``. The routed ``dhk_trivium`` was laid out while its
  ``o_stream`` entry was 1,350 ps and meets the sign-off entry of 1,300 ps
  with +23.2 ps. A second layout under the sign-off entry misses setup at the
  slow corner by 30.4 ps on the same keystream outputs, so the block closes
  on this budget only with a margin of a few tens of picoseconds from run to
  run.
* ``dhk_rng_cbd`` misses layout after two attempts. At 40 % utilization its
  detailed routing left 31,581 violations after the first pass and did not
  finish. At 25 % and a placement density of 0.45 (its setting in
  ``syn/config.mk``) it routes clean after global routing needed extra
  iterations to remove overflow, and misses setup at the slow corner by
  33.3 ps (TNS -2,130.8 ps) from ``i_draw`` into the CBD buffer, its best
  figure. Hold is +49.1 and +35.3 ps. Every entry of its 108-entry buffer can
  be written from every ranked chunk, so the write crossbar, not the cell
  area, sets the wiring. A buffer written at fewer places (for example a ring
  of whole chunk groups) would be the RTL fix, and it is not made. ``dhk_rng`` (94,908 cells) and ``dhk_mkeccak`` (86,765
  cells) are past 40,000 cells and are laid out in parts. About 24,000 cells
  of ``dhk_rng`` glue lie outside the parts and are timed by synthesis only,
  and the glue of ``rtl/top`` is timed by the synthesis of ``dhk_top`` only.
* The thinnest budget splits are ``dhk_rng_residue`` (+5.2 ps in layout,
  ``i_chunks`` into the buffer), ``dhk_seq`` (+15.1 ps in layout, the request
  of ``dhk_mkeccak`` into bit 7 of the allocation) and ``dhk_mkeccak``
  (+16.9 ps before placement, its request register to the port). The
  descriptor handshake from ``dhk_host`` through ``dhk_dma`` and back keeps
  about +220 ps at each of its three ends, and the drain stop through the busy
  of ``dhk_keyslot`` about +246 ps, both with 250 ps of wiring on each hop.
* ``dhk_keyslot`` needs 17.2 GB in detailed routing, so on a machine of 23 GB
  only a small layout can run beside it.
* Synthesis maps cells without a delay target. The flow reads the clock period
  from the SDC by a text match, which finds the variable name rather than
  2,500, so ABC gets no target. This holds for every block and for every
  figure above.
* make soak was not run on the sign-off commit. The random job mix runs in
  make test on its fixed seeds (``top_random`` and ``top_random_b``).
* make gate-top runs the netlist without delays and runs ``top_gate`` only. It
  was not run on a routed netlist.
* The claim that every handshake is independent of keys and ciphertexts is a
  composition on paper (formal notes) of the unit miters and ``seq_miter``, not
  a proof of ``dhk_top``. It assumes that both engines reach the same H(ek),
  ek modulus and XOF_LIMIT verdicts and, with their own entropy, the same
  residue-underflow outcome. It also assumes that memory answers only issued
  AXI requests, and that every ``dhk_host`` register reaching an output is
  reset. The whole-engine miter reaches depth 8, inside the reset sweep.
* The alignment of each lane gadget's gate with its coefficient inside
  ``dhk_lane_core`` is checked in simulation by the held-draw assertions, not
  by the lane proofs, which tie the gates open.
* Of the 30 mutant rows, 19 are control lines and 11 datapath lines, because
  each unit's draw rounds its control share up.

Design weaknesses
-----------------

* The fresh-draw rule cannot tell a draw whose bits are all zero from a
  gadget whose fresh bits are gated off, so it does not check such a draw (one
  draw in eight for an HPC2 gadget). The held-draw assertions of the lanes have
  the same blind spot for a forced-zero gadget whose slice of the draw is zero.
  A refresh run under a cleared ``dhk_rng`` (zero fresh bits) is one such case,
  which the rule would not report.
* The Boolean-to-arithmetic conversion of ``dhk_cbd`` and the gadget
  ``dhk_mul_arith`` are our own construction. Their second-order argument
  (architecture notes, probing arguments) was made by hand over pairs of
  glitch-extended probes and has not been checked with a leakage tool or
  against a published proof.
* After a residue underflow, ``dhk_cbd`` converts zeros for the rest of its run
  and its output is discarded. ``o_rng_underflow``, and with it an
  RNG_UNDERFLOW record, depends on the entropy through the accept pattern of
  the rejection sampler, which the ``dhk_rng`` miter takes as a named
  assumption. The buffer depth makes an underflow less likely than 2^-64 a job
  with a working entropy source.
* ``o_rng_abort`` follows control requests and internal faults only. A job
  that stops on an error while the entropy source stalls in its reseed (a read
  error on the load beside it, for example) drains only once the source
  delivers again or reports an error, or software aborts the job. A job
  without the error waits on the stalled source in the same way, so this is
  not a hang of the engine, but the error record comes late.
* The message conversion takes 18 residues a bit although it uses six, and the
  key selection of ``dhk_pams`` draws 936 bits where 768 would do. The ``dhk_pams`` row windows also start 5 cycles before and end 2
  cycles after the gadgets need them. The decapsulation total stays under
  3,000,000.
* No assertion checks that a bank slot of ``dhk_poly`` is never written while
  its value is still to be read by a later command of the program. The slot
  map of every program is fixed by the sequencer generator, and a slot
  overwritten while live would change K or c, which ``top_decaps``,
  ``top_encaps`` and ``top_keygen`` compare with the model at every set. The
  ``dhk_poly`` assertion covers only the two channels within one command.
* STATUS.SLOT_VALID of an IMPORT or KEYGEN target can read 1 between the end
  of the output phase and the completion record, because the job commits only
  with an OK record. The interface specification states this, and software
  must judge the slot by the record.
* A DECAPS whose residues run dry inside an s-hat pass leaves its slot
  zeroized and empty, because the pass has zeroed words that it must not
  write back unrefreshed. Software must import the key again. With a working
  entropy source this is less likely than 2^-64 a job, as for any underflow.
* The RAM wrappers hold the last word read (``held_r`` of ``dhk_ram_1p`` and
  ``dhk_ram_1r1w``) until the next read. Neither the end of a command nor the
  reset sweep clears it in the share banks, so one share word of the last
  sharing read stays in each bank after a job. Each bank holds one share
  domain, so the register never meets another share of the same value. The
  ``dhk_dma`` buffer, which holds unmasked dk bytes, ends every wipe with a
  read of a zeroed word.
* A lost stream beat is reported only where a unit is left busy past its
  scheduled window or drops a later command. The lanes of ``dhk_pams`` and
  ``dhk_decode`` are pipelines without a coefficient count, so a beat lost
  on their inputs is not detected and can change the result silently. A
  ``dhk_mkeccak``, ``dhk_xof`` or ``dhk_cbd`` command that ends exactly one
  cycle late is not reported either, and a short DMA_PACK is caught only when
  the next ``dhk_dma`` command is dropped. Fault detection is later work of
  the requirements.
* Between a lost beat and the stop of its job, a unit that has fallen behind
  its schedule works under draws meant for other coefficients, so the
  fresh-draw rule and the stream assertions fire (529 firings in
  ``top_unit_faults:cbd_slip``, which that case counts apart from its
  checks). The masking of the coefficients in that window rests on fewer
  fresh bits than the HPC2 argument assumes.
* When a FILL_T, FILL_RHO or FILL_HEK is dropped because another public load
  of ``dhk_keyslot`` is open, its beats can be taken by that load. Only public
  data of a job that is already failing is affected.
* After a fault the waits of the job end at once, so later steps before the
  next barrier can still issue commands to a unit that is running, which
  drops them and reports the fault again.
* ``dma_miter_sva`` runs an FMT_DECODE_CHECK stream only where its model of
  the buffer decides that both copies reach the same EK_MODULUS verdict, so
  a checked stream over free read data or over words packed in another
  format is never run in it. It passes on its committed seed and on seeds 1
  to 400.
* The ``wipe`` task of ``dma_axi`` proves that the buffer wipe clears every
  word of s-hat and of H(ek) and z loaded from memory, but without STREAM and
  PACK, so the scrub of a secret stream is checked in simulation and by the
  miter only. The ``bmc`` and ``cover`` tasks still cut the wipe state free.
* ``top_kfault`` raises the internal fault by forcing the OR of the unit
  faults at the input of ``dhk_seq`` for one cycle, because no unit can be
  made to drop a command during the K burst. The path from a unit's own
  ``o_fault`` through that OR is exercised by ``top_unit_faults`` in the
  compute phase only. Its sweeps run under the memory policy, with every
  ready of the memory model held high, and the DECAPS after the soft reset
  runs at 36 of the 714 fault points.
* ``top_kbstop`` runs the DECAPS after the stop only at the points O - 1 and
  O of each sweep.
* The interface specification leaves these points open, and the tests take
  the reading given here. A CTRL write accepted in the last cycle in which
  STATUS.SWEEP reads 1 (cycle 1,926 after ``i_rst_n``) is ignored. The ring
  contents are undefined when a job buffer overlaps a ring, and nothing is
  stated about the other results of such a job.
* Two equivalent mutants (M17, M18) are waived with a written reason, because
  their equivalence proofs did not finish in time. M24 is proved equivalent
  with eqy.
