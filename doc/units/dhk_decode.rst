dhk_decode
==========

Design
------

dhk_decode computes m' = ByteEncode_1(Compress_1(w)) with w in three arithmetic shares and
m' in three Boolean shares. Compress_1(w) is one exactly for w in [833, 2496], which is the
interval of code c = 1 at d = 1, so the unit is the comparison lane of dhk_pams
(dhk_lane_core) with c and d tied to one. Switching, anchoring and the masked comparison
are described in the dhk_pams notes. With constant c and d the anchor pipeline reduces to
constants in synthesis (A = 4,097 and W = 8,188).

The lane has no accumulate, so it needs 38 HPC2 AND gadgets and 114 fresh bits a
coefficient (13 in the carry-save stage, 12 in the adder and 13 in the comparator), and
``make netlist-check`` counts 38 dhk_hpc2_and instances in its netlist. Bit 3g to 3g + 2
of i_rand feeds gadget g. Each gadget step has its operands and fresh bits forced to zero outside the cycles in which
it holds a coefficient (dhk_pams notes, held draws), so the microcode draws from
LANE_DRAW_FIRST (5) cycles after the first coefficient to LANE_DRAW_LAST (31) cycles after
the last, 282 draws for the 256 coefficients.

Each result bit leaves on o_bit with o_bit_valid. The bits also shift into a message
register from the top, one share register per domain, so after 256 results coefficient n
sits in bit n, which is bit n mod 8 of byte n / 8 of m'. o_msg_valid pulses once when the
256th bit is in. The register holds m' for dhk_mkeccak and dhk_cbd until CLEAR.

Ports
-----

+--------------+-----+--------------+----------------------------------------------------+
| port         | dir | type         | use                                                |
+==============+=====+==============+====================================================+
| i_clk        | in  | logic        | clock                                              |
+--------------+-----+--------------+----------------------------------------------------+
| i_rst_n      | in  | logic        | synchronous reset, active low                      |
+--------------+-----+--------------+----------------------------------------------------+
| i_cmd_valid  | in  | logic        | command strobe                                     |
+--------------+-----+--------------+----------------------------------------------------+
| i_cmd        | in  | decode_cmd_t | op                                                 |
+--------------+-----+--------------+----------------------------------------------------+
| o_fault      | out | logic        | one-cycle pulse in the cycle after a dropped START |
+--------------+-----+--------------+----------------------------------------------------+
| o_busy       | out | logic        | a coefficient is in the lane, checked by dhk_seq   |
|              |     |              | at the end of each window                          |
+--------------+-----+--------------+----------------------------------------------------+
| i_coef_valid | in  | logic        | a coefficient of w this cycle, coefficient 0 first |
+--------------+-----+--------------+----------------------------------------------------+
| i_coef       | in  | coef_sh_t    | three shares, each below q                         |
+--------------+-----+--------------+----------------------------------------------------+
| i_rand       | in  | 114 bits     | fresh bits, drawn in every cycle in which a gadget |
|              |     |              | step holds a coefficient                           |
+--------------+-----+--------------+----------------------------------------------------+
| o_bit_valid  | out | logic        | one result bit this cycle                          |
+--------------+-----+--------------+----------------------------------------------------+
| o_bit        | out | bit_sh_t     | Compress_1 of the coefficient, three shares        |
+--------------+-----+--------------+----------------------------------------------------+
| o_msg_valid  | out | logic        | one-cycle pulse after the 256th bit                |
+--------------+-----+--------------+----------------------------------------------------+
| o_msg        | out | key_sh_t     | m', bit n is coefficient n                         |
+--------------+-----+--------------+----------------------------------------------------+

Commands
--------

+-----------------+----------------------------------------------------------------------+
| op              | action                                                               |
+=================+======================================================================+
| DECODE_OP_START | Restart the bit count. Issued before the first coefficient, while no |
|                 | result is in flight.                                                 |
+-----------------+----------------------------------------------------------------------+
| DECODE_OP_CLEAR | Zero the message register and the bit count, and drop every          |
|                 | coefficient in the lane. Taken in any state.                         |
+-----------------+----------------------------------------------------------------------+

A START that arrives while the lane holds a coefficient (o_busy of dhk_lane_core) is
dropped, and o_fault is high in the next cycle. The bit count and the message register keep
their values, so the stream in flight still gives its message. CLEAR also clears the lane
tokens (i_clear of dhk_lane_core), so no result and no o_msg_valid follow it, and the
gadgets see zero operands and zero fresh bits from the next cycle. The unit is idle in the
cycle after CLEAR (DECODE_CLEAR_LATENCY). a_fault_after_drop checks that o_fault is high only
in the cycle after a dropped START, and a_clear_idle that the lane, the count, o_msg_valid and
the message register are clear after CLEAR.

Timing
------

+---------------------------------------+--------+
| interval                              | cycles |
+=======================================+========+
| coefficient to o_bit_valid            | 34     |
+---------------------------------------+--------+
| last coefficient to o_msg_valid       | 35     |
+---------------------------------------+--------+

Gaps in the coefficient stream are allowed and delay the results by the same amount.

Verification
------------

dv/unit/decode uses dhk_decode_check as top, which adds the concurrent assertion a_bit
(every result equals Compress_1(w) = 1 of the recombined input). The test holds i_rand
outside the draw window, as dhk_rng does, so the held-draw assertions of dhk_lane_core
see idle cycles. The test decodes w from
real decapsulations of the model at all three sizes and compares m' with the model's m',
runs both sides of both interval edges and random w, with and without gaps, and checks the
latencies above, that no share of m' equals m', a START after an abandoned partial stream,
and CLEAR. o_fault is checked in every cycle. A START with coefficient 100 of a stream must be
dropped with one pulse while the stream still decodes to the model's m'. CLEAR with 50
coefficients in the lane must leave no result, no o_msg_valid and a zero message register,
and the stream after it is checked against the model.

The formal task ``decode`` in dv/formal/lane.sby proves the switched shares, anchor and
threshold of the decoder's own lane core against their formulas at c = 1 and d = 1. With
the compare stage proof and the lane lemmas this gives Compress_1(w) = 1 for the recombined
bit, as the formal notes set out.
