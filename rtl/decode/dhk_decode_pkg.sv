// Commands and timing of the masked message decoder.
package dhk_decode_pkg;

  import dhk_lane_pkg::*;

  typedef enum logic {
    DECODE_OP_START = 1'b0,  // restart the bit count
    DECODE_OP_CLEAR = 1'b1   // zero the message register
  } decode_op_e;

  typedef struct packed {decode_op_e op;} decode_cmd_t;

  localparam int unsigned DECODE_BIT_LATENCY = LANE_LATENCY;  // coefficient to o_bit
  localparam int unsigned DECODE_MSG_LATENCY = LANE_LATENCY + 1;  // last coefficient to o_msg_valid
  localparam int DECODE_CLEAR_LATENCY = 1;  // message register zero in the cycle after the command

endpackage
