Interface specification
=======================

dahab-kem (top module ``dhk_top``) is a three-share masked ML-KEM engine for
FIPS 203. Software places 32-byte descriptors in a ring in memory and writes a
tail count. The engine fetches them over its AXI4 manager port, runs one job at
a time in ring order, and writes a 16-byte completion record for each job into
a second ring. Keys live in four resident keyslots. A shared secret K leaves
the engine either unmasked through memory or as three Boolean shares on the
key bus, by policy.

This document is what the testbench and the reference model are written from.
Where the RTL and this document disagree, this document decides. Constants,
offsets and field positions come from ``rtl/pkg/dhk_pkg.sv`` and the software
header ``sw/include/dhk_regs.h``, and the two must agree with the tables here.

Clock and reset
---------------

The engine has one clock, ``i_clk``, with a target of 400 MHz, and one
synchronous active-low reset, ``i_rst_n``. There is no second clock domain, so
the only reset of a domain alone is ``i_rst_n`` itself, and its effect is
described under `Reset`_.

Ports
-----

The AXI4-Lite port is a 32-bit subordinate with a 12-bit address. The AXI4
port is a 128-bit manager with a 32-bit address and a 4-bit ID.

.. list-table::
   :header-rows: 1
   :widths: 28 8 10 54

   * - port
     - dir
     - width
     - meaning
   * - ``i_clk``
     - in
     - 1
     - clock
   * - ``i_rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``i_es_valid``
     - in
     - 1
     - entropy word valid
   * - ``o_es_ready``
     - out
     - 1
     - engine takes the word
   * - ``i_es_data``
     - in
     - 32
     - entropy word
   * - ``i_es_error``
     - in
     - 1
     - entropy source failure, sampled with ``i_es_valid``
   * - ``o_kb_valid``
     - out
     - 1
     - key offered on the key bus
   * - ``i_kb_ready``
     - in
     - 1
     - consumer takes the key
   * - ``o_kb_share0`` to ``o_kb_share2``
     - out
     - 256 each
     - Boolean shares of K
   * - ``o_kb_tag``
     - out
     - 16
     - tag of the job that produced K
   * - ``o_irq``
     - out
     - 1
     - interrupt, level, active high

The two AXI ports are listed by channel. Inputs start with ``i_`` and outputs
with ``o_``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - channel
     - signals
   * - AXI4-Lite AW
     - ``i_axil_awvalid``, ``o_axil_awready``, ``i_axil_awaddr[11:0]``, ``i_axil_awprot[2:0]``
   * - AXI4-Lite W
     - ``i_axil_wvalid``, ``o_axil_wready``, ``i_axil_wdata[31:0]``, ``i_axil_wstrb[3:0]``
   * - AXI4-Lite B
     - ``o_axil_bvalid``, ``i_axil_bready``, ``o_axil_bresp[1:0]``
   * - AXI4-Lite AR
     - ``i_axil_arvalid``, ``o_axil_arready``, ``i_axil_araddr[11:0]``, ``i_axil_arprot[2:0]``
   * - AXI4-Lite R
     - ``o_axil_rvalid``, ``i_axil_rready``, ``o_axil_rdata[31:0]``, ``o_axil_rresp[1:0]``
   * - AXI4 AW
     - ``o_axi_awvalid``, ``i_axi_awready``, ``o_axi_awid[3:0]``, ``o_axi_awaddr[31:0]``, ``o_axi_awlen[7:0]``, ``o_axi_awsize[2:0]``, ``o_axi_awburst[1:0]``, ``o_axi_awcache[3:0]``, ``o_axi_awprot[2:0]``
   * - AXI4 W
     - ``o_axi_wvalid``, ``i_axi_wready``, ``o_axi_wdata[127:0]``, ``o_axi_wstrb[15:0]``, ``o_axi_wlast``
   * - AXI4 B
     - ``i_axi_bvalid``, ``o_axi_bready``, ``i_axi_bid[3:0]``, ``i_axi_bresp[1:0]``
   * - AXI4 AR
     - ``o_axi_arvalid``, ``i_axi_arready``, ``o_axi_arid[3:0]``, ``o_axi_araddr[31:0]``, ``o_axi_arlen[7:0]``, ``o_axi_arsize[2:0]``, ``o_axi_arburst[1:0]``, ``o_axi_arcache[3:0]``, ``o_axi_arprot[2:0]``
   * - AXI4 R
     - ``i_axi_rvalid``, ``o_axi_rready``, ``i_axi_rid[3:0]``, ``i_axi_rdata[127:0]``, ``i_axi_rresp[1:0]``, ``i_axi_rlast``

Every valid/ready pair below follows the usual rule: a transfer happens in a
cycle where both are high, and a sender that raises valid keeps valid and its
payload stable until the transfer. The key bus is the one exception, described
in its own section.

AXI4-Lite subordinate
~~~~~~~~~~~~~~~~~~~~~

The register file takes one write and one read at a time. A write is accepted
once both its address and data are present (``o_axil_awready`` and
``o_axil_wready`` may wait for both valids), and the next write is not accepted
before the previous B response has been taken. A read is answered with one R
beat, and the next read is not accepted before that beat has been taken. The
engine never holds ``o_axil_bvalid`` or ``o_axil_rvalid`` low indefinitely
once it has accepted a request.

* Address bits [1:0] are ignored. ``i_axil_awprot`` and ``i_axil_arprot`` are
  ignored.
* A write with ``i_axil_wstrb`` other than ``4'b1111`` changes nothing and is
  answered with SLVERR, whatever register it addresses, read-only ones included.
* An access to an offset not in the register map reads zero, changes nothing,
  and is answered with SLVERR.
* A write to a read-only register, or a write that the rules below ignore,
  changes nothing and is answered with OKAY.
* Register side effects take place in the cycle the write is accepted.
* A read returns the value that the register holds in the cycle its address
  is accepted.

AXI4 manager
~~~~~~~~~~~~

The manager reads descriptors and job inputs and writes job outputs and
completion records. Memory is little-endian, so byte lane b of a beat is the
byte at offset b from the 16-byte-aligned beat address, and byte 0 of every
encoded object is at its lowest address.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - field
     - value
   * - ``o_axi_awid``, ``o_axi_arid``
     - always 0, so responses return in request order
   * - ``o_axi_awsize``, ``o_axi_arsize``
     - ``3'b100`` (16 bytes a beat)
   * - ``o_axi_awburst``, ``o_axi_arburst``
     - ``2'b01`` (INCR)
   * - ``o_axi_awcache``, ``o_axi_arcache``
     - ``4'b0010`` (normal, non-cacheable, non-bufferable, so a write response
       comes from the final destination)
   * - ``o_axi_awprot``, ``o_axi_arprot``
     - ``3'b001`` (privileged, secure, data)
   * - ``o_axi_wstrb``
     - all ones, because every object is a whole number of beats
   * - ``o_axi_awlen``, ``o_axi_arlen``
     - 0 to 255

Rules for the manager:

* At most eight read bursts are outstanding (address issued, last beat not yet
  received), and at most eight write bursts are awaiting their response.
* A burst never crosses a 4 KB boundary. Within that limit the split of a
  buffer into bursts is the engine's choice, and a testbench must accept any
  split that covers the buffer exactly once in ascending address order.
* The write address of a burst is issued no later than its first data beat.
  ``o_axi_wlast`` marks the last beat of each burst.
* ``o_axi_rready`` and ``o_axi_bready`` may be held low for any time.
* The engine counts beats itself. ``i_axi_rlast`` on a beat other than the one
  the engine expects to be last is a protocol violation by the subordinate and
  is flagged by an assertion only.
* A response other than OKAY (``2'b00``) on any beat of a burst is an error for
  the whole burst. EXOKAY is never expected and counts as an error.
* An issued burst is always completed, whatever happens to the job. Its write
  data is sent in full and every response is taken.

Entropy source
~~~~~~~~~~~~~~

The entropy port is synchronous to ``i_clk``, and ``i_es_error`` is sampled
in the same cycle as ``i_es_valid``. A source whose error flag comes from
another clock domain must synchronize it before the port.

A word transfers in a cycle with ``i_es_valid`` and ``o_es_ready`` high and
``i_es_error`` low. ``o_es_ready`` is raised only while a job is in its load
phase and needs entropy. ``i_es_error`` counts in every cycle where
``o_es_ready`` is high, whether or not a word is offered. If it is high in
such a cycle, no word is taken in that cycle, ``o_es_ready`` is low from the
next cycle on and the job ends with ES_FAILURE. Outside those cycles
``i_es_error`` has no effect.

Every entropy word a job uses is taken in its load phase, so a slow source
lengthens the load phase and never the compute phase. The words of a job are
taken in this order:

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - words
     - opcodes
     - use
   * - 10
     - KEYGEN, IMPORT, ENCAPS, DECAPS
     - reseed of the two Trivium instances
   * - 8 a seed
     - KEYGEN (d, z), ENCAPS (m)
     - share 0 of each secret seed
   * - 1
     - KEYGEN, ENCAPS
     - discarded
   * - 8 a seed
     - KEYGEN, ENCAPS
     - share 1 of each secret seed
   * - 1
     - KEYGEN, ENCAPS
     - discarded
   * - 8 a seed
     - KEYGEN, ENCAPS
     - share 2 of each secret seed

A KEYGEN therefore takes 60 words, an ENCAPS 36, an IMPORT or DECAPS 10, and a
ZEROIZE none. A job refused by its descriptor checks takes none.

* Reseed. The ten words form a 320-bit string, word 0 first, with bit b of the
  string equal to bit (b mod 32) of word (b div 32). Bits 0 to 79 are the key
  and bits 80 to 159 the IV of instance 0, bits 160 to 319 the same for
  instance 1. Key bit i is K\ :sub:`i+1` of the Trivium specification, and IV
  bit i is IV\ :sub:`i+1`.
* Seeds. Within a share group, KEYGEN sends d before z. Word j of a seed share
  holds bytes 4j to 4j + 3 of it, byte 4j in bits [7:0]. The seed is the XOR of
  its three shares, and the reference model is given that XOR.
* Every share group is loaded straight from ``i_es_data`` into the registers of
  its own share domain. The discarded word goes between groups so that the
  port never carries the last word of one share group and the first word of
  the next in consecutive transfers.

Key bus
~~~~~~~

The key bus delivers K for jobs whose policy is the key bus. It carries the
three 256-bit Boolean shares of K and the job tag in one beat. K is
``o_kb_share0 ^ o_kb_share1 ^ o_kb_share2``, and byte j of K is bits
[8j+7:8j] of that value.

* ``o_kb_valid`` rises in the output phase of the job. The shares and tag are
  stable while it is high, and every one of them is zero while it is low.
* The transfer happens in the first cycle with ``o_kb_valid`` and
  ``i_kb_ready`` both high. ``o_kb_valid`` falls in the next cycle.
* Withdrawal. If ``i_kb_ready`` was low in each of the first KEYBUS_TIMEOUT
  cycles of the offer (a value of zero counts as one), ``o_kb_valid`` falls in
  the next cycle without a transfer and the job ends with KEYBUS_TIMEOUT.
  Valid also falls without a transfer on abort, soft reset, FATAL and
  ``i_rst_n``, and never otherwise. A consumer must discard an offer that is
  withdrawn. After an abort, a soft reset or FATAL has taken effect in cycle
  T (`Output commit`_), no offer rises, and an offer that is up in T and not
  taken in T falls in T + 1 with its shares and tag.
* KEYBUS_TIMEOUT is sampled in the cycle before ``o_kb_valid`` rises, so a
  write accepted in that cycle or later applies from the next offer. K is
  cleared inside the engine once the offer ends, whether it was taken or not.

Interrupt
~~~~~~~~~

``o_irq`` is high in exactly the cycles in which ``IRQ_STATUS & IRQ_ENABLE``
is non-zero.

Register map
------------

All registers are 32 bits wide. Bits not listed read zero and ignore writes.

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 14 48

   * - offset
     - register
     - access
     - reset
     - meaning
   * - 0x000
     - ID
     - RO
     - 0x44484B31
     - ASCII "DHK1", first letter in the top byte
   * - 0x004
     - CTRL
     - WO
     - 0
     - abort, soft reset and zeroize mask, reads zero
   * - 0x008
     - STATUS
     - RO
     - see fields
     - engine and keyslot state
   * - 0x00C
     - IRQ_STATUS
     - W1C
     - 0
     - interrupt causes
   * - 0x010
     - IRQ_ENABLE
     - RW
     - 0
     - interrupt enables, same bits as IRQ_STATUS
   * - 0x014
     - DESC_BASE
     - RW
     - 0
     - descriptor ring base address, bits [4:0] read zero, fixed while the
       rings are in use
   * - 0x018
     - DESC_SIZE
     - RW
     - 0
     - log2 of the descriptor ring entries, bits [3:0], fixed while the rings
       are in use
   * - 0x01C
     - DESC_TAIL
     - RW
     - 0
     - descriptors posted by software, bits [15:0]
   * - 0x020
     - DESC_HEAD
     - RO
     - 0
     - descriptors fetched by the engine, bits [15:0]
   * - 0x024
     - COMP_BASE
     - RW
     - 0
     - completion ring base address, bits [3:0] read zero, fixed while the
       rings are in use
   * - 0x028
     - COMP_SIZE
     - RW
     - 0
     - log2 of the completion ring entries, bits [3:0], fixed while the rings
       are in use
   * - 0x02C
     - COMP_HEAD
     - RW
     - 0
     - records consumed by software, bits [15:0]
   * - 0x030
     - COMP_COUNT
     - RO
     - 0
     - records written by the engine, bits [15:0]
   * - 0x034
     - KEYBUS_TIMEOUT
     - RW
     - 0x00010000
     - key-bus offer limit in cycles, bits [31:0]
   * - 0x038
     - KEYBUS_LOCK
     - RW1S
     - 0
     - bit 0 forces every K onto the key bus

CTRL
~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - bits
     - field
     - effect of a write
   * - 0
     - ABORT
     - 1 aborts the running job and every queued job
   * - 1
     - SOFT_RESET
     - 1 starts a soft reset
   * - 11:8
     - ZEROIZE
     - keyslots to zeroize, bit i for slot i, acted on only together with
       ABORT or SOFT_RESET in the same write

If ABORT and SOFT_RESET are both set, the write is a soft reset. A ZEROIZE mask
written without either is ignored. Writes to CTRL while STATUS.SWEEP is set are
ignored, and an ABORT in FATAL is ignored. An ABORT or SOFT_RESET written
while an earlier one is still being carried out applies to the descriptors
taken by the time of its write, and is carried out, zeroize mask included,
once the earlier one has ended. STATUS.BUSY stays set from the first stop to
the end of the last.

STATUS
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 18 14 56

   * - bits
     - field
     - reset
     - meaning
   * - 0
     - BUSY
     - 0
     - a descriptor has been taken and its record is not yet written (outside
       FATAL), or an abort, a soft reset or the stop of a FATAL event is
       being carried out
   * - 1
     - FATAL
     - 0
     - the engine is halted in FATAL
   * - 2
     - SWEEP
     - 1
     - the reset sweep is running
   * - 3
     - FAULT
     - 0
     - FATAL was entered on an internal fault (see `FATAL`_), clear outside
       FATAL
   * - 7:4
     - QUEUED
     - 0
     - descriptors taken and not yet completed, 0 to 8, the running job
       included
   * - 11:8
     - SLOT_VALID
     - 0
     - bit i set when keyslot i holds a key
   * - 15:12
     - SLOT_POLICY
     - 0
     - bit i set when keyslot i has the key-bus policy, zero for an empty slot

STATUS.QUEUED and BUSY count a descriptor from the cycle in which its
``o_axi_arvalid`` is first asserted, and drop it in the cycle in which
COMP_COUNT reads its new value. STATUS.SWEEP reads 1 from the first cycle after
``i_rst_n`` is released until the sweep ends.

IRQ_STATUS and IRQ_ENABLE
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - bit
     - cause
     - set when
   * - 0
     - DONE
     - any completion record is written
   * - 1
     - ERROR
     - a completion record with a status other than OK is written
   * - 2
     - FATAL
     - the engine enters FATAL

A record counts as written in the cycle after its write response (OKAY) is
received. In that cycle COMP_COUNT advances and the IRQ_STATUS bits of the
record are set, and both read their new values from the next cycle on.
Writing 1 to an IRQ_STATUS bit clears it. If a cause sets a bit in the same
cycle as a write clears it, the bit ends up set.

Ring and configuration registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* DESC_BASE, DESC_SIZE, COMP_BASE and COMP_SIZE ignore writes while the
  rings are in use. The rings are in use while any of these holds:

  * STATUS.BUSY is set,
  * DESC_TAIL differs from DESC_HEAD (a descriptor posted and not yet
    fetched),
  * COMP_HEAD differs from COMP_COUNT (a record written and not yet
    consumed).

  At any other time, the sweep and FATAL included, they accept writes.
  Because a posted descriptor counts, no geometry write can take effect in
  the cycle a descriptor is taken.
* DESC_SIZE and COMP_SIZE hold 0 to 8. A write whose 32-bit value is larger
  than 8 is ignored, so 0x18 leaves the register as it was.
* DESC_TAIL and COMP_HEAD ignore writes while a soft reset is being carried
  out. They accept writes at any other time, FATAL and the sweep included.
* KEYBUS_TIMEOUT accepts writes at any time. The offer from which a write
  applies is given under `Key bus`_.
* KEYBUS_LOCK bit 0 is set by writing 1. Writing 0 has no effect, and soft
  reset does not clear it. Only ``i_rst_n`` clears it.

Rings
-----

Both rings live in memory. A ring of 2\ :sup:`DESC_SIZE` (or
2\ :sup:`COMP_SIZE`) entries is indexed by a free-running 16-bit count taken
modulo the ring size, so a full ring and an empty one give different counts.
All count arithmetic below is modulo 2\ :sup:`16`. Descriptors are fetched in
count order. Each ring must lie wholly below 2\ :sup:`32`, so a
ring whose last entry would run past 0xFFFFFFFF is not allowed.

.. list-table::
   :header-rows: 1
   :widths: 18 14 68

   * - count
     - owner
     - advances when
   * - DESC_TAIL
     - software
     - software has written a descriptor and posts it (the doorbell)
   * - DESC_HEAD
     - engine
     - the read data of a descriptor has been received. DESC_HEAD reads its
       new value from the second cycle after the last beat of the fetch. A
       fetch that gets an error response does not advance it. Fetches already
       issued still advance it when their data returns.
   * - COMP_COUNT
     - engine
     - a completion record is written (its write response received)
   * - COMP_HEAD
     - software
     - software has consumed a record

Descriptor number i is at ``DESC_BASE + 32 * (i mod 2^DESC_SIZE)`` and is read
as one 32-byte burst. Record number j is written at
``COMP_BASE + 16 * (j mod 2^COMP_SIZE)`` as one 16-byte burst.

Taking a descriptor
~~~~~~~~~~~~~~~~~~~

The engine takes descriptor number i, which means it reserves a completion
entry for it and issues its read, when all of these hold:

* ``DESC_TAIL - i`` is non-zero (software has posted it),
* STATUS.QUEUED is below 8,
* ``R - COMP_HEAD < 2^COMP_SIZE``, where R is COMP_COUNT plus the descriptors
  taken and not yet completed (a completion entry is free for it),
* the engine is not in the sweep, a soft reset, or FATAL.

The engine takes a descriptor one cycle before it asserts ``o_axi_arvalid``
for its fetch. Because the entry is reserved before the fetch, the record of
every job taken, aborted jobs included, always has room. Software must keep
``DESC_TAIL - DESC_HEAD`` at or below the ring size and must not write
COMP_HEAD ahead of COMP_COUNT. The engine does not check either, and uses the
formulas above as written.

Every descriptor taken gets exactly one completion record, in the order taken,
except the descriptors that are pending when the engine enters FATAL or starts
a soft reset. Those get none. Each record carries the descriptor number in
its ``seq_number`` field, so software can match records to descriptors after
an abort.

Descriptor format
-----------------

A descriptor is eight little-endian 32-bit words.

.. list-table::
   :header-rows: 1
   :widths: 10 12 18 60

   * - word
     - bits
     - field
     - meaning
   * - 0
     - 3:0
     - opcode
     - job opcode (table below)
   * - 0
     - 5:4
     - pset
     - 0 ML-KEM-512, 1 ML-KEM-768, 2 ML-KEM-1024, 3 invalid
   * - 0
     - 7:6
     - reserved
     - must be zero
   * - 0
     - 9:8
     - slot
     - keyslot 0 to 3
   * - 0
     - 11:10
     - reserved
     - must be zero
   * - 0
     - 12
     - policy
     - 0 memory, 1 key bus
   * - 0
     - 15:13
     - reserved
     - must be zero
   * - 0
     - 31:16
     - tag
     - copied into the completion record and onto ``o_kb_tag``
   * - 1
     - 31:0
     - in_addr
     - input buffer, 16-byte aligned
   * - 2
     - 31:0
     - out_addr
     - output buffer, 16-byte aligned
   * - 3
     - 31:0
     - key_addr
     - K in memory, 32-byte aligned
   * - 4 to 7
     - 31:0
     - reserved
     - must be zero

Opcodes
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 12 20 60

   * - code
     - opcode
     - fields used
     - memory traffic
   * - 1
     - KEYGEN
     - pset, slot, policy, out_addr
     - writes ek (``384k + 32`` bytes) to out_addr
   * - 2
     - IMPORT
     - pset, slot, policy, in_addr
     - reads dk (``768k + 96`` bytes) from in_addr
   * - 3
     - ENCAPS
     - pset, policy, in_addr, out_addr, key_addr
     - reads ek from in_addr, writes c (``32(du k + dv)`` bytes) to out_addr,
       writes K (32 bytes) to key_addr under the memory policy
   * - 4
     - DECAPS
     - pset, slot, in_addr, key_addr
     - reads c from in_addr, writes K to key_addr under the memory policy
   * - 5
     - ZEROIZE
     - slot
     - none

Fields an opcode does not use are ignored, and so is the alignment of an
address it does not use. ENCAPS ignores the slot field, and DECAPS ignores the
policy field. The encoded sizes are those of FIPS 203:

.. list-table::
   :header-rows: 1

   * - set
     - k
     - du
     - dv
     - ek bytes
     - dk bytes
     - c bytes
   * - ML-KEM-512
     - 2
     - 10
     - 4
     - 800
     - 1632
     - 768
   * - ML-KEM-768
     - 3
     - 10
     - 4
     - 1184
     - 2400
     - 1088
   * - ML-KEM-1024
     - 4
     - 11
     - 5
     - 1568
     - 3168
     - 1568

Output policy
~~~~~~~~~~~~~

The effective policy of a job decides where K goes and whether key_addr is
used.

* KEYGEN and IMPORT store the descriptor policy with the key. While
  KEYBUS_LOCK is set they store the key-bus policy whatever the descriptor
  says.
* ENCAPS uses the descriptor policy, DECAPS the policy stored in its slot.
* While KEYBUS_LOCK is set, every ENCAPS and DECAPS uses the key bus, whatever
  the descriptor or the slot says.

A slot keeps its policy until it is zeroized.

Descriptor checks
~~~~~~~~~~~~~~~~~

The checks run when the job starts, after every earlier job has completed, so
they see the keyslot state left by those jobs. The first failing check in this
order gives the status, and the job then ends with no transfer other than its
record, no entropy drawn and no keyslot change:

1. BAD_DESCRIPTOR if the opcode is not 1 to 5, any reserved bit of word 0 or
   any bit of words 4 to 7 is set, pset is 3 for an opcode other than ZEROIZE,
   in_addr or out_addr is used and not 16-byte aligned, key_addr is used and
   not 32-byte aligned, or a used buffer runs past address 0xFFFFFFFF.
2. SLOT_EMPTY if the opcode is DECAPS and the slot is empty.
3. BAD_DESCRIPTOR if the opcode is DECAPS and pset differs from the parameter
   set stored in the slot.

A DECAPS or ENCAPS uses key_addr when its effective policy is memory, and
key_addr is checked only then. While KEYBUS_LOCK is set, every DECAPS and
ENCAPS has the key-bus policy, so key_addr is never checked. Without the lock,
an ENCAPS takes the policy of its descriptor, a DECAPS that of its slot, and
for the first check an empty slot counts as having the memory policy.

Because K is 32 bytes at a 32-byte-aligned address, it is always one burst
that does not cross 4 KB.

Completion record
-----------------

A record is four little-endian 32-bit words.

.. list-table::
   :header-rows: 1
   :widths: 10 12 18 60

   * - word
     - bits
     - field
     - meaning
   * - 0
     - 7:0
     - status
     - status code (table below)
   * - 0
     - 11:8
     - opcode
     - opcode field of the descriptor, as read
   * - 0
     - 13:12
     - slot
     - slot field of the descriptor, as read
   * - 0
     - 15:14
     - reserved
     - zero
   * - 0
     - 31:16
     - tag
     - tag of the descriptor
   * - 1
     - 15:0
     - seq_number
     - descriptor number i
   * - 1
     - 31:16
     - reserved
     - zero
   * - 2, 3
     - 31:0
     - reserved
     - zero

Status codes
------------

.. list-table::
   :header-rows: 1
   :widths: 8 20 72

   * - code
     - status
     - given when
   * - 0
     - OK
     - the job finished. A DECAPS reports OK whether or not c matched.
   * - 1
     - ABORTED
     - the job was running or queued when an abort took effect
   * - 2
     - BAD_DESCRIPTOR
     - a descriptor check failed
   * - 3
     - SLOT_EMPTY
     - DECAPS named an empty slot
   * - 4
     - DMA_READ
     - a read of the job input got an error response
   * - 5
     - DMA_WRITE
     - a write of the job output got an error response
   * - 6
     - EK_MODULUS
     - an ek coefficient (ENCAPS input, or the ek part of an IMPORT dk)
       decodes to a value at or above q
   * - 7
     - HASH_MISMATCH
     - the H(ek) stored in an IMPORT dk differs from SHA3-256 of its ek
   * - 8
     - KEYBUS_TIMEOUT
     - the key-bus offer was withdrawn after KEYBUS_TIMEOUT cycles
   * - 9
     - ES_FAILURE
     - ``i_es_error`` was high while the engine was taking entropy
   * - 10
     - RNG_UNDERFLOW
     - the residue buffer ran dry in the compute phase
   * - 11
     - XOF_LIMIT
     - SampleNTT found fewer than 256 values in its five blocks

When a job meets more than one error, its record carries one status, chosen
as follows:

* DMA_READ and ES_FAILURE stop the load phase. When one job meets both,
  either may be reported. Tests inject one of them a job.
* EK_MODULUS, then HASH_MISMATCH, is reported only when the whole input was
  read and every entropy word taken without error. The load phase reads the
  whole input even after it has found a bad ek coefficient.
* RNG_UNDERFLOW and XOF_LIMIT stop the compute phase at once.
* DMA_WRITE and KEYBUS_TIMEOUT arise in the output phase.
* ABORTED replaces any status not yet written.

Operations
----------

A job has three phases. The load phase reads the inputs, takes the entropy
words and checks them. The compute phase runs a fixed microcode program with
no external wait, so its length depends only on the opcode and the parameter
set. The output phase writes the outputs, delivers K and writes the record.
Only the load and output phases wait on memory, the entropy source or the key
bus.

KEYGEN
  Computes ML-KEM.KeyGen_internal(d, z) from the seeds taken from the entropy
  port, writes ek to out_addr, and fills the slot with the key, its parameter
  set and its policy.

IMPORT
  Reads dk. Each 12-bit value of the s part is reduced modulo q as it is
  decoded (ByteDecode\ :sub:`12`), and is then masked and stored. The ek part
  is checked, not reduced, and any coefficient at or above q gives EK_MODULUS.
  SHA3-256 of the ek part must equal the stored H(ek), else HASH_MISMATCH.
  On success the slot holds the key, its parameter set and its policy.

ENCAPS
  Reads a peer's ek into the scratch region with the same modulus check,
  computes ML-KEM.Encaps_internal(ek, m) with m from the entropy port, writes
  c, then delivers K. No keyslot is touched.

DECAPS
  Reads c, computes ML-KEM.Decaps_internal with the key of the slot, and
  delivers K, which is K-bar under implicit rejection. The slot key is
  refreshed as it is used, and its value is unchanged. If the residue buffer
  runs dry while s-hat is read from the slot, the key cannot be refreshed and
  is not written back, so the slot is left zeroized and empty and the job
  reports RNG_UNDERFLOW. A later DECAPS of that slot gets SLOT_EMPTY until a
  new IMPORT or KEYGEN.

ZEROIZE
  Clears the slot, its valid bit and its policy. A ZEROIZE of an empty slot
  also reports OK.

Slot state on IMPORT and KEYGEN
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The target slot's valid bit is cleared once the descriptor checks have
passed, as the load phase starts. A job refused by the descriptor checks, or
aborted while still queued, leaves the slot as it was, unless the abort's
zeroize mask names it.

The job is committed when its completion record is issued with status OK. Its
key may be loaded into the slot before then, but any event that lands before
the commit (an error, an abort, a soft reset, or FATAL from a descriptor
fetch or an internal fault) leaves the slot zeroized and empty, and so does a write error on the
record itself. An abort or soft reset after the commit keeps the slot, and
the record says OK. STATUS.SLOT_VALID can therefore be read as 1 between the
end of the output phase and the record, and software must judge the slot by
the record. For KEYGEN the key is loaded only after the ek write responses
have returned OKAY.

Output commit
~~~~~~~~~~~~~

* ENCAPS writes c, waits for all its write responses, and only if every one
  was OKAY delivers K. A write error on c gives DMA_WRITE and K is neither
  written nor offered.
* K in memory is written as one burst of two beats. If its response is an
  error the status is DMA_WRITE. The engine never writes part of K.
* The completion record is written only after every write response of the
  job's outputs has been received and, under the key-bus policy, the offer has
  been taken or withdrawn.
* A job that fails before its K burst writes no K.
* An abort, a soft reset or FATAL takes effect in a cycle T: the cycle its
  CTRL write is accepted, or the cycle of the FATAL event (see `FATAL`_). A
  K burst whose ``o_axi_awvalid`` was first asserted in cycle T or earlier
  completes, because AXI does not let a valid address be withdrawn. A K
  burst whose ``o_axi_awvalid`` was not asserted by cycle T never asserts it,
  so that K is not written at all.
* A whole K can therefore be in memory under an ABORTED record, or under no
  record at all after a soft reset, FATAL or ``i_rst_n``. Software must treat
  K as delivered only when the record says OK.

Ordering and shared resources
-----------------------------

Jobs start, end and complete in ring order, one at a time. Job i + 1 starts its
descriptor checks only after the write response of record i has been received.
Descriptor fetches run ahead of the running job, up to the queue depth.

Where requests meet on one resource, the outcome is as follows.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - case
     - outcome
   * - two jobs name one keyslot
     - The later job sees the slot as the earlier one left it. A DECAPS queued
       behind an IMPORT or KEYGEN to the same slot uses the new key, or gets
       SLOT_EMPTY if that job failed. A DECAPS behind a ZEROIZE gets
       SLOT_EMPTY.
   * - abort with a zeroize mask that names the slot of the running job
     - The job stops first, then the slot is zeroized. The job reports
       ABORTED.
   * - job output buffer read by a later job
     - The later job sees the earlier output, because the earlier job's writes
       all had their responses before its record was written.
   * - input and output buffers of one job overlap
     - Allowed. The whole input is read before any output is written, so the
       result is as if the buffers were disjoint.
   * - two output buffers of one job overlap (c and K of ENCAPS)
     - Allowed. c is written before K, so K's bytes remain where they overlap.
   * - software writes a descriptor entry not yet taken
     - The engine reads an entry only after DESC_TAIL has passed it, and uses
       whatever bytes its read returns. Software must finish writing an entry
       before advancing DESC_TAIL past it.
   * - software reuses a descriptor entry
     - Allowed once DESC_HEAD has passed it. The job uses its own copy.
   * - software reads a record
     - Record j is complete in memory once COMP_COUNT has passed j. Its entry
       may be reused by the engine only after COMP_HEAD has passed j.
   * - a job buffer overlaps a ring
     - Not allowed. The ring contents are then undefined.
   * - descriptor fetches and the running job's transfers on the AXI4 port
     - The order between them is free. Responses return in request order
       because every transfer uses ID 0.
   * - KEYBUS_LOCK set while jobs are queued
     - Applies to every job whose descriptor checks run after the write. A
       job's checks run no earlier than two cycles after the later of the
       previous record's write response and the last beat of its own
       descriptor fetch, so a write accepted up to one cycle after that
       applies to it. A job already past its checks keeps its policy.
   * - key-bus transfer in the cycle an abort takes effect
     - The transfer stands, so the consumer holds K, and the job still reports
       ABORTED.
   * - doorbell during the sweep
     - DESC_TAIL is recorded. Descriptors are taken once the sweep ends.
   * - doorbell in FATAL
     - DESC_TAIL is recorded and nothing is taken until a soft reset.

Abort
-----

An abort takes effect in the cycle its CTRL write is accepted and applies to
every descriptor taken by then, so it covers a descriptor whose
``o_axi_arvalid`` is first asserted no later than the cycle of the CTRL
write. Descriptors taken afterwards run normally.

* The running job stops at the next point of its program where no stream is
  open, and its working state is cleared. Until then it may still issue
  bursts of its open input, c or ek stream and take entropy words, but no K
  burst and no key-bus offer. Bursts already issued complete. A K burst is
  written only under the rule of `Output commit`_, so K is either fully
  written or not written at all. A key-bus offer is withdrawn.
* The running job and every queued job then complete in ring order as
  ABORTED. A job whose record has been taken for writing by the cycle of the
  CTRL write is not covered, and its record keeps its status, OK included.
  The engine takes a record one cycle before it asserts ``o_axi_awvalid`` for
  it, so a record whose ``o_axi_awvalid`` is first asserted no later than the
  cycle after the CTRL write keeps its status.
* The slots named in the zeroize mask are zeroized and made empty after the
  running job has stopped. The target of an IMPORT, KEYGEN or ZEROIZE that
  had passed its descriptor checks and is not yet committed is zeroized as
  well. Other slots are kept.
* An aborted ZEROIZE therefore always leaves its slot zeroized and empty,
  never partly erased, although its record says ABORTED.
* An abort with no job taken only zeroizes the named slots. They are empty
  within 2,048 cycles of the CTRL write. The bound holds for an abort carried
  out at once.
* A stopped job leaves no byte of s-hat or z in any engine buffer outside the
  keyslots once its record has been written. The same holds for a soft reset
  once STATUS.BUSY falls, and for FATAL once the stopped job has been cleared.

Because the running job stops only where no stream is open, the time to its
record depends on where the abort lands. The table bounds that time for every
program. Cycle 0 is the cycle in which the CTRL write is accepted, and the
bound is the last cycle in which ``o_axi_awvalid`` of the ABORTED record of
the running job can first be asserted. It holds for an abort with an empty
zeroize mask and no descriptor fetch outstanding, with memory that takes every
address and beat at once and answers every read burst (first beat) and every
write burst (response) L cycles after its address or last beat. The bound is
the larger of the two columns. The fixed column covers stops in the compute
phase and in any stretch without a memory transfer, and the other column stops
that wait for one load or write. The figures are printed by
``make seq-stop-bound`` from the program listing.

===========  =====  =========
Program      Fixed  With L
===========  =====  =========
ZEROIZE      778    -
IMPORT-512   781    1,034 + L
IMPORT-768   781    1,294 + L
IMPORT-1024  822    1,554 + L
DECAPS-512   1,779  133 + L
DECAPS-768   2,839  153 + L
DECAPS-1024  3,471  183 + L
ENCAPS-512   1,136  137 + L
ENCAPS-768   1,410  159 + L
ENCAPS-1024  1,683  187 + L
KEYGEN-512   1,503  781 + L
KEYGEN-768   1,501  781 + L
KEYGEN-1024  1,774  781 + L
===========  =====  =========

The abort that waits longest in the compute phase lands at the start of the
longest stretch without a stopping point, given for each program in the
``dhk_seq`` unit notes. In DECAPS that stop sets the fixed bound.

Soft reset
----------

A soft reset does what an abort does, but writes no completion records. Once
every issued burst has completed, the queue, the sequencer and the four ring
counts (DESC_TAIL, DESC_HEAD, COMP_HEAD, COMP_COUNT) return to zero, FATAL is
left, and STATUS.BUSY falls. DESC_BASE, DESC_SIZE, COMP_BASE, COMP_SIZE,
IRQ_ENABLE, IRQ_STATUS, KEYBUS_TIMEOUT and KEYBUS_LOCK keep their values.
Keyslots are kept except as listed for abort. The first register access and
doorbell after STATUS.BUSY falls are handled normally. STATUS.FAULT falls
with FATAL.

A record taken for writing by the cycle of the CTRL write (its
``o_axi_awvalid`` first asserted no later than the cycle after) still
completes. It sets
IRQ_STATUS.DONE (and ERROR if its status is not OK), and COMP_COUNT then
returns to zero with the other counts.

FATAL
-----

These events put the engine in FATAL:

* a read error on a descriptor fetch,
* a write error on a completion record,
* an internal fault: a command of the sequencer that reaches a unit while the
  unit is busy and cannot take it, a draw of fresh random bits from the
  random number generator while it holds no completed reseed, or a unit that
  runs on its fixed schedule (the polynomial unit, the comparison and
  selection unit, the message decoder, the masked Keccak, the XOF and the
  sampler) and is still busy when its scheduled time ends. STATUS.FAULT is
  set together with STATUS.FATAL.

The FATAL event of a descriptor read error is the cycle after the last read
beat of that fetch, and that of a record write error the cycle after its write
response. The FATAL event of an internal fault is the cycle in which the fault
reaches the host block (``i_seq_fault`` of ``dhk_host``). That is two cycles
after the cycle in which the dropped command or the refused draw reached its
unit, and two cycles after the last cycle of the scheduled time of a late
unit. The cycle of the FATAL event is T of the K rule in `Output commit`_.
A late unit is always reported before its job offers or writes K, writes c or
ek, or commits its slot, so such a job delivers no output at all.

In FATAL:

* The running job stops as for an abort and bursts already issued complete.
  A K burst is written only under the rule of `Output commit`_, with T the
  cycle of the FATAL event given above. A key-bus offer is withdrawn.
* No further records are written and no further descriptors are taken. The
  running job and the pending descriptors get no record and STATUS.QUEUED
  reads zero. A record already taken for writing by T is written with its
  status and counts as any record (COMP_COUNT and IRQ_STATUS.DONE), as for an
  abort.
* Keyslots are kept, except the target of an IMPORT, KEYGEN or ZEROIZE that
  had passed its descriptor checks and is not yet committed, which is
  zeroized. After a write error on the record of such a job, its target is
  zeroized too.
* A descriptor fetch that gets an error response does not advance DESC_HEAD.
* STATUS.FATAL and IRQ_STATUS.FATAL are set.
* After a record write error that record stays unwritten and COMP_COUNT does
  not count it. After a fetch error DESC_TAIL is ahead of DESC_HEAD, so the
  rings stay in use while software leaves DESC_TAIL there.

Only a soft reset or ``i_rst_n`` leaves FATAL. A soft reset returns every unit
to its idle state, including a unit left busy by an internal fault, so no
``i_rst_n`` is needed to recover.

Reset
-----

``i_rst_n`` must be asserted together with the reset of the AXI fabric on both
ports, because an AXI manager cannot abandon a burst. The entropy source and
the key-bus consumer need not be reset with it. Asserting ``i_rst_n`` without
the fabric reset is outside this specification.

While ``i_rst_n`` is low:

* no port accepts or offers a transfer. ``o_axil_awready``, ``o_axil_wready``,
  ``o_axil_bvalid``, ``o_axil_arready``, ``o_axil_rvalid``, every
  ``o_axi_*valid``, ``o_axi_bready``, ``o_axi_rready``, ``o_es_ready``,
  ``o_kb_valid`` and ``o_irq`` are low,
* every clock gate is open so that the reset reaches every flop,
* a key-bus offer is withdrawn and the consumer must discard it.

One cycle of ``i_rst_n`` low resets the engine. After ``i_rst_n`` is released,
every register has its reset value, every keyslot is empty and KEYBUS_LOCK is
clear. The engine then runs the sweep, which writes zero to every word of the
keyslot stores, the polynomial banks, the memory buffer and every working
register that holds shares. STATUS.SWEEP is set while it runs. The sweep has a
fixed length. Counting the first cycle with ``i_rst_n`` high as cycle 0,
STATUS.SWEEP reads 0 from cycle 1,927 on, which is within the limit of 2,048
cycles.

The AXI4-Lite port accepts accesses from the first cycle after reset, the
sweep included. A doorbell written during the sweep is recorded and acted on
when the sweep ends. CTRL writes during the sweep are ignored.

Clock enables and idle
----------------------

Each unit other than ``dhk_host`` has its own clock enable through the
clock-gate wrapper.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - unit
     - clock enabled
   * - ``dhk_host``
     - always
   * - ``dhk_seq``
     - by ``dhk_host`` while a job is taken, a sweep is pending, or an abort or
       soft reset is being carried out
   * - ``dhk_dma``
     - by ``dhk_host`` while a descriptor fetch or a record write is
       outstanding, and by ``dhk_seq`` during a job, a clear and the sweep
   * - every other unit
     - by ``dhk_seq`` only, as each program step requires

The engine is idle when STATUS.BUSY and STATUS.SWEEP are clear, no
descriptor can be taken, no AXI transfer is outstanding and no key is offered.
While it is idle every clock except that of ``dhk_host`` is stopped and every
RAM is disabled, so no flop outside ``dhk_host`` toggles. The first doorbell
after any length of idle is taken normally.

Latency and clock-enable counts per program
-------------------------------------------

There is one microcode program per opcode and parameter set, plus the sweep.
Each program has a fixed compute-phase length and a fixed number of enabled
cycles for each unit, whatever the key, the ciphertext or the random values.
The figures are produced by the microcode and measured by the testbench, which
compares each unit's enabled cycles in every job with the program's figure,
counting ``dhk_dma`` ring traffic separately. For the same memory and entropy
timing, two jobs of one program take the same number of cycles from doorbell
to record, for valid and invalid ciphertexts alike. ML-KEM-768 DECAPS must
take under 14,000 cycles from doorbell to interrupt with a memory of 100
cycles' latency, and must draw under 3,000,000 fresh random bits.

The compute-phase length and the cycles from doorbell to interrupt of every
program are given in the cycle-count table of the ``dhk_seq`` unit notes,
measured by the ``seq`` unit test and ``top_enables``. The enabled cycles of
every unit are given in the clock-enable table of the architecture notes, and
``top_enables`` and ``top_decaps`` check every job against it. All three tests
run in ``make test``.
