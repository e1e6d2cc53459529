// Containment of a port while it transmits a stream of 256-byte peer writes with
// its link's TX ready low in 70% of cycles. Every round counts whether a beat was
// waiting for ready at the flush, and the link model checks that such a beat
// holds until it moves. Rounds alternate between a malformed TLP, with the link
// following link disable, and link down with its trigger enabled.
task automatic test_contain_tx_hold();
  int unsigned sender = 0;
  int unsigned victim = NumPorts - 1;
  int unsigned held = 0;
  longint unsigned at;
  bit [31:0] state;
  bit seen;
  cal_tlp t;
  reset_block();
  configure(1);
  wait_links_ready();
  cam_open_all();
  u_apb.apb_write(port_reg(victim, 4), 32'hFF);
  link_tx_stall_pct[victim] = 70;

  for (int round = 0; round < 12; round++) begin
    bit link_down = round % 2;
    string what = $sformatf("contain_tx_hold round %0d", round);
    bit flushed = 0;
    for (int i = 0; i < 6; i++) begin
      send(sender, make_write(sender, 64'(peer_base(victim)) + 64'h1000 * (round + 1) + 64'(256 * i), 256));
    end
    wait_cycles(60 + 7 * round);

    // Trigger, then watch the flush inside the design
    if (link_down) begin
      link_want_up[victim] = 0;
      cal_scoreboard_pkg::contain_port(victim);
      expect_error_nohdr(victim, ErrLinkDown);
    end else begin
      t = trigger_tlp(victim, TrigMalformed, host_page(victim, round, 1));
      send(victim, t);
    end
    for (int w = 0; w < 400 && !flushed; w++) begin
      @(negedge clk);
      if (dut.port_ctl[victim].flush) begin
        flushed = 1;
        if (dut.link_tx_o[victim].valid && !dut.link_tx_ready_i[victim]) held++;
      end
    end
    if (!flushed) cal_scoreboard_pkg::fail($sformatf("%s: no flush", what));
    wait_link_disable(victim, 100, seen);
    if (!seen) cal_scoreboard_pkg::fail($sformatf("%s: no link disable", what));
    drop_unsent(victim);

    wait_port_state(victim, PortDrained, DrainedBound, at, state);
    if (at == 0) cal_scoreboard_pkg::fail($sformatf("%s: not drained, PORT_STATE 0x%08h", what, state));
    link_want_up[victim] = 1;
    release_and_check(victim, what);
    wait_port_state(victim, PortNormal, 4000, at, state);
    if (at == 0) cal_scoreboard_pkg::fail($sformatf("%s: not normal again, PORT_STATE 0x%08h", what, state));
    cal_scoreboard_pkg::release_port(victim);
    wait_idle(20000);
  end
  $display("contain_tx_hold: a beat waited for ready at the flush in %0d of 12 rounds", held);
  if (held == 0) cal_scoreboard_pkg::fail("contain_tx_hold: no round had a beat waiting for ready at the flush");
  link_tx_stall_pct[victim] = 0;
  check_credits_returned();
  check_error_log();
endtask
