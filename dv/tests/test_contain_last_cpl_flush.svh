// A peer read of port 0 to the last port gets its only completion, and the
// target's link goes down (trigger disabled) from 0 to LastCplFlushLast cycles
// after that completion's last beat reached the target. The flush then meets
// the completion before its slot check, between its acceptance as the read's
// last completion and its push into the requester's egress queue, or after
// the push. The requester must get the read's 64 bytes or one UR for them.
// Both outcomes must be seen, so that the sweep spans every stage in between.
localparam int unsigned LastCplFlushLast = 24;
localparam int unsigned LastCplFlushBytes = 64;

task automatic last_cpl_flush_round(int unsigned requester, int unsigned target, int unsigned offset,
                                    output bit got_data, output bit got_ur);
  string what = $sformatf("contain_last_cpl_flush offset %0d", offset);
  bit [7:0] tag = 8'(8'h40 + offset);
  int unsigned sent = 0;
  int unsigned urs = 0;
  int unsigned others = 0;
  int unsigned first = link_tx_rec[requester].size();
  longint unsigned at;
  bit [31:0] state;
  cal_tlp rd;
  cal_tlp cpls[$];
  int idx;

  // Quarantine records of earlier rounds can hold the read for a timeout period
  rd = make_read(requester, 64'(peer_base(target)) + 64'h800, LastCplFlushBytes, tag);
  send(requester, rd);
  wait_tx_match(target, rd.hdr, 60000, idx);
  if (idx < 0) begin
    cal_scoreboard_pkg::fail($sformatf("%s: the peer read never reached its target", what));
    return;
  end
  split_cpls(target, rd, cpls);
  if (cpls.size() != 1) cal_scoreboard_pkg::fail($sformatf("%s: %0d completions planned", what, cpls.size()));

  // Link down a set number of cycles after the completion's last beat
  @(negedge clk);
  send(target, cpls[0]);
  while (cpls[0].cycle == 0) @(negedge clk);
  repeat (offset) @(negedge clk);
  link_want_up[target] = 0;
  cal_scoreboard_pkg::contain_port(target);
  expect_error_nohdr(target, ErrLinkDown);
  wait_cycles(20);
  drop_unsent(target);
  wait_cycles(AnswerLimit);

  for (int i = int'(first); i < link_tx_rec[requester].size(); i++) begin
    cal_tlp c = link_tx_rec[requester][i];
    if (ref_class(c.hdr) != ClassCpl || ref_requester_id(c.hdr) != port_rid(requester) || ref_tag(c.hdr) != tag) begin
      continue;
    end
    if (urs != 0) begin
      others++;
    end else if (c.hdr[1][15:13] == CplUr) begin
      urs++;
      if (int'(c.hdr[1][11:0]) != LastCplFlushBytes - sent) begin
        cal_scoreboard_pkg::fail($sformatf("%s: UR hdr %h after %0d bytes", what, c.hdr, sent));
      end
    end else begin
      sent += cal_scoreboard_pkg::cpl_bytes(c.hdr, c.data.size());
    end
  end
  got_data = (sent == LastCplFlushBytes);
  got_ur = (urs != 0);
  $display("%s: completion's last beat at cycle %0d, %0d bytes of data and %0d UR at the requester", what,
           cpls[0].cycle, sent, urs);
  if (others != 0) cal_scoreboard_pkg::fail($sformatf("%s: completions after the UR", what));
  if (urs > 1 || (urs == 0 && sent != LastCplFlushBytes) || (urs == 1 && sent != 0)) begin
    cal_scoreboard_pkg::fail($sformatf("%s: %0d bytes and %0d URs for a %0d-byte read", what, sent, urs,
                                       LastCplFlushBytes));
  end

  link_want_up[target] = 1;
  wait_port_state(target, PortNormal, 4000, at, state);
  if (at == 0) cal_scoreboard_pkg::fail($sformatf("%s: not normal again, PORT_STATE 0x%08h", what, state));
  cal_scoreboard_pkg::release_port(target);
  wait_idle(20000);
endtask

task automatic test_contain_last_cpl_flush();
  int unsigned requester = 0;
  int unsigned target = NumPorts - 1;
  int unsigned data_rounds = 0;
  int unsigned ur_rounds = 0;
  bit got_data;
  bit got_ur;
  reset_block();
  configure(1);
  wait_links_ready();
  cam_open_all();
  u_apb.apb_write(port_reg(target, 4), 32'hBF);
  u_apb.apb_write(RegCplTimeout, 200);

  for (int unsigned offset = 0; offset <= LastCplFlushLast; offset++) begin
    last_cpl_flush_round(requester, target, offset, got_data, got_ur);
    if (got_data) data_rounds++;
    if (got_ur) ur_rounds++;
  end
  $display("contain_last_cpl_flush: %0d rounds answered with data, %0d with a UR", data_rounds, ur_rounds);
  if (data_rounds == 0 || ur_rounds == 0) begin
    cal_scoreboard_pkg::fail("contain_last_cpl_flush: the sweep did not span both outcomes");
  end
  check_credits_returned();
  check_error_log();
endtask
