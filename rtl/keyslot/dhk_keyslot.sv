// Keyslot unit: slot metadata, load steering, zeroize and the reset sweep.
module dhk_keyslot
  import dhk_pkg::*;
  import dhk_keyslot_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Commands from dhk_seq
    input logic    i_cmd_valid,
    input ks_cmd_t i_cmd,

    // Host controls
    input logic [KEYSLOTS-1:0] i_abort_zeroize,  // with i_abort
    input logic                i_abort,          // abort or soft reset
    input logic                i_stop,           // job stopped, its load ends
    input logic [        31:0] i_kb_timeout,

    // Load streams
    input logic       i_coef_valid,     // s (masked here) or t-hat
    input coef_t      i_coef,
    input logic       i_coef_sh_valid,  // s-hat shares from dhk_poly
    input coef_sh_t   i_coef_sh,
    input logic       i_word_valid,     // rho, H(ek) or z
    input word32_t    i_word,
    input logic       i_word_sh_valid,  // z shares
    input word32_sh_t i_word_sh,
    input logic       i_hash_valid,     // H(ek) check from dhk_xof
    input logic       i_hash_equal,

    // Randomness
    input logic                           i_res_valid,
    input residues_t                      i_res,
    input logic                           i_res_dry,    // residue supply ran dry, sticky
    input logic      [RAND_W_KEYSLOT-1:0] i_rand,

    // Use streams
    output logic       o_s_valid,
    output coef_sh_t   o_s,
    output logic       o_z_valid,
    output word32_sh_t o_z,
    output logic       o_t_valid,
    output coef_t      o_t,
    output logic       o_word_valid,
    output word32_t    o_word,

    // Shared secret
    input  logic    i_key_valid,
    input  key_sh_t i_key,
    output logic    o_key_mem_valid,
    output key_t    o_key_mem,
    output logic    o_kb_valid,
    input  logic    i_kb_ready,
    output key_t    o_kb_share0,
    output key_t    o_kb_share1,
    output key_t    o_kb_share2,
    output tag_t    o_kb_tag,

    // Status
    output logic [KEYSLOTS-1:0]      o_slot_valid,
    output logic [KEYSLOTS-1:0][1:0] o_slot_pset,
    output logic [KEYSLOTS-1:0]      o_slot_policy,
    output logic                     o_load_done,
    output logic                     o_key_done,
    output logic                     o_kb_timeout,
    output logic                     o_zeroize_busy,
    output logic                     o_sweep_done,
    output logic                     o_busy,
    output logic                     o_fault          // command dropped, its store was busy
);

  // COMMAND DECODE
  // A read in the cycle of an abort is taken, because its consumer was commanded beside it
  // and runs on up to the next barrier. Any other command in that cycle is dropped. A
  // command whose store, load or key output is still busy with an earlier command is
  // dropped too, and that drop is reported on o_fault.
  logic cmd_is_read;
  logic cmd_due;  // the command is not dropped by the abort rule
  logic cmd_fits;
  logic cmd_slip;
  logic cmd_take;
  logic cmd_import;
  logic cmd_open;
  logic cmd_load_ek;
  logic cmd_fill_s;
  logic cmd_fill_t;
  logic cmd_fill_rho;
  logic cmd_fill_hek;
  logic cmd_fill_slot;  // a KEYGEN fill of slot key material
  logic cmd_fill_z;
  logic cmd_commit;
  logic cmd_discard;
  logic cmd_zeroize;
  logic cmd_read_s;
  logic cmd_read_z;
  logic cmd_read_t;
  logic cmd_read_word;
  logic cmd_key_out;
  slot_t cmd_slot;
  logic [2:0] cmd_k;

  assign cmd_is_read = i_cmd.op inside {KS_READ_S, KS_READ_Z, KS_READ_T, KS_READ_RHO, KS_READ_HEK};
  assign cmd_due = i_cmd_valid && (!i_abort || cmd_is_read);
  assign cmd_take = cmd_due && cmd_fits;
  assign cmd_slip = cmd_due && !cmd_fits;
  assign cmd_import = cmd_take && i_cmd.op == KS_IMPORT;
  assign cmd_open = cmd_take && i_cmd.op == KS_OPEN;
  assign cmd_load_ek = cmd_take && i_cmd.op == KS_LOAD_EK;
  assign cmd_fill_s = cmd_take && i_cmd.op == KS_FILL_S;
  assign cmd_fill_t = cmd_take && i_cmd.op == KS_FILL_T;
  assign cmd_fill_rho = cmd_take && i_cmd.op == KS_FILL_RHO;
  assign cmd_fill_hek = cmd_take && i_cmd.op == KS_FILL_HEK;
  assign cmd_fill_z = cmd_take && i_cmd.op == KS_FILL_Z;
  assign cmd_fill_slot = cmd_fill_s || cmd_fill_z
      || ((cmd_fill_t || cmd_fill_rho || cmd_fill_hek) && i_cmd.region != REGION_SCRATCH);
  assign cmd_commit = cmd_take && i_cmd.op == KS_COMMIT;
  assign cmd_discard = cmd_take && i_cmd.op == KS_DISCARD;
  assign cmd_zeroize = cmd_take && i_cmd.op == KS_ZEROIZE;
  assign cmd_read_s = cmd_take && i_cmd.op == KS_READ_S;
  assign cmd_read_z = cmd_take && i_cmd.op == KS_READ_Z;
  assign cmd_read_t = cmd_take && i_cmd.op == KS_READ_T;
  assign cmd_read_word = cmd_take && (i_cmd.op == KS_READ_RHO || i_cmd.op == KS_READ_HEK);
  assign cmd_key_out = cmd_take && i_cmd.op == KS_KEY_OUT;
  assign cmd_slot = slot_t'(i_cmd.region);
  assign cmd_k = pset_params(i_cmd.pset).k;

  // SLOT METADATA
  logic [KEYSLOTS-1:0] valid_r;
  logic [KEYSLOTS-1:0] valid_nxt;
  logic [KEYSLOTS-1:0][1:0] pset_r;
  logic [KEYSLOTS-1:0][1:0] pset_nxt;
  logic [KEYSLOTS-1:0] policy_r;
  logic [KEYSLOTS-1:0] policy_nxt;

  // Target of an IMPORT or KEYGEN between its opening and its commit or discard
  logic loading_r;
  logic loading_nxt;
  slot_t load_slot_r;
  slot_t load_slot_nxt;
  logic load_import_r;
  logic load_import_nxt;
  logic [1:0] load_pset_r;
  logic [1:0] load_pset_nxt;
  logic load_policy_r;
  logic load_policy_nxt;
  logic hash_ok_r;
  logic hash_ok_nxt;
  logic hash_seen_r;
  logic hash_seen_nxt;
  logic load_dry_r;  // a secret write of the load met a dry draw
  logic load_dry_nxt;
  logic commit_ok;


  // LOAD STEERING
  // A dk arrives as s, t-hat, rho, H(ek) and z on two ports, and each beat goes to
  // the store that its position in the stream names.
  logic load_active_r;
  logic load_active_nxt;
  logic [10:0] coef_secret_r;  // s beats still to come
  logic [10:0] coef_secret_nxt;
  logic [10:0] coef_public_r;  // t-hat beats still to come
  logic [10:0] coef_public_nxt;
  logic [4:0] word_public_r;  // rho and H(ek) words still to come
  logic [4:0] word_public_nxt;
  logic [3:0] word_z_r;  // z words still to come
  logic [3:0] word_z_nxt;
  logic secret_pending_r;  // secret write not yet finished
  logic secret_pending_nxt;
  logic z_pending_r;
  logic z_pending_nxt;
  logic public_pending_r;
  logic public_pending_nxt;
  logic load_stop;
  logic load_open;

  logic coef_to_secret;
  logic coef_sh_to_secret;
  logic coef_to_public;
  logic word_to_public;
  logic word_to_z;
  logic word_sh_to_z;

  assign commit_ok = loading_r && !load_active_r && (!load_import_r || hash_ok_r) && !load_dry_r;

  // A beat in the cycle of an abort or a stop is dropped before it reaches a gadget. After a
  // stop the draw windows of the load are already closed.
  assign load_open = load_active_r && !i_abort && !i_stop;

  assign coef_to_secret = load_open && i_coef_valid && coef_secret_r != '0;
  assign coef_sh_to_secret = i_coef_sh_valid && secret_pending_r && !i_abort && !i_stop;
  assign coef_to_public = load_open && i_coef_valid && coef_secret_r == '0 && coef_public_r != '0;
  assign word_to_public = load_open && i_word_valid && word_public_r != '0;
  assign word_to_z = load_open && i_word_valid && word_public_r == '0 && word_z_r != '0;
  assign word_sh_to_z = i_word_sh_valid && z_pending_r && !i_abort && !i_stop;

  // ENGINE CONTROL
  logic engine_abort;
  logic secret_pass_start;
  logic secret_write_start;
  logic secret_zero_start;
  slot_t secret_slot;
  poly_idx_t secret_poly;
  poly_idx_t secret_last_poly;
  logic secret_write_done;
  logic secret_zero_done;
  logic secret_pass_dry;
  logic secret_write_dry;
  logic secret_busy;
  slot_t pass_slot_r;

  logic public_read_t_start;
  logic public_read_word_start;
  logic public_write_start;
  logic public_write_stop;
  logic public_zero_start;
  region_t public_region;
  poly_idx_t public_poly;
  logic public_hek;
  logic public_zero_done;
  logic public_busy;

  logic z_read_start;
  logic z_write_start;
  logic z_zero_start;
  slot_t z_slot;
  logic z_write_done;
  logic z_busy;

  logic key_mem_start;
  logic key_bus_start;
  logic key_clear;
  logic key_busy;

  // ZEROIZE AND SWEEP
  logic [REGIONS-1:0] zero_pending_r;
  logic [REGIONS-1:0] zero_pending_nxt;
  logic zero_active_r;
  logic zero_active_nxt;
  region_t zero_region_r;
  region_t zero_region_nxt;
  logic zero_start;
  logic zero_yield;
  region_t zero_next;
  logic sweep_done_r;
  logic engines_idle;

  assign engines_idle = !secret_busy && !public_busy && !z_busy;

  // STORE AVAILABILITY
  // A zeroize gives way to a store command, so a store that is zeroizing counts as free.
  logic secret_free;
  logic public_free;
  logic z_free;
  logic load_free;

  assign secret_free = !secret_busy || zero_active_r;
  assign public_free = !public_busy || zero_active_r;
  assign z_free = !z_busy;
  assign load_free = !load_active_r;

  always_comb begin
    unique case (i_cmd.op)
      KS_IMPORT: cmd_fits = load_free && secret_free && public_free && z_free;
      KS_LOAD_EK, KS_FILL_T, KS_FILL_RHO, KS_FILL_HEK: cmd_fits = load_free && public_free;
      KS_FILL_S: cmd_fits = load_free && secret_free;
      KS_FILL_Z: cmd_fits = load_free && z_free;
      KS_READ_S: cmd_fits = secret_free;
      KS_READ_Z: cmd_fits = z_free;
      KS_READ_T, KS_READ_RHO, KS_READ_HEK: cmd_fits = public_free;
      KS_KEY_OUT: cmd_fits = !key_busy;
      default: cmd_fits = 1'b1;
    endcase
  end
  assign zero_start = !zero_active_r && zero_pending_r != '0 && engines_idle && !i_cmd_valid
      && !load_active_r;

  always_comb begin
    zero_next = '0;
    for (int r = REGIONS - 1; r >= 0; r--) begin
      if (zero_pending_r[r]) begin
        zero_next = region_t'(r);
      end
    end
  end

  assign load_stop = i_abort || i_stop || ((cmd_discard || cmd_commit) && load_active_r);
  assign engine_abort = load_stop;

  // ENGINE STARTS
  always_comb begin
    secret_pass_start = cmd_read_s;
    secret_write_start = cmd_import || cmd_fill_s;
    secret_zero_start = zero_start && zero_next != REGION_SCRATCH;
    secret_slot = zero_start ? slot_t'(zero_next) : cmd_slot;
    secret_poly = cmd_import ? '0 : i_cmd.poly;
    secret_last_poly = cmd_import ? poly_idx_t'(cmd_k - 3'd1) : i_cmd.poly;

    public_read_t_start = cmd_read_t;
    public_read_word_start = cmd_read_word;
    public_write_start = cmd_import || cmd_load_ek || cmd_fill_t || cmd_fill_rho || cmd_fill_hek;
    public_zero_start = zero_start;
    public_region = zero_start ? zero_next : cmd_load_ek ? REGION_SCRATCH : i_cmd.region;
    public_poly = cmd_import || cmd_load_ek ? '0 : i_cmd.poly;
    public_hek = i_cmd.op == KS_READ_HEK || i_cmd.op == KS_FILL_HEK;

    z_read_start = cmd_read_z;
    z_write_start = cmd_import || cmd_fill_z;
    z_zero_start = zero_start && zero_next != REGION_SCRATCH;
    z_slot = zero_start ? slot_t'(zero_next) : cmd_slot;
  end

  // A store command during a zeroize takes the store, and the zeroize starts again once the
  // stores are free. After an abort the job runs on to its next barrier, so its commands
  // can meet a zeroize that the abort started.
  assign zero_yield = zero_active_r && (secret_pass_start || secret_write_start
      || public_read_t_start || public_read_word_start || public_write_start || z_read_start
      || z_write_start);

  // LOAD AND SLOT STATE
  always_comb begin
    valid_nxt = valid_r;
    pset_nxt = pset_r;
    policy_nxt = policy_r;
    loading_nxt = loading_r;
    load_slot_nxt = load_slot_r;
    load_import_nxt = load_import_r;
    load_pset_nxt = load_pset_r;
    load_policy_nxt = load_policy_r;
    hash_ok_nxt = hash_ok_r;
    hash_seen_nxt = hash_seen_r;
    load_dry_nxt = load_dry_r;
    load_active_nxt = load_active_r;
    coef_secret_nxt = coef_secret_r;
    coef_public_nxt = coef_public_r;
    word_public_nxt = word_public_r;
    word_z_nxt = word_z_r;
    secret_pending_nxt = secret_pending_r;
    z_pending_nxt = z_pending_r;
    public_pending_nxt = public_pending_r;
    zero_pending_nxt = zero_pending_r;
    public_write_stop = 1'b0;
    o_load_done = 1'b0;

    // Beats
    if (coef_to_secret) begin
      coef_secret_nxt = coef_secret_r - 11'd1;
    end
    if (coef_to_public) begin
      coef_public_nxt = coef_public_r - 11'd1;
    end
    if (word_to_public) begin
      word_public_nxt = word_public_r - 5'd1;
    end
    if (word_to_z) begin
      word_z_nxt = word_z_r - 4'd1;
    end
    if (secret_write_done) begin
      secret_pending_nxt = 1'b0;
    end
    if (z_write_done) begin
      z_pending_nxt = 1'b0;
    end
    if (public_pending_r && coef_public_r == '0 && word_public_r == '0) begin
      public_write_stop  = 1'b1;
      public_pending_nxt = 1'b0;
    end
    if (load_active_r && coef_secret_r == '0 && coef_public_r == '0 && word_public_r == '0
        && word_z_r == '0 && !secret_pending_r && !z_pending_r && !public_pending_r) begin
      load_active_nxt = 1'b0;
      o_load_done = 1'b1;
    end

    // Hash result
    if (loading_r && load_import_r && i_hash_valid) begin
      hash_ok_nxt   = i_hash_equal;
      hash_seen_nxt = 1'b1;
    end
    if (loading_r && secret_write_dry) begin
      load_dry_nxt = 1'b1;
    end

    // Load starts
    if (cmd_import || cmd_open) begin
      valid_nxt[cmd_slot] = 1'b0;
      loading_nxt = 1'b1;
      load_slot_nxt = cmd_slot;
      load_import_nxt = cmd_import;
      load_pset_nxt = i_cmd.pset;
      load_policy_nxt = i_cmd.policy;
      hash_ok_nxt = 1'b0;
      hash_seen_nxt = 1'b0;
      load_dry_nxt = 1'b0;
    end
    if (cmd_import) begin
      load_active_nxt = 1'b1;
      coef_secret_nxt = {cmd_k, 8'd0};
      coef_public_nxt = {cmd_k, 8'd0};
      word_public_nxt = 5'(2 * SEED_WORDS);
      word_z_nxt = 4'(SEED_WORDS);
      secret_pending_nxt = 1'b1;
      z_pending_nxt = 1'b1;
      public_pending_nxt = 1'b1;
    end
    if (cmd_load_ek) begin
      load_active_nxt = 1'b1;
      coef_public_nxt = {cmd_k, 8'd0};
      word_public_nxt = 5'(SEED_WORDS);
      public_pending_nxt = 1'b1;
    end
    if (cmd_fill_s) begin
      load_active_nxt = 1'b1;
      secret_pending_nxt = 1'b1;
    end
    if (cmd_fill_t) begin
      load_active_nxt = 1'b1;
      coef_public_nxt = 11'(N);
      public_pending_nxt = 1'b1;
    end
    if (cmd_fill_rho || cmd_fill_hek) begin
      load_active_nxt = 1'b1;
      word_public_nxt = 5'(SEED_WORDS);
      public_pending_nxt = 1'b1;
    end
    if (cmd_fill_z) begin
      load_active_nxt = 1'b1;
      z_pending_nxt   = 1'b1;
    end

    // Endings
    if (cmd_commit && commit_ok) begin
      valid_nxt[load_slot_r] = 1'b1;
      pset_nxt[load_slot_r] = load_pset_r;
      policy_nxt[load_slot_r] = load_policy_r;
      loading_nxt = 1'b0;
    end else if (loading_r && (i_abort || cmd_discard || cmd_commit)) begin
      zero_pending_nxt[region_t'(load_slot_r)] = 1'b1;
      loading_nxt = 1'b0;
    end
    if (load_stop) begin
      load_active_nxt = 1'b0;
      coef_secret_nxt = '0;
      coef_public_nxt = '0;
      word_public_nxt = '0;
      word_z_nxt = '0;
      secret_pending_nxt = 1'b0;
      z_pending_nxt = 1'b0;
      public_pending_nxt = 1'b0;
      public_write_stop = public_pending_r;
    end

    // Zeroize requests
    // A discard clears the slot it names even with no load open, because a job can fail
    // before its IMPORT command has reached the unit.
    if (cmd_zeroize || cmd_discard) begin
      zero_pending_nxt[region_t'(cmd_slot)] = 1'b1;
    end

    // A pass that met a dry draw has zeroed words it could not write back, so its slot no
    // longer holds the key and is emptied.
    if (secret_pass_dry) begin
      zero_pending_nxt[region_t'(pass_slot_r)] = 1'b1;
    end

    // A KEYGEN runs on to its next barrier after an abort has closed its load, so a fill
    // can still arrive. It is written like any other, and its slot is zeroized again after
    // it, because the zeroize of the abort may already have finished.
    if (cmd_fill_slot && !(loading_r && cmd_slot == load_slot_r)) begin
      zero_pending_nxt[region_t'(cmd_slot)] = 1'b1;
    end
    if (i_abort) begin
      zero_pending_nxt[KEYSLOTS-1:0] = zero_pending_nxt[KEYSLOTS-1:0] | i_abort_zeroize;
    end
    if (zero_yield) begin
      zero_pending_nxt[zero_region_r] = 1'b1;
    end
    if (zero_start) begin
      zero_pending_nxt[zero_next] = 1'b0;
    end
    for (int s = 0; s < KEYSLOTS; s++) begin
      if (zero_pending_nxt[s]) begin
        valid_nxt[s]  = 1'b0;
        pset_nxt[s]   = '0;
        policy_nxt[s] = 1'b0;
      end
    end
  end

  always_comb begin
    zero_active_nxt = zero_active_r;
    zero_region_nxt = zero_region_r;
    if (zero_start) begin
      zero_active_nxt = 1'b1;
      zero_region_nxt = zero_next;
    end else if (public_zero_done || zero_yield) begin
      zero_active_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      pset_r <= '0;
      policy_r <= '0;
      loading_r <= 1'b0;
      load_slot_r <= '0;
      load_import_r <= 1'b0;
      load_pset_r <= '0;
      load_policy_r <= 1'b0;
      hash_ok_r <= 1'b0;
      hash_seen_r <= 1'b0;
      load_dry_r <= 1'b0;
      load_active_r <= 1'b0;
      coef_secret_r <= '0;
      coef_public_r <= '0;
      word_public_r <= '0;
      word_z_r <= '0;
      secret_pending_r <= 1'b0;
      z_pending_r <= 1'b0;
      public_pending_r <= 1'b0;
      zero_pending_r <= '1;
      zero_active_r <= 1'b0;
      zero_region_r <= '0;
      sweep_done_r <= 1'b0;
    end else begin
      valid_r <= valid_nxt;
      pset_r <= pset_nxt;
      policy_r <= policy_nxt;
      loading_r <= loading_nxt;
      load_slot_r <= load_slot_nxt;
      load_import_r <= load_import_nxt;
      load_pset_r <= load_pset_nxt;
      load_policy_r <= load_policy_nxt;
      hash_ok_r <= hash_ok_nxt;
      hash_seen_r <= hash_seen_nxt;
      load_dry_r <= load_dry_nxt;
      load_active_r <= load_active_nxt;
      coef_secret_r <= coef_secret_nxt;
      coef_public_r <= coef_public_nxt;
      word_public_r <= word_public_nxt;
      word_z_r <= word_z_nxt;
      secret_pending_r <= secret_pending_nxt;
      z_pending_r <= z_pending_nxt;
      public_pending_r <= public_pending_nxt;
      zero_pending_r <= zero_pending_nxt;
      zero_active_r <= zero_active_nxt;
      zero_region_r <= zero_region_nxt;
      if (!zero_active_nxt && zero_pending_r == '0) begin
        sweep_done_r <= 1'b1;
      end
    end
  end

  // ENGINES
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_slot_r <= '0;
    end else if (secret_pass_start) begin
      pass_slot_r <= cmd_slot;
    end
  end

  dhk_keyslot_secret u_secret (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_pass_start (secret_pass_start),
      .i_write_start(secret_write_start),
      .i_zero_start (secret_zero_start),
      .i_zero_stop  (zero_yield),
      .i_slot       (secret_slot),
      .i_poly       (secret_poly),
      .i_last_poly  (secret_last_poly),
      .i_abort      (engine_abort),
      .i_pub_valid  (coef_to_secret),
      .i_pub        (i_coef),
      .i_sh_valid   (coef_sh_to_secret),
      .i_sh         (i_coef_sh),
      .i_res_valid  (i_res_valid),
      .i_res        (i_res),
      .i_res_dry    (i_res_dry),
      .o_s_valid    (o_s_valid),
      .o_s          (o_s),
      .o_pass_dry   (secret_pass_dry),
      .o_write_dry  (secret_write_dry),
      .o_write_done (secret_write_done),
      .o_zero_done  (secret_zero_done),
      .o_busy       (secret_busy)
  );

  dhk_keyslot_public u_public (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_read_t_start   (public_read_t_start),
      .i_read_word_start(public_read_word_start),
      .i_write_start    (public_write_start),
      .i_write_stop     (public_write_stop),
      .i_zero_start     (public_zero_start),
      .i_zero_stop      (zero_yield),
      .i_region         (public_region),
      .i_poly           (public_poly),
      .i_hek            (public_hek),
      .i_abort          (engine_abort),
      .i_coef_valid     (coef_to_public),
      .i_coef           (i_coef),
      .i_word_valid     (word_to_public),
      .i_word           (i_word),
      .o_t_valid        (o_t_valid),
      .o_t              (o_t),
      .o_word_valid     (o_word_valid),
      .o_word           (o_word),
      .o_zero_done      (public_zero_done),
      .o_busy           (public_busy)
  );

  dhk_keyslot_z u_z (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_read_start (z_read_start),
      .i_write_start(z_write_start),
      .i_zero_start (z_zero_start),
      .i_slot       (z_slot),
      .i_abort      (engine_abort),
      .i_pub_valid  (word_to_z),
      .i_pub        (i_word),
      .i_sh_valid   (word_sh_to_z),
      .i_sh         (i_word_sh),
      .i_rand       (i_rand),
      .o_z_valid    (o_z_valid),
      .o_z          (o_z),
      .o_write_done (z_write_done),
      .o_busy       (z_busy)
  );

  // SHARED SECRET
  key_sh_t kb_shares;

  // K follows the policy the job was given at its descriptor checks. Neither KEYBUS_LOCK nor
  // the slot policy is read here, because either may differ from it by now.
  assign key_mem_start = cmd_key_out && i_cmd.policy == POLICY_MEMORY;
  assign key_bus_start = cmd_key_out && i_cmd.policy == POLICY_KEYBUS;
  assign key_clear = i_abort || !sweep_done_r;

  dhk_keyslot_key u_key (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_key_valid (i_key_valid),
      .i_key       (i_key),
      .i_mem_start (key_mem_start),
      .i_bus_start (key_bus_start),
      .i_tag       (i_cmd.tag),
      .i_clear     (key_clear),
      .i_stop      (i_stop),
      .i_timeout   (i_kb_timeout),
      .o_mem_valid (o_key_mem_valid),
      .o_mem       (o_key_mem),
      .o_kb_valid  (o_kb_valid),
      .i_kb_ready  (i_kb_ready),
      .o_kb_shares (kb_shares),
      .o_kb_tag    (o_kb_tag),
      .o_done      (o_key_done),
      .o_kb_timeout(o_kb_timeout),
      .o_busy      (key_busy)
  );

  assign o_kb_share0 = kb_shares[0];
  assign o_kb_share1 = kb_shares[1];
  assign o_kb_share2 = kb_shares[2];

  // STATUS
  assign o_slot_valid = valid_r;
  assign o_slot_pset = pset_r;
  assign o_slot_policy = policy_r;
  assign o_zeroize_busy = zero_active_r || zero_pending_r != '0;
  assign o_sweep_done = sweep_done_r;
  assign o_busy = secret_busy || public_busy || z_busy || key_busy || load_active_r
      || o_zeroize_busy;

  // FAULT
  logic fault_r;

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
  a_no_command_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_valid |-> sweep_done_r);

  // A dropped command is reported in the next cycle and starts nothing
  a_fault_on_slip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_slip |=> o_fault);
  a_fault_only_after_slip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fault |-> $past(cmd_slip));
  a_slip_starts_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_slip |-> !secret_pass_start && !secret_write_start && !public_read_t_start
      && !public_read_word_start && !public_write_start && !z_read_start && !z_write_start
      && !key_mem_start && !key_bus_start && !cmd_fill_slot);

  a_valid_only_at_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (valid_nxt & ~valid_r) != '0 |-> cmd_commit && commit_ok);

  a_loading_slot_invalid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) loading_r |-> !valid_r[load_slot_r]);

  a_zeroized_slot_invalid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      zero_active_r && zero_region_r != REGION_SCRATCH |-> !valid_r[slot_t'(zero_region_r)]);

  a_zeroize_finishes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      public_zero_done |-> !secret_busy && !z_busy);

  a_one_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_import || cmd_load_ek || cmd_fill_s || cmd_fill_t || cmd_fill_rho || cmd_fill_hek
      || cmd_fill_z |-> !load_active_r);

  a_fill_open_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_fill_slot && loading_r |-> !load_import_r && cmd_slot == load_slot_r);

  a_fill_invalid_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_fill_slot |-> !valid_r[cmd_slot]);

  a_one_hash_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      loading_r && load_import_r && i_hash_valid |-> !hash_seen_r);

  a_discard_names_open_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_discard && loading_r |-> cmd_slot == load_slot_r);

  // An IMPORT may follow the OPEN of its own slot, so the job can clear the valid bit first
  a_open_not_nested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_open || (cmd_import && (load_import_r || cmd_slot != load_slot_r)) |-> !loading_r);

  a_zeroize_gives_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      zero_yield |=> !zero_active_r && zero_pending_r != '0);

  a_region_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid |-> i_cmd.region <= REGION_SCRATCH);

  a_secret_slot_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid && i_cmd.op inside {KS_IMPORT, KS_OPEN, KS_FILL_S, KS_FILL_Z, KS_READ_S,
          KS_READ_Z, KS_DISCARD, KS_ZEROIZE} |-> i_cmd.region != REGION_SCRATCH);

  a_stream_shares_canonical :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_s_valid |-> o_s[0] < coef_t'(Q) && o_s[1] < coef_t'(Q) && o_s[2] < coef_t'(Q));

  a_kb_withdraw_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $fell(
      o_kb_valid
  ) |-> $past(
      i_kb_ready
  ) || $past(
      i_abort
  ) || o_kb_timeout);

  a_secret_zero_in_zeroize :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) secret_zero_done |-> zero_active_r);

  // GADGET BEATS
  // From an abort or a stop up to the next load command no write beat may enter the refresh
  // of s or z, because a stop has closed the draw windows of the load.
  logic load_cut_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || cmd_import || cmd_load_ek || cmd_fill_s || cmd_fill_t || cmd_fill_rho
        || cmd_fill_hek || cmd_fill_z) begin
      load_cut_r <= 1'b0;
    end else if (i_abort || i_stop) begin
      load_cut_r <= 1'b1;
    end
  end

  a_no_gadget_beat_after_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_abort || i_stop || load_cut_r |->
      !coef_to_secret && !coef_sh_to_secret && !word_to_z && !word_sh_to_z);

  // DRY DRAWS
  // Once the residues have run dry, no coefficient leaves with a share, and the slot of a pass
  // under way loses its valid bit.
  a_no_share_under_dry_draw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_res_dry |=> o_s == '0);

  a_dry_pass_empties_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      secret_pass_dry |=> !valid_r[pass_slot_r] && zero_pending_r[region_t'(pass_slot_r)]);

  a_no_commit_after_dry_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      loading_r && secret_write_dry |=> !commit_ok);

  // LATENCY
  // The sequencer times the poly, J and XOF streams from these figures of dhk_keyslot_pkg.
  // An abort may cut a stream short, so it ends each check.
  a_read_s_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      cmd_read_s |-> ##1 !o_s_valid [* KS_S_START - 1] ##1 o_s_valid [* N] ##1 !o_s_valid);
  a_read_t_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      cmd_read_t |-> ##1 !o_t_valid [* KS_T_START - 1] ##1 o_t_valid [* N] ##1 !o_t_valid);
  a_read_z_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      cmd_read_z |-> ##1 !o_z_valid [* KS_Z_START - 1] ##1 o_z_valid [* SEED_WORDS] ##1 !o_z_valid);
  a_read_word_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      cmd_read_word |->
      ##1 !o_word_valid [* KS_WORD_START - 1] ##1 o_word_valid [* SEED_WORDS] ##1 !o_word_valid);
  a_read_s_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      cmd_read_s |-> ##1 secret_busy [* KS_READ_S_FREE - 1] ##1 !secret_busy);
  a_read_t_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      cmd_read_t |-> ##1 public_busy [* KS_READ_T_FREE - 1] ##1 !public_busy);
  a_read_z_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      cmd_read_z |-> ##1 z_busy [* KS_READ_WORDS_FREE - 1] ##1 !z_busy);
  a_read_word_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      cmd_read_word |-> ##1 public_busy [* KS_READ_WORDS_FREE - 1] ##1 !public_busy);
  a_zeroize_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      cmd_zeroize && !o_zeroize_busy |->
      ##1 o_zeroize_busy [* KS_ZEROIZE_LATENCY - 1] ##1 !o_zeroize_busy);
`endif

endmodule
