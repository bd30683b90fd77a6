dhk_xof
=======

Design
------

dhk_xof is the public Keccak engine. It holds one 1,600-bit state and applies one full
round of Keccak-f[1600] a cycle, so a permutation takes 24 cycles. It serves two jobs:

- SampleNTT (FIPS 203 section 4.2.2). SHAKE128(rho || j || i) is squeezed for a fixed
  five blocks (840 bytes) per polynomial, whatever rho is, so the time never depends on
  the acceptance pattern. The rejection sampler writes the accepted values into one of
  two output buffers, and the other buffer streams A-hat out at the same time.
- H(ek), SHA3-256 over an ek that arrives as a public 64-bit word stream, for all three
  ek lengths (100, 148 and 196 words).

The sampler reads the rate of a squeezed block in 28 steps of 48 bits, which gives four
12-bit candidates a step in FIPS 203 order. A candidate below q is accepted until 256
values have been taken, and later ones are dropped. Accepted values are packed four to a
64-bit buffer word (coefficient 4w + j in bits 12j to 12j + 11 of word w, bits 48 to 63
zero). At most three values are left over after a word is written, so one write a cycle
keeps up with four candidates a cycle. A block costs 24 round cycles and 28 parse cycles.

Each output buffer is a dhk_ram_1r1w #(64, 64), which maps to fakeregfile_64x64. The
sequencer alternates them. SAMPLE fills the buffer named in the command and, with drain
set, streams the other one at the same time. An assertion checks that the buffer being
written is never the one being read.

The unit also keeps rho (256 bits) for SampleNTT. It is loaded by RHO, and HASH takes the
last four words of ek as rho, so encapsulation needs no separate RHO.

Ports
-----

======================  =====  ==============  ===========================================
Port                    Dir    Type            Description
======================  =====  ==============  ===========================================
i_clk                   in     logic           Clock
i_rst_n                 in     logic           Synchronous reset, active low
i_cmd_valid             in     logic           Command strobe, one cycle
i_cmd                   in     xof_cmd_t       Command, read in the i_cmd_valid cycle
o_busy                  out    logic           A command is running
o_done                  out    logic           Last cycle of a command
o_fault                 out    logic           One-cycle pulse after a command dropped
                                               while busy
i_word_valid            in     logic           Public word stream (rho or ek)
i_word                  in     word64_t        Byte b of the stream word in bits 8b + 7 : 8b
o_coef_valid            out    logic           A-hat stream, one coefficient a cycle
o_coef                  out    coef_t
o_hash_valid            out    logic           H(ek) is on o_hash, in the o_done cycle
o_hash                  out    logic [255:0]   H(ek), byte b in bits 8b + 7 : 8b
o_limit                 out    logic           XOF_LIMIT, held until the next RHO or HASH
======================  =====  ==============  ===========================================

Commands
--------

The command types are in rtl/xof/dhk_xof_pkg.sv. xof_cmd_t is a packed struct of 11
bits, most significant field first.

==========  ======  ================================================================
Field       Bits    Meaning
==========  ======  ================================================================
op          10:8    xof_op_e
pset        7:6     HASH: parameter set, which gives the ek length
row         5:4     SAMPLE: i, the last byte absorbed
column      3:2     SAMPLE: j, the byte after rho
buffer      1       SAMPLE: buffer filled. DRAIN: buffer streamed
drain       0       SAMPLE: stream the other buffer at the same time
==========  ======  ================================================================

==============  ==  =====================================================  ==========
op              #   Function                                               Latency L
==============  ==  =====================================================  ==========
XOF_RHO         1   rho = the next four stream words                       see below
XOF_SAMPLE      2   buffer = A-hat[row][column], five blocks of SHAKE128   262
XOF_DRAIN       3   Stream buffer on o_coef                                258
XOF_HASH        4   o_hash = SHA3-256 of ek                                see below
XOF_CLEAR       5   Stop the command under way, accepted in any phase      1
==============  ==  =====================================================  ==========

The latency L is counted from the i_cmd_valid cycle (cycle 0). o_done is high in cycle
L, o_busy is high in cycles 1 to L - 1, and the next command may be issued in cycle L or
later. A command other than XOF_CLEAR issued while o_busy is high is dropped and reported
(see Faults and clear).

Issuing SAMPLE with drain set every 262 cycles keeps the A-hat stream going, with six
idle cycles between polynomials. The last polynomial of a matrix is streamed by DRAIN.

Timing
------

All cycle numbers count from the i_cmd_valid cycle.

============================================  ==============================================
Event                                         Cycle
============================================  ==============================================
Coefficient c on o_coef (SAMPLE or DRAIN)     3 + c, for c = 0 to 255
Block k of SAMPLE squeezed (k = 0 to 4)       Rounds in 52 k + 1 to 52 k + 24
Last buffer write of SAMPLE                   261
o_limit updated                               262
============================================  ==============================================

RHO and HASH take their words when i_word_valid is high, from cycle 1 on. RHO ends one
cycle after its fourth word.

HASH gathers each 17-word block in a block buffer while the previous block permutes. A
block is absorbed in the cycle after its last word, or 24 cycles after the absorb of the
previous block if that is later, and the absorb cycle is also the first round. The
source must keep two rules, which are asserted:

- at most one word a cycle, exactly ek_bytes / 8 words in all,
- the first word of a block comes at least 24 cycles after the first word of the
  previous block.

With these rules no word ever meets a full block buffer. o_hash_valid and o_done come
24 cycles after the absorb of the last block. When the words come at fixed times, as
from the keyslot public store, the latency is fixed too. dhk_dma can stream ek at its
own pace during the load phase as long as it keeps the block spacing.

XOF_LIMIT
---------

If the five blocks give fewer than 256 accepted values, o_limit is set in cycle 262 of
SAMPLE and held until the next RHO or HASH command or reset, and the sequencer ends the
job with XOF_LIMIT. The buffer then holds the values that were found, and the words after
them are stale. The chance is below 2^-250 per polynomial, so no honest rho reaches it.

The sequencer takes o_limit on its rising edge, so the flag must be low when a job
starts to sample. Both commands that load rho clear it. KEYGEN and DECAPS issue RHO
before their first SAMPLE, and ENCAPS issues HASH, which takes rho from ek. IMPORT uses
HASH alone. Clearing on RHO only left the flag of one job up through any later ENCAPS
and IMPORT, and a short polynomial in such an ENCAPS went unreported. The HASH of KEYGEN
comes after its last SAMPLE, when a rise has already been taken, so clearing there loses
nothing. a_limit_cleared_by_load checks that the flag falls only on these commands.

We test the path by forcing candidates instead. The xof_limit build marks the candidate
register cand_r forceable in a Verilator configuration file of its own
(dv/unit/xof_limit/limit.vlt), and the bench forces high bits of each of the four lanes to
one (0x800, 0x900 or 0xC00, chosen per lane and polynomial, which accept 62.5, 50.1 and
25.1 percent of candidates). On its registered seed in ``make test`` 16 of the 32
polynomials of the xof_limit test come out short, as the test prints. The bench applies the same masks to
the model's SHAKE128 output and checks o_limit and the written coefficients against that
count.

Faults and clear
----------------

A command other than XOF_CLEAR in a cycle with o_busy high is dropped. The command under
way ends at its usual cycle with its usual result, and o_fault pulses in the next cycle
(a_fault_on_slip, a_fault_only_after_slip). The words of a dropped RHO or HASH can still
arrive from dhk_dma. Words are taken only in the phases of a RHO or HASH under way, so
during a SAMPLE or DRAIN they change neither rho nor the word counters, and a_word_expected
allows them until the next command is accepted.

XOF_CLEAR is taken in any phase and never raises o_fault. It stops a RHO, SAMPLE, DRAIN or
HASH at once, and in the next cycle (XOF_CLEAR_LATENCY in dhk_xof_pkg) the unit is idle:

* o_busy, o_done and o_hash_valid are low, and no o_done follows,
* the drain and its read pipeline are stopped, so no coefficient leaves after the clear,
* the candidate pipeline, the accepted count, the staging level and the write address are
  zero, so no buffer word is written after the clear,
* the word counters and the block buffer are cleared, so a HASH or RHO that was waiting
  takes no further word.

The state, rho and the output buffers keep what they held, since all of it is public. A
buffer that a stopped SAMPLE was filling holds a partial polynomial until the next SAMPLE
into it. o_limit keeps its value, because the flag of a job that is stopping has already
been taken on its rise, and the flag is not set by a SAMPLE stopped in its last cycle. No
word may reach the unit after the clear. The clear program ends dhk_dma first, so none
does. a_clear_latency checks the cycle after the clear.

Reset
-----

i_rst_n clears the command state, the word counters, the sampler counts, the drain state
and o_limit. The state, rho, the block buffer and the output buffers are public and are
not reset.

Verification
------------

The xof test (dv/unit/xof) runs from random initial state with assertions on:

- SampleNTT of every (i, j) with i, j below k for six random rho (k = 4, 3, 4, 3, 4, 3)
  against the model's sample_ntt, in row order, with the drain of each polynomial
  overlapped with the sampling of the next and the buffers alternating,
- every coefficient at its fixed cycle, and the latency of every command,
- commands issued in the o_done cycle of the previous one,
- H(ek) against sha3_256 for every ek length, twice with random word gaps and once with
  full-rate blocks 24 cycles apart, with the latency computed from the absorb rule,
- SampleNTT after HASH with rho taken from the end of ek,
- reset in the middle of SAMPLE and of HASH, each followed by a command in the first
  cycle after reset,
- command_slip: RHO, SAMPLE, DRAIN and HASH issued 1, 100 and 261 cycles into a SAMPLE
  with drain set, the RHO and HASH followed by their words (4, and 100 with block gaps),
  and SAMPLE into a DRAIN and into a HASH of each length. Each gives one
  o_fault pulse, the command under way keeps its latency and values, and both buffers,
  rho and the sponge are unchanged, as the drains and a later SAMPLE show,
- clear_while_busy: XOF_CLEAR 1, 2, 30 and 200 cycles into RHO, SAMPLE, DRAIN and HASH.
  The unit is idle in the next cycle with no done, no coefficient and no fault over 300
  cycles, and a RHO, SAMPLE and DRAIN after it give the model's A-hat. A clear from idle
  raises nothing.

The xof_miter_sva test issues random commands into the two-copy miter, with commands
dropped while busy and XOF_CLEAR at random cycles, and checks that o_fault agrees between
the copies and pulses once for every dropped command.

The xof_limit test (dv/unit/xof_limit) runs the same bench with forced candidates and
checks o_limit and the written coefficients for 32 random rho. After every short
polynomial it runs a HASH and a full SAMPLE, and o_limit must then be low.

At the top level, top_entropy_errors forces the candidates inside KEYGEN, ENCAPS and
DECAPS. Its case xof_limit_held-encaps768 runs two forced ENCAPS back to back, then an
IMPORT and a third forced ENCAPS, and every forced job must end with XOF_LIMIT.
