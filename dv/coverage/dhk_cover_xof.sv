// Cover points of the public Keccak command port.
module dhk_cover_xof (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_slip,       // command dropped while busy
    input logic i_clear_busy  // XOF_CLEAR while a command runs
);

  c_xof_command_while_busy :
  cover property (@(posedge i_clk) i_rst_n && i_slip);
  c_xof_clear_while_busy :
  cover property (@(posedge i_clk) i_rst_n && i_clear_busy);

endmodule

bind dhk_xof dhk_cover_xof u_cover_xof (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_slip      (cmd_slip),
    .i_clear_busy(clear && o_busy)
);
