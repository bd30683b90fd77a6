// Cover points of whole jobs: records by opcode, set and status, and aborts by phase.
module dhk_cover_top
  import dhk_pkg::*;
  import dhk_seq_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_comp_valid,
    input logic        i_comp_ready,
    input logic [ 3:0] i_comp_opcode,
    input logic [ 7:0] i_comp_status,
    input logic [ 1:0] i_comp_pset,    // set of the job whose record is written
    input logic        i_job_valid,
    input logic        i_job_ready,
    input logic [ 3:0] i_job_opcode,
    input logic        i_job_policy,
    input logic [31:0] i_job_key_addr,
    input logic        i_job_done,
    input logic        i_ctrl_valid,
    input logic        i_ctrl_soft_reset,
    input logic [ 1:0] i_phase,
    input logic        i_aw_done,
    input logic [31:0] i_aw_addr,
    input logic        i_kb_valid,
    input logic        i_kb_offer       // offer inside dhk_keyslot
);

  // RECORD FIELDS
  logic record;
  opcode_e opcode;
  status_e status;
  pset_e pset;

  assign record = i_rst_n && i_comp_valid && i_comp_ready;
  assign opcode = opcode_e'(i_comp_opcode);
  assign status = status_e'(i_comp_status);
  assign pset = pset_e'(i_comp_pset);

  // RUNNING JOB
  logic running;
  logic [3:0] job_opcode;
  logic job_policy;
  logic [31:0] key_addr;
  logic k_burst;  // the K write of the job has been sent
  logic offered;  // the key bus has offered K for the job
  logic ctrl_q;
  logic abort;
  logic soft_reset;
  logic memory_k;
  logic keybus_k;
  phase_e phase;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running <= 1'b0;
      job_opcode <= '0;
      job_policy <= 1'b0;
      key_addr <= '0;
      k_burst <= 1'b0;
      offered <= 1'b0;
      ctrl_q <= 1'b0;
    end else begin
      if (i_job_valid && i_job_ready) begin
        running <= 1'b1;
        job_opcode <= i_job_opcode;
        job_policy <= i_job_policy;
        key_addr <= i_job_key_addr;
        k_burst <= 1'b0;
        offered <= 1'b0;
      end else if (i_job_done) begin
        running <= 1'b0;
      end
      if (running && i_aw_done && i_aw_addr == key_addr) k_burst <= 1'b1;
      if (running && i_kb_valid) offered <= 1'b1;
      ctrl_q <= i_ctrl_valid;
    end
  end

  assign abort = i_rst_n && i_ctrl_valid && !ctrl_q && !i_ctrl_soft_reset;
  assign soft_reset = i_rst_n && i_ctrl_valid && !ctrl_q && i_ctrl_soft_reset;
  assign memory_k = job_opcode inside {OP_ENCAPS, OP_DECAPS} && job_policy == POLICY_MEMORY;
  assign keybus_k = job_opcode inside {OP_ENCAPS, OP_DECAPS} && job_policy == POLICY_KEYBUS;
  assign phase = phase_e'(i_phase);

  // COVER POINTS, RECORDS
  // A completed job of every program at every set, then every status each opcode can report
  c_keygen_512_ok : cover property (@(posedge i_clk) record && opcode == OP_KEYGEN && pset == PSET_512 && status == ST_OK);
  c_keygen_768_ok : cover property (@(posedge i_clk) record && opcode == OP_KEYGEN && pset == PSET_768 && status == ST_OK);
  c_keygen_1024_ok : cover property (@(posedge i_clk) record && opcode == OP_KEYGEN && pset == PSET_1024 && status == ST_OK);
  c_import_512_ok : cover property (@(posedge i_clk) record && opcode == OP_IMPORT && pset == PSET_512 && status == ST_OK);
  c_import_768_ok : cover property (@(posedge i_clk) record && opcode == OP_IMPORT && pset == PSET_768 && status == ST_OK);
  c_import_1024_ok : cover property (@(posedge i_clk) record && opcode == OP_IMPORT && pset == PSET_1024 && status == ST_OK);
  c_encaps_512_ok : cover property (@(posedge i_clk) record && opcode == OP_ENCAPS && pset == PSET_512 && status == ST_OK);
  c_encaps_768_ok : cover property (@(posedge i_clk) record && opcode == OP_ENCAPS && pset == PSET_768 && status == ST_OK);
  c_encaps_1024_ok : cover property (@(posedge i_clk) record && opcode == OP_ENCAPS && pset == PSET_1024 && status == ST_OK);
  c_decaps_512_ok : cover property (@(posedge i_clk) record && opcode == OP_DECAPS && pset == PSET_512 && status == ST_OK);
  c_decaps_768_ok : cover property (@(posedge i_clk) record && opcode == OP_DECAPS && pset == PSET_768 && status == ST_OK);
  c_decaps_1024_ok : cover property (@(posedge i_clk) record && opcode == OP_DECAPS && pset == PSET_1024 && status == ST_OK);

  c_keygen_aborted : cover property (@(posedge i_clk) record && opcode == OP_KEYGEN && status == ST_ABORTED);
  c_keygen_bad_descriptor : cover property (@(posedge i_clk) record && opcode == OP_KEYGEN && status == ST_BAD_DESCRIPTOR);
  c_keygen_dma_write : cover property (@(posedge i_clk) record && opcode == OP_KEYGEN && status == ST_DMA_WRITE);
  c_keygen_es_failure : cover property (@(posedge i_clk) record && opcode == OP_KEYGEN && status == ST_ES_FAILURE);
  c_import_aborted : cover property (@(posedge i_clk) record && opcode == OP_IMPORT && status == ST_ABORTED);
  c_import_bad_descriptor : cover property (@(posedge i_clk) record && opcode == OP_IMPORT && status == ST_BAD_DESCRIPTOR);
  c_import_dma_read : cover property (@(posedge i_clk) record && opcode == OP_IMPORT && status == ST_DMA_READ);
  c_import_ek_modulus : cover property (@(posedge i_clk) record && opcode == OP_IMPORT && status == ST_EK_MODULUS);
  c_import_hash_mismatch : cover property (@(posedge i_clk) record && opcode == OP_IMPORT && status == ST_HASH_MISMATCH);
  c_import_es_failure : cover property (@(posedge i_clk) record && opcode == OP_IMPORT && status == ST_ES_FAILURE);
  c_encaps_aborted : cover property (@(posedge i_clk) record && opcode == OP_ENCAPS && status == ST_ABORTED);
  c_encaps_bad_descriptor : cover property (@(posedge i_clk) record && opcode == OP_ENCAPS && status == ST_BAD_DESCRIPTOR);
  c_encaps_dma_read : cover property (@(posedge i_clk) record && opcode == OP_ENCAPS && status == ST_DMA_READ);
  c_encaps_dma_write : cover property (@(posedge i_clk) record && opcode == OP_ENCAPS && status == ST_DMA_WRITE);
  c_encaps_ek_modulus : cover property (@(posedge i_clk) record && opcode == OP_ENCAPS && status == ST_EK_MODULUS);
  c_encaps_keybus_timeout : cover property (@(posedge i_clk) record && opcode == OP_ENCAPS && status == ST_KEYBUS_TIMEOUT);
  c_encaps_es_failure : cover property (@(posedge i_clk) record && opcode == OP_ENCAPS && status == ST_ES_FAILURE);
  c_decaps_aborted : cover property (@(posedge i_clk) record && opcode == OP_DECAPS && status == ST_ABORTED);
  c_decaps_bad_descriptor : cover property (@(posedge i_clk) record && opcode == OP_DECAPS && status == ST_BAD_DESCRIPTOR);
  c_decaps_slot_empty : cover property (@(posedge i_clk) record && opcode == OP_DECAPS && status == ST_SLOT_EMPTY);
  c_decaps_dma_read : cover property (@(posedge i_clk) record && opcode == OP_DECAPS && status == ST_DMA_READ);
  c_decaps_dma_write : cover property (@(posedge i_clk) record && opcode == OP_DECAPS && status == ST_DMA_WRITE);
  c_decaps_keybus_timeout : cover property (@(posedge i_clk) record && opcode == OP_DECAPS && status == ST_KEYBUS_TIMEOUT);
  c_decaps_es_failure : cover property (@(posedge i_clk) record && opcode == OP_DECAPS && status == ST_ES_FAILURE);
  c_zeroize_ok : cover property (@(posedge i_clk) record && opcode == OP_ZEROIZE && status == ST_OK);
  c_zeroize_aborted : cover property (@(posedge i_clk) record && opcode == OP_ZEROIZE && status == ST_ABORTED);
  c_zeroize_bad_descriptor : cover property (@(posedge i_clk) record && opcode == OP_ZEROIZE && status == ST_BAD_DESCRIPTOR);

  // COVER POINTS, ABORT AND SOFT RESET
  c_abort_load : cover property (@(posedge i_clk) abort && running && phase == PHASE_LOAD);
  c_abort_compute : cover property (@(posedge i_clk) abort && running && phase == PHASE_COMPUTE);
  c_abort_output : cover property (@(posedge i_clk) abort && running && phase == PHASE_OUTPUT);
  c_abort_k_burst : cover property (@(posedge i_clk) abort && running && memory_k && k_burst);
  c_abort_no_k_burst :
  cover property (@(posedge i_clk) abort && running && phase == PHASE_OUTPUT && memory_k && !k_burst);
  c_abort_offer : cover property (@(posedge i_clk) abort && running && keybus_k && i_kb_offer);
  c_abort_no_offer :
  cover property (@(posedge i_clk) abort && running && phase == PHASE_OUTPUT && keybus_k && !offered);
  c_soft_reset_load : cover property (@(posedge i_clk) soft_reset && running && phase == PHASE_LOAD);
  c_soft_reset_compute : cover property (@(posedge i_clk) soft_reset && running && phase == PHASE_COMPUTE);
  c_soft_reset_output : cover property (@(posedge i_clk) soft_reset && running && phase == PHASE_OUTPUT);
  c_soft_reset_k_burst : cover property (@(posedge i_clk) soft_reset && running && memory_k && k_burst);
  c_soft_reset_no_k_burst :
  cover property (@(posedge i_clk) soft_reset && running && phase == PHASE_OUTPUT && memory_k && !k_burst);
  c_soft_reset_offer : cover property (@(posedge i_clk) soft_reset && running && keybus_k && i_kb_offer);
  c_soft_reset_no_offer :
  cover property (@(posedge i_clk) soft_reset && running && phase == PHASE_OUTPUT && keybus_k && !offered);

endmodule

bind dhk_top dhk_cover_top u_cover_top (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_comp_valid     (comp_req_valid),
    .i_comp_ready     (comp_req_ready),
    .i_comp_opcode    (comp_req_data.opcode),
    .i_comp_status    (comp_req_data.status),
    .i_comp_pset      (u_host.queue_job_r[u_host.retire_index].pset),
    .i_job_valid      (job_valid),
    .i_job_ready      (job_ready),
    .i_job_opcode     (job.opcode),
    .i_job_policy     (job.policy),
    .i_job_key_addr   (job.key_addr),
    .i_job_done       (job_done),
    .i_ctrl_valid     (ctrl_valid),
    .i_ctrl_soft_reset(ctrl_soft_reset),
    .i_phase          (u_seq.phase_r),
    .i_aw_done        (o_axi_awvalid && i_axi_awready),
    .i_aw_addr        (o_axi_awaddr),
    .i_kb_valid       (o_kb_valid),
    .i_kb_offer       (ks_kb_valid)
);
