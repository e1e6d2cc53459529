// Remainder modulo 3 by a binary tree of residue tables, without a quotient.
`include "cal_assert.svh"

module cal_cdiv_rem3_tree
  import cal_cdiv_lut_pkg::*;
#(
    parameter int unsigned Width = 36
) (
    input  logic [       Width-1:0] value_i,
    output logic [ResidueWidth-1:0] rem_o
);

  localparam int unsigned NumDigits = (Width + DigitWidth - 1) / DigitWidth;
  localparam int unsigned PadWidth = NumDigits * DigitWidth;
  localparam int unsigned NumLevels = $clog2(NumDigits);

  `CAL_STATIC_ASSERT(Width > DigitWidth, "cal_cdiv_rem3_tree needs more than one digit")

  logic [PadWidth-1:0] padded;
  logic [NumLevels:0][NumDigits-1:0][ResidueWidth-1:0] node;

  assign padded = PadWidth'(value_i);

  // LEAF TABLES
  cal_cdiv_digit_residue #(
      .NumDigits(NumDigits)
  ) u_leaf (
      .digit_i  (padded),
      .residue_o(node[0])
  );

  // JOIN TABLES
  // A level keeps ceil(count / 2) nodes; an odd node at the top passes down
  // unchanged, as in an unbalanced tree.
  for (genvar level = 0; level < NumLevels; level++) begin : g_level
    localparam int unsigned Count = (NumDigits + (1 << level) - 1) >> level;
    for (genvar j = 0; j < NumDigits; j++) begin : g_node
      if (2 * j + 1 < Count) begin : g_join
        assign node[level+1][j] = residue_join(node[level][2*j+1], node[level][2*j]);
      end else if (2 * j < Count) begin : g_pass
        assign node[level+1][j] = node[level][2*j];
      end else begin : g_unused
        assign node[level+1][j] = '0;
      end
    end
  end

  assign rem_o = node[NumLevels][0];

endmodule
