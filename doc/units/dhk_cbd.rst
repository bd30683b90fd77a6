dhk_cbd
=======

Design
------

dhk_cbd samples masked polynomials from the centered binomial distribution (eta 2 and 3)
and converts message bits to arithmetic shares of Decompress_1(m') = 1665 m'. Its input
is Boolean-shared and its output is three arithmetic shares mod q, every share a
canonical residue. One coefficient is produced every two cycles at a fixed latency.

For each coefficient the unit takes x bits a_0 .. a_(eta-1) and y bits b_0 .. b_(eta-1)
from the PRF stream and forms the Boolean-shared popcount

  v = a_0 + a_1 + a_2 + (1 - b_0) + (1 - b_1) + (1 - b_2) = x - y + eta

with zeros in place of a_2 and the third complement for eta 2. Complementing flips share 0
only. The popcount is two full adders and a two-bit add. Each majority is written as
maj(a, b, c) = ((a ^ b) & (b ^ c)) ^ b, so the whole sum costs four HPC2 AND gadgets
(dhk_hpc2_and) and yields three bits v_0, v_1 and v_2. Each bit goes through its own
Boolean-to-arithmetic conversion (dhk_cbd_b2a), and the result is
v_0 + 2 v_1 + 4 v_2 - eta, with eta subtracted from share 0. In message mode the bit m'
enters as a_0 with every other input zero, and the output is 1665 v_0, taken through one
dhk_mod_mul a share.

Boolean-to-arithmetic conversion
--------------------------------

A bit x = x_0 ^ x_1 ^ x_2 is folded in two steps with a ^ b = a (1 - 2b) + b, where 1 - 2b
is 1 or q - 1:

#. x_0, as a one-share sharing in domain 0, is multiplied by 1 - 2 x_1 (held in domain 1),
   and x_1 is added in domain 1. This gives a two-share sharing of x_0 ^ x_1 over
   domains 0 and 1.
#. That sharing is multiplied by 1 - 2 x_2 (held in domain 2), and x_2 is added in
   domain 2.

Both products use dhk_mul_arith, a gadget that multiplies an arithmetic sharing over the
domains below j by a sign operand (1 or q - 1) held in domain j. It first refreshes the
sharing into domain j (a_i + rho_i in domain i, minus the sum of the rho_i in domain j)
and registers the result. Each domain then multiplies its refreshed share by the operand,
each cross product is masked with a fresh residue r_i before it is registered, and
domain j subtracts the sum of the r_i. Step 1 uses two residues and step 2 uses four,
so a bit costs six residues.

Because the operand is always 1 or q - 1, the product is taken as a select between the
refreshed share and its negation mod q, followed by registers that keep the three-cycle
latency of dhk_mod_mul. This removes fifteen modular multipliers and takes the unit from
37,590 to 20,688 cells in a generic Yosys synthesis without ABC. The select reads the same
two values as a multiplier (the refreshed share of its own domain and the registered
operand), and every register after it holds a function of those two alone, so the
observations below are those of the multiplier version. a_sign_operand checks the
operand.

We argue second-order security under glitch-extended probes directly, because the
sharings are sparse and no published gadget matches. Let rho and r be the residues of
step 1 and rho_a, rho_b, r_a, r_b those of step 2. The observations are:

=============================  ====================================================
Probe                          Observed values
=============================  ====================================================
step 1 refresh                 (x_0, rho) or (rho)
step 1 products                (x_0 + rho, x_1) or (rho, x_1)
step 1 outputs                 (x_0 + rho, x_1, r) or (rho, x_1, r)
folded share in domain 1       (P_1, x_1) with P_1 = -rho (1 - 2 x_1) - r
step 2 refresh                 (P_0, rho_a), (P_1 + x_1, rho_b) or (rho_a, rho_b)
step 2 products and outputs    (S_i, x_2, r_i) with S_0 = P_0 + rho_a,
                               S_1 = P_1 + x_1 + rho_b, S_2 = -(rho_a + rho_b)
=============================  ====================================================

x depends on all three input shares. Any single observation holds at most two of them,
and x_2 appears only next to step 2 values that are masked by rho_a or rho_b, or next to
their sum. P_0 + P_1 + x_1 = x_0 ^ x_1 needs both P_0 and P_1 + x_1, which never share an
observation, so with x_2 that is three probes. The pair (x_0, rho) with (x_0 + rho, x_1)
gives x_0 and x_1 but no x_2. Every other pair leaves at least one uniform residue
(rho, r, rho_a or rho_b) masking the remaining share, so no two probes depend on x. The
registered refresh is what keeps x_0 and x_1 out of one cone. Without it the step 1
product cone would hold both, and a second probe on x_2 would reveal x.

The popcount gadgets are HPC2, which is glitch-robust PINI ("Hardware Private Circuits:
From Trivial Composition to Full Verification"), and the XORs between them are
share-wise. The argument was made by hand and has not been checked with a leakage tool.

Timing
------

Extractions happen only in phase 0 of a two-cycle phase that starts with the command.
In sampling mode the unit extracts in every phase-0 cycle in which its bit buffer holds
2 eta bits, counting a lane that arrives in that cycle. Lane arrival times are fixed by
the schedule, so the extraction times are too. In message mode it extracts in every
phase-0 cycle with i_bit_valid, which must not be high in phase 1.

The pipeline registers run freely. After an extraction in cycle E the popcount inputs
hold the coefficient in cycles E + 1 and E + 2 and are cleared afterwards unless the next
extraction follows at once. Every stage therefore holds one coefficient for exactly two
cycles with zero between unrelated coefficients, and no register sees two sharings of one
value back to back. o_coef_valid is high for one cycle at E + 21, and o_coef holds the
value for two cycles.

=======================================  ===================================
Quantity                                 Value
=======================================  ===================================
Latency, extraction cycle to output      21 cycles
Rate                                     one coefficient every two cycles
Bit buffer                               192 bits a share
=======================================  ===================================

A lane may arrive only while the buffer holds at most 128 bits (a_buffer_no_overflow).
The cbd test uses lane_gap 31 for eta 2 and 20 for eta 3, with a 270-cycle pause after
lane 16 for eta 3 as dhk_mkeccak permutes between its two blocks. The pause delays
extraction and loses no bits.

Randomness
----------

The random inputs must change only at the edge that ends a phase-0 cycle, which happens
when the sequencer allocates them in that cycle. For an extraction in cycle E the bits
are read in these windows:

=================  ================  =================================================
Window             Inputs            Use
=================  ================  =================================================
E + 1 and E + 2    i_rand[8:0]       three popcount gadgets
E + 3 and E + 4    i_rand[11:9]      high carry gadget
E + 5 and E + 6    i_res[6g+1:6g]    step 1 of the conversion of bit g
E + 11 and E + 12  i_res[6g+5:6g+2]  step 2 of the conversion of bit g
=================  ================  =================================================

i_rand is driven by o_rand_cbd and i_res by o_res_cbd of dhk_rng. The sequencer sets
cbd and cbd_residues in rand_alloc_t in every phase-0 cycle while the unit runs, and
dhk_rng loads both at the edge that ends that cycle, which gives every coefficient fresh
bits in each of its windows. A coefficient costs 12 Boolean bits and 18 residues, or 278.4
fresh bits at 14.8 bits a residue. A message bit reads lanes 0 to 5 only (88.8 bits),
but the draw still takes 18 residues.

Each window gates its inputs. The gadget fresh bits and the conversion residues are ANDed
with the token of their window (valid_r), and so are the conversion operands, so outside a
window both sides are zero. Without the gate the popcount outputs keep changing after the
last draw of a run, because a gadget with zero operands still outputs a sharing of zero
made from its fresh bits, and the conversion operands would then change under a held
residue. Note that the gating costs AND gates only and leaves the 21-cycle latency
unchanged.

dhk_rng replaces all 18 residues at a draw, so an i_res equal to the one before is a held
draw. Four assertions check the windows in every simulation that contains the unit:

=========================  ============================================================
Assertion                  Rule
=========================  ============================================================
a_fresh_residues_first     i_res differs from the cycle before when a coefficient
                           enters step 1 (E + 5)
a_fresh_residues_second    the same when it enters step 2 (E + 11)
a_held_draw_first          with a held draw inside a step 1 window, the operands of
                           every conversion are unchanged
a_held_draw_second         the same for the operands of step 2
=========================  ============================================================

A fresh draw equal to the held one would fire the first two, with probability
q^-18. The gadget fresh bits are 12 bits wide, too few to tell a held draw from a fresh
one by value, so their windows are covered by the gating and the rng_cbd test only. With
the gates of the popcount and step 1 removed, the cbd test stops at a_held_draw_first.

Residue failure
---------------

When the residue buffer of dhk_rng runs dry, it passes zero residues on o_res_cbd and sets
o_rng_underflow at the same edge. The flag is sticky until the next reseed, and the job ends
with RNG_UNDERFLOW. Zero residues mask nothing, so the unit must not convert secret bits
under them, also not those of coefficients already in the pipeline.

dhk_top wires o_rng_underflow to i_res_underflow. From the first cycle with the flag high,
until the next command, the unit:

- loads zeros into the popcount inputs instead of the extracted bits,
- closes the windows of both conversion steps, so the operands and residues of every step
  drop to zero in the same cycle, as at the normal end of a window,
- gates the step 2 operands (the folded sharing and the sign from x_2) with the step 2
  window, because step 1 results of earlier coefficients are still on their way.

The flag is latched in stop_r, so a change of the flag during the run cannot reopen the
windows. The flag also rises when another residue consumer runs dry. The job fails then as
well, so the unit stops in the same way. Extraction, tokens, o_busy and o_done run exactly
as in a normal run, and the coefficients that follow are discarded with the job. The extra
gates are ANDs on register outputs and leave the pipeline depth unchanged.

The fresh-draw assertions do not apply after the failure. These take their place:

=========================  ============================================================
Assertion                  Rule
=========================  ============================================================
a_stop_first_zero          after the failure, the step 1 operands and residues of
                           every conversion are zero
a_stop_second_zero         the same for step 2 (the sign operand is 1)
a_stop_extraction_clear    the popcount inputs are zero from the next phase-0 load on
=========================  ============================================================

Ports
-----

===============  =====  ====================  ====================================================
Port             Dir    Type                  Description
===============  =====  ====================  ====================================================
i_clk            in     logic                 Clock
i_rst_n          in     logic                 Synchronous reset, active low
i_cmd_valid      in     logic                 Command strobe, accepted while o_busy is low
i_cmd            in     cbd_cmd_t             Command
o_fault          out    logic                 One-cycle pulse in the cycle after a dropped command
o_busy           out    logic                 High from the command to the last output, and
                                              for the flush of CBD_CLEAR
o_done           out    logic                 One-cycle pulse after the last output
i_lane_valid     in     logic                 PRF lane from dhk_mkeccak
i_lane           in     word64_sh_t           Bit i of the lane is PRF output bit i of the block
i_bit_valid      in     logic                 Message bit
i_bit            in     bit_sh_t
i_rand           in     logic [11:0]          Fresh bits for the HPC2 gadgets
i_res            in     coef_t [17:0]         Fresh residues below q
i_res_underflow  in     logic                 Residue supply failed (o_rng_underflow)
o_coef_valid     out    logic                 One cycle per coefficient
o_coef           out    coef_sh_t             Share i in domain i, each below q
===============  =====  ====================  ====================================================

Commands
--------

============  =======================================================================
Command       Action
============  =======================================================================
CBD_SAMPLE    256 coefficients from 64 eta bytes of PRF output (eta3 selects eta 3)
CBD_MESSAGE   256 message bits to shares of 1665 m'
CBD_CLEAR     Zero the bit buffer and the share pipeline, back to idle. Taken in any
              state
============  =======================================================================

Dropped commands and CBD_CLEAR
------------------------------

A CBD_SAMPLE or CBD_MESSAGE that arrives while o_busy is high is dropped and changes
nothing, and o_fault is high in the next cycle. dhk_top ORs o_fault into i_unit_fault of
dhk_seq, which stops the job. A run that misses a PRF lane or a message bit never ends, so
the unit stays busy and drops every later command until CBD_CLEAR.

CBD_CLEAR is taken in any state. In the cycle after it the run, the phase, the command,
the coefficient count, the tokens, the residue stop flag, the bit buffer and the popcount
inputs are zero, so no coefficient, o_done or draw window follows. The buffer and the
pipeline hold shares of secret samples, and a zero is a valid sharing. The rest of the
pipeline, the gadgets of dhk_hpc2_and, dhk_mul_arith and dhk_mod_mul included, has no clear
of its own and runs out with zero operands and zero fresh bits. The unit stays busy for
CBD_CLEAR_LATENCY (21) cycles, the depth from the popcount inputs to o_coef, so the
sequencer must keep its clock enabled that long. When o_busy falls every share register is
zero, except that the sums after the eta offset hold the public -2 in share 0.

Every window closes in the clear cycle, with its operands and fresh bits zero together, as
at the end of a run. The high carry gadget has its operands gated with the token of its
window (high_en) as well. Its operands come from the first-level gadgets, which still put
out a coefficient for two cycles after a clear, and without the gate it would see them with
its fresh bits forced to zero. In a normal run both operands are zero outside the window,
so the gate changes no value there.

=========================  ============================================================
Assertion                  Rule
=========================  ============================================================
a_fault_after_drop         o_fault is high only in the cycle after a dropped command
a_drop_reported            a dropped command raises o_fault in the next cycle
a_clear_idle               after CBD_CLEAR, no run, no o_done, no token and an empty
                           buffer
a_clear_flushes            CBD_CLEAR_LATENCY cycles after CBD_CLEAR every share register
                           is zero (share 0 of the offset sums holds -2)
=========================  ============================================================

Verification
------------

The cbd test runs three polynomials at each eta from dhk::prf output with fresh sharings,
three sets of 256 message bits, and checks every recombined coefficient against
dhk::sample_cbd or Decompress_1 and every share below q. A reset in the middle of a
polynomial is followed by a command in the first cycle after reset, and that polynomial
must come out right. Two polynomials from different PRF output see a residue failure 300
cycles after their command. Both must deliver 256 coefficients, and the coefficients
extracted at or after the failure must recombine to the same values in both runs. With no
command and no allocation the outputs hold still over 1,000 cycles. The message latency is
checked to be 21 cycles for every bit. For uniformity, the input is fixed (all PRF bytes
zero, or all message bits one) and each single output share is binned into 64 bins over
5,120 samples. The chi-square statistic with 63 degrees of freedom must stay under 103.4
(p = 0.001). The test prints the statistics below in ``make test`` on its registered seed.

==========  ==============  ==================
Share       CBD statistic   Message statistic
==========  ==============  ==================
0           71.5            77.4
1           73.6            52.2
2           66.0            62.6
==========  ==============  ==================

The test checks o_fault in every cycle. A CBD_MESSAGE with lane 5 of an eta 3 polynomial
is dropped with one pulse and the polynomial still matches the model. With lane 7 left out
the unit stays busy, a CBD_SAMPLE is dropped with one pulse and starts nothing, and
CBD_CLEAR must bring o_busy low exactly 21 cycles later with no coefficient and no o_done
after it. CBD_CLEAR is also sent 200 cycles into an eta 3 polynomial, with coefficients in
every stage. A polynomial and a message after the clears are checked against the model.
These cases run after the uniformity statistics, which are therefore unchanged.

The rng_cbd test connects the unit to dhk_rng as in the engine, with i_rand and i_res taken
from o_rand_cbd and o_res_cbd and PRF lanes from the model. Three polynomials (eta 2, 3 and
2) and one message of 256 bits must match dhk::sample_cbd and Decompress_1, and the random
inputs must change at every allocation edge and at no other edge.
