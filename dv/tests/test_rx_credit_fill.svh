// A stalled port filled to its posted credits with 144-byte writes, each of
// which starts a new 32-byte beat, must keep every payload intact.
task automatic test_rx_credit_fill();
  int unsigned writes;
  int unsigned expected;
  reset_block();
  configure();
  wait_links_ready();

  // Hold AW on every channel so nothing leaves the posted queue
  for (int c = 0; c < NumChannels; c++) mem_hold_aw[c] = 1;

  // 28 writes of 144 bytes fit in one page without crossing it
  writes = 0;
  for (int page = 0; page < 3; page++) begin
    for (int i = 0; i < 28; i++) begin
      send(0, make_write(0, HostBase + 64'h40_0000 + 64'(4096 * page) + 64'(144 * i), 144));
      writes++;
    end
  end

  // Let the link spend every credit it is given
  wait_cycles(3000);
  expected = fc_adv[0][FcPd] / 9;
  if (fc_adv[0][FcPh] < expected) expected = fc_adv[0][FcPh];
  if (link_send_q[0].size() + expected < writes) begin
    cal_scoreboard_pkg::fail($sformatf("port 0 sent %0d writes while stalled, credits allow %0d",
                                       writes - link_send_q[0].size(), expected));
  end
  $display("credit fill: %0d of %0d writes sent while stalled (PH %0d, PD %0d advertised)",
           writes - link_send_q[0].size(), writes, fc_adv[0][FcPh], fc_adv[0][FcPd]);

  for (int c = 0; c < NumChannels; c++) mem_hold_aw[c] = 0;
  wait_idle(40000);
  if (cal_scoreboard_pkg::writes_checked != writes) begin
    cal_scoreboard_pkg::fail($sformatf("expected %0d host writes, saw %0d", writes,
                                       cal_scoreboard_pkg::writes_checked));
  end
  check_credits_returned();
  check_error_log();
endtask
