dhk_top testbench
=================

Harness
-------

The top-level tests drive ``dhk_top`` from C++ through Verilator. Every test builds
the same harness around the top, from the headers in ``dv/top``, and takes its expected
values from the reference model or from OpenSSL. The harness never reads an expected
value from the design.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - piece
     - what it does
   * - ``Bench`` (``top_bench.h``)
     - Clock, synchronous reset with the memory model and register driver reset
       alongside, cycle counter and watchdog. It checks that no port offers or
       accepts a transfer while ``i_rst_n`` is low, the fixed AxCACHE, AxPROT and
       write strobe, at most eight reads in flight and eight writes awaiting a
       response, and it records the cycle of every accepted register write and
       every rising edge of ``o_irq``.
   * - AXI4 memory
     - The shared model in ``dv/common/axi_mem.h`` at 100 cycles' latency, with
       random ready and valid delays where a test asks for them, and error
       responses on chosen bursts. It is allowed sixteen bursts of each kind, so
       that the limit of eight is checked and not enforced.
   * - AXI4-Lite driver
     - The shared driver in ``dv/common/axil_driver.h``, with random response
       ready and random order of write address and data where a test asks for
       them.
   * - ``EntropySource``
     - Words from a fixed seed, held until taken, with random valid gaps. It
       raises ``i_es_error`` after a chosen number of words and logs every word
       taken, so a test can rebuild the seeds of KEYGEN and ENCAPS.
   * - ``KeyBusSink``
     - Ready always, never, at random, or from a chosen cycle of the offer. It
       records each offer (start, end, taken, tag, shares, K) and checks that the
       shares and tag are stable during an offer, zero outside it, and that
       valid falls in the cycle after a transfer.
   * - ``Software`` (``top_software.h``)
     - Writes descriptors into the ring, rings the doorbell, waits for the
       interrupt, reads and consumes completion records and clears IRQ_STATUS.
       Completion entries are filled with 0xEE before use, so a stale entry never
       reads as an OK record.
   * - ``Jobs`` (``top_jobs.h``)
     - IMPORT of a dk and DECAPS checked against the model, with K poisoned
       before the job and checked for no write under any status other than OK.
   * - ``Signals``, ``ToggleCounter``, ``BoundaryProbes``
     - Internal signals by name, for builds with ``--public-flat-rw``. Units are
       found by the port names their documents give, so the harness needs no
       instance names.

Running a test
--------------

Every test is a file ``dv/top/tests/<name>.cpp`` entered through ``TOP_TEST(name)``,
and all of them link into one simulator that runs the test named by ``+test=NAME``.
The seed of each test is a line in ``dv/tests/cases/seeds.txt``.

.. code-block:: sh

   make BUILD=build build/top/sim
   dv/run_tests.sh build top/top_decaps

A test declares its cases before it starts and opens them one at a time. Each case
prints ``PASS test:case`` or ``FAIL test:case`` when it closes, and the closing line of
the test follows the last case. A failed check or an RTL assertion inside a case fails
that case, and the test carries on with the next one wherever the engine can still
run. A planned case that was never reached, for example after the watchdog, fails as
``not run``. The port rules of ``Bench`` are checked at every case boundary and fail
the case that closes. A check made before the first case fails the case ``frame``.
``dv/run_tests.sh`` tolerates a
failed case only if ``dv/known_issues.txt`` lists it as ``test:case``.

Every test has a watchdog on the total cycle count, and every wait inside a test has
its own limit. The log gives the wall time of every case and of the whole test, so
that the slow cases can be found when the run outgrows its CI budget.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - test
     - what it checks
     - cases
   * - ``top_smoke``
     - One IMPORT and one DECAPS at ML-KEM-768 with its own minimal bench, the
       recombined streams named in ``doc/units/dhk_top.rst`` against the model in
       dataflow order, and the AXI rules.
     - ``sweep``, ``import_768_key0``, ``decaps_768_key0_model``,
       ``boundaries_768_key0_model``, ``axi_protocol``
   * - ``top_decaps``
     - Two model keys per parameter set, imported into slots 0 and 1. For each
       key, DECAPS of a model ciphertext, of an OpenSSL ciphertext to the same
       ek, and of ciphertexts with one bit flipped twice in u and twice in v.
       K is read from memory and compared with the model (K-bar for the altered
       ones, which OpenSSL confirms). Each job must write only K and its record
       and take exactly ten entropy words. Every other c crosses a 4 KB
       boundary. The boundaries listed below are checked in every job. Per set,
       the latency, the enabled cycles and the fresh bits, then the idle
       figures.
     - Per set, ``import_<set>_key<n>``, then ``decaps_<set>_key<n>_<c>``
       and ``boundaries_<set>_key<n>_<c>`` for each c (``model``,
       ``openssl``, ``u_flip0``, ``u_flip1``, ``v_flip0``, ``v_flip1``),
       then ``latency_<set>``, ``enables_<set>`` and ``fresh_bits_<set>``.
       After the last set, ``idle_inputs_held``, ``idle_flops``,
       ``idle_clock_enables`` and ``decaps_after_idle``.
   * - ``top_import_errors``
     - HASH_MISMATCH and EK_MODULUS (values 3329 and 4095) over a valid slot,
       which is then empty and gives SLOT_EMPTY. EK_MODULUS on an ENCAPS input,
       with nothing written. s values from 3329 to 4095 at every parameter
       set, checked with valid and altered c. DMA_READ on the first, a middle
       and the last burst of a dk, and ES_FAILURE, each leaving the slot
       empty. Descriptor checks give BAD_DESCRIPTOR with no entropy drawn, no
       read other than the descriptor, and the target slot unchanged.
     - ``hash_mismatch``, ``ek_modulus_<value>``, ``encaps_ek_modulus``,
       ``unreduced_s_<set>_key<n>``, ``dma_read_first``, ``dma_read_middle``,
       ``dma_read_last``, ``es_failure``, ``refusal_setup``, one
       ``refuse_<field>`` case per descriptor check, ``slot0_after_refusals``
   * - ``top_host``
     - Ten jobs posted at once, with STATUS.QUEUED peaking at exactly 8. A
       completion ring of four entries holding back fetches until COMP_HEAD
       moves. A doorbell after 10,500 idle cycles. Abort with six jobs taken
       and a zeroize mask. Soft reset with jobs taken, then a clean job from
       count zero. ``i_rst_n`` in the load and compute phases with a STATUS
       read in the first cycle after reset. The W1C interrupt, IRQ_ENABLE
       masking and the ERROR cause. Jobs under backpressure on every channel.
     - ``import_768_slots``, ``queue_depth``, ``completion_ring_full``, ``doorbell_after_idle``,
       ``abort_queued``, ``slots_after_abort``, ``soft_reset``,
       ``reset_load_phase``, ``reset_compute_phase``, ``interrupt``,
       ``backpressure``
   * - ``top_keybus``
     - Key-bus delivery with ready always and at random, ready in the last
       cycle before the timeout, timeout with ready held low (the offer lasts
       exactly KEYBUS_TIMEOUT cycles, and a value of zero counts as one), abort
       and soft reset during an offer, ENCAPS and KEYGEN with the key-bus
       policy, and KEYBUS_LOCK (set by writing 1, kept through soft reset,
       cleared by ``i_rst_n``).
     - ``ready_always``, ``ready_random``, ``timeout_ready_last_cycle``,
       ``timeout_ready_low``, ``job_after_timeout``, ``timeout_zero``,
       ``abort_during_offer``, ``soft_reset_during_offer``,
       ``encaps_keybus``, ``keygen_keybus``, ``decaps_generated_key``,
       ``lock``

Each test also has a first case (``sweep`` or ``sweep_and_import``) for the reset,
the sweep and the ring setup.

Unit boundaries
---------------

``top_decaps`` finds each unit by the port names of its document and watches these
ports. Shared streams are recombined (sum mod q for arithmetic shares, XOR for
Boolean ones), and every arithmetic share must be below q. Since the sequencer decides
the order, a value only has to appear on its port within the job.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - port
     - expected values
   * - ``dhk_poly`` ``i_dma_coef``, public
     - u and v
   * - ``dhk_poly`` ``i_xof_coef``, public
     - every A-hat entry
   * - ``dhk_poly`` ``i_keyslot_pub_coef``, public
     - t-hat from the dk
   * - ``dhk_poly`` ``i_keyslot_coef`` and ``dhk_keyslot`` ``o_s``
     - s-hat from the dk, reduced mod q
   * - ``dhk_poly`` ``i_cbd_coef``
     - r before its NTT, e1, e2 and Decompress\ :sub:`1`\ (m')
   * - ``dhk_poly`` ``o_out_coef``
     - w, u' and v'
   * - ``dhk_mkeccak`` ``i_seed``
     - m' and z
   * - ``dhk_mkeccak`` ``o_key_low`` and ``o_key_high``
     - K', K-bar and r
   * - ``dhk_keyslot`` ``i_key``
     - K, the last value of the job
   * - ``dhk_keyslot`` ``o_key_mem``
     - K, once with its valid and zero otherwise

Three values never reach a port, so the harness reads them where they live, through the
public signals of the build:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - where
     - expected values
   * - slot RAMs of the three ``dhk_poly`` engines, read 460 cycles after each
       POLY_NTT or POLY_INTT command, when its last word is written
     - u-hat as the same public copy in every engine, r-hat as the sum of the
       three engines mod q, every word below q
   * - ``lane_match`` of ``dhk_pams`` while ``lane_valid`` is high
     - Compress\ :sub:`d`\ (x) = c from the model, one result for every
       coefficient of u' and then v', in stream order
   * - ``match_r`` of ``dhk_pams`` in the ``o_key_valid`` cycle
     - the model's match bit, exactly once a job

Each bank is found as the ``mem`` array under the ``g_engine`` and ``g_slot`` blocks of
the ``dhk_poly`` scope. The command is read from ``i_cmd`` of ``dhk_poly`` with the field
layout of ``poly_cmd_t``.

The unmask outputs that DECAPS must not use (``o_pub_coef`` of ``dhk_poly`` and
``o_rho`` of ``dhk_mkeccak``) must stay zero throughout.

Measurements
------------

``top_decaps`` prints these figures. Memory and entropy run without random delays
in that test, so that cycle counts can be compared between jobs. Jobs are compared
only with jobs whose c has the same 4 KB split.

.. list-table::
   :header-rows: 1
   :widths: 35 45 20

   * - figure
     - how
     - limit
   * - cycles from doorbell to interrupt, per job
     - from the cycle the DESC_TAIL write takes effect to the first cycle of
       ``o_irq``
     - identical per set, ML-KEM-768 DECAPS under 14,000
   * - fresh bits per consumer and job
     - width of each consumer register (600 for ``dhk_mkeccak``, 117 for
       ``dhk_pams``, 114 for ``dhk_decode``, 12 for ``dhk_cbd``, 64 for
       ``dhk_keyslot``) in every cycle that ``o_rand_alloc`` of ``dhk_seq``
       names it, 48 bits in every cycle with residues, and 144 bits in the
       cycle of a CBD draw and in the cycle after it
     - ML-KEM-768 DECAPS under 3,000,000 with the reseed fill
   * - ``bits_loaded`` and ``bits_generated`` of ``dhk_rng`` per job
     - change over the job
     - the consumer total plus the reseed fill, and the keystream blocks that
       the allocations advance plus those of the fill
   * - enabled cycles per unit and job
     - ``o_unit_en`` of ``dhk_seq``, and ``o_seq_clk_en`` and ``o_dma_clk_en`` of
       ``dhk_host`` with ``dhk_dma`` split by ``i_seq_dma_en`` into job and ring
       traffic
     - the clock-enable table of the architecture document, identical per set
   * - toggles outside ``dhk_host`` over 10,000 idle cycles
     - snapshot of every public signal after each clock edge
     - zero

The fresh bits are counted outside ``dhk_rng``, at the sequencer's allocation, with
the widths and chunk rules of the ``dhk_rng`` unit document. The reseed fill reaches no
consumer, so it is added from the same document: 44 cycles of four residue chunks, of
which the first 18 also carry twelve CBD chunks (4,704 bits loaded and 5,120 generated).
A consumer's random input that takes a new non-zero value in a cycle after which it was
not allocated is counted as an error. ``top_decaps`` prints the ML-KEM-768 figure per
consumer in its log.

The expected enabled cycles are typed into ``dv/top/top_enables.h`` from the
clock-enable table of the architecture document, one row per
program and parameter set, and nowhere else. A unit that the table does not fix (one
that waits on memory, for example) is marked there and left out of the comparison.
A job without a row fails its ``enables_<set>`` case.

The idle figure is taken twice. In the first window every input is held, so no
signal outside ``dhk_host`` may change at all. In the second the memory model and the
register driver scramble their idle outputs, and only registers count, recognized
by the ``_r`` suffix of the house style. The ``dhk_seq`` and ``dhk_dma`` enables must
stay low in both windows. Sampling once a cycle does not see a gated clock that runs
while every flop behind it holds, which is why the enables are checked as well. The
same counter must see toggles during the next DECAPS, so a counter that watches
nothing cannot pass.

Known gaps
----------

* Port probes cover DECAPS only. KEYGEN and ENCAPS appear in ``top_keybus``, and
  ENCAPS once more in ``top_import_errors``.
