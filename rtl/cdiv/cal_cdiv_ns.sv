// Cycle count to nanoseconds, floor(cycles x 25 / 9), in a five-stage pipeline.
`include "cal_assert.svh"

module cal_cdiv_ns
  import cal_cdiv_lut_pkg::*;
#(
    localparam int unsigned Latency = 5
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        valid_i,
    input  logic [63:0] cycles_i,
    output logic        valid_o,
    output logic [66:0] ns_o
);

  localparam int unsigned CycleWidth = 64;
  localparam int unsigned ProductWidth = CycleWidth + 5;
  localparam int unsigned LowWidth = 35;
  localparam int unsigned HighWidth = ProductWidth - LowWidth;
  localparam int unsigned HighInWidth = CycleWidth - LowWidth + 4;
  localparam int unsigned ThirdWidth = ProductWidth - 1;
  localparam int unsigned NsWidth = 67;
  localparam int unsigned NumDigits = (ProductWidth + DigitWidth - 1) / DigitWidth;
  localparam int unsigned PadWidth = NumDigits * DigitWidth;
  localparam int unsigned ThirdDigits = NumDigits - 1;

  logic [Latency-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], valid_i};
    end
  end

  // STAGE 1: LOW PRODUCT
  logic [LowWidth+1:0] low_sum_d;
  logic [LowWidth+1:0] low_sum_q;
  logic [HighInWidth-1:0] cycles_high_q;

  cal_cdiv_mul25_low #(
      .LowWidth(LowWidth)
  ) u_mul_low (
      .cycles_i(cycles_i[LowWidth-1:0]),
      .sum_o   (low_sum_d)
  );

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      low_sum_q     <= low_sum_d;
      cycles_high_q <= cycles_i[CycleWidth-1:LowWidth-4];
    end
  end

  // STAGE 2: HIGH PRODUCT
  logic [HighWidth-1:0] high_sum_d;
  logic [ProductWidth-1:0] product_q;

  cal_cdiv_mul25_high #(
      .CycleWidth(CycleWidth),
      .LowWidth  (LowWidth)
  ) u_mul_high (
      .cycles_i(cycles_high_q),
      .carry_i (low_sum_q[LowWidth+1:LowWidth]),
      .high_o  (high_sum_d)
  );

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      product_q <= {high_sum_d, low_sum_q[LowWidth-1:0]};
    end
  end

  // STAGE 3: PREFIX RESIDUES OF THE PRODUCT
  // The top product digit holds only bit 68, so its quotient digit is zero
  // and it is needed for the residues alone.
  logic [  NumDigits-1:0][  DigitWidth-1:0] digit_d;
  logic [  NumDigits-2:0][ResidueWidth-1:0] residue_d;
  logic [  NumDigits-2:0][ResidueWidth-1:0] above_d;
  logic [ThirdDigits-1:0][  DigitWidth-1:0] digit_q;
  logic [ThirdDigits-1:0][ResidueWidth-1:0] above_q;

  assign digit_d = PadWidth'(product_q);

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
      .prefix_o (above_d)
  );

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      digit_q <= digit_d[ThirdDigits-1:0];
      above_q <= above_d;
    end
  end

  // STAGE 4: FIRST QUOTIENT AND ITS PREFIX RESIDUES
  logic [ThirdWidth-1:0] third_d;
  logic [ThirdDigits-2:0][ResidueWidth-1:0] third_residue_d;
  logic [ThirdDigits-2:0][ResidueWidth-1:0] third_prefix_d;
  logic [ThirdWidth-1:0] third_q;
  logic [ThirdDigits-2:0][ResidueWidth-1:0] third_prefix_q;

  cal_cdiv_div3_digits #(
      .NumDigits(ThirdDigits),
      .QuotWidth(ThirdWidth)
  ) u_digits (
      .digit_i(digit_q),
      .above_i(above_q),
      .quot_o (third_d)
  );

  // The residues of the quotient digits come from their own table on the
  // dividend digits, so the second scan does not wait for the quotient.
  cal_cdiv_div3_quot_residue #(
      .NumDigits(ThirdDigits - 1)
  ) u_third_residue (
      .digit_i  (digit_q[ThirdDigits-1:1]),
      .above_i  (above_q[ThirdDigits-1:1]),
      .residue_o(third_residue_d)
  );

  cal_cdiv_div3_scan #(
      .NumDigits(ThirdDigits - 1)
  ) u_third_scan (
      .residue_i(third_residue_d),
      .prefix_o (third_prefix_d)
  );

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      third_q        <= third_d;
      third_prefix_q <= third_prefix_d;
    end
  end

  // STAGE 5: SECOND QUOTIENT
  logic [NsWidth-1:0] ns_d;
  logic [NsWidth-1:0] ns_q;

  cal_cdiv_div3_digits #(
      .NumDigits(ThirdDigits),
      .QuotWidth(NsWidth)
  ) u_third_digits (
      .digit_i(third_q),
      .above_i({ResidueWidth'(0), third_prefix_q}),
      .quot_o (ns_d)
  );

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      ns_q <= ns_d;
    end
  end

  // OUTPUTS
  assign valid_o = valid_q[Latency-1];
  assign ns_o = ns_q;

  // ASSERTIONS
  `CAL_ASSERT(ns_latency, valid_i |-> ##Latency valid_o)
  `CAL_ASSERT(ns_no_extra, !valid_i |-> ##Latency !valid_o)
  `CAL_ASSERT_KNOWN(ns_known, ns_o, valid_o)

endmodule
