// Simulation top that runs the four data-path unit miters side by side.
module tb_miter_sva
  import dhk_pkg::*;
  import dhk_lane_pkg::*;
  import dhk_cbd_pkg::*;
  import dhk_mkeccak_pkg::*;
  import dhk_decode_pkg::*;
  import dhk_pams_pkg::*;
#(
    localparam int unsigned NOISE_W = 7680
) (
    input logic i_clk,
    input logic i_rst_n,

    // DATA OF BOTH COPIES, fresh random bits every cycle
    input logic [NOISE_W-1:0] i_noise,

    // DHK_CBD
    input  logic       i_cbd_cmd_valid,
    input  logic [1:0] i_cbd_op,
    input  logic       i_cbd_eta3,
    input  logic       i_cbd_lane_valid,
    input  logic       i_cbd_bit_valid,
    output logic [1:0] o_cbd_fault,
    output logic [1:0] o_cbd_busy,
    output logic [1:0] o_cbd_done,
    output logic [1:0] o_cbd_coef_valid,
    output logic [7:0] o_cbd_level,       // copy 0, for the lane pacing of the driver
    output logic       o_cbd_phase,

    // DHK_MKECCAK
    input  logic       i_mk_cmd_valid,
    input  logic [2:0] i_mk_op,
    input  logic [1:0] i_mk_pset,
    input  logic       i_mk_keygen,
    input  logic       i_mk_unmask_rho,
    input  logic       i_mk_eta3,
    input  logic [7:0] i_mk_nonce,
    input  logic [4:0] i_mk_lane_gap,
    input  logic       i_mk_pub_valid,
    output logic [1:0] o_mk_fault,
    output logic [1:0] o_mk_busy,
    output logic [1:0] o_mk_done,
    output logic [1:0] o_mk_pub_req,
    output logic [1:0] o_mk_rand_req,
    output logic [1:0] o_mk_lane_valid,
    output logic [1:0] o_mk_rho_valid,

    // DHK_DECODE
    input  logic       i_decode_cmd_valid,
    input  logic       i_decode_op,
    input  logic       i_decode_coef_valid,
    output logic [1:0] o_decode_fault,
    output logic [1:0] o_decode_bit_valid,
    output logic [1:0] o_decode_msg_valid,

    // DHK_PAMS
    input  logic       i_pams_cmd_valid,
    input  logic [1:0] i_pams_op,
    input  logic [3:0] i_pams_d,
    input  logic       i_pams_coef_valid,
    input  logic       i_pams_key_load,    // take new keys, held through a selection
    output logic [1:0] o_pams_fault,
    output logic [1:0] o_pams_key_valid
);

  localparam int unsigned RAW_W = 16;  // reduced mod q to a share

  // NOISE FIELDS
  typedef struct packed {
    word64_sh_t [1:0] cbd_lane;
    bit_sh_t [1:0] cbd_bit;
    logic [1:0][CBD_RAND_W-1:0] cbd_rand;
    logic [1:0][CBD_RES_LANES-1:0][RAW_W-1:0] cbd_res;
    key_sh_t [1:0] mk_seed;
    word64_t [1:0] mk_pub_word;
    logic [1:0][RAND_W_MKECCAK-1:0] mk_rand;
    logic [1:0][SHARES-1:0][RAW_W-1:0] decode_coef;
    logic [1:0][RAND_W_DECODE-1:0] decode_rand;
    logic [1:0][SHARES-1:0][RAW_W-1:0] pams_coef;
    code_t [1:0] pams_code;
    logic [1:0][RAND_W_PAMS-1:0] pams_rand;
    key_sh_t [1:0] pams_key_prime;
    key_sh_t [1:0] pams_key_bar;
  } noise_t;

  if ($bits(noise_t) > NOISE_W) begin : g_noise_width_check
    $error("tb_miter_sva: i_noise is narrower than its fields");
  end

  noise_t noise;

  assign noise = noise_t'(i_noise[$bits(noise_t)-1:0]);

  // CANONICAL SHARES
  coef_t [1:0][CBD_RES_LANES-1:0] cbd_res;
  coef_sh_t [1:0] decode_coef;
  coef_sh_t [1:0] pams_coef;

  for (genvar c = 0; c < 2; c++) begin : g_reduce
    for (genvar r = 0; r < CBD_RES_LANES; r++) begin : g_res
      assign cbd_res[c][r] = coef_t'(noise.cbd_res[c][r] % RAW_W'(Q));
    end
    for (genvar s = 0; s < SHARES; s++) begin : g_share
      assign decode_coef[c][s] = coef_t'(noise.decode_coef[c][s] % RAW_W'(Q));
      assign pams_coef[c][s]   = coef_t'(noise.pams_coef[c][s] % RAW_W'(Q));
    end
  end

  // DHK_CBD
  cbd_cmd_t cbd_cmd;

  assign cbd_cmd.op   = cbd_op_e'(i_cbd_op);
  assign cbd_cmd.eta3 = i_cbd_eta3;

  dhk_cbd_miter u_cbd (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cmd_valid (i_cbd_cmd_valid),
      .i_cmd       (cbd_cmd),
      .i_lane_valid(i_cbd_lane_valid),
      .i_bit_valid (i_cbd_bit_valid),
      .i_lane      (noise.cbd_lane),
      .i_bit       (noise.cbd_bit),
      .i_rand      (noise.cbd_rand),
      .i_res       (cbd_res),
      .o_fault     (o_cbd_fault),
      .o_busy      (o_cbd_busy),
      .o_done      (o_cbd_done),
      .o_coef_valid(o_cbd_coef_valid)
  );

  assign o_cbd_level = u_cbd.g_copy[0].u_cbd.level_r;
  assign o_cbd_phase = u_cbd.g_copy[0].u_cbd.phase_r;

  // DHK_MKECCAK
  mk_cmd_t mk_cmd;

  assign mk_cmd.op         = mk_op_e'(i_mk_op);
  assign mk_cmd.pset       = pset_e'(i_mk_pset);
  assign mk_cmd.keygen     = i_mk_keygen;
  assign mk_cmd.unmask_rho = i_mk_unmask_rho;
  assign mk_cmd.eta3       = i_mk_eta3;
  assign mk_cmd.nonce      = i_mk_nonce;
  assign mk_cmd.lane_gap   = i_mk_lane_gap;

  dhk_mkeccak_miter u_mkeccak (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cmd_valid (i_mk_cmd_valid),
      .i_cmd       (mk_cmd),
      .i_pub_valid (i_mk_pub_valid),
      .i_seed      (noise.mk_seed),
      .i_pub_word  (noise.mk_pub_word),
      .i_rand      (noise.mk_rand),
      .o_fault     (o_mk_fault),
      .o_busy      (o_mk_busy),
      .o_done      (o_mk_done),
      .o_pub_req   (o_mk_pub_req),
      .o_rand_req  (o_mk_rand_req),
      .o_lane_valid(o_mk_lane_valid),
      .o_rho_valid (o_mk_rho_valid)
  );

  // DHK_DECODE
  decode_cmd_t decode_cmd;

  assign decode_cmd.op = decode_op_e'(i_decode_op);

  dhk_decode_miter u_decode (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cmd_valid (i_decode_cmd_valid),
      .i_cmd       (decode_cmd),
      .i_coef_valid(i_decode_coef_valid),
      .i_coef      (decode_coef),
      .i_rand      (noise.decode_rand),
      .o_fault     (o_decode_fault),
      .o_bit_valid (o_decode_bit_valid),
      .o_msg_valid (o_decode_msg_valid)
  );

  // DHK_PAMS
  pams_cmd_t pams_cmd;
  key_sh_t [1:0] key_prime_r;
  key_sh_t [1:0] key_bar_r;

  assign pams_cmd.op = pams_op_e'(i_pams_op);
  assign pams_cmd.d  = width_t'(i_pams_d);

  always_ff @(posedge i_clk) begin
    if (i_pams_key_load) begin
      key_prime_r <= noise.pams_key_prime;
      key_bar_r   <= noise.pams_key_bar;
    end
  end

  dhk_pams_miter u_pams (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cmd_valid (i_pams_cmd_valid),
      .i_cmd       (pams_cmd),
      .i_coef_valid(i_pams_coef_valid),
      .i_coef      (pams_coef),
      .i_code      (noise.pams_code),
      .i_rand      (noise.pams_rand),
      .i_key_prime (key_prime_r),
      .i_key_bar   (key_bar_r),
      .o_fault     (o_pams_fault),
      .o_key_valid (o_pams_key_valid)
  );

endmodule
