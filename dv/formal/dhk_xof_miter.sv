// Two public Keccak units on one command and word timing, each with its own rho and ek.
`include "dhk_miter_rules.svh"

module dhk_xof_miter
  import dhk_pkg::*;
  import dhk_xof_pkg::*;
#(
    localparam int unsigned COPIES = 2
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_cmd_valid,
    input xof_cmd_t              i_cmd,
    input logic                  i_word_valid,
    input word64_t  [COPIES-1:0] i_word,

    // HANDSHAKES OF BOTH COPIES
    output logic [COPIES-1:0] o_busy,
    output logic [COPIES-1:0] o_done,
    output logic [COPIES-1:0] o_fault,
    output logic [COPIES-1:0] o_coef_valid,
    output logic [COPIES-1:0] o_hash_valid,
    output logic [COPIES-1:0] o_limit
);

  localparam logic [2:0] PHASE_TAIL = 3'd4;  // PH_TAIL of dhk_xof

  // OUTPUTS OF BOTH COPIES
  logic [COPIES-1:0] busy;
  logic [COPIES-1:0] done;
  logic [COPIES-1:0] fault;
  logic [COPIES-1:0] coef_valid;
  logic [COPIES-1:0] hash_valid;
  logic [COPIES-1:0] limit;
  logic [COPIES-1:0] short_sample;  // SampleNTT ends with fewer than N values

  assign o_busy = busy;
  assign o_done = done;
  assign o_fault = fault;
  assign o_coef_valid = coef_valid;
  assign o_hash_valid = hash_valid;
  assign o_limit = limit;

  for (genvar c = 0; c < COPIES; c++) begin : g_copy
    coef_t coef;
    logic [255:0] hash;

    dhk_xof u_xof (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_cmd_valid (i_cmd_valid),
        .i_cmd       (i_cmd),
        .o_busy      (busy[c]),
        .o_done      (done[c]),
        .o_fault     (fault[c]),
        .i_word_valid(i_word_valid),
        .i_word      (i_word[c]),
        .o_coef_valid(coef_valid[c]),
        .o_coef      (coef),
        .o_hash_valid(hash_valid[c]),
        .o_hash      (hash),
        .o_limit     (limit[c])
    );

    assign short_sample[c] = u_xof.phase_r == PHASE_TAIL && u_xof.count_nxt != 9'(N);
  end

  // CONTROL STATE OF BOTH COPIES
  // The accepted count, the staging level and the write address follow the accept pattern
  // and are left out.
  logic same_state;

  assign same_state = g_copy[0].u_xof.op_r == g_copy[1].u_xof.op_r
      && g_copy[0].u_xof.pset_r == g_copy[1].u_xof.pset_r
      && g_copy[0].u_xof.phase_r == g_copy[1].u_xof.phase_r
      && g_copy[0].u_xof.round_r == g_copy[1].u_xof.round_r
      && g_copy[0].u_xof.block_r == g_copy[1].u_xof.block_r
      && g_copy[0].u_xof.step_r == g_copy[1].u_xof.step_r
      && g_copy[0].u_xof.limit_r == g_copy[1].u_xof.limit_r
      && g_copy[0].u_xof.hash_last_r == g_copy[1].u_xof.hash_last_r
      && g_copy[0].u_xof.word_count_r == g_copy[1].u_xof.word_count_r
      && g_copy[0].u_xof.block_word_r == g_copy[1].u_xof.block_word_r
      && g_copy[0].u_xof.block_full_r == g_copy[1].u_xof.block_full_r
      && g_copy[0].u_xof.block_last_r == g_copy[1].u_xof.block_last_r
      && g_copy[0].u_xof.cand_valid_r == g_copy[1].u_xof.cand_valid_r
      && g_copy[0].u_xof.fill_buffer_r == g_copy[1].u_xof.fill_buffer_r
      && g_copy[0].u_xof.drain_active_r == g_copy[1].u_xof.drain_active_r
      && g_copy[0].u_xof.drain_buffer_r == g_copy[1].u_xof.drain_buffer_r
      && g_copy[0].u_xof.drain_count_r == g_copy[1].u_xof.drain_count_r
      && g_copy[0].u_xof.select_valid_r == g_copy[1].u_xof.select_valid_r
      && g_copy[0].u_xof.select_r == g_copy[1].u_xof.select_r
      && g_copy[0].u_xof.coef_valid_r == g_copy[1].u_xof.coef_valid_r;

  // PROPERTIES
  // XOF_LIMIT is decided by rho, which is public, and software is told the outcome.
  `DHK_MITER_ASSUME(m_limit_public, short_sample[0] == short_sample[1])

  `DHK_MITER_START

  `DHK_MITER_EQUAL(a_same_busy, busy[0] == busy[1])
  `DHK_MITER_EQUAL(a_same_done, done[0] == done[1])
  `DHK_MITER_EQUAL(a_same_fault, fault[0] == fault[1])
  `DHK_MITER_EQUAL(a_same_coef_valid, coef_valid[0] == coef_valid[1])
  `DHK_MITER_EQUAL(a_same_hash_valid, hash_valid[0] == hash_valid[1])
  `DHK_MITER_EQUAL(a_same_limit, limit[0] == limit[1])
  `DHK_MITER_EQUAL(a_same_state, same_state)

endmodule
