// Page interleave divider: channel after one cycle, channel page after two.
`include "cal_assert.svh"

module cal_cdiv_chan
  import cal_cdiv_lut_pkg::*;
#(
    parameter int unsigned NumChannels = 6
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        valid_i,
    input  logic [35:0] page_i,
    output logic        chan_valid_o,
    output logic [ 2:0] chan_o,
    output logic        quot_valid_o,
    output logic [35:0] quot_o
);

  localparam int unsigned PageWidth = 36;
  localparam int unsigned ChanWidth = 3;
  localparam int unsigned Shift = (NumChannels == 6) ? 1 : 0;
  localparam int unsigned DividendWidth = PageWidth - Shift;
  localparam int unsigned NumDigits = (DividendWidth + DigitWidth - 1) / DigitWidth;
  localparam int unsigned PadWidth = NumDigits * DigitWidth;

  `CAL_STATIC_ASSERT(NumChannels == 6 || NumChannels == 3,
                     "cal_cdiv_chan supports 6 or 3 channels only")

  // STAGE 1: CHANNEL AND PREFIX RESIDUES
  logic [ChanWidth-1:0] chan_d;
  logic [NumDigits-1:0][DigitWidth-1:0] digit_d;
  logic [NumDigits-2:0][ResidueWidth-1:0] residue_d;
  logic [NumDigits-2:0][ResidueWidth-1:0] prefix_d;

  logic chan_valid_q;
  logic [ChanWidth-1:0] chan_q;
  logic [NumDigits-1:0][DigitWidth-1:0] digit_q;
  logic [NumDigits-2:0][ResidueWidth-1:0] prefix_q;

  cal_cdiv_chan_rem #(
      .NumChannels(NumChannels)
  ) u_chan (
      .page_i(page_i),
      .chan_o(chan_d)
  );

  assign digit_d = PadWidth'(page_i[PageWidth-1:Shift]);

  cal_cdiv_digit_residue #(
      .NumDigits(NumDigits - 1)
  ) u_residue (
      .digit_i  (digit_d[NumDigits-1:1]),
      .residue_o(residue_d)
  );

  cal_cdiv_div3_scan #(
      .NumDigits(NumDigits - 1)
  ) u_scan (
      .residue_i(residue_d),
      .prefix_o (prefix_d)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chan_valid_q <= 1'b0;
    end else begin
      chan_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      chan_q   <= chan_d;
      digit_q  <= digit_d;
      prefix_q <= prefix_d;
    end
  end

  // STAGE 2: QUOTIENT DIGITS
  logic [DividendWidth-1:0] quot_d;

  logic quot_valid_q;
  logic [PageWidth-1:0] quot_q;

  cal_cdiv_div3_digits #(
      .NumDigits(NumDigits),
      .QuotWidth(DividendWidth)
  ) u_digits (
      .digit_i(digit_q),
      .above_i({ResidueWidth'(0), prefix_q}),
      .quot_o (quot_d)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quot_valid_q <= 1'b0;
    end else begin
      quot_valid_q <= chan_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (chan_valid_q) begin
      quot_q <= PageWidth'(quot_d);
    end
  end

  // OUTPUTS
  assign chan_valid_o = chan_valid_q;
  assign chan_o = chan_q;
  assign quot_valid_o = quot_valid_q;
  assign quot_o = quot_q;

  // ASSERTIONS
  `CAL_ASSERT(chan_in_range, chan_valid_o |-> (chan_o < ChanWidth'(NumChannels)))
  `CAL_ASSERT(quot_follows_chan, chan_valid_o |=> quot_valid_o)
  `CAL_ASSERT(quot_only_after_chan, !chan_valid_o |=> !quot_valid_o)
  `CAL_ASSERT_KNOWN(chan_known, chan_o, chan_valid_o)
  `CAL_ASSERT_KNOWN(quot_known, quot_o, quot_valid_o)

endmodule
