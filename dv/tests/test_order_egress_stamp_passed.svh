// A CPU read waits at the egress port for non-posted credits while 200 later CPU
// writes are sent past it; traffic then stops and the port grants the credits
task automatic test_order_egress_stamp_passed();
  localparam int unsigned Later = 200;
  int unsigned port = (NumPorts > 3) ? 3 : 1;
  bit [47:0] addr = 48'(peer_base(port)) + 48'h200;
  bit [255:0] value = order_random_beat();
  bit [7:0] ids[$];
  longint unsigned accepted;
  longint unsigned granted;
  bit done;
  bit to;
  int read_at;
  cpu_setup();
  dev_start();
  order_monitor_start();

  link_fc_withhold[port][ClassNonPosted] = 1;
  wait_cycles(4);
  order_cpu_write(8'h41, addr, value);
  u_cpu.cpu_ar(8'h42, addr, 1, 3'd5, accepted, to);
  if (to) cal_scoreboard_pkg::fail("egress_stamp_passed: CPU AR not accepted");
  for (int i = 0; i < Later; i++) order_cpu_write(8'h43, addr + 48'h1000 + 48'(32 * i), order_random_beat());

  // Every write leaves while the read waits
  begin
    int unsigned waited = 0;
    while (order_count_own(port, 1) < Later + 1 && waited < 4000) begin
      @(posedge clk);
      waited++;
    end
  end
  if (order_count_own(port, 1) < Later + 1) begin
    cal_scoreboard_pkg::fail($sformatf("egress_stamp_passed: %0d of %0d MMIO writes left port %0d",
                                       order_count_own(port, 1), Later + 1, port));
  end
  wait_cycles(200);
  if (order_count_own(port, 0) != 0) begin
    cal_scoreboard_pkg::fail($sformatf("egress_stamp_passed: MMIO read left port %0d without credits", port));
  end

  link_fc_withhold[port][ClassNonPosted] = 0;
  granted = cal_scoreboard_pkg::now;
  begin
    int unsigned waited = 0;
    while (order_count_own(port, 0) == 0 && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
  end
  read_at = -1;
  foreach (link_tx_rec[port][i]) begin
    if (read_at < 0 && ref_is_mem_read(link_tx_rec[port][i].hdr)) read_at = i;
  end
  if (read_at < 0) begin
    cal_scoreboard_pkg::fail($sformatf("egress_stamp_passed: MMIO read not sent within 2000 cycles of the grant at %0d",
                                       granted));
  end else begin
    longint unsigned sent = link_tx_rec[port][read_at].cycle;
    $display("egress_stamp_passed: NP credits granted at %0d, MMIO read sent at %0d", granted, sent);
    if (sent > granted + OrderSlotWait) begin
      cal_scoreboard_pkg::fail($sformatf("egress_stamp_passed: MMIO read sent %0d cycles after the grant, limit %0d",
                                         sent - granted, OrderSlotWait));
    end
  end
  ids.push_back(8'h42);
  wait_cpu_r(ids, 4000, done);
  if (!done) cal_scoreboard_pkg::fail("egress_stamp_passed: no R for the CPU read");
  wait_idle(20000);
  order_check_cpu_read(8'h42, value, "egress_stamp_passed");
  check_credits_returned();
  check_error_log();
endtask
