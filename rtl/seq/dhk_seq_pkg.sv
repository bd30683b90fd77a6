// Job port, completion port and microcode step format of the sequencer.
package dhk_seq_pkg;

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

  // JOB AND COMPLETION
  // A job is taken with valid and ready, and its completion is one pulse with the status.
  typedef job_t seq_job_t;  // descriptor fields as checked by dhk_host
  typedef struct packed {status_e status;} seq_completion_t;

  // UNITS, in clock-enable order
  typedef enum logic [3:0] {
    UNIT_DMA     = 4'd0,
    UNIT_POLY    = 4'd1,
    UNIT_PAMS    = 4'd2,
    UNIT_DECODE  = 4'd3,
    UNIT_MKECCAK = 4'd4,
    UNIT_XOF     = 4'd5,
    UNIT_RNG     = 4'd6,
    UNIT_CBD     = 4'd7,
    UNIT_KEYSLOT = 4'd8
  } unit_e;

  localparam int unsigned UNITS = 9;
  typedef logic [UNITS-1:0] unit_mask_t;

  // STEP TIMING
  localparam int unsigned DELAY_W = 13;  // cycles from one step to the next
  localparam int unsigned ENABLE_W = 13;  // enabled cycles of one command

  // GLUE TIMING of dhk_top, in cycles from an XOF_RHO command to its o_done
  localparam int TOP_RHO_PAIR_DONE = 8;  // rho paired from KS_READ_RHO, three cycles earlier
  localparam int TOP_RHO_WORDS_DONE = 5;  // rho from the register of G, beside KS_FILL_RHO
  localparam int TOP_RHO_WORDS_LAST = 4;  // last rho word from that register, in cycles 1 to 4
  typedef logic [DELAY_W-1:0] delay_t;
  typedef logic [ENABLE_W-1:0] enable_len_t;

  // A step ends after its delay, or once the unit it waits on reports done.
  typedef enum logic [2:0] {
    WAIT_COUNT   = 3'd0,
    WAIT_DMA     = 3'd1,  // load and output phases only
    WAIT_KEYSLOT = 3'd2,
    WAIT_RNG     = 3'd3,  // reseed from the entropy source
    WAIT_IDLE    = 3'd4   // every unit's enable has fallen
  } wait_e;

  // Public conditions that mask the commands of a step
  typedef enum logic [1:0] {
    COND_ALWAYS = 2'd0,
    COND_TARGET = 2'd1,  // an IMPORT or KEYGEN ended other than OK
    COND_MEMORY = 2'd2   // K goes to memory
  } cond_e;

  typedef enum logic [1:0] {
    PHASE_LOAD    = 2'd0,
    PHASE_COMPUTE = 2'd1,  // ring traffic held, no memory waits
    PHASE_OUTPUT  = 2'd2,
    PHASE_CLEAR   = 2'd3
  } phase_e;

  // COMMAND TEMPLATES
  // Fields that come from the job (addresses, parameter set, slot, policy, tag) are
  // filled in when the step is issued.
  typedef enum logic [1:0] {
    ADDR_IN  = 2'd0,
    ADDR_OUT = 2'd1,
    ADDR_KEY = 2'd2
  } addr_select_e;

  // Consumer of the DMA word and coefficient streams, held until the next DMA command
  typedef enum logic [2:0] {
    DEST_NONE    = 3'd0,
    DEST_POLY    = 3'd1,
    DEST_PAMS    = 3'd2,
    DEST_MKECCAK = 3'd3,
    DEST_XOF     = 3'd4,
    DEST_KEYSLOT = 3'd5
  } dma_dest_e;

  typedef struct packed {
    dma_op_e                  op;
    dma_part_e                part;
    addr_select_e             addr;
    dma_format_e              format;
    logic [3:0]               width;
    logic [BUFFER_ADDR_W-1:0] word;
    logic [COUNT_W-1:0]       count;
    dma_dest_e                dest;
  } dma_rom_t;

  typedef struct packed {
    xof_op_e    op;
    logic [1:0] row;
    logic [1:0] column;
    logic       buffer;
    logic       drain;
  } xof_rom_t;

  typedef struct packed {
    mk_op_e     op;
    logic       keygen;
    logic       unmask_rho;
    logic       eta3;
    logic [7:0] nonce;
    logic [4:0] lane_gap;
  } mk_rom_t;

  typedef struct packed {
    ks_op_e    op;
    logic      scratch;  // region is the scratch region, not the job slot
    poly_idx_t poly;
  } ks_rom_t;

  // RANDOM DRAW WINDOWS
  // A window holds one allocation for a number of cycles from the issue cycle of its step,
  // or until it is loaded again when the length is zero.
  localparam int unsigned WINDOWS = 4;

  typedef struct packed {
    logic       pams;
    logic       decode;
    logic       cbd;
    logic       keyslot;
    logic [1:0] residues;
    logic       cbd_residues;
  } draw_t;

  typedef struct packed {
    logic        load;
    logic        alternate;  // draw in the first cycle and every second one after it
    enable_len_t length;
    draw_t       draw;
  } window_rom_t;

  // MICROCODE STEP
  typedef struct packed {
    logic                      last;         // program ends after this step
    logic                      barrier;      // no stream crosses the start of this step
    phase_e                    phase;
    wait_e                     wait_on;
    delay_t                    delay;
    cond_e                     cond;
    unit_mask_t                issue;
    enable_len_t [UNITS-1:0]   enable;       // zero runs to the unit's done (DMA, RNG, keyslot)
    unit_mask_t                check_end;    // o_busy low once the enable runs out
    unit_mask_t                check_issue;  // o_busy low in the issue cycle of a clear
    dma_rom_t                  dma;
    poly_cmd_t                 poly;
    mk_rom_t                   mkeccak;
    xof_rom_t                  xof;
    ks_rom_t                   keyslot;
    rng_cmd_t                  rng;
    cbd_cmd_t                  cbd;
    pams_cmd_t                 pams;
    decode_cmd_t               decode;
    window_rom_t [WINDOWS-1:0] window;
  } seq_step_t;

  // PROGRAMS
  typedef enum logic [2:0] {
    PROG_SWEEP   = 3'd0,
    PROG_CLEAR   = 3'd1,
    PROG_IMPORT  = 3'd2,
    PROG_DECAPS  = 3'd3,
    PROG_KEYGEN  = 3'd4,
    PROG_ENCAPS  = 3'd5,
    PROG_ZEROIZE = 3'd6
  } program_e;

  function automatic program_e job_program(opcode_e opcode);
    unique case (opcode)
      OP_IMPORT: job_program = PROG_IMPORT;
      OP_DECAPS: job_program = PROG_DECAPS;
      OP_KEYGEN: job_program = PROG_KEYGEN;
      OP_ENCAPS: job_program = PROG_ENCAPS;
      default:   job_program = PROG_ZEROIZE;
    endcase
  endfunction

  // RANDOMNESS
  function automatic int unsigned rand_draw_bits(rand_alloc_t alloc);
    rand_draw_bits = (alloc.mkeccak ? RAND_W_MKECCAK : 0) + (alloc.pams ? RAND_W_PAMS : 0)
        + (alloc.decode ? RAND_W_DECODE : 0) + (alloc.cbd ? RAND_W_CBD : 0)
        + (alloc.keyslot ? RAND_W_KEYSLOT : 0)
        + (alloc.residues != '0 ? CHUNK_BITS : 0)
        + (alloc.cbd_residues ? CBD_CHUNKS * RESIDUE_CHUNK_W : 0);
  endfunction

endpackage
