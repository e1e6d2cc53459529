// Data RAM stand-in that reads zero, for proofs whose properties read no payload.
module cal_ram_1r1w #(
    parameter int unsigned Width = 64,
    parameter int unsigned Depth = 64,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [    Width-1:0] wdata_i,
    input  logic                 re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    Width-1:0] rdata_o
);

  logic unused;
  assign unused  = ^{clk_i, we_i, waddr_i, wdata_i, re_i, raddr_i};
  assign rdata_o = '0;

endmodule
