Verification plan
=================

The engine is verified against one transaction-level reference model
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
       five blocks per polynomial, the buffer swap times, and XOF_LIMIT in a
       build that lowers the block limit.
   * - ``keyslot``
     - Import masking with s values at and above q, refresh after use
       (recombined value unchanged, shares changed), zeroize, policy, the K
       unmask point only under the memory policy.
   * - ``host``
     - Register map, reset values and access types, ring counts across the
       16-bit wrap, completion reservation, queue depth, descriptor checks,
       abort and soft reset with zeroize masks, FATAL, interrupt.
   * - ``dma``
     - Burst split at 4 KB, eight reads in flight, error responses, ek
       modulus check, encode and decode of ek, dk and c, output commit rule,
       with random ready and response delays.
   * - ``pams``
     - The lane against ``lane_match`` of the model for every width, x on both
       sides of every interval edge, the accumulate over a polynomial, and the
       K selection.
   * - ``decode``
     - Compress\ :sub:`1` of shared w against the model, including 832, 833,
       2496 and 2497.
   * - ``rng``
     - Trivium keystream against the model's Trivium, steering by
       ``rand_alloc_t``, outputs held while nothing draws, the 768-bit cap,
       residues below q, RNG_UNDERFLOW in a build that rejects every chunk.
   * - ``cbd``
     - CBD for eta 2 and 3 and the message conversion against the model.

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
     - DECAPS at all three sizes with resident keys: K against the model and
       OpenSSL, ciphertexts with one bit flipped in u and in v giving the
       model's K-bar, and the recombined streams at the unit ports, u-hat and
       r-hat in the ``dhk_poly`` banks, the lane result of every coefficient and
       the match bit against the model's trace. It also measures latency, fresh
       bits per consumer and enabled cycles per unit for each set, and the idle
       figures.
   * - ``top_encaps``
     - ENCAPS at all sizes: c and K against the model, OpenSSL decapsulates c
       to K. ek with a value of q gives EK_MODULUS and writes nothing.
   * - ``top_keygen``
     - KEYGEN from entropy-model seeds: ek against the model, OpenSSL imports
       it, then DECAPS of an OpenSSL ciphertext agrees.
   * - ``top_import_errors``
     - dk with a wrong H(ek) (HASH_MISMATCH), dk with a bad ek value
       (EK_MODULUS), ENCAPS of an ek with a value of q, dk with s values from
       3329 to 4095, DMA_READ and ES_FAILURE in IMPORT, and every descriptor
       check, each leaving the slots as the specification says.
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
       entropy errors and key-bus timeouts in every phase of every program.
   * - ``top_reset``
     - ``i_rst_n`` in every job phase with the memory model reset alongside,
       soft reset in every phase, a register access and a doorbell in the
       first cycle after each, banks and stores read back zero after the
       sweep.
   * - ``top_keybus``
     - Key-bus delivery with random ready, timeout, abort and soft reset
       during the offer, ENCAPS and KEYGEN under the key-bus policy,
       KEYBUS_LOCK forcing the key bus.
   * - ``top_shares``
     - Chi-square test that each single share of s-hat, w, m' and K is
       uniform for a fixed secret over many refreshes.
   * - ``top_random``
     - Random job mixes on fixed seeds with backpressure on every port.

Five tests of the first plan were not built under their own names. Part of
what they were to check is done by the cases below, and the rest is not built.

.. list-table::
   :header-rows: 1
   :widths: 14 46 40

   * - planned
     - checked by
     - not built
   * - ``top_rings``
     - ``top_host:queue_depth`` and ``top_host:completion_ring_full``, the
       ``host`` unit test for counts across the 16-bit wrap, and the ring
       sizes that ``top_random`` draws for each batch
     - descriptor reuse after DESC_HEAD at the top level
   * - ``top_slots``
     - ``top_keybus:decaps_generated_key``, ``top_keygen:keygen_<set>_over_key``,
       ``top_zeroize:decaps_slot2_after_zeroize`` and
       ``top_import_errors:refuse_decaps_wrong_pset``
     - an output buffer read by the next job, and overlapping input and
       output buffers
   * - ``top_errors``
     - ``top_faults`` cases ``<job>-axi_read_*-load``, ``-axi_write_*-output``,
       ``-axi_write_*-k_burst`` and ``-es_error-load``,
       ``top_import_errors:dma_read_first``, ``dma_read_middle``,
       ``dma_read_last``, ``es_failure`` and the ``refuse_*`` cases
     - write errors on the first and last bursts (``top_faults`` uses the
       burst that holds the middle byte)
   * - ``top_abort``
     - ``top_faults`` cases ``<job>-abort-<phase>`` and
       ``<job>-abort_zeroize-<phase>``, ``top_host:abort_queued`` and
       ``slots_after_abort``, ``top_keybus:abort_during_offer``
     - every zeroize mask (each case uses one)
   * - ``top_fatal``
     - ``top_faults`` cases ``<job>-axi_read_*-fetch`` and
       ``<job>-axi_write_*-completion``, which check FATAL, no further record,
       an ignored abort and the soft reset out of FATAL
     - FATAL with further jobs queued behind the failing one

Formal and structural checks
----------------------------

* The lane and the message decoder are proved with SymbiYosys over all share
  values for d in {1, 4, 5, 10, 11}, against Compress\ :sub:`d`\ (x) = c.
* A two-copy miter of ``dhk_seq`` and the handshakes between units, with free
  data in each copy, shows that control is identical for any two keys and
  ciphertexts. The proof depth is stated in the README (unbounded for
  ``dhk_seq`` alone).
* ``dhk_host`` properties at small ring sizes: records in ring order, one per
  descriptor taken, none lost or duplicated, a descriptor taken only with a
  free completion entry, and progress within a bound.
* A Yosys select query on the synthesized netlist shows that each random bit
  drives exactly one gadget input, and that no share's cone reaches another
  share except through the share gates of the unmask points.
* Each formal property is also written as concurrent SVA and runs in
  Verilator.

Second-review cases
-------------------

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - case
     - planned test
   * - S1
     - The entropy model records the order of the words taken and checks it
       against the interface specification for KEYGEN and ENCAPS. A netlist
       query shows that ``i_es_data`` reaches each domain's seed registers
       without a register common to two domains.
   * - S2
     - A netlist query shows a share gate on every input of each unmask
       module. An assertion in every owning unit holds each unmask enable low
       outside its operation, and ``top_decaps`` checks that the unmask
       outputs stay zero during DECAPS.
   * - S3
     - IMPORT and KEYGEN over a valid slot refused by each descriptor check,
       and aborted while queued, leave the slot valid with its key (DECAPS
       still matches the model). The same jobs aborted after their checks
       leave the slot empty.
   * - S4
     - Completion rings of 1 and 256 entries filled exactly to the brim,
       with COMP_COUNT and COMP_HEAD checked across the 16-bit wrap.
   * - S5
     - IMPORT of a dk whose s encodes values from 3329 to 4095, then DECAPS
       against the model's decapsulation of the same dk. An ek value of
       exactly 3329 gives EK_MODULUS.

Cover points
------------

* Every opcode at every parameter set, each with every status it can report.
* Descriptor checks: each reserved field, each misaligned address, buffer
  running past 0xFFFFFFFF, slot empty, wrong parameter set.
* Queue at 0 and 8 jobs, completion ring full, descriptor ring wrapped,
  16-bit count wrap.
* Abort and soft reset in the load, compute and output phases, with and
  without a K burst started, with and without a key-bus offer.
* AXI: eight reads in flight, a burst ending exactly at a 4 KB boundary, a
  burst split at one, error response on the first, a middle and the last
  burst of a buffer.
* Key bus taken in the first cycle, in the last cycle before the timeout, and
  not taken.
* Entropy source stalled in every share group, error in every group.
* Lane: x on both sides of every interval edge for every width, c = 0 wrap.
* Residue buffer below a quarter full.
* Doorbell during the sweep, in FATAL and in the first cycle after reset.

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
