// Egress stall limit written while a port already waits for non-posted credits, first from zero
// to a limit below the wait, then to one above it
localparam int unsigned StallEnableBelow = 200;
localparam int unsigned StallEnableAbove = 600;
localparam int unsigned StallEnableWait = 1000;  // cycles waited under a zero limit before the write
localparam int unsigned StallEnableEarly = 300;  // cycles waited before the limit above the wait
// Forwarding to the egress queue (10 cycles unloaded) and link disable (4 cycles) after the count ends
localparam int unsigned StallEnableSlack = 16;
// Link disable after the PREADY cycle of the write, by the bound W + 4
localparam int unsigned StallEnableAtOnce = 4;

task automatic egress_stall_enable_round(bit above);
  string what = above ? "stall_limit_above_wait" : "stall_limit_under_wait";
  int unsigned source = 0;
  int unsigned target = NumPorts - 1;
  int unsigned limit = above ? StallEnableAbove : StallEnableBelow;
  longint unsigned wait_from;
  longint unsigned written;
  longint unsigned delay;
  longint unsigned at;
  int unsigned urs;
  bit [31:0] state;
  cal_tlp first;
  bit seen;

  reset_block();
  configure(1);
  wait_links_ready();
  cam_open_all();
  u_apb.apb_write(RegStallLimit, 0);
  link_fc_hold_class[target] = 3'b010;
  // Each round's read has its own tag, because the scoreboard keeps closed reads across a reset
  first = make_read(source, 64'(peer_base(target)) + 64'h1000, 64, above ? 8'h30 : 8'h10);
  send(source, first);
  for (int i = 0; i < 8; i++) send(source, make_write(source, 64'(peer_base(target)) + 64'(128 * i), 64));

  // The read waits at the target with the detector off
  for (int w = 0; w < 2000 && first.cycle == 0; w++) @(posedge clk);
  wait_from = first.cycle;
  if (wait_from == 0) begin
    cal_scoreboard_pkg::fail($sformatf("%s: blocked read never left port %0d", what, source));
    return;
  end
  wait_cycles(above ? StallEnableEarly : StallEnableWait);
  if (link_disable[target]) begin
    cal_scoreboard_pkg::fail($sformatf("%s: port %0d contained with a zero stall limit", what, target));
    return;
  end

  // The transfer returns at the edge that ends its PREADY cycle
  u_apb.apb_write(RegStallLimit, limit);
  written = cal_scoreboard_pkg::now - 1;
  wait_link_disable(target, limit + 400, seen);
  if (!seen) begin
    cal_scoreboard_pkg::fail($sformatf("%s: port %0d not contained after the stall limit was written", what, target));
    return;
  end
  cal_scoreboard_pkg::contain_port(target);
  expect_error_nohdr(target, ErrEgressStall);
  if (!above) begin
    delay = link_disable_rise[target] - written;
    $display("%s: link disable %0d cycles after the PREADY cycle of the write, %0d after the read (limit %0d)", what,
             delay, link_disable_rise[target] - wait_from, limit);
    if (delay > StallEnableAtOnce) begin
      cal_scoreboard_pkg::fail($sformatf("%s: link disable %0d cycles after the write, expected at most %0d", what,
                                         delay, StallEnableAtOnce));
    end
  end else begin
    delay = link_disable_rise[target] - wait_from;
    $display("%s: link disable %0d cycles after the blocked read's last beat, %0d after the write (limit %0d)", what,
             delay, link_disable_rise[target] - written, limit);
    if (delay < limit || delay > limit + StallEnableSlack) begin
      cal_scoreboard_pkg::fail($sformatf("%s: link disable %0d cycles after the read, expected %0d to %0d", what,
                                         delay, limit, limit + StallEnableSlack));
    end
  end

  drop_unsent(target);
  wait_port_state(target, PortDrained, DrainedBound, at, state);
  if (at == 0) cal_scoreboard_pkg::fail($sformatf("%s: not drained, PORT_STATE 0x%08h", what, state));
  if (state[12:8] != ErrEgressStall) begin
    cal_scoreboard_pkg::fail($sformatf("%s: containment cause %0d, expected %0d", what, state[12:8], ErrEgressStall));
  end
  wait_cycles(AnswerLimit);
  // The scoreboard keeps the first round's UR, so only this containment's are counted
  urs = 0;
  foreach (cal_scoreboard_pkg::ur_exp[i]) begin
    if (cal_scoreboard_pkg::ur_exp[i].target_port == target &&
        cal_scoreboard_pkg::ur_exp[i].answered >= link_disable_rise[target]) begin
      urs++;
      if (cal_scoreboard_pkg::ur_exp[i].answered - link_disable_rise[target] > AnswerLimit) begin
        cal_scoreboard_pkg::fail($sformatf("%s: UR %0d cycles after link disable, limit %0d", what,
                                           cal_scoreboard_pkg::ur_exp[i].answered - link_disable_rise[target],
                                           AnswerLimit));
      end
    end
  end
  if (urs != 1) cal_scoreboard_pkg::fail($sformatf("%s: %0d reads answered with UR, expected 1", what, urs));

  link_fc_hold_class[target] = '0;
  release_and_check(target, what);
  wait_port_state(target, PortNormal, 2000, at, state);
  if (at == 0) cal_scoreboard_pkg::fail($sformatf("%s: not normal after release", what));
  wait_idle(20000);
  check_credits_returned();
  check_error_log();
endtask

task automatic test_egress_stall_enable();
  egress_stall_enable_round(0);
  egress_stall_enable_round(1);
endtask
