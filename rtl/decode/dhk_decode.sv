// Masked Compress_1 of w into the Boolean-shared message m'.
module dhk_decode
  import dhk_pkg::*;
  import dhk_lane_pkg::*;
  import dhk_decode_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_cmd_valid,
    input  decode_cmd_t                     i_cmd,
    output logic                            o_fault,       // a START was dropped
    output logic                            o_busy,        // a coefficient in the lane
    input  logic                            i_coef_valid,
    input  coef_sh_t                        i_coef,        // w, three shares, coefficient 0 first
    input  logic        [RAND_W_DECODE-1:0] i_rand,
    output logic                            o_bit_valid,
    output bit_sh_t                         o_bit,
    output logic                            o_msg_valid,
    output key_sh_t                         o_msg          // bit n is coefficient n
);

  localparam int unsigned MSG_W = $bits(key_t);
  localparam int unsigned COUNT_W = $clog2(MSG_W);

  if (RAND_W_DECODE != LANE_RAND_W) begin : g_rand_width_check
    $error("RAND_W_DECODE must equal the lane draw");
  end

  // COMMANDS
  // START needs an empty lane and is dropped otherwise. CLEAR is taken in any state.
  logic lane_busy;
  logic cmd_start;
  logic cmd_clear;
  logic cmd_drop;
  logic fault_r;

  assign cmd_clear = i_cmd_valid && i_cmd.op == DECODE_OP_CLEAR;
  assign cmd_drop  = i_cmd_valid && i_cmd.op == DECODE_OP_START && lane_busy;
  assign cmd_start = i_cmd_valid && i_cmd.op == DECODE_OP_START && !lane_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fault_r <= 1'b0;
    end else begin
      fault_r <= cmd_drop;
    end
  end

  assign o_fault = fault_r;
  assign o_busy  = lane_busy;

  // COMPARISON LANE
  // Compress_1(w) = 1 exactly for w in [833, 2496], the interval of c = 1 at d = 1.
  logic lane_valid;
  bit_sh_t lane_match;
  bit_sh_t [LANE_GADGETS-1:0] unused_ext_c;  // the gadgets are never lent out here

  dhk_lane_core u_lane (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_clear (cmd_clear),
      .i_valid (i_coef_valid),
      .i_x     (i_coef),
      .i_c     (code_t'(1)),
      .i_d     (width_t'(1)),
      .i_rand  (i_rand),
      .i_ext_en(1'b0),
      .i_ext_a ('0),
      .i_ext_b ('0),
      .o_ext_c (unused_ext_c),
      .o_busy  (lane_busy),
      .o_valid (lane_valid),
      .o_match (lane_match)
  );

  assign o_bit_valid = lane_valid;
  assign o_bit = lane_match;

  // MESSAGE REGISTER
  // Bits shift in from the top, so after 256 results coefficient 0 sits in bit 0.
  logic [COUNT_W-1:0] count_r;
  key_sh_t msg_r;
  logic msg_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      msg_valid_r <= 1'b0;
    end else begin
      msg_valid_r <= lane_valid && count_r == '1 && !cmd_clear;
      if (cmd_start || cmd_clear) begin
        count_r <= '0;
      end else if (lane_valid) begin
        count_r <= count_r + COUNT_W'(1);
      end
    end
  end

  for (genvar i = 0; i < SHARES; i++) begin : g_share
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || cmd_clear) begin
        msg_r[i] <= '0;
      end else if (lane_valid) begin
        msg_r[i] <= {lane_match[i], msg_r[i][MSG_W-1:1]};
      end
    end
  end

  assign o_msg = msg_r;
  assign o_msg_valid = msg_valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_fault_after_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fault |-> $past(cmd_drop));
  a_drop_reported :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_drop |=> o_fault);
  a_clear_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_clear |=> !lane_busy && count_r == '0 && !o_msg_valid && msg_r == '0);

  // LATENCY
  // o_msg_valid times G and the message load of the sequencer, so the lane depth is held to
  // the figures of dhk_decode_pkg.
  logic [COUNT_W-1:0] taken_r;  // coefficients in since DECODE_OP_START

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || cmd_start || cmd_clear) begin
      taken_r <= '0;
    end else if (i_coef_valid) begin
      taken_r <= taken_r + COUNT_W'(1);
    end
  end

  a_bit_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || cmd_clear)
      i_coef_valid |-> ##DECODE_BIT_LATENCY o_bit_valid);
  a_msg_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || cmd_clear)
      i_coef_valid && taken_r == '1 |-> ##1 !o_msg_valid [* DECODE_MSG_LATENCY - 1] ##1 o_msg_valid);
`endif

endmodule
