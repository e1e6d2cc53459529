// Reference nanosecond conversion written with the multiply and divide operators.
module gold_cdiv_ns (
    input  logic [63:0] cycles_i,
    output logic [66:0] ns_o
);

  logic [68:0] product;

  assign product = 69'(cycles_i) * 69'd25;
  assign ns_o = 67'(product / 69'd9);

endmodule
