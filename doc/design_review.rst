Design review
=============

The architecture was reviewed before any RTL was written, by reviewers who had
only the requirements and the plan. They worked concrete cases through the
plan (jobs that meet on one keyslot or ring entry, full queues and rings,
errors and resets in the middle of a job) and recomputed its budgets. Every
fault below comes with the case that shows it, and the plan and the
specification were changed as listed. A second review of the revised plan
gave rows S1 to S5.

The last column names the test or run that covers each row. A test listed
as a known issue runs in the suite but does not pass yet.

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 30 25

   * - row
     - failing case
     - severity
     - fix
     - test or run
   * - R1
     - DECAPS with v decompressed into all three banks: every engine computed
       v − w\ :sub:`i`, the shares summed to w + 2v, about half of m' was
       wrong and every valid c gave K-bar.
     - high
     - Public addends enter share 0 only and the other engines add zero.
       Public multiplicands go to every engine. Engines 1 and 2 negate their
       w shares.
     - ``top_decaps`` and ``top_smoke``: K against the model and OpenSSL for valid
       ciphertexts at all three sizes, w and m' recombined at their boundaries.
       Unit test ``poly`` checks v loaded as an addend.
   * - R2
     - First doorbell after idle: ``dhk_dma`` was clocked only by
       ``dhk_seq``, which was clocked only by a non-empty queue, and only
       ``dhk_dma`` can fetch a descriptor. The engine hung, and the last
       record write could be stranded the same way.
     - high
     - ``dhk_host`` enables ``dhk_dma`` for ring traffic and enables
       ``dhk_seq`` while a job is taken or a sweep is pending.
     - ``top_decaps`` (zero toggles outside ``dhk_host`` over 10,000 idle cycles, then
       a decapsulation) and ``top_host`` (doorbell after more than 10,000 idle
       cycles).
   * - R3
     - IMPORT over a valid slot failing after s-hat was overwritten (bad ek
       coefficient, abort, RNG or entropy error) left the slot valid with new
       s-hat and old t-hat, rho, h and z. Later DECAPS returned a wrong K.
     - high
     - The target's valid bit is cleared when the job passes its descriptor
       checks, and any ending other than OK leaves the slot zeroized and
       empty.
     - ``top_import_errors``: HASH_MISMATCH, EK_MODULUS, DMA_READ and
       ES_FAILURE each leave the slot empty. Unit test ``keyslot`` covers the
       unit's own rules, a discard with no load open included. ``top_faults``
       cases ``import768-*``, ``keygen768-*``, ``import512-*`` and
       ``keygen512-*`` read every keyslot word before and after each error,
       abort, soft reset and ``i_rst_n``.
   * - R4
     - A descriptor fetch error left queued jobs without records and secrets
       in the banks. Soft reset after a record write error retried the
       failing ring and looped. A full completion ring had no software
       pointer, so records were lost or an abort hung.
     - high
     - COMP_HEAD register and a completion entry reserved before each fetch.
       FATAL clears working state, writes no records and is left only by soft
       reset or ``i_rst_n``. Soft reset writes no records. COMP_COUNT reports
       the records written.
     - Unit test ``host``, proof ``host_queue`` (reservation before fetch, records in
       order, FATAL) and ``top_host`` (full ring, eight queued jobs, abort).
       ``top_faults`` cases ``*-axi_read_*-fetch`` and
       ``*-axi_write_slverr-completion`` for every operation (FATAL, no
       record, COMP_COUNT held, abort ignored, soft reset back to a working
       DECAPS).
   * - R5
     - ``i_rst_n`` during a half-accepted K burst: the fabric took the next
       write's first beat as the old burst's second, and the banks kept the
       interrupted job's shares.
     - high
     - ``i_rst_n`` must be asserted with the AXI fabric reset. A sweep after
       reset zeroizes keyslots, banks and share registers before the first
       job.
     - Unit tests ``host`` and ``dma`` (reset in mid-traffic, access in the first
       cycle after). ``top_host`` resets in mid-job with the memory model reset
       alongside. ``top_faults`` cases
       ``decaps768-rst_n-k_burst``, ``encaps768-rst_n-k_burst`` and
       ``decaps512-rst_n-k_burst`` (no part of K in memory, every keyslot word
       zero after the sweep). ``top_reset`` cases ``rst_n-*`` (a read or a
       write in the first cycle after reset, nothing offered during the sweep).
   * - R6
     - A 16-byte-aligned key address at 0x...FF0 put K across a 4 KB boundary,
       so K took two bursts and an error or abort between them left half of K
       in memory.
     - medium
     - key_addr must be 32-byte aligned, else BAD_DESCRIPTOR. Other buffers
       are split at 4 KB.
     - Unit test ``host`` and ``top_import_errors`` (key address 16 mod 32 refused),
       unit test ``dma`` and ``top_decaps`` (ciphertext across 4 KB).
   * - R7
     - A key-bus consumer that never raised ready hung the engine with K live,
       and only ``i_rst_n``, which empties every keyslot, recovered it.
     - medium
     - K's shares and tag go in one beat. A programmable timeout ends the job
       with KEYBUS_TIMEOUT and clears K. Valid falls without a transfer only
       on timeout, abort, soft reset, FATAL or reset.
     - Unit test ``keyslot`` and ``top_keybus`` (sink holding ready low, timeout,
       abort during the offer, next job runs). ``top_faults`` cases
       ``encaps768_keybus-keybus_timeout-output``,
       ``decaps768_keybus-keybus_timeout-output`` and
       ``encaps512_keybus-keybus_timeout-output`` (no K in memory, keyslots
       unchanged, next DECAPS right).
   * - R8
     - Trivium advanced 768 bits in every drawing cycle, so a decapsulation
       generated at least 4.37 million bits while its consumers used 2.6
       million.
     - high
     - Each instance advances by the multiple of 64 bits the step needs, and
       the testbench reports generated as well as consumed bits.
     - ``top_decaps``: 2,797,088 bits loaded and 3,106,496 generated for an
       ML-KEM-768 decapsulation.
   * - R9
     - The residue buffer had no chunk supply of its own and had to absorb
       every rejection of a job, which needs hundreds to over ten thousand
       entries.
     - medium
     - The sampler takes n chunks a cycle against d residues in every drawing
       step. The depth comes from the binomial formula of the prime-field
       masking paper: 82 entries, and 108 on the CBD path.
     - Unit tests ``rng``, ``rng_reject`` and ``rng_cbd`` (long runs never run dry,
       forced rejections give RNG_UNDERFLOW).
   * - R10
     - The two-polynomial XOF output buffer (6,144 bits) was placed in flops,
       over the 4,096-bit limit, and its port sharing was unstated.
     - medium
     - Two 64 × 64 1R1W macros, filled and drained alternately at fixed
       times.
     - Unit test ``xof`` and ``make elab`` on ``dhk_top`` (both buffers are
       fakeregfile_64x64 behind ``dhk_ram_1r1w``).
   * - R11
     - At k = 4, sampling r, e1 and e2 before the products needs nine or ten
       bank slots, and a bank has eight.
     - medium
     - e1\ :sub:`i` is sampled just before row i is added and e2 after the
       last row. The slot map of every program is written down.
     - ``top_decaps`` at ML-KEM-1024 (K against the model). ``dhk_poly`` asserts that
       its two channels never share a slot. An assertion that no live slot is
       overwritten across commands is not built.
   * - S1
     - Seed shares taken word by word through one input register: the
       register stepped from share 0 to share 1 of the same seed word, so its
       transition leaked their combination.
     - high
     - All share-0 words first, one discarded word, all share-1 words, one
       discarded word, all share-2 words, each group loaded straight into its
       own domain's registers.
     - Unit test ``rng`` (seed words in share-group order) and ``top_keybus``
       (KEYGEN ek against the model for the same entropy words, d and z taken
       in one pair draw), and ``top_keygen`` at every set.
   * - S2
     - An unmask point whose enable acted after the combining logic still
       summed the shares of every value passing by, such as w in DECAPS,
       through glitches.
     - high
     - Each input share is ANDed with a registered enable in its own preserved
       gate module before any combining logic, and the netlist check covers
       the gates.
     - ``make netlist-check`` per unit (``dhk_keyslot``, ``dhk_cbd``,
       ``dhk_mkeccak``, ``dhk_decode``, and ``dhk_poly`` for checks B to D,
       because it has no random input) and the a_closed_when_idle assertions
       of ``dhk_unmask_arith`` and ``dhk_unmask_bool``. On ``dhk_top`` all
       four checks pass, the cell-level share check among them.
   * - S3
     - A refused or queued-then-aborted IMPORT or KEYGEN still cleared and
       zeroized its target, so one malformed descriptor destroyed a valid
       key.
     - medium
     - The valid bit is cleared only after the descriptor checks pass, and
       only then does a failure zeroize the slot. A job refused or aborted
       while queued leaves the slot alone unless the abort mask names it.
     - Unit tests ``host`` and ``keyslot``, proof ``host_abort`` task ``run``, and
       ``top_import_errors`` (refused descriptors leave the slot unchanged).
   * - S4
     - A completion index taken modulo the ring size read the same for a ring
       full of new records as for none, so software polling it lost a whole
       ring of records.
     - medium
     - COMP_COUNT is a free-running 16-bit count, zero after reset, and
       COMP_HEAD is software's count of the same width.
     - Unit test ``host`` and proof ``host_queue`` (records counted across wrapped
       rings).
   * - S5
     - An IMPORT dk with an s value from 3329 to 4095 was masked unreduced,
       giving shares that break the canonical-residue rule and a key that
       differs from FIPS 203.
     - medium
     - Each decoded s value is reduced mod q (ByteDecode\ :sub:`12`) before
       masking. ek values are checked, not reduced, and any at or above q
       gives EK_MODULUS.
     - Unit test ``dma`` (s values 3329 to 4095 reduced, ek values refused) and
       ``top_import_errors`` (a dk with such s values decapsulates to the
       model's K).

The reviewers also worked through these points and found them sound: the hash
inputs and permutation counts (17 masked permutations for an ML-KEM-768
decapsulation), the compression widths, the switching error bound and the
wrap for c = 0, 39 gadgets and 117 fresh bits per lane coefficient, the peak
draw of 717 bits (756 in the design as built), and the decapsulation
estimate, which they recomputed as 11,150 to 11,800 cycles against the 11,000
to 11,800 of the architecture notes. The job as built is longer than both,
as the architecture notes record.

Review of the masking changes
-----------------------------

The gating of the lane gadgets and the link between the dhk_cbd draw windows
and their run changed the schedule of fresh bits, so both were reviewed in the
same way by a reviewer who had no part in them. Rows T1 to T3 are its
findings.

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 30 25

   * - row
     - failing case
     - severity
     - fix
     - test or run
   * - T1
     - DECAPS-512 with an ABORT taken 0 to 8 cycles after DECODE_OP_START. The
       step that loads the decode draw window was a barrier, so the program
       stopped before it, while POLY_STORE of w and ``dhk_decode`` ran on
       through the drain. All 256 coefficients met every lane gadget under one
       held draw. An abort 0 to 3 cycles after a ``dhk_pams`` BEGIN or WIDTH,
       or a latched XOF_LIMIT or RNG_UNDERFLOW at those points, did the same to
       a comparison row.
     - high
     - Every lane draw window carries the link of its stream, as the
       ``dhk_cbd`` windows do, so a stop waits until the window is loaded.
       An assertion in ``dhk_seq`` checks that no stop falls while a window of
       a running lane or CBD command is still to be loaded.
     - Unit test ``seq`` (case ``lane_window_stops``: aborts at START + 1 and
       + 8, BEGIN + 1 and + 3 and WIDTH + 2), and ``top_faults`` cases
       ``decaps512-abort-decode_start``, ``decaps512-abort-lane_begin`` and
       ``decaps768-abort-lane_begin``, which count the lane draws and fail on
       the lane held-draw assertions without the fix.
   * - T2
     - The ``seq`` unit test still expected the decode draws at START + 4 to
       START + 259 after the window moved to START + 9 to START + 290, and
       failed 9 of 447 checks.
     - medium
     - The expectation is taken from the lane's gadget window
       (LANE_DRAW_FIRST and LANE_DRAW_LAST of ``dhk_lane_pkg``).
     - Unit test ``seq``.
   * - T3
     - The typed-in DECAPS row of the enable checks kept the ``dhk_rng``
       figures of the 256-cycle decode draw (6,307, 8,164 and 10,430 + W).
     - low
     - The row holds the figures of the architecture notes (6,336, 8,168 and
       10,434 + W).
     - ``top_decaps`` and ``top_enables``.

The reviewer also worked through these points and found them sound:

* The operands and threshold of each lane step reach its gadgets in exactly
  the cycles its gate is open, from the carry-save stage to the last
  comparator step at 34 cycles.
* The decode window covers the gadget window of the first to the last
  coefficient and does not overlap the message conversion draws.
* Each ``dhk_pams`` row window covers the lane and the flag gadget, and the
  SELECT window covers the fold and the key chunks.
* The two partial match flags lose no result for any pattern of up to 14
  cycles with the fold 2 to 5 cycles after the last result, so a mismatch in
  the first or last coefficient selects K-bar at every width.
* The lane keeps 39 gadgets and 117 fresh bits a coefficient.
* The link of the ``dhk_cbd`` windows only removes barriers, leaving compute
  cycles and enable figures unchanged.

A stop can now wait up to about 690 cycles longer (KEYGEN at ML-KEM-512). The
interface specification sets no bound on a stop while a job runs.

Review of the stop paths
------------------------

Three held-draw faults were found at stops, so every consumer of fresh bits was
reviewed against every way its draw window can close while the unit still takes
operands: each stop at each phase of each program, reset in mid-job, an abort
while the DMA still streams into the unit, and a draw skipped while ``dhk_rng``
is busy. An abort aimed at each of 320 barrier steps across the twelve programs
(332 aborted jobs) fired no masking assertion. Rows U1 to U6 are the findings.

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 30 25

   * - row
     - failing case
     - severity
     - fix
     - test or run
   * - U1
     - IMPORT-768 with RNG_UNDERFLOW raised inside the H(ek) and z stream step.
       The program stopped at the end of the step and the length-0 IMPORT
       window closed, while the word split still held z words for the
       keyslot. Four of them entered the z refresh under one draw, and the
       next one, after RNG_CLEAR, under zero fresh bits. HASH_MISMATCH did the
       same, and the s stream was open to it too.
     - high
     - ``dhk_seq`` drives ``o_ks_stop`` while it drains after a stop, and
       ``dhk_keyslot`` ends the load and drops every beat from that cycle on.
       ``a_no_gadget_beat_after_stop`` in ``dhk_keyslot`` checks it.
     - ``top_stop_edges:rng_underflow-import768-hz``,
       ``top_import_errors:hash_mismatch``, the eight HASH_MISMATCH cases of
       ``top_stops``, test bug T05.
   * - U2
     - DECAPS-512 aborted so that the request reaches ``dhk_seq`` in the cycle
       after the K unmask enable. The abort released the wait on the key
       output, the keyslot clock stopped with K in the unmask output register,
       and ``dhk_top_key_hold`` held K after the ABORTED record. No K reached
       memory.
     - high
     - ``o_busy`` of ``dhk_keyslot_key`` covers the cycle in which the unmask
       output holds K. ``a_idle_without_key`` checks that the output is zero
       whenever the block is idle.
     - ``top_stop_edges:decaps512-abort-key_unmask``.
   * - U3
     - The residue windows of KS_READ_S (DECAPS) and KS_FILL_S (KEYGEN) are in
       their own step, two and five cycles after the command, with no link.
       A stop cannot fall between them today only because the link of J
       (DECAPS) or of the next PRF (KEYGEN) spans that step.
     - low
     - Each window carries the link of its ``s<j>`` run, which leaves the
       microcode table unchanged. ``a_stop_after_residue_window`` in
       ``dhk_seq`` checks that no stop falls between a READ_S or FILL_S and
       its window, and the generator stops on any window loaded after its
       command without a shared link.
     - ``make seq-rom`` gives the committed table. The generator without the
       links stops at DECAPS-512. Unit test ``seq`` (``residue_window_stops``:
       aborts one cycle after READ_S and one and four cycles after FILL_S, each
       window drawn in full). The assertion runs in every top-level test.
   * - U4
     - The IMPORT window is still on in the cycle after the closing RNG_CLEAR,
       so ``o_rand_keyslot`` and the residue output hold a live draw after
       every IMPORT. No gadget takes it, because every consumer allocates
       before its first use.
     - low
     - The RNG_CLEAR step of IMPORT loads the held window with an empty draw,
       so its last draw is in the cycle before the clear.
       ``a_no_keyslot_draw_after_clear`` in ``dhk_seq`` checks that no keyslot
       or residue bits are allocated from the closing RNG_CLEAR of a job to the
       next job, and the generator stops on a program that issues RNG_CLEAR
       while a window is held.
     - ``top_import_errors:draws_closed_512``, ``draws_closed_768`` and
       ``draws_closed_1024``, which fail with the earlier table, and the draw
       check of the ``seq`` unit test.
   * - U5
     - ``dhk_keyslot`` does not look at a residue underflow. A READ_S pass that
       meets a dry draw writes back and sends on the sharing it read, and an
       IMPORT masks with zero residues. The job then ends RNG_UNDERFLOW.
     - medium
     - ``dhk_top`` wires ``o_rng_underflow`` to the new ``i_res_dry`` of
       ``dhk_keyslot``. From the first dry residue up to its next command the
       secret store feeds zero to the refresh, writes no refreshed word and
       streams zero shares on its usual schedule. A READ_S pass that met the
       flag empties and zeroizes its slot, and a load whose s-hat write met
       it cannot commit. ``a_no_write_under_dry_draw`` and
       ``a_no_share_under_dry_draw`` check it.
     - ``top_stop_edges:rng_underflow-import768-s`` and
       ``top_stop_edges:rng_underflow-decaps768-read_s``, which fail on the
       earlier RTL, the underflow checks of ``keyslot``, test bug T08.
   * - U6
     - DECAPS-512 aborted 20 cycles before the selected K reaches
       ``dhk_keyslot``, with a zeroize mask that names slot 3. The job stopped
       at the KS_NOP barrier while ``dhk_pams`` ran on, the zeroize kept the
       keyslot clock running, and K entered the key register after the
       abort cycle had cleared it. Its shares stayed there after the ABORTED
       record. ENCAPS has the same shape with the K of G. An error stop of an
       ENCAPS after G left K there as well, because only an abort cleared it.
     - high
     - ``dhk_keyslot_key`` clears the key register in every ``i_stop`` cycle
       outside a memory output or an offer, so a K that arrives in the drain is
       not kept. A K held at a stop raises ``o_busy`` for that cycle, which
       opens the keyslot clock. ``a_key_dropped_at_stop`` checks it.
     - ``top_stop_edges:decaps512-abort-select_zeroize``,
       ``encaps512-abort-g_zeroize`` and ``encaps512-write_error-key``, which
       fail on the earlier RTL, the stop checks of ``keyslot``.

The reviewer found these sound:

* the chi gadgets of ``dhk_mkeccak``, which request their own draws a cycle
  ahead and gate operands and fresh bits with the same feed enable,
* the ``dhk_cbd`` gadgets, whose windows are fixed in length, linked to their
  run and keep running after a stop,
* the lanes of ``dhk_decode`` and ``dhk_pams`` and the flag gadget, for the
  same reason,
* the z refresh of READ_Z and FILL_Z, whose window and command sit in one
  step,
* ``dhk_poly``, which takes no fresh bits.

No gadget needs one draw across several cycles.

Review of dhk_xof
-----------------

A read-through of ``dhk_xof`` against the programs that drive it gave row F1.

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 30 25

   * - row
     - failing case
     - severity
     - fix
     - test or run
   * - F1
     - ENCAPS after a job that ended XOF_LIMIT. ``o_limit`` was cleared only
       by XOF_RHO, which ENCAPS and IMPORT never issue, and ``dhk_seq`` takes
       the flag on its rising edge. A short A-hat entry in that ENCAPS raised
       no error, and the job wrote c and K from a partly filled buffer under
       an OK record. Honest inputs reach a limit with a chance below 2^-250
       per polynomial, but the result is wrong when they do.
     - low
     - XOF_HASH clears the flag as XOF_RHO does. Every program that samples
       A-hat issues one of the two before its first XOF_SAMPLE, so the rise
       that ``dhk_seq`` sees belongs to the running job.
       ``a_limit_cleared_by_load`` in ``dhk_xof`` checks that the flag falls
       only on these commands.
     - ``top_entropy_errors:xof_limit_held-encaps768``, which fails on the
       earlier RTL, and the HASH check of the ``xof_limit`` unit test.

Review of dhk_rng
-----------------

A second read-through of ``dhk_rng`` after its split into parts worked commands
against draws in the same cycle and gave rows G1 to G3. The programs issue none
of these pairs, so each was shown in the unit test only.

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 30 25

   * - row
     - failing case
     - severity
     - fix
     - test or run
   * - G1
     - RNG_CLEAR accepted in a cycle that allocates bits. The clear wins over
       the load, so the consumer registers, the residue lanes and
       ``o_res_cbd`` read zero while the keystream advances and both buffers
       pop. A consumer drawing in that cycle would run on zero randomness.
     - medium
     - ``a_no_draw_with_clear`` in ``dhk_rng`` refuses the pair, which no
       program issues.
     - ``rng:clear_with_draw``, which the assertion answers.
   * - G2
     - A CBD draw in the cycle that accepts RNG_SECRET. Its second chunk
       cycle is gated by the idle state, so 12 of its 24 chunks were never
       taken, against the buffer sizing.
     - low
     - ``a_no_cbd_draw_with_secret`` refuses the pair. RNG_RESEED restarts
       the buffer, so a CBD draw beside it loses nothing and stays allowed.
     - ``rng:cbd_tail_under_command`` and ``rng:reseed_with_draw``.
   * - G3
     - A residue draw that runs dry in the cycle that accepts RNG_RESEED set
       ``o_rng_underflow`` in the edge at which the command clears it, so the
       flag was still high at the done of the reseed and would have ended
       the new job with RNG_UNDERFLOW.
     - low
     - The underflow of a draw in the accept cycle of RNG_RESEED is not
       taken, because it belongs to the job before it.
     - ``rng:underflow_in_reseed_cycle``, which fails on the earlier RTL.

Checks against the interface specification
------------------------------------------

Top-level cases written from the status rules of the interface gave rows E1
and E2.

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 30 25

   * - row
     - failing case
     - severity
     - fix
     - test or run
   * - E1
     - IMPORT-512 whose first or last ek value is 4095, under an H(ek) that
       matches the altered ek. The EK_MODULUS of the t-hat stream stopped the
       job at the next barrier, ahead of the DMA_LOAD of PART_DK_HZ, so the
       last four beats of the dk (H(ek) and z) were never read. The interface
       requires the load phase to read the whole input after a bad ek
       coefficient. The record, the entropy words and the empty slot were
       correct.
     - low
     - The IMPORT program gives the checked streams of t-hat and rho and the
       load of PART_DK_HZ one link, which clears the barriers up to the end
       of that load. The stop now falls in front of the H(ek) and z stream.
       Only barrier bits of the IMPORT steps change, and no cycle count.
     - ``top_spec_b:ek_modulus_reads_whole_input``, the EK_MODULUS cases of
       ``top_import_errors`` and ``top_stops``, and unit test ``seq``
       (EK_MODULUS on the first and the last t-hat stream of IMPORT, which
       fails with the earlier table).
   * - E2
     - IMPORT-768 with a value of q in the first ek coefficient and a read
       error on the last dk byte. Once E1 let the job read H(ek) and z, the
       read error still lost to the EK_MODULUS taken first, because the first
       error of a job was kept. The interface gives DMA_READ, since
       EK_MODULUS counts only for an input read whole and without error.
     - low
     - ``dhk_seq`` lets a DMA_READ or ES_FAILURE replace a held EK_MODULUS.
       Every other error still keeps the first status.
     - ``top_import_errors:ek_modulus_then_dma_read``, which fails on the
       earlier RTL.

Review of the abort edges
-------------------------

Top-level cases that aim an abort at single cycles of a clean run of the same
job gave the rows below.

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 30 25

   * - row
     - failing case
     - severity
     - fix
     - test or run
   * - A1
     - Abort whose request reaches ``dhk_seq`` in the issue cycle of
       KS_KEY_OUT (DECAPS-512, job cycle 9630) or KS_FILL_Z (KEYGEN-512,
       cycle 6897). ``dhk_keyslot`` drops every command but a read in the
       cycle of its abort, while ``dhk_seq`` set its pending flag for the
       command and its WAIT_KEYSLOT step waited on a done that never came.
       The job hung in RUN until ``i_rst_n``. ENCAPS has the same step.
     - high
     - The pending flag is not set for a command that ``dhk_keyslot``
       dropped, so the step ends and the job stops at the next barrier.
       ``dhk_top_keygen_words`` follows the same rule for the H(ek) and z
       words, which only the keyslot takes, so that the KS_DISCARD of the
       clear program does not meet a running z stream.
       ``a_keyslot_wait_on_taken_command`` in ``dhk_seq`` and
       ``a_keyslot_stream_ends_on_abort`` in ``dhk_top_keygen_words`` check
       both.
     - ``top_stop_edges:decaps512-abort-key_out_issue`` and
       ``top_stop_edges:keygen512-abort-fill_z_issue``, which fail on the
       earlier RTL.
   * - A2
     - Abort accepted at DECAPS-512 job cycle 9633, whose request reaches
       ``dhk_seq`` at 9635 in the issue cycle of DMA_STORE_K. The command sits
       in the last step, which is never stopped, and the whole K burst (9637
       on) was written under an ABORTED record. The interface specification
       allows K in memory after an abort only for a burst that had started.
     - medium
     - A DMA_STORE_K that meets a request in its issue cycle is withheld from
       ``dhk_dma`` and sets no pending flag, so the job ends with no K burst.
       An earlier request stops the job at the barrier in front of the step.
       ENCAPS shares the step. The key-bus offer is covered by A1, because
       KS_KEY_OUT is dropped in the abort cycle. ``a_no_key_store_in_request``
       and ``a_dma_wait_on_taken_command`` check it.
     - ``top_stop_edges:decaps512-abort-store_k``, which fails on the earlier
       RTL.
   * - A3
     - Abort of a KEYGEN while the entropy source stalls in its reseed. A
       WAIT_RNG step ended only on the done of the reseed and ``dhk_rng`` did
       not see the abort, so the job completed as ABORTED only once the source
       delivered again. The drain of DECAPS, ENCAPS and IMPORT waits on the
       reseed the same way.
     - medium
     - ``dhk_seq`` drives ``o_rng_abort`` while a request is present in RUN or
       DRAIN. ``dhk_rng`` then holds ``o_es_ready`` low and ends a reseed or
       secret draw with its done, the partial reseed value and the seed shares
       cleared. The step after every WAIT_RNG step is a barrier, so the job
       stops before any draw. ``a_abort_ends_draw`` in ``dhk_rng`` checks the
       cycle after.
     - ``top_stop_edges:keygen512-abort-entropy_stall``, which fails on the
       earlier RTL.
   * - A4
     - Abort in the issue cycle of KS_FILL_Z (KEYGEN-512), once A1 let the
       job stop. A draw window keeps its draws after a stop, and the drain
       waited only for the unit counters, so the closing RNG_CLEAR was
       accepted in the cycle of the last keyslot draw of the window. The clear
       won over the load, and the assertion ``a_no_draw_with_clear`` of
       ``dhk_rng`` (row G1) fired.
     - low
     - The drain of ``dhk_seq`` also waits for every draw window to end
       (``o_open`` of ``dhk_seq_draw``) before the clear program starts.
     - ``top_stop_edges:keygen512-abort-fill_z_issue``, which fails on the
       earlier RTL with the assertion.

Two gaps remain. A request reaches ``dhk_seq`` two cycles after its CTRL write
is accepted, and a K burst starts two cycles after DMA_STORE_K, so an abort
accepted in the three cycles before the burst still lets K be written after
the abort took effect, under an ABORTED record. An error stop while the
entropy source stalls still waits for the source, because ``o_rng_abort``
follows control requests only. Both are listed in the known issues.

Review of dhk_host and dhk_dma
------------------------------

A read-through of the RTL of ``dhk_host`` and ``dhk_dma`` gave rows H1 and D1.

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 30 25

   * - row
     - failing case
     - severity
     - fix
     - test or run
   * - H1
     - IMPORT on slot 1 with an abort accepted in the cycle that ``dhk_dma``
       takes its record request. The host looked only at ``comp_busy_r``,
       which rises a cycle later, so it marked the entry aborted and named
       the slot in the zeroize mask while ``dhk_dma`` had captured the record
       with status OK. Software read OK and found the slot empty. A
       descriptor read error in that cycle did the same.
     - high
     - The take cycle counts as a record being written, both for the entries
       an abort covers and for the slot added to the stop's zeroize mask.
       ``a_record_slot_agree`` in ``dhk_host`` checks that a record leaving
       with a status other than ABORTED never has its slot named by the stop.
     - Unit test ``host`` (``test_stop_at_take``), which sweeps an abort and
       a descriptor read error over the seven cycles around the take and
       fails on the earlier RTL at the take cycle for both, and
       ``top_stop_edges:import512-abort-record_take``, which aims an abort
       from the AXI4-Lite port at the five cycles around the take.
   * - D1
     - IMPORT, then ZEROIZE or a soft reset. z stayed unmasked outside
       ``dhk_keyslot``: in buffer words 2 and 3, in the held output of the
       buffer RAM, in ``field_r`` and ``word_r`` of the stream engine and in
       the FIFO of the keyslot word split, until a later job overwrote them.
       Neither ZEROIZE nor the clear program reaches these registers.
     - medium
     - After a LOAD of PART_DK_S or PART_DK_HZ, and up to the next command
       other than STREAM, every STREAM writes zero over each buffer word as
       it arrives and ends with a read of a zeroed word.
       The stream engine clears its data registers after the last item and
       on ABORT, and the word split clears each entry as it leaves. The
       microcode is unchanged, and ``top_decaps`` still measures 13,772
       cycles for an ML-KEM-768 DECAPS.
     - ``top_scrub``, which searches every register and RAM word outside
       ``dhk_keyslot`` for z after an IMPORT at each set, after IMPORT and
       ZEROIZE, and after IMPORT and a soft reset. It fails on the earlier
       RTL in every case.
