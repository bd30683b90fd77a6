// Rejection sampler of uniform residues and its buffer.
module dhk_rng_residue
  import dhk_pkg::*;
  import dhk_rng_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_restart,     // RESEED accepted, the buffer empties
    input  logic                      i_clear,       // RNG_CLEAR accepted
    input  logic                      i_chunk_draw,
    input  logic  [   CHUNK_BITS-1:0] i_chunks,
    input  logic  [              1:0] i_pop,         // residues drawn in this cycle
    output logic                      o_underflow,
    output logic  [RESIDUE_LANES-1:0] o_res_valid,
    output coef_t [RESIDUE_LANES-1:0] o_res
);

  typedef logic [BUFFER_COUNT_W-1:0] count_t;

  // The buffer is a packed array, which synthesis maps straight to flops. Unpacked, it was
  // inferred as a memory with a write port per entry and chunk, which the write-priority pass
  // of Yosys handles very slowly.
  coef_t [BUFFER_DEPTH-1:0] buffer_r;
  coef_t [BUFFER_DEPTH-1:0] buffer_nxt;
  count_t count_r;
  count_t count_nxt;
  coef_t chunk[CHUNKS];
  logic [CHUNKS-1:0] chunk_keep;
  logic underflow;
  coef_t [RESIDUE_LANES-1:0] res_r;
  logic [RESIDUE_LANES-1:0] res_valid_r;

  always_comb begin
    for (int c = 0; c < CHUNKS; c++) begin
      chunk[c] = i_chunks[RESIDUE_CHUNK_W*c+:RESIDUE_CHUNK_W];
      chunk_keep[c] = i_chunk_draw && (chunk[c] < coef_t'(Q));
    end
  end

  assign underflow = count_t'(i_pop) > count_r;

  always_comb begin
    count_t position;

    // take the popped entries off the head
    for (int i = 0; i < BUFFER_DEPTH; i++) begin
      buffer_nxt[i] = buffer_r[i];
      if (i_pop != 2'd0) begin
        buffer_nxt[i] = '0;
        for (int k = 1; k <= RESIDUE_LANES; k++) begin
          if (i_pop == 2'(k) && i + k < BUFFER_DEPTH) buffer_nxt[i] = buffer_r[i+k];
        end
      end
    end

    // append the accepted chunks in stream order, dropping those that do not fit
    position = underflow ? '0 : count_r - count_t'(i_pop);
    for (int c = 0; c < CHUNKS; c++) begin
      if (chunk_keep[c] && position < count_t'(BUFFER_DEPTH)) begin
        buffer_nxt[position] = chunk[c];
        position = position + 1'b1;
      end
    end
    count_nxt = position;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else if (i_restart) begin
      count_r <= '0;
    end else if (i_chunk_draw || i_pop != 2'd0) begin
      count_r <= count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_chunk_draw || i_pop != 2'd0) begin
      buffer_r <= buffer_nxt;
    end
  end

  // OUTPUT LANES
  // Lanes past the draw keep their value. A dry buffer hands out zeros and raises the flag.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      res_r <= '0;
      res_valid_r <= '0;
    end else begin
      for (int l = 0; l < RESIDUE_LANES; l++) begin
        res_valid_r[l] <= (l < int'(i_pop));
        if (l < int'(i_pop)) res_r[l] <= underflow ? '0 : buffer_r[l];
      end
    end
  end

  assign o_underflow = underflow;
  assign o_res = res_r;
  assign o_res_valid = res_valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= count_t'(BUFFER_DEPTH));
  a_still_without_draw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_chunk_draw && i_pop == 2'd0 && !i_restart && !i_clear |=> $stable(
      count_r
  ) && $stable(
      res_r
  ));

  for (genvar l = 0; l < RESIDUE_LANES; l++) begin : g_res_check
    a_res_below_q :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) res_r[l] < coef_t'(Q));
  end

  for (genvar i = 0; i < BUFFER_DEPTH; i++) begin : g_buffer_check
    a_buffer_below_q :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        count_t'(i) < count_r |-> buffer_r[i] < coef_t'(Q));
  end
`endif

endmodule
