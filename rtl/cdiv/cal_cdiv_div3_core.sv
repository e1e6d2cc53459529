// Quotient by 3, combinational.
`include "cal_assert.svh"

module cal_cdiv_div3_core
  import cal_cdiv_lut_pkg::*;
#(
    parameter int unsigned Width = 35
) (
    input  logic [Width-1:0] value_i,
    output logic [Width-1:0] quot_o
);

  localparam int unsigned NumDigits = (Width + DigitWidth - 1) / DigitWidth;
  localparam int unsigned PadWidth = NumDigits * DigitWidth;

  `CAL_STATIC_ASSERT(NumDigits >= 3, "cal_cdiv_div3_core needs three digits or more")

  logic [NumDigits-1:0][  DigitWidth-1:0] digit;
  logic [NumDigits-2:0][ResidueWidth-1:0] residue;
  logic [NumDigits-2:0][ResidueWidth-1:0] prefix;
  logic [NumDigits-1:0][ResidueWidth-1:0] above;

  assign digit = PadWidth'(value_i);

  // PREFIX RESIDUES
  // Digit 0 never lies above another digit, so its residue is not needed.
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
      .prefix_o (prefix)
  );

  assign above = {ResidueWidth'(0), prefix};

  // QUOTIENT DIGITS
  cal_cdiv_div3_digits #(
      .NumDigits(NumDigits),
      .QuotWidth(Width)
  ) u_digits (
      .digit_i(digit),
      .above_i(above),
      .quot_o (quot_o)
  );

endmodule
