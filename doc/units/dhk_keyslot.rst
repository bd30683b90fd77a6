dhk_keyslot
===========

Design
------

dhk_keyslot holds four resident keys and a scratch region for the peer key of an
encapsulation. A key is kept as three arithmetic shares of s-hat, three Boolean shares
of z, and the public t-hat, rho and H(ek). The unit also holds the shared secret K
between its computation and its delivery, and it is the unmask point of K under the
memory policy.

The unit is built from four stores that run independently, so that s-hat, z and t-hat
of one slot can stream at the same time:

- ``dhk_keyslot_secret`` holds s-hat, one RAM bank per share domain, and contains the
  only arithmetic refresh gadget of the unit.
- ``dhk_keyslot_z`` holds z in flops per share domain, with a Boolean refresh gadget
  (``dhk_keyslot_ref_bool``).
- ``dhk_keyslot_public`` holds t-hat, rho and H(ek) of the four slots and the scratch
  region in one RAM.
- ``dhk_keyslot_key`` holds the shares of K, the memory unmask point and the key bus.

The top module ``dhk_keyslot`` decodes the commands, keeps the slot metadata, steers the
load streams into the stores and runs the zeroize and the reset sweep.

Every share of s-hat is a canonical residue. A coefficient enters the secret store
through the refresh gadget and leaves it, on every use, through the same gadget, so
the store never holds a sharing that has been used.

Memory organisation
-------------------

============  ========================================  ==========================  ======
Store         Organisation                              Macro                       Count
============  ========================================  ==========================  ======
s-hat         256 words of 192 bits per share domain,   fakeram7_256x32, six side   18
              16 coefficients a word                    by side per domain
t-hat, rho,   2,048 words of 39 bits, three             fakeram7_2048x39            1
H(ek)         coefficients or one 32-bit word a word
z             4 slots x 8 words x 32 bits per domain    flops (1,024 per domain)    none
metadata      valid, parameter set, policy per slot     flops                       none
K             three 256-bit shares                      flops                       none
============  ========================================  ==========================  ======

The secret store needs 4 x 4 x 256 x 12 = 49,152 bits per domain. Six 256 x 32 macros
hold exactly that with no unused bit and take less area (about 2,100 um2 a domain) than
one 256 x 256 macro with a quarter unused (2,800 um2) or one 2048 x 39 macro
(3,400 um2). Word ``{slot, poly, w}`` (8-bit address) holds coefficients 16w to
16w + 15, coefficient 16w + c in bits 12c to 12c + 11, and macro m holds bits 32m to
32m + 31 of the word.

The public store needs 5 x (4 x 256 x 12 + 512) = 64,000 bits, which one 2048 x 39 macro
holds with three coefficients a word. Region r (slots 0 to 3, scratch region 4) starts
at word 384r:

=============  ===========================  ===========================================
Offset         Content                      Layout
=============  ===========================  ===========================================
86j to 86j+85  t-hat_j, j = 0 to 3          coefficient 3w + c in bits 12c to 12c + 11
                                            of word 86j + w, coefficient 255 alone
344 to 351     rho                          one 32-bit word each, bits 31:0
352 to 359     H(ek)                        one 32-bit word each, bits 31:0
=============  ===========================  ===========================================

Unused bits are written as zero. Word i of rho, H(ek) or z is bytes 4i to 4i + 3 of the
32-byte string, least significant byte first.

Ports
-----

All streams have a valid and no ready. Load streams may have gaps, and the unit takes a
beat in every cycle its valid is high. Read streams run at the fixed cycles given under
Timing. Every output stream is zero in the cycles in which its valid is low.

====================  ===  ===================  ==============================================
Port                  Dir  Type                 Description
====================  ===  ===================  ==============================================
i_clk                 in   logic                Clock
i_rst_n               in   logic                Synchronous reset, active low
i_cmd_valid           in   logic                Command strobe from dhk_seq, one cycle
i_cmd                 in   ks_cmd_t             Command, read in the i_cmd_valid cycle
i_abort               in   logic                Abort or soft reset, one cycle
i_abort_zeroize       in   logic [3:0]          Slots to zeroize, read with i_abort
i_stop                in   logic                Job stopped (DRAIN of dhk_seq), ends a load
i_kb_timeout          in   logic [31:0]         KEYBUS_TIMEOUT register
i_coef_valid          in   logic                Public coefficient (s on IMPORT, t-hat)
i_coef                in   coef_t               Below q
i_coef_sh_valid       in   logic                Shared s-hat coefficient from dhk_poly
i_coef_sh             in   coef_sh_t            Each share below q
i_word_valid          in   logic                Public word (rho, H(ek), z on IMPORT)
i_word                in   word32_t
i_word_sh_valid       in   logic                Shared z word (key generation)
i_word_sh             in   word32_sh_t
i_hash_valid          in   logic                H(ek) check result from dhk_xof, one cycle
i_hash_equal          in   logic                The stored H(ek) equals the hash of ek
i_res_valid           in   logic                Fresh residues present
i_res                 in   residues_t           Three fresh residues below q
i_res_dry             in   logic                Residue supply ran dry (o_rng_underflow)
i_rand                in   logic [63:0]         Fresh bits for z (RAND_W_KEYSLOT)
o_s_valid             out  logic                s-hat stream to dhk_poly
o_s                   out  coef_sh_t            Share i from domain i
o_z_valid             out  logic                z stream to dhk_mkeccak
o_z                   out  word32_sh_t
o_t_valid             out  logic                t-hat stream
o_t                   out  coef_t
o_word_valid          out  logic                rho or H(ek) stream
o_word                out  word32_t
i_key_valid           in   logic                K from the selection or from G
i_key                 in   key_sh_t
o_key_mem_valid       out  logic                Unmasked K for dhk_dma, one cycle
o_key_mem             out  key_t
o_kb_valid            out  logic                Key bus
i_kb_ready            in   logic
o_kb_share0..2        out  key_t
o_kb_tag              out  tag_t
o_slot_valid          out  logic [3:0]          Slot holds a key
o_slot_pset           out  logic [3:0][1:0]     Parameter set of each slot
o_slot_policy         out  logic [3:0]          1 = key bus
o_load_done           out  logic                Every beat of a load has been stored
o_key_done            out  logic                K delivered, taken or timed out
o_kb_timeout          out  logic                The offer was withdrawn on timeout
o_zeroize_busy        out  logic                A zeroize is pending or running
o_sweep_done          out  logic                The reset sweep has finished
o_busy                out  logic                Store, load, zeroize, K output or K at a stop
o_fault               out  logic                One-cycle pulse after a command dropped
                                                because its store was busy (see Faults)
====================  ===  ===================  ==============================================

Commands
--------

``ks_cmd_t`` is a packed struct of 29 bits in rtl/keyslot/dhk_keyslot_pkg.sv, most
significant field first: op (28:24), region (23:21), poly (20:19), pset (18:17), policy
(16) and tag (15:0). Region is a slot (0 to 3) or the scratch region (4). Policy is the
effective policy of the job, which dhk_host fixes at its descriptor checks.

===========  ===  ==================  ================================================
op           #    Fields              Effect
===========  ===  ==================  ================================================
KS_IMPORT    1    region, pset,       Clears the slot's valid bit and takes a dk:
                  policy              k x 256 s and k x 256 t-hat on i_coef, then rho,
                                      H(ek) and z (24 words) on i_word
KS_OPEN      2    region, pset,       Clears the slot's valid bit for key generation
                  policy
KS_LOAD_EK   3    pset                Takes k x 256 t-hat on i_coef and 8 rho words
                                      on i_word into the scratch region
KS_FILL_S    4    region, poly        Takes 256 shared s-hat_j on i_coef_sh
KS_FILL_T    5    region, poly        Takes 256 t-hat_j on i_coef
KS_FILL_RHO  6    region              Takes 8 rho words on i_word
KS_FILL_HEK  7    region              Takes 8 H(ek) words on i_word
KS_FILL_Z    8    region              Takes 8 shared z words on i_word_sh
KS_COMMIT    9                        Ends an IMPORT or key generation
KS_DISCARD   10   region              Zeroizes the slot, and ends an open load with
                                      an error
KS_ZEROIZE   11   region              Zeroizes the slot
KS_READ_S    12   region, poly        Streams s-hat_j and refreshes it in place
KS_READ_Z    13   region              Streams z and refreshes it in place
KS_READ_T    14   region, poly        Streams t-hat_j
KS_READ_RHO  15   region              Streams rho
KS_READ_HEK  16   region              Streams H(ek)
KS_KEY_OUT   17   region, encaps,     Delivers K by the effective policy
                  policy, tag
===========  ===  ==================  ================================================

A load (IMPORT, LOAD_EK and the FILL commands) ends with one o_load_done pulse one to
three cycles after its last beat, and only one load runs at a time. The beats of an
IMPORT go to the store that their position in the dk names, so the coefficient and word
ports must never carry a beat in the same cycle. A command for a store must not be
issued while that store is busy with an earlier command (see Timing). Such a command is
dropped and reported on o_fault, as described under Faults. An assertion checks that no
command arrives during the sweep. A command may arrive while a zeroize runs, as described
under Slot state.

Slot state
----------

IMPORT and OPEN clear the target's valid bit in the cycle after the command. An IMPORT
may follow an OPEN of the same slot, so a job can clear the valid bit before its first
load and still take the dk stream later. COMMIT sets it, and stores the parameter set
and the policy given with the IMPORT or OPEN, only when the load has finished and, for IMPORT,
exactly one hash result arrived with i_hash_equal set. Any other ending zeroizes the
target and leaves it empty. Such endings are DISCARD, a COMMIT that fails these
conditions, and i_abort while the target is open.

DISCARD zeroizes the slot it names whether or not a load is open. The sequencer sends it
from the clear program of every IMPORT or KEYGEN that ends other than OK, and an IMPORT
can fail in its first load or in the reseed, before KS_IMPORT has reached the unit.
Apart from that, a slot that has not been opened is changed only by ZEROIZE or by
i_abort_zeroize, so a job refused by its descriptor checks or aborted while queued
leaves it as it was. A command other than a read that arrives in the same cycle as
i_abort is dropped, so an IMPORT or OPEN issued in that cycle leaves its slot unchanged.
A read in that cycle is taken, for the reason given under Masking and refresh.

A zeroize clears the slot's valid bit, parameter set and policy in the cycle after the
request, then writes zero to its secret words, all 384 words of its public region and its
z flops. It waits until every store is idle, so a read that was running at an i_abort
finishes first. o_zeroize_busy is low again 386 cycles after a KS_ZEROIZE command when no
other zeroize is pending. The host must hold the next job while o_zeroize_busy is high.

A zeroize gives way to a command that needs any of the three stores. The command takes
its store in its usual cycle, the region goes back to pending, and the zeroize
starts again from its first word once every store is idle. An abort starts the zeroize
of its mask at once, but the job runs on to its next barrier, so its reads can arrive
while that zeroize runs. The slot's valid bit stays clear and o_zeroize_busy stays high
throughout, and a_zeroize_gives_way checks the hand-over.

A KEYGEN fill can arrive after an abort or discard has closed its load, because the job
runs on to its next barrier. The fill is written as usual and its slot is queued for
another zeroize, since the first one may already have finished. a_fill_invalid_slot
checks that a fill never lands in a valid slot.

A READ_S pass that meets dry residues empties its slot, as described under Dry residues.

After i_rst_n every slot is empty, and the sweep zeroizes the five regions one after
the other and clears K. o_sweep_done is set by the 1,925th rising edge with i_rst_n
high, and no command may be issued before it.

Timing
------

All cycles count from the i_cmd_valid cycle, which is cycle 0. "Free" is the first
cycle in which the store takes its next command.

===========  ==========================================  ======
Command      Stream                                      Free
===========  ==========================================  ======
KS_READ_S    o_s coefficient n in cycle 4 + n            260
KS_READ_Z    o_z word w in cycle 2 + w                   10
KS_READ_T    o_t coefficient n in cycle 3 + n            258
KS_READ_RHO  o_word word w in cycle 3 + w                10
KS_READ_HEK  o_word word w in cycle 3 + w                10
KS_KEY_OUT   o_key_mem_valid in cycle 3 (memory)         4
KS_KEY_OUT   o_kb_valid from cycle 1 (key bus)           none
KS_ZEROIZE   o_zeroize_busy low in cycle 386             386
===========  ==========================================  ======

n runs from 0 to 255 and w from 0 to 7, in natural order, and each stream's valid is
high for exactly those cycles.

Randomness
----------

The residues on i_res are used in these cycles only, and i_res_valid must be high in
each of them:

- KS_READ_S: cycles 3 to 258, three residues a coefficient.
- IMPORT s beats and KS_FILL_S beats: the cycle after each beat, three residues a
  coefficient.

i_rand is used in cycles 1 to 8 of KS_READ_Z and in the cycle of each z beat of IMPORT
and KS_FILL_Z, 64 bits a word. The sequencer keeps the keyslot allocation on for the
whole load of an IMPORT, because the beats arrive at times set by memory. An
ML-KEM-768 decapsulation draws 2,304 residues for s-hat and 512 bits for z.

Dry residues
------------

When the residue buffer of dhk_rng runs dry, it hands out zero residues with i_res_valid
high and raises o_rng_underflow at the same edge. dhk_top wires the flag to i_res_dry. It
stays high until the next reseed, and the sequencer ends the job with RNG_UNDERFLOW at its
next barrier. A refresh under zero residues returns the sharing it was given, and an IMPORT
coefficient would enter the store as (s, 0, 0), so the secret store treats every residue
from the first cycle with the flag high up to its next command as dry:

- zero enters the refresh gadget, operand and residues alike, in place of the coefficient,
  already in the cycle in which the flag rises,
- no refreshed word is written to the RAM, including the word in which the flag rose,
- the pass or write keeps its schedule, so o_s_valid still runs for 256 cycles (with zero
  shares) because dhk_poly takes the stream at fixed cycles, and a write still counts its
  beats and gives o_load_done.

A READ_S pass has zeroed each word it read before the write-back, so after a dry draw the
slot is missing words. Its valid bit, parameter set and policy are cleared in the cycle
after the first dry residue, and the whole slot is zeroized once the stores are idle, as
for a ZEROIZE. The DECAPS record says RNG_UNDERFLOW, and a later DECAPS of the slot gets
SLOT_EMPTY. An IMPORT or key generation fill that meets a dry draw stores no s-hat word, and
the load can no longer commit. A COMMIT would zeroize the target as any failed ending does,
but the sequencer sends none for a failed job, and its DISCARD zeroizes the target.

The z store takes its fresh bits from the keystream of dhk_rng, which does not run dry, so
its refresh is not gated.

a_no_write_under_dry_draw (in dhk_keyslot_secret) checks that no RAM write carries data
from the first dry residue to the next command, and a_no_share_under_dry_draw that o_s is
zero from the cycle after. a_dry_pass_empties_slot and a_no_commit_after_dry_write check the
slot state.

Masking and refresh
-------------------

The refresh is the ring refresh of ``dhk_ref_arith``. A public s coefficient enters it
as the sharing (s, 0, 0), so the stored shares are s + r0 - r2, r1 - r0 and r2 - r1,
and any two of them are uniform and independent. A keygen coefficient enters with its
own shares. z is masked and refreshed with two fresh words r1 and r2. Share 0 takes r1
and then r2, share 1 takes r1 and share 2 takes r2.

The pipeline keeps the transition rule as follows:

- The refreshed sharing goes to a write buffer and to o_s, and never to a register that
  held the old sharing. The RAM output register, the refresh input register and the
  gadget output register each see coefficient n and then coefficient n + 1.
- Word w of a READ_S pass is read in step 16w, written with zero in step 16w + 3 and
  written back refreshed in step 16w + 18, where step s is cycle s + 1, so the RAM word goes from the old sharing
  through zero to the new one. The last read of the pass returns to word 15 after its
  zero write, so the RAM output register ends the pass at zero. A zeroize ends with the
  same kind of read.
- A z word is cleared in the cycle it enters the gadget and written back from the
  gadget output one cycle later.

Assertions check the zero write before each refreshed write, the zero RAM output after
a pass and a zeroize, and the zero z word before each write-back.

An i_abort does not stop a read. Every read stream runs to its end with its refresh and
its usual timing, because its consumer in dhk_poly, dhk_xof or dhk_mkeccak was commanded
beside it, and the sequencer keeps running the job, randomness windows included, up to
the next barrier. A stream cut short would leave that consumer taking coefficients that
never come. An abort ends a load, withdraws a key-bus offer and clears K.

i_stop ends an open load in the same way and drops K, as described under Shared
secret, but does nothing else. The sequencer raises it from the cycle after a job
stops, when the IMPORT window that draws the refresh bits and the residues of the load
has already closed. Beats can still arrive then, for example z words that the word
splitter of dhk_top holds when a HASH_MISMATCH stops the job. A beat in a cycle with
i_abort or i_stop is dropped before it reaches the refresh of s or z, and so is every
later beat of the stopped load. The slot stays open for the KS_DISCARD of the
clear program, which zeroizes it. a_no_gadget_beat_after_stop checks that no write beat
enters either refresh from an abort or a stop up to the next load command.

Shared secret
-------------

i_key_valid loads the three shares of K, and KS_KEY_OUT delivers them where the policy
field of the command says. The unit reads neither KEYBUS_LOCK nor the slot policy here.
Both are applied once, at the descriptor checks, and a lock set later must not change
the delivery of a job that is already running.

- Memory. The ``dhk_unmask_bool`` enable is raised in cycle 1, the shares pass its gates
  in cycle 2 and o_key_mem_valid is high with K in cycle 3. K is cleared after cycle 2.
  The enable is never raised in any other case, and o_key_mem is zero outside that
  cycle. o_busy stays high through cycle 3, so the clock runs until the unmask output
  is zero again, even when an abort has ended the wait of the sequencer.
- Key bus. o_kb_valid rises in cycle 1 with the three shares and the tag, which stay
  stable until the offer ends. Valid falls in the cycle after the transfer, or in the
  cycle after i_abort. If i_kb_ready stays low, valid is high for exactly T cycles,
  where T is i_kb_timeout sampled in cycle 0 and a value of 0 counts as 1, and
  o_kb_timeout pulses as it falls. K is cleared whenever the offer ends, and the shares
  and tag are zero while valid is low.

o_key_done pulses when K has been unmasked, taken or withdrawn on timeout. An abort
clears K at once and cancels a memory output issued in the same cycle. A memory output
already under way finishes, because a K burst that has started must be completed.

A job that stops for any reason also drops its K while i_stop is high. The job stops at
its next barrier, but dhk_pams and dhk_mkeccak run on to the end of their enable windows,
so the selected K or the K of G can reach i_key_valid during the drain. The keyslot clock
is normally gated then, but a zeroize from the abort mask keeps it running, and K would
otherwise be loaded. In every i_stop cycle with no memory output under way and no offer
up, the key register is cleared, and a K arriving in that cycle is not kept. An ENCAPS
holds K from G through its whole re-encryption, and an error stop in that span has no
i_abort, so o_busy is held high in the stop cycle while K is held. This opens the clock
for the cycle that clears it. The drain lasts until every enable window has closed, so
no K can arrive after it. a_key_dropped_at_stop in dhk_keyslot_key checks that the key
register is zero in the cycle after such a stop cycle.

Faults
------

A command is dropped, and o_fault pulses in the next cycle, when the resource it needs is
still held by an earlier command:

================================================  =================================
Command                                           Dropped while
================================================  =================================
KS_IMPORT                                         a load is open, or the secret,
                                                  public or z store runs a read or
                                                  a write
KS_LOAD_EK, KS_FILL_T, KS_FILL_RHO, KS_FILL_HEK   a load is open, or the public
                                                  store runs a read or a write
KS_FILL_S                                         a load is open, or the secret
                                                  store runs a pass or a write
KS_FILL_Z                                         a load is open, or the z store
                                                  runs a read or a write
KS_READ_S                                         the secret store runs a pass or
                                                  a write
KS_READ_Z                                         the z store runs a read or a
                                                  write
KS_READ_T, KS_READ_RHO, KS_READ_HEK               the public store runs a read or
                                                  a write
KS_KEY_OUT                                        a key-bus offer is up or a memory
                                                  output runs (cycles 1 to 3)
================================================  =================================

A load is open from its command to its o_load_done, and a store is held up to its Free
cycle under Timing. Each of these commands would otherwise be lost, because the store
ignores a start while it is busy, or worse, a second load would overwrite the beat counts
of the first. A dropped command starts nothing and changes no slot state, and the command
under way keeps its values and its timing (a_slip_starts_nothing, a_fault_on_slip and
a_fault_only_after_slip).

Commands that are dropped or deferred by a rule of the design, and those that need no
store, never raise o_fault:

- Every command other than a read in the cycle of i_abort, as under Slot state. A read in
  that cycle is taken as usual, so it is reported when its store is busy.
- A store command that meets a zeroize. The zeroize gives way and starts again later.
- KS_NOP, KS_OPEN, KS_COMMIT, KS_DISCARD and KS_ZEROIZE, which need no store. A COMMIT in
  mid-load fails the load by the rule under Slot state, and a ZEROIZE or DISCARD is queued.
- Beats after a stop, which are not commands.

KS_DISCARD is the unit's clear in the clear program. It is taken in any state and ends an
open load at once, but it cannot return the unit to idle by itself, for two reasons. It
starts the zeroize of its slot (KS_ZEROIZE_LATENCY, 386 cycles), and a read that is under
way must run to its end, because its consumer was commanded beside it. The clear program
also sends it only for an IMPORT or KEYGEN. The unit returns to idle on its own within a
bound instead: i_stop or i_abort ends an open load, a read ends by its Free cycle (at most
KS_READ_S_FREE, 260 cycles), a memory output after 4 cycles and a key-bus offer on its
transfer, on i_abort or on its timeout, and each pending zeroize takes 386 cycles. The
sequencer's wait for idle units covers all of it through o_busy.

Verification
------------

dv/unit/keyslot drives the unit from a C++ testbench on seed 20261. Expected values
come from the stimulus and from the reference model. The s coefficients are taken
through ``dhk::byte_decode`` from raw 12-bit values that include 3329 to 4095, and H(ek)
is ``dhk::sha3_256`` of the encoded ek. The testbench checks:

- the sweep length, and that every store reads zero after it and after a reset in
  mid-stream,
- import of three keys at all three sizes with random gaps, then every s-hat
  coefficient recombined against the input, every share below q, no share equal to the
  value more often than chance allows, and every share changed by the refresh while
  the value stays, over two passes,
- z, t-hat, rho and H(ek) read back, and three stores streaming at once,
- the valid-bit rules after a hash mismatch, a commit without a hash result, a commit in
  mid-load, an abort in mid-load, an IMPORT in the cycle of an abort, a discard in
  mid-load, a discard with no load open, an IMPORT after the OPEN of its slot, an abort
  with and without a zeroize mask, a ZEROIZE, and an IMPORT under the lock,
- a stop in the z words of an IMPORT with a wrong hash, with z words still presented in
  and after the stop cycle: no load done, the unit idle at once, and the slot zero after
  the DISCARD,
- that READ_S, READ_Z and READ_T streams run to their end through an abort with the
  key's values, that a READ_RHO issued in the cycle of an abort runs in full, and that
  s-hat and z are intact after it,
- a READ_S and then a READ_T during the zeroize of an abort mask, each with the key's
  values, and the masked region zero at the end,
- key generation fill, and the scratch region,
- K under the memory policy, and that the unmask output is zero in every other cycle of
  the run,
- the key bus with a sink that takes K, a sink that holds ready low until the timeout
  (50 and 0), withdrawal on abort, and the lock,
- a K held at a stop: o_busy high in the stop cycle and low after it, and a memory output
  of zero afterwards, and the same zero output for a K presented in a stop cycle,
- every stream latency and busy time in the tables above,
- a READ_S pass with dry residues from coefficient 34 on: 256 beats, the first ones with the
  key's values and every later one with zero shares, the slot empty at once and zero after
  the zeroize, other slots kept,
- an IMPORT under dry residues: one load done, the COMMIT refused and the slot zero, then a
  new IMPORT of the same key read back over two passes.

Two named cases follow, on a key imported after a second sweep:

- command_slip: READ_S issued 1, 100 and 259 cycles into a READ_S, READ_RHO into a READ_T,
  READ_T into a READ_HEK and READ_Z into a READ_Z, each with one o_fault pulse and the
  first stream complete, correct and free at its documented cycle. Beside a LOAD_EK into the
  scratch region, FILL_Z, READ_T of the scratch region, FILL_T and IMPORT are dropped with
  one pulse each while a READ_S of the other store is taken, the load gives one load done,
  no slot changes, no zeroize is queued and the scratch region holds the ek. A KS_KEY_OUT
  into a held offer is dropped and the offer keeps its payload and its timeout. A FILL_T
  and a READ_RHO in the cycle of an abort raise no fault, and neither does a READ_T that
  meets the zeroize of the abort mask. s-hat, z, t-hat, rho and H(ek) of the slot are then
  read back against the key.
- discard_while_busy: a DISCARD 100 beats into an IMPORT ends the load with no load done
  and the unit idle within 386 cycles, and the slot reads zero. A DISCARD of another slot
  during a READ_S lets the stream finish with the key's values, and the unit is idle once
  the zeroize is done. No fault is raised.

keyslot_miter_sva also issues reads and key outputs beside the loads of its random run,
which the unit drops or takes by the store they need, and checks that o_fault agrees
between the copies. The slot check (keyslot_sva and dv/formal/keyslot_slot.sby) asserts
that no legal command sequence raises o_fault.

The residues of the testbench are distinct in every cycle, so the ring refresh moves
every share. The transition rule is checked by the assertions only, because it is not
visible at the ports.
