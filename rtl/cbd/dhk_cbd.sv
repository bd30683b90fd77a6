// Masked centered binomial sampling and message decompression to arithmetic shares mod q.
module dhk_cbd
  import dhk_pkg::*;
  import dhk_cbd_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_cmd_valid,
    input  cbd_cmd_t                       i_cmd,
    output logic                           o_fault,          // a command was dropped
    output logic                           o_busy,
    output logic                           o_done,
    // PRF lanes from dhk_mkeccak
    input  logic                           i_lane_valid,
    input  word64_sh_t                     i_lane,
    // Message bits
    input  logic                           i_bit_valid,
    input  bit_sh_t                        i_bit,
    // Randomness
    input  logic       [   CBD_RAND_W-1:0] i_rand,
    input  coef_t      [CBD_RES_LANES-1:0] i_res,
    input  logic                           i_res_underflow,  // residue supply ran dry, sticky
    // Coefficients
    output logic                           o_coef_valid,
    output coef_sh_t                       o_coef
);

  typedef logic [BIT_BUFFER_W-1:0] bits_t;

  // CONTROL REGISTERS
  logic run_r;
  logic run_nxt;
  logic phase_r;  // extractions happen only in phase 0
  cbd_cmd_t cmd_r;
  logic [COEF_COUNT_W-1:0] taken_r;  // coefficients extracted
  logic [COEF_COUNT_W-1:0] taken_nxt;
  logic [CBD_LATENCY-1:0] valid_r;  // extraction tokens on their way to the output
  logic done_r;
  logic done_nxt;
  logic [FLUSH_W-1:0] flush_r;  // cycles of CBD_CLEAR still to run
  logic fault_r;

  logic busy;
  logic cmd_clear;
  logic cmd_drop;
  logic cmd_accept;
  logic extract;
  logic sample;
  logic all_taken;
  logic [LEVEL_W-1:0] level_r;
  logic [LEVEL_W-1:0] level_view;
  logic [LEVEL_W-1:0] take_bits;

  // CBD_CLEAR is taken in any state. Any other command while busy is dropped and reported.
  assign busy = run_r || flush_r != '0;
  assign cmd_clear = i_cmd_valid && i_cmd.op == CBD_CLEAR;
  assign cmd_drop = i_cmd_valid && !cmd_clear && busy;
  assign cmd_accept = i_cmd_valid && !cmd_clear && !busy;
  assign sample = (cmd_r.op == CBD_SAMPLE);
  assign all_taken = taken_r[COEF_COUNT_W-1];
  assign take_bits = cmd_r.eta3 ? LEVEL_W'(6) : LEVEL_W'(4);
  assign level_view = level_r + (i_lane_valid ? LEVEL_W'(64) : '0);

  always_comb begin
    extract = 1'b0;
    if (run_r && !phase_r && !all_taken) begin
      extract = sample ? (level_view >= take_bits) : i_bit_valid;
    end
  end

  always_comb begin
    run_nxt   = run_r;
    taken_nxt = taken_r;
    done_nxt  = 1'b0;
    if (cmd_clear) begin
      run_nxt   = 1'b0;
      taken_nxt = '0;
    end else if (cmd_accept) begin
      run_nxt   = 1'b1;
      taken_nxt = '0;
    end else if (run_r) begin
      if (extract) taken_nxt = taken_r + 1'b1;
      if (all_taken && valid_r == '0) begin
        run_nxt  = 1'b0;
        done_nxt = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r   <= 1'b0;
      phase_r <= 1'b0;
      cmd_r   <= '0;
      taken_r <= '0;
      valid_r <= '0;
      done_r  <= 1'b0;
    end else if (cmd_clear) begin
      run_r   <= 1'b0;
      phase_r <= 1'b0;
      cmd_r   <= '0;
      taken_r <= '0;
      valid_r <= '0;
      done_r  <= 1'b0;
    end else begin
      run_r   <= run_nxt;
      phase_r <= cmd_accept ? 1'b0 : (run_r && !phase_r);
      if (cmd_accept) cmd_r <= i_cmd;
      taken_r <= taken_nxt;
      valid_r <= {valid_r[CBD_LATENCY-2:0], extract};
      done_r  <= done_nxt;
    end
  end

  // CLEAR FLUSH
  // CBD_CLEAR zeroes the bit buffer, the popcount inputs and every token, and the unit stays
  // busy until the zeros have run through the gadgets and conversion pipelines to o_coef.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_r <= '0;
      fault_r <= 1'b0;
    end else begin
      if (cmd_clear) begin
        flush_r <= FLUSH_W'(CBD_CLEAR_LATENCY - 1);
      end else if (flush_r != '0) begin
        flush_r <= flush_r - FLUSH_W'(1);
      end
      fault_r <= cmd_drop;
    end
  end

  assign o_fault = fault_r;
  assign o_busy  = busy;
  assign o_done  = done_r;

  // RESIDUE FAILURE
  // The flag rises with the first zero residues. From that cycle no secret bit is extracted
  // or converted until the next command, because zero residues mask nothing.
  logic stop_r;
  logic stop;

  assign stop = i_res_underflow || stop_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || cmd_accept || cmd_clear) begin
      stop_r <= 1'b0;
    end else begin
      stop_r <= stop;
    end
  end

  // BIT BUFFER
  // A lane arriving in the extraction cycle is visible to that extraction.
  bits_t buffer_r[SHARES];
  bits_t view[SHARES];

  always_comb begin
    for (int s = 0; s < SHARES; s++) begin
      view[s] = buffer_r[s];
      if (i_lane_valid) view[s] = view[s] | (bits_t'(i_lane[s]) << level_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || cmd_accept || cmd_clear || done_nxt) begin
      level_r <= '0;
      for (int s = 0; s < SHARES; s++) buffer_r[s] <= '0;
    end else if (run_r && sample && (extract || i_lane_valid)) begin
      level_r <= extract ? level_view - take_bits : level_view;
      for (int s = 0; s < SHARES; s++) begin
        buffer_r[s] <= extract ? view[s] >> take_bits : view[s];
      end
    end
  end

  // EXTRACTION
  // Operands of the popcount: x bits and the complements of the y bits, so the sum is
  // x - y + eta. Complement flips share 0 only. Between coefficients the stage is cleared
  // so that each gadget input holds one coefficient for exactly two cycles. After a residue
  // failure the stage loads zeros, so the gadgets keep their windows.
  bit_sh_t [2:0] x_bits;
  bit_sh_t [2:0] y_bits;
  bit_sh_t [2:0] x_r;
  bit_sh_t [2:0] y_r;

  always_comb begin
    for (int j = 0; j < 3; j++) begin
      for (int s = 0; s < SHARES; s++) begin
        x_bits[j][s] = 1'b0;
        y_bits[j][s] = 1'b0;
        if (!sample) begin
          if (j == 0) x_bits[j][s] = i_bit[s];
        end else if (cmd_r.eta3) begin
          x_bits[j][s] = view[s][j];
          y_bits[j][s] = view[s][3+j] ^ (s == 0);
        end else if (j < 2) begin
          x_bits[j][s] = view[s][j];
          y_bits[j][s] = view[s][2+j] ^ (s == 0);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || cmd_clear) begin
      x_r <= '0;
      y_r <= '0;
    end else if (!phase_r) begin
      x_r <= (extract && !stop) ? x_bits : '0;
      y_r <= (extract && !stop) ? y_bits : '0;
    end
  end

  // POPCOUNT OF SIX BITS
  // maj(a, b, c) = ((a ^ b) & (b ^ c)) ^ b, one gadget each. Fresh bits are forced to zero
  // outside the two cycles in which a gadget holds a coefficient, as its operands are, so a
  // held draw never meets an operand change. The second level has its operands gated as well,
  // because after CBD_CLEAR the first-level gadgets still put out a coefficient for two cycles
  // while the tokens are already gone.
  logic carry_en;
  logic high_en;
  logic [CBD_RAND_W-1:0] gadget_rand;

  assign carry_en = valid_r[0] || valid_r[1];
  assign high_en = valid_r[2] || valid_r[3];
  assign gadget_rand = i_rand & {{3{high_en}}, {(CBD_RAND_W - 3) {carry_en}}};

  bit_sh_t x_sum;
  bit_sh_t y_sum;
  bit_sh_t x_carry_and;
  bit_sh_t y_carry_and;
  bit_sh_t low_carry;
  bit_sh_t x_sum_r[2];
  bit_sh_t y_sum_r[2];
  bit_sh_t x_mid_r[2];
  bit_sh_t y_mid_r[2];

  assign x_sum = x_r[0] ^ x_r[1] ^ x_r[2];
  assign y_sum = y_r[0] ^ y_r[1] ^ y_r[2];

  dhk_hpc2_and u_and_x_carry (
      .i_clk (i_clk),
      .i_a   (x_r[0] ^ x_r[1]),
      .i_b   (x_r[1] ^ x_r[2]),
      .i_rand(gadget_rand[2:0]),
      .o_c   (x_carry_and)
  );

  dhk_hpc2_and u_and_y_carry (
      .i_clk (i_clk),
      .i_a   (y_r[0] ^ y_r[1]),
      .i_b   (y_r[1] ^ y_r[2]),
      .i_rand(gadget_rand[5:3]),
      .o_c   (y_carry_and)
  );

  dhk_hpc2_and u_and_low_carry (
      .i_clk (i_clk),
      .i_a   (x_sum),
      .i_b   (y_sum),
      .i_rand(gadget_rand[8:6]),
      .o_c   (low_carry)
  );

  always_ff @(posedge i_clk) begin
    x_sum_r[0] <= x_sum;
    y_sum_r[0] <= y_sum;
    x_mid_r[0] <= x_r[1];
    y_mid_r[0] <= y_r[1];
    x_sum_r[1] <= x_sum_r[0];
    y_sum_r[1] <= y_sum_r[0];
    x_mid_r[1] <= x_mid_r[0];
    y_mid_r[1] <= y_mid_r[0];
  end

  bit_sh_t x_carry;
  bit_sh_t y_carry;
  bit_sh_t high_and;
  bit_sh_t [VALUE_BITS-1:0] value;
  bit_sh_t value_low_r[2];
  bit_sh_t value_mid_r[2];
  bit_sh_t y_carry_r[2];

  assign x_carry = x_carry_and ^ x_mid_r[1];
  assign y_carry = y_carry_and ^ y_mid_r[1];

  dhk_hpc2_and u_and_high (
      .i_clk (i_clk),
      .i_a   ((x_carry ^ y_carry) & {SHARES{high_en}}),
      .i_b   ((y_carry ^ low_carry) & {SHARES{high_en}}),
      .i_rand(gadget_rand[11:9]),
      .o_c   (high_and)
  );

  always_ff @(posedge i_clk) begin
    value_low_r[0] <= x_sum_r[1] ^ y_sum_r[1];
    value_mid_r[0] <= x_carry ^ y_carry ^ low_carry;
    y_carry_r[0]   <= y_carry;
    value_low_r[1] <= value_low_r[0];
    value_mid_r[1] <= value_mid_r[0];
    y_carry_r[1]   <= y_carry_r[0];
  end

  assign value[0] = value_low_r[1];
  assign value[1] = value_mid_r[1];
  assign value[2] = high_and ^ y_carry_r[1];

  // BOOLEAN TO ARITHMETIC
  // Each step holds a coefficient for two cycles, from its offset after the extraction. A
  // residue failure closes both windows at once, so operands and residues of every step drop
  // to zero together, also for coefficients already in flight.
  localparam int unsigned FIRST_AT = OFFSET_B2A;
  localparam int unsigned SECOND_AT = OFFSET_B2A + MUL_ARITH_LATENCY + 1;

  coef_sh_t converted[VALUE_BITS];
  logic b2a_first_en;
  logic b2a_second_en;

  assign b2a_first_en  = (valid_r[FIRST_AT] || valid_r[FIRST_AT+1]) && !stop;
  assign b2a_second_en = (valid_r[SECOND_AT] || valid_r[SECOND_AT+1]) && !stop;

  for (genvar b = 0; b < VALUE_BITS; b++) begin : g_b2a
    dhk_cbd_b2a u_b2a (
        .i_clk        (i_clk),
        .i_first_en   (b2a_first_en),
        .i_second_en  (b2a_second_en),
        .i_x          (value[b]),
        .i_rand_first (i_res[B2A_RES*b+:B2A_RES_FIRST]),
        .i_rand_second(i_res[B2A_RES*b+B2A_RES_FIRST+:B2A_RES_SECOND]),
        .o_a          (converted[b])
    );
  end

  // WEIGHTED SUM AND OUTPUT
  // Coefficient: v0 + 2 v1 + 4 v2 - eta, with eta taken from share 0. Message: v0 * 1665.
  coef_t eta_value;
  coef_sh_t low_sum;
  coef_sh_t high_sum;
  coef_sh_t offset;
  coef_sh_t partial;
  coef_sh_t total;
  coef_sh_t message;
  coef_sh_t offset_r;
  coef_sh_t high_r;
  coef_sh_t total_r;
  coef_sh_t total_delay_r;
  coef_sh_t coef_r;

  assign eta_value = cmd_r.eta3 ? coef_t'(3) : coef_t'(2);

  for (genvar s = 0; s < SHARES; s++) begin : g_sum
    dhk_mod_sub u_sub_eta (
        .i_a   (converted[0][s]),
        .i_b   ((s == 0) ? eta_value : coef_t'(0)),
        .o_diff(offset[s])
    );

    dhk_mod_add u_add_mid (
        .i_a  (converted[1][s]),
        .i_b  (converted[2][s]),
        .o_sum(low_sum[s])
    );

    dhk_mod_add u_add_high (
        .i_a  (low_sum[s]),
        .i_b  (converted[2][s]),
        .o_sum(high_sum[s])
    );

    dhk_mod_add u_add_partial (
        .i_a  (offset_r[s]),
        .i_b  (high_r[s]),
        .o_sum(partial[s])
    );

    dhk_mod_add u_add_total (
        .i_a  (partial[s]),
        .i_b  (high_r[s]),
        .o_sum(total[s])
    );

    dhk_mod_mul u_mul_message (
        .i_clk(i_clk),
        .i_a  (converted[0][s]),
        .i_b  (HALF_Q),
        .o_p  (message[s])
    );
  end

  always_ff @(posedge i_clk) begin
    offset_r <= offset;
    high_r <= high_sum;
    total_r <= total;
    total_delay_r <= total_r;
    coef_r <= sample ? total_delay_r : message;
  end

  assign o_coef = coef_r;
  assign o_coef_valid = valid_r[CBD_LATENCY-1];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_fault_after_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fault |-> $past(cmd_drop));
  a_drop_reported :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_drop |=> o_fault);
  a_command_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid |-> i_cmd.op inside {CBD_SAMPLE, CBD_MESSAGE, CBD_CLEAR});
  a_lane_only_sampling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lane_valid |-> run_r && sample);
  a_buffer_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_lane_valid |-> level_r <= LEVEL_W'(BIT_BUFFER_W - 64));
  a_bit_in_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_bit_valid |-> run_r && !sample && !phase_r);

  for (genvar s = 0; s < SHARES; s++) begin : g_check
    a_offset_below_q :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[CBD_LATENCY-4] |-> offset_r[s] < coef_t'(Q) && high_r[s] < coef_t'(Q));
    a_partial_below_q :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[CBD_LATENCY-3] |-> total_r[s] < coef_t'(Q));
    a_total_below_q :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[CBD_LATENCY-2] |-> total_delay_r[s] < coef_t'(Q));
    a_coef_below_q :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_coef_valid |-> coef_r[s] < coef_t'(Q));
  end

  // LATENCY
  // The sequencer ends the CBD enable and times the next command from these figures.
  a_done_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || cmd_clear)
      extract && taken_r == COEF_COUNT_W'(N - 1) |->
      ##1 !o_done [* CBD_DONE_LATENCY - 1] ##1 o_done);
  a_first_extract :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || cmd_clear)
      cmd_accept |-> ##CBD_FIRST_EXTRACT run_r && !phase_r ##1 phase_r);

  // FRESH DRAWS
  // A draw replaces every residue at once, so an unchanged i_res is a held draw. Every
  // coefficient must enter each conversion step with a draw it is the first to use, and a held
  // draw must not meet a change of the gated operands. Draws are not fresh after a residue
  // failure, which the next group covers.
  a_fresh_residues_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[FIRST_AT] && !stop |-> i_res != $past(
      i_res
  ));
  a_fresh_residues_second :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[SECOND_AT] && !stop |-> i_res != $past(
      i_res
  ));

  for (genvar b = 0; b < VALUE_BITS; b++) begin : g_draw_check
    a_held_draw_first :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) b2a_first_en && $past(
        b2a_first_en
    ) && i_res == $past(
        i_res
    ) |-> value[b] == $past(
        value[b]
    ));
    a_held_draw_second :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) b2a_second_en && $past(
        b2a_second_en
    ) && i_res == $past(
        i_res
    ) |-> {g_b2a[b].u_b2a.second_a, g_b2a[b].u_b2a.second_b} == $past(
        {g_b2a[b].u_b2a.second_a, g_b2a[b].u_b2a.second_b}
    ));

    // RESIDUE FAILURE
    // Once the residues have failed, every conversion step sees zero operands and zero
    // residues, and the extraction stage is clear from its next load on.
    a_stop_first_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        stop |-> g_b2a[b].u_b2a.x == '0 && g_b2a[b].u_b2a.rand_first == '0);
    a_stop_second_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        stop |-> g_b2a[b].u_b2a.second_a == '0 && g_b2a[b].u_b2a.second_b == coef_t'(1) &&
        g_b2a[b].u_b2a.rand_second == '0);
  end

  a_stop_extraction_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stop && !phase_r |=> x_r == '0 && y_r == '0);

  // CLEAR
  // When o_busy falls after CBD_CLEAR, every share register of the unit holds zero and no
  // token or draw window is open. The sums after the eta offset hold the public -eta in share 0.
  logic shares_zero;

  always_comb begin
    shares_zero = x_r == '0 && y_r == '0 && x_sum_r[1] == '0 && y_sum_r[1] == '0
        && x_mid_r[1] == '0 && y_mid_r[1] == '0 && value_low_r[1] == '0 && value_mid_r[1] == '0
        && y_carry_r[1] == '0 && high_and == '0 && high_r == '0 && coef_r == '0 && message == '0;
    for (int s = 0; s < SHARES; s++) begin
      shares_zero &= buffer_r[s] == '0;
      shares_zero &= offset_r[s] == ((s == 0) ? coef_t'(Q) - eta_value : '0);
      shares_zero &= total_r[s] == offset_r[s] && total_delay_r[s] == offset_r[s];
    end
  end

  for (genvar b = 0; b < VALUE_BITS; b++) begin : g_clear_check
    a_clear_flushes_conversion :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        cmd_clear |-> ##CBD_CLEAR_LATENCY converted[b] == '0 && g_b2a[b].u_b2a.middle_r == '0);
  end

  a_clear_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_clear |=> !run_r && !o_done && taken_r == '0 && valid_r == '0 && level_r == '0);
  a_clear_flushes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_clear |-> ##CBD_CLEAR_LATENCY shares_zero);
`endif

endmodule
