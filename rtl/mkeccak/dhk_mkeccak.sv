// Three-share Keccak sponge for G, J and PRF with HPC2 chi over eight slices a cycle.
module dhk_mkeccak
  import dhk_pkg::*;
  import dhk_keccak_pkg::*;
  import dhk_mkeccak_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_cmd_valid,
    input  mk_cmd_t                         i_cmd,
    output logic                            o_fault,       // a command was dropped
    output logic                            o_busy,
    output logic                            o_done,
    input  key_sh_t                         i_seed,        // d, m, m' or z
    output logic                            o_pub_req,     // a public word is wanted next cycle
    input  logic                            i_pub_valid,
    input  word64_t                         i_pub_word,    // h or c
    output logic                            o_rand_req,    // load i_rand for the next cycle
    input  logic       [RAND_W_MKECCAK-1:0] i_rand,
    output key_sh_t                         o_key_low,     // output bytes 0 to 31
    output key_sh_t                         o_key_high,    // output bytes 32 to 63
    output logic                            o_lane_valid,
    output word64_sh_t                      o_lane,
    output logic                            o_rho_valid,
    output key_t                            o_rho
);

  typedef enum logic [2:0] {
    PH_IDLE,
    PH_ABSORB,
    PH_PERMUTE,
    PH_SQUEEZE,
    PH_FINISH
  } phase_e;

  // CONTROL REGISTERS
  mk_cmd_t cmd_r;
  phase_e phase_r;
  phase_e phase_nxt;
  logic [4:0] slot_r;  // absorb or squeeze lane
  logic [4:0] slot_nxt;
  logic [3:0] block_r;
  logic [3:0] block_nxt;
  logic [7:0] word_r;  // words of c taken
  logic [7:0] word_nxt;
  logic [4:0] round_r;
  logic [4:0] round_nxt;
  logic [3:0] step_r;  // 0 linear layer, 1 to 10 chi
  logic [3:0] step_nxt;
  logic [4:0] gap_r;
  logic [4:0] gap_nxt;
  logic [1:0] finish_r;
  logic [1:0] finish_nxt;
  logic feed_r;
  logic insert_r;
  logic rand_req_r;
  logic fault_r;

  // DATA REGISTERS
  key_sh_t seed_r;  // r or sigma, for PRF
  key_sh_t seed_nxt;
  logic lane_valid_r;

  // ABSORB PIPELINE
  logic abs_valid_r;
  logic [4:0] abs_lane_r;
  logic abs_pub_r;
  word64_sh_t abs_value_r;

  // COMMAND DECODE
  logic cmd_clear;
  logic cmd_accept;
  logic cmd_drop;
  logic [4:0] rate_last;
  logic last_block;
  logic seed_slot;
  logic pub_slot;
  logic [4:0] pad_lane;
  word64_t pad_value;
  key_sh_t seed_source;
  logic [4:0] squeeze_last;
  logic perm_end;
  logic finish_last;

  // MK_CLEAR is taken in any state. Any other command while busy is dropped and reported.
  assign cmd_clear = i_cmd_valid && i_cmd.op == MK_CLEAR;
  assign cmd_accept = cmd_clear || (i_cmd_valid && ((phase_r == PH_IDLE) || o_done));
  assign cmd_drop = i_cmd_valid && !cmd_accept;
  assign rate_last = (cmd_r.op == MK_G) ? 5'(RATE_SHA3_512 - 1) : 5'(RATE_SHAKE256 - 1);
  assign last_block = (cmd_r.op != MK_J) || (block_r == j_blocks(cmd_r.pset) - 4'd1);
  assign seed_slot = (block_r == 4'd0) && (slot_r < 5'd4);
  assign seed_source = (cmd_r.op == MK_PRF) ? seed_r : i_seed;
  assign squeeze_last = (block_r != 4'd0) ? 5'd6 : (cmd_r.eta3 ? 5'd16 : 5'd15);
  assign perm_end = (phase_r == PH_PERMUTE) && (round_r == 5'(ROUNDS - 1)) &&
      (step_r == 4'(ROUND_STEPS - 1));
  assign finish_last = (finish_r == ((cmd_r.op == MK_G && cmd_r.unmask_rho) ? 2'd2 : 2'd0));

  always_comb begin
    unique case (cmd_r.op)
      MK_G:    pub_slot = !cmd_r.keygen && (slot_r >= 5'd4) && (slot_r < 5'd8);
      MK_J:    pub_slot = !seed_slot && (word_r < j_words(cmd_r.pset));
      default: pub_slot = 1'b0;
    endcase
  end

  // Domain byte and the public byte ahead of it, both in share 0.
  always_comb begin
    unique case (cmd_r.op)
      MK_G: begin
        if (cmd_r.keygen) begin
          pad_lane  = 5'd4;
          pad_value = {48'd0, 8'h06, 5'd0, pset_params(cmd_r.pset).k};
        end else begin
          pad_lane  = 5'd8;
          pad_value = 64'h06;
        end
      end
      MK_J: begin
        pad_lane  = j_pad_lane(cmd_r.pset);
        pad_value = 64'h1F;
      end
      default: begin
        pad_lane  = 5'd4;
        pad_value = {48'd0, 8'h1F, cmd_r.nonce};
      end
    endcase
  end

  // SEQUENCING
  always_comb begin
    phase_nxt = phase_r;
    slot_nxt = slot_r;
    block_nxt = block_r;
    word_nxt = word_r;
    round_nxt = round_r;
    step_nxt = step_r;
    gap_nxt = gap_r;
    finish_nxt = finish_r;

    unique case (phase_r)
      PH_IDLE: ;

      // One extra slot lets the last lane land before the permutation reads the state.
      PH_ABSORB: begin
        if (slot_r <= rate_last && pub_slot) begin
          word_nxt = word_r + 8'd1;
        end
        if (slot_r == rate_last + 5'd1) begin
          phase_nxt = PH_PERMUTE;
          round_nxt = '0;
          step_nxt  = '0;
        end else begin
          slot_nxt = slot_r + 5'd1;
        end
      end

      PH_PERMUTE: begin
        if (step_r == 4'(ROUND_STEPS - 1)) begin
          step_nxt  = '0;
          round_nxt = round_r + 5'd1;
        end else begin
          step_nxt = step_r + 4'd1;
        end
        if (perm_end) begin
          slot_nxt = '0;
          gap_nxt  = '0;
          unique case (cmd_r.op)
            MK_PRF:  phase_nxt = PH_SQUEEZE;
            MK_J: begin
              if (last_block) begin
                phase_nxt = PH_FINISH;
              end else begin
                phase_nxt = PH_ABSORB;
                block_nxt = block_r + 4'd1;
              end
            end
            default: phase_nxt = PH_FINISH;
          endcase
        end
      end

      PH_SQUEEZE: begin
        if (gap_r != '0) begin
          gap_nxt = gap_r - 5'd1;
        end else if (slot_r == squeeze_last) begin
          if (cmd_r.eta3 && block_r == 4'd0) begin
            phase_nxt = PH_PERMUTE;
            block_nxt = 4'd1;
            round_nxt = '0;
            step_nxt  = '0;
          end else begin
            phase_nxt = PH_FINISH;
          end
        end else begin
          slot_nxt = slot_r + 5'd1;
          gap_nxt  = cmd_r.lane_gap;
        end
      end

      PH_FINISH: begin
        finish_nxt = finish_r + 2'd1;
        if (finish_last) begin
          phase_nxt = PH_IDLE;
        end
      end

      default: phase_nxt = PH_IDLE;
    endcase

    // A new command may start in the o_done cycle of the last one.
    if (cmd_accept) begin
      slot_nxt   = '0;
      block_nxt  = '0;
      word_nxt   = '0;
      round_nxt  = '0;
      step_nxt   = '0;
      gap_nxt    = '0;
      finish_nxt = '0;
      phase_nxt  = (i_cmd.op == MK_CLEAR) ? PH_FINISH : PH_ABSORB;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_r <= '0;
      phase_r <= PH_IDLE;
      slot_r <= '0;
      block_r <= '0;
      word_r <= '0;
      round_r <= '0;
      step_r <= '0;
      gap_r <= '0;
      finish_r <= '0;
      feed_r <= 1'b0;
      insert_r <= 1'b0;
      rand_req_r <= 1'b0;
      fault_r <= 1'b0;
    end else begin
      if (cmd_accept) begin
        cmd_r <= i_cmd;
      end
      phase_r <= phase_nxt;
      slot_r <= slot_nxt;
      block_r <= block_nxt;
      word_r <= word_nxt;
      round_r <= round_nxt;
      step_r <= step_nxt;
      gap_r <= gap_nxt;
      finish_r <= finish_nxt;
      feed_r <= (phase_nxt == PH_PERMUTE) && (step_nxt >= 4'd1) && (step_nxt <= 4'(CHI_GROUPS));
      insert_r <= (phase_nxt == PH_PERMUTE) && (step_nxt >= 4'(1 + AND_LATENCY));
      rand_req_r <= (phase_nxt == PH_PERMUTE) && (step_nxt < 4'(CHI_GROUPS));
      fault_r <= cmd_drop;
    end
  end

  assign o_fault = fault_r;
  assign o_busy = (phase_r != PH_IDLE) && !o_done;
  assign o_done = (phase_r == PH_FINISH) && finish_last;
  assign o_rand_req = rand_req_r;
  assign o_pub_req = (phase_r == PH_ABSORB) && (slot_r <= rate_last) && pub_slot;

  // ABSORB LANE
  // Seed and padding go through a register so that they land together with the public word
  // that was requested in the same slot. A lane in flight at MK_CLEAR is not absorbed, because
  // it would put seed bits into the cleared state. Its public word still arrives and is ignored.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abs_valid_r <= 1'b0;
      abs_pub_r   <= 1'b0;
      abs_lane_r  <= '0;
    end else begin
      abs_valid_r <= (phase_r == PH_ABSORB) && (slot_r <= rate_last) && !cmd_accept;
      abs_pub_r   <= o_pub_req;
      abs_lane_r  <= slot_r;
    end
  end

  word64_t pad_word;
  word64_sh_t seed_lane;

  always_comb begin
    pad_word = '0;
    if (phase_r == PH_ABSORB && last_block && slot_r == pad_lane) begin
      pad_word = pad_value;
    end
    if (phase_r == PH_ABSORB && last_block && slot_r == rate_last) begin
      pad_word[63] = 1'b1;
    end
    for (int s = 0; s < SHARES; s++) begin
      seed_lane[s] = '0;
      if (phase_r == PH_ABSORB && seed_slot) begin
        seed_lane[s] = seed_source[s][64*slot_r[1:0]+:64];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    abs_value_r[0] <= seed_lane[0] ^ pad_word;
    for (int s = 1; s < SHARES; s++) begin
      abs_value_r[s] <= seed_lane[s];
    end
  end

  // CHI GADGETS
  // Operands and fresh bits are both forced to zero outside the eight feed cycles of a round.
  // i_rand is held between draws, and a held draw meeting zero operands would step the blinded
  // register of each gadget from b_j ^ r to r, which shows share j in domain i.
  logic [SHARES-1:0][SLICES_PER_CYCLE-1:0][LANES-1:0] share_slices;
  logic [SHARES-1:0][SLICES_PER_CYCLE-1:0][LANES-1:0] share_chi_and;
  logic [RAND_W_MKECCAK-1:0] gadget_rand;
  bit_sh_t [GADGETS-1:0] gadget_b;

  assign gadget_rand = i_rand & {RAND_W_MKECCAK{feed_r}};

  if (3 * GADGETS != RAND_W_MKECCAK) begin : g_rand_width_check
    $error("dhk_mkeccak: i_rand must carry three bits for each gadget");
  end

  for (genvar z = 0; z < SLICES_PER_CYCLE; z++) begin : g_slice
    for (genvar y = 0; y < 5; y++) begin : g_row
      for (genvar x = 0; x < 5; x++) begin : g_column
        localparam int unsigned LANE = x + 5 * y;
        localparam int unsigned NEXT = (x + 1) % 5 + 5 * y;
        localparam int unsigned AFTER = (x + 2) % 5 + 5 * y;
        localparam int unsigned INDEX = 25 * z + LANE;

        bit_sh_t operand_a;
        bit_sh_t operand_b;
        bit_sh_t product;

        for (genvar s = 0; s < SHARES; s++) begin : g_share
          if (s == 0) begin : g_not
            assign operand_a[s] = ~share_slices[s][z][NEXT] & feed_r;
          end else begin : g_pass
            assign operand_a[s] = share_slices[s][z][NEXT] & feed_r;
          end
          assign operand_b[s] = share_slices[s][z][AFTER] & feed_r;
          assign share_chi_and[s][z][LANE] = product[s];
        end

        assign gadget_b[INDEX] = operand_b;

        dhk_hpc2_and u_and (
            .i_clk (i_clk),
            .i_a   (operand_a),
            .i_b   (operand_b),
            .i_rand(gadget_rand[3*INDEX+:3]),
            .o_c   (product)
        );
      end
    end
  end

  // PRF LANES
  logic emit;
  logic lane_clear;

  assign emit = (phase_r == PH_SQUEEZE) && (gap_r == '0);
  assign lane_clear = (phase_r == PH_FINISH) && (cmd_r.op == MK_CLEAR);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_valid_r <= 1'b0;
    end else begin
      lane_valid_r <= emit && !cmd_accept;
    end
  end

  assign o_lane_valid = lane_valid_r;

  // SHARE DOMAINS
  logic [2:0] group;
  logic [SLICES_PER_CYCLE-1:0] iota_bits;
  keccak_lane_t round_rc;

  assign group = 3'(step_r - 4'(1 + AND_LATENCY));
  assign round_rc = round_constant(round_r);
  assign iota_bits = round_rc[SLICES_PER_CYCLE*group+:SLICES_PER_CYCLE];

  word64_sh_t absorb_word;
  logic linear_step;
  logic chi_step;
  keccak_lane_t [SHARES-1:0][KEY_LANES-1:0] share_key;

  always_comb begin
    absorb_word = abs_value_r;
    if (abs_pub_r && i_pub_valid) begin
      absorb_word[0] = abs_value_r[0] ^ i_pub_word;
    end
  end

  assign linear_step = (phase_r == PH_PERMUTE) && (step_r == 4'd0);
  assign chi_step = (phase_r == PH_PERMUTE) && (step_r != 4'd0);

  for (genvar s = 0; s < SHARES; s++) begin : g_domain
    logic [SLICES_PER_CYCLE-1:0] iota;

    assign iota = (s == 0) ? iota_bits : '0;

    dhk_mkeccak_share u_share (
        .i_clk         (i_clk),
        .i_clear       (cmd_accept),
        .i_absorb_valid(abs_valid_r),
        .i_absorb_lane (abs_lane_r),
        .i_absorb_word (absorb_word[s]),
        .i_linear      (linear_step),
        .i_chi         (chi_step),
        .i_insert      (insert_r),
        .i_chi_and     (share_chi_and[s]),
        .i_iota        (iota),
        .o_slices      (share_slices[s]),
        .i_lane_load   (emit),
        .i_lane_clear  (lane_clear),
        .i_lane_index  (slot_r),
        .o_lane        (o_lane[s]),
        .o_key         (share_key[s])
    );

    for (genvar l = 0; l < KEY_LANES / 2; l++) begin : g_key
      assign o_key_low[s][64*l+:64]  = share_key[s][l];
      assign o_key_high[s][64*l+:64] = share_key[s][l+KEY_LANES/2];
    end
  end

  // SAVED SEED
  always_comb begin
    seed_nxt = seed_r;
    if (phase_r == PH_FINISH && finish_r == 2'd0) begin
      if (cmd_r.op == MK_G) begin
        seed_nxt = o_key_high;
      end else if (cmd_r.op == MK_CLEAR) begin
        seed_nxt = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    seed_r <= seed_nxt;
  end

  // RHO UNMASK POINT
  logic rho_en;

  assign rho_en = (phase_r == PH_FINISH) && (finish_r == 2'd0) && (cmd_r.op == MK_G) &&
      cmd_r.unmask_rho;

  dhk_unmask_bool #(
      .WIDTH(256)
  ) u_rho_unmask (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (rho_en),
      .i_x    (o_key_low),
      .o_x    (o_rho)
  );

  assign o_rho_valid = o_done && (cmd_r.op == MK_G) && cmd_r.unmask_rho;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_fault_after_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fault |-> $past(cmd_drop));
  a_drop_reported :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_drop |=> o_fault);
  a_clear_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_clear |=> o_done && !o_busy && !feed_r && !rand_req_r && !abs_valid_r && !o_lane_valid);
  a_command_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid |-> i_cmd.op inside {MK_G, MK_J, MK_PRF, MK_CLEAR});
  a_public_word_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pub_valid == abs_pub_r);
  a_rand_before_feed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rand_req_r && !cmd_clear |=> feed_r);
  a_feed_after_rand :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) feed_r |-> $past(rand_req_r));
  a_feed_in_permutation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) feed_r |-> phase_r == PH_PERMUTE);
  a_absorb_outside_permutation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) abs_valid_r |-> phase_r == PH_ABSORB);
  a_rho_only_in_g :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rho_en |-> cmd_r.keygen);

  // LATENCY
  // The sequencer places every other unit around mk_latency of dhk_mkeccak_pkg, so o_done
  // must come in exactly that cycle after the command.
  int latency_r;
  int elapsed_r;  // cycles since the command, zero when none runs

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      latency_r <= 0;
      elapsed_r <= 0;
    end else if (cmd_accept) begin
      latency_r <= mk_latency(i_cmd.op, i_cmd.pset, i_cmd.unmask_rho, i_cmd.eta3, i_cmd.lane_gap);
      elapsed_r <= 1;
    end else if (o_done) begin
      elapsed_r <= 0;
    end else if (elapsed_r != 0) begin
      elapsed_r <= elapsed_r + 1;
    end
  end

  a_done_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> elapsed_r == latency_r);
  a_done_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      elapsed_r != 0 && elapsed_r == latency_r |-> o_done);
  a_prf_first_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || cmd_clear)
      cmd_accept && i_cmd.op == MK_PRF |-> ##1 !o_lane_valid [* MK_PRF_FIRST_LANE - 1] ##1 o_lane_valid);

  // A held draw may reach a gadget only while its b operand is zero in both cycles, or the
  // blinded register steps between b_j ^ r and a second value under the same r.
  for (genvar g = 0; g < GADGETS; g++) begin : g_gadget_check
    a_held_draw_after_operand :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !rand_req_r && (gadget_b[g] != '0) |=> gadget_rand[3*g+:3] == '0);
    a_held_draw_with_operand :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !rand_req_r |=> (gadget_rand[3*g+:3] == '0) || (gadget_b[g] == '0));
  end
`endif

endmodule
