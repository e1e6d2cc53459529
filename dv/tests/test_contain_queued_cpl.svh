// Containment of the target while the first 256 bytes of a 512-byte peer read wait at the
// requester's egress port behind host read data
task automatic test_contain_queued_cpl();
  int unsigned requester = 0;
  int unsigned target = NumPorts - 1;
  longint unsigned at;
  bit [31:0] state;
  cal_tlp rd;
  cal_tlp t;
  cal_tlp cpls[$];
  int idx;
  bit seen;
  reset_block();
  configure(1);
  wait_links_ready();
  cam_open_all();
  link_tx_rate_model[requester] = 1;

  rd = make_read(requester, 64'(peer_base(target)) + 64'h800, 512, 8'h52);
  send(requester, rd);
  wait_tx_match(target, rd.hdr, 2000, idx);
  if (idx < 0) cal_scoreboard_pkg::fail("contain_queued_cpl: the peer read never reached its target");
  split_cpls(target, rd, cpls);

  // 2 KB of host read data ahead of the peer completions at the requester's egress
  for (int i = 0; i < 4; i++) send(requester, make_read(requester, host_page(requester, i, i % NumChannels), 512, 8'(i)));
  for (int w = 0; w < 2000 && link_send_q[requester].size() != 0; w++) @(posedge clk);
  for (int w = 0; w < 400; w++) begin
    int cpls_out = 0;
    foreach (link_tx_rec[requester][i]) cpls_out += ref_class(link_tx_rec[requester][i].hdr) == ClassCpl;
    if (cpls_out != 0) break;
    @(posedge clk);
  end

  // First half queued behind that data, then the trigger
  send(target, cpls[0]);
  send(target, cpls[1]);
  t = trigger_tlp(target, TrigMalformed, host_page(target, 0, 1));
  send(target, t);
  wait_link_disable(target, 400, seen);
  if (!seen) cal_scoreboard_pkg::fail("contain_queued_cpl: no link disable after the trigger");
  else check_disable_delay(target, t, "contain_queued_cpl");
  drop_unsent(target);
  wait_cycles(AnswerLimit + 40);
  check_closed_read("contain_queued_cpl", requester, port_rid(requester), 8'h52, 512, t.cycle, 0);

  wait_port_state(target, PortDrained, DrainedBound, at, state);
  if (at == 0) cal_scoreboard_pkg::fail($sformatf("contain_queued_cpl: not drained, PORT_STATE 0x%08h", state));
  release_and_check(target, "contain_queued_cpl");
  wait_port_state(target, PortNormal, 2000, at, state);
  if (at == 0) cal_scoreboard_pkg::fail("contain_queued_cpl: not normal after release");
  wait_idle(20000);
  check_credits_returned();
  check_error_log();
endtask
