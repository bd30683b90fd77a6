// Proof stand-in for the fakeram7_256x256 macro that returns arbitrary read data.
module fakeram7_256x256 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [7:0] addr_in,
    input logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  (* anyseq *) logic [255:0] free_data;

  assign rd_out = free_data;

  logic unused;
  assign unused = ^{clk, ce_in, we_in, addr_in, wd_in};

endmodule
