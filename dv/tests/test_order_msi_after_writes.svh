// An MSI queued behind strict and RO writes fanned over every channel, first with
// one fast channel, then with a different B latency on each channel
task automatic order_msi_round(int unsigned port, int unsigned round);
  longint unsigned msi_at;
  longint unsigned last_b = 0;
  int unsigned earlier = dbl_rec_cycle.size();
  int unsigned waited = 0;

  // RO and strict 256-byte writes on every channel, then the MSI
  for (int c = 0; c < NumChannels; c++) begin
    for (int k = 0; k < 2; k++) begin
      cal_tlp t = make_write(port, order_host_addr(c, 2 * round + k, 256 * k), 256, k == 0);
      send(port, t);
      order_msi_watch.push_back(t);
      order_msi_b_due[c]++;
    end
  end
  send(port, make_msi(port, round));

  while (dbl_rec_cycle.size() == earlier && waited < 20000) begin
    @(posedge clk);
    waited++;
  end
  if (dbl_rec_cycle.size() == earlier) begin
    cal_scoreboard_pkg::fail($sformatf("round %0d: no MSI at the doorbell", round));
    return;
  end
  msi_at = dbl_rec_cycle[earlier];
  for (int c = 0; c < NumChannels; c++) begin
    if (order_b_cycle[c].size() != 0 && order_b_cycle[c][$] > last_b) last_b = order_b_cycle[c][$];
  end
  $display("msi_after_writes: round %0d, last B at %0d, doorbell AW at %0d", round, last_b, msi_at);
endtask

task automatic test_order_msi_after_writes();
  int unsigned spread[MaxChannels] = '{360, 64, 290, 120, 220, 170};
  reset_block();
  configure();
  wait_links_ready();
  order_monitor_start();

  // Channel 0 answers after 64 cycles and the others after 300
  for (int c = 0; c < NumChannels; c++) mem_b_latency[c] = (c == 0) ? 64 : 300;
  order_msi_round(0, 0);
  wait_idle(20000);

  // A different latency on each channel, the longest on the first channel written
  for (int c = 0; c < NumChannels; c++) mem_b_latency[c] = spread[c];
  order_msi_round(0, 1);
  wait_idle(20000);

  if (order_msi_seen != 2 || cal_scoreboard_pkg::msis_checked != 2) begin
    cal_scoreboard_pkg::fail($sformatf("expected 2 MSIs, saw %0d at AW and %0d checked", order_msi_seen,
                                       cal_scoreboard_pkg::msis_checked));
  end
  check_credits_returned();
  check_error_log();
endtask
