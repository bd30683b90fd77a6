// Entropy-source interface, two Trivium instances, keystream steering and residue samplers.
module dhk_rng
  import dhk_pkg::*;
  import dhk_rng_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_cmd_valid,
    input  rng_cmd_t                         i_cmd,
    output logic                             o_busy,
    output logic                             o_done,
    output logic                             o_fault,          // command or draw dropped
    input  logic                             i_abort,          // job stopping on a request
    // Entropy source
    input  logic                             i_es_valid,
    output logic                             o_es_ready,
    input  logic        [          ES_W-1:0] i_es_data,
    input  logic                             i_es_error,
    // Status
    output logic                             o_es_failure,
    output logic                             o_rng_underflow,
    // Allocation and consumer registers
    input  rand_alloc_t                      i_alloc,
    output logic        [RAND_W_MKECCAK-1:0] o_rand_mkeccak,
    output logic        [   RAND_W_PAMS-1:0] o_rand_pams,
    output logic        [ RAND_W_DECODE-1:0] o_rand_decode,
    output logic        [    RAND_W_CBD-1:0] o_rand_cbd,
    output logic        [RAND_W_KEYSLOT-1:0] o_rand_keyslot,
    output logic        [ RESIDUE_LANES-1:0] o_res_valid,
    output coef_t       [ RESIDUE_LANES-1:0] o_res,
    output coef_t       [  CBD_RESIDUES-1:0] o_res_cbd,
    // Secret seed
    output logic                             o_seed_valid,
    output key_sh_t                          o_seed,
    output key_sh_t                          o_seed_second
);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_RESEED,
    ST_WARMUP,
    ST_FILL,
    ST_SECRET
  } state_e;

  localparam int unsigned GROUP_WORD_W = 5;
  localparam int unsigned DRAW_FLAGS = CONSUMERS + 2;  // consumers, chunks, CBD chunks

  typedef logic [OFFSET_W-1:0] offset_t;

  // BLOCK TABLE
  function automatic logic [BLOCK_COUNT_W-1:0] blocks_for(int unsigned bits);
    return (bits >= TRIVIUM_STREAM_W) ? BLOCK_COUNT_W'(BLOCKS_MAX) :
        BLOCK_COUNT_W'((bits + BLOCK_ROUNDS - 1) / BLOCK_ROUNDS);
  endfunction

  // Entry f holds {blocks_b, blocks_a} for the draw flags f.
  function automatic logic [2**DRAW_FLAGS-1:0][2*BLOCK_COUNT_W-1:0] block_table();
    int unsigned bits;
    int unsigned high;
    for (int flags = 0; flags < 2 ** DRAW_FLAGS; flags++) begin
      bits = consumer_bits(rng_load_t'(CONSUMERS'(flags >> 2))) + (flags[1] ? CHUNK_BITS : 0) +
          (flags[0] ? CBD_CHUNK_BITS : 0);
      high = (bits > TRIVIUM_STREAM_W) ? bits - TRIVIUM_STREAM_W : 0;
      block_table[flags] = {blocks_for(high), blocks_for(bits)};
    end
  endfunction

  localparam logic [2**DRAW_FLAGS-1:0][2*BLOCK_COUNT_W-1:0] BLOCK_TABLE = block_table();

  // CONTROL REGISTERS
  state_e state_r;
  state_e state_nxt;
  logic [WORD_COUNT_W-1:0] word_r;
  logic [WORD_COUNT_W-1:0] word_nxt;
  logic [5:0] cycle_r;  // warm-up and fill cycles
  logic [5:0] cycle_nxt;
  logic done_r;
  logic done_nxt;
  logic es_failure_r;
  logic es_failure_nxt;
  logic underflow_r;
  logic underflow_nxt;
  logic seed_valid_r;
  logic seed_valid_nxt;
  logic pair_r;  // SECRET of two seeds
  logic seeded_r;  // the instances hold the state of a completed reseed
  logic fault_r;
  logic abort_r;  // i_abort in the cycle before

  logic cmd_accept;
  logic clear;
  logic cmd_slip;
  logic reseed_done;
  logic draw_abort;
  logic es_take;
  logic es_error;
  logic reseed_last;
  logic load;
  logic idle;
  logic fill;
  logic [WORD_COUNT_W-1:0] secret_last;

  assign idle = (state_r == ST_IDLE);
  assign fill = (state_r == ST_FILL);
  assign cmd_accept = i_cmd_valid && idle;
  // RNG_CLEAR is taken in any state. Any other command that finds the unit busy is dropped
  // and reported.
  assign clear = i_cmd_valid && i_cmd.op == RNG_CLEAR;
  assign cmd_slip = i_cmd_valid && !idle && i_cmd.op != RNG_CLEAR;
  assign reseed_done = fill && cycle_r == 6'(FILL_CYCLES - 1);
  assign draw_abort = i_abort && (state_r == ST_RESEED || state_r == ST_SECRET);
  // Ready is gated with the reset so that no word is taken before the state is known. The
  // abort request crosses dhk_host and dhk_seq within its cycle, so ready sees it a cycle
  // late. A word offered in the first cycle of an abort transfers and is dropped, as is an
  // error flag in that cycle, and a draw accepted under the abort never raises ready.
  assign o_es_ready = i_rst_n && !abort_r && ((state_r == ST_RESEED) || (state_r == ST_SECRET));
  // The port is synchronous, and an error cycle takes no word whatever i_es_valid shows
  assign es_error = o_es_ready && !i_abort && i_es_error;
  assign es_take = o_es_ready && !i_abort && i_es_valid && !i_es_error;
  assign reseed_last = (state_r == ST_RESEED) && es_take &&
      (word_r == WORD_COUNT_W'(RESEED_WORDS - 1));
  assign load = reseed_last && !clear;
  assign secret_last = pair_r ? WORD_COUNT_W'(PAIR_WORDS - 1) : WORD_COUNT_W'(SECRET_WORDS - 1);

  always_comb begin
    state_nxt = state_r;
    word_nxt = word_r;
    cycle_nxt = cycle_r;
    done_nxt = 1'b0;
    es_failure_nxt = es_failure_r;
    underflow_nxt = underflow_r;
    seed_valid_nxt = 1'b0;

    unique case (state_r)
      ST_IDLE: begin
        if (cmd_accept) begin
          word_nxt = '0;
          cycle_nxt = '0;
          es_failure_nxt = 1'b0;
          unique case (i_cmd.op)
            RNG_RESEED: begin
              state_nxt = ST_RESEED;
              underflow_nxt = 1'b0;
            end
            RNG_SECRET: state_nxt = ST_SECRET;
            default: done_nxt = 1'b1;
          endcase
        end
      end

      // An abort ends a draw stalled on the source. The done lets the sequencer drain, and
      // the step after every RNG wait is a barrier, so the job stops before any draw.
      ST_RESEED, ST_SECRET: begin
        if (i_abort) begin
          state_nxt = ST_IDLE;
          done_nxt  = 1'b1;
        end else if (es_error) begin
          state_nxt = ST_IDLE;
          es_failure_nxt = 1'b1;
          done_nxt = 1'b1;
        end else if (es_take) begin
          word_nxt = word_r + 1'b1;
          if (reseed_last) begin
            state_nxt = ST_WARMUP;
          end else if (state_r == ST_SECRET && word_r == secret_last) begin
            state_nxt = ST_IDLE;
            seed_valid_nxt = 1'b1;
            done_nxt = 1'b1;
          end
        end
      end

      ST_WARMUP: begin
        cycle_nxt = cycle_r + 1'b1;
        if (cycle_r == 6'(WARMUP_CYCLES - 1)) begin
          state_nxt = ST_FILL;
          cycle_nxt = '0;
        end
      end

      ST_FILL: begin
        cycle_nxt = cycle_r + 1'b1;
        if (cycle_r == 6'(FILL_CYCLES - 1)) begin
          state_nxt = ST_IDLE;
          done_nxt  = 1'b1;
        end
      end

      default: state_nxt = ST_IDLE;
    endcase

    // The clear ends any command, so the clear program never waits on the source
    if (clear) begin
      state_nxt = ST_IDLE;
      word_nxt = '0;
      cycle_nxt = '0;
      done_nxt = 1'b1;
      es_failure_nxt = 1'b0;
      seed_valid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      word_r <= '0;
      cycle_r <= '0;
      done_r <= 1'b0;
      es_failure_r <= 1'b0;
      seed_valid_r <= 1'b0;
      abort_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      word_r <= word_nxt;
      cycle_r <= cycle_nxt;
      done_r <= done_nxt;
      es_failure_r <= es_failure_nxt;
      seed_valid_r <= seed_valid_nxt;
      abort_r <= i_abort;
    end
  end

  assign o_busy = !idle;
  assign o_done = done_r;
  assign o_es_failure = es_failure_r;
  assign o_seed_valid = seed_valid_r;

  // TRIVIUM SEED
  // Entropy words shift in from the top, so word 0 ends in bits 31:0. The register is
  // cleared in the cycle that loads the instances.
  logic [RESEED_W-ES_W-1:0] reseed_r;
  logic [RESEED_W-1:0] reseed_full;
  logic reseed_clear;

  assign reseed_full  = {i_es_data, reseed_r};
  assign reseed_clear = load || clear || draw_abort;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reseed_r <= '0;
    end else if (reseed_clear) begin
      reseed_r <= '0;
    end else if (state_r == ST_RESEED && es_take) begin
      reseed_r <= reseed_full[RESEED_W-1:ES_W];
    end
  end

  // SECRET SEED SHARES
  // Each share group is written straight from the entropy bus into its own domain, with a
  // discarded word between groups so that the bus never carries two shares back to back.
  // A pair group holds share s of the first seed in words 0 to 7 and of the second in
  // words 8 to 15.
  logic [1:0] group_r;
  logic [GROUP_WORD_W-1:0] group_word_r;
  logic [GROUP_WORD_W-1:0] group_end;  // index of the discarded word
  logic seed_take;
  logic seed_keep;
  logic seed_clear;
  key_sh_t seed_r;
  key_sh_t seed_second_r;

  assign group_end = pair_r ? GROUP_WORD_W'(2 * SEED_WORDS) : GROUP_WORD_W'(SEED_WORDS);
  assign seed_take = state_r == ST_SECRET && es_take;
  assign seed_keep = group_word_r != group_end;
  assign seed_clear = (cmd_accept && i_cmd.op != RNG_RESEED) || clear
      || (state_r == ST_SECRET && es_error) || draw_abort;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_r <= 1'b0;
      group_r <= '0;
      group_word_r <= '0;
    end else if (cmd_accept || clear) begin
      pair_r <= i_cmd.op == RNG_SECRET && i_cmd.pair;
      group_r <= '0;
      group_word_r <= '0;
    end else if (seed_take && !seed_keep) begin
      group_r <= group_r + 1'b1;
      group_word_r <= '0;
    end else if (seed_take) begin
      group_word_r <= group_word_r + 1'b1;
    end
  end

  for (genvar s = 0; s < SHARES; s++) begin : g_seed_share
    logic share_take;

    assign share_take = seed_take && seed_keep && group_r == 2'(s);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        seed_r[s] <= '0;
        seed_second_r[s] <= '0;
      end else if (seed_clear) begin
        seed_r[s] <= '0;
        seed_second_r[s] <= '0;
      end else if (share_take && !group_word_r[3]) begin
        seed_r[s][ES_W*group_word_r[2:0]+:ES_W] <= i_es_data;
      end else if (share_take) begin
        seed_second_r[s][ES_W*group_word_r[2:0]+:ES_W] <= i_es_data;
      end
    end
  end

  assign o_seed = seed_r;
  assign o_seed_second = seed_second_r;

  // SEEDED STATE
  // After a reset, an entropy error, a clear or a reseed that did not complete, the
  // instances hold no usable state (zero after a reset, the last job's state otherwise).
  // A draw is then refused, so no consumer register or residue takes that keystream.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seeded_r <= 1'b0;
    end else if ((cmd_accept && i_cmd.op == RNG_RESEED) || clear || es_error) begin
      seeded_r <= 1'b0;
    end else if (reseed_done) begin
      seeded_r <= 1'b1;
    end
  end

  // ALLOCATION
  // Consumers take consecutive keystream bits in a fixed order, the masked Keccak first, so
  // each instance only advances by the blocks that the enabled consumers cover.
  logic draw_request;
  logic draw_open;
  logic draw_refused;
  logic draw;
  logic residue_draw;
  logic chunk_draw;
  logic cbd_draw;
  logic cbd_tail_r;  // second chunk cycle of a CBD draw
  logic cbd_fill;
  logic cbd_chunk_draw;
  offset_t width_mkeccak;
  offset_t width_pams;
  offset_t width_decode;
  offset_t width_cbd;
  offset_t width_keyslot;
  offset_t width_chunks;
  offset_t width_cbd_chunks;
  offset_t offset_pams;
  offset_t offset_decode;
  offset_t offset_cbd;
  offset_t offset_keyslot;
  offset_t offset_chunks;
  offset_t offset_cbd_chunks;
  offset_t total;
  rng_load_t consumer_load;
  logic [DRAW_FLAGS-1:0] draw_flags;
  logic [BLOCK_COUNT_W-1:0] blocks_a;
  logic [BLOCK_COUNT_W-1:0] blocks_b;

  assign draw_request = i_alloc != '0;
  assign draw_open = idle && seeded_r;
  assign draw_refused = draw_request && !draw_open;
  assign draw = draw_open && draw_request;
  assign residue_draw = draw_open && (i_alloc.residues != 2'd0);
  assign chunk_draw = residue_draw || fill;

  // A CBD draw takes chunks in its own cycle and the next, so 24 chunks feed every 18 residues.
  assign cbd_draw = draw_open && i_alloc.cbd_residues;
  assign cbd_fill = fill && (cycle_r < 6'(CBD_FILL_CYCLES));
  assign cbd_chunk_draw = cbd_draw || (idle && cbd_tail_r) || cbd_fill;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cbd_tail_r <= 1'b0;
    end else begin
      cbd_tail_r <= cbd_draw;
    end
  end

  assign consumer_load = '{
          mkeccak: draw_open && i_alloc.mkeccak,
          pams: draw_open && i_alloc.pams,
          decode: draw_open && i_alloc.decode,
          cbd: draw_open && i_alloc.cbd,
          keyslot: draw_open && i_alloc.keyslot
      };

  assign width_mkeccak = consumer_load.mkeccak ? OFFSET_W'(RAND_W_MKECCAK) : '0;
  assign width_pams = consumer_load.pams ? OFFSET_W'(RAND_W_PAMS) : '0;
  assign width_decode = consumer_load.decode ? OFFSET_W'(RAND_W_DECODE) : '0;
  assign width_cbd = consumer_load.cbd ? OFFSET_W'(RAND_W_CBD) : '0;
  assign width_keyslot = consumer_load.keyslot ? OFFSET_W'(RAND_W_KEYSLOT) : '0;
  assign width_chunks = chunk_draw ? OFFSET_W'(CHUNK_BITS) : '0;
  assign width_cbd_chunks = cbd_chunk_draw ? OFFSET_W'(CBD_CHUNK_BITS) : '0;

  assign offset_pams = width_mkeccak;
  assign offset_decode = offset_pams + width_pams;
  assign offset_cbd = offset_decode + width_decode;
  assign offset_keyslot = offset_cbd + width_cbd;
  assign offset_chunks = offset_keyslot + width_keyslot;
  assign offset_cbd_chunks = offset_chunks + width_chunks;
  assign total = offset_cbd_chunks + width_cbd_chunks;

  // BLOCK COUNTS
  // Every width is a constant, so the block counts of both instances are looked up from the
  // seven draw flags. Computed from total, they put the adder chain and its buffer trees on
  // the path from i_alloc into the Trivium state.
  assign draw_flags = {consumer_load, chunk_draw, cbd_chunk_draw};

  always_comb begin
    if (state_r == ST_WARMUP) begin
      blocks_a = BLOCK_COUNT_W'(BLOCKS_MAX);
      blocks_b = BLOCK_COUNT_W'(BLOCKS_MAX);
    end else begin
      {blocks_b, blocks_a} = BLOCK_TABLE[draw_flags];
    end
  end

  // KEYSTREAM
  logic [STREAM_W-1:0] stream;

  dhk_trivium u_trivium_a (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_load  (load),
      .i_key   (reseed_full[0+:TRIVIUM_KEY_W]),
      .i_iv    (reseed_full[TRIVIUM_KEY_W+:TRIVIUM_KEY_W]),
      .i_blocks(blocks_a),
      .o_stream(stream[0+:TRIVIUM_STREAM_W])
  );

  dhk_trivium u_trivium_b (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_load  (load),
      .i_key   (reseed_full[2*TRIVIUM_KEY_W+:TRIVIUM_KEY_W]),
      .i_iv    (reseed_full[3*TRIVIUM_KEY_W+:TRIVIUM_KEY_W]),
      .i_blocks(blocks_b),
      .o_stream(stream[TRIVIUM_STREAM_W+:TRIVIUM_STREAM_W])
  );

  // CHUNK STEERING
  // Both chunk buses stay in this module, where the top-level testbench forces them.
  logic [CHUNK_BITS-1:0] stream_chunks;
  logic [CBD_CHUNK_BITS-1:0] stream_cbd_chunks;

  assign stream_cbd_chunks = CBD_CHUNK_BITS'(stream >> offset_cbd_chunks);

  // The residue chunks follow every consumer register. Steered from the flags rather than
  // shifted by offset_chunks, they keep the adder chain and its buffer trees off the path
  // from i_alloc into the residue buffer.
  assign stream_chunks = CHUNK_BITS'(steer(stream, consumer_load, '1));

  // CONSUMER REGISTERS
  logic reseed_accept;

  assign reseed_accept = cmd_accept && i_cmd.op == RNG_RESEED;

  dhk_rng_consumer u_consumer (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (clear),
      .i_stream      (stream),
      .i_load        (consumer_load),
      .o_rand_mkeccak(o_rand_mkeccak),
      .o_rand_pams   (o_rand_pams),
      .o_rand_decode (o_rand_decode),
      .o_rand_cbd    (o_rand_cbd),
      .o_rand_keyslot(o_rand_keyslot)
  );

  // RESIDUE SAMPLERS
  logic [1:0] pop;
  logic underflow;
  logic cbd_underflow;

  assign pop = residue_draw ? i_alloc.residues : 2'd0;

  dhk_rng_residue u_residue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_restart   (reseed_accept),
      .i_clear     (clear),
      .i_chunk_draw(chunk_draw),
      .i_chunks    (stream_chunks),
      .i_pop       (pop),
      .o_underflow (underflow),
      .o_res_valid (o_res_valid),
      .o_res       (o_res)
  );

  dhk_rng_cbd u_cbd (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_restart   (reseed_accept),
      .i_clear     (clear),
      .i_chunk_draw(cbd_chunk_draw),
      .i_chunks    (stream_cbd_chunks),
      .i_draw      (cbd_draw),
      .o_underflow (cbd_underflow),
      .o_res_cbd   (o_res_cbd)
  );

  // UNDERFLOW
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      underflow_r <= 1'b0;
    end else begin
      // A draw that runs dry in the cycle that accepts RNG_RESEED belongs to the job before it
      underflow_r <= underflow_nxt || (!reseed_accept && (underflow || cbd_underflow));
    end
  end

  assign o_rng_underflow = underflow_r;

  // FAULT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fault_r <= 1'b0;
    end else begin
      fault_r <= cmd_slip || draw_refused;
    end
  end

  assign o_fault = fault_r;

  // BIT COUNTERS
`ifndef SYNTHESIS
  // Read by the harness: bits loaded into consumer registers and chunks, and bits generated
  // by the two instances after warm-up.
  logic [COUNTER_W-1:0] bits_loaded  /*verilator public_flat_rd*/;
  logic [COUNTER_W-1:0] bits_generated  /*verilator public_flat_rd*/;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bits_loaded <= '0;
      bits_generated <= '0;
    end else if (state_r != ST_WARMUP) begin
      bits_loaded <= bits_loaded + COUNTER_W'(total);
      bits_generated <= bits_generated + COUNTER_W'(BLOCK_ROUNDS) * COUNTER_W'(blocks_a + blocks_b);
    end
  end
`endif

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int unsigned CLAIMS = 7;
  logic [STREAM_W-1:0] claim[CLAIMS];
  logic [STREAM_W-1:0] generated;

  function automatic logic [STREAM_W-1:0] span(offset_t offset, offset_t width);
    return ((STREAM_W'(1) << width) - 1'b1) << offset;
  endfunction

  always_comb begin
    claim[0] = span('0, width_mkeccak);
    claim[1] = span(offset_pams, width_pams);
    claim[2] = span(offset_decode, width_decode);
    claim[3] = span(offset_cbd, width_cbd);
    claim[4] = span(offset_keyslot, width_keyslot);
    claim[5] = span(offset_chunks, width_chunks);
    claim[6] = span(offset_cbd_chunks, width_cbd_chunks);
    generated = span('0, OFFSET_W'(BLOCK_ROUNDS) * OFFSET_W'(blocks_a)) |
        (span('0, OFFSET_W'(BLOCK_ROUNDS) * OFFSET_W'(blocks_b)) << TRIVIUM_STREAM_W);
  end

  // block counts from the sum of the widths, and the chunk steering ahead of the bus, which
  // the testbench can force
  logic [BLOCK_COUNT_W-1:0] blocks_a_sum;
  logic [BLOCK_COUNT_W-1:0] blocks_b_sum;
  logic [CHUNK_BITS-1:0] chunks_steered;

  always_comb begin
    chunks_steered = CHUNK_BITS'(steer(stream, consumer_load, '1));
    blocks_a_sum = blocks_for(int'(total));
    blocks_b_sum = blocks_for(int'(total) > TRIVIUM_STREAM_W ? int'(total) - TRIVIUM_STREAM_W : 0);
  end

  function automatic logic claims_disjoint();
    for (int i = 0; i < CLAIMS; i++) begin
      for (int j = i + 1; j < CLAIMS; j++) begin
        if ((claim[i] & claim[j]) != '0) return 1'b0;
      end
      if ((claim[i] & ~generated) != '0) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) total <= OFFSET_W'(RAND_BITS_MAX));
  a_one_consumer_per_bit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      total <= OFFSET_W'(RAND_BITS_MAX) |-> claims_disjoint());
  a_chunk_offset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      chunks_steered == CHUNK_BITS'(stream >> offset_chunks));
  a_block_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r != ST_WARMUP |-> {blocks_b, blocks_a} == {blocks_b_sum, blocks_a_sum});
  // A command or a draw that the unit cannot take is reported on o_fault
  a_fault_on_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_slip || draw_refused |=> o_fault);
  a_fault_only_after_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fault |-> $past(
      cmd_slip || draw_refused
  ));
  a_no_load_unseeded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !seeded_r |-> consumer_load == '0 && pop == 2'd0 && !cbd_draw);
  a_seeded_by_reseed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(seeded_r) |-> $past(reseed_done));
  a_clear_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      clear |-> ##RNG_CLEAR_LATENCY !o_busy && !seeded_r);
  a_still_without_draw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      idle && !draw && !cbd_tail_r && !i_cmd_valid |=> $stable(
      o_rand_mkeccak
  ) && $stable(
      o_rand_pams
  ) && $stable(
      o_rand_decode
  ) && $stable(
      o_rand_cbd
  ) && $stable(
      o_rand_keyslot
  ) && $stable(
      o_res
  ) && $stable(
      o_res_cbd
  ) && $stable(
      stream
  ));
  // CBD draws come at most every second cycle, because each one owns the next chunk cycle.
  a_cbd_draw_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cbd_draw |-> !cbd_tail_r);
  // The clear wins over a load, and RNG_SECRET would take the chunk cycle after a CBD draw
  // while its buffer runs on. RNG_RESEED restarts the buffer, so it may meet a CBD draw.
  a_no_draw_with_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clear |-> i_alloc == '0);
  a_no_cbd_draw_with_secret :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cbd_draw && cmd_accept |-> i_cmd.op != RNG_SECRET);
  a_cbd_without_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cbd_chunk_draw |-> !(idle && (i_alloc.pams || i_alloc.decode || i_alloc.residues != 2'd0)));
  a_group_word_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) group_word_r <= group_end);
  a_es_ready_only_drawing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_es_ready |-> state_r == ST_RESEED || state_r == ST_SECRET);
  a_abort_ends_draw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      draw_abort |=> idle && o_done
      && !o_seed_valid && o_seed == '0 && o_seed_second == '0 && reseed_r == '0);
  // RNG_CLEAR clears o_es_failure, also after an error in its own cycle
  a_es_error_ends_draw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      es_error && !clear |=> !o_es_ready && o_es_failure && o_done);
`endif

endmodule
