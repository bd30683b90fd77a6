// Slot ownership, zeroize duration and key-bus properties of dhk_keyslot.
module dhk_keyslot_check
  import dhk_pkg::*;
  import dhk_keyslot_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic    i_cmd_valid,
    input ks_cmd_t i_cmd,

    input logic [KEYSLOTS-1:0] i_abort_zeroize,
    input logic                i_abort,
    input logic                i_stop,
    input logic [        31:0] i_kb_timeout,

    input logic       i_coef_valid,
    input coef_t      i_coef,
    input logic       i_coef_sh_valid,
    input coef_sh_t   i_coef_sh,
    input logic       i_word_valid,
    input word32_t    i_word,
    input logic       i_word_sh_valid,
    input word32_sh_t i_word_sh,
    input logic       i_hash_valid,
    input logic       i_hash_equal,

    input logic      i_res_valid,
    input residues_t i_res,
    input logic      i_res_dry,

    input  logic    i_key_valid,
    input  key_sh_t i_key,
    output logic    o_kb_valid,
    input  logic    i_kb_ready,
    output tag_t    o_kb_tag,

    output logic [KEYSLOTS-1:0] o_slot_valid,
    output logic                o_load_done,
    output logic                o_zeroize_busy,
    output logic                o_sweep_done,
    output logic                o_busy
);

  // ======================================================================
  // UNIT UNDER TEST
  // ======================================================================
  logic s_valid;
  coef_sh_t s_shares;
  logic z_valid;
  word32_sh_t z_shares;
  logic t_valid;
  coef_t t_coef;
  logic word_valid;
  word32_t word;
  logic key_mem_valid;
  key_t key_mem;
  key_t kb_share0;
  key_t kb_share1;
  key_t kb_share2;
  logic [KEYSLOTS-1:0][1:0] slot_pset;
  logic [KEYSLOTS-1:0] slot_policy;
  logic key_done;
  logic kb_timeout;
  logic fault;

  dhk_keyslot u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cmd_valid    (i_cmd_valid),
      .i_cmd          (i_cmd),
      .i_abort_zeroize(i_abort_zeroize),
      .i_abort        (i_abort),
      .i_stop         (i_stop),
      .i_kb_timeout   (i_kb_timeout),
      .i_coef_valid   (i_coef_valid),
      .i_coef         (i_coef),
      .i_coef_sh_valid(i_coef_sh_valid),
      .i_coef_sh      (i_coef_sh),
      .i_word_valid   (i_word_valid),
      .i_word         (i_word),
      .i_word_sh_valid(i_word_sh_valid),
      .i_word_sh      (i_word_sh),
      .i_hash_valid   (i_hash_valid),
      .i_hash_equal   (i_hash_equal),
      .i_res_valid    (i_res_valid),
      .i_res          (i_res),
      .i_res_dry      (i_res_dry),
      .i_rand         ('0),
      .o_s_valid      (s_valid),
      .o_s            (s_shares),
      .o_z_valid      (z_valid),
      .o_z            (z_shares),
      .o_t_valid      (t_valid),
      .o_t            (t_coef),
      .o_word_valid   (word_valid),
      .o_word         (word),
      .i_key_valid    (i_key_valid),
      .i_key          (i_key),
      .o_key_mem_valid(key_mem_valid),
      .o_key_mem      (key_mem),
      .o_kb_valid     (o_kb_valid),
      .i_kb_ready     (i_kb_ready),
      .o_kb_share0    (kb_share0),
      .o_kb_share1    (kb_share1),
      .o_kb_share2    (kb_share2),
      .o_kb_tag       (o_kb_tag),
      .o_slot_valid   (o_slot_valid),
      .o_slot_pset    (slot_pset),
      .o_slot_policy  (slot_policy),
      .o_load_done    (o_load_done),
      .o_key_done     (key_done),
      .o_kb_timeout   (kb_timeout),
      .o_zeroize_busy (o_zeroize_busy),
      .o_sweep_done   (o_sweep_done),
      .o_busy         (o_busy),
      .o_fault        (fault)
  );

  // ======================================================================
  // COMMANDS
  // ======================================================================
  logic  cmd_take;
  logic  cmd_open;
  logic  cmd_end;
  logic  cmd_zeroize;
  logic  cmd_discard;
  logic  cmd_bus;
  slot_t cmd_slot;

  assign cmd_take = i_cmd_valid && !i_abort;
  assign cmd_open = cmd_take && i_cmd.op inside {KS_IMPORT, KS_OPEN};
  assign cmd_end = cmd_take && i_cmd.op inside {KS_COMMIT, KS_DISCARD};
  assign cmd_zeroize = cmd_take && i_cmd.op == KS_ZEROIZE;
  assign cmd_discard = cmd_take && i_cmd.op == KS_DISCARD;
  assign cmd_slot = slot_t'(i_cmd.region);
  assign cmd_bus = cmd_take && i_cmd.op == KS_KEY_OUT && i_cmd.policy == POLICY_KEYBUS;

  // ======================================================================
  // REFERENCE STATE
  // ======================================================================
  logic open_r;  // a slot is owned by a load
  slot_t open_slot_r;
  logic open_import_r;
  logic hash_seen_r;
  logic load_busy_r;
  logic load_cut_r;  // from an abort or a stop up to the next load command
  logic [KEYSLOTS-1:0] valid_prev_r;
  logic [KEYSLOTS-1:0] commit_prev_r;  // slot committed in the previous cycle
  logic [KEYSLOTS-1:0] clear_prev_r;  // slot had a cause to lose its key
  logic [KEYSLOTS-1:0] dropped_r;  // discarded, or its load ended without commit
  logic offer_r;  // key-bus offer in progress
  logic [31:0] offer_age_r;  // cycles of the offer so far, the current one included
  logic [31:0] offer_limit_r;
  tag_t offer_tag_r;
  key_sh_t offer_key_r;  // shares shown in the first cycle of the offer
  logic offer_first_r;
  logic offer_end_r;  // the previous cycle ended the offer with a cause
  logic [8:0] zero_age_r;  // cycles of the region zeroize in progress
  logic checking_r;

  logic commit_ok;
  assign commit_ok = open_r && !load_busy_r && (!open_import_r || u_dut.hash_ok_r);

  always_ff @(posedge i_clk) begin
    valid_prev_r <= o_slot_valid;
    if (!i_rst_n) begin
      open_r <= 1'b0;
      open_import_r <= 1'b0;
      hash_seen_r <= 1'b0;
      load_busy_r <= 1'b0;
      load_cut_r <= 1'b0;
      commit_prev_r <= '0;
      clear_prev_r <= '1;
      dropped_r <= '0;
      offer_r <= 1'b0;
      offer_end_r <= 1'b1;
      offer_age_r <= '0;
      zero_age_r <= '0;
      checking_r <= 1'b1;
    end else begin
      commit_prev_r <= '0;
      clear_prev_r  <= i_abort ? i_abort_zeroize : '0;
      if (cmd_zeroize || cmd_discard) clear_prev_r[cmd_slot] <= 1'b1;
      if (cmd_open) clear_prev_r[cmd_slot] <= 1'b1;
      if (u_dut.secret_pass_dry) clear_prev_r[u_dut.pass_slot_r] <= 1'b1;

      // Ownership
      if (cmd_open) begin
        open_r <= 1'b1;
        open_slot_r <= cmd_slot;
        open_import_r <= i_cmd.op == KS_IMPORT;
        hash_seen_r <= 1'b0;
        dropped_r[cmd_slot] <= 1'b0;
      end else if (open_r && (i_abort || cmd_end)) begin
        open_r <= 1'b0;
        if (cmd_end && i_cmd.op == KS_COMMIT && commit_ok && !i_abort) begin
          commit_prev_r[open_slot_r] <= 1'b1;
        end else begin
          dropped_r[open_slot_r] <= 1'b1;
        end
      end
      if (cmd_discard) dropped_r[cmd_slot] <= 1'b1;
      if (i_hash_valid) hash_seen_r <= 1'b1;

      // Load streams
      if (cmd_take && i_cmd.op inside {KS_IMPORT, KS_LOAD_EK, KS_FILL_S, KS_FILL_T,
                                       KS_FILL_RHO, KS_FILL_HEK, KS_FILL_Z}) begin
        load_busy_r <= 1'b1;
        load_cut_r  <= 1'b0;
      end else begin
        if (o_load_done || i_abort || i_stop || cmd_end) begin
          load_busy_r <= 1'b0;
        end
        if (i_abort || i_stop) begin
          load_cut_r <= 1'b1;
        end
      end

      // Key bus
      offer_end_r <= 1'b0;
      if (offer_r) begin
        offer_age_r <= offer_age_r + 1'b1;
      end
      if (cmd_bus && !offer_r) begin
        offer_r <= 1'b1;
        offer_age_r <= 32'd1;
        offer_limit_r <= i_kb_timeout == 0 ? 32'd1 : i_kb_timeout;
        offer_tag_r <= i_cmd.tag;
      end else if (offer_r && (i_kb_ready || i_abort || offer_age_r >= offer_limit_r)) begin
        offer_r <= 1'b0;
        offer_end_r <= 1'b1;
      end

      // Zeroize of one region
      zero_age_r <= u_dut.zero_active_r ? zero_age_r + 1'b1 : '0;
    end
    offer_first_r <= cmd_bus && !offer_r;
    if (offer_first_r) begin
      offer_key_r <= {kb_share2, kb_share1, kb_share0};
    end
  end

  logic checking;
  assign checking = i_rst_n && checking_r;

  // ======================================================================
  // SEQUENCER RULES
  // ======================================================================
  // Commands come after the sweep, one at a time on an idle unit. IMPORT and OPEN
  // own one slot at a time, an IMPORT may follow the OPEN of its own slot, and fills go
  // to the slot that was opened.
  logic cmd_legal;

  always_comb begin
    cmd_legal = o_sweep_done && !o_busy && i_cmd.region <= REGION_SCRATCH
        && i_cmd.op <= KS_KEY_OUT && i_cmd.pset != 2'd3;
    if (i_cmd.op inside {KS_IMPORT, KS_OPEN, KS_FILL_S, KS_FILL_Z, KS_READ_S, KS_READ_Z,
                         KS_DISCARD, KS_ZEROIZE} && i_cmd.region == REGION_SCRATCH) begin
      cmd_legal = 1'b0;
    end
    if (i_cmd.op == KS_OPEN && open_r) begin
      cmd_legal = 1'b0;
    end
    if (i_cmd.op == KS_IMPORT && open_r && (open_import_r || cmd_slot != open_slot_r)) begin
      cmd_legal = 1'b0;
    end
    if ((i_cmd.op inside {KS_FILL_S, KS_FILL_Z} || (i_cmd.op inside {KS_FILL_T, KS_FILL_RHO,
         KS_FILL_HEK} && i_cmd.region != REGION_SCRATCH))
        && !(open_r && !open_import_r && cmd_slot == open_slot_r)) begin
      cmd_legal = 1'b0;
    end
    if (i_cmd.op == KS_COMMIT && !open_r) begin
      cmd_legal = 1'b0;
    end
    if (i_cmd.op == KS_DISCARD && open_r && cmd_slot != open_slot_r) begin
      cmd_legal = 1'b0;
    end
    if (i_cmd.op == KS_KEY_OUT && offer_r) begin
      cmd_legal = 1'b0;
    end
  end

  // ======================================================================
  // PROPERTIES
  // ======================================================================
  localparam int unsigned ZERO_CYCLES = P_REGION_STRIDE;  // cycles one region takes

  logic p_open_invalid;
  logic p_valid_at_commit;
  logic p_valid_kept;
  logic p_dropped_invalid;
  logic p_zero_bound;
  logic p_kb_hold;
  logic p_kb_end;
  logic p_kb_quiet;
  logic p_kb_content;
  logic p_no_beat_after_stop;

  always_comb begin
    p_open_invalid = !open_r || !o_slot_valid[open_slot_r];
    p_valid_at_commit = (o_slot_valid & ~valid_prev_r & ~commit_prev_r) == '0;
    p_valid_kept = (valid_prev_r & ~o_slot_valid & ~clear_prev_r & ~dropped_r) == '0;
    p_dropped_invalid = (o_slot_valid & dropped_r) == '0;
    p_zero_bound = !u_dut.zero_active_r || 32'(zero_age_r) < ZERO_CYCLES;
    p_kb_hold = o_kb_valid == offer_r;
    p_kb_end = !offer_end_r || !o_kb_valid;
    p_kb_quiet = o_kb_valid || (kb_share0 == '0 && kb_share1 == '0 && kb_share2 == '0
        && o_kb_tag == '0);
    p_kb_content = !o_kb_valid || (o_kb_tag == offer_tag_r
        && (offer_first_r || {kb_share2, kb_share1, kb_share0} == offer_key_r));
    p_no_beat_after_stop = !(i_abort || i_stop || load_cut_r) || (!u_dut.u_z.write_take
        && !u_dut.u_secret.take_pub && !u_dut.u_secret.take_sh);
  end

  // Strengthening for induction
  logic p_model;

  always_comb begin
    p_model = open_r == u_dut.loading_r && (!open_r || (!dropped_r[open_slot_r]
        && open_slot_r == u_dut.load_slot_r
        && open_import_r == u_dut.load_import_r))
        && load_busy_r == u_dut.load_active_r
        && (!load_cut_r || (!load_busy_r && !u_dut.secret_pending_r && !u_dut.z_pending_r))
        && (!u_dut.zero_active_r || u_dut.u_public.mode_r == 3'd4)
        && (!u_dut.zero_active_r || 32'(u_dut.u_public.step_r) == 32'(zero_age_r))
        && offer_r == u_dut.u_key.kb_valid_r
        && (!offer_r || ((u_dut.u_key.remaining_r == 0 ? 32'd1 : u_dut.u_key.remaining_r)
            == offer_limit_r - offer_age_r + 1
            && offer_age_r >= 1 && offer_age_r <= offer_limit_r
            && u_dut.u_key.tag_r == offer_tag_r))
        && (!(offer_r && !offer_first_r) || u_dut.u_key.key_r == offer_key_r);
  end

`ifdef FORMAL
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  m_cmd_legal :
  assume property (@(posedge i_clk) !i_rst_n || !i_cmd_valid || cmd_legal);
  m_abort_after_sweep :
  assume property (@(posedge i_clk) !i_rst_n || !i_abort || o_sweep_done);
  m_stop_quiet :
  assume property (@(posedge i_clk) !i_rst_n || !i_stop || (o_sweep_done && !i_cmd_valid));
  m_key_idle :
  assume property (@(posedge i_clk) !i_rst_n || !i_key_valid || !o_busy);
  m_hash_once :
  assume property (@(posedge i_clk)
      !i_rst_n || !i_hash_valid || (open_r && open_import_r && !hash_seen_r));

  a_open_invalid :
  assert property (@(posedge i_clk) !checking || p_open_invalid);
  a_valid_at_commit :
  assert property (@(posedge i_clk) !checking || p_valid_at_commit);
  a_valid_kept :
  assert property (@(posedge i_clk) !checking || p_valid_kept);
  a_dropped_invalid :
  assert property (@(posedge i_clk) !checking || p_dropped_invalid);
  a_zero_bound :
  assert property (@(posedge i_clk) !checking || p_zero_bound);
  a_kb_hold :
  assert property (@(posedge i_clk) !checking || p_kb_hold);
  a_kb_end :
  assert property (@(posedge i_clk) !checking || p_kb_end);
  a_kb_quiet :
  assert property (@(posedge i_clk) !checking || p_kb_quiet);
  a_kb_content :
  assert property (@(posedge i_clk) !checking || p_kb_content);
  a_no_beat_after_stop :
  assert property (@(posedge i_clk) !checking || p_no_beat_after_stop);
  a_model :
  assert property (@(posedge i_clk) !checking || p_model);
  // Legal commands come on an idle unit, so none is ever dropped
  a_no_fault :
  assert property (@(posedge i_clk) !checking || !fault);
`else
  m_cmd_legal :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_valid |-> cmd_legal);
  m_abort_after_sweep :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_abort |-> o_sweep_done);
  m_stop_quiet :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_stop |-> o_sweep_done && !i_cmd_valid);
  m_key_idle :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_key_valid |-> !o_busy);
  m_hash_once :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      i_hash_valid |-> open_r && open_import_r && !hash_seen_r);

  a_open_invalid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_r |-> !o_slot_valid[open_slot_r]);
  a_valid_at_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_valid_at_commit);
  a_valid_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_valid_kept);
  a_dropped_invalid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_dropped_invalid);
  a_zero_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      u_dut.zero_active_r |-> 32'(zero_age_r) < ZERO_CYCLES);
  a_kb_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_kb_valid == offer_r);
  a_kb_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) offer_end_r |-> !o_kb_valid);
  a_kb_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_kb_quiet);
  a_kb_content :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_kb_valid && !i_kb_ready && !i_abort |=> !o_kb_valid || $stable(
      {kb_share2, kb_share1, kb_share0, o_kb_tag}
  ));
  a_no_beat_after_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_abort || i_stop || load_cut_r |->
      !u_dut.u_z.write_take && !u_dut.u_secret.take_pub && !u_dut.u_secret.take_sh);
  a_model :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_model);
  a_no_fault :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !fault);
`endif

endmodule
