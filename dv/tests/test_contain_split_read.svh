// Containment of the target half-way through a 512-byte split peer read, with its third
// completion held at the target behind a host write whose AW is held
task automatic test_contain_split_read();
  int unsigned requester = 0;
  int unsigned target = NumPorts - 1;
  bit [63:0] held = host_page(target, 0, 0);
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

  rd = make_read(requester, 64'(peer_base(target)) + 64'h400, 512, 8'h41);
  send(requester, rd);
  wait_tx_match(target, rd.hdr, 2000, idx);
  if (idx < 0) cal_scoreboard_pkg::fail("contain_split_read: the peer read never reached its target");
  split_cpls(target, rd, cpls);

  // First half reaches the requester
  send(target, cpls[0]);
  send(target, cpls[1]);
  wait_tx_match(requester, cpls[1].hdr, 2000, idx);
  if (idx < 0) cal_scoreboard_pkg::fail("contain_split_read: the first half never reached the requester");

  // Third completion behind a held host write, then the trigger, then the last completion
  mem_hold_aw[0] = 1;
  send(target, make_write(target, held, 64));
  send(target, cpls[2]);
  t = trigger_tlp(target, TrigMalformed, held + 64'h100);
  send(target, t);
  send(target, cpls[3]);
  wait_link_disable(target, 400, seen);
  if (!seen) cal_scoreboard_pkg::fail("contain_split_read: no link disable after the trigger");
  else check_disable_delay(target, t, "contain_split_read");
  drop_unsent(target);
  wait_cycles(AnswerLimit + 40);
  check_closed_read("contain_split_read", requester, port_rid(requester), 8'h41, 512, t.cycle, 0);

  // The held write lands once, the port drains and comes back
  mem_hold_aw[0] = 0;
  wait_port_state(target, PortDrained, DrainedBound, at, state);
  if (at == 0) cal_scoreboard_pkg::fail($sformatf("contain_split_read: not drained, PORT_STATE 0x%08h", state));
  release_and_check(target, "contain_split_read");
  wait_port_state(target, PortNormal, 2000, at, state);
  if (at == 0) cal_scoreboard_pkg::fail("contain_split_read: not normal after release");
  wait_idle(20000);
  check_credits_returned();
  check_error_log();
endtask
