// Residue modulo 3 of every quotient digit, read straight from the dividend digit.
`include "cal_assert.svh"

module cal_cdiv_div3_quot_residue
  import cal_cdiv_lut_pkg::*;
#(
    parameter int unsigned NumDigits = 9
) (
    input  logic [NumDigits-1:0][  DigitWidth-1:0] digit_i,
    input  logic [NumDigits-1:0][ResidueWidth-1:0] above_i,
    output logic [NumDigits-1:0][ResidueWidth-1:0] residue_o
);

  `CAL_STATIC_ASSERT(NumDigits >= 1, "cal_cdiv_div3_quot_residue needs at least one digit")

  for (genvar i = 0; i < NumDigits; i++) begin : g_digit
    assign residue_o[i] = quotient_digit_residue(above_i[i], digit_i[i]);
  end

endmodule
