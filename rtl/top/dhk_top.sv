// Top level of the engine: the eleven units, their clock gates and the stream glue between them.
module dhk_top
  import dhk_pkg::*;
  import dhk_host_pkg::*;
  import dhk_dma_pkg::*;
  import dhk_poly_pkg::*;
  import dhk_mkeccak_pkg::*;
  import dhk_xof_pkg::*;
  import dhk_keyslot_pkg::*;
  import dhk_rng_pkg::*;
  import dhk_cbd_pkg::*;
  import dhk_seq_pkg::*;
  import dhk_lane_pkg::*;
  import dhk_pams_pkg::*;
  import dhk_decode_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-LITE SUBORDINATE
    input  logic        i_axil_awvalid,
    output logic        o_axil_awready,
    input  logic [11:0] i_axil_awaddr,
    input  logic [ 2:0] i_axil_awprot,
    input  logic        i_axil_wvalid,
    output logic        o_axil_wready,
    input  logic [31:0] i_axil_wdata,
    input  logic [ 3:0] i_axil_wstrb,
    output logic        o_axil_bvalid,
    input  logic        i_axil_bready,
    output logic [ 1:0] o_axil_bresp,
    input  logic        i_axil_arvalid,
    output logic        o_axil_arready,
    input  logic [11:0] i_axil_araddr,
    input  logic [ 2:0] i_axil_arprot,
    output logic        o_axil_rvalid,
    input  logic        i_axil_rready,
    output logic [31:0] o_axil_rdata,
    output logic [ 1:0] o_axil_rresp,

    // AXI4 MANAGER
    output logic         o_axi_awvalid,
    input  logic         i_axi_awready,
    output logic [  3:0] o_axi_awid,
    output logic [ 31:0] o_axi_awaddr,
    output logic [  7:0] o_axi_awlen,
    output logic [  2:0] o_axi_awsize,
    output logic [  1:0] o_axi_awburst,
    output logic [  3:0] o_axi_awcache,
    output logic [  2:0] o_axi_awprot,
    output logic         o_axi_wvalid,
    input  logic         i_axi_wready,
    output logic [127:0] o_axi_wdata,
    output logic [ 15:0] o_axi_wstrb,
    output logic         o_axi_wlast,
    input  logic         i_axi_bvalid,
    output logic         o_axi_bready,
    input  logic [  3:0] i_axi_bid,
    input  logic [  1:0] i_axi_bresp,
    output logic         o_axi_arvalid,
    input  logic         i_axi_arready,
    output logic [  3:0] o_axi_arid,
    output logic [ 31:0] o_axi_araddr,
    output logic [  7:0] o_axi_arlen,
    output logic [  2:0] o_axi_arsize,
    output logic [  1:0] o_axi_arburst,
    output logic [  3:0] o_axi_arcache,
    output logic [  2:0] o_axi_arprot,
    input  logic         i_axi_rvalid,
    output logic         o_axi_rready,
    input  logic [  3:0] i_axi_rid,
    input  logic [127:0] i_axi_rdata,
    input  logic [  1:0] i_axi_rresp,
    input  logic         i_axi_rlast,

    // ENTROPY SOURCE
    input  logic        i_es_valid,
    output logic        o_es_ready,
    input  logic [31:0] i_es_data,
    input  logic        i_es_error,

    // KEY BUS
    output logic         o_kb_valid,
    input  logic         i_kb_ready,
    output logic [255:0] o_kb_share0,
    output logic [255:0] o_kb_share1,
    output logic [255:0] o_kb_share2,
    output logic [ 15:0] o_kb_tag,

    output logic o_irq
);

  // CLOCKS
  logic gate_test_en;  // every gate is open during reset
  unit_mask_t unit_en;
  logic seq_clk_en;
  logic dma_clk_en;
  logic clk_seq;
  logic clk_dma;
  logic clk_poly;
  logic clk_pams;
  logic clk_decode;
  logic clk_mkeccak;
  logic clk_xof;
  logic clk_rng;
  logic clk_cbd;
  logic clk_keyslot;

  // HOST, SEQUENCER AND RING TRAFFIC
  logic desc_req_valid;
  logic desc_req_ready;
  logic [AXI_ADDR_W-1:0] desc_req_addr;
  logic desc_valid;
  desc_t desc;
  logic desc_error;
  logic comp_req_valid;
  logic comp_req_ready;
  logic [AXI_ADDR_W-1:0] comp_req_addr;
  comp_t comp_req_data;
  logic comp_done;
  logic comp_error;
  logic job_valid;
  logic job_ready;
  job_t job;
  logic job_done;
  seq_completion_t job_completion;
  logic ctrl_valid;
  logic ctrl_soft_reset;
  logic [ZEROIZE_W-1:0] ctrl_zeroize;
  logic ctrl_done;
  logic sweep_busy;
  logic sweep_done;
  slot_info_t [KEYSLOTS-1:0] slot_info;
  logic [31:0] keybus_timeout;
  logic ring_hold;
  logic job_decaps;
  logic output_stop;
  logic kb_quiet;  // key-bus port held at zero
  logic seq_fault;

  // UNIT FAULTS
  logic dma_fault;
  logic poly_fault;
  logic pams_fault;
  logic decode_fault;
  logic mk_fault;
  logic xof_fault;
  logic rng_fault;
  logic cbd_fault;
  logic ks_fault;
  logic unit_fault;

  // UNIT COMMANDS
  logic dma_cmd_valid;
  dma_cmd_t dma_cmd;
  dma_dest_e dma_dest;
  logic poly_cmd_valid;
  poly_cmd_t poly_cmd;
  logic mk_cmd_valid;
  mk_cmd_t mk_cmd;
  logic xof_cmd_valid;
  xof_cmd_t xof_cmd;
  logic pams_cmd_valid;
  pams_cmd_t pams_cmd;
  logic pams_row;  // a comparison row starts
  logic decode_cmd_valid;
  decode_cmd_t decode_cmd;
  logic decode_run;  // a decoding starts
  logic cbd_cmd_valid;
  cbd_cmd_t cbd_cmd;
  logic rng_cmd_valid;
  rng_cmd_t rng_cmd;
  logic rng_abort;  // job stopping on a request
  logic ks_cmd_valid;
  ks_cmd_t ks_cmd;
  logic ks_abort;
  logic [ZEROIZE_W-1:0] ks_abort_zeroize;
  logic ks_stop;

  // UNIT EVENTS
  logic dma_done;
  status_e dma_status;
  logic dma_busy;
  logic poly_busy;
  logic mk_busy;
  logic mk_done;
  logic xof_busy;
  logic xof_done;
  logic xof_limit;
  logic rng_busy;
  logic rng_done;
  logic rng_es_failure;
  logic rng_underflow;
  logic cbd_busy;
  logic pams_busy;
  logic decode_busy;
  logic cbd_done;
  logic ks_load_done;
  logic ks_key_done;
  logic ks_kb_timeout;
  logic ks_zeroize_busy;
  logic ks_sweep_done;
  logic ks_busy;
  logic hash_check_valid;
  logic hash_check_equal;

  // RANDOMNESS
  rand_alloc_t rand_alloc;
  logic mk_rand_req;
  logic [RAND_W_MKECCAK-1:0] rand_mkeccak;
  logic [RAND_W_PAMS-1:0] rand_pams;
  logic [RAND_W_DECODE-1:0] rand_decode;
  logic [RAND_W_CBD-1:0] rand_cbd;
  logic [RAND_W_KEYSLOT-1:0] rand_keyslot;
  logic [RESIDUE_LANES-1:0] residue_valid;
  coef_t [RESIDUE_LANES-1:0] residues;
  coef_t [CBD_RES_LANES-1:0] cbd_residues;
  logic rng_seed_valid;
  key_sh_t rng_seed;
  key_sh_t rng_seed_second;  // z of KEYGEN

  // DMA STREAMS
  logic dma_word_valid;
  word64_t dma_word;
  logic dma_coef_valid;
  coef_t dma_coef;
  logic dma_poly_valid;  // u and v into dhk_poly
  logic dma_pams_valid;  // c fields into dhk_pams
  logic dma_ks_coef_valid;  // s and t-hat of an import or ek
  logic dma_ks_word_valid;
  logic dma_xof_word_valid;  // ek words for H(ek)
  logic dma_mk_word_valid;  // c words for J
  key_t dma_key;  // unmasked K for DMA_STORE_K

  // KEYSLOT STREAMS
  logic ks_kb_valid;
  logic [255:0] ks_kb_share0;
  logic [255:0] ks_kb_share1;
  logic [255:0] ks_kb_share2;
  logic [15:0] ks_kb_tag;
  logic ks_coef_valid;  // s of an import, t-hat of an ek or of key generation
  coef_t ks_coef;
  logic fill_s_valid;  // s-hat shares of key generation into dhk_keyslot
  logic fill_t_valid;  // t-hat of key generation into dhk_keyslot
  logic ks_fill_word_valid;
  word32_t ks_fill_word;
  logic ks_fill_word_sh_valid;  // z shares of key generation
  word32_sh_t ks_fill_word_sh;
  logic ks_load_word_valid;
  word32_t ks_load_word;
  logic keygen_rho_valid;  // rho words of key generation
  word64_t keygen_rho_word;
  logic ks_in_word_valid;
  word32_t ks_in_word;
  logic ks_s_valid;  // s-hat shares into dhk_poly
  coef_sh_t ks_s;
  logic ks_z_valid;
  word32_sh_t ks_z;
  logic ks_t_valid;  // t-hat into dhk_poly
  coef_t ks_t;
  logic ks_word_valid;
  word32_t ks_word;
  logic ks_key_valid;  // selected K shares into dhk_keyslot
  key_sh_t ks_key;
  logic ks_key_mem_valid;
  key_t ks_key_mem;
  logic [KEYSLOTS-1:0] ks_slot_valid;
  logic [KEYSLOTS-1:0][1:0] ks_slot_pset;
  logic [KEYSLOTS-1:0] ks_slot_policy;

  // POLYNOMIAL STREAMS
  logic poly_out_valid;  // w, u' and v' shares
  coef_sh_t poly_out;
  logic poly_pub_valid;
  coef_t poly_pub;

  // KECCAK STREAMS
  key_sh_t mk_seed;
  logic mk_pub_req;
  logic mk_pub_valid;
  word64_t mk_pub_word;
  key_sh_t mk_key_low;  // K-bar after J, K' after G
  key_sh_t mk_key_high;  // r after G
  logic mk_lane_valid;  // PRF lanes into dhk_cbd
  word64_sh_t mk_lane;
  logic mk_rho_valid;
  key_t mk_rho;
  key_sh_t z_seed;
  logic xof_word_valid;
  word64_t xof_word;
  logic ks_rho_valid;
  word64_t ks_rho_word;
  key_t hek;
  logic xof_coef_valid;  // A-hat into dhk_poly
  coef_t xof_coef;
  logic xof_hash_valid;
  logic [255:0] xof_hash;

  // SAMPLER, DECODER AND LANE STREAMS
  logic cbd_coef_valid;  // r, e1, e2 and Decompress_1(m') shares into dhk_poly
  coef_sh_t cbd_coef;
  logic message_bit_valid;
  bit_sh_t message_bit;
  logic decode_coef_valid;  // w shares into dhk_decode
  logic decode_bit_valid;  // one masked bit of m' a coefficient
  bit_sh_t decode_bit;
  logic message_valid;  // m' shares from dhk_decode
  key_sh_t message;
  logic pams_coef_valid;  // u' and v' shares into dhk_pams
  code_t pams_code;
  key_sh_t key_bar;  // K-bar held for the selection
  key_sh_t key_prime;  // K' held for the selection
  logic pams_key_valid;  // selected K shares
  key_sh_t pams_key;

  // CLOCK GATES
  assign gate_test_en = !i_rst_n;

  dhk_clock_gate u_gate_seq (
      .i_clk    (i_clk),
      .i_en     (seq_clk_en),
      .i_test_en(gate_test_en),
      .o_clk    (clk_seq)
  );

  dhk_clock_gate u_gate_dma (
      .i_clk    (i_clk),
      .i_en     (dma_clk_en),
      .i_test_en(gate_test_en),
      .o_clk    (clk_dma)
  );

  dhk_clock_gate u_gate_poly (
      .i_clk    (i_clk),
      .i_en     (unit_en[UNIT_POLY]),
      .i_test_en(gate_test_en),
      .o_clk    (clk_poly)
  );

  dhk_clock_gate u_gate_pams (
      .i_clk    (i_clk),
      .i_en     (unit_en[UNIT_PAMS]),
      .i_test_en(gate_test_en),
      .o_clk    (clk_pams)
  );

  dhk_clock_gate u_gate_decode (
      .i_clk    (i_clk),
      .i_en     (unit_en[UNIT_DECODE]),
      .i_test_en(gate_test_en),
      .o_clk    (clk_decode)
  );

  dhk_clock_gate u_gate_mkeccak (
      .i_clk    (i_clk),
      .i_en     (unit_en[UNIT_MKECCAK]),
      .i_test_en(gate_test_en),
      .o_clk    (clk_mkeccak)
  );

  dhk_clock_gate u_gate_xof (
      .i_clk    (i_clk),
      .i_en     (unit_en[UNIT_XOF]),
      .i_test_en(gate_test_en),
      .o_clk    (clk_xof)
  );

  dhk_clock_gate u_gate_rng (
      .i_clk    (i_clk),
      .i_en     (unit_en[UNIT_RNG]),
      .i_test_en(gate_test_en),
      .o_clk    (clk_rng)
  );

  dhk_clock_gate u_gate_cbd (
      .i_clk    (i_clk),
      .i_en     (unit_en[UNIT_CBD]),
      .i_test_en(gate_test_en),
      .o_clk    (clk_cbd)
  );

  dhk_clock_gate u_gate_keyslot (
      .i_clk    (i_clk),
      .i_en     (unit_en[UNIT_KEYSLOT]),
      .i_test_en(gate_test_en),
      .o_clk    (clk_keyslot)
  );

  // HOST
  for (genvar s = 0; s < KEYSLOTS; s++) begin : g_slot_info
    assign slot_info[s].valid  = ks_slot_valid[s];
    assign slot_info[s].policy = policy_e'(ks_slot_policy[s]);
    assign slot_info[s].pset   = pset_e'(ks_slot_pset[s]);
  end

  dhk_host u_host (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_axil_awvalid   (i_axil_awvalid),
      .o_axil_awready   (o_axil_awready),
      .i_axil_awaddr    (i_axil_awaddr),
      .i_axil_awprot    (i_axil_awprot),
      .i_axil_wvalid    (i_axil_wvalid),
      .o_axil_wready    (o_axil_wready),
      .i_axil_wdata     (i_axil_wdata),
      .i_axil_wstrb     (i_axil_wstrb),
      .o_axil_bvalid    (o_axil_bvalid),
      .i_axil_bready    (i_axil_bready),
      .o_axil_bresp     (o_axil_bresp),
      .i_axil_arvalid   (i_axil_arvalid),
      .o_axil_arready   (o_axil_arready),
      .i_axil_araddr    (i_axil_araddr),
      .i_axil_arprot    (i_axil_arprot),
      .o_axil_rvalid    (o_axil_rvalid),
      .i_axil_rready    (i_axil_rready),
      .o_axil_rdata     (o_axil_rdata),
      .o_axil_rresp     (o_axil_rresp),
      .o_irq            (o_irq),
      .o_desc_req_valid (desc_req_valid),
      .i_desc_req_ready (desc_req_ready),
      .o_desc_req_addr  (desc_req_addr),
      .i_desc_valid     (desc_valid),
      .i_desc           (desc),
      .i_desc_error     (desc_error),
      .o_comp_req_valid (comp_req_valid),
      .i_comp_req_ready (comp_req_ready),
      .o_comp_req_addr  (comp_req_addr),
      .o_comp_req_data  (comp_req_data),
      .i_comp_done      (comp_done),
      .i_comp_error     (comp_error),
      .o_job_valid      (job_valid),
      .i_job_ready      (job_ready),
      .o_job            (job),
      .i_job_done       (job_done),
      .i_job_status     (job_completion.status),
      .o_ctrl_valid     (ctrl_valid),
      .o_ctrl_soft_reset(ctrl_soft_reset),
      .o_ctrl_zeroize   (ctrl_zeroize),
      .i_ctrl_done      (ctrl_done),
      .i_sweep_done     (sweep_done),
      .i_seq_fault      (seq_fault),
      .i_seq_dma_en     (unit_en[UNIT_DMA]),
      .o_seq_clk_en     (seq_clk_en),
      .o_dma_clk_en     (dma_clk_en),
      .o_dma_stop       (output_stop),
      .i_slot_info      (slot_info),
      .o_keybus_timeout (keybus_timeout)
  );

  // SEQUENCER
  dhk_seq u_seq (
      .i_clk             (clk_seq),
      .i_rst_n           (i_rst_n),
      .i_job_valid       (job_valid),
      .o_job_ready       (job_ready),
      .i_job             (job),
      .o_job_done        (job_done),
      .o_job_completion  (job_completion),
      .i_ctrl_valid      (ctrl_valid),
      .i_ctrl_zeroize    (ctrl_zeroize),
      .o_ctrl_done       (ctrl_done),
      .o_sweep_busy      (sweep_busy),
      .o_sweep_done      (sweep_done),
      .o_fault           (seq_fault),
      .o_unit_en         (unit_en),
      .o_ring_hold       (ring_hold),
      .o_dma_cmd_valid   (dma_cmd_valid),
      .o_dma_cmd         (dma_cmd),
      .o_dma_dest        (dma_dest),
      .o_poly_cmd_valid  (poly_cmd_valid),
      .o_poly_cmd        (poly_cmd),
      .o_mk_cmd_valid    (mk_cmd_valid),
      .o_mk_cmd          (mk_cmd),
      .o_xof_cmd_valid   (xof_cmd_valid),
      .o_xof_cmd         (xof_cmd),
      .o_pams_cmd_valid  (pams_cmd_valid),
      .o_pams_cmd        (pams_cmd),
      .o_decode_cmd_valid(decode_cmd_valid),
      .o_decode_cmd      (decode_cmd),
      .o_cbd_cmd_valid   (cbd_cmd_valid),
      .o_cbd_cmd         (cbd_cmd),
      .o_rng_cmd_valid   (rng_cmd_valid),
      .o_rng_cmd         (rng_cmd),
      .o_rng_abort       (rng_abort),
      .o_ks_cmd_valid    (ks_cmd_valid),
      .o_ks_cmd          (ks_cmd),
      .o_ks_abort        (ks_abort),
      .o_ks_abort_zeroize(ks_abort_zeroize),
      .o_ks_stop         (ks_stop),
      .i_dma_done        (dma_done),
      .i_dma_status      (dma_status),
      .i_xof_limit       (xof_limit),
      .i_rng_done        (rng_done),
      .i_rng_es_failure  (rng_es_failure),
      .i_rng_underflow   (rng_underflow),
      .i_ks_load_done    (ks_load_done),
      .i_ks_key_done     (ks_key_done),
      .i_ks_kb_timeout   (ks_kb_timeout),
      .i_hash_valid      (hash_check_valid),
      .i_hash_equal      (hash_check_equal),
      .i_ks_busy         (ks_busy),
      .i_dma_busy        (dma_busy),
      .i_unit_fault      (unit_fault),
      .i_poly_busy       (poly_busy),
      .i_pams_busy       (pams_busy),
      .i_decode_busy     (decode_busy),
      .i_mk_busy         (mk_busy),
      .i_xof_busy        (xof_busy),
      .i_cbd_busy        (cbd_busy),
      .i_mk_rand_req     (mk_rand_req),
      .o_rand_alloc      (rand_alloc)
  );

  dhk_top_job_op u_job_op (
      .i_clk   (clk_seq),
      .i_rst_n (i_rst_n),
      .i_take  (job_valid && job_ready),
      .i_opcode(job.opcode),
      .o_decaps(job_decaps)
  );

  // MEMORY INTERFACE
  dhk_dma u_dma (
      .i_clk           (clk_dma),
      .i_rst_n         (i_rst_n),
      .o_fault         (dma_fault),
      .i_stop          (output_stop),
      .i_cmd_valid     (dma_cmd_valid),
      .i_cmd           (dma_cmd),
      .o_done          (dma_done),
      .o_status        (dma_status),
      .o_busy          (dma_busy),
      .i_ring_hold     (ring_hold),
      .o_word_valid    (dma_word_valid),
      .o_word          (dma_word),
      .o_coef_valid    (dma_coef_valid),
      .o_coef          (dma_coef),
      .i_coef_valid    (poly_pub_valid),
      .i_coef          (poly_pub),
      .i_word_valid    (keygen_rho_valid),
      .i_word          (keygen_rho_word),
      .i_key           (dma_key),
      .i_desc_req_valid(desc_req_valid),
      .o_desc_req_ready(desc_req_ready),
      .i_desc_req_addr (desc_req_addr),
      .o_desc_valid    (desc_valid),
      .o_desc          (desc),
      .o_desc_error    (desc_error),
      .i_comp_req_valid(comp_req_valid),
      .o_comp_req_ready(comp_req_ready),
      .i_comp_req_addr (comp_req_addr),
      .i_comp_req_data (comp_req_data),
      .o_comp_done     (comp_done),
      .o_comp_error    (comp_error),
      .o_axi_awvalid   (o_axi_awvalid),
      .i_axi_awready   (i_axi_awready),
      .o_axi_awid      (o_axi_awid),
      .o_axi_awaddr    (o_axi_awaddr),
      .o_axi_awlen     (o_axi_awlen),
      .o_axi_awsize    (o_axi_awsize),
      .o_axi_awburst   (o_axi_awburst),
      .o_axi_awcache   (o_axi_awcache),
      .o_axi_awprot    (o_axi_awprot),
      .o_axi_wvalid    (o_axi_wvalid),
      .i_axi_wready    (i_axi_wready),
      .o_axi_wdata     (o_axi_wdata),
      .o_axi_wstrb     (o_axi_wstrb),
      .o_axi_wlast     (o_axi_wlast),
      .i_axi_bvalid    (i_axi_bvalid),
      .o_axi_bready    (o_axi_bready),
      .i_axi_bid       (i_axi_bid),
      .i_axi_bresp     (i_axi_bresp),
      .o_axi_arvalid   (o_axi_arvalid),
      .i_axi_arready   (i_axi_arready),
      .o_axi_arid      (o_axi_arid),
      .o_axi_araddr    (o_axi_araddr),
      .o_axi_arlen     (o_axi_arlen),
      .o_axi_arsize    (o_axi_arsize),
      .o_axi_arburst   (o_axi_arburst),
      .o_axi_arcache   (o_axi_arcache),
      .o_axi_arprot    (o_axi_arprot),
      .i_axi_rvalid    (i_axi_rvalid),
      .o_axi_rready    (o_axi_rready),
      .i_axi_rid       (i_axi_rid),
      .i_axi_rdata     (i_axi_rdata),
      .i_axi_rresp     (i_axi_rresp),
      .i_axi_rlast     (i_axi_rlast)
  );

  dhk_top_dma_route u_dma_route (
      .i_clk               (clk_seq),
      .i_rst_n             (i_rst_n),
      .i_dest              (dma_dest),
      .i_word_valid        (dma_word_valid),
      .i_coef_valid        (dma_coef_valid),
      .o_poly_coef_valid   (dma_poly_valid),
      .o_pams_coef_valid   (dma_pams_valid),
      .o_keyslot_coef_valid(dma_ks_coef_valid),
      .o_keyslot_word_valid(dma_ks_word_valid),
      .o_xof_word_valid    (dma_xof_word_valid),
      .o_mkeccak_word_valid(dma_mk_word_valid)
  );

  dhk_top_word_split u_word_split (
      .i_clk  (clk_seq),
      .i_rst_n(i_rst_n),
      .i_valid(dma_ks_word_valid),
      .i_word (dma_word),
      .o_valid(ks_in_word_valid),
      .o_word (ks_in_word)
  );

  dhk_top_hash_check u_hash_check (
      .i_clk           (clk_seq),
      .i_rst_n         (i_rst_n),
      .i_dma_cmd_valid (dma_cmd_valid),
      .i_dma_op        (dma_cmd.op),
      .i_dma_format    (dma_cmd.format),
      .i_dma_first_word(dma_cmd.word),
      .i_dma_dest      (dma_dest),
      .i_word_valid    (dma_ks_word_valid),
      .i_word          (dma_word),
      .i_hek           (hek),
      .o_valid         (hash_check_valid),
      .o_equal         (hash_check_equal)
  );

  dhk_top_key_hold u_key_hold (
      .i_clk      (clk_seq),
      .i_rst_n    (i_rst_n),
      .i_key_valid(ks_key_mem_valid),
      .i_key      (ks_key_mem),
      .i_dma_done (dma_done),
      .o_key      (dma_key)
  );

  // POLYNOMIAL ENGINES
  dhk_poly u_poly (
      .i_clk              (clk_poly),
      .i_rst_n            (i_rst_n),
      .o_fault            (poly_fault),
      .i_cmd_valid        (poly_cmd_valid),
      .i_cmd              (poly_cmd),
      .o_busy             (poly_busy),
      .i_dma_valid        (dma_poly_valid),
      .i_dma_coef         (dma_coef),
      .i_xof_valid        (xof_coef_valid),
      .i_xof_coef         (xof_coef),
      .i_keyslot_pub_valid(ks_t_valid),
      .i_keyslot_pub_coef (ks_t),
      .i_cbd_valid        (cbd_coef_valid),
      .i_cbd_coef         (cbd_coef),
      .i_keyslot_valid    (ks_s_valid),
      .i_keyslot_coef     (ks_s),
      .o_out_valid        (poly_out_valid),
      .o_out_coef         (poly_out),
      .o_pub_valid        (poly_pub_valid),
      .o_pub_coef         (poly_pub)
  );

  // KEYSLOTS
  dhk_keyslot u_keyslot (
      .i_clk          (clk_keyslot),
      .i_rst_n        (i_rst_n),
      .o_fault        (ks_fault),
      .i_cmd_valid    (ks_cmd_valid),
      .i_cmd          (ks_cmd),
      .i_abort_zeroize(ks_abort_zeroize),
      .i_abort        (ks_abort),
      .i_stop         (ks_stop),
      .i_kb_timeout   (keybus_timeout),
      .i_coef_valid   (ks_coef_valid),
      .i_coef         (ks_coef),
      .i_coef_sh_valid(fill_s_valid),
      .i_coef_sh      (poly_out),
      .i_word_valid   (ks_load_word_valid),
      .i_word         (ks_load_word),
      .i_word_sh_valid(ks_fill_word_sh_valid),
      .i_word_sh      (ks_fill_word_sh),
      .i_hash_valid   (hash_check_valid),
      .i_hash_equal   (hash_check_equal),
      .i_res_valid    (&residue_valid),
      .i_res          (residues),
      .i_res_dry      (rng_underflow),
      .i_rand         (rand_keyslot),
      .o_s_valid      (ks_s_valid),
      .o_s            (ks_s),
      .o_z_valid      (ks_z_valid),
      .o_z            (ks_z),
      .o_t_valid      (ks_t_valid),
      .o_t            (ks_t),
      .o_word_valid   (ks_word_valid),
      .o_word         (ks_word),
      .i_key_valid    (ks_key_valid),
      .i_key          (ks_key),
      .o_key_mem_valid(ks_key_mem_valid),
      .o_key_mem      (ks_key_mem),
      .o_kb_valid     (ks_kb_valid),
      .i_kb_ready     (i_kb_ready && !output_stop),
      .o_kb_share0    (ks_kb_share0),
      .o_kb_share1    (ks_kb_share1),
      .o_kb_share2    (ks_kb_share2),
      .o_kb_tag       (ks_kb_tag),
      .o_slot_valid   (ks_slot_valid),
      .o_slot_pset    (ks_slot_pset),
      .o_slot_policy  (ks_slot_policy),
      .o_load_done    (ks_load_done),
      .o_key_done     (ks_key_done),
      .o_kb_timeout   (ks_kb_timeout),
      .o_zeroize_busy (ks_zeroize_busy),
      .o_sweep_done   (ks_sweep_done),
      .o_busy         (ks_busy)
  );

  // The key-bus offer registers clear only at the first clock edge of reset, so the whole
  // port is also masked by i_rst_n to keep it quiet in the first reset cycle. The keyslot
  // drops its offer a few cycles after a stop, so the stop of dhk_host masks the offer, its
  // ready, its shares and its tag from the cycle after the stop took effect.
  assign kb_quiet = !i_rst_n || output_stop;
  assign o_kb_valid = ks_kb_valid && !kb_quiet;
  assign o_kb_share0 = kb_quiet ? '0 : ks_kb_share0;
  assign o_kb_share1 = kb_quiet ? '0 : ks_kb_share1;
  assign o_kb_share2 = kb_quiet ? '0 : ks_kb_share2;
  assign o_kb_tag = kb_quiet ? '0 : ks_kb_tag;

  // KEY GENERATION FILLS
  dhk_top_lane_feed u_fill_s_feed (
      .i_clk  (clk_seq),
      .i_rst_n(i_rst_n),
      .i_open (ks_cmd_valid && ks_cmd.op == KS_FILL_S),
      .i_valid(poly_out_valid),
      .o_valid(fill_s_valid)
  );

  dhk_top_lane_feed u_fill_t_feed (
      .i_clk  (clk_seq),
      .i_rst_n(i_rst_n),
      .i_open (ks_cmd_valid && ks_cmd.op == KS_FILL_T),
      .i_valid(poly_pub_valid),
      .o_valid(fill_t_valid)
  );

  dhk_top_keygen_words u_keygen_words (
      .i_clk          (clk_seq),
      .i_rst_n        (i_rst_n),
      .i_ks_cmd_valid (ks_cmd_valid),
      .i_ks_op        (ks_cmd.op),
      .i_ks_abort     (ks_abort),
      .i_rho_valid    (mk_rho_valid),
      .i_rho          (mk_rho),
      .i_hek          (hek),
      .i_seed         (rng_seed_second),
      .o_rho_valid    (keygen_rho_valid),
      .o_rho_word     (keygen_rho_word),
      .o_word_valid   (ks_fill_word_valid),
      .o_word         (ks_fill_word),
      .o_word_sh_valid(ks_fill_word_sh_valid),
      .o_word_sh      (ks_fill_word_sh)
  );

  assign ks_coef_valid      = dma_ks_coef_valid || fill_t_valid;
  assign ks_coef            = fill_t_valid ? poly_pub : dma_coef;
  assign ks_load_word_valid = ks_in_word_valid || ks_fill_word_valid;
  assign ks_load_word       = ks_fill_word_valid ? ks_fill_word : ks_in_word;

  dhk_top_ks_words u_ks_words (
      .i_clk           (clk_seq),
      .i_rst_n         (i_rst_n),
      .i_ks_cmd_valid  (ks_cmd_valid),
      .i_ks_op         (ks_cmd.op),
      .i_ks_word_valid (ks_word_valid),
      .i_ks_word       (ks_word),
      .i_xof_hash_valid(xof_hash_valid),
      .i_xof_hash      (xof_hash),
      .o_rho_valid     (ks_rho_valid),
      .o_rho_word      (ks_rho_word),
      .o_hek           (hek)
  );

  dhk_top_z_gather u_z_gather (
      .i_clk         (clk_seq),
      .i_rst_n       (i_rst_n),
      .i_ks_cmd_valid(ks_cmd_valid),
      .i_ks_op       (ks_cmd.op),
      .i_z_valid     (ks_z_valid),
      .i_z           (ks_z),
      .i_mk_cmd_valid(mk_cmd_valid),
      .i_mk_op       (mk_cmd.op),
      .o_z           (z_seed)
  );

  dhk_top_key_select u_key_select (
      .i_clk         (clk_seq),
      .i_rst_n       (i_rst_n),
      .i_decaps      (job_decaps),
      .i_mk_cmd_valid(mk_cmd_valid),
      .i_mk_op       (mk_cmd.op),
      .i_mk_done     (mk_done),
      .i_mk_key      (mk_key_low),
      .i_pams_valid  (pams_key_valid),
      .i_pams_key    (pams_key),
      .o_valid       (ks_key_valid),
      .o_key         (ks_key)
  );

  // MASKED KECCAK
  dhk_top_seed_mux u_seed_mux (
      .i_clk      (clk_seq),
      .i_rst_n    (i_rst_n),
      .i_cmd_valid(mk_cmd_valid),
      .i_op       (mk_cmd.op),
      .i_done     (mk_done),
      .i_decaps   (job_decaps),
      .i_z        (z_seed),
      .i_message  (message),
      .i_rng_seed (rng_seed),
      .o_seed     (mk_seed)
  );

  dhk_top_pub_feed u_pub_feed (
      .i_clk           (clk_seq),
      .i_rst_n         (i_rst_n),
      .i_cmd_valid     (mk_cmd_valid),
      .i_op            (mk_cmd.op),
      .i_keygen        (mk_cmd.keygen),
      .i_pub_req       (mk_pub_req),
      .i_dma_word_valid(dma_mk_word_valid),
      .i_dma_word      (dma_word),
      .i_hek           (hek),
      .o_pub_valid     (mk_pub_valid),
      .o_pub_word      (mk_pub_word)
  );

  dhk_mkeccak u_mkeccak (
      .i_clk       (clk_mkeccak),
      .i_rst_n     (i_rst_n),
      .o_fault     (mk_fault),
      .i_cmd_valid (mk_cmd_valid),
      .i_cmd       (mk_cmd),
      .o_busy      (mk_busy),
      .o_done      (mk_done),
      .i_seed      (mk_seed),
      .o_pub_req   (mk_pub_req),
      .i_pub_valid (mk_pub_valid),
      .i_pub_word  (mk_pub_word),
      .o_rand_req  (mk_rand_req),
      .i_rand      (rand_mkeccak),
      .o_key_low   (mk_key_low),
      .o_key_high  (mk_key_high),
      .o_lane_valid(mk_lane_valid),
      .o_lane      (mk_lane),
      .o_rho_valid (mk_rho_valid),
      .o_rho       (mk_rho)
  );

  // PUBLIC KECCAK
  assign xof_word_valid = dma_xof_word_valid || ks_rho_valid || keygen_rho_valid;
  assign xof_word = dma_xof_word_valid ? dma_word : keygen_rho_valid ? keygen_rho_word : ks_rho_word;

  dhk_xof u_xof (
      .i_clk       (clk_xof),
      .i_rst_n     (i_rst_n),
      .o_fault     (xof_fault),
      .i_cmd_valid (xof_cmd_valid),
      .i_cmd       (xof_cmd),
      .o_busy      (xof_busy),
      .o_done      (xof_done),
      .i_word_valid(xof_word_valid),
      .i_word      (xof_word),
      .o_coef_valid(xof_coef_valid),
      .o_coef      (xof_coef),
      .o_hash_valid(xof_hash_valid),
      .o_hash      (xof_hash),
      .o_limit     (xof_limit)
  );

  // RANDOMNESS
  dhk_rng u_rng (
      .i_clk          (clk_rng),
      .i_rst_n        (i_rst_n),
      .o_fault        (rng_fault),
      .i_cmd_valid    (rng_cmd_valid),
      .i_cmd          (rng_cmd),
      .o_busy         (rng_busy),
      .o_done         (rng_done),
      .i_abort        (rng_abort),
      .i_es_valid     (i_es_valid),
      .o_es_ready     (o_es_ready),
      .i_es_data      (i_es_data),
      .i_es_error     (i_es_error),
      .o_es_failure   (rng_es_failure),
      .o_rng_underflow(rng_underflow),
      .i_alloc        (rand_alloc),
      .o_rand_mkeccak (rand_mkeccak),
      .o_rand_pams    (rand_pams),
      .o_rand_decode  (rand_decode),
      .o_rand_cbd     (rand_cbd),
      .o_rand_keyslot (rand_keyslot),
      .o_res_valid    (residue_valid),
      .o_res          (residues),
      .o_res_cbd      (cbd_residues),
      .o_seed_valid   (rng_seed_valid),
      .o_seed         (rng_seed),
      .o_seed_second  (rng_seed_second)
  );

  // BINOMIAL SAMPLER
  dhk_top_message_bits u_message_bits (
      .i_clk      (clk_seq),
      .i_rst_n    (i_rst_n),
      .i_cmd_valid(cbd_cmd_valid),
      .i_op       (cbd_cmd.op),
      .i_decaps   (job_decaps),
      .i_message  (message),
      .i_rng_seed (rng_seed),
      .o_bit_valid(message_bit_valid),
      .o_bit      (message_bit)
  );

  dhk_cbd u_cbd (
      .i_clk          (clk_cbd),
      .i_rst_n        (i_rst_n),
      .o_fault        (cbd_fault),
      .i_cmd_valid    (cbd_cmd_valid),
      .i_cmd          (cbd_cmd),
      .o_busy         (cbd_busy),
      .o_done         (cbd_done),
      .i_lane_valid   (mk_lane_valid),
      .i_lane         (mk_lane),
      .i_bit_valid    (message_bit_valid),
      .i_bit          (message_bit),
      .i_rand         (rand_cbd),
      .i_res          (cbd_residues),
      .i_res_underflow(rng_underflow),
      .o_coef_valid   (cbd_coef_valid),
      .o_coef         (cbd_coef)
  );

  // MESSAGE DECODING
  assign decode_run = decode_cmd_valid && decode_cmd.op == DECODE_OP_START;

  dhk_top_lane_feed u_decode_feed (
      .i_clk  (clk_seq),
      .i_rst_n(i_rst_n),
      .i_open (decode_run),
      .i_valid(poly_out_valid),
      .o_valid(decode_coef_valid)
  );

  dhk_decode u_decode (
      .i_clk       (clk_decode),
      .i_rst_n     (i_rst_n),
      .o_fault     (decode_fault),
      .o_busy      (decode_busy),
      .i_cmd_valid (decode_cmd_valid),
      .i_cmd       (decode_cmd),
      .i_coef_valid(decode_coef_valid),
      .i_coef      (poly_out),
      .i_rand      (rand_decode),
      .o_bit_valid (decode_bit_valid),
      .o_bit       (decode_bit),
      .o_msg_valid (message_valid),
      .o_msg       (message)
  );

  // COMPARISON LANE AND SELECTION
  assign pams_row = pams_cmd_valid && pams_cmd.op inside {PAMS_OP_BEGIN, PAMS_OP_WIDTH};

  dhk_top_lane_feed u_pams_feed (
      .i_clk  (clk_seq),
      .i_rst_n(i_rst_n),
      .i_open (pams_row),
      .i_valid(poly_out_valid),
      .o_valid(pams_coef_valid)
  );

  // FMT_RAW fields are zero-extended to coef_t, and the widest (du = 11) fits code_t.
  assign pams_code = dma_pams_valid ? dma_coef[$bits(code_t)-1:0] : '0;

  dhk_top_key_take u_key_take (
      .i_clk         (clk_seq),
      .i_rst_n       (i_rst_n),
      .i_decaps      (job_decaps),
      .i_mk_cmd_valid(mk_cmd_valid),
      .i_mk_op       (mk_cmd.op),
      .i_mk_done     (mk_done),
      .i_clear       (pams_cmd_valid && pams_cmd.op == PAMS_OP_CLEAR),
      .i_key         (mk_key_low),
      .o_key_bar     (key_bar),
      .o_key_prime   (key_prime)
  );

  dhk_pams u_pams (
      .i_clk       (clk_pams),
      .i_rst_n     (i_rst_n),
      .o_fault     (pams_fault),
      .o_busy      (pams_busy),
      .i_cmd_valid (pams_cmd_valid),
      .i_cmd       (pams_cmd),
      .i_coef_valid(pams_coef_valid),
      .i_coef      (poly_out),
      .i_code      (pams_code),
      .i_rand      (rand_pams),
      .i_key_prime (key_prime),
      .i_key_bar   (key_bar),
      .o_key_valid (pams_key_valid),
      .o_key       (pams_key)
  );

  // Every unit drops a command it cannot take and reports it
  assign unit_fault = dma_fault || poly_fault || pams_fault || decode_fault || mk_fault || xof_fault
      || rng_fault || cbd_fault || ks_fault;

  // Outputs that no unit or port takes
  // Shared outputs are folded share by share, so no wire here holds two domains.
  logic unused_outputs;
  logic [SHARES-1:0] unused_shares;

  assign unused_outputs = ^{ctrl_soft_reset, sweep_busy,
                            xof_done, rng_busy, cbd_done,
                            ks_zeroize_busy, ks_sweep_done,
                            rng_seed_valid, message_valid, decode_bit_valid,
                            dma_coef[COEF_W-1:$bits(
      code_t
  )]};

  for (genvar i = 0; i < SHARES; i++) begin : g_unused_share
    assign unused_shares[i] = ^{mk_key_high[i], decode_bit[i]};
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_xof_one_word_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {dma_xof_word_valid, ks_rho_valid, keygen_rho_valid}
  ));

  a_lane_code_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pams_coef_valid == dma_pams_valid);

  a_keyslot_one_coef_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(dma_ks_coef_valid && fill_t_valid));

  a_keyslot_one_word_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ks_in_word_valid && ks_fill_word_valid));

  a_keyslot_one_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ks_coef_valid && ks_load_word_valid));

  // KEY DELIVERY
  // The DMA store of K comes from the sequencer and the offer from dhk_keyslot, so this
  // checks that both follow the one policy of the job.
  logic key_stored_r;
  logic key_offered_r;
  logic key_store;

  assign key_store = dma_cmd_valid && dma_cmd.op == DMA_STORE_K;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (job_valid && job_ready)) begin
      key_stored_r  <= 1'b0;
      key_offered_r <= 1'b0;
    end else begin
      key_stored_r  <= key_stored_r || key_store;
      key_offered_r <= key_offered_r || ks_kb_valid;
    end
  end

  a_key_stored_or_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !((key_stored_r || key_store) && (key_offered_r || ks_kb_valid)));

  // GLUE LATENCY
  // The sequencer enables dhk_xof for XOF_RHO up to these o_done cycles of dhk_seq_pkg.
  a_rho_pair_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      xof_cmd_valid && xof_cmd.op == XOF_RHO && !(ks_cmd_valid && ks_cmd.op == KS_FILL_RHO) |->
      ##1 !xof_done [* TOP_RHO_PAIR_DONE - 1] ##1 xof_done);
  a_rho_words_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      xof_cmd_valid && xof_cmd.op == XOF_RHO && ks_cmd_valid && ks_cmd.op == KS_FILL_RHO |->
      ##1 !xof_done [* TOP_RHO_WORDS_DONE - 1] ##1 xof_done);

  // UNMASK POINTS
  a_no_poly_unmask_in_decaps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(job_decaps && u_poly.unmask_en));
  a_no_rho_unmask_in_decaps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(job_decaps && u_mkeccak.rho_en));
`endif

endmodule
