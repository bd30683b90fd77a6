// One share engine of dhk_poly with its controller, for the engine test.
module tb_poly_engine
  import dhk_pkg::*;
  import dhk_poly_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_cmd_valid,
    input  logic  [3:0] i_op,
    input  logic  [2:0] i_dst,
    input  logic  [2:0] i_src_a,
    input  logic  [2:0] i_src_b,
    input  logic        i_accumulate,
    input  logic  [2:0] i_stream_select,
    input  coef_t       i_stream,
    input  coef_t       i_load_stream,
    output logic        o_busy,
    output logic        o_out_valid,
    output coef_t       o_out
);

  poly_cmd_t cmd;
  poly_ctl_t ctl;
  poly_stream_e stream_select;
  poly_stream_e load_select;
  logic addend;
  logic unmask_en;
  logic pub_valid;

  always_comb begin
    cmd = '0;
    cmd.op = poly_op_e'(i_op);
    cmd.dst = i_dst;
    cmd.src_a = i_src_a;
    cmd.src_b = i_src_b;
    cmd.accumulate = i_accumulate;
    cmd.stream = poly_stream_e'(i_stream_select);
  end

  dhk_poly_ctrl u_ctrl (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cmd_valid  (i_cmd_valid),
      .i_cmd        (cmd),
      .o_fault      (),
      .o_stream     (stream_select),
      .o_load_stream(load_select),
      .o_addend     (addend),
      .o_busy       (o_busy),
      .o_ctl        (ctl),
      .o_unmask_en  (unmask_en),
      .o_out_valid  (o_out_valid),
      .o_pub_valid  (pub_valid)
  );

  dhk_poly_engine u_engine (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_ctl        (ctl),
      .i_stream     (ctl.stream_take ? i_stream : '0),
      .i_load_stream(ctl.load_take ? i_load_stream : '0),
      .o_out        (o_out)
  );

`ifndef SYNTHESIS
  a_unmask_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !unmask_en && !pub_valid);
  a_stream_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid && !o_busy |=> (poly_op_e'($past(
      i_op
  )) == POLY_LOAD ? load_select : stream_select) == poly_stream_e'($past(
      i_stream_select
  )));
  a_no_addend :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !addend);
`endif

endmodule
