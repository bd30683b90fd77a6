// Commands and schedule constants of the public Keccak unit.
package dhk_xof_pkg;

  import dhk_pkg::*;

  // SPONGE RATES, in lanes
  localparam int unsigned RATE_SHAKE128 = 21;
  localparam int unsigned RATE_SHA3_256 = 17;

  // SAMPLENTT
  localparam int unsigned SAMPLE_BLOCKS = 5;  // 840 bytes whatever rho is
  localparam int unsigned CANDIDATE_W = 12;
  localparam int unsigned CANDIDATES_PER_CYCLE = 4;
  localparam int unsigned PARSE_STEPS = RATE_SHAKE128 * 64 / (CANDIDATES_PER_CYCLE * CANDIDATE_W);
  localparam int unsigned BUFFER_WORDS = N / 4;

  // LATENCIES, in cycles from the command
  localparam int XOF_SAMPLE_LATENCY = 262;  // o_done
  localparam int XOF_DRAIN_LATENCY = 258;
  localparam int XOF_COEF_START = 3;  // o_coef c in 3 + c
  localparam int XOF_PERMUTE_CYCLES = 24;  // absorb to the next absorb, or to o_done of HASH
  localparam int XOF_RHO_AFTER_WORD = 1;  // RHO done after its fourth word
  localparam int XOF_CLEAR_LATENCY = 1;  // o_busy low and no coefficient out after XOF_CLEAR

  typedef enum logic [2:0] {
    XOF_RHO    = 3'd1,  // take rho from the next four words
    XOF_SAMPLE = 3'd2,  // fill one buffer with A-hat[row][column]
    XOF_DRAIN  = 3'd3,  // stream one buffer out
    XOF_HASH   = 3'd4,  // SHA3-256 of ek from the word stream
    XOF_CLEAR  = 3'd5   // back to idle from any state, accepted while busy
  } xof_op_e;

  typedef struct packed {
    xof_op_e    op;
    pset_e      pset;    // HASH: length of ek
    logic [1:0] row;     // SAMPLE: i, the last byte absorbed
    logic [1:0] column;  // SAMPLE: j
    logic       buffer;  // SAMPLE: buffer filled; DRAIN: buffer drained
    logic       drain;   // SAMPLE: drain the other buffer at the same time
  } xof_cmd_t;

  function automatic logic [7:0] ek_words(pset_e pset);
    unique case (pset)
      PSET_512: ek_words = 8'd100;
      PSET_768: ek_words = 8'd148;
      default:  ek_words = 8'd196;
    endcase
  endfunction

  // Lane of the last block that takes the SHA3 domain byte.
  function automatic logic [4:0] ek_pad_lane(pset_e pset);
    unique case (pset)
      PSET_512: ek_pad_lane = 5'd15;
      PSET_768: ek_pad_lane = 5'd12;
      default:  ek_pad_lane = 5'd9;
    endcase
  endfunction

endpackage
