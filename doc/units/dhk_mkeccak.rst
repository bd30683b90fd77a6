dhk_mkeccak
===========

Design
------

dhk_mkeccak computes G, J and PRF of FIPS 203 on secret inputs. The Keccak state is
held as three Boolean shares of 1,600 bits, one register per share domain. Theta, rho,
pi and iota are linear and act on each share alone, with the round constant added to
share 0 only. Chi is the only nonlinear step. Its term (not a[x+1]) and a[x+2] is
computed by 200 dhk_hpc2_and gadgets, one per bit of eight slices, and the XOR with
a[x] is again done per share.

A round takes 11 cycles (steps):

- Step 0 applies theta, rho and pi to every share in one cycle.
- Steps 1 to 8 feed the gadgets with slices 8t to 8t + 7 in step t + 1, for t = 0 to 7.
  These are the only cycles in which fresh bits are used.
- Steps 3 to 10 take the gadget outputs of slice group t in step t + 3 and write chi
  and iota back into the state.

A permutation is 24 rounds, so 264 cycles, and draws 24 x 8 x 600 = 115,200 fresh bits.

We keep the two-cycle gadget latency pipelined by turning the state into a shift
register during chi. In every chi step each lane rotates down by eight slices, so the
gadgets always read slices 0 to 7 of the register. The group fed in step t + 1 sits at
slices 48 to 55 two steps later, where a[x] is still unchanged, and the chi result is
written to slices 40 to 47 in the same rotation. No operand or delay registers are
needed outside the gadgets. After the ten shifting steps every lane is parked 16 slices
right of its true position. Step 0 of the next round reads the state through a fixed
16-slice rotation, and so do absorbing, squeezing and the key outputs, so the parked
form costs only wiring.

Each share domain is one instance of dhk_mkeccak_share (u_share in g_domain[i]). It
holds the state register of its share, the linear layer, the chi write-back, the
parked-to-true rotation of the outputs and the PRF lane register. The gadgets, the
sequencing, the saved seed and the rho unmask point stay in dhk_mkeccak. The share module
is also the unit of layout (see the physical notes), so every port of it is either
registered inside or feeds a register inside.

The unit runs one command at a time. Every command has a fixed latency that depends
only on the command fields.

Ports
-----

All streams have a valid and no ready. The unit marks the cycles in which it wants a
public word (o_pub_req) and fresh bits (o_rand_req) one cycle ahead, at fixed times.

======================  =====  =====================  ======================================
Port                    Dir    Type                   Description
======================  =====  =====================  ======================================
i_clk                   in     logic                  Clock
i_rst_n                 in     logic                  Synchronous reset, active low
i_cmd_valid             in     logic                  Command strobe, one cycle
i_cmd                   in     mk_cmd_t               Command, read in the i_cmd_valid cycle
o_fault                 out    logic                  One-cycle pulse in the cycle after a
                                                      dropped command
o_busy                  out    logic                  A command is running
o_done                  out    logic                  Last cycle of a command
i_seed                  in     key_sh_t               Secret seed (d, m, m' or z)
o_pub_req               out    logic                  A public word is wanted in the next cycle
i_pub_valid             in     logic                  Public word stream (h or c)
i_pub_word              in     word64_t
o_rand_req              out    logic                  Load i_rand for the next cycle
i_rand                  in     logic [599:0]          Fresh bits, three per gadget
o_key_low               out    key_sh_t               Output bytes 0 to 31 (K', K-bar, rho),
                                                      valid with o_done
o_key_high              out    key_sh_t               Output bytes 32 to 63 (r, sigma), valid
                                                      with o_done
o_lane_valid            out    logic                  PRF output lane stream
o_lane                  out    word64_sh_t
o_rho_valid             out    logic                  Unmasked rho, key generation only
o_rho                   out    key_t
======================  =====  =====================  ======================================

Byte b of a 32-byte value is bits 8b to 8b + 7 of each share of a key_sh_t, and byte b
of a word is bits 8b to 8b + 7 of word64_t, as in the Keccak lane order. Gadget g takes
i_rand[3g + 2 : 3g], where g = 25z + x + 5y for slice z of the group and lane (x, y).

Commands
--------

The command types are in rtl/mkeccak/dhk_mkeccak_pkg.sv. mk_cmd_t is a packed struct of
21 bits, most significant field first.

==========  ======  ================================================================
Field       Bits    Meaning
==========  ======  ================================================================
op          20:18   mk_op_e
pset        17:16   Parameter set. G with keygen absorbs its k, J takes its c length
keygen      15      G absorbs d and the byte k instead of m and h
unmask_rho  14      G opens the rho unmask point on the first 32 output bytes
eta3        13      PRF gives 192 bytes instead of 128
nonce       12:5    PRF nonce byte
lane_gap    4:0     PRF idle cycles between two output lanes
==========  ======  ================================================================

==========  ==  =============================================================  ==================
op          #   Function                                                       Latency L
==========  ==  =============================================================  ==================
MK_G        1   SHA3-512(i_seed || h) or SHA3-512(i_seed || k)                 275, 277 with rho
MK_J        2   SHAKE256(i_seed || c, 32), c from the public word stream       282 B + 1
MK_PRF      3   SHAKE256(saved seed || nonce, 64 eta) on o_lane                see below
MK_CLEAR    4   State, saved seed and o_lane set to zero                       1
==========  ==  =============================================================  ==================

B is the number of SHAKE256 blocks of z || c (6, 9 and 12 for ML-KEM-512, -768 and
-1024), so J takes 1,693, 2,539 or 3,385 cycles. MK_G always saves output bytes 32 to
63 as the PRF seed (r in encapsulation and decapsulation, sigma in key generation), and
MK_PRF always absorbs that saved seed. With gap = lane_gap + 1, MK_PRF takes
284 + 15 gap cycles for eta = 2 and 549 + 22 gap cycles for eta = 3.

The latency L is counted from the i_cmd_valid cycle (cycle 0). o_done is high in cycle
L, o_busy is high in cycles 1 to L - 1, and the next command may be issued in cycle L or
later.

Dropped commands and MK_CLEAR
-----------------------------

A command other than MK_CLEAR that arrives while o_busy is high is dropped and changes
nothing, and o_fault is high in the next cycle. dhk_top ORs o_fault into i_unit_fault of
dhk_seq, which stops the job.

MK_CLEAR is taken in any state, also in the middle of an absorb, a permutation or a
squeeze. It zeroes the state at once, clears every count, and runs its FINISH cycle as
from idle, which zeroes the saved seed and o_lane. o_done follows in the next cycle
(MK_CLEAR_LATENCY) and o_busy is low from then on. An absorb lane or PRF lane that is in
flight in the clear cycle is not taken, so no seed bits enter the cleared state and no lane
leaves after the clear. A public word requested in that cycle still arrives and is ignored.
The chi gadgets see zero operands and zero fresh bits from the next cycle, as at the end of
a round, and a draw requested in the clear cycle goes unused.

======================  ===========================================================
Assertion               Rule
======================  ===========================================================
a_fault_after_drop      o_fault is high only in the cycle after a dropped command
a_drop_reported         a dropped command raises o_fault in the next cycle
a_clear_idle            after MK_CLEAR, o_done is high and o_busy, the feed, the
                        draw request, the absorb lane and o_lane_valid are low
======================  ===========================================================

Timing
------

All cycle numbers count from the i_cmd_valid cycle.

========================================  =================================================
Event                                     Cycle
========================================  =================================================
i_seed lane l sampled                     1 + l, for l = 0 to 3
Public word in absorb slot s, block b     282 b + s + 2 (o_pub_req one cycle earlier)
Permutation of block b                    Starts in 282 b + 19 (J, PRF), 11 (G)
Second PRF permutation (eta = 3)          Starts in 284 + 16 gap
o_rand_req in a permutation from P        P + 11 r + t, for round r and t = 0 to 7
PRF lane n, n below 17                    284 + n gap
PRF lane n, n from 17 to 23               549 + 16 gap + (n - 17) gap
o_key_low, o_key_high valid               Cycle L (o_done), held to the next i_cmd_valid
                                          cycle
o_rho_valid and o_rho                     Cycle L only
========================================  =================================================

The absorb slots of a block are the lanes of the rate (9 for SHA3-512, 17 for SHAKE256).
The public words of G are h in slots 4 to 7. The public words of J are c, in slots 4 to
16 of block 0 and slots 0 to 16 of the later blocks, 96, 136 or 196 words in all, so
the dhk_dma ciphertext buffer is read at fixed times that depend only on the parameter
set. o_pub_req can drive the buffer's read enable directly. An assertion checks that
i_pub_valid is high in exactly the cycles that follow o_pub_req.

i_seed must hold its value from cycle 1 to cycle 4. dhk_rng reloads i_rand at the end of
every cycle in which o_rand_req is high, and holds it otherwise.

Masking
-------

- Each share has its own state register, linear layer and output wiring. The only logic
  that takes more than one share is inside the gadgets and the rho unmask point.
- Seed lanes are XORed into their own share. Public bytes (h, c, k, the nonce and the
  padding) are XORed into share 0 only.
- Negation of a[x+1] inverts share 0 only.
- Gadget operands and the fresh bits at the gadget inputs are ANDed with a registered feed
  flag, so both are zero outside steps 1 to 8. dhk_rng holds i_rand between draws, and a
  held draw must not reach a gadget. Otherwise the blinded register of the HPC2 gadget,
  which holds b_j xor r in domain i, would step to r after the last feed of a round, and
  the transition would show share j of b in domain i. With the fresh bits gated it steps to
  zero. This is the transition rule of the architecture notes applied inside the gadget.
- The rho unmask point is one dhk_unmask_bool #(256) on o_key_low. Its enable is high
  for one cycle, in cycle L - 2 of MK_G with unmask_rho set, and an assertion allows it
  only when keygen is also set.

Two assertions per gadget check the rule in every simulation. In a cycle after which
i_rand is not reloaded, a gadget whose b operand is nonzero must see zero fresh bits in
the next cycle (a_held_draw_after_operand), and a held draw that reaches a gadget must meet
a zero b operand (a_held_draw_with_operand). With the gating removed, the mkeccak test
stops at a_held_draw_after_operand in step 9 of the first round.

Reset
-----

i_rst_n clears the command state and the control registers. The state, the saved seed
and o_lane are not reset, so they read undefined data until written. The reset sweep
issues MK_CLEAR before the first job, and every job ends with MK_CLEAR.

o_key_low and o_key_high are read straight from the state, so they are undefined from
reset until the first command ends. o_done qualifies them, and a consumer must take
them in the o_done cycle (the glue of dhk_top does). Every valid and o_done are low
from the last reset cycle on. We give the keys a valid rather than a reset because a
reset of the 1,536 state bits behind them would add a gate to each of those bits and
guard nothing that o_done does not already guard.

Verification
------------

The mkeccak test (dv/unit/mkeccak) runs from random initial state with assertions on.
It drives random secrets with random three-way sharings, runs J, G (both forms) and
three PRF calls per parameter set four times over, and compares with the model:

- the recombined state after every permutation against the model's Keccak-f[1600],
- o_key_low, o_key_high, o_rho and the PRF lanes against sha3_512, shake256 and prf,
- no share of any state, key output or lane equals the recombined value,
- 264 cycles and 192 draws of 600 bits in every permutation,
- the latency of every command and the cycle of every PRF lane,
- commands issued in the o_done cycle of the previous one,
- reset in the middle of J, followed by G in the first cycle after reset,
- that MK_CLEAR zeroes the state and the saved seed,
- o_fault in every cycle, with a G dropped in the middle of J and of a PRF squeeze, after
  which the J and PRF results still match the model,
- MK_CLEAR in the seed absorb of J, in a PRF permutation and in a PRF squeeze, each with
  done one cycle later, a zero state, no lane after it and a G after it that matches the
  model.

On the registered seed in ``make test`` the test completes 187 permutations, and every one of them takes
264 cycles and 115,200 fresh bits.

The test reads the state register of each share domain and the phase through Verilator's
public access (``dv/unit/mkeccak/public.vlt``), because they are not on the ports.
