// Two message decoders on one command and coefficient stream, each with its own data.
`include "dhk_miter_rules.svh"

module dhk_decode_miter
  import dhk_pkg::*;
  import dhk_decode_pkg::*;
#(
    localparam int unsigned COPIES = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // SHARED CONTROL
    input logic        i_cmd_valid,
    input decode_cmd_t i_cmd,
    input logic        i_coef_valid,

    // DATA OF EACH COPY
    input coef_sh_t [COPIES-1:0]                    i_coef,
    input logic     [COPIES-1:0][RAND_W_DECODE-1:0] i_rand,

    // COMPARED OUTPUTS
    output logic [COPIES-1:0] o_fault,
    output logic [COPIES-1:0] o_bit_valid,
    output logic [COPIES-1:0] o_msg_valid
);

  // DATA OUTPUTS, not compared
  bit_sh_t [COPIES-1:0] bits;
  key_sh_t [COPIES-1:0] message;

  for (genvar c = 0; c < COPIES; c++) begin : g_copy
    dhk_decode u_decode (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_cmd_valid (i_cmd_valid),
        .i_cmd       (i_cmd),
        .o_fault     (o_fault[c]),
        .i_coef_valid(i_coef_valid),
        .i_coef      (i_coef[c]),
        .i_rand      (i_rand[c]),
        .o_bit_valid (o_bit_valid[c]),
        .o_bit       (bits[c]),
        .o_msg_valid (o_msg_valid[c]),
        .o_msg       (message[c])
    );
  end

  // PROPERTIES
  logic p_fault;
  logic p_bit_valid;
  logic p_msg_valid;
  logic p_lane_tokens;
  logic p_count;
  logic p_msg_state;
  logic p_fault_state;

  assign p_fault = o_fault[0] == o_fault[1];
  assign p_bit_valid = o_bit_valid[0] == o_bit_valid[1];
  assign p_msg_valid = o_msg_valid[0] == o_msg_valid[1];

  // STATE OF BOTH COPIES
  // Equal control registers are the induction invariant. These are every register of dhk_decode
  // that reaches a compared output.
  `define SAME(path) (g_copy[0].u_decode.path == g_copy[1].u_decode.path)

  assign p_lane_tokens = `SAME(u_lane.valid_r);
  assign p_count = `SAME(count_r);
  assign p_msg_state = `SAME(msg_valid_r);
  assign p_fault_state = `SAME(fault_r);

  `undef SAME

  // ASSERTIONS
  `DHK_MITER_RESET

  `DHK_MITER_SAME(a_fault, p_fault)
  `DHK_MITER_SAME(a_bit_valid, p_bit_valid)
  `DHK_MITER_SAME(a_msg_valid, p_msg_valid)
  `DHK_MITER_SAME(a_lane_tokens, p_lane_tokens)
  `DHK_MITER_SAME(a_count, p_count)
  `DHK_MITER_SAME(a_msg_state, p_msg_state)
  `DHK_MITER_SAME(a_fault_state, p_fault_state)

endmodule
