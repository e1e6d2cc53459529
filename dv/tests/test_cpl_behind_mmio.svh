// A host read completion must not pass a CPU write that waits for posted credits at the same port
task automatic test_cpl_behind_mmio();
  localparam int unsigned Port = 1;
  bit [255:0] data[$];
  bit [31:0] strb[$];
  bit [7:0] ids[$];
  bit done;
  bit to;
  int wr_at;
  int cpl_at;
  longint unsigned released;
  cpu_setup();
  dev_start();

  // The partner withholds posted credits only
  @(negedge clk);
  force link_fc_limit[1].infinite[FcPh] = 1'b0;
  force link_fc_limit[1].infinite[FcPd] = 1'b0;
  force link_fc_limit[1].limit.ph = 8'h0;
  force link_fc_limit[1].limit.pd = 12'h0;
  wait_cycles(4);

  data.push_back({8{32'hD5C0_0001}});
  strb.push_back('1);
  u_cpu.cpu_aw(8'h21, 48'(peer_base(Port)) + 48'h100, data, strb, 3'd5, to);
  ids.push_back(8'h21);
  wait_cpu_b(ids, 500, done);
  if (!done) $display("cpl_behind_mmio: no B for the MMIO write within 500 cycles");

  // The card reads host memory
  send(Port, make_read(Port, HostBase + 64'h8_0040, 64, 8'h05));
  wait_cycles(2000);
  foreach (link_tx_rec[Port][i]) begin
    if (ref_class(link_tx_rec[Port][i].hdr) != ClassPosted) begin
      cal_scoreboard_pkg::fail($sformatf("port %0d: hdr %h left while the MMIO write waited for credits", Port,
                                         link_tx_rec[Port][i].hdr));
    end
  end

  // Between clock edges, so that the design and its assertions see one value
  @(negedge clk);
  release link_fc_limit[1].infinite[FcPh];
  release link_fc_limit[1].infinite[FcPd];
  release link_fc_limit[1].limit.ph;
  release link_fc_limit[1].limit.pd;
  released = cal_scoreboard_pkg::now;
  wait_idle(20000);

  wr_at = -1;
  cpl_at = -1;
  foreach (link_tx_rec[Port][i]) begin
    if (wr_at < 0 && ref_is_mem_write(link_tx_rec[Port][i].hdr)) wr_at = i;
    if (cpl_at < 0 && ref_class(link_tx_rec[Port][i].hdr) == ClassCpl) cpl_at = i;
  end
  $display("cpl_behind_mmio: MMIO write at %0d, first completion at %0d", wr_at, cpl_at);
  if (wr_at < 0 || cpl_at < 0 || cpl_at < wr_at) begin
    cal_scoreboard_pkg::fail($sformatf("port %0d: MMIO write left at %0d, completion at %0d", Port, wr_at, cpl_at));
  end else if (link_tx_rec[Port][wr_at].cycle < released) begin
    // The credit hold did not take, so the case was not exercised
    cal_scoreboard_pkg::fail($sformatf("port %0d: MMIO write left at cycle %0d before the credits returned at %0d",
                                       Port, link_tx_rec[Port][wr_at].cycle, released));
  end
  check_credits_returned();
  check_error_log();
endtask
