// Two ports stream peer writes into a third at twice its link rate while a host read of
// the third port and a CPU configuration read to its device wait at its egress
// Ready to start on the link within 1 us, with the partner's ready high in at least half the cycles
localparam longint unsigned FaninBound = 360;

task automatic test_egress_fanin();
  int unsigned sink = 2;
  int unsigned writes = 160;
  bit [7:0] ids[$];
  longint unsigned ar_at;
  longint unsigned cpl_delay;
  longint unsigned cfg_delay;
  longint unsigned r_delay;
  longint unsigned r_last_at = 0;
  bit to;
  bit done;
  int idx;
  cal_tlp hr;
  cal_tlp cpl;
  if (NumPorts < 3) begin
    cal_scoreboard_pkg::fail("egress_fanin needs three ports");
    return;
  end
  cpu_setup();
  dev_start();
  cam_open_all();
  link_tx_rate_model[sink] = 1;

  for (int i = 0; i < writes; i++) begin
    send(0, make_write(0, 64'(peer_base(sink)) + 64'(256 * (i % 1024)), 256));
    send(1, make_write(1, 64'(peer_base(sink)) + 64'h40_0000 + 64'(256 * (i % 1024)), 256));
  end
  // Both sources are back-pressured by now
  wait_cycles(800);

  // Last R beat of the sink's host read, seen on the memory port
  hr = make_read(sink, host_page(sink, 0, 0), 64, 8'h07);
  send(sink, hr);
  fork
    begin
      for (int w = 0; w < 20000 && r_last_at == 0; w++) begin
        @(posedge clk);
        for (int c = 0; c < NumChannels; c++) begin
          if (mem_rvalid[c] && mem_rready[c] && mem_r[c].last && mem_rid[c][7:5] == 3'(sink)) begin
            r_last_at = cal_scoreboard_pkg::now + 1;
          end
        end
      end
    end
  join_none
  ids.push_back(8'h90);
  u_cpu.cpu_ar(8'h90, ecam_addr(port_sec_bus(sink), 5'd0, 3'd0, 12'h000), 1, 3'd2, ar_at, to);
  if (to) cal_scoreboard_pkg::fail("egress_fanin: ECAM AR not accepted");
  foreach (u_cpu.rec_ar_id[i]) if (u_cpu.rec_ar_id[i] == 8'h90) ar_at = u_cpu.rec_ar_cycle[i];
  wait_cpu_r(ids, 20000, done);
  if (!done) cal_scoreboard_pkg::fail("egress_fanin: configuration read never answered");
  for (int w = 0; w < 20000 && r_last_at == 0; w++) @(posedge clk);

  // Host read completion at the sink's transmit port, from its last R beat
  cpl_delay = 0;
  foreach (link_tx_rec[sink][i]) begin
    cal_tlp c = link_tx_rec[sink][i];
    if (ref_class(c.hdr) == ClassCpl && ref_requester_id(c.hdr) == port_rid(sink) && ref_tag(c.hdr) == 8'h07
        && cpl_delay == 0 && r_last_at != 0) begin
      cpl_delay = c.cycle - r_last_at;
    end
  end
  // Configuration request at the sink's transmit port, from the AR handshake. The
  // device model stamps it when it sees the TLP, one cycle after its single beat.
  cfg_delay = 0;
  foreach (dev_req[sink][i]) begin
    if (dev_req[sink][i].hdr[0][31:24] == TlpCfgRd0) cfg_delay = dev_req[sink][i].cycle - ar_at;
  end
  begin
    axi_r_t r[$];
    longint unsigned c[$];
    cpu_r_beats(8'h90, r, c);
    r_delay = (c.size() != 0) ? c[c.size() - 1] - ar_at : 0;
    if (c.size() != 1 || r[0].resp != AxiRespOkay) begin
      cal_scoreboard_pkg::fail($sformatf("egress_fanin: configuration read gave %0d beats", c.size()));
    end
  end
  $display("egress_fanin: host read completion started %0d cycles after its last R beat (limit %0d)", cpl_delay,
           FaninBound);
  $display("egress_fanin: CfgRd started %0d cycles after the AR handshake (limit %0d), R after %0d cycles",
           cfg_delay, FaninBound, r_delay);
  if (cpl_delay == 0) cal_scoreboard_pkg::fail("egress_fanin: host read completion never left the sink");
  if (cfg_delay == 0) cal_scoreboard_pkg::fail("egress_fanin: configuration request never left the sink");
  if (cpl_delay > FaninBound || cfg_delay > FaninBound) begin
    cal_scoreboard_pkg::fail($sformatf("egress_fanin: latency over the bound of %0d cycles", FaninBound));
  end
  wait_idle(40000);
  check_credits_returned();
  check_error_log();
endtask
