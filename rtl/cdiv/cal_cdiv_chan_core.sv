// Channel and channel page of a page number, combinational.
`include "cal_assert.svh"

module cal_cdiv_chan_core #(
    parameter int unsigned NumChannels = 6
) (
    input  logic [35:0] page_i,
    output logic [ 2:0] chan_o,
    output logic [35:0] quot_o
);

  localparam int unsigned PageWidth = 36;
  localparam int unsigned Shift = (NumChannels == 6) ? 1 : 0;
  localparam int unsigned DividendWidth = PageWidth - Shift;

  `CAL_STATIC_ASSERT(NumChannels == 6 || NumChannels == 3,
                     "cal_cdiv_chan_core supports 6 or 3 channels only")

  logic [DividendWidth-1:0] quot;

  // CHANNEL
  cal_cdiv_chan_rem #(
      .NumChannels(NumChannels)
  ) u_chan (
      .page_i(page_i),
      .chan_o(chan_o)
  );

  // QUOTIENT
  cal_cdiv_div3_core #(
      .Width(DividendWidth)
  ) u_div3 (
      .value_i(page_i[PageWidth-1:Shift]),
      .quot_o (quot)
  );

  assign quot_o = PageWidth'(quot);

endmodule
