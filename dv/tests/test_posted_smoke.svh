// One posted write from port 0 into the host window
task automatic test_posted_smoke();
  cal_tlp t;
  bit [63:0] addr = HostBase + 64'h0000_3000 + 64'h44;
  reset_block();
  configure();
  wait_links_ready();

  t = make_write(0, addr, 64);
  send(0, t);
  wait_idle(4000);

  if (cal_scoreboard_pkg::writes_checked != 1) begin
    cal_scoreboard_pkg::fail($sformatf("expected one host write, saw %0d", cal_scoreboard_pkg::writes_checked));
  end
  $display("smoke: write to 0x%0h went to channel %0d at 0x%0h", addr, ref_channel(addr), ref_chan_addr(addr));
  check_credits_returned();
  check_error_log();
endtask
