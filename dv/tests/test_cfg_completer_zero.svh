// ECAM reads of each root port's header and of devices behind it that answer as 0:0.0
task automatic test_cfg_completer_zero();
  bit [7:0] ids[$];
  bit [31:0] want[$];
  bit [15:0] target[$];
  bit done;
  bit to;
  longint unsigned acc;
  bit [31:0] bus_word;

  cpu_setup();
  dev_start();

  for (int p = 0; p < NumPorts; p++) begin
    bus_word = {8'h00, port_sec_bus(p) + 8'h0F, port_sec_bus(p), 8'h00};
    // Header of the root port on bus 0: class code and bus numbers
    u_cpu.cpu_ar(8'(4 * p), ecam_addr(8'h00, 5'(p), 3'd0, 12'h008), 1, 3'd2, acc, to);
    ids.push_back(8'(4 * p));
    want.push_back(32'h0604_0000);
    target.push_back('1);
    u_cpu.cpu_ar(8'(4 * p + 1), ecam_addr(8'h00, 5'(p), 3'd0, 12'h018), 1, 3'd2, acc, to);
    ids.push_back(8'(4 * p + 1));
    want.push_back(bus_word);
    target.push_back('1);
    // Device 0 on the secondary bus, and a device on a bus below it
    u_cpu.cpu_ar(8'(4 * p + 2), ecam_addr(port_sec_bus(p), 5'd0, 3'd0, 12'h000), 1, 3'd2, acc, to);
    ids.push_back(8'(4 * p + 2));
    want.push_back(dev_cfg_dword(p, {port_sec_bus(p), 8'h00}, 12'h000));
    target.push_back({port_sec_bus(p), 8'h00});
    u_cpu.cpu_ar(8'(4 * p + 3), ecam_addr(port_sec_bus(p) + 8'h1, 5'd2, 3'd1, 12'h104), 1, 3'd2, acc, to);
    ids.push_back(8'(4 * p + 3));
    want.push_back(dev_cfg_dword(p, {port_sec_bus(p) + 8'h1, 5'd2, 3'd1}, 12'h104));
    target.push_back({port_sec_bus(p) + 8'h1, 5'd2, 3'd1});
    if (to) cal_scoreboard_pkg::fail($sformatf("port %0d: ECAM AR not accepted", p));
  end
  wait_cpu_r(ids, 8000, done);
  if (!done) cal_scoreboard_pkg::fail("ECAM reads: R missing");
  wait_cycles(50);

  foreach (ids[i]) begin
    axi_r_t r[$];
    longint unsigned c[$];
    bit [47:0] addr;
    cpu_r_beats(ids[i], r, c);
    if (r.size() != 1) begin
      cal_scoreboard_pkg::fail($sformatf("ECAM read ID %0d: %0d R beats, expected 1", ids[i], r.size()));
      continue;
    end
    // The dword sits on the byte lanes of its address
    addr = (target[i] == '1) ? ecam_addr(8'h00, 5'(ids[i] / 4), 3'd0, (ids[i] % 4 == 0) ? 12'h008 : 12'h018)
                             : ecam_addr(target[i][15:8], target[i][7:3], target[i][2:0],
                                         (ids[i] % 4 == 2) ? 12'h000 : 12'h104);
    if (r[0].resp != AxiRespOkay || r[0].data[32 * addr[4:2] +: 32] != want[i]) begin
      cal_scoreboard_pkg::fail($sformatf("ECAM read ID %0d: resp %0d dword %h, expected OKAY and %h", ids[i],
                                         r[0].resp, r[0].data[32 * addr[4:2] +: 32], want[i]));
    end
  end

  // One Type 0 and one Type 1 configuration read at each port, from the root port's own ID
  for (int p = 0; p < NumPorts; p++) begin
    int unsigned seen = 0;
    foreach (dev_req[p][i]) begin
      tlp_hdr_t h = dev_req[p][i].hdr;
      bit [7:0] ft = h[0][31:24];
      bit type1 = ft == TlpCfgRd1;
      bit [15:0] t = type1 ? {port_sec_bus(p) + 8'h1, 5'd2, 3'd1} : {port_sec_bus(p), 8'h00};
      tlp_hdr_t exp_h = ref_cfg_hdr(0, type1, t, type1 ? 12'h104 : 12'h000, own_id(p), h[1][15:8], 4'hF);
      seen++;
      if (!(ft inside {TlpCfgRd0, TlpCfgRd1}) || h != exp_h) begin
        cal_scoreboard_pkg::fail($sformatf("port %0d: configuration request hdr %h, expected %h", p, h, exp_h));
      end
    end
    if (seen != 2) cal_scoreboard_pkg::fail($sformatf("port %0d: %0d configuration requests, expected 2", p, seen));
  end
  $display("cfg_completer_zero: %0d ECAM reads", ids.size());
  wait_idle(20000);
  check_credits_returned();
  check_error_log();
endtask
