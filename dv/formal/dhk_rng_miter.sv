// Two random sources on one command and draw schedule, each with its own entropy.
`include "dhk_miter_rules.svh"

module dhk_rng_miter
  import dhk_pkg::*;
  import dhk_rng_pkg::*;
#(
    localparam int unsigned COPIES = 2
) (
    input logic                               i_clk,
    input logic                               i_rst_n,
    input logic                               i_cmd_valid,
    input rng_cmd_t                           i_cmd,
    input logic                               i_abort,
    input logic                               i_es_valid,
    input logic                               i_es_error,
    input rand_alloc_t                        i_alloc,
    input logic        [COPIES-1:0][ES_W-1:0] i_es_data
);

  // OUTPUTS OF BOTH COPIES
  logic [COPIES-1:0] busy;
  logic [COPIES-1:0] done;
  logic [COPIES-1:0] fault;
  logic [COPIES-1:0] es_ready;
  logic [COPIES-1:0] es_failure;
  logic [COPIES-1:0] underflow;
  logic [COPIES-1:0][RESIDUE_LANES-1:0] res_valid;
  logic [COPIES-1:0] seed_valid;

  for (genvar c = 0; c < COPIES; c++) begin : g_copy
    logic [RAND_W_MKECCAK-1:0] rand_mkeccak;
    logic [RAND_W_PAMS-1:0] rand_pams;
    logic [RAND_W_DECODE-1:0] rand_decode;
    logic [RAND_W_CBD-1:0] rand_cbd;
    logic [RAND_W_KEYSLOT-1:0] rand_keyslot;
    coef_t [RESIDUE_LANES-1:0] res;
    coef_t [CBD_RESIDUES-1:0] res_cbd;
    key_sh_t seed;
    key_sh_t seed_second;

    dhk_rng u_rng (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_cmd_valid    (i_cmd_valid),
        .i_cmd          (i_cmd),
        .o_busy         (busy[c]),
        .o_done         (done[c]),
        .o_fault        (fault[c]),
        .i_abort        (i_abort),
        .i_es_valid     (i_es_valid),
        .o_es_ready     (es_ready[c]),
        .i_es_data      (i_es_data[c]),
        .i_es_error     (i_es_error),
        .o_es_failure   (es_failure[c]),
        .o_rng_underflow(underflow[c]),
        .i_alloc        (i_alloc),
        .o_rand_mkeccak (rand_mkeccak),
        .o_rand_pams    (rand_pams),
        .o_rand_decode  (rand_decode),
        .o_rand_cbd     (rand_cbd),
        .o_rand_keyslot (rand_keyslot),
        .o_res_valid    (res_valid[c]),
        .o_res          (res),
        .o_res_cbd      (res_cbd),
        .o_seed_valid   (seed_valid[c]),
        .o_seed         (seed),
        .o_seed_second  (seed_second)
    );
  end

  // ACCEPT PATTERN
  // Which keystream chunks fall below q decides the buffer levels and so the underflow
  // flag. The keystream comes from entropy alone, never from a key or ciphertext.
  logic same_accept;

  assign same_accept = g_copy[0].u_rng.u_residue.chunk_keep == g_copy[1].u_rng.u_residue.chunk_keep
      && g_copy[0].u_rng.u_cbd.cbd_keep == g_copy[1].u_rng.u_cbd.cbd_keep;

  // CONTROL STATE OF BOTH COPIES
  logic same_state;

  assign same_state = g_copy[0].u_rng.state_r == g_copy[1].u_rng.state_r
      && g_copy[0].u_rng.word_r == g_copy[1].u_rng.word_r
      && g_copy[0].u_rng.cycle_r == g_copy[1].u_rng.cycle_r
      && g_copy[0].u_rng.pair_r == g_copy[1].u_rng.pair_r
      && g_copy[0].u_rng.group_r == g_copy[1].u_rng.group_r
      && g_copy[0].u_rng.group_word_r == g_copy[1].u_rng.group_word_r
      && g_copy[0].u_rng.cbd_tail_r == g_copy[1].u_rng.cbd_tail_r
      && g_copy[0].u_rng.seeded_r == g_copy[1].u_rng.seeded_r
      && g_copy[0].u_rng.u_residue.count_r == g_copy[1].u_rng.u_residue.count_r
      && g_copy[0].u_rng.u_cbd.cbd_pending_r == g_copy[1].u_rng.u_cbd.cbd_pending_r
      && g_copy[0].u_rng.u_cbd.cbd_count_r == g_copy[1].u_rng.u_cbd.cbd_count_r
      && g_copy[0].u_rng.u_cbd.cbd_write_r == g_copy[1].u_rng.u_cbd.cbd_write_r
      && g_copy[0].u_rng.u_cbd.cbd_block_r == g_copy[1].u_rng.u_cbd.cbd_block_r;

  // PROPERTIES
  // The accept pattern follows the entropy, which is independent of every key.
  `DHK_MITER_ASSUME(m_accept_public, same_accept)

  `DHK_MITER_START

  `DHK_MITER_EQUAL(a_same_busy, busy[0] == busy[1])
  `DHK_MITER_EQUAL(a_same_done, done[0] == done[1])
  `DHK_MITER_EQUAL(a_same_fault, fault[0] == fault[1])
  `DHK_MITER_EQUAL(a_same_es_ready, es_ready[0] == es_ready[1])
  `DHK_MITER_EQUAL(a_same_es_failure, es_failure[0] == es_failure[1])
  `DHK_MITER_EQUAL(a_same_underflow, underflow[0] == underflow[1])
  `DHK_MITER_EQUAL(a_same_res_valid, res_valid[0] == res_valid[1])
  `DHK_MITER_EQUAL(a_same_seed_valid, seed_valid[0] == seed_valid[1])
  `DHK_MITER_EQUAL(a_same_state, same_state)

endmodule
