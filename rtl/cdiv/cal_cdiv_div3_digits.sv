// Quotient digits by 3 from each digit and the residue of the dividend above it.
`include "cal_assert.svh"

module cal_cdiv_div3_digits
  import cal_cdiv_lut_pkg::*;
#(
    parameter int unsigned NumDigits = 9,
    parameter int unsigned QuotWidth = NumDigits * DigitWidth
) (
    input  logic [NumDigits-1:0][  DigitWidth-1:0] digit_i,
    input  logic [NumDigits-1:0][ResidueWidth-1:0] above_i,
    output logic [QuotWidth-1:0]                   quot_o
);

  localparam int unsigned TopBase = (NumDigits - 1) * DigitWidth;
  localparam int unsigned TopWidth = QuotWidth - TopBase;

  `CAL_STATIC_ASSERT(QuotWidth > TopBase && QuotWidth <= NumDigits * DigitWidth,
                     "cal_cdiv_div3_digits quotient width must end in the top digit")

  for (genvar i = 0; i + 1 < NumDigits; i++) begin : g_digit
    assign quot_o[i*DigitWidth+:DigitWidth] = quotient_digit(above_i[i], digit_i[i]);
  end

  // The caller guarantees that the quotient bits above QuotWidth are zero.
  assign quot_o[TopBase+:TopWidth] = TopWidth'(quotient_digit(
      above_i[NumDigits-1], digit_i[NumDigits-1]
  ));

endmodule
