// All ports send strictly ordered 256 B sequential writes; memory answers B after 64 cycles
task automatic test_seq_write_throughput();
  localparam int unsigned Writes = 384;
  localparam int unsigned Skip = 64;
  real offered;
  reset_block();
  configure(0, 2'd1);
  for (int c = 0; c < NumChannels; c++) mem_b_latency[c] = 64;
  wait_links_ready();

  for (int p = 0; p < NumPorts; p++) begin
    for (int i = 0; i < Writes; i++) send(p, make_write(p, HostBase + 64'(p) * 64'h10_0000 + 64'(256 * i), 256));
  end
  wait_idle(200000);

  // Offered payload rate of a Gen4 x4 link for 256 B writes with a 4-DW header
  offered = 256.0 * 21.9 / (256.0 + 16.0 + 8.0);
  for (int p = 0; p < NumPorts; p++) begin
    longint unsigned start;
    longint unsigned stop;
    real rate;
    if (cal_scoreboard_pkg::port_b_cycles[p].size() < Writes) begin
      cal_scoreboard_pkg::fail($sformatf("port %0d: only %0d B responses", p,
                                         cal_scoreboard_pkg::port_b_cycles[p].size()));
      continue;
    end
    start = cal_scoreboard_pkg::port_b_cycles[p][Skip - 1];
    stop = cal_scoreboard_pkg::port_b_cycles[p][Writes - 1];
    rate = 256.0 * (Writes - Skip) / real'(stop - start);
    $display("throughput: port %0d drained %0.2f B/cycle, offered %0.2f, %0.1f%% (target 95%%)", p, rate, offered,
             100.0 * rate / offered);
    if (rate < 0.95 * offered) begin
      cal_scoreboard_pkg::fail($sformatf("port %0d: drained %0.2f B/cycle, below 95%% of %0.2f", p, rate,
                                         offered));
    end
  end
  check_credits_returned();
endtask
