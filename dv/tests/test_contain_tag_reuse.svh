// A peer read closed by its target's containment frees its requester ID and tag
// once its UR has left, and new requests of the requester that reuse them are new
// transactions. The requester reuses the tag for a host read, an unclaimed read, a
// peer read to a third port (large build), a read to the contained target, a read
// to the released target inside the quarantine and one after it. Each must get
// exactly the completions of its own outcome.
localparam int unsigned TagReuseWait = 2000;

// Every completion the scoreboard expects at the requester has left, and no UR or
// Completer Abort is still owed
task automatic tag_reuse_wait(string what, int unsigned requester);
  int unsigned waited = 0;
  while (cal_scoreboard_pkg::exp_tx[requester].size() != 0 || cal_scoreboard_pkg::contain_outstanding(0) != 0
         || cal_scoreboard_pkg::ca_owed.size() != 0) begin
    @(posedge clk);
    waited++;
    if (waited > TagReuseWait) begin
      cal_scoreboard_pkg::fail($sformatf("%s: %0d completions expected at port %0d, %0d URs and %0d Completer Aborts owed after %0d cycles",
                                         what, cal_scoreboard_pkg::exp_tx[requester].size(), requester,
                                         cal_scoreboard_pkg::contain_outstanding(0), cal_scoreboard_pkg::ca_owed.size(),
                                         TagReuseWait));
      break;
    end
  end
endtask

// Completions of the tag that left the requester from record first on, with their
// bytes, and those with another status
function automatic void tag_reuse_count(int unsigned requester, bit [7:0] tag, int unsigned first, cpl_status_e status,
                                        output int unsigned count, output int unsigned bytes, output int unsigned other);
  count = 0;
  bytes = 0;
  other = 0;
  for (int i = int'(first); i < link_tx_rec[requester].size(); i++) begin
    cal_tlp c = link_tx_rec[requester][i];
    if (ref_class(c.hdr) != ClassCpl || ref_tag(c.hdr) != tag || ref_requester_id(c.hdr) != port_rid(requester)) continue;
    if (c.hdr[1][15:13] != status) begin
      other++;
      continue;
    end
    count++;
    bytes += (c.data.size() != 0) ? cal_scoreboard_pkg::cpl_bytes(c.hdr, c.data.size()) : int'(c.hdr[1][11:0]);
  end
endfunction

// One reuse of the tag: send the request, wait for its answer and check it
task automatic tag_reuse_step(string what, int unsigned requester, cal_tlp rd, cpl_status_e status, int unsigned bytes);
  int unsigned first = link_tx_rec[requester].size();
  int unsigned count;
  int unsigned got;
  int unsigned other;
  send(requester, rd);
  got = 0;
  for (int w = 0; w < TagReuseWait && got < bytes; w++) begin
    @(posedge clk);
    tag_reuse_count(requester, ref_tag(rd.hdr), first, status, count, got, other);
  end
  tag_reuse_wait(what, requester);
  wait_cycles(100);
  tag_reuse_count(requester, ref_tag(rd.hdr), first, status, count, got, other);
  $display("%s: %0d completions with status %0d for %0d bytes", what, count, status, got);
  if (count == 0 || got != bytes || other != 0) begin
    cal_scoreboard_pkg::fail($sformatf("%s: %0d completions with status %0d for %0d bytes and %0d with another status, expected %0d bytes",
                                       what, count, status, got, other, bytes));
  end
endtask

task automatic test_contain_tag_reuse();
  int unsigned requester = 0;
  int unsigned target = NumPorts - 1;
  bit [7:0] tag = 8'h90;
  bit [63:0] window = 64'(peer_base(target)) + 64'h2000;
  longint unsigned expires = 0;
  longint unsigned at;
  bit [31:0] state;
  cal_tlp rd;
  cal_tlp t;
  cal_tlp cpls[$];
  int idx;
  bit seen;

  reset_block();
  configure(1);
  wait_links_ready();
  cam_open_all();
  peer_dev_start();
  peer_dev_silent[target] = 1;

  // OLD READ
  // Half of it reaches the requester, then the target is contained
  rd = make_read(requester, window, 256, tag);
  send(requester, rd);
  wait_tx_match(target, rd.hdr, TagReuseWait, idx);
  if (idx < 0) cal_scoreboard_pkg::fail("contain_tag_reuse: the first read never reached its target");
  split_cpls(target, rd, cpls);
  send(target, cpls[0]);
  wait_tx_match(requester, cpls[0].hdr, TagReuseWait, idx);
  if (idx < 0) cal_scoreboard_pkg::fail("contain_tag_reuse: the first completion never reached the requester");
  t = trigger_tlp(target, TrigMalformed, host_page(target, 0, 0));
  send(target, t);
  wait_link_disable(target, 400, seen);
  if (!seen) cal_scoreboard_pkg::fail("contain_tag_reuse: no link disable after the trigger");
  else check_disable_delay(target, t, "contain_tag_reuse");
  drop_unsent(target);
  tag_reuse_wait("contain_tag_reuse: old read", requester);
  wait_cycles(40);
  check_closed_read("contain_tag_reuse: old read", requester, port_rid(requester), tag, 256, t.cycle, 0);
  foreach (cal_scoreboard_pkg::quarantine[i]) begin
    if (cal_scoreboard_pkg::quarantine[i].tag == tag && cal_scoreboard_pkg::quarantine[i].target_port == target) begin
      expires = cal_scoreboard_pkg::quarantine[i].expires;
    end
  end
  if (expires == 0) cal_scoreboard_pkg::fail("contain_tag_reuse: the model keeps no quarantine for the old read");

  // NEW REQUESTS WITH THE SAME TAG
  // While the target is not normal
  tag_reuse_step("contain_tag_reuse: host read", requester, make_read(requester, host_page(requester, 0, 0), 64, tag),
                 CplSc, 64);
  tag_reuse_step("contain_tag_reuse: unclaimed read", requester, make_read(requester, UnclaimedAddr, 32, tag), CplUr, 32);
  if (NumPorts > 2) begin
    tag_reuse_step("contain_tag_reuse: peer read to a third port", requester,
                   make_read(requester, 64'(peer_base(1)) + 64'h2000, 192, tag), CplSc, 192);
  end
  tag_reuse_step("contain_tag_reuse: read to the contained target", requester,
                 make_read(requester, window + 64'h400, 128, tag), CplUr, 128);

  // Released, inside the quarantine and after it
  wait_port_state(target, PortDrained, DrainedBound, at, state);
  if (at == 0) cal_scoreboard_pkg::fail($sformatf("contain_tag_reuse: not drained, PORT_STATE 0x%08h", state));
  release_and_check(target, "contain_tag_reuse");
  wait_port_state(target, PortNormal, 2000, at, state);
  if (at == 0) cal_scoreboard_pkg::fail("contain_tag_reuse: not normal after release");
  cal_scoreboard_pkg::release_port(target);
  peer_dev_served[target] = link_tx_rec[target].size();
  peer_dev_silent[target] = 0;
  wait_cycles(200);
  tag_reuse_step("contain_tag_reuse: read to the target in its quarantine", requester,
                 make_read(requester, window + 64'h800, 64, tag), CplCa, 64);
  while (cal_scoreboard_pkg::now < expires + 100) @(posedge clk);
  tag_reuse_step("contain_tag_reuse: read to the target after its quarantine", requester,
                 make_read(requester, window + 64'hC00, 256, tag), CplSc, 256);

  wait_idle(20000);
  check_credits_returned();
  check_error_log();
endtask
