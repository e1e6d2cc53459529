// Large build. A CPU read held at port 3 for non-posted credits while seven ports send it
// more than 2,047 younger peer writes, then granted while writes still queue behind it.
task automatic test_order_egress_long_hold_sources();
  localparam int unsigned Passing = 2100;
  localparam int unsigned After = 350;
  int unsigned target = 3;
  int unsigned sources[$];
  bit [47:0] addr = 48'(peer_base(target)) + 48'h300;
  bit [7:0] ids[$];
  longint unsigned accepted;
  longint unsigned granted;
  bit done;
  bit to;
  int read_at;
  int unsigned beats;
  int unsigned per_source;
  if (NumPorts < 8) begin
    cal_scoreboard_pkg::fail("egress_long_hold_sources needs the large build");
    return;
  end
  for (int p = 0; p < NumPorts; p++) begin
    if (p != target) sources.push_back(p);
  end
  per_source = (Passing + After) / sources.size();
  cpu_setup();
  foreach (sources[s]) begin
    cam_write(s, port_rid(sources[s]), 16'hFFFF, 48'(peer_base(target)),
              48'(peer_base(target) + PeerWindowSize - 4096), 0, 1, target);
  end
  cam_commit();
  dev_start();

  // The target drains at half the link rate, so writes queue at its egress
  link_tx_rate_model[target] = 1;
  link_tx_rate[target] = 110;
  link_fc_withhold[target][ClassNonPosted] = 1;
  wait_cycles(4);
  u_cpu.cpu_ar(8'h71, addr, 1, 3'd5, accepted, to);
  if (to) cal_scoreboard_pkg::fail("egress_long_hold_sources: CPU AR not accepted");
  wait_cycles(50);
  for (int i = 0; i < per_source; i++) begin
    foreach (sources[s]) begin
      send(sources[s], make_write(sources[s], 64'(peer_base(target)) + 64'(32'h8_0000 * (s + 1))
                                  + 64'(4096 * (i / 1024) + 4 * (i % 1024)), 4));
    end
  end

  // Grant once the read has been passed more than 2,047 times
  begin
    int unsigned waited = 0;
    while (link_tx_rec[target].size() < Passing && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
  end
  if (link_tx_rec[target].size() < Passing || order_count_own(target, 0) != 0) begin
    cal_scoreboard_pkg::fail($sformatf("egress_long_hold_sources: %0d writes passed and %0d reads sent before the grant",
                                       link_tx_rec[target].size(), order_count_own(target, 0)));
  end
  link_fc_withhold[target][ClassNonPosted] = 0;
  while (!link_fc_limit[target].infinite[FcNph]) @(posedge clk);
  granted = cal_scoreboard_pkg::now + 1;
  ids.push_back(8'h71);
  wait_cpu_r(ids, 20000, done);
  if (!done) cal_scoreboard_pkg::fail("egress_long_hold_sources: no R for the CPU read");
  wait_idle(40000);

  read_at = -1;
  foreach (link_tx_rec[target][i]) begin
    if (read_at < 0 && ref_is_mem_read(link_tx_rec[target][i].hdr)) read_at = i;
  end
  if (read_at < 0) begin
    cal_scoreboard_pkg::fail("egress_long_hold_sources: the CPU read never left");
  end else begin
    beats = egress_beats_after_grant(target, read_at, granted);
    $display("egress_long_hold_sources: %0d writes from %0d ports before the read, %0d beats of them after the grant at %0d",
             read_at, sources.size(), beats, granted);
    if (beats > EgressHoldBeats) begin
      cal_scoreboard_pkg::fail($sformatf("egress_long_hold_sources: %0d beats taken ahead of the granted read, limit %0d",
                                         beats, EgressHoldBeats));
    end
  end
  check_credits_returned();
  check_error_log();
endtask
