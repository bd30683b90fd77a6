// Cover points of the key-bus offer: taken at once, taken at the last moment, withdrawn.
module dhk_cover_keybus (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_valid,
    input logic        i_ready,
    input logic [31:0] i_timeout
);

  // OFFER AGE
  logic [31:0] age;  // cycles the offer has been up before this one
  logic valid_q;
  logic taken_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age <= '0;
      valid_q <= 1'b0;
      taken_q <= 1'b0;
    end else begin
      age <= i_valid ? age + 1'b1 : '0;
      valid_q <= i_valid;
      taken_q <= i_valid && i_ready;
    end
  end

  // COVER POINTS
  c_keybus_taken_first : cover property (@(posedge i_clk) i_rst_n && i_valid && i_ready && age == '0);
  c_keybus_taken_last :
  cover property (@(posedge i_clk) i_rst_n && i_valid && i_ready && i_timeout > 1 && age == i_timeout - 1);
  c_keybus_not_taken : cover property (@(posedge i_clk) i_rst_n && valid_q && !i_valid && !taken_q);

endmodule

bind dhk_keyslot dhk_cover_keybus u_cover_keybus (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_valid  (o_kb_valid),
    .i_ready  (i_kb_ready),
    .i_timeout(i_kb_timeout)
);
