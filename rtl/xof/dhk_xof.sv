// Public Keccak-f[1600] at one round a cycle for SampleNTT and H(ek).
module dhk_xof
  import dhk_pkg::*;
  import dhk_keccak_pkg::*;
  import dhk_xof_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_cmd_valid,
    input  xof_cmd_t         i_cmd,
    output logic             o_busy,
    output logic             o_done,
    output logic             o_fault,       // command dropped while busy
    input  logic             i_word_valid,  // rho or ek
    input  word64_t          i_word,
    output logic             o_coef_valid,
    output coef_t            o_coef,
    output logic             o_hash_valid,
    output logic     [255:0] o_hash,
    output logic             o_limit
);

  typedef enum logic [2:0] {
    PH_IDLE,
    PH_RHO,
    PH_PERMUTE,
    PH_PARSE,
    PH_TAIL,
    PH_HASH_WAIT,
    PH_DRAIN_WAIT,
    PH_FINISH
  } phase_e;

  localparam int unsigned WORD_COUNT_W = 8;

  // CONTROL REGISTERS
  xof_op_e op_r;
  pset_e pset_r;
  phase_e phase_r;
  phase_e phase_nxt;
  logic [4:0] round_r;
  logic [4:0] round_nxt;
  logic [2:0] block_r;  // squeeze block of SampleNTT
  logic [2:0] block_nxt;
  logic [4:0] step_r;  // parse window
  logic [4:0] step_nxt;
  logic limit_r;
  logic hash_last_r;

  // WORD STREAM
  logic [WORD_COUNT_W-1:0] word_count_r;
  logic [4:0] block_word_r;
  logic block_full_r;
  logic block_last_r;
  keccak_lane_t [RATE_SHA3_256-1:0] ek_block_r;
  logic [255:0] rho_r;

  // DATA
  keccak_state_t state_r;
  keccak_state_t state_nxt;

  logic cmd_accept;
  logic clear;
  logic cmd_slip;
  logic fault_r;
  logic absorb;
  logic words_done;

  // XOF_CLEAR is taken in any phase and stops the command under way. Any other command that
  // finds the unit busy is dropped and reported.
  assign clear = i_cmd_valid && i_cmd.op == XOF_CLEAR;
  assign cmd_accept = i_cmd_valid && ((phase_r == PH_IDLE) || (phase_r == PH_FINISH)) && !clear;
  assign cmd_slip = i_cmd_valid && o_busy && !clear;
  assign absorb = (phase_r == PH_HASH_WAIT) && block_full_r;
  assign words_done = (phase_r == PH_RHO) && i_word_valid && (word_count_r[1:0] == 2'd3);

  // SEQUENCING
  logic drain_active_r;

  always_comb begin
    phase_nxt = phase_r;
    round_nxt = round_r;
    block_nxt = block_r;
    step_nxt  = step_r;

    unique case (phase_r)
      PH_IDLE: ;

      PH_RHO: begin
        if (words_done) begin
          phase_nxt = PH_FINISH;
        end
      end

      PH_HASH_WAIT: begin
        if (absorb) begin
          phase_nxt = PH_PERMUTE;
          round_nxt = 5'd1;
        end
      end

      PH_PERMUTE: begin
        round_nxt = round_r + 5'd1;
        if (round_r == 5'(ROUNDS - 1)) begin
          if (op_r == XOF_SAMPLE) begin
            phase_nxt = PH_PARSE;
            step_nxt  = '0;
          end else if (hash_last_r) begin
            phase_nxt = PH_FINISH;
          end else begin
            phase_nxt = PH_HASH_WAIT;
          end
        end
      end

      PH_PARSE: begin
        step_nxt = step_r + 5'd1;
        if (step_r == 5'(PARSE_STEPS - 1)) begin
          if (block_r == 3'(SAMPLE_BLOCKS - 1)) begin
            phase_nxt = PH_TAIL;
          end else begin
            phase_nxt = PH_PERMUTE;
            block_nxt = block_r + 3'd1;
            round_nxt = '0;
          end
        end
      end

      PH_TAIL: phase_nxt = PH_FINISH;

      PH_DRAIN_WAIT: begin
        if (!drain_active_r) begin
          phase_nxt = PH_FINISH;
        end
      end

      PH_FINISH: phase_nxt = PH_IDLE;
    endcase

    // A new command may start in the o_done cycle of the last one.
    if (cmd_accept) begin
      round_nxt = '0;
      block_nxt = '0;
      step_nxt  = '0;
      unique case (i_cmd.op)
        XOF_RHO:    phase_nxt = PH_RHO;
        XOF_SAMPLE: phase_nxt = PH_PERMUTE;
        XOF_DRAIN:  phase_nxt = PH_DRAIN_WAIT;
        default:    phase_nxt = PH_HASH_WAIT;
      endcase
    end

    if (clear) begin
      phase_nxt = PH_IDLE;
      round_nxt = '0;
      block_nxt = '0;
      step_nxt  = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_r <= XOF_RHO;
      pset_r <= PSET_512;
      phase_r <= PH_IDLE;
      round_r <= '0;
      block_r <= '0;
      step_r <= '0;
    end else begin
      if (cmd_accept) begin
        op_r   <= i_cmd.op;
        pset_r <= i_cmd.pset;
      end
      phase_r <= phase_nxt;
      round_r <= round_nxt;
      block_r <= block_nxt;
      step_r  <= step_nxt;
    end
  end

  assign o_busy = (phase_r != PH_IDLE) && (phase_r != PH_FINISH);
  assign o_done = (phase_r == PH_FINISH);
  assign o_hash_valid = (phase_r == PH_FINISH) && (op_r == XOF_HASH);

  // WORD INTAKE
  // A block is held here while the previous one permutes. The buffer is released in the
  // absorb cycle, so a word may arrive in that same cycle but not while a full block waits.
  logic [WORD_COUNT_W-1:0] words_total;
  logic word_take;
  logic rho_word;

  // Only a RHO or HASH under way takes words. The words of one that was dropped while the
  // unit was busy would otherwise count into the command that runs.
  assign word_take = i_word_valid && (op_r == XOF_RHO || op_r == XOF_HASH)
      && phase_r inside {PH_RHO, PH_HASH_WAIT, PH_PERMUTE};
  assign words_total = ek_words(pset_r);
  assign rho_word = word_take &&
      ((phase_r == PH_RHO) || (word_count_r >= words_total - WORD_COUNT_W'(4)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_count_r <= '0;
      block_word_r <= '0;
      block_full_r <= 1'b0;
      block_last_r <= 1'b0;
      hash_last_r  <= 1'b0;
    end else begin
      if (cmd_accept || clear) begin
        word_count_r <= '0;
        block_word_r <= '0;
        block_full_r <= 1'b0;
        block_last_r <= 1'b0;
        hash_last_r  <= 1'b0;
      end else begin
        if (absorb) begin
          block_full_r <= 1'b0;
          hash_last_r  <= block_last_r;
        end
        if (word_take) begin
          word_count_r <= word_count_r + 1'b1;
          if (op_r == XOF_HASH) begin
            if (block_word_r == 5'(RATE_SHA3_256 - 1) || word_count_r == words_total - 1'b1) begin
              block_word_r <= '0;
              block_full_r <= 1'b1;
              block_last_r <= (word_count_r == words_total - 1'b1);
            end else begin
              block_word_r <= block_word_r + 5'd1;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (cmd_accept || clear || absorb) begin
      ek_block_r <= '0;
    end
    if (word_take && op_r == XOF_HASH) begin
      ek_block_r[block_word_r] <= i_word;
    end
    if (rho_word) begin
      rho_r[64*word_count_r[1:0]+:64] <= i_word;
    end
  end

  // PERMUTATION
  keccak_state_t round_in;
  keccak_state_t chi_out;
  keccak_lane_t [RATE_SHA3_256-1:0] padded;

  always_comb begin
    padded = ek_block_r;
    if (block_last_r) begin
      padded[ek_pad_lane(pset_r)] = padded[ek_pad_lane(pset_r)] ^ 64'h06;
      padded[RATE_SHA3_256-1][63] = ~padded[RATE_SHA3_256-1][63];
    end
    round_in = state_r;
    if (absorb) begin
      round_in[RATE_SHA3_256-1:0] = state_r[RATE_SHA3_256-1:0] ^ padded;
    end
    chi_out = chi(linear_layer(round_in));
    chi_out[0] = chi_out[0] ^ round_constant(absorb ? 5'd0 : round_r);
  end

  always_comb begin
    state_nxt = state_r;
    if (cmd_accept && i_cmd.op == XOF_SAMPLE) begin
      state_nxt = '0;
      state_nxt[3:0] = rho_r;
      state_nxt[4] = {40'd0, 8'h1F, 6'd0, i_cmd.row, 6'd0, i_cmd.column};
      state_nxt[RATE_SHAKE128-1][63] = 1'b1;
    end else if (cmd_accept && i_cmd.op == XOF_HASH) begin
      state_nxt = '0;
    end else if (phase_r == PH_PERMUTE || absorb) begin
      state_nxt = chi_out;
    end
  end

  always_ff @(posedge i_clk) begin
    state_r <= state_nxt;
  end

  assign o_hash = state_r[3:0];

  // CANDIDATES
  logic [RATE_SHAKE128*64-1:0] rate_bits;
  logic [CANDIDATES_PER_CYCLE*CANDIDATE_W-1:0] window;
  logic cand_valid_r;
  coef_t [CANDIDATES_PER_CYCLE-1:0] cand_r;

  assign rate_bits = state_r[RATE_SHAKE128-1:0];
  assign window = rate_bits[CANDIDATES_PER_CYCLE*CANDIDATE_W*step_r+:CANDIDATES_PER_CYCLE*CANDIDATE_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= 1'b0;
    end else begin
      cand_valid_r <= (phase_r == PH_PARSE) && !clear;
    end
  end

  always_ff @(posedge i_clk) begin
    cand_r <= window;
  end

  // ACCEPT AND PACK
  // Accepted values are packed four to a buffer word. At most three are left over after a
  // write, so one write a cycle always keeps up with four candidates a cycle.
  logic [8:0] count_r;  // accepted so far, stops at N
  logic [8:0] count_nxt;
  coef_t [2:0] stage_r;
  coef_t [2:0] stage_nxt;
  logic [1:0] stage_count_r;
  logic [1:0] stage_count_nxt;
  logic [5:0] wr_addr_r;
  logic fill_buffer_r;
  logic write;
  coef_t [3:0] write_word;

  always_comb begin
    coef_t merged[7];
    logic [2:0] position;
    logic [2:0] room;
    logic [2:0] taken;

    for (int i = 0; i < 7; i++) begin
      merged[i] = (i < 3) ? stage_r[i] : '0;
    end
    position = {1'b0, stage_count_r};
    room = (count_r >= 9'(N - 4)) ? 3'(9'(N) - count_r) : 3'd4;
    taken = '0;
    for (int i = 0; i < CANDIDATES_PER_CYCLE; i++) begin
      if (cand_valid_r && (cand_r[i] < COEF_W'(Q)) && (taken < room)) begin
        merged[position] = cand_r[i];
        position = position + 3'd1;
        taken = taken + 3'd1;
      end
    end

    count_nxt = count_r + 9'(taken);
    write = (position >= 3'd4);
    for (int i = 0; i < 4; i++) begin
      write_word[i] = merged[i];
    end
    if (write) begin
      stage_nxt = {merged[6], merged[5], merged[4]};
      stage_count_nxt = 2'(position - 3'd4);
    end else begin
      stage_nxt = {merged[2], merged[1], merged[0]};
      stage_count_nxt = position[1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      stage_count_r <= '0;
      wr_addr_r <= '0;
      fill_buffer_r <= 1'b0;
      limit_r <= 1'b0;
    end else begin
      if (cmd_accept && i_cmd.op == XOF_SAMPLE) begin
        count_r <= '0;
        stage_count_r <= '0;
        wr_addr_r <= '0;
        fill_buffer_r <= i_cmd.buffer;
      end else if (clear) begin
        count_r <= '0;
        stage_count_r <= '0;
        wr_addr_r <= '0;
      end else begin
        count_r <= count_nxt;
        stage_count_r <= stage_count_nxt;
        if (write) begin
          wr_addr_r <= wr_addr_r + 6'd1;
        end
      end
      // HASH clears the flag as well, because ENCAPS loads rho by HASH alone and dhk_seq
      // reacts only to a rising flag.
      if (cmd_accept && (i_cmd.op == XOF_RHO || i_cmd.op == XOF_HASH)) begin
        limit_r <= 1'b0;
      end else if (phase_r == PH_TAIL && count_nxt != 9'(N) && !clear) begin
        limit_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    stage_r <= stage_nxt;
  end

  assign o_limit = limit_r;

  // DRAIN
  logic drain_buffer_r;
  logic [7:0] drain_count_r;
  logic select_valid_r;
  logic [1:0] select_r;
  logic coef_valid_r;
  coef_t coef_r;
  logic drain_start;

  assign drain_start = cmd_accept &&
      ((i_cmd.op == XOF_DRAIN) || (i_cmd.op == XOF_SAMPLE && i_cmd.drain));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_active_r <= 1'b0;
      drain_buffer_r <= 1'b0;
      drain_count_r <= '0;
      select_valid_r <= 1'b0;
      select_r <= '0;
      coef_valid_r <= 1'b0;
    end else begin
      if (clear) begin
        drain_active_r <= 1'b0;
        drain_count_r  <= '0;
      end else if (drain_start) begin
        drain_active_r <= 1'b1;
        drain_buffer_r <= (i_cmd.op == XOF_DRAIN) ? i_cmd.buffer : !i_cmd.buffer;
        drain_count_r  <= '0;
      end else if (drain_active_r) begin
        drain_count_r <= drain_count_r + 8'd1;
        if (drain_count_r == 8'(N - 1)) begin
          drain_active_r <= 1'b0;
        end
      end
      // The clear also empties the read pipeline, so no coefficient leaves after it
      select_valid_r <= drain_active_r && !clear;
      select_r <= drain_count_r[1:0];
      coef_valid_r <= select_valid_r && !clear;
    end
  end

  // BUFFERS
  logic [1:0][63:0] rd_data;
  logic read;

  assign read = drain_active_r && (drain_count_r[1:0] == 2'd0);

  for (genvar b = 0; b < 2; b++) begin : g_buffer
    dhk_ram_1r1w #(
        .WIDTH(64),
        .DEPTH(BUFFER_WORDS)
    ) u_ram (
        .i_clk    (i_clk),
        .i_rd_en  (read && (drain_buffer_r == 1'(b))),
        .i_rd_addr(drain_count_r[7:2]),
        .o_rd_data(rd_data[b]),
        .i_wr_en  (write && (fill_buffer_r == 1'(b))),
        .i_wr_addr(wr_addr_r),
        .i_wr_data({16'd0, write_word})
    );
  end

  always_ff @(posedge i_clk) begin
    coef_r <= rd_data[drain_buffer_r][COEF_W*select_r+:COEF_W];
  end

  assign o_coef_valid = coef_valid_r;
  assign o_coef = coef_r;

  // FAULT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fault_r <= 1'b0;
    end else begin
      fault_r <= cmd_slip;
    end
  end

  assign o_fault = fault_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // A command that meets a busy unit is reported on o_fault
  a_fault_on_slip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_slip |=> o_fault);
  a_fault_only_after_slip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fault |-> $past(cmd_slip));
  a_clear_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      clear |-> ##XOF_CLEAR_LATENCY !o_busy && !o_done && !o_coef_valid && !drain_active_r
      && !cand_valid_r);
  a_command_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid |-> i_cmd.op inside {XOF_RHO, XOF_SAMPLE, XOF_DRAIN, XOF_HASH, XOF_CLEAR});
  // The words of a RHO or HASH that was dropped may still come, and are ignored
  logic stream_dropped_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || cmd_accept || clear) begin
      stream_dropped_r <= 1'b0;
    end else if (cmd_slip && i_cmd.op inside {XOF_RHO, XOF_HASH}) begin
      stream_dropped_r <= 1'b1;
    end
  end

  a_word_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_word_valid && !stream_dropped_r |-> word_take);
  a_word_not_over_full_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) word_take && block_full_r |-> absorb);
  a_ek_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      word_take && op_r == XOF_HASH |-> word_count_r < words_total);
  a_fill_and_drain_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write && drain_active_r |-> fill_buffer_r != drain_buffer_r);
  a_count_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= 9'(N));
  a_full_buffer_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      phase_r == PH_FINISH && op_r == XOF_SAMPLE && !limit_r |->
      wr_addr_r == '0 && stage_count_r == '0 && count_r == 9'(N));
  a_limit_only_short :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      limit_r
  ) |-> $past(
      phase_r
  ) == PH_TAIL && count_r < 9'(N));
  a_limit_cleared_by_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $fell(
      limit_r
  ) |-> $past(
      !i_rst_n || (cmd_accept && i_cmd.op inside {XOF_RHO, XOF_HASH})
  ));

  // LATENCY
  // The sequencer schedules the A-hat stream and the hash from these figures of dhk_xof_pkg.
  a_sample_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
      cmd_accept && i_cmd.op == XOF_SAMPLE |->
      ##1 !o_done [* XOF_SAMPLE_LATENCY - 1] ##1 o_done);
  a_drain_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
      cmd_accept && i_cmd.op == XOF_DRAIN |-> ##1 !o_done [* XOF_DRAIN_LATENCY - 1] ##1 o_done);
  a_first_coef :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
      drain_start |-> ##1 !o_coef_valid [* XOF_COEF_START - 1] ##1 o_coef_valid);
  int since_absorb_r;  // cycles since the last absorb of a HASH

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (cmd_accept && i_cmd.op == XOF_HASH)) begin
      since_absorb_r <= XOF_PERMUTE_CYCLES;
    end else if (absorb) begin
      since_absorb_r <= 1;
    end else if (since_absorb_r < XOF_PERMUTE_CYCLES) begin
      since_absorb_r <= since_absorb_r + 1;
    end
  end

  a_absorb_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      absorb |-> since_absorb_r == XOF_PERMUTE_CYCLES);
  a_hash_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done && op_r == XOF_HASH |-> since_absorb_r == XOF_PERMUTE_CYCLES && $past(
      since_absorb_r
  ) == XOF_PERMUTE_CYCLES - 1);
  a_rho_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done && op_r == XOF_RHO |-> $past(
      words_done, XOF_RHO_AFTER_WORD
  ));
`endif

endmodule
