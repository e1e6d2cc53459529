// CPU slave accepts nothing during reset and in the first cycle after it
task automatic test_cpu_reset();
  rst_n <= 1'b0;
  wait_cycles(16);
  rst_n <= 1'b1;
  reset_cycle = cycle + 1;
  // The models check the reset cycles; the release takes two flops
  @(posedge clk);
  if (cpu_awready || cpu_wready || cpu_arready) begin
    cal_scoreboard_pkg::fail("CPU slave ready in the first cycle after reset");
  end
  wait_cycles(64);
  if (cpu_bvalid || cpu_rvalid) cal_scoreboard_pkg::fail("CPU slave response valid without a request");
endtask
