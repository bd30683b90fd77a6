// Cuts the 64-bit dhk_dma words of rho, H(ek) and z into 32-bit keyslot beats.
module dhk_top_word_split
  import dhk_pkg::*;
  import dhk_keyslot_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic    i_valid,
    input word64_t i_word,

    output logic    o_valid,
    output word32_t o_word
);

  // A burst of eight words leaves five waiting, so eight entries never fill.
  localparam int unsigned DEPTH = 8;
  localparam int unsigned PTR_W = $clog2(DEPTH);

  word64_t [DEPTH-1:0] fifo_r;
  logic    [PTR_W-1:0] write_ptr_r;
  logic    [PTR_W-1:0] read_ptr_r;
  logic    [  PTR_W:0] count_r;
  logic    [  PTR_W:0] count_nxt;
  logic                high_r;  // low half sent, high half next
  logic                pop;

  assign o_valid = count_r != '0;
  assign o_word  = !o_valid ? '0 : high_r ? fifo_r[read_ptr_r][63:32] : fifo_r[read_ptr_r][31:0];
  assign pop     = o_valid && high_r;

  always_comb begin
    count_nxt = count_r;
    if (i_valid && !pop) begin
      count_nxt = count_r + 1'b1;
    end else if (!i_valid && pop) begin
      count_nxt = count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r <= '0;
      read_ptr_r  <= '0;
      count_r     <= '0;
      high_r      <= 1'b0;
    end else begin
      if (i_valid) begin
        write_ptr_r <= write_ptr_r + 1'b1;
      end
      if (pop) begin
        read_ptr_r <= read_ptr_r + 1'b1;
      end
      if (o_valid) begin
        high_r <= !high_r;
      end
      count_r <= count_nxt;
    end
  end

  // An entry is cleared as its high half leaves, because the words of an IMPORT carry z
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fifo_r <= '0;
    end else begin
      if (pop) begin
        fifo_r[read_ptr_r] <= '0;
      end
      if (i_valid) begin
        fifo_r[write_ptr_r] <= i_word;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> count_r < (PTR_W + 1)'(DEPTH) || pop);

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= (PTR_W + 1)'(DEPTH));

  a_half_only_when_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_valid |-> !high_r);
`endif

endmodule
