// Commands and timing of the re-encryption comparison unit.
package dhk_pams_pkg;

  import dhk_pkg::*;
  import dhk_lane_pkg::*;

  typedef enum logic [1:0] {
    PAMS_OP_BEGIN  = 2'd0,  // restart the match flag and set d
    PAMS_OP_WIDTH  = 2'd1,  // set d for the coefficients that follow
    PAMS_OP_SELECT = 2'd2,  // fold the flag and select K' or K-bar
    PAMS_OP_CLEAR  = 2'd3   // zero the key register and the match bit
  } pams_op_e;

  typedef struct packed {
    pams_op_e op;
    width_t   d;
  } pams_cmd_t;

  localparam int unsigned KEY_W = $bits(key_t);
  localparam int unsigned SELECT_CHUNKS = (KEY_W + LANE_GADGETS - 1) / LANE_GADGETS;  // 7

  // Cycles from a SELECT command to o_key_valid
  localparam int unsigned FOLD_AT = LANE_LATENCY;
  localparam int unsigned MATCH_AT = FOLD_AT + 1 + GADGET_LATENCY;
  localparam int unsigned CHUNK_AT = MATCH_AT + 1;
  localparam int unsigned WRITE_AT = CHUNK_AT + GADGET_LATENCY;
  localparam int unsigned PAMS_SELECT_LATENCY = WRITE_AT + SELECT_CHUNKS;  // 47

  // A lane result reaches the match flag GADGET_LATENCY cycles after o_valid of the lane.
  localparam int PAMS_MATCH_LATENCY = GADGET_LATENCY;
  localparam int PAMS_CLEAR_LATENCY = 1;  // registers zero in the cycle after the command

endpackage
