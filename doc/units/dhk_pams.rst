dhk_pams
========

Design
------

dhk_pams checks the re-encrypted ciphertext against the received one without unmasking
it. The coefficients of u' and then v' stream in as three arithmetic shares mod q,
one a cycle, each with the public code c of the same coefficient. A comparison lane
(dhk_lane_core) turns each coefficient into a Boolean-shared bit that is one exactly
when Compress_d(x) = c. These bits are ANDed into a masked match flag, and at the end
the flag selects K' or the implicit-rejection key K-bar, bit by bit, with HPC2 gadgets.
Nothing is unmasked and every latency is fixed.

The lane core is shared with dhk_decode. It has three parts:

* Switching (dhk_lane_core). Each share x_i is switched on its own to
  y_i = floor(x_i 2^14 / q) by a constant multiply and a shift.
* Anchoring (dhk_lane_core). A public anchor A and threshold W are computed from c and d
  in a pipeline of their own, and A is subtracted from y_0 only.
* Masked comparison (dhk_lane_compare). A carry-save stage, a ripple adder mod 2^14 and a
  comparator decide (Y - A) mod 2^14 < W, where Y = y_0 + y_1 + y_2 mod 2^14. All of it is
  built from dhk_hpc2_and.

Switching
---------

The constant is SWITCH_MUL = 82,570,715 with a shift of 24. (x SWITCH_MUL) >> 24 equals
floor(x 2^14 / q) for every x below 4,200, and that range covers both the shares and the
interval bounds used for c = 0. The ``stages`` proof of the formal notes checks the switched
shares and the bounds built on them against their formulas. The constant is split at
bit 13 into 10,079 and 3,547, so the first stage holds two products no wider than
12 x 14 and the second stage holds one 40-bit add.

Since the x_i sum to x + t q with t in {0, 1, 2}, the y_i sum to x 2^14 / q + t 2^14 minus
the three dropped fractions. Taken mod 2^14,

  Y = x 2^14 / q - e,   e in [0, 3),

so Y is one of F(x) - 2, F(x) - 1 and F(x), with F(x) = floor(x 2^14 / q), mod 2^14. All
three occur. With r_i = x_i 2^14 mod q, e is (r_0 + r_1 + r_2 - r) / q, and any split of
r + e q into three residues can be reached.

Anchor and threshold
--------------------

Compress_d(x) rounds x 2^d / q, and q is odd, so there are no ties. The accepted x for a
code c are the integers from lo to hi with

  lo = floor((2c - 1) q / 2^(d+1)) + 1
  hi = floor((2c + 1) q / 2^(d+1))

A code of zero has lo below zero, so the interval wraps. We handle c = 0 as c = 2^d, which
gives an interval from just below q to just above it. F(x + q) = F(x) + 2^14, so the wrap
falls out of the arithmetic mod 2^14 and needs no case of its own.

Adjacent x differ by 2^14 / q (about 4.92) in F, so F(x + 1) - 2 is at least F(x) + 2. The
Y values of accepted x therefore fill [F(lo) - 2, F(hi)], and those of every other x lie
outside it: x = hi + 1 gives at least F(hi) + 2, and x = lo - 1 gives at most F(lo) - 4.
The lane uses

  A = F(lo) - 2 mod 2^14
  W = F(hi) - F(lo) + 3

and accepts when (Y - A) mod 2^14 < W. A code of 2^d or more gets W = 0, so it never
matches. W is at most 8,192 (d = 1, c = 0) and fits in 14 bits. The -2 of A is folded into
the wide add of F(lo), and W is formed one stage later as F(hi) - A + 1.

We checked the rule for every d in {1, 4, 5, 10, 11}, every code and every x with each of
the three errors. The formal proofs and the unit tests below check the RTL.

Masked comparison
-----------------

The operands y_0 - A, y_1 and y_2 sit in domains 0, 1 and 2. Each is a Boolean sharing of
itself with zeros in the other two domains, so the three vectors are a valid input to a
masked three-operand adder as they stand. No conversion gadget is needed.

* Carry-save stage, 13 gadgets. The sum vector S is the bitwise XOR of the three operands,
  which is the three shares (y_0 - A, y_1, y_2) with no logic at all. The carry of bit k
  is maj(a, b, c) = ((a ^ b) & (b ^ c)) ^ b with b = y_1, one gadget for bits 0 to 12. The
  carry out of bit 13 is dropped.
* Ripple adder mod 2^14, 12 gadgets. S + C is formed with C_0 = 0, so bit 0 has no carry
  and bits 1 to 12 each need one majority gadget.
* Comparator, 13 gadgets. Z < W is the inverse of the carry out of Z + ~W + 1. With W
  public, bit 0 needs no gadget (the carry is a public select between one and z_0), and
  bits 1 to 13 need one majority each. ~W enters share 0 only.

Bit k joins both carry chains 2(k - 1) cycles after the carry-save outputs, so the
comparator runs one gadget step behind the adder and the two chains overlap. The
propagate, carry and threshold bits wait in per-bit delay lines (dhk_lane_delay), and
every delay register holds one domain.

Gadgets and fresh bits
----------------------

+---------------------------+---------+------------+
| stage                     | gadgets | fresh bits |
+===========================+=========+============+
| carry-save stage          | 13      | 39         |
+---------------------------+---------+------------+
| ripple adder              | 12      | 36         |
+---------------------------+---------+------------+
| comparator                | 13      | 39         |
+---------------------------+---------+------------+
| lane total (dhk_decode)   | 38      | 114        |
+---------------------------+---------+------------+
| match flag                | 1       | 3          |
+---------------------------+---------+------------+
| dhk_pams per coefficient  | 39      | 117        |
+---------------------------+---------+------------+

A Yosys count of dhk_hpc2_and instances after hierarchy gives 39 for dhk_pams and 38 for
dhk_decode. Random bit 3g to 3g + 2 of i_rand feeds gadget g of the lane, and bits 114 to
116 feed the flag gadget, so every bit drives exactly one gadget.

Held draws
----------

dhk_rng holds i_rand between draws. Each gadget registers b_j ^ r_ij in domain i in every
cycle, so two rules apply to every gadget of the lane and to the flag gadget:

* A held draw must not meet an operand change. Otherwise the blinded register steps from
  b_j ^ r to b_j' ^ r under the same r and, under a transition model, shows b_j ^ b_j' in
  domain i.
* A fresh-bit input forced to zero must not meet a nonzero b operand, because the blinded
  register would then hold b_j itself.

The lane forces the operands and the fresh bits of each gadget to zero together outside
the cycles in which the gadget holds a coefficient. The gadgets are grouped in steps.
Step 0 is the carry-save stage, and step k (1 to 13) holds the adder and comparator
gadgets of bit k. Step k holds a coefficient LANE_DRAW_FIRST + 2k cycles after i_valid
(5 to 31, LANE_DRAW_LAST), and its gate is the valid-pipeline register of that depth
(i_step_valid of dhk_lane_compare). While the bank is lent out for the key selection
(i_ext_en), the ext operands and the fresh bits pass. The flag gadget is gated in the same
way by its own run cycles (a lane result or the fold).

The valid pipeline of the lane core has two control ports for its owner. i_clear empties
it, the coefficient of the clear cycle included, so every step closes at once with its
operands and fresh bits zero together. o_busy is high while it holds a coefficient.
dhk_pams and dhk_decode drive i_clear with their clear command and read o_busy to refuse
BEGIN and START while the lane is not empty. a_clear_empties checks the first, and the lane
latency assertion is cut off by a clear.

The fresh bits must then be drawn in every cycle in which a gated gadget runs, and the
microcode does so:

+-----------+----------------------------------------------------------------+-------------+
| unit      | draw window                                                    | draws       |
+===========+================================================================+=============+
| dhk_pams  | every cycle of a row, from the first coefficient to two cycles | 292 a row   |
|           | after the last result enters the flag gadget                   |             |
+-----------+----------------------------------------------------------------+-------------+
| dhk_pams  | SELECT to o_key_valid (fold and key chunks)                    | 47          |
+-----------+----------------------------------------------------------------+-------------+
| dhk_decode| LANE_DRAW_FIRST after the first coefficient to LANE_DRAW_LAST  | 282         |
|           | after the last                                                 |             |
+-----------+----------------------------------------------------------------+-------------+

Assertions at the end of dhk_lane_core (every lane gadget) and of dhk_pams (the flag
gadget) check both rules. A draw counts as held when the whole of i_rand equals its value
of the previous cycle, which a fresh draw does with probability 2^-114. a_held_draw_operand
requires that a held draw with a nonzero fresh-bit input meets unchanged operands, and
a_zero_draw_operand requires a zero b operand under a forced zero. A forced zero is told
from a random one where the gadget's own bits of i_rand are nonzero or where i_rand is zero
as a whole (before the first draw after reset).

Match flag
----------

The flag gadget takes its own output back as one operand. Its latency is two, so it
carries two partial flags. It runs only in a cycle with a lane result or the fold, and a
partial flag that leaves the gadget in a cycle without a lane result waits in one of two
registers (part_r). A lane result that finds no partial flag leaving the gadget takes the
one that has waited longest. BEGIN loads a public one into both registers. Two cycles
after SELECT plus the lane latency, the last result has entered the gadget, and the fold
ANDs the waiting partial flag with the other one, which is leaving the gadget or waiting
too. The gadget output two cycles later is the match bit.

Key selection
-------------

K = K-bar ^ (match & (K' ^ K-bar)). The 38 lane gadgets are free once the lane is empty,
so the selection borrows them through a bypass on their operands (i_ext_en). A chunk of
38 bits is issued each cycle, seven cycles for 256 bits. K-bar is XORed in per domain when
the gadget outputs arrive, and the result is written into the key register.

Ports
-----

+--------------+-----+-------------+-----------------------------------------------------+
| port         | dir | type        | use                                                 |
+==============+=====+=============+=====================================================+
| i_clk        | in  | logic       | clock                                               |
+--------------+-----+-------------+-----------------------------------------------------+
| i_rst_n      | in  | logic       | synchronous reset, active low                       |
+--------------+-----+-------------+-----------------------------------------------------+
| i_cmd_valid  | in  | logic       | command strobe                                      |
+--------------+-----+-------------+-----------------------------------------------------+
| i_cmd        | in  | pams_cmd_t  | op and width d                                      |
+--------------+-----+-------------+-----------------------------------------------------+
| o_fault      | out | logic       | one-cycle pulse in the cycle after a dropped        |
|              |     |             | command                                             |
+--------------+-----+-------------+-----------------------------------------------------+
| o_busy       | out | logic       | a row result is in the lane or the selection runs,  |
|              |     |             | checked by dhk_seq at the end of each window        |
+--------------+-----+-------------+-----------------------------------------------------+
| i_coef_valid | in  | logic       | a coefficient of u' or v' this cycle                |
+--------------+-----+-------------+-----------------------------------------------------+
| i_coef       | in  | coef_sh_t   | three shares, each below q                          |
+--------------+-----+-------------+-----------------------------------------------------+
| i_code       | in  | code_t      | public c of the same coefficient                    |
+--------------+-----+-------------+-----------------------------------------------------+
| i_rand       | in  | 117 bits    | fresh bits, drawn in every cycle in which a gadget  |
|              |     |             | holds a coefficient, the fold or a key chunk        |
+--------------+-----+-------------+-----------------------------------------------------+
| i_key_prime  | in  | key_sh_t    | K', held from SELECT until o_key_valid              |
+--------------+-----+-------------+-----------------------------------------------------+
| i_key_bar    | in  | key_sh_t    | K-bar, held from SELECT until o_key_valid           |
+--------------+-----+-------------+-----------------------------------------------------+
| o_key_valid  | out | logic       | one-cycle pulse, PAMS_SELECT_LATENCY after SELECT   |
+--------------+-----+-------------+-----------------------------------------------------+
| o_key        | out | key_sh_t    | selected key, held until CLEAR or the next SELECT   |
+--------------+-----+-------------+-----------------------------------------------------+

Commands
--------

+----------------+---------------------------------------------------------------------+
| op             | action                                                              |
+================+=====================================================================+
| PAMS_OP_BEGIN  | Restart the match flag and set d (du) for the coefficients that     |
|                | follow. Issued before the first coefficient.                        |
+----------------+---------------------------------------------------------------------+
| PAMS_OP_WIDTH  | Set d (dv). It applies from the next cycle, so it may share a cycle |
|                | with the last coefficient of u'.                                    |
+----------------+---------------------------------------------------------------------+
| PAMS_OP_SELECT | Fold the flag and select the key. Issued no earlier than the cycle  |
|                | after the last coefficient.                                         |
+----------------+---------------------------------------------------------------------+
| PAMS_OP_CLEAR  | Zero the key register and the match bit, and end a selection and    |
|                | the coefficients in the lane. Taken in any state.                   |
+----------------+---------------------------------------------------------------------+

d must be 4, 5, 10 or 11. From SELECT until o_key_valid no coefficient may be sent, and
assertions in the RTL check both rules.

Dropped commands and clear
--------------------------

The unit cannot take a command other than CLEAR during a selection (SELECT until
o_key_valid), nor a BEGIN while the lane or the match flag gadget still holds a coefficient.
Such a command is dropped and changes nothing, and o_fault is high for one cycle after it.
dhk_top ORs o_fault into i_unit_fault of dhk_seq, which stops the job.

CLEAR is taken in any state. Besides the key register and the match bit it clears the
selection step, the chunk bypass, the partial flag tokens and the tokens of the lane core
(i_clear of dhk_lane_core), so no key, lane result or fold follows it. The gadgets see zero
operands and zero fresh bits from the next cycle, as at the normal end of a window. The
unit is idle in the cycle after CLEAR (PAMS_CLEAR_LATENCY).

=====================  ===============================================================
Assertion              Rule
=====================  ===============================================================
a_fault_after_drop     o_fault is high only in the cycle after a dropped command
a_drop_reported        a dropped command raises o_fault in the next cycle
a_clear_idle           after CLEAR the selection, lane, flag tokens, bypass, o_key_valid,
                       key register and match bit are all clear
=====================  ===============================================================

Timing
------

+---------------------------------+--------+
| interval                        | cycles |
+=================================+========+
| coefficient to lane result      | 34     |
+---------------------------------+--------+
| SELECT to o_key_valid           | 47     |
+---------------------------------+--------+

The 47 cycles are the lane latency (34), one cycle for the last partial flag to reach the
fold, the fold gadget (2), one cycle to register the match bit, the gadget latency of the
first chunk (2) and the seven chunks. A job of k polynomials of u' takes (k + 1) 256 cycles
of stream, gaps allowed, and then 47 cycles.

Each coefficient uses 117 fresh bits, and the fold and the seven key chunks use eight
draws (936 bits, a little over the 768 of the budget). The microcode draws the whole
register in every cycle of the windows above, and rows that follow closely share draw
cycles. The bits that dhk_pams loads in an ML-KEM-768 decapsulation are in the fresh-bit
table of the architecture notes, measured by ``top_decaps`` (``make test``).

Verification
------------

The unit tests drive i_rand as dhk_rng does, held except in the cycles of the draw
windows above, so the held-draw assertions see idle cycles with moving operands.

The lane is tested alone in dv/unit/lane with dhk_lane_check as top. The test places x on
both sides of every interval edge for every c at d = 1, 4, 5, 10 and 11, each with shares
split so that the switching error is 0, 1 and 2 and once at random. It then sweeps every x
at every width against its own code and both neighbours, and runs 20,000 random
coefficients with gaps, codes of 2^d and above included. The recombined result is checked
against dhk::lane_match of the model, both by the C++ test and by the concurrent assertion
a_match, and the latency is checked for every result. A fixed x with a fixed split is sent
256 times, and each output share must be set between 64 and 192 times. Twenty coefficients
are cut off by i_clear, the last in the clear cycle, and none of them may come out.

dv/unit/pams runs real decapsulations of the model at all three sizes (valid, one bit
flipped in u, one bit flipped in v) and checks K against the model. It then breaks one
code at a time at ML-KEM-1024 (both ends of every polynomial, both flag parities and 40
random positions) and checks that K-bar comes out. It also checks the latency of 47, that
no output share equals K, and CLEAR. o_fault is checked in every cycle. A job with a BEGIN
in its stream, and a SELECT and a BEGIN during its selection, must drop all three with one
pulse each and still give K-bar. CLEAR in the middle of a selection must leave no key and a
zero key register, and CLEAR with 50 coefficients in the lane must empty it, so that the
BEGIN of the next job is taken. The jobs after both clears are checked against the model.

The formal proof of the lane is split into parts that compose: the masked compare stage
(``lane.sby`` task ``compare``), the switched shares, bounds, anchor and threshold of one
transaction (task ``stages``), and three integer lemmas for the switching error, the
anchored window and the interval of every code at d = 1, 4, 5, 10 and 11. The parts, the
composition and the run times are in the formal notes. The single end-to-end property does
not finish within 900 s and is kept as a long run outside ``make formal``.
