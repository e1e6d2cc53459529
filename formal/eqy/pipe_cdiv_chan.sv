// Proof harness: the channel pipeline returns its combinational core's results at its latencies.
module pipe_cdiv_chan #(
    parameter int unsigned NumChannels = 6
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        valid_i,
    input logic [35:0] page_i
);

  logic        chan_valid;
  logic [ 2:0] chan;
  logic        quot_valid;
  logic [35:0] quot;

  cal_cdiv_chan #(
      .NumChannels(NumChannels)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (valid_i),
      .page_i      (page_i),
      .chan_valid_o(chan_valid),
      .chan_o      (chan),
      .quot_valid_o(quot_valid),
      .quot_o      (quot)
  );

  // INPUT HISTORY
  logic        started_q;
  logic        valid1_q;
  logic        valid2_q;
  logic [35:0] page1_q;
  logic [35:0] page2_q;

  initial started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    valid1_q  <= rst_ni && valid_i;
    valid2_q  <= rst_ni && valid1_q;
    page1_q   <= page_i;
    page2_q   <= page1_q;
  end

  // REFERENCE CORES
  logic [ 2:0] chan_ref;
  logic [35:0] quot_unused;
  logic [ 2:0] chan_unused;
  logic [35:0] quot_ref;

  cal_cdiv_chan_core #(
      .NumChannels(NumChannels)
  ) u_ref1 (
      .page_i(page1_q),
      .chan_o(chan_ref),
      .quot_o(quot_unused)
  );

  cal_cdiv_chan_core #(
      .NumChannels(NumChannels)
  ) u_ref2 (
      .page_i(page2_q),
      .chan_o(chan_unused),
      .quot_o(quot_ref)
  );

  // CHECKS
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assert (chan_valid == (rst_ni && valid1_q));
      assert (quot_valid == (rst_ni && valid2_q));
      if (chan_valid) begin
        assert (chan == chan_ref);
      end
      if (quot_valid) begin
        assert (quot == quot_ref);
      end
    end
  end

endmodule
