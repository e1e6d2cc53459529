// Channel of a page number (page modulo 6 or 3) from the remainder-only tree.
`include "cal_assert.svh"

module cal_cdiv_chan_rem #(
    parameter int unsigned NumChannels = 6
) (
    input  logic [35:0] page_i,
    output logic [ 2:0] chan_o
);

  localparam int unsigned PageWidth = 36;
  localparam int unsigned ChanWidth = 3;

  `CAL_STATIC_ASSERT(NumChannels == 6 || NumChannels == 3,
                     "cal_cdiv_chan_rem supports 6 or 3 channels only")

  logic [1:0] rem3;

  if (NumChannels == 6) begin : g_by6
    // Divide by 2, then by 3, and rebuild the remainder as 2 * R3 + R2.
    cal_cdiv_rem3_tree #(
        .Width(PageWidth - 1)
    ) u_tree (
        .value_i(page_i[PageWidth-1:1]),
        .rem_o  (rem3)
    );

    assign chan_o = {rem3, page_i[0]};
  end else begin : g_by3
    cal_cdiv_rem3_tree #(
        .Width(PageWidth)
    ) u_tree (
        .value_i(page_i),
        .rem_o  (rem3)
    );

    assign chan_o = ChanWidth'(rem3);
  end

endmodule
