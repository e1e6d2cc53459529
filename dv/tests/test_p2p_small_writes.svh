// Every port streams one-dword peer writes into one page of the next port's
// window; each port's forwarded rate is measured against its link's offered rate
task automatic test_p2p_small_writes();
  localparam int unsigned Writes = 400;
  real offered;
  longint unsigned first_out[MaxPorts];
  longint unsigned last_out[MaxPorts];
  reset_block();
  configure(1, 2'd1);
  wait_links_ready();
  // One entry per source port, each for the whole window of the next port
  for (int p = 0; p < NumPorts; p++) begin
    int unsigned q = (p + 1) % NumPorts;
    cam_write(p, port_rid(p), 16'hFFFF, 48'(peer_base(q)), 48'(peer_base(q) + PeerWindowSize - 4096), 1, 1, q);
  end
  cam_commit();

  for (int p = 0; p < NumPorts; p++) begin
    int unsigned q = (p + 1) % NumPorts;
    for (int i = 0; i < Writes; i++) send(p, make_write(p, 64'(peer_base(q)) + 64'(4 * (i % 1024)), 4));
  end
  wait_idle(100000);

  // Offered: 4 bytes of payload, a 3-DW header and 8 bytes of framing per TLP
  offered = 21.9 / (4.0 + 12.0 + 8.0);
  for (int q = 0; q < NumPorts; q++) begin
    real rate;
    int unsigned n = link_tx_rec[q].size();
    if (n < Writes) begin
      cal_scoreboard_pkg::fail($sformatf("port %0d: %0d of %0d peer writes left", q, n, Writes));
      continue;
    end
    rate = real'(n - 64) / real'(link_tx_rec[q][n - 1].cycle - link_tx_rec[q][63].cycle);
    $display("small peer writes: into port %0d %0.3f TLP/cycle, offered %0.3f, %0.1f%%", q, rate, offered,
             100.0 * rate / offered);
    if (rate < 0.95 * offered) begin
      cal_scoreboard_pkg::fail($sformatf("port %0d: %0.3f TLP/cycle, below 95%% of the link's %0.3f", q, rate,
                                         offered));
    end
  end
  check_credits_returned();
  check_error_log();
endtask
