// Block reset with traffic in flight, models reset with it, then an access in the
// first cycle after reset ends
task automatic test_reset_mid_traffic();
  bit [31:0] id;
  reset_block();
  configure();
  for (int c = 0; c < NumChannels; c++) begin
    mem_b_latency[c] = 30;
    mem_w_stall_pct[c] = 20;
  end
  wait_links_ready();

  for (int i = 0; i < 40; i++) begin
    for (int p = 0; p < NumPorts; p++) send(p, make_write(p, HostBase + 64'(4096 * (i + 64 * p)), 256));
  end
  wait_cycles(300 + $urandom % 200);

  // Reset in mid-traffic; everything in flight is lost with it. The reset is
  // asserted only while a W beat is held by a stall, because the beat then stays
  // valid into the next cycle and the reset lands on a streaming W channel
  // whichever side of the edge the values are read.
  for (int i = 0; (mem_wvalid & ~mem_wready) == '0; i++) begin
    if (i == 5000) begin
      cal_scoreboard_pkg::fail("no stalled W beat within 5000 cycles to reset on");
      break;
    end
    @(posedge clk);
  end
  rst_n <= 1'b0;
  for (int p = 0; p < NumPorts; p++) link_send_q[p].delete();
  wait_cycles(5);
  cal_scoreboard_pkg::clear();
  cfg.reset();
  defaults();
  wait_cycles(5);
  rst_n <= 1'b1;
  reset_cycle = cycle + 1;

  // APB access started in the first cycle after reset ends
  u_apb.apb_read(16'h000, id);
  if (id != 32'h4341_4C52) cal_scoreboard_pkg::fail($sformatf("ID register 0x%08h after reset", id));

  wait_links_ready();
  configure();
  for (int p = 0; p < NumPorts; p++) send(p, make_write(p, HostBase + 64'(4096 * (3 + 64 * p)) + 64'h20, 200));
  wait_idle(20000);
  check_credits_returned();
  check_error_log();
endtask
