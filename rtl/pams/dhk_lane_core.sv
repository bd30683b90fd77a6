// Masked test of Compress_d(x) == c for one coefficient a cycle.
module dhk_lane_core
  import dhk_pkg::*;
  import dhk_lane_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_clear,   // drops every coefficient in flight
    input  logic                        i_valid,
    input  coef_sh_t                    i_x,
    input  code_t                       i_c,
    input  width_t                      i_d,
    input  logic     [ LANE_RAND_W-1:0] i_rand,
    input  logic                        i_ext_en,  // gadgets lent out, lane must be empty
    input  bit_sh_t  [LANE_GADGETS-1:0] i_ext_a,
    input  bit_sh_t  [LANE_GADGETS-1:0] i_ext_b,
    output bit_sh_t  [LANE_GADGETS-1:0] o_ext_c,
    output logic                        o_busy,    // a coefficient in flight
    output logic                        o_valid,
    output bit_sh_t                     o_match
);

  localparam int unsigned WIDE_W = SWITCH_SHIFT + LANE_W + 2;
  localparam int unsigned BOUND_W = COEF_W + 1;  // interval bounds reach 4161 for c = 0
  localparam int unsigned ODD_W = CODE_W + 2;
  localparam int unsigned PROD_W = ODD_W + COEF_W;
  localparam int unsigned SCALE_HI_W = BOUND_W + $clog2(SWITCH_MUL_HI + 1);
  localparam int unsigned SCALE_LO_W = BOUND_W + SWITCH_SPLIT;
  localparam int unsigned MUL_HI_W = COEF_W + $clog2(SWITCH_MUL_HI + 1);
  localparam int unsigned MUL_LO_W = COEF_W + SWITCH_SPLIT;

  // VALID PIPELINE
  // A clear empties the tokens, so the gadget steps close with operands and fresh bits zero
  // together, as at the normal end of a window.
  logic [LANE_LATENCY-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LANE_LATENCY-2:0], i_valid};
    end
  end

  assign o_busy  = valid_r != '0;
  assign o_valid = valid_r[LANE_LATENCY-1];

  if (LANE_LATENCY != LANE_DRAW_LAST + GADGET_LATENCY + 1) begin : g_latency_check
    $error("LANE_LATENCY must follow the last gadget step");
  end

  // Step k of the masked comparison holds a coefficient GADGET_LATENCY k cycles after the
  // carry-save stage.
  logic [LANE_W-1:0] step_valid;

  for (genvar k = 0; k < LANE_W; k++) begin : g_step_valid
    assign step_valid[k] = valid_r[LANE_DRAW_FIRST-1+GADGET_LATENCY*k];
  end

  // PUBLIC INTERVAL BOUNDS
  // Accepted x run from lo = ceil((2c - 1) q / 2^(d+1)) to hi = floor((2c + 1) q / 2^(d+1)).
  // c = 0 is handled as c = 2^d, which puts hi above q and wraps the interval through 2^14.
  logic [ODD_W-2:0] code_wrap;
  logic [ODD_W-1:0] odd_lo;
  logic [ODD_W-1:0] odd_hi;
  logic [PROD_W-1:0] prod_lo_r;
  logic [PROD_W-1:0] prod_hi_r;
  width_t width_r;
  logic over_r;  // c >= 2^d, never matches

  assign code_wrap = (i_c == '0) ? (ODD_W - 1)'(1) << i_d : (ODD_W - 1)'(i_c);
  assign odd_lo = {code_wrap, 1'b0} - ODD_W'(1);
  assign odd_hi = {code_wrap, 1'b1};

  always_ff @(posedge i_clk) begin
    prod_lo_r <= PROD_W'(odd_lo) * PROD_W'(Q);
    prod_hi_r <= PROD_W'(odd_hi) * PROD_W'(Q);
    width_r <= i_d;
    over_r <= ({1'b0, i_c} >> i_d) != '0;
  end

  logic [BOUND_W-1:0] bound_lo_r;
  logic [BOUND_W-1:0] bound_hi_r;
  logic over_d1_r;

  always_ff @(posedge i_clk) begin
    bound_lo_r <= BOUND_W'(prod_lo_r >> (width_r + 1'b1)) + BOUND_W'(1);
    bound_hi_r <= BOUND_W'(prod_hi_r >> (width_r + 1'b1));
    over_d1_r  <= over_r;
  end

  // SWITCHED BOUNDS
  logic [SCALE_HI_W-1:0] scale_lo_hi_r;
  logic [SCALE_LO_W-1:0] scale_lo_lo_r;
  logic [SCALE_HI_W-1:0] scale_hi_hi_r;
  logic [SCALE_LO_W-1:0] scale_hi_lo_r;
  logic over_d2_r;

  always_ff @(posedge i_clk) begin
    scale_lo_hi_r <= SCALE_HI_W'(bound_lo_r) * SCALE_HI_W'(SWITCH_MUL_HI);
    scale_lo_lo_r <= SCALE_LO_W'(bound_lo_r) * SCALE_LO_W'(SWITCH_MUL_LO);
    scale_hi_hi_r <= SCALE_HI_W'(bound_hi_r) * SCALE_HI_W'(SWITCH_MUL_HI);
    scale_hi_lo_r <= SCALE_LO_W'(bound_hi_r) * SCALE_LO_W'(SWITCH_MUL_LO);
    over_d2_r <= over_d1_r;
  end

  // ANCHOR AND THRESHOLD
  // A = F(lo) - 2 and W = F(hi) - F(lo) + 3 with F(x) = floor(x * 2^14 / q). The -2 is folded
  // into the wide sum, so A costs no adder of its own.
  lane_t switched_lo;
  lane_t switched_hi;
  lane_t anchor_r;
  lane_t switched_hi_r;
  logic  over_d3_r;

  assign switched_lo = LANE_W'(((WIDE_W'(scale_lo_hi_r) << SWITCH_SPLIT) + WIDE_W'(scale_lo_lo_r)
      - (WIDE_W'(2) << SWITCH_SHIFT)) >> SWITCH_SHIFT);
  assign switched_hi = LANE_W'(((WIDE_W'(scale_hi_hi_r) << SWITCH_SPLIT) + WIDE_W'(scale_hi_lo_r))
      >> SWITCH_SHIFT);

  always_ff @(posedge i_clk) begin
    anchor_r <= switched_lo;
    switched_hi_r <= switched_hi;
    over_d3_r <= over_d2_r;
  end

  lane_t thresh_r;

  always_ff @(posedge i_clk) begin
    thresh_r <= over_d3_r ? '0 : switched_hi_r - anchor_r + LANE_W'(1);
  end

  // SHARE SWITCHING
  // Each share is switched on its own to y_i = floor(x_i * 2^14 / q). The shares wait two
  // cycles at the input so that y_0 meets the anchor.
  coef_sh_t x_gated;
  coef_sh_t x_d1_r;
  coef_sh_t x_d2_r;
  logic [SHARES-1:0][MUL_HI_W-1:0] mul_hi_r;
  logic [SHARES-1:0][MUL_LO_W-1:0] mul_lo_r;
  lane_sh_t switched_r;
  lane_sh_t operand_r;

  for (genvar i = 0; i < SHARES; i++) begin : g_switch
    lane_t switched;

    assign x_gated[i] = i_valid ? i_x[i] : '0;
    assign switched = LANE_W'(((WIDE_W'(mul_hi_r[i]) << SWITCH_SPLIT) + WIDE_W'(mul_lo_r[i]))
        >> SWITCH_SHIFT);

    always_ff @(posedge i_clk) begin
      x_d1_r[i] <= x_gated[i];
      x_d2_r[i] <= x_d1_r[i];
      mul_hi_r[i] <= MUL_HI_W'(x_d2_r[i]) * MUL_HI_W'(SWITCH_MUL_HI);
      mul_lo_r[i] <= MUL_LO_W'(x_d2_r[i]) * MUL_LO_W'(SWITCH_MUL_LO);
      switched_r[i] <= switched;
    end
  end

  // The public anchor is taken from share 0 only.
  always_ff @(posedge i_clk) begin
    operand_r[0] <= switched_r[0] - anchor_r;
    operand_r[1] <= switched_r[1];
    operand_r[2] <= switched_r[2];
  end

  // MASKED COMPARISON
  dhk_lane_compare u_compare (
      .i_clk       (i_clk),
      .i_operand   (operand_r),
      .i_thresh    (thresh_r),
      .i_rand      (i_rand),
      .i_step_valid(step_valid),
      .i_ext_en    (i_ext_en),
      .i_ext_a     (i_ext_a),
      .i_ext_b     (i_ext_b),
      .o_ext_c     (o_ext_c),
      .o_match     (o_match)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar i = 0; i < SHARES; i++) begin : g_check
    a_input_canonical :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_x[i] < coef_t'(Q));
    a_delay_canonical :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[1] |-> x_d2_r[i] < coef_t'(Q));
  end

  a_width_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> i_d inside {4'd1, 4'd4, 4'd5, 4'd10, 4'd11});
  a_ext_only_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ext_en |-> valid_r == '0 && !i_valid);

  // HELD DRAWS
  // A draw is held when the whole of i_rand keeps its value. A held draw must not meet an
  // operand change, and a fresh-bit input forced to zero must not meet a nonzero b operand.
  // A forced zero is told from a random one where the gadget's own bits of i_rand are nonzero
  // or where i_rand is zero as a whole.
  logic [LANE_RAND_W-1:0] rand_last_r;
  bit_sh_t [LANE_GADGETS-1:0] gadget_a_last_r;
  bit_sh_t [LANE_GADGETS-1:0] gadget_b_last_r;
  logic draw_held;

  always_ff @(posedge i_clk) begin
    rand_last_r <= i_rand;
    gadget_a_last_r <= u_compare.gadget_in_a;
    gadget_b_last_r <= u_compare.gadget_in_b;
  end

  assign draw_held = i_rand == rand_last_r;

  for (genvar g = 0; g < LANE_GADGETS; g++) begin : g_draw_check
    logic [2:0] gadget_rand;
    logic forced_zero;

    assign gadget_rand = u_compare.gadget_rand[3*g+:3];
    assign forced_zero = gadget_rand == '0 && (i_rand[3*g+:3] != '0 || i_rand == '0);

    a_held_draw_operand :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        draw_held && gadget_rand != '0 |->
        u_compare.gadget_in_a[g] == gadget_a_last_r[g] &&
        u_compare.gadget_in_b[g] == gadget_b_last_r[g]);
    a_zero_draw_operand :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        forced_zero |-> u_compare.gadget_in_b[g] == '0);
  end

  // LATENCY
  // dhk_pams and dhk_decode are scheduled from LANE_LATENCY of dhk_lane_pkg.
  a_lane_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_valid |-> ##LANE_LATENCY o_valid);
  a_clear_empties :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |=> valid_r == '0);
`endif

endmodule
