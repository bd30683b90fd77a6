// Command set and buffer geometry of the memory interface.
package dhk_dma_pkg;
  import dhk_pkg::*;

  // CIPHERTEXT BUFFER
  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned BUFFER_BYTES = 1568;  // largest c and largest ek
  localparam int unsigned BUFFER_WORDS = BUFFER_BYTES / BEAT_BYTES;
  localparam int unsigned BUFFER_ADDR_W = $clog2(BUFFER_WORDS);

  // BURSTS
  localparam int unsigned BURST_BEATS_MAX = 16;
  localparam int unsigned BOUNDARY_BYTES = 4096;
  localparam int unsigned BEATS_W = 8;  // beats of one object, at most BUFFER_WORDS
  localparam int unsigned WRITES_MAX = 8;
  localparam logic [3:0] AXI_CACHE_VALUE = 4'b0010;  // normal, non-cacheable, non-bufferable
  localparam logic [2:0] AXI_PROT_VALUE = 3'b001;  // privileged, secure, data

  // STREAM ENGINE
  localparam int unsigned COUNT_W = 9;  // up to 256 coefficients or 196 words
  localparam int unsigned STREAM_LATENCY = 4;  // command to first item
  localparam int unsigned PACK_DONE_LATENCY = 3;  // last item to done
  localparam int unsigned RESERVOIR_W = 192;

  // ABORT
  localparam int unsigned DMA_WIPE_CYCLES = 4 * 384 / BEAT_BYTES;  // s-hat at k = 4

  typedef enum logic [2:0] {
    DMA_LOAD    = 3'd0,  // memory to buffer
    DMA_WRITE   = 3'd1,  // buffer to memory
    DMA_STORE_K = 3'd2,  // i_key to memory, one burst
    DMA_STREAM  = 3'd3,  // buffer to o_coef or o_word, one item a cycle
    DMA_PACK    = 3'd4,  // i_coef or i_word to buffer
    DMA_ABORT   = 3'd5   // cancel and drain
  } dma_op_e;

  typedef enum logic [2:0] {
    PART_C     = 3'd0,  // c at in_addr (LOAD) or out_addr (WRITE)
    PART_EK    = 3'd1,  // ek at in_addr (LOAD) or out_addr (WRITE)
    PART_DK_S  = 3'd2,  // ByteEncode_12 of s-hat, first 384k bytes of dk
    PART_DK_EK = 3'd3,  // ek inside dk
    PART_DK_HZ = 3'd4   // H(ek) and z, last 64 bytes of dk
  } dma_part_e;

  typedef enum logic [2:0] {
    FMT_WORD          = 3'd0,  // raw 64-bit words
    FMT_RAW           = 3'd1,  // width-bit fields, zero-extended
    FMT_DECOMPRESS    = 3'd2,  // Decompress_width of width-bit fields
    FMT_DECODE_CHECK  = 3'd3,  // ByteDecode_12, values at or above Q flagged and sent as zero
    FMT_DECODE_REDUCE = 3'd4,  // ByteDecode_12, values reduced mod Q
    FMT_COMPRESS      = 3'd5,  // Compress_width then ByteEncode_width
    FMT_ENCODE        = 3'd6   // ByteEncode_12
  } dma_format_e;

  typedef struct packed {
    dma_op_e                  op;
    dma_part_e                part;    // LOAD, WRITE
    pset_e                    pset;    // LOAD, WRITE
    logic [AXI_ADDR_W-1:0]    addr;    // LOAD in_addr, WRITE out_addr, STORE_K key_addr
    dma_format_e              format;  // STREAM, PACK
    logic [3:0]               width;   // d of FMT_RAW, FMT_DECOMPRESS, FMT_COMPRESS
    logic [BUFFER_ADDR_W-1:0] word;    // first buffer word of STREAM, PACK
    logic [COUNT_W-1:0]       count;   // items of STREAM, PACK
  } dma_cmd_t;

  // Byte offset of a part from the descriptor address
  function automatic logic [11:0] part_offset(dma_part_e part, pset_e pset);
    logic [11:0] poly_bytes;
    poly_bytes = 12'(384 * int'(pset_params(pset).k));
    unique case (part)
      PART_DK_EK: part_offset = poly_bytes;
      PART_DK_HZ: part_offset = 12'(2 * int'(poly_bytes) + 32);
      default: part_offset = '0;
    endcase
  endfunction

  function automatic logic [11:0] part_bytes(dma_part_e part, pset_e pset);
    unique case (part)
      PART_C: part_bytes = ct_bytes(pset);
      PART_DK_S: part_bytes = 12'(384 * int'(pset_params(pset).k));
      PART_DK_HZ: part_bytes = 12'd64;
      default: part_bytes = ek_bytes(pset);
    endcase
  endfunction

  // Bits taken from or added to the buffer per item
  function automatic logic [6:0] item_bits(dma_format_e format, logic [3:0] width);
    unique case (format)
      FMT_WORD: item_bits = 7'd64;
      FMT_DECODE_CHECK, FMT_DECODE_REDUCE, FMT_ENCODE: item_bits = 7'd12;
      default: item_bits = 7'(width);
    endcase
  endfunction

endpackage
