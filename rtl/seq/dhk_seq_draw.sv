// Random draw windows of the sequencer and the allocation they give dhk_rng.
module dhk_seq_draw
  import dhk_pkg::*;
  import dhk_seq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                      i_load,        // a step is issued next cycle
    input window_rom_t [WINDOWS-1:0] i_window,      // windows of that step
    input logic                      i_close,       // program over, or stopped
    input logic                      i_mk_rand_req,

    output rand_alloc_t o_rand_alloc,
    output logic        o_open         // a window still draws
);

  // The allocation of a cycle names the consumer registers that dhk_rng reloads at its end,
  // one cycle ahead of their use.
  logic [WINDOWS-1:0] on_r;
  logic [WINDOWS-1:0] on_nxt;
  enable_len_t [WINDOWS-1:0] left_r;  // 0 holds until the window is loaded again
  enable_len_t [WINDOWS-1:0] left_nxt;
  draw_t [WINDOWS-1:0] draw_r;
  draw_t [WINDOWS-1:0] draw_nxt;
  logic [WINDOWS-1:0] alternate_r;  // draws in every other cycle only
  logic [WINDOWS-1:0] alternate_nxt;
  logic [WINDOWS-1:0] skip_r;  // the cycle a window with alternate set draws nothing
  logic [WINDOWS-1:0] skip_nxt;
  logic [2:0] residues_sum;

  // WINDOW STATE
  always_comb begin
    for (int w = 0; w < WINDOWS; w++) begin
      on_nxt[w] = on_r[w];
      left_nxt[w] = left_r[w];
      draw_nxt[w] = draw_r[w];
      alternate_nxt[w] = alternate_r[w];
      skip_nxt[w] = alternate_r[w] && !skip_r[w];
      if (on_r[w] && left_r[w] == enable_len_t'(1)) begin
        on_nxt[w] = 1'b0;
      end
      if (left_r[w] > enable_len_t'(1)) begin
        left_nxt[w] = left_r[w] - 1'b1;
      end
      if (i_load && i_window[w].load) begin
        on_nxt[w] = i_window[w].draw != '0;
        left_nxt[w] = i_window[w].length;
        draw_nxt[w] = i_window[w].draw;
        alternate_nxt[w] = i_window[w].alternate;
        skip_nxt[w] = 1'b0;
      end
      // Commands still running after a stop keep their draws, and only the windows that
      // last to the end of a program close with it
      if (i_close && left_r[w] == '0) begin
        on_nxt[w] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      on_r <= '0;
      left_r <= '0;
      draw_r <= '0;
      alternate_r <= '0;
      skip_r <= '0;
    end else begin
      on_r <= on_nxt;
      left_r <= left_nxt;
      draw_r <= draw_nxt;
      alternate_r <= alternate_nxt;
      skip_r <= skip_nxt;
    end
  end

  // ALLOCATION
  always_comb begin
    o_rand_alloc = '0;
    residues_sum = '0;
    o_rand_alloc.mkeccak = i_mk_rand_req;
    for (int w = 0; w < WINDOWS; w++) begin
      if (on_r[w] && !skip_r[w]) begin
        o_rand_alloc.pams = o_rand_alloc.pams || draw_r[w].pams;
        o_rand_alloc.decode = o_rand_alloc.decode || draw_r[w].decode;
        o_rand_alloc.cbd = o_rand_alloc.cbd || draw_r[w].cbd;
        o_rand_alloc.keyslot = o_rand_alloc.keyslot || draw_r[w].keyslot;
        o_rand_alloc.cbd_residues = o_rand_alloc.cbd_residues || draw_r[w].cbd_residues;
        residues_sum = residues_sum + 3'(draw_r[w].residues);
      end
    end
    o_rand_alloc.residues = residues_sum[1:0];
  end

  assign o_open = on_r != '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Consumer registers of one cycle never take more keystream than the two instances give
  a_rand_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rand_draw_bits(
      o_rand_alloc
  ) <= RAND_BITS_MAX);

  a_residues_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) residues_sum <= 3'd3);
`endif

endmodule
