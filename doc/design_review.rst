Design review
=============

Each row is one failing case that a review of the architecture, the masking
schedule, the stop paths, the interface rules or the RTL found, with its
severity, its fix and the test or run that covers it. Points that were worked
through and found sound (hash inputs, permutation counts, compression widths,
the draw windows of every consumer of fresh bits) are not listed. A test
marked "fails without the fix" fails when the fix is taken out of the RTL.

.. list-table::
   :header-rows: 1
   :widths: 5 31 8 31 25

   * - id
     - failing case
     - severity
     - fix or reason for none
     - test or run
   * - R1
     - DECAPS with v decompressed into all three banks. Every engine computed
       v − w\ :sub:`i`, so the shares summed to w + 2v and every valid c gave
       K-bar.
     - high
     - Public addends enter share 0 only and the other engines add zero.
       Public multiplicands go to every engine, and engines 1 and 2 negate
       their w shares.
     - ``top_decaps`` and ``top_smoke`` (K against the model and OpenSSL, w
       and m' recombined), ``poly`` (v loaded as an addend)
   * - R2
     - First doorbell after idle. ``dhk_dma``, the only unit that fetches a
       descriptor, was clocked only by ``dhk_seq``, which was clocked only by
       a non-empty queue, so the engine hung.
     - high
     - ``dhk_host`` enables ``dhk_dma`` for ring traffic and ``dhk_seq``
       while a job is taken or a sweep is pending.
     - ``top_host:doorbell_after_idle``, ``top_decaps:idle_flops`` and
       ``decaps_after_idle``
   * - R3
     - IMPORT over a valid slot that fails after s-hat is overwritten (bad ek
       value, abort, RNG or entropy error) left the slot valid with new s-hat
       and old t-hat, rho, h and z, and a later DECAPS returned a wrong K.
     - high
     - The valid bit is cleared when the job passes its descriptor checks, and
       any ending other than OK leaves the slot zeroized and empty.
     - ``top_import_errors`` (HASH_MISMATCH, EK_MODULUS, DMA_READ,
       ES_FAILURE), ``keyslot``, ``top_faults`` cases ``import768-*``,
       ``keygen768-*``, ``import512-*`` and ``keygen512-*``, ``top_stops``
       cases ``import<set>-rng_underflow-*``
   * - R4
     - A descriptor fetch error left queued jobs without records and secrets
       in the banks. Soft reset after a record write error retried the failing
       ring, and a full completion ring lost records or hung an abort.
     - high
     - COMP_HEAD register, and a completion entry reserved before each fetch.
       FATAL clears working state, writes no records and is left only by soft
       reset or ``i_rst_n``. Soft reset writes no records, and COMP_COUNT
       counts the records written.
     - ``host``, proof ``host_queue``, ``top_host``, ``top_faults`` cases
       ``*-axi_read_*-fetch`` and ``*-axi_write_slverr-completion``
   * - R5
     - ``i_rst_n`` during a half-accepted K burst. The fabric took the next
       write's first beat as the old burst's second, and the banks kept the
       interrupted job's shares.
     - high
     - ``i_rst_n`` must be asserted with the AXI fabric reset. The sweep after
       reset zeroizes keyslots, banks and share registers before the first
       job.
     - ``host``, ``dma``, ``top_host``, ``top_faults`` cases
       ``decaps768-rst_n-k_burst``, ``encaps768-rst_n-k_burst`` and
       ``decaps512-rst_n-k_burst``, ``top_reset`` cases ``rst_n-*``
   * - R6
     - A 16-byte-aligned key address at 0x...FF0 put K across a 4 KB boundary
       in two bursts, and an error or abort between them left half of K in
       memory.
     - medium
     - key_addr must be 32-byte aligned, else BAD_DESCRIPTOR. Other buffers
       are split at 4 KB.
     - ``host``, ``top_import_errors:refuse_decaps_key_addr_16``, ``dma``,
       ``top_decaps`` (ciphertext across 4 KB)
   * - R7
     - A key-bus consumer that never raised ready hung the engine with K live,
       and only ``i_rst_n``, which empties every keyslot, recovered it.
     - medium
     - K's shares and tag go in one beat. A programmable timeout ends the job
       with KEYBUS_TIMEOUT and clears K. Valid falls without a transfer only
       on timeout, abort, soft reset, FATAL or reset.
     - ``keyslot``, ``top_keybus``, ``top_faults`` cases
       ``encaps768_keybus-keybus_timeout-output``,
       ``decaps768_keybus-keybus_timeout-output`` and
       ``encaps512_keybus-keybus_timeout-output``
   * - R8
     - Trivium advanced 768 bits in every drawing cycle, so a decapsulation
       generated at least 4.37 million bits for 2.6 million used.
     - high
     - Each instance advances by the multiple of 64 bits that the step needs.
       The testbench reports generated as well as consumed bits.
     - ``top_decaps`` cases ``fresh_bits_<set>``
   * - R9
     - The residue buffer had no chunk supply of its own and had to absorb
       every rejection of a job, which needs hundreds to over ten thousand
       entries.
     - medium
     - The sampler takes n chunks a cycle against d residues in every drawing
       step, with the depth from the binomial bound of the prime-field
       masking paper (82 entries, 108 on the CBD path).
     - ``rng``, ``rng_reject``, ``rng_cbd``
   * - R10
     - The two-polynomial XOF output buffer (6,144 bits) was placed in flops,
       over the 4,096-bit limit, with its port sharing unstated.
     - medium
     - Two 64 × 64 1R1W macros, filled and drained alternately at fixed
       times.
     - ``xof``, ``make synth`` of ``dhk_xof`` and ``dhk_top`` (the
       fakeregfile_64x64 macros of the buffer), ``top_decaps`` at ML-KEM-1024
   * - R11
     - At k = 4, sampling r, e1 and e2 before the products needs nine or ten
       bank slots, and a bank has eight.
     - medium
     - e1\ :sub:`i` is sampled just before row i is added and e2 after the
       last row. The slot map of every program is written down, and
       ``dhk_poly`` asserts that its two channels never share a slot.
     - ``top_decaps`` at ML-KEM-1024. No assertion checks that a live slot
       is never overwritten across commands.
   * - S1
     - Seed shares taken word by word through one input register. The
       register stepped from share 0 to share 1 of the same seed word, so its
       transition leaked their combination.
     - high
     - All share-0 words first, one discarded word, all share-1 words, one
       discarded word, then all share-2 words, each group loaded straight
       into its own domain's registers.
     - ``rng`` (share-group order), ``top_keybus`` and ``top_keygen`` (ek
       against the model). No netlist query shows the domains apart.
   * - S2
     - An unmask point whose enable acted after the combining logic still
       summed, through glitches, the shares of every value passing by, such as
       w in DECAPS.
     - high
     - Each input share is ANDed with a registered enable in its own preserved
       gate module ahead of any combining logic, and the netlist check covers
       the gates.
     - ``make netlist-check`` of ``dhk_top``, ``dhk_keyslot``, ``dhk_cbd``,
       ``dhk_mkeccak``, ``dhk_decode`` and ``dhk_poly`` (checks B to D),
       ``a_closed_when_idle`` of ``dhk_unmask_arith`` and ``dhk_unmask_bool``
   * - S3
     - A refused, or queued and then aborted, IMPORT or KEYGEN still cleared
       and zeroized its target, so one malformed descriptor destroyed a valid
       key.
     - medium
     - The valid bit is cleared only after the descriptor checks pass, and
       only then does a failure zeroize the slot. A job refused or aborted
       while queued leaves the slot alone unless the abort mask names it.
     - ``host``, ``keyslot``, proof ``host_abort`` task ``run``,
       ``top_import_errors`` (``refuse_*``, ``slot0_after_refusals``)
   * - S4
     - A completion index taken modulo the ring size read the same for a full
       ring of new records as for none, so software lost a whole ring of
       records.
     - medium
     - COMP_COUNT is a free-running 16-bit count, zero after reset, and
       COMP_HEAD is software's count of the same width.
     - ``host``, proof ``host_queue``
   * - S5
     - An IMPORT dk with an s value from 3329 to 4095 was masked unreduced,
       breaking the canonical-residue rule and giving a key that differs from
       FIPS 203.
     - medium
     - Each decoded s value is reduced mod q (ByteDecode\ :sub:`12`) before
       masking. ek values are checked, not reduced, and one at or above q
       gives EK_MODULUS.
     - ``dma``, ``top_import_errors`` cases ``unreduced_s_*``
   * - T1
     - DECAPS-512 aborted 0 to 8 cycles after DECODE_OP_START stopped
       before the barrier that loads the decode draw window while
       ``dhk_decode`` ran on, so all 256 coefficients met every lane gadget
       under one held draw. An abort, XOF_LIMIT or RNG_UNDERFLOW 0 to 3
       cycles after a ``dhk_pams`` BEGIN or WIDTH did the same to a row.
     - high
     - Every lane draw window carries the link of its stream, so a stop waits
       until the window is loaded. An assertion in ``dhk_seq`` checks that no
       stop falls while a window of a running lane or CBD command is still to
       be loaded.
     - ``seq`` (``lane_window_stops``), ``top_faults`` cases
       ``decaps512-abort-decode_start``, ``decaps512-abort-lane_begin`` and
       ``decaps768-abort-lane_begin``, fail without the fix
   * - T2
     - The ``seq`` unit test expected the decode draws at START + 4 to
       START + 259, where the program draws at START + 9 to START + 290.
     - medium
     - The expectation is taken from LANE_DRAW_FIRST and LANE_DRAW_LAST of
       ``dhk_lane_pkg``.
     - ``seq``
   * - T3
     - The typed-in DECAPS row of the enable checks kept the ``dhk_rng``
       figures of the 256-cycle decode draw.
     - low
     - The row holds the figures of the architecture notes.
     - ``top_decaps``, ``top_enables``
   * - U1
     - IMPORT-768 with RNG_UNDERFLOW or HASH_MISMATCH inside the H(ek) and
       z stream step. The IMPORT window closed while the word split still held
       z words, which entered the z refresh under one draw and then under zero
       fresh bits.
     - high
     - ``dhk_seq`` drives ``o_ks_stop`` while it drains after a stop, and
       ``dhk_keyslot`` ends the load and drops every beat from then on
       (``a_no_gadget_beat_after_stop``).
     - ``top_stop_edges:rng_underflow-import768-hz``,
       ``top_import_errors:hash_mismatch``, the HASH_MISMATCH cases of
       ``top_stops``, test bug T05
   * - U2
     - DECAPS-512 aborted so that the request reaches ``dhk_seq`` in the
       cycle after the K unmask enable. The keyslot clock stopped with K in
       the unmask output register, and ``dhk_top_key_hold`` held K after the
       ABORTED record.
     - high
     - ``o_busy`` of ``dhk_keyslot_key`` covers the cycle in which the unmask
       output holds K (``a_idle_without_key``).
     - ``top_stop_edges:decaps512-abort-key_unmask``
   * - U3
     - The residue windows of KS_READ_S (DECAPS) and KS_FILL_S (KEYGEN) had no
       link of their own. No stop fell between command and window only
       because a neighbouring link spanned that step.
     - low
     - Each window carries the link of its ``s<j>`` run, and
       ``a_stop_after_residue_window`` checks the pair. The generator stops on
       a window loaded after its command without a shared link.
     - ``make seq-rom``, ``seq`` (``residue_window_stops``)
   * - U4
     - The IMPORT window stayed on in the cycle after the closing RNG_CLEAR,
       so ``o_rand_keyslot`` and the residue output held a live draw after
       every IMPORT.
     - low
     - The RNG_CLEAR step of IMPORT loads the held window with an empty draw
       (``a_no_keyslot_draw_after_clear``), and the generator stops on an
       RNG_CLEAR issued while a window is held.
     - ``top_import_errors`` cases ``draws_closed_512``, ``draws_closed_768``
       and ``draws_closed_1024``, fail without the fix, ``seq``
   * - U5
     - A READ_S pass or an IMPORT that met a dry residue draw in
       ``dhk_keyslot`` wrote back and sent on the sharing it read, or masked
       with zero residues.
     - medium
     - ``o_rng_underflow`` drives ``i_res_dry`` of ``dhk_keyslot``. From the
       first dry residue to the next command the store writes no refreshed
       word and streams zero shares. A READ_S pass that met it empties its
       slot, and a load that met it cannot commit.
     - ``top_stop_edges`` cases ``rng_underflow-import768-s`` and
       ``rng_underflow-decaps768-read_s``, fail without the fix,
       ``keyslot``, test bug T08
   * - U6
     - DECAPS-512 or ENCAPS-512 aborted with a zeroize mask 20 cycles before
       K reaches ``dhk_keyslot``, or an ENCAPS error stop after G. K entered
       the key register after the stop had cleared it and stayed there after
       the record.
     - high
     - ``dhk_keyslot_key`` clears the key register in every ``i_stop`` cycle
       outside a memory output or an offer, and a K held at a stop raises
       ``o_busy`` (``a_key_dropped_at_stop``).
     - ``top_stop_edges`` cases ``decaps512-abort-select_zeroize``,
       ``encaps512-abort-g_zeroize`` and ``encaps512-write_error-key``, fail
       without the fix, ``keyslot``
   * - U7
     - A stop with a job running waits for the next step that no stream or
       draw window crosses, and the interface specification set no bound on
       that wait.
     - low
     - The interface specification states the bound for every program, from
       the microcode listing (``make seq-stop-bound``).
     - ``top_stop_bound``
   * - F1
     - ENCAPS after a job that ended XOF_LIMIT. ``o_limit`` was cleared only
       by XOF_RHO, which ENCAPS never issues, so a short A-hat entry raised no
       error and c and K were written from a partly filled buffer under an OK
       record.
     - low
     - XOF_HASH clears the flag as XOF_RHO does (``a_limit_cleared_by_load``).
     - ``top_entropy_errors`` case ``xof_limit_held-encaps768``, fails
       without the fix, ``xof_limit``
   * - G1
     - RNG_CLEAR accepted in a cycle that allocates bits. The clear won, so
       the consumer registers and residue outputs read zero while the
       keystream advanced and both buffers popped.
     - medium
     - ``a_no_draw_with_clear`` refuses the pair, which no program issues.
     - ``rng:clear_with_draw``
   * - G2
     - A CBD draw in the cycle that accepts RNG_SECRET took 12 of its 24
       chunks.
     - low
     - ``a_no_cbd_draw_with_secret`` refuses the pair. A CBD draw beside
       RNG_RESEED loses nothing and stays allowed.
     - ``rng:cbd_tail_under_command``, ``rng:reseed_with_draw``
   * - G3
     - A residue draw that ran dry in the accept cycle of RNG_RESEED set
       ``o_rng_underflow`` at the edge that clears it, which would have ended
       the next job with RNG_UNDERFLOW.
     - low
     - The underflow of a draw in that cycle is not taken, because it belongs
       to the job before.
     - ``rng:underflow_in_reseed_cycle``, fails without the fix
   * - G4
     - ``dhk_rng`` had no seeded state, so a draw after reset or after an
       entropy error in RNG_RESEED ran on a zero or stale keystream without
       any flag. A command that reached a busy unit was dropped without any
       flag.
     - medium
     - ``dhk_rng`` keeps a seeded flag, set by a completed RNG_RESEED and
       cleared by ``i_rst_n``, an entropy error or an ended reseed. A draw
       while it is clear loads nothing and raises ``o_fault``, as every unit
       does for a dropped command. ``dhk_seq`` then stops the job and
       ``dhk_host`` enters FATAL with STATUS.FAULT set.
     - ``rng`` cases ``unseeded_after_*``, ``top_unit_faults`` cases
       ``rng_unseeded``, ``rng_unseeded_es_error`` and ``cbd_slip``, each
       fails without the fix
   * - E1
     - IMPORT-512 with a first or last ek value of 4095 under a matching
       H(ek). The job stopped before the load of PART_DK_HZ, so the last four
       dk beats were never read, against the rule that a bad ek value still
       reads the whole input.
     - low
     - The checked t-hat and rho streams and the load of PART_DK_HZ share one
       link, so the stop falls in front of the H(ek) and z stream. Only
       barrier bits change.
     - ``top_spec_b:ek_modulus_reads_whole_input``, ``top_import_errors``,
       ``top_stops``, ``seq`` (fails without the fix)
   * - E2
     - IMPORT-768 with q in the first ek value and a read error on the last
       dk byte reported EK_MODULUS, where the interface gives DMA_READ.
     - low
     - ``dhk_seq`` lets DMA_READ or ES_FAILURE replace a held EK_MODULUS.
       Every other error keeps the first status.
     - ``top_import_errors:ek_modulus_then_dma_read``, fails without the fix
   * - A1
     - Abort whose request reaches ``dhk_seq`` in the issue cycle of
       KS_KEY_OUT (DECAPS-512) or KS_FILL_Z (KEYGEN-512). ``dhk_keyslot``
       dropped the command while ``dhk_seq`` waited on its done, and the job
       hung until ``i_rst_n``.
     - high
     - The pending flag is not set for a command that ``dhk_keyslot``
       dropped, and ``dhk_top_keygen_words`` follows the same rule for the
       H(ek) and z words (``a_keyslot_wait_on_taken_command``,
       ``a_keyslot_stream_ends_on_abort``).
     - ``top_stop_edges`` cases ``decaps512-abort-key_out_issue`` and
       ``keygen512-abort-fill_z_issue``, fail without the fix
   * - A2
     - Abort whose request reaches ``dhk_seq`` in the issue cycle of
       DMA_STORE_K (DECAPS-512). The whole K burst was written under an
       ABORTED record.
     - medium
     - A DMA_STORE_K that meets a request in its issue cycle is withheld from
       ``dhk_dma`` (``a_no_key_store_in_request``,
       ``a_dma_wait_on_taken_command``).
     - ``top_stop_edges:decaps512-abort-store_k``, fails without the fix
   * - A3
     - Abort of a job while the entropy source stalls in its reseed. The job
       completed as ABORTED only once the source delivered again.
     - medium
     - ``dhk_seq`` drives ``o_rng_abort`` while a request is present, and
       ``dhk_rng`` ends the reseed or secret draw with its done and clears the
       partial values (``a_abort_ends_draw``).
     - ``top_stop_edges:keygen512-abort-entropy_stall``, fails without the
       fix
   * - A4
     - Abort in the issue cycle of KS_FILL_Z (KEYGEN-512), once A1 let the
       job stop. The closing RNG_CLEAR met the last keyslot draw of the
       window, and ``a_no_draw_with_clear`` fired.
     - low
     - The drain also waits for every draw window to end before the clear
       program starts.
     - ``top_stop_edges:keygen512-abort-fill_z_issue``
   * - A5
     - Abort accepted one to three cycles before the K burst is issued. Its
       request reached ``dhk_seq`` two cycles after the CTRL write, once
       DMA_STORE_K was taken, so K was written under an ABORTED record.
     - medium
     - ``dhk_host`` drives ``i_stop`` of ``dhk_dma`` from the cycle after a
       stop takes effect. A K burst whose AWVALID was not asserted by the
       cycle the stop took effect writes nothing.
     - ``top_kstop``, some of whose points fail without the fix
   * - H1
     - IMPORT on slot 1 with an abort, or a descriptor read error, in the cycle
       that ``dhk_dma`` takes the record request. The record left with OK
       while the slot was named in the zeroize mask and emptied.
     - high
     - The take cycle counts as a record being written, both for the entries
       that an abort covers and for the zeroize mask
       (``a_record_slot_agree``).
     - ``host`` (``test_stop_at_take``, fails without the fix),
       ``top_stop_edges:import512-abort-record_take``
   * - D1
     - IMPORT, then ZEROIZE or a soft reset. z stayed unmasked in
       ``dhk_dma`` buffer words, the held RAM output, the stream engine and the
       word split FIFO until a later job overwrote them.
     - medium
     - After a LOAD of PART_DK_S or PART_DK_HZ every STREAM writes zero over
       each buffer word it reads and ends with a read of a zeroed word. The
       stream engine and the word split clear their registers after use.
     - ``top_scrub``, fails without the fix
   * - D2
     - IMPORT stopped by an error, an abort, a soft reset or ``i_rst_n``
       before its STREAM had read every s-hat or z word. The words not yet
       streamed stayed unmasked in the ``dhk_dma`` buffer.
     - medium
     - DMA_ABORT, which the clear program of every stop issues before the
       record, zeroes every buffer word that took s-hat or z. After
       ``i_rst_n`` the whole buffer is zeroed before the sweep ends.
     - ``top_scrub`` cases ``dk<set>_<cause>_<phase>`` (stopped IMPORT
       jobs, most of which fail without the fix), ``dma``
   * - D3
     - A long write ran at two thirds of the bus rate, because the write feed
       kept at most two beats in flight and did not count the beat popped in
       the same cycle.
     - low
     - With WREADY held high every write burst sends one beat a cycle from
       first to last beat.
     - ``dma``, ``top_unit_faults:write_rate``, both fail without the fix
   * - I1
     - ENCAPS with one coefficient beat of the last POLY_STORE lost. The
       DMA_PACK beside it stays busy, ``dhk_dma`` drops the DMA_WRITE of c and
       reports it, but ``dhk_seq`` waited on that write's done, so no clear
       program ran and a later soft reset never started.
     - high
     - After a fault the waits on ``dhk_dma``, ``dhk_keyslot`` and
       ``dhk_rng`` end, the job runs to its next barrier, and the DMA_ABORT of
       the clear program ends the PACK.
     - ``top_unit_faults:encaps_lost_store_beat``, ``seq``
   * - I2
     - DECAPS with one PRF lane beat lost under the last CBD_SAMPLE of the
       job. No later command met the late ``dhk_cbd``, so K-bar was written
       under an OK record and FATAL fell on the next job. The same held for
       the last CBD_SAMPLE of ENCAPS and KEYGEN.
     - high
     - ``dhk_seq`` takes the busy of the six units whose work the microcode
       times and reports a unit still busy in the first cycle after its
       checked window, or at the clear that follows its work.
     - ``top_unit_faults`` cases ``*_lost_lane_last_cbd``, ``seq``
   * - I3
     - ZEROIZE aborted one cycle after KS_ZEROIZE. The abort queued a second
       pass over the zeroize already running, so the record came at about
       cycle 775 against a stated bound of 390, and IMPORT-512 and -768 at
       about 782 against 721.
     - low
     - The stated bound counts the second pass.
     - ``top_stop_bound`` (ZEROIZE case)
   * - I4
     - The cycle T of the K rule was not defined for an internal fault.
     - low
     - The interface specification defines T as the cycle that
       ``dhk_host`` takes the fault, two cycles after the dropped command.
     - ``top_kfault`` (a fault in every cycle from A - 12 to R, K and the
       record decided by T)
   * - I5
     - Abort accepted in the cycle that ``dhk_dma`` takes a record. The
       record kept OK although its AWVALID came one cycle after the abort,
       unlike the K rule.
     - low
     - The interface specification states that a record taken by the cycle
       of the CTRL write keeps its status, and that its AWVALID follows in
       the next cycle.
     - ``top_kstop`` cases at A+105
   * - I6
     - Abort or soft reset accepted one or two cycles before a key-bus offer
       rises. ``dhk_keyslot`` drops its offer three cycles after the stop, so
       the offer still rose and the consumer took K of a job that reported
       ABORTED.
     - medium
     - The stop of ``dhk_host`` masks ``o_kb_valid``, the ready into
       ``dhk_keyslot``, the shares and the tag in ``dhk_top`` from the cycle
       after the stop took effect.
     - ``top_kbstop`` (fails without the fix at O-2 and O-1)
   * - I7
     - ``i_rst_n`` falls while a key-bus offer is up and not taken. The offer
       registers of ``dhk_keyslot`` clear only at the first clock edge of
       reset, so in the first reset cycle ``o_kb_valid`` was low but the
       tag and all three shares of K were still on the port, where a
       consumer that runs through the reset can see them.
     - high
     - ``dhk_top`` masks the shares and the tag with ``i_rst_n`` as well as
       the valid. The bench checks the whole key-bus port in every reset
       cycle of every top-level test.
     - ``top_reset:rst_n-decaps768-keybus_offer`` (fails without the fix
       in cycle R)
