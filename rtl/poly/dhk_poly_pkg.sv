// Commands, controls and timing of the polynomial unit.
package dhk_poly_pkg;

  import dhk_pkg::*;

  // BANK
  localparam int unsigned SLOTS = 8;
  localparam int unsigned LANES = 4;  // coefficients a bank word
  localparam int unsigned WORD_W = 64;
  localparam int unsigned WORDS = N / LANES;
  localparam int unsigned WORD_ADDR_W = $clog2(WORDS);

  typedef logic [$clog2(SLOTS)-1:0] slot_idx_t;
  typedef logic [WORD_ADDR_W-1:0] word_addr_t;
  localparam int unsigned LANE_PITCH = WORD_W / LANES;  // 12 bits used of 16

  typedef coef_t [LANES-1:0] word_t;  // lane j holds coefficient 4w + j
  typedef logic [WORD_W-1:0] bank_word_t;

  function automatic bank_word_t pack_word(word_t word);
    pack_word = '0;
    for (int j = 0; j < LANES; j++) begin
      pack_word[j*LANE_PITCH+:COEF_W] = word[j];
    end
  endfunction

  function automatic word_t unpack_word(bank_word_t bank_word);
    for (int j = 0; j < LANES; j++) begin
      unpack_word[j] = bank_word[j*LANE_PITCH+:COEF_W];
    end
  endfunction

`ifndef SYNTHESIS
  function automatic logic pad_clear(bank_word_t bank_word);
    pad_clear = 1'b1;
    for (int j = 0; j < LANES; j++) begin
      if (bank_word[j*LANE_PITCH+COEF_W+:LANE_PITCH-COEF_W] != '0) pad_clear = 1'b0;
    end
  endfunction
`endif

  // COMMANDS
  typedef enum logic [3:0] {
    POLY_NTT   = 4'd0,
    POLY_INTT  = 4'd1,
    POLY_MUL   = 4'd2,
    POLY_ADD   = 4'd3,
    POLY_SUB   = 4'd4,
    POLY_NEG   = 4'd5,
    POLY_LOAD  = 4'd6,
    POLY_STORE = 4'd7,
    POLY_CLEAR = 4'd8
  } poly_op_e;

  typedef enum logic [2:0] {
    STREAM_DMA         = 3'd0,  // public
    STREAM_XOF         = 3'd1,  // public
    STREAM_KEYSLOT_PUB = 3'd2,  // public
    STREAM_CBD         = 3'd3,  // shared
    STREAM_KEYSLOT     = 3'd4,  // shared
    STREAM_CBD_HALF    = 3'd5,  // shared, POLY_LOAD only, one coefficient every second cycle
    STREAM_CBD_SPLIT   = 3'd6   // shared, POLY_LOAD only, half rate with the eta 3 pause
  } poly_stream_e;

  typedef struct packed {
    poly_op_e     op;
    slot_idx_t    dst;
    slot_idx_t    src_a;
    slot_idx_t    src_b;
    logic         accumulate;  // POLY_MUL adds the product to dst
    poly_stream_e stream;
    logic         addend;      // POLY_LOAD of a public stream into share 0 only
    logic         unmask;      // POLY_STORE through the unmask point
  } poly_cmd_t;

  function automatic logic stream_is_shared(poly_stream_e stream);
    stream_is_shared = stream == STREAM_CBD || stream == STREAM_KEYSLOT
        || stream == STREAM_CBD_HALF || stream == STREAM_CBD_SPLIT;
  endfunction

  function automatic logic stream_is_half(poly_stream_e stream);
    stream_is_half = stream == STREAM_CBD_HALF || stream == STREAM_CBD_SPLIT;
  endfunction

  // TIMING, in cycles after the i_cmd_valid cycle
  localparam int unsigned STREAM_IN_START = 7;  // coefficient k of a load or product stream at 7 + k
  localparam int unsigned STREAM_OUT_START = 5;  // o_out coefficient k at 5 + k
  localparam int unsigned PUB_OUT_START = 6;  // o_pub coefficient k at 6 + k

  // Half-rate loads take coefficient k at 7 + 2k. The split form waits SPLIT_PAUSE cycles
  // before coefficient SPLIT_INDEX, which is where the eta 3 CBD stream stalls while the
  // second PRF block is permuted (lane_gap 19).
  localparam int unsigned SPLIT_INDEX = 181;
  localparam int unsigned SPLIT_PAUSE = 224;

  localparam int unsigned LATENCY_NTT = 460;
  localparam int unsigned LATENCY_MUL = 273;
  localparam int unsigned LATENCY_LOAD = 266;
  localparam int unsigned LATENCY_LOAD_HALF = 521;
  localparam int unsigned LATENCY_LOAD_SPLIT = 745;
  localparam int unsigned LATENCY_STORE = 263;
  localparam int unsigned LATENCY_LANES = 69;  // add, subtract, negate
  localparam int unsigned LATENCY_CLEAR = 66;

  localparam int unsigned CYCLE_W = 10;
  typedef logic [CYCLE_W-1:0] cycle_t;

  function automatic cycle_t op_latency(poly_op_e op, poly_stream_e stream);
    unique case (op)
      POLY_NTT, POLY_INTT: op_latency = cycle_t'(LATENCY_NTT);
      POLY_MUL: op_latency = cycle_t'(LATENCY_MUL);
      POLY_LOAD:
      op_latency = stream == STREAM_CBD_SPLIT ? cycle_t'(LATENCY_LOAD_SPLIT)
          : stream == STREAM_CBD_HALF ? cycle_t'(LATENCY_LOAD_HALF) : cycle_t'(LATENCY_LOAD);
      POLY_STORE: op_latency = cycle_t'(LATENCY_STORE);
      POLY_ADD, POLY_SUB, POLY_NEG: op_latency = cycle_t'(LATENCY_LANES);
      default: op_latency = cycle_t'(LATENCY_CLEAR);
    endcase
  endfunction

  // ENGINE CONTROLS, public and shared by the three engines
  typedef enum logic [2:0] {
    BF_IDLE,
    BF_NTT_LOW,   // lanes 0 and 1 of a word pair
    BF_NTT_HIGH,  // lanes 2 and 3 of a word pair
    BF_NTT_WORD,  // distance 2, both pairs inside one word
    BF_MUL_EVEN,
    BF_MUL_ODD
  } bf_select_e;

  typedef enum logic [1:0] {
    GAMMA_IDLE,
    GAMMA_LANE_1,
    GAMMA_LANE_3
  } gamma_select_e;

  typedef enum logic [2:0] {
    WR_ZERO,
    WR_NTT_A,
    WR_NTT_B,
    WR_NTT_WORD,
    WR_MUL,
    WR_LANES
  } write_select_e;

  typedef enum logic [1:0] {
    LANES_IDLE,
    LANES_ADD,
    LANES_SUB,
    LANES_NEG
  } lanes_op_e;

  typedef struct packed {
    // bank ports
    logic [SLOTS-1:0] rd_en;
    word_addr_t [SLOTS-1:0] rd_addr;
    logic [SLOTS-1:0] wr_en;
    word_addr_t wr_addr;
    write_select_e wr_select;
    // read words, one cycle after the read
    logic rdata_a_valid;
    slot_idx_t rdata_a_slot;
    logic rdata_b_valid;
    slot_idx_t rdata_b_slot;
    // hold registers
    logic hold_a_load;
    logic hold_b_load;
    logic operand_load;
    logic operand_late_load;
    logic acc_load;
    logic clear;
    // butterflies
    bf_select_e bf_select;
    gamma_select_e gamma_select;
    logic bf_gs;
    logic bf_ct;
    coef_t zeta;
    coef_t scale;
    coef_t gamma;
    logic out_low_load;
    logic mul_high;  // product operands from lanes 2 and 3
    // product sums
    logic prod_even_load;
    logic pair_valid;
    logic result_valid;
    logic result_high;
    logic result_low_load;
    // streams
    logic stream_take;  // product operand
    logic scatter_valid;
    logic [1:0] scatter_lane;
    lanes_op_e lanes_op;
    // load channel, beside the command above
    logic load_take;
    logic [LANES-2:0] load_gather;
    logic load_word;  // four coefficients into the load write register
    logic [SLOTS-1:0] load_wr_en;
    word_addr_t load_wr_addr;
    logic load_clear;
  } poly_ctl_t;

endpackage
