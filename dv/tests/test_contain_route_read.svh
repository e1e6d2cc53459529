// Peer reads for a port that enter their requester's route pipeline in each cycle
// from 6 before to 6 after the port's containment trigger. Each read must get one
// UR and reach no port after the containment. A read that entered the route no
// later than the flush must also be answered before the port is drained: its UR
// must have been taken by the error unit, which then owes it to the requester
// whatever the contained port does. The flush, the route take, the UR hand-off
// and the drained state are seen inside the design, because they are a few
// cycles apart.

// Flush of the victim, route take of the read, hand-off of its UR to the error
// unit and the drained state, sampled inside the design
task automatic contain_route_read_watch(int unsigned requester, int unsigned victim, bit [7:0] tag, cal_tlp rd,
                                        output longint unsigned flush_at, output longint unsigned take_at,
                                        output longint unsigned taken_at, output longint unsigned drained_at);
  flush_at = 0;
  take_at = 0;
  taken_at = 0;
  drained_at = 0;
  for (int w = 0; w < DrainedBound + 400 && (drained_at == 0 || taken_at == 0); w++) begin
    @(negedge clk);
    if (dut.port_ctl[victim].flush && flush_at == 0) flush_at = cal_scoreboard_pkg::now;
    if (dut.rx_route_valid[requester] && dut.rx_route_ready[requester] &&
        dut.rx_route_req[requester].hdr == rd.hdr && take_at == 0) begin
      take_at = cal_scoreboard_pkg::now;
    end
    if (taken_at == 0 && ((dut.rx_syn_valid[requester] && dut.rx_syn_ready[requester] &&
                           dut.rx_syn[requester].tag == tag) ||
                          (dut.order_syn_valid[requester] && dut.order_syn_ready[requester] &&
                           dut.order_syn[requester].tag == tag) ||
                          (dut.drd_syn_valid && dut.drd_syn_ready && dut.drd_syn.tag == tag &&
                           32'(dut.drd_syn.port) == requester))) begin
      taken_at = cal_scoreboard_pkg::now;
    end
    if (dut.port_ctl[victim].state == PortDrained && drained_at == 0) drained_at = cal_scoreboard_pkg::now;
  end
endtask

task automatic contain_route_read_round(int unsigned requester, int unsigned victim, int delay, int unsigned round,
                                        ref bit offsets[int]);
  string what = $sformatf("contain_route_read delay %0d", delay);
  bit [7:0] tag = 8'(32 + round);
  int unsigned base_tx[MaxPorts];
  longint unsigned drained_at = 0;
  longint unsigned flush_at = 0;
  longint unsigned take_at = 0;
  longint unsigned taken_at = 0;
  longint unsigned ur_at = 0;
  longint signed offset;
  int unsigned urs = 0;
  int unsigned others = 0;
  longint unsigned at;
  bit [31:0] state;
  bit seen;
  cal_tlp rd;
  cal_tlp t;

  for (int p = 0; p < NumPorts; p++) base_tx[p] = link_tx_rec[p].size();
  rd = make_read(requester, 64'(peer_base(victim)) + 64'h1000 * (round + 1) + 64'h40, 64, tag);
  t = trigger_tlp(victim, TrigMalformed, host_page(victim, round, 0));

  fork
    // The trigger has two beats and the read one, so the read's last beat comes
    // delay - 1 cycles after the trigger's
    begin
      if (delay < 0) begin
        send(requester, rd);
        wait_cycles(-delay);
        send(victim, t);
      end else begin
        send(victim, t);
        wait_cycles(delay);
        send(requester, rd);
      end
    end
    contain_route_read_watch(requester, victim, tag, rd, flush_at, take_at, taken_at, drained_at);
  join

  wait_link_disable(victim, 10, seen);
  drop_unsent(victim);
  wait_cycles(AnswerLimit + 100);

  offset = longint'(rd.cycle) - longint'(t.cycle);
  offsets[int'(offset)] = 1;

  // Exactly one UR for the whole read at the requester
  for (int i = base_tx[requester]; i < link_tx_rec[requester].size(); i++) begin
    cal_tlp c = link_tx_rec[requester][i];
    if (ref_class(c.hdr) != ClassCpl || ref_requester_id(c.hdr) != port_rid(requester) || ref_tag(c.hdr) != tag) begin
      continue;
    end
    if (c.hdr[1][15:13] == CplUr && int'(c.hdr[1][11:0]) == 64 && ur_at == 0) ur_at = c.cycle;
    else cal_scoreboard_pkg::fail($sformatf("%s: completion hdr %h, expected one UR for 64 bytes", what, c.hdr));
    urs++;
  end

  // The read leaves no port once the victim's link disable is up
  for (int p = 0; p < NumPorts; p++) begin
    if (p == requester) continue;
    for (int i = base_tx[p]; i < link_tx_rec[p].size(); i++) begin
      cal_tlp c = link_tx_rec[p][i];
      if (!ref_is_mem_read(c.hdr) || ref_requester_id(c.hdr) != port_rid(requester) || ref_tag(c.hdr) != tag) continue;
      if (p != victim || c.cycle >= link_disable_rise[victim]) begin
        cal_scoreboard_pkg::fail($sformatf("%s: the read left port %0d at cycle %0d (link disable at %0d)", what, p,
                                           c.cycle, link_disable_rise[victim]));
      end
      others++;
    end
  end

  $display("%s: read %0d cycles after the trigger; from the flush: route take %0d, UR taken %0d, drained %0d, UR at the requester's link %0d%s",
           what, offset, longint'(take_at) - longint'(flush_at),
           longint'(taken_at) - longint'(flush_at), longint'(drained_at) - longint'(flush_at),
           longint'(ur_at) - longint'(flush_at), others != 0 ? " (read forwarded before the containment)" : "");
  if (urs != 1) cal_scoreboard_pkg::fail($sformatf("%s: %0d completions, expected exactly one UR", what, urs));
  if (drained_at == 0 || flush_at == 0 || take_at == 0) begin
    cal_scoreboard_pkg::fail($sformatf("%s: flush %0d, route take %0d or drained %0d not seen", what, flush_at,
                                       take_at, drained_at));
  end else if (take_at <= flush_at && (taken_at == 0 || drained_at <= taken_at)) begin
    cal_scoreboard_pkg::fail($sformatf("%s: drained at cycle %0d, the read's UR taken at %0d", what, drained_at,
                                       taken_at));
  end

  // Back to normal for the next round
  release_and_check(victim, what);
  wait_port_state(victim, PortNormal, 4000, at, state);
  if (at == 0) cal_scoreboard_pkg::fail($sformatf("%s: not normal after release, PORT_STATE 0x%08h", what, state));
  cal_scoreboard_pkg::release_port(victim);
  wait_idle(20000);
  check_credits_returned();
  check_error_log();
endtask

task automatic test_contain_route_read();
  int unsigned requester = 0;
  int unsigned victim = NumPorts - 1;
  int unsigned round = 0;
  bit offsets[int];
  reset_block();
  configure(1);
  wait_links_ready();
  cam_open_all();
  for (int delay = -6; delay <= 8; delay++) begin
    contain_route_read_round(requester, victim, delay, round, offsets);
    round++;
  end
  for (int k = -6; k <= 6; k++) begin
    if (!offsets.exists(k)) begin
      cal_scoreboard_pkg::fail($sformatf("contain_route_read: no read %0d cycles from the trigger", k));
    end
  end
endtask
