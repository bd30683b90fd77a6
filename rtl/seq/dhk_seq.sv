// Microcoded sequencer: runs one fixed program per job, the clear program and the reset sweep.
module dhk_seq
  import dhk_pkg::*;
  import dhk_host_pkg::*;
  import dhk_dma_pkg::*;
  import dhk_poly_pkg::*;
  import dhk_mkeccak_pkg::*;
  import dhk_xof_pkg::*;
  import dhk_keyslot_pkg::*;
  import dhk_rng_pkg::*;
  import dhk_cbd_pkg::*;
  import dhk_pams_pkg::*;
  import dhk_decode_pkg::*;
  import dhk_seq_pkg::*;
  import dhk_seq_rom_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // JOBS FROM DHK_HOST
    input  logic                            i_job_valid,
    output logic                            o_job_ready,
    input  seq_job_t                        i_job,
    output logic                            o_job_done,
    output seq_completion_t                 o_job_completion,
    input  logic                            i_ctrl_valid,
    input  logic            [ZEROIZE_W-1:0] i_ctrl_zeroize,
    output logic                            o_ctrl_done,
    output logic                            o_sweep_busy,
    output logic                            o_sweep_done,
    output logic                            o_fault,           // internal fault, to dhk_host

    // CLOCK ENABLES AND RING HOLD
    output unit_mask_t o_unit_en,
    output logic       o_ring_hold,

    // UNIT COMMANDS
    output logic                        o_dma_cmd_valid,
    output dma_cmd_t                    o_dma_cmd,
    output dma_dest_e                   o_dma_dest,
    output logic                        o_poly_cmd_valid,
    output poly_cmd_t                   o_poly_cmd,
    output logic                        o_mk_cmd_valid,
    output mk_cmd_t                     o_mk_cmd,
    output logic                        o_xof_cmd_valid,
    output xof_cmd_t                    o_xof_cmd,
    output logic                        o_pams_cmd_valid,
    output pams_cmd_t                   o_pams_cmd,
    output logic                        o_decode_cmd_valid,
    output decode_cmd_t                 o_decode_cmd,
    output logic                        o_cbd_cmd_valid,
    output cbd_cmd_t                    o_cbd_cmd,
    output logic                        o_rng_cmd_valid,
    output rng_cmd_t                    o_rng_cmd,
    output logic                        o_rng_abort,
    output logic                        o_ks_cmd_valid,
    output ks_cmd_t                     o_ks_cmd,
    output logic                        o_ks_abort,
    output logic        [ZEROIZE_W-1:0] o_ks_abort_zeroize,
    output logic                        o_ks_stop,           // job drains after a stop

    // UNIT EVENTS
    input logic    i_dma_done,
    input status_e i_dma_status,
    input logic    i_xof_limit,
    input logic    i_rng_done,
    input logic    i_rng_es_failure,
    input logic    i_rng_underflow,
    input logic    i_ks_load_done,
    input logic    i_ks_key_done,
    input logic    i_ks_kb_timeout,
    input logic    i_hash_valid,      // H(ek) check, as given to dhk_keyslot
    input logic    i_hash_equal,
    input logic    i_ks_busy,
    input logic    i_dma_busy,        // o_busy of dhk_dma, counted in the sweep
    input logic    i_unit_fault,      // OR of the o_fault of every unit
    input logic    i_poly_busy,
    input logic    i_pams_busy,
    input logic    i_decode_busy,
    input logic    i_mk_busy,
    input logic    i_xof_busy,
    input logic    i_cbd_busy,

    // RANDOM ALLOCATION
    input  logic        i_mk_rand_req,
    output rand_alloc_t o_rand_alloc
);

  typedef enum logic [2:0] {
    MODE_SWEEP = 3'd0,
    MODE_IDLE  = 3'd1,
    MODE_RUN   = 3'd2,
    MODE_DRAIN = 3'd3,
    MODE_CLEAR = 3'd4
  } mode_e;

  // ======================================================================
  // STATE
  // ======================================================================
  mode_e mode_r;
  mode_e mode_nxt;
  seq_job_t job_r;
  seq_job_t job_nxt;
  logic job_active_r;  // a job is between its start and its completion
  logic job_active_nxt;
  logic failed_r;  // error seen, status_r holds the first one
  logic failed_nxt;
  status_e status_r;
  status_e status_nxt;
  logic ctrl_r;  // the running clear serves a control request
  logic ctrl_nxt;
  logic ctrl_seen_r;  // the request has been passed to dhk_keyslot
  logic ctrl_seen_nxt;
  logic ctrl_guard_r;  // the cycle after o_ctrl_done, while dhk_host drops its request
  logic ctrl_guard_nxt;

  // Step sequencing
  step_addr_t pc_r;
  step_addr_t pc_nxt;
  logic step_live_r;
  logic step_live_nxt;
  logic step_first_r;  // issue cycle of the step
  logic step_last_r;
  logic step_last_nxt;
  wait_e wait_r;
  wait_e wait_nxt;
  delay_t count_r;
  delay_t count_nxt;
  phase_e phase_r;
  phase_e phase_nxt;

  // Unit activity
  enable_len_t [UNITS-1:0] busy_r;  // enabled cycles left after the current one
  enable_len_t [UNITS-1:0] busy_nxt;
  logic dma_pending_r;  // DMA command running until o_done
  logic dma_pending_nxt;
  logic ks_pending_r;  // keyslot command running until its done
  logic ks_pending_nxt;
  logic rng_pending_r;  // reseed running until its done
  logic rng_pending_nxt;
  logic xof_limit_r;
  logic rng_es_failure_r;
  logic rng_underflow_r;
  logic unit_fault_r;
  logic fault_r;  // rise of i_unit_fault, or a late unit
  logic job_fault_r;  // the running job has met a fault
  logic job_fault_nxt;
  logic sweep_done_r;
  logic sweep_done_nxt;

  // Registered commands
  unit_mask_t issue_r;
  unit_mask_t issue_nxt;
  dma_cmd_t dma_cmd_r;
  dma_cmd_t dma_cmd_nxt;
  dma_dest_e dma_dest_r;
  dma_dest_e dma_dest_nxt;
  poly_cmd_t poly_cmd_r;
  poly_cmd_t poly_cmd_nxt;
  mk_cmd_t mk_cmd_r;
  mk_cmd_t mk_cmd_nxt;
  xof_cmd_t xof_cmd_r;
  xof_cmd_t xof_cmd_nxt;
  ks_cmd_t ks_cmd_r;
  ks_cmd_t ks_cmd_nxt;
  rng_cmd_t rng_cmd_r;
  rng_cmd_t rng_cmd_nxt;
  cbd_cmd_t cbd_cmd_r;
  cbd_cmd_t cbd_cmd_nxt;
  pams_cmd_t pams_cmd_r;
  pams_cmd_t pams_cmd_nxt;
  decode_cmd_t decode_cmd_r;
  decode_cmd_t decode_cmd_nxt;

  // ======================================================================
  // EVENTS
  // ======================================================================
  logic running;
  logic error_now;
  status_e error_status;
  logic dma_quiet;
  logic ks_done;
  logic ks_quiet;
  logic rng_quiet;
  logic units_idle;
  logic drain_ready;
  logic draw_open;
  logic step_end;
  logic stop;
  logic fetch;
  logic program_end;
  logic ctrl_request;
  logic clear_start;
  seq_step_t step;
  logic step_enabled;

  assign running = mode_r == MODE_RUN || mode_r == MODE_CLEAR || mode_r == MODE_SWEEP;

  // First error of a job wins. The XOF limit and the two RNG flags are taken on their
  // rising edge, because each is held until the next RHO, HASH or reseed.
  always_comb begin
    error_now = 1'b0;
    error_status = ST_OK;
    if (i_dma_done && i_dma_status != ST_OK) begin
      error_now = 1'b1;
      error_status = i_dma_status;
    end else if (i_hash_valid && !i_hash_equal) begin
      error_now = 1'b1;
      error_status = ST_HASH_MISMATCH;
    end else if (i_ks_kb_timeout) begin
      error_now = 1'b1;
      error_status = ST_KEYBUS_TIMEOUT;
    end else if (i_xof_limit && !xof_limit_r) begin
      error_now = 1'b1;
      error_status = ST_XOF_LIMIT;
    end else if (i_rng_es_failure && !rng_es_failure_r) begin
      error_now = 1'b1;
      error_status = ST_ES_FAILURE;
    end else if (i_rng_underflow && !rng_underflow_r) begin
      error_now = 1'b1;
      error_status = ST_RNG_UNDERFLOW;
    end else if (fault_r) begin
      // dhk_host enters FATAL on the fault, so this status never reaches a record
      error_now = 1'b1;
      error_status = ST_ABORTED;
    end
  end

  assign dma_quiet = !dma_pending_r || i_dma_done;
  assign ks_done = i_ks_load_done || i_ks_key_done;
  assign ks_quiet = !ks_pending_r || ks_done;
  assign rng_quiet = !rng_pending_r || i_rng_done;
  // dhk_dma zeroes its buffer after i_rst_n. Its busy counts only in the sweep, where no ring
  // traffic can hold it.
  assign units_idle = busy_r == '0 && issue_r == '0 && !dma_pending_r && !ks_pending_r
      && !rng_pending_r && !i_ks_busy && !(mode_r == MODE_SWEEP && i_dma_busy);
  // The clear program starts once every draw window has ended, because RNG_CLEAR zeroes the
  // consumer registers that a window still loads.
  assign drain_ready = busy_r == '0 && issue_r == '0 && !rng_pending_r && !draw_open;

  // A unit that dropped a command never reports its done, so after a fault a job no longer
  // waits on dhk_dma, the keyslot or dhk_rng. It runs to its next barrier, and the clear
  // program ends whatever those units still run.
  logic fault_seen;

  assign fault_seen = (mode_r == MODE_RUN || mode_r == MODE_DRAIN) && (fault_r || job_fault_r);

  always_comb begin
    unique case (wait_r)
      WAIT_COUNT: step_end = count_r == '0;
      WAIT_DMA: step_end = !step_first_r && (dma_quiet || fault_seen);
      WAIT_KEYSLOT: step_end = !step_first_r && (ks_quiet || fault_seen);
      WAIT_RNG: step_end = !step_first_r && (rng_quiet || fault_seen);
      default: step_end = !step_first_r && units_idle;
    endcase
    step_end = step_live_r && step_end;
  end

  // A job stops for an error or a control request at the next barrier, so that no
  // stream is left with its producer or consumer unissued.
  assign step = step_at(pc_r);
  assign ctrl_request = i_ctrl_valid && !ctrl_guard_r;
  assign clear_start = mode_r == MODE_DRAIN && drain_ready;
  assign stop = mode_r == MODE_RUN && (failed_r || error_now || ctrl_request)
      && step.barrier && (!step_live_r || (step_end && !step_last_r));
  assign fetch = running && (!step_live_r || (step_end && !step_last_r)) && !stop;
  assign program_end = running && ((step_live_r && step_end && step_last_r) || stop);

  always_comb begin
    unique case (step.cond)
      COND_TARGET:
      step_enabled = job_active_r && (job_r.opcode == OP_IMPORT || job_r.opcode == OP_KEYGEN)
          && (failed_r || ctrl_r);
      COND_MEMORY: step_enabled = job_r.policy == POLICY_MEMORY;
      default: step_enabled = 1'b1;
    endcase
  end

  // ======================================================================
  // COMMAND ISSUE
  // ======================================================================
  region_t ks_region;

  assign ks_region = step.keyslot.scratch ? REGION_SCRATCH : region_t'(job_r.slot);

  always_comb begin
    issue_nxt = fetch && step_enabled ? step.issue : '0;

    dma_cmd_nxt = dma_cmd_r;
    poly_cmd_nxt = poly_cmd_r;
    mk_cmd_nxt = mk_cmd_r;
    xof_cmd_nxt = xof_cmd_r;
    ks_cmd_nxt = ks_cmd_r;
    rng_cmd_nxt = rng_cmd_r;
    cbd_cmd_nxt = cbd_cmd_r;
    pams_cmd_nxt = pams_cmd_r;
    decode_cmd_nxt = decode_cmd_r;

    dma_dest_nxt = dma_dest_r;

    if (issue_nxt[UNIT_DMA]) begin
      dma_dest_nxt = step.dma.dest;
      dma_cmd_nxt.op = step.dma.op;
      dma_cmd_nxt.part = step.dma.part;
      dma_cmd_nxt.pset = job_r.pset;
      unique case (step.dma.addr)
        ADDR_OUT: dma_cmd_nxt.addr = job_r.out_addr;
        ADDR_KEY: dma_cmd_nxt.addr = job_r.key_addr;
        default:  dma_cmd_nxt.addr = job_r.in_addr;
      endcase
      dma_cmd_nxt.format = step.dma.format;
      dma_cmd_nxt.width  = step.dma.width;
      dma_cmd_nxt.word   = step.dma.word;
      dma_cmd_nxt.count  = step.dma.count;
    end

    if (issue_nxt[UNIT_POLY]) begin
      poly_cmd_nxt = step.poly;
    end

    if (issue_nxt[UNIT_MKECCAK]) begin
      mk_cmd_nxt.op = step.mkeccak.op;
      mk_cmd_nxt.pset = job_r.pset;
      mk_cmd_nxt.keygen = step.mkeccak.keygen;
      mk_cmd_nxt.unmask_rho = step.mkeccak.unmask_rho;
      mk_cmd_nxt.eta3 = step.mkeccak.eta3;
      mk_cmd_nxt.nonce = step.mkeccak.nonce;
      mk_cmd_nxt.lane_gap = step.mkeccak.lane_gap;
    end

    if (issue_nxt[UNIT_XOF]) begin
      xof_cmd_nxt.op = step.xof.op;
      xof_cmd_nxt.pset = job_r.pset;
      xof_cmd_nxt.row = step.xof.row;
      xof_cmd_nxt.column = step.xof.column;
      xof_cmd_nxt.buffer = step.xof.buffer;
      xof_cmd_nxt.drain = step.xof.drain;
    end

    if (issue_nxt[UNIT_RNG]) begin
      rng_cmd_nxt = step.rng;
    end

    if (issue_nxt[UNIT_CBD]) begin
      cbd_cmd_nxt = step.cbd;
    end

    if (issue_nxt[UNIT_PAMS]) begin
      pams_cmd_nxt = step.pams;
    end

    if (issue_nxt[UNIT_DECODE]) begin
      decode_cmd_nxt = step.decode;
    end

    if (issue_nxt[UNIT_KEYSLOT]) begin
      ks_cmd_nxt.op = step.keyslot.op;
      ks_cmd_nxt.region = ks_region;
      ks_cmd_nxt.poly = step.keyslot.poly;
      ks_cmd_nxt.pset = job_r.pset;
      ks_cmd_nxt.policy = job_r.policy;
      ks_cmd_nxt.tag = job_r.tag;
    end
  end

  // ======================================================================
  // UNIT ACTIVITY
  // ======================================================================
  // An enable length of zero marks a DMA, RNG or keyslot command that runs until its done.
  // Pending starts the cycle after the issue, so a done of an earlier command in the issue
  // cycle is not taken for the new one.
  logic dma_open_r;
  logic ks_open_r;
  logic rng_open_r;
  logic ks_cmd_dropped;
  logic key_store_dropped;

  // dhk_keyslot drops every command but a read in the cycle of its abort
  assign ks_cmd_dropped = issue_r[UNIT_KEYSLOT] && o_ks_abort
      && !(ks_cmd_r.op inside {KS_READ_S, KS_READ_Z, KS_READ_T, KS_READ_RHO, KS_READ_HEK});

  // A K store met by a request in its issue cycle is withheld from dhk_dma. The last step of
  // a job is never stopped, and the burst would otherwise start two cycles after the request.
  assign key_store_dropped = issue_r[UNIT_DMA] && dma_cmd_r.op == DMA_STORE_K
      && mode_r == MODE_RUN && ctrl_request;

  always_comb begin
    for (int u = 0; u < UNITS; u++) begin
      if (issue_nxt[u] && step.enable[u] != '0) begin
        busy_nxt[u] = step.enable[u];
      end else if (busy_r[u] != '0) begin
        busy_nxt[u] = busy_r[u] - 1'b1;
      end else begin
        busy_nxt[u] = '0;
      end
    end

    dma_pending_nxt = (dma_pending_r && !i_dma_done) || (dma_open_r && !key_store_dropped);
    // A load or key output that a stop cut short never reports done. The clear step ends
    // it with a discard or the keyslot abort, so the wait is dropped when the clear starts.
    ks_pending_nxt = (ks_pending_r && !ks_done && !o_ks_abort && !clear_start)
        || (ks_open_r && !ks_cmd_dropped);
    rng_pending_nxt = (rng_pending_r && !i_rng_done) || rng_open_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dma_open_r <= 1'b0;
      ks_open_r  <= 1'b0;
      rng_open_r <= 1'b0;
    end else begin
      dma_open_r <= issue_nxt[UNIT_DMA] && step.enable[UNIT_DMA] == '0;
      ks_open_r  <= issue_nxt[UNIT_KEYSLOT] && step.enable[UNIT_KEYSLOT] == '0;
      rng_open_r <= issue_nxt[UNIT_RNG] && step.enable[UNIT_RNG] == '0;
    end
  end

  // LATE UNITS
  // A unit is gated once its enable runs out, and its o_busy then holds the value of its last
  // enabled cycle. Busy in the first gated cycle means that a command of the window has not
  // finished in its scheduled time, as when a stream beat was lost. A clear would hide that,
  // so the generator also marks the clears issued right after a unit's work.
  localparam unit_mask_t SCHEDULED_UNITS = unit_mask_t'((1 << UNIT_POLY) | (1 << UNIT_PAMS)
      | (1 << UNIT_DECODE) | (1 << UNIT_MKECCAK) | (1 << UNIT_XOF) | (1 << UNIT_CBD));

  unit_mask_t unit_busy;
  unit_mask_t check_end_r;  // the running window is checked when it ends
  unit_mask_t check_end_nxt;
  unit_mask_t window_end_r;  // first gated cycle after a checked window
  unit_mask_t window_end_nxt;
  unit_mask_t check_issue_r;
  unit_mask_t late;

  always_comb begin
    unit_busy = '0;
    unit_busy[UNIT_POLY] = i_poly_busy;
    unit_busy[UNIT_PAMS] = i_pams_busy;
    unit_busy[UNIT_DECODE] = i_decode_busy;
    unit_busy[UNIT_MKECCAK] = i_mk_busy;
    unit_busy[UNIT_XOF] = i_xof_busy;
    unit_busy[UNIT_CBD] = i_cbd_busy;
    for (int u = 0; u < UNITS; u++) begin
      check_end_nxt[u]  = issue_nxt[u] ? step.check_end[u] : check_end_r[u];
      window_end_nxt[u] = check_end_r[u] && busy_r[u] == enable_len_t'(1) && !issue_nxt[u];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_end_r   <= '0;
      window_end_r  <= '0;
      check_issue_r <= '0;
    end else begin
      check_end_r   <= check_end_nxt;
      window_end_r  <= window_end_nxt;
      check_issue_r <= issue_nxt & step.check_issue;
    end
  end

  assign late = (window_end_r | check_issue_r) & unit_busy;

  // dhk_rng loads the consumer registers at the end of every allocation cycle, and a CBD
  // residue draw takes its second chunk in the cycle after, so both cycles are enabled.
  logic draw;
  logic drew_r;

  assign draw = o_rand_alloc != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drew_r <= 1'b0;
    end else begin
      drew_r <= draw;
    end
  end

  always_comb begin
    o_unit_en = issue_r;
    for (int u = 0; u < UNITS; u++) begin
      if (busy_r[u] != '0) o_unit_en[u] = 1'b1;
    end
    if (dma_pending_r || mode_r == MODE_SWEEP) o_unit_en[UNIT_DMA] = 1'b1;
    if (rng_pending_r || draw || drew_r) o_unit_en[UNIT_RNG] = 1'b1;
    // The keyslot may be gated when an abort arrives, and it must see the abort to start
    // the zeroize of its mask.
    if (ks_pending_r || i_ks_busy || o_ks_abort || mode_r == MODE_SWEEP)
      o_unit_en[UNIT_KEYSLOT] = 1'b1;
  end

  // ======================================================================
  // MODE
  // ======================================================================
  always_comb begin
    mode_nxt = mode_r;
    job_nxt = job_r;
    job_active_nxt = job_active_r;
    failed_nxt = failed_r;
    status_nxt = status_r;
    ctrl_nxt = ctrl_r;
    ctrl_seen_nxt = ctrl_seen_r || o_ks_abort;
    ctrl_guard_nxt = 1'b0;
    job_fault_nxt = fault_seen;
    sweep_done_nxt = 1'b0;
    o_job_done = 1'b0;
    o_ctrl_done = 1'b0;
    o_job_ready = 1'b0;

    pc_nxt = fetch ? pc_r + 1'b1 : pc_r;
    step_live_nxt = step_live_r;
    step_last_nxt = step_last_r;
    wait_nxt = wait_r;
    count_nxt = count_r != '0 ? count_r - 1'b1 : '0;
    phase_nxt = phase_r;

    if (fetch) begin
      step_live_nxt = 1'b1;
      step_last_nxt = step.last;
      wait_nxt = step.wait_on;
      count_nxt = step.delay - 1'b1;
      phase_nxt = step.phase;
    end

    // EK_MODULUS counts only for an input read whole and without error, so a read or
    // entropy error met after it takes its place.
    if (mode_r == MODE_RUN && error_now && (!failed_r || (status_r == ST_EK_MODULUS
        && error_status inside {ST_DMA_READ, ST_ES_FAILURE}))) begin
      failed_nxt = 1'b1;
      status_nxt = error_status;
    end

    unique case (mode_r)
      MODE_SWEEP: begin
        if (program_end) begin
          mode_nxt = MODE_IDLE;
          step_live_nxt = 1'b0;
          sweep_done_nxt = 1'b1;
        end
      end

      MODE_IDLE: begin
        o_job_ready = !i_ctrl_valid;
        if (ctrl_request) begin
          mode_nxt = MODE_CLEAR;
          ctrl_nxt = 1'b1;
          pc_nxt = program_start(PROG_CLEAR, PSET_512);
          step_live_nxt = 1'b0;
        end else if (i_job_valid) begin
          mode_nxt = MODE_RUN;
          job_nxt = i_job;
          job_active_nxt = 1'b1;
          failed_nxt = 1'b0;
          status_nxt = ST_OK;
          pc_nxt = program_start(job_program(i_job.opcode), i_job.pset);
          step_live_nxt = 1'b0;
        end
      end

      MODE_RUN: begin
        if (program_end && (stop || failed_r || error_now)) begin
          mode_nxt = MODE_DRAIN;
          step_live_nxt = 1'b0;
        end else if (program_end) begin
          mode_nxt = MODE_IDLE;
          step_live_nxt = 1'b0;
          job_active_nxt = 1'b0;
          o_job_done = 1'b1;
        end
      end

      MODE_DRAIN: begin
        if (drain_ready) begin
          mode_nxt = MODE_CLEAR;
          ctrl_nxt = ctrl_request;
          pc_nxt = program_start(PROG_CLEAR, PSET_512);
          step_live_nxt = 1'b0;
        end
      end

      MODE_CLEAR: begin
        if (program_end) begin
          step_live_nxt = 1'b0;
          if (!ctrl_r && ctrl_request) begin
            // A request that came during an error clear waits for its zeroize in a second pass
            ctrl_nxt = 1'b1;
            pc_nxt   = program_start(PROG_CLEAR, PSET_512);
          end else begin
            mode_nxt = MODE_IDLE;
            job_active_nxt = 1'b0;
            ctrl_nxt = 1'b0;
            o_ctrl_done = ctrl_r;
            o_job_done = !ctrl_r && job_active_r;
            ctrl_guard_nxt = ctrl_r;
            ctrl_seen_nxt = 1'b0;
          end
        end
      end

      default: mode_nxt = MODE_IDLE;
    endcase
  end

  // The keyslot takes the request at once, to withdraw a key-bus offer and to start the
  // zeroize while the job drains.
  assign o_ks_abort = ctrl_request && !ctrl_seen_r && mode_r != MODE_SWEEP;
  assign o_ks_abort_zeroize = i_ctrl_zeroize;

  // dhk_rng ends a reseed or secret draw on this level, because a draw stalled on the entropy
  // source would otherwise hold the wait or the drain until the source delivers again. After
  // a fault its done also ends the pending reseed whose command dhk_rng may have dropped,
  // because the abort ends the draw that kept it busy.
  assign o_rng_abort = (ctrl_request || fault_seen) && (mode_r == MODE_RUN || mode_r == MODE_DRAIN);

  // A stop closes the draw windows that last to the end of the program, while a load can still
  // have beats on their way to the keyslot. The keyslot ends the load on this signal and takes
  // no beat from its first cycle, one cycle after the last draw of those windows.
  assign o_ks_stop = mode_r == MODE_DRAIN;

  assign o_job_completion.status = status_r;
  assign o_sweep_busy = mode_r == MODE_SWEEP;
  assign o_sweep_done = sweep_done_r;
  assign o_fault = fault_r;
  assign o_ring_hold = mode_r == MODE_RUN && phase_r == PHASE_COMPUTE;

  // ======================================================================
  // RANDOM ALLOCATION
  // ======================================================================
  dhk_seq_draw u_draw (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_load       (fetch && step_enabled),
      .i_window     (step.window),
      .i_close      (program_end || mode_r == MODE_DRAIN),
      .i_mk_rand_req(i_mk_rand_req),
      .o_rand_alloc (o_rand_alloc),
      .o_open       (draw_open)
  );

  // ======================================================================
  // REGISTERS
  // ======================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r <= MODE_SWEEP;
      job_r <= '0;
      job_active_r <= 1'b0;
      failed_r <= 1'b0;
      status_r <= ST_OK;
      ctrl_r <= 1'b0;
      ctrl_seen_r <= 1'b0;
      ctrl_guard_r <= 1'b0;
      pc_r <= program_start(PROG_SWEEP, PSET_512);
      step_live_r <= 1'b0;
      step_first_r <= 1'b0;
      step_last_r <= 1'b0;
      wait_r <= WAIT_COUNT;
      count_r <= '0;
      phase_r <= PHASE_CLEAR;
      busy_r <= '0;
      dma_pending_r <= 1'b0;
      ks_pending_r <= 1'b0;
      rng_pending_r <= 1'b0;
      xof_limit_r <= 1'b0;
      rng_es_failure_r <= 1'b0;
      rng_underflow_r <= 1'b0;
      unit_fault_r <= 1'b0;
      fault_r <= 1'b0;
      job_fault_r <= 1'b0;
      sweep_done_r <= 1'b0;
      issue_r <= '0;
      dma_cmd_r <= '0;
      dma_dest_r <= DEST_NONE;
      poly_cmd_r <= '0;
      mk_cmd_r <= '0;
      xof_cmd_r <= '0;
      ks_cmd_r <= '0;
      rng_cmd_r <= '0;
      cbd_cmd_r <= '0;
      pams_cmd_r <= '0;
      decode_cmd_r <= '0;
    end else begin
      mode_r <= mode_nxt;
      job_r <= job_nxt;
      job_active_r <= job_active_nxt;
      failed_r <= failed_nxt;
      status_r <= status_nxt;
      ctrl_r <= ctrl_nxt;
      ctrl_seen_r <= ctrl_seen_nxt;
      ctrl_guard_r <= ctrl_guard_nxt;
      pc_r <= pc_nxt;
      step_live_r <= step_live_nxt;
      step_first_r <= fetch;
      step_last_r <= step_last_nxt;
      wait_r <= wait_nxt;
      count_r <= count_nxt;
      phase_r <= phase_nxt;
      busy_r <= busy_nxt;
      dma_pending_r <= dma_pending_nxt;
      ks_pending_r <= ks_pending_nxt;
      rng_pending_r <= rng_pending_nxt;
      xof_limit_r <= i_xof_limit;
      rng_es_failure_r <= i_rng_es_failure;
      rng_underflow_r <= i_rng_underflow;
      // A unit gated after a dropped command holds its o_fault, so only the rise counts
      unit_fault_r <= i_unit_fault;
      fault_r <= (i_unit_fault && !unit_fault_r) || late != '0;
      job_fault_r <= job_fault_nxt;
      sweep_done_r <= sweep_done_nxt;
      issue_r <= issue_nxt;
      dma_cmd_r <= dma_cmd_nxt;
      dma_dest_r <= dma_dest_nxt;
      poly_cmd_r <= poly_cmd_nxt;
      mk_cmd_r <= mk_cmd_nxt;
      xof_cmd_r <= xof_cmd_nxt;
      ks_cmd_r <= ks_cmd_nxt;
      rng_cmd_r <= rng_cmd_nxt;
      cbd_cmd_r <= cbd_cmd_nxt;
      pams_cmd_r <= pams_cmd_nxt;
      decode_cmd_r <= decode_cmd_nxt;
    end
  end

  assign o_dma_cmd_valid = issue_r[UNIT_DMA] && !key_store_dropped;
  assign o_dma_cmd = dma_cmd_r;
  assign o_dma_dest = dma_dest_r;
  assign o_poly_cmd_valid = issue_r[UNIT_POLY];
  assign o_poly_cmd = poly_cmd_r;
  assign o_mk_cmd_valid = issue_r[UNIT_MKECCAK];
  assign o_mk_cmd = mk_cmd_r;
  assign o_xof_cmd_valid = issue_r[UNIT_XOF];
  assign o_xof_cmd = xof_cmd_r;
  assign o_pams_cmd_valid = issue_r[UNIT_PAMS];
  assign o_pams_cmd = pams_cmd_r;
  assign o_decode_cmd_valid = issue_r[UNIT_DECODE];
  assign o_decode_cmd = decode_cmd_r;
  assign o_cbd_cmd_valid = issue_r[UNIT_CBD];
  assign o_cbd_cmd = cbd_cmd_r;
  assign o_rng_cmd_valid = issue_r[UNIT_RNG];
  assign o_rng_cmd = rng_cmd_r;
  assign o_ks_cmd_valid = issue_r[UNIT_KEYSLOT];
  assign o_ks_cmd = ks_cmd_r;

  // ======================================================================
  // ASSERTIONS
  // ======================================================================
`ifndef SYNTHESIS
  a_job_only_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_job_valid && o_job_ready |-> mode_r == MODE_IDLE);

  a_done_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_job_done |=> !o_job_done);

  a_done_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_job_done && o_ctrl_done));

  a_no_memory_wait_in_compute :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step_live_r && phase_r == PHASE_COMPUTE |-> wait_r == WAIT_COUNT);

  a_pc_in_rom :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(pc_r) <= STEPS);

  a_ctrl_done_on_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ctrl_done |-> i_ctrl_valid);

  a_keyslot_quiet_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sweep_busy |-> !o_ks_cmd_valid);

  a_no_command_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mode_r == MODE_IDLE |-> issue_r == '0 || $past(
      program_end
  ));

  a_fault_after_unit_fault :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fault |-> $past(
      i_unit_fault
  ) && !$past(
      unit_fault_r
  ) || $past(
      late != '0
  ));

  // The windows of these units hold only commands that they run on their own schedule
  a_late_only_scheduled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((check_end_r | check_issue_r) & ~SCHEDULED_UNITS) == '0);

  a_fault_stops_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mode_r == MODE_RUN && fault_r |=> failed_r || mode_r != MODE_RUN);

  a_ring_hold_only_in_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ring_hold |-> job_active_r);

  // SAMPLER DRAWS
  // dhk_cbd runs on after a stop, so every draw window of its run must be loaded before the
  // stop. An eta 3 run has a second window after its pause.
  logic cbd_window_load;
  logic [1:0] cbd_windows_owed_r;
  logic [1:0] cbd_windows_owed_nxt;

  always_comb begin
    cbd_window_load = 1'b0;
    for (int w = 0; w < WINDOWS; w++) begin
      if (step.window[w].load && step.window[w].draw.cbd_residues) cbd_window_load = 1'b1;
    end
    cbd_windows_owed_nxt = cbd_windows_owed_r;
    if (issue_nxt[UNIT_CBD] && step.cbd.op != CBD_CLEAR) begin
      cbd_windows_owed_nxt = step.cbd.op == CBD_SAMPLE && step.cbd.eta3 ? 2'd2 : 2'd1;
    end
    if (fetch && step_enabled && cbd_window_load && cbd_windows_owed_nxt != '0) begin
      cbd_windows_owed_nxt = cbd_windows_owed_nxt - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cbd_windows_owed_r <= '0;
    end else begin
      cbd_windows_owed_r <= cbd_windows_owed_nxt;
    end
  end

  a_stop_after_cbd_windows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stop |-> cbd_windows_owed_r == '0);

  // LANE DRAWS
  // dhk_decode and the lane of dhk_pams also run on after a stop. Each START, BEGIN, WIDTH and
  // SELECT owes one window, loaded in its own step or a few steps later.
  logic decode_window_load;
  logic pams_window_load;
  logic decode_window_owed_r;
  logic decode_window_owed_nxt;
  logic pams_window_owed_r;
  logic pams_window_owed_nxt;

  always_comb begin
    decode_window_load = 1'b0;
    pams_window_load   = 1'b0;
    for (int w = 0; w < WINDOWS; w++) begin
      if (step.window[w].load && step.window[w].draw.decode) decode_window_load = 1'b1;
      if (step.window[w].load && step.window[w].draw.pams) pams_window_load = 1'b1;
    end
    decode_window_owed_nxt = decode_window_owed_r;
    pams_window_owed_nxt   = pams_window_owed_r;
    if (issue_nxt[UNIT_DECODE] && step.decode.op == DECODE_OP_START) begin
      decode_window_owed_nxt = 1'b1;
    end
    if (issue_nxt[UNIT_PAMS] && step.pams.op != PAMS_OP_CLEAR) pams_window_owed_nxt = 1'b1;
    if (fetch && step_enabled && decode_window_load) decode_window_owed_nxt = 1'b0;
    if (fetch && step_enabled && pams_window_load) pams_window_owed_nxt = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decode_window_owed_r <= 1'b0;
      pams_window_owed_r   <= 1'b0;
    end else begin
      decode_window_owed_r <= decode_window_owed_nxt;
      pams_window_owed_r   <= pams_window_owed_nxt;
    end
  end

  a_stop_after_lane_windows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stop |-> !decode_window_owed_r && !pams_window_owed_r);

  // KEYSLOT STOP
  a_stop_reaches_keyslot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mode_r == MODE_RUN && stop |=> o_ks_stop);

  a_keyslot_stop_after_close :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mode_r == MODE_RUN && !program_end |=> !o_ks_stop);

  a_no_keyslot_command_in_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ks_stop |-> !o_ks_cmd_valid);

  // COMMANDS DROPPED IN THE ABORT CYCLE
  // A wait on the keyslot or dhk_dma starts only for a command that the unit took, because
  // no done follows a dropped one.
  logic ks_read_command;

  assign ks_read_command = o_ks_cmd.op inside {KS_READ_S, KS_READ_Z, KS_READ_T, KS_READ_RHO,
      KS_READ_HEK};

  a_keyslot_wait_on_taken_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !ks_pending_r && ks_pending_nxt |-> o_ks_cmd_valid && (!o_ks_abort || ks_read_command));

  a_dma_wait_on_taken_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !dma_pending_r && dma_pending_nxt |-> o_dma_cmd_valid);

  a_no_key_store_in_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mode_r == MODE_RUN && ctrl_request |-> !(o_dma_cmd_valid && o_dma_cmd.op == DMA_STORE_K));

  // KEY DELIVERY
  // dhk_host fixes the policy of a job at its descriptor checks. The job keeps it to the end,
  // and its K is either stored at key_addr or offered on the key bus.
  logic key_store;
  logic key_offer;
  logic key_stored_r;
  logic key_offered_r;

  assign key_store = o_dma_cmd_valid && o_dma_cmd.op == DMA_STORE_K;
  assign key_offer = o_ks_cmd_valid && o_ks_cmd.op == KS_KEY_OUT
      && o_ks_cmd.policy == POLICY_KEYBUS;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (i_job_valid && o_job_ready)) begin
      key_stored_r  <= 1'b0;
      key_offered_r <= 1'b0;
    end else begin
      key_stored_r  <= key_stored_r || key_store;
      key_offered_r <= key_offered_r || key_offer;
    end
  end

  a_job_policy_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      job_active_r |-> job_nxt.policy == job_r.policy);

  a_key_stored_or_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !((key_stored_r || key_store) && (key_offered_r || key_offer)));

  a_key_store_under_memory :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      key_store |-> job_r.policy == POLICY_MEMORY);

  a_key_out_job_policy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ks_cmd_valid && o_ks_cmd.op == KS_KEY_OUT |-> o_ks_cmd.policy == job_r.policy);

  // KEYSLOT RESIDUE DRAWS
  // READ_S and FILL_S get their residue window a few steps after the command. A stop between
  // the two would leave the keyslot running without residues.
  logic residue_window_load;
  logic residue_window_owed_r;
  logic residue_window_owed_nxt;

  always_comb begin
    residue_window_load = 1'b0;
    for (int w = 0; w < WINDOWS; w++) begin
      if (step.window[w].load && step.window[w].draw.residues != '0) residue_window_load = 1'b1;
    end
    residue_window_owed_nxt = residue_window_owed_r;
    if (issue_nxt[UNIT_KEYSLOT] && step.keyslot.op inside {KS_READ_S, KS_FILL_S}) begin
      residue_window_owed_nxt = 1'b1;
    end
    if (fetch && step_enabled && residue_window_load) residue_window_owed_nxt = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      residue_window_owed_r <= 1'b0;
    end else begin
      residue_window_owed_r <= residue_window_owed_nxt;
    end
  end

  a_stop_after_residue_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stop |-> !residue_window_owed_r);

  // DRAWS AFTER THE CLOSING CLEAR
  // dhk_rng clears o_rand_keyslot and the residues on the RNG_CLEAR that ends a job, and no
  // keyslot draw may refill them before the next job.
  logic job_rng_clear;
  logic job_cleared_r;

  assign job_rng_clear = mode_r == MODE_RUN && o_rng_cmd_valid && o_rng_cmd.op == RNG_CLEAR;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (i_job_valid && o_job_ready)) begin
      job_cleared_r <= 1'b0;
    end else if (job_rng_clear) begin
      job_cleared_r <= 1'b1;
    end
  end

  a_no_keyslot_draw_after_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      job_rng_clear || job_cleared_r |-> !o_rand_alloc.keyslot && o_rand_alloc.residues == '0);
`endif

endmodule
