// Constants, parameter sets, host formats and shared stream types of the engine.
package dhk_pkg;

  // ML-KEM ARITHMETIC
  localparam int unsigned Q = 3329;
  localparam int unsigned N = 256;
  localparam int unsigned K_MAX = 4;
  localparam int unsigned COEF_W = 12;  // canonical residue in [0, Q)
  localparam int unsigned LANE_W = 14;  // switched representation, ceil(log2(3 * Q))
  localparam int unsigned SHARES = 3;

  localparam int unsigned MOD_MUL_LATENCY = 3;  // dhk_mod_mul, inputs to registered product

  typedef logic [COEF_W-1:0] coef_t;
  typedef coef_t [SHARES-1:0] coef_sh_t;  // arithmetic shares, each below Q
  typedef logic [LANE_W-1:0] lane_t;
  typedef lane_t [SHARES-1:0] lane_sh_t;  // Boolean shares of a switched value
  typedef logic [SHARES-1:0] bit_sh_t;  // Boolean shares of one bit
  typedef logic [63:0] word64_t;
  typedef word64_t [SHARES-1:0] word64_sh_t;  // Boolean shares of one Keccak lane
  typedef logic [255:0] key_t;
  typedef key_t [SHARES-1:0] key_sh_t;  // Boolean shares of K, m or a seed

  // PARAMETER SETS
  typedef enum logic [1:0] {
    PSET_512  = 2'd0,
    PSET_768  = 2'd1,
    PSET_1024 = 2'd2
  } pset_e;

  typedef struct packed {
    logic [2:0] k;
    logic [1:0] eta1;
    logic [1:0] eta2;
    logic [3:0] du;
    logic [2:0] dv;
  } pset_params_t;

  function automatic pset_params_t pset_params(pset_e pset);
    unique case (pset)
      PSET_512: pset_params = '{k: 3'd2, eta1: 2'd3, eta2: 2'd2, du: 4'd10, dv: 3'd4};
      PSET_768: pset_params = '{k: 3'd3, eta1: 2'd2, eta2: 2'd2, du: 4'd10, dv: 3'd4};
      default:  pset_params = '{k: 3'd4, eta1: 2'd2, eta2: 2'd2, du: 4'd11, dv: 3'd5};
    endcase
  endfunction

  function automatic logic pset_valid(logic [1:0] pset);
    pset_valid = (pset != 2'd3);
  endfunction

  // JOB OPCODES AND COMPLETION STATUS
  typedef enum logic [3:0] {
    OP_KEYGEN  = 4'd1,
    OP_IMPORT  = 4'd2,
    OP_ENCAPS  = 4'd3,
    OP_DECAPS  = 4'd4,
    OP_ZEROIZE = 4'd5
  } opcode_e;

  typedef enum logic [7:0] {
    ST_OK             = 8'd0,
    ST_ABORTED        = 8'd1,
    ST_BAD_DESCRIPTOR = 8'd2,
    ST_SLOT_EMPTY     = 8'd3,
    ST_DMA_READ       = 8'd4,
    ST_DMA_WRITE      = 8'd5,
    ST_EK_MODULUS     = 8'd6,
    ST_HASH_MISMATCH  = 8'd7,
    ST_KEYBUS_TIMEOUT = 8'd8,
    ST_ES_FAILURE     = 8'd9,
    ST_RNG_UNDERFLOW  = 8'd10,
    ST_XOF_LIMIT      = 8'd11
  } status_e;

  typedef enum logic {
    POLICY_MEMORY = 1'b0,
    POLICY_KEYBUS = 1'b1
  } policy_e;

  // HOST SIZES
  localparam int unsigned KEYSLOTS = 4;
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned TAG_W = 16;
  localparam int unsigned RING_COUNT_W = 16;  // free-running ring counters
  localparam int unsigned RING_LOG2_MAX = 8;  // at most 256 entries a ring

  typedef logic [$clog2(KEYSLOTS)-1:0] slot_t;
  typedef logic [TAG_W-1:0] tag_t;

  // AXI4-LITE SUBORDINATE
  localparam int unsigned AXIL_ADDR_W = 12;
  localparam int unsigned AXIL_DATA_W = 32;

  // AXI4 MANAGER
  localparam int unsigned AXI_ADDR_W = 32;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_READS_MAX = 8;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;

  // REGISTER MAP, byte offsets
  localparam logic [AXIL_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [AXIL_ADDR_W-1:0] REG_CTRL = 12'h004;
  localparam logic [AXIL_ADDR_W-1:0] REG_STATUS = 12'h008;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_STATUS = 12'h00C;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h010;
  localparam logic [AXIL_ADDR_W-1:0] REG_DESC_BASE = 12'h014;
  localparam logic [AXIL_ADDR_W-1:0] REG_DESC_SIZE = 12'h018;
  localparam logic [AXIL_ADDR_W-1:0] REG_DESC_TAIL = 12'h01C;
  localparam logic [AXIL_ADDR_W-1:0] REG_DESC_HEAD = 12'h020;
  localparam logic [AXIL_ADDR_W-1:0] REG_COMP_BASE = 12'h024;
  localparam logic [AXIL_ADDR_W-1:0] REG_COMP_SIZE = 12'h028;
  localparam logic [AXIL_ADDR_W-1:0] REG_COMP_HEAD = 12'h02C;
  localparam logic [AXIL_ADDR_W-1:0] REG_COMP_COUNT = 12'h030;
  localparam logic [AXIL_ADDR_W-1:0] REG_KEYBUS_TIMEOUT = 12'h034;
  localparam logic [AXIL_ADDR_W-1:0] REG_KEYBUS_LOCK = 12'h038;

  localparam logic [31:0] ID_VALUE = 32'h4448_4B31;  // ASCII "DHK1", first letter in the top byte
  localparam logic [31:0] KEYBUS_TIMEOUT_RESET = 32'h0001_0000;

  // CTRL fields
  localparam int unsigned CTRL_ABORT_BIT = 0;
  localparam int unsigned CTRL_SOFT_RESET_BIT = 1;
  localparam int unsigned CTRL_ZEROIZE_LSB = 8;  // four-bit keyslot mask

  // STATUS fields
  localparam int unsigned STATUS_BUSY_BIT = 0;
  localparam int unsigned STATUS_FATAL_BIT = 1;
  localparam int unsigned STATUS_SWEEP_BIT = 2;
  localparam int unsigned STATUS_FAULT_BIT = 3;  // FATAL entered on an internal fault
  localparam int unsigned STATUS_QUEUED_LSB = 4;  // four bits, 0 to 8
  localparam int unsigned STATUS_SLOT_VALID_LSB = 8;  // four bits
  localparam int unsigned STATUS_SLOT_POLICY_LSB = 12;  // four bits, 1 = key bus

  // IRQ_STATUS and IRQ_ENABLE fields
  localparam int unsigned IRQ_DONE_BIT = 0;
  localparam int unsigned IRQ_ERROR_BIT = 1;
  localparam int unsigned IRQ_FATAL_BIT = 2;

  // DESCRIPTOR, eight little-endian 32-bit words
  localparam int unsigned DESC_BYTES = 32;
  localparam int unsigned COMP_BYTES = 16;

  typedef struct packed {
    tag_t       tag;      // word 0 [31:16]
    logic [2:0] rsvd_13;  // word 0 [15:13]
    logic       policy;   // word 0 [12]
    logic [1:0] rsvd_10;  // word 0 [11:10]
    logic [1:0] slot;     // word 0 [9:8]
    logic [1:0] rsvd_6;   // word 0 [7:6]
    logic [1:0] pset;     // word 0 [5:4]
    logic [3:0] opcode;   // word 0 [3:0]
  } desc_word0_t;

  typedef struct packed {
    logic [4*32-1:0] reserved;  // words 4 to 7, must be zero
    logic [31:0]     key_addr;  // word 3, 32-byte aligned
    logic [31:0]     out_addr;  // word 2, 16-byte aligned
    logic [31:0]     in_addr;   // word 1, 16-byte aligned
    desc_word0_t     word0;
  } desc_t;

  typedef struct packed {
    logic [63:0] reserved;    // words 2 and 3, written as zero
    logic [15:0] rsvd_w1;     // word 1 [31:16]
    logic [15:0] seq_number;  // word 1 [15:0], descriptor count at fetch
    tag_t        tag;         // word 0 [31:16]
    logic [1:0]  rsvd_14;     // word 0 [15:14]
    logic [1:0]  slot;        // word 0 [13:12]
    logic [3:0]  opcode;      // word 0 [11:8]
    logic [7:0]  status;      // word 0 [7:0]
  } comp_t;

  // BYTE SIZES OF THE ENCODED OBJECTS
  function automatic logic [11:0] ek_bytes(pset_e pset);
    ek_bytes = 12'(384 * int'(pset_params(pset).k) + 32);
  endfunction

  function automatic logic [11:0] dk_bytes(pset_e pset);
    dk_bytes = 12'(768 * int'(pset_params(pset).k) + 96);
  endfunction

  function automatic logic [11:0] ct_bytes(pset_e pset);
    ct_bytes = 12'(
        32 * (int'(pset_params(pset).du) * int'(pset_params(pset).k) + int'(pset_params(pset).dv)));
  endfunction

  // RANDOMNESS
  localparam int unsigned TRIVIUM_STEP_MAX = 384;
  localparam int unsigned RAND_BITS_MAX = 768;
  localparam int unsigned RAND_W_MKECCAK = 600;
  localparam int unsigned RAND_W_PAMS = 117;
  localparam int unsigned RAND_W_DECODE = 114;
  localparam int unsigned RAND_W_CBD = 12;
  localparam int unsigned RAND_W_KEYSLOT = 64;
  localparam int unsigned RESIDUE_CHUNK_W = 12;
  localparam int unsigned CBD_RESIDUES = 18;  // residues a CBD draw, one draw every second cycle
  localparam int unsigned CBD_CHUNKS = 12;  // chunks a cycle on the CBD residue path

  // One bit a consumer register, set in the cycle before the consumer uses the bits.
  typedef struct packed {
    logic mkeccak;
    logic pams;
    logic decode;
    logic cbd;
    logic keyslot;
    logic [1:0] residues;  // residues wanted a cycle, 0 to 3
    logic cbd_residues;  // CBD_RESIDUES residues for dhk_cbd
  } rand_alloc_t;

endpackage
