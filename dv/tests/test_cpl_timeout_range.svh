// Completion timeouts at the 50 us end and a mid value, at several tick phases
// on two ports: no earlier than programmed after the MemRd left, within 1 us after
localparam int unsigned TimeoutMidTicks = 1000;   // 250 us

task automatic cpl_timeout_phases(int unsigned ticks, bit [7:0] id_base);
  int unsigned phases[$] = '{0, 31, 62, 89};
  int unsigned ports[$];
  bit [7:0] ids[$];
  bit [47:0] addrs[$];
  int unsigned port_of[$];
  longint unsigned limit = longint'(ticks) * TickCycles;
  longint unsigned start;
  bit done;

  ports.push_back(0);
  if (NumPorts > 1) ports.push_back(NumPorts - 1);
  u_apb.apb_write(RegCplTimeout, ticks);
  wait_cycles(4);
  start = cycle;
  foreach (ports[j]) begin
    foreach (phases[i]) begin
      bit [7:0] id = id_base + 8'(4 * j + i);
      bit [47:0] addr = 48'(peer_base(ports[j])) + 48'(32'h400 * id + 32'h40);
      bit to;
      longint unsigned acc;
      while (cycle < start + 2 * TickCycles * (4 * j + i) + phases[i]) @(posedge clk);
      u_cpu.cpu_ar(id, addr, 1, 3'd5, acc, to);
      if (to) cal_scoreboard_pkg::fail($sformatf("timeout %0d ticks: AR of ID %0d not accepted", ticks, id));
      ids.push_back(id);
      addrs.push_back(addr);
      port_of.push_back(ports[j]);
    end
  end
  wait_cpu_r(ids, limit + 4 * MicroCycles + 2000, done);
  wait_cycles(50);

  foreach (ids[i]) begin
    axi_r_t r[$];
    longint unsigned c[$];
    int index = own_req_find(port_of[i], 64'(addrs[i]));
    cpu_r_beats(ids[i], r, c);
    check_r_error(ids[i], 1, $sformatf("timeout %0d ticks, ID %0d", ticks, ids[i]));
    if (index < 0 || r.size() == 0) begin
      cal_scoreboard_pkg::fail($sformatf("timeout %0d ticks, ID %0d: request %0d, %0d R beats", ticks, ids[i],
                                         index, r.size()));
      continue;
    end
    begin
      longint unsigned sent = own_req_cycle[port_of[i]][index];
      longint unsigned fired = c[0] - sent;
      $display("cpl_timeout_range: %0d ticks (%0d cycles), port %0d, MemRd at %0d (phase %0d): SLVERR %0d cycles later",
               ticks, limit, port_of[i], sent, (sent - reset_cycle) % TickCycles, fired);
      if (fired < limit) begin
        cal_scoreboard_pkg::fail($sformatf("timeout %0d ticks, ID %0d: SLVERR %0d cycles after the MemRd, before %0d",
                                           ticks, ids[i], fired, limit));
      end
      if (fired > limit + MicroCycles) begin
        cal_scoreboard_pkg::fail($sformatf("timeout %0d ticks, ID %0d: SLVERR %0d cycles after the MemRd, limit %0d",
                                           ticks, ids[i], fired, limit + MicroCycles));
      end
    end
  end

  // One timeout logged per read on each port
  foreach (ports[j]) begin
    int unsigned count;
    read_err_count(ports[j], ErrCplTimeout, count);
    if (count != phases.size()) begin
      cal_scoreboard_pkg::fail($sformatf("timeout %0d ticks: port %0d counted %0d timeouts, expected %0d", ticks,
                                         ports[j], count, phases.size()));
    end
    clear_err(ports[j]);
  end
endtask

task automatic test_cpl_timeout_range();
  cpu_setup();
  own_req_clear();
  dev_start();
  for (int p = 0; p < NumPorts; p++) dev_silent[p] = 1;
  cpl_timeout_phases(200, 8'h10);
  cpl_timeout_phases(TimeoutMidTicks, 8'h30);
  wait_idle(20000);
  check_credits_returned();
endtask
