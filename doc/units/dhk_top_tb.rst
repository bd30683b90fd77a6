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
   * - ``ProbedTest`` (``top_ops.h``)
     - The bench, software and unit probes of a test that follows one job at a
       time through the unit ports, as ``top_keygen`` and ``top_encaps`` do.
   * - ``ShareProbes``, ``FixedSecret`` (``top_boundary.h``)
     - The shares of s-hat, of the CBD outputs and of m' during DECAPS, and a dk
       whose s-hat holds one value, with a DECAPS whose recombined values are
       checked against the model. ``top_shares`` and ``top_share_pairs`` sample
       these shares.
   * - ``select_cases`` (``top_tests.h``)
     - The selection of a case matrix by ``+cases=TEXT`` and ``+shard=K/N``.
   * - ``Signals``, ``ToggleCounter``, ``BoundaryProbes``
     - Internal signals by name, readable through ``dv/top/public.vlt``. Units are
       found by the port names their documents give, so the harness needs no
       instance names.

Building and running
--------------------

Every test is a file ``dv/top/tests/<name>.cpp`` that opens with ``TOP_TEST(name)``.
All of them link into one simulator, ``$(BUILD)/top/sim``, against a library build of
``dhk_top``. Verilator compiles the RTL once into ``$(BUILD)/top/model/libVdhk_top.a``
with ``dv/top/public.vlt`` and ``dv/top/boundary.vlt``, so that the probes can read
signals inside the units. The library is rebuilt only when the RTL changes (about five
minutes of ``make build/top/sim``), and a changed test recompiles only its own object. The simulator
runs the test named by ``+test=NAME``.

.. code-block:: sh

   make build/top/sim               # or make BUILD=dir dir/top/sim
   dv/run_tests.sh build top/top_decaps top/top_enables
   make test                        # every unit, model and top-level test

``make test`` takes the list of top-level tests from the files in ``dv/top/tests``.
``dv/run_tests.sh`` runs each test with the seed that ``dv/tests/cases/seeds.txt``
gives it (a test without a seed line fails), with ``+verilator+rand+reset+2`` so that
every flop starts from a random value, and with a limit of 3,600 s. The log of a test
is ``logs/top_<name>.log`` in the build folder.

Two tests must never define the same class or inline function in namespace ``top``
with different bodies, because they share one binary. Code local to a test stays in
an anonymous namespace, and a class in a shared header has a name of its own.

Cases and known issues
----------------------

A test declares its cases with ``tb::plan_cases`` before it starts and opens them one
at a time with ``tb::begin_case``, and ``tb::finish`` closes the last one and prints the
closing line of the test. Each case prints ``PASS test:case`` or ``FAIL test:case``.
A failed check or an RTL assertion inside a case fails that case, and the test carries
on with the next one wherever the engine can still run. A planned case that was never
reached, for example after the watchdog, fails as ``not run``. The port rules of
``Bench`` are checked at every case boundary and fail the case that closes. A check
that fails or an assertion that fires before the first case or after the last fails
the case ``frame``.

``dv/run_tests.sh`` judges a test case by case. A failed case is tolerated only if
``dv/known_issues.txt`` lists it as ``test:case`` with a one-line reason, and a listed
case that passes is reported so that its line can be removed. The test must still
reach its closing line, and a test in which no check ran fails.

Every test has a watchdog on the total cycle count, and every wait inside a test has
its own limit. The log gives the wall time of every case and of the whole test.

Tests
-----

The top-level tests and what each checks are listed in the verification plan. Most
tests open with a case for the reset, the sweep and the ring setup (``sweep`` or
``sweep_and_import``). In the log every case starts with a line ``case test:name``.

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

``top_decaps`` prints these figures in ``make test``. Memory and entropy run without random delays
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
   * - enabled cycles per unit and job (also ``top_enables``, for every program)
     - ``o_unit_en`` of ``dhk_seq`` with W from its command and done ports, and ``o_seq_clk_en`` and ``o_dma_clk_en`` of
       ``dhk_host`` with ``dhk_dma`` split by ``i_seq_dma_en`` into job and ring
       traffic
     - the clock-enable table of the architecture notes, with W measured per job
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
clock-enable table of the architecture notes, one row per program and set, and nowhere
else. ``EnableMeter`` in the same header counts ``o_unit_en`` of ``dhk_seq`` from the
doorbell to the interrupt, together with the wait cycles that a "+ W" figure leaves
out. These are found on the command and done ports of ``dhk_seq``. A command that runs
until its done (LOAD, WRITE and STORE_K of ``dhk_dma``, RESEED and SECRET of
``dhk_rng``, IMPORT, LOAD_EK, FILL_Z and KEY_OUT of ``dhk_keyslot``) counts its issue
cycle in the table and every later cycle up to and including its done as W, which is
how ``make seq-enables`` counts a command whose done it cannot place. The draw
window of IMPORT runs until the closing RNG_CLEAR or a stop, so every ``dhk_rng`` cycle
that it holds is W as well, unless an RNG_CLEAR holds it too. The opcodes are taken from the
top bits of ``dma_cmd_t`` and ``ks_cmd_t`` and the low bits of ``rng_cmd_t``.

The keyslot figures of the table leave out cycles held only by ``o_busy`` of
``dhk_keyslot``. The meter follows each keyslot command for the enable that the
``dhk_seq`` document gives it, with the read lengths taken from the keyslot timing
table (READ_S 260, READ_Z 10, READ_T 259, READ_RHO and READ_HEK 11, ZEROIZE 386), and
subtracts the enabled cycles in which ``o_busy`` is high outside all of them.

Every unit must then meet its row exactly: the figure alone, or the figure plus its
own W where the table marks "+ W". A unit without "+ W" must see no wait, and a unit
with it must be enabled in every one of its wait cycles. A job without a row, or with
a command that never reports done, fails its case.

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

* The boundary table above is checked for DECAPS only. The boundary checks of KEYGEN
  and ENCAPS belong to ``top_keygen`` and ``top_encaps``.
* The enabled cycles are compared under the memory policy only. Under the key-bus
  policy the K output waits on the bus and ``top_enables`` does not run that case.
* Cycles held only by ``o_busy`` of ``dhk_keyslot`` are found from the meter's own
  list of keyslot enables. No job of ``make test`` has had such a cycle yet, so a
  mistake in that list would not show.
