// A peer completion of a timed-out read waits at the requester's egress port for
// more than one timeout period after the timeout, past the end of the read's
// quarantine, and the requester reuses the tag for a new read to the same target.
// The stale completion must never leave, and each read gets exactly one answer.
task automatic test_peer_late_cpl();
  int unsigned requester = 0;
  int unsigned target = 1;
  bit [47:0] window = 48'(peer_base(target));
  longint unsigned limit = 200 * TickCycles;
  bit [7:0] tag = 8'h33;
  cal_tlp host;
  cal_tlp first;
  cal_tlp second;
  cal_tlp stale;
  cal_tlp answer;
  cal_tlp sent[$];
  ref_cpl_piece_t pieces[$];
  bit [63:0] start;
  int idx;
  int unsigned aborts;
  int unsigned answers;
  int unsigned host_cpls;
  int unsigned stale_seen;

  reset_block();
  configure(1);
  cal_scoreboard_pkg::cpl_abort_by_test[requester] = 1;
  wait_links_ready();
  cam_write(0, port_rid(requester), 16'hFFFF, window, window + 48'hF000, 1, 1, target);
  cam_commit();

  // The requester's partner grants no completion credits from here on
  link_fc_hold_class[requester] = 3'b100;

  // Host read data first, so that every later completion queues behind it
  host = make_read(requester, HostBase + 64'h80, 64, 8'h10);
  send(requester, host);
  first = make_read(requester, 64'(window) + 64'h100, 128, tag);
  send(requester, first);
  wait_tx_match(target, first.hdr, 2000, idx);
  if (idx < 0) cal_scoreboard_pkg::fail("peer_late_cpl: the first read never reached its target");
  wait_cycles(200);

  // Half of the first read, accepted and queued, then the timeout closes the read
  start = ref_addr(first.hdr);
  ref_split_completion(start, 128, 64, pieces);
  stale = new();
  stale.hdr = ref_cpl_hdr(1, port_rid(target), CplSc, pieces[0].byte_count, port_rid(requester), tag,
                          pieces[0].lower_addr, pieces[0].length);
  for (int d = 0; d < pieces[0].length; d++) stale.data.push_back($urandom);
  send(target, stale);
  for (int w = 0; w < 200 && link_send_q[target].size() != 0; w++) @(posedge clk);
  wait_cycles(50);

  // The model expects a forwarded completion; this one must be cancelled instead
  for (int i = 0; i < cal_scoreboard_pkg::exp_tx[requester].size(); i++) begin
    if (cal_scoreboard_pkg::exp_tx[requester][i].hdr == stale.hdr) begin
      cal_scoreboard_pkg::exp_tx[requester].delete(i);
      cal_scoreboard_pkg::exp_tx_src[requester].delete(i);
      cal_scoreboard_pkg::exp_tx_opt[requester].delete(i);
      break;
    end
  end
  for (int k = 0; k < cal_scoreboard_pkg::peer_slots.size(); k++) begin
    if (cal_scoreboard_pkg::peer_slots[k].rid == port_rid(requester) && cal_scoreboard_pkg::peer_slots[k].tag == tag) begin
      cal_scoreboard_pkg::peer_slots.delete(k);
      break;
    end
  end

  // Past the timeout and one more timeout period, the tag is used again for the same target
  while (cal_scoreboard_pkg::now < first.cycle + 2 * limit + 2 * MicroCycles) @(posedge clk);
  second = make_read(requester, 64'(window) + 64'h100, 64, tag);
  send(requester, second);
  wait_tx_match(target, second.hdr, 2000, idx);
  if (idx < 0) begin
    cal_scoreboard_pkg::fail("peer_late_cpl: the second read never reached its target");
  end else begin
    ref_split_completion(ref_addr(second.hdr), 64, 64, pieces);
    answer = new();
    answer.hdr = ref_cpl_hdr(1, port_rid(target), CplSc, pieces[0].byte_count, port_rid(requester), tag,
                             pieces[0].lower_addr, pieces[0].length);
    for (int d = 0; d < pieces[0].length; d++) answer.data.push_back($urandom);
    send(target, answer);
  end
  wait_cycles(400);
  $display("peer_late_cpl: completion credits withheld for %0d cycles after the first read (timeout %0d)",
           cal_scoreboard_pkg::now - first.cycle, limit);
  link_fc_hold_class[requester] = '0;
  wait_idle(20000);

  // What the requester saw
  aborts = 0;
  answers = 0;
  host_cpls = 0;
  stale_seen = 0;
  foreach (link_tx_rec[requester][i]) begin
    cal_tlp c = link_tx_rec[requester][i];
    if (ref_class(c.hdr) != ClassCpl || ref_requester_id(c.hdr) != port_rid(requester)) continue;
    if (ref_tag(c.hdr) == 8'h10) host_cpls++;
    if (ref_tag(c.hdr) != tag) continue;
    sent.push_back(c);
    if (c.hdr == stale.hdr && c.data == stale.data) stale_seen++;
    else if (c.hdr[1][15:13] == CplCa) aborts++;
    else if (answer != null && c.hdr == answer.hdr && c.data == answer.data) answers++;
  end
  $display("peer_late_cpl: %0d completions with tag 0x%02h: %0d stale, %0d aborts, %0d answers to the second read",
           sent.size(), tag, stale_seen, aborts, answers);
  if (stale_seen != 0) begin
    cal_scoreboard_pkg::fail("peer_late_cpl: the cancelled completion of the first read reached the requester");
  end
  if (aborts != 1) cal_scoreboard_pkg::fail($sformatf("peer_late_cpl: %0d Completer Aborts, expected 1", aborts));
  if (answers != 1) cal_scoreboard_pkg::fail($sformatf("peer_late_cpl: second read answered %0d times", answers));
  if (sent.size() != 2) begin
    cal_scoreboard_pkg::fail($sformatf("peer_late_cpl: %0d completions with the reused tag, expected 2", sent.size()));
  end else if (sent[0].hdr[1][15:13] != CplCa || int'(sent[0].hdr[1][11:0]) != 128) begin
    cal_scoreboard_pkg::fail($sformatf("peer_late_cpl: first answer hdr %h, expected a CA for 128 bytes",
                                       sent[0].hdr));
  end
  if (host_cpls != 1) cal_scoreboard_pkg::fail($sformatf("peer_late_cpl: host read answered %0d times", host_cpls));
  check_credits_returned();
endtask
