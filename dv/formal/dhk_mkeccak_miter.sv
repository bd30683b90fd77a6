// Two masked Keccak units on one command and handshake stream, each with its own data.
`include "dhk_miter_rules.svh"

module dhk_mkeccak_miter
  import dhk_pkg::*;
  import dhk_mkeccak_pkg::*;
#(
    localparam int unsigned COPIES = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // SHARED CONTROL
    input logic    i_cmd_valid,
    input mk_cmd_t i_cmd,
    input logic    i_pub_valid,

    // DATA OF EACH COPY
    input key_sh_t [COPIES-1:0]                     i_seed,
    input word64_t [COPIES-1:0]                     i_pub_word,
    input logic    [COPIES-1:0][RAND_W_MKECCAK-1:0] i_rand,

    // COMPARED OUTPUTS
    output logic [COPIES-1:0] o_fault,
    output logic [COPIES-1:0] o_busy,
    output logic [COPIES-1:0] o_done,
    output logic [COPIES-1:0] o_pub_req,
    output logic [COPIES-1:0] o_rand_req,
    output logic [COPIES-1:0] o_lane_valid,
    output logic [COPIES-1:0] o_rho_valid
);

  // DATA OUTPUTS, not compared
  key_sh_t [COPIES-1:0] key_low;
  key_sh_t [COPIES-1:0] key_high;
  word64_sh_t [COPIES-1:0] lane;
  key_t [COPIES-1:0] rho;

  for (genvar c = 0; c < COPIES; c++) begin : g_copy
    dhk_mkeccak u_mkeccak (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_cmd_valid (i_cmd_valid),
        .i_cmd       (i_cmd),
        .o_fault     (o_fault[c]),
        .o_busy      (o_busy[c]),
        .o_done      (o_done[c]),
        .i_seed      (i_seed[c]),
        .o_pub_req   (o_pub_req[c]),
        .i_pub_valid (i_pub_valid),
        .i_pub_word  (i_pub_word[c]),
        .o_rand_req  (o_rand_req[c]),
        .i_rand      (i_rand[c]),
        .o_key_low   (key_low[c]),
        .o_key_high  (key_high[c]),
        .o_lane_valid(o_lane_valid[c]),
        .o_lane      (lane[c]),
        .o_rho_valid (o_rho_valid[c]),
        .o_rho       (rho[c])
    );
  end

  // PROPERTIES
  logic p_fault;
  logic p_busy;
  logic p_done;
  logic p_pub_req;
  logic p_rand_req;
  logic p_lane_valid;
  logic p_rho_valid;
  logic p_command;
  logic p_phase;
  logic p_slot;
  logic p_block;
  logic p_word;
  logic p_round;
  logic p_step;
  logic p_gap;
  logic p_finish;
  logic p_rand_state;
  logic p_lane_state;
  logic p_fault_state;

  assign p_fault = o_fault[0] == o_fault[1];
  assign p_busy = o_busy[0] == o_busy[1];
  assign p_done = o_done[0] == o_done[1];
  assign p_pub_req = o_pub_req[0] == o_pub_req[1];
  assign p_rand_req = o_rand_req[0] == o_rand_req[1];
  assign p_lane_valid = o_lane_valid[0] == o_lane_valid[1];
  assign p_rho_valid = o_rho_valid[0] == o_rho_valid[1];

  // STATE OF BOTH COPIES
  // Equal control registers are the induction invariant. These are every register of dhk_mkeccak
  // that reaches a compared output.
  `define SAME(path) (g_copy[0].u_mkeccak.path == g_copy[1].u_mkeccak.path)

  assign p_command = `SAME(cmd_r);
  assign p_phase = `SAME(phase_r);
  assign p_slot = `SAME(slot_r);
  assign p_block = `SAME(block_r);
  assign p_word = `SAME(word_r);
  assign p_round = `SAME(round_r);
  assign p_step = `SAME(step_r);
  assign p_gap = `SAME(gap_r);
  assign p_finish = `SAME(finish_r);
  assign p_rand_state = `SAME(rand_req_r);
  assign p_lane_state = `SAME(lane_valid_r);
  assign p_fault_state = `SAME(fault_r);

  `undef SAME

  // ASSERTIONS
  `DHK_MITER_RESET

  `DHK_MITER_SAME(a_fault, p_fault)
  `DHK_MITER_SAME(a_busy, p_busy)
  `DHK_MITER_SAME(a_done, p_done)
  `DHK_MITER_SAME(a_pub_req, p_pub_req)
  `DHK_MITER_SAME(a_rand_req, p_rand_req)
  `DHK_MITER_SAME(a_lane_valid, p_lane_valid)
  `DHK_MITER_SAME(a_rho_valid, p_rho_valid)
  `DHK_MITER_SAME(a_command, p_command)
  `DHK_MITER_SAME(a_phase, p_phase)
  `DHK_MITER_SAME(a_slot, p_slot)
  `DHK_MITER_SAME(a_block, p_block)
  `DHK_MITER_SAME(a_word, p_word)
  `DHK_MITER_SAME(a_round, p_round)
  `DHK_MITER_SAME(a_step, p_step)
  `DHK_MITER_SAME(a_gap, p_gap)
  `DHK_MITER_SAME(a_finish, p_finish)
  `DHK_MITER_SAME(a_rand_state, p_rand_state)
  `DHK_MITER_SAME(a_lane_state, p_lane_state)
  `DHK_MITER_SAME(a_fault_state, p_fault_state)

endmodule
