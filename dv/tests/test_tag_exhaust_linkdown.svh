// A silent device holds every CPU tag of its port with more reads queued; link down answers every read once
task automatic test_tag_exhaust_linkdown();
  int unsigned port = NumPorts - 1;
  int unsigned reads = 16;
  longint unsigned down_at;
  longint unsigned ar_at[$];
  bit [7:0] ids[$];
  bit done;
  cpu_setup();
  dev_start();
  dev_silent[port] = 1;
  link_follow_disable[port] = 0;

  // 512-byte reads, four requests each: 64 requests for at most 32 tags
  fork
    for (int i = 0; i < reads; i++) begin
      bit to;
      longint unsigned acc;
      u_cpu.cpu_ar(8'(40 + i), 48'(peer_base(port)) + 48'(512 * i), 16, 3'd5, acc, to);
      ar_at.push_back(to ? 0 : acc);
    end
  join_none
  for (int i = 0; i < reads; i++) ids.push_back(8'(40 + i));
  wait_cycles(1500);
  $display("tag_exhaust_linkdown: %0d reads accepted, %0d requests at the port before link down", ar_at.size(),
           dev_req[port].size());
  link_want_up[port] = 0;
  down_at = cal_scoreboard_pkg::now;
  wait_cpu_r(ids, 6 * MicroCycles, done);
  for (int w = 0; w < 8 * MicroCycles && ar_at.size() < reads; w++) @(posedge clk);
  if (ar_at.size() < reads) cal_scoreboard_pkg::fail($sformatf("link down: only %0d of %0d AR accepted", ar_at.size(), reads));
  wait_cycles(2 * MicroCycles);
  if (!done) cal_scoreboard_pkg::fail("link down: not every CPU read was answered");
  foreach (ids[i]) begin
    axi_r_t r[$];
    longint unsigned c[$];
    longint unsigned start;
    check_r_error(ids[i], 16, $sformatf("link down read %0d", i));
    cpu_r_beats(ids[i], r, c);
    if (c.size() == 0 || i >= ar_at.size()) continue;
    start = (ar_at[i] > down_at) ? ar_at[i] : down_at;
    if (c[c.size() - 1] > start + MicroCycles) begin
      cal_scoreboard_pkg::fail($sformatf("link down read %0d: last R %0d cycles after link down or its AR", i,
                                         c[c.size() - 1] - start));
    end
  end
  link_want_up[port] = 1;
  wait_cycles(2000);
  // Link down is logged and the port passes through drained; counters are not compared here
endtask
