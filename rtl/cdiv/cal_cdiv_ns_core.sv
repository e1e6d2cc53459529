// Nanoseconds from cycles, floor(cycles x 25 / 9), combinational.
`include "cal_assert.svh"

module cal_cdiv_ns_core
  import cal_cdiv_lut_pkg::*;
(
    input  logic [63:0] cycles_i,
    output logic [66:0] ns_o
);

  localparam int unsigned CycleWidth = 64;
  localparam int unsigned ProductWidth = CycleWidth + 5;
  localparam int unsigned LowWidth = 35;
  localparam int unsigned HighWidth = ProductWidth - LowWidth;
  localparam int unsigned ThirdWidth = ProductWidth - 1;
  localparam int unsigned NsWidth = 67;
  localparam int unsigned NumDigits = (ProductWidth + DigitWidth - 1) / DigitWidth;
  localparam int unsigned PadWidth = NumDigits * DigitWidth;
  localparam int unsigned ThirdDigits = NumDigits - 1;

  // CYCLES TIMES 25
  logic [LowWidth+1:0] low_sum;
  logic [HighWidth-1:0] high_sum;
  logic [ProductWidth-1:0] product;

  cal_cdiv_mul25_low #(
      .LowWidth(LowWidth)
  ) u_mul_low (
      .cycles_i(cycles_i[LowWidth-1:0]),
      .sum_o   (low_sum)
  );

  cal_cdiv_mul25_high #(
      .CycleWidth(CycleWidth),
      .LowWidth  (LowWidth)
  ) u_mul_high (
      .cycles_i(cycles_i[CycleWidth-1:LowWidth-4]),
      .carry_i (low_sum[LowWidth+1:LowWidth]),
      .high_o  (high_sum)
  );

  assign product = {high_sum, low_sum[LowWidth-1:0]};

  // FIRST DIVISION BY 3
  logic [NumDigits-1:0][DigitWidth-1:0] digit;
  logic [NumDigits-2:0][ResidueWidth-1:0] residue;
  logic [NumDigits-2:0][ResidueWidth-1:0] above;
  logic [ThirdWidth-1:0] third;

  assign digit = PadWidth'(product);

  cal_cdiv_digit_residue #(
      .NumDigits(NumDigits - 1)
  ) u_residue (
      .digit_i  (digit[NumDigits-1:1]),
      .residue_o(residue)
  );

  cal_cdiv_div3_scan #(
      .NumDigits(NumDigits - 1)
  ) u_scan (
      .residue_i(residue),
      .prefix_o (above)
  );

  cal_cdiv_div3_digits #(
      .NumDigits(ThirdDigits),
      .QuotWidth(ThirdWidth)
  ) u_digits (
      .digit_i(digit[ThirdDigits-1:0]),
      .above_i(above),
      .quot_o (third)
  );

  // SECOND DIVISION BY 3
  logic [ThirdDigits-2:0][ResidueWidth-1:0] third_residue;
  logic [ThirdDigits-2:0][ResidueWidth-1:0] third_prefix;

  cal_cdiv_div3_quot_residue #(
      .NumDigits(ThirdDigits - 1)
  ) u_third_residue (
      .digit_i  (digit[ThirdDigits-1:1]),
      .above_i  (above[ThirdDigits-1:1]),
      .residue_o(third_residue)
  );

  cal_cdiv_div3_scan #(
      .NumDigits(ThirdDigits - 1)
  ) u_third_scan (
      .residue_i(third_residue),
      .prefix_o (third_prefix)
  );

  cal_cdiv_div3_digits #(
      .NumDigits(ThirdDigits),
      .QuotWidth(NsWidth)
  ) u_third_digits (
      .digit_i(third),
      .above_i({ResidueWidth'(0), third_prefix}),
      .quot_o (ns_o)
  );

endmodule
