// Cover points of the entropy port and the residue buffers.
module dhk_cover_rng #(
    parameter int unsigned DEPTH     = 82,
    parameter int unsigned CBD_DEPTH = 108
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_es_ready,
    input logic       i_es_valid,
    input logic       i_es_error,
    input logic       i_reseed,     // taking the ten reseed words
    input logic       i_secret,     // taking secret seed shares
    input logic [1:0] i_group,      // share group of the secret words
    input logic       i_draw,       // residues taken from the buffer
    input logic [7:0] i_count,
    input logic       i_cbd_draw,
    input logic [7:0] i_cbd_count,
    input logic       i_draw_busy,  // draw while a command runs
    input logic       i_slip        // command dropped while busy
);

  // ENTROPY PORT
  logic stall;
  logic error;

  assign stall = i_rst_n && i_es_ready && !i_es_valid && !i_es_error;
  assign error = i_rst_n && i_es_ready && i_es_error;

  // COVER POINTS
  c_es_stall_reseed :
  cover property (@(posedge i_clk) stall && i_reseed);
  c_es_stall_group0 :
  cover property (@(posedge i_clk) stall && i_secret && i_group == 2'd0);
  c_es_stall_group1 :
  cover property (@(posedge i_clk) stall && i_secret && i_group == 2'd1);
  c_es_stall_group2 :
  cover property (@(posedge i_clk) stall && i_secret && i_group == 2'd2);
  c_es_error_reseed :
  cover property (@(posedge i_clk) error && i_reseed);
  c_es_error_group0 :
  cover property (@(posedge i_clk) error && i_secret && i_group == 2'd0);
  c_es_error_group1 :
  cover property (@(posedge i_clk) error && i_secret && i_group == 2'd1);
  c_es_error_group2 :
  cover property (@(posedge i_clk) error && i_secret && i_group == 2'd2);

  c_residues_below_quarter :
  cover property (@(posedge i_clk) i_rst_n && i_draw && 32'(i_count) < DEPTH / 4);
  c_cbd_residues_below_quarter :
  cover property (@(posedge i_clk) i_rst_n && i_cbd_draw && 32'(i_cbd_count) < CBD_DEPTH / 4);

  // REFUSED WORK
  c_rng_draw_while_busy :
  cover property (@(posedge i_clk) i_rst_n && i_draw_busy);
  c_rng_command_while_busy :
  cover property (@(posedge i_clk) i_rst_n && i_slip);

endmodule

bind dhk_rng dhk_cover_rng #(
    .DEPTH    (BUFFER_DEPTH),
    .CBD_DEPTH(CBD_DEPTH)
) u_cover_rng (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_es_ready (o_es_ready),
    .i_es_valid (i_es_valid),
    .i_es_error (i_es_error),
    .i_reseed   (state_r == ST_RESEED),
    .i_secret   (state_r == ST_SECRET),
    .i_group    (group_r),
    .i_draw     (residue_draw),
    .i_count    (8'(u_residue.count_r)),
    .i_cbd_draw (cbd_draw),
    .i_cbd_count(8'(u_cbd.cbd_count_r)),
    .i_draw_busy(!idle && draw_request),
    .i_slip     (cmd_slip)
);
