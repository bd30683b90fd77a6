Verification plan
=================

The engine is tested against one transaction-level reference model
(``dv/model``), written from FIPS 203 and the interface specification, and
against OpenSSL's ML-KEM where a second implementation is useful. Expected
values never come from the RTL. Tests are C++ Verilator harnesses, run on the
fixed seeds in ``dv/tests/cases/seeds.txt`` with assertions on and with every
flop started from a random value.

Every test checks the shares as well as the results. Where a stream between
units carries a sharing, the harness recombines it and compares the value with
the model's intermediate. Replicated public data is compared copy by copy.

Unit tests
----------

Only the units whose failures would be hard to find from the top level have a
testbench of their own.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - test
     - what it checks
   * - ``poly_engine``, ``poly``
     - Every ``dhk_poly`` command at its stated latency, NTT and inverse NTT
       against the model, products with public and shared operands, public
       addends in engine 0 only, the unmask output only when enabled, and
       idle datapath registers at zero.
   * - ``mkeccak``
     - Three-share Keccak-f[1600] against the model for G, J and PRF inputs,
       share recombination after every permutation, fresh bits per chi cycle.
   * - ``xof``, ``xof_limit``
     - SHAKE128 expansion of A-hat and SHA3-256 against the model, the fixed
       five blocks per polynomial, the buffer swap times, and XOF_LIMIT with
       the candidate register forced through a Verilator forceable signal.
       A HASH after a short polynomial must clear the flag.
   * - ``keyslot``
     - Import masking with s values at and above q, refresh after use
       (recombined value unchanged, shares changed), zeroize, policy, the K
       unmask point only under the memory policy. Dry residues in a READ_S
       pass (36 cycles in, in the first word of the first polynomial and in
       the last word of the last one) and in an IMPORT empty the slot and
       leave no share on ``o_s``.
   * - ``host``
     - Register map, reset values and access types, completion reservation,
       queue depth, descriptor checks, abort and soft reset with zeroize
       masks, FATAL, interrupt. The ring counts are taken across the 16-bit
       wrap by 65,836 descriptors through rings of 256 entries, with jobs in
       flight when DESC_HEAD and COMP_COUNT step from 0xFFFF to 0.
   * - ``dma``
     - Burst split at 4 KB, eight reads in flight, error responses, ek
       modulus check, encode and decode of ek, dk and c, output commit rule,
       with random ready and response delays.
   * - ``pams``
     - Model decapsulations at all three sizes (valid, one bit flipped in u,
       one in v) with K against the model, then one code broken at a time at
       ML-KEM-1024 (both ends of every polynomial and random positions)
       giving K-bar, and the select latency, with fresh bits held outside the
       draw windows so that the held-draw assertions see idle cycles.
   * - ``decode``
     - Compress\ :sub:`1` of shared w against the model, including 832, 833,
       2496 and 2497, with fresh bits held outside the draw window.
   * - ``rng``
     - Trivium keystream against the model's Trivium, steering by
       ``rand_alloc_t``, outputs held while nothing draws, the 768-bit cap,
       residues below q, and long runs in which neither buffer runs dry.
       ``abort_in_draw`` raises ``i_abort`` in a stalled reseed, secret draw
       and pair draw, and with each command accepted under it, and expects
       the done in the next cycle with zero seed shares and ready low from
       then on. In a running draw ready stays up in the first cycle of the
       abort and the word (or, in the secret draw, the error flag) offered
       beside it is dropped. A command accepted under the abort never raises
       ready.
   * - ``rng_reject``
     - RNG_UNDERFLOW with both chunk buses forced to reject every chunk
       through Verilator forceable signals. A full general buffer lasts 27
       draws of three residues and a full CBD buffer six draws of 18, and the
       flag holds until the next reseed.
   * - ``cbd``
     - CBD for eta 2 and 3 and the message conversion against the model.
   * - ``rng_cbd``
     - ``dhk_cbd`` fed by the CBD path of ``dhk_rng``, against the model, with
       the random inputs of ``dhk_cbd`` changing only at the allocation edges.
   * - ``lane``
     - The lane core against ``lane_match`` of the model for every x at every
       width, both sides of every interval edge under every switching error,
       results and latency with random idle cycles, and output shares that
       change with the fresh bits for a fixed split.
   * - ``seq``
     - The sequencer with stand-in units: the sweep, every program at every
       set, ZEROIZE and the error stops against the expected schedule, enabled
       cycles and draws, and aborts placed between a lane, READ_S or FILL_S
       command and its draw window.

The ``*_sva`` tests and ``miter_sva`` run the formal checkers in Verilator
and are described in the formal notes.

Top-level tests
---------------

Every top-level test runs ``dhk_top`` with an AXI4 memory model of 100
cycles' latency, an entropy model and a key-bus sink. The memory model
randomizes ready signals and response delays unless a test fixes them, and
checks the AXI rules of the interface specification (ID 0, no burst across
4 KB, at most eight reads in flight, no response accepted without a request).

Each top-level test reports named cases, and a failing case is listed on its
own in ``dv/known_issues.txt`` while the rest of the test still counts.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - test
     - what it checks
   * - ``top_smoke``
     - One IMPORT and one DECAPS at ML-KEM-768 with every unit-boundary stream
       recombined against the model in dataflow order.
   * - ``top_decaps``
     - DECAPS at all three sizes with two resident keys each and six
       ciphertexts a key: K against the model and OpenSSL, ciphertexts with
       one bit flipped in u (two) and in v (two) giving the model's K-bar, and the recombined streams at the unit ports, u-hat and
       r-hat in the ``dhk_poly`` banks, the lane result of every coefficient and
       the match bit against the model's trace. It also measures latency, fresh
       bits per consumer and enabled cycles per unit for each set, and the idle
       figures.
   * - ``top_encaps``
     - ENCAPS at all sizes under both policies: c and K against the model,
       OpenSSL decapsulates c to K. An ek value of 3329 or 4095 at the first,
       a middle or the last coefficient gives EK_MODULUS and writes nothing.
   * - ``top_keygen``
     - KEYGEN from entropy-model seeds under both policies: ek against the
       model, OpenSSL imports it, then DECAPS of an OpenSSL ciphertext agrees.
       KEYGEN over a resident key.
   * - ``top_import_errors``
     - dk with a wrong H(ek) (HASH_MISMATCH), dk with a bad ek value
       (EK_MODULUS), ENCAPS of an ek with a value of q, dk with s values from
       3329 to 4095, DMA_READ and ES_FAILURE in IMPORT, and every descriptor
       check, each leaving the slots as the specification says. An IMPORT at
       each set leaves no keyslot or residue draw in ``dhk_rng``.
       ``ek_modulus_then_dma_read`` combines a value of q in the first ek
       coefficient with a read error on the last dk byte, and expects the
       H(ek) and z part to be read and the job to report DMA_READ.
   * - ``top_host``
     - Queue depth of eight, a full completion ring, a doorbell after a long
       idle stretch, abort and soft reset with jobs taken, ``i_rst_n`` in the
       load and compute phases, the interrupt causes and backpressure on every
       channel.
   * - ``top_enables``
     - One job of every program at every set under the memory policy, with
       each unit's enabled cycles against the clock-enable table.
   * - ``top_zeroize``
     - ZEROIZE of imported, generated and empty slots, SLOT_EMPTY afterwards,
       and the neighbouring slot still correct.
   * - ``top_faults``
     - AXI errors, abort, abort with a zeroize mask, soft reset, ``i_rst_n``,
       entropy errors and key-bus timeouts in every phase of every program,
       and aborts of DECAPS between a lane command and its draw window
       (``decaps<set>-abort-decode_start`` and ``-lane_begin``).
   * - ``top_reset``
     - ``i_rst_n`` in every job phase with the memory model reset alongside,
       soft reset in every phase, a register access and a doorbell in the
       first cycle after each, banks and stores read back zero after the
       sweep. The doorbell after ``i_rst_n`` uses the rings at their reset
       address and size, and its IMPORT must end in an OK record and a slot
       that matches the model's key. Also the timing of ``i_es_error`` in and
       outside the load phase, and the ring registers written while busy.
       ``rst_n-decaps768-keybus_offer`` drops ``i_rst_n`` five cycles after a
       key-bus offer rises that is never taken, and the shares and tag must
       read zero with ``o_kb_valid`` from the first reset cycle through the
       sweep.
   * - ``top_keybus``
     - Key-bus delivery with random ready, timeout and KEYBUS_TIMEOUT of
       zero, abort and soft reset during the offer, ENCAPS and KEYGEN under the key-bus policy,
       KEYBUS_LOCK forcing the key bus.
   * - ``top_entropy_errors``
     - RNG_UNDERFLOW and XOF_LIMIT in mid-compute of KEYGEN, ENCAPS and
       DECAPS at every set (see `Forced entropy errors`_): the record, no
       output written, the working state zero at the record, the slots, and
       the next job against the model. XOF_LIMIT in ENCAPS jobs that follow
       an XOF_LIMIT job, with and without an IMPORT between.
   * - ``top_stops``
     - Every job stopped at points spread over its whole run: aborts, ``i_rst_n``,
       and each error where it can arise (see `Stop sweep`_), with the record,
       memory, working state and slots checked, then the same job and an
       IMPORT on another slot against the model.
   * - ``top_kstop``
     - An abort and a soft reset in every cycle from 12 cycles before the K
       burst of DECAPS and ENCAPS to the record burst, at every set, with K
       whole or untouched as the first AWVALID of its burst decides (see
       `K burst sweep`_).
   * - ``top_kbstop``
     - An abort and a soft reset in every cycle from 16 cycles before the
       key-bus offer of DECAPS and ENCAPS up to the offer cycle, at every
       set, with no offer after the stop and the transfer in the offer cycle
       kept (see `K burst sweep`_).
   * - ``top_kfault``
     - An internal fault in every cycle from 12 cycles before the K burst of
       DECAPS and ENCAPS to the record burst, at every set, with K and the
       record decided by the cycle of the FATAL event, then a soft reset and
       a DECAPS against the model (see `Internal fault at the K burst`_).
   * - ``top_esstop``
     - An abort and a soft reset in every cycle from 3 cycles before the first
       entropy word of an ML-KEM-512 KEYGEN to 3 cycles after its last, and
       around the word runs of an ML-KEM-512 ENCAPS, with no word once the
       job has stopped, the target slot zeroized, and the same job again
       against the model (see `Entropy stop sweep`_).
   * - ``top_shares``
     - Chi-square test that each single share of s-hat, m', the CBD outputs
       and K is uniform for a fixed secret over many refreshes (see
       `Share uniformity`_).
   * - ``top_share_pairs``
     - Chi-square test that every pair of shares of s-hat, m', the CBD
       outputs and K is jointly uniform for a fixed secret, and that the pair
       distributions of two fixed secrets agree (see `Share pairs`_).
   * - ``top_random``, ``top_random_b``
     - At least 300 random jobs on each of two seeds, checked by a
       scoreboard against the model, with backpressure on every port, error
       responses, entropy failures, aborts and soft resets, the interrupt
       and KEYBUS_LOCK (see `Random job mix`_).
   * - ``top_replay``
     - Job sequences of the random mix that broke an RTL rule, on fixed
       timing. ``keygen_512-abort-cbd_sample`` aborts an ML-KEM-512 KEYGEN in
       the cycle its first CBD_SAMPLE is issued, expects ABORTED with no slot
       valid, then checks an ENCAPS against the model.
   * - ``top_stop_edges``
     - Stops at the edges of the keyslot streams.
       ``rng_underflow-import768-hz`` imports a valid ML-KEM-768 dk and
       forces the residue chunks to be rejected while its H(ek) and z read
       waits on memory, holding the buffer at eleven residues, and from the
       stream command on. RNG_UNDERFLOW then rises inside the stream step.
       The case expects the RNG_UNDERFLOW record, an empty slot and no firing
       of the fresh-draw rule at the z refresh. ``decaps512-abort-key_unmask``
       takes the cycle of the K unmask enable from a clean ML-KEM-512 DECAPS
       and aborts the same job so that the request reaches ``dhk_seq`` one
       cycle later. It expects one ABORTED record, no K in memory, the K
       unmask output of ``dhk_keyslot``, ``o_key_mem_valid`` and the K hold of
       ``dhk_top`` all zero once the engine is idle, and a DECAPS afterwards
       that matches the model. ``rng_underflow-import768-s`` rejects every
       residue chunk from the 200th s beat of an ML-KEM-768 IMPORT, so the
       residues run dry inside the s stream. ``rng_underflow-decaps768-read_s``
       does the same from the first KS_READ_S command of an ML-KEM-768 DECAPS,
       so they run dry inside its first s-hat pass. Both cases watch the RAM
       write port of the secret store and ``o_s`` of ``dhk_keyslot``. They
       expect no non-zero s-hat write while ``o_rng_underflow`` is high and no
       s beat with a share from the cycle after it rose, the RNG_UNDERFLOW
       record, the target slot empty and zero and the other slots unchanged.
       The DECAPS case also expects no K, and a DECAPS that matches the model
       after a new IMPORT of the key. ``rng_underflow-decaps768-last_word``
       starts the rejection late in the third s-hat pass, so the residues run
       dry inside its last word, with the same expectations.

       Two cases post two jobs on one slot with one doorbell.
       ``decaps768-dry-then-zeroize`` queues a ZEROIZE behind a DECAPS whose
       first s-hat pass runs dry and expects RNG_UNDERFLOW, then OK, the slot
       empty and zero and a later DECAPS refused with SLOT_EMPTY.
       ``import512-hash_mismatch-then-decaps`` queues a DECAPS behind an
       IMPORT with a wrong H(ek) over a slot that holds a key, and expects
       HASH_MISMATCH, then SLOT_EMPTY with no K written.

       The abort cases take a cycle from a clean run of the same job and aim
       the request at it. ``decaps512-abort-key_out_issue`` and
       ``keygen512-abort-fill_z_issue`` aim it at the issue cycle of KS_KEY_OUT
       and KS_FILL_Z, and ``keygen512-abort-fill_z_next`` at the cycle after
       KS_FILL_Z. Each expects one ABORTED record within 30,000 cycles and no
       fresh bits left in ``o_rand_keyslot`` of ``dhk_rng``. A hung engine is
       reset so that the later cases still run. ``decaps512-abort-store_k``
       aims it at the issue cycle of DMA_STORE_K and expects no K in memory
       when the K burst starts after the cycle the CTRL write was accepted.
       ``decaps512-abort-select_zeroize`` aborts 20 cycles before the selected
       K reaches ``dhk_keyslot``, with a zeroize mask that names slot 3, and
       expects the key register of ``dhk_keyslot`` to be zero once the
       ABORTED job is over. ``encaps512-abort-g_zeroize`` does the same for
       the K of G in an ENCAPS, and requires K to reach ``dhk_keyslot`` after
       the stop while the zeroize runs. ``encaps512-write_error-key`` fails
       the first c burst of an ENCAPS with SLVERR while K is in the key
       register, and expects DMA_WRITE, no K in memory and an empty key
       register after the record. ``keygen512-abort-entropy_stall`` stops the
       entropy source during the reseed of a KEYGEN and aborts it. It expects
       the ABORTED record within 30,000 cycles.

       ``import512-abort-record_take`` takes the
       cycle in which ``dhk_dma`` takes the record request of a clean
       ML-KEM-512 IMPORT and aborts the same IMPORT with the CTRL write
       accepted from two cycles before to two cycles after it. An OK record
       must leave the slot valid, an ABORTED record must leave it empty, and
       one run must land in the take cycle itself.
   * - ``top_scrub``
     - Unmasked z left outside ``dhk_keyslot``. After an IMPORT at each set,
       after an ML-KEM-768 IMPORT and a ZEROIZE of its slot, and after an
       ML-KEM-1024 IMPORT and a soft reset that zeroizes it, the test reads
       buffer words 2 and 3, the held output of the buffer RAM, the data
       registers of the stream engine and the FIFO of the keyslot word split,
       and then searches every register (a name ending in ``_r``) and RAM word
       outside ``dhk_keyslot`` for each 32-bit piece of z at every byte offset.
       None may be found.

       The ``dk<set>_<cause>_<phase>`` cases stop an IMPORT whose s-hat and z
       repeat a four-byte mark each, with ek and H(ek) from the model. The
       causes are a read error on the dk, an abort, a soft reset, FATAL from a
       read error on the fetch of a queued descriptor and ``i_rst_n``, and the
       phases are the load and the stream of s-hat (``load_s``, ``stream_s``)
       and of H(ek) and z (``load_hz``, ``stream_hz``). The phases come from
       the read addresses on the ports of an IMPORT of the same dk that ends
       OK (``dk<set>_ok``). A load is hit in the middle of its s-hat beats or
       at the last beat of H(ek) and z, and a stream in its middle. A read
       error can only answer a read, so for a stream it goes on the last beat
       of the part streamed next. The fetch of the queued descriptor is timed
       by trial runs without the error, and in ``load_s`` it answers before
       the first s-hat beat, because the s-hat bursts go out back to back.
       HASH_MISMATCH arises only where H(ek) is compared, so it has the one
       case ``dk<set>_hash_mismatch_stream_hz``. Every register and RAM outside
       ``dhk_keyslot`` must hold no four bytes of either mark once the record
       is written, once STATUS.BUSY falls after a soft reset, once STATUS.SWEEP
       falls after ``i_rst_n``, and for FATAL once ``dhk_seq`` reports the
       clear program done and again after the soft reset out of FATAL. Each
       case also checks the record, the slot left empty and zero, and that the
       same IMPORT then ends OK with the slot matching the dk.
   * - ``top_stop_bound``
     - The abort bound of the interface specification, with the memory model
       at 100 cycles and ready on every channel. For KEYGEN, ENCAPS and
       DECAPS at each set the CTRL write is accepted in compute cycle Start - 2
       of the longest stretch that the ``dhk_seq`` notes give, counted from the
       first cycle of ``o_ring_hold``. The case checks that ``pc_r`` of
       ``dhk_seq`` holds the opening step of the table in compute cycle
       Start - 1, that the request reaches ``i_ctrl_valid`` in Start and that
       the job stays in RUN until the next barrier is fetched. IMPORT has no
       compute phase and the notes give no stretch for it, so its case aborts
       a run from each step fetch of a clean IMPORT, one cycle before the fetch.
       Every abort must end in one ABORTED record whose first AWVALID comes no
       later than the bound, the larger of the fixed figure and the figure
       plus L, after the cycle the CTRL write was accepted. No K may be written,
       and the same job afterwards must match the model (ek and the slot for
       KEYGEN, c and K for ENCAPS, K for DECAPS, the slot for IMPORT).
   * - ``top_meet``
     - Requests that meet on one keyslot, buffer, ring entry, register or the
       key bus, each against the outcome the interface specification gives
       (see `Meeting requests`_).
   * - ``top_spec``
     - Statements of the interface specification that no other top-level
       test reaches: register access rules, EXOKAY and single-beat error
       responses, descriptor fields that an opcode does not use, buffers and
       rings at the top of the address space, registers in FATAL and through
       a soft reset, slot state during jobs and the interrupt timing (see
       `Specification cases`_).
   * - ``top_gate``
     - Power-up, then one IMPORT and one DECAPS at ML-KEM-512 against the
       model, from the ports of ``dhk_top`` alone, so that ``make gate-top``
       can run it unchanged on the synthesized netlist.
   * - ``top_spec_b``
     - Statements of the interface specification that no earlier case
       checked from the ports: register field widths, the in-use rule on
       every geometry register, split register writes, a misaligned DECAPS
       input, unused fields of KEYGEN and ENCAPS, the order of inputs,
       entropy, outputs and records on the ports, entropy errors outside the
       load phase and for a single cycle, the compute phase under a slow
       source, the cycles in which DESC_HEAD and a record show in the
       registers, equal latency per program, the configuration through a
       soft reset and ``i_rst_n`` out of FATAL
       (see `Further specification cases`_).
   * - ``top_placement``
     - Rings of 32 to 128 entries wrapped several times, buffers that overlap
       within one job and between two queued jobs, and buffers of every set
       at and past the top of the address space, from the ports alone (see
       `Placement cases`_).
   * - ``top_unit_faults``
     - A command dropped by a busy unit, a draw from an unseeded ``dhk_rng``,
       a stream beat lost under the last store or the last CBD run of a job
       and the write rate under a ready W channel (see `Unit faults`_).

Every top-level build binds ``dv/sva/dhk_draw_rule.sv``, which checks the
fresh-draw rule of the architecture notes at every gadget instance of
``dhk_top``. It prints how many instances of each gadget it checks, and a
firing fails the running case of any top-level test.

Share uniformity
----------------

``top_shares`` imports an ML-KEM-512 dk into slot 0 with the key-bus policy.
Every s-hat coefficient of the dk holds 1234, which the engine accepts because
H(ek) covers only ek. It then decapsulates one model ciphertext 40 times. With
the key and c fixed, every secret in the job is fixed, and each single share
must be uniform over its range.

Before a job's shares are used as samples, the recombined values are compared
with the model: s-hat on ``o_s`` must be 1234 everywhere, the message register
of ``dhk_decode`` must hold m', the outputs of ``dhk_cbd`` must contain r, e1,
e2 and Decompress\ :sub:`1`\ (m'), and the key bus must offer the model's K.

.. list-table::
   :header-rows: 1
   :widths: 30 22 14 12 22

   * - quantity
     - port
     - samples a share
     - bins
     - threshold
   * - s-hat after the refresh of each use
     - ``dhk_keyslot`` ``o_s``
     - 20,480
     - 128
     - 195.95
   * - m' (4-bit groups)
     - ``dhk_decode`` ``o_msg``
     - 2,560
     - 16
     - 44.77
   * - CBD and message outputs
     - ``dhk_cbd`` ``o_coef``
     - 61,440
     - 128
     - 195.95
   * - K (4-bit groups)
     - ``o_kb_share0`` to ``o_kb_share2``
     - 2,560
     - 16
     - 44.77

Residues go into bin v * 128 / q, so a bin holds 26 or 27 values and its
expected count is weighted by that number. The twelve tests (four quantities,
three shares) share an overall significance of 0.001, so each uses 0.001 / 12
after the Bonferroni correction. The thresholds are the chi-square quantiles at
that level for 127 and 15 degrees of freedom. A test with fewer than 20
expected samples in any bin fails.

Because ``o_s`` carries the sharing that is written back, the s-hat samples of
one job are the shares that the slot holds after that use. A refresh that is
skipped repeats the same 512 sharings in every job and fails the test (test
bugs T01 and T02).

Share pairs
-----------

With three shares, any two shares of one value must together be uniform and
independent of the secret. ``top_share_pairs`` checks this at the four ports
of ``top_shares``. It imports two ML-KEM-512 dks with the key-bus policy, one
into slot 0 with every s-hat coefficient at 1234 and one into slot 1 with
every coefficient at 0. Each slot then decapsulates its own model ciphertext
60 times, the two slots taking turns. The recombined values are compared with
the model as in ``top_shares`` before any share is used as a sample, and m'
and K enter only from jobs in which they match.

The shares of one value form the pairs (0,1), (0,2) and (1,2), and each pair
goes into a joint histogram of 16 by 16 cells, one histogram per quantity,
binning, pair and secret.

.. list-table::
   :header-rows: 1
   :widths: 30 22 18 15 15

   * - quantity
     - port
     - binnings
     - pairs a secret
     - fewest expected in a cell
   * - s-hat after the refresh of each use
     - ``dhk_keyslot`` ``o_s``
     - high, low
     - 30,720
     - 120
   * - CBD and message outputs
     - ``dhk_cbd`` ``o_coef``
     - high, low
     - 92,160
     - 360
   * - m' (4-bit groups)
     - ``dhk_decode`` ``o_msg``
     - nibble
     - 3,840
     - 15
   * - K (4-bit groups)
     - ``o_kb_share0`` to ``o_kb_share2``
     - nibble
     - 3,840
     - 15

The binnings are chosen as follows:

* A residue v goes into bin v * 16 / q for the high cells and into bin v mod
  16 for the low cells. Either way a bin holds 208 or 209 residues, and the
  expected count of a cell is weighted by the product of its two bin sizes. A
  relation such as x\ :sub:`0` + x\ :sub:`1` = s puts the high cells on a
  narrow band, while a relation between the low bits of two shares averages
  out in the high cells and shows only in the low ones.
* Boolean shares are cut into nibbles, and the nibbles at one position of the
  two shares form a pair. The 64 positions of m' or K are pooled, although
  their secret nibbles differ. A leak such as b = a XOR s then spreads over
  one diagonal for each nibble value of the secret and can look uniform in
  the (a, b) cells. With three shares it still shows in another pair, because
  the third share c is a XOR b XOR s. The cells (a, b XOR s) of one pair are a
  fixed permutation of the cells (a, c) of another, so the three pair tests
  together also cover the cells aligned to the secret. The leak b = a XOR s,
  for example, leaves c at zero, which the (a, c) cells reject.
* The arithmetic secrets need no such care, because s-hat has one value and
  the CBD outputs take only a few (the noise values and 0 or 1665).

For every quantity, binning and pair there are three tests: the uniformity of
the cells for each of the two secrets, and a two-sample chi-square test that
the two secrets give the same cells (fixed against fixed). The two-sample test
asks only whether the secrets can be told apart. A bias that is the same for
both secrets passes it, and a difference between them fails it even where the
expected cells of one secret could not be modelled exactly. Cells that are
empty in both samples are dropped, and each one removes a degree of freedom.
The 54 tests (six quantity and binning rows, three pairs, three tests) share
an overall significance of 0.001, so each uses 0.001 / 54 after the Bonferroni
correction. The test computes each threshold from the regularized incomplete
gamma function, which gives 359.02 at 255 degrees of freedom. A histogram with
fewer than 5 expected samples in a cell fails.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - case
     - checks
   * - ``self_check``
     - The quantile function against table values (3.841, 29.588, 135.807 and
       149.449), then the same tests on software samples of the sizes above,
       in which every share alone passes the single-share test of 16 bins. A
       leaky sample holds the pairs (x, s - x) and (x, s XOR x) of a
       two-share sharing, and every test of its pair must reject it. A reused
       sample holds residue sharings (r, r, s - 2r), one mask in two shares.
       The uniformity test must reject all three of its pairs and the
       two-sample test the pairs (0,2) and (1,2), while its pair (0,1) is the
       same for both secrets. A sound sample of three-share sharings must pass
       every test. The messages of the self-check repeat one byte, so that the
       pooled nibble cells see one secret value.
   * - ``import``
     - Both IMPORT jobs end OK.
   * - ``decaps``
     - Status, recombined s-hat, m', CBD outputs and the offered K of every
       job against the model.
   * - ``s_hat``, ``m_prime``, ``cbd``, ``key_bus``
     - Uniformity of every pair for each secret and binning.
   * - ``fixed_vs_fixed``
     - The two-sample test for every quantity, binning and pair.

The test pairs neither shares of different coefficients or positions nor the
high bits of one share with the low bits of another. It says nothing about
transitions in a register, which the transition rule of the architecture notes
and the netlist checks cover.

The test bugs T01 and T02 also fail this test, at its ``s_hat`` and
``fixed_vs_fixed`` cases, when ``dv/mutants/run_mutants.sh`` runs them against
it. The committed rows name ``top_shares``, so ``make mutants`` does not run
that pairing.

Random job mix
--------------

``top_random`` and ``top_random_b`` run the same generator on two seeds, in
batches of 4 to 12 jobs, until at least 300 jobs have run. Each batch is one
case (``seed1_batch00`` onward), so a failure is located and the later batches
still run. A batch that fails on the slot state ends with four ZEROIZE jobs, so
that the next batch starts from a known state.

Each batch draws new conditions while the engine is idle:

* memory latency from 1 to 200 cycles, ready on AR, AW and W from 25 to 100
  percent, and R and B valid delays at the same rates,
* ready delays and split write order on the AXI4-Lite port,
* entropy valid from 20 to 100 percent,
* key-bus ready from 0 to 100 percent and KEYBUS_TIMEOUT from 0 to 65,536,
* descriptor and completion rings of 1 to 16 or 256 entries.

Jobs mix KEYGEN, IMPORT, ENCAPS, DECAPS and ZEROIZE over the three parameter
sets, four slots and both policies. DECAPS inputs are model encapsulations to
the slot's key, the same with one bit flipped, or random bytes. IMPORT inputs
include a wrong H(ek), an ek value from 3329 to 4095, and s values above q.
About one job in five carries one fault: an error response (SLVERR or DECERR)
on a burst of its input, its output or its K, or an entropy failure after a
random number of words. About one in eleven has a descriptor fault. Software
posts jobs in random groups, keeps up to the descriptor ring size outstanding,
so the queue fills to eight, and reads records as they arrive. One batch in
four has an abort or a soft reset at a random time, with a random zeroize mask.

The scoreboard judges every record in ring order against the slot state that
earlier jobs left:

* record tag, number, opcode, slot and status,
* ek of KEYGEN and c of ENCAPS in memory, K in memory or on the key bus, and
  the number of entropy words taken,
* under any status other than OK, no K in memory and no offer, except the
  withdrawn offer of KEYBUS_TIMEOUT, which must last exactly KEYBUS_TIMEOUT
  cycles,
* under ABORTED, K in memory either absent or whole and correct,
* STATUS.SLOT_VALID and STATUS.SLOT_POLICY at the end of each batch,
* every write burst of a batch inside the completion ring or an output or K
  buffer of one of its jobs.

The mix also drives the interrupt and the key-bus lock. These draws come from
a generator of their own and take none from the job stream:

* Each batch writes IRQ_ENABLE with a random value, and software reads
  IRQ_STATUS whenever ``o_irq`` is high and at random times otherwise, then
  clears all, some or exactly the bits it read, now and then rewriting
  IRQ_ENABLE.
* A monitor keeps IRQ_STATUS from the status byte of every record burst and
  the accepted W1C and IRQ_ENABLE writes, with a cause winning over a clear in
  the same cycle. Every IRQ_STATUS read must equal it at the cycle the read is
  accepted. ``o_irq`` is checked in every cycle. It must follow a record from
  the cycle in which the record's causes read back, and a register write
  within one cycle of that.
* One batch in five writes KEYBUS_LOCK, with 1 or with all ones, at a random
  time within 20,000 cycles of its first doorbell. The scoreboard judges a
  job under the lock when the record ahead of it was written after the lock,
  or its doorbell came after it. A job whose record was issued before the lock is
  judged without it, and the one running at the lock either way. Under the
  lock ENCAPS and DECAPS must offer K and never write it, key_addr goes
  unchecked, and IMPORT and KEYGEN store the key-bus policy, which the
  STATUS check at the end of the batch sees. A write of zero and any soft
  reset must leave the lock set. The batch then ends with ``i_rst_n`` at idle,
  after which KEYBUS_LOCK, IRQ_STATUS, IRQ_ENABLE and STATUS read zero, and
  the next batch starts from empty slots.

Where the specification leaves a choice, the scoreboard keeps every state it
allows. A job whose record was being written when an abort took effect may
report either outcome, and a job that was posted but not yet fetched may or may
not be aborted. An IMPORT, KEYGEN or ZEROIZE that was running may or may not
have passed its checks, so its slot may be kept or emptied. Later records and
the STATUS bits then decide between those states. The parameter set of a slot
is shown by DECAPS with another set, and its key by later decapsulations.

The mix does not reach the following:

* ``i_rst_n`` under traffic,
* FATAL, because no descriptor fetch or record write gets an error response,
* RNG_UNDERFLOW and XOF_LIMIT, which random inputs do not give,
* a second abort or soft reset while one is carried out, a ZEROIZE mask
  written alone, and CTRL writes during the sweep, which directed cases of
  ``top_meet``, ``top_spec`` and ``top_spec_b`` check instead,
* an IRQ_STATUS.FATAL cause, since the mix never enters FATAL.

Rings of 32 to 128 entries, overlapping buffers and buffers that run past
0xFFFFFFFF are left to ``top_placement``.

KEYBUS_LOCK, IRQ_STATUS and ``o_irq`` under traffic are reached by both tests,
as described above.

``make soak`` runs the two tests on the seeds of
``dv/tests/cases/soak_seeds.txt``, ``SOAK_JOBS`` (default three) at a time and outside CI.

The abort cases of ``top_faults`` each use one zeroize mask, so not every mask
is run at the top level.

Meeting requests
----------------

``top_meet`` works through the places where two requests can meet, with
ML-KEM-512 keys so that each case stays short. Every case posts its jobs
behind one doorbell where it can, so they are in the queue together, and
checks the records, K against the model and the slot valid bits. Where the
specification leaves an outcome open, the case checks the outcome we expect
it to state, and the case comment says so.

* Two jobs on one slot: DECAPS queued before and after an IMPORT, a ZEROIZE
  and a KEYGEN of its slot, behind an IMPORT that fails on H(ek) and a KEYGEN
  whose ek write fails, and behind an IMPORT of another parameter set.
* Shared buffers: a KEYGEN ek read by the next ENCAPS and its c read by the
  DECAPS after it, ENCAPS with ek and c in one buffer, K of ENCAPS over the
  end of c, K of DECAPS over its own c, and two jobs writing K to one
  address.
* Rings: a descriptor written past DESC_TAIL, a ring of one descriptor
  entry reused while its job runs, a wrapped ring of four entries with eight
  jobs queued and a ninth waiting, a completion ring of one entry.
* Registers: ring geometry written behind a doorbell and with a record
  unread, DESC_TAIL and COMP_HEAD written during a soft reset, an
  IRQ_STATUS clear accepted in the cycle a record write response arrives,
  and a read and a write of KEYBUS_TIMEOUT shown in the same cycle.
* Abort, soft reset and FATAL: queued IMPORT, KEYGEN and ZEROIZE aborted
  before their checks, an abort with eight jobs taken and a ninth posted, an
  abort while a descriptor read is in flight, a zeroize mask that names the
  slot of a DECAPS taken just after the abort, a second abort and a soft
  reset during an abort, ABORT and SOFT_RESET in one write, and a record
  write error with jobs queued followed by a doorbell in FATAL.
* Key bus: a transfer in the cycle an abort or a soft reset takes effect,
  KEYBUS_TIMEOUT written during an offer and in its first cycle, FATAL and
  ``i_rst_n`` during an offer, and KEYBUS_LOCK set with one DECAPS past its
  checks and one queued.

Cases that must land a request in one given cycle (the interrupt clear, the
key-bus transfer, the KEYBUS_TIMEOUT write) take the cycle from a run of the
same job on the same memory and entropy timing, and fail if the two requests
did not meet.

Specification cases
-------------------

``top_spec`` is written from the interface specification and the ports of
``dhk_top`` alone, and reads no internal signal. It uses ML-KEM-512 keys,
with slot 0 under the memory policy and slot 1 under the key-bus policy. Each
case checks one group of statements:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - case
     - what it checks
   * - ``ctrl_ignored_during_sweep``
     - Every register at its reset value in the sweep after the first reset.
       Ring set-up, a ZEROIZE doorbell, then ABORT with a full zeroize mask and
       SOFT_RESET, all written during the sweep. The CTRL writes are answered
       OKAY and ignored, so DESC_TAIL stays 1 and the ZEROIZE ends OK once the
       sweep is over. KEYBUS_TIMEOUT takes a write during the sweep.
   * - ``reserved_bits_read_zero``
     - DESC_BASE, COMP_BASE and IRQ_ENABLE written with all ones read back
       0xFFFFFFE0, 0xFFFFFFF0 and 0x7. KEYBUS_LOCK written with 0xFFFFFFFE
       stays clear, and CTRL reads zero.
   * - ``ring_size_above_eight_ignored``
     - DESC_SIZE and COMP_SIZE keep 5 through writes of 9, 12 and 15, and
       take 8.
   * - ``partial_strobe_slverr_no_effect``
     - Writes with strobes 0x0, 0x1, 0x3, 0x7, 0x8 and 0xE get SLVERR and
       leave every register as it was. A doorbell with strobe 0x1 takes no
       descriptor, and an ABORT with a zeroize mask under strobe 0x3 leaves
       both slots.
   * - ``unmapped_offset_slverr_reads_zero``
     - Offsets outside the map, and aliases of ID, CTRL, STATUS, IRQ_ENABLE
       and DESC_BASE with upper address bits set, read zero with SLVERR and
       ignore writes with SLVERR. Every word offset of the 4 KB window is
       read once, OKAY up to 0x038 and zero with SLVERR above.
   * - ``read_only_write_okay_no_effect``
     - Writes to ID, STATUS, DESC_HEAD and COMP_COUNT get OKAY and change
       nothing.
   * - ``address_low_bits_and_prot_ignored``
     - ID read at offsets 1 to 3, DESC_BASE written at 0x017, and accesses
       with every ``i_axil_*prot`` value.
   * - ``back_to_back_accesses_in_order``
     - Two writes, then two reads, with the second shown from the cycle after
       the first is accepted and the first response held off for 0, 6 and 40
       cycles. The second must not be accepted before the first response is
       taken, and both must take effect in order. The case fails if the
       second was not shown for the whole hold.
   * - ``zeroize_mask_alone_ignored``
     - A CTRL write of the zeroize mask alone starts nothing, and slot 0
       still decapsulates to the model's K.
   * - ``exokay_*``
     - EXOKAY on the c read of DECAPS (DMA_READ), on the c write of ENCAPS
       (DMA_WRITE, K neither written nor offered), on the K write of DECAPS
       (DMA_WRITE), on a descriptor fetch and on a record write (FATAL).
   * - ``slverr_descriptor_second_beat``, ``slverr_input_middle_beat``, ``slverr_input_last_beat``
     - SLVERR on one beat of a burst only. The fetch error must give FATAL,
       the c read error DMA_READ. After each fetch error STATUS.QUEUED reads
       zero, IRQ_STATUS holds FATAL alone, no record is written and DESC_HEAD
       has not advanced.
   * - ``registers_in_fatal``
     - FATAL from a record write error with an earlier record unread. COMP_HEAD
       takes a write in FATAL, and a DESC_BASE write is taken exactly when the
       in-use rule allows it on the STATUS.BUSY and counts read at the time.
   * - ``ctrl_in_fatal``
     - FATAL from a fetch error with slots 0, 1 and 3 valid. KEYBUS_TIMEOUT
       takes a write. ABORT with slots 0 and 1 in its mask changes nothing,
       and SOFT_RESET with slot 3 in its mask leaves FATAL and empties slot 3
       alone. Slot 0 then decapsulates to the model's K.
   * - ``es_error_with_no_word_offered``
     - ``i_es_error`` held high with ``i_es_valid`` low. A refused descriptor
       and a ZEROIZE end as they would without it, and a DECAPS ends in
       ES_FAILURE with no word taken and no K.
   * - ``encaps_keybus_output_error_no_offer``
     - DECERR on the last c burst of an ENCAPS under the key-bus policy gives
       DMA_WRITE with no offer and nothing at key_addr.
   * - ``keybus_offer_through_register_writes``
     - A key-bus DECAPS offers K to a consumer that is not ready. A doorbell,
       writes to IRQ_ENABLE, IRQ_STATUS and DESC_BASE, a zeroize mask alone,
       a CTRL write with a partial strobe and an unmapped read all land in
       the offer, which must still stand 300 cycles later. The consumer then
       takes the model's K, and the queued descriptor completes after it.
   * - ``zeroize_pset_3_unused_fields``, ``import_unused_addresses_misaligned``
     - ZEROIZE with pset 3, the policy bit and misaligned addresses, and
       IMPORT with misaligned out_addr and key_addr, both ending OK.
   * - ``decaps_policy_from_slot``
     - DECAPS with the policy bit set and out_addr 0xFFFFFFF7 on a memory
       slot writes K to memory.
       DECAPS of a key-bus slot with key_addr 16 mod 32 offers K on the bus.
   * - ``decaps_empty_slot_check_order``
     - On an empty slot, key_addr 16 mod 32 gives BAD_DESCRIPTOR, and another
       parameter set gives SLOT_EMPTY.
   * - ``refuse_fields_of_keygen_encaps_zeroize``
     - BAD_DESCRIPTOR for a bit set in word 4 or 6 of a ZEROIZE, pset 3 of
       KEYGEN and ENCAPS, misaligned in_addr, out_addr and key_addr of ENCAPS
       under the memory policy, misaligned out_addr of KEYGEN, and ek of
       KEYGEN or ENCAPS running past 0xFFFFFFFF. Slot 3, which each of them
       names, keeps its key.
   * - ``buffers_at_top_of_memory``
     - c of DECAPS and of ENCAPS ending on byte 0xFFFFFFFF and K at
       0xFFFFFFE0 end OK against the model. The same c one beat higher is
       refused with no input read and no entropy taken.
   * - ``import_keygen_at_top_of_memory``
     - dk of IMPORT and ek of KEYGEN ending on byte 0xFFFFFFFF, each read or
       written across the 4 KB boundary below, against the model, and each
       one beat higher refused with the slot kept.
   * - ``soft_reset_keeps_irq_status``
     - DONE and ERROR left set through a soft reset, with ``o_irq`` high.
   * - ``soft_reset_meets_issued_record``
     - With the memory at 400 cycles' latency, SOFT_RESET is written once the
       record burst of a refused descriptor is issued. The record completes
       in memory after the write, DONE and ERROR are set, and the four counts
       read zero.
   * - ``failed_import_and_keygen_clear_policy``
     - IMPORT with a wrong H(ek) and KEYGEN with an ek write error, each over
       a key-bus key in slot 3, leave the slot empty with its SLOT_POLICY bit
       clear.
   * - ``rings_at_top_of_memory``
     - Descriptor ring at 0xFFFFFE00 and completion ring at 0xFFFFFF80, eight
       entries each, wrapped twice by refused, ZEROIZE and DECAPS jobs.
   * - ``buffer_split_ascending_once``
     - IMPORT, DECAPS, ENCAPS and KEYGEN at ML-KEM-1024 against the model,
       with every buffer across a 4 KB boundary. The bursts that touch each
       input and output, in the order issued, cover it exactly once in
       ascending address order.
   * - ``slot_state_during_jobs``
     - IMPORT and KEYGEN over a key-bus key in slot 3, with a memory of 300
       cycles' latency and an entropy source valid 3 percent of the time. From
       the first dk read, and from the first entropy word, STATUS shows slot 3
       empty with its policy bit clear. A DECAPS of slot 0 with STATUS read
       all through never shows slot 0 empty.
   * - ``descriptor_record_and_k_bursts_whole``
     - Over every burst of the run, each descriptor is read as one burst of
       two beats at its entry, each record written as one beat at its entry,
       and each K as one burst of two beats at its 32-byte-aligned address.
   * - ``irq_follows_status_and_enable``
     - ``o_irq`` rises at most two cycles after the B handshake of a record,
       and follows a W1C and an IRQ_ENABLE write within two cycles of their
       acceptance. The causes of a record are set in the cycle after its B
       handshake, and IRQ_STATUS and ``o_irq`` show them from the next cycle,
       which gives the two cycles.
   * - ``reset_values_after_use``
     - KEYBUS_LOCK and an IRQ_STATUS clear written with strobe 0x1 get SLVERR
       and change nothing. Under KEYBUS_LOCK, a DECAPS of a memory slot with
       key_addr 16 mod 32 ends OK with K on the key bus. DESC_SIZE and
       COMP_SIZE are lowered to 2 and 1 with the counts where they are, and
       the next record must be that of the descriptor at its new entry. Then
       ``i_rst_n`` arrives with every register away from its reset value, a
       pending interrupt, KEYBUS_LOCK set and two slots valid. Every register reads
       its reset value in the sweep, and STATUS reads zero after it.

The specification lets the ring geometry take writes in FATAL. After a fetch
error DESC_TAIL stays ahead of DESC_HEAD, so the rings stay in use. After a
record error they are free only once STATUS.BUSY has fallen and every record
has been consumed, so ``registers_in_fatal`` checks the in-use rule as it
reads rather than a write that is taken.

A beat error is placed by a rule on the memory model, on the second or last
beat of the first c burst with enough beats, since the split into bursts is
the engine's choice. The case fails if no such burst was issued.

Further specification cases
---------------------------

``top_spec_b`` is written like ``top_spec``, from the interface specification
and the ports of ``dhk_top`` alone, and has a case for every statement of the
specification that no other case checks from the ports. The test uses
ML-KEM-512 keys, with slot 0 under the memory policy and slot 1 under the
key-bus policy. Every STATUS read of the test also checks that bits 3 and
31:16 are zero and that QUEUED is at most eight.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - case
     - what it checks
   * - ``sweep_and_import``
     - Power-up, the sweep within 2,048 cycles, and the two home keys.
   * - ``register_widths_and_reserved_bits``
     - KEYBUS_TIMEOUT keeps all 32 bits of 0xFFFFFFFF, 0x80000001 and
       0x5A5AA5A5. DESC_TAIL and COMP_HEAD written with bits 31:16 set read
       back bits 15:0 alone, and the doorbell takes nothing. DESC_SIZE and
       COMP_SIZE keep 4 through writes of 0x18, 0x80000003, 0x10, 0x100 and
       0xFFFFFFF8, whose low four bits would give a legal size, and take
       every value from 0 to 8. ID, STATUS, DESC_HEAD and COMP_COUNT written
       with strobe 0x1 answer SLVERR and keep their values.
   * - ``ring_geometry_ignored_while_in_use``
     - DESC_BASE, DESC_SIZE, COMP_BASE and COMP_SIZE each ignore a write
       while a DECAPS runs with nothing posted or unread, while one record is
       unread on an idle engine, and while a descriptor waits behind a full
       completion ring of one entry. Each takes a write on an idle engine
       with every record consumed, and the DECAPS still gives the model's K.
   * - ``write_takes_effect_at_acceptance``
     - Sixteen IRQ_ENABLE writes and four doorbells with address first or
       data first, up to 30 cycles apart. ``o_irq`` must change, and the
       descriptor fetch start, no earlier than the cycle in which both
       halves are in, and ``o_irq`` within two cycles of it. The case fails
       unless at least five writes had their halves five or more cycles
       apart.
   * - ``refuse_decaps_in_addr_misaligned``
     - DECAPS with in_addr at 8, 1 and 15 mod 16, on the memory slot and the
       key-bus slot, gives BAD_DESCRIPTOR with no input read, no entropy, no
       output and the slots unchanged.
   * - ``keygen_encaps_unused_fields``
     - ENCAPS naming an empty slot, under the key-bus policy with key_addr
       at 0xF1 mod 0x100, ends OK with c and the offered K of the model and
       the slots unchanged. KEYGEN with in_addr 0x13 and key_addr 0xFFFFFFF9
       ends OK with the model's ek, and a DECAPS of its slot matches the
       model.
   * - ``ports_order_of_queued_jobs``
     - ENCAPS under each policy, KEYGEN and DECAPS under each policy, behind
       one doorbell, with the consumer ready 40 cycles into each offer. Every
       result matches the model. On the ports, each job reads its whole input
       and takes its entropy before its first output, ENCAPS gives K only
       after the last c response, each record is issued after the last
       output response and the end of the offer, and no job reads input or
       takes entropy before the record response of the job ahead.
   * - ``ek_modulus_reads_whole_input``
     - IMPORT whose first or last ek value is 4095 under a matching H(ek),
       and ENCAPS whose first ek value is 3329. Each ends with EK_MODULUS after reading
       every input beat exactly once and taking all its entropy words, with
       no output, and the IMPORT target is left empty.
   * - ``es_error_outside_load_phase_ignored``
     - ``i_es_error`` held high on an idle engine, and from the last entropy
       word of a DECAPS and of an ENCAPS to the record. Nothing changes, no
       error cycle is counted, and both jobs match the model.
   * - ``es_error_pulse_ends_load``
     - ``i_es_error`` high in one cycle of ``o_es_ready`` after 5 words of a
       KEYGEN and after 3 words of a DECAPS. Each ends with ES_FAILURE, no
       further word is taken, ``o_es_ready`` stays low to the record, nothing
       is written, the KEYGEN target is empty and the DECAPS slot keeps its
       key.
   * - ``slow_entropy_keeps_compute_length``
     - DECAPS with the source valid 2 and 1 percent of the time, and KEYGEN
       at 3 and 1 percent. The cycles from the last entropy word, which must
       come after the last input beat, to the first output must be the same
       at both rates.
   * - ``record_visible_from_second_cycle``
     - COMP_COUNT and IRQ_STATUS read back to back around the record of a
       refused descriptor, in ten rounds that each start one cycle later.
       Data shown up to the cycle after the B handshake holds the old value,
       and a read accepted two or more cycles after it the new one. The case
       fails unless both edges are met exactly for both registers.
   * - ``desc_head_follows_fetch_data``
     - DESC_HEAD read back to back through three fetches from a memory of
       400 cycles' latency. No read shown up to the last beat of the fetch
       sees it advanced, and it has advanced by one at the record.
   * - ``equal_latency_per_program``
     - Two IMPORT jobs of different keys, two ENCAPS jobs of different eks,
       two KEYGEN jobs and two ZEROIZE jobs (of a full and an empty slot),
       each pair on the same buffers and timing, take the same cycles from
       doorbell to interrupt.
   * - ``soft_reset_keeps_configuration``
     - Rings moved to other bases and sizes, IRQ_ENABLE and KEYBUS_TIMEOUT
       away from their reset values, then SOFT_RESET in the load phase of a
       DECAPS. The six registers and KEYBUS_LOCK keep their values, the four
       counts read zero, no record is written, both home slots stay valid,
       and the next job writes its record at entry 0 of the moved ring.
   * - ``keybus_lock_encaps_and_keygen``
     - Under KEYBUS_LOCK, ENCAPS under the memory policy with key_addr 16
       mod 32 ends OK with K offered and nothing at key_addr, and KEYGEN
       under the memory policy stores the key-bus policy. ``i_rst_n`` then
       clears the lock, and the sweep measures the same as at power-up.
   * - ``rst_n_leaves_fatal``
     - FATAL from a fetch error, then ``i_rst_n``. After the sweep STATUS,
       IRQ_STATUS, ``o_irq`` and the four counts are zero, and a ZEROIZE
       ends OK.
   * - ``geometry_ignored_behind_sweep_doorbell``
     - Rings set up during the sweep, then a ZEROIZE posted with its
       doorbell. The four geometry registers ignore writes while the
       descriptor waits for the sweep to end, the ZEROIZE then ends OK, and
       the registers take writes again.
   * - ``irq_clear_around_record``
     - A clear of DONE and ERROR accepted in the cycle of the B handshake of a
       refused descriptor's record, and one and two cycles after it. The
       causes are set in the cycle after the handshake and win over a clear
       in that cycle, so the first two leave both bits set with ``o_irq``
       high and the third clears them. The cycle is aimed from a first run,
       and the case fails unless each clear lands where it is meant to.
   * - ``abort_during_soft_reset``, ``soft_reset_during_soft_reset``
     - SOFT_RESET while a DECAPS of slot 0 computes with a refused descriptor
       queued, then ABORT or SOFT_RESET naming slot 3 while DESC_TAIL shows
       the first one still carried out. No record is written, IRQ_STATUS
       stays clear, the counts read zero, a DECAPS posted afterwards ends OK
       with the model's K, and only slot 3 is left empty.
   * - ``soft_reset_mask_during_abort``
     - ABORT while a DECAPS computes with two descriptors queued, then
       SOFT_RESET naming slot 3 before the abort has written a record. The
       three ABORTED records are written, DONE and ERROR are set, the counts
       then read zero and only slot 3 is left empty.
   * - ``zeroize_mask_alone_during_stops``
     - A zeroize mask of all four slots written alone during an abort and
       during a soft reset. Both stops end as they would without it, slots 0,
       1 and 3 keep their keys and policies, and slot 3 then decapsulates to
       the model's K.
   * - ``ctrl_at_sweep_end``
     - A ZEROIZE posted in the sweep, then a CTRL write accepted in cycle
       1,926 or 1,927 after ``i_rst_n``. ABORT and SOFT_RESET with a full
       mask, or SOFT_RESET alone, in cycle 1,926 are ignored and the ZEROIZE
       ends OK. SOFT_RESET in cycle 1,927 is carried out, so DESC_TAIL reads
       zero and no record is written. The write is issued its measured
       latency ahead, and the case fails if it lands in another cycle.

The sweep length is read by polling STATUS, so two sweeps are compared only
after the same reset and the same polling.

Some statements cannot be checked from the ports, and ``top_spec_b`` leaves
them to the tests named here:

* the Trivium key and IV bits of the reseed words, which shape only the
  masks (the ``rng`` unit test),
* K cleared inside the engine once an offer ends, open clock gates in reset
  and stopped clocks when idle (``top_stop_edges``, ``top_decaps``),
* ``i_axi_rlast`` on a beat the engine does not expect to be last, which an
  assertion flags, so no case drives it,
* the 16-bit wrap of the ring counts (the ``host`` unit test).

Placement cases
---------------

``top_placement`` is written like ``top_spec``, from the interface
specification and the ports of ``dhk_top`` alone. It places the rings and the
job buffers where the random mix does not, and uses ML-KEM-512 keys in slots
0 and 3 except where a set is named.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - case
     - what it checks
   * - ``rings_desc32_comp128_top``, ``rings_desc64_comp32``, ``rings_desc128_top_comp64``
     - Descriptor and completion rings of 32 and 128, 64 and 32, and 128 and
       64 entries, the completion ring of the first case and the descriptor
       ring of the last ending on byte 0xFFFFFFFF. Each case runs three times
       the larger ring plus five jobs, so both rings wrap at least three
       times. DECAPS jobs sit on both sides of the first wrap of each ring and
       of the third wrap of the descriptor ring, and the other jobs are
       refused descriptors and ZEROIZE jobs. Software posts groups of random
       size into the room left in the descriptor ring, reuses each entry once
       DESC_HEAD has passed it, and consumes a random number of records at a
       time. Twice a case it leaves the completion ring full, and then
       COMP_COUNT and DESC_HEAD must both stand one ring ahead of COMP_HEAD
       with STATUS.BUSY clear and nothing queued. Every record must carry
       its descriptor number, tag, opcode, slot and status, and every K the
       model's value. Fetch k must read entry k as one burst of two beats,
       record k must be one beat at its entry, DESC_HEAD may never run more
       than the completion ring size ahead of COMP_HEAD, STATUS.QUEUED may
       never exceed eight, and no other write may go outside the K buffers.
   * - ``overlap_in_one_job``
     - ENCAPS with c inside ek, with c over the end and over the start of
       ek, with K inside ek, with K at the start and in the middle of c, and
       with ek, c and K in one buffer (K on the last 32 bytes of c). DECAPS
       with K in the middle and on the last 32 bytes of its c. The buffer area
       must end as its first image with the model's c and then K written
       over it, and no write may fall outside c and K. An ENCAPS under the
       key-bus policy with key_addr inside c leaves c whole and offers the
       model's K.
   * - ``later_output_over_earlier_input``
     - A DECAPS and, behind the same doorbell, an ENCAPS whose c covers most
       of the DECAPS c. The DECAPS must give the model's K of the c it was
       given, and the ENCAPS the model's c and K.
   * - ``earlier_output_in_later_input``
     - Two DECAPS jobs behind one doorbell, the first writing its K into the
       c of the second. The second must give the model's K of the changed c,
       which is the implicit-rejection key.
   * - ``refuse_buffers_past_top``
     - At every set, dk of IMPORT, ek of KEYGEN, ek and c of ENCAPS and c of
       DECAPS start one beat past the last fitting address, half their
       length past it and on the last beat, 0xFFFFFFF0. Each is refused with
       BAD_DESCRIPTOR, no input read, no entropy, no output and the slots
       unchanged. The DECAPS of ML-KEM-768 and ML-KEM-1024 names an empty
       slot, so the checks out of order would give SLOT_EMPTY.
   * - ``larger_sets_at_top_of_memory``
     - An ML-KEM-768 IMPORT and DECAPS with dk and c ending on byte
       0xFFFFFFFF. Then at ML-KEM-1024 a KEYGEN with ek ending there and its
       unused in_addr and key_addr at 0xFFFFFFF0 and 0xFFFFFFF8, an ENCAPS
       that reads that ek and writes c in its place with K at 0xFFFFFFE0 over
       the last 32 bytes, and a DECAPS of the c, which must give the ENCAPS K.
       Every value is checked against the model.

The two-job cases require the second descriptor to be fetched before the
first record, so the jobs were queued together. The specification does not
allow a job buffer over a ring, and says only that the ring contents are then
undefined, so no case places one there.

Forced entropy errors
---------------------

An honest keystream never runs a residue buffer dry, and an honest rho gives
SampleNTT its 256 values in five blocks, so ``top_entropy_errors`` forces
signals to reach RNG_UNDERFLOW and XOF_LIMIT. The top-level simulator is a
test build, and ``dv/top/forceable.vlt`` marks three signals forceable in it
for these errors: the chunk buses ``stream_chunks`` and ``stream_cbd_chunks`` of
``dhk_rng`` and the candidate register ``cand_r`` of ``dhk_xof``. The same
signals are forced by the ``rng_reject`` and ``xof_limit`` unit tests. Three
unit inputs are forceable for `Unit faults`_.

* RNG_UNDERFLOW. Every chunk bit is forced to one once the job has made 256
  times k CBD draws (counted from ``o_rand_alloc`` of ``dhk_seq``), so every
  chunk reads 0xFFF and both samplers reject it. At least as many draws
  remain, far more than the six that a full CBD buffer holds.
* XOF_LIMIT. Bits 11 and 10 of every candidate are forced to one once
  256 floor(k²/2) A-hat coefficients have left ``dhk_xof``. For every A-hat
  entry of the job, the testbench counts with the model's SHAKE128 what
  SampleNTT would accept from five blocks under that force, and the case
  requires that no entry reaches 256. The unforced count is checked against
  the model's ``sample_ntt`` at the same time.

The force is held until the record and then released. Each case checks:

* one record with the expected status, IRQ_STATUS.DONE and ERROR, and the
  job's entropy words all taken,
* no write burst outside the completion ring (no ek, c or K) and no key-bus
  offer,
* at the record, every word of the ``dhk_poly`` banks is zero (they must
  hold data when the force is applied), and so are the outputs that the
  clear program sets to zero: ``o_key_low``, ``o_key_high`` and ``o_lane``
  of ``dhk_mkeccak``, ``o_msg`` of ``dhk_decode``, ``o_key`` of
  ``dhk_pams``, the seeds, consumer registers and residues of ``dhk_rng``,
  and ``o_key_mem`` of ``dhk_keyslot``,
* a KEYGEN target slot zeroized and empty, the slot of a DECAPS with its key
  unchanged, every other slot unchanged word for word, and STATUS.SLOT_VALID
  in agreement,
* the same job again without the force, checked against the model (K of
  DECAPS, c and K of ENCAPS, ek and the slot contents of KEYGEN).

ENCAPS and IMPORT issue no XOF_RHO, so an XOF_LIMIT flag left over from an
earlier job could hide the limit of a later ENCAPS. Case
``xof_limit_held-encaps768`` runs a forced ENCAPS, a second forced ENCAPS right
after it, an IMPORT of the slot 3 key (an OK record and the slot against the
model), and a third forced ENCAPS. Every forced job is checked as above and
must end with XOF_LIMIT, and the unforced ENCAPS that closes the case is
checked against the model.

Stop sweep
----------

``top_stops`` looks for stops that leave a gadget, a slot or a buffer in the
wrong state. It sweeps KEYGEN, IMPORT, ENCAPS and DECAPS at ML-KEM-512, and IMPORT and DECAPS
at ML-KEM-768, with the keys in memory policy. A clean run of each job comes
first and gives the cycles of its phases and its draw counts.

* Abort at 8 points, i/9 of the clean run for i from 1 to 8 (11 to 88
  percent), counted from the doorbell to the record's write response
  (``decaps768-abort-33pct``).
* ``i_rst_n`` at 33 and 66 percent.
* DMA_READ on the burst that holds the first or the last byte of the input,
  and DMA_WRITE on the first or the last burst of ek or c and on the K burst.
  ``top_faults`` already places them on the burst of the middle byte.
* ES_FAILURE at the first and the last reseed word (IMPORT, DECAPS), at the
  first seed word, the discarded word after share 0 and the last word
  (KEYGEN), and at the first reseed word, that discarded word and the last
  word (ENCAPS). The reseed is the same at every size, so these run at ML-KEM-512.
* EK_MODULUS at the first and the last ek coefficient, and together with a
  stale H(ek), where EK_MODULUS must win. HASH_MISMATCH with the first or the
  last byte of H(ek) changed, or a rho byte or a t-hat value changed under
  the old H(ek).
* RNG_UNDERFLOW forced (as in `Forced entropy errors`_) from the first CBD
  draw or the first general residue draw of the job, or late, 48 CBD draws
  or 96 residue cycles before the end of the clean run's draws. XOF_LIMIT
  forced from the first A-hat coefficient or from the first coefficient of
  the entry before the last, since ``dhk_xof`` samples ahead of its output.

Each case checks:

* one record with the status of the stop and IRQ_STATUS to match, no FATAL,
  nothing queued. An abort that meets a record burst already issued must
  leave OK, and within eight cycles before it either status is accepted,
* the entropy words taken (exactly those before the error for ES_FAILURE,
  all of them for every error but DMA_READ),
* no write burst outside the ring for an error in the load or compute phase,
  and for an abort or reset nothing but ek, c and a K burst that began before
  the stop, holding the model's K,
* every ``dhk_poly`` bank word and the outputs listed under
  `Forced entropy errors`_ at zero once the engine is idle,
* the target of IMPORT or KEYGEN zeroized and empty, unless the abort came
  before the load phase (kept, or kept or zeroized between the descriptor
  data and the first load transfer) or after the record (the new key), the
  slot of a DECAPS with its key unchanged, except after RNG_UNDERFLOW from
  the general residues, which run dry inside an s-hat pass and leave the slot
  zeroized and empty (the home key is imported again before the next job),
  every other slot unchanged word
  for word, every slot zeroized after ``i_rst_n``, and STATUS.SLOT_VALID in
  agreement,
* the same job again without the stop, checked against the model (ek and
  the slot of KEYGEN, the slot of IMPORT, c and K of ENCAPS, K of DECAPS),
  and an IMPORT of another ML-KEM-512 key into slot 3, which must then hold
  the model's key.

K burst sweep
-------------

``top_kstop`` checks the rule that a stop decides K by the first AWVALID of
the K burst. A stop takes effect in the cycle T in which its CTRL write is
accepted. The K burst may only start in T or earlier, and then writes K
whole. Otherwise no beat of K is written. We sweep DECAPS and ENCAPS under
the memory policy at all three sets, with an abort and with a soft reset.
Each sweep posts two jobs with one doorbell, so the second is still queued
at the stop.

An unstopped run gives A and R, the cycles of the first AWVALID of the K
burst and of the record burst of the first job, counted from the doorbell.
Each stop then runs in a child process forked from the bench after the same
doorbell, so every point starts from the same state and costs only the
cycles after its fork. T goes from A - 12 to R, which covers the issue of
DMA_STORE_K a few cycles before A, and each point is a case named by T
relative to A (``decaps768_abort_A-5``). The memory model holds every ready
high and answers 100 cycles after each burst, so the cycle counts repeat
exactly. Every case checks:

* both handshakes of the CTRL write in cycle T,
* K in memory equal to the model's K when its burst started by T, and the
  prefilled pattern with no K beat on the W channel otherwise, no c or K
  burst of either job started after T, and every burst complete,
* for an abort, the first record ABORTED, or OK when its burst started by
  T, the second ABORTED, and IRQ_STATUS after each record,
* for a soft reset, no record unless its burst started by T, STATUS.BUSY
  low, the four ring counts at zero, and IRQ_STATUS.DONE only for that record,
* c of an ENCAPS against the model, the entropy words taken, and the DECAPS
  slot valid with the model's key and every other slot unchanged.

The bench itself then runs both jobs to their records, which must repeat the
unstopped run. Each of the four parts takes about 12 CPU seconds in
``make test``.

``top_kbstop`` does the same for the key bus. Slot i holds a key of set i
under the key-bus policy, every ENCAPS names the key bus in its descriptor,
and the consumer holds ``i_kb_ready`` high, so every offer is taken in its
first cycle. The unstopped run gives O, the first cycle of the offer of the
first job, and T goes from O - 16 to O (``encaps1024_soft_reset_O-3``).
The last stops before O meet the job in its output phase with K not yet
offered, the earlier ones the end of its compute phase, and in both
``o_kb_valid`` must stay low for the rest of the run. At O the transfer
happens in the cycle of the stop and stands, so the consumer holds the
model's K, and an abort still reports ABORTED. Every case checks the CTRL
handshakes in T, two ABORTED records and IRQ_STATUS.DONE and ERROR after an
abort, or no record, the ring counts at zero and IRQ_STATUS clear after a
soft reset, no K in memory, c of an ENCAPS, the entropy words and the slots
as above. After the stops at O - 1 and O, an ML-KEM-512 DECAPS on slot 0
runs in the same child and must offer the model's K under an OK record. The
queued job is a DECAPS of the empty slot 3, which ends in SLOT_EMPTY when it
runs and takes no entropy. Each child of the three sweep tests writes the
counts of the cover properties it reached, and the parent adds them to the
counts of the test, because the stops of the key-bus cover points are only
reached in the children. The two parts took about 14 CPU seconds each without these counts
and 18 with them.

Internal fault at the K burst
-----------------------------

``top_kfault`` runs the sweeps of ``top_kstop`` with an internal fault as the
stop, on the same bench and checks. No unit can be made to drop a command
at the K burst, so the fault is raised by forcing ``i_unit_fault`` of
``dhk_seq``, the OR of the unit faults, high for one cycle F. The sequencer
passes its rise on in the next cycle, so T, the cycle in which ``i_seq_fault``
of ``dhk_host`` is first high, must be F + 1, as it is for a command dropped
in cycle F - 1. F goes from A - 12 to R and names the case
(``encaps1024_fault_A+3``). Every case checks, besides the checks of the K
burst sweep with T as the stop:

* STATUS.FATAL, STATUS.FAULT and IRQ_STATUS.FATAL, and STATUS.QUEUED zero,
* no write burst in a quiet window of 3,000 cycles after FATAL other than
  the K burst and the record allowed by T,
* the record of the first job written with status OK exactly when it was
  taken by T (its AWVALID no later than T + 1), and no record of the
  queued job,
* after a soft reset, STATUS.FATAL and FAULT clear, the four ring counts at
  zero, and an ML-KEM-512 DECAPS whose K equals the model's.

A DECAPS costs as much as the rest of a sweep, so it runs only at both ends
of each sweep and on both sides of the K and record edges (F = A - 2, A - 1,
R - 3 and R - 2). The three parts hold 729 cases and take 20 to 27 CPU
seconds each. The K
burst is written exactly when T is A or later, and the record is written with
status OK exactly when T is R - 1 or later, at every set.

Entropy stop sweep
------------------

``top_esstop`` stops a job in the part of its load phase where it takes
entropy. It runs on the bench of the K burst sweep, with the source offering
a word in every cycle, and sweeps an ML-KEM-512 KEYGEN into slot 0, which
holds a key beforehand, and an ML-KEM-512 ENCAPS. The second job of each pair
is a DECAPS of the empty slot 3, still queued at the stop, which ends in
SLOT_EMPTY when it runs and takes no entropy.

The unstopped run gives E, the cycle of the first entropy word, the cycles of
the others and the cycle in which the valid bit of the KEYGEN target
(``o_slot_valid`` of ``dhk_keyslot``) falls. Both programs take their ten
reseed words in the ten cycles from E. KEYGEN takes its 50 seed words from
E + 59 and ENCAPS its 26 from E + 157. Every
cycle T from E - 3 to 3 cycles after the last word is a case for the abort and
one for the soft reset (``keygen512_abort_E+57``). In the pause of ENCAPS
between its two runs of words, only every eighth cycle more than 3 cycles
from a word is a case, which keeps the test under three minutes of CPU time.
Every case checks:

* both handshakes of the CTRL write in cycle T,
* for an abort, two ABORTED records and IRQ_STATUS.DONE and ERROR, and the
  first record's AWVALID within the stop bound of the program (1,503 cycles
  for KEYGEN-512 and 1,136 for ENCAPS-512),
* for a soft reset, no record, STATUS.BUSY low, the four ring counts at zero
  and IRQ_STATUS clear,
* no write burst other than the records, no byte of ek, c or K written, and
  no key-bus offer,
* no more entropy words than the job takes unstopped, none before T when T
  is before E, all of them before T when T is after the last word, and no
  word and no cycle with ``o_es_ready`` high from the first AWVALID of the
  ABORTED record, or from the STATUS read that finds BUSY low after a soft
  reset, up to the doorbell of the next job,
* every ``dhk_poly`` bank word and the outputs listed under
  `Forced entropy errors`_ at zero once the engine is idle,
* the KEYGEN target zeroized and empty when T is at or after the fall of its
  valid bit in the unstopped run, and kept or zeroized before that, every
  other slot unchanged word for word, and STATUS.SLOT_VALID in agreement,
* the same job again with fresh entropy under an OK record, with all its
  words taken, checked against the model with the words it took (ek and the
  slot of KEYGEN, c and K of ENCAPS).

The words a stopped job takes from T on are printed with each case. The two
parts, one per program, run 230 and 130 stops and take about 95 and 60 CPU
seconds.

Unit faults
-----------

``top_unit_faults`` checks the internal faults that put the engine in FATAL
with STATUS.FAULT set, and the write rate of ``dhk_dma``. Three inputs are
forceable for it, ``i_lane_valid`` of ``dhk_cbd``, ``i_coef_valid`` of
``dhk_dma`` and ``i_alloc`` of ``dhk_rng``. The testbench reads the driven
value of a forced signal by its name and the value the unit sees through its
``__VforceRd`` copy, and a case whose forced signal is missing from the
build fails. Every case starts from ``i_rst_n`` and the sweep.

A lost beat puts a unit behind its schedule, so the stream-timing and
fresh-draw assertions fire until the job stops. A lost-beat case therefore
counts the assertion failures from the force to the end of its quiet window
after FATAL apart (``tb::excuse_assertions_since``) and prints them (529 in
``cbd_slip``, 16 in each lost-lane case). Every assertion after that window,
in the soft reset and the jobs that follow, fails the case as usual.

* ``cbd_slip`` imports a model ML-KEM-768 dk and posts a DECAPS with a second
  DECAPS and a KEYGEN behind it. The 24th lane beat of the DECAPS is held low
  over one edge, so ``dhk_cbd`` stays busy and drops the next command. The
  case expects STATUS.FATAL, STATUS.FAULT and IRQ_STATUS.FATAL within 20,000
  cycles, and for the next 3,000 cycles no record, no K, no ek and
  STATUS.QUEUED at zero. A soft reset must then clear BUSY, FATAL and FAULT
  and keep the slot valid, and a DECAPS on the slot and a KEYGEN after it
  must match the model.
* ``rng_unseeded`` forces one mkeccak draw on ``i_alloc`` for one cycle in
  the first cycle of a KEYGEN after the sweep in which ``dhk_rng`` is
  enabled, the start of its reseed. A draw forced while the engine is idle
  would never reach the gated unit. No ``o_rand_*`` register may change at
  that edge, and over the next 16 cycles only a clear to zero is allowed.
  FATAL and FAULT must follow with no record and no ek, a soft reset must
  clear them, and a KEYGEN must then give the model's ek.
* ``rng_unseeded_es_error`` runs a clean KEYGEN, then a KEYGEN whose source
  raises ``i_es_error`` after five reseed words (ES_FAILURE), and then
  forces the same draw in the next KEYGEN with the same checks.
* ``write_rate`` holds WREADY high and raises every write response once it
  is due, runs an ML-KEM-1024 KEYGEN and an ML-KEM-1024 ENCAPS against the
  model, and requires one W beat in every cycle from the first beat of each
  burst to its last. Each burst with a gap fails the case with its address,
  its gap cycles and the beat before the first gap.

The lost-beat cases hold one stream valid low over one edge, so that the
consumer falls one item behind its schedule. We treat that as an internal
fault of the running job, whether or not a later command slips on it. Each
case runs one ML-KEM-768 job with a second job of the same opcode queued
behind it:

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - case
     - job
     - lost beat
   * - ``encaps_lost_store_beat``
     - ENCAPS
     - coefficient 128 on ``i_coef_valid`` of ``dhk_dma`` under the v PACK,
       found as the DMA_PACK at buffer word 2 du k
   * - ``decaps_lost_lane_last_cbd``
     - DECAPS
     - lane 104 of the job, the eighth under e2 (CBD_SAMPLE 7 of 7)
   * - ``keygen_lost_lane_last_cbd``
     - KEYGEN
     - lane 88 of the job, the eighth under e_2 (CBD_SAMPLE 6 of 6)
   * - ``encaps_lost_lane_last_cbd``
     - ENCAPS
     - lane 104 of the job, the eighth under e2 (CBD_SAMPLE 7 of 7)

Lane beats are counted from the doorbell, and the count of CBD_SAMPLE
commands at ``dhk_cbd`` must agree. A case expects FATAL, STATUS.FAULT and
IRQ_STATUS.FATAL within 20,000 cycles of the lost beat. For the next 3,000
cycles it then requires no record for either job, STATUS.QUEUED at zero, no
entropy word taken in FATAL and no CBD or PACK command after the lost beat.
The c and ek buffers must be untouched, and K may be in memory only from a K
burst whose AWVALID rose no later than the first cycle of ``i_seq_fault`` at
``dhk_host``. A KEYGEN target, which held an imported key before the job,
must be zeroized and empty, and every other slot must be as it was, with
STATUS.SLOT_VALID in agreement. A soft reset must then clear BUSY, FATAL and
FAULT within 20,000 cycles, and a job of the same opcode must match the
model. When a stopped job did write K, c or ek, the log says whether the
bytes are the model's.

A lost lane also leaves the half-rate load of ``dhk_poly`` 16 coefficients
short, which ``a_load_stream_on_time`` reports. Like every RTL assertion, it
fails the case.

Formal and structural checks
----------------------------

The proofs, the miters and what they leave unproved are in the formal notes,
and the netlist checks (``make netlist-check``, ``make gate-reset``,
``make gate-top``, outside CI) in the physical notes. Each formal property is
also written as concurrent SVA and runs in Verilator in the ``*_sva`` unit
tests.

Coverage
--------

Every simulator that ``make test`` builds carries Verilator line, branch and
user coverage (``--coverage-line --coverage-user``), so the tests and the
coverage figures come from one build and one run. Each run writes its counts
next to its log in the build folder, and ``dv/coverage/report.sh`` merges them
by source position. A statement block, a branch arm or a cover property is one
point, covered when any test reaches it in any instance of its module. The
model tests contain no RTL and write no counts.

``make test`` prints the coverage report after the test lines and ahead of the
closing count. It fails when line or branch coverage of ``rtl/`` is below
90 %, when a cover property was not hit, when a test wrote no counts, or when
the report cannot be read. ``make coverage`` prints the same report again from
the counts of the last ``make test``, with the same checks. The report names
the 20 least covered files and every cover property that was missed, and
writes annotated sources to ``report/annotated`` in the build folder.

Cover properties
~~~~~~~~~~~~~~~~

The cover points of the plan are ``cover property`` statements in bind
modules under ``dv/coverage``. They are compiled into the simulators only and
never appear in the filelists of ``rtl/``. A module bound to a unit goes into
every unit build too. Verilator ignores a bind whose target is absent, so the
unit tests count wherever they contain that unit. The report takes the list of
names from the sources, so a property that no simulator contains fails as
well.

.. list-table::
   :header-rows: 1
   :widths: 26 20 54

   * - module
     - bound to
     - cover points
   * - ``dhk_cover_top``
     - ``dhk_top``
     - A record with status OK for every program at every set
       (``c_<program>_<set>_ok``), every status each opcode can report
       (``c_<opcode>_<status>``), and abort and soft reset in the load,
       compute and output phases, after and before the K burst, and with and
       without a key-bus offer (``c_abort_*``, ``c_soft_reset_*``).
   * - ``dhk_cover_host``
     - ``dhk_host``
     - Each reserved field, bad opcode and pset 3, each misaligned address,
       an input or output buffer running past 0xFFFFFFFF
       (``c_desc_*``), a DECAPS of an empty slot and of the wrong set, the
       queue at 8 and drained to 0, a full completion ring, the descriptor
       ring wrapped, DESC_HEAD and COMP_COUNT wrapped, and a doorbell during the
       sweep, in FATAL and in the first cycle after reset.
   * - ``dhk_cover_dma``
     - ``dhk_dma``
     - Eight reads in flight, a read and a write burst that ends a transfer
       exactly at a 4 KB boundary, a read and a write split at one, an
       error response on the first, a middle and the last burst of a
       transfer, for reads and for writes, a dropped command, and a K address
       withdrawn by a stop in its first cycle.
   * - ``dhk_cover_keybus``
     - ``dhk_keyslot``
     - K taken in the first cycle of the offer, in the last cycle before
       KEYBUS_TIMEOUT, and not taken.
   * - ``dhk_cover_rng``
     - ``dhk_rng``
     - The entropy port stalled and in error during the reseed words and
       during each of the three share groups, each residue buffer below
       a quarter full while residues are drawn, and a draw and a command
       refused while busy.
   * - ``dhk_cover_keyslot``
     - ``dhk_keyslot``
     - A command dropped because its store is busy.
   * - ``dhk_cover_seq``
     - ``dhk_seq``
     - A DMA command issued after a fault while the one before it is still
       pending, which ``dhk_dma`` drops.
   * - ``dhk_cover_xof``
     - ``dhk_xof``
     - A command dropped while busy, and XOF_CLEAR while a command runs.
   * - ``dhk_cover_lane``
     - ``dhk_lane_core``
     - x recombined at lo - 1, lo, hi and hi + 1 of the interval of every
       code at each width 1, 4, 5, 10 and 11, and c = 0 with x in the part of
       its interval that wraps past q.

The two count wraps take 65,536 records. No top-level test runs that many
jobs, because a DECAPS alone takes about 14,000 cycles, so both points are
reached only by the ``host`` unit test, whose stand-in sequencer ends a job in
a few cycles. The report merges the counts of every test, so it fails if that
test stops reaching them.

The first and last burst of a transfer are counted only when it has more
than one burst. Descriptor checks are counted when the descriptor arrives,
where every field it is checked on can still be seen.

Exclusions
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - excluded
     - reason
   * - files under ``dv/``, line and branch points
     - Testbench modules and the formal harnesses run by the SVA unit tests
       are not product RTL. Their cover properties are still counted.
   * - ``rtl/macros``
     - Simulation models of the ASAP7 SRAM macros, which the layout replaces
       with the macros.
   * - code between ```ifndef SYNTHESIS`` and its ```endif``
     - Assertions and the logic that only they read. It is never synthesized,
       and its arms that flag a violation must not run in a passing test. The
       line ranges are taken from the sources at each build, so they follow
       edits.
   * - RNG_UNDERFLOW and XOF_LIMIT records in ``c_<opcode>_<status>``
     - An honest job does not reach either code, so no cover property is
       written for them. ``top_entropy_errors`` reaches both at the top level
       by forcing signals, the ``rng_reject`` and ``xof_limit`` unit tests
       reach them in their units, and ``seq`` drives both flags into the
       sequencer.
   * - ZEROIZE at each parameter set
     - ZEROIZE ignores the set field.

Functions declared in packages are counted from the top-level simulator only,
because Verilator leaves their points out of the coverage file of a unit build.
The generated step table of ``dhk_seq_rom_pkg`` is such a function, and each of
its rows is one line point, so the line figure includes whether every program
step ran.

Every flop starts from a random value, so the cycles before reset can reach
arms that are unreachable afterwards, such as the default of a case that lists
every state. Such arms count as covered.

Toggle, expression and state-machine coverage are not measured.

Results
~~~~~~~

The totals of ``make test`` on the fixed seeds (tests passed, line and branch
coverage of ``rtl/``, cover properties hit), the cases passed by each
top-level test and the results of ``make mutants`` and ``make soak`` are given
in the measured results of the README.

Measurements
------------

The harness measures these figures and the README reports them. A target is
never rewritten from a result.

.. list-table::
   :header-rows: 1
   :widths: 35 35 30

   * - figure
     - how
     - target
   * - cycles, doorbell to interrupt, DECAPS per set
     - ``top_decaps`` cases ``latency_<set>``, memory at 100 cycles
     - ML-KEM-768 DECAPS under 14,000
   * - cycle spread across keys and ciphertexts
     - ``top_decaps`` cases ``latency_<set>``
     - zero
   * - fresh bits per consumer, DECAPS per set
     - ``top_decaps`` cases ``fresh_bits_<set>``, counted at the allocation
       and checked against the counters of ``dhk_rng``
     - ML-KEM-768 DECAPS under 3,000,000
   * - enabled cycles per unit, every program per set
     - ``top_decaps`` cases ``enables_<set>`` (IMPORT and DECAPS) and
       ``top_enables`` cases ``<program>_<set>``, ``o_unit_en`` of ``dhk_seq``
       with the memory and entropy waits measured per job
     - equal to the clock-enable table of the architecture notes
   * - flop toggles outside ``dhk_host`` over 10,000 idle cycles
     - ``top_decaps`` cases ``idle_inputs_held`` and ``idle_flops``
     - zero

Continuous integration
----------------------

``make ci`` runs lint, elaboration, the proofs, the mutants and the tests in
one make, side by side, so each simulator is built once for the tests and the
mutants. Each stage writes its output to ``ci/<stage>.log`` in the build
folder and its exit status beside it. When every stage has ended, the logs are
printed in the order lint, elab, formal, mutants, test, with the failed stages
named ahead of the test log. The test count still closes the output, and a
failed stage fails the run.

The work is ordered so that the longest chain, from the top-level model
through the longest top-level test to the coverage report, starts first:

* The top-level model is verilated first and compiled in eight groups through
  its own makefile, within the job slots of the calling make. The testbench
  objects need only the model headers, so they compile beside it. The unit
  simulators are verilated only once the top-level simulator is linked, so
  that no unit build holds the job slots that this compile needs.
* Every signal of the top-level model is readable by name
  (``dv/top/public.vlt``) and none is writable from the testbench. Writable
  signals would make Verilator evaluate most of the design again on every
  input change, which makes the top-level tests several times slower.
* The top-level tests start as soon as their simulator is built, without
  waiting for the unit simulators. ``top_share_pairs``, ``top_random``,
  ``top_random_b`` and ``top_reset`` start first, in order of their CPU time,
  and the parts of the case matrices follow.
  ``top_faults`` and ``top_stops`` each run over a hundred cases, each a whole
  job, so their case matrices run as four and eight processes
  (``+shard=K/N`` runs every Nth case from case K), ``top_meet`` runs as
  three, and ``dv/run_tests.sh`` judges the logs case by case. No part takes
  as long as one of the four long tests.
* Each file that Verilator writes for a unit model is compiled on its own, so
  that a large unit such as ``mkeccak`` does not compile as two units of many
  minutes each.
* Every unit simulator links the same Verilator runtime and reference model
  objects. They are compiled once, in ``unit/shared`` of the build folder by
  the makefile of an empty model verilated with the same options, and copied
  into each unit folder before its own make runs. Their compile commands are
  the same as in a unit makefile. Compiled in every unit, these eight
  objects would take about a quarter of the CPU time of the unit builds.
* The test bugs start before the mutant rows, and the proofs in order of their
  time-outs, longest first.
* The proofs run on half the cores, the mutants on three quarters and the
  tests on all of them. The kernel shares the cores among whatever runs, so
  every stage keeps going and none waits for another to end. A proof stops at
  a wall-clock time-out and a simulation does not, so the proofs run at a
  raised priority (``nice -n -5``) where the system allows it.
* The mutants start once the top-level simulator is built, with the test
  bugs of the top-level tests, and a unit row waits until the simulator of
  its unit is linked.

The time-outs of the proofs are set as the formal notes describe.

Mutant stage
~~~~~~~~~~~~

Besides the mutant rows, ``dv/mutants/test_bugs.tsv`` holds deliberate test
bugs, each a fault that a named test must catch:

.. list-table::
   :header-rows: 1
   :widths: 8 62 30

   * - row
     - fault
     - test that must fail
   * - T01
     - ``dhk_keyslot_secret`` skips the refresh after use
     - ``top_shares``
   * - T02
     - the residues of ``dhk_keyslot`` driven with zero
     - ``top_shares``
   * - T03
     - the fresh bits of the ``dhk_cbd`` gadgets never gated, so a gadget
       output is left nonzero after CBD_CLEAR (``a_clear_flushes``)
     - ``cbd``
   * - T04
     - the b operands of the lane compare gadgets never gated
     - ``top_smoke``
   * - T05
     - ``i_stop`` of ``dhk_keyslot`` tied low in ``dhk_top``, so the z words
       that reach the keyslot after a HASH_MISMATCH enter the z refresh under
       one held draw
     - ``top_import_errors:hash_mismatch``
   * - T06
     - the live KEYBUS_LOCK fed into the policy field of every
       ``dhk_keyslot`` command
     - ``top_meet:keybus_lock_meets_queued_decaps``
   * - T07
     - a soft reset written during an abort starts once the abort has stopped
       the job, before its records are written
     - ``top_meet:soft_reset_during_abort``
   * - T08
     - the dry-draw gate of ``dhk_keyslot_secret`` held open, so a READ_S pass
       under dry residues writes back the sharing it read and keeps its slot
     - ``keyslot`` (underflow checks)

``dv/mutants/run_mutants.sh`` applies each row of ``mutants.tsv`` and
``test_bugs.tsv`` to its own copy of the tree. The text of the row, less its
indentation, must stand on the line that the row names. Otherwise the row is
reported as moved, or as gone when the text is nowhere in the file, and the
stage fails.

The copy is verilated first. It then takes every object of the main build
whose inputs, as the compiler's dependency file lists them, are the same in
the copy, and only the compile units that the mutation changed are compiled
again. A mutation that changes a model header changes the precompiled header,
and then every compile unit of that model is compiled again. Six of the seven
top-level test bugs change it (T01 does not), so each compiles the whole
top-level model and takes only the Verilator runtime and the testbench
objects. When the precompiled header is not taken, the copy compiles its model
at ``-O0`` (``OPT_FAST``) instead of Verilator's ``-Os``, which takes less than
half the compile time for the whole top-level model. A killed row stops at its
first failure, so the slower model costs little run time. A copy that
takes the precompiled header keeps ``-Os``, because gcc uses that header only
at the level it was built with.

Each row then runs its test:

* The first run sets ``DHK_STOP_AT_FAILURE``. The testbench then ends at the
  first failed check or case with a FAIL verdict, after printing the line of
  the case that was open. A row whose test names cases
  (``top_meet+cases=NAME``) runs only those cases. A failure kills the row.
* When the first run leaves the row alive but was not the whole test, the
  whole test runs again without the stop, as ``make test`` runs it. That is
  the case for a row that names cases and for a run that stopped at a case
  listed in ``dv/known_issues.txt``. A survivor is therefore always decided by
  a run of its whole test.
* A survivor whose waiver names an ``eqy`` proof then runs that proof.

``MUTANT_ROWS`` (a regular expression on the row id) runs a subset of the
rows. Such a run fails its closing check when it holds no test bug.

Every row writes the CPU seconds of its steps (``verilate``, ``take``,
``compile``, ``run``, ``full_run`` and ``equiv``) to ``cpu.txt`` in its folder.
The stage collects them in ``mutants/cpu.txt`` in the build folder and prints
the sum of each step, so that the cost of the stage can be read on a machine
that other jobs share.

The Makefile names only the four long top-level tests, to start them first.
A new unit test (a folder in ``dv/unit`` with ``files.f``), top-level test
(``dv/top/tests/*.cpp``), bind module (``dv/coverage/dhk_cover_*.sv``), proof
(``dv/formal/*.sby`` or ``*.smt2``), mutant or test-bug row is picked up as it
stands. A test needs its seed in ``dv/tests/cases/seeds.txt``.

CPU time of the stages
~~~~~~~~~~~~~~~~~~~~~~

``dv/run_tests.sh`` writes the user and system seconds of every run beside its
log (``logs/<test>.log.cpu``) and prints their sums, for the top-level runs and
for the unit and model runs, ahead of the coverage report. With the sums that
the mutant stage prints, this gives the cost of each stage on a machine that
other jobs share, where wall time says little. The work of ``make ci`` is
bound by the CPU time of all stages together, because the longest chain (the
top-level simulator, then its longest test) takes only a few minutes of it.
