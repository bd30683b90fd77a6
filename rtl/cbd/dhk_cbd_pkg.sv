// Commands, randomness lanes and timing of the masked binomial sampler.
package dhk_cbd_pkg;

  import dhk_pkg::*;

  // RANDOMNESS
  localparam int unsigned CBD_GADGETS = 4;  // HPC2 ANDs a coefficient
  localparam int unsigned CBD_RAND_W = 3 * CBD_GADGETS;
  localparam int unsigned B2A_RES_FIRST = 2;
  localparam int unsigned B2A_RES_SECOND = 4;
  localparam int unsigned B2A_RES = B2A_RES_FIRST + B2A_RES_SECOND;
  localparam int unsigned VALUE_BITS = 3;  // popcount bits converted a coefficient
  localparam int unsigned CBD_RES_LANES = VALUE_BITS * B2A_RES;  // 18

  // TIMING, in cycles from the extraction cycle
  localparam int unsigned MUL_ARITH_LATENCY = MOD_MUL_LATENCY + 2;  // 5
  localparam int unsigned B2A_LATENCY = 2 * (MUL_ARITH_LATENCY + 1);  // 12
  localparam int unsigned OFFSET_B2A = 4;
  localparam int unsigned CBD_LATENCY = 1 + OFFSET_B2A + B2A_LATENCY + 4;  // 21

  // LATENCIES, in cycles
  localparam int CBD_FIRST_EXTRACT = 1;  // extractions in cycles 1, 3, 5 and on after the command
  localparam int CBD_DONE_LATENCY = 23;  // last extraction to o_done
  localparam int CBD_DRAW_TAIL = 10;  // last fresh residues of a coefficient after its extraction
  localparam int CBD_CLEAR_LATENCY = CBD_LATENCY;  // CBD_CLEAR to o_busy low, pipeline flushed

  // BIT BUFFER
  localparam int unsigned BIT_BUFFER_W = 192;
  localparam int unsigned LEVEL_W = 8;
  localparam int unsigned COEF_COUNT_W = 9;
  localparam int unsigned FLUSH_W = $clog2(CBD_CLEAR_LATENCY);

  localparam coef_t HALF_Q = coef_t'((Q + 1) / 2);  // 1665, Decompress_1 of a set bit

  typedef enum logic [1:0] {
    CBD_SAMPLE  = 2'd1,  // 256 coefficients from PRF lanes
    CBD_MESSAGE = 2'd2,  // 256 message bits to shares of bit * 1665
    CBD_CLEAR   = 2'd3   // back to idle from any state, accepted while busy
  } cbd_op_e;

  typedef struct packed {
    cbd_op_e op;
    logic    eta3;  // CBD_SAMPLE: eta 3, else eta 2
  } cbd_cmd_t;

endpackage
