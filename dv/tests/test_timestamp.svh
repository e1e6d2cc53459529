// Nanosecond read-out equals floor(cycles x 25 / 9) at loaded and free-running
// counts, and event log timestamps follow the same rule
task automatic test_timestamp();
  bit [63:0] loads[$] = '{64'd0, 64'd1, 64'd8, 64'd9, 64'd1000, 64'h0000_0000_FFFF_FFF0, 64'h0000_0001_0000_0005,
                          64'h1234_5678_9ABC_DEF0, 64'hFFFF_FFFF_FFFF_FF00};
  reset_block();
  configure();
  wait_links_ready();

  // Free running from reset, then loaded values across the word boundaries
  sample_time(0, 0);
  for (int i = 0; i < loads.size(); i++) sample_time(1, loads[i]);
  for (int i = 0; i < 20; i++) sample_time(1, {$urandom, $urandom});

  // MSI events carry timestamps
  u_apb.apb_write(16'h4000 + 16'h0, 32'h0);
  for (int p = 0; p < NumPorts; p++) send(p, make_msi(p, 1));
  wait_idle(10000);
  check_events(NumPorts);
  check_error_log();
endtask

task automatic sample_time(bit load, bit [63:0] value);
  bit [31:0] lo;
  bit [31:0] mid;
  bit [31:0] hi;
  bit [31:0] status;
  bit [63:0] cycles;
  bit [66:0] ns;
  int unsigned polls = 0;
  if (load) begin
    u_apb.apb_write(16'h400C, value[63:32]);
    u_apb.apb_write(16'h4008, value[31:0]);
  end
  u_apb.apb_write(16'h4000, 32'h1);
  do begin
    u_apb.apb_read(16'h4000, status);
    polls++;
  end while (status[0] && polls < 100);
  if (status[0]) cal_scoreboard_pkg::fail("time conversion stayed busy");
  u_apb.apb_read(16'h4010, lo);
  u_apb.apb_read(16'h4014, hi);
  cycles = {hi, lo};
  u_apb.apb_read(16'h4018, lo);
  u_apb.apb_read(16'h401C, mid);
  u_apb.apb_read(16'h4020, hi);
  ns = {hi[2:0], mid, lo};
  if (ns != ref_ns(cycles)) begin
    cal_scoreboard_pkg::fail($sformatf("time: %0d cycles read as %0d ns, expected %0d", cycles, ns,
                                       ref_ns(cycles)));
  end
  if (load && (cycles < value || cycles - value > 64)) begin
    cal_scoreboard_pkg::fail($sformatf("time: loaded %0d, sampled %0d", value, cycles));
  end
  if (!load && (cycles > cycle - reset_cycle + 2 || cycles + 64 < cycle - reset_cycle)) begin
    cal_scoreboard_pkg::fail($sformatf("time: sampled %0d cycles, %0d since reset", cycles, cycle - reset_cycle));
  end
endtask

task automatic check_events(int unsigned msis);
  bit [31:0] status;
  bit [31:0] info;
  bit [31:0] lo;
  bit [31:0] mid;
  bit [31:0] hi;
  bit [63:0] cycles;
  bit [66:0] ns;
  int unsigned seen = 0;
  for (int i = 0; i < 200; i++) begin
    int unsigned polls = 0;
    // The next entry needs a few cycles to reach the head after a pop
    do begin
      u_apb.apb_read(16'h4034, status);
      polls++;
    end while (!status[8] && polls < 20);
    if (!status[8]) break;
    u_apb.apb_read(16'h4040, info);
    u_apb.apb_read(16'h4050, lo);
    u_apb.apb_read(16'h4054, hi);
    cycles = {hi, lo};
    u_apb.apb_read(16'h4044, lo);
    u_apb.apb_read(16'h4048, mid);
    u_apb.apb_read(16'h404C, hi);
    ns = {hi[2:0], mid, lo};
    if (ns != ref_ns(cycles)) begin
      cal_scoreboard_pkg::fail($sformatf("event %0d: %0d cycles stamped %0d ns, expected %0d", i, cycles, ns,
                                         ref_ns(cycles)));
    end
    if (info[1:0] == EventMsi) seen++;
    u_apb.apb_write(16'h403C, 32'h0);
  end
  if (seen != msis) cal_scoreboard_pkg::fail($sformatf("event log holds %0d MSI events, expected %0d", seen, msis));
endtask
