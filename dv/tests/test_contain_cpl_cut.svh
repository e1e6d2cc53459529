// Link down of a port, with its trigger enabled, while a host read completion is
// being pushed into the port's egress queue. The link goes down 0 to 9 cycles after
// the completion's first beat is taken. In every round a peer write of another port
// to the contained port must be discarded, the sender's strictly ordered host write
// behind it must reach its AXI port, and the port must drain.
task automatic contain_cpl_cut_round(int unsigned sender, int unsigned victim, int unsigned delay,
                                     int unsigned round);
  string what = $sformatf("contain_cpl_cut delay %0d", delay);
  bit [63:0] behind = host_page(sender, round, 0);
  longint unsigned base_aw;
  longint unsigned start_at = 0;
  longint unsigned at;
  bit [31:0] state;
  bit seen;
  cal_tlp wr;

  u_apb.apb_write(port_reg(victim, 4), 32'hFF);
  link_follow_disable[victim] = 1;
  send(victim, make_read(victim, host_page(victim, round, 1), 512, 8'(round)));

  // First beat of a completion taken by the victim's egress queue
  for (int w = 0; w < 4000 && start_at == 0; w++) begin
    @(negedge clk);
    if (dut.drd_push_valid[victim] && dut.drd_push_ready[victim] && dut.drd_push[victim].sop &&
        !dut.drd_push[victim].eop) begin
      start_at = cal_scoreboard_pkg::now;
    end
  end
  if (start_at == 0) begin
    cal_scoreboard_pkg::fail($sformatf("%s: no completion pushed to port %0d", what, victim));
    return;
  end
  wait_cycles(delay);
  link_want_up[victim] = 0;
  cal_scoreboard_pkg::contain_port(victim);
  expect_error_nohdr(victim, ErrLinkDown);
  wait_link_disable(victim, 100, seen);
  if (!seen) cal_scoreboard_pkg::fail($sformatf("%s: no link disable", what));
  drop_unsent(victim);

  // A peer write to the contained port, then a strictly ordered host write
  base_aw = mem_aw_count[0];
  wr = make_write(sender, 64'(peer_base(victim)) + 64'h1000 * (round + 1), 128);
  send(sender, wr);
  send(sender, make_write(sender, behind, 64));
  for (int w = 0; w < 2000 && mem_aw_count[0] == base_aw; w++) @(posedge clk);
  if (mem_aw_count[0] == base_aw) cal_scoreboard_pkg::fail($sformatf("%s: the host write behind the peer write got no AW", what));

  wait_port_state(victim, PortDrained, DrainedBound, at, state);
  if (at == 0) cal_scoreboard_pkg::fail($sformatf("%s: not drained, PORT_STATE 0x%08h", what, state));
  $display("%s: link down %0d cycles after the completion's first beat, drained %0d cycles later", what,
           longint'(link_disable_rise[victim]) - longint'(start_at), at - link_disable_rise[victim]);

  link_want_up[victim] = 1;
  release_and_check(victim, what);
  wait_port_state(victim, PortNormal, 4000, at, state);
  if (at == 0) cal_scoreboard_pkg::fail($sformatf("%s: not normal again, PORT_STATE 0x%08h", what, state));
  cal_scoreboard_pkg::release_port(victim);
  wait_idle(20000);

  // The peer write never leaves the victim
  foreach (link_tx_rec[victim][i]) begin
    if (link_tx_rec[victim][i].hdr == wr.hdr) begin
      cal_scoreboard_pkg::fail($sformatf("%s: the peer write left port %0d at cycle %0d", what, victim,
                                         link_tx_rec[victim][i].cycle));
    end
  end
  check_credits_returned();
  check_error_log();
endtask

task automatic test_contain_cpl_cut();
  int unsigned sender = 0;
  int unsigned victim = NumPorts - 1;
  reset_block();
  configure(1);
  wait_links_ready();
  cam_open_all();
  for (int delay = 0; delay < 10; delay++) contain_cpl_cut_round(sender, victim, delay, delay);
endtask
