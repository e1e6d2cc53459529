// A host read completion held at an egress port for completion credits while more than
// 2,047 younger peer writes pass it, then granted while writes still queue behind it
task automatic test_order_egress_long_hold_cpl();
  localparam int unsigned Passing = 2100;
  localparam int unsigned After = 300;
  localparam bit [7:0] Tag = 8'h5A;
  int unsigned target = (NumPorts > 3) ? 3 : 1;
  int unsigned source = (NumPorts > 3) ? 1 : 0;
  longint unsigned granted;
  int cpl_at;
  int unsigned beats;

  cpu_setup();
  cam_write(0, port_rid(source), 16'hFFFF, 48'(peer_base(target)),
            48'(peer_base(target) + PeerWindowSize - 4096), 0, 1, target);
  cam_commit();
  dev_start();

  // The target drains at half the link rate, so writes queue at its egress
  link_tx_rate_model[target] = 1;
  link_tx_rate[target] = 110;
  link_fc_withhold[target][ClassCpl] = 1;
  wait_cycles(4);
  send(target, make_read(target, host_page(target, 0, 0), 64, Tag));
  wait_cycles(400);
  for (int i = 0; i < Passing + After; i++) begin
    send(source, make_write(source, 64'(peer_base(target)) + 64'h10_0000
                            + 64'(4096 * (i / 1024) + 4 * (i % 1024)), 4));
  end

  // Grant once the completion has been passed more than 2,047 times
  begin
    int unsigned waited = 0;
    while (link_tx_rec[target].size() < Passing && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
  end
  if (link_tx_rec[target].size() < Passing || order_tx_find(target, ClassCpl) >= 0) begin
    cal_scoreboard_pkg::fail($sformatf("egress_long_hold_cpl: %0d writes passed before the grant, completion sent %0d",
                                       link_tx_rec[target].size(), order_tx_find(target, ClassCpl) >= 0));
  end
  link_fc_withhold[target][ClassCpl] = 0;
  while (!link_fc_limit[target].infinite[FcCplh] || !link_fc_limit[target].infinite[FcCpld]) @(posedge clk);
  granted = cal_scoreboard_pkg::now + 1;
  wait_idle(40000);

  cpl_at = -1;
  foreach (link_tx_rec[target][i]) begin
    cal_tlp t = link_tx_rec[target][i];
    if (cpl_at < 0 && ref_class(t.hdr) == ClassCpl && ref_tag(t.hdr) == Tag) cpl_at = i;
  end
  if (cpl_at < 0) begin
    cal_scoreboard_pkg::fail("egress_long_hold_cpl: the host read completion never left");
  end else begin
    beats = egress_beats_after_grant(target, cpl_at, granted);
    $display("egress_long_hold_cpl: %0d TLPs before the completion, %0d beats of them after the grant at %0d",
             cpl_at, beats, granted);
    if (beats > EgressHoldBeats) begin
      cal_scoreboard_pkg::fail($sformatf("egress_long_hold_cpl: %0d beats taken ahead of the granted completion, limit %0d",
                                         beats, EgressHoldBeats));
    end
  end
  check_credits_returned();
  check_error_log();
endtask
