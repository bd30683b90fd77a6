// Switching, bounds, anchor and threshold of one lane transaction against their formulas.
module dhk_lane_stage_check
  import dhk_pkg::*;
  import dhk_lane_pkg::*;
(
    input logic                i_clk,
    input logic                i_valid,     // transaction inputs, taken in the first cycle
    input coef_sh_t            i_x,
    input code_t               i_c,
    input width_t              i_d,
    input logic     [COEF_W:0] i_bound_lo,  // dhk_lane_core internals
    input logic     [COEF_W:0] i_bound_hi,
    input lane_sh_t            i_switched,
    input lane_t               i_anchor,
    input lane_sh_t            i_operand,
    input lane_t               i_thresh
);

  localparam int unsigned WIDE_W = 32;
  localparam int unsigned BOUND_AGE = 2;
  localparam int unsigned SWITCH_AGE = 4;
  localparam int unsigned OPERAND_AGE = 5;

  typedef logic [WIDE_W-1:0] wide_t;

  // q f <= 2^14 v < q f + q, so f = floor(v 2^14 / q)
  function automatic logic scaled(wide_t value, wide_t floor_value);
    scaled = floor_value * wide_t'(Q) <= (value << LANE_W) &&
        (value << LANE_W) < floor_value * wide_t'(Q) + wide_t'(Q);
  endfunction

`ifdef FORMAL
  // TRANSACTION
  // One transaction enters in the first cycle. Inputs of every other cycle stay free, so a
  // stage that read the wrong cycle would fail.
  logic [2:0] age_r = '0;
  coef_sh_t x_r;
  code_t c_r;
  width_t d_r;
  logic [COEF_W:0] lo_r;
  logic [COEF_W:0] hi_r;
  lane_sh_t switched_r;
  lane_t anchor_r;

  always_ff @(posedge i_clk) begin
    if (age_r != 3'd7) age_r <= age_r + 3'd1;
    if (age_r == 3'd0) begin
      x_r <= i_x;
      c_r <= i_c;
      d_r <= i_d;
    end
    if (age_r == 3'(BOUND_AGE)) begin
      lo_r <= i_bound_lo;
      hi_r <= i_bound_hi;
    end
    if (age_r == 3'(SWITCH_AGE)) begin
      switched_r <= i_switched;
      anchor_r   <= i_anchor;
    end
  end

  always_comb begin
    if (age_r == 3'd0) begin
      assume (i_valid);
      assume (i_x[0] < coef_t'(Q));
      assume (i_x[1] < coef_t'(Q));
      assume (i_x[2] < coef_t'(Q));
      assume (i_d == 4'd1 || i_d == 4'd4 || i_d == 4'd5 || i_d == 4'd10 || i_d == 4'd11);
    end
  end

  // FORMULAS
  // c = 0 is taken as 2^d. lo - 1 and hi are the floors of (2c -+ 1) q / 2^(d+1), and F(lo)
  // is the one of A + 2 and A + 2 + 2^14 that is the floor of lo 2^14 / q.
  logic  code_fits;
  wide_t code;
  wide_t span;
  wide_t low_product;
  wide_t high_product;
  wide_t anchor_low;
  wide_t floor_lo;
  wide_t floor_hi;

  always_comb begin
    code_fits = ({1'b0, c_r} >> d_r) == '0;
    span = wide_t'(2) << d_r;
    code = (c_r == '0) ? (wide_t'(1) << d_r) : wide_t'(c_r);
    low_product = (2 * code - 1) * wide_t'(Q);
    high_product = (2 * code + 1) * wide_t'(Q);
    anchor_low = wide_t'(lane_t'(anchor_r + lane_t'(2)));
    floor_lo = scaled(wide_t'(lo_r), anchor_low) ? anchor_low : anchor_low + (wide_t'(1) << LANE_W);
    floor_hi = floor_lo + wide_t'(i_thresh) - wide_t'(3);
  end

  always_comb begin
    if (age_r == 3'(OPERAND_AGE)) begin
      a_switch_zero : assert (scaled(wide_t'(x_r[0]), wide_t'(switched_r[0])));
      a_switch_one : assert (scaled(wide_t'(x_r[1]), wide_t'(switched_r[1])));
      a_switch_two : assert (scaled(wide_t'(x_r[2]), wide_t'(switched_r[2])));
      a_operand_anchored : assert (i_operand[0] == lane_t'(switched_r[0] - anchor_r));
      a_operand_one : assert (i_operand[1] == switched_r[1]);
      a_operand_two : assert (i_operand[2] == switched_r[2]);
      if (code_fits) begin
        a_bound_lo :
        assert (wide_t'(lo_r - 1'b1) * span <= low_product && low_product < wide_t'(lo_r) * span);
        a_bound_hi :
        assert (wide_t'(hi_r) * span <= high_product && high_product < wide_t'(hi_r + 1'b1) * span);
        a_anchor : assert (scaled(wide_t'(lo_r), floor_lo));
        a_thresh : assert (i_thresh >= lane_t'(3) && scaled(wide_t'(hi_r), floor_hi));
      end else begin
        a_thresh_over : assert (i_thresh == '0);
      end
    end
  end
`endif

endmodule
