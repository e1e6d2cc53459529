// CPU reads to a silent device time out at the programmed value and not before
task automatic cpl_timeout_once(int unsigned port, int unsigned ticks, bit [7:0] id);
  bit [7:0] ids[$];
  bit done;
  bit to;
  longint unsigned accepted;
  longint unsigned sent = 0;
  axi_r_t r[$];
  longint unsigned c[$];
  longint unsigned limit = longint'(ticks) * TickCycles;
  int unsigned first_req = dev_req[port].size();
  u_apb.apb_write(RegCplTimeout, ticks);
  u_cpu.cpu_ar(id, 48'(peer_base(port)) + 48'h200, 1, 3'd5, accepted, to);
  ids.push_back(id);
  wait_cpu_r(ids, limit + 4 * MicroCycles, done);
  wait_cycles(20);
  if (dev_req[port].size() > first_req) sent = dev_req[port][first_req].cycle;
  cpu_r_beats(id, r, c);
  if (!done || r.size() != 1 || sent == 0) begin
    cal_scoreboard_pkg::fail($sformatf("timeout %0d ticks: %0d R beats, request sent %0d", ticks, r.size(), sent));
    return;
  end
  check_r_error(id, 1, $sformatf("timeout %0d ticks", ticks));
  // Lower bound from the AR handshake, upper bound from the request leaving the port
  $display("cpl_timeout: %0d ticks (%0d cycles): R %0d cycles after AR, %0d after the MemRd left", ticks, limit,
           c[0] - accepted, c[0] - sent);
  if (c[0] - accepted < limit) begin
    cal_scoreboard_pkg::fail($sformatf("timeout %0d ticks fired %0d cycles after AR, before %0d", ticks,
                                       c[0] - accepted, limit));
  end
  if (c[0] - sent > limit + MicroCycles) begin
    cal_scoreboard_pkg::fail($sformatf("timeout %0d ticks fired %0d cycles after the request, limit %0d", ticks,
                                       c[0] - sent, limit + MicroCycles));
  end
endtask

task automatic test_cpl_timeout();
  int unsigned port = NumPorts - 1;
  bit [31:0] value;
  cpu_setup();
  dev_start();
  dev_silent[port] = 1;

  // Register clamps
  u_apb.apb_write(RegCplTimeout, 5);
  u_apb.apb_read(RegCplTimeout, value);
  if (value != 200) cal_scoreboard_pkg::fail($sformatf("CPL_TIMEOUT write of 5 reads %0d, expected 200", value));

  cpl_timeout_once(port, 200, 8'h10);
  cpl_timeout_once(port, 347, 8'h11);

  // A later completion for the timed-out read is dropped, and the next read works
  dev_silent[port] = 0;
  begin
    bit [7:0] ids[$];
    bit done;
    bit to;
    longint unsigned acc;
    axi_r_t r[$];
    longint unsigned c[$];
    u_cpu.cpu_ar(8'h12, 48'(peer_base(port)) + 48'h400, 1, 3'd5, acc, to);
    ids.push_back(8'h12);
    wait_cpu_r(ids, 2000, done);
    cpu_r_beats(8'h12, r, c);
    if (!done || r.size() != 1 || r[0].resp != AxiRespOkay) begin
      cal_scoreboard_pkg::fail("read after the timeouts not answered with OKAY");
    end
  end
  // Error counters are not compared here: the timeout's error type is not stated for CPU reads
  wait_idle(20000);
  check_credits_returned();
endtask
