// Reads the ciphertext buffer out as a fixed-rate stream of fields or words.
module dhk_dma_unpack
  import dhk_pkg::*;
  import dhk_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                            i_start,
    input dma_format_e                     i_format,
    input logic        [              3:0] i_width,
    input logic        [BUFFER_ADDR_W-1:0] i_first_word,
    input logic        [      COUNT_W-1:0] i_count,
    input logic                            i_cancel,
    input logic                            i_scrub,

    output logic                     o_ram_en,
    output logic                     o_ram_we,
    output logic [BUFFER_ADDR_W-1:0] o_ram_addr,
    input  logic [   AXI_DATA_W-1:0] i_ram_data,

    output logic    o_coef_valid,
    output coef_t   o_coef,
    output logic    o_word_valid,
    output word64_t o_word,
    output logic    o_done,
    output logic    o_check_failed,
    output logic    o_busy
);

  localparam int unsigned LEVEL_W = $clog2(RESERVOIR_W);

  // COMMAND STATE
  logic active_r;
  logic active_nxt;
  dma_format_e format_r;
  logic [3:0] width_r;
  logic [6:0] bits_r;
  logic [BUFFER_ADDR_W-1:0] word_addr_r;
  logic [BUFFER_ADDR_W-1:0] word_addr_nxt;
  logic [COUNT_W-1:0] left_r;
  logic [COUNT_W-1:0] left_nxt;
  logic arrive_r;
  logic [LEVEL_W-1:0] level_r;
  logic [LEVEL_W-1:0] level_nxt;
  logic [RESERVOIR_W-1:0] reservoir_r;
  logic [RESERVOIR_W-1:0] reservoir_nxt;
  logic scrub_r;  // zero each word once it has arrived
  logic scrub_seen_r;
  logic flush_r;  // read back a zeroed word at the end

  // FIELD EXTRACTION
  logic [RESERVOIR_W-1:0] combined;
  logic [LEVEL_W-1:0] effective;
  logic [LEVEL_W-1:0] after;
  logic take;
  logic read;
  logic scrub_write;
  logic stop;
  logic [63:0] field_mask;

  assign combined = reservoir_r | (arrive_r ? RESERVOIR_W'(i_ram_data) << level_r[5:0] : '0);
  assign effective = level_r + (arrive_r ? LEVEL_W'(AXI_DATA_W) : '0);
  assign take = active_r && left_r != 0 && effective >= LEVEL_W'(bits_r);
  assign after = effective - (take ? LEVEL_W'(bits_r) : '0);
  assign left_nxt = left_r - COUNT_W'(take);
  assign read = active_r && !i_cancel && left_nxt != 0 && after < LEVEL_W'(bits_r);
  assign field_mask = bits_r == 7'd64 ? '1 : (64'd1 << bits_r[5:0]) - 1'b1;

  // SCRUB OF SECRET WORDS
  // A word is zeroed in the buffer in its arrival cycle, which never has a read because an
  // item takes at most half a word. The RAM keeps its last read word at its output, so a
  // stream that scrubbed ends with one read of a zeroed word.
  assign scrub_write = scrub_r && arrive_r;
  assign stop = active_r && ((take && left_nxt == 0) || i_cancel);

  assign o_ram_en = read || scrub_write || flush_r;
  assign o_ram_we = scrub_write;
  assign o_ram_addr = read ? word_addr_r : word_addr_r - 1'b1;

  always_comb begin
    active_nxt = active_r;
    word_addr_nxt = word_addr_r + BUFFER_ADDR_W'(read);
    level_nxt = after;
    reservoir_nxt = take ? combined >> bits_r : combined;
    if (take && left_nxt == 0) begin
      active_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      arrive_r <= 1'b0;
      left_r <= '0;
      level_r <= '0;
      reservoir_r <= '0;
      word_addr_r <= '0;
      format_r <= FMT_WORD;
      width_r <= '0;
      bits_r <= 7'd64;
      scrub_r <= 1'b0;
      scrub_seen_r <= 1'b0;
      flush_r <= 1'b0;
    end else if (i_start) begin
      active_r <= 1'b1;
      arrive_r <= 1'b0;
      left_r <= i_count;
      level_r <= '0;
      reservoir_r <= '0;
      word_addr_r <= i_first_word;
      format_r <= i_format;
      width_r <= i_width;
      bits_r <= item_bits(i_format, i_width);
      scrub_r <= i_scrub;
      scrub_seen_r <= 1'b0;
      flush_r <= 1'b0;
    end else begin
      flush_r <= stop && scrub_r && (scrub_seen_r || scrub_write);
      if (scrub_write) begin
        scrub_seen_r <= 1'b1;
      end
      if (i_cancel) begin
        active_r <= 1'b0;
        arrive_r <= 1'b0;
        left_r <= '0;
        level_r <= '0;
        reservoir_r <= '0;
      end else if (active_r) begin
        active_r <= active_nxt;
        arrive_r <= read;
        left_r <= left_nxt;
        level_r <= level_nxt;
        reservoir_r <= active_nxt ? reservoir_nxt : '0;
        word_addr_r <= word_addr_nxt;
      end
    end
  end

  // STAGE A: FIELD
  logic field_valid_r;
  logic field_last_r;
  logic [63:0] field_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      field_valid_r <= 1'b0;
      field_last_r  <= 1'b0;
    end else begin
      field_valid_r <= take && !i_cancel;
      field_last_r  <= take && left_nxt == 0 && !i_cancel;
    end
  end

  // Data registers are cleared after the last item and on a cancel, so that no word of a
  // stream stays behind once the command has ended.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      field_r <= '0;
    end else if (take && !i_cancel) begin
      field_r <= combined[63:0] & field_mask;
    end else if (field_last_r || i_cancel) begin
      field_r <= '0;
    end
  end

  // STAGE B: CONVERSION
  logic [22:0] decompress_sum;
  logic [COEF_W-1:0] field_coef;
  logic [COEF_W-1:0] coef_value;
  logic field_large;

  assign field_coef = field_r[COEF_W-1:0];
  assign field_large = field_coef >= COEF_W'(Q);
  assign decompress_sum = 23'(Q) * 23'(field_r[10:0]) + (23'd1 << (width_r - 1'b1));

  // A checked value at or above q goes on as zero, so the store and every share register
  // downstream only ever see canonical values. The flag alone carries the failure.
  always_comb begin
    unique case (format_r)
      FMT_DECOMPRESS: coef_value = COEF_W'(decompress_sum >> width_r);
      FMT_DECODE_REDUCE: coef_value = field_large ? field_coef - COEF_W'(Q) : field_coef;
      FMT_DECODE_CHECK: coef_value = field_large ? '0 : field_coef;
      default: coef_value = field_coef;
    endcase
  end

  logic coef_valid_r;
  logic word_valid_r;
  logic done_r;
  logic check_failed_r;
  coef_t coef_r;
  word64_t word_r;
  logic is_word;

  assign is_word = format_r == FMT_WORD;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      coef_valid_r <= 1'b0;
      word_valid_r <= 1'b0;
      done_r <= 1'b0;
      check_failed_r <= 1'b0;
    end else begin
      coef_valid_r <= field_valid_r && !is_word && !i_cancel;
      word_valid_r <= field_valid_r && is_word && !i_cancel;
      done_r <= field_last_r && !i_cancel;
      if (i_start) begin
        check_failed_r <= 1'b0;
      end else if (field_valid_r && format_r == FMT_DECODE_CHECK && field_large) begin
        check_failed_r <= 1'b1;
      end
    end
  end

  // Outputs hold between items so that consumers see no toggling
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || done_r || i_cancel) begin
      coef_r <= '0;
      word_r <= '0;
    end else begin
      if (field_valid_r && !is_word) begin
        coef_r <= coef_value;
      end
      if (field_valid_r && is_word) begin
        word_r <= field_r;
      end
    end
  end

  assign o_coef_valid = coef_valid_r;
  assign o_coef = coef_r;
  assign o_word_valid = word_valid_r;
  assign o_word = word_r;
  assign o_done = done_r;
  assign o_check_failed = check_failed_r;
  assign o_busy = active_r || field_valid_r || coef_valid_r || word_valid_r || flush_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_arrival_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) arrive_r |-> level_r < LEVEL_W'(64));

  a_no_bubble :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active_r && arrive_r |-> take);

  a_scrub_port_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({read, scrub_write, flush_r}));

  a_scrub_in_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      scrub_write || flush_r |-> 32'(o_ram_addr) < BUFFER_WORDS);

  a_read_in_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read |-> 32'(word_addr_r) < BUFFER_WORDS);

  a_coef_below_q :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_coef_valid && format_r inside {FMT_DECOMPRESS, FMT_DECODE_REDUCE, FMT_DECODE_CHECK}
      |-> o_coef < COEF_W'(Q));
`endif

endmodule
