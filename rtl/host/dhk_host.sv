// Host interface with the register file, the rings, the job queue and the interrupt.
module dhk_host
  import dhk_pkg::*;
  import dhk_host_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-LITE SUBORDINATE
    input  logic                   i_axil_awvalid,
    output logic                   o_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] i_axil_awaddr,
    input  logic [            2:0] i_axil_awprot,
    input  logic                   i_axil_wvalid,
    output logic                   o_axil_wready,
    input  logic [AXIL_DATA_W-1:0] i_axil_wdata,
    input  logic [            3:0] i_axil_wstrb,
    output logic                   o_axil_bvalid,
    input  logic                   i_axil_bready,
    output logic [            1:0] o_axil_bresp,
    input  logic                   i_axil_arvalid,
    output logic                   o_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] i_axil_araddr,
    input  logic [            2:0] i_axil_arprot,
    output logic                   o_axil_rvalid,
    input  logic                   i_axil_rready,
    output logic [AXIL_DATA_W-1:0] o_axil_rdata,
    output logic [            1:0] o_axil_rresp,
    output logic                   o_irq,

    // RING TRAFFIC THROUGH DHK_DMA
    output logic                   o_desc_req_valid,
    input  logic                   i_desc_req_ready,
    output logic  [AXI_ADDR_W-1:0] o_desc_req_addr,
    input  logic                   i_desc_valid,
    input  desc_t                  i_desc,
    input  logic                   i_desc_error,
    output logic                   o_comp_req_valid,
    input  logic                   i_comp_req_ready,
    output logic  [AXI_ADDR_W-1:0] o_comp_req_addr,
    output comp_t                  o_comp_req_data,
    input  logic                   i_comp_done,
    input  logic                   i_comp_error,

    // SEQUENCER
    output logic                    o_job_valid,
    input  logic                    i_job_ready,
    output job_t                    o_job,
    input  logic                    i_job_done,
    input  status_e                 i_job_status,
    output logic                    o_ctrl_valid,
    output logic                    o_ctrl_soft_reset,
    output logic    [ZEROIZE_W-1:0] o_ctrl_zeroize,
    input  logic                    i_ctrl_done,
    input  logic                    i_sweep_done,
    input  logic                    i_seq_fault,        // internal fault, enters FATAL
    input  logic                    i_seq_dma_en,
    output logic                    o_dma_stop,         // to i_stop of dhk_dma
    output logic                    o_seq_clk_en,
    output logic                    o_dma_clk_en,

    // KEYSLOT METADATA AND SETTINGS
    input  slot_info_t [KEYSLOTS-1:0] i_slot_info,
    output logic       [        31:0] o_keybus_timeout
);

  localparam int unsigned QUEUE_INDEX_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned RING_SIZE_W = $clog2(RING_LOG2_MAX + 1);
  localparam int unsigned IRQ_W = 3;
  localparam logic [AXI_ADDR_W:0] ADDRESS_SPACE = {1'b1, AXI_ADDR_W'(0)};

  typedef logic [QUEUE_INDEX_W-1:0] queue_index_t;
  typedef logic [RING_COUNT_W-1:0] ring_count_t;

  // A buffer must end at or below the top of the address space
  function automatic logic buffer_bad(logic [AXI_ADDR_W-1:0] addr, logic [11:0] bytes,
                                      logic [4:0] align_mask);
    buffer_bad = (addr[4:0] & align_mask) != '0
        || {1'b0, addr} + (AXI_ADDR_W + 1)'(bytes) > ADDRESS_SPACE;
  endfunction

  // ======================================================================
  // REGISTER STATE
  // ======================================================================
  logic [AXI_ADDR_W-1:5] desc_base_r;
  logic [AXI_ADDR_W-1:5] desc_base_nxt;
  logic [RING_SIZE_W-1:0] desc_size_r;
  logic [RING_SIZE_W-1:0] desc_size_nxt;
  ring_count_t desc_tail_r;
  ring_count_t desc_tail_nxt;
  ring_count_t desc_head_r;  // descriptors arrived
  ring_count_t desc_head_nxt;
  ring_count_t fetch_count_r;  // descriptors requested
  ring_count_t fetch_count_nxt;
  logic [AXI_ADDR_W-1:4] comp_base_r;
  logic [AXI_ADDR_W-1:4] comp_base_nxt;
  logic [RING_SIZE_W-1:0] comp_size_r;
  logic [RING_SIZE_W-1:0] comp_size_nxt;
  ring_count_t comp_head_r;
  ring_count_t comp_head_nxt;
  ring_count_t comp_count_r;
  ring_count_t comp_count_nxt;
  logic [IRQ_W-1:0] irq_status_r;
  logic [IRQ_W-1:0] irq_status_nxt;
  logic [IRQ_W-1:0] irq_enable_r;
  logic [IRQ_W-1:0] irq_enable_nxt;
  logic [31:0] keybus_timeout_r;
  logic [31:0] keybus_timeout_nxt;
  logic keybus_lock_r;
  logic keybus_lock_nxt;
  logic irq_r;

  // ======================================================================
  // AXI4-LITE CHANNELS
  // ======================================================================
  logic write_accept;
  logic [AXIL_ADDR_W-1:0] write_offset;
  logic [AXIL_DATA_W-1:0] write_data;
  logic [AXIL_ADDR_W-1:0] read_offset;
  logic [AXIL_DATA_W-1:0] read_data;
  logic read_known;

  dhk_host_axil u_axil (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_axil_awvalid(i_axil_awvalid),
      .o_axil_awready(o_axil_awready),
      .i_axil_awaddr (i_axil_awaddr),
      .i_axil_awprot (i_axil_awprot),
      .i_axil_wvalid (i_axil_wvalid),
      .o_axil_wready (o_axil_wready),
      .i_axil_wdata  (i_axil_wdata),
      .i_axil_wstrb  (i_axil_wstrb),
      .o_axil_bvalid (o_axil_bvalid),
      .i_axil_bready (i_axil_bready),
      .o_axil_bresp  (o_axil_bresp),
      .i_axil_arvalid(i_axil_arvalid),
      .o_axil_arready(o_axil_arready),
      .i_axil_araddr (i_axil_araddr),
      .i_axil_arprot (i_axil_arprot),
      .o_axil_rvalid (o_axil_rvalid),
      .i_axil_rready (i_axil_rready),
      .o_axil_rdata  (o_axil_rdata),
      .o_axil_rresp  (o_axil_rresp),
      .o_write       (write_accept),
      .o_write_offset(write_offset),
      .o_write_data  (write_data),
      .o_read_offset (read_offset),
      .i_read_data   (read_data),
      .i_read_known  (read_known)
  );

  function automatic logic write_to(logic [AXIL_ADDR_W-1:0] offset);
    write_to = write_accept && write_offset == offset;
  endfunction

  // ======================================================================
  // JOB QUEUE STATE
  // ======================================================================
  // Slots are given out in fetch order, so a fetch still in flight already owns the
  // slot its descriptor will land in.
  job_t [QUEUE_DEPTH-1:0] queue_job_r;
  logic [QUEUE_DEPTH-1:0] queue_reserved_r;  // reserved bits set
  logic [QUEUE_DEPTH-1:0] queue_reserved_nxt;
  logic [QUEUE_DEPTH-1:0] queue_done_r;
  logic [QUEUE_DEPTH-1:0] queue_done_nxt;
  logic [QUEUE_DEPTH-1:0] queue_aborted_r;
  logic [QUEUE_DEPTH-1:0] queue_aborted_nxt;
  status_e [QUEUE_DEPTH-1:0] queue_status_r;
  status_e [QUEUE_DEPTH-1:0] queue_status_nxt;
  logic [QUEUE_DEPTH-1:0] queue_taken;

  logic [QUEUE_PTR_W-1:0] fill_ptr_r;  // next arrival
  logic [QUEUE_PTR_W-1:0] fill_ptr_nxt;
  logic [QUEUE_PTR_W-1:0] dispatch_ptr_r;  // next job for the sequencer
  logic [QUEUE_PTR_W-1:0] dispatch_ptr_nxt;
  logic [QUEUE_PTR_W-1:0] retire_ptr_r;  // next completion record
  logic [QUEUE_PTR_W-1:0] retire_ptr_nxt;
  logic [QUEUE_COUNT_W-1:0] inflight_r;  // fetches issued, descriptor not back
  logic [QUEUE_COUNT_W-1:0] inflight_nxt;
  logic [QUEUE_COUNT_W-1:0] queued;
  logic [QUEUE_COUNT_W-1:0] taken;

  logic offer_r;
  logic offer_nxt;
  logic running_r;
  logic running_nxt;
  queue_index_t running_index_r;
  queue_index_t running_index_nxt;
  logic comp_busy_r;
  logic comp_busy_nxt;
  logic fatal_r;
  logic fatal_nxt;
  logic fault_r;  // FATAL entered on an internal fault
  logic fault_nxt;
  logic dma_stop_r;
  logic sweep_pending_r;
  logic sweep_pending_nxt;

  // Control operation in progress and the one waiting behind it
  logic ctrl_active_r;
  logic ctrl_active_nxt;
  logic ctrl_soft_r;
  logic ctrl_soft_nxt;
  logic [ZEROIZE_W-1:0] ctrl_zeroize_r;
  logic [ZEROIZE_W-1:0] ctrl_zeroize_nxt;
  logic ctrl_seq_done_r;
  logic ctrl_seq_done_nxt;
  logic ctrl_pending_r;
  logic ctrl_pending_nxt;
  logic ctrl_pending_soft_r;
  logic ctrl_pending_soft_nxt;
  logic [ZEROIZE_W-1:0] ctrl_pending_zeroize_r;
  logic [ZEROIZE_W-1:0] ctrl_pending_zeroize_nxt;

  // Records an abort still owes, up to the queue entry that ends its cover
  logic abort_owed_r;
  logic abort_owed_nxt;
  logic [QUEUE_PTR_W-1:0] abort_end_ptr_r;
  logic [QUEUE_PTR_W-1:0] abort_end_ptr_nxt;

  queue_index_t fill_index;
  queue_index_t take_index;
  queue_index_t dispatch_index;
  queue_index_t retire_index;

  assign fill_index = fill_ptr_r[QUEUE_INDEX_W-1:0];
  assign take_index = fill_index + QUEUE_INDEX_W'(inflight_r);
  assign dispatch_index = dispatch_ptr_r[QUEUE_INDEX_W-1:0];
  assign retire_index = retire_ptr_r[QUEUE_INDEX_W-1:0];
  assign queued = QUEUE_COUNT_W'(fill_ptr_r - retire_ptr_r);
  assign taken = queued + inflight_r;

  // The distance from the retire entry wraps in the index width, so it is held in its own
  // variable before the compare widens it.
  queue_index_t retire_distance[QUEUE_DEPTH];

  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      retire_distance[i] = queue_index_t'(i) - retire_index;
      queue_taken[i] = QUEUE_COUNT_W'(retire_distance[i]) < taken;
    end
  end

  // ======================================================================
  // RING ARITHMETIC
  // ======================================================================
  ring_count_t desc_index_mask;
  ring_count_t comp_index_mask;
  ring_count_t comp_unconsumed;
  logic [RING_COUNT_W:0] comp_claimed;
  logic [RING_COUNT_W:0] comp_entries;
  logic ctrl_busy;
  logic soft_busy;
  logic soft_hold;
  logic status_busy;
  logic rings_in_use;
  logic fetch_ok;
  logic fetch_take;
  logic comp_take;

  assign desc_index_mask = ring_count_t'((1 << desc_size_r) - 1);
  assign comp_index_mask = ring_count_t'((1 << comp_size_r) - 1);
  assign comp_unconsumed = comp_count_r - comp_head_r;
  assign comp_claimed = {1'b0, comp_unconsumed} + (RING_COUNT_W + 1)'(taken);
  assign comp_entries = (RING_COUNT_W + 1)'(1) << comp_size_r;
  assign ctrl_busy = ctrl_active_r || ctrl_pending_r;
  assign soft_busy = (ctrl_active_r && ctrl_soft_r) || (ctrl_pending_r && ctrl_pending_soft_r);
  assign status_busy = (!fatal_r && taken != 0) || ctrl_busy || comp_busy_r;

  // A soft reset queued behind an abort lets the abort's records out first
  assign soft_hold = soft_busy && !(ctrl_pending_soft_r && !ctrl_soft_r && abort_owed_r);

  // The ring geometry may change only with both rings drained. A posted descriptor counts
  // as in use, so a write can never land in the cycle that takes it.
  assign rings_in_use = status_busy || desc_tail_r != desc_head_r || comp_head_r != comp_count_r;

  assign fetch_ok = desc_tail_r != fetch_count_r && 32'(taken) < QUEUE_DEPTH
      && comp_claimed < comp_entries && !fatal_r && !sweep_pending_r && !soft_busy;
  assign o_desc_req_valid = fetch_ok;
  assign o_desc_req_addr = {desc_base_r, 5'b0}
      + (AXI_ADDR_W'(fetch_count_r & desc_index_mask) << 5);
  assign fetch_take = o_desc_req_valid && i_desc_req_ready;

  // COMPLETION RECORD
  status_e retire_status;

  assign retire_status = queue_aborted_r[retire_index] ? ST_ABORTED : queue_status_r[retire_index];
  assign o_comp_req_valid = queued != 0 && queue_done_r[retire_index] && !comp_busy_r && !fatal_r
      && !soft_hold;
  assign o_comp_req_addr = {comp_base_r, 4'b0} + (AXI_ADDR_W'(comp_count_r & comp_index_mask) << 4);
  assign comp_take = o_comp_req_valid && i_comp_req_ready;

  always_comb begin
    o_comp_req_data = '0;
    o_comp_req_data.tag = queue_job_r[retire_index].tag;
    o_comp_req_data.slot = queue_job_r[retire_index].slot;
    o_comp_req_data.opcode = queue_job_r[retire_index].opcode;
    o_comp_req_data.status = retire_status;
    o_comp_req_data.seq_number = comp_count_r;
  end

  // ======================================================================
  // DESCRIPTOR CHECKS
  // ======================================================================
  job_t dispatch_job;
  slot_info_t dispatch_slot;
  policy_e dispatch_policy;
  logic dispatch_waiting;
  logic dispatch_clear;
  logic is_keygen;
  logic is_import;
  logic is_encaps;
  logic is_decaps;
  logic is_zeroize;
  logic opcode_bad;
  logic pset_bad;
  logic addresses_bad;
  status_e dispatch_status;

  assign dispatch_job = queue_job_r[dispatch_index];
  assign dispatch_slot = i_slot_info[dispatch_job.slot];
  assign is_keygen = dispatch_job.opcode == OP_KEYGEN;
  assign is_import = dispatch_job.opcode == OP_IMPORT;
  assign is_encaps = dispatch_job.opcode == OP_ENCAPS;
  assign is_decaps = dispatch_job.opcode == OP_DECAPS;
  assign is_zeroize = dispatch_job.opcode == OP_ZEROIZE;
  assign opcode_bad = !(is_keygen || is_import || is_encaps || is_decaps || is_zeroize);
  assign pset_bad = !pset_valid(dispatch_job.pset) && !is_zeroize;

  // The lock forces the key bus, DECAPS follows its slot and the rest the descriptor
  always_comb begin
    if (keybus_lock_r) begin
      dispatch_policy = POLICY_KEYBUS;
    end else if (is_decaps && dispatch_slot.valid) begin
      dispatch_policy = dispatch_slot.policy;
    end else if (is_decaps) begin
      dispatch_policy = POLICY_MEMORY;
    end else begin
      dispatch_policy = dispatch_job.policy;
    end
  end

  // Only the buffers an opcode uses are checked
  always_comb begin
    addresses_bad = 1'b0;
    if (is_keygen) begin
      addresses_bad = buffer_bad(dispatch_job.out_addr, ek_bytes(dispatch_job.pset), 5'h0F);
    end
    if (is_import) begin
      addresses_bad = buffer_bad(dispatch_job.in_addr, dk_bytes(dispatch_job.pset), 5'h0F);
    end
    if (is_encaps) begin
      addresses_bad = buffer_bad(dispatch_job.in_addr, ek_bytes(dispatch_job.pset), 5'h0F) ||
          buffer_bad(dispatch_job.out_addr, ct_bytes(dispatch_job.pset), 5'h0F);
    end
    if (is_decaps) begin
      addresses_bad = buffer_bad(dispatch_job.in_addr, ct_bytes(dispatch_job.pset), 5'h0F);
    end
    if ((is_encaps || is_decaps) && dispatch_policy == POLICY_MEMORY
        && dispatch_job.key_addr[4:0] != '0) begin
      addresses_bad = 1'b1;
    end
  end

  always_comb begin
    if (queue_reserved_r[dispatch_index] || opcode_bad || pset_bad || addresses_bad) begin
      dispatch_status = ST_BAD_DESCRIPTOR;
    end else if (is_decaps && !dispatch_slot.valid) begin
      dispatch_status = ST_SLOT_EMPTY;
    end else if (is_decaps && dispatch_slot.pset != dispatch_job.pset) begin
      dispatch_status = ST_BAD_DESCRIPTOR;
    end else begin
      dispatch_status = ST_OK;
    end
  end

  // The policy is taken when the job is offered, so the offer holds still whatever the
  // slot metadata does meanwhile.
  policy_e offer_policy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offer_policy_r <= POLICY_MEMORY;
    end else if (!offer_r) begin
      offer_policy_r <= dispatch_policy;
    end
  end

  always_comb begin
    o_job = dispatch_job;
    o_job.policy = offer_policy_r;
  end

  // The offer falls in the first cycle of an abort, so no queued job starts after it.
  assign o_job_valid = offer_r && !ctrl_busy && !fatal_r;

  // A job is checked only once every earlier record has been written
  assign dispatch_waiting = fill_ptr_r != dispatch_ptr_r && dispatch_ptr_r == retire_ptr_r
      && !running_r && !offer_r;
  assign dispatch_clear = !fatal_r && !sweep_pending_r && !ctrl_busy;

  // ======================================================================
  // QUEUE, RING AND CONTROL UPDATE
  // ======================================================================
  logic ctrl_write;
  logic ctrl_write_soft;
  logic ctrl_register;
  logic ctrl_start;
  logic ctrl_finish;
  logic fatal_event;
  logic record_written;
  logic arrival;
  logic record_leaving;
  logic [QUEUE_DEPTH-1:0] being_written;

  assign ctrl_write_soft = write_data[CTRL_SOFT_RESET_BIT];
  assign ctrl_register = write_to(REG_CTRL) && !sweep_pending_r;
  assign ctrl_write = ctrl_register
      && (ctrl_write_soft || (write_data[CTRL_ABORT_BIT] && !fatal_r));
  assign ctrl_start = ctrl_pending_r && !ctrl_active_r && !(ctrl_pending_soft_r && abort_owed_r);
  assign ctrl_finish = ctrl_active_r && ctrl_seq_done_r && inflight_r == 0
      && !((ctrl_soft_r || fatal_r) && comp_busy_r);
  assign fatal_event = (i_desc_valid && i_desc_error) || (i_comp_done && i_comp_error)
      || i_seq_fault;
  assign arrival = i_desc_valid && !i_desc_error;
  assign record_written = i_comp_done && !i_comp_error;
  // The request taken in this cycle has already left with its status, so it counts as
  // being written for an abort or FATAL in the same cycle.
  assign record_leaving = comp_busy_r || comp_take;
  assign being_written = record_leaving ? QUEUE_DEPTH'(1) << retire_index : '0;

  // SLOT OF AN UNCOMMITTED JOB
  // An IMPORT, KEYGEN or ZEROIZE past its checks owns its slot until its OK record has
  // been issued. The keyslot may already hold the new key by then, so an abort, a soft
  // reset or FATAL in that window must clear the slot itself.
  opcode_e retire_opcode;
  slot_t retire_slot;
  logic retire_owns_slot;
  logic [ZEROIZE_W-1:0] retire_slot_mask;
  logic [ZEROIZE_W-1:0] stop_zeroize;

  assign retire_opcode = queue_job_r[retire_index].opcode;
  assign retire_slot = queue_job_r[retire_index].slot;
  assign retire_owns_slot = queued != 0 && !queue_aborted_r[retire_index]
      && (retire_opcode == OP_IMPORT || retire_opcode == OP_KEYGEN || retire_opcode == OP_ZEROIZE)
      && (running_r || (queue_done_r[retire_index] && queue_status_r[retire_index] == ST_OK));
  assign retire_slot_mask = retire_owns_slot ? ZEROIZE_W'(1) << retire_slot : '0;

  always_comb begin
    stop_zeroize = '0;
    if (i_comp_done && i_comp_error) begin
      stop_zeroize = retire_slot_mask;
    end else if (ctrl_write || fatal_event) begin
      stop_zeroize = record_leaving ? '0 : retire_slot_mask;
    end
  end

  assign o_ctrl_valid = ctrl_active_r && !ctrl_seq_done_r;
  assign o_ctrl_soft_reset = ctrl_soft_r;
  assign o_ctrl_zeroize = ctrl_zeroize_r;

  // DMA STOP
  // Every abort, soft reset and FATAL event queues a control request or finds one active, so
  // the stop is high from the cycle after it until the last request has ended.
  assign o_dma_stop = dma_stop_r;

  always_comb begin
    desc_base_nxt = desc_base_r;
    desc_size_nxt = desc_size_r;
    desc_tail_nxt = desc_tail_r;
    desc_head_nxt = desc_head_r;
    fetch_count_nxt = fetch_count_r;
    comp_base_nxt = comp_base_r;
    comp_size_nxt = comp_size_r;
    comp_head_nxt = comp_head_r;
    comp_count_nxt = comp_count_r;
    irq_status_nxt = irq_status_r;
    irq_enable_nxt = irq_enable_r;
    keybus_timeout_nxt = keybus_timeout_r;
    keybus_lock_nxt = keybus_lock_r;

    queue_reserved_nxt = queue_reserved_r;
    queue_done_nxt = queue_done_r;
    queue_aborted_nxt = queue_aborted_r;
    queue_status_nxt = queue_status_r;
    fill_ptr_nxt = fill_ptr_r;
    dispatch_ptr_nxt = dispatch_ptr_r;
    retire_ptr_nxt = retire_ptr_r;
    inflight_nxt = inflight_r;
    offer_nxt = offer_r;
    running_nxt = running_r;
    running_index_nxt = running_index_r;
    comp_busy_nxt = comp_busy_r;
    fatal_nxt = fatal_r;
    fault_nxt = fault_r;
    sweep_pending_nxt = sweep_pending_r && !i_sweep_done;

    ctrl_active_nxt = ctrl_active_r;
    ctrl_soft_nxt = ctrl_soft_r;
    ctrl_zeroize_nxt = ctrl_zeroize_r;
    ctrl_seq_done_nxt = ctrl_seq_done_r || (ctrl_active_r && i_ctrl_done);
    ctrl_pending_nxt = ctrl_pending_r;
    ctrl_pending_soft_nxt = ctrl_pending_soft_r;
    ctrl_pending_zeroize_nxt = ctrl_pending_zeroize_r;
    abort_end_ptr_nxt = abort_end_ptr_r;

    // Register writes, some ignored while the rings are in use
    if (!rings_in_use) begin
      if (write_to(REG_DESC_BASE)) desc_base_nxt = write_data[AXI_ADDR_W-1:5];
      if (write_to(REG_COMP_BASE)) comp_base_nxt = write_data[AXI_ADDR_W-1:4];
      if (write_to(REG_DESC_SIZE) && write_data <= RING_LOG2_MAX) begin
        desc_size_nxt = RING_SIZE_W'(write_data);
      end
      if (write_to(REG_COMP_SIZE) && write_data <= RING_LOG2_MAX) begin
        comp_size_nxt = RING_SIZE_W'(write_data);
      end
    end
    if (!soft_busy) begin
      if (write_to(REG_DESC_TAIL)) desc_tail_nxt = ring_count_t'(write_data);
      if (write_to(REG_COMP_HEAD)) comp_head_nxt = ring_count_t'(write_data);
    end
    if (write_to(REG_IRQ_ENABLE)) irq_enable_nxt = IRQ_W'(write_data);
    if (write_to(REG_KEYBUS_TIMEOUT)) keybus_timeout_nxt = write_data;
    if (write_to(REG_KEYBUS_LOCK) && write_data[0]) keybus_lock_nxt = 1'b1;

    // An abort covers every descriptor taken so far whose record is not yet on its way
    if (ctrl_write) begin
      queue_aborted_nxt = queue_aborted_r | (queue_taken & ~being_written);
      ctrl_pending_nxt = 1'b1;
      ctrl_pending_soft_nxt = ctrl_pending_soft_r || ctrl_write_soft;
      ctrl_pending_zeroize_nxt = ctrl_pending_zeroize_r | write_data[CTRL_ZEROIZE_LSB+:ZEROIZE_W]
          | stop_zeroize;
    end else if (fatal_event && ((!(ctrl_active_r && !ctrl_finish) && !ctrl_pending_r)
        || stop_zeroize != '0)) begin
      ctrl_pending_nxt = 1'b1;
      ctrl_pending_zeroize_nxt = ctrl_pending_zeroize_r | stop_zeroize;
    end

    // An abort outside a soft reset owes a record to every entry taken so far. Entries taken
    // after a soft reset was written get none, so a later abort does not extend the cover.
    if (ctrl_write && !ctrl_write_soft && !soft_busy) begin
      abort_end_ptr_nxt = retire_ptr_r + QUEUE_PTR_W'(taken);
    end

    // Descriptor fetch
    if (fetch_take) begin
      fetch_count_nxt = fetch_count_r + 1'b1;
      inflight_nxt = inflight_nxt + 1'b1;
      queue_aborted_nxt[take_index] = 1'b0;
      queue_done_nxt[take_index] = 1'b0;
    end

    if (i_desc_valid) begin
      inflight_nxt = inflight_nxt - 1'b1;
    end

    if (arrival) begin
      queue_reserved_nxt[fill_index] = i_desc.reserved != '0 || i_desc.word0.rsvd_13 != '0
          || i_desc.word0.rsvd_10 != '0 || i_desc.word0.rsvd_6 != '0;
      fill_ptr_nxt = fill_ptr_r + 1'b1;
      desc_head_nxt = desc_head_r + 1'b1;
    end

    // Dispatch
    if (o_job_valid && i_job_ready) begin
      offer_nxt = 1'b0;
      running_nxt = 1'b1;
      running_index_nxt = dispatch_index;
      dispatch_ptr_nxt = dispatch_ptr_r + 1'b1;
    end else if (offer_r && (ctrl_busy || fatal_r)) begin
      offer_nxt = 1'b0;
    end else if (dispatch_waiting && queue_aborted_r[dispatch_index]) begin
      queue_done_nxt[dispatch_index] = 1'b1;
      dispatch_ptr_nxt = dispatch_ptr_r + 1'b1;
    end else if (dispatch_waiting && dispatch_clear) begin
      if (dispatch_status != ST_OK) begin
        queue_done_nxt[dispatch_index] = 1'b1;
        queue_status_nxt[dispatch_index] = dispatch_status;
        dispatch_ptr_nxt = dispatch_ptr_r + 1'b1;
      end else begin
        offer_nxt = 1'b1;
      end
    end

    // Job end, reported by the sequencer or forced by a finished abort
    if (running_r && i_job_done) begin
      running_nxt = 1'b0;
      queue_done_nxt[running_index_r] = 1'b1;
      queue_status_nxt[running_index_r] = i_job_status;
    end else if (running_r && ctrl_finish) begin
      running_nxt = 1'b0;
      queue_done_nxt[running_index_r] = 1'b1;
    end

    // Completion records
    if (comp_take) begin
      comp_busy_nxt = 1'b1;
    end

    if (i_comp_done) begin
      comp_busy_nxt = 1'b0;
    end

    if (record_written) begin
      retire_ptr_nxt = retire_ptr_r + 1'b1;
      comp_count_nxt = comp_count_r + 1'b1;
    end

    // Control operations
    if (ctrl_start) begin
      ctrl_active_nxt = 1'b1;
      ctrl_soft_nxt = ctrl_pending_soft_r;
      ctrl_zeroize_nxt = ctrl_pending_zeroize_r | stop_zeroize;
      ctrl_seq_done_nxt = 1'b0;
      ctrl_pending_nxt = ctrl_write;
      ctrl_pending_soft_nxt = ctrl_write && ctrl_write_soft;
      ctrl_pending_zeroize_nxt = ctrl_write ? write_data[CTRL_ZEROIZE_LSB+:ZEROIZE_W] | stop_zeroize
          : '0;
    end

    if (ctrl_finish) begin
      ctrl_active_nxt = 1'b0;
      ctrl_soft_nxt = 1'b0;
      ctrl_zeroize_nxt = '0;
    end

    // Soft reset rewinds the rings, FATAL drops the jobs it stranded
    if (ctrl_finish && (ctrl_soft_r || fatal_r)) begin
      queue_reserved_nxt = '0;
      queue_done_nxt = '0;
      queue_aborted_nxt = '0;
      fill_ptr_nxt = '0;
      dispatch_ptr_nxt = '0;
      retire_ptr_nxt = '0;
      offer_nxt = 1'b0;
      running_nxt = 1'b0;
    end

    if (ctrl_finish && ctrl_soft_r) begin
      abort_end_ptr_nxt = '0;
      desc_tail_nxt = '0;
      desc_head_nxt = '0;
      fetch_count_nxt = '0;
      comp_head_nxt = '0;
      comp_count_nxt = '0;
      fatal_nxt = 1'b0;
      fault_nxt = 1'b0;
    end

    // A fault in the last cycle of a soft reset enters FATAL again
    if (fatal_event) begin
      fatal_nxt = 1'b1;
    end
    if (i_seq_fault) begin
      fault_nxt = 1'b1;
    end

    // Interrupt causes, where a new event wins over a clear in the same cycle
    if (write_to(REG_IRQ_STATUS)) irq_status_nxt = irq_status_r & ~IRQ_W'(write_data);
    if (record_written) irq_status_nxt[IRQ_DONE_BIT] = 1'b1;
    if (record_written && retire_status != ST_OK) irq_status_nxt[IRQ_ERROR_BIT] = 1'b1;
    if (fatal_event) irq_status_nxt[IRQ_FATAL_BIT] = 1'b1;

    // Owed until the last covered record is written, and never in FATAL
    abort_owed_nxt = retire_ptr_nxt != abort_end_ptr_nxt && !fatal_nxt
        && (abort_owed_r || (ctrl_write && !ctrl_write_soft && !soft_busy));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_base_r <= '0;
      desc_size_r <= '0;
      desc_tail_r <= '0;
      desc_head_r <= '0;
      fetch_count_r <= '0;
      comp_base_r <= '0;
      comp_size_r <= '0;
      comp_head_r <= '0;
      comp_count_r <= '0;
      irq_status_r <= '0;
      irq_enable_r <= '0;
      keybus_timeout_r <= KEYBUS_TIMEOUT_RESET;
      keybus_lock_r <= 1'b0;
      irq_r <= 1'b0;
      queue_reserved_r <= '0;
      queue_done_r <= '0;
      queue_aborted_r <= '0;
      queue_status_r <= '0;
      fill_ptr_r <= '0;
      dispatch_ptr_r <= '0;
      retire_ptr_r <= '0;
      inflight_r <= '0;
      offer_r <= 1'b0;
      running_r <= 1'b0;
      running_index_r <= '0;
      comp_busy_r <= 1'b0;
      fatal_r <= 1'b0;
      fault_r <= 1'b0;
      dma_stop_r <= 1'b0;
      sweep_pending_r <= 1'b1;
      ctrl_active_r <= 1'b0;
      ctrl_soft_r <= 1'b0;
      ctrl_zeroize_r <= '0;
      ctrl_seq_done_r <= 1'b0;
      ctrl_pending_r <= 1'b0;
      ctrl_pending_soft_r <= 1'b0;
      ctrl_pending_zeroize_r <= '0;
      abort_owed_r <= 1'b0;
      abort_end_ptr_r <= '0;
    end else begin
      desc_base_r <= desc_base_nxt;
      desc_size_r <= desc_size_nxt;
      desc_tail_r <= desc_tail_nxt;
      desc_head_r <= desc_head_nxt;
      fetch_count_r <= fetch_count_nxt;
      comp_base_r <= comp_base_nxt;
      comp_size_r <= comp_size_nxt;
      comp_head_r <= comp_head_nxt;
      comp_count_r <= comp_count_nxt;
      irq_status_r <= irq_status_nxt;
      irq_enable_r <= irq_enable_nxt;
      keybus_timeout_r <= keybus_timeout_nxt;
      keybus_lock_r <= keybus_lock_nxt;
      irq_r <= |(irq_status_nxt & irq_enable_nxt);
      queue_reserved_r <= queue_reserved_nxt;
      queue_done_r <= queue_done_nxt;
      queue_aborted_r <= queue_aborted_nxt;
      queue_status_r <= queue_status_nxt;
      fill_ptr_r <= fill_ptr_nxt;
      dispatch_ptr_r <= dispatch_ptr_nxt;
      retire_ptr_r <= retire_ptr_nxt;
      inflight_r <= inflight_nxt;
      offer_r <= offer_nxt;
      running_r <= running_nxt;
      running_index_r <= running_index_nxt;
      comp_busy_r <= comp_busy_nxt;
      fatal_r <= fatal_nxt;
      fault_r <= fault_nxt;
      dma_stop_r <= ctrl_pending_nxt || ctrl_active_nxt;
      sweep_pending_r <= sweep_pending_nxt;
      ctrl_active_r <= ctrl_active_nxt;
      ctrl_soft_r <= ctrl_soft_nxt;
      ctrl_zeroize_r <= ctrl_zeroize_nxt;
      ctrl_seq_done_r <= ctrl_seq_done_nxt;
      ctrl_pending_r <= ctrl_pending_nxt;
      ctrl_pending_soft_r <= ctrl_pending_soft_nxt;
      ctrl_pending_zeroize_r <= ctrl_pending_zeroize_nxt;
      abort_owed_r <= abort_owed_nxt;
      abort_end_ptr_r <= abort_end_ptr_nxt;
    end
  end

  // Descriptor storage holds no control state
  always_ff @(posedge i_clk) begin
    if (arrival) begin
      queue_job_r[fill_index].key_addr <= i_desc.key_addr;
      queue_job_r[fill_index].out_addr <= i_desc.out_addr;
      queue_job_r[fill_index].in_addr <= i_desc.in_addr;
      queue_job_r[fill_index].tag <= i_desc.word0.tag;
      queue_job_r[fill_index].policy <= policy_e'(i_desc.word0.policy);
      queue_job_r[fill_index].slot <= i_desc.word0.slot;
      queue_job_r[fill_index].pset <= pset_e'(i_desc.word0.pset);
      queue_job_r[fill_index].opcode <= opcode_e'(i_desc.word0.opcode);
    end
  end

  assign o_irq = i_rst_n && irq_r;
  assign o_keybus_timeout = keybus_timeout_r;

  // ======================================================================
  // CLOCK ENABLES
  // ======================================================================
  assign o_seq_clk_en = taken != 0 || ctrl_active_r || sweep_pending_r;
  assign o_dma_clk_en = o_desc_req_valid || inflight_r != 0 || o_comp_req_valid || comp_busy_r
      || i_seq_dma_en;

  // ======================================================================
  // REGISTER READ
  // ======================================================================
  logic [AXIL_DATA_W-1:0] status_word;
  logic [KEYSLOTS-1:0] slot_valid;
  logic [KEYSLOTS-1:0] slot_policy;

  always_comb begin
    for (int i = 0; i < KEYSLOTS; i++) begin
      slot_valid[i]  = i_slot_info[i].valid;
      slot_policy[i] = i_slot_info[i].valid && i_slot_info[i].policy == POLICY_KEYBUS;
    end
  end

  always_comb begin
    status_word = '0;
    status_word[STATUS_BUSY_BIT] = status_busy;
    status_word[STATUS_FATAL_BIT] = fatal_r;
    status_word[STATUS_SWEEP_BIT] = sweep_pending_r;
    status_word[STATUS_FAULT_BIT] = fault_r;
    status_word[STATUS_QUEUED_LSB+:4] = fatal_r ? 4'd0 : 4'(taken);
    status_word[STATUS_SLOT_VALID_LSB+:KEYSLOTS] = slot_valid;
    status_word[STATUS_SLOT_POLICY_LSB+:KEYSLOTS] = slot_policy;
  end

  always_comb begin
    read_known = 1'b1;
    read_data  = '0;
    unique case (read_offset)
      REG_ID: read_data = ID_VALUE;
      REG_CTRL: read_data = '0;
      REG_STATUS: read_data = status_word;
      REG_IRQ_STATUS: read_data = 32'(irq_status_r);
      REG_IRQ_ENABLE: read_data = 32'(irq_enable_r);
      REG_DESC_BASE: read_data = {desc_base_r, 5'b0};
      REG_DESC_SIZE: read_data = 32'(desc_size_r);
      REG_DESC_TAIL: read_data = 32'(desc_tail_r);
      REG_DESC_HEAD: read_data = 32'(desc_head_r);
      REG_COMP_BASE: read_data = {comp_base_r, 4'b0};
      REG_COMP_SIZE: read_data = 32'(comp_size_r);
      REG_COMP_HEAD: read_data = 32'(comp_head_r);
      REG_COMP_COUNT: read_data = 32'(comp_count_r);
      REG_KEYBUS_TIMEOUT: read_data = keybus_timeout_r;
      REG_KEYBUS_LOCK: read_data = 32'(keybus_lock_r);
      default: read_known = 1'b0;
    endcase
  end

  // ======================================================================
  // ASSERTIONS
  // ======================================================================
`ifndef SYNTHESIS
  logic job_stalled;
  job_t job_prev_r;

  always_ff @(posedge i_clk) begin
    job_prev_r <= o_job;
  end

  assign job_stalled = o_job_valid && !i_job_ready && !ctrl_pending_nxt && !ctrl_active_nxt
      && !fatal_nxt && !queue_aborted_nxt[dispatch_index];

  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(taken) <= QUEUE_DEPTH);

  a_dispatch_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      QUEUE_PTR_W'(dispatch_ptr_r - retire_ptr_r) <= QUEUE_PTR_W'(fill_ptr_r - retire_ptr_r));

  a_fetch_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || fatal_r)
      fetch_count_r == desc_head_r + RING_COUNT_W'(inflight_r));

  a_no_arrival_unasked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_desc_valid |-> inflight_r != 0);

  a_retire_done_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_comp_req_valid |-> queue_done_r[retire_index] && queued != 0);

  a_comp_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_comp_done |-> comp_busy_r);

  a_job_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_done |-> running_r);

  a_one_job_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(offer_r && running_r));

  a_checked_after_records :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_job_valid |-> dispatch_ptr_r == retire_ptr_r);

  a_job_held_until_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      job_stalled |=> o_job_valid && o_job == job_prev_r);

  a_ctrl_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ctrl_done |-> o_ctrl_valid);

  a_geometry_fixed_in_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rings_in_use |=> $stable(
      desc_base_r
  ) && $stable(
      desc_size_r
  ) && $stable(
      comp_base_r
  ) && $stable(
      comp_size_r
  ));

  a_geometry_fixed_on_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fetch_take |-> rings_in_use);

  // A written request waits its turn and is never dropped or merged away
  a_ctrl_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ctrl_write |=> ctrl_pending_r);

  a_ctrl_pending_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ctrl_pending_r && !ctrl_start |=> ctrl_pending_r);

  a_soft_pending_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ctrl_pending_r && ctrl_pending_soft_r && !ctrl_start |=> ctrl_pending_soft_r);

  a_ctrl_one_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ctrl_active_r && !ctrl_finish |=> ctrl_active_r && $stable(
      ctrl_soft_r
  ));

  // A record that leaves with a status other than ABORTED commits its slot
  a_record_slot_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      comp_take && retire_status != ST_ABORTED |-> (stop_zeroize & (ZEROIZE_W'(1) << retire_slot)) == '0
      && !(ctrl_write && queue_aborted_nxt[retire_index]));

  // DMA STOP
  a_dma_stop_after_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ctrl_write || fatal_event |=> o_dma_stop);

  a_dma_stop_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ctrl_active_r && !ctrl_finish |=> o_dma_stop);

  a_dma_stop_only_in_control :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dma_stop |-> ctrl_busy);

  a_fault_only_in_fatal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fault_r |-> fatal_r);

  a_abort_owed_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) abort_owed_r |->
      QUEUE_PTR_W'(abort_end_ptr_r - retire_ptr_r) != 0
      && 32'(QUEUE_PTR_W'(abort_end_ptr_r - retire_ptr_r)) <= 32'(taken));
`endif

endmodule
