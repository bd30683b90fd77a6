// Reset and assertion forms shared by the two-copy miters.
`ifndef DHK_MITER_RULES_SVH
`define DHK_MITER_RULES_SVH

// In simulation DHK_MITER_SAME holds from the first reset on, and DHK_MITER_EQUAL in every
// cycle outside reset.
`ifdef FORMAL
`define DHK_MITER_START \
  logic started_r = 1'b0; \
  always_ff @(posedge i_clk) started_r <= 1'b1; \
  always_comb begin \
    if (!started_r) assume (!i_rst_n); \
  end

`define DHK_MITER_RESET `DHK_MITER_START

`define DHK_MITER_SAME(name, same) \
  name : \
  assert property (@(posedge i_clk) !started_r || same);

`define DHK_MITER_EQUAL(name, same) \
  name : \
  assert property (@(posedge i_clk) !started_r || (same));

`define DHK_MITER_ASSUME(name, rule) \
  name : \
  assume property (@(posedge i_clk) rule);
`else
`define DHK_MITER_START

`define DHK_MITER_RESET \
  logic reset_seen_r; \
  always_ff @(posedge i_clk) begin \
    if (!i_rst_n) reset_seen_r <= 1'b1; \
  end

`define DHK_MITER_SAME(name, same) \
  name : \
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) same);

`define DHK_MITER_EQUAL(name, same) \
  name : \
  assert property (@(posedge i_clk) disable iff (!i_rst_n) same);

`define DHK_MITER_ASSUME(name, rule) \
  name : \
  assume property (@(posedge i_clk) disable iff (!i_rst_n) rule);
`endif

`endif
