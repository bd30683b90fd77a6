// Cover points of the lane: x on both sides of every interval edge at every width.
module dhk_cover_lane #(
    parameter int unsigned Q = 3329,
    parameter int unsigned COEF_W = 12,
    parameter int unsigned CODE_W = 11,
    parameter int unsigned WIDTH_W = 4
) (
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic                         i_valid,
    input logic [2:0][      COEF_W-1:0] i_x,
    input logic      [      CODE_W-1:0] i_c,
    input logic      [     WIDTH_W-1:0] i_d
);

  localparam int unsigned SIDES = 4;

  // RECOMBINED OPERAND AND ITS INTERVAL
  // c = 0 takes the interval of c = 2^d, so lo can reach q (d = 11) and hi sits above q.
  int unsigned x;
  int unsigned code;
  int unsigned width;
  int unsigned lo;
  int unsigned hi;
  logic [3:0] sides;  // lo - 1, lo, hi, hi + 1

  always_comb begin
    x = (int'(i_x[0]) + int'(i_x[1]) + int'(i_x[2])) % Q;
    code = int'(i_c);
    width = int'(i_d);
    if (code == 0) begin
      lo = (((2 ** (width + 1) - 1) * Q + 2 ** (width + 1) - 1) / 2 ** (width + 1)) % Q;
      hi = (2 ** (width + 1) + 1) * Q / 2 ** (width + 1) - Q;
    end else begin
      lo = ((2 * code - 1) * Q + 2 ** (width + 1) - 1) / 2 ** (width + 1);
      hi = (2 * code + 1) * Q / 2 ** (width + 1);
    end
    sides = {x == (hi + 1) % Q, x == hi, x == lo, x == (lo + Q - 1) % Q};
  end

  // EDGES SEEN PER WIDTH
  // Two-state counters start at zero, and a reset of the lane does not clear what was seen.
  bit [SIDES-1:0] seen_d1[2];
  bit [SIDES-1:0] seen_d4[16];
  bit [SIDES-1:0] seen_d5[32];
  bit [SIDES-1:0] seen_d10[1024];
  bit [SIDES-1:0] seen_d11[2048];
  int unsigned hits_d1;
  int unsigned hits_d4;
  int unsigned hits_d5;
  int unsigned hits_d10;
  int unsigned hits_d11;
  bit wrap_low;  // c = 0 with x in the part of its interval past q

  always_ff @(posedge i_clk) begin
    if (i_rst_n && i_valid && code < 2 ** width) begin
      case (width)
        1: begin
          seen_d1[code] <= seen_d1[code] | sides;
          hits_d1 <= hits_d1 + $countones(sides & ~seen_d1[code]);
        end
        4: begin
          seen_d4[code] <= seen_d4[code] | sides;
          hits_d4 <= hits_d4 + $countones(sides & ~seen_d4[code]);
        end
        5: begin
          seen_d5[code] <= seen_d5[code] | sides;
          hits_d5 <= hits_d5 + $countones(sides & ~seen_d5[code]);
        end
        10: begin
          seen_d10[code] <= seen_d10[code] | sides;
          hits_d10 <= hits_d10 + $countones(sides & ~seen_d10[code]);
        end
        11: begin
          seen_d11[code] <= seen_d11[code] | sides;
          hits_d11 <= hits_d11 + $countones(sides & ~seen_d11[code]);
        end
        default: ;
      endcase
    end
    if (i_rst_n && i_valid && code == 0 && x <= hi) wrap_low <= 1'b1;
  end

  // COVER POINTS
  c_lane_edges_d1 : cover property (@(posedge i_clk) hits_d1 == SIDES * 2);
  c_lane_edges_d4 : cover property (@(posedge i_clk) hits_d4 == SIDES * 16);
  c_lane_edges_d5 : cover property (@(posedge i_clk) hits_d5 == SIDES * 32);
  c_lane_edges_d10 : cover property (@(posedge i_clk) hits_d10 == SIDES * 1024);
  c_lane_edges_d11 : cover property (@(posedge i_clk) hits_d11 == SIDES * 2048);
  c_lane_c0_wrap : cover property (@(posedge i_clk) wrap_low);

endmodule

bind dhk_lane_core dhk_cover_lane u_cover_lane (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_valid),
    .i_x(i_x),
    .i_c(i_c),
    .i_d(i_d)
);
