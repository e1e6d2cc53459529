// Two-entry skid buffer that registers valid, data and ready.
`include "cal_assert.svh"

module cal_skid #(
    parameter int unsigned Width = 8
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic [Width-1:0] in_data_i,
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [Width-1:0] out_data_o
);

  logic out_valid_q;
  logic [Width-1:0] out_data_q;
  logic skid_valid_q;
  logic [Width-1:0] skid_data_q;

  assign in_ready_o  = !skid_valid_q;
  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      if (!out_valid_q || out_ready_i) begin
        out_valid_q  <= skid_valid_q || in_valid_i;
        skid_valid_q <= 1'b0;
      end else if (in_valid_i && !skid_valid_q) begin
        skid_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!out_valid_q || out_ready_i) begin
      out_data_q <= skid_valid_q ? skid_data_q : in_data_i;
    end
    if (in_valid_i && in_ready_o && out_valid_q && !out_ready_i) begin
      skid_data_q <= in_data_i;
    end
  end

  `CAL_ASSERT_HANDSHAKE(skid_out_stable, out_valid_o, out_ready_i, out_data_o)

endmodule
