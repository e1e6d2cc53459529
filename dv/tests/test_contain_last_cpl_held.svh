// The last completion of a 512-byte peer read waits in the requester's egress
// queue, held there by withheld completion credits, when the target's link goes
// down with its trigger disabled. The requester must get the read's bytes exactly
// once: the held completion, or one UR for its bytes.
task automatic test_contain_last_cpl_held();
  int unsigned requester = 0;
  int unsigned target = NumPorts - 1;
  int unsigned sent = 0;
  int unsigned urs = 0;
  int unsigned others = 0;
  longint unsigned at;
  bit [31:0] state;
  cal_tlp rd;
  cal_tlp cpls[$];
  int idx;
  reset_block();
  configure(1);
  wait_links_ready();
  cam_open_all();
  u_apb.apb_write(port_reg(target, 4), 32'hBF);

  rd = make_read(requester, 64'(peer_base(target)) + 64'h800, 512, 8'h52);
  send(requester, rd);
  wait_tx_match(target, rd.hdr, 2000, idx);
  if (idx < 0) cal_scoreboard_pkg::fail("contain_last_cpl_held: the peer read never reached its target");
  split_cpls(target, rd, cpls);
  for (int i = 0; i < 3; i++) send(target, cpls[i]);
  wait_tx_match(requester, cpls[2].hdr, 2000, idx);
  if (idx < 0) cal_scoreboard_pkg::fail("contain_last_cpl_held: the first completions never reached the requester");

  // Last completion into the requester's egress queue, then the target's link goes
  link_fc_hold_class[requester] = 3'b100;
  send(target, cpls[3]);
  wait_cycles(300);
  link_want_up[target] = 0;
  cal_scoreboard_pkg::contain_port(target);
  expect_error_nohdr(target, ErrLinkDown);
  wait_cycles(20);
  drop_unsent(target);
  wait_cycles(200);
  link_fc_hold_class[requester] = '0;
  wait_cycles(AnswerLimit);

  foreach (link_tx_rec[requester][i]) begin
    cal_tlp c = link_tx_rec[requester][i];
    if (ref_class(c.hdr) != ClassCpl || ref_requester_id(c.hdr) != port_rid(requester) || ref_tag(c.hdr) != 8'h52) begin
      continue;
    end
    if (urs != 0) begin
      others++;
    end else if (c.hdr[1][15:13] == CplUr) begin
      urs++;
      if (int'(c.hdr[1][11:0]) != 512 - sent) begin
        cal_scoreboard_pkg::fail($sformatf("contain_last_cpl_held: UR hdr %h after %0d bytes", c.hdr, sent));
      end
    end else begin
      sent += cal_scoreboard_pkg::cpl_bytes(c.hdr, c.data.size());
    end
  end
  $display("contain_last_cpl_held: %0d bytes of data and %0d UR at the requester", sent, urs);
  if (others != 0) cal_scoreboard_pkg::fail("contain_last_cpl_held: completions after the UR");
  if (urs > 1 || (urs == 0 && sent != 512)) begin
    cal_scoreboard_pkg::fail($sformatf("contain_last_cpl_held: %0d bytes and %0d URs for a 512-byte read", sent,
                                       urs));
  end

  link_want_up[target] = 1;
  wait_port_state(target, PortNormal, 4000, at, state);
  if (at == 0) cal_scoreboard_pkg::fail($sformatf("contain_last_cpl_held: not normal again, PORT_STATE 0x%08h", state));
  cal_scoreboard_pkg::release_port(target);
  wait_idle(20000);
  check_credits_returned();
  check_error_log();
endtask
