// Lane core with its recombined result checked against Compress_d(x) == c.
module dhk_lane_check
  import dhk_pkg::*;
  import dhk_lane_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_clear,
    input  logic                       i_valid,
    input  coef_sh_t                   i_x,
    input  code_t                      i_c,
    input  width_t                     i_d,
    input  logic     [LANE_RAND_W-1:0] i_rand,
    output logic                       o_valid,
    output bit_sh_t                    o_match
);

  localparam int unsigned SCALED_W = COEF_W + CODE_W + 3;

  dhk_lane_core u_core (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_clear (i_clear),
      .i_valid (i_valid),
      .i_x     (i_x),
      .i_c     (i_c),
      .i_d     (i_d),
      .i_rand  (i_rand),
      .i_ext_en(1'b0),
      .i_ext_a ('0),
      .i_ext_b ('0),
      .o_ext_c (),
      .o_busy  (),
      .o_valid (o_valid),
      .o_match (o_match)
  );

  // EXPECTED OUTCOME
  // Compress_d(x) = r exactly when 2rq <= 2^(d+1) x + q < 2(r + 1)q, and r is c or c + 2^d
  // because the result is taken mod 2^d. A code of 2^d or more never matches.
  logic [COEF_W+1:0] x_sum;
  coef_t x_value;
  logic [SCALED_W-1:0] scaled;
  logic [SCALED_W-1:0] base_low;
  logic [SCALED_W-1:0] base_wrap;
  logic code_fits;
  logic expect_now;
  logic [LANE_LATENCY-1:0] expect_r;

  assign x_sum = (COEF_W + 2)'(i_x[0]) + (COEF_W + 2)'(i_x[1]) + (COEF_W + 2)'(i_x[2]);
  assign x_value = (x_sum >= (COEF_W + 2)'(2 * Q)) ? COEF_W'(x_sum - (COEF_W + 2)'(2 * Q))
      : (x_sum >= (COEF_W + 2)'(Q)) ? COEF_W'(x_sum - (COEF_W + 2)'(Q)) : COEF_W'(x_sum);
  assign scaled = (SCALED_W'(x_value) << (i_d + 1'b1)) + SCALED_W'(Q);
  assign base_low = SCALED_W'(i_c) * SCALED_W'(2 * Q);
  assign base_wrap = (SCALED_W'(i_c) + (SCALED_W'(1) << i_d)) * SCALED_W'(2 * Q);
  assign code_fits = ({1'b0, i_c} >> i_d) == '0;
  assign expect_now = code_fits && ((scaled >= base_low && scaled < base_low + SCALED_W'(2 * Q))
      || (scaled >= base_wrap && scaled < base_wrap + SCALED_W'(2 * Q)));

  always_ff @(posedge i_clk) begin
    expect_r <= {expect_r[LANE_LATENCY-2:0], expect_now};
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
    assume (i_d == width_t'(`LANE_D));
    if (i_valid) begin
      assume (i_x[0] < coef_t'(Q));
      assume (i_x[1] < coef_t'(Q));
      assume (i_x[2] < coef_t'(Q));
    end
  end

  // Checked in the same step as the output, so a bounded run to LANE_LATENCY + 2 reaches it.
  always_comb begin
    if (i_rst_n && o_valid) begin
      a_formal_match : assert ((^o_match) == expect_r[LANE_LATENCY-1]);
    end
  end
`else
  dhk_lane_stage_check u_stage_check (
      .i_clk     (i_clk),
      .i_valid   (i_valid),
      .i_x       (i_x),
      .i_c       (i_c),
      .i_d       (i_d),
      .i_bound_lo(u_core.bound_lo_r),
      .i_bound_hi(u_core.bound_hi_r),
      .i_switched(u_core.switched_r),
      .i_anchor  (u_core.anchor_r),
      .i_operand (u_core.operand_r),
      .i_thresh  (u_core.thresh_r)
  );
`endif
`endif

  // ASSERTIONS
`ifndef SYNTHESIS
  a_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> (^o_match) == expect_r[LANE_LATENCY-1]);
`endif

endmodule
