dhk_host
========

Design
------

dhk_host is the only unit that is always clocked. It holds the AXI4-Lite register
file, asks dhk_dma for descriptor fetches and completion writes, keeps the eight-entry
job queue, checks each descriptor before a job starts and hands jobs to dhk_seq one at
a time. It also produces the clock enables of dhk_seq and dhk_dma. The register map,
the ring rules and the record format are those of the interface specification, and this
note covers what is seen at the unit's own ports.

The queue is a ring of eight slots with three pointers:

* fill, where the next descriptor lands,
* dispatch, the next job to check and hand to dhk_seq,
* retire, the next record to write.

A slot is claimed when the fetch request is accepted, so a fetch still in flight already
owns the slot its descriptor will land in. The number of claimed slots (STATUS.QUEUED)
counts fetches in flight, queued jobs, the running job and jobs whose record is not yet
written. A fetch is requested only when a slot and a completion entry are both free.
The completion entry test is ``COMP_COUNT - COMP_HEAD + claimed < 2^COMP_SIZE``.

The ring geometry (DESC_BASE, DESC_SIZE, COMP_BASE and COMP_SIZE) takes writes only
while the rings are drained. A write is ignored while STATUS.BUSY is set, while DESC_TAIL
differs from DESC_HEAD, or while COMP_HEAD differs from COMP_COUNT. A fetch needs a
posted descriptor, so no geometry write lands in the cycle a slot is claimed, and the
geometry stays fixed from the doorbell until the last record has been consumed. The
assertions a_geometry_fixed_in_use and a_geometry_fixed_on_take check both rules.

The AXI4-Lite channels sit in dhk_host_axil. Register writes hold the address and data
in their own buffers, so they may come in either order or together. A write takes effect
in the cycle its second half is accepted and is answered in the next cycle, and no new
write is accepted while a response waits for i_axil_bready. One read is handled at a
time. A write with a strobe other than ``4'b1111`` or to an offset outside the map gets
SLVERR and changes nothing. A read of an unmapped offset returns zero with SLVERR.

Normal operation
----------------

1. Software advances DESC_TAIL. While DESC_TAIL differs from the requested count, a
   slot and a completion entry are free, and the engine is not in the sweep, a soft
   reset or FATAL, o_desc_req_valid is raised with the address of the next entry.
2. dhk_dma returns the 32 bytes on i_desc with i_desc_valid. DESC_HEAD advances. The
   reserved bits are checked here and the rest of the descriptor is stored.
3. Once every earlier record has been written and no job is running, the dispatch slot
   is checked against the opcode, parameter set, addresses and keyslot metadata. A job
   that fails is marked done with BAD_DESCRIPTOR or SLOT_EMPTY and never reaches dhk_seq.
   A job that passes is offered on o_job_valid with its effective policy. The policy
   is taken in the cycle of the checks, with KEYBUS_LOCK as it is in that cycle, and is
   held while the offer waits. KEYBUS_LOCK is read nowhere else.
4. dhk_seq reports the end with i_job_done and i_job_status, after every output write
   of the job has its response.
5. The record is requested on o_comp_req_valid. When i_comp_done returns without error,
   COMP_COUNT advances, IRQ_STATUS.DONE is set, and ERROR as well for a status other
   than OK.

Abort, soft reset and FATAL
---------------------------

* An accepted CTRL write with ABORT or SOFT_RESET marks every claimed slot whose record
  is not already being written as aborted, and queues a control request. Its record
  will carry ABORTED whatever status the job reports.
* The request is raised on o_ctrl_valid, with o_ctrl_soft_reset and o_ctrl_zeroize held
  steady, until dhk_seq answers with i_ctrl_done. dhk_seq stops the running job, clears
  working state, drains its bursts and zeroizes the named slots before it answers, and
  it does not report i_job_done for the stopped job.
* The operation ends when i_ctrl_done has been seen and no fetch is in flight (for soft
  reset and FATAL, no record write either). The stopped job is then marked done.
* After an abort, fetching continues and the aborted slots retire in ring order as
  ABORTED records. Descriptors taken after the CTRL write run normally.
* After a soft reset the queue, DESC_TAIL, DESC_HEAD, COMP_HEAD and COMP_COUNT are zero
  and FATAL is clear. No records are written from the CTRL write until the end.
* The oldest unretired job is uncommitted when it is an IMPORT, KEYGEN or ZEROIZE that
  is running, or has ended OK and is waiting for its record, and it is not already
  aborted. Its slot is added to the zeroize mask of an abort, a soft reset or FATAL
  that arrives before its record burst is issued, and to the mask raised by a write
  error on that record. dhk_keyslot may already hold the new key at that point, so
  the host must name the slot itself.
* A record request that dhk_dma takes in the cycle of the CTRL write or of the fetch
  error has already left with its status, so it counts as being written. Its entry is
  not marked aborted and its slot is kept. The record and the slot therefore agree in
  every cycle alignment, which a_record_slot_agree checks.
* A descriptor read error, a record write error or i_seq_fault sets FATAL and raises an
  abort, whose zeroize mask is empty apart from the slot named above. i_seq_fault also sets
  STATUS.FAULT, which clears with FATAL at the end of a soft reset. A fault in the last
  cycle of a soft reset enters FATAL again. No further fetch, dispatch or record follows, and once the
  abort ends the queue is emptied without records.
* A second request while one is in progress waits and runs after it. CTRL writes in
  the sweep, and an ABORT in FATAL, are ignored.

DMA stop
--------

o_dma_stop goes to i_stop of dhk_dma, which keeps a K burst off the bus once it is high, and
in dhk_top it masks o_kb_valid and the i_kb_ready of dhk_keyslot, so no key-bus offer rises
or transfers after the stop. It
is a register, set in the cycle after an accepted CTRL write with ABORT or SOFT_RESET or a
FATAL event, because each of these queues a control request or finds one active. It stays
high while a request is queued or active, which covers the whole stop up to i_ctrl_done and
the end of the operation, and falls in the cycle after the last one ends. No job is offered
while it is high. An ABORT ignored in FATAL raises no stop, since no job runs then.

Ports
-----

The AXI4-Lite ports and o_irq are the top-level ports of the same names. Every ready
and valid that the unit drives on AXI4-Lite, and o_irq, is low while i_rst_n is low.

=====================  ====  ================  ===========================================
Port                   Dir   Type              Description
=====================  ====  ================  ===========================================
i_clk                  in    logic             Clock, never gated
i_rst_n                in    logic             Synchronous reset, active low
i_axil_*, o_axil_*     --    --                AXI4-Lite subordinate, 12-bit address
o_irq                  out   logic             IRQ_STATUS & IRQ_ENABLE non-zero
o_desc_req_valid       out   logic             Descriptor fetch request
i_desc_req_ready       in    logic             dhk_dma takes the request
o_desc_req_addr        out   logic [31:0]      32-byte aligned entry address
i_desc_valid           in    logic             Descriptor returned, one cycle
i_desc                 in    desc_t            Descriptor bytes, byte 0 in bits 7:0
i_desc_error           in    logic             A beat had a response other than OKAY
o_comp_req_valid       out   logic             Record write request
i_comp_req_ready       in    logic             dhk_dma takes the request and its data
o_comp_req_addr        out   logic [31:0]      16-byte aligned entry address
o_comp_req_data        out   comp_t            Record, captured by dhk_dma on ready
i_comp_done            in    logic             Write response received, one cycle
i_comp_error           in    logic             Response was not OKAY
o_job_valid            out   logic             Checked job offered
i_job_ready            in    logic             dhk_seq takes the job
o_job                  out   job_t             Descriptor fields and effective policy
i_job_done             in    logic             Running job ended, one cycle
i_job_status           in    status_e          Its status
o_ctrl_valid           out   logic             Abort or soft reset requested
o_ctrl_soft_reset      out   logic             The request is a soft reset
o_ctrl_zeroize         out   logic [3:0]       Keyslots to zeroize
i_ctrl_done            in    logic             dhk_seq finished the request, one cycle
i_sweep_done           in    logic             Reset sweep finished, one cycle
i_seq_fault            in    logic             Internal fault (o_fault of dhk_seq), FATAL
o_dma_stop             out   logic             Stop of K output, to i_stop of dhk_dma and the key bus
i_seq_dma_en           in    logic             dhk_seq wants dhk_dma clocked
o_seq_clk_en           out   logic             Clock enable of dhk_seq
o_dma_clk_en           out   logic             Clock enable of dhk_dma
i_slot_info            in    slot_info_t [4]   Valid, policy and parameter set per slot
o_keybus_timeout       out   logic [31:0]      KEYBUS_TIMEOUT register
=====================  ====  ================  ===========================================

Handshakes
----------

* o_desc_req_valid and o_comp_req_valid may fall before ready, because the conditions
  behind them can change (an abort, FATAL or a register write). dhk_dma must take a
  request only in a cycle where valid and ready are both high. Only one record write is
  outstanding at a time, and fetch responses must return in request order.
* o_job stays steady while o_job_valid is high. The offer is withdrawn without a
  transfer only when an abort, soft reset or FATAL arrives. A job taken in the same
  cycle as the CTRL write is running and is stopped by the request.
* i_job_done is accepted only while a job is running. i_ctrl_done is accepted only while
  o_ctrl_valid is high.

Clock enables
-------------

============  ===================================================================
Enable        High while
============  ===================================================================
o_seq_clk_en  a slot is claimed, a control request is active or the sweep is pending
o_dma_clk_en  a fetch or record write is requested or outstanding, or i_seq_dma_en
============  ===================================================================

Both enables are combinational from dhk_host state, so a request and the enable that
lets dhk_dma see it rise in the same cycle.

Verification
------------

The unit test (dv/unit/host) drives the AXI4-Lite port through the shared driver and
stands in for dhk_dma and dhk_seq from C++. Expected records come from the descriptor
rules of the interface specification, coded in the test. It covers:

* register reset values, every write order, address bits 1:0, partial strobes,
  unmapped offsets, read-only registers and random back-to-back traffic with response
  backpressure,
* a wrapping ring of valid, malformed and refused descriptors with random fetch and
  record latencies,
* a full queue, the completion reservation, the W1C interrupt and the key-bus lock,
* geometry writes refused with a descriptor posted and not fetched, with a job running,
  with a record owed and with a record not yet consumed, and taken once both rings are
  drained, with every fetch and record at the old addresses meanwhile,
* abort and soft reset with eight jobs taken, FATAL on a descriptor read error and on
  a record write error, a doorbell during the sweep,
* the slot of an IMPORT added to the zeroize mask of an abort before its record and
  of a write error on its record, and left out of an abort after a KEYGEN record
  has been issued,
* an abort and a descriptor read error in each cycle from three before to three after
  the take of an IMPORT record request, where a stop before the take must give an
  ABORTED record (or none, for FATAL) and a mask that names the slot, and a stop in or
  after the take cycle an OK record and an empty mask,
* i_rst_n in mid-traffic followed by an access in the first cycle after reset,
* an internal fault with a job running and four queued (FATAL, FAULT, no record, the
  sequencer request), a second fault in FATAL, a fault with no job taken, a soft reset out
  of each, and FAULT left clear by a descriptor read error,
* o_dma_stop for an abort, a soft reset, a descriptor read error, a record write error and
  an internal fault, each from a running job: low in the cycle of the event, high from the
  next until the sequencer stand-in answers, and low again 20 cycles later. A monitor checks
  in every test that each such event raises the stop in the next cycle, that the stop is
  high while a request is active and that no job is taken with it high,
* that no stand-in acts while its clock enable is low.
