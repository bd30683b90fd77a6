// Reset and equality assertion forms shared by the two-copy unit miters.
`ifndef DHK_MITER_RULES_SVH
`define DHK_MITER_RULES_SVH

`ifdef FORMAL
`define DHK_MITER_RESET \
  logic started_r = 1'b0; \
  always_ff @(posedge i_clk) started_r <= 1'b1; \
  always_comb begin \
    if (!started_r) assume (!i_rst_n); \
  end

`define DHK_MITER_SAME(name, same) \
  name : \
  assert property (@(posedge i_clk) !started_r || same);
`else
`define DHK_MITER_RESET \
  logic reset_seen_r; \
  always_ff @(posedge i_clk) begin \
    if (!i_rst_n) reset_seen_r <= 1'b1; \
  end

`define DHK_MITER_SAME(name, same) \
  name : \
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) same);
`endif

`endif
