dhk_dma
=======

Design
------

dhk_dma is the AXI4 manager of the engine. It carries two kinds of traffic: the ring
traffic of dhk_host (descriptor fetches and completion records) and the job traffic
that dhk_seq commands. Job inputs and outputs pass through the ciphertext buffer, a
one-port RAM of 98 words of 128 bits (1,568 bytes, the largest c and the largest ek),
so the buffer maps to the fakeram_256x128 macro.

The unit has four parts:

* Two burst splitters, one for reads and one for writes. A transfer is cut into INCR
  bursts of at most 16 beats that never cross a 4 KB boundary.
* The AXI channels. Reads and writes each go through a one-entry address slice. A read
  tracker of eight entries records the owner and length of every read burst in flight,
  so up to eight reads are outstanding. A write tracker of eight entries does the same
  for write responses. Write data of a burst starts only after its address has been
  accepted. The buffer words of a write burst are read ahead into a three-entry feed
  FIFO as soon as the burst enters the address slice, so with WREADY held high every
  burst sends one beat a cycle from its first beat to its last.
* The stream engine (dhk_dma_unpack), which reads the buffer out as fields or 64-bit
  words at one item a cycle.
* The pack engine (dhk_dma_pack), which takes coefficients or words, compresses or
  encodes them, and writes whole buffer words.

Memory is little-endian, so byte 0 of an object is in bits 7:0 of the first beat and the
bit string of FIPS 203 ByteEncode is the natural bit order of the buffer. The manager
uses ID 0, size 16 bytes, INCR, AxCACHE ``4'b0010`` and AxPROT ``3'b001``, and every
write strobe is all ones. o_axi_rready and o_axi_bready are always high outside reset,
so the unit never stalls a response. Any response other than OKAY on any beat marks the
whole transfer as failed.

Commands
--------

dhk_seq issues one command at a time with a one-cycle i_cmd_valid, and the next command
may follow from the cycle after o_done. ABORT may be issued at any time. Each command
ends with one o_done pulse and o_status.

===========  ==========================================================  =====================
Command      Action                                                      Status
===========  ==========================================================  =====================
LOAD         Read a part of the job input into the buffer from word 0    OK or DMA_READ
WRITE        Write the buffer from word 0 to a part of the job output    OK or DMA_WRITE
STORE_K      Write i_key to the key address as one burst of two beats    OK, DMA_WRITE or
                                                                         ABORTED
STREAM       Read count items from buffer word ``word`` onto o_coef or   OK or EK_MODULUS
             o_word in the chosen format
PACK         Take count items from i_coef or i_word, format them and     OK
             write them from buffer word ``word``
ABORT        Stop the running command, drain every job burst and zero    OK
             the secret words of the buffer
===========  ==========================================================  =====================

ABORT is the clear command of the unit and is taken in any state. Any other command that
arrives while a command (ABORT included) or a buffer wipe is running is dropped. It has no
effect, and o_fault pulses in the next cycle. dhk_seq reports the pulse as an internal
fault.

The parts and their place in memory:

==========  ===============  ===================  ===================================
Part        Address          Bytes                Contents
==========  ===============  ===================  ===================================
PART_C      addr             32(du k + dv)        c (LOAD for DECAPS, WRITE for ENCAPS)
PART_EK     addr             384k + 32            ek (LOAD for ENCAPS, WRITE for KEYGEN)
PART_DK_S   addr             384k                 ByteEncode_12 of s-hat
PART_DK_EK  addr + 384k      384k + 32            ek inside dk
PART_DK_HZ  addr + 768k+32   64                   H(ek), then z
==========  ===============  ===================  ===================================

A dk of IMPORT is therefore loaded in three steps, because the whole dk (3,168 bytes at
k = 4) does not fit the buffer.

Stream formats
--------------

The field width is ``width`` for FMT_RAW, FMT_DECOMPRESS and FMT_COMPRESS, 12 for the
ByteDecode and ByteEncode formats and 64 for FMT_WORD. A STREAM or PACK must cover a
whole number of buffer words.

=================  ======  ==================================================================
Format             Dir     Item
=================  ======  ==================================================================
FMT_WORD           both    64-bit word, on o_word or from i_word
FMT_RAW            out     width-bit field, zero-extended (c fields for the comparison lane)
FMT_DECOMPRESS     out     Decompress_width of the field, ``(q y + 2^(width-1)) >> width``
FMT_DECODE_CHECK   out     12-bit field, EK_MODULUS if any field is q or above (sent as 0)
FMT_DECODE_REDUCE  out     12-bit field reduced mod q (fields 3329 to 4095 lose q)
FMT_COMPRESS       in      Compress_width of a coefficient below q, then width bits
FMT_ENCODE         in      12 bits of a coefficient below q
=================  ======  ==================================================================

A field at or above q under FMT_DECODE_CHECK is flagged and sent on as zero. Its
consumers (the public store of dhk_keyslot and the share registers behind it) assume
values below q, and the job ends with EK_MODULUS anyway, so the value itself is of no
use.

Compress_d(x) is computed as ``(((x << d) + 1664) * 161271) >> 29``, masked to d bits.
The constant is ceil(2^29 / q), and it gives the exact quotient for every x below q and
every d up to 11.

Buffer word offsets for the usual objects:

==================================  =================================================
Object                              First buffer word
==================================  =================================================
u_i in c                            2 du i
v in c                              2 du k
t-hat_i in ek, s-hat_i in dk        24 i
rho in ek                           24 k (four FMT_WORD items)
H(ek), z after PART_DK_HZ           0 and 2 (four FMT_WORD items each)
==================================  =================================================

Timing
------

The cycle of i_cmd_valid is cycle 0.

===========  ==================================================================
Command      Timing
===========  ==================================================================
STREAM       Item j is valid in cycle 4 + j. o_done comes with the last item.
PACK         Items are taken from cycle 1 on, whenever their valid is high.
             o_done comes 3 cycles after the cycle of the last item.
LOAD         Waits on memory. o_done comes after the last beat is in the buffer.
WRITE        Waits on memory. o_done comes after the last write response. With
             WREADY high, the beats of a burst come on consecutive cycles.
STORE_K      As WRITE. i_key must stay steady from cycle 0 to o_done.
ABORT        o_done comes in cycle D + N + 1. D (at least 1) is the first cycle
             in which every issued burst has completed and the engines are
             idle, and N is the number of words in the secret range, at most
             DMA_WIPE_CYCLES.
===========  ==================================================================

STREAM and PACK never wait on memory, so their timing depends only on the command.
Outputs of STREAM hold their last value between items and are cleared after the last
one. The field and reservoir registers of the stream engine are cleared at the end of
every STREAM and on ABORT as well.

Secret words in the buffer
--------------------------

PART_DK_S and PART_DK_HZ bring s-hat and z into the buffer unmasked. After a LOAD of
either part, and up to the next command other than STREAM, every STREAM writes zero
over each buffer word in the cycle the word arrives from the RAM. A later job can
therefore pack words, stream them and still write them out, as KEYGEN does with ek. An item takes at most 64 bits, so the stream never reads in an
arrival cycle and the port is free. The RAM holds its last read word at its output, so
a STREAM that has zeroed a word ends with one more read of that word, in the cycle
after its last item is taken. The scrub adds no cycle to a STREAM. Each of these
streams reads its words once, so s-hat and z leave the buffer as they are streamed to
dhk_keyslot, and an IMPORT that ends OK leaves only public words behind.

A job stopped during the LOAD of these parts, or before their STREAM has read every
word, leaves words of s-hat or z behind, and ABORT removes them. Every LOAD fills the
buffer from word 0, so a range of words is enough to track them:

* A LOAD of PART_DK_S or PART_DK_HZ sets the low end to word 0 and raises the high end to
  the size of its part (24k or 4 words) if it is lower, whether the LOAD ends or not.
* A stream that zeroes the word at the low end moves the low end up by one, and the range
  is empty once it meets the high end. The streams of IMPORT read s-hat and then H(ek)
  and z in order from word 0, so an IMPORT that ends OK leaves the range empty.
* ABORT zeroes the words of the range at one word a cycle once every job burst has
  drained, empties the range and then reports done.

The RAM wrapper holds its last read word at its output, and a stream cut by i_rst_n
leaves an s-hat word there. Every wipe therefore ends with a read of its last zeroed
word, in the done cycle of ABORT, and o_busy stays high for one more cycle so that the
clock of the unit runs while the wrapper takes the zero word.

The clear program of dhk_seq issues ABORT on every stop, so no s-hat or z survives a
stopped job. The wipe runs only inside ABORT, and LOAD, STREAM and WRITE keep their
timing. The longest wipe is DMA_WIPE_CYCLES of dhk_dma_pkg (96 words, s-hat at k = 4).

After i_rst_n the unit zeroes the whole buffer (98 words) by itself. o_busy stays high
for the 100 cycles after i_rst_n rises (the wipe, the read of a zeroed word and its
capture), well inside the reset sweep of dhk_seq, which waits for every unit to be idle
and keeps the clock of the unit enabled. A command other than ABORT in the first 99 of
these cycles is dropped with o_fault. An ABORT there is taken and ends after the wipe.

Stop of the K burst
-------------------

dhk_host raises i_stop from the cycle after an abort, a soft reset or FATAL took
effect, and may hold it while the stop is carried out. K must never be written after
the stop unless its burst had started. A STORE_K whose address has not been shown on
AW by the cycle before i_stop is first high never shows it:

* A K burst still in the write splitter is cancelled, and the slice does not take it.
* A K address loaded into the slice but not yet shown is withdrawn in the first cycle
  of i_stop. o_axi_awvalid is gated by i_stop for that one case, which is the only path
  from i_stop to a port.
* A STORE_K that arrives while i_stop is high starts no burst.

The command then ends with done and status ABORTED, and nothing is written. A K address
already shown stays on AW until it is accepted, as AXI requires, and the burst completes
as usual.

Errors and ABORT
----------------

An error response on a LOAD, WRITE or STORE_K stops its splitter. No further burst is
started, the bursts in flight complete, and the command ends with DMA_READ or DMA_WRITE.
ABORT stops the splitters at once. Reads in flight complete and their data is
dropped, and the data of every write burst whose address was issued is sent in full.

Ring traffic
------------

Descriptor fetches and record writes from dhk_host take priority over job bursts at the
address slices. They wait while i_ring_hold is high, which dhk_seq raises during the
compute phase of a job. A ring request is taken only while its address slice is empty.
When the slice drains with a ring request waiting, nothing is loaded in that cycle and
the request is taken in the next. This keeps i_axi_arready, i_axi_awready and i_rst_n
out of o_desc_req_ready and o_comp_req_ready, because those port-to-port paths were the
worst of the unit in layout. A fetch is one read burst of two beats, returned on o_desc
with one o_desc_valid pulse and o_desc_error. A record is captured from i_comp_req_data
when the request is taken, written as one beat, and answered with one o_comp_done pulse
and o_comp_error. One record write is outstanding at a time.

Ports
-----

=====================  ====  ==============  ==============================================
Port                   Dir   Type            Description
=====================  ====  ==============  ==============================================
i_clk                  in    logic           Clock, gated by o_dma_clk_en of dhk_host
i_rst_n                in    logic           Synchronous reset, active low
i_cmd_valid            in    logic           Command strobe, one cycle
i_cmd                  in    dma_cmd_t       Command, read in the i_cmd_valid cycle
o_done                 out   logic           Command finished, one cycle
o_status               out   status_e        Status, valid with o_done
o_busy                 out   logic           A command, burst, engine or buffer wipe is
                                             active
o_fault                out   logic           A command was dropped, one cycle
i_ring_hold            in    logic           Hold ring traffic (compute phase)
i_stop                 in    logic           Stop from dhk_host, keeps K off AW
o_word_valid, o_word   out   word64_t        FMT_WORD stream
o_coef_valid, o_coef   out   coef_t          Field stream of the other STREAM formats
i_coef_valid, i_coef   in    coef_t          PACK input, FMT_COMPRESS and FMT_ENCODE
i_word_valid, i_word   in    word64_t        PACK input, FMT_WORD
i_key                  in    key_t           K for STORE_K, byte 0 in bits 7:0
i_desc_req_*           in    --              Fetch request from dhk_host (valid, addr)
o_desc_req_ready       out   logic           Fetch request taken
o_desc_valid           out   logic           Descriptor returned, one cycle
o_desc, o_desc_error   out   desc_t          Descriptor and error flag
i_comp_req_*           in    --              Record request (valid, addr, data)
o_comp_req_ready       out   logic           Record request taken
o_comp_done            out   logic           Record response, one cycle
o_comp_error           out   logic           Record response was not OKAY
o_axi_*, i_axi_*       --    --              AXI4 manager, 32-bit address, 128-bit data
=====================  ====  ==============  ==============================================

Every AXI valid and ready that the unit drives is low while i_rst_n is low.

Verification
------------

The unit test (dv/unit/dma) runs the unit against the shared AXI4 memory model and
drives the command and ring ports from C++. Expected values come from the reference
model (ByteDecode, ByteEncode, Compress, Decompress, the ek modulus check) and from
the memory contents. The test checks:

* every LOAD part at each parameter set, with buffers across a 4 KB boundary, and the
  burst list against the split rule,
* a second read-back of each part, which must find PART_DK_S and PART_DK_HZ zeroed by
  the first and every other part unchanged, with o_word zero after each stream, and
  words packed after PART_DK_S or PART_DK_HZ unchanged by two read-backs,
* Decompress and raw fields of u and v at every width, the word stream, ByteDecode_12
  with the modulus check (fields at or above q come out as zero) and the reduction of
  every value from 3329 to 4095,
* Compress and ByteEncode through PACK and WRITE, and K as one burst,
* eight reads in flight and never more, against a memory that would take sixteen,
* SLVERR and DECERR on job reads, job writes, fetches and record writes,
* ring hold, ABORT in the middle of loads and stores, and i_rst_n in mid-traffic with
  a command in the first cycle after the reset wipe,
* the write rate, one beat a cycle inside every burst of ek at each parameter set with
  WREADY high (98 beats at k = 4),
* i_stop at every cycle from 4 before a STORE_K to the end of its burst, held and as a
  single pulse, with AWREADY high and random. K is written in full exactly when its
  address was first shown before the stop, and otherwise not at all,
* ABORT after LOADs of PART_DK_S and PART_DK_HZ cut by a read error or by the ABORT
  itself, and during their STREAM. The buffer contents, read from the RAM model, must
  hold zero in every word of the part and no word of s-hat or z anywhere. The test also
  checks the ABORT length (2 cycles without secret words, 2 + 24 (k - j) after j of the
  k streams of s-hat, 98 after s-hat alone at k = 4) and a zero buffer, with no s-hat
  word at the RAM output, once o_busy falls 100 cycles after reset, also for a reset in
  the middle of a stream of s-hat,
* dropped commands during a LOAD, during the wipe of an ABORT and during the reset wipe,
  each with one o_fault pulse, no effect, and a normal command after the ABORT,
* STREAM and PACK timing, and the AXI rules (valid held, payload stable, wlast, no
  4 KB crossing, write data no earlier than its address),

in three passes with the memory latency at 100 cycles and then random, and with ready
and valid delays on every channel in the last pass.
