// Two comparison units on one command and coefficient stream, each with its own data.
`include "dhk_miter_rules.svh"

module dhk_pams_miter
  import dhk_pkg::*;
  import dhk_lane_pkg::*;
  import dhk_pams_pkg::*;
#(
    localparam int unsigned COPIES = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // SHARED CONTROL
    input logic      i_cmd_valid,
    input pams_cmd_t i_cmd,
    input logic      i_coef_valid,

    // DATA OF EACH COPY
    input coef_sh_t [COPIES-1:0]                  i_coef,
    input code_t    [COPIES-1:0]                  i_code,
    input logic     [COPIES-1:0][RAND_W_PAMS-1:0] i_rand,
    input key_sh_t  [COPIES-1:0]                  i_key_prime,
    input key_sh_t  [COPIES-1:0]                  i_key_bar,

    // COMPARED OUTPUTS
    output logic [COPIES-1:0] o_fault,
    output logic [COPIES-1:0] o_key_valid
);

  key_sh_t [COPIES-1:0] key;  // data, not compared

  for (genvar c = 0; c < COPIES; c++) begin : g_copy
    dhk_pams u_pams (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_cmd_valid (i_cmd_valid),
        .i_cmd       (i_cmd),
        .o_fault     (o_fault[c]),
        .i_coef_valid(i_coef_valid),
        .i_coef      (i_coef[c]),
        .i_code      (i_code[c]),
        .i_rand      (i_rand[c]),
        .i_key_prime (i_key_prime[c]),
        .i_key_bar   (i_key_bar[c]),
        .o_key_valid (o_key_valid[c]),
        .o_key       (key[c])
    );
  end

  // PROPERTIES
  logic p_fault;
  logic p_key_valid;
  logic p_busy;
  logic p_step;
  logic p_key_state;
  logic p_lane_tokens;
  logic p_flag_tokens;
  logic p_fault_state;

  assign p_fault = o_fault[0] == o_fault[1];
  assign p_key_valid = o_key_valid[0] == o_key_valid[1];

  // STATE OF BOTH COPIES
  // Equal control registers are the induction invariant. These are every register of dhk_pams
  // that reaches a compared output.
  `define SAME(path) (g_copy[0].u_pams.path == g_copy[1].u_pams.path)

  assign p_busy = `SAME(busy_r);
  assign p_step = `SAME(step_r);
  assign p_key_state = `SAME(key_valid_r);
  assign p_lane_tokens = `SAME(u_lane.valid_r);
  assign p_flag_tokens = `SAME(flag_sent_r);
  assign p_fault_state = `SAME(fault_r);

  `undef SAME

  // ASSERTIONS
  `DHK_MITER_RESET

  `DHK_MITER_SAME(a_fault, p_fault)
  `DHK_MITER_SAME(a_key_valid, p_key_valid)
  `DHK_MITER_SAME(a_busy, p_busy)
  `DHK_MITER_SAME(a_step, p_step)
  `DHK_MITER_SAME(a_key_state, p_key_state)
  `DHK_MITER_SAME(a_lane_tokens, p_lane_tokens)
  `DHK_MITER_SAME(a_flag_tokens, p_flag_tokens)
  `DHK_MITER_SAME(a_fault_state, p_fault_state)

endmodule
