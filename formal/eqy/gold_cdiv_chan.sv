// Reference channel divider written with the divide and modulo operators.
module gold_cdiv_chan #(
    parameter int unsigned NumChannels = 6
) (
    input  logic [35:0] page_i,
    output logic [ 2:0] chan_o,
    output logic [35:0] quot_o
);

  assign chan_o = 3'(page_i % 36'(NumChannels));
  assign quot_o = page_i / 36'(NumChannels);

endmodule
