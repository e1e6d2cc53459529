// Residues modulo 3 of every leading part of a dividend, by a parallel-prefix tree.
`include "cal_assert.svh"

module cal_cdiv_div3_scan
  import cal_cdiv_lut_pkg::*;
#(
    parameter int unsigned NumDigits = 9
) (
    input  logic [NumDigits-1:0][ResidueWidth-1:0] residue_i,
    output logic [NumDigits-1:0][ResidueWidth-1:0] prefix_o    // digits NumDigits-1 down to i
);

  localparam int unsigned NumLevels = $clog2(NumDigits);

  `CAL_STATIC_ASSERT(NumDigits >= 2, "cal_cdiv_div3_scan needs at least two digits")

  logic [NumLevels:0][NumDigits-1:0][ResidueWidth-1:0] span;

  assign span[0] = residue_i;

  // KOGGE-STONE LEVELS
  for (genvar level = 0; level < NumLevels; level++) begin : g_level
    localparam int unsigned Distance = 1 << level;
    for (genvar i = 0; i < NumDigits; i++) begin : g_node
      if (i + Distance < NumDigits) begin : g_join
        assign span[level+1][i] = residue_join(span[level][i+Distance], span[level][i]);
      end else begin : g_pass
        assign span[level+1][i] = span[level][i];
      end
    end
  end

  assign prefix_o = span[NumLevels];

endmodule
