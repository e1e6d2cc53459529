// Repeated containment and release of one port by every trigger, and a link-down flush,
// while every other port runs host writes and reads, peer writes and reads and MSIs
int unsigned bg_tag[MaxPorts];
int unsigned bg_index[MaxPorts];

// A batch of mixed traffic from every port but the victim, none of it to the victim
// and none of it on the spare channel
task automatic contain_background(int unsigned victim, int unsigned count);
  int unsigned spare = NumChannels - 1;
  for (int p = 0; p < NumPorts; p++) begin
    if (p == victim) continue;
    for (int i = 0; i < count; i++) begin
      int unsigned kind = $urandom % 5;
      int unsigned chan = $urandom % spare;
      int unsigned peer = $urandom % NumPorts;
      bit [63:0] page = host_page(p, bg_index[p]++, chan);
      if ((kind >= 3) && (peer == p || peer == victim)) kind = 0;
      case (kind)
        0: send(p, make_write(p, page + 64'(4 * ($urandom % 64)), 4 + 4 * ($urandom % 96), $urandom % 2));
        1: send(p, make_read(p, page + 64'(64 * ($urandom % 32)), 4 + 4 * ($urandom % 120), 8'(bg_tag[p]++)));
        2: send(p, make_msi(p, $urandom % 64));
        3: send(p, make_write(p, 64'(peer_base(peer)) + 64'h10_0000 * (p + 1) + 64'(256 * (bg_index[p] % 1024)), 64));
        default: send(p, make_read(p, 64'(peer_base(peer)) + 64'h10_0000 * (p + 1) + 64'(256 * (bg_index[p] % 1024)), 128,
                                   8'(bg_tag[p]++)));
      endcase
    end
  end
endtask

task automatic contain_round(int unsigned victim, contain_trigger_e kind, bit link_stays, int unsigned round);
  string what = $sformatf("round %0d (%s%s)", round, trigger_name(kind), link_stays ? ", link kept up" : "");
  int unsigned spare = NumChannels - 1;
  bit tlp_trigger = kind inside {TrigMalformed, TrigOverflow, TrigPoisoned, TrigSrcValid, TrigNonFatal, TrigFatal};
  longint unsigned start;
  longint unsigned at;
  bit [31:0] state;
  bit [7:0] ids[$];
  bit seen;
  bit done;
  cal_tlp t;

  link_follow_disable[victim] = !link_stays;
  u_apb.apb_write(port_reg(victim, 4), (kind == TrigFlush) ? 32'hBF : 32'hFF);
  contain_background(victim, 6);

  // Victim traffic ahead of the trigger: the posted part must land exactly once
  send(victim, make_write(victim, host_page(victim, 4 * round, 0), 128));
  send(victim, make_msi(victim, round));
  if (NumPorts > 2) send(victim, make_write(victim, 64'(peer_base(0)) + 64'h80_0000 + 64'(256 * round), 64));
  send(victim, make_read(victim, host_page(victim, 4 * round + 1, 1), 64, 8'(200 + round)));

  case (kind)
    TrigOverflow: begin
      // Posted credits run out behind a held AW on the spare channel, then one more write
      wait_idle(20000);
      mem_hold_aw[spare] = 1;
      exhaust_posted(victim, host_page(victim, 4 * round + 2, spare), 64, seen);
      if (!seen) cal_scoreboard_pkg::fail($sformatf("%s: posted credits not exhausted", what));
      t = make_write(victim, host_page(victim, 4 * round + 3, 0), 32);
      t.ignore_credits = 1;
      send(victim, t);
    end
    TrigLinkDown, TrigFlush: begin
      wait_cycles(40);
      link_want_up[victim] = 0;
      cal_scoreboard_pkg::contain_port(victim);
      expect_error_nohdr(victim, ErrLinkDown);
    end
    TrigEgressStall: begin
      axi_resp_e resp;
      bit to;
      u_apb.apb_write(RegStallLimit, 200);
      link_fc_hold_class[victim] = 3'b111;
      fork
        u_cpu.cpu_write(8'hA0, 48'(peer_base(victim)) + 48'h40, '1, 32'hF, resp, to);
      join_none
    end
    default: begin
      t = trigger_tlp(victim, kind, host_page(victim, 4 * round + 3, 1));
      send(victim, t);
    end
  endcase
  // Sent behind the trigger, so discarded
  if (tlp_trigger) begin
    for (int i = 0; i < 3; i++) send(victim, make_write(victim, host_page(victim, 4 * round + 3, 2) + 64'(64 * i), 64));
  end
  start = cal_scoreboard_pkg::now;
  contain_background(victim, 4);

  // Link disable, or for the flush the down state
  if (kind != TrigFlush) begin
    wait_link_disable(victim, (kind == TrigEgressStall) ? 2000 : 600, seen);
    if (!seen) cal_scoreboard_pkg::fail($sformatf("%s: no link disable", what));
    if (seen && tlp_trigger) check_disable_delay(victim, t, what);
    if (kind == TrigEgressStall) begin
      cal_scoreboard_pkg::contain_port(victim);
      expect_error_nohdr(victim, ErrEgressStall);
      link_fc_hold_class[victim] = '0;
      u_apb.apb_write(RegStallLimit, StallLimitReset);
    end
  end
  if (kind == TrigOverflow) mem_hold_aw[spare] = 0;
  if (!link_stays || kind inside {TrigLinkDown, TrigFlush}) drop_unsent(victim);

  // Drained
  wait_port_state(victim, PortDrained, DrainedBound, at, state);
  if (at == 0) begin
    cal_scoreboard_pkg::fail($sformatf("%s: not drained, PORT_STATE 0x%08h", what, state));
  end else begin
    $display("%s: drained %0d cycles after the trigger", what, at - start);
  end
  if (kind != TrigFlush && state[12:8] != trigger_cause(kind)) begin
    cal_scoreboard_pkg::fail($sformatf("%s: containment cause %0d, expected %0d", what, state[12:8],
                                       trigger_cause(kind)));
  end
  if (kind == TrigFlush && link_disable[victim]) cal_scoreboard_pkg::fail($sformatf("%s: link disable set", what));

  // Back to normal: release, link up, or both
  if (kind inside {TrigLinkDown, TrigFlush}) link_want_up[victim] = 1;
  if (kind != TrigFlush) begin
    if (link_stays && kind != TrigLinkDown) begin
      // Released with its link up, the port takes a CPU read in the very next cycle
      bit to;
      longint unsigned acc;
      u_apb.apb_write(err_reg(victim, 32'h0C), 32'h1);
      cal_scoreboard_pkg::release_port(victim);
      u_cpu.cpu_ar(8'(160 + round), 48'(peer_base(victim)) + 48'(4096 * round), 1, 3'd5, acc, to);
      ids.push_back(8'(160 + round));
      if (link_disable[victim]) cal_scoreboard_pkg::fail($sformatf("%s: link disable high after release", what));
      wait_cpu_r(ids, 4000, done);
      if (!done) begin
        cal_scoreboard_pkg::fail($sformatf("%s: CPU read after release never answered", what));
      end else begin
        axi_r_t r[$];
        longint unsigned c[$];
        cpu_r_beats(8'(160 + round), r, c);
        if (r.size() != 1 || r[0].resp != AxiRespOkay) begin
          cal_scoreboard_pkg::fail($sformatf("%s: CPU read in the cycle after release answered with resp %0d", what,
                                             r.size() != 0 ? r[0].resp : 0));
        end
      end
    end else begin
      release_and_check(victim, what);
    end
  end
  wait_port_state(victim, PortNormal, 4000, at, state);
  if (at == 0) cal_scoreboard_pkg::fail($sformatf("%s: not normal again, PORT_STATE 0x%08h", what, state));
  cal_scoreboard_pkg::release_port(victim);

  // Traffic after the return, then every port settles
  send(victim, make_write(victim, host_page(victim, 4 * round + 2, 1), 64));
  contain_background(victim, 4);
  wait_idle(40000);
  check_credits_returned();
  check_error_log();
endtask

task automatic test_contain_release_random();
  int unsigned victim = NumPorts - 1;
  cpu_setup();
  dev_start();
  cam_open_all();
  peer_dev_start();
  for (int p = 0; p < MaxPorts; p++) begin
    bg_tag[p] = 0;
    bg_index[p] = 0;
  end
  for (int k = 0; k < TrigCount; k++) begin
    contain_round(victim, contain_trigger_e'(k), k % 2, k);
  end
  $display("contain_release_random: %0d rounds", int'(TrigCount));
endtask
