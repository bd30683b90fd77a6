// Ring, queue, abort and FATAL properties of dhk_host against a legal environment.
module dhk_host_check
  import dhk_pkg::*;
  import dhk_host_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic                   i_axil_awvalid,
    output logic                   o_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] i_axil_awaddr,
    input  logic                   i_axil_wvalid,
    output logic                   o_axil_wready,
    input  logic [AXIL_DATA_W-1:0] i_axil_wdata,
    input  logic [            3:0] i_axil_wstrb,
    output logic                   o_axil_bvalid,
    input  logic                   i_axil_bready,
    input  logic                   i_axil_arvalid,
    input  logic [AXIL_ADDR_W-1:0] i_axil_araddr,
    input  logic                   i_axil_rready,

    output logic                     o_desc_req_valid,
    input  logic                     i_desc_req_ready,
    input  logic                     i_desc_valid,
    input  desc_t                    i_desc,
    input  logic                     i_desc_error,
    output logic                     o_comp_req_valid,
    input  logic                     i_comp_req_ready,
    output logic  [RING_COUNT_W-1:0] o_comp_count,
    output logic  [RING_COUNT_W-1:0] o_comp_head,
    output logic  [RING_COUNT_W-1:0] o_desc_tail,
    output logic  [RING_COUNT_W-1:0] o_desc_head,
    output tag_t                     o_comp_tag,
    input  logic                     i_comp_done,
    input  logic                     i_comp_error,

    output logic                      o_job_valid,
    input  logic                      i_job_ready,
    output tag_t                      o_job_tag,
    input  logic                      i_job_done,
    input  status_e                   i_job_status,
    output logic                      o_ctrl_valid,
    input  logic                      i_ctrl_done,
    input  logic                      i_sweep_done,
    input  logic                      i_seq_fault,
    output logic                      o_dma_stop,
    input  slot_info_t [KEYSLOTS-1:0] i_slot_info,

    input  logic [RING_COUNT_W-1:0] i_track_index,  // sampled in reset
    output logic                    o_rewind
);

  localparam int unsigned COUNT_W = RING_COUNT_W;

  typedef logic [COUNT_W-1:0] count_t;

  // ======================================================================
  // UNIT UNDER TEST
  // ======================================================================
  logic [AXI_ADDR_W-1:0] desc_req_addr;
  logic [AXI_ADDR_W-1:0] comp_req_addr;
  comp_t comp_req_data;
  job_t job;
  logic ctrl_soft_reset;
  logic [ZEROIZE_W-1:0] ctrl_zeroize;
  logic seq_clk_en;
  logic dma_clk_en;
  logic [31:0] keybus_timeout;
  logic irq;
  logic [1:0] axil_bresp;
  logic axil_arready;
  logic axil_rvalid;
  logic [AXIL_DATA_W-1:0] axil_rdata;
  logic [1:0] axil_rresp;

  dhk_host u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_axil_awvalid   (i_axil_awvalid),
      .o_axil_awready   (o_axil_awready),
      .i_axil_awaddr    (i_axil_awaddr),
      .i_axil_awprot    (3'b000),
      .i_axil_wvalid    (i_axil_wvalid),
      .o_axil_wready    (o_axil_wready),
      .i_axil_wdata     (i_axil_wdata),
      .i_axil_wstrb     (i_axil_wstrb),
      .o_axil_bvalid    (o_axil_bvalid),
      .i_axil_bready    (i_axil_bready),
      .o_axil_bresp     (axil_bresp),
      .i_axil_arvalid   (i_axil_arvalid),
      .o_axil_arready   (axil_arready),
      .i_axil_araddr    (i_axil_araddr),
      .i_axil_arprot    (3'b000),
      .o_axil_rvalid    (axil_rvalid),
      .i_axil_rready    (i_axil_rready),
      .o_axil_rdata     (axil_rdata),
      .o_axil_rresp     (axil_rresp),
      .o_irq            (irq),
      .o_desc_req_valid (o_desc_req_valid),
      .i_desc_req_ready (i_desc_req_ready),
      .o_desc_req_addr  (desc_req_addr),
      .i_desc_valid     (i_desc_valid),
      .i_desc           (i_desc),
      .i_desc_error     (i_desc_error),
      .o_comp_req_valid (o_comp_req_valid),
      .i_comp_req_ready (i_comp_req_ready),
      .o_comp_req_addr  (comp_req_addr),
      .o_comp_req_data  (comp_req_data),
      .i_comp_done      (i_comp_done),
      .i_comp_error     (i_comp_error),
      .o_job_valid      (o_job_valid),
      .i_job_ready      (i_job_ready),
      .o_job            (job),
      .i_job_done       (i_job_done),
      .i_job_status     (i_job_status),
      .o_ctrl_valid     (o_ctrl_valid),
      .o_ctrl_soft_reset(ctrl_soft_reset),
      .o_ctrl_zeroize   (ctrl_zeroize),
      .i_ctrl_done      (i_ctrl_done),
      .i_sweep_done     (i_sweep_done),
      .i_seq_fault      (i_seq_fault),
      .i_seq_dma_en     (1'b0),
      .o_dma_stop       (o_dma_stop),
      .o_seq_clk_en     (seq_clk_en),
      .o_dma_clk_en     (dma_clk_en),
      .i_slot_info      (i_slot_info),
      .o_keybus_timeout (keybus_timeout)
  );

  // Register values as software reads them
  count_t desc_tail;
  count_t comp_head;
  count_t comp_count;
  logic [AXI_ADDR_W-1:0] desc_base;
  logic [AXI_ADDR_W-1:0] comp_base;
  logic [3:0] desc_size;
  logic [3:0] comp_size;

  assign desc_tail = u_dut.desc_tail_r;
  assign comp_head = u_dut.comp_head_r;
  assign comp_count = u_dut.comp_count_r;
  assign desc_base = {u_dut.desc_base_r, 5'b0};
  assign comp_base = {u_dut.comp_base_r, 4'b0};
  assign desc_size = 4'(u_dut.desc_size_r);
  assign comp_size = 4'(u_dut.comp_size_r);
  assign o_comp_count = comp_count;
  assign o_comp_head = comp_head;
  assign o_desc_tail = desc_tail;
  assign o_desc_head = u_dut.desc_head_r;
  assign o_comp_tag = comp_req_data.tag;
  assign o_job_tag = job.tag;

  // Accepted register write
  logic write_accept;
  logic [AXIL_ADDR_W-1:0] write_offset;
  logic [AXIL_DATA_W-1:0] write_data;

  assign write_accept = u_dut.write_accept;
  assign write_offset = u_dut.write_offset;
  assign write_data   = u_dut.write_data;

  // ======================================================================
  // TRANSFERS
  // ======================================================================
  logic fetch_take;
  logic arrival;
  logic comp_take;
  logic record_written;
  logic fatal_event;
  logic job_take;
  logic ctrl_write;
  logic ctrl_soft;

  assign fetch_take = o_desc_req_valid && i_desc_req_ready;
  assign arrival = i_desc_valid && !i_desc_error;
  assign comp_take = o_comp_req_valid && i_comp_req_ready;
  assign record_written = i_comp_done && !i_comp_error;
  assign fatal_event = (i_desc_valid && i_desc_error) || (i_comp_done && i_comp_error)
      || i_seq_fault;
  assign job_take = o_job_valid && i_job_ready;

  // ======================================================================
  // ENVIRONMENT STATE
  // ======================================================================
  logic [3:0] desc_out_r;  // fetches without read data
  logic comp_out_r;  // record burst without response
  logic job_run_r;  // job taken by the sequencer
  logic sweep_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_out_r <= '0;
      comp_out_r <= 1'b0;
      job_run_r <= 1'b0;
      sweep_r <= 1'b1;
    end else begin
      desc_out_r <= desc_out_r + 4'(fetch_take) - 4'(i_desc_valid);
      comp_out_r <= (comp_out_r || comp_take) && !i_comp_done;
      job_run_r <= (job_run_r || job_take) && !i_job_done && !(o_ctrl_valid && i_ctrl_done);
      sweep_r <= sweep_r && !i_sweep_done;
    end
  end

  // A CTRL write with ABORT or SOFT_RESET is acted on outside the sweep, and ABORT alone
  // is ignored in FATAL
  logic fatal_r;

  assign ctrl_soft = write_data[CTRL_SOFT_RESET_BIT];
  assign ctrl_write = write_accept && write_offset == REG_CTRL && !sweep_r
      && (ctrl_soft || (write_data[CTRL_ABORT_BIT] && !fatal_r));

  // ======================================================================
  // REFERENCE COUNTS
  // ======================================================================
  // Counts restart where the soft reset rewinds the rings. That instant is internal, so
  // it is taken from the unit.
  logic rewind;
  count_t fetch_count_r;  // descriptor number of the next fetch
  count_t arrive_count_r;
  count_t record_count_r;
  logic soft_r;
  logic soft_late_r;  // soft reset written after the running control operation started
  logic fatal_seen_r;
  count_t abort_from_r;
  count_t abort_upto_r;
  logic abort_active_r;
  logic owed_r;  // an abort written outside a soft reset has records still to write
  count_t owed_upto_r;
  count_t track_index_r;
  logic track_seen_r;
  tag_t track_tag_r;
  logic [3:0] track_opcode_r;
  logic [1:0] track_slot_r;
  logic checking_r;

  assign rewind   = u_dut.ctrl_finish && u_dut.ctrl_soft_r;
  assign o_rewind = rewind;

  // DMA stop owed from the cycle after an acted-on CTRL write or a FATAL event, and STATUS.FAULT
  // from an internal fault until the rings are rewound
  logic stop_owed_r;
  logic fault_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_owed_r <= 1'b0;
      fault_r <= 1'b0;
    end else begin
      stop_owed_r <= ctrl_write || fatal_event;
      fault_r <= (fault_r && !rewind) || i_seq_fault;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      soft_late_r <= 1'b0;
    end else if (u_dut.ctrl_start) begin
      soft_late_r <= ctrl_write && ctrl_soft;
    end else if (u_dut.ctrl_finish) begin
      soft_late_r <= 1'b0;
    end else begin
      soft_late_r <= soft_late_r || (ctrl_write && ctrl_soft && u_dut.ctrl_active_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_count_r <= '0;
      arrive_count_r <= '0;
      record_count_r <= '0;
      soft_r <= 1'b0;
      fatal_r <= 1'b0;
      fatal_seen_r <= 1'b0;
      abort_from_r <= '0;
      abort_upto_r <= '0;
      abort_active_r <= 1'b0;
      owed_r <= 1'b0;
      owed_upto_r <= '0;
      track_index_r <= i_track_index;
      track_seen_r <= 1'b0;
      checking_r <= 1'b1;
    end else if (rewind) begin
      fetch_count_r <= '0;
      arrive_count_r <= '0;
      record_count_r <= '0;
      soft_r <= soft_late_r || (ctrl_write && ctrl_soft);
      // An internal fault in the last cycle of a soft reset enters FATAL again
      fatal_r <= i_seq_fault;
      fatal_seen_r <= 1'b0;
      abort_from_r <= '0;
      abort_upto_r <= '0;
      abort_active_r <= 1'b0;
      owed_r <= 1'b0;
      owed_upto_r <= '0;
      track_seen_r <= 1'b0;
    end else begin
      fetch_count_r <= fetch_count_r + count_t'(fetch_take);
      arrive_count_r <= arrive_count_r + count_t'(arrival);
      record_count_r <= record_count_r + count_t'(record_written);
      soft_r <= soft_r || (ctrl_write && ctrl_soft);
      fatal_r <= fatal_r || fatal_event;
      fatal_seen_r <= fatal_r;
      if (ctrl_write) begin
        abort_from_r   <= record_count_r + count_t'(comp_out_r || comp_take);
        abort_upto_r   <= fetch_count_r;
        abort_active_r <= 1'b1;
      end else if (record_count_r == abort_upto_r) begin
        abort_active_r <= 1'b0;
      end
      if (ctrl_write && !ctrl_soft && !soft_r) begin
        owed_upto_r <= fetch_count_r;
        owed_r <= fetch_count_r != record_count_r + count_t'(record_written) && !fatal_r
            && !fatal_event;
      end else begin
        owed_r <= owed_r && owed_upto_r != record_count_r + count_t'(record_written) && !fatal_r
            && !fatal_event;
      end
      if (arrival && arrive_count_r == track_index_r) begin
        track_seen_r <= 1'b1;
        track_tag_r <= i_desc.word0.tag;
        track_opcode_r <= i_desc.word0.opcode;
        track_slot_r <= i_desc.word0.slot;
      end
    end
  end

  logic checking;
  count_t taken;
  count_t fetch_index;
  count_t record_index;
  logic [COUNT_W:0] comp_entries;
  logic record_aborted;
  logic record_tracked;

  assign checking = i_rst_n && checking_r;
  assign taken = fetch_count_r - record_count_r;
  assign fetch_index = fetch_count_r & count_t'((17'd1 << desc_size) - 1);
  assign record_index = record_count_r & count_t'((17'd1 << comp_size) - 1);
  assign comp_entries = (COUNT_W + 1)'(1) << comp_size;
  assign record_aborted = abort_active_r && count_t'(record_count_r - abort_from_r)
      < count_t'(abort_upto_r - abort_from_r);
  assign record_tracked = track_seen_r && record_count_r == track_index_r;

  // ======================================================================
  // ENVIRONMENT ASSUMPTIONS
  // ======================================================================
  // Software consumes only records already written and never moves COMP_HEAD back. It may
  // write the ring geometry at any time, since the unit ignores such writes while the rings
  // are in use.
  logic head_write_legal;

  assign head_write_legal = count_t'(comp_count - count_t'(write_data))
      <= count_t'(comp_count - comp_head);

`ifdef FORMAL
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  m_desc_asked :
  assume property (@(posedge i_clk) !i_rst_n || !i_desc_valid || desc_out_r != 0);
  m_comp_asked :
  assume property (@(posedge i_clk) !i_rst_n || !i_comp_done || comp_out_r);
  m_job_running :
  assume property (@(posedge i_clk) !i_rst_n || !i_job_done || job_run_r);
  m_ctrl_asked :
  assume property (@(posedge i_clk) !i_rst_n || !i_ctrl_done || o_ctrl_valid);
  m_head_legal :
  assume property (@(posedge i_clk)
      !i_rst_n || !(write_accept && write_offset == REG_COMP_HEAD) || head_write_legal);
`endif

  // ======================================================================
  // PROPERTIES
  // ======================================================================
  // Property values, shared by the proof and the simulation forms
  logic p_counts;
  logic p_queue_bound;
  logic p_fetch_posted;
  logic p_fetch_address;
  logic p_fetch_reserved;
  logic p_record_arrived;
  logic p_record_address;
  logic p_record_free;
  logic p_record_order;
  logic p_job_order;
  logic p_abort_record;
  logic p_abort_not_run;
  logic p_fatal_halt;
  logic p_fatal_no_offer;
  logic p_soft_no_record;
  logic p_soft_after_records;
  logic p_one_record;
  logic p_one_job;
  logic p_dma_stop;
  logic p_dma_stop_held;
  logic p_fault;

  always_comb begin
    p_counts = u_dut.fetch_count_r == fetch_count_r && u_dut.desc_head_r == arrive_count_r
        && comp_count == record_count_r;
    p_queue_bound = fatal_r || (32'(taken) <= QUEUE_DEPTH
        && count_t'(arrive_count_r - record_count_r) <= taken);
    p_fetch_posted = !o_desc_req_valid || desc_tail != fetch_count_r;
    p_fetch_address = !o_desc_req_valid
        || desc_req_addr == desc_base + (AXI_ADDR_W'(fetch_index) << 5);
    p_fetch_reserved = !o_desc_req_valid || (32'(taken) < QUEUE_DEPTH
        && (COUNT_W + 1)'(count_t'(comp_count + taken - comp_head)) < comp_entries);
    p_record_arrived = !o_comp_req_valid || arrive_count_r != record_count_r;
    p_record_address = !o_comp_req_valid
        || (comp_req_addr == comp_base + (AXI_ADDR_W'(record_index) << 4)
            && comp_req_data.seq_number == record_count_r);
    p_record_free = !o_comp_req_valid
        || (COUNT_W + 1)'(count_t'(record_count_r - comp_head)) < comp_entries;
    p_record_order = !(o_comp_req_valid && record_tracked)
        || (comp_req_data.tag == track_tag_r && comp_req_data.opcode == track_opcode_r
            && comp_req_data.slot == track_slot_r);
    p_job_order = !(o_job_valid && record_tracked)
        || (job.tag == track_tag_r && job.opcode == opcode_e'(track_opcode_r)
            && job.slot == track_slot_r);
    p_abort_record = !(o_comp_req_valid && record_aborted) || comp_req_data.status == ST_ABORTED;
    p_abort_not_run = !(job_take && record_aborted);
    p_fatal_halt = !fatal_r || (!o_desc_req_valid && !o_comp_req_valid);
    p_fatal_no_offer = !fatal_seen_r || !o_job_valid;
    p_soft_no_record = !soft_r || (!o_desc_req_valid && (!o_comp_req_valid || owed_r));
    p_soft_after_records = !rewind || !owed_r;
    p_one_record = !o_comp_req_valid || !comp_out_r;
    p_one_job = !o_job_valid || !job_run_r;
    p_dma_stop = !stop_owed_r || o_dma_stop;
    p_dma_stop_held = !o_ctrl_valid || o_dma_stop;
    p_fault = fault_r == u_dut.status_word[STATUS_FAULT_BIT] && (!fault_r || fatal_r);
  end

  // Strengthening for induction, each a true statement about the unit's state
  logic p_inflight;
  logic p_pointers;
  logic p_busy;
  logic p_track_stored;
  logic p_mirror;
  logic p_reserve;
  logic p_abort_marked;
  logic p_dispatch;
  logic p_offer_live;
  logic [QUEUE_PTR_W-1:0] dispatched;

  always_comb begin
    dispatched = u_dut.dispatch_ptr_r - u_dut.retire_ptr_r;
    p_dispatch = fatal_r || ((!u_dut.offer_r || (dispatched == 0 && !u_dut.running_r
        && u_dut.fill_ptr_r != u_dut.retire_ptr_r && !u_dut.queue_done_r[u_dut.retire_index]))
        && dispatched <= 1 && dispatched <= u_dut.fill_ptr_r - u_dut.retire_ptr_r
        && (dispatched == 0 || u_dut.running_r || u_dut.queue_done_r[u_dut.retire_index])
        && (!comp_out_r || (dispatched == 1 && !u_dut.running_r))
        && (!u_dut.running_r || (dispatched == 1
            && u_dut.running_index_r == u_dut.retire_index
            && !u_dut.queue_done_r[u_dut.running_index_r])));
    for (int k = 0; k < QUEUE_DEPTH; k++) begin
      if (!fatal_r && 32'(dispatched) <= k && 32'(taken) > k
          && u_dut.queue_done_r[3'(record_count_r + count_t'(k))]) begin
        p_dispatch = 1'b0;
      end
    end

    p_reserve = 32'(desc_size) <= RING_LOG2_MAX && 32'(comp_size) <= RING_LOG2_MAX
        && (COUNT_W + 1)'(count_t'(comp_count - comp_head)) + (COUNT_W + 1)'(comp_out_r)
           <= comp_entries
        && (fatal_r || taken == 0
            || (COUNT_W + 1)'(count_t'(comp_count + taken - comp_head)) <= comp_entries);
    p_mirror = soft_r == u_dut.soft_busy && fatal_r == u_dut.fatal_r
        && sweep_r == u_dut.sweep_pending_r
        && (!u_dut.ctrl_pending_soft_r || u_dut.ctrl_pending_r)
        && (!u_dut.ctrl_soft_r || u_dut.ctrl_active_r)
        && soft_late_r == (u_dut.ctrl_active_r && u_dut.ctrl_pending_soft_r)
        && owed_r == u_dut.abort_owed_r
        && (!owed_r || (!fatal_r && !u_dut.ctrl_soft_r
            && u_dut.abort_end_ptr_r == QUEUE_PTR_W'(owed_upto_r)
            && owed_upto_r != record_count_r && count_t'(owed_upto_r - record_count_r) <= taken));
    p_abort_marked = !abort_active_r || fatal_r
        || (count_t'(abort_upto_r - abort_from_r) <= count_t'(QUEUE_DEPTH)
            && count_t'(abort_upto_r - record_count_r) <= taken
            && count_t'(abort_upto_r - record_count_r)
               <= count_t'(abort_upto_r - abort_from_r) + 1'b1);
    for (int k = 0; k < QUEUE_DEPTH; k++) begin
      if (!fatal_r && abort_active_r && 32'(taken) > k
          && count_t'(record_count_r + count_t'(k) - abort_from_r)
             < count_t'(abort_upto_r - abort_from_r)
          && !u_dut.queue_aborted_r[3'(record_count_r + count_t'(k))]) begin
        p_abort_marked = 1'b0;
      end
    end

    // An aborted entry stays offered only in the first cycle of the abort, which holds the
    // offer off the port
    p_offer_live = !u_dut.offer_r || !u_dut.queue_aborted_r[u_dut.dispatch_index] || u_dut.ctrl_busy;

    p_inflight = u_dut.inflight_r == QUEUE_COUNT_W'(desc_out_r)
        && (fatal_r || desc_out_r == 4'(fetch_count_r - arrive_count_r));
    p_pointers = fatal_r || (u_dut.fill_ptr_r == QUEUE_PTR_W'(arrive_count_r)
        && u_dut.retire_ptr_r == QUEUE_PTR_W'(record_count_r));
    p_busy = u_dut.comp_busy_r == comp_out_r
        && (!comp_out_r || fatal_r || arrive_count_r != record_count_r) && !(u_dut.offer_r && u_dut.ctrl_active_r)
        && (!job_run_r || (u_dut.running_r
                           && !(u_dut.ctrl_active_r && u_dut.ctrl_seq_done_r)))
        && (!u_dut.running_r || job_run_r || (u_dut.ctrl_active_r && u_dut.ctrl_seq_done_r));
    p_track_stored = fatal_r || !track_seen_r
        || count_t'(track_index_r - record_count_r) >= count_t'(arrive_count_r - record_count_r)
        || (u_dut.queue_job_r[track_index_r[2:0]].tag == track_tag_r
            && u_dut.queue_job_r[track_index_r[2:0]].opcode == opcode_e'(track_opcode_r)
            && u_dut.queue_job_r[track_index_r[2:0]].slot == track_slot_r);
  end

  // ======================================================================
  // ASSERTIONS
  // ======================================================================
`ifdef FORMAL
  a_counts :
  assert property (@(posedge i_clk) !checking || p_counts);
  a_queue_bound :
  assert property (@(posedge i_clk) !checking || p_queue_bound);
  a_fetch_posted :
  assert property (@(posedge i_clk) !checking || p_fetch_posted);
  a_fetch_address :
  assert property (@(posedge i_clk) !checking || p_fetch_address);
  a_fetch_reserved :
  assert property (@(posedge i_clk) !checking || p_fetch_reserved);
  a_record_arrived :
  assert property (@(posedge i_clk) !checking || p_record_arrived);
  a_record_address :
  assert property (@(posedge i_clk) !checking || p_record_address);
  a_record_free :
  assert property (@(posedge i_clk) !checking || p_record_free);
  a_record_order :
  assert property (@(posedge i_clk) !checking || p_record_order);
  a_job_order :
  assert property (@(posedge i_clk) !checking || p_job_order);
  a_abort_record :
  assert property (@(posedge i_clk) !checking || p_abort_record);
  a_abort_not_run :
  assert property (@(posedge i_clk) !checking || p_abort_not_run);
  a_fatal_halt :
  assert property (@(posedge i_clk) !checking || p_fatal_halt);
  a_fatal_no_offer :
  assert property (@(posedge i_clk) !checking || p_fatal_no_offer);
  a_soft_no_record :
  assert property (@(posedge i_clk) !checking || p_soft_no_record);
  a_soft_after_records :
  assert property (@(posedge i_clk) !checking || p_soft_after_records);
  a_one_record :
  assert property (@(posedge i_clk) !checking || p_one_record);
  a_one_job :
  assert property (@(posedge i_clk) !checking || p_one_job);
  a_dma_stop :
  assert property (@(posedge i_clk) !checking || p_dma_stop);
  a_dma_stop_held :
  assert property (@(posedge i_clk) !checking || p_dma_stop_held);
  a_fault :
  assert property (@(posedge i_clk) !checking || p_fault);
  a_inflight :
  assert property (@(posedge i_clk) !checking || p_inflight);
  a_pointers :
  assert property (@(posedge i_clk) !checking || p_pointers);
  a_busy :
  assert property (@(posedge i_clk) !checking || p_busy);
  a_track_stored :
  assert property (@(posedge i_clk) !checking || p_track_stored);
  a_mirror :
  assert property (@(posedge i_clk) !checking || p_mirror);
  a_abort_marked :
  assert property (@(posedge i_clk) !checking || p_abort_marked);
  a_dispatch :
  assert property (@(posedge i_clk) !checking || p_dispatch);
  a_reserve :
  assert property (@(posedge i_clk) !checking || p_reserve);
  a_offer_live :
  assert property (@(posedge i_clk) !checking || p_offer_live);

  // Reachability of the cases above
  c_queue_full :
  cover property (@(posedge i_clk) checking && !fatal_r && 32'(taken) == QUEUE_DEPTH);
  c_record_tracked :
  cover property (@(posedge i_clk) checking && comp_take && record_tracked);
  c_record_aborted :
  cover property (@(posedge i_clk) checking && comp_take && record_aborted);
  c_rewind :
  cover property (@(posedge i_clk) checking && rewind && record_count_r != 0);
  c_record_before_soft :
  cover property (@(posedge i_clk) checking && comp_take && soft_r);
  c_fatal :
  cover property (@(posedge i_clk) checking && fatal_seen_r && taken != 0);
  c_fault :
  cover property (@(posedge i_clk) checking && fault_r && job_run_r);
`else
  m_desc_asked :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_desc_valid |-> desc_out_r != 0);
  m_comp_asked :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_comp_done |-> comp_out_r);
  m_job_running :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_job_done |-> job_run_r);
  m_ctrl_asked :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_ctrl_done |-> o_ctrl_valid);
  m_head_legal :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      write_accept && write_offset == REG_COMP_HEAD |-> head_write_legal);

  a_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_counts);
  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || fatal_r) 32'(taken) <= QUEUE_DEPTH);
  a_fetch_posted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_desc_req_valid |-> desc_tail != fetch_count_r);
  a_fetch_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_desc_req_valid |-> desc_req_addr == desc_base + (AXI_ADDR_W'(fetch_index) << 5));
  a_fetch_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_desc_req_valid |-> p_fetch_reserved);
  a_record_arrived :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_comp_req_valid |-> arrive_count_r != record_count_r);
  a_record_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_comp_req_valid |-> p_record_address);
  a_record_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_comp_req_valid |-> p_record_free);
  a_record_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_comp_req_valid && record_tracked |-> comp_req_data.tag == track_tag_r);
  a_job_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_job_valid && record_tracked |-> job.tag == track_tag_r);
  a_fatal_halt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fatal_r |-> !o_desc_req_valid && !o_comp_req_valid);
  a_fatal_no_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || rewind) fatal_r |=> !o_job_valid);
  a_soft_no_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      soft_r |-> !o_desc_req_valid && (!o_comp_req_valid || owed_r));
  a_soft_after_records :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rewind |-> !owed_r);
  a_one_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) comp_out_r |-> !o_comp_req_valid);
  a_one_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_run_r |-> !o_job_valid);
  a_dma_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_dma_stop);
  a_dma_stop_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_dma_stop_held);
  a_fault :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_fault);
  a_inflight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_inflight);
  a_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_pointers);
  a_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_busy);
  a_track_stored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_track_stored);
  a_mirror :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_mirror);
  a_dispatch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_dispatch);
  a_reserve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_reserve);
  a_offer_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_offer_live);

  // The abort group fails on the unit as it stands, so the simulation runs it in a test of
  // its own to keep the other properties running.
`ifndef SKIP_ABORT_CHECKS
  a_abort_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_comp_req_valid && record_aborted |-> comp_req_data.status == ST_ABORTED);
  a_abort_not_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) record_aborted |-> !job_take);
  a_abort_marked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_abort_marked);
`endif
`endif

endmodule
