// Word streams of key generation: rho to dhk_xof, dhk_dma and dhk_keyslot, then H(ek) and z shares to dhk_keyslot.
module dhk_top_keygen_words
  import dhk_pkg::*;
  import dhk_keyslot_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic   i_ks_cmd_valid,
    input ks_op_e i_ks_op,
    input logic   i_ks_abort,

    input logic    i_rho_valid,
    input key_t    i_rho,
    input key_t    i_hek,
    input key_sh_t i_seed,  // z, the second seed of dhk_rng, held until RNG_CLEAR

    output logic o_rho_valid,  // 64-bit rho words, cycles 1 to 4 after KS_FILL_RHO
    output word64_t o_rho_word,
    output logic o_word_valid,  // 32-bit words, cycles 1 to 8 after KS_FILL_RHO or KS_FILL_HEK
    output word32_t o_word,
    output logic o_word_sh_valid,  // z share words, cycles 1 to 8 after KS_FILL_Z
    output word32_sh_t o_word_sh
);

  localparam int unsigned WORD_IDX_W = $clog2(SEED_WORDS);
  localparam int unsigned RHO_WORDS = 4;

  typedef enum logic [1:0] {
    FILL_NONE = 2'd0,
    FILL_RHO  = 2'd1,
    FILL_HEK  = 2'd2,
    FILL_Z    = 2'd3
  } fill_e;

  key_t                   rho_r;
  fill_e                  fill_r;
  fill_e                  fill_nxt;
  logic  [WORD_IDX_W-1:0] index_r;
  logic  [WORD_IDX_W-1:0] index_nxt;
  logic                   keyslot_only;

  // H(ek) and z go to dhk_keyslot alone, which drops a fill in the cycle of its abort and
  // ends a running one, so both streams do the same. rho also feeds dhk_xof and dhk_dma,
  // which run on after an abort, so its stream is kept.
  assign keyslot_only = i_ks_op inside {KS_FILL_HEK, KS_FILL_Z};

  always_comb begin
    fill_nxt  = fill_r;
    index_nxt = index_r;
    if (i_ks_abort && (fill_r inside {FILL_HEK, FILL_Z} || (i_ks_cmd_valid && keyslot_only))) begin
      fill_nxt  = FILL_NONE;
      index_nxt = '0;
    end else if (i_ks_cmd_valid) begin
      index_nxt = '0;
      unique case (i_ks_op)
        KS_FILL_RHO: fill_nxt = FILL_RHO;
        KS_FILL_HEK: fill_nxt = FILL_HEK;
        KS_FILL_Z:   fill_nxt = FILL_Z;
        default:     fill_nxt = FILL_NONE;
      endcase
    end else if (fill_r != FILL_NONE) begin
      index_nxt = index_r + 1'b1;
      if (index_r == WORD_IDX_W'(SEED_WORDS - 1)) begin
        fill_nxt = FILL_NONE;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r  <= FILL_NONE;
      index_r <= '0;
      rho_r   <= '0;
    end else begin
      fill_r  <= fill_nxt;
      index_r <= index_nxt;
      if (i_rho_valid) begin
        rho_r <= i_rho;
      end
    end
  end

  // PUBLIC WORDS
  assign o_rho_valid = fill_r == FILL_RHO && index_r < WORD_IDX_W'(RHO_WORDS);
  assign o_rho_word = o_rho_valid ? rho_r[64*index_r[1:0]+:64] : '0;
  assign o_word_valid = fill_r inside {FILL_RHO, FILL_HEK};
  assign o_word       = fill_r == FILL_RHO ? rho_r[32*index_r+:32]
                      : fill_r == FILL_HEK ? i_hek[32*index_r+:32] : '0;

  // Z SHARES
  // Each output share is a slice of the same domain of the entropy seed.
  assign o_word_sh_valid = fill_r == FILL_Z;

  for (genvar d = 0; d < SHARES; d++) begin : g_share
    assign o_word_sh[d] = o_word_sh_valid ? i_seed[d][32*index_r+:32] : '0;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_command_while_filling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ks_cmd_valid |-> fill_r == FILL_NONE);

  a_keyslot_stream_ends_on_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ks_abort |=> !(fill_r inside {FILL_HEK, FILL_Z}));
`endif

endmodule
