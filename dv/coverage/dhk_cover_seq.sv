// Cover points of the sequencer after a fault.
module dhk_cover_seq (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_dma_overlap  // a DMA command while one is still pending
);

  // dhk_dma drops it and reports it on o_fault
  c_seq_dma_command_while_pending :
  cover property (@(posedge i_clk) i_rst_n && i_dma_overlap);

endmodule

bind dhk_seq dhk_cover_seq u_cover_seq (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_dma_overlap(o_dma_cmd_valid && o_dma_cmd.op != DMA_ABORT && dma_pending_r)
);
