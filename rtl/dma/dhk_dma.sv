// AXI4 manager with the ciphertext buffer and the job-side encoders and decoders.
module dhk_dma
  import dhk_pkg::*;
  import dhk_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // SEQUENCER COMMANDS
    input  logic     i_cmd_valid,
    input  dma_cmd_t i_cmd,
    output logic     o_done,
    output status_e  o_status,
    output logic     o_busy,
    output logic     o_fault,
    input  logic     i_ring_hold,
    input  logic     i_stop,

    // JOB STREAMS
    output logic    o_word_valid,
    output word64_t o_word,
    output logic    o_coef_valid,
    output coef_t   o_coef,
    input  logic    i_coef_valid,
    input  coef_t   i_coef,
    input  logic    i_word_valid,
    input  word64_t i_word,
    input  key_t    i_key,

    // HOST RING REQUESTS
    input  logic                   i_desc_req_valid,
    output logic                   o_desc_req_ready,
    input  logic  [AXI_ADDR_W-1:0] i_desc_req_addr,
    output logic                   o_desc_valid,
    output desc_t                  o_desc,
    output logic                   o_desc_error,
    input  logic                   i_comp_req_valid,
    output logic                   o_comp_req_ready,
    input  logic  [AXI_ADDR_W-1:0] i_comp_req_addr,
    input  comp_t                  i_comp_req_data,
    output logic                   o_comp_done,
    output logic                   o_comp_error,

    // AXI4 MANAGER
    output logic                  o_axi_awvalid,
    input  logic                  i_axi_awready,
    output logic [  AXI_ID_W-1:0] o_axi_awid,
    output logic [AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [           7:0] o_axi_awlen,
    output logic [           2:0] o_axi_awsize,
    output logic [           1:0] o_axi_awburst,
    output logic [           3:0] o_axi_awcache,
    output logic [           2:0] o_axi_awprot,
    output logic                  o_axi_wvalid,
    input  logic                  i_axi_wready,
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                  o_axi_wlast,
    input  logic                  i_axi_bvalid,
    output logic                  o_axi_bready,
    input  logic [  AXI_ID_W-1:0] i_axi_bid,
    input  logic [           1:0] i_axi_bresp,
    output logic                  o_axi_arvalid,
    input  logic                  i_axi_arready,
    output logic [  AXI_ID_W-1:0] o_axi_arid,
    output logic [AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [           7:0] o_axi_arlen,
    output logic [           2:0] o_axi_arsize,
    output logic [           1:0] o_axi_arburst,
    output logic [           3:0] o_axi_arcache,
    output logic [           2:0] o_axi_arprot,
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready,
    input  logic [  AXI_ID_W-1:0] i_axi_rid,
    input  logic [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [           1:0] i_axi_rresp,
    input  logic                  i_axi_rlast
);

  localparam int unsigned TRACKED_MAX = AXI_READS_MAX > WRITES_MAX ? AXI_READS_MAX : WRITES_MAX;
  localparam int unsigned TRACK_W = $clog2(TRACKED_MAX + 1);
  localparam logic [2:0] AXI_SIZE_BEAT = 3'($clog2(BEAT_BYTES));
  localparam int unsigned DESC_BEATS = DESC_BYTES / BEAT_BYTES;
  localparam int unsigned FEED_DEPTH = 3;

  typedef enum logic [1:0] {
    SOURCE_HOST   = 2'd0,
    SOURCE_BUFFER = 2'd1,
    SOURCE_KEY    = 2'd2
  } write_source_e;

  typedef struct packed {
    logic       host;
    logic [7:0] len;
  } read_entry_t;

  typedef struct packed {
    write_source_e source;
    logic [7:0]    len;
  } write_entry_t;

  // ======================================================================
  // JOB COMMAND STATE
  // ======================================================================
  logic job_active_r;
  dma_op_e job_op_r;
  logic job_error_r;
  logic aborting_r;
  logic [BEATS_W-1:0] load_left_r;
  logic [BUFFER_ADDR_W-1:0] load_addr_r;
  logic [TRACK_W-1:0] job_reads_r;
  logic [TRACK_W-1:0] job_writes_r;
  logic done_r;
  status_e status_r;
  logic buffer_secret_r;  // last load was s or z of a dk
  logic job_stopped_r;  // K kept off the bus by a stop
  logic fault_r;

  logic cmd_blocked;
  logic cmd_take;
  logic cmd_load;
  logic cmd_write;
  logic cmd_store_k;
  logic cmd_stream;
  logic cmd_pack;
  logic cmd_abort;
  logic [AXI_ADDR_W-1:0] cmd_part_addr;
  logic [BEATS_W-1:0] cmd_part_beats;

  // A command other than ABORT that meets a running command or a buffer wipe is dropped
  assign cmd_take = i_cmd_valid && (i_cmd.op == DMA_ABORT || !cmd_blocked);
  assign cmd_load = cmd_take && i_cmd.op == DMA_LOAD;
  assign cmd_write = cmd_take && i_cmd.op == DMA_WRITE;
  assign cmd_store_k = cmd_take && i_cmd.op == DMA_STORE_K;
  assign cmd_stream = cmd_take && i_cmd.op == DMA_STREAM;
  assign cmd_pack = cmd_take && i_cmd.op == DMA_PACK;
  assign cmd_abort = i_cmd_valid && i_cmd.op == DMA_ABORT;
  assign cmd_part_addr = i_cmd.addr + AXI_ADDR_W'(part_offset(i_cmd.part, i_cmd.pset));
  assign cmd_part_beats = BEATS_W'(part_bytes(i_cmd.part, i_cmd.pset) >> 4);

  // An error response ends the transfer early: bursts already issued complete and no
  // further burst is started
  logic read_failed;
  logic write_failed;

  // A stop from the host keeps K off the bus unless its address is already shown
  logic key_stop;
  logic key_cancel;

  assign key_stop = i_stop && job_op_r == DMA_STORE_K;

  // ======================================================================
  // BURST SPLITTERS
  // ======================================================================
  logic read_burst_valid;
  logic [AXI_ADDR_W-1:0] read_burst_addr;
  logic [7:0] read_burst_len;
  logic read_burst_accept;
  logic write_burst_valid;
  logic [AXI_ADDR_W-1:0] write_burst_addr;
  logic [7:0] write_burst_len;
  logic write_burst_accept;

  dhk_dma_burst u_read_burst (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_start (cmd_load),
      .i_addr  (cmd_part_addr),
      .i_beats (cmd_part_beats),
      .i_cancel(cmd_abort || read_failed),
      .o_valid (read_burst_valid),
      .o_addr  (read_burst_addr),
      .o_len   (read_burst_len),
      .i_accept(read_burst_accept)
  );

  dhk_dma_burst u_write_burst (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_start (cmd_write || (cmd_store_k && !i_stop)),
      .i_addr  (cmd_store_k ? i_cmd.addr : cmd_part_addr),
      .i_beats (cmd_store_k ? BEATS_W'(2) : cmd_part_beats),
      .i_cancel(cmd_abort || write_failed || key_stop),
      .o_valid (write_burst_valid),
      .o_addr  (write_burst_addr),
      .o_len   (write_burst_len),
      .i_accept(write_burst_accept)
  );

  // ======================================================================
  // READ ADDRESS CHANNEL
  // ======================================================================
  logic ar_valid_r;
  logic [AXI_ADDR_W-1:0] ar_addr_r;
  logic [7:0] ar_len_r;
  logic ar_host_r;
  logic ar_load;
  logic ar_host_load;
  logic ar_burst_load;
  logic ar_host_pick;
  logic ar_done;
  logic read_room;
  logic [TRACK_W-1:0] reads_tracked;
  read_entry_t read_head;
  logic read_empty;
  logic read_full;

  assign read_room = 32'(reads_tracked) + 32'(ar_valid_r) < AXI_READS_MAX;
  assign ar_done = o_axi_arvalid && i_axi_arready;
  assign ar_host_pick = i_desc_req_valid && !i_ring_hold;

  // Ring requests are taken only into an empty slice, not in the cycle that it drains, so
  // neither the AXI ready nor i_rst_n reaches o_desc_req_ready or o_comp_req_ready. Those
  // inputs collect hold buffers in layout, which left too little of a port-to-port budget.
  assign ar_host_load = !ar_valid_r && read_room && ar_host_pick;
  assign ar_burst_load = (!ar_valid_r || ar_done) && read_room && !ar_host_pick && read_burst_valid;
  assign ar_load = ar_host_load || ar_burst_load;
  assign o_desc_req_ready = ar_host_load;
  assign read_burst_accept = ar_burst_load;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
      ar_host_r  <= 1'b0;
      ar_addr_r  <= '0;
      ar_len_r   <= '0;
    end else if (ar_load) begin
      ar_valid_r <= 1'b1;
      ar_host_r  <= ar_host_pick;
      ar_addr_r  <= ar_host_pick ? i_desc_req_addr : read_burst_addr;
      ar_len_r   <= ar_host_pick ? 8'(DESC_BEATS - 1) : read_burst_len;
    end else if (ar_done) begin
      ar_valid_r <= 1'b0;
    end
  end

  assign o_axi_arvalid = i_rst_n && ar_valid_r;
  assign o_axi_arid = '0;
  assign o_axi_araddr = ar_addr_r;
  assign o_axi_arlen = ar_len_r;
  assign o_axi_arsize = AXI_SIZE_BEAT;
  assign o_axi_arburst = AXI_BURST_INCR;
  assign o_axi_arcache = AXI_CACHE_VALUE;
  assign o_axi_arprot = AXI_PROT_VALUE;

  // ======================================================================
  // READ DATA CHANNEL
  // ======================================================================
  logic r_take;
  logic r_last;
  logic r_bad;
  logic [7:0] r_beat_r;
  logic load_beat;
  logic [AXI_DATA_W-1:0] desc_low_r;
  logic [AXI_DATA_W-1:0] desc_high_r;
  logic desc_bad_r;
  logic desc_valid_r;
  logic desc_error_r;

  dhk_dma_fifo #(
      .WIDTH($bits(read_entry_t)),
      .DEPTH(AXI_READS_MAX)
  ) u_read_track (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (ar_done),
      .i_push_data({ar_host_r, ar_len_r}),
      .i_pop      (r_take && r_last),
      .o_head     (read_head),
      .o_empty    (read_empty),
      .o_full     (read_full),
      .o_count    (reads_tracked)
  );

  assign o_axi_rready = i_rst_n;
  assign r_take = i_axi_rvalid && o_axi_rready;
  assign r_last = r_beat_r == read_head.len;
  assign r_bad = i_axi_rresp != AXI_RESP_OKAY;
  assign load_beat = r_take && !read_head.host && job_active_r && job_op_r == DMA_LOAD
      && !aborting_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_beat_r <= '0;
      desc_bad_r <= 1'b0;
      desc_valid_r <= 1'b0;
      desc_error_r <= 1'b0;
    end else begin
      desc_valid_r <= 1'b0;
      if (r_take) begin
        r_beat_r <= r_last ? '0 : r_beat_r + 1'b1;
      end
      if (r_take && read_head.host) begin
        desc_bad_r <= !r_last && r_bad;
        if (r_last) begin
          desc_valid_r <= 1'b1;
          desc_error_r <= desc_bad_r || r_bad;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_take && read_head.host && !r_last) begin
      desc_low_r <= i_axi_rdata;
    end
    if (r_take && read_head.host && r_last) begin
      desc_high_r <= i_axi_rdata;
    end
  end

  assign o_desc_valid = desc_valid_r;
  assign o_desc = {desc_high_r, desc_low_r};
  assign o_desc_error = desc_error_r;

  // ======================================================================
  // WRITE ADDRESS CHANNEL
  // ======================================================================
  logic aw_valid_r;
  logic [AXI_ADDR_W-1:0] aw_addr_r;
  logic [7:0] aw_len_r;
  write_source_e aw_source_r;
  logic aw_load;
  logic aw_host_load;
  logic aw_burst_load;
  logic aw_done;
  logic aw_shown_r;  // AWVALID was high in the last cycle
  logic aw_key_drop;
  logic aw_host_pick;
  logic comp_busy_r;
  logic [AXI_DATA_W-1:0] comp_data_r;
  logic write_room;
  logic w_order_full;
  logic b_track_full;
  write_source_e aw_source;
  logic [$clog2(WRITES_MAX+1)-1:0] w_order_count;
  logic [$clog2(WRITES_MAX+1)-1:0] b_track_count;
  logic b_track_empty;
  logic feed_full;

  assign aw_host_pick = i_comp_req_valid && !i_ring_hold && !comp_busy_r;
  assign write_room = 32'(b_track_count) + 32'(aw_valid_r) < WRITES_MAX;
  assign aw_done = o_axi_awvalid && i_axi_awready;

  // Record requests only into an empty slice
  assign aw_host_load = !aw_valid_r && write_room && aw_host_pick;
  assign aw_burst_load = (!aw_valid_r || aw_done) && write_room && !aw_host_pick
      && write_burst_valid && !key_stop;
  assign aw_load = aw_host_load || aw_burst_load;
  assign o_comp_req_ready = aw_host_load;
  assign write_burst_accept = aw_burst_load;
  assign aw_source = aw_host_pick ? SOURCE_HOST
      : job_op_r == DMA_STORE_K ? SOURCE_KEY : SOURCE_BUFFER;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r  <= 1'b0;
      aw_addr_r   <= '0;
      aw_len_r    <= '0;
      aw_source_r <= SOURCE_HOST;
      aw_shown_r  <= 1'b0;
      comp_busy_r <= 1'b0;
    end else begin
      if (aw_load) begin
        aw_valid_r <= 1'b1;
        aw_addr_r <= aw_host_pick ? i_comp_req_addr : write_burst_addr;
        aw_len_r <= aw_host_pick ? '0 : write_burst_len;
        aw_source_r <= aw_source;
      end else if (aw_done || aw_key_drop) begin
        aw_valid_r <= 1'b0;
      end
      aw_shown_r <= !aw_load && o_axi_awvalid && !aw_done;
      if (o_comp_req_ready) begin
        comp_busy_r <= 1'b1;
      end else if (o_comp_done) begin
        comp_busy_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_comp_req_ready) begin
      comp_data_r <= i_comp_req_data;
    end
  end

  // A K address not yet shown is withdrawn in the first cycle of a stop. This is the one
  // path from i_stop to the port, because a stop must catch the address in the cycle it
  // would first appear.
  assign aw_key_drop = aw_valid_r && aw_source_r == SOURCE_KEY && !aw_shown_r && i_stop;
  assign key_cancel = aw_key_drop || (key_stop && job_active_r && write_burst_valid)
      || (cmd_store_k && i_stop);
  assign o_axi_awvalid = i_rst_n && aw_valid_r && !aw_key_drop;
  assign o_axi_awid = '0;
  assign o_axi_awaddr = aw_addr_r;
  assign o_axi_awlen = aw_len_r;
  assign o_axi_awsize = AXI_SIZE_BEAT;
  assign o_axi_awburst = AXI_BURST_INCR;
  assign o_axi_awcache = AXI_CACHE_VALUE;
  assign o_axi_awprot = AXI_PROT_VALUE;

  // ======================================================================
  // WRITE DATA CHANNEL
  // ======================================================================
  write_entry_t w_head;
  logic w_order_empty;
  logic [7:0] w_beat_r;
  logic w_take;
  logic w_last;
  logic feed_empty;
  logic [AXI_DATA_W-1:0] feed_head;
  logic [$clog2(FEED_DEPTH+1)-1:0] feed_count;

  // Data of a burst starts after its address has been accepted
  dhk_dma_fifo #(
      .WIDTH($bits(write_entry_t)),
      .DEPTH(WRITES_MAX)
  ) u_write_order (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (aw_done),
      .i_push_data({aw_source_r, aw_len_r}),
      .i_pop      (w_take && w_last),
      .o_head     (w_head),
      .o_empty    (w_order_empty),
      .o_full     (w_order_full),
      .o_count    (w_order_count)
  );

  assign w_last = w_beat_r == w_head.len;
  assign w_take = o_axi_wvalid && i_axi_wready;

  always_comb begin
    o_axi_wvalid = 1'b0;
    o_axi_wdata  = feed_head;
    unique case (w_head.source)
      SOURCE_HOST: begin
        o_axi_wvalid = !w_order_empty;
        o_axi_wdata  = comp_data_r;
      end
      SOURCE_KEY: begin
        o_axi_wvalid = !w_order_empty;
        o_axi_wdata  = w_beat_r[0] ? i_key[255:128] : i_key[127:0];
      end
      default: begin
        o_axi_wvalid = !w_order_empty && !feed_empty;
      end
    endcase
    o_axi_wvalid = o_axi_wvalid && i_rst_n;
  end

  assign o_axi_wstrb = '1;
  assign o_axi_wlast = w_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_beat_r <= '0;
    end else if (w_take) begin
      w_beat_r <= w_last ? '0 : w_beat_r + 1'b1;
    end
  end

  // BUFFER FEED FOR WRITE BURSTS
  logic [BUFFER_ADDR_W-1:0] feed_addr_r;
  logic [BUFFER_ADDR_W:0] feed_limit_r;
  logic feed_pending_r;
  logic feed_read;
  logic [AXI_DATA_W-1:0] ram_rd_data;

  // The level counts the word in the RAM and ignores a pop in the same cycle, so that
  // WREADY stays off the RAM enable. Three entries hide the read latency at one beat a cycle.
  assign feed_read = {1'b0, feed_addr_r} < feed_limit_r
      && 32'(feed_count) + 32'(feed_pending_r) < FEED_DEPTH;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      feed_addr_r <= '0;
      feed_limit_r <= '0;
      feed_pending_r <= 1'b0;
    end else begin
      feed_pending_r <= feed_read;
      if (cmd_write) begin
        feed_addr_r  <= '0;
        feed_limit_r <= '0;
      end else begin
        feed_addr_r <= feed_addr_r + BUFFER_ADDR_W'(feed_read);
        if (write_burst_accept && aw_source == SOURCE_BUFFER) begin
          feed_limit_r <= feed_limit_r + (BUFFER_ADDR_W + 1)'(write_burst_len) + 1'b1;
        end
      end
    end
  end

  dhk_dma_fifo #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(FEED_DEPTH)
  ) u_feed (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (feed_pending_r),
      .i_push_data(ram_rd_data),
      .i_pop      (w_take && w_head.source == SOURCE_BUFFER),
      .o_head     (feed_head),
      .o_empty    (feed_empty),
      .o_full     (feed_full),
      .o_count    (feed_count)
  );

  // ======================================================================
  // WRITE RESPONSE CHANNEL
  // ======================================================================
  logic b_take;
  logic b_host;
  logic b_bad;
  logic comp_done_r;
  logic comp_error_r;

  dhk_dma_fifo #(
      .WIDTH(1),
      .DEPTH(WRITES_MAX)
  ) u_write_track (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (aw_done),
      .i_push_data(aw_source_r == SOURCE_HOST),
      .i_pop      (b_take),
      .o_head     (b_host),
      .o_empty    (b_track_empty),
      .o_full     (b_track_full),
      .o_count    (b_track_count)
  );

  assign o_axi_bready = i_rst_n;
  assign b_take = i_axi_bvalid && o_axi_bready;
  assign b_bad = i_axi_bresp != AXI_RESP_OKAY;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      comp_done_r  <= 1'b0;
      comp_error_r <= 1'b0;
    end else begin
      comp_done_r  <= b_take && b_host;
      comp_error_r <= b_take && b_host && b_bad;
    end
  end

  assign o_comp_done  = comp_done_r;
  assign o_comp_error = comp_error_r;

  // ======================================================================
  // CIPHERTEXT BUFFER
  // ======================================================================
  logic unpack_ram_en;
  logic unpack_ram_we;
  logic [BUFFER_ADDR_W-1:0] unpack_ram_addr;
  logic pack_ram_en;
  logic [BUFFER_ADDR_W-1:0] pack_ram_addr;
  logic [AXI_DATA_W-1:0] pack_ram_data;
  logic ram_en;
  logic ram_we;
  logic [BUFFER_ADDR_W-1:0] ram_addr;
  logic [AXI_DATA_W-1:0] ram_wr_data;

  // BUFFER WIPE
  // Words from secret_low_r up to secret_high_r may hold s-hat, H(ek) or z. Every LOAD
  // fills the buffer from word 0, and the words below secret_low_r were zeroed in order by
  // the streams. ABORT zeroes the rest once its bursts have drained, and reset zeroes the
  // whole buffer. The range is empty when secret_high_r is zero.
  logic wipe_active_r;
  logic wipe_flush_r;  // read back the last zeroed word
  logic wipe_settle_r;  // the RAM output register takes it
  logic wipe_pending_r;  // ABORT still owes its wipe
  logic [BUFFER_ADDR_W-1:0] wipe_addr_r;
  logic [BUFFER_ADDR_W-1:0] secret_low_r;
  logic [BUFFER_ADDR_W-1:0] secret_high_r;
  logic abort_drained;
  logic wipe_due;
  logic wipe_start;
  logic wipe_end;
  logic load_secret;
  logic scrub_next;

  assign load_secret = cmd_load && i_cmd.part inside {PART_DK_S, PART_DK_HZ};
  assign scrub_next = unpack_ram_we && unpack_ram_addr == secret_low_r && secret_high_r != 0;
  assign wipe_due = aborting_r && wipe_pending_r && abort_drained && !wipe_active_r;
  assign wipe_start = wipe_due && secret_high_r != 0;
  assign wipe_end = wipe_active_r && wipe_addr_r == secret_high_r - 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wipe_active_r <= 1'b1;
      wipe_flush_r <= 1'b0;
      wipe_settle_r <= 1'b0;
      wipe_pending_r <= 1'b0;
      wipe_addr_r <= '0;
      secret_low_r <= '0;
      secret_high_r <= BUFFER_ADDR_W'(BUFFER_WORDS);
    end else begin
      wipe_flush_r  <= wipe_end;
      wipe_settle_r <= wipe_flush_r;
      if (cmd_abort) begin
        wipe_pending_r <= 1'b1;
      end else if (wipe_due) begin
        wipe_pending_r <= 1'b0;
      end

      if (wipe_start) begin
        wipe_active_r <= 1'b1;
        wipe_addr_r   <= secret_low_r;
      end else if (wipe_end) begin
        wipe_active_r <= 1'b0;
      end else if (wipe_active_r) begin
        wipe_addr_r <= wipe_addr_r + 1'b1;
      end

      if (load_secret) begin
        secret_low_r <= '0;
        if (cmd_part_beats[BUFFER_ADDR_W-1:0] > secret_high_r) begin
          secret_high_r <= cmd_part_beats[BUFFER_ADDR_W-1:0];
        end
      end else if (wipe_end || (scrub_next && secret_low_r == secret_high_r - 1'b1)) begin
        secret_low_r  <= '0;
        secret_high_r <= '0;
      end else if (scrub_next) begin
        secret_low_r <= secret_low_r + 1'b1;
      end
    end
  end

  // Commands run one at a time and a wipe only runs alone, so at most one of these claims
  // the port in a cycle. The RAM output keeps its last read word, which may be s-hat from a
  // stream cut by reset, so a wipe ends with a read of a zeroed word. The unit stays busy
  // for one more cycle, so that its clock runs while the wrapper takes the zero word.
  always_comb begin
    ram_en = load_beat || feed_read || unpack_ram_en || pack_ram_en || wipe_active_r
        || wipe_flush_r;
    ram_we = load_beat || pack_ram_en || unpack_ram_we || wipe_active_r;
    ram_addr = '0;
    ram_wr_data = i_axi_rdata;
    if (load_beat) begin
      ram_addr = load_addr_r;
    end else if (feed_read) begin
      ram_addr = feed_addr_r;
    end else if (unpack_ram_en) begin
      ram_addr = unpack_ram_addr;
      ram_wr_data = '0;
    end else if (pack_ram_en) begin
      ram_addr = pack_ram_addr;
      ram_wr_data = pack_ram_data;
    end else if (wipe_active_r || wipe_flush_r) begin
      ram_addr = wipe_addr_r;
      ram_wr_data = '0;
    end
  end

  dhk_ram_1p #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(BUFFER_WORDS)
  ) u_buffer (
      .i_clk    (i_clk),
      .i_en     (ram_en),
      .i_we     (ram_we),
      .i_addr   (ram_addr),
      .i_wr_data(ram_wr_data),
      .o_rd_data(ram_rd_data)
  );

  // ======================================================================
  // STREAM AND PACK ENGINES
  // ======================================================================
  logic unpack_done;
  logic unpack_check_failed;
  logic unpack_busy;
  logic pack_done;
  logic pack_busy;

  dhk_dma_unpack u_unpack (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (cmd_stream),
      .i_format      (i_cmd.format),
      .i_width       (i_cmd.width),
      .i_first_word  (i_cmd.word),
      .i_count       (i_cmd.count),
      .i_cancel      (cmd_abort),
      .i_scrub       (buffer_secret_r),
      .o_ram_en      (unpack_ram_en),
      .o_ram_we      (unpack_ram_we),
      .o_ram_addr    (unpack_ram_addr),
      .i_ram_data    (ram_rd_data),
      .o_coef_valid  (o_coef_valid),
      .o_coef        (o_coef),
      .o_word_valid  (o_word_valid),
      .o_word        (o_word),
      .o_done        (unpack_done),
      .o_check_failed(unpack_check_failed),
      .o_busy        (unpack_busy)
  );

  dhk_dma_pack u_pack (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (cmd_pack),
      .i_format    (i_cmd.format),
      .i_width     (i_cmd.width),
      .i_first_word(i_cmd.word),
      .i_count     (i_cmd.count),
      .i_cancel    (cmd_abort),
      .i_coef_valid(i_coef_valid),
      .i_coef      (i_coef),
      .i_word_valid(i_word_valid),
      .i_word      (i_word),
      .o_ram_en    (pack_ram_en),
      .o_ram_addr  (pack_ram_addr),
      .o_ram_data  (pack_ram_data),
      .o_done      (pack_done),
      .o_busy      (pack_busy)
  );

  // ======================================================================
  // JOB COMMAND COMPLETION
  // ======================================================================
  logic job_read_end;
  logic job_write_issue;
  logic job_write_end;
  logic load_finish;
  logic write_finish;
  logic abort_finish;
  logic stream_finish;
  logic pack_finish;

  assign job_read_end = r_take && r_last && !read_head.host;
  assign job_write_issue = write_burst_accept;
  assign job_write_end = b_take && !b_host;
  assign read_failed = load_beat && r_bad;
  assign write_failed = job_write_end && b_bad;
  assign load_finish = job_op_r == DMA_LOAD && !read_burst_valid && job_reads_r == 0
      && !(ar_valid_r && !ar_host_r);
  assign write_finish = job_op_r inside {DMA_WRITE, DMA_STORE_K} && !write_burst_valid
      && job_writes_r == 0;
  assign abort_drained = !read_burst_valid && !write_burst_valid && job_reads_r == 0
      && job_writes_r == 0 && !(ar_valid_r && !ar_host_r) && !unpack_busy && !pack_busy
      && {1'b0, feed_addr_r} == feed_limit_r && !feed_pending_r && feed_empty;
  assign abort_finish = aborting_r && abort_drained
      && (wipe_pending_r ? !wipe_active_r && secret_high_r == 0 : wipe_end);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_active_r <= 1'b0;
      job_op_r <= DMA_LOAD;
      job_error_r <= 1'b0;
      aborting_r <= 1'b0;
      load_left_r <= '0;
      load_addr_r <= '0;
      job_reads_r <= '0;
      job_writes_r <= '0;
      done_r <= 1'b0;
      status_r <= ST_OK;
      buffer_secret_r <= 1'b0;
      job_stopped_r <= 1'b0;
      fault_r <= 1'b0;
    end else begin
      done_r <= 1'b0;
      fault_r <= i_cmd_valid && !cmd_take;
      job_reads_r <= job_reads_r + TRACK_W'(read_burst_accept) - TRACK_W'(job_read_end);
      job_writes_r <= job_writes_r + TRACK_W'(job_write_issue) - TRACK_W'(job_write_end)
          - TRACK_W'(aw_key_drop);

      if (key_cancel) begin
        job_stopped_r <= 1'b1;
      end

      if (load_beat) begin
        load_addr_r <= load_addr_r + 1'b1;
        load_left_r <= load_left_r - 1'b1;
        job_error_r <= job_error_r || r_bad;
      end

      if (job_write_end && b_bad) begin
        job_error_r <= 1'b1;
      end

      // The streams of s and of H(ek) and z erase what they read. Any other command that
      // reaches the buffer ends the flag, because a later job may stream words it packed.
      if (cmd_take && i_cmd.op != DMA_STREAM) begin
        buffer_secret_r <= load_secret;
      end

      if (cmd_abort) begin
        job_active_r <= 1'b1;
        aborting_r   <= 1'b1;
      end else if (cmd_take) begin
        job_active_r <= 1'b1;
        job_op_r <= i_cmd.op;
        job_error_r <= 1'b0;
        job_stopped_r <= key_cancel;
        load_left_r <= cmd_part_beats;
        load_addr_r <= '0;
      end else if (job_active_r) begin
        if (aborting_r) begin
          if (abort_finish) begin
            job_active_r <= 1'b0;
            aborting_r <= 1'b0;
            done_r <= 1'b1;
            status_r <= ST_OK;
          end
        end else if (job_op_r == DMA_LOAD && load_finish) begin
          job_active_r <= 1'b0;
          done_r <= 1'b1;
          status_r <= job_error_r ? ST_DMA_READ : ST_OK;
        end else if (write_finish) begin
          job_active_r <= 1'b0;
          done_r <= 1'b1;
          status_r <= job_error_r ? ST_DMA_WRITE : job_stopped_r ? ST_ABORTED : ST_OK;
        end else if (stream_finish) begin
          job_active_r <= 1'b0;
        end else if (pack_finish) begin
          job_active_r <= 1'b0;
        end
      end
    end
  end

  // Streams and packs report done straight from their engines, so their timing is that
  // of the engine
  assign stream_finish = job_active_r && !aborting_r && job_op_r == DMA_STREAM && unpack_done;
  assign pack_finish = job_active_r && !aborting_r && job_op_r == DMA_PACK && pack_done;
  assign o_done = done_r || stream_finish || pack_finish;
  assign o_status = stream_finish ? (unpack_check_failed ? ST_EK_MODULUS : ST_OK)
      : pack_finish ? ST_OK : status_r;
  assign o_busy = job_active_r || ar_valid_r || aw_valid_r || !read_empty || job_writes_r != 0
      || comp_busy_r || unpack_busy || pack_busy || wipe_active_r || wipe_flush_r || wipe_settle_r;
  assign o_fault = fault_r;
  assign cmd_blocked = job_active_r || wipe_active_r || wipe_flush_r;

  // IDs are constant and responses come back in order
  logic unused_ids;
  assign unused_ids = ^{i_axi_bid, i_axi_rid, read_full, feed_full, w_order_count, w_order_full,
                        b_track_full};

  // ======================================================================
  // ASSERTIONS
  // ======================================================================
`ifndef SYNTHESIS
  logic [AXI_ADDR_W+7:0] ar_payload;
  logic [AXI_ADDR_W+7:0] aw_payload;
  logic [  AXI_DATA_W:0] w_payload;

  assign ar_payload = {o_axi_araddr, o_axi_arlen};
  assign aw_payload = {o_axi_awaddr, o_axi_awlen};
  assign w_payload  = {o_axi_wdata, o_axi_wlast};

  logic ar_stalled;
  logic aw_stalled;
  logic w_stalled;
  logic [AXI_ADDR_W+7:0] ar_payload_r;
  logic [AXI_ADDR_W+7:0] aw_payload_r;
  logic [AXI_DATA_W:0] w_payload_r;

  always_ff @(posedge i_clk) begin
    ar_payload_r <= ar_payload;
    aw_payload_r <= aw_payload;
    w_payload_r  <= w_payload;
  end

  assign ar_stalled = o_axi_arvalid && !i_axi_arready;
  assign aw_stalled = o_axi_awvalid && !i_axi_awready;
  assign w_stalled  = o_axi_wvalid && !i_axi_wready;

  a_fault_after_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fault |-> $past(
      i_cmd_valid && i_cmd.op != DMA_ABORT && cmd_blocked
  ));

  a_drop_reported :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid && i_cmd.op != DMA_ABORT && cmd_blocked |=> o_fault);


  a_key_not_after_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid && aw_source_r == SOURCE_KEY && !aw_shown_r |-> !i_stop);


  a_feed_keeps_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_take && !w_last && w_head.source == SOURCE_BUFFER |=> !feed_empty);

  a_wipe_in_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wipe_active_r |-> 32'(wipe_addr_r) < BUFFER_WORDS && wipe_addr_r < secret_high_r);

  a_secret_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      secret_high_r == 0 ? secret_low_r == 0 : secret_low_r < secret_high_r);

  a_wipe_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wipe_start |-> 32'(secret_high_r - secret_low_r) <= DMA_WIPE_CYCLES);

  a_wipe_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wipe_active_r |-> !(job_active_r && !aborting_r) && abort_drained);

  a_reads_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(reads_tracked) <= AXI_READS_MAX);

  a_rlast_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_take |-> i_axi_rlast == r_last);

  a_read_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_axi_rvalid |-> !read_empty);

  a_load_in_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_beat |-> 32'(load_addr_r) < BUFFER_WORDS && load_left_r != 0);

  a_arvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ar_stalled |=> o_axi_arvalid && ar_payload == ar_payload_r);

  a_awvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      aw_stalled |=> o_axi_awvalid && aw_payload == aw_payload_r);

  a_wvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_stalled |=> o_axi_wvalid && w_payload == w_payload_r);

  logic [5:0] ram_users;
  assign ram_users = {
    load_beat, feed_read, unpack_ram_en, pack_ram_en, wipe_active_r, wipe_flush_r
  };

  a_ram_single_user :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(ram_users));

  a_ring_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ring_hold |-> !o_desc_req_ready && !o_comp_req_ready);

  a_b_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_axi_bvalid |-> !b_track_empty);

  // An ABORT in the first cycles of a stream cancels it before its first item
  logic [STREAM_LATENCY-1:0] stream_age_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || cmd_abort) begin
      stream_age_r <= '0;
    end else begin
      stream_age_r <= {stream_age_r[STREAM_LATENCY-2:0], cmd_stream};
    end
  end

  a_stream_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stream_age_r[STREAM_LATENCY-1] |-> o_coef_valid || o_word_valid);

  a_scrub_after_secret_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      unpack_ram_we |-> buffer_secret_r && job_op_r == DMA_STREAM);

  a_comp_one_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_comp_req_ready |-> !comp_busy_r);
`endif

endmodule
