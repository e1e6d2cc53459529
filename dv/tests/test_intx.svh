// INTx messages take effect only after every earlier host write of the port has its B
task automatic intx_step(int unsigned port, bit assert_int, int unsigned round);
  cal_tlp t;
  longint unsigned last_b;
  int unsigned waited = 0;
  longint unsigned b_before;
  // One write on every channel, answered late, then the message
  for (int c = 0; c < NumChannels; c++) begin
    send(port, make_write(port, HostBase + 64'(4096 * (NumChannels * (round + 1) + c)) + 64'(512 * port), 128));
  end
  t = new();
  t.hdr = ref_msg_hdr(3'b100, assert_int ? MsgAssertIntA : MsgDeassertIntA, port_rid(port), 8'h0);
  send(port, t);
  while (intx[0] != assert_int && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  if (intx[0] != assert_int) begin
    cal_scoreboard_pkg::fail($sformatf("port %0d: intx_o[0] did not become %0d", port, assert_int));
    return;
  end
  last_b = cal_scoreboard_pkg::port_last_b[port];
  $display("intx: port %0d INTA %0d at cycle %0d, last B of the earlier writes at %0d", port, assert_int,
           cal_scoreboard_pkg::now, last_b);
  if (cal_scoreboard_pkg::port_b_cycles[port].size() < NumChannels * (round + 1)) begin
    cal_scoreboard_pkg::fail($sformatf("port %0d: INTA %0d visible with %0d of %0d writes answered", port,
                                       assert_int, cal_scoreboard_pkg::port_b_cycles[port].size(),
                                       NumChannels * (round + 1)));
  end
endtask

task automatic test_intx();
  int unsigned port = NumPorts - 1;
  bit [31:0] value;
  reset_block();
  configure();
  for (int c = 0; c < NumChannels; c++) mem_b_latency[c] = 200 + 40 * c;
  wait_links_ready();

  if (intx != 4'h0) cal_scoreboard_pkg::fail("intx_o set after reset");
  intx_step(port, 1, 0);
  u_apb.apb_read(16'h300C, value);
  if (value != 32'h1 << (4 * port)) cal_scoreboard_pkg::fail($sformatf("INTX register 0x%08h with INTA asserted", value));
  intx_step(port, 0, 1);
  u_apb.apb_read(16'h300C, value);
  if (value != 32'h0) cal_scoreboard_pkg::fail($sformatf("INTX register 0x%08h after deassert", value));
  wait_idle(20000);
  check_credits_returned();
  check_error_log();
endtask
