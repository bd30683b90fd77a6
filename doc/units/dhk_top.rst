dhk_top
=======

Design
------

dhk_top holds the eleven units, one clock gate per unit clock and the glue that joins unit
streams whose widths or timing differ. Apart from wiring, dhk_top itself holds only the
source muxes of a few public streams. Every register outside the units sits in a small
module in ``rtl/top``, and every such module keeps each share domain in its own register
and never combines shares.

The glue registers are clocked by the gated clock of dhk_seq, because every one of
them changes only during a job or the reset sweep, when dhk_seq runs. While the engine
is idle they hold still together with the units.

Clock enables
-------------

dhk_host is the only unit on the free-running clock. Every other unit has its own
dhk_clock_gate. i_test_en of every gate is the inverse of i_rst_n, so all gates are open
while reset is asserted and the synchronous reset reaches every flop. The enables of the
units below dhk_seq come from o_unit_en unchanged. The allocation cycles of dhk_rng, the
last beat of a keyslot read and the K beat into dhk_keyslot are part of the schedule
(see the enable rules in the architecture notes).

============  ===========================================================================
Unit          Gate enable
============  ===========================================================================
dhk_seq       o_seq_clk_en of dhk_host
dhk_dma       o_dma_clk_en of dhk_host, which includes the DMA bit of o_unit_en
dhk_rng       The RNG bit of o_unit_en
dhk_keyslot   The KEYSLOT bit of o_unit_en
dhk_poly      The POLY bit of o_unit_en
dhk_pams      The PAMS bit of o_unit_en
dhk_decode    The DECODE bit of o_unit_en
dhk_mkeccak   The MKECCAK bit of o_unit_en
dhk_xof       The XOF bit of o_unit_en
dhk_cbd       The CBD bit of o_unit_en
============  ===========================================================================

The keyslot bit is also raised in the cycle of a keyslot abort, because the keyslot may
be gated when the abort arrives and must see it to start the zeroize of its mask.

i_es_error goes to dhk_rng without a synchronizer. The entropy port is synchronous to
i_clk, and dhk_rng takes no word in a cycle with the error high.

The offer register behind o_kb_valid gets its reset only at the first clock edge of
reset, so dhk_top masks o_kb_valid with i_rst_n to keep the key bus quiet in every
reset cycle, the first included.

Glue
----

=========================  ================================================================
Module                     Function
=========================  ================================================================
dhk_top_dma_route          Gives the dhk_dma word and coefficient valids to the consumer
                           named by o_dma_dest (poly, pams, keyslot, xof or mkeccak)
dhk_top_word_split         Cuts 64-bit DMA words into 32-bit keyslot beats, low half
                           first, through an eight-entry FIFO whose entries are cleared
                           as they leave, because they carry z in an IMPORT
dhk_top_hash_check         Compares the four H(ek) words of a dk (the FMT_WORD stream from
                           buffer word 0 to the keyslot) with the H(ek) dhk_xof computed
dhk_top_ks_words           Pairs keyslot rho words into dhk_xof words and keeps H(ek),
                           from KS_READ_HEK or from o_hash of dhk_xof
dhk_top_pub_feed           Public words of dhk_mkeccak: c words of J from dhk_dma, the four
                           H(ek) words of G
dhk_top_z_gather           Gathers the eight z share words of KS_READ_Z into a key_sh_t
                           seed and clears it after dhk_mkeccak samples its last lane
dhk_top_seed_mux           Seed of dhk_mkeccak: z for J, m' for G in a decapsulation, the
                           entropy seed for G otherwise
dhk_top_message_bits       Bit stream of CBD_MESSAGE from m' or the entropy seed, one bit
                           in every phase-0 cycle of dhk_cbd
dhk_top_lane_feed          Passes the 256 coefficients of one POLY_STORE to the consumer
                           that asked for it: dhk_decode (DECODE_OP_START), dhk_pams (a
                           comparison row), or dhk_keyslot (KS_FILL_S, KS_FILL_T)
dhk_top_keygen_words       Key generation words: rho from o_rho of G to dhk_xof and
                           dhk_dma (64-bit) and to dhk_keyslot (32-bit), H(ek) and the z
                           shares (o_seed_second of dhk_rng) to dhk_keyslot, in cycles 1 to 8
                           after the KS_FILL command. H(ek) and z, which only dhk_keyslot
                           takes, are not started in the cycle of o_ks_abort and end on it
dhk_top_key_take           Holds K-bar (J) and K' (G) shares for the selection, from the
                           o_done cycle of each permutation until PAMS_OP_CLEAR
dhk_top_key_select         i_key of dhk_keyslot: the selection of dhk_pams in a
                           decapsulation, o_key_low in the o_done cycle of G otherwise
dhk_top_key_hold           Holds the unmasked K of o_key_mem on i_key of dhk_dma until the
                           next DMA done
dhk_top_job_op             Whether the running job is a decapsulation
=========================  ================================================================

The glue asserts what it assumes from the schedule:

* a DMA item always has a consumer of its kind, and the word and coefficient streams
  never carry an item in the same cycle,
* every public word that dhk_mkeccak requests in J finds a DMA word of c, and G takes
  exactly four H(ek) words,
* the split FIFO never overflows, and the keyslot never gets a coefficient and a word
  in one cycle,
* no z word arrives while dhk_mkeccak samples the seed,
* the c field of a comparison arrives in the same cycle as its coefficient,
* K-bar and K' are taken only into cleared registers, and a new unmasked K never
  arrives while the last one is still held,
* each of dhk_xof and dhk_keyslot gets at most one word source in a cycle,
* XOF_RHO ends TOP_RHO_PAIR_DONE cycles after its command when rho comes in pairs from
  KS_READ_RHO and TOP_RHO_WORDS_DONE cycles after it beside KS_FILL_RHO (dhk_seq_pkg),
  since the sequencer ends the dhk_xof enable there.

Boundary streams
----------------

The streams below are public for Verilator through ``dv/top/boundary.vlt``, which a
testbench adds to its ``files.f``. The names are those of dhk_top, so a test reads them
as ``dhk_top.<name>``. Shared values are recombined by the testbench, as the sum mod q
for coef_sh_t (each share must be below q) and as the XOR of the shares for key_sh_t,
word64_sh_t, word32_sh_t and bit_sh_t. Each valid marks the cycles of one item.

=======================  ============  ==========================  =================================
Name                     Type          Meaning                     Model intermediate (DECAPS)
=======================  ============  ==========================  =================================
dma_poly_valid,          coef_t        Decompressed c into         u_j, then v
dma_coef                               dhk_poly
dma_pams_valid,          code_t        c fields against which      Compress_du(u'), Compress_dv(v')
pams_code                              the lane compares           as stored in c
ks_s_valid, ks_s         coef_sh_t     s-hat shares into dhk_poly  s-hat_j
ks_t_valid, ks_t         coef_t        t-hat into dhk_poly         t-hat_j
ks_z_valid, ks_z         word32_sh_t   z share words               z
z_seed                   key_sh_t      z gathered for J            z
poly_out_valid,          coef_sh_t     Slot store of dhk_poly      w, then u'_i row by row, then v'
poly_out
decode_bit_valid,        bit_sh_t      Decoded bit a coefficient   bit n of m'
decode_bit
message_valid,           key_sh_t      m' shares                   m'
message
mk_seed                  key_sh_t      Seed of dhk_mkeccak,        z for J, m' for G
                                       cycles 1 to 4 of a command
mk_key_low               key_sh_t      First 32 output bytes       K-bar after J, K' after G
mk_key_high              key_sh_t      Last 32 output bytes of G   r
mk_lane_valid,           word64_sh_t   PRF output lanes            PRF(eta, r, nonce)
mk_lane
cbd_coef_valid,          coef_sh_t     Samples into dhk_poly       Decompress_1(m'), r_j, e1_i, e2
cbd_coef
xof_coef_valid,          coef_t        SampleNTT into dhk_poly     A-hat[i][j]
xof_coef
key_bar, key_prime       key_sh_t      Keys held for the           K-bar and K'
                                       selection
pams_key_valid,          key_sh_t      Selected K shares           K
pams_key
ks_key_valid, ks_key     key_sh_t      K into dhk_keyslot          K
ks_key_mem_valid,        key_t         K after the memory unmask   K
ks_key_mem
dma_key                  key_t         K held for DMA_STORE_K      K
hek                      key_t         H(ek) held for G and the    H(ek)
                                       import check
fill_s_valid,            coef_sh_t     s-hat shares of key         s-hat_j (KEYGEN)
poly_out                               generation into the slot
fill_t_valid,            coef_t        t-hat of key generation     t-hat_i (KEYGEN)
poly_pub
ks_fill_word_sh_valid,   word32_sh_t   z shares of key generation  z (KEYGEN)
ks_fill_word_sh
keygen_rho_valid,        word64_t      rho of key generation       rho (KEYGEN)
keygen_rho_word
=======================  ============  ==========================  =================================

u-hat and r-hat are computed in place in the polynomial banks and never cross a unit
boundary, so they are checked through w and u' only. The per-coefficient match bits of
the comparison lane stay inside dhk_pams (``u_pams.u_lane.o_match``). dhk_decode gives
its own bits on decode_bit.

The file also makes public the command strobes that a testbench needs to cut the
streams into jobs (dma_cmd_valid, dma_dest, mk_cmd_valid, mk_cmd, mk_done,
ks_cmd_valid, ks_cmd, pams_cmd_valid, pams_cmd), and the clock enables (unit_en,
seq_clk_en, dma_clk_en) and rand_alloc for the enable and randomness counts.

Verification
------------

The top-level test top_smoke (dv/top/tests/top_smoke.cpp) drives dhk_top through its
ports only, on the seed registered in dv/tests/cases/seeds.txt. It reads ID and STATUS
after reset, waits for the end of the reset sweep, sets up both rings, imports a model
key at ML-KEM-768 into slot 0 and decapsulates a model ciphertext under the memory
policy. It checks the two completion records and K in memory against the model. It then
recombines every boundary stream of the decapsulation and prints, in dataflow order,
whether each model intermediate of ``dhk::DecapsTrace`` appeared on its stream. The
first boundary that differs is the place to start debugging, and the test fails while
any of them differs.

On its registered seed the test (``dv/run_tests.sh build top/top_smoke``, part of
``make test``) gives:

================================================  ===========================
Measurement                                        Result
================================================  ===========================
STATUS.SWEEP clear, polled from reset release     by cycle 1,938
IMPORT, ML-KEM-768, doorbell to interrupt          2,493 cycles, 10 entropy words
DECAPS, ML-KEM-768, doorbell to interrupt          13,770 cycles, 10 entropy words
Boundary intermediates that agree with the model   43 of 43
================================================  ===========================

The test covers one key and one valid ciphertext at one parameter set, under the memory
policy, with no backpressure and no errors. ENCAPS, KEYGEN and the key bus are not
run by it.
