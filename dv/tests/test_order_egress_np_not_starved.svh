// Ports 1 and 2 stream 256-byte peer writes into port 4 at twice its link rate while
// the CPU reads port 4 and port 4's device reads host memory. A read or completion
// must be passed by at most two younger posted writes and start within 1 us of
// being ready.
task automatic test_order_egress_np_not_starved();
  localparam int unsigned Target = 4;
  localparam int unsigned Writes = 150;             // per source port
  localparam int unsigned Rounds = 4;
  // A posted write whose last beat came in this many cycles after the origin of a
  // read or completion is younger than it at the egress queue. The origin is the CPU
  // AR handshake or the last R beat of the host read.
  localparam longint unsigned Slack = 48;
  localparam longint unsigned FanInBound = 360;     // from ready to the start on the link, 1 us
  int unsigned sources[2] = '{1, 2};
  cal_tlp writes[bit [63:0]];
  bit [47:0] cpu_addr[$];
  longint unsigned cpu_accepted[$];
  bit [7:0] ids[$];
  bit done;
  bit to;
  int unsigned checked = 0;
  int unsigned worst = 0;
  if (NumPorts <= Target) begin
    cal_scoreboard_pkg::fail("egress_np_not_starved needs the large build");
    return;
  end
  cpu_setup();
  foreach (sources[s]) begin
    cam_write(s, port_rid(sources[s]), 16'hFFFF, 48'(peer_base(Target)),
              48'(peer_base(Target) + PeerWindowSize - 4096), 0, 1, Target);
  end
  cam_commit();
  dev_start();
  order_monitor_start();
  link_tx_rate_model[Target] = 1;

  foreach (sources[s]) begin
    for (int i = 0; i < Writes; i++) begin
      bit [63:0] addr = 64'(peer_base(Target)) + 64'(32'h10_0000 * (s + 1)) + 64'(256 * i);
      cal_tlp t = make_write(sources[s], addr, 256);
      writes[addr] = t;
      send(sources[s], t);
    end
  end

  // Reads and completions in the first half of the stream, each alone at its head
  wait_cycles(300);
  for (int r = 0; r < Rounds; r++) begin
    bit [47:0] addr = 48'(peer_base(Target)) + 48'h80_0000 + 48'(32'h40 * r);
    longint unsigned accepted;
    u_cpu.cpu_ar(8'h50 + 8'(r), addr, 1, 3'd5, accepted, to);
    if (to) cal_scoreboard_pkg::fail($sformatf("egress_np_not_starved: CPU AR %0d not accepted", r));
    cpu_addr.push_back(addr);
    cpu_accepted.push_back(accepted);
    ids.push_back(8'h50 + 8'(r));
    wait_cycles(150);
    send(Target, make_read(Target, order_host_addr(r % NumChannels, r, 64), 64, 8'h60 + 8'(r)));
    wait_cycles(150);
  end
  wait_cpu_r(ids, 20000, done);
  if (!done) cal_scoreboard_pkg::fail("egress_np_not_starved: R missing for a CPU read");
  wait_idle(40000);

  // Younger posted writes sent ahead of each read and completion
  foreach (link_tx_rec[Target][k]) begin
    cal_tlp t = link_tx_rec[Target][k];
    longint unsigned origin = 0;
    int unsigned younger = 0;
    tlp_class_e cls = ref_class(t.hdr);
    if (cls == ClassPosted) continue;
    if (cls == ClassNonPosted) begin
      foreach (cpu_addr[i]) if (64'(cpu_addr[i]) == ref_addr(t.hdr)) origin = cpu_accepted[i];
    end else begin
      int unsigned r = ref_tag(t.hdr) - 8'h60;
      bit [63:0] host = order_host_addr(r % NumChannels, r, 64);
      int unsigned chan = ref_channel(host);
      foreach (mem_r_done_addr[chan][i]) begin
        if (mem_r_done_addr[chan][i] == ref_chan_addr(host)) origin = mem_r_done_cycle[chan][i];
      end
    end
    if (origin == 0) begin
      cal_scoreboard_pkg::fail($sformatf("egress_np_not_starved: no origin for hdr %h", t.hdr));
      continue;
    end
    for (int i = 0; i < k; i++) begin
      cal_tlp w = link_tx_rec[Target][i];
      if (ref_class(w.hdr) != ClassPosted || !writes.exists(ref_addr(w.hdr))) continue;
      if (writes[ref_addr(w.hdr)].cycle > origin + Slack) younger++;
    end
    $display("egress_np_not_starved: %s at position %0d, origin %0d, sent %0d, %0d younger writes ahead",
             cls == ClassNonPosted ? "read" : "completion", k, origin, t.cycle, younger);
    checked++;
    if (younger > worst) worst = younger;
    if (t.cycle > origin + FanInBound) begin
      cal_scoreboard_pkg::fail($sformatf("port %0d: hdr %h started %0d cycles after it was ready, limit %0d", Target,
                                         t.hdr, t.cycle - origin, FanInBound));
    end
    if (younger > 2) begin
      cal_scoreboard_pkg::fail($sformatf("port %0d: hdr %h passed over by %0d younger posted writes, limit 2", Target,
                                         t.hdr, younger));
    end
  end
  if (checked != 2 * Rounds) begin
    cal_scoreboard_pkg::fail($sformatf("egress_np_not_starved: %0d reads and completions checked, expected %0d",
                                       checked, 2 * Rounds));
  end
  foreach (ids[i]) begin
    axi_r_t r[$];
    longint unsigned c[$];
    bit [255:0] want;
    cpu_r_beats(ids[i], r, c);
    for (int k = 0; k < 32; k++) want[8 * k +: 8] = dev_byte(Target, 64'(cpu_addr[i]) + 64'(k));
    if (r.size() != 1 || r[0].resp != AxiRespOkay || r[0].data != want) begin
      cal_scoreboard_pkg::fail($sformatf("egress_np_not_starved: CPU read ID %0d wrong R", ids[i]));
    end
  end
  $display("egress_np_not_starved: %0d checked, at most %0d younger writes ahead", checked, worst);
  check_credits_returned();
  check_error_log();
endtask
