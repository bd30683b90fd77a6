// Random source and masked binomial sampler wired together as in the engine.
module dhk_rng_cbd_tb
  import dhk_pkg::*;
  import dhk_rng_pkg::*;
  import dhk_cbd_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // dhk_rng commands and entropy
    input  logic                           i_rng_cmd_valid,
    input  rng_cmd_t                       i_rng_cmd,
    output logic                           o_rng_busy,
    input  logic                           i_es_valid,
    output logic                           o_es_ready,
    input  logic        [        ES_W-1:0] i_es_data,
    output logic                           o_rng_underflow,
    output logic                           o_rng_fault,
    input  rand_alloc_t                    i_alloc,
    // dhk_cbd commands and inputs
    input  logic                           i_cbd_cmd_valid,
    input  cbd_cmd_t                       i_cbd_cmd,
    output logic                           o_cbd_busy,
    input  logic                           i_lane_valid,
    input  word64_sh_t                     i_lane,
    input  logic                           i_bit_valid,
    input  bit_sh_t                        i_bit,
    output logic                           o_coef_valid,
    output coef_sh_t                       o_coef,
    // Randomness seen by dhk_cbd
    output logic        [  RAND_W_CBD-1:0] o_rand_cbd,
    output coef_t       [CBD_RESIDUES-1:0] o_res_cbd
);

  logic [RAND_W_CBD-1:0] rand_cbd;
  coef_t [CBD_RESIDUES-1:0] res_cbd;

  // UNUSED OUTPUTS
  logic rng_done;
  logic es_failure;
  logic [RAND_W_MKECCAK-1:0] rand_mkeccak;
  logic [RAND_W_PAMS-1:0] rand_pams;
  logic [RAND_W_DECODE-1:0] rand_decode;
  logic [RAND_W_KEYSLOT-1:0] rand_keyslot;
  logic [RESIDUE_LANES-1:0] res_valid;
  coef_t [RESIDUE_LANES-1:0] res;
  logic seed_valid;
  key_sh_t seed;
  logic cbd_done;

  dhk_rng u_rng (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cmd_valid    (i_rng_cmd_valid),
      .i_cmd          (i_rng_cmd),
      .o_busy         (o_rng_busy),
      .o_done         (rng_done),
      .o_fault        (o_rng_fault),
      .i_abort        (1'b0),
      .i_es_valid     (i_es_valid),
      .o_es_ready     (o_es_ready),
      .i_es_data      (i_es_data),
      .i_es_error     (1'b0),
      .o_es_failure   (es_failure),
      .o_rng_underflow(o_rng_underflow),
      .i_alloc        (i_alloc),
      .o_rand_mkeccak (rand_mkeccak),
      .o_rand_pams    (rand_pams),
      .o_rand_decode  (rand_decode),
      .o_rand_cbd     (rand_cbd),
      .o_rand_keyslot (rand_keyslot),
      .o_res_valid    (res_valid),
      .o_res          (res),
      .o_res_cbd      (res_cbd),
      .o_seed_valid   (seed_valid),
      .o_seed         (seed)
  );

  dhk_cbd u_cbd (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cmd_valid    (i_cbd_cmd_valid),
      .i_cmd          (i_cbd_cmd),
      .o_fault        (),
      .o_busy         (o_cbd_busy),
      .o_done         (cbd_done),
      .i_lane_valid   (i_lane_valid),
      .i_lane         (i_lane),
      .i_bit_valid    (i_bit_valid),
      .i_bit          (i_bit),
      .i_rand         (rand_cbd),
      .i_res          (res_cbd),
      .i_res_underflow(o_rng_underflow),
      .o_coef_valid   (o_coef_valid),
      .o_coef         (o_coef)
  );

  assign o_rand_cbd = rand_cbd;
  assign o_res_cbd  = res_cbd;

endmodule
