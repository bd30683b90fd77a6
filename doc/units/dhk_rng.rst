dhk_rng
=======

Design
------

dhk_rng turns entropy-source words into all of the engine's masking randomness. Two
Trivium instances (dhk_trivium) each produce up to 384 keystream bits a cycle as six
unrolled blocks of 64 rounds. Every feedback tap is at least 66 rounds away from its
source, so one block has the logic depth of a single round and six blocks chain within
the cycle. Key bit i is K_(i+1), IV bit i is IV_(i+1) and stream bit i of an instance is
z_(t+i), as in the eSTREAM specification and dhk::Trivium.

Both instances are seeded at the start of every job by RNG_RESEED. This is the only
reseed. The 1,152 warm-up rounds take three cycles at the full unrolled rate, and both
residue buffers are then filled before the command completes.

In each cycle the sequencer's allocation (rand_alloc_t) names the consumer registers to
reload. They take consecutive keystream bits in a fixed order:

#. dhk_mkeccak (600 bits)
#. dhk_pams (117)
#. dhk_decode (114)
#. dhk_cbd (RAND_W_CBD, 12)
#. dhk_keyslot (RAND_W_KEYSLOT, 64)
#. residue sampler chunks (48), whenever residues is not zero
#. CBD sampler chunks (144), in the cycle of a CBD draw and in the cycle after it

Bits 0 to 383 of the packed stream come from instance A and bits 384 to 767 from
instance B. With T the total allocated width, A advances ceil(min(T, 384) / 64) blocks and
B advances ceil(max(T - 384, 0) / 64) blocks. An allocation of zero advances neither
instance (except in the cycle after a CBD draw, which takes its second set of chunks), and
every consumer register, residue lane and buffer keep their values.
A register is loaded in the cycle after its allocation and drives its consumer directly,
so each register bit feeds exactly one consumer input bit.

The unit is split into modules that are laid out one at a time (see the physical notes):

=================  ================  =======================================================
Module             Instances         Contents
=================  ================  =======================================================
dhk_trivium        u_trivium_a,      State of one instance and its six unrolled blocks
                   u_trivium_b
dhk_rng_consumer   u_consumer        The five consumer registers and their steering
dhk_rng_residue    u_residue         Residue sampler, its buffer and the residue lanes
dhk_rng_cbd        u_cbd             CBD residue sampler with its chunk stage, buffer and
                                     output block
dhk_rng            (top)             Commands, entropy port, reseed and seed shares,
                                     allocation, block counts and both chunk buses
=================  ================  =======================================================

A bus that follows some consumer registers can start at only a few offsets, one for each
set of the flags ahead of it (2 for dhk_pams, 32 for the residue chunks). Such a bus is
selected among those fixed slices of the keystream (steer in dhk_rng_pkg) rather than
shifted by the summed offset, and the block counts of both instances are read from a
table of the seven draw flags. Both forms give the same value as the sums for every
allocation, which the assertions a_steer, a_chunk_offset and a_block_table check in
simulation. They keep the adders and the shifters off the paths from i_alloc, and they
take about 40,000 fewer cells. Only the CBD chunks, which are registered before use, are
still shifted by their offset (offset_cbd_chunks).

Ports
-----

=================  =====  ======================  ===========================================
Port               Dir    Type                    Description
=================  =====  ======================  ===========================================
i_clk              in     logic                   Clock
i_rst_n            in     logic                   Synchronous reset, active low
i_cmd_valid        in     logic                   Command strobe, taken while idle (RNG_CLEAR
                                                  in any state)
i_cmd              in     rng_cmd_t               Command
o_busy             out    logic                   A command is running
o_done             out    logic                   One-cycle pulse at the end of a command
o_fault            out    logic                   One-cycle pulse after a dropped command or a
                                                  refused draw (see Faults)
i_abort            in     logic                   Job stopping on a control request (level)
i_es_valid         in     logic                   Entropy word offered
o_es_ready         out    logic                   Word taken with valid high and error low
i_es_data          in     logic [31:0]            Entropy word
i_es_error         in     logic                   Entropy source error, same cycle as valid
o_es_failure       out    logic                   Set by an error while drawing
o_rng_underflow    out    logic                   Set when the residue buffer ran dry
i_alloc            in     rand_alloc_t            Allocation of this cycle
o_rand_mkeccak     out    logic [599:0]           Consumer registers
o_rand_pams        out    logic [116:0]
o_rand_decode      out    logic [113:0]
o_rand_cbd         out    logic [11:0]
o_rand_keyslot     out    logic [63:0]
o_res_valid        out    logic [2:0]             Residue lanes filled by the last draw
o_res              out    coef_t [2:0]            Residues below q, lane 0 first
o_res_cbd          out    coef_t [17:0]           Residues below q for dhk_cbd
o_seed_valid       out    logic                   One-cycle pulse when a secret seed is complete
o_seed             out    key_sh_t                Secret seed, share i in domain i
o_seed_second      out    key_sh_t                Second seed of a pair draw (z), share i in domain i
=================  =====  ======================  ===========================================

The allocation must be zero while o_busy is high or the unit is not seeded (see Seeded
state), and such a draw is refused and reported on o_fault. Its total width, with the CBD
chunks of the cycle, must not exceed 768 bits. The peak is the masked Keccak beside a CBD
draw (600 + 12 + 144 = 756 bits). In a CBD chunk cycle, dhk_pams, dhk_decode and the
three-lane residue sampler must not draw. These two rules are concurrent assertions (a_cap,
a_cbd_without_lanes), and a_one_consumer_per_bit checks that the consumer ranges are
disjoint and lie inside the generated blocks.

Commands
--------

==========  ==============================================================================
Command     Action
==========  ==============================================================================
RNG_RESEED  Takes 10 entropy words. Word w fills bits 32w to 32w + 31 of a 320-bit value
            whose fields are key A, IV A, key B and IV B (80 bits each, from bit 0). The
            instances load on the last word, warm up for 3 cycles and fill the residue
            buffers for 44 cycles. Clears both buffers, o_rng_underflow and
            o_es_failure.
RNG_SECRET  Takes 26 entropy words for one 256-bit seed (m): eight words of share 0,
            one discarded word, eight of share 1, one discarded, eight of share 2. Word j
            of a group is bits 32j to 32j + 31 of its share. Each word is written from the
            entropy bus straight into its domain's register. With pair set (KEYGEN) it
            takes 50 words for two seeds, and each group holds 16 words, share s of d
            (to o_seed) and then share s of z (to o_seed_second).
RNG_CLEAR   Zeroes the seed shares, the consumer registers, the residue lanes and
            o_res_cbd in one cycle, clears o_es_failure and the seeded flag, and ends
            a command under way (see Faults).
==========  ==============================================================================

The discarded words keep the entropy bus and its fan-out from carrying the last word of one
share and the first word of the next in consecutive transfers. The seeds stay on o_seed
and o_seed_second until the next RNG_SECRET or RNG_CLEAR.

The entropy port is synchronous to i_clk and has no synchronizer. i_es_error is read in
every cycle with o_es_ready high and i_abort low, with or without a word on offer. In such a
cycle no word is taken, and in the next cycle o_done and o_es_failure are high and
o_es_ready is low. A secret draw clears all three seed shares at the error. The assertion
a_es_error_ends_draw checks the next cycle.

i_abort comes from o_rng_abort of dhk_seq and is high while a job stops on an abort or a
soft reset. An RNG_RESEED or RNG_SECRET that sees i_abort ends in that cycle, and in the next
cycle o_done is high, o_es_failure is unchanged, o_es_ready is low, and the partial reseed
value and all seed shares are zero. o_es_ready takes the abort from a register (abort_r),
because the abort request already crosses dhk_host and dhk_seq within its cycle and would
leave no time for the entropy source. A word offered in the first cycle of an abort therefore
transfers and is dropped, and an error flag in that cycle is ignored. A command accepted
while i_abort is high never raises o_es_ready. The instances keep their state, but an aborted reseed leaves
the seeded flag clear, so a draw from that state would be refused. The sequencer stops at
the barrier after the wait, before any draw, and then issues RNG_CLEAR. Without this a
stalled entropy source would hold the aborted job until it delivered again. The assertion
a_abort_ends_draw checks the next cycle.

Seeded state
------------

The instances hold usable state only after an RNG_RESEED that has run to its done. After a
reset their state is zero, so the keystream would be all zero, and after an entropy error
or an abort in a reseed they still hold the state of the job before. A flag, seeded_r,
records this:

=======================================================  =========
Event                                                    seeded_r
=======================================================  =========
i_rst_n                                                  0
RNG_RESEED accepted                                      0
an entropy error (o_es_failure set), reseed or secret    0
RNG_CLEAR                                                0
last fill cycle of a reseed (the cycle before o_done)    1
=======================================================  =========

A reseed that ends on i_abort, an error or RNG_CLEAR therefore leaves the flag clear. While
it is clear, a draw (any nonzero field of i_alloc) loads no consumer register, pops and
fills neither residue buffer, takes no CBD chunks and advances neither instance, so every
consumer output keeps its value. The draw pulses o_fault in the next cycle, which dhk_seq
turns into FATAL. A draw in the cycle that accepts RNG_RESEED is still taken from the old
state when the flag is set.

RNG_CLEAR clears the flag too, because no program draws between its RNG_CLEAR and the next
completed reseed. Every job program (IMPORT, DECAPS, ENCAPS and KEYGEN) starts with
RNG_RESEED and waits on it before its first draw window, and ZEROIZE draws nothing. The
job programs issue RNG_CLEAR only as their closing step, which the IMPORT window meets with
an empty draw (a_no_keyslot_draw_after_clear in dhk_seq), and the clear and sweep programs
issue it after every draw window has ended, beside MK_CLEAR. The bit of dhk_mkeccak follows
its permutation, which has finished by then. The assertion a_no_load_unseeded checks that
nothing is loaded while the flag is clear, and a_seeded_by_reseed that only the fill sets
it.

Faults
------

o_fault is a registered pulse in the cycle after one of these events:

* A command other than RNG_CLEAR in a cycle with o_busy high. It is dropped, and the
  command under way runs on unchanged.
* A draw while the unit is busy or not seeded, as above.

RNG_CLEAR is accepted in every state and never raises o_fault. It ends a reseed in its
words, its warm-up or its fill and a secret draw, with o_done in the next cycle and o_busy
low (RNG_CLEAR_LATENCY, asserted by a_clear_latency). o_es_ready may be high in the cycle of
the clear, and a word taken then is discarded. The instances are not loaded from a partial
reseed, and both residue buffers are restarted by the next reseed. The assertions
a_fault_on_drop and a_fault_only_after_drop tie o_fault to the dropped command or the
refused draw of the cycle before.

Residue sampler
---------------

In every cycle with residues (d) of 1 to 3, the sampler takes n = 4 chunks of 12 bits.
Chunks below q are appended to a flop buffer in stream order, and the first d entries are
handed to the lanes in the next cycle. Pops come out of the buffer before the cycle's
chunks are pushed, and accepted chunks that find the buffer full are dropped. Four
chunks give 4 x 3329 / 4096 = 3.25 residues a cycle against at most 3 drawn. Five chunks
would need a smaller buffer but break the 768-bit cap when the masked Keccak runs with a
lane (600 + 117 + 60).

If the buffer holds fewer than d entries, the lanes get zero (still below q),
o_rng_underflow is set and the buffer restarts empty. The sampler never stalls. The
sequencer ends the job with RNG_UNDERFLOW.

We sized the buffer with the binomial formula of the prime-field masking paper
("Prime-Field Masking on Silicon", section 4.2.1, equation 2), which gives the chance
that at least x of y chunks are valid. Because the buffer is capped, a run-dry event at
cycle t means that, since the last cycle s at which the buffer was full, fewer than
d(t - s + 1) - D of the 4(t - s) chunks were valid. We apply the formula to every window
and take the union bound over all start cycles.

==========================================  =================================
Figure                                      Value
==========================================  =================================
Chunks a cycle (n)                          4
Largest residue rate (d)                    3 a cycle
Residue-drawing cycles assumed in one job   32,768 (all at d = 3)
Buffer depth (D)                            82 entries
Chance of running dry in one job            2^-65.0 (2^-64.0 with 81 entries)
Fill cycles after warm-up                   44
Chance that the buffer is not full after    2^-82.4
the fill
==========================================  =================================

The assumed stretch is longer than any whole job, so the figure covers all residue draws
of a job and not only the longest run. Lower rates only lower the chance, because the
buffer level with fewer pops is never below the level at d = 3.

CBD residue sampler
-------------------

dhk_cbd reads 18 residues for every coefficient it extracts, one coefficient every second
cycle. These come from a second sampler with its own chunk supply and flop buffer, so that
the three-lane sampler keeps its small draw.

When i_alloc.cbd_residues is set in cycle t, the sampler takes 12 chunks of 12 bits in
cycle t and another 12 in cycle t + 1, and o_res_cbd shows 18 fresh residues from cycle
t + 1 until the next CBD draw. This is the same rule as for the consumer registers. dhk_cbd
reads i_res in the two cycles after the phase-0 cycle in which the sequencer allocates
them, so an allocation in every phase-0 cycle gives every coefficient fresh residues in
each of its windows. Two CBD draws must be at least two cycles apart
(a_cbd_draw_spacing), because each one owns the chunks of the following cycle.

The path has two stages:

* In the chunk cycle the 12 chunks are cut from the keystream and registered.
* In the next cycle, chunks below q are ranked in stream order and written at the write
  pointer of a circular buffer of 108 entries. Accepted chunks that do not fit are dropped.

A draw reads the 18 entries at the read pointer before that cycle's write lands. The
buffer depth is six blocks of 18 and the read pointer moves by one block a draw, so each
output lane selects from six fixed entries and the pop does not search the buffer. If the
buffer holds fewer than 18 entries at a draw, o_res_cbd gets zeros (still below q),
o_rng_underflow is set, the buffer restarts empty and the chunks being written are
dropped. The sampler never stalls.

Each draw brings 24 chunks, or 24 x 3329 / 4096 = 19.5 residues against 18 taken. We sized
the buffer with the same binomial formula and union bound as the three-lane buffer, in
units of draws. Because a draw can use only the first half of the previous draw's chunks,
a run-dry event at draw t after the buffer was full at draw s means that fewer than
18(t - s + 1) - D of the 24(t - s) - 12 chunks were valid. The chunk supply follows the
draws, so gaps between CBD stretches do not change the figure, and we bound every CBD draw
of a job rather than only the longest stretch.

==========================================  =================================
Figure                                      Value
==========================================  =================================
Chunks a draw (n)                           24 (12 a cycle, 9.75 residues)
Residues a draw (d)                         18 (9 a cycle)
CBD draws assumed in one job                4,096 (ML-KEM-1024 needs 2,560)
Buffer depth (D)                            108 entries (6 blocks)
Chance of running dry in one job            2^-72.6 (2^-54.0 with 90 entries)
Fill cycles after warm-up                   18 (the first 18 of the 44)
Chance that the buffer is not full after    2^-83.3
the fill
==========================================  =================================

The CBD fill uses the first 18 of the 44 fill cycles, so its last chunks are written long
before RNG_RESEED completes, and a CBD draw may come in the first cycle after o_done.
Seven polynomials of 256 draws (ML-KEM-768) alone give 2^-73.8. Five blocks (90 entries)
fall short, so the depth is six blocks. The message conversion also takes 18 residues a
bit although it reads only the first six.

Bit counters
------------

Two 48-bit counters exist in simulation only (outside SYNTHESIS) and are read
hierarchically by the harness:

==============================  ================================================================
Signal                          Counts
==============================  ================================================================
dhk_rng.bits_loaded             Bits loaded into consumer registers and the chunks of both
                                samplers, including the fill
dhk_rng.bits_generated          Keystream bits produced by both instances after warm-up
==============================  ================================================================

Forced rejection
----------------

The product build has no switch for the underflow path, because an honest keystream
never runs the buffers dry. The rng_reject test marks the chunk buses stream_chunks and
stream_cbd_chunks forceable in a Verilator configuration file of its own
(dv/unit/rng_reject/reject.vlt). The bench sets every bit of both to one through the
generated __VforceEn and __VforceVal variables, so every chunk reads 0xFFF and both
samplers reject it, and clears the enables to release them.

Verification
------------

================  =======================================================================
Test              What it checks
================  =======================================================================
rng               Every consumer register, residue lane and o_res_cbd against dhk::Trivium
                  and the packing rule above, over four reseeds with 5,000 random
                  allocations each (CBD draws included). Nothing moves over 2,000 idle
                  cycles. Neither buffer runs dry over 200,000 cycles at three residues a
                  cycle beside the Keccak and a lane (lowest level 63 of 82), or over
                  100,000 CBD draws every second cycle beside the Keccak (lowest level
                  after a pop 78 of 108). Seed words land in share-group order. An
                  entropy error gives o_es_failure and clears the seed, and an error
                  shown with or without a word, in a reseed or a secret draw, ends the
                  command in the next cycle with o_es_ready low. RNG_CLEAR leaves the
                  seeds, the keyslot bits and the residues zero. A reset in the middle
                  of a reseed takes no word, and a reseed issued in the first cycle
                  after it gives the right keystream. The assertions fire on a CBD
                  draw beside dhk_pams, on CBD draws in consecutive cycles and on a
                  1,099-bit allocation, each after a reseed.
                  Named cases follow: flag_table (all 52 legal sets of the seven draw
                  flags, 58 allocations with the CBD chunks from a draw and from the
                  cycle after it), reseed_with_draw, reseed_stall (200-cycle gaps, words
                  offered in the warm-up and fill), reset_in_fill, held_while_busy,
                  clear_with_draw, cbd_tail_under_command, underflow_in_reseed_cycle and
                  abort_in_draw. unseeded_after_reset, unseeded_after_error (in a reseed
                  and in a secret draw), unseeded_after_abort (after 0, 5 and 9 reseed
                  words) and unseeded_after_clear draw each consumer, the residues and a
                  CBD draw with the flag clear. No output or counter moves, o_fault pulses
                  once a draw, and a good reseed then gives the model's stream without a
                  fault. command_slip drops RNG_SECRET and RNG_RESEED in the words, warm-up
                  and fill of a reseed and in a secret draw, with one pulse each and the
                  command under way unchanged. clear_while_busy ends a reseed in its
                  words, warm-up and fill, a secret draw and a pair draw with RNG_CLEAR.
rng_reject        With all chunks forced to 0xFFF, a full buffer gives RNG_UNDERFLOW on the 28th
                  draw of three, the lanes stay below q and the next reseed clears the flag.
                  The full CBD buffer gives RNG_UNDERFLOW on the seventh draw of 18, with
                  zeros on o_res_cbd and the buffer empty, and the next reseed clears it.
                  residue_dry_boundary draws exactly the two entries left without
                  running dry, then one from none. cbd_dry_boundary leaves 17 or 18
                  entries at the seventh CBD draw, which runs dry only with 17.
rng_cbd           dhk_rng and dhk_cbd wired together, with dhk_cbd taking i_rand and
                  i_res from o_rand_cbd and o_res_cbd and PRF lanes from the model. Three
                  polynomials (eta 2, 3, 2) and one message match dhk::sample_cbd and
                  Decompress_1. The random inputs of dhk_cbd change at every allocation
                  edge and at no other edge, the buffer does not run dry and o_fault stays
                  low.
================  =======================================================================

In the random-allocation part of rng, the instances generated 4,018,560 bits for
3,638,657 bits loaded (a ratio of 1.104).
