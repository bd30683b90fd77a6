// Two keyslot units on one command and stream timing, each with its own keys and fresh bits.
`include "dhk_miter_rules.svh"

module dhk_keyslot_miter
  import dhk_pkg::*;
  import dhk_keyslot_pkg::*;
#(
    localparam int unsigned COPIES = 2
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_cmd_valid,
    input ks_cmd_t                i_cmd,
    input logic    [KEYSLOTS-1:0] i_abort_zeroize,
    input logic                   i_abort,
    input logic                   i_stop,
    input logic    [        31:0] i_kb_timeout,
    input logic                   i_coef_valid,
    input logic                   i_coef_sh_valid,
    input logic                   i_word_valid,
    input logic                   i_word_sh_valid,
    input logic                   i_hash_valid,
    input logic                   i_res_valid,
    input logic                   i_res_dry,
    input logic                   i_key_valid,
    input logic                   i_kb_ready,

    // DATA OF EACH COPY
    input coef_t      [COPIES-1:0]                     i_coef,
    input coef_sh_t   [COPIES-1:0]                     i_coef_sh,
    input word32_t    [COPIES-1:0]                     i_word,
    input word32_sh_t [COPIES-1:0]                     i_word_sh,
    input logic       [COPIES-1:0]                     i_hash_equal,
    input residues_t  [COPIES-1:0]                     i_res,
    input logic       [COPIES-1:0][RAND_W_KEYSLOT-1:0] i_rand,
    input key_sh_t    [COPIES-1:0]                     i_key,

    // HANDSHAKES OF BOTH COPIES
    output logic [COPIES-1:0]               o_busy,
    output logic [COPIES-1:0]               o_fault,
    output logic [COPIES-1:0]               o_sweep_done,
    output logic [COPIES-1:0]               o_load_done,
    output logic [COPIES-1:0]               o_kb_valid,
    output logic [COPIES-1:0][KEYSLOTS-1:0] o_slot_valid
);

  // OUTPUTS OF BOTH COPIES
  logic [COPIES-1:0]                    s_valid;
  logic [COPIES-1:0]                    z_valid;
  logic [COPIES-1:0]                    t_valid;
  logic [COPIES-1:0]                    word_valid;
  logic [COPIES-1:0]                    key_mem_valid;
  logic [COPIES-1:0]                    kb_valid;
  tag_t [COPIES-1:0]                    kb_tag;
  logic [COPIES-1:0][KEYSLOTS-1:0]      slot_valid;
  logic [COPIES-1:0][KEYSLOTS-1:0][1:0] slot_pset;
  logic [COPIES-1:0][KEYSLOTS-1:0]      slot_policy;
  logic [COPIES-1:0]                    load_done;
  logic [COPIES-1:0]                    key_done;
  logic [COPIES-1:0]                    kb_timeout;
  logic [COPIES-1:0]                    zeroize_busy;
  logic [COPIES-1:0]                    sweep_done;
  logic [COPIES-1:0]                    busy;
  logic [COPIES-1:0]                    fault;

  assign o_busy = busy;
  assign o_fault = fault;
  assign o_sweep_done = sweep_done;
  assign o_load_done = load_done;
  assign o_kb_valid = kb_valid;
  assign o_slot_valid = slot_valid;

  for (genvar c = 0; c < COPIES; c++) begin : g_copy
    coef_sh_t s;
    word32_sh_t z;
    coef_t t;
    word32_t word;
    key_t key_mem;
    key_t kb_share0;
    key_t kb_share1;
    key_t kb_share2;

    dhk_keyslot u_keyslot (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_cmd_valid    (i_cmd_valid),
        .i_cmd          (i_cmd),
        .i_abort_zeroize(i_abort_zeroize),
        .i_abort        (i_abort),
        .i_stop         (i_stop),
        .i_kb_timeout   (i_kb_timeout),
        .i_coef_valid   (i_coef_valid),
        .i_coef         (i_coef[c]),
        .i_coef_sh_valid(i_coef_sh_valid),
        .i_coef_sh      (i_coef_sh[c]),
        .i_word_valid   (i_word_valid),
        .i_word         (i_word[c]),
        .i_word_sh_valid(i_word_sh_valid),
        .i_word_sh      (i_word_sh[c]),
        .i_hash_valid   (i_hash_valid),
        .i_hash_equal   (i_hash_equal[c]),
        .i_res_valid    (i_res_valid),
        .i_res          (i_res[c]),
        .i_res_dry      (i_res_dry),
        .i_rand         (i_rand[c]),
        .o_s_valid      (s_valid[c]),
        .o_s            (s),
        .o_z_valid      (z_valid[c]),
        .o_z            (z),
        .o_t_valid      (t_valid[c]),
        .o_t            (t),
        .o_word_valid   (word_valid[c]),
        .o_word         (word),
        .i_key_valid    (i_key_valid),
        .i_key          (i_key[c]),
        .o_key_mem_valid(key_mem_valid[c]),
        .o_key_mem      (key_mem),
        .o_kb_valid     (kb_valid[c]),
        .i_kb_ready     (i_kb_ready),
        .o_kb_share0    (kb_share0),
        .o_kb_share1    (kb_share1),
        .o_kb_share2    (kb_share2),
        .o_kb_tag       (kb_tag[c]),
        .o_slot_valid   (slot_valid[c]),
        .o_slot_pset    (slot_pset[c]),
        .o_slot_policy  (slot_policy[c]),
        .o_load_done    (load_done[c]),
        .o_key_done     (key_done[c]),
        .o_kb_timeout   (kb_timeout[c]),
        .o_zeroize_busy (zeroize_busy[c]),
        .o_sweep_done   (sweep_done[c]),
        .o_busy         (busy[c]),
        .o_fault        (fault[c])
    );
  end

  // CONTROL STATE OF BOTH COPIES
  logic same_slots;
  logic same_engines;

  assign same_slots = g_copy[0].u_keyslot.valid_r == g_copy[1].u_keyslot.valid_r
      && g_copy[0].u_keyslot.pset_r == g_copy[1].u_keyslot.pset_r
      && g_copy[0].u_keyslot.policy_r == g_copy[1].u_keyslot.policy_r
      && g_copy[0].u_keyslot.loading_r == g_copy[1].u_keyslot.loading_r
      && g_copy[0].u_keyslot.load_slot_r == g_copy[1].u_keyslot.load_slot_r
      && g_copy[0].u_keyslot.load_import_r == g_copy[1].u_keyslot.load_import_r
      && g_copy[0].u_keyslot.load_pset_r == g_copy[1].u_keyslot.load_pset_r
      && g_copy[0].u_keyslot.load_policy_r == g_copy[1].u_keyslot.load_policy_r
      && g_copy[0].u_keyslot.hash_ok_r == g_copy[1].u_keyslot.hash_ok_r
      && g_copy[0].u_keyslot.hash_seen_r == g_copy[1].u_keyslot.hash_seen_r
      && g_copy[0].u_keyslot.load_active_r == g_copy[1].u_keyslot.load_active_r
      && g_copy[0].u_keyslot.coef_secret_r == g_copy[1].u_keyslot.coef_secret_r
      && g_copy[0].u_keyslot.coef_public_r == g_copy[1].u_keyslot.coef_public_r
      && g_copy[0].u_keyslot.word_public_r == g_copy[1].u_keyslot.word_public_r
      && g_copy[0].u_keyslot.word_z_r == g_copy[1].u_keyslot.word_z_r
      && g_copy[0].u_keyslot.secret_pending_r == g_copy[1].u_keyslot.secret_pending_r
      && g_copy[0].u_keyslot.z_pending_r == g_copy[1].u_keyslot.z_pending_r
      && g_copy[0].u_keyslot.public_pending_r == g_copy[1].u_keyslot.public_pending_r
      && g_copy[0].u_keyslot.zero_pending_r == g_copy[1].u_keyslot.zero_pending_r
      && g_copy[0].u_keyslot.zero_active_r == g_copy[1].u_keyslot.zero_active_r
      && g_copy[0].u_keyslot.zero_region_r == g_copy[1].u_keyslot.zero_region_r
      && g_copy[0].u_keyslot.sweep_done_r == g_copy[1].u_keyslot.sweep_done_r
      && g_copy[0].u_keyslot.load_dry_r == g_copy[1].u_keyslot.load_dry_r
      && g_copy[0].u_keyslot.pass_slot_r == g_copy[1].u_keyslot.pass_slot_r;

  assign same_engines = g_copy[0].u_keyslot.u_secret.mode_r == g_copy[1].u_keyslot.u_secret.mode_r
      && g_copy[0].u_keyslot.u_secret.step_r == g_copy[1].u_keyslot.u_secret.step_r
      && g_copy[0].u_keyslot.u_secret.slot_r == g_copy[1].u_keyslot.u_secret.slot_r
      && g_copy[0].u_keyslot.u_secret.poly_r == g_copy[1].u_keyslot.u_secret.poly_r
      && g_copy[0].u_keyslot.u_secret.beats_r == g_copy[1].u_keyslot.u_secret.beats_r
      && g_copy[0].u_keyslot.u_secret.last_poly_r == g_copy[1].u_keyslot.u_secret.last_poly_r
      && g_copy[0].u_keyslot.u_secret.taken_valid_r == g_copy[1].u_keyslot.u_secret.taken_valid_r
      && g_copy[0].u_keyslot.u_secret.stage_valid_r == g_copy[1].u_keyslot.u_secret.stage_valid_r
      && g_copy[0].u_keyslot.u_secret.dry_r == g_copy[1].u_keyslot.u_secret.dry_r
      && g_copy[0].u_keyslot.u_public.mode_r == g_copy[1].u_keyslot.u_public.mode_r
      && g_copy[0].u_keyslot.u_public.step_r == g_copy[1].u_keyslot.u_public.step_r
      && g_copy[0].u_keyslot.u_public.phase_r == g_copy[1].u_keyslot.u_public.phase_r
      && g_copy[0].u_keyslot.u_public.t_addr_r == g_copy[1].u_keyslot.u_public.t_addr_r
      && g_copy[0].u_keyslot.u_public.word_addr_r == g_copy[1].u_keyslot.u_public.word_addr_r
      && g_copy[0].u_keyslot.u_public.t_pos_r == g_copy[1].u_keyslot.u_public.t_pos_r
      && g_copy[0].u_keyslot.u_public.t_coef_r == g_copy[1].u_keyslot.u_public.t_coef_r
      && g_copy[0].u_keyslot.u_public.t_valid_r == g_copy[1].u_keyslot.u_public.t_valid_r
      && g_copy[0].u_keyslot.u_public.word_valid_r == g_copy[1].u_keyslot.u_public.word_valid_r
      && g_copy[0].u_keyslot.u_z.mode_r == g_copy[1].u_keyslot.u_z.mode_r
      && g_copy[0].u_keyslot.u_z.slot_r == g_copy[1].u_keyslot.u_z.slot_r
      && g_copy[0].u_keyslot.u_z.step_r == g_copy[1].u_keyslot.u_z.step_r
      && g_copy[0].u_keyslot.u_z.back_r == g_copy[1].u_keyslot.u_z.back_r
      && g_copy[0].u_keyslot.u_z.back_valid_r == g_copy[1].u_keyslot.u_z.back_valid_r
      && g_copy[0].u_keyslot.u_z.z_valid_r == g_copy[1].u_keyslot.u_z.z_valid_r
      && g_copy[0].u_keyslot.u_key.mem_en_r == g_copy[1].u_keyslot.u_key.mem_en_r
      && g_copy[0].u_keyslot.u_key.mem_open_r == g_copy[1].u_keyslot.u_key.mem_open_r
      && g_copy[0].u_keyslot.u_key.mem_valid_r == g_copy[1].u_keyslot.u_key.mem_valid_r
      && g_copy[0].u_keyslot.u_key.kb_valid_r == g_copy[1].u_keyslot.u_key.kb_valid_r
      && g_copy[0].u_keyslot.u_key.remaining_r == g_copy[1].u_keyslot.u_key.remaining_r
      && g_copy[0].u_keyslot.u_key.tag_r == g_copy[1].u_keyslot.u_key.tag_r
      && g_copy[0].u_keyslot.u_key.held_r == g_copy[1].u_keyslot.u_key.held_r;

  // PROPERTIES
`ifdef FORMAL
  // HASH_MISMATCH is a verdict on the dk that software is told.
  m_hash_public :
  assume property (@(posedge i_clk) !i_hash_valid || i_hash_equal[0] == i_hash_equal[1]);
`else
  m_hash_public :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      i_hash_valid |-> i_hash_equal[0] == i_hash_equal[1]);
`endif

  logic p_streams;
  logic p_key;
  logic p_slots;
  logic p_busy;

  assign p_streams = s_valid[0] == s_valid[1] && z_valid[0] == z_valid[1]
      && t_valid[0] == t_valid[1] && word_valid[0] == word_valid[1];
  assign p_key = key_mem_valid[0] == key_mem_valid[1] && kb_valid[0] == kb_valid[1]
      && (!kb_valid[0] || kb_tag[0] == kb_tag[1]) && key_done[0] == key_done[1]
      && kb_timeout[0] == kb_timeout[1];
  assign p_slots = slot_valid[0] == slot_valid[1] && slot_pset[0] == slot_pset[1]
      && slot_policy[0] == slot_policy[1];
  assign p_busy = busy[0] == busy[1] && zeroize_busy[0] == zeroize_busy[1]
      && sweep_done[0] == sweep_done[1];

  `DHK_MITER_START

  `DHK_MITER_EQUAL(a_same_streams, p_streams)
  `DHK_MITER_EQUAL(a_same_key, p_key)
  `DHK_MITER_EQUAL(a_same_slots, p_slots)
  `DHK_MITER_EQUAL(a_same_load_done, load_done[0] == load_done[1])
  `DHK_MITER_EQUAL(a_same_fault, fault[0] == fault[1])
  `DHK_MITER_EQUAL(a_same_busy, p_busy)
  `DHK_MITER_EQUAL(a_same_state, same_slots && same_engines)

endmodule
