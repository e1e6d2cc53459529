// Egress stall per class: a partner that withholds non-posted credits while it takes posted
// writes, then one that withholds posted credits while relaxed-order completions still flow
localparam int unsigned StallLimitTest = 200;
// Forwarding to the egress queue (10 cycles unloaded) and link disable (4 cycles) after the count ends
localparam int unsigned StallSlack = 16;

task automatic egress_stall_round(bit posted_case);
  string what = posted_case ? "egress_stall_posted" : "egress_stall_np";
  int unsigned source = 0;
  int unsigned target = NumPorts - 1;
  longint unsigned wait_from;
  longint unsigned delay;
  longint unsigned at;
  longint unsigned worst_ur;
  int unsigned urs;
  int unsigned ro_cpls;
  bit [31:0] state;
  cal_tlp first;
  bit seen;

  reset_block();
  configure(1);
  wait_links_ready();
  cam_open_all();
  u_apb.apb_write(RegStallLimit, StallLimitTest);
  link_fc_hold_class[target] = posted_case ? 3'b001 : 3'b010;

  if (!posted_case) begin
    // Reads wait for non-posted credits while writes to the same port keep flowing
    first = make_read(source, 64'(peer_base(target)) + 64'h1000, 64, 8'h10);
    send(source, first);
    for (int i = 1; i < 4; i++) send(source, make_read(source, 64'(peer_base(target)) + 64'h1000 + 64'(256 * i), 64, 8'(16 + i)));
    for (int i = 0; i < 40; i++) send(source, make_write(source, 64'(peer_base(target)) + 64'(128 * i), 64));
  end else begin
    // Writes wait for posted credits while the target's relaxed-order host reads complete
    first = make_write(source, 64'(peer_base(target)), 64);
    send(source, first);
    for (int i = 1; i < 8; i++) send(source, make_write(source, 64'(peer_base(target)) + 64'(128 * i), 64));
    for (int i = 0; i < 12; i++) begin
      cal_tlp r = make_read(target, host_page(target, i, i % NumChannels), 64, 8'(32 + i));
      r.hdr[0][13] = 1'b1;
      send(target, r);
    end
  end

  // The count starts once the first blocked TLP is queued at the target
  for (int w = 0; w < 2000 && first.cycle == 0; w++) @(posedge clk);
  wait_from = first.cycle;
  wait_link_disable(target, StallLimitTest + 400, seen);
  if (!seen) begin
    cal_scoreboard_pkg::fail($sformatf("%s: port %0d not contained by the egress stall", what, target));
    return;
  end
  delay = link_disable_rise[target] - wait_from;
  cal_scoreboard_pkg::contain_port(target);
  expect_error_nohdr(target, ErrEgressStall);
  $display("%s: link disable %0d cycles after the blocked TLP's last beat (limit %0d, allowance %0d)", what, delay,
           StallLimitTest, StallSlack);
  if (delay < StallLimitTest || delay > StallLimitTest + StallSlack) begin
    cal_scoreboard_pkg::fail($sformatf("%s: egress stall contained the port %0d cycles after the TLP, expected %0d to %0d",
                                       what, delay, StallLimitTest, StallLimitTest + StallSlack));
  end

  // The other classes kept moving while the held class waited
  ro_cpls = 0;
  foreach (link_tx_rec[target][i]) begin
    cal_tlp c = link_tx_rec[target][i];
    if (c.cycle >= link_disable_rise[target]) continue;
    if (posted_case ? ref_class(c.hdr) == ClassCpl : ref_class(c.hdr) == ClassPosted) ro_cpls++;
  end
  $display("%s: %0d %s TLPs left port %0d before the containment", what, ro_cpls,
           posted_case ? "relaxed-order completion" : "posted", target);
  if (ro_cpls == 0) cal_scoreboard_pkg::fail($sformatf("%s: the other class did not flow while one was held", what));

  drop_unsent(target);
  wait_port_state(target, PortDrained, DrainedBound, at, state);
  if (at == 0) cal_scoreboard_pkg::fail($sformatf("%s: not drained, PORT_STATE 0x%08h", what, state));
  if (state[12:8] != ErrEgressStall) begin
    cal_scoreboard_pkg::fail($sformatf("%s: containment cause %0d, expected %0d", what, state[12:8], ErrEgressStall));
  end
  wait_cycles(AnswerLimit);
  if (!posted_case) begin
    worst_ur = last_ur_delay(target, link_disable_rise[target], urs);
    $display("%s: %0d URs, last %0d cycles after link disable (limit %0d)", what, urs, worst_ur, AnswerLimit);
    if (urs != 4) cal_scoreboard_pkg::fail($sformatf("%s: %0d reads answered with UR, expected 4", what, urs));
    if (worst_ur > AnswerLimit) begin
      cal_scoreboard_pkg::fail($sformatf("%s: last UR %0d cycles after link disable, limit %0d", what, worst_ur,
                                         AnswerLimit));
    end
  end

  link_fc_hold_class[target] = '0;
  release_and_check(target, what);
  wait_port_state(target, PortNormal, 2000, at, state);
  if (at == 0) cal_scoreboard_pkg::fail($sformatf("%s: not normal after release", what));
  wait_idle(20000);
  check_credits_returned();
  check_error_log();
endtask

task automatic test_egress_stall_np();
  egress_stall_round(0);
  egress_stall_round(1);
endtask
