// Two sequencers on one job and event stream, for the equivalence proof.
`include "dhk_miter_rules.svh"

module dhk_seq_miter
  import dhk_pkg::*;
  import dhk_host_pkg::*;
  import dhk_seq_pkg::*;
(
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_job_valid,
    input job_t                    i_job,
    input logic                    i_ctrl_valid,
    input logic    [ZEROIZE_W-1:0] i_ctrl_zeroize,
    input logic                    i_dma_done,
    input status_e                 i_dma_status,
    input logic                    i_xof_limit,
    input logic                    i_rng_done,
    input logic                    i_rng_es_failure,
    input logic                    i_rng_underflow,
    input logic                    i_ks_load_done,
    input logic                    i_ks_key_done,
    input logic                    i_ks_kb_timeout,
    input logic                    i_hash_valid,
    input logic                    i_hash_equal,
    input logic                    i_ks_busy,
    input logic                    i_dma_busy,
    input logic                    i_unit_fault,
    input logic                    i_poly_busy,
    input logic                    i_pams_busy,
    input logic                    i_decode_busy,
    input logic                    i_mk_busy,
    input logic                    i_xof_busy,
    input logic                    i_cbd_busy,
    input logic                    i_mk_rand_req
);

  localparam int unsigned COPIES = 2;

  // OUTPUTS OF BOTH COPIES
  logic [COPIES-1:0] job_ready;
  logic [COPIES-1:0] job_done;
  seq_completion_t [COPIES-1:0] completion;
  logic [COPIES-1:0] ctrl_done;
  logic [COPIES-1:0] sweep_busy;
  logic [COPIES-1:0] sweep_done;
  logic [COPIES-1:0] fault;
  unit_mask_t [COPIES-1:0] unit_en;
  logic [COPIES-1:0] ring_hold;
  logic [COPIES-1:0] dma_valid;
  dhk_dma_pkg::dma_cmd_t [COPIES-1:0] dma_cmd;
  dma_dest_e [COPIES-1:0] dma_dest;
  logic [COPIES-1:0] poly_valid;
  dhk_poly_pkg::poly_cmd_t [COPIES-1:0] poly_cmd;
  logic [COPIES-1:0] mk_valid;
  dhk_mkeccak_pkg::mk_cmd_t [COPIES-1:0] mk_cmd;
  logic [COPIES-1:0] xof_valid;
  dhk_xof_pkg::xof_cmd_t [COPIES-1:0] xof_cmd;
  logic [COPIES-1:0] pams_valid;
  dhk_pams_pkg::pams_cmd_t [COPIES-1:0] pams_cmd;
  logic [COPIES-1:0] decode_valid;
  dhk_decode_pkg::decode_cmd_t [COPIES-1:0] decode_cmd;
  logic [COPIES-1:0] cbd_valid;
  dhk_cbd_pkg::cbd_cmd_t [COPIES-1:0] cbd_cmd;
  logic [COPIES-1:0] rng_valid;
  dhk_rng_pkg::rng_cmd_t [COPIES-1:0] rng_cmd;
  logic [COPIES-1:0] ks_valid;
  dhk_keyslot_pkg::ks_cmd_t [COPIES-1:0] ks_cmd;
  logic [COPIES-1:0] ks_abort;
  logic [COPIES-1:0][ZEROIZE_W-1:0] ks_abort_zeroize;
  logic [COPIES-1:0] ks_stop;
  rand_alloc_t [COPIES-1:0] rand_alloc;

  for (genvar c = 0; c < COPIES; c++) begin : g_copy
    dhk_seq u_seq (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_job_valid       (i_job_valid),
        .o_job_ready       (job_ready[c]),
        .i_job             (i_job),
        .o_job_done        (job_done[c]),
        .o_job_completion  (completion[c]),
        .i_ctrl_valid      (i_ctrl_valid),
        .i_ctrl_zeroize    (i_ctrl_zeroize),
        .o_ctrl_done       (ctrl_done[c]),
        .o_sweep_busy      (sweep_busy[c]),
        .o_sweep_done      (sweep_done[c]),
        .o_fault           (fault[c]),
        .o_unit_en         (unit_en[c]),
        .o_ring_hold       (ring_hold[c]),
        .o_dma_cmd_valid   (dma_valid[c]),
        .o_dma_cmd         (dma_cmd[c]),
        .o_dma_dest        (dma_dest[c]),
        .o_poly_cmd_valid  (poly_valid[c]),
        .o_poly_cmd        (poly_cmd[c]),
        .o_mk_cmd_valid    (mk_valid[c]),
        .o_mk_cmd          (mk_cmd[c]),
        .o_xof_cmd_valid   (xof_valid[c]),
        .o_xof_cmd         (xof_cmd[c]),
        .o_pams_cmd_valid  (pams_valid[c]),
        .o_pams_cmd        (pams_cmd[c]),
        .o_decode_cmd_valid(decode_valid[c]),
        .o_decode_cmd      (decode_cmd[c]),
        .o_cbd_cmd_valid   (cbd_valid[c]),
        .o_cbd_cmd         (cbd_cmd[c]),
        .o_rng_cmd_valid   (rng_valid[c]),
        .o_rng_cmd         (rng_cmd[c]),
        .o_ks_cmd_valid    (ks_valid[c]),
        .o_ks_cmd          (ks_cmd[c]),
        .o_ks_abort        (ks_abort[c]),
        .o_ks_abort_zeroize(ks_abort_zeroize[c]),
        .o_ks_stop         (ks_stop[c]),
        .i_dma_done        (i_dma_done),
        .i_dma_status      (i_dma_status),
        .i_xof_limit       (i_xof_limit),
        .i_rng_done        (i_rng_done),
        .i_rng_es_failure  (i_rng_es_failure),
        .i_rng_underflow   (i_rng_underflow),
        .i_ks_load_done    (i_ks_load_done),
        .i_ks_key_done     (i_ks_key_done),
        .i_ks_kb_timeout   (i_ks_kb_timeout),
        .i_hash_valid      (i_hash_valid),
        .i_hash_equal      (i_hash_equal),
        .i_ks_busy         (i_ks_busy),
        .i_dma_busy        (i_dma_busy),
        .i_unit_fault      (i_unit_fault),
        .i_poly_busy       (i_poly_busy),
        .i_pams_busy       (i_pams_busy),
        .i_decode_busy     (i_decode_busy),
        .i_mk_busy         (i_mk_busy),
        .i_xof_busy        (i_xof_busy),
        .i_cbd_busy        (i_cbd_busy),
        .i_mk_rand_req     (i_mk_rand_req),
        .o_rand_alloc      (rand_alloc[c])
    );
  end

  // PROPERTIES
`ifdef FORMAL
  `DHK_MITER_START

  always_ff @(posedge i_clk) begin
    if (started_r) begin
      assert (job_ready[0] == job_ready[1]);
      assert (job_done[0] == job_done[1]);
      assert (completion[0] == completion[1]);
      assert (ctrl_done[0] == ctrl_done[1]);
      assert (sweep_busy[0] == sweep_busy[1]);
      assert (sweep_done[0] == sweep_done[1]);
      assert (fault[0] == fault[1]);
      assert (unit_en[0] == unit_en[1]);
      assert (ring_hold[0] == ring_hold[1]);
      assert (dma_valid[0] == dma_valid[1] && dma_cmd[0] == dma_cmd[1]);
      assert (dma_dest[0] == dma_dest[1]);
      assert (poly_valid[0] == poly_valid[1] && poly_cmd[0] == poly_cmd[1]);
      assert (mk_valid[0] == mk_valid[1] && mk_cmd[0] == mk_cmd[1]);
      assert (xof_valid[0] == xof_valid[1] && xof_cmd[0] == xof_cmd[1]);
      assert (rng_valid[0] == rng_valid[1] && rng_cmd[0] == rng_cmd[1]);
      assert (pams_valid[0] == pams_valid[1] && pams_cmd[0] == pams_cmd[1]);
      assert (decode_valid[0] == decode_valid[1] && decode_cmd[0] == decode_cmd[1]);
      assert (cbd_valid[0] == cbd_valid[1] && cbd_cmd[0] == cbd_cmd[1]);
      assert (ks_valid[0] == ks_valid[1] && ks_cmd[0] == ks_cmd[1]);
      assert (ks_abort[0] == ks_abort[1] && ks_abort_zeroize[0] == ks_abort_zeroize[1]);
      assert (ks_stop[0] == ks_stop[1]);
      assert (rand_alloc[0] == rand_alloc[1]);
    end
  end

  // STATE OF BOTH COPIES
  // Every register of dhk_seq and dhk_seq_draw is compared, which makes the property
  // inductive, so k-induction proves it for every depth.
  always_ff @(posedge i_clk) begin
    if (started_r) begin
      assert (g_copy[0].u_seq.mode_r == g_copy[1].u_seq.mode_r);
      assert (g_copy[0].u_seq.job_r == g_copy[1].u_seq.job_r);
      assert (g_copy[0].u_seq.job_active_r == g_copy[1].u_seq.job_active_r);
      assert (g_copy[0].u_seq.failed_r == g_copy[1].u_seq.failed_r);
      assert (g_copy[0].u_seq.status_r == g_copy[1].u_seq.status_r);
      assert (g_copy[0].u_seq.ctrl_r == g_copy[1].u_seq.ctrl_r);
      assert (g_copy[0].u_seq.ctrl_seen_r == g_copy[1].u_seq.ctrl_seen_r);
      assert (g_copy[0].u_seq.ctrl_guard_r == g_copy[1].u_seq.ctrl_guard_r);
      assert (g_copy[0].u_seq.pc_r == g_copy[1].u_seq.pc_r);
      assert (g_copy[0].u_seq.step_live_r == g_copy[1].u_seq.step_live_r);
      assert (g_copy[0].u_seq.step_first_r == g_copy[1].u_seq.step_first_r);
      assert (g_copy[0].u_seq.step_last_r == g_copy[1].u_seq.step_last_r);
      assert (g_copy[0].u_seq.wait_r == g_copy[1].u_seq.wait_r);
      assert (g_copy[0].u_seq.count_r == g_copy[1].u_seq.count_r);
      assert (g_copy[0].u_seq.phase_r == g_copy[1].u_seq.phase_r);
      assert (g_copy[0].u_seq.busy_r == g_copy[1].u_seq.busy_r);
      assert (g_copy[0].u_seq.dma_pending_r == g_copy[1].u_seq.dma_pending_r);
      assert (g_copy[0].u_seq.ks_pending_r == g_copy[1].u_seq.ks_pending_r);
      assert (g_copy[0].u_seq.rng_pending_r == g_copy[1].u_seq.rng_pending_r);
      assert (g_copy[0].u_seq.dma_open_r == g_copy[1].u_seq.dma_open_r);
      assert (g_copy[0].u_seq.ks_open_r == g_copy[1].u_seq.ks_open_r);
      assert (g_copy[0].u_seq.rng_open_r == g_copy[1].u_seq.rng_open_r);
      assert (g_copy[0].u_seq.drew_r == g_copy[1].u_seq.drew_r);
      assert (g_copy[0].u_seq.xof_limit_r == g_copy[1].u_seq.xof_limit_r);
      assert (g_copy[0].u_seq.rng_es_failure_r == g_copy[1].u_seq.rng_es_failure_r);
      assert (g_copy[0].u_seq.rng_underflow_r == g_copy[1].u_seq.rng_underflow_r);
      assert (g_copy[0].u_seq.unit_fault_r == g_copy[1].u_seq.unit_fault_r);
      assert (g_copy[0].u_seq.fault_r == g_copy[1].u_seq.fault_r);
      assert (g_copy[0].u_seq.job_fault_r == g_copy[1].u_seq.job_fault_r);
      assert (g_copy[0].u_seq.check_end_r == g_copy[1].u_seq.check_end_r);
      assert (g_copy[0].u_seq.window_end_r == g_copy[1].u_seq.window_end_r);
      assert (g_copy[0].u_seq.check_issue_r == g_copy[1].u_seq.check_issue_r);
      assert (g_copy[0].u_seq.sweep_done_r == g_copy[1].u_seq.sweep_done_r);
      assert (g_copy[0].u_seq.issue_r == g_copy[1].u_seq.issue_r);
      assert (g_copy[0].u_seq.dma_cmd_r == g_copy[1].u_seq.dma_cmd_r);
      assert (g_copy[0].u_seq.dma_dest_r == g_copy[1].u_seq.dma_dest_r);
      assert (g_copy[0].u_seq.poly_cmd_r == g_copy[1].u_seq.poly_cmd_r);
      assert (g_copy[0].u_seq.mk_cmd_r == g_copy[1].u_seq.mk_cmd_r);
      assert (g_copy[0].u_seq.xof_cmd_r == g_copy[1].u_seq.xof_cmd_r);
      assert (g_copy[0].u_seq.ks_cmd_r == g_copy[1].u_seq.ks_cmd_r);
      assert (g_copy[0].u_seq.rng_cmd_r == g_copy[1].u_seq.rng_cmd_r);
      assert (g_copy[0].u_seq.cbd_cmd_r == g_copy[1].u_seq.cbd_cmd_r);
      assert (g_copy[0].u_seq.pams_cmd_r == g_copy[1].u_seq.pams_cmd_r);
      assert (g_copy[0].u_seq.decode_cmd_r == g_copy[1].u_seq.decode_cmd_r);
      assert (g_copy[0].u_seq.u_draw.on_r == g_copy[1].u_seq.u_draw.on_r);
      assert (g_copy[0].u_seq.u_draw.left_r == g_copy[1].u_seq.u_draw.left_r);
      assert (g_copy[0].u_seq.u_draw.draw_r == g_copy[1].u_seq.u_draw.draw_r);
      assert (g_copy[0].u_seq.u_draw.alternate_r == g_copy[1].u_seq.u_draw.alternate_r);
      assert (g_copy[0].u_seq.u_draw.skip_r == g_copy[1].u_seq.u_draw.skip_r);
    end
  end
`endif

endmodule
