// Two memory interfaces on one command and bus timing, each with its own read and job data.
`include "dhk_miter_rules.svh"

module dhk_dma_miter
  import dhk_pkg::*;
  import dhk_dma_pkg::*;
#(
    localparam int unsigned COPIES = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // SHARED TIMING
    input logic                      i_cmd_valid,
    input dma_cmd_t                  i_cmd,
    input logic                      i_ring_hold,
    input logic                      i_stop,
    input logic                      i_coef_valid,
    input logic                      i_word_valid,
    input logic                      i_desc_req_valid,
    input logic     [AXI_ADDR_W-1:0] i_desc_req_addr,
    input logic                      i_comp_req_valid,
    input logic     [AXI_ADDR_W-1:0] i_comp_req_addr,
    input logic                      i_axi_awready,
    input logic                      i_axi_wready,
    input logic                      i_axi_bvalid,
    input logic     [  AXI_ID_W-1:0] i_axi_bid,
    input logic     [           1:0] i_axi_bresp,
    input logic                      i_axi_arready,
    input logic                      i_axi_rvalid,
    input logic     [  AXI_ID_W-1:0] i_axi_rid,
    input logic     [           1:0] i_axi_rresp,
    input logic                      i_axi_rlast,

    // DATA OF EACH COPY
    input coef_t   [COPIES-1:0]                 i_coef,
    input word64_t [COPIES-1:0]                 i_word,
    input key_t    [COPIES-1:0]                 i_key,
    input comp_t   [COPIES-1:0]                 i_comp_req_data,
    input logic    [COPIES-1:0][AXI_DATA_W-1:0] i_axi_rdata,

    // HANDSHAKES OF BOTH COPIES
    output logic    [COPIES-1:0]      o_done,
    output status_e [COPIES-1:0]      o_status,
    output logic    [COPIES-1:0]      o_busy,
    output logic    [COPIES-1:0]      o_fault,
    output logic    [COPIES-1:0]      o_desc_req_ready,
    output logic    [COPIES-1:0]      o_desc_valid,
    output logic    [COPIES-1:0]      o_comp_req_ready,
    output logic    [COPIES-1:0]      o_comp_done,
    output logic    [COPIES-1:0]      o_axi_arvalid,
    output logic    [COPIES-1:0][7:0] o_axi_arlen,
    output logic    [COPIES-1:0]      o_axi_awvalid,
    output logic    [COPIES-1:0][7:0] o_axi_awlen,
    output logic    [COPIES-1:0]      o_axi_wvalid,
    output logic    [COPIES-1:0]      o_axi_wlast
);

  // OUTPUTS OF BOTH COPIES
  logic    [COPIES-1:0]                 done;
  status_e [COPIES-1:0]                 status;
  logic    [COPIES-1:0]                 busy;
  logic    [COPIES-1:0]                 fault;
  logic    [COPIES-1:0]                 word_valid;
  logic    [COPIES-1:0]                 coef_valid;
  logic    [COPIES-1:0]                 desc_req_ready;
  logic    [COPIES-1:0]                 desc_valid;
  logic    [COPIES-1:0]                 desc_error;
  logic    [COPIES-1:0]                 comp_req_ready;
  logic    [COPIES-1:0]                 comp_done;
  logic    [COPIES-1:0]                 comp_error;
  logic    [COPIES-1:0]                 axi_awvalid;
  logic    [COPIES-1:0][AXI_ADDR_W-1:0] axi_awaddr;
  logic    [COPIES-1:0][           7:0] axi_awlen;
  logic    [COPIES-1:0]                 axi_wvalid;
  logic    [COPIES-1:0]                 axi_wlast;
  logic    [COPIES-1:0]                 axi_bready;
  logic    [COPIES-1:0]                 axi_arvalid;
  logic    [COPIES-1:0][AXI_ADDR_W-1:0] axi_araddr;
  logic    [COPIES-1:0][           7:0] axi_arlen;
  logic    [COPIES-1:0]                 axi_rready;

  assign o_done = done;
  assign o_status = status;
  assign o_busy = busy;
  assign o_fault = fault;
  assign o_desc_req_ready = desc_req_ready;
  assign o_desc_valid = desc_valid;
  assign o_comp_req_ready = comp_req_ready;
  assign o_comp_done = comp_done;
  assign o_axi_arvalid = axi_arvalid;
  assign o_axi_arlen = axi_arlen;
  assign o_axi_awvalid = axi_awvalid;
  assign o_axi_awlen = axi_awlen;
  assign o_axi_wvalid = axi_wvalid;
  assign o_axi_wlast = axi_wlast;

  for (genvar c = 0; c < COPIES; c++) begin : g_copy
    word64_t word;
    coef_t coef;
    desc_t desc;
    logic [AXI_ID_W-1:0] awid;
    logic [2:0] awsize;
    logic [1:0] awburst;
    logic [3:0] awcache;
    logic [2:0] awprot;
    logic [AXI_DATA_W-1:0] wdata;
    logic [AXI_STRB_W-1:0] wstrb;
    logic [AXI_ID_W-1:0] arid;
    logic [2:0] arsize;
    logic [1:0] arburst;
    logic [3:0] arcache;
    logic [2:0] arprot;

    dhk_dma u_dma (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_cmd_valid     (i_cmd_valid),
        .i_cmd           (i_cmd),
        .o_done          (done[c]),
        .o_status        (status[c]),
        .o_busy          (busy[c]),
        .o_fault         (fault[c]),
        .i_ring_hold     (i_ring_hold),
        .i_stop          (i_stop),
        .o_word_valid    (word_valid[c]),
        .o_word          (word),
        .o_coef_valid    (coef_valid[c]),
        .o_coef          (coef),
        .i_coef_valid    (i_coef_valid),
        .i_coef          (i_coef[c]),
        .i_word_valid    (i_word_valid),
        .i_word          (i_word[c]),
        .i_key           (i_key[c]),
        .i_desc_req_valid(i_desc_req_valid),
        .o_desc_req_ready(desc_req_ready[c]),
        .i_desc_req_addr (i_desc_req_addr),
        .o_desc_valid    (desc_valid[c]),
        .o_desc          (desc),
        .o_desc_error    (desc_error[c]),
        .i_comp_req_valid(i_comp_req_valid),
        .o_comp_req_ready(comp_req_ready[c]),
        .i_comp_req_addr (i_comp_req_addr),
        .i_comp_req_data (i_comp_req_data[c]),
        .o_comp_done     (comp_done[c]),
        .o_comp_error    (comp_error[c]),
        .o_axi_awvalid   (axi_awvalid[c]),
        .i_axi_awready   (i_axi_awready),
        .o_axi_awid      (awid),
        .o_axi_awaddr    (axi_awaddr[c]),
        .o_axi_awlen     (axi_awlen[c]),
        .o_axi_awsize    (awsize),
        .o_axi_awburst   (awburst),
        .o_axi_awcache   (awcache),
        .o_axi_awprot    (awprot),
        .o_axi_wvalid    (axi_wvalid[c]),
        .i_axi_wready    (i_axi_wready),
        .o_axi_wdata     (wdata),
        .o_axi_wstrb     (wstrb),
        .o_axi_wlast     (axi_wlast[c]),
        .i_axi_bvalid    (i_axi_bvalid),
        .o_axi_bready    (axi_bready[c]),
        .i_axi_bid       (i_axi_bid),
        .i_axi_bresp     (i_axi_bresp),
        .o_axi_arvalid   (axi_arvalid[c]),
        .i_axi_arready   (i_axi_arready),
        .o_axi_arid      (arid),
        .o_axi_araddr    (axi_araddr[c]),
        .o_axi_arlen     (axi_arlen[c]),
        .o_axi_arsize    (arsize),
        .o_axi_arburst   (arburst),
        .o_axi_arcache   (arcache),
        .o_axi_arprot    (arprot),
        .i_axi_rvalid    (i_axi_rvalid),
        .o_axi_rready    (axi_rready[c]),
        .i_axi_rid       (i_axi_rid),
        .i_axi_rdata     (i_axi_rdata[c]),
        .i_axi_rresp     (i_axi_rresp),
        .i_axi_rlast     (i_axi_rlast)
    );
  end

  // EK MODULUS VERDICT
  logic stream_end;
  logic same_verdict;

  assign stream_end   = g_copy[0].u_dma.stream_finish || g_copy[1].u_dma.stream_finish;
  assign same_verdict = g_copy[0].u_dma.unpack_check_failed == g_copy[1].u_dma.unpack_check_failed;

  // CONTROL STATE OF BOTH COPIES
  // The modulus flag of the stream engine follows the data and is covered by the verdict
  // assumption instead.
  logic same_job;
  logic same_channels;
  logic same_tracks;
  logic same_engines;
  logic same_read_entries;
  logic same_order_entries;
  logic same_write_entries;

  // Tracking FIFO entries are compared while they are held, because their storage has no
  // reset.
  function automatic logic held(int index, int read_index, int count, int depth);
    return (index - read_index + depth) % depth < count;
  endfunction

  always_comb begin
    same_read_entries  = 1'b1;
    same_order_entries = 1'b1;
    same_write_entries = 1'b1;
    for (int i = 0; i < AXI_READS_MAX; i++) begin
      if (held(
              i,
              int'(g_copy[0].u_dma.u_read_track.read_index_r),
              int'(g_copy[0].u_dma.u_read_track.count_r),
              AXI_READS_MAX
          ) && g_copy[0].u_dma.u_read_track.data_r[i] !=
              g_copy[1].u_dma.u_read_track.data_r[i]) begin
        same_read_entries = 1'b0;
      end
    end
    for (int i = 0; i < WRITES_MAX; i++) begin
      if (held(
              i,
              int'(g_copy[0].u_dma.u_write_order.read_index_r),
              int'(g_copy[0].u_dma.u_write_order.count_r),
              WRITES_MAX
          ) && g_copy[0].u_dma.u_write_order.data_r[i] !=
              g_copy[1].u_dma.u_write_order.data_r[i]) begin
        same_order_entries = 1'b0;
      end
      if (held(
              i,
              int'(g_copy[0].u_dma.u_write_track.read_index_r),
              int'(g_copy[0].u_dma.u_write_track.count_r),
              WRITES_MAX
          ) && g_copy[0].u_dma.u_write_track.data_r[i] !=
              g_copy[1].u_dma.u_write_track.data_r[i]) begin
        same_write_entries = 1'b0;
      end
    end
  end

  assign same_job = g_copy[0].u_dma.job_active_r == g_copy[1].u_dma.job_active_r
      && g_copy[0].u_dma.job_op_r == g_copy[1].u_dma.job_op_r
      && g_copy[0].u_dma.job_error_r == g_copy[1].u_dma.job_error_r
      && g_copy[0].u_dma.aborting_r == g_copy[1].u_dma.aborting_r
      && g_copy[0].u_dma.load_left_r == g_copy[1].u_dma.load_left_r
      && g_copy[0].u_dma.load_addr_r == g_copy[1].u_dma.load_addr_r
      && g_copy[0].u_dma.job_reads_r == g_copy[1].u_dma.job_reads_r
      && g_copy[0].u_dma.job_writes_r == g_copy[1].u_dma.job_writes_r
      && g_copy[0].u_dma.done_r == g_copy[1].u_dma.done_r
      && g_copy[0].u_dma.status_r == g_copy[1].u_dma.status_r
      && g_copy[0].u_dma.buffer_secret_r == g_copy[1].u_dma.buffer_secret_r
      && g_copy[0].u_dma.job_stopped_r == g_copy[1].u_dma.job_stopped_r
      && g_copy[0].u_dma.fault_r == g_copy[1].u_dma.fault_r
      && g_copy[0].u_dma.wipe_active_r == g_copy[1].u_dma.wipe_active_r
      && g_copy[0].u_dma.wipe_flush_r == g_copy[1].u_dma.wipe_flush_r
      && g_copy[0].u_dma.wipe_settle_r == g_copy[1].u_dma.wipe_settle_r
      && g_copy[0].u_dma.wipe_pending_r == g_copy[1].u_dma.wipe_pending_r
      && g_copy[0].u_dma.wipe_addr_r == g_copy[1].u_dma.wipe_addr_r
      && g_copy[0].u_dma.secret_low_r == g_copy[1].u_dma.secret_low_r
      && g_copy[0].u_dma.secret_high_r == g_copy[1].u_dma.secret_high_r
      && g_copy[0].u_dma.u_read_burst.addr_r == g_copy[1].u_dma.u_read_burst.addr_r
      && g_copy[0].u_dma.u_read_burst.left_r == g_copy[1].u_dma.u_read_burst.left_r
      && g_copy[0].u_dma.u_write_burst.addr_r == g_copy[1].u_dma.u_write_burst.addr_r
      && g_copy[0].u_dma.u_write_burst.left_r == g_copy[1].u_dma.u_write_burst.left_r;

  assign same_channels = g_copy[0].u_dma.ar_valid_r == g_copy[1].u_dma.ar_valid_r
      && g_copy[0].u_dma.ar_addr_r == g_copy[1].u_dma.ar_addr_r
      && g_copy[0].u_dma.ar_len_r == g_copy[1].u_dma.ar_len_r
      && g_copy[0].u_dma.ar_host_r == g_copy[1].u_dma.ar_host_r
      && g_copy[0].u_dma.r_beat_r == g_copy[1].u_dma.r_beat_r
      && g_copy[0].u_dma.desc_bad_r == g_copy[1].u_dma.desc_bad_r
      && g_copy[0].u_dma.desc_valid_r == g_copy[1].u_dma.desc_valid_r
      && g_copy[0].u_dma.desc_error_r == g_copy[1].u_dma.desc_error_r
      && g_copy[0].u_dma.aw_valid_r == g_copy[1].u_dma.aw_valid_r
      && g_copy[0].u_dma.aw_addr_r == g_copy[1].u_dma.aw_addr_r
      && g_copy[0].u_dma.aw_len_r == g_copy[1].u_dma.aw_len_r
      && g_copy[0].u_dma.aw_source_r == g_copy[1].u_dma.aw_source_r
      && g_copy[0].u_dma.aw_shown_r == g_copy[1].u_dma.aw_shown_r
      && g_copy[0].u_dma.comp_busy_r == g_copy[1].u_dma.comp_busy_r
      && g_copy[0].u_dma.w_beat_r == g_copy[1].u_dma.w_beat_r
      && g_copy[0].u_dma.feed_addr_r == g_copy[1].u_dma.feed_addr_r
      && g_copy[0].u_dma.feed_limit_r == g_copy[1].u_dma.feed_limit_r
      && g_copy[0].u_dma.feed_pending_r == g_copy[1].u_dma.feed_pending_r
      && g_copy[0].u_dma.comp_done_r == g_copy[1].u_dma.comp_done_r
      && g_copy[0].u_dma.comp_error_r == g_copy[1].u_dma.comp_error_r;

  assign same_tracks = same_read_entries
      && g_copy[0].u_dma.u_read_track.read_index_r == g_copy[1].u_dma.u_read_track.read_index_r
      && g_copy[0].u_dma.u_read_track.write_index_r == g_copy[1].u_dma.u_read_track.write_index_r
      && g_copy[0].u_dma.u_read_track.count_r == g_copy[1].u_dma.u_read_track.count_r
      && same_order_entries
      && g_copy[0].u_dma.u_write_order.read_index_r == g_copy[1].u_dma.u_write_order.read_index_r
      && g_copy[0].u_dma.u_write_order.write_index_r == g_copy[1].u_dma.u_write_order.write_index_r
      && g_copy[0].u_dma.u_write_order.count_r == g_copy[1].u_dma.u_write_order.count_r
      && same_write_entries
      && g_copy[0].u_dma.u_write_track.read_index_r == g_copy[1].u_dma.u_write_track.read_index_r
      && g_copy[0].u_dma.u_write_track.write_index_r == g_copy[1].u_dma.u_write_track.write_index_r
      && g_copy[0].u_dma.u_write_track.count_r == g_copy[1].u_dma.u_write_track.count_r
      && g_copy[0].u_dma.u_feed.read_index_r == g_copy[1].u_dma.u_feed.read_index_r
      && g_copy[0].u_dma.u_feed.write_index_r == g_copy[1].u_dma.u_feed.write_index_r
      && g_copy[0].u_dma.u_feed.count_r == g_copy[1].u_dma.u_feed.count_r;

  assign same_engines = g_copy[0].u_dma.u_unpack.active_r == g_copy[1].u_dma.u_unpack.active_r
      && g_copy[0].u_dma.u_unpack.arrive_r == g_copy[1].u_dma.u_unpack.arrive_r
      && g_copy[0].u_dma.u_unpack.left_r == g_copy[1].u_dma.u_unpack.left_r
      && g_copy[0].u_dma.u_unpack.level_r == g_copy[1].u_dma.u_unpack.level_r
      && g_copy[0].u_dma.u_unpack.word_addr_r == g_copy[1].u_dma.u_unpack.word_addr_r
      && g_copy[0].u_dma.u_unpack.format_r == g_copy[1].u_dma.u_unpack.format_r
      && g_copy[0].u_dma.u_unpack.width_r == g_copy[1].u_dma.u_unpack.width_r
      && g_copy[0].u_dma.u_unpack.bits_r == g_copy[1].u_dma.u_unpack.bits_r
      && g_copy[0].u_dma.u_unpack.field_valid_r == g_copy[1].u_dma.u_unpack.field_valid_r
      && g_copy[0].u_dma.u_unpack.field_last_r == g_copy[1].u_dma.u_unpack.field_last_r
      && g_copy[0].u_dma.u_unpack.coef_valid_r == g_copy[1].u_dma.u_unpack.coef_valid_r
      && g_copy[0].u_dma.u_unpack.word_valid_r == g_copy[1].u_dma.u_unpack.word_valid_r
      && g_copy[0].u_dma.u_unpack.done_r == g_copy[1].u_dma.u_unpack.done_r
      && g_copy[0].u_dma.u_unpack.scrub_r == g_copy[1].u_dma.u_unpack.scrub_r
      && g_copy[0].u_dma.u_unpack.scrub_seen_r == g_copy[1].u_dma.u_unpack.scrub_seen_r
      && g_copy[0].u_dma.u_unpack.flush_r == g_copy[1].u_dma.u_unpack.flush_r
      && g_copy[0].u_dma.u_pack.active_r == g_copy[1].u_dma.u_pack.active_r
      && g_copy[0].u_dma.u_pack.format_r == g_copy[1].u_dma.u_pack.format_r
      && g_copy[0].u_dma.u_pack.width_r == g_copy[1].u_dma.u_pack.width_r
      && g_copy[0].u_dma.u_pack.bits_r == g_copy[1].u_dma.u_pack.bits_r
      && g_copy[0].u_dma.u_pack.accept_left_r == g_copy[1].u_dma.u_pack.accept_left_r
      && g_copy[0].u_dma.u_pack.append_left_r == g_copy[1].u_dma.u_pack.append_left_r
      && g_copy[0].u_dma.u_pack.s1_valid_r == g_copy[1].u_dma.u_pack.s1_valid_r
      && g_copy[0].u_dma.u_pack.s2_valid_r == g_copy[1].u_dma.u_pack.s2_valid_r
      && g_copy[0].u_dma.u_pack.level_r == g_copy[1].u_dma.u_pack.level_r
      && g_copy[0].u_dma.u_pack.word_addr_r == g_copy[1].u_dma.u_pack.word_addr_r
      && g_copy[0].u_dma.u_pack.done_r == g_copy[1].u_dma.u_pack.done_r;

  // FIFO BOOKKEEPING OF ONE COPY
  // Bounds that keep the held entries of the tracking FIFOs apart in the induction.
  logic tracks_sound;

  function automatic logic fifo_sound(int read_index, int write_index, int count, int depth);
    return count <= depth && read_index < depth && write_index == (read_index + count) % depth;
  endfunction

  assign tracks_sound = fifo_sound(
      int'(g_copy[0].u_dma.u_read_track.read_index_r),
      int'(g_copy[0].u_dma.u_read_track.write_index_r),
      int'(g_copy[0].u_dma.u_read_track.count_r),
      AXI_READS_MAX
  ) && fifo_sound(
      int'(g_copy[0].u_dma.u_write_track.read_index_r),
      int'(g_copy[0].u_dma.u_write_track.write_index_r),
      int'(g_copy[0].u_dma.u_write_track.count_r),
      WRITES_MAX
  ) && fifo_sound(
      int'(g_copy[0].u_dma.u_write_order.read_index_r),
      int'(g_copy[0].u_dma.u_write_order.write_index_r),
      int'(g_copy[0].u_dma.u_write_order.count_r),
      WRITES_MAX
  ) && fifo_sound(
      int'(g_copy[0].u_dma.u_feed.read_index_r),
      int'(g_copy[0].u_dma.u_feed.write_index_r),
      int'(g_copy[0].u_dma.u_feed.count_r),
      3
  ) && 32'(g_copy[0].u_dma.reads_tracked) + 32'(g_copy[0].u_dma.ar_valid_r) <= AXI_READS_MAX &&
      32'(g_copy[0].u_dma.b_track_count) + 32'(g_copy[0].u_dma.aw_valid_r) <= WRITES_MAX &&
      g_copy[0].u_dma.w_order_count <= g_copy[0].u_dma.b_track_count &&
      32'(g_copy[0].u_dma.u_feed.count_r) + 32'(g_copy[0].u_dma.feed_pending_r) <= 3;

  // PROPERTIES
`ifdef FORMAL
  // Memory answers only bursts that were issued, and a write only after its last beat. An
  // unasked beat would meet the tracking FIFO empty and read its storage, which has no reset.
  m_read_answered :
  assume property (@(posedge i_clk) !i_axi_rvalid || !g_copy[0].u_dma.read_empty);
  m_write_answered :
  assume property (@(posedge i_clk)
      !i_axi_bvalid || g_copy[0].u_dma.b_track_count > g_copy[0].u_dma.w_order_count);

  // EK_MODULUS is decided by the ek, which is public, and software is told the outcome.
  m_ek_modulus_public :
  assume property (@(posedge i_clk) !stream_end || same_verdict);
`else
  m_read_answered :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axi_rvalid |-> !g_copy[0].u_dma.read_empty);
  m_write_answered :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axi_bvalid |-> g_copy[0].u_dma.b_track_count > g_copy[0].u_dma.w_order_count);
  m_ek_modulus_public :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) stream_end |->
  (g_copy[0].u_dma.unpack_check_failed == g_copy[1].u_dma.unpack_check_failed)
  );
`endif

  logic p_stream_valid;
  logic p_desc;
  logic p_comp;
  logic p_aw;
  logic p_w;
  logic p_ar;

  assign p_stream_valid = word_valid[0] == word_valid[1] && coef_valid[0] == coef_valid[1];
  assign p_desc = desc_req_ready[0] == desc_req_ready[1] && desc_valid[0] == desc_valid[1]
      && desc_error[0] == desc_error[1];
  assign p_comp = comp_req_ready[0] == comp_req_ready[1] && comp_done[0] == comp_done[1]
      && comp_error[0] == comp_error[1];
  assign p_aw = axi_awvalid[0] == axi_awvalid[1]
      && (!axi_awvalid[0] || (axi_awaddr[0] == axi_awaddr[1] && axi_awlen[0] == axi_awlen[1]));
  assign p_w = axi_wvalid[0] == axi_wvalid[1] && (!axi_wvalid[0] || axi_wlast[0] == axi_wlast[1]);
  assign p_ar = axi_arvalid[0] == axi_arvalid[1]
      && (!axi_arvalid[0] || (axi_araddr[0] == axi_araddr[1] && axi_arlen[0] == axi_arlen[1]));

  `DHK_MITER_START

  `DHK_MITER_EQUAL(a_same_done, done[0] == done[1])
  `DHK_MITER_EQUAL(a_same_status, status[0] == status[1])
  `DHK_MITER_EQUAL(a_same_busy, busy[0] == busy[1])
  `DHK_MITER_EQUAL(a_same_fault, fault[0] == fault[1])
  `DHK_MITER_EQUAL(a_same_stream_valid, p_stream_valid)
  `DHK_MITER_EQUAL(a_same_desc, p_desc)
  `DHK_MITER_EQUAL(a_same_comp, p_comp)
  `DHK_MITER_EQUAL(a_same_aw, p_aw)
  `DHK_MITER_EQUAL(a_same_w, p_w)
  `DHK_MITER_EQUAL(a_same_b, axi_bready[0] == axi_bready[1])
  `DHK_MITER_EQUAL(a_same_ar, p_ar)
  `DHK_MITER_EQUAL(a_same_r, axi_rready[0] == axi_rready[1])
  `DHK_MITER_EQUAL(a_same_state, same_job && same_channels && same_tracks && same_engines)
  `DHK_MITER_EQUAL(a_tracks_sound, tracks_sound)

endmodule
