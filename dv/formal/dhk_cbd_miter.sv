// Two binomial samplers on one command and handshake stream, each with its own data.
`include "dhk_miter_rules.svh"

module dhk_cbd_miter
  import dhk_pkg::*;
  import dhk_cbd_pkg::*;
#(
    localparam int unsigned COPIES = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // SHARED CONTROL
    input logic     i_cmd_valid,
    input cbd_cmd_t i_cmd,
    input logic     i_lane_valid,
    input logic     i_bit_valid,

    // DATA OF EACH COPY
    input word64_sh_t [COPIES-1:0]                    i_lane,
    input bit_sh_t    [COPIES-1:0]                    i_bit,
    input logic       [COPIES-1:0][   CBD_RAND_W-1:0] i_rand,
    input coef_t      [COPIES-1:0][CBD_RES_LANES-1:0] i_res,
    input logic       [COPIES-1:0]                    i_res_underflow,

    // COMPARED OUTPUTS
    output logic [COPIES-1:0] o_fault,
    output logic [COPIES-1:0] o_busy,
    output logic [COPIES-1:0] o_done,
    output logic [COPIES-1:0] o_coef_valid
);

  coef_sh_t [COPIES-1:0] coef;  // data, not compared

  for (genvar c = 0; c < COPIES; c++) begin : g_copy
    dhk_cbd u_cbd (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_cmd_valid    (i_cmd_valid),
        .i_cmd          (i_cmd),
        .o_fault        (o_fault[c]),
        .o_busy         (o_busy[c]),
        .o_done         (o_done[c]),
        .i_lane_valid   (i_lane_valid),
        .i_lane         (i_lane[c]),
        .i_bit_valid    (i_bit_valid),
        .i_bit          (i_bit[c]),
        .i_rand         (i_rand[c]),
        .i_res          (i_res[c]),
        .i_res_underflow(i_res_underflow[c]),
        .o_coef_valid   (o_coef_valid[c]),
        .o_coef         (coef[c])
    );
  end

  // PROPERTIES
  logic p_fault;
  logic p_busy;
  logic p_done;
  logic p_coef_valid;

  assign p_fault = o_fault[0] == o_fault[1];
  assign p_busy = o_busy[0] == o_busy[1];
  assign p_done = o_done[0] == o_done[1];
  assign p_coef_valid = o_coef_valid[0] == o_coef_valid[1];

  // STATE OF BOTH COPIES
  // Equal control registers are the induction invariant. These are every register of dhk_cbd
  // that reaches a compared output.
  `define SAME(path) (g_copy[0].u_cbd.path == g_copy[1].u_cbd.path)

  logic p_run;
  logic p_phase;
  logic p_command;
  logic p_taken;
  logic p_tokens;
  logic p_done_state;
  logic p_level;
  logic p_flush;
  logic p_fault_state;

  assign p_run = `SAME(run_r);
  assign p_phase = `SAME(phase_r);
  assign p_command = `SAME(cmd_r);
  assign p_taken = `SAME(taken_r);
  assign p_tokens = `SAME(valid_r);
  assign p_done_state = `SAME(done_r);
  assign p_level = `SAME(level_r);
  assign p_flush = `SAME(flush_r);
  assign p_fault_state = `SAME(fault_r);

  `undef SAME

  // ASSERTIONS
  `DHK_MITER_RESET

  `DHK_MITER_SAME(a_fault, p_fault)
  `DHK_MITER_SAME(a_busy, p_busy)
  `DHK_MITER_SAME(a_done, p_done)
  `DHK_MITER_SAME(a_coef_valid, p_coef_valid)
  `DHK_MITER_SAME(a_run, p_run)
  `DHK_MITER_SAME(a_phase, p_phase)
  `DHK_MITER_SAME(a_command, p_command)
  `DHK_MITER_SAME(a_taken, p_taken)
  `DHK_MITER_SAME(a_tokens, p_tokens)
  `DHK_MITER_SAME(a_done_state, p_done_state)
  `DHK_MITER_SAME(a_level, p_level)
  `DHK_MITER_SAME(a_flush, p_flush)
  `DHK_MITER_SAME(a_fault_state, p_fault_state)

endmodule
