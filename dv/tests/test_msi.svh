// MSIs queued behind writes fanned over every channel
task automatic test_msi();
  reset_block();
  configure();
  for (int c = 0; c < NumChannels; c++) begin
    mem_b_latency[c] = 20 + 30 * c;
    mem_reorder[c] = 1;
  end
  wait_links_ready();

  for (int round = 0; round < 8; round++) begin
    for (int p = 0; p < NumPorts; p++) begin
      // One write on each channel, then an MSI that must wait for every B
      for (int c = 0; c < NumChannels; c++) begin
        bit [63:0] addr = HostBase + 64'(4096 * (NumChannels * (round + 1) + c)) + 64'(512 * p);
        send(p, make_write(p, addr, 256, round[0]));
      end
      send(p, make_msi(p, round));
    end
  end
  wait_idle(100000);
  if (cal_scoreboard_pkg::msis_checked != 8 * NumPorts) begin
    cal_scoreboard_pkg::fail($sformatf("expected %0d MSIs, saw %0d", 8 * NumPorts,
                                       cal_scoreboard_pkg::msis_checked));
  end
  check_credits_returned();
  check_error_log();
endtask
