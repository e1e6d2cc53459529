// UR, CA and CRS status on MMIO and configuration reads, and a completion timeout:
// answer at the CPU slave, counters and first-error log of the request's port
task automatic cpu_error_case(int unsigned p, bit cfg_read, cpl_status_e status, bit [7:0] id, bit [47:0] addr);
  int unsigned prior = own_req_hdr[p].size();
  int unsigned waited = 0;
  tlp_hdr_t req;
  cal_tlp c;
  bit [7:0] ids[$];
  bit done;
  bit to;
  longint unsigned acc;
  axi_r_t r[$];
  longint unsigned cyc[$];
  err_type_e want[$];
  string what = $sformatf("%s read with status %0d", cfg_read ? "configuration" : "MMIO", status);

  u_cpu.cpu_ar(id, addr, 1, cfg_read ? 3'd2 : 3'd5, acc, to);
  if (to) cal_scoreboard_pkg::fail($sformatf("%s: AR not accepted", what));
  while (own_req_hdr[p].size() == prior && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  if (own_req_hdr[p].size() == prior) begin
    cal_scoreboard_pkg::fail($sformatf("%s: no request at port %0d", what, p));
    return;
  end
  req = own_req_hdr[p][prior];
  c = own_cpl(p, req, status);
  wait_cycles(10);
  send(p, c);

  ids.push_back(id);
  wait_cpu_r(ids, 2000, done);
  wait_cycles(20);
  cpu_r_beats(id, r, cyc);
  if (r.size() != 1) begin
    cal_scoreboard_pkg::fail($sformatf("%s: %0d R beats, expected 1", what, r.size()));
  end else if (cfg_read && status inside {CplUr, CplCrs}) begin
    if (r[0].resp != AxiRespOkay || r[0].data[32 * addr[4:2] +: 32] != '1) begin
      cal_scoreboard_pkg::fail($sformatf("%s: resp %0d dword %h, expected OKAY and all ones", what, r[0].resp,
                                         r[0].data[32 * addr[4:2] +: 32]));
    end
  end else if (cfg_read) begin
    if (r[0].resp != AxiRespSlvErr || r[0].data[32 * addr[4:2] +: 32] != '1) begin
      cal_scoreboard_pkg::fail($sformatf("%s: resp %0d dword %h, expected SLVERR and all ones", what, r[0].resp,
                                         r[0].data[32 * addr[4:2] +: 32]));
    end
  end else begin
    check_r_error(id, 1, what);
  end

  case (status)
    CplUr: want.push_back(ErrCplUr);
    CplCa: want.push_back(ErrCplAbort);
    default: ;
  endcase
  check_err_counts(p, want, what);
  if (want.size() != 0) begin
    check_err_log_entry(p, want[0], c.hdr, what);
  end else begin
    bit [31:0] info;
    tlp_hdr_t got;
    read_err_log(p, info, got);
    if (info[0]) cal_scoreboard_pkg::fail($sformatf("%s: error log valid (LOG_INFO 0x%08h)", what, info));
  end
  clear_err(p);
endtask

task automatic test_cpu_error_log();
  int unsigned pa = 0;
  int unsigned pb = NumPorts - 1;
  int index;
  bit [7:0] ids[$];
  bit done;
  bit to;
  longint unsigned acc;
  err_type_e want[$];
  bit [47:0] addr;

  cpu_setup();
  own_req_clear();
  dev_start();
  for (int p = 0; p < NumPorts; p++) begin
    dev_silent[p] = 1;
    dev_cfg_silent[p] = 1;
  end

  // Completion status on MMIO and configuration reads
  cpu_error_case(pa, 0, CplUr, 8'h01, 48'(peer_base(pa)) + 48'h100);
  cpu_error_case(pb, 0, CplCa, 8'h02, 48'(peer_base(pb)) + 48'h140);
  cpu_error_case(pb, 1, CplUr, 8'h03, ecam_addr(port_sec_bus(pb), 5'd0, 3'd0, 12'h004));
  cpu_error_case(pa, 1, CplCa, 8'h04, ecam_addr(port_sec_bus(pa), 5'd0, 3'd0, 12'h008));
  cpu_error_case(pa, 1, CplCrs, 8'h05, ecam_addr(port_sec_bus(pa), 5'd0, 3'd0, 12'h000));

  // Completion timeout: logged with the request's header as it left the port
  u_apb.apb_write(RegCplTimeout, 200);
  addr = 48'(peer_base(pb)) + 48'h300;
  u_cpu.cpu_ar(8'h06, addr, 1, 3'd5, acc, to);
  ids.push_back(8'h06);
  wait_cpu_r(ids, 200 * TickCycles + 4 * MicroCycles, done);
  wait_cycles(20);
  check_r_error(8'h06, 1, "timed-out read");
  index = own_req_find(pb, 64'(addr));
  want.push_back(ErrCplTimeout);
  check_err_counts(pb, want, "timed-out read");
  if (index < 0) cal_scoreboard_pkg::fail("timed-out read: request never left the port");
  else check_err_log_entry(pb, ErrCplTimeout, own_req_hdr[pb][index], "timed-out read");
  clear_err(pb);

  // No other port logged anything
  want.delete();
  for (int p = 0; p < NumPorts; p++) check_err_counts(p, want, "end of test");
  wait_idle(20000);
  check_credits_returned();
endtask
