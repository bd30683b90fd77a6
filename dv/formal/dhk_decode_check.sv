// Message decoder with each result bit checked against Compress_1(w) = 1.
module dhk_decode_check
  import dhk_pkg::*;
  import dhk_lane_pkg::*;
  import dhk_decode_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_cmd_valid,
    input  decode_cmd_t                     i_cmd,
    output logic                            o_fault,
    input  logic                            i_coef_valid,
    input  coef_sh_t                        i_coef,
    input  logic        [RAND_W_DECODE-1:0] i_rand,
    output logic                            o_bit_valid,
    output bit_sh_t                         o_bit,
    output logic                            o_msg_valid,
    output key_sh_t                         o_msg
);

  dhk_decode u_decode (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cmd_valid (i_cmd_valid),
      .i_cmd       (i_cmd),
      .o_fault     (o_fault),
      .i_coef_valid(i_coef_valid),
      .i_coef      (i_coef),
      .i_rand      (i_rand),
      .o_bit_valid (o_bit_valid),
      .o_bit       (o_bit),
      .o_msg_valid (o_msg_valid),
      .o_msg       (o_msg)
  );

  // EXPECTED BIT
  // Compress_1(w) = 1 exactly when 2q <= 4w + q < 4q. The wrapped value 3 is out of reach
  // because 4w + q stays below 5q.
  logic [COEF_W+1:0] w_sum;
  coef_t w_value;
  logic [COEF_W+3:0] scaled;
  logic expect_now;
  logic [DECODE_BIT_LATENCY-1:0] expect_r;

  assign w_sum = (COEF_W + 2)'(i_coef[0]) + (COEF_W + 2)'(i_coef[1]) + (COEF_W + 2)'(i_coef[2]);
  assign w_value = (w_sum >= (COEF_W + 2)'(2 * Q)) ? COEF_W'(w_sum - (COEF_W + 2)'(2 * Q))
      : (w_sum >= (COEF_W + 2)'(Q)) ? COEF_W'(w_sum - (COEF_W + 2)'(Q)) : COEF_W'(w_sum);
  assign scaled = ((COEF_W + 4)'(w_value) << 2) + (COEF_W + 4)'(Q);
  assign expect_now = scaled >= (COEF_W + 4)'(2 * Q) && scaled < (COEF_W + 4)'(4 * Q);

  always_ff @(posedge i_clk) begin
    expect_r <= {expect_r[DECODE_BIT_LATENCY-2:0], expect_now};
  end

  // FORMAL PROPERTY
`ifdef FORMAL
`ifdef LANE_FULL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) assume (!i_rst_n);
    if (i_coef_valid) begin
      assume (i_coef[0] < coef_t'(Q));
      assume (i_coef[1] < coef_t'(Q));
      assume (i_coef[2] < coef_t'(Q));
    end
  end

  always_comb begin
    if (i_rst_n && o_bit_valid) begin
      a_formal_bit : assert ((^o_bit) == expect_r[DECODE_BIT_LATENCY-1]);
    end
  end
`else
  dhk_lane_stage_check u_stage_check (
      .i_clk     (i_clk),
      .i_valid   (i_coef_valid),
      .i_x       (i_coef),
      .i_c       (code_t'(1)),
      .i_d       (width_t'(1)),
      .i_bound_lo(u_decode.u_lane.bound_lo_r),
      .i_bound_hi(u_decode.u_lane.bound_hi_r),
      .i_switched(u_decode.u_lane.switched_r),
      .i_anchor  (u_decode.u_lane.anchor_r),
      .i_operand (u_decode.u_lane.operand_r),
      .i_thresh  (u_decode.u_lane.thresh_r)
  );
`endif
`endif

  // ASSERTIONS
`ifndef SYNTHESIS
  a_bit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_bit_valid |-> (^o_bit) == expect_r[DECODE_BIT_LATENCY-1]);
`endif

endmodule
