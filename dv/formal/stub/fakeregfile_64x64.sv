// Proof stand-in for the fakeregfile_64x64 macro that returns arbitrary read data.
module fakeregfile_64x64 (
    input logic rclk,
    input logic ren_in,
    input logic [5:0] raddr_in,
    output logic [63:0] rdata_out,
    input logic wclk,
    input logic wen_in,
    input logic [5:0] waddr_in,
    input logic [63:0] wdata_in,
    input logic [63:0] wmask_in
);

  (* anyseq *) logic [63:0] free_data;

  assign rdata_out = free_data;

  logic unused;
  assign unused = ^{rclk, ren_in, raddr_in, wclk, wen_in, waddr_in, wdata_in, wmask_in};

endmodule
