// Public store of t-hat, rho and H(ek) for the four slots and the scratch region.
module dhk_keyslot_public
  import dhk_pkg::*;
  import dhk_keyslot_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Operation starts, one at a time
    input logic      i_read_t_start,
    input logic      i_read_word_start,
    input logic      i_write_start,
    input logic      i_write_stop,       // every beat of the write has been taken
    input logic      i_zero_start,
    input logic      i_zero_stop,        // a zeroize gives way to the start of this cycle
    input region_t   i_region,
    input poly_idx_t i_poly,             // t-hat polynomial to read, or the first to write
    input logic      i_hek,              // words are H(ek) rather than rho
    input logic      i_abort,            // ends a write, a read runs on

    // Write beats, never both in one cycle
    input logic    i_coef_valid,
    input coef_t   i_coef,
    input logic    i_word_valid,
    input word32_t i_word,

    // Read streams
    output logic    o_t_valid,
    output coef_t   o_t,
    output logic    o_word_valid,
    output word32_t o_word,

    output logic o_zero_done,
    output logic o_busy
);

  typedef enum logic [2:0] {
    MODE_IDLE,
    MODE_READ_T,
    MODE_READ_WORD,
    MODE_WRITE,
    MODE_ZERO
  } mode_e;

  localparam int unsigned STEP_W = 9;
  localparam logic [STEP_W-1:0] READ_T_LAST = STEP_W'(N);
  localparam logic [STEP_W-1:0] READ_WORD_LAST = STEP_W'(SEED_WORDS);
  localparam logic [STEP_W-1:0] ZERO_LAST = STEP_W'(P_REGION_STRIDE - 1);

  // CONTROL STATE
  mode_e mode_r;
  mode_e mode_nxt;
  logic [STEP_W-1:0] step_r;
  logic [STEP_W-1:0] step_nxt;
  logic [1:0] phase_r;  // step mod 3 of a t-hat read
  logic [1:0] phase_nxt;
  p_addr_t t_addr_r;  // next t-hat word
  p_addr_t t_addr_nxt;
  p_addr_t word_addr_r;  // next rho or H(ek) word
  p_addr_t word_addr_nxt;
  logic [1:0] t_pos_r;  // coefficients held for the next t-hat write
  logic [1:0] t_pos_nxt;
  logic [7:0] t_coef_r;  // coefficient index within the polynomial being written
  logic [7:0] t_coef_nxt;
  coef_t [1:0] t_held_r;
  coef_t [1:0] t_held_nxt;

  // RAM PORT
  logic ram_en;
  logic ram_we;
  p_addr_t ram_addr;
  logic [P_WIDTH-1:0] ram_wr_data;
  logic [P_WIDTH-1:0] ram_rd_data;

  dhk_ram_1p #(
      .WIDTH(P_WIDTH),
      .DEPTH(P_DEPTH)
  ) u_ram (
      .i_clk    (i_clk),
      .i_en     (ram_en),
      .i_we     (ram_we),
      .i_addr   (ram_addr),
      .i_wr_data(ram_wr_data),
      .o_rd_data(ram_rd_data)
  );

  // READ SCHEDULE
  // A t-hat word is read every third step and coefficient n is at the RAM output
  // at step n + 1. A rho or H(ek) word is read at steps 0 to 7.
  logic read_t_fetch;
  logic read_t_mux;
  logic [1:0] read_t_pos;
  logic read_word_fetch;
  logic read_word_mux;

  assign read_t_fetch = mode_r == MODE_READ_T && phase_r == 2'd0 && step_r < STEP_W'(N);
  assign read_t_mux = mode_r == MODE_READ_T && step_r != '0;
  assign read_t_pos = phase_r == 2'd0 ? 2'd2 : phase_r - 2'd1;
  assign read_word_fetch = mode_r == MODE_READ_WORD && step_r < READ_WORD_LAST;
  assign read_word_mux = mode_r == MODE_READ_WORD && step_r != '0;

  // WRITE SCHEDULE
  // A t-hat word is written with its third coefficient, and coefficient 255 goes
  // alone into the last word of its polynomial.
  logic write_t;
  logic write_t_word;
  logic write_word;

  assign write_t = mode_r == MODE_WRITE && i_coef_valid;
  assign write_t_word = write_t && (t_pos_r == 2'(P_COEFS_PER_WORD - 1) || t_coef_r == 8'hFF);
  assign write_word = mode_r == MODE_WRITE && i_word_valid;

  always_comb begin
    t_pos_nxt  = t_pos_r;
    t_coef_nxt = t_coef_r;
    t_held_nxt = t_held_r;
    if (mode_r == MODE_IDLE) begin
      t_pos_nxt  = '0;
      t_coef_nxt = '0;
      t_held_nxt = '0;
    end else if (write_t) begin
      t_coef_nxt = t_coef_r + 8'd1;
      if (write_t_word) begin
        t_pos_nxt  = '0;
        t_held_nxt = '0;
      end else begin
        t_pos_nxt = t_pos_r + 2'd1;
        t_held_nxt[t_pos_r[0]] = i_coef;
      end
    end
  end

  // RAM REQUEST
  always_comb begin
    ram_en = 1'b0;
    ram_we = 1'b0;
    ram_addr = '0;
    ram_wr_data = '0;

    if (read_t_fetch) begin
      ram_en   = 1'b1;
      ram_addr = t_addr_r;
    end else if (read_word_fetch) begin
      ram_en   = 1'b1;
      ram_addr = word_addr_r;
    end else if (write_t_word) begin
      ram_en = 1'b1;
      ram_we = 1'b1;
      ram_addr = t_addr_r;
      // 256 = 3 x 85 + 1, so a word is written full or with coefficient 255 alone
      ram_wr_data = t_pos_r == 2'd0 ? P_WIDTH'(i_coef)
          : P_WIDTH'({i_coef, t_held_r[1], t_held_r[0]});
    end else if (write_word) begin
      ram_en = 1'b1;
      ram_we = 1'b1;
      ram_addr = word_addr_r;
      ram_wr_data = P_WIDTH'(i_word);
    end else if (mode_r == MODE_ZERO) begin
      ram_en   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = word_addr_r;
    end
  end

  // CONTROL
  // A start during a zeroize is taken as from idle, and the zeroize is abandoned.
  logic start_open;

  assign start_open = mode_r == MODE_IDLE || (mode_r == MODE_ZERO && i_zero_stop);

  always_comb begin
    mode_nxt = mode_r;
    step_nxt = step_r + STEP_W'(1);
    phase_nxt = phase_r == 2'd2 ? 2'd0 : phase_r + 2'd1;
    t_addr_nxt = t_addr_r;
    word_addr_nxt = word_addr_r;
    o_zero_done = 1'b0;

    if (start_open) begin
      mode_nxt  = MODE_IDLE;
      step_nxt  = '0;
      phase_nxt = '0;
      if (i_read_t_start || i_read_word_start || i_write_start) begin
        t_addr_nxt = region_base(i_region) + poly_offset(i_poly);
        word_addr_nxt = region_base(i_region) + P_ADDR_W'(i_hek ? P_HEK_OFFSET : P_RHO_OFFSET);
      end else if (i_zero_start) begin
        word_addr_nxt = region_base(i_region);
      end
      if (i_read_t_start) begin
        mode_nxt = MODE_READ_T;
      end else if (i_read_word_start) begin
        mode_nxt = MODE_READ_WORD;
      end else if (i_write_start) begin
        mode_nxt = MODE_WRITE;
      end else if (i_zero_start) begin
        mode_nxt = MODE_ZERO;
      end
    end else begin
      unique case (mode_r)
        MODE_READ_T: begin
          if (read_t_fetch) begin
            t_addr_nxt = t_addr_r + P_ADDR_W'(1);
          end
          if (step_r == READ_T_LAST) begin
            mode_nxt = MODE_IDLE;
          end
        end
        MODE_READ_WORD: begin
          if (read_word_fetch) begin
            word_addr_nxt = word_addr_r + P_ADDR_W'(1);
          end
          if (step_r == READ_WORD_LAST) begin
            mode_nxt = MODE_IDLE;
          end
        end
        MODE_WRITE: begin
          if (write_t_word) begin
            t_addr_nxt = t_addr_r + P_ADDR_W'(1);
          end
          if (write_word) begin
            word_addr_nxt = word_addr_r + P_ADDR_W'(1);
          end
          if (i_abort || i_write_stop) begin
            mode_nxt = MODE_IDLE;
          end
        end
        default: begin
          word_addr_nxt = word_addr_r + P_ADDR_W'(1);
          if (step_r == ZERO_LAST) begin
            mode_nxt = MODE_IDLE;
            o_zero_done = 1'b1;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r <= MODE_IDLE;
      step_r <= '0;
      phase_r <= '0;
      t_addr_r <= '0;
      word_addr_r <= '0;
      t_pos_r <= '0;
      t_coef_r <= '0;
      t_held_r <= '0;
    end else begin
      mode_r <= mode_nxt;
      step_r <= step_nxt;
      phase_r <= phase_nxt;
      t_addr_r <= t_addr_nxt;
      word_addr_r <= word_addr_nxt;
      t_pos_r <= t_pos_nxt;
      t_coef_r <= t_coef_nxt;
      t_held_r <= t_held_nxt;
    end
  end

  // OUTPUT REGISTERS
  logic t_valid_r;
  coef_t t_r;
  logic word_valid_r;
  word32_t word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t_valid_r <= 1'b0;
      t_r <= '0;
      word_valid_r <= 1'b0;
      word_r <= '0;
    end else begin
      t_valid_r <= read_t_mux;
      t_r <= read_t_mux ? ram_rd_data[read_t_pos*COEF_W+:COEF_W] : '0;
      word_valid_r <= read_word_mux;
      word_r <= read_word_mux ? ram_rd_data[31:0] : '0;
    end
  end

  assign o_t_valid = t_valid_r;
  assign o_t = t_r;
  assign o_word_valid = word_valid_r;
  assign o_word = word_r;
  assign o_busy = mode_r != MODE_IDLE;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read_t_start || i_read_word_start || i_write_start || i_zero_start |-> start_open);

  a_zero_stop_in_zeroize :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_zero_stop |-> mode_r == MODE_ZERO && !i_zero_start);

  a_one_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_read_t_start, i_read_word_start, i_write_start, i_zero_start}
  ));

  a_one_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(write_t && write_word));

  a_t_word_full_or_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_t_word |-> t_pos_r == 2'(P_COEFS_PER_WORD - 1) || (t_pos_r == 2'd0 && t_coef_r == 8'hFF));

  a_coef_canonical :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_t |-> i_coef < coef_t'(Q));

  a_address_in_region :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ram_en |-> int'(ram_addr) < REGIONS * P_REGION_STRIDE);
`endif

endmodule
