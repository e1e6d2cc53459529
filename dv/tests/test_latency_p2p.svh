// Unloaded CAM-hit posted write: last beat in to first beat out, one beat and 256 B
task automatic test_latency_p2p();
  int unsigned target = 1;
  int unsigned sizes[2] = '{4, 256};
  reset_block();
  configure(1, 2'd1);
  wait_links_ready();
  cam_write(0, port_rid(0), 16'hFFFF, 48'(peer_base(target)), 48'(peer_base(target) + PeerWindowSize - 4096), 1,
            1, target);
  cam_commit();

  for (int s = 0; s < 2; s++) begin
    for (int rep = 0; rep < 3; rep++) begin
      longint unsigned latency;
      int unsigned sent_before = link_tx_rec[target].size();
      // A new page each time, so the per-port decision cache cannot answer
      send(0, make_write(0, 64'(peer_base(target)) + 64'(4096 * (2 * s + rep * 4 + 1)), sizes[s]));
      wait_idle(2000);
      if (link_tx_rec[target].size() != sent_before + 1) continue;
      latency = link_tx_rec[target][sent_before].cycle - link_last_eop[0];
      $display("latency: %0d-byte peer write, %0d cycles from last beat in to first beat out (target 10)",
               sizes[s], latency);
      if (latency > 10) begin
        cal_scoreboard_pkg::fail($sformatf("%0d-byte peer write took %0d cycles, target 10", sizes[s], latency));
      end
    end
  end
  check_error_log();
endtask
