// Low part of cycles x 25 as 16c + 8c + c, with its carry into the high part.
`include "cal_assert.svh"

module cal_cdiv_mul25_low #(
    parameter int unsigned LowWidth = 35
) (
    input  logic [LowWidth-1:0] cycles_i,
    output logic [LowWidth+1:0] sum_o     // two carry bits above the low part
);

  localparam int unsigned SumWidth = LowWidth + 2;

  `CAL_STATIC_ASSERT(LowWidth > 4, "cal_cdiv_mul25_low needs more than four bits")

  logic [SumWidth-1:0] times16;
  logic [SumWidth-1:0] times8;
  logic [SumWidth-1:0] times1;

  assign times16 = SumWidth'({cycles_i[LowWidth-5:0], 4'b0});
  assign times8  = SumWidth'({cycles_i[LowWidth-4:0], 3'b0});
  assign times1  = SumWidth'(cycles_i);
  assign sum_o   = times16 + times8 + times1;

endmodule
