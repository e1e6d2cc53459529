// A CPU write waits at the egress port for posted credits; the port's device then
// reads host memory and the CPU reads the written address back
task automatic test_order_egress_np_behind_posted();
  int unsigned port = (NumPorts > 3) ? 3 : 1;
  bit [47:0] addr = 48'(peer_base(port)) + 48'h100;
  bit [255:0] value = order_random_beat();
  bit [7:0] ids[$];
  longint unsigned accepted;
  longint unsigned granted;
  bit done;
  bit to;
  int write_at;
  cpu_setup();
  dev_start();
  order_monitor_start();

  link_fc_withhold[port][ClassPosted] = 1;
  wait_cycles(4);
  order_cpu_write(8'h31, addr, value);
  send(port, make_read(port, order_host_addr(1, 0, 64), 64, 8'h05));
  u_cpu.cpu_ar(8'h32, addr, 1, 3'd5, accepted, to);
  if (to) cal_scoreboard_pkg::fail("egress_np_behind_posted: CPU AR not accepted");
  wait_cycles(2000);
  if (link_tx_rec[port].size() != 0) begin
    cal_scoreboard_pkg::fail($sformatf("port %0d: %0d TLPs left while the MMIO write waited for credits, first hdr %h",
                                       port, link_tx_rec[port].size(), link_tx_rec[port][0].hdr));
  end

  link_fc_withhold[port][ClassPosted] = 0;
  granted = cal_scoreboard_pkg::now;
  ids.push_back(8'h32);
  wait_cpu_r(ids, 4000, done);
  if (!done) cal_scoreboard_pkg::fail("egress_np_behind_posted: no R for the CPU read");
  wait_idle(20000);

  // The write leaves first, then the completion and the read in either order
  write_at = -1;
  foreach (link_tx_rec[port][i]) begin
    $display("egress_np_behind_posted: port %0d TLP %0d at %0d hdr %h", port, i, link_tx_rec[port][i].cycle,
             link_tx_rec[port][i].hdr);
    if (write_at < 0 && ref_is_mem_write(link_tx_rec[port][i].hdr)) write_at = i;
  end
  if (link_tx_rec[port].size() != 3 || write_at != 0) begin
    cal_scoreboard_pkg::fail($sformatf("port %0d: %0d TLPs with the MMIO write at %0d, expected 3 with the write first",
                                       port, link_tx_rec[port].size(), write_at));
  end else if (link_tx_rec[port][0].cycle < granted) begin
    cal_scoreboard_pkg::fail($sformatf("port %0d: MMIO write left at %0d before the credit grant at %0d", port,
                                       link_tx_rec[port][0].cycle, granted));
  end
  if (order_count_own(port, 0) != 1) cal_scoreboard_pkg::fail("egress_np_behind_posted: expected one MMIO read");
  order_check_cpu_read(8'h32, value, "egress_np_behind_posted");
  check_credits_returned();
  check_error_log();
endtask
