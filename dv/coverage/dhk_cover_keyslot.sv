// Cover points of the keyslot command port.
module dhk_cover_keyslot (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_slip    // command dropped, its store busy
);

  c_keyslot_command_while_busy :
  cover property (@(posedge i_clk) i_rst_n && i_slip);

endmodule

bind dhk_keyslot dhk_cover_keyslot u_cover_keyslot (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_slip (cmd_slip)
);
