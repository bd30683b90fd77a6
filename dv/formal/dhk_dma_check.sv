// AXI4 burst, ordering and ring-request properties of dhk_dma against an in-order memory.
module dhk_dma_check
  import dhk_pkg::*;
  import dhk_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic     i_cmd_valid,
    input  dma_cmd_t i_cmd,
    output logic     o_done,
    output logic     o_busy,
    output logic     o_fault,
    input  logic     i_ring_hold,
    input  logic     i_stop,
    input  key_t     i_key,

    input  logic                   i_desc_req_valid,
    output logic                   o_desc_req_ready,
    input  logic  [AXI_ADDR_W-1:0] i_desc_req_addr,
    output logic                   o_desc_valid,
    input  logic                   i_comp_req_valid,
    output logic                   o_comp_req_ready,
    input  logic  [AXI_ADDR_W-1:0] i_comp_req_addr,
    input  comp_t                  i_comp_req_data,
    output logic                   o_comp_done,

    output logic                  o_axi_awvalid,
    input  logic                  i_axi_awready,
    output logic [           7:0] o_axi_awlen,
    output logic                  o_axi_wvalid,
    input  logic                  i_axi_wready,
    output logic                  o_axi_wlast,
    input  logic                  i_axi_bvalid,
    input  logic [           1:0] i_axi_bresp,
    output logic                  o_axi_arvalid,
    input  logic                  i_axi_arready,
    output logic [           7:0] o_axi_arlen,
    input  logic                  i_axi_rvalid,
    input  logic [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [           1:0] i_axi_rresp,
    input  logic                  i_axi_rlast
);

  localparam int unsigned TRACK_DEPTH = 8;
  localparam int unsigned TRACK_W = $clog2(TRACK_DEPTH);
  localparam int unsigned OUT_W = TRACK_W + 1;

  // ======================================================================
  // UNIT UNDER TEST
  // ======================================================================
  status_e status;
  logic word_valid;
  word64_t word;
  logic coef_valid;
  coef_t coef;
  desc_t desc;
  logic desc_error;
  logic comp_error;
  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic bready;
  logic [AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic rready;

  dhk_dma u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cmd_valid     (i_cmd_valid),
      .i_cmd           (i_cmd),
      .o_done          (o_done),
      .o_status        (status),
      .o_busy          (o_busy),
      .o_fault         (o_fault),
      .i_ring_hold     (i_ring_hold),
      .i_stop          (i_stop),
      .o_word_valid    (word_valid),
      .o_word          (word),
      .o_coef_valid    (coef_valid),
      .o_coef          (coef),
      .i_coef_valid    (1'b0),
      .i_coef          ('0),
      .i_word_valid    (1'b0),
      .i_word          ('0),
      .i_key           (i_key),
      .i_desc_req_valid(i_desc_req_valid),
      .o_desc_req_ready(o_desc_req_ready),
      .i_desc_req_addr (i_desc_req_addr),
      .o_desc_valid    (o_desc_valid),
      .o_desc          (desc),
      .o_desc_error    (desc_error),
      .i_comp_req_valid(i_comp_req_valid),
      .o_comp_req_ready(o_comp_req_ready),
      .i_comp_req_addr (i_comp_req_addr),
      .i_comp_req_data (i_comp_req_data),
      .o_comp_done     (o_comp_done),
      .o_comp_error    (comp_error),
      .o_axi_awvalid   (o_axi_awvalid),
      .i_axi_awready   (i_axi_awready),
      .o_axi_awid      (awid),
      .o_axi_awaddr    (awaddr),
      .o_axi_awlen     (awlen),
      .o_axi_awsize    (awsize),
      .o_axi_awburst   (awburst),
      .o_axi_awcache   (awcache),
      .o_axi_awprot    (awprot),
      .o_axi_wvalid    (o_axi_wvalid),
      .i_axi_wready    (i_axi_wready),
      .o_axi_wdata     (wdata),
      .o_axi_wstrb     (wstrb),
      .o_axi_wlast     (o_axi_wlast),
      .i_axi_bvalid    (i_axi_bvalid),
      .o_axi_bready    (bready),
      .i_axi_bid       ('0),
      .i_axi_bresp     (i_axi_bresp),
      .o_axi_arvalid   (o_axi_arvalid),
      .i_axi_arready   (i_axi_arready),
      .o_axi_arid      (arid),
      .o_axi_araddr    (araddr),
      .o_axi_arlen     (arlen),
      .o_axi_arsize    (arsize),
      .o_axi_arburst   (arburst),
      .o_axi_arcache   (arcache),
      .o_axi_arprot    (arprot),
      .i_axi_rvalid    (i_axi_rvalid),
      .o_axi_rready    (rready),
      .i_axi_rid       ('0),
      .i_axi_rdata     (i_axi_rdata),
      .i_axi_rresp     (i_axi_rresp),
      .i_axi_rlast     (i_axi_rlast)
  );

  assign o_axi_awlen = awlen;
  assign o_axi_arlen = arlen;

  // ======================================================================
  // HANDSHAKES
  // ======================================================================
  logic ar_take;
  logic r_take;
  logic aw_take;
  logic w_take;
  logic b_take;
  logic desc_take;
  logic comp_take;

  assign ar_take = o_axi_arvalid && i_axi_arready;
  assign r_take = i_axi_rvalid && rready;
  assign aw_take = o_axi_awvalid && i_axi_awready;
  assign w_take = o_axi_wvalid && i_axi_wready;
  assign b_take = i_axi_bvalid && bready;
  assign desc_take = i_desc_req_valid && o_desc_req_ready;
  assign comp_take = i_comp_req_valid && o_comp_req_ready;

  // ======================================================================
  // MEMORY MODEL
  // ======================================================================
  // Read bursts in acceptance order, with their length and whether they fetch a
  // descriptor. Write bursts likewise, with the progress of their data and responses.
  logic [TRACK_DEPTH-1:0][7:0] read_len_r;
  logic [TRACK_DEPTH-1:0] read_host_r;
  logic [TRACK_W-1:0] read_push_r;
  logic [TRACK_W-1:0] read_pop_r;
  logic [OUT_W-1:0] reads_out_r;
  logic [7:0] r_beat_r;
  logic [TRACK_DEPTH-1:0][7:0] write_len_r;
  logic [TRACK_DEPTH-1:0] write_host_r;
  logic [TRACK_W-1:0] write_push_r;
  logic [TRACK_W-1:0] write_data_r;  // burst receiving W beats
  logic [TRACK_W-1:0] write_resp_r;  // burst waiting for its response
  logic [OUT_W-1:0] writes_out_r;  // address taken, response not yet
  logic [OUT_W-1:0] writes_ready_r;  // data complete, response not yet
  logic [7:0] w_beat_r;

  logic r_end;
  logic w_end;
  logic host_ar;
  logic host_aw;

  assign r_end = r_take && r_beat_r == read_len_r[read_pop_r];
  assign w_end = w_take && w_beat_r == write_len_r[write_data_r];

  // Ring requests waiting for their address handshake
  logic desc_wait_r;
  logic [AXI_ADDR_W-1:0] desc_addr_r;
  logic comp_wait_r;
  logic [AXI_ADDR_W-1:0] comp_addr_r;
  logic [AXI_DATA_W-1:0] comp_data_r;

  assign host_ar = desc_wait_r;
  assign host_aw = comp_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_push_r <= '0;
      read_pop_r <= '0;
      reads_out_r <= '0;
      r_beat_r <= '0;
      write_push_r <= '0;
      write_data_r <= '0;
      write_resp_r <= '0;
      writes_out_r <= '0;
      writes_ready_r <= '0;
      w_beat_r <= '0;
      desc_wait_r <= 1'b0;
      comp_wait_r <= 1'b0;
    end else begin
      if (ar_take) begin
        read_len_r[read_push_r] <= arlen;
        read_host_r[read_push_r] <= host_ar;
        read_push_r <= read_push_r + 1'b1;
      end
      if (r_take) begin
        r_beat_r <= r_end ? '0 : r_beat_r + 1'b1;
      end
      if (r_end) begin
        read_pop_r <= read_pop_r + 1'b1;
      end
      reads_out_r <= reads_out_r + OUT_W'(ar_take) - OUT_W'(r_end);

      if (aw_take) begin
        write_len_r[write_push_r] <= awlen;
        write_host_r[write_push_r] <= host_aw;
        write_push_r <= write_push_r + 1'b1;
      end
      if (w_take) begin
        w_beat_r <= w_end ? '0 : w_beat_r + 1'b1;
      end
      if (w_end) begin
        write_data_r <= write_data_r + 1'b1;
      end
      if (b_take) begin
        write_resp_r <= write_resp_r + 1'b1;
      end
      writes_out_r   <= writes_out_r + OUT_W'(aw_take) - OUT_W'(b_take);
      writes_ready_r <= writes_ready_r + OUT_W'(w_end) - OUT_W'(b_take);

      if (desc_take) begin
        desc_wait_r <= 1'b1;
        desc_addr_r <= i_desc_req_addr;
      end else if (ar_take) begin
        desc_wait_r <= 1'b0;
      end
      if (comp_take) begin
        comp_wait_r <= 1'b1;
        comp_addr_r <= i_comp_req_addr;
        comp_data_r <= i_comp_req_data;
      end else if (aw_take) begin
        comp_wait_r <= 1'b0;
      end
    end
  end

  // Expected ring results, one cycle after the burst ends
  logic desc_due_r;
  logic desc_bad_r;
  logic desc_bad_due_r;
  logic [AXI_DATA_W-1:0] desc_low_r;
  logic [AXI_DATA_W-1:0] desc_high_r;
  logic comp_due_r;
  logic comp_bad_due_r;
  logic [OUT_W-1:0] desc_open_r;  // requests taken, descriptor not yet delivered
  logic comp_open_r;
  logic comp_sent_r;  // record data beat already seen for the burst in flight

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_due_r <= 1'b0;
      desc_bad_r <= 1'b0;
      desc_bad_due_r <= 1'b0;
      comp_due_r <= 1'b0;
      comp_bad_due_r <= 1'b0;
      desc_open_r <= '0;
      comp_open_r <= 1'b0;
    end else begin
      desc_due_r <= r_end && read_host_r[read_pop_r];
      if (r_take && read_host_r[read_pop_r]) begin
        desc_bad_r <= r_end ? 1'b0 : desc_bad_r || i_axi_rresp != AXI_RESP_OKAY;
        if (r_end) begin
          desc_high_r <= i_axi_rdata;
        end else begin
          desc_low_r <= i_axi_rdata;
        end
        desc_bad_due_r <= desc_bad_r || i_axi_rresp != AXI_RESP_OKAY;
      end
      comp_due_r <= b_take && write_host_r[write_resp_r];
      comp_bad_due_r <= b_take && i_axi_bresp != AXI_RESP_OKAY;
      desc_open_r <= desc_open_r + OUT_W'(desc_take) - OUT_W'(o_desc_valid);
      comp_open_r <= (comp_open_r || comp_take) && !o_comp_done;
    end
  end

  // ======================================================================
  // COMMANDS
  // ======================================================================
  logic cmd_open_r;
  logic store_open_r;  // STORE_K issued, i_key must hold until o_done
  key_t key_r;
  logic checking_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_open_r   <= 1'b0;
      store_open_r <= 1'b0;
      checking_r   <= 1'b1;
    end else begin
      cmd_open_r   <= (cmd_open_r && !o_done) || i_cmd_valid;
      store_open_r <= (store_open_r && !o_done) || (i_cmd_valid && i_cmd.op == DMA_STORE_K);
    end
    if (i_cmd_valid && i_cmd.op == DMA_STORE_K) begin
      key_r <= i_key;
    end
  end

  logic checking;
  assign checking = i_rst_n && checking_r;

  // ======================================================================
  // BUFFER WIPE
  // ======================================================================
  // Words of s-hat or of H(ek) and z that the R channel wrote into the buffer and that
  // nothing has overwritten since. They start free, because the buffer keeps its contents
  // through a reset.
  logic [BUFFER_WORDS-1:0] secret_words_r;
  logic secret_load_r;  // LOAD of s-hat or of H(ek) and z running, not aborted
  logic [7:0] secret_beats_r;  // its beats, from the dk layout of FIPS 203
  logic abort_open_r;
  logic secret_write;

  function automatic logic [7:0] secret_beats(dma_part_e part, logic [1:0] pset);
    return part == PART_DK_HZ ? 8'd4 : 8'(24 * (32'(pset) + 2));
  endfunction

  assign secret_write = u_dut.load_beat && secret_load_r && u_dut.load_addr_r < secret_beats_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      secret_load_r <= 1'b0;
      abort_open_r  <= 1'b0;
    end else if (i_cmd_valid) begin
      secret_load_r <= i_cmd.op == DMA_LOAD && i_cmd.part inside {PART_DK_S, PART_DK_HZ};
      abort_open_r  <= i_cmd.op == DMA_ABORT;
    end else if (o_done) begin
      secret_load_r <= 1'b0;
      abort_open_r  <= 1'b0;
    end
    if (i_cmd_valid && i_cmd.op == DMA_LOAD) begin
      secret_beats_r <= secret_beats(i_cmd.part, i_cmd.pset);
    end
    for (int w = 0; w < BUFFER_WORDS; w++) begin
      if (secret_write && 32'(u_dut.load_addr_r) == w) begin
        secret_words_r[w] <= 1'b1;
      end else if (u_dut.ram_en && u_dut.ram_we && 32'(u_dut.ram_addr) == w) begin
        secret_words_r[w] <= 1'b0;
      end
    end
  end

  logic p_wipe_covers;
  logic p_wipe_write;
  logic p_wipe_alone;
  logic p_wipe_idle;
  logic p_secret_load;
  logic p_wipe_clear;

  // Every secret word lies in the range still to be wiped, at or above the wipe counter
  always_comb begin
    p_wipe_covers = 1'b1;
    for (int w = 0; w < BUFFER_WORDS; w++) begin
      if (secret_words_r[w] && (w >= 32'(u_dut.secret_high_r)
          || (u_dut.wipe_active_r && w < 32'(u_dut.wipe_addr_r)))) begin
        p_wipe_covers = 1'b0;
      end
    end
    p_wipe_clear = !(u_dut.wipe_flush_r || (o_done && abort_open_r)) || secret_words_r == '0;
    p_wipe_write = !u_dut.wipe_active_r || (u_dut.ram_en && u_dut.ram_we
        && u_dut.ram_addr == u_dut.wipe_addr_r && u_dut.ram_wr_data == '0
        && u_dut.wipe_addr_r < u_dut.secret_high_r);

    // Strengthening for induction: a wipe runs alone, nothing scrubs in this environment,
    // and the job registers agree with the commands
    p_wipe_alone = !u_dut.wipe_active_r || ((!u_dut.job_active_r || u_dut.aborting_r)
        && {1'b0, u_dut.feed_addr_r} == u_dut.feed_limit_r && !u_dut.write_burst_valid
        && !secret_load_r);
    p_wipe_idle = !u_dut.u_unpack.active_r && !u_dut.u_unpack.arrive_r
        && !u_dut.u_unpack.flush_r && !u_dut.u_pack.s1_valid_r && !u_dut.u_pack.s2_valid_r
        && u_dut.secret_low_r == '0 && 32'(u_dut.secret_high_r) <= BUFFER_WORDS
        && (!u_dut.wipe_pending_r || u_dut.aborting_r)
        && (!u_dut.aborting_r || u_dut.job_active_r)
        && (!u_dut.job_active_r || cmd_open_r)
        && (!abort_open_r || u_dut.aborting_r || u_dut.done_r);
    p_secret_load = !secret_load_r || (((u_dut.job_active_r && u_dut.job_op_r == DMA_LOAD
        && !u_dut.aborting_r) || u_dut.done_r) && secret_beats_r != 0
        && secret_beats_r <= 8'(u_dut.secret_high_r));
  end

  // ======================================================================
  // PROPERTIES
  // ======================================================================
  logic ar_stall_r;
  logic [AXI_ADDR_W+7:0] ar_payload_r;
  logic aw_stall_r;
  logic [AXI_ADDR_W+7:0] aw_payload_r;
  logic w_stall_r;
  logic [AXI_DATA_W:0] w_payload_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_stall_r <= 1'b0;
      aw_stall_r <= 1'b0;
      w_stall_r  <= 1'b0;
    end else begin
      ar_stall_r <= o_axi_arvalid && !i_axi_arready;
      aw_stall_r <= o_axi_awvalid && !i_axi_awready;
      w_stall_r  <= o_axi_wvalid && !i_axi_wready;
    end
    ar_payload_r <= {araddr, arlen};
    aw_payload_r <= {awaddr, awlen};
    w_payload_r  <= {wdata, o_axi_wlast};
  end

  logic p_ar_held;
  logic p_aw_held;
  logic p_w_held;
  logic p_ar_shape;
  logic p_aw_shape;
  logic p_reads_bound;
  logic p_writes_bound;
  logic p_desc_burst;
  logic p_comp_burst;
  logic p_w_after_aw;
  logic p_wlast;
  logic p_comp_data;
  logic p_desc_result;
  logic p_comp_result;
  logic p_desc_open;
  logic p_comp_open;
  logic p_done_expected;
  logic p_key_before_stop;

  function automatic logic burst_ok(logic [AXI_ADDR_W-1:0] addr, logic [7:0] len, logic [2:0] size,
                                    logic [1:0] burst);
    burst_ok = addr[3:0] == '0 && 32'(len) < BURST_BEATS_MAX && size == 3'd4
        && burst == AXI_BURST_INCR && 32'(addr[11:0]) + 16 * (32'(len) + 1) <= BOUNDARY_BYTES;
  endfunction

  always_comb begin
    p_ar_held = !ar_stall_r || (o_axi_arvalid && {araddr, arlen} == ar_payload_r);
    p_aw_held = !aw_stall_r || (o_axi_awvalid && {awaddr, awlen} == aw_payload_r);
    p_w_held = !w_stall_r || (o_axi_wvalid && {wdata, o_axi_wlast} == w_payload_r);
    p_ar_shape = !o_axi_arvalid || burst_ok(araddr, arlen, arsize, arburst);
    p_aw_shape = !o_axi_awvalid || burst_ok(awaddr, awlen, awsize, awburst);
    p_reads_bound = 32'(reads_out_r) + 32'(o_axi_arvalid) <= AXI_READS_MAX;
    p_writes_bound = 32'(writes_out_r) + 32'(o_axi_awvalid) <= WRITES_MAX;
    p_desc_burst = !(o_axi_arvalid && desc_wait_r) || (araddr == desc_addr_r && arlen == 8'd1);
    p_comp_burst = !(o_axi_awvalid && comp_wait_r) || (awaddr == comp_addr_r && awlen == 8'd0);
    p_w_after_aw = !o_axi_wvalid || writes_out_r > writes_ready_r;
    p_wlast = !o_axi_wvalid || o_axi_wlast == (w_beat_r == write_len_r[write_data_r]);
    p_comp_data = !(o_axi_wvalid && write_host_r[write_data_r]) || wdata == comp_data_r;
    p_desc_result = o_desc_valid == desc_due_r && (!o_desc_valid
        || (desc == {desc_high_r, desc_low_r} && desc_error == desc_bad_due_r));
    p_comp_result = o_comp_done == comp_due_r && (!o_comp_done || comp_error == comp_bad_due_r);
    p_desc_open = !o_desc_valid || desc_open_r != 0;
    p_comp_open = !o_comp_done || comp_open_r;
    p_done_expected = !o_done || cmd_open_r;
    // A K address shown during a stop was already waiting before it
    p_key_before_stop = !(o_axi_awvalid && u_dut.aw_source_r == 2'd2 && i_stop) || aw_stall_r;
  end

  // Strengthening for induction: the model and the unit hold the same bursts
  logic p_read_track;
  logic p_write_track;
  logic p_ring_track;
  logic [OUT_W-1:0] host_reads;
  logic [OUT_W-1:0] host_writes;
  logic p_job_track;
  logic [11:0] feed_owed;  // buffer beats issued and not yet sent on W

  always_comb begin
    feed_owed = '0;
    for (int k = 0; k < TRACK_DEPTH; k++) begin
      if (k < 32'(writes_out_r - writes_ready_r)
          && u_dut.u_write_order.data_r[TRACK_W'(write_data_r + TRACK_W'(k))][9:8] == 2'd1) begin
        feed_owed = feed_owed + 12'(write_len_r[TRACK_W'(write_data_r+TRACK_W'(k))]) + 1'b1;
      end
    end
    if (writes_out_r != writes_ready_r && u_dut.w_head.source == 2'd1) begin
      feed_owed = feed_owed - 12'(w_beat_r);
    end
    if (u_dut.aw_valid_r && u_dut.aw_source_r == 2'd1) begin
      feed_owed = feed_owed + 12'(u_dut.aw_len_r) + 1'b1;
    end
    p_read_track = u_dut.reads_tracked == reads_out_r && u_dut.r_beat_r == r_beat_r
        && u_dut.u_read_track.read_index_r == read_pop_r
        && u_dut.u_read_track.write_index_r == read_push_r
        && desc_wait_r == (u_dut.ar_valid_r && u_dut.ar_host_r)
        && (!desc_wait_r || u_dut.ar_addr_r == desc_addr_r)
        && (reads_out_r != 0 || r_beat_r == 0)
        && TRACK_W'(read_pop_r + TRACK_W'(reads_out_r)) == read_push_r
        && 32'(reads_out_r) <= TRACK_DEPTH
        && (!(u_dut.desc_bad_r || desc_bad_r)
            || (reads_out_r != 0 && read_host_r[read_pop_r] && r_beat_r == 8'd1));
    p_write_track = u_dut.b_track_count == writes_out_r
        && u_dut.w_order_count == writes_out_r - writes_ready_r
        && writes_ready_r <= writes_out_r && u_dut.w_beat_r == w_beat_r
        && u_dut.u_write_order.read_index_r == write_data_r
        && u_dut.u_write_order.write_index_r == write_push_r
        && u_dut.u_write_track.read_index_r == write_resp_r
        && u_dut.u_write_track.write_index_r == write_push_r
        && TRACK_W'(write_resp_r + TRACK_W'(writes_ready_r)) == write_data_r
        && TRACK_W'(write_resp_r + TRACK_W'(writes_out_r)) == write_push_r
        && 32'(writes_out_r) <= TRACK_DEPTH
        && comp_wait_r == (u_dut.aw_valid_r && u_dut.aw_source_r == 2'd0)
        && (!comp_wait_r || u_dut.aw_addr_r == comp_addr_r)
        && (writes_out_r != writes_ready_r || w_beat_r == 0)
        && (writes_out_r == writes_ready_r || w_beat_r <= write_len_r[write_data_r])
        && (reads_out_r == 0 || r_beat_r <= read_len_r[read_pop_r])
        && (!(u_dut.aw_valid_r && u_dut.aw_source_r == 2'd2)
            || (store_open_r && u_dut.aw_len_r == 8'd1));
    host_reads = '0;
    host_writes = '0;
    for (int k = 0; k < TRACK_DEPTH; k++) begin
      if (k < 32'(reads_out_r)
          && (32'(read_len_r[TRACK_W'(read_pop_r + TRACK_W'(k))]) >= BURST_BEATS_MAX
              || (read_host_r[TRACK_W'(read_pop_r + TRACK_W'(k))]
                  && read_len_r[TRACK_W'(read_pop_r + TRACK_W'(k))] != 8'd1))) begin
        p_read_track = 1'b0;
      end
      if (k < 32'(writes_out_r)
          && (32'(write_len_r[TRACK_W'(write_resp_r + TRACK_W'(k))]) >= BURST_BEATS_MAX
              || (write_host_r[TRACK_W'(write_resp_r + TRACK_W'(k))]
                  && write_len_r[TRACK_W'(write_resp_r + TRACK_W'(k))] != 8'd0))) begin
        p_write_track = 1'b0;
      end
      if (k < 32'(reads_out_r)) begin
        if (u_dut.u_read_track.data_r[TRACK_W'(read_pop_r + TRACK_W'(k))]
            != {read_host_r[TRACK_W'(read_pop_r + TRACK_W'(k))],
                read_len_r[TRACK_W'(read_pop_r + TRACK_W'(k))]}) begin
          p_read_track = 1'b0;
        end
        host_reads = host_reads + OUT_W'(read_host_r[TRACK_W'(read_pop_r+TRACK_W'(k))]);
      end
      if (k < 32'(writes_out_r)) begin
        if (u_dut.u_write_track.data_r[TRACK_W'(write_resp_r + TRACK_W'(k))]
            != write_host_r[TRACK_W'(write_resp_r + TRACK_W'(k))]) begin
          p_write_track = 1'b0;
        end
        host_writes = host_writes + OUT_W'(write_host_r[TRACK_W'(write_resp_r+TRACK_W'(k))]);
      end
      if (k < 32'(writes_out_r - writes_ready_r)) begin
        if (u_dut.u_write_order.data_r[TRACK_W'(write_data_r + TRACK_W'(k))][9:8] == 2'd3
            || (u_dut.u_write_order.data_r[TRACK_W'(write_data_r + TRACK_W'(k))][9:8] == 2'd1
                && !(u_dut.job_active_r && u_dut.job_op_r == DMA_WRITE))) begin
          p_write_track = 1'b0;
        end
        if (u_dut.u_write_order.data_r[TRACK_W'(write_data_r + TRACK_W'(k))][9:8] == 2'd2
            && !(store_open_r
                 && write_len_r[TRACK_W'(write_data_r + TRACK_W'(k))] == 8'd1)) begin
          p_write_track = 1'b0;
        end
        if (u_dut.u_write_order.data_r[TRACK_W'(write_data_r + TRACK_W'(k))][7:0]
            != write_len_r[TRACK_W'(write_data_r + TRACK_W'(k))]
            || (u_dut.u_write_order.data_r[TRACK_W'(write_data_r + TRACK_W'(k))][9:8] == 2'd0)
               != write_host_r[TRACK_W'(write_data_r + TRACK_W'(k))]) begin
          p_write_track = 1'b0;
        end
      end
    end
    p_job_track = cmd_open_r == (u_dut.job_active_r || u_dut.done_r)
        && u_dut.job_op_r inside {DMA_LOAD, DMA_WRITE, DMA_STORE_K}
        && (!u_dut.aborting_r || (u_dut.job_active_r && !u_dut.read_burst_valid
            && !u_dut.write_burst_valid))
        && (!(u_dut.read_burst_valid || u_dut.job_reads_r != 0)
            || (u_dut.job_active_r && u_dut.job_op_r == DMA_LOAD))
        && (!(u_dut.write_burst_valid || u_dut.job_writes_r != 0)
            || (u_dut.job_active_r && u_dut.job_op_r != DMA_LOAD))
        && 32'(feed_owed) == 32'(u_dut.feed_limit_r) - 32'(u_dut.feed_addr_r)
           + 32'(u_dut.feed_pending_r) + 32'(u_dut.u_feed.count_r)
        && u_dut.feed_addr_r <= u_dut.feed_limit_r
        && 32'(u_dut.feed_limit_r) + (u_dut.job_op_r == DMA_WRITE
            ? 32'(u_dut.u_write_burst.left_r) : 0) <= BUFFER_WORDS
        && (!u_dut.feed_pending_r && u_dut.u_feed.count_r == 0
            || (u_dut.job_active_r && u_dut.job_op_r == DMA_WRITE))
        && u_dut.u_read_burst.addr_r[3:0] == '0 && u_dut.u_write_burst.addr_r[3:0] == '0
        && (!u_dut.write_burst_valid || u_dut.job_op_r != DMA_STORE_K
            || (u_dut.u_write_burst.addr_r[4:0] == '0 && u_dut.u_write_burst.left_r == 8'd2))

        && (!store_open_r || (cmd_open_r && u_dut.job_op_r == DMA_STORE_K))
        && (!(u_dut.job_active_r && !u_dut.aborting_r && u_dut.job_op_r == DMA_STORE_K)
            || store_open_r)
        && (!(u_dut.aw_valid_r && u_dut.aw_source_r == 2'd1)
            || (u_dut.job_active_r && u_dut.job_op_r == DMA_WRITE))
        && 32'(u_dut.u_feed.count_r) + 32'(u_dut.feed_pending_r) <= 3
        && 32'(u_dut.u_feed.read_index_r) < 3
        && 32'(u_dut.u_feed.write_index_r)
           == (32'(u_dut.u_feed.read_index_r) + 32'(u_dut.u_feed.count_r)) % 3
        && (!u_dut.aw_valid_r || u_dut.aw_source_r != 2'd3)
        && 32'(u_dut.job_reads_r) == 32'(reads_out_r) - 32'(host_reads)
           + 32'(u_dut.ar_valid_r && !u_dut.ar_host_r)
        && 32'(u_dut.job_writes_r) == 32'(writes_out_r) - 32'(host_writes)
           + 32'(u_dut.aw_valid_r && u_dut.aw_source_r != 2'd0)
        && (u_dut.job_active_r || (u_dut.job_reads_r == 0 && u_dut.job_writes_r == 0
            && !u_dut.read_burst_valid && !u_dut.write_burst_valid))
        && (!u_dut.done_r || !u_dut.job_active_r);
    p_ring_track = desc_due_r == u_dut.desc_valid_r && comp_due_r == u_dut.comp_done_r
        && (!desc_due_r || (u_dut.desc_low_r == desc_low_r && u_dut.desc_high_r == desc_high_r
            && u_dut.desc_error_r == desc_bad_due_r))
        && (!comp_due_r || u_dut.comp_error_r == comp_bad_due_r)
        && (!(reads_out_r != 0 && read_host_r[read_pop_r] && r_beat_r != 0)
            || (u_dut.desc_bad_r == desc_bad_r && u_dut.desc_low_r == desc_low_r))
        && desc_open_r == OUT_W'(desc_wait_r) + host_reads + OUT_W'(desc_due_r)
        && comp_open_r == u_dut.comp_busy_r
        && (!comp_open_r || u_dut.comp_data_r == comp_data_r)
        && 32'(host_writes) + 32'(comp_wait_r) + 32'(comp_due_r) == 32'(comp_open_r);
  end

`ifdef FORMAL
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // Memory answers in order, RLAST on the last beat, and a write response only after
  // the data of its burst
  m_r_expected :
  assume property (@(posedge i_clk) !i_rst_n || !i_axi_rvalid || reads_out_r != 0);
  m_rlast :
  assume property (@(posedge i_clk)
      !i_rst_n || !i_axi_rvalid || i_axi_rlast == (r_beat_r == read_len_r[read_pop_r]));
  m_b_expected :
  assume property (@(posedge i_clk) !i_rst_n || !i_axi_bvalid || writes_ready_r != 0);

  // The sequencer sends job transfers one at a time, ABORT at any time
  m_cmd_kinds :
  assume property (@(posedge i_clk) !i_cmd_valid || i_cmd.op inside {DMA_LOAD, DMA_WRITE,
      DMA_STORE_K, DMA_ABORT});
  m_cmd_fields :
  assume property (@(posedge i_clk) !i_cmd_valid || (i_cmd.pset != 2'd3
      && i_cmd.part <= PART_DK_HZ && i_cmd.addr[3:0] == '0
      && (i_cmd.op != DMA_STORE_K || i_cmd.addr[4] == 1'b0)));
  m_cmd_one :
  assume property (@(posedge i_clk) !i_rst_n || !i_cmd_valid || i_cmd.op == DMA_ABORT
      || (!cmd_open_r && !u_dut.wipe_active_r && !u_dut.wipe_flush_r));

  // The bmc and cover tasks cut the wipe state free, because the reset wipe alone outlasts
  // their depth. A wipe then runs only inside an ABORT and may end at any time. The wipe
  // task keeps that state and drops this rule.
  m_wipe_in_abort :
  assume property (@(posedge i_clk) !i_rst_n || !u_dut.wipe_active_r || u_dut.aborting_r);
  m_ring_aligned :
  assume property (@(posedge i_clk) i_desc_req_addr[4:0] == '0 && i_comp_req_addr[3:0] == '0);
  m_key_steady :
  assume property (@(posedge i_clk) !i_rst_n || !store_open_r || i_key == key_r);

  a_ar_held :
  assert property (@(posedge i_clk) !checking || p_ar_held);
  a_aw_held :
  assert property (@(posedge i_clk) !checking || p_aw_held);
  a_w_held :
  assert property (@(posedge i_clk) !checking || p_w_held);
  a_ar_shape :
  assert property (@(posedge i_clk) !checking || p_ar_shape);
  a_aw_shape :
  assert property (@(posedge i_clk) !checking || p_aw_shape);
  a_reads_bound :
  assert property (@(posedge i_clk) !checking || p_reads_bound);
  a_writes_bound :
  assert property (@(posedge i_clk) !checking || p_writes_bound);
  a_desc_burst :
  assert property (@(posedge i_clk) !checking || p_desc_burst);
  a_comp_burst :
  assert property (@(posedge i_clk) !checking || p_comp_burst);
  a_w_after_aw :
  assert property (@(posedge i_clk) !checking || p_w_after_aw);
  a_wlast :
  assert property (@(posedge i_clk) !checking || p_wlast);
  a_comp_data :
  assert property (@(posedge i_clk) !checking || p_comp_data);
  a_desc_result :
  assert property (@(posedge i_clk) !checking || p_desc_result);
  a_comp_result :
  assert property (@(posedge i_clk) !checking || p_comp_result);
  a_desc_open :
  assert property (@(posedge i_clk) !checking || p_desc_open);
  a_comp_open :
  assert property (@(posedge i_clk) !checking || p_comp_open);
  a_done_expected :
  assert property (@(posedge i_clk) !checking || p_done_expected);
  a_no_slip :
  assert property (@(posedge i_clk) !checking || !o_fault);
  a_key_before_stop :
  assert property (@(posedge i_clk) !checking || p_key_before_stop);
  a_read_track :
  assert property (@(posedge i_clk) !checking || p_read_track);
  a_write_track :
  assert property (@(posedge i_clk) !checking || p_write_track);
  a_ring_track :
  assert property (@(posedge i_clk) !checking || p_ring_track);
  a_job_track :
  assert property (@(posedge i_clk) !checking || p_job_track);

  a_wipe_covers :
  assert property (@(posedge i_clk) !checking || p_wipe_covers);
  a_wipe_write :
  assert property (@(posedge i_clk) !checking || p_wipe_write);
  a_wipe_alone :
  assert property (@(posedge i_clk) !checking || p_wipe_alone);
  a_wipe_idle :
  assert property (@(posedge i_clk) !checking || p_wipe_idle);
  a_wipe_secret_load :
  assert property (@(posedge i_clk) !checking || p_secret_load);
  a_wipe_clear :
  assert property (@(posedge i_clk) !checking || p_wipe_clear);

  c_eight_reads :
  cover property (@(posedge i_clk) checking && 32'(reads_out_r) == AXI_READS_MAX);
  c_page_split :
  cover property (@(posedge i_clk) checking && aw_take && 32'(awaddr[11:0]) + 16 * (32'(awlen)
      + 1) == BOUNDARY_BYTES && awlen != 8'd15);
  c_desc :
  cover property (@(posedge i_clk) checking && o_desc_valid);
  c_comp :
  cover property (@(posedge i_clk) checking && o_comp_done);
  c_key_withdrawn :
  cover property (@(posedge i_clk) checking && u_dut.aw_key_drop);
  c_key_after_stop :
  cover property (@(posedge i_clk) checking && aw_take && i_stop && u_dut.aw_source_r == 2'd2);
`else
  m_r_expected :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_axi_rvalid |-> reads_out_r != 0);
  m_rlast :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axi_rvalid |-> i_axi_rlast == (r_beat_r == read_len_r[read_pop_r]));
  m_b_expected :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_axi_bvalid |-> writes_ready_r != 0);
  m_cmd_one :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid && i_cmd.op != DMA_ABORT |-> !cmd_open_r && !u_dut.wipe_active_r && !u_dut.wipe_flush_r);
  m_key_steady :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) store_open_r |-> i_key == key_r);

  a_ar_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_arvalid && !i_axi_arready |=> o_axi_arvalid && $stable(
      {araddr, arlen}
  ));
  a_aw_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid && !i_axi_awready |=> o_axi_awvalid && $stable(
      {awaddr, awlen}
  ));
  a_w_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_wvalid && !i_axi_wready |=> o_axi_wvalid && $stable(
      {wdata, o_axi_wlast}
  ));
  a_ar_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axi_arvalid |-> burst_ok(
      araddr, arlen, arsize, arburst
  ));
  a_aw_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axi_awvalid |-> burst_ok(
      awaddr, awlen, awsize, awburst
  ));
  a_reads_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_reads_bound);
  a_writes_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_writes_bound);
  a_desc_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_arvalid && desc_wait_r |-> araddr == desc_addr_r && arlen == 8'd1);
  a_comp_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid && comp_wait_r |-> awaddr == comp_addr_r && awlen == 8'd0);
  a_w_after_aw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_wvalid |-> writes_out_r > writes_ready_r);
  a_wlast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_wvalid |-> o_axi_wlast == (w_beat_r == write_len_r[write_data_r]));
  a_comp_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_wvalid && write_host_r[write_data_r] |-> wdata == comp_data_r);
  a_desc_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_desc_result);
  a_comp_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_comp_result);
  a_desc_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_desc_valid |-> desc_open_r != 0);
  a_comp_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_comp_done |-> comp_open_r);
  a_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> cmd_open_r);
  a_no_slip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_fault);
  a_key_before_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_key_before_stop);
  a_read_track :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_read_track);
  a_write_track :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_write_track);
  a_ring_track :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_ring_track);
  a_job_track :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_job_track);
  a_wipe_covers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_wipe_covers);
  a_wipe_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      u_dut.wipe_active_r |-> u_dut.ram_en && u_dut.ram_we && u_dut.ram_addr == u_dut.wipe_addr_r
      && u_dut.ram_wr_data == '0 && u_dut.wipe_addr_r < u_dut.secret_high_r);
  a_wipe_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_wipe_alone);
  a_wipe_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_wipe_idle);
  a_wipe_secret_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_secret_load);
  a_wipe_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      u_dut.wipe_flush_r || (o_done && abort_open_r) |-> secret_words_r == '0);
`endif

endmodule
