// Shares of z for the four slots, held in flops per share domain.
module dhk_keyslot_z
  import dhk_pkg::*;
  import dhk_keyslot_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_read_start,  // stream z and refresh it in place
    input logic i_write_start,
    input logic i_zero_start,
    input slot_t i_slot,
    input logic i_abort,  // ends a write, a read runs on

    // Write beats
    input logic       i_pub_valid,  // public word, masked here
    input word32_t    i_pub,
    input logic       i_sh_valid,   // word already in shares
    input word32_sh_t i_sh,

    input logic [RAND_W_KEYSLOT-1:0] i_rand,

    output logic       o_z_valid,
    output word32_sh_t o_z,

    output logic o_write_done,
    output logic o_busy
);

  typedef enum logic [1:0] {
    MODE_IDLE,
    MODE_READ,
    MODE_WRITE
  } mode_e;

  localparam int unsigned WORD_IDX_W = $clog2(SEED_WORDS);

  // CONTROL STATE
  mode_e mode_r;
  mode_e mode_nxt;
  slot_t slot_r;
  logic [WORD_IDX_W:0] step_r;  // word at the gadget input
  logic [WORD_IDX_W:0] step_nxt;
  logic [WORD_IDX_W-1:0] back_r;  // word at the gadget output
  logic back_valid_r;

  // STORE
  word32_t [SHARES-1:0][KEYSLOTS-1:0][SEED_WORDS-1:0] z_r;
  word32_t [SHARES-1:0][KEYSLOTS-1:0][SEED_WORDS-1:0] z_nxt;

  // GADGET INPUT
  // A read clears the word as it enters the gadget and writes the refreshed word
  // back from the gadget output a cycle later, so no flop holds the old and the new
  // sharing of a word in consecutive cycles.
  logic read_take;
  logic write_take;
  word32_sh_t gadget_in;
  logic [1:0][31:0] gadget_rand;
  word32_sh_t gadget_out;

  assign read_take  = mode_r == MODE_READ && step_r < (WORD_IDX_W + 1)'(SEED_WORDS);
  assign write_take = mode_r == MODE_WRITE && (i_pub_valid || i_sh_valid);

  always_comb begin
    gadget_in   = '0;
    gadget_rand = '0;
    if (read_take) begin
      for (int d = 0; d < SHARES; d++) begin
        gadget_in[d] = z_r[d][slot_r][step_r[WORD_IDX_W-1:0]];
      end
      gadget_rand = i_rand;
    end else if (write_take) begin
      gadget_in   = i_sh_valid ? i_sh : {32'd0, 32'd0, i_pub};
      gadget_rand = i_rand;
    end
  end

  dhk_keyslot_ref_bool #(
      .WIDTH(32)
  ) u_refresh (
      .i_clk (i_clk),
      .i_x   (gadget_in),
      .i_rand(gadget_rand),
      .o_x   (gadget_out)
  );

  // STORE UPDATE
  always_comb begin
    z_nxt = z_r;
    if (read_take) begin
      for (int d = 0; d < SHARES; d++) begin
        z_nxt[d][slot_r][step_r[WORD_IDX_W-1:0]] = '0;
      end
    end
    if (back_valid_r) begin
      for (int d = 0; d < SHARES; d++) begin
        z_nxt[d][slot_r][back_r] = gadget_out[d];
      end
    end
    if (i_zero_start) begin
      for (int d = 0; d < SHARES; d++) begin
        z_nxt[d][i_slot] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    z_r <= z_nxt;
  end

  // CONTROL
  always_comb begin
    mode_nxt = mode_r;
    step_nxt = step_r;
    o_write_done = 1'b0;

    unique case (mode_r)
      MODE_IDLE: begin
        step_nxt = '0;
        if (i_read_start) begin
          mode_nxt = MODE_READ;
        end else if (i_write_start) begin
          mode_nxt = MODE_WRITE;
        end
      end
      MODE_READ: begin
        step_nxt = step_r + 1'b1;
        if (step_r == (WORD_IDX_W + 1)'(SEED_WORDS)) begin
          mode_nxt = MODE_IDLE;
        end
      end
      default: begin
        if (write_take) begin
          step_nxt = step_r + 1'b1;
        end
        if (i_abort) begin
          mode_nxt = MODE_IDLE;
        end else if (write_take && step_r == (WORD_IDX_W + 1)'(SEED_WORDS - 1)) begin
          mode_nxt = MODE_IDLE;
          o_write_done = 1'b1;
        end
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r <= MODE_IDLE;
      slot_r <= '0;
      step_r <= '0;
      back_r <= '0;
      back_valid_r <= 1'b0;
    end else begin
      mode_r <= mode_nxt;
      if (mode_r == MODE_IDLE && (i_read_start || i_write_start)) begin
        slot_r <= i_slot;
      end
      step_r <= step_nxt;
      back_r <= step_r[WORD_IDX_W-1:0];
      back_valid_r <= read_take || (write_take && !i_abort);
    end
  end

  // OUTPUTS
  logic z_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      z_valid_r <= 1'b0;
    end else begin
      z_valid_r <= read_take;
    end
  end

  assign o_z_valid = z_valid_r;
  assign o_z = z_valid_r ? gadget_out : '0;
  assign o_busy = mode_r != MODE_IDLE || back_valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read_start || i_write_start || i_zero_start |-> mode_r == MODE_IDLE && !back_valid_r);

  a_one_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_read_start, i_write_start, i_zero_start}
  ));

  logic back_read_r;

  always_ff @(posedge i_clk) begin
    back_read_r <= i_rst_n && read_take;
  end

  for (genvar d = 0; d < SHARES; d++) begin : g_check_domain
    a_refresh_over_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        back_read_r |-> z_r[d][slot_r][back_r] == '0);
  end

  a_one_beat_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_pub_valid && i_sh_valid));
`endif

endmodule
