// Two engines on one port timing, each with its own keys, ciphertexts and entropy.
module dhk_top_miter #(
    localparam int unsigned COPIES = 2
) (
    input logic i_rst_n,

    // SHARED PORT TIMING
    input logic i_axil_awvalid,
    input logic [11:0] i_axil_awaddr,
    input logic [2:0] i_axil_awprot,
    input logic i_axil_wvalid,
    input logic [31:0] i_axil_wdata,
    input logic [3:0] i_axil_wstrb,
    input logic i_axil_bready,
    input logic i_axil_arvalid,
    input logic [11:0] i_axil_araddr,
    input logic [2:0] i_axil_arprot,
    input logic i_axil_rready,
    input logic i_axi_awready,
    input logic i_axi_wready,
    input logic i_axi_bvalid,
    input logic [3:0] i_axi_bid,
    input logic [1:0] i_axi_bresp,
    input logic i_axi_arready,
    input logic i_axi_rvalid,
    input logic [3:0] i_axi_rid,
    input logic [1:0] i_axi_rresp,
    input logic i_axi_rlast,
    input logic i_es_valid,
    input logic i_es_error,
    input logic i_kb_ready,

    // DATA OF EACH COPY
    input logic [COPIES-1:0][127:0] i_axi_rdata,
    input logic [COPIES-1:0][ 31:0] i_es_data
);

  // CLOCK
  // The unit clock gates are latches, so the run uses multiclock and builds the engine clock
  // from the solver step. One engine cycle takes two steps.
  (* gclk *)logic step_clk;
  logic clk_r = 1'b0;

  always_ff @(posedge step_clk) begin
    clk_r <= !clk_r;
  end

  // PORTS OF BOTH COPIES
  logic [COPIES-1:0] axil_awready;
  logic [COPIES-1:0] axil_wready;
  logic [COPIES-1:0] axil_bvalid;
  logic [COPIES-1:0][1:0] axil_bresp;
  logic [COPIES-1:0] axil_arready;
  logic [COPIES-1:0] axil_rvalid;
  logic [COPIES-1:0][31:0] axil_rdata;
  logic [COPIES-1:0][1:0] axil_rresp;
  logic [COPIES-1:0] axi_awvalid;
  logic [COPIES-1:0][3:0] axi_awid;
  logic [COPIES-1:0][31:0] axi_awaddr;
  logic [COPIES-1:0][7:0] axi_awlen;
  logic [COPIES-1:0][2:0] axi_awsize;
  logic [COPIES-1:0][1:0] axi_awburst;
  logic [COPIES-1:0][3:0] axi_awcache;
  logic [COPIES-1:0][2:0] axi_awprot;
  logic [COPIES-1:0] axi_wvalid;
  logic [COPIES-1:0][127:0] axi_wdata;
  logic [COPIES-1:0][15:0] axi_wstrb;
  logic [COPIES-1:0] axi_wlast;
  logic [COPIES-1:0] axi_bready;
  logic [COPIES-1:0] axi_arvalid;
  logic [COPIES-1:0][3:0] axi_arid;
  logic [COPIES-1:0][31:0] axi_araddr;
  logic [COPIES-1:0][7:0] axi_arlen;
  logic [COPIES-1:0][2:0] axi_arsize;
  logic [COPIES-1:0][1:0] axi_arburst;
  logic [COPIES-1:0][3:0] axi_arcache;
  logic [COPIES-1:0][2:0] axi_arprot;
  logic [COPIES-1:0] axi_rready;
  logic [COPIES-1:0] es_ready;
  logic [COPIES-1:0] kb_valid;
  logic [COPIES-1:0][255:0] kb_share0;
  logic [COPIES-1:0][255:0] kb_share1;
  logic [COPIES-1:0][255:0] kb_share2;
  logic [COPIES-1:0][15:0] kb_tag;
  logic [COPIES-1:0] irq;

  for (genvar c = 0; c < COPIES; c++) begin : g_copy
    dhk_top u_top (
        .i_clk         (clk_r),
        .i_rst_n       (i_rst_n),
        .i_axil_awvalid(i_axil_awvalid),
        .i_axil_awaddr (i_axil_awaddr),
        .i_axil_awprot (i_axil_awprot),
        .i_axil_wvalid (i_axil_wvalid),
        .i_axil_wdata  (i_axil_wdata),
        .i_axil_wstrb  (i_axil_wstrb),
        .i_axil_bready (i_axil_bready),
        .i_axil_arvalid(i_axil_arvalid),
        .i_axil_araddr (i_axil_araddr),
        .i_axil_arprot (i_axil_arprot),
        .i_axil_rready (i_axil_rready),
        .i_axi_awready (i_axi_awready),
        .i_axi_wready  (i_axi_wready),
        .i_axi_bvalid  (i_axi_bvalid),
        .i_axi_bid     (i_axi_bid),
        .i_axi_bresp   (i_axi_bresp),
        .i_axi_arready (i_axi_arready),
        .i_axi_rvalid  (i_axi_rvalid),
        .i_axi_rid     (i_axi_rid),
        .i_axi_rresp   (i_axi_rresp),
        .i_axi_rlast   (i_axi_rlast),
        .i_es_valid    (i_es_valid),
        .i_es_error    (i_es_error),
        .i_kb_ready    (i_kb_ready),
        .i_axi_rdata   (i_axi_rdata[c]),
        .i_es_data     (i_es_data[c]),
        .o_axil_awready(axil_awready[c]),
        .o_axil_wready (axil_wready[c]),
        .o_axil_bvalid (axil_bvalid[c]),
        .o_axil_bresp  (axil_bresp[c]),
        .o_axil_arready(axil_arready[c]),
        .o_axil_rvalid (axil_rvalid[c]),
        .o_axil_rdata  (axil_rdata[c]),
        .o_axil_rresp  (axil_rresp[c]),
        .o_axi_awvalid (axi_awvalid[c]),
        .o_axi_awid    (axi_awid[c]),
        .o_axi_awaddr  (axi_awaddr[c]),
        .o_axi_awlen   (axi_awlen[c]),
        .o_axi_awsize  (axi_awsize[c]),
        .o_axi_awburst (axi_awburst[c]),
        .o_axi_awcache (axi_awcache[c]),
        .o_axi_awprot  (axi_awprot[c]),
        .o_axi_wvalid  (axi_wvalid[c]),
        .o_axi_wdata   (axi_wdata[c]),
        .o_axi_wstrb   (axi_wstrb[c]),
        .o_axi_wlast   (axi_wlast[c]),
        .o_axi_bready  (axi_bready[c]),
        .o_axi_arvalid (axi_arvalid[c]),
        .o_axi_arid    (axi_arid[c]),
        .o_axi_araddr  (axi_araddr[c]),
        .o_axi_arlen   (axi_arlen[c]),
        .o_axi_arsize  (axi_arsize[c]),
        .o_axi_arburst (axi_arburst[c]),
        .o_axi_arcache (axi_arcache[c]),
        .o_axi_arprot  (axi_arprot[c]),
        .o_axi_rready  (axi_rready[c]),
        .o_es_ready    (es_ready[c]),
        .o_kb_valid    (kb_valid[c]),
        .o_kb_share0   (kb_share0[c]),
        .o_kb_share1   (kb_share1[c]),
        .o_kb_share2   (kb_share2[c]),
        .o_kb_tag      (kb_tag[c]),
        .o_irq         (irq[c])
    );
  end

`ifdef FORMAL
  `define SAME(path) (g_copy[0].u_top.path == g_copy[1].u_top.path)

  logic started_r = 1'b0;

  always_ff @(posedge clk_r) begin
    started_r <= 1'b1;
  end

  // ENVIRONMENT
  // Descriptors are commands from software and reach both copies alike. Every other read beat
  // carries an ek, a dk or a ciphertext and is free in each copy.
  logic descriptor_beat;

  assign descriptor_beat = i_axi_rvalid && (g_copy[0].u_top.u_dma.read_head.host
      || g_copy[1].u_top.u_dma.read_head.host);

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (descriptor_beat) assume (i_axi_rdata[0] == i_axi_rdata[1]);
  end

  // Memory answers only requests that were issued. dhk_dma is clocked through the sweep, so a
  // response with nothing outstanding would reach its trackers there.
  always_comb begin
    if (i_rst_n && i_axi_bvalid) assume (!g_copy[0].u_top.u_dma.b_track_empty);
    if (i_rst_n && i_axi_rvalid) assume (!g_copy[0].u_top.u_dma.read_empty);
  end

  // The two public verdicts on key data, the ek modulus check and the H(ek) check of an
  // import, are results software is meant to see. Both keys give the same verdict.
  always_comb begin
    if (g_copy[0].u_top.u_dma.stream_finish || g_copy[1].u_top.u_dma.stream_finish) begin
      assume (`SAME(u_dma.unpack_check_failed));
    end
    assume (`SAME(hash_check_equal));
  end

  // ENGINE PORTS
  always_ff @(posedge clk_r) begin
    if (started_r) begin
      assert (axil_awready[0] == axil_awready[1]);
      assert (axil_wready[0] == axil_wready[1]);
      assert (axil_bvalid[0] == axil_bvalid[1]);
      assert (!axil_bvalid[0] || axil_bresp[0] == axil_bresp[1]);
      assert (axil_arready[0] == axil_arready[1]);
      assert (axil_rvalid[0] == axil_rvalid[1]);
      assert (!axil_rvalid[0] || axil_rdata[0] == axil_rdata[1]);
      assert (!axil_rvalid[0] || axil_rresp[0] == axil_rresp[1]);
      assert (axi_awvalid[0] == axi_awvalid[1]);
      assert (!axi_awvalid[0] || axi_awid[0] == axi_awid[1]);
      assert (!axi_awvalid[0] || axi_awaddr[0] == axi_awaddr[1]);
      assert (!axi_awvalid[0] || axi_awlen[0] == axi_awlen[1]);
      assert (!axi_awvalid[0] || axi_awsize[0] == axi_awsize[1]);
      assert (!axi_awvalid[0] || axi_awburst[0] == axi_awburst[1]);
      assert (!axi_awvalid[0] || axi_awcache[0] == axi_awcache[1]);
      assert (!axi_awvalid[0] || axi_awprot[0] == axi_awprot[1]);
      assert (axi_wvalid[0] == axi_wvalid[1]);
      assert (!axi_wvalid[0] || axi_wstrb[0] == axi_wstrb[1]);
      assert (!axi_wvalid[0] || axi_wlast[0] == axi_wlast[1]);
      assert (axi_bready[0] == axi_bready[1]);
      assert (axi_arvalid[0] == axi_arvalid[1]);
      assert (!axi_arvalid[0] || axi_arid[0] == axi_arid[1]);
      assert (!axi_arvalid[0] || axi_araddr[0] == axi_araddr[1]);
      assert (!axi_arvalid[0] || axi_arlen[0] == axi_arlen[1]);
      assert (!axi_arvalid[0] || axi_arsize[0] == axi_arsize[1]);
      assert (!axi_arvalid[0] || axi_arburst[0] == axi_arburst[1]);
      assert (!axi_arvalid[0] || axi_arcache[0] == axi_arcache[1]);
      assert (!axi_arvalid[0] || axi_arprot[0] == axi_arprot[1]);
      assert (axi_rready[0] == axi_rready[1]);
      assert (es_ready[0] == es_ready[1]);
      assert (kb_valid[0] == kb_valid[1]);
      assert (!kb_valid[0] || kb_tag[0] == kb_tag[1]);
      assert (irq[0] == irq[1]);
    end
  end

  // HANDSHAKES BETWEEN UNITS
  always_ff @(posedge clk_r) begin
    if (started_r) begin
      assert (`SAME(seq_clk_en));
      assert (`SAME(dma_clk_en));
      assert (`SAME(unit_en));
      assert (`SAME(desc_req_valid));
      assert (`SAME(desc_req_ready));
      assert (!g_copy[0].u_top.desc_req_valid || `SAME(desc_req_addr));
      assert (`SAME(desc_valid));
      assert (!g_copy[0].u_top.desc_valid || `SAME(desc));
      assert (!g_copy[0].u_top.desc_valid || `SAME(desc_error));
      assert (`SAME(comp_req_valid));
      assert (`SAME(comp_req_ready));
      assert (!g_copy[0].u_top.comp_req_valid || `SAME(comp_req_addr));
      assert (!g_copy[0].u_top.comp_req_valid || `SAME(comp_req_data));
      assert (`SAME(comp_done));
      assert (!g_copy[0].u_top.comp_done || `SAME(comp_error));
      assert (`SAME(job_valid));
      assert (`SAME(job_ready));
      assert (!g_copy[0].u_top.job_valid || `SAME(job));
      assert (`SAME(job_done));
      assert (!g_copy[0].u_top.job_done || `SAME(job_completion));
      assert (`SAME(ctrl_valid));
      assert (!g_copy[0].u_top.ctrl_valid || `SAME(ctrl_soft_reset));
      assert (!g_copy[0].u_top.ctrl_valid || `SAME(ctrl_zeroize));
      assert (`SAME(ctrl_done));
      assert (`SAME(sweep_busy));
      assert (`SAME(sweep_done));
      assert (`SAME(slot_info));
      assert (`SAME(keybus_timeout));
      assert (`SAME(u_host.keybus_lock_r));
      assert (`SAME(ring_hold));
      assert (`SAME(job_decaps));
      assert (`SAME(dma_cmd_valid));
      assert (!g_copy[0].u_top.dma_cmd_valid || `SAME(dma_cmd));
      assert (!g_copy[0].u_top.dma_cmd_valid || `SAME(dma_dest));
      assert (`SAME(poly_cmd_valid));
      assert (!g_copy[0].u_top.poly_cmd_valid || `SAME(poly_cmd));
      assert (`SAME(mk_cmd_valid));
      assert (!g_copy[0].u_top.mk_cmd_valid || `SAME(mk_cmd));
      assert (`SAME(xof_cmd_valid));
      assert (!g_copy[0].u_top.xof_cmd_valid || `SAME(xof_cmd));
      assert (`SAME(pams_cmd_valid));
      assert (!g_copy[0].u_top.pams_cmd_valid || `SAME(pams_cmd));
      assert (`SAME(pams_row));
      assert (`SAME(decode_cmd_valid));
      assert (!g_copy[0].u_top.decode_cmd_valid || `SAME(decode_cmd));
      assert (`SAME(decode_run));
      assert (`SAME(cbd_cmd_valid));
      assert (!g_copy[0].u_top.cbd_cmd_valid || `SAME(cbd_cmd));
      assert (`SAME(rng_cmd_valid));
      assert (!g_copy[0].u_top.rng_cmd_valid || `SAME(rng_cmd));
      assert (`SAME(ks_cmd_valid));
      assert (!g_copy[0].u_top.ks_cmd_valid || `SAME(ks_cmd));
      assert (`SAME(ks_abort));
      assert (!g_copy[0].u_top.ks_abort || `SAME(ks_abort_zeroize));
      assert (`SAME(dma_done));
      assert (!g_copy[0].u_top.dma_done || `SAME(dma_status));
      assert (`SAME(dma_busy));
      assert (`SAME(poly_busy));
      assert (`SAME(mk_busy));
      assert (`SAME(mk_done));
      assert (`SAME(xof_busy));
      assert (`SAME(xof_done));
      assert (`SAME(xof_limit));
      assert (`SAME(rng_busy));
      assert (`SAME(rng_done));
      assert (`SAME(rng_es_failure));
      assert (`SAME(rng_underflow));
      assert (`SAME(cbd_busy));
      assert (`SAME(cbd_done));
      assert (`SAME(ks_load_done));
      assert (`SAME(ks_key_done));
      assert (`SAME(ks_kb_timeout));
      assert (`SAME(ks_zeroize_busy));
      assert (`SAME(ks_sweep_done));
      assert (`SAME(ks_busy));
      assert (`SAME(hash_check_valid));
      assert (`SAME(rand_alloc));
      assert (`SAME(mk_rand_req));
      assert (`SAME(residue_valid));
      assert (`SAME(rng_seed_valid));
      assert (`SAME(dma_word_valid));
      assert (`SAME(dma_coef_valid));
      assert (`SAME(dma_poly_valid));
      assert (`SAME(dma_pams_valid));
      assert (`SAME(dma_ks_coef_valid));
      assert (`SAME(dma_ks_word_valid));
      assert (`SAME(dma_xof_word_valid));
      assert (`SAME(dma_mk_word_valid));
      assert (`SAME(ks_kb_valid));
      assert (`SAME(ks_coef_valid));
      assert (`SAME(fill_s_valid));
      assert (`SAME(fill_t_valid));
      assert (`SAME(ks_fill_word_valid));
      assert (`SAME(ks_fill_word_sh_valid));
      assert (`SAME(ks_load_word_valid));
      assert (`SAME(keygen_rho_valid));
      assert (`SAME(ks_in_word_valid));
      assert (`SAME(ks_s_valid));
      assert (`SAME(ks_z_valid));
      assert (`SAME(ks_t_valid));
      assert (`SAME(ks_word_valid));
      assert (`SAME(ks_key_valid));
      assert (`SAME(ks_key_mem_valid));
      assert (`SAME(ks_slot_valid));
      assert (`SAME(ks_slot_pset));
      assert (`SAME(ks_slot_policy));
      assert (`SAME(poly_out_valid));
      assert (`SAME(poly_pub_valid));
      assert (`SAME(mk_pub_req));
      assert (`SAME(mk_pub_valid));
      assert (`SAME(mk_lane_valid));
      assert (`SAME(mk_rho_valid));
      assert (`SAME(xof_word_valid));
      assert (`SAME(ks_rho_valid));
      assert (`SAME(xof_coef_valid));
      assert (`SAME(xof_hash_valid));
      assert (`SAME(cbd_coef_valid));
      assert (`SAME(message_bit_valid));
      assert (`SAME(decode_coef_valid));
      assert (`SAME(decode_bit_valid));
      assert (`SAME(message_valid));
      assert (`SAME(pams_coef_valid));
      assert (`SAME(pams_key_valid));
    end
  end

  // SEQUENCER STATE
  always_ff @(posedge clk_r) begin
    if (started_r) begin
      assert (`SAME(u_seq.mode_r));
      assert (`SAME(u_seq.job_r));
      assert (`SAME(u_seq.job_active_r));
      assert (`SAME(u_seq.failed_r));
      assert (`SAME(u_seq.status_r));
      assert (`SAME(u_seq.ctrl_r));
      assert (`SAME(u_seq.ctrl_seen_r));
      assert (`SAME(u_seq.ctrl_guard_r));
      assert (`SAME(u_seq.pc_r));
      assert (`SAME(u_seq.step_live_r));
      assert (`SAME(u_seq.step_first_r));
      assert (`SAME(u_seq.step_last_r));
      assert (`SAME(u_seq.wait_r));
      assert (`SAME(u_seq.count_r));
      assert (`SAME(u_seq.phase_r));
      assert (`SAME(u_seq.busy_r));
      assert (`SAME(u_seq.dma_pending_r));
      assert (`SAME(u_seq.ks_pending_r));
      assert (`SAME(u_seq.rng_pending_r));
      assert (`SAME(u_seq.dma_open_r));
      assert (`SAME(u_seq.ks_open_r));
      assert (`SAME(u_seq.rng_open_r));
      assert (`SAME(u_seq.drew_r));
      assert (`SAME(u_seq.xof_limit_r));
      assert (`SAME(u_seq.rng_es_failure_r));
      assert (`SAME(u_seq.rng_underflow_r));
      assert (`SAME(u_seq.sweep_done_r));
      assert (`SAME(u_seq.issue_r));
      assert (`SAME(u_seq.dma_cmd_r));
      assert (`SAME(u_seq.dma_dest_r));
      assert (`SAME(u_seq.poly_cmd_r));
      assert (`SAME(u_seq.mk_cmd_r));
      assert (`SAME(u_seq.xof_cmd_r));
      assert (`SAME(u_seq.ks_cmd_r));
      assert (`SAME(u_seq.rng_cmd_r));
      assert (`SAME(u_seq.cbd_cmd_r));
      assert (`SAME(u_seq.pams_cmd_r));
      assert (`SAME(u_seq.decode_cmd_r));
      assert (`SAME(u_seq.u_draw.on_r));
      assert (`SAME(u_seq.u_draw.left_r));
      assert (`SAME(u_seq.u_draw.draw_r));
      assert (`SAME(u_seq.u_draw.alternate_r));
      assert (`SAME(u_seq.u_draw.skip_r));
    end
  end

`undef SAME
`endif

endmodule
