// Command decode and schedule of the polynomial unit, shared by the three engines.
module dhk_poly_ctrl
  import dhk_pkg::*;
  import dhk_poly_pkg::*;
  import dhk_poly_twiddle_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_cmd_valid,
    input  poly_cmd_t    i_cmd,
    output logic         o_fault,
    output poly_stream_e o_stream,
    output poly_stream_e o_load_stream,
    output logic         o_addend,
    output logic         o_busy,
    output poly_ctl_t    o_ctl,
    output logic         o_unmask_en,
    output logic         o_out_valid,
    output logic         o_pub_valid
);

  localparam int unsigned TRANSFORM_READS = 448;  // 7 layers of 64 reads
  localparam int unsigned TAG_DEPTH = 10;  // read to write of a transform word

  // COMMAND AND CYCLE COUNT
  // Every engine control is worked out one cycle ahead from the next state and registered,
  // so the 24 macros and the datapath selects of the three engines are driven from flops.
  poly_cmd_t cmd_r;
  poly_cmd_t cmd_nxt;
  logic busy_r;
  logic busy_nxt;
  cycle_t cycle_r;  // n cycles after i_cmd_valid
  cycle_t cycle_nxt;
  logic clear;
  logic accept;

  // POLY_CLEAR is taken in any state and ends a load on the other channel as well.
  assign clear  = i_cmd_valid && i_cmd.op == POLY_CLEAR;
  assign accept = i_cmd_valid && i_cmd.op != POLY_LOAD && (!busy_r || clear);

  always_comb begin
    cmd_nxt   = cmd_r;
    busy_nxt  = busy_r;
    cycle_nxt = cycle_r;
    if (accept) begin
      cmd_nxt   = i_cmd;
      busy_nxt  = 1'b1;
      cycle_nxt = cycle_t'(1);
    end else if (busy_r && cycle_r == op_latency(cmd_r.op, cmd_r.stream) - cycle_t'(1)) begin
      cmd_nxt   = '0;
      busy_nxt  = 1'b0;
      cycle_nxt = '0;
    end else if (busy_r) begin
      cycle_nxt = cycle_r + cycle_t'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_r   <= '0;
      busy_r  <= 1'b0;
      cycle_r <= '0;
    end else begin
      cmd_r   <= cmd_nxt;
      busy_r  <= busy_nxt;
      cycle_r <= cycle_nxt;
    end
  end

  // LOAD CHANNEL
  // POLY_LOAD runs on its own counter and write path, so it can overlap a command of the
  // other kind that leaves its slot alone.
  poly_cmd_t load_cmd_r;
  poly_cmd_t load_cmd_nxt;
  logic load_busy_r;
  logic load_busy_nxt;
  cycle_t load_cycle_r;
  cycle_t load_cycle_nxt;
  logic load_accept;

  assign load_accept = i_cmd_valid && i_cmd.op == POLY_LOAD && !load_busy_r;

  always_comb begin
    load_cmd_nxt   = load_cmd_r;
    load_busy_nxt  = load_busy_r;
    load_cycle_nxt = load_cycle_r;
    if (clear) begin
      load_cmd_nxt   = '0;
      load_busy_nxt  = 1'b0;
      load_cycle_nxt = '0;
    end else if (load_accept) begin
      load_cmd_nxt   = i_cmd;
      load_busy_nxt  = 1'b1;
      load_cycle_nxt = cycle_t'(1);
    end else if (load_busy_r && load_cycle_r == op_latency(
            POLY_LOAD, load_cmd_r.stream
        ) - cycle_t'(1)) begin
      load_cmd_nxt   = '0;
      load_busy_nxt  = 1'b0;
      load_cycle_nxt = '0;
    end else if (load_busy_r) begin
      load_cycle_nxt = load_cycle_r + cycle_t'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_cmd_r   <= '0;
      load_busy_r  <= 1'b0;
      load_cycle_r <= '0;
    end else begin
      load_cmd_r   <= load_cmd_nxt;
      load_busy_r  <= load_busy_nxt;
      load_cycle_r <= load_cycle_nxt;
    end
  end

  function automatic logic in_window(cycle_t n, cycle_t first, cycle_t last);
    in_window = n >= first && n <= last;
  endfunction

  // Operation of the next cycle
  logic op_transform;
  logic op_mul;
  logic op_load;
  logic op_load_half;
  logic op_store;
  logic op_lanes;
  logic op_clear;

  assign op_transform = busy_nxt && (cmd_nxt.op == POLY_NTT || cmd_nxt.op == POLY_INTT);
  assign op_mul = busy_nxt && cmd_nxt.op == POLY_MUL;
  assign op_load = load_busy_nxt && !stream_is_half(load_cmd_nxt.stream);
  assign op_load_half = load_busy_nxt && stream_is_half(load_cmd_nxt.stream);
  assign op_store = busy_nxt && cmd_nxt.op == POLY_STORE;
  assign op_lanes = busy_nxt && (cmd_nxt.op == POLY_ADD || cmd_nxt.op == POLY_SUB
      || cmd_nxt.op == POLY_NEG);
  assign op_clear = busy_nxt && cmd_nxt.op == POLY_CLEAR;

  // TRANSFORM READ ORDER
  // Every word is written back to its own address exactly TAG_DEPTH cycles after its
  // read, and layers follow each other without a gap. A word is read by the next layer
  // at most 31 positions earlier than it was read by this one, which stays clear of the
  // 54 positions that would make a read meet the write of the same word.
  typedef struct packed {
    logic       valid;
    logic       high;        // second word of a pair
    logic       in_word;     // distance 2
    logic       last;        // last inverse layer, scaled by 128^-1
    word_addr_t addr;
    logic [6:0] zeta_index;
  } tag_t;

  logic [8:0] read_index;  // transforms read in cycles 1 to 448
  logic [2:0] layer;
  logic [5:0] position;
  logic [4:0] pair;
  logic [2:0] distance_log;  // log2 of the word distance
  logic [4:0] block;
  tag_t tag_nxt;
  tag_t [TAG_DEPTH:0] tag_r;  // tag_r[k] belongs to the read issued k cycles ago

  assign read_index = 9'(cycle_nxt - cycle_t'(1));
  assign layer = read_index[8:6];
  assign position = read_index[5:0];
  assign pair = position[5:1];

  always_comb begin
    tag_nxt = '0;
    tag_nxt.valid = op_transform && cycle_nxt <= cycle_t'(TRANSFORM_READS);

    if (cmd_nxt.op == POLY_NTT) begin
      tag_nxt.in_word = layer == 3'd6;
      distance_log = 3'd5 - layer;
    end else begin
      tag_nxt.in_word = layer == 3'd0;
      tag_nxt.last = layer == 3'd6;
      distance_log = layer - 3'd1;
    end

    unique case (distance_log)
      3'd0: begin
        block = pair;
        tag_nxt.addr = {pair, position[0]};
      end
      3'd1: begin
        block = {1'b0, pair[4:1]};
        tag_nxt.addr = {pair[4:1], position[0], pair[0]};
      end
      3'd2: begin
        block = {2'b0, pair[4:2]};
        tag_nxt.addr = {pair[4:2], position[0], pair[1:0]};
      end
      3'd3: begin
        block = {3'b0, pair[4:3]};
        tag_nxt.addr = {pair[4:3], position[0], pair[2:0]};
      end
      3'd4: begin
        block = {4'b0, pair[4]};
        tag_nxt.addr = {pair[4], position[0], pair[3:0]};
      end
      default: begin
        block = '0;
        tag_nxt.addr = {position[0], pair};
      end
    endcase

    if (tag_nxt.in_word) begin
      tag_nxt.addr = position;
    end else begin
      tag_nxt.high = position[0];
    end

    // NTT uses zeta 2^layer + block, the inverse counts down from 127.
    if (cmd_nxt.op == POLY_NTT) begin
      tag_nxt.zeta_index = tag_nxt.in_word ? {1'b1, position} : (7'd1 << layer) + {2'b0, block};
    end else begin
      tag_nxt.zeta_index = tag_nxt.in_word ? 7'd127 - {1'b0, position}
          : (7'd64 >> (layer - 3'd1)) - 7'd1 - {2'b0, block};
    end

    if (!tag_nxt.valid) begin
      tag_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      tag_r <= '0;
    end else begin
      tag_r <= {tag_r[TAG_DEPTH-1:0], tag_nxt};
    end
  end

  // READ CHANNELS
  typedef struct packed {
    logic       a_en;
    slot_idx_t  a_slot;
    word_addr_t a_addr;
    logic       b_en;
    slot_idx_t  b_slot;
    word_addr_t b_addr;
  } channels_t;

  channels_t read_nxt;
  channels_t read_r;

  // Word addresses and lane phases a fixed number of cycles into the command
  word_addr_t word_from_1;
  word_addr_t word_from_2;
  word_addr_t word_every_4_from_1;
  word_addr_t word_every_4_from_12;
  word_addr_t word_every_4_from_19;
  word_addr_t word_from_4;
  logic [1:0] phase_from_4;
  logic [1:0] phase_from_8;
  logic [1:0] load_phase_from_8;
  word_addr_t load_word_every_4_from_12;
  logic [6:0] gamma_index;

  assign word_from_1 = word_addr_t'(cycle_nxt - cycle_t'(1));
  assign word_from_2 = word_addr_t'(cycle_nxt - cycle_t'(2));
  assign word_every_4_from_1 = word_addr_t'((cycle_nxt - cycle_t'(1)) >> 2);
  assign word_every_4_from_12 = word_addr_t'((cycle_nxt - cycle_t'(12)) >> 2);
  assign word_every_4_from_19 = word_addr_t'((cycle_nxt - cycle_t'(19)) >> 2);
  assign word_from_4 = word_addr_t'(cycle_nxt - cycle_t'(4));
  assign phase_from_4 = 2'(cycle_nxt - cycle_t'(4));
  assign phase_from_8 = 2'(cycle_nxt - cycle_t'(8));
  assign load_phase_from_8 = 2'(load_cycle_nxt - cycle_t'(8));
  assign load_word_every_4_from_12 = word_addr_t'((load_cycle_nxt - cycle_t'(12)) >> 2);
  assign gamma_index = 7'((cycle_nxt - cycle_t'(4)) >> 1);

  // Half-rate load position: the cycle of the command with the split pause taken out
  localparam int unsigned SPLIT_START = STREAM_IN_START + 2 * SPLIT_INDEX;
  cycle_t half_cycle;
  logic half_paused;
  word_addr_t word_every_8_from_15;

  always_comb begin
    half_cycle  = load_cycle_nxt;
    half_paused = 1'b0;
    if (load_cmd_nxt.stream == STREAM_CBD_SPLIT && load_cycle_nxt >= cycle_t'(SPLIT_START)) begin
      half_paused = load_cycle_nxt < cycle_t'(SPLIT_START + SPLIT_PAUSE);
      half_cycle  = load_cycle_nxt - cycle_t'(SPLIT_PAUSE);
    end
  end

  assign word_every_8_from_15 = word_addr_t'((half_cycle - cycle_t'(15)) >> 3);

  always_comb begin
    read_nxt = '0;
    read_nxt.a_slot = cmd_nxt.src_a;
    read_nxt.b_slot = cmd_nxt.src_b;

    if (op_transform) begin
      read_nxt.a_en   = tag_nxt.valid;
      read_nxt.a_slot = cmd_nxt.dst;
      read_nxt.a_addr = tag_nxt.addr;
    end

    if (op_mul) begin
      read_nxt.b_en = in_window(cycle_nxt, 1, 253) && cycle_nxt[1:0] == 2'd1;
      read_nxt.b_addr = word_every_4_from_1;
      read_nxt.a_en = cmd_nxt.accumulate && in_window(cycle_nxt, 12, 264) && cycle_nxt[1:0] == 2'd0;
      read_nxt.a_slot = cmd_nxt.dst;
      read_nxt.a_addr = word_every_4_from_12;
    end

    if (op_store) begin
      read_nxt.a_en   = in_window(cycle_nxt, 1, 253) && cycle_nxt[1:0] == 2'd1;
      read_nxt.a_addr = word_every_4_from_1;
    end

    if (op_lanes) begin
      read_nxt.a_en   = in_window(cycle_nxt, 1, 64);
      read_nxt.a_addr = word_from_1;
      read_nxt.b_en   = cmd_nxt.op != POLY_NEG && in_window(cycle_nxt, 1, 64);
      read_nxt.b_addr = word_from_1;
    end

    if (!read_nxt.a_en) begin
      read_nxt.a_slot = '0;
      read_nxt.a_addr = '0;
    end
    if (!read_nxt.b_en) begin
      read_nxt.b_slot = '0;
      read_nxt.b_addr = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r <= '0;
    end else begin
      read_r <= read_nxt;
    end
  end

  // ENGINE CONTROLS
  // In this block tag_r[k - 1] is the tag of the read issued k cycles before the next cycle.
  poly_ctl_t ctl_nxt;
  poly_ctl_t ctl_r;

  always_comb begin
    ctl_nxt = '0;

    for (int s = 0; s < SLOTS; s++) begin
      if (read_nxt.a_en && read_nxt.a_slot == slot_idx_t'(s)) begin
        ctl_nxt.rd_en[s]   = 1'b1;
        ctl_nxt.rd_addr[s] = read_nxt.a_addr;
      end else if (read_nxt.b_en && read_nxt.b_slot == slot_idx_t'(s)) begin
        ctl_nxt.rd_en[s]   = 1'b1;
        ctl_nxt.rd_addr[s] = read_nxt.b_addr;
      end
    end

    ctl_nxt.rdata_a_valid = read_r.a_en;
    ctl_nxt.rdata_a_slot = read_r.a_slot;
    ctl_nxt.rdata_b_valid = read_r.b_en;
    ctl_nxt.rdata_b_slot = read_r.b_slot;
    ctl_nxt.clear = busy_nxt && cycle_nxt == op_latency(cmd_nxt.op, cmd_nxt.stream) - cycle_t'(1);

    // Transforms follow their read tags.
    if (op_transform) begin
      ctl_nxt.bf_gs = cmd_nxt.op == POLY_INTT;
      ctl_nxt.bf_ct = cmd_nxt.op == POLY_NTT;
      if (tag_r[2].valid) begin
        ctl_nxt.zeta = tag_r[2].last ? ZETA_1_SCALED : ZETAS[tag_r[2].zeta_index];
        ctl_nxt.scale = tag_r[2].last ? INTT_SCALE : coef_t'(1);
        ctl_nxt.bf_select = tag_r[2].in_word ? BF_NTT_WORD
            : tag_r[2].high ? BF_NTT_HIGH : BF_NTT_LOW;
      end
      ctl_nxt.hold_a_load  = tag_r[1].valid && (tag_r[1].in_word || !tag_r[1].high);
      ctl_nxt.hold_b_load  = tag_r[1].valid && !tag_r[1].in_word && tag_r[1].high;
      ctl_nxt.out_low_load = tag_r[7].valid && (tag_r[7].in_word || !tag_r[7].high);
      if (tag_r[8].valid) begin
        ctl_nxt.wr_select = tag_r[8].in_word ? WR_NTT_WORD : tag_r[8].high ? WR_NTT_B : WR_NTT_A;
      end
      ctl_nxt.wr_en[cmd_nxt.dst] = tag_r[TAG_DEPTH-1].valid;
      ctl_nxt.wr_addr = tag_r[TAG_DEPTH-1].addr;
    end

    // Product, stream coefficient k in the engines at cycle 8 + k
    if (op_mul) begin
      ctl_nxt.operand_load = in_window(cycle_nxt, 3, 255) && cycle_nxt[1:0] == 2'd3;
      if (in_window(cycle_nxt, 4, 258) && !cycle_nxt[0]) begin
        ctl_nxt.gamma = GAMMAS[gamma_index];
        ctl_nxt.gamma_select = cycle_nxt[1] ? GAMMA_LANE_3 : GAMMA_LANE_1;
      end
      ctl_nxt.operand_late_load = in_window(cycle_nxt, 7, 259) && cycle_nxt[1:0] == 2'd3;
      ctl_nxt.stream_take =
          in_window(cycle_nxt, cycle_t'(STREAM_IN_START), cycle_t'(STREAM_IN_START + N - 1));
      if (in_window(cycle_nxt, 8, 263)) begin
        ctl_nxt.bf_select = phase_from_8[0] ? BF_MUL_ODD : BF_MUL_EVEN;
        ctl_nxt.mul_high  = phase_from_8[1];
      end
      ctl_nxt.prod_even_load = in_window(cycle_nxt, 13, 267) && cycle_nxt[0];
      ctl_nxt.pair_valid = in_window(cycle_nxt, 14, 268) && !cycle_nxt[0];
      ctl_nxt.acc_load = cmd_nxt.accumulate && in_window(cycle_nxt, 14, 266) &&
          cycle_nxt[1:0] == 2'd2;
      ctl_nxt.result_valid = in_window(cycle_nxt, 15, 269) && cycle_nxt[0];
      ctl_nxt.result_high = ctl_nxt.result_valid && cycle_nxt[1:0] == 2'd1;
      ctl_nxt.result_low_load = in_window(cycle_nxt, 16, 268) && cycle_nxt[1:0] == 2'd0;
      if (in_window(cycle_nxt, 18, 270) && cycle_nxt[1:0] == 2'd2) begin
        ctl_nxt.wr_select = WR_MUL;
      end
      ctl_nxt.wr_en[cmd_nxt.dst] = in_window(cycle_nxt, 19, 271) && cycle_nxt[1:0] == 2'd3;
      ctl_nxt.wr_addr = word_every_4_from_19;
    end

    // Load, stream coefficient k in the engines at cycle 8 + k
    if (op_load) begin
      ctl_nxt.load_take =
          in_window(load_cycle_nxt, cycle_t'(STREAM_IN_START), cycle_t'(STREAM_IN_START + N - 1));
      for (int j = 0; j < LANES - 1; j++) begin
        ctl_nxt.load_gather[j] = in_window(load_cycle_nxt, 8, 263) && load_phase_from_8 == 2'(j);
      end
      ctl_nxt.load_word = in_window(load_cycle_nxt, 11, 263) && load_cycle_nxt[1:0] == 2'd3;
      ctl_nxt.load_wr_en[load_cmd_nxt.dst] = in_window(load_cycle_nxt, 12, 264) &&
          load_cycle_nxt[1:0] == 2'd0;
      ctl_nxt.load_wr_addr = load_word_every_4_from_12;
    end

    // Half-rate load, stream coefficient k in the engines at cycle 8 + 2k
    if (op_load_half && !half_paused) begin
      ctl_nxt.load_take = in_window(half_cycle, cycle_t'(STREAM_IN_START),
                                    cycle_t'(STREAM_IN_START + 2 * N - 2)) && half_cycle[0];
      for (int j = 0; j < LANES - 1; j++) begin
        ctl_nxt.load_gather[j] = in_window(half_cycle, 8, 518) && !half_cycle[0] &&
            half_cycle[2:1] == 2'(j);
      end
      ctl_nxt.load_word = in_window(half_cycle, 14, 518) && half_cycle[2:0] == 3'd6;
      ctl_nxt.load_wr_en[load_cmd_nxt.dst] = in_window(half_cycle, 15, 519) &&
          half_cycle[2:0] == 3'd7;
      ctl_nxt.load_wr_addr = word_every_8_from_15;
    end
    // The end of POLY_CLEAR also empties the gather registers of a load it cut short.
    ctl_nxt.load_clear = load_busy_nxt && load_cycle_nxt ==
        op_latency(POLY_LOAD, load_cmd_nxt.stream) - cycle_t'(1) || op_clear && ctl_nxt.clear;

    // Store, coefficient k leaves the engines at cycle 5 + k
    if (op_store) begin
      ctl_nxt.hold_a_load = in_window(cycle_nxt, 3, 255) && cycle_nxt[1:0] == 2'd3;
      ctl_nxt.scatter_valid =
          in_window(cycle_nxt, cycle_t'(STREAM_OUT_START - 1), cycle_t'(STREAM_OUT_START + N - 2));
      ctl_nxt.scatter_lane = phase_from_4;
    end

    // Lane arithmetic, word w written at cycle 4 + w
    if (op_lanes) begin
      if (in_window(cycle_nxt, 3, 66)) begin
        ctl_nxt.lanes_op = cmd_nxt.op == POLY_ADD ? LANES_ADD
            : cmd_nxt.op == POLY_SUB ? LANES_SUB : LANES_NEG;
        ctl_nxt.wr_select = WR_LANES;
      end
      ctl_nxt.wr_en[cmd_nxt.dst] = in_window(cycle_nxt, 4, 67);
      ctl_nxt.wr_addr = word_from_4;
    end

    // The write data register is loaded one cycle ahead of its write. In cycle 1 it still holds
    // the select of a command that the clear cut short, so the zero writes start in cycle 2.
    if (op_clear) begin
      ctl_nxt.wr_en   = {SLOTS{in_window(cycle_nxt, 2, 65)}};
      ctl_nxt.wr_addr = word_from_2;
    end

    if (ctl_nxt.wr_en == '0) begin
      ctl_nxt.wr_addr = '0;
    end
    if (ctl_nxt.load_wr_en == '0) begin
      ctl_nxt.load_wr_addr = '0;
    end
    if (ctl_nxt.scatter_valid == 1'b0) begin
      ctl_nxt.scatter_lane = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctl_r <= '0;
    end else begin
      ctl_r <= ctl_nxt;
    end
  end

  assign o_ctl = ctl_r;

  // OUTPUT STREAM FLAGS
  // The public flag follows the enable of the unmask point, so a coefficient it opened in the
  // cycle of POLY_CLEAR still leaves with its flag.
  logic out_valid_r;
  logic unmask_en_r;
  logic pub_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      unmask_en_r <= 1'b0;
      pub_valid_r <= 1'b0;
    end else begin
      out_valid_r <= ctl_r.scatter_valid;
      unmask_en_r <= o_unmask_en;
      pub_valid_r <= unmask_en_r;
    end
  end

  // DROPPED COMMANDS
  logic fault_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fault_r <= 1'b0;
    end else begin
      fault_r <= i_cmd_valid && !accept && !load_accept;
    end
  end

  assign o_fault = fault_r;

  assign o_stream = cmd_r.stream;
  assign o_load_stream = load_cmd_r.stream;
  assign o_addend = load_cmd_r.addend;
  assign o_busy = busy_r || load_busy_r;
  assign o_unmask_en = ctl_r.scatter_valid && cmd_r.unmask;
  assign o_out_valid = out_valid_r;
  assign o_pub_valid = pub_valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (PUB_OUT_START == STREAM_OUT_START + 1)
    else $error("the unmask point adds one cycle to the slot stream");
  end

  // Slots a command reads or writes, for the overlap rule with the load channel
  function automatic logic [SLOTS-1:0] slots_used(poly_op_e op, slot_idx_t dst, slot_idx_t src_a,
                                                  slot_idx_t src_b);
    slots_used = '0;
    unique case (op)
      POLY_NTT, POLY_INTT, POLY_LOAD: slots_used[dst] = 1'b1;
      POLY_MUL: begin
        slots_used[dst]   = 1'b1;
        slots_used[src_b] = 1'b1;
      end
      POLY_ADD, POLY_SUB: begin
        slots_used[dst]   = 1'b1;
        slots_used[src_a] = 1'b1;
        slots_used[src_b] = 1'b1;
      end
      POLY_NEG: begin
        slots_used[dst]   = 1'b1;
        slots_used[src_a] = 1'b1;
      end
      POLY_STORE: slots_used[src_a] = 1'b1;
      default: slots_used = '1;
    endcase
  endfunction

  a_fault_after_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fault |-> $past(
      i_cmd_valid && !accept && !load_accept
  ));
  a_clear_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      clear |=> busy_r && cmd_r.op == POLY_CLEAR && cycle_r == cycle_t'(1) && !load_busy_r
      && tag_r == '0);
  a_load_slot_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r && load_busy_r |-> (slots_used(
      cmd_r.op, cmd_r.dst, cmd_r.src_a, cmd_r.src_b
  ) & slots_used(
      POLY_LOAD, load_cmd_r.dst, load_cmd_r.dst, load_cmd_r.dst
  )) == '0);
  a_load_write_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (ctl_r.wr_en & ctl_r.load_wr_en) == '0);
  a_lanes_sources_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && (i_cmd.op == POLY_ADD || i_cmd.op == POLY_SUB) |-> i_cmd.src_a != i_cmd.src_b);
  a_addend_only_on_public_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (accept || load_accept) && i_cmd.addend |-> i_cmd.op == POLY_LOAD && !stream_is_shared(
      i_cmd.stream
  ));
  a_unmask_only_on_store :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (accept || load_accept) && i_cmd.unmask |-> i_cmd.op == POLY_STORE);
  a_known_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> i_cmd.op <= POLY_CLEAR);
  a_known_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && i_cmd.op == POLY_MUL |-> i_cmd.stream <= STREAM_KEYSLOT);
  a_known_load_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_accept |-> i_cmd.stream <= STREAM_CBD_SPLIT);
  a_read_channels_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(read_nxt.a_en && read_nxt.b_en && read_nxt.a_slot == read_nxt.b_slot));
  a_unmask_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_unmask_en |-> busy_r && cmd_r.op == POLY_STORE && cmd_r.unmask);
  a_idle_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !busy_r && !load_busy_r |-> ctl_r == '0 && read_r == '0 && tag_r == '0);
  a_load_idle_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !load_busy_r |-> !ctl_r.load_take && ctl_r.load_gather == '0 && !ctl_r.load_word
      && ctl_r.load_wr_en == '0 && (!ctl_r.load_clear || busy_r && cmd_r.op == POLY_CLEAR));
`endif

endmodule
