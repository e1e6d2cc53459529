// 130 writes to channel 0 with B held: at most 127 may be outstanding, because 128
// would make the 7-bit issued and completed counters equal
task automatic test_order_outstanding_limit();
  localparam int unsigned Writes = 130;
  localparam int unsigned Limit = 127;
  reset_block();
  configure();
  wait_links_ready();
  order_monitor_start();

  mem_hold_b[0] = 1;
  for (int i = 0; i < Writes; i++) send(0, make_write(0, order_host_addr(0, 0, 4 * i), 4));
  send(0, make_write(0, order_host_addr(1, 0), 4));
  wait_cycles(2000);
  $display("outstanding_limit: %0d channel 0 AWs after 2000 cycles with B held", order_aw_cycle[0].size());
  if (order_aw_cycle[0].size() > Limit) begin
    cal_scoreboard_pkg::fail($sformatf("%0d writes outstanding on channel 0, limit %0d", order_aw_cycle[0].size(),
                                       Limit));
  end
  if (order_aw_cycle[1].size() != 0) begin
    cal_scoreboard_pkg::fail($sformatf("channel 1 AW at %0d with channel 0 writes unanswered", order_aw_cycle[1][0]));
  end

  mem_hold_b[0] = 0;
  wait_idle(20000);
  if (order_max_open[0] > Limit) begin
    cal_scoreboard_pkg::fail($sformatf("at most %0d writes may be outstanding on channel 0, saw %0d", Limit,
                                       order_max_open[0]));
  end
  if (order_aw_cycle[0].size() != Writes || order_b_cycle[0].size() != Writes || order_aw_cycle[1].size() != 1)
  begin
    cal_scoreboard_pkg::fail($sformatf("%0d AWs and %0d Bs on channel 0, %0d AWs on channel 1", order_aw_cycle[0].size(),
                                       order_b_cycle[0].size(), order_aw_cycle[1].size()));
  end else begin
    $display("outstanding_limit: most open %0d, AW %0d at %0d after the first B at %0d, channel 1 AW at %0d after the last B at %0d",
             order_max_open[0], Limit + 1, order_aw_cycle[0][Limit], order_b_cycle[0][0], order_aw_cycle[1][0],
             order_b_cycle[0][Writes - 1]);
    if (order_aw_cycle[0][Limit] <= order_b_cycle[0][0]) begin
      cal_scoreboard_pkg::fail("write 128 issued before the first B");
    end
    if (order_aw_cycle[1][0] <= order_b_cycle[0][Writes - 1]) begin
      cal_scoreboard_pkg::fail("channel 1 AW did not follow the last channel 0 B");
    end
  end
  check_credits_returned();
  check_error_log();
endtask
