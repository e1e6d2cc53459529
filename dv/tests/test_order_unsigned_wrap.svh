// Channel 0 counters brought to 126, three held writes that wrap the issued count,
// then a strict write to channel 1, which an unsigned compare would let pass
task automatic test_order_unsigned_wrap();
  localparam int unsigned First = 126;
  localparam int unsigned Held = 3;
  reset_block();
  configure();
  wait_links_ready();
  order_monitor_start();

  mem_b_latency[0] = 4;
  for (int i = 0; i < First; i++) send(0, make_write(0, order_host_addr(0, 0, 4 * i), 4));
  order_wait_b(0, First, 5000, "unsigned_wrap");

  mem_hold_b[0] = 1;
  for (int i = 0; i < Held; i++) send(0, make_write(0, order_host_addr(0, 0, 4 * (First + i)), 4));
  order_wait_aw(0, First + Held, 2000, "unsigned_wrap");
  send(0, make_write(0, order_host_addr(1, 0), 4));
  wait_cycles(300);
  if (order_aw_cycle[1].size() != 0) begin
    cal_scoreboard_pkg::fail($sformatf("channel 1 AW at %0d with %0d channel 0 writes unanswered",
                                       order_aw_cycle[1][0], First + Held - order_b_cycle[0].size()));
  end

  mem_hold_b[0] = 0;
  wait_idle(20000);
  if (order_aw_cycle[1].size() != 1 || order_b_cycle[0].size() != First + Held) begin
    cal_scoreboard_pkg::fail($sformatf("%0d AWs on channel 1 and %0d Bs on channel 0, expected 1 and %0d",
                                       order_aw_cycle[1].size(), order_b_cycle[0].size(), First + Held));
  end else begin
    $display("unsigned_wrap: last channel 0 B at %0d, channel 1 AW at %0d", order_b_cycle[0][First + Held - 1],
             order_aw_cycle[1][0]);
    if (order_aw_cycle[1][0] <= order_b_cycle[0][First + Held - 1]) begin
      cal_scoreboard_pkg::fail("channel 1 AW did not wait for the last 3 channel 0 Bs");
    end
  end
  check_credits_returned();
  check_error_log();
endtask
