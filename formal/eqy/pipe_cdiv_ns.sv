// Proof harness: the nanosecond pipeline returns its combinational core's result after Latency cycles.
module pipe_cdiv_ns (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        valid_i,
    input logic [63:0] cycles_i
);

  localparam int unsigned Latency = 5;

  logic        ns_valid;
  logic [66:0] ns;

  cal_cdiv_ns u_dut (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (valid_i),
      .cycles_i(cycles_i),
      .valid_o (ns_valid),
      .ns_o    (ns)
  );

  // INPUT HISTORY
  logic                     started_q;
  logic [Latency-1:0]       valid_q;
  logic [Latency-1:0][63:0] cycles_q;

  initial started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    valid_q   <= rst_ni ? {valid_q[Latency-2:0], valid_i} : '0;
    cycles_q  <= {cycles_q[Latency-2:0], cycles_i};
  end

  // REFERENCE CORE
  logic [66:0] ns_ref;

  cal_cdiv_ns_core u_ref (
      .cycles_i(cycles_q[Latency-1]),
      .ns_o    (ns_ref)
  );

  // CHECKS
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assert (ns_valid == (rst_ni && valid_q[Latency-1]));
      if (ns_valid) begin
        assert (ns == ns_ref);
      end
    end
  end

endmodule
