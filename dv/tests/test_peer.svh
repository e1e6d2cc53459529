// Peer windows and the CAM: permitted, denied, unmatched and own-window accesses,
// a lower-index deny over a higher-index permit, and a peer read with its completion
task automatic test_peer();
  int unsigned target = 1;
  int unsigned other = (NumPorts > 2) ? 2 : 0;
  bit [47:0] window = 48'(peer_base(target));
  bit [47:0] window_last = window + 48'(PeerWindowSize) - 48'h1000;
  cal_tlp t;
  int unsigned seen;
  reset_block();
  configure(1);
  wait_links_ready();

  // Entry 0: port 0 may read and write the first 16 pages of the target window
  cam_write(0, port_rid(0), 16'hFFFF, window, window + 48'hF000, 1, 1, target);
  // Entry 1: the other port is denied the whole window
  cam_write(1, port_rid(other), 16'hFFFF, window, window_last, 0, 0, target);
  // Entry 2: any requester may write the whole window; it loses to entry 1
  cam_write(2, 16'h0000, 16'h0000, window, window_last, 0, 1, target);
  cam_commit();

  // Permitted by entry 0, then by entry 2 beyond entry 0's pages
  send(0, make_write(0, 64'(window) + 64'h100, 64));
  send(0, make_write(0, 64'(window) + 64'h2_0000, 32));
  // Denied by entry 1 although entry 2 permits
  send(other, make_write(other, 64'(window) + 64'h200, 64));
  // Read permitted for port 0, read denied by entry 2's missing read permit for the other port
  send(0, make_read(0, 64'(window) + 64'h40, 64, 8'h31));
  send(other, make_read(other, 64'(window) + 64'h3_0000, 64, 8'h32));
  // Own window of port 0 is never a peer target
  send(0, make_write(0, 64'(peer_base(0)) + 64'h80, 16));
  // No entry for port 0's window from the target
  send(target, make_read(target, 64'(peer_base(0)) + 64'h80, 16, 8'h33));
  wait_cycles(400);

  // Answer the forwarded read from the target port
  seen = 0;
  for (int i = 0; i < link_tx_rec[target].size(); i++) begin
    cal_tlp r = link_tx_rec[target][i];
    if (ref_is_mem_read(r.hdr)) begin
      bit [63:0] a = ref_addr(r.hdr);
      t = new();
      t.hdr = ref_cpl_hdr(1, port_rid(target), CplSc, ref_byte_count(r.hdr), ref_requester_id(r.hdr),
                          ref_tag(r.hdr), a[6:0], ref_length(r.hdr));
      for (int d = 0; d < ref_length(r.hdr); d++) t.data.push_back($urandom);
      send(target, t);
      seen++;
    end
  end
  if (seen != 1) cal_scoreboard_pkg::fail($sformatf("expected one peer read at port %0d, saw %0d", target, seen));
  // A second completion for the same read is unexpected
  if (t != null) send(target, t.copy());
  wait_idle(20000);
  check_credits_returned();
  check_error_log();
endtask
