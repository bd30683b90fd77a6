// Two polynomial units on one command and stream timing, each with its own coefficients.
`include "dhk_miter_rules.svh"

module dhk_poly_miter
  import dhk_pkg::*;
  import dhk_poly_pkg::*;
#(
    localparam int unsigned COPIES = 2
) (
    input logic      i_clk,
    input logic      i_rst_n,
    input logic      i_cmd_valid,
    input poly_cmd_t i_cmd,
    input logic      i_dma_valid,
    input logic      i_xof_valid,
    input logic      i_keyslot_pub_valid,
    input logic      i_cbd_valid,
    input logic      i_keyslot_valid,

    // DATA OF EACH COPY
    input coef_t    [COPIES-1:0] i_dma_coef,
    input coef_t    [COPIES-1:0] i_xof_coef,
    input coef_t    [COPIES-1:0] i_keyslot_pub_coef,
    input coef_sh_t [COPIES-1:0] i_cbd_coef,
    input coef_sh_t [COPIES-1:0] i_keyslot_coef,

    // HANDSHAKES OF BOTH COPIES
    output logic [COPIES-1:0] o_busy,
    output logic [COPIES-1:0] o_fault,
    output logic [COPIES-1:0] o_out_valid,
    output logic [COPIES-1:0] o_pub_valid
);

  // OUTPUTS OF BOTH COPIES
  logic [COPIES-1:0] busy;
  logic [COPIES-1:0] fault;
  logic [COPIES-1:0] out_valid;
  logic [COPIES-1:0] pub_valid;

  assign o_busy = busy;
  assign o_fault = fault;
  assign o_out_valid = out_valid;
  assign o_pub_valid = pub_valid;

  for (genvar c = 0; c < COPIES; c++) begin : g_copy
    coef_sh_t out_coef;
    coef_t pub_coef;

    dhk_poly u_poly (
        .i_clk              (i_clk),
        .i_rst_n            (i_rst_n),
        .i_cmd_valid        (i_cmd_valid),
        .i_cmd              (i_cmd),
        .o_busy             (busy[c]),
        .o_fault            (fault[c]),
        .i_dma_valid        (i_dma_valid),
        .i_dma_coef         (i_dma_coef[c]),
        .i_xof_valid        (i_xof_valid),
        .i_xof_coef         (i_xof_coef[c]),
        .i_keyslot_pub_valid(i_keyslot_pub_valid),
        .i_keyslot_pub_coef (i_keyslot_pub_coef[c]),
        .i_cbd_valid        (i_cbd_valid),
        .i_cbd_coef         (i_cbd_coef[c]),
        .i_keyslot_valid    (i_keyslot_valid),
        .i_keyslot_coef     (i_keyslot_coef[c]),
        .o_out_valid        (out_valid[c]),
        .o_out_coef         (out_coef),
        .o_pub_valid        (pub_valid[c]),
        .o_pub_coef         (pub_coef)
    );
  end

  // ENGINE CONTROL
  // The stream takes, bank enables and addresses, butterfly selects and unmask enable that
  // the controller drives into the share engines.
  logic same_control;

  assign same_control = g_copy[0].u_poly.ctl == g_copy[1].u_poly.ctl
      && g_copy[0].u_poly.stream_select == g_copy[1].u_poly.stream_select
      && g_copy[0].u_poly.load_select == g_copy[1].u_poly.load_select
      && g_copy[0].u_poly.addend == g_copy[1].u_poly.addend
      && g_copy[0].u_poly.unmask_en == g_copy[1].u_poly.unmask_en;

  // CONTROL STATE OF BOTH COPIES
  logic same_state;

  assign same_state = g_copy[0].u_poly.u_ctrl.cmd_r == g_copy[1].u_poly.u_ctrl.cmd_r
      && g_copy[0].u_poly.u_ctrl.busy_r == g_copy[1].u_poly.u_ctrl.busy_r
      && g_copy[0].u_poly.u_ctrl.cycle_r == g_copy[1].u_poly.u_ctrl.cycle_r
      && g_copy[0].u_poly.u_ctrl.load_cmd_r == g_copy[1].u_poly.u_ctrl.load_cmd_r
      && g_copy[0].u_poly.u_ctrl.load_busy_r == g_copy[1].u_poly.u_ctrl.load_busy_r
      && g_copy[0].u_poly.u_ctrl.load_cycle_r == g_copy[1].u_poly.u_ctrl.load_cycle_r
      && g_copy[0].u_poly.u_ctrl.tag_r == g_copy[1].u_poly.u_ctrl.tag_r
      && g_copy[0].u_poly.u_ctrl.read_r == g_copy[1].u_poly.u_ctrl.read_r
      && g_copy[0].u_poly.u_ctrl.ctl_r == g_copy[1].u_poly.u_ctrl.ctl_r
      && g_copy[0].u_poly.u_ctrl.out_valid_r == g_copy[1].u_poly.u_ctrl.out_valid_r
      && g_copy[0].u_poly.u_ctrl.unmask_en_r == g_copy[1].u_poly.u_ctrl.unmask_en_r
      && g_copy[0].u_poly.u_ctrl.pub_valid_r == g_copy[1].u_poly.u_ctrl.pub_valid_r
      && g_copy[0].u_poly.u_ctrl.fault_r == g_copy[1].u_poly.u_ctrl.fault_r;

  // PROPERTIES
  `DHK_MITER_START

  `DHK_MITER_EQUAL(a_same_busy, busy[0] == busy[1])
  `DHK_MITER_EQUAL(a_same_fault, fault[0] == fault[1])
  `DHK_MITER_EQUAL(a_same_out_valid, out_valid[0] == out_valid[1])
  `DHK_MITER_EQUAL(a_same_pub_valid, pub_valid[0] == pub_valid[1])
  `DHK_MITER_EQUAL(a_same_control, same_control)
  `DHK_MITER_EQUAL(a_same_state, same_state)

endmodule
