// Masked re-encryption check and selection of K' or the implicit-rejection key.
module dhk_pams
  import dhk_pkg::*;
  import dhk_lane_pkg::*;
  import dhk_pams_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_cmd_valid,
    input  pams_cmd_t                   i_cmd,
    output logic                        o_fault,       // a command was dropped
    output logic                        o_busy,        // a row result or the selection runs
    input  logic                        i_coef_valid,
    input  coef_sh_t                    i_coef,        // u' then v', three shares
    input  code_t                       i_code,        // public c of the same coefficient
    input  logic      [RAND_W_PAMS-1:0] i_rand,
    input  key_sh_t                     i_key_prime,   // held from SELECT to o_key_valid
    input  key_sh_t                     i_key_bar,
    output logic                        o_key_valid,
    output key_sh_t                     o_key
);

  localparam int unsigned STEP_W = $clog2(PAMS_SELECT_LATENCY + 1);
  localparam int unsigned CHUNK_W = $clog2(SELECT_CHUNKS);

  if (RAND_W_PAMS != LANE_RAND_W + 3) begin : g_rand_width_check
    $error("RAND_W_PAMS must hold the lane bits and one flag gadget");
  end

  // COMMANDS
  // Every command but CLEAR is dropped during a selection, and BEGIN also while the lane or
  // the match flag still holds a coefficient. CLEAR is taken in any state.
  logic cmd_begin;
  logic cmd_width;
  logic cmd_select;
  logic cmd_clear;

  assign cmd_begin  = i_cmd_valid && i_cmd.op == PAMS_OP_BEGIN;
  assign cmd_width  = i_cmd_valid && i_cmd.op == PAMS_OP_WIDTH;
  assign cmd_select = i_cmd_valid && i_cmd.op == PAMS_OP_SELECT;
  assign cmd_clear  = i_cmd_valid && i_cmd.op == PAMS_OP_CLEAR;

  logic lane_busy;
  logic [GADGET_LATENCY-1:0] flag_sent_r;  // lane results in the match flag gadget
  logic busy_r;
  logic cmd_drop;
  logic take_begin;
  logic take_width;
  logic take_select;
  logic fault_r;

  assign cmd_drop = (cmd_begin || cmd_width || cmd_select) && busy_r
      || cmd_begin && (lane_busy || flag_sent_r != '0);
  assign take_begin = cmd_begin && !cmd_drop;
  assign take_width = cmd_width && !cmd_drop;
  assign take_select = cmd_select && !cmd_drop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fault_r <= 1'b0;
    end else begin
      fault_r <= cmd_drop;
    end
  end

  assign o_fault = fault_r;
  assign o_busy  = busy_r || lane_busy || flag_sent_r != '0;

  width_t width_r;
  logic [STEP_W-1:0] step_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      width_r <= width_t'(4);
      busy_r  <= 1'b0;
      step_r  <= '0;
    end else begin
      if (take_begin || take_width) begin
        width_r <= i_cmd.d;
      end
      if (cmd_clear) begin
        busy_r <= 1'b0;
        step_r <= '0;
      end else if (take_select) begin
        busy_r <= 1'b1;
        step_r <= STEP_W'(1);
      end else if (busy_r) begin
        busy_r <= step_r != STEP_W'(PAMS_SELECT_LATENCY - 1);
        step_r <= step_r + STEP_W'(1);
      end
    end
  end

  // SELECTION SCHEDULE
  logic fold_issue;
  logic match_capture;
  logic chunk_issue_r;  // bank lent out
  logic chunk_write;
  logic [CHUNK_W-1:0] issue_chunk;
  logic [CHUNK_W-1:0] write_chunk;

  assign fold_issue = busy_r && step_r == STEP_W'(FOLD_AT + 1);
  assign match_capture = busy_r && step_r == STEP_W'(MATCH_AT);
  assign chunk_write = busy_r && step_r >= STEP_W'(WRITE_AT)
      && step_r < STEP_W'(WRITE_AT + SELECT_CHUNKS);
  assign issue_chunk = CHUNK_W'(step_r - STEP_W'(CHUNK_AT));

  // The bypass enable reaches every lane gadget, so it is taken from a register.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chunk_issue_r <= 1'b0;
    end else begin
      chunk_issue_r <= !cmd_clear && busy_r && step_r >= STEP_W'(CHUNK_AT - 1)
          && step_r < STEP_W'(CHUNK_AT + SELECT_CHUNKS - 1);
    end
  end
  assign write_chunk = CHUNK_W'(step_r - STEP_W'(WRITE_AT));

  // COMPARISON LANE
  logic lane_valid;
  bit_sh_t lane_match;
  bit_sh_t [LANE_GADGETS-1:0] ext_a;
  bit_sh_t [LANE_GADGETS-1:0] ext_b;
  bit_sh_t [LANE_GADGETS-1:0] ext_c;

  dhk_lane_core u_lane (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_clear (cmd_clear),
      .i_valid (i_coef_valid),
      .i_x     (i_coef),
      .i_c     (i_code),
      .i_d     (width_r),
      .i_rand  (i_rand[LANE_RAND_W-1:0]),
      .i_ext_en(chunk_issue_r),
      .i_ext_a (ext_a),
      .i_ext_b (ext_b),
      .o_ext_c (ext_c),
      .o_busy  (lane_busy),
      .o_valid (lane_valid),
      .o_match (lane_match)
  );

  // MATCH FLAG
  // The flag gadget takes its own output back, so with its latency of two it carries two
  // partial flags. It runs only in the cycles of a lane result and of the fold, with its
  // operands and fresh bits zero in every other cycle. In between, the partial flags wait in
  // part_r, first in part_r[0], and a lane result that finds none in the gadget takes one
  // from there.
  logic flag_run;
  logic flag_back;  // a partial flag leaves the gadget
  logic [2:0] flag_rand;
  bit_sh_t flag_a;
  bit_sh_t flag_b;
  bit_sh_t flag_c;
  bit_sh_t part_r[2];
  bit_sh_t match_r;

  if (GADGET_LATENCY != 2) begin : g_flag_latency_check
    $error("the match flag holds exactly two partial flags");
  end

  assign flag_back = flag_sent_r[GADGET_LATENCY-1];
  assign flag_run  = lane_valid || fold_issue;
  assign flag_rand = i_rand[LANE_RAND_W+:3] & {3{flag_run}};

  always_comb begin
    flag_a = '0;
    flag_b = '0;
    if (fold_issue) begin
      flag_a = part_r[0];
      flag_b = flag_back ? flag_c : part_r[1];
    end else if (lane_valid) begin
      flag_a = lane_match;
      flag_b = flag_back ? flag_c : part_r[0];
    end
  end

  dhk_hpc2_and u_flag (
      .i_clk (i_clk),
      .i_a   (flag_a),
      .i_b   (flag_b),
      .i_rand(flag_rand),
      .o_c   (flag_c)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || cmd_clear) begin
      flag_sent_r <= '0;
    end else begin
      flag_sent_r <= {flag_sent_r[GADGET_LATENCY-2:0], lane_valid};
    end
  end

  // BEGIN loads a public one into both partial flags.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || cmd_clear) begin
      part_r[0] <= '0;
      part_r[1] <= '0;
    end else if (take_begin) begin
      part_r[0] <= bit_sh_t'(1);
      part_r[1] <= bit_sh_t'(1);
    end else if (lane_valid && !flag_back) begin
      part_r[0] <= part_r[1];
    end else if (!flag_run && flag_back) begin
      if (flag_sent_r[0]) begin
        part_r[0] <= flag_c;
      end else begin
        part_r[1] <= flag_c;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || cmd_clear) begin
      match_r <= '0;
    end else if (match_capture) begin
      match_r <= flag_c;
    end
  end

  // KEY SELECTION
  // K = K-bar ^ (match & (K' ^ K-bar)), one chunk of LANE_GADGETS bits a cycle through the
  // lane gadgets, which are free once the last coefficient has left the lane.
  key_sh_t key_diff;

  for (genvar i = 0; i < SHARES; i++) begin : g_diff
    assign key_diff[i] = i_key_prime[i] ^ i_key_bar[i];
  end

  for (genvar g = 0; g < LANE_GADGETS; g++) begin : g_select
    always_comb begin
      ext_b[g] = '0;
      for (int unsigned j = 0; j < SELECT_CHUNKS; j++) begin
        if (j * LANE_GADGETS + g < KEY_W && issue_chunk == CHUNK_W'(j)) begin
          for (int unsigned i = 0; i < SHARES; i++) begin
            ext_b[g][i] = key_diff[i][j*LANE_GADGETS+g];
          end
        end
      end
    end

    assign ext_a[g] = match_r;
  end

  key_sh_t key_r;
  logic key_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      key_r <= '0;
      key_valid_r <= 1'b0;
    end else begin
      key_valid_r <= !cmd_clear && busy_r && step_r == STEP_W'(PAMS_SELECT_LATENCY - 1);
      for (int unsigned b = 0; b < KEY_W; b++) begin
        for (int unsigned i = 0; i < SHARES; i++) begin
          if (cmd_clear) begin
            key_r[i][b] <= 1'b0;
          end else if (chunk_write && write_chunk == CHUNK_W'(b / LANE_GADGETS)) begin
            key_r[i][b] <= i_key_bar[i][b] ^ ext_c[b%LANE_GADGETS][i];
          end
        end
      end
    end
  end

  assign o_key = key_r;
  assign o_key_valid = key_valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_coef_while_selecting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> !i_coef_valid);
  a_fault_after_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fault |-> $past(cmd_drop));
  a_drop_reported :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_drop |=> o_fault);
  a_clear_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_clear |=> !busy_r && !lane_busy && flag_sent_r == '0 && !chunk_issue_r && !o_key_valid
      && key_r == '0 && match_r == '0);
  a_width_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (take_begin || take_width) |-> i_cmd.d inside {4'd4, 4'd5, 4'd10, 4'd11});
  a_key_valid_fixed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || cmd_clear)
      take_select |-> ##PAMS_SELECT_LATENCY o_key_valid);
  a_lane_empty_at_fold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fold_issue |-> !lane_valid && !flag_sent_r[0]);

  // HELD DRAWS
  // The rules of dhk_lane_core, for the flag gadget and the whole of i_rand.
  logic [RAND_W_PAMS-1:0] rand_last_r;
  bit_sh_t flag_a_last_r;
  bit_sh_t flag_b_last_r;
  logic draw_held;
  logic forced_zero;

  always_ff @(posedge i_clk) begin
    rand_last_r   <= i_rand;
    flag_a_last_r <= flag_a;
    flag_b_last_r <= flag_b;
  end

  assign draw_held   = i_rand == rand_last_r;
  assign forced_zero = flag_rand == '0 && (i_rand[LANE_RAND_W+:3] != '0 || i_rand == '0);

  a_held_draw_operand :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      draw_held && flag_rand != '0 |-> flag_a == flag_a_last_r && flag_b == flag_b_last_r);
  a_zero_draw_operand :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) forced_zero |-> flag_b == '0);
`endif

endmodule
