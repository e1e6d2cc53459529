// Receive errors, containment with release, receiver overflow, and a long run of
// dropped TLPs followed by good traffic on the same port
task automatic test_errors();
  cal_tlp t;
  bit [31:0] state;
  int unsigned victim = NumPorts - 1;
  int unsigned waited;
  bit seen;
  reset_block();
  configure(0, 2'd0);   // 128-byte maximum payload
  wait_links_ready();

  // LOGGED ERRORS WITHOUT CONTAINMENT
  for (int p = 0; p < NumPorts; p++) u_apb.apb_write(port_reg(p, 4), 32'h0);
  for (int p = 0; p < NumPorts; p++) begin
    bit [63:0] addr = HostBase + 64'(4096 * (p + 1));
    // Length field larger than the payload
    t = make_write(p, addr, 64);
    void'(t.data.pop_back());
    send(p, t);
    // Payload above the maximum
    send(p, make_write(p, addr, 256));
    // 4 KB crossing
    send(p, make_write(p, addr + 64'hFC0, 128));
    // Poisoned write and poisoned read
    t = make_write(p, addr, 32);
    t.hdr[0][14] = 1'b1;
    send(p, t);
    t = make_read(p, addr, 32, 8'h20);
    t.hdr[0][14] = 1'b1;
    send(p, t);
    // Requester bus outside the secondary to subordinate range
    send(p, make_write(p, addr, 16, 0, {port_sec_bus(p) + 8'h40, 8'h00}));
    send(p, make_read(p, addr, 16, 8'h21, {port_sec_bus(p) + 8'h40, 8'h00}));
    // Traffic class other than 0
    t = make_write(p, addr, 16);
    t.hdr[0][22:20] = 3'd1;
    send(p, t);
    // Error messages
    t = new();
    t.hdr = ref_msg_hdr(3'b000, MsgErrCor, port_rid(p), 8'h0);
    send(p, t);
    t = new();
    t.hdr = ref_msg_hdr(3'b000, MsgErrNonFatal, port_rid(p), 8'h0);
    send(p, t);
    // Unexpected completion
    t = new();
    t.hdr = ref_cpl_hdr(1, port_rid(p), CplSc, 4, {8'h00, 5'(p), 3'h0}, 8'h77, 7'h0, 1);
    t.data.push_back(32'hDEAD_BEEF);
    send(p, t);
    // A good write behind them all
    send(p, make_write(p, addr + 64'h100, 64));
  end
  wait_idle(40000);
  check_credits_returned();
  check_error_log();

  // DROPPED RUN (DR-7)
  // Far more poisoned writes than the port has posted credits, then good writes
  for (int i = 0; i < 300; i++) begin
    t = make_write(0, HostBase + 64'h10_0000 + 64'(128 * (i % 32)), 128);
    t.hdr[0][14] = 1'b1;
    send(0, t);
  end
  for (int i = 0; i < 16; i++) send(0, make_write(0, HostBase + 64'h20_0000 + 64'(128 * i), 128));
  wait_idle(60000);
  check_credits_returned();
  check_error_log();

  // CONTAINMENT AND RELEASE
  // Writes queued ahead of the trigger must still drain, so AW is held while it arrives
  read_port_state(victim, state);
  if (state[1:0] != PortNormal || link_disable[victim]) begin
    cal_scoreboard_pkg::fail($sformatf("port %0d: PORT_STATE 0x%08h before the containment trigger", victim,
                                       state));
  end
  u_apb.apb_write(port_reg(victim, 4), 32'h0000_00A3);
  for (int c = 0; c < NumChannels; c++) mem_hold_aw[c] = 1;
  for (int i = 0; i < 4; i++) send(victim, make_write(victim, HostBase + 64'h2F_0000 + 64'(4096 * i), 64));
  t = make_write(victim, HostBase + 64'h30_0000, 64);
  void'(t.data.pop_back());
  send(victim, t);
  // Sent behind the trigger, so discarded
  for (int i = 0; i < 4; i++) send(victim, make_write(victim, HostBase + 64'h30_1000 + 64'(64 * i), 64));
  wait_link_disable(victim, 100, seen);
  if (!seen) cal_scoreboard_pkg::fail($sformatf("port %0d: link disable not asserted after a malformed TLP", victim));
  else check_disable_delay(victim, t, "containment");
  // The link is down from here, so what was not sent behind the trigger is lost
  drop_unsent(victim);
  for (int c = 0; c < NumChannels; c++) mem_hold_aw[c] = 0;
  wait_idle(20000);
  read_port_state(victim, state);
  if (state[1:0] != PortDrained) begin
    cal_scoreboard_pkg::fail($sformatf("port %0d: state %0d after containment, expected drained", victim,
                                       state[1:0]));
  end
  check_error_log();
  u_apb.apb_write(err_reg(victim, 32'h0C), 32'h1);
  cal_scoreboard_pkg::release_port(victim);
  waited = 0;
  while ((link_disable[victim] || !link_init_seen[victim]) && waited < 500) begin
    @(posedge clk);
    waited++;
  end
  if (!link_init_seen[victim]) cal_scoreboard_pkg::fail("released port never advertised credits again");
  read_port_state(victim, state);
  if (state[1:0] != PortNormal) cal_scoreboard_pkg::fail($sformatf("port state %0d after release", state[1:0]));
  for (int i = 0; i < 8; i++) send(victim, make_write(victim, HostBase + 64'h31_0000 + 64'(64 * i), 64));
  wait_idle(20000);
  check_credits_returned();

  // RECEIVER OVERFLOW
  // Host writes are held at AW until the posted credits run out, then one more is sent.
  // Port 0's triggers were cleared at the start, so the overflow trigger is enabled again.
  u_apb.apb_write(port_reg(0, 4), 32'h0000_00A3);
  for (int c = 0; c < NumChannels; c++) mem_hold_aw[c] = 1;
  exhaust_posted(0, HostBase + 64'h40_0000, 64, seen);
  if (!seen) begin
    $display("overflow: port 0 still has %0d posted header credits with AW held", fc_adv[0][FcPh] - fc_used[0][FcPh]);
    cal_scoreboard_pkg::fail("posted credits were not exhausted, so no overflow could be sent");
  end else begin
    t = make_write(0, HostBase + 64'h41_0000, 32);
    t.ignore_credits = 1;
    send(0, t);
    wait_cycles(50);
    if (!link_disable[0]) cal_scoreboard_pkg::fail("receiver overflow did not contain the port");
  end
  for (int c = 0; c < NumChannels; c++) mem_hold_aw[c] = 0;
  wait_idle(40000);
  check_error_log();
endtask
