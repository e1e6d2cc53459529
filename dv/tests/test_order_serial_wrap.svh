// 65 writes outstanding on channel 0, one more than a serial compare of 7-bit
// counters can order, then a strict write to channel 1
task automatic test_order_serial_wrap();
  localparam int unsigned Held = 65;
  reset_block();
  configure();
  wait_links_ready();
  order_monitor_start();

  mem_hold_b[0] = 1;
  for (int i = 0; i < Held; i++) send(0, make_write(0, order_host_addr(0, 0, 4 * i), 4));
  send(0, make_write(0, order_host_addr(1, 0), 4));
  order_wait_aw(0, Held, 5000, "serial_wrap");
  wait_cycles(300);
  if (order_aw_cycle[1].size() != 0) begin
    cal_scoreboard_pkg::fail($sformatf("channel 1 AW at %0d with %0d channel 0 writes unanswered",
                                       order_aw_cycle[1][0], Held - order_b_cycle[0].size()));
  end

  // Bs one a cycle
  mem_hold_b[0] = 0;
  wait_idle(20000);
  if (order_aw_cycle[1].size() != 1 || order_b_cycle[0].size() != Held) begin
    cal_scoreboard_pkg::fail($sformatf("%0d AWs on channel 1 and %0d Bs on channel 0, expected 1 and %0d",
                                       order_aw_cycle[1].size(), order_b_cycle[0].size(), Held));
  end else begin
    $display("serial_wrap: last channel 0 B at %0d, channel 1 AW at %0d", order_b_cycle[0][Held - 1],
             order_aw_cycle[1][0]);
    if (order_aw_cycle[1][0] <= order_b_cycle[0][Held - 1]) begin
      cal_scoreboard_pkg::fail("channel 1 AW did not follow the last channel 0 B");
    end
  end
  check_credits_returned();
  check_error_log();
endtask
