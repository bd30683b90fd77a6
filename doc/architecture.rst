Architecture notes
==================

dahab-kem runs ML-KEM (FIPS 203) key generation, encapsulation and
decapsulation for the three parameter sets, with every secret held as three
shares from the moment it enters the engine until K leaves it. One job runs at
a time, fed from an eight-entry queue, and four keyslots keep long-term keys
resident. The engine has one clock, targeted at 400 MHz at the ASAP7 slow
corner, and one synchronous active-low reset. Memories are sized for k = 4 in
every parameter set.

What is seen at the ports is specified in the interface specification.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - unit
     - owns
   * - ``dhk_host``
     - AXI4-Lite register file, ring counts, descriptor fetch requests and
       completion reservation, the job queue, descriptor checks, completion
       records, interrupt, abort, soft reset, FATAL, the clock enables of
       ``dhk_seq`` and of ``dhk_dma`` for ring traffic. The only unit that is
       always clocked.
   * - ``dhk_dma``
     - AXI4 manager with eight reads in flight, the 4 KB burst split, the
       ciphertext buffer, ByteDecode and ByteEncode of ek, dk and c,
       Decompress on load, Compress on encapsulation output, the ek modulus
       check and the output commit rule.
   * - ``dhk_seq``
     - Microcode, one program per opcode and parameter set plus the reset
       sweep. Issues unit commands, clock enables and the randomness
       allocation of every step. No branch depends on data.
   * - ``dhk_rng``
     - Entropy port, two unrolled Trivium instances, steering of keystream
       into consumer registers, the residue sampler and its buffer, reseed.
   * - ``dhk_xof``
     - Unmasked Keccak-f[1600] at one round a cycle. SHAKE128 expansion of
       A-hat with its rejection sampler and a two-polynomial output buffer,
       and SHA3-256 for H(ek).
   * - ``dhk_mkeccak``
     - Three-share Keccak-f[1600] with HPC2 chi over eight slices a cycle.
       G, J and PRF on secrets. Public bytes are absorbed into share 0.
   * - ``dhk_cbd``
     - Masked CBD for eta 2 and 3 with a second-order Boolean-to-arithmetic
       conversion, and the conversion of the message bits into arithmetic
       shares of Decompress\ :sub:`1`\ (m).
   * - ``dhk_poly``
     - Three share engines in lockstep, each with two pipelined butterflies
       and its own bank of eight slots. NTT, inverse NTT, base
       multiply-accumulate with a public operand, add, subtract, negate. Holds
       the unmask point for t-hat, u and v.
   * - ``dhk_decode``
     - Masked Compress\ :sub:`1` of w through the 14-bit switching lane,
       giving m' as 256 Boolean-masked bits.
   * - ``dhk_pams``
     - The re-encryption comparison lane, the masked AND of all coefficient
       results, and the masked selection of K' or K-bar.
   * - ``dhk_keyslot``
     - Four keyslots and a scratch region. Shares of s-hat and z, public
       t-hat, rho and H(ek), metadata, masking on import, refresh after every
       use, zeroize, and the K output to memory (unmask point) or to the key
       bus.

The library under ``rtl/lib`` holds what several units share: the HPC2 AND,
the arithmetic multiply and refresh gadgets, the modular add, subtract and
multiply, the share gate and the two unmask modules, the RAM wrappers, and the
clock-gate and synchronizer wrappers. Our own simulation models of the ASAP7
fakeram and fakeregfile macros are in ``rtl/macros``. The switching lane core
that ``dhk_decode`` shares with ``dhk_pams`` is in ``rtl/pams``.

Units talk through commands from ``dhk_seq`` and through streams with a valid
and no ready. Every latency is fixed, so the sequencer schedules each stream
by cycle count. The command tables and stream timing of each unit are in its
unit notes.

Masking
-------

Share domains
~~~~~~~~~~~~~

Share i of every secret lives in domain i (i = 0, 1, 2). Each register, RAM
and wire is assigned to one domain when it is designed and keeps it, so no
datapath is multiplexed between shares. Public data may be carried by any
domain.

* Arithmetic shares are canonical residues in [0, q). Every add, subtract and
  multiply reduces completely, and there is no lazy reduction. An incompletely
  reduced share leaks (the prime-field masking paper, "Formal Verification,
  Integration and Physical Evaluation of Prime-Field Masking on Silicon",
  section 3), and every arithmetic share register carries an assertion that
  it is below q.
* Boolean shares carry the Keccak state, seeds, the message, K and all lane
  values. The nonlinear gate is the HPC2 AND, which takes three fresh bits for
  three shares. Negation inverts share 0 only.
* Every gadget (HPC2 AND, arithmetic refresh, share gate) is its own module
  and keeps its hierarchy through synthesis. Synthesis runs without ABC and
  without flattening the gadgets, and nothing is retimed.

Public operands
~~~~~~~~~~~~~~~

A public value that multiplies a secret (u-hat, A-hat, t-hat) is copied into
all three engines. A public value that is added to a secret (v, the c and h
bytes absorbed by a sponge, the lane anchor, round constants) enters share 0
only, and the other domains add zero in the same step. The testbench checks
replicated public data copy by copy and recombines only shared values.

Transition rule
~~~~~~~~~~~~~~~

No register may hold, in consecutive cycles, share i of one sharing and share
i of another sharing of the same value, for example a coefficient before and
after a refresh, or one coefficient loaded twice. Where a schedule would do
this, the register is loaded with zero for one cycle in between. The
prime-field masking paper (section 4.1) keeps two independent sharings in its
pipeline for this reason. We clear the register instead, because one job runs
at a time. Datapath registers load zero in any cycle in which they carry
nothing, and hold registers are cleared in the last cycle of each command.

Fresh draws at the gadgets
~~~~~~~~~~~~~~~~~~~~~~~~~~

Every gadget takes its fresh bits or residues from a consumer register of
``dhk_rng``. The register loads in the cycle after the microcode sets its
allocation bit and holds its value otherwise, so a gadget can see one draw in
several cycles. We call a draw held in a cycle when the gadget has already
taken it in an earlier cycle. HPC2 registers b_j ^ r_ij in domain i, which
gives two rules:

* No operand of a gadget changes in a cycle in which its fresh input is a
  held draw. Otherwise the blinded register steps from b_j ^ r to b_j' ^ r
  under the same r and shows b_j ^ b_j' in domain i.
* Where a unit forces the fresh input of a gadget to zero outside its window
  (``dhk_mkeccak``, ``dhk_cbd``), the blinded operand must be zero in the same
  cycles. Otherwise the blinded register holds b_j itself.

The other three gadgets also take both operands and the fresh input in one
cycle. ``dhk_mul_arith`` registers the sign one cycle ahead of its use, where
it meets the refresh register loaded in the same cycle, and the mask residues
travel alongside the product, so every value it combines entered together.
The two rules therefore hold at the ports of every gadget, with the sharing
that the fresh input blinds in place of b:

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - gadget
     - fresh input
     - blinded operand
     - other operand
   * - ``dhk_hpc2_and``
     - ``i_rand``, 3 bits
     - ``i_b``
     - ``i_a``
   * - ``dhk_mul_arith``
     - ``i_rand``, refresh and mask residues
     - ``i_a``
     - ``i_b`` (the sign)
   * - ``dhk_ref_arith``
     - ``i_rand``, 3 residues
     - ``i_x``
     - none
   * - ``dhk_keyslot_ref_bool``
     - ``i_rand``, 64 bits
     - ``i_x``
     - none

The top-level testbench binds ``dv/sva/dhk_draw_rule.sv`` into every build of
``dhk_top``. It counts the draws of each consumer register from its allocation
bit (for the keyslot residues, a load of all three lanes), and checks both
rules at every gadget instance on the gadget's own clock. A draw whose bits are
all zero looks the same whether the unit passes or gates it and is not checked,
which is one draw in eight for an HPC2 gadget.

Seeds from the entropy port
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The secret seeds d and z (KEYGEN) and m (ENCAPS) never exist unmasked in the
engine. Each is taken from the entropy port as three independent shares, and
the seed is their XOR. We take all share-0 words first, then one word that is
thrown away, then all share-1 words, another thrown-away word, then all
share-2 words. Every group is written directly into registers of its own
domain, and there is no input register common to the three groups.

Importing a key
~~~~~~~~~~~~~~~

A dk read from memory is unmasked on the bus by necessity. ``dhk_keyslot``
masks each s coefficient with two fresh residues as it arrives, and z with
fresh bits, before anything is stored. Each 12-bit s value is first reduced
modulo q, as ByteDecode\ :sub:`12` does, so that the shares are canonical.
The ek part is checked instead, and a value at or above q ends the job with
EK_MODULUS without being reduced.

Unmask points
~~~~~~~~~~~~~

Shares are combined in these places only, each enabled by ``dhk_seq`` in the
operation that owns it:

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - value
     - operation
     - instance
   * - rho, after G
     - KEYGEN
     - ``dhk_unmask_bool`` in ``dhk_mkeccak``
   * - t-hat
     - KEYGEN
     - ``dhk_unmask_arith`` in ``dhk_poly``
   * - u and v, before Compress
     - ENCAPS
     - the same ``dhk_unmask_arith`` in ``dhk_poly``
   * - K to memory, memory policy
     - ENCAPS, DECAPS
     - ``dhk_unmask_bool`` in ``dhk_keyslot``

Each input share of an unmask module first passes through its own
``dhk_share_gate``, which ANDs the share with a registered copy of the
enable. Only the gated shares reach the logic that combines them. While the
enable is low the combining logic therefore sees zeros and not shares, which
matters because a glitch in that logic would otherwise combine the shares of
whatever passes by (w in a decapsulation, for instance). The gates are
preserved modules, and the netlist check treats a path through a gate as the
only permitted crossing between domains.

The shares of the re-encrypted ciphertext and of m' in decapsulation never
reach an unmask point.

Probing arguments
~~~~~~~~~~~~~~~~~

HPC2 is glitch-robust 2-PINI, and the linear logic between gadgets acts on one
domain at a time, so most of the datapath rests on trivial composition. Two
pieces are our own construction and are argued here by hand: ``dhk_mul_arith``
and the Boolean-to-arithmetic conversion ``dhk_cbd_b2a`` built from two of
them. The argument has not been checked with a leakage tool.

We use glitch-extended probes. A probe on a wire observes every register
output and every input of the gadget in the combinational cone of that wire,
and a probe on a register input is the same as a probe on the logic that
drives it. The adversary places two probes. Residues are uniform mod q and
each is used by one gadget evaluation. The operands of a conversion are a
Boolean sharing (x_0, x_1, x_2) of a bit x, produced by HPC2 gadgets and
share-wise XORs. Transitions are not part of this argument, with one exception
that the RTL settles. A residue held while an operand changes would let a
transition on the two step-2 product registers show s_2 P_0 and s_2 M_1, which
gives x whenever x_0 ^ x_1 = 1. The draws of a run end CBD_DRAW_TAIL (10)
cycles after the last extraction, before the step-2 operands of the last
coefficient fall to zero, and after the last draw the popcount gadgets still
turn out new sharings of zero, which would change the conversion operands
under a held draw while the unit idles. dhk_cbd therefore forces the
operands and the residues of each step to zero together outside the two cycles
in which the step holds a coefficient, so a held residue only ever meets a
zero operand, and every coefficient enters each step with a draw that no
earlier coefficient used. Assertions in dhk_cbd check both rules (unit notes
of dhk_cbd, randomness). The comparison lanes of dhk_pams and dhk_decode
follow the same rule for every HPC2 gadget (masked comparison, below).

The argument repeatedly uses one rule: a value u + rho, or s (u + rho) with s
in {1, q - 1}, where rho is a residue that no other observed value contains,
is uniform and independent of everything else, so it can be dropped from the
observation.

dhk_mul_arith
^^^^^^^^^^^^^

The gadget takes an arithmetic sharing (a_0 .. a_(j-1)) over the domains below
j, a sign b in {1, q - 1} held in domain j, refresh residues rho_i and mask
residues r_i (i < j). It outputs c_i = b (a_i + rho_i) + r_i for i < j and
c_j = -b (rho_0 + ... + rho_(j-1)) - (r_0 + ... + r_(j-1)). Every
glitch-extended probe observes one of these sets:

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - probe
     - observation, i < j
     - observation, domain j
   * - refresh sum
     - a_i, rho_i
     - rho_0 .. rho_(j-1)
   * - product select
     - a_i + rho_i, b
     - -(sum of rho), b
   * - masking add
     - b (a_i + rho_i), r_i
     - -b (sum of rho), r_0 .. r_(j-1)
   * - output register
     - c_i
     - c_j

The refresh is registered, so no cone holds a_i together with b. A single
probe therefore holds at most one of the inputs a_0 .. a_(j-1), b in the
clear, and every other value in it is masked by a residue it does not contain.
A second probe can add one more input in the clear, and it can unmask a value
of the first probe only if it holds that residue:

* rho_i is held only by the refresh sums. Joined with a product select or masking add of
  domain i it gives (a_i, b) or b a_i, two inputs.
* r_i is held only by the masking adds, which hold no input in the clear. Joined with an
  output register it gives b (a_i + rho_i) or the sum for domain j, still masked by rho.

So every pair of probes is a function of at most two of a_0 .. a_(j-1), b,
together with values that are uniform and independent of them. An output probe
on c_i is uniform by itself (r_i), and with one further probe it needs at most
the input of that probe.

Conversion in dhk_cbd_b2a
^^^^^^^^^^^^^^^^^^^^^^^^^

Let s_k = 1 - 2 x_k mod q. Step 1 is dhk_mul_arith with j = 1, a_0 = x_0,
b = s_1 and residues rho and r, followed by adding x_1 in domain 1. It leaves the
two-share sharing

  P_0 = s_1 (x_0 + rho) + r,   M_1 = -s_1 rho - r + x_1,   P_0 + M_1 = x_0 ^ x_1.

Step 2 is dhk_mul_arith with j = 2 on (P_0, M_1), b = s_2 and residues rho_a,
rho_b, r_a, r_b, followed by adding x_2 in domain 2. The delay registers of
x_1 and x_2 each hold one share. x depends on all three input shares, and any
two of them are independent of x, so it is enough to show that no pair of
probes depends on all three. We split the pairs by the step each probe sits
in.

* Both probes in step 1. x_2 is not observed.
* Both probes in step 2. Step 2 sees x_0 and x_1 only through (P_0, M_1), which is a
  uniform two-share sharing of x_0 ^ x_1 because P_0 holds r and nothing in step 2 holds
  r. By the gadget argument a pair depends on at most two of P_0, M_1 and s_2. Two of
  them without s_2 give x_0 ^ x_1 but not x_2, and one of P_0, M_1 with s_2 gives a
  uniform value and x_2. The final add in domain 2 observes (c_2, x_2), which is the
  domain-j output of the gadget next to its own operand and adds nothing.
* One probe in each step. The step-1 probe holds no step-2 residue. Every step-2 probe
  that holds x_2 holds it next to P_0 + rho_a, M_1 + rho_b, -(rho_a + rho_b), their
  products with s_2, or outputs masked by r_a and r_b, all uniform given the step-1
  probe. That pair therefore depends on x_2 and on what the step-1 probe alone sees. No
  single step-1 probe holds both x_0 and x_1 in the clear: the product select sees
  (x_0 + rho, x_1), and the fold into domain 1 sees (-s_1 rho - r, x_1).

No pair of glitch-extended probes depends on x. For composition the same cases
give the PINI form: each output share is uniform (r_a, r_b), an output probe
together with one other probe needs at most the input share of that probe's
domain, and an internal pair needs at most two input shares. With the popcount
gadgets (HPC2) before the conversion and share-wise additions after it,
dhk_cbd composes under the PINI rule.

Two points are essential. The step-1 refresh is registered, so the product
cone never holds x_0 and x_1 together. Without it that cone with a probe on
x_2 would show x. Each residue is also used once, so the conversion costs six
residues a bit.

Comparison lane
---------------

The lane decides Compress\ :sub:`d`\ (x) = c for a shared coefficient x and a
public c, without recombining x. It follows "PAMS: Pre-Aligned Modulus
Switching for Exact Second-Order Masked ML-KEM Ciphertext Verification in
Hardware". Only its abstract is available to us, so the derivation below is
our reading, and the lane and decoder are proved against it formally.

Switching
~~~~~~~~~

Each share x\ :sub:`i` in [0, q) is switched on its own to
y\ :sub:`i` = floor(x\ :sub:`i` · 2\ :sup:`14` / q) by a constant multiply
and shift. Write z(x) = x · 2\ :sup:`14` / q. Because the shares sum to x
plus a multiple of q, and z(q) = 2\ :sup:`14`,

  Y = (y\ :sub:`0` + y\ :sub:`1` + y\ :sub:`2`) mod 2\ :sup:`14`
  = z(x) − e (mod 2\ :sup:`14`), with 0 ≤ e < 3,

because each floor drops less than 1. Neighbouring values of x are
2\ :sup:`14` / q ≈ 4.92 apart in z, more than the error span of 3, so the
integer Y of x lies in [floor(z(x)) − 2, floor(z(x))] and these ranges are
disjoint and ordered for consecutive x. That is why 14 bits,
ceil(log2(3q)), serve every width d.

Anchoring
~~~~~~~~~

For public c and width d, the x that compress to c form one interval mod q:

  lo = floor(q(2c − 1) / 2\ :sup:`d+1`) + 1,
  hi = floor(q(2c + 1) / 2\ :sup:`d+1`).

For c = 0, lo is negative and the interval wraps through zero, which the
arithmetic mod 2\ :sup:`14` handles because z(x − q) = z(x) − 2\ :sup:`14`.
The public anchor and threshold are

  A = (floor(z(lo)) − 2) mod 2\ :sup:`14`,
  W = floor(z(hi)) − floor(z(lo)) + 3,

and x is accepted exactly when (Y − A) mod 2\ :sup:`14` < W. A is subtracted
from share 0 only. A and W are computed from c and d per coefficient by public
logic. The lemmas ``lane_window`` and ``lane_interval`` of the formal notes
(``make formal``) prove the rule for every x, every c and every d in {1, 4, 5,
10, 11} against every admissible Y. For message decoding (c = 1, d = 1) the
interval is [833, 2496], A = 4097 and W = 8188.

Masked comparison
~~~~~~~~~~~~~~~~~

The three shares of Y − A enter a Boolean carry-save stage of 13 majority
gadgets, a ripple adder mod 2\ :sup:`14` of 12 gadgets, and a comparator
against the public W of 13 gadgets. One more gadget ANDs the result into the
running match flag.

.. list-table::
   :header-rows: 1

   * - stage
     - HPC2 AND
     - fresh bits
   * - carry-save
     - 13
     - 39
   * - ripple adder
     - 12
     - 36
   * - comparator
     - 13
     - 39
   * - match accumulate
     - 1
     - 3
   * - lane total, one coefficient a cycle
     - 39
     - 117

That is within the budget of the PAMS lane (40 gadgets and 120 fresh bits a
cycle). The accumulating AND keeps as many interleaved partial flags as the
gadget has cycles of latency and folds them after the last coefficient. The
final masked match bit selects K' or K-bar with one HPC2 AND a bit (768 fresh
bits), serialized over a few cycles. ``dhk_decode`` uses the same core without
the accumulate, 38 gadgets and 114 fresh bits a coefficient.

The consumer registers hold their draw between allocations. Every gadget of
the lane and the flag gadget therefore has its operands and its fresh bits
forced to zero together outside the cycles in which it holds a coefficient,
from the valid pipeline at its own depth (5 to 31 cycles after the lane
input for the 14 gadget steps, 34 for the flag gadget). Between its runs the
flag gadget's two partial flags wait in registers instead of ANDing a public
one. A held draw thus never meets an operand change, and a zero fresh-bit
input never meets a nonzero b operand. The microcode draws in every cycle in
which a gated gadget runs, which for ``dhk_decode`` is 282 cycles a message,
and assertions in ``dhk_lane_core`` and ``dhk_pams`` check both rules.

Randomness
----------

Trivium
~~~~~~~

Two unrolled Trivium instances give up to 384 keystream bits a cycle each.
Both are reseeded from the entropy port (80-bit key and IV each) in the load
phase of every job that draws randomness. In each cycle an instance advances
by the multiple of 64 bits, 0 to 384, that the current step's allocation
needs, so little keystream is generated only to be thrown away. When no
consumer draws, the instances, their outputs and every random register hold
still.

Keystream is steered into consumer registers by the allocation of the current
microcode step (``rand_alloc_t``), and a register is reloaded in the cycle
after its allocation. In one cycle a keystream bit goes to at most one
consumer register, and each consumer register bit drives exactly one gadget
input. The enabled draws never exceed 768 bits in a cycle, which
``dhk_rng`` asserts (``a_cap``) in simulation. The microcode generator has
no such check, and ``a_rand_cap`` in ``dhk_seq_draw`` leaves out the CBD
chunks of the cycle after a CBD draw.

.. list-table::
   :header-rows: 1

   * - consumer register
     - bits a cycle
   * - ``dhk_mkeccak``
     - 600
   * - ``dhk_pams``
     - 117
   * - ``dhk_decode``
     - 114
   * - ``dhk_cbd``
     - 12
   * - ``dhk_keyslot``
     - 64
   * - residue sampler, 4 chunks of 12 bits
     - 48
   * - CBD residue path, 12 chunks of 12 bits
     - 144

The peak is the masked Keccak beside a CBD draw (600 + 12 + 144 = 756 bits).
A CBD draw owns the chunks of its own cycle and the next, so no lane, no
decoder draw and no draw of the three-lane sampler falls in those cycles, and
``dhk_rng`` asserts all three rules.

Residue samplers
~~~~~~~~~~~~~~~~

There are two samplers, each with its own chunk supply and flop buffer. The
general sampler serves ``dhk_keyslot`` (masking at import and refresh) at up
to d = 3 residues a cycle from n = 4 chunks a cycle. The CBD path serves
``dhk_cbd``, which takes 18 residues at a draw and draws every second cycle,
so d = 9 a cycle on average from n = 12 chunks. Chunks below q are kept, the
buffers never stall a consumer and never pass an out-of-range value, and a
buffer that runs dry ends the job with RNG_UNDERFLOW. Until then the dry buffer
hands out zeros, so both consumers take ``o_rng_underflow`` as well. From the
first zero residue on, ``dhk_cbd`` converts no secret bit, and
``dhk_keyslot`` refreshes, writes back and streams no s-hat share. A slot whose
READ_S pass met the dry residues is left zeroized and empty.

We size both buffers with equation (2) of "Formal Verification, Integration
and Physical Evaluation of Prime-Field Masking on Silicon", section 4.2.1,
the probability that at least x of y chunks are valid, with the acceptance
chance of the paper's Mersenne-prime chunks replaced by p = 3329/4096. A
buffer of depth D that starts a window of L drawing cycles full runs dry in
the last cycle only if fewer than dL − D of the chunks pushed before it were
valid. Summing that chance over every start and length in a job gives the
bound in the table. The derivation and the assumed job lengths are in the
``dhk_rng`` unit note.

.. list-table::
   :header-rows: 1

   * - buffer
     - n, d
     - depth
     - chance of running dry in a job
   * - general sampler
     - 4, 3
     - 82
     - 2\ :sup:`-65.0`
   * - CBD path
     - 12, 9
     - 108 (six blocks of 18)
     - 2\ :sup:`-72.6`

Fresh-bit budget
~~~~~~~~~~~~~~~~

The figure that must stay under 3,000,000 for an ML-KEM-768 decapsulation
counts the bits loaded into consumer registers and sampler chunks. A residue
costs 16 bits of chunks in the general sampler and about 16 in the CBD path.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - consumer
     - allocation
     - bits loaded
   * - ``dhk_mkeccak``
     - 17 permutations × 24 rounds × 8 chi cycles × 600
     - 1,958,400
   * - ``dhk_pams``
     - 117 bits in every cycle of a row or SELECT window
     - 138,060
   * - ``dhk_decode``
     - 282 cycles × 114
     - 32,148
   * - ``dhk_cbd``
     - 12 bits a draw
     - 25,056
   * - ``dhk_keyslot``
     - z refresh, 64 bits a word
     - 512
   * - general sampler chunks
     - 48 bits in every cycle that draws residues
     - 36,864
   * - CBD path chunks
     - 144 bits in the cycle of a CBD draw and the next
     - 601,344
   * - reseed fill
     - 44 × 48 and 18 × 144
     - 4,704
   * - total
     -
     - 2,797,088

``top_decaps`` (``make test``) measures these figures for an ML-KEM-768
decapsulation, counted at the allocation and checked against the counters of
``dhk_rng``. The two instances generate 3,106,496 keystream bits for the job.

Memories
--------

Every RAM sits behind ``dhk_ram_1p`` or ``dhk_ram_1r1w``. Arrays over 4,096
bits map to ASAP7 macros. The fakeram macros are one-port without a write
mask, so a partial update reads and rewrites the whole word.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - memory
     - organisation
     - implementation
   * - polynomial bank, per share
     - 8 slots, one slot per macro, 4 coefficients a word
     - 24 fakeregfile_64x64
   * - keyslot secret store, per share
     - s-hat for 4 slots × 4 polynomials, 16 coefficients a word
     - one-port macro
   * - keyslot public store
     - t-hat, rho and H(ek) for 4 slots and the scratch region
     - one-port macro
   * - ciphertext buffer
     - up to 1568 bytes as 128-bit words
     - one-port macro
   * - XOF output buffer
     - 2 polynomials, filled and drained alternately at fixed times
     - 2 fakeregfile_64x64
   * - z shares, metadata, residue buffer, message bits
     - each under 4,096 bits
     - flops

A 1R1W slot sustains two butterflies a cycle. For distances of 4 and more two
words are read in two cycles and written in two cycles, and for distance 2 the
pair sits inside one word.

Schedule
--------

A job runs a load phase (descriptor checks, inputs, entropy), a compute phase
with no external wait, and an output phase (outputs, K, record). Errors never
branch the microcode. They stop it, and the stop path clears the working
state before the record is written.

A stop takes effect at the next step that no stream crosses, and commands
already issued run to their end with their draw windows. A draw window belongs
to the stream of the command it feeds:

* The windows of a ``dhk_cbd`` run. An eta 3 run has a second window after its
  pause, and a stop ahead of that window would leave ``dhk_cbd`` converting its
  last 75 coefficients under a held residue draw.
* The decode window, which opens 9 cycles after DECODE_OP_START.
* The window of each ``dhk_pams`` row, which opens 4 cycles after its BEGIN or
  WIDTH command.
* The residue window of each KS_READ_S and KS_FILL_S, which opens 2 and 5 cycles
  after the command and carries the link of its s\ :sub:`j` run.

Without these links a stop in the few cycles between a lane command and its
window would leave the lane running through all 256 coefficients on one held
draw. Assertions in ``dhk_seq`` (a_stop_after_cbd_windows,
a_stop_after_lane_windows and a_stop_after_residue_window) check that no stop
falls while one of these windows is still to be loaded. With the links, a stop
that arrives just after DECODE_OP_START in DECAPS-512 waits up to 296 cycles
for its barrier, and one just after a row command up to 261 cycles. Both are
well inside the longest compute stretch without a barrier (J beside the
decryption, 1,464 cycles in DECAPS-512).

The IMPORT window is the exception, because the load it feeds spans the whole
program and has no stream to link to. The step of the closing RNG_CLEAR closes
it, so no keyslot or residue draw follows the clear (assertion
a_no_keyslot_draw_after_clear). It also closes at a stop, while beats of the dk
can still be on their way (the z words behind the H(ek) words in the word
splitter, when HASH_MISMATCH stops the job).
The sequencer therefore raises ``o_ks_stop`` in every DRAIN cycle, and
``dhk_keyslot`` ends the load on it and drops every later beat before the
refresh gadgets. The slot is zeroized by the DISCARD of the clear program.

An abort, a soft reset or FATAL must not let K out after it has taken effect,
although the request reaches ``dhk_seq`` two cycles later. ``dhk_host``
therefore drives a stop straight to ``dhk_dma``, registered once, and
``dhk_dma`` withdraws a K address that has not yet been shown on the port.
The clear program ends with a DMA_ABORT that zeroes every buffer word which
took s-hat or z bytes, and ``dhk_dma`` zeroes its whole buffer after reset.

Internal faults
~~~~~~~~~~~~~~~

The microcode times every unit, so a unit that cannot take a command has
fallen off the schedule, most likely because a stream beat was lost. Each unit
drops such a command and pulses ``o_fault``, and ``dhk_rng`` does the same for
a draw while it holds no completed reseed. ``dhk_seq`` also compares the busy
of the six units whose work it times with the end of each enable window. Any
of these stops the job as an error does, and ``dhk_host`` enters FATAL with
STATUS.FAULT set, so the job writes no record and no output. Every clear
command is taken in any state and returns its unit to idle, so the clear
program of a soft reset recovers the engine without ``i_rst_n``. The waits of
a job that has met a fault end at once, because a unit that dropped a command
never reports its done.

Decapsulation
~~~~~~~~~~~~~

1. ``dhk_dma`` loads c into the ciphertext buffer and decompresses u into every
   engine and v into engine 0 only.
2. Each engine transforms its own copy of u. Public work is repeated in every
   engine so that nothing moves between domains.
3. w-hat accumulates s-hat\ :sub:`j` ∘ u-hat\ :sub:`j` with s-hat streamed
   from the secret store, which refreshes it in the same pass. After the
   inverse NTT, engine 0 forms v − w\ :sub:`0` and engines 1 and 2 negate their
   shares.
4. ``dhk_decode`` turns w into the Boolean shares of m'. J(z ‖ c) runs in
   ``dhk_mkeccak`` during steps 2 to 4.
5. G(m' ‖ h) gives K' and the seed r.
6. PRF and ``dhk_cbd`` give the r polynomials, which are transformed. Each row
   i of u' accumulates A-hat\ :sub:`ij` ∘ r-hat\ :sub:`j` with A-hat streamed
   from ``dhk_xof``, is inverse transformed, and gets e1\ :sub:`i`, sampled
   just before it is added. v' is formed the same way from t-hat, with e2
   sampled after the last row and Decompress\ :sub:`1`\ (m') added.
7. u' and v' stream into ``dhk_pams`` against c. The match bit selects K' or
   K-bar.
8. Banks, lane registers, the message register and the Keccak state are
   cleared before the job ends.

SampleNTT squeezes a fixed five blocks per polynomial, so its time does not
depend on rho. The chance of fewer than 256 accepted values in 840 bytes is
below 2\ :sup:`-250`, and if it happens the job ends with XOF_LIMIT.

Encapsulation loads the peer's ek into the scratch region (modulus check and
H(ek) as it streams), runs steps 5 and 6 with m from the entropy port, and
unmasks u and v for Compress and encoding. Key generation runs G(d ‖ k),
samples s and e, forms t-hat = A-hat ∘ s-hat + e-hat, unmasks t-hat and rho,
writes ek, hashes it and fills the keyslot. Import decodes and masks s, checks
the ek part and H(ek), and fills the keyslot.

Slot maps
~~~~~~~~~

At k = 4, sampling every error polynomial before the products would need more
than the eight slots of a bank, so error terms are sampled just before use.
The maps below hold in every engine and follow the program listing of
``rtl/seq/dhk_seq_rom_gen.py``. Slots that are not listed are unused.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - program
     - phase
     - slots
   * - DECAPS
     - decrypt
     - 0 to k−1: u\ :sub:`j`, then u-hat\ :sub:`j`. 4: w-hat, then w. 5: v
       (engine 0), zero elsewhere.
   * - DECAPS, ENCAPS
     - re-encrypt
     - 0 to k−1: r-hat\ :sub:`j`. 4: row accumulator, then u'\ :sub:`i` or
       v'. 6: e1\ :sub:`i`, then e2. 7: Decompress\ :sub:`1`\ (m').
   * - KEYGEN
     - key
     - 0 to k−1: s-hat\ :sub:`j`. 4: row accumulator, then t-hat\ :sub:`i`.
       5: e\ :sub:`i`, then e-hat\ :sub:`i`.

IMPORT and ZEROIZE do not use the banks. ``dhk_poly`` asserts that its two
channels never share a slot (a_load_slot_apart, a_read_channels_apart). A
check that no live slot is overwritten across commands is not built.

Estimated cycles
~~~~~~~~~~~~~~~~

For an ML-KEM-768 decapsulation, doorbell to interrupt with memory at 100
cycles' latency, we estimate:

.. list-table::
   :header-rows: 1

   * - phase
     - work
     - cycles (estimate)
   * - load
     - descriptor, c
     - 300
   * - decrypt
     - 3 NTT, 3 products, inverse NTT, decode, J alongside
     - 2,900
   * - G
     - one masked permutation
     - 300
   * - re-encrypt
     - first r, 3 NTT, 12 products, 4 inverse NTT, lane streams
     - 7,300
   * - output
     - selection, K, record
     - 250
   * - total
     -
     - 11,000 to 11,800

The figures rest on a transform of about 460 cycles, a product of about 270
cycles, a masked permutation of about 264 cycles (24 rounds of 11), one CBD
coefficient every two cycles, and one lane coefficient a cycle. The limit is
14,000 cycles, and the testbench measures it.

The compute phase that the program listing fixes (``make seq-rom``) and the
job measured from doorbell to interrupt (``make test``) are both longer than
the estimate above. Their figures are in the cycle-count table of the
``dhk_seq`` unit notes.

Power
-----

``dhk_seq`` drives one clock enable per unit through the clock-gate wrapper
while a program runs. ``dhk_host`` is never gated. It enables ``dhk_seq``
while a job is taken, a sweep is pending, or an abort or soft reset is in
progress, and it enables ``dhk_dma`` by itself for descriptor fetches and
record writes, so the first doorbell after idle can wake the engine. When
nothing is queued or outstanding every other clock is stopped and every RAM
is idle. During reset every gate is forced open so that the synchronous reset
reaches every flop.

Every gate of a unit below ``dhk_seq`` takes its bit of ``o_unit_en`` as it is,
and no enable rule lives in the glue of ``dhk_top``. The rules are these:

* A command enables its unit from its issue cycle for the enable count of its
  step, and a command that runs until its done (a DMA transfer, a reseed or
  secret draw, a keyslot load or key output) up to and including the done.
* A keyslot read stays enabled until its last beat has left, so that its valid
  falls (259 cycles for KS_READ_T, 11 for KS_READ_RHO and KS_READ_HEK).
* K reaches ``dhk_keyslot`` from ``dhk_pams`` or from G without a command of
  its own, so the program issues KS_NOP with one enabled cycle at that beat.
* ``dhk_rng`` is enabled in every cycle that allocates fresh bits and in the
  cycle after it, because the consumer registers load at the end of the
  allocation cycle and a CBD residue draw takes its second chunk in the next.
* ``dhk_keyslot`` is also enabled while its ``o_busy`` is high and during the
  reset sweep.

``python3 rtl/seq/dhk_seq_rom_gen.py --enables`` (``make seq-enables``) prints
the enabled cycles of each unit in one job from the program listing. We count
from the cycle the job is taken to ``o_job_done``, with the memory policy for
the K output. A figure with "+ W" is the fixed part only, because the unit is
also enabled while a step of the load or output phase waits on memory, the
entropy source, the key bus or a keyslot load from memory (``dhk_dma`` for
every LOAD, WRITE and STORE_K, ``dhk_rng`` for RESEED and SECRET and for the
keyslot draw of IMPORT, ``dhk_keyslot`` for IMPORT, LOAD_EK, FILL_Z and
KEY_OUT). The units without "+ W" have the same figure in every job of a
program. The keyslot figures leave out cycles in which only its ``o_busy``
holds the enable. For DECAPS at all three sets, the enabled cycles that
``top_decaps`` (``make test``) prints for the units without "+ W" equal the
table.

===========  =========  ======  =====  ======  =======  =====  ==========  =====  =========
Program      dma        poly    pams   decode  mkeccak  xof    rng         cbd    keyslot
===========  =========  ======  =====  ======  =======  =====  ==========  =====  =========
ZEROIZE      0          0       0      0       0        0      0           0      386
IMPORT-512   1,191 + W  0       0      0       0        179    3 + W       0      3 + W
IMPORT-768   1,771 + W  0       0      0       0        254    3 + W       0      3 + W
IMPORT-1024  2,351 + W  0       0      0       0        329    3 + W       0      3 + W
DECAPS-512   1,688 + W  9,389   905    298     6,243    1,577  6,336 + W   3,658  1,071 + W
DECAPS-768   2,262 + W  12,867  1,202  298     8,167    3,150  8,168 + W   4,280  1,590 + W
DECAPS-1024  2,858 + W  17,340  1,499  298     10,542   5,249  10,434 + W  5,350  2,109 + W
ENCAPS-512   1,454 + W  6,864   0      0       4,549    1,747  4,355 + W   3,658  521 + W
ENCAPS-768   2,039 + W  9,609   0      0       5,628    3,395  5,446 + W   4,280  780 + W
ENCAPS-1024  2,624 + W  13,349  0      0       7,157    5,569  6,903 + W   5,350  1,039 + W
KEYGEN-512   667 + W    5,890   0      0       4,238    1,753  4,007 + W   3,036  1,081 + W
KEYGEN-768   992 + W    8,631   0      0       4,868    3,401  4,804 + W   3,210  1,609 + W
KEYGEN-1024  1,317 + W  12,578  0      0       6,398    5,575  6,329 + W   4,280  2,137 + W
===========  =========  ======  =====  ======  =======  =====  ==========  =====  =========

Verification hooks
------------------

* Each stream between units exposes its shares, so the testbench can
  recombine them and compare with the model's intermediates.
* A two-copy miter of ``dhk_seq`` is proved unbounded, and every unit that
  takes secret or ciphertext data has a two-copy miter of its own. The
  handshakes of the whole engine rest on their composition, which the formal
  notes argue on paper. The miter of the whole ``dhk_top`` is bounded and
  ends inside the reset sweep. The sampler in
  ``dhk_xof`` accepts values in a pattern set by the public rho, but its
  buffers swap at fixed times, so the handshakes do not depend on the key.
* The lane and the message decoder are proved over all share values for d in
  {1, 4, 5, 10, 11}, in parts that compose (SymbiYosys tasks and SMT-LIB
  lemmas, see the formal notes).
* A Yosys select query on the synthesized netlist (``make netlist-check``,
  outside CI) shows that each random bit drives exactly one gadget input, and
  that no share's cone reaches another share except through the share gates
  of the unmask points.
