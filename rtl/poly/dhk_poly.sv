// Three-share polynomial unit: NTT, inverse NTT, base multiplication and slot arithmetic.
module dhk_poly
  import dhk_pkg::*;
  import dhk_poly_pkg::*;
(
    input  logic      i_clk,
    input  logic      i_rst_n,
    // command
    input  logic      i_cmd_valid,
    input  poly_cmd_t i_cmd,
    output logic      o_busy,
    output logic      o_fault,              // a command was dropped
    // public streams
    input  logic      i_dma_valid,
    input  coef_t     i_dma_coef,
    input  logic      i_xof_valid,
    input  coef_t     i_xof_coef,
    input  logic      i_keyslot_pub_valid,
    input  coef_t     i_keyslot_pub_coef,
    // shared streams
    input  logic      i_cbd_valid,
    input  coef_sh_t  i_cbd_coef,
    input  logic      i_keyslot_valid,
    input  coef_sh_t  i_keyslot_coef,
    // slot out, as shares and through the unmask point
    output logic      o_out_valid,
    output coef_sh_t  o_out_coef,
    output logic      o_pub_valid,
    output coef_t     o_pub_coef
);

  // CONTROL
  poly_stream_e stream_select;
  poly_stream_e load_select;
  logic addend;
  poly_ctl_t ctl;
  logic unmask_en;

  dhk_poly_ctrl u_ctrl (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cmd_valid  (i_cmd_valid),
      .i_cmd        (i_cmd),
      .o_fault      (o_fault),
      .o_stream     (stream_select),
      .o_load_stream(load_select),
      .o_addend     (addend),
      .o_busy       (o_busy),
      .o_ctl        (ctl),
      .o_unmask_en  (unmask_en),
      .o_out_valid  (o_out_valid),
      .o_pub_valid  (o_pub_valid)
  );

  // SHARE ENGINES
  // Engine i sees public data and share i only. A public addend goes to engine 0 and the
  // other engines load zero in the same step.
  coef_sh_t engine_out;

  function automatic coef_t stream_of(poly_stream_e select, coef_t dma, coef_t xof,
                                      coef_t keyslot_pub, coef_t cbd, coef_t keyslot);
    unique case (select)
      STREAM_DMA: stream_of = dma;
      STREAM_XOF: stream_of = xof;
      STREAM_KEYSLOT_PUB: stream_of = keyslot_pub;
      STREAM_CBD, STREAM_CBD_HALF, STREAM_CBD_SPLIT: stream_of = cbd;
      STREAM_KEYSLOT: stream_of = keyslot;
      default: stream_of = '0;
    endcase
  endfunction

  for (genvar i = 0; i < SHARES; i++) begin : g_engine
    coef_t stream;
    coef_t load_stream;

    always_comb begin
      stream = '0;
      if (ctl.stream_take) begin
        stream = stream_of(
          stream_select,
          i_dma_coef,
          i_xof_coef,
          i_keyslot_pub_coef,
          i_cbd_coef[i],
          i_keyslot_coef[i]
        );
      end
      load_stream = '0;
      if (ctl.load_take && !(addend && i != 0)) begin
        load_stream = stream_of(load_select, i_dma_coef, i_xof_coef, i_keyslot_pub_coef,
                                i_cbd_coef[i], i_keyslot_coef[i]);
      end
    end

    dhk_poly_engine u_engine (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_ctl        (ctl),
        .i_stream     (stream),
        .i_load_stream(load_stream),
        .o_out        (engine_out[i])
    );
  end

  assign o_out_coef = engine_out;

  // UNMASK POINT
  dhk_unmask_arith u_unmask (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (unmask_en),
      .i_x    (engine_out),
      .o_x    (o_pub_coef)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  function automatic logic valid_of(poly_stream_e select, logic dma, logic xof, logic keyslot_pub,
                                    logic cbd, logic keyslot);
    unique case (select)
      STREAM_DMA: valid_of = dma;
      STREAM_XOF: valid_of = xof;
      STREAM_KEYSLOT_PUB: valid_of = keyslot_pub;
      STREAM_CBD, STREAM_CBD_HALF, STREAM_CBD_SPLIT: valid_of = cbd;
      STREAM_KEYSLOT: valid_of = keyslot;
      default: valid_of = 1'b0;
    endcase
  endfunction

  a_stream_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ctl.stream_take |-> valid_of(
      stream_select, i_dma_valid, i_xof_valid, i_keyslot_pub_valid, i_cbd_valid, i_keyslot_valid
  ));
  a_load_stream_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ctl.load_take |-> valid_of(
      load_select, i_dma_valid, i_xof_valid, i_keyslot_pub_valid, i_cbd_valid, i_keyslot_valid
  ));
  a_stream_canonical :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ctl.stream_take |-> g_engine[0].stream < coef_t'(Q) && g_engine[1].stream < coef_t'(Q)
      && g_engine[2].stream < coef_t'(Q));
  a_load_stream_canonical :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ctl.load_take |-> g_engine[0].load_stream < coef_t'(Q)
      && g_engine[1].load_stream < coef_t'(Q) && g_engine[2].load_stream < coef_t'(Q));
  a_pub_zero_when_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_pub_valid |-> o_pub_coef == '0);
  a_out_canonical :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      engine_out[0] < coef_t'(Q) && engine_out[1] < coef_t'(Q) && engine_out[2] < coef_t'(Q));

  // LATENCY
  // The sequencer issues the producer or consumer of every stream at these offsets of
  // dhk_poly_pkg, so the stream windows of the engines are held to them. POLY_CLEAR cuts them.
  logic take;
  logic take_load;
  logic clear;

  assign take = u_ctrl.accept;
  assign take_load = u_ctrl.load_accept;
  assign clear = u_ctrl.clear;

  a_store_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
      take && i_cmd.op == POLY_STORE |->
      ##1 !o_out_valid [* STREAM_OUT_START - 1] ##1 o_out_valid [* N] ##1 !o_out_valid);
  a_store_unmask_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
      take && i_cmd.op == POLY_STORE && i_cmd.unmask |->
      ##1 !o_pub_valid [* PUB_OUT_START - 1] ##1 o_pub_valid [* N] ##1 !o_pub_valid);
  a_mul_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
      take && i_cmd.op == POLY_MUL |->
      ##1 !ctl.stream_take [* STREAM_IN_START - 1] ##1 ctl.stream_take [* N] ##1 !ctl.stream_take);
  a_load_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
      take_load && i_cmd.stream == STREAM_DMA |->
      ##1 !ctl.load_take [* STREAM_IN_START - 1] ##1 ctl.load_take [* N] ##1 !ctl.load_take);
  a_half_load_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
      take_load && i_cmd.stream inside {STREAM_CBD_HALF, STREAM_CBD_SPLIT}
      |-> ##1 !ctl.load_take [* STREAM_IN_START - 1] ##1 ctl.load_take ##1 !ctl.load_take
      ##1 ctl.load_take);
`endif

endmodule
