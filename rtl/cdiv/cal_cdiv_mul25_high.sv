// High part of cycles x 25, from the upper cycle bits and the low part's carry.
`include "cal_assert.svh"

module cal_cdiv_mul25_high #(
    parameter int unsigned CycleWidth = 64,
    parameter int unsigned LowWidth   = 35
) (
    input  logic [CycleWidth-LowWidth+3:0] cycles_i,  // cycle bits from LowWidth - 4 up
    input  logic [                    1:0] carry_i,
    output logic [CycleWidth-LowWidth+4:0] high_o     // product bits from LowWidth up
);

  localparam int unsigned InWidth = CycleWidth - LowWidth + 4;
  localparam int unsigned HighWidth = CycleWidth + 5 - LowWidth;

  `CAL_STATIC_ASSERT(LowWidth > 4 && LowWidth < CycleWidth,
                     "cal_cdiv_mul25_high needs 4 < LowWidth < CycleWidth")

  logic [HighWidth-1:0] times16;
  logic [HighWidth-1:0] times8;
  logic [HighWidth-1:0] times1;

  // Product bit LowWidth + j takes cycle bit LowWidth - 4 + j of 16c,
  // LowWidth - 3 + j of 8c and LowWidth + j of c.
  assign times16 = HighWidth'(cycles_i);
  assign times8  = HighWidth'(cycles_i[InWidth-1:1]);
  assign times1  = HighWidth'(cycles_i[InWidth-1:4]);
  assign high_o  = times16 + times8 + times1 + HighWidth'(carry_i);

endmodule
