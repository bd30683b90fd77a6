Formal proofs
=============

The proofs cover the control that simulation reaches least often: queue and ring
bookkeeping in dhk_host, burst shape and ordering in dhk_dma, the tracking FIFOs, slot
ownership and the key bus in dhk_keyslot, and the synchronizer and RAM wrappers. They also
cover the comparison lane against Compress_d, and two-copy miters that show the sequencer
and the unit handshakes independent of keys and ciphertexts. For the control proofs each
unit is wrapped in a checker module in ``dv/formal`` that instantiates it as ``u_dut``,
models its environment with assumptions, and states the properties. The checker reads
internal state through hierarchical names where a property or an induction invariant needs
it. The unit RTL is not changed for the proofs.

Every property is written twice in its checker. Under ``FORMAL`` it is a clocked
``assert property`` of one expression, which is the form Yosys accepts. Otherwise it is a
concurrent SVA property with ``disable iff`` and implication, and a small Verilator test in
``dv/unit/<name>_sva`` drives the same checker with random legal stimulus from C++. The
environment assumptions become checks on the C++ driver in simulation.

Running
-------

``make formal`` runs every task of every ``dv/formal/*.sby`` through
``dv/run_formal.sh``, from the folder of the ``.sby`` file so that the ``[files]``
paths (``../../rtl/...``) resolve, with each work directory under
``$(BUILD)/formal``. A task passes only when sby reports PASS, and a task listed in
``dv/known_issues.txt`` is reported without failing the run.

Every task sets a ``timeout`` well above its run time, and never less than 600 s, because
in CI the proofs share the cores with the tests and the mutant builds. A time-out counts as
a failure. The script starts the tasks in order of their time-outs, longest first. A task
without one is stopped after 1,800 s, and a lemma after 300 s.

The arithmetic lemmas of the lane are SMT-LIB files (``dv/formal/lane_*.smt2``) over
integers. ``dv/run_formal.sh`` runs each through ``yices-smt2 --incremental`` and counts
it proved only when every ``check-sat`` of the file is answered ``unsat``. A ``sat``, an
error or a missing answer fails it.

The Verilator twins build and run like any unit test, for example::

    make build/unit/host_sva/sim
    dv/run_tests.sh build host_sva

Proofs
------

All runs use ``smtbmc yices`` unless noted. A ``prove`` result is a k-induction proof at
the stated depth, so it holds for every reachable state. A ``bmc`` result holds only for
the stated number of cycles after reset.

.. list-table::
   :header-rows: 1
   :widths: 14 20 40 8 7 11

   * - unit
     - file and task
     - properties
     - mode
     - depth
     - result
   * - dhk_host
     - host_queue.sby ``prove``
     - descriptor i fetched at ``DESC_BASE + 32 (i mod 2^DESC_SIZE)`` only once posted,
       at most eight taken, completion entry reserved before the fetch, record j at
       ``COMP_BASE + 16 (j mod 2^COMP_SIZE)`` with ``seq_number`` j, never over an
       unconsumed entry, records and job offers in descriptor order (tag, opcode and slot
       of a chosen descriptor), DESC_HEAD and COMP_COUNT count arrivals and records, one
       job and one record at a time, no fetch or record in FATAL, no fetch during a soft
       reset and no record except those owed by an abort written before it, no rewind
       while such a record is unwritten, no job offer from the second cycle of FATAL
     - prove
     - 12
     - pass
   * - dhk_host
     - host_queue.sby ``cover``
     - queue full, tracked record, aborted record, record issued with a soft reset
       waiting, rewind after records, FATAL with jobs taken
     - cover
     - 40
     - pass
   * - dhk_host
     - host_abort.sby ``run``
     - a descriptor taken before an abort is never accepted by the sequencer afterwards
     - bmc
     - 12
     - pass
   * - dhk_host
     - host_abort.sby ``wrap``
     - every descriptor taken before an abort, and not already being written, completes
       as ABORTED and is never accepted by the sequencer afterwards, together with every
       property of ``host_queue.sby``
     - prove
     - 4
     - pass
   * - dhk_dma
     - dma_axi.sby ``bmc``
     - ARVALID, AWVALID and WVALID held with stable payload, every burst INCR of 16-byte
       beats, at most 16 beats and inside a 4 KB page, at most eight reads and eight
       writes outstanding, descriptor fetch is one two-beat burst at the requested
       address, record write one beat with the requested data, W only after its AW, WLAST
       exactly on the last beat, one ``o_desc_valid`` per fetch with the read data and
       error, one ``o_comp_done`` per record with the response error, ``o_done`` only for
       an open command
     - bmc
     - 11
     - pass, 88 to 102 s
   * - dhk_dma
     - dma_axi.sby ``cover``
     - eight reads in flight (step 11), a burst cut at a page end (step 3), a descriptor
       and a record (step 6)
     - cover
     - 24
     - pass, 6 s
   * - dhk_dma
     - dma_axi.sby ``wipe``
     - a buffer word that the R channel writes during a LOAD of s-hat or of H(ek) and z
       stays inside the range left to wipe until it is overwritten, a running wipe
       writes zero at its counter inside that range, and no such word is left when a
       wipe ends or an ABORT reports done (see Buffer wipe)
     - prove
     - 3
     - pass, 5 s
   * - dhk_dma_fifo
     - dma_fifo.sby ``depth8``, ``depth3``, ``depth2``, ``depth1``
     - count and flags, a chosen word leaves in order with its data, nothing lost or
       duplicated
     - prove
     - 4
     - pass
   * - dhk_keyslot
     - keyslot_slot.sby
     - an opened slot reads invalid until its commit, a slot becomes valid only by the
       commit of its own load, a valid slot loses its key only by a zeroize, an abort
       mask, its own reopening or a dropped load, a dropped load leaves the slot invalid,
       one region zeroize takes fewer than 384 cycles, ``o_kb_valid`` held until a
       transfer, an abort or exactly ``max(KEYBUS_TIMEOUT, 1)`` cycles, shares and tag
       steady during an offer and zero outside it, no write beat into the refresh of s or
       z from an abort or an ``i_stop`` up to the next load command
     - prove
     - 6
     - pass
   * - dhk_sync
     - lib_sync.sby
     - output equals the input of two cycles before, zero for two cycles after reset
     - prove
     - 4
     - pass
   * - dhk_ram_1p, dhk_ram_1r1w
     - lib_ram.sby ``one_port``, ``one_port_odd``, ``two_port``, ``two_port_odd``
     - a read returns the last word written to that address, and the output holds when
       there is no read (8 x 4 and 5 x 3 flop builds)
     - prove
     - 4
     - pass
   * - dhk_lane_compare
     - lane.sby ``compare`` (bitwuzla)
     - recombined result equals (y_0 + y_1 + y_2) mod 2^14 < W, 29 cycles after its
       operands, for every operand, threshold and fresh bit
     - bmc
     - 31
     - pass, 105 to 282 s
   * - dhk_lane_core
     - lane.sby ``stages`` (bitwuzla)
     - switched shares, bounds, anchor, threshold and compare operands of one
       transaction against their formulas, every c and every legal d
     - bmc
     - 6
     - pass, 42 to 114 s
   * - dhk_decode
     - lane.sby ``decode`` (bitwuzla)
     - the same stages inside the decoder, with c and d tied to one
     - bmc
     - 6
     - pass, 25 to 60 s
   * - lane arithmetic
     - ``lane_error.smt2``, ``lane_window.smt2``, ``lane_interval.smt2`` (yices, integers)
     - switching error, anchored window, interval of each code for d = 1, 4, 5, 10, 11
     - unsat
     - none
     - pass, under 1 s
   * - dhk_seq
     - seq_miter.sby (bitwuzla)
     - two sequencers on one job and event stream hold the same registers and produce
       the same outputs, from arbitrary register values and one reset cycle
     - prove
     - 2
     - pass, 28 s
   * - dhk_top
     - top_miter.sby
     - two engines with the same port timing and their own read data, entropy and RAM
       contents agree on every handshake, every port but the data fields and the
       sequencer registers (see Engine miter)
     - bmc
     - 8 steps, 4 cycles
     - pass (see Engine miter)

The make target of every row is ``make formal``. Each ``.sby`` runs all its tasks. The
times are wall clock over several runs.

Comparison lane
---------------

The end-to-end property (the recombined lane result equals Compress_d(x) = c) is proved
as four parts that compose. Each part is small, because each SystemVerilog proof pins one
transaction to the first cycle of the run and checks it at a fixed later cycle, so the
solver sees one combinational cone. Inputs in every other cycle are left free, so a stage
that took a value from the wrong cycle fails. The notation follows the lane section of
the architecture notes: F(v) = floor(v 2^14 / q), c = 0 taken as 2^d, and
lo = floor((2c - 1) q / 2^(d+1)) + 1 and hi = floor((2c + 1) q / 2^(d+1)).

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - part
     - proof
     - statement
   * - a
     - ``stages``, ``decode``
     - For a transaction in cycle T with every share below q, ``switched_r`` in cycle
       T + 4 holds y_i = F(x_i) for each share (checked as q y_i <= 2^14 x_i < q y_i + q),
       and ``operand_r`` in T + 5 holds y_0 - A, y_1 and y_2 mod 2^14, with A the
       ``anchor_r`` of T + 4.
   * - b
     - ``stages``, ``decode``
     - For c below 2^d, ``bound_lo_r`` and ``bound_hi_r`` in T + 2 are lo and hi,
       ``anchor_r`` in T + 4 is (F(lo) - 2) mod 2^14, and ``thresh_r`` in T + 5 is
       F(hi) - F(lo) + 3 exactly. For c of 2^d or more, ``thresh_r`` is zero.
   * - c
     - ``compare``
     - The recombined output of dhk_lane_compare 29 cycles after its inputs is
       (sum of the three operands) mod 2^14 < W, with ``i_step_valid`` tied high.
   * - d
     - ``lane_error``
     - For shares below q with x_0 + x_1 + x_2 = x + t q and x below q,
       F(x) + t 2^14 - (y_0 + y_1 + y_2) is 0, 1 or 2.
   * - d
     - ``lane_window``
     - For 1 <= lo <= hi < lo + q with hi < 2q, any x below q and any e in {0, 1, 2},
       (F(x) - e - F(lo) + 2) mod 2^14 < F(hi) - F(lo) + 3 exactly when x or x + q lies in
       [lo, hi].
   * - d
     - ``lane_interval``
     - For d = 1, 4, 5, 10 and 11 and every c below 2^d, lo and hi meet the bounds of
       ``lane_window``, and Compress_d(x) = c exactly when x or x + q lies in [lo, hi].

The parts join as follows. dhk_lane_core feeds ``operand_r`` and ``thresh_r`` straight
into dhk_lane_compare. Gadget step k of the compare stage is gated by the valid-pipeline
register of depth 5 + 2k, which is set for the transaction of cycle T when that
transaction reaches step k, so its gadgets see the operands of (c). That link is not
proved here. It rests on the valid pipeline and is checked in simulation by the lane
unit test and its assertion a_match. By (a), (b) and (c) the lane result in cycle T + 34 is
(y_0 + y_1 + y_2 - A) mod 2^14 < W. By ``lane_error`` the sum is F(x) - e mod 2^14 for
some e in {0, 1, 2}, so the result is the left side of ``lane_window``, which by
``lane_interval`` equals Compress_d(x) = c. A code of 2^d or more gets W = 0 from (b) and
is never accepted, and Compress_d(x) is always below 2^d. dhk_decode drives o_bit and
o_bit_valid from the core outputs unchanged, and its ``decode`` task proves (a) and (b)
on its own core with c and d tied to one.

The lemmas are stated over integers, because neither yices nor bitwuzla closes a
bit-vector form of the switching error. In runs by hand outside ``make formal``, each lemma
answers ``sat`` with a tightened bound, and four faults in a copy of dhk_lane_core (anchor
offset, threshold offset, a share one cycle early, the upper bound off by one code) each
fail the ``stages`` task. Neither the tightened lemmas nor the faulty copy are kept in the
repository.

The end-to-end property is kept as a long run outside ``make formal`` in
``dv/formal/long/lane_full.sby`` (define ``LANE_FULL``, tasks ``d1``, ``d4``, ``d5``,
``d10``, ``d11`` and ``decode``). It is undecided within its 900 s limit and is not
needed for the claim, which the four parts carry. It runs with
``dv/run_formal.sh build dv/formal/long/lane_full.sby``.

Environment assumptions
-----------------------

The proofs hold under these rules. Each is also a check on the C++ driver of the
matching Verilator test.

* dhk_host: ``i_desc_valid`` only for an outstanding fetch, ``i_comp_done`` only for an
  outstanding record, ``i_job_done`` only for a running job (a control done ends it too),
  ``i_ctrl_done`` only while ``o_ctrl_valid``. Software writes COMP_HEAD only forward and
  not past COMP_COUNT. Writes to DESC_BASE, DESC_SIZE, COMP_BASE and COMP_SIZE are free,
  because the unit ignores them while the rings are in use.
* dhk_dma: memory answers in order with RLAST on the last beat, a read beat or write
  response never in the cycle of its own address or last data beat. Only LOAD, WRITE,
  STORE_K and ABORT are issued, one at a time from the cycle after ``o_done``, ABORT at
  any time, with a valid part and parameter set and 16-byte aligned addresses (32-byte for
  STORE_K). ``i_key`` is steady while a STORE_K is open. Ring addresses are aligned to the
  descriptor and record size. The buffer macro returns arbitrary data
  (``dv/formal/stub``).
* dhk_dma_fifo: no push into a full FIFO without a pop, no pop from an empty one.
* dhk_keyslot: commands only after the sweep and only while ``o_busy`` is low, OPEN only
  with no slot open, IMPORT only with no slot open or after the OPEN of its own slot,
  fills only into the slot opened by OPEN, COMMIT only with a slot open, DISCARD of the
  open slot or with none open, KEY_OUT only with no offer, one hash result per IMPORT,
  ``i_key_valid`` only while idle, aborts only after the sweep, ``i_stop`` only after the
  sweep and never with a command. The store macros return arbitrary data.
* RAM wrappers: addresses below DEPTH, and no read and write of the same address in one
  cycle on the two-port RAM.

Abort proofs
------------

The abort properties of dhk_host are ``a_abort_not_run`` (a job offered from the cycle
after an abort or FATAL takes effect is never accepted) and ``a_abort_record`` (every
descriptor taken before the abort completes as ABORTED, across the wrap of the queue
index). ``host_abort_sva`` checks both in simulation.

The ``wrap`` task proves both for every depth. k-induction closes at depth 4 because the
task keeps every assertion of the checker, so the induction step assumes the queue
invariants (``a_pointers``, ``a_dispatch``, ``a_abort_marked`` and the others) that the
base case proves. ``a_abort_not_run`` needs one more invariant, ``a_offer_live``: an entry
marked aborted is offered only while an abort is pending or active, which holds
``o_job_valid`` low. Without it, an offer that the sequencer never takes can sit for any
number of cycles, and the induction fails at every depth.

``host_queue.sby`` removes the abort assertions with ``chformal`` and ``host_sva`` defines
``SKIP_ABORT_CHECKS``, so those runs stay focused on the queue.

A soft reset written while an abort is carried out waits for the records that the abort
owes. The checker follows the jobs covered by an abort written outside a soft reset,
allows a record during a soft reset only for those jobs, and asserts
``a_soft_after_records``, so the rings are never rewound while one of them is unwritten.
``host_sva`` drops its expected records at the rewind that the checker reports rather than
at the CTRL write.

Buffer wipe
-----------

The ``bmc`` and ``cover`` tasks of ``dma_axi.sby`` cut ``wipe_active_r`` and
``secret_high_r`` free and assume that a wipe runs only inside an ABORT, because the reset
wipe of 98 words outlasts their depth. The ``wipe`` task keeps the whole wipe state, drops
that assumption and every assertion of the checker but its own, and proves the wipe by
k-induction under the same environment.

The checker keeps one flag for each of the 98 buffer words. A flag is set when
``load_beat`` writes the word during a LOAD of PART_DK_S or PART_DK_HZ, at a beat below
the part length of FIPS 203 (24 k beats for s-hat, 4 for H(ek) and z), and cleared by any
other write to the word. The flags start free, because the buffer keeps its contents
through a reset. The task proves these assertions:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - assertion
     - statement
   * - ``a_wipe_covers``
     - every flagged word lies below ``secret_high_r`` and, while a wipe runs, at or
       above ``wipe_addr_r``
   * - ``a_wipe_write``
     - while a wipe runs, the buffer port writes zero at ``wipe_addr_r``, which lies
       below ``secret_high_r``
   * - ``a_wipe_clear``
     - no word is flagged in the cycle after the last wipe write, nor when an ABORT
       reports done
   * - ``a_wipe_alone``, ``a_wipe_idle``, ``a_wipe_secret_load``
     - strengthening for the induction: a wipe runs with no job but an ABORT, no write
       burst and no buffer feed, the stream and pack engines stay idle, an ABORT owing a
       wipe is running, and a running secret LOAD lies inside ``secret_high_r``

Each of four faults in a copy of dhk_dma leaves the task not proved: a wipe that ends one
word early, a counter that steps by two, H(ek) and z left out of the secret range, and an
ABORT that reports done before its wipe. They fail the induction step, not the base case,
because at depth 3 the base case ends inside the reset wipe.

Engine miter
------------

``dv/formal/dhk_top_miter.sv`` holds two copies of dhk_top that see the same port timing
and carry different data. It checks that the sequencer and every handshake stay the same
in both copies whatever keys, ciphertexts and entropy they hold. The inputs are split as
follows.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - input
     - in the two copies
   * - ``i_rst_n``, every AXI4-Lite input, the AXI4 valids, readies, IDs, responses and
       RLAST, ``i_es_valid``, ``i_es_error``, ``i_kb_ready``
     - shared, with an R beat or a B response only while ``dhk_dma`` has a read or a
       write outstanding
   * - ``i_axi_rdata``
     - own input per copy, equal on the two beats of a descriptor fetch
   * - ``i_es_data``
     - own input per copy
   * - read data of every RAM macro (``dv/formal/stub``)
     - free in every cycle, own per copy
   * - flop RAMs and datapath registers without reset
     - free initial value, own per copy

From the first cycle after the reset cycle, the miter asserts that the two copies agree on:

* every output of dhk_top except ``o_axi_wdata`` and the three key-bus shares, with each
  payload (addresses, burst fields, responses, ``o_axil_rdata``, ``o_kb_tag``) compared
  while its valid is asserted,
* every command valid, done, busy and stream valid between the units in dhk_top, the unit
  clock enables, the randomness allocation, the slot state and the host and sequencer
  handshakes, with command and descriptor payloads compared while valid,
* every register of dhk_seq and dhk_seq_draw, the same list as ``seq_miter``.

The environment makes three assumptions and nothing more. Reset is asserted in the first
cycle. A descriptor is a command from software, so the read beats of a descriptor fetch
carry the same data in both copies. Both copies give the same verdict from the ek modulus
check at the end of an ek stream and from the H(ek) check of an import, because software
is told these verdicts and two keys that differ in them are not meant to look alike. The
AXI traffic is not held to the protocol, and both copies see the same traffic.

The unit clock gates are latches, so both runs use ``multiclock on``.
``dv/formal/stub/ICGx1_ASAP7_75t_R.sv`` models the gate cell as a latch and an AND, and
the miter builds the engine clock from the solver step, so one engine cycle takes two
steps. The unit assertions in the RTL do not reach the model, so the runs check only the
miter assertions.

``top_miter.sby`` cuts every register of 16 bits or more in dhk_mkeccak, dhk_poly,
dhk_rng, dhk_cbd, dhk_pams and dhk_decode, except the valid pipelines, to a free value in
each step and in each copy. The cut model has every behaviour of the engine, so its pass
carries over to the engine. A cut register that reaches control shows up as a failure,
which is why the valid pipelines are not cut. ``long/top_miter_full.sby`` runs the same
miter on the whole engine.

.. list-table::
   :header-rows: 1
   :widths: 40 30 15 15

   * - run
     - depth
     - result
     - time
   * - ``top_miter.sby`` (``make formal``), ``smtbmc yices``
     - 8 steps, the reset cycle and three cycles after it
     - pass
     - 331 s
   * - ``long/top_miter_full.sby``, ``smtbmc yices``, run by hand with ``dv/run_formal.sh
       <build> dv/formal/long/top_miter_full.sby``
     - 8 steps, as above
     - pass
     - 662 s

Yices spends minutes on step 7 of the whole engine, so that run is kept out of ``make
formal``, and with the cut step 9 is still open after ten minutes, so neither run reaches
a fifth cycle.

At this depth the engine is still in its reset sweep, and the host fetches no descriptor
until the sweep ends, so no job, DMA load or unit command falls inside the bound. The runs
show that reset and the first AXI4-Lite traffic leave the copies equal, and no more. That
the handshakes of a whole DECAPS do not depend on the key or ciphertext rests on the
unbounded ``seq_miter`` proof, which covers the sequencer for equal unit events, and on the
zero cycle spread measured by ``top_decaps``. Neither shows that the unit events themselves
are free of the data. The next section argues that step from a miter of each unit.

Unit miters
-----------

Each unit that takes secret or ciphertext data gets its own two-copy miter in
``dv/formal/dhk_<unit>_miter.sv``, run by ``<unit>_miter.sby``, and these join with the
unbounded ``seq_miter`` through the wiring of dhk_top.

A unit miter holds two copies of the whole unit. Reset, every command, valid, ready,
enable and abort input and every other control input (ring addresses, AXI responses, the
key-bus timeout and lock, the randomness allocation, the residue underflow flag of
dhk_keyslot) are shared, so the copies see the same port timing. The flag may be shared
because the dhk_rng miter gives both copies the same ``o_rng_underflow``. Every data input
(coefficient shares, seeds, public words of the stream, message bits, keys, fresh bits and
residues) is free in each copy, each RAM macro returns free read data in every cycle
through its stub in ``dv/formal/stub``, and registers and flop stores without reset start
from free values of their own. Reset is asserted in the first cycle. From the next cycle
on, the wrapper asserts that the copies agree on the compared outputs. Data outputs are
not compared, and a payload that travels with a valid (AXI address and length, WLAST, the
key-bus tag) is compared while its valid is asserted, because the storage it comes from
has no reset.

No command is held to the unit's rules, and the unit assertions are left out
(``SYNTHESIS``), so the proofs cover any command sequence, legal or not, and any data,
including shares of q or more. Each wrapper also asserts that the control registers of
both copies are equal (``a_same_state``, or the invariant registers of the first table).
These equalities are proved like the output assertions and make the property inductive,
so every run is a k-induction proof that holds for every reachable state. The invariant
registers are internal names, so a unit change that renames one makes its miter fail to
elaborate, and the list must then be brought up to date.

In dhk_cbd, dhk_mkeccak, dhk_decode and dhk_pams, Yosys removes every register outside the
cone of the assertions before the solver runs, and that cone holds only the invariant
registers below, so no Keccak state, lane register, gadget or fresh bit enters the model
and dhk_mkeccak needs no cut. The round counter of dhk_mkeccak is one of its invariant
registers, which is how the proof covers a 264-cycle permutation, and a J of 3,385 cycles,
at depth 2. The flop bits are those of both copies after the cone reduction.

.. list-table::
   :header-rows: 1
   :widths: 13 15 26 26 10 10

   * - unit
     - file
     - compared outputs
     - invariant registers
     - flop bits
     - result
   * - dhk_cbd
     - cbd_miter.sby
     - ``o_fault``, ``o_busy``, ``o_done``, ``o_coef_valid``
     - ``run_r``, ``phase_r``, ``cmd_r``, ``taken_r``, ``valid_r``, ``done_r``, ``level_r``,
       ``flush_r``, ``fault_r``
     - 101
     - prove, 1 s
   * - dhk_mkeccak
     - mkeccak_miter.sby
     - ``o_fault``, ``o_busy``, ``o_done``, ``o_pub_req``, ``o_rand_req``,
       ``o_lane_valid``, ``o_rho_valid``
     - ``cmd_r``, ``phase_r``, ``slot_r``, ``block_r``, ``word_r``, ``round_r``,
       ``step_r``, ``gap_r``, ``finish_r``, ``rand_req_r``, ``lane_valid_r``, ``fault_r``
     - 121
     - prove, 10 s
   * - dhk_decode
     - decode_miter.sby
     - ``o_fault``, ``o_bit_valid``, ``o_msg_valid``
     - ``u_lane.valid_r``, ``count_r``, ``msg_valid_r``, ``fault_r``
     - 89
     - prove, 2 s
   * - dhk_pams
     - pams_miter.sby
     - ``o_fault``, ``o_key_valid``
     - ``busy_r``, ``step_r``, ``key_valid_r``, ``u_lane.valid_r``, ``flag_sent_r``,
       ``fault_r``
     - 91
     - prove, 6 s

All four run ``smtbmc yices`` in ``prove`` mode at depth 2, with a 900 s limit in each
``.sby``. The times are wall clock and mostly elaboration, and the solver takes under a
second.

In dhk_dma, dhk_keyslot, dhk_poly, dhk_xof and dhk_rng the whole unit is in the model,
datapath included, and no register is cut. The registers left out of ``a_same_state`` are
the datapath and the few control registers that the named assumptions allow to differ
(the XOF accepted count, the DMA modulus flag). In dhk_poly the controller takes no data
input at all, so only the engines carry data. In the other units the data reaches control
only through the outcomes that the named assumptions cover.

.. list-table::
   :header-rows: 1
   :widths: 10 30 22 14 8 16

   * - unit
     - compared outputs
     - free data
     - named assumptions
     - engine
     - result and depth
   * - dhk_dma
     - ``o_done``, ``o_status``, ``o_busy``, ``o_word_valid``, ``o_coef_valid``,
       ``o_desc_req_ready``, ``o_desc_valid``, ``o_desc_error``, ``o_comp_req_ready``,
       ``o_comp_done``, ``o_comp_error``, ``o_axi_awvalid`` (address and length while
       valid), ``o_axi_wvalid`` (``o_axi_wlast`` while valid), ``o_axi_bready``,
       ``o_axi_arvalid`` (address and length while valid), ``o_axi_rready``
     - ``i_axi_rdata``, ``i_coef``, ``i_word``, ``i_key``, ``i_comp_req_data``, buffer
       macro read data
     - ``m_ek_modulus_public``, and the rules ``m_read_answered``, ``m_write_answered``
     - smtbmc yices, k-induction
     - pass, unbounded (depth 4), 8 to 23 s
   * - dhk_keyslot
     - ``o_s_valid``, ``o_z_valid``, ``o_t_valid``, ``o_word_valid``, ``o_key_mem_valid``,
       ``o_kb_valid`` (``o_kb_tag`` while valid), ``o_key_done``, ``o_kb_timeout``,
       ``o_slot_valid``, ``o_slot_pset``, ``o_slot_policy``, ``o_load_done``,
       ``o_zeroize_busy``, ``o_sweep_done``, ``o_busy``
     - ``i_coef``, ``i_coef_sh``, ``i_word``, ``i_word_sh``, ``i_res``, ``i_rand``,
       ``i_key``, ``i_hash_equal``, read data of the secret and public store macros, the z
       store flops
     - ``m_hash_public``
     - smtbmc yices, k-induction
     - pass, unbounded (depth 4), 6 to 17 s
   * - dhk_poly
     - ``o_busy``, ``o_fault``, ``o_out_valid``, ``o_pub_valid``, and the controller outputs into the
       share engines (``ctl``, stream and load selects, addend, unmask enable)
     - ``i_dma_coef``, ``i_xof_coef``, ``i_keyslot_pub_coef``, ``i_cbd_coef``,
       ``i_keyslot_coef``, read data of the 24 bank macros
     - none
     - smtbmc yices, k-induction
     - pass, unbounded (depth 4), 16 to 20 s
   * - dhk_xof
     - ``o_busy``, ``o_done``, ``o_coef_valid``, ``o_hash_valid``, ``o_limit``
     - ``i_word`` (rho and ek), read data of the two buffer macros
     - ``m_limit_public``
     - smtbmc yices, k-induction
     - pass, unbounded (depth 4), 26 to 33 s
   * - dhk_rng
     - ``o_busy``, ``o_done``, ``o_es_ready``, ``o_es_failure``, ``o_rng_underflow``,
       ``o_res_valid``, ``o_seed_valid``
     - ``i_es_data``, and through it the Trivium state and keystream
     - ``m_accept_public``
     - smtbmc yices, k-induction
     - pass, unbounded (depth 4), 51 to 98 s

The times are wall clock of ``make formal`` over two or three runs of each, and each
``.sby`` stops at 900 s.

Where the specification lets public data decide a handshake, a named assumption makes only
that outcome equal in both copies, and the data behind it stays free:

* ``m_ek_modulus_public`` (dhk_dma): at the end of a stream, the ek modulus flag is the same
  in both copies. EK_MODULUS is a verdict on the public ek that software is told.
* ``m_hash_public`` (dhk_keyslot): with ``i_hash_valid``, ``i_hash_equal`` is the same in
  both copies. HASH_MISMATCH is a verdict on the dk that software is told.
* ``m_limit_public`` (dhk_xof): in the tail cycle of a SampleNTT, whether fewer than 256
  values were accepted is the same in both copies. The accept pattern is decided by the
  public rho, and XOF_LIMIT is reported to software. It happens with a chance below
  2\ :sup:`-250`.
* ``m_accept_public`` (dhk_rng): the rejection pattern of the keystream chunks on both
  residue paths is the same in both copies. The keystream is decided by entropy alone, never
  by a key or ciphertext. The pattern sets the buffer levels and so ``o_rng_underflow``.

dhk_dma also has two environment rules. Memory returns an R beat only for an issued read
(``m_read_answered``) and a B response only for a write whose last W beat has gone
(``m_write_answered``). Without them, a beat that finds its tracking FIFO empty takes its
descriptor flag or record flag from FIFO storage that has no reset, and the copies part at
step 2 of the base case.

Each assumption is needed. Without it, a copy of the run fails. These copies were run by
hand and are not part of ``make formal``:

* Without ``m_ek_modulus_public``, a 12-step ``bmc`` fails ``a_same_status`` at step 6. A
  STREAM in ``FMT_DECODE_CHECK`` reads a buffer word that holds a field of q or more in one
  copy only, and ``o_status`` is EK_MODULUS in that copy and OK in the other.
* Without ``m_hash_public``, an 8-step ``bmc`` fails ``a_same_state`` at step 4, where an
  IMPORT has taken a different hash verdict in each copy (``hash_ok_r``), so a COMMIT would
  set ``o_slot_valid`` in one copy only.
* Without ``m_limit_public``, the induction step fails on ``a_same_limit``. The base case
  cannot reach the end of a SampleNTT, which takes 262 cycles, so this is not a trace from
  reset.
* Without ``m_accept_public``, and with the keystream cut to a free value in each copy, a
  ``bmc`` fails ``a_same_underflow`` at step 4. A draw right after reset accepts one chunk
  into one buffer and none into the other, and the next draw finds one buffer empty and
  sets the underflow flag in that copy only.

So ``o_rng_underflow`` depends on the entropy, as designed. The flag reports a dry residue
buffer, which dhk_rng_pkg sizes to be less likely than 2^-64 in a job, and the entropy is
independent of every key and ciphertext. A miter of the engine with its own entropy in
each copy therefore needs the same assumption on the underflow outcome.

The miters see a data dependence where nothing assumes it away. Each fails, or ends
undecided with induction failing on the assertion given, on a copy of its unit with one
control term made to depend on data. As above, these copies were run by hand outside
``make formal``:

* dhk_cbd, a message extraction that also needs ``i_bit[0]``: ``a_taken``, ``a_tokens``,
* dhk_mkeccak, ``lane_valid_r`` set only for a nonzero lane 0 of share 0: ``a_lane_valid``,
* dhk_decode, ``msg_valid_r`` set only with share 0 of the last bit: ``a_msg_valid``,
* dhk_pams, ``key_valid_r`` set only while share 0 of ``match_r`` is clear: ``a_key_valid``,
* dhk_poly, a command valid gated with one CBD share being zero: ``a_same_busy`` fails at
  step 3,
* dhk_xof, ``o_coef_valid`` gated with a nonzero coefficient: ``a_same_coef_valid`` fails
  at step 5.

The unit miters say nothing about the inputs that the engine gives each unit. That the
shared inputs of a unit are equal in two engines is the job of the join below.

The join
~~~~~~~~

dhk_top contains eleven units, the clock gates and fourteen glue modules. The glue sorts
into four kinds.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - glue
     - handshake outputs and what they depend on
   * - dhk_top_dma_route, dhk_top_lane_feed (three), dhk_top_job_op
     - Control only. Stream valids from the DMA destination, the dhk_dma valids, the
       sequencer commands and ``poly_out_valid``, and the DECAPS flag from the job opcode.
   * - dhk_top_word_split, dhk_top_keygen_words, dhk_top_ks_words, dhk_top_message_bits,
       dhk_top_pub_feed, dhk_top_key_select
     - Carry data, but every valid they drive is a function of commands, valids and their
       own counters. No data bit reaches a valid.
   * - dhk_top_key_hold, dhk_top_key_take, dhk_top_seed_mux, dhk_top_z_gather
     - Data only. Their selects and clears come from commands and ``mk_done``, and they
       drive no handshake.
   * - dhk_top_hash_check
     - ``o_valid`` is control, but ``o_equal`` compares the H(ek) words of an imported dk
       with the hash from dhk_xof, so it depends on the key. It feeds the sequencer and
       dhk_keyslot.

The inline logic of dhk_top is of the first kind (``ks_coef_valid``,
``ks_load_word_valid``, ``xof_word_valid``, ``decode_run``, ``pams_row``,
``o_kb_valid``), apart from the data selects ``ks_coef``, ``ks_load_word``, ``xof_word``
and ``pams_code``. The clock gates take their enables from the sequencer and dhk_host.

The argument runs over cycles. Take two engines with the same reset and port timing and
their own keys, ciphertexts and RAM contents, and suppose every handshake is equal in both
up to cycle t. Then in cycle t:

* the sequencer outputs, including ``o_unit_en``, are equal by ``seq_miter``, because its
  job, control and event inputs are,
* each unit sees the same gated clock, because its enable is equal, and while its gate is
  shut it holds its state in both copies. The gates are open during reset, so every unit
  sees the reset of its miter,
* the valids into dhk_cbd, dhk_mkeccak, dhk_decode and dhk_pams come from sequencer
  commands, ``mk_lane_valid``, ``poly_out_valid``, ``dma_mk_word_valid`` and glue of the
  first two kinds, so they are equal, and the unit miters make the unit outputs equal,
* the same holds for dhk_dma, dhk_keyslot, dhk_poly, dhk_xof and dhk_rng through their own
  miters, whose compared outputs include every output that dhk_top wires to a handshake,
* dhk_host sees only port inputs, descriptors, which are software commands and equal, and
  the outputs above, so its outputs are equal too.

None of the four units here has a path from an input to a compared output inside one
cycle, and dhk_top has no combinational loop, so the step can be taken in the order of the
combinational paths within a cycle. By induction every handshake between units is then
equal in every cycle, a function of the shared port inputs, the public data named below
and the outputs that the unit miters show equal.


Gaps
~~~~

* The H(ek) verdict of dhk_top_hash_check, the ek modulus verdict of dhk_dma
  (``ST_EK_MODULUS``) and the XOF_LIMIT verdict of dhk_xof depend on key data. They enter
  the argument as the named assumptions ``m_hash_public``, ``m_ek_modulus_public`` and
  ``m_limit_public``, and ``top_miter`` makes the first two as well.
* ``o_rng_underflow`` depends on the entropy (``m_accept_public``). With the same entropy
  in both engines it is equal, and with different entropy it can differ, with the chance
  that the buffer sizing sets.
* The dhk_dma miter holds memory to ``m_read_answered`` and ``m_write_answered``. The
  engine takes them from the memory on its AXI4 port, and ``top_miter`` does not hold its
  traffic to them.
* dhk_host has no miter of its own. The step above relies on every register that reaches
  its outputs being reset, as the house rules require. That is not proved, and
  ``top_miter`` covers dhk_host for its first four cycles only.
* The join is an argument on paper, made by reading dhk_top.sv and its glue. No proof
  checks it, and a change to the wiring must be read again. The unit miters prove the
  units as they are wired in the wrappers, not as instantiated in dhk_top.
* The list of handshake outputs was checked against the compared outputs of the unit
  miters by reading. A unit change that adds a handshake output must add it to its miter.

Simulation twins
----------------

Every checker and miter wrapper also holds its properties as concurrent SVA, and a
Verilator test drives it with random legal stimulus from C++. The miter wrappers take both
forms of each assertion, the assumptions of dhk_rng and dhk_xof, and the reset of the first
cycle under ``FORMAL`` from the macros of ``dv/formal/dhk_miter_rules.svh``. Each miter
harness gives each copy its own random data and compares the handshake outputs of both
copies again from C++. dhk_rng has no twin of its miter, because with its own entropy in
each copy the accept patterns differ within a few draws, so ``m_accept_public`` would
fail, and with equal entropy the test would show nothing that the copies do not already
share.

.. list-table::
   :header-rows: 1
   :widths: 18 24 58

   * - test
     - checker
     - stimulus
   * - ``host_sva``
     - dhk_host_check
     - register writes, fetches, records and jobs with random delays, aborts, soft
       resets, rare read and write errors, resets under traffic. The harness also checks
       that records leave in descriptor order.
   * - ``host_abort_sva``
     - dhk_host_check
     - as ``host_sva`` with the abort assertions on
   * - ``dma_sva``
     - dhk_dma_check
     - LOAD, WRITE, STORE_K and ABORT, descriptor and record requests, ring hold, random
       stalls on every channel, rare error responses, resets under traffic
   * - ``fifo_sva``
     - dhk_fifo_check
     - fill, drain and mixed phases on a three-entry FIFO, checked against a C++ queue
   * - ``keyslot_sva``
     - dhk_keyslot_check
     - OPEN, COMMIT, DISCARD, ZEROIZE and key-bus offers with random ready and timeout,
       aborts with zeroize masks, stops
   * - ``lib_sva``
     - dhk_sync_check, dhk_ram_check
     - random levels and RAM traffic, checked against a C++ memory
   * - ``miter_sva``
     - the dhk_cbd, dhk_mkeccak, dhk_decode and dhk_pams miters
     - legal commands and fresh random data in each copy every cycle, now and then a
       command for a busy unit (dropped) or the unit's clear. Its run of 400,000 cycles
       in ``make test`` finishes 291 samplings and 308 messages in dhk_cbd, 129 G, 86 J,
       140 PRF and 221 CLEAR in dhk_mkeccak, 948 messages in dhk_decode and 978 selections
       in dhk_pams, and the four units drop 69, 70, 28 and 247 commands.
   * - ``dma_miter_sva``
     - dhk_dma_miter
     - LOAD, WRITE, STORE_K, STREAM, PACK and ABORT, ring requests, one in-order memory
       with random stalls and rare error responses, own read data, keys, coefficients and
       words per copy. FMT_DECODE_CHECK streams only where the buffer model decides the
       verdict (see below).
   * - ``keyslot_miter_sva``
     - dhk_keyslot_miter
     - IMPORT with full dk streams and one hash verdict shared by both copies, OPEN,
       COMMIT, DISCARD, ZEROIZE, every read, key-bus offers, aborts, stops in mid-stream
       with the stream running on and a DISCARD after them, own dk data, residues,
       refresh bits and keys per copy
   * - ``poly_miter_sva``
     - dhk_poly_miter
     - every command after a CLEAR of each slot, commands for a busy channel (dropped)
       and POLY_CLEAR while busy, every stream valid held high, own canonical
       coefficients per copy
   * - ``xof_miter_sva``
     - dhk_xof_miter
     - RHO, SAMPLE (with and without a drain), DRAIN and HASH of all three ek lengths,
       own rho and ek words per copy

The twin of the dhk_dma miter has to keep ``m_ek_modulus_public``, which is a rule on
the buffer contents rather than on a port. Every LOAD reads one of three kinds of data,
chosen once for both copies:

* free data,
* low data, with every bit at a position of 3 mod 4 clear,
* flagged data, with bits 0 to 23 of every beat set.

The top bit of every 12-bit field of a stream sits at a position of 3 mod 4, so a field
whose top bit lies in a low word is below q in both copies, and a stream that reads the
first 24 bits of a flagged word meets a field of 0xFFF in both. A word written by an
FMT_ENCODE PACK holds values below q when a stream reads it at the phase it was packed at
(first words equal mod 3). The harness keeps the kind of every buffer word through LOAD,
PACK, the scrub of a secret stream, ABORT and the reset wipe, and a word that a cut
command may have written becomes free. It starts an FMT_DECODE_CHECK stream only at a
first word where these kinds decide the verdict for both copies, and sends any other
checked stream as FMT_DECODE_REDUCE. It checks ``o_status`` of every checked stream
against that verdict, and a run must check more than ten streams of each verdict.

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - ``dma_miter_sva`` seeds
     - result
     - checked streams per run
   * - 3907 (``seeds.txt``)
     - pass
     - 47 OK, 25 EK_MODULUS, 72 sent as FMT_DECODE_REDUCE
   * - 1 to 400, one run each
     - pass
     - at least 26 OK and 16 EK_MODULUS, on average 44 OK, 37 EK_MODULUS and 54 sent as
       FMT_DECODE_REDUCE

A run takes about 1.5 s. A stream over free data, or over data packed in another format,
never runs as FMT_DECODE_CHECK in this test, because nothing makes its verdict equal in
the two copies. The verdict itself is checked against the reference model on ek vectors by
the ``dma`` unit test.

No planted fault was run against ``miter_sva``. The assertions inside the unit RTL are
not part of the formal runs, because the units are read with ``SYNTHESIS`` defined, but
they run in these tests and in every unit and top-level test.

What is not proved
------------------

* The ``wipe`` task runs without STREAM and PACK, as the other dhk_dma tasks do, so the
  scrub of a secret stream, which moves ``secret_low_r``, is checked in simulation and by
  the miter only. It also takes the written word from ``load_addr_r``, so a beat written
  to the wrong word is left to the unit test, and a beat past the end of its part to the
  assertion ``a_load_in_buffer`` in simulation.
* dhk_dma is bounded at 11 cycles, so it says nothing about later bursts. Eight reads
  are first in flight at step 11, so a ninth read beyond the limit is outside the bound
  and the read and write limits rest on ``dma_sva``. STREAM and PACK are left out of the
  environment. The checker also holds induction invariants (``a_read_track``,
  ``a_write_track``, ``a_ring_track``, ``a_job_track``: model and unit hold the same
  bursts, buffer beats owed equal feed words left). They hold in ``dma_sva``, but
  induction over them does not close within the time-out, so the bounded run removes them
  with ``chformal``.
* The bound on zeroize covers one region once it has started. The time from a request to
  the start, which waits for busy stores, and the full sweep of five regions are not
  proved.
* dhk_keyslot loads (IMPORT and FILL streams), the hash check and the store contents are
  not covered, because the store macros are replaced by free data. The sweep is longer
  than the proof depth, so no keyslot cover trace reaches a command.
* dhk_host progress (an abort or soft reset finishes once the sequencer answers) is not
  proved, nor is the register read path or the interrupt.
* The 64 x 64 register-file path of dhk_ram_1r1w and the macro paths of dhk_ram_1p are not
  proved, because the macro models are black boxes to Yosys.
* The data written to memory by WRITE and STORE_K and the buffer contents after LOAD are
  checked by the unit test of dhk_dma, not here.

Mutant equivalence proofs
-------------------------

A surviving mutant can be proved equivalent to the unit it came from instead of being
waived. Its waiver column then reads ``eqy: dv/mutants/equiv/<id>.eqy``, and ``make
mutants`` runs that proof through ``dv/mutants/equiv/prove.sh`` every time the row
survives. The row counts as proved equivalent only if eqy reports PASS in the same run.
A failed or undecided proof leaves it a survivor, which fails the target.

``prove.sh`` copies ``rtl``, applies the row the same way ``run_mutants.sh`` does, and
writes two file lists from the unit's own list, ``gold.f`` for the repository sources and
``gate.f`` for the mutated copy. The configurations share one setup:

* Both sides are read with ``read_slang --keep-hierarchy``, and every module other than the
  unit top is made a black box. The boxed modules come from unchanged files on both sides,
  so their outputs are equal whenever their inputs are, and eqy proves the inputs as
  ordinary match points. This keeps dhk_cbd at 133 partitions.
* The mutated register is left unmatched, so every partition that reads it holds both
  copies of it and is proved sequentially.
* The registers that keep the mutated one from being read are amended into the partitions
  that consume them. Those partitions then see the registers leave reset instead of taking
  free values, which is what makes the first cycle after reset safe.
* Every partition is proved with ``abc pdr``, which is unbounded. k-induction with smtbmc
  at depth 10 leaves the sequential partitions undecided.

Reset is an ordinary input. Registers start as X on the gold side, and an output is
compared only where the gold value is defined, so a datapath register without reset is
compared from its first write. Run by hand against a real fault in the same register
(``cmd_accept ? 1'b1 : ...`` in the next-state expression), the M24 configuration reports
seven partitions not equivalent.

.. list-table::
   :header-rows: 1
   :widths: 8 30 40 22

   * - row
     - mutant
     - amended signals
     - result
   * - M24
     - dhk_cbd, ``phase_r`` reset value 1
     - ``run_r`` (``o_busy``), ``extract``
     - pass, 133 partitions, about 2 minutes on two cores
   * - M18
     - dhk_xof, ``block_last_r`` reset value 1
     - ``phase_r``
     - not proved, keeps its written waiver
   * - M17
     - dhk_mkeccak, ``insert_r`` reset value 1
     - ``phase_r``
     - not proved, keeps its written waiver

M17 and M18 keep their written waivers, because their proofs do not fit the time of
``make mutants``. In runs by hand with the same setup, eqy spends more than three minutes
on partitioning dhk_mkeccak alone, with its three-share state, and produces over 2,000
partitions. For M18 it splits dhk_xof into 160 partitions, many of which carry a copy of
the Keccak round, and does not finish in 15 minutes. Only the M24 configuration is kept in
``dv/mutants/equiv``.
