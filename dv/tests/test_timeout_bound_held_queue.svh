// Timeouts at a target whose receive queue holds a completion that cannot move.
// A requester's partner withholds completion credits, so the completion of its
// peer read waits in the target's receive queue behind a full egress completion
// queue. Reads to the same target that its device never answers must still be
// answered within 1 us of the programmed time.
//
// The small build has two ports, so the held requester is the only other port and
// only the CPU reads to the target are timed there.
localparam longint unsigned HeldQueuePeriod = 200 * TickCycles;   // 18,000 cycles at CPL_TIMEOUT 200
localparam int unsigned HeldQueuePeerReads = 4;
localparam int unsigned HeldQueueCpuReads = 2;
localparam int unsigned HeldQueueFillReads = 3;                  // 512 bytes each, past the 1 KB of the egress queue
localparam int unsigned HeldQueueBytes = 64;
localparam longint unsigned HeldQueueAfter = 2000;               // credits held past the last answer bound
localparam longint unsigned HeldQueueQuiet = 600;
localparam bit [47:0] HeldQueueCpuArea = 48'h0040_0000;

// The cycle in which the target's completion header credits are all back, which is
// when the one completion it received has left its receive queue
bit              held_queue_watch;
int unsigned     held_queue_target;
longint unsigned held_queue_left;

always @(posedge clk) begin
  if (rst_n && held_queue_watch && held_queue_left == 0 && fc_used[held_queue_target][FcCplh] != 0
      && fc_adv[held_queue_target][FcCplh] - fc_init[held_queue_target][FcCplh] >= fc_used[held_queue_target][FcCplh]) begin
    held_queue_left = cal_scoreboard_pkg::now + 1;
  end
end

// Completions of a peer read on its requester's link
function automatic void held_queue_cpls(int unsigned p, cal_tlp rd, ref cal_tlp cpls[$]);
  cpls.delete();
  foreach (link_tx_rec[p][i]) begin
    cal_tlp c = link_tx_rec[p][i];
    if (ref_class(c.hdr) == ClassCpl && ref_requester_id(c.hdr) == ref_requester_id(rd.hdr)
        && ref_tag(c.hdr) == ref_tag(rd.hdr)) cpls.push_back(c);
  end
endfunction

function automatic longint unsigned held_queue_sent(int unsigned q, cal_tlp rd);
  foreach (link_tx_rec[q][i]) if (link_tx_rec[q][i].hdr == rd.hdr) return link_tx_rec[q][i].cycle;
  return 0;
endfunction

// An answer in the window from the programmed time to 1 us after it
function automatic void held_queue_window(string what, longint unsigned sent, longint unsigned answered,
                                          ref string problems[$]);
  if (answered < sent + HeldQueuePeriod || answered > sent + HeldQueuePeriod + MicroCycles) begin
    problems.push_back($sformatf("%s: answered at cycle %0d, %0d cycles after its first beat at the target (cycle %0d), expected %0d to %0d",
                                       what, answered, longint'(answered) - longint'(sent), sent, HeldQueuePeriod,
                                       HeldQueuePeriod + MicroCycles));
  end else begin
    $display("%s: answered %0d cycles after its first beat at the target", what, answered - sent);
  end
endfunction

task automatic test_timeout_bound_held_queue();
  int unsigned r = 0;
  int unsigned q = NumPorts - 1;
  int unsigned p = 1;
  bit with_peer = NumPorts > 2;
  cal_tlp held_rd;
  cal_tlp held_cpl;
  cal_tlp fill[$];
  cal_tlp peer_rd[$];
  bit [7:0] cpu_ids[$];
  bit [47:0] cpu_addrs[$];
  longint unsigned cpu_sent[$];
  longint unsigned held_sent;
  longint unsigned last_bound;
  longint unsigned first_bound;
  longint unsigned held_left_before;
  longint unsigned held_expiry;
  string problems[$];
  longint unsigned credits_at;
  cal_tlp cpls[$];
  int idx;
  bit to;
  longint unsigned acc;

  cpu_setup();
  own_req_clear();
  cam_open_all();
  u_apb.apb_write(RegCplTimeout, 200);
  held_queue_target = q;
  held_queue_left = 0;
  held_queue_watch = 1;
  cal_scoreboard_pkg::cpl_abort_by_test[r] = 1;
  cal_scoreboard_pkg::cpl_abort_by_test[p] = 1;
  // The held requester's egress stall is not a trigger, so it stays normal
  u_apb.apb_write(port_reg(r, 4), 32'h23);

  // r's partner takes no completions, and host read data fills r's egress queue
  link_fc_hold_class[r] = 3'b100;
  wait_cycles(4);
  for (int i = 0; i < HeldQueueFillReads; i++) begin
    cal_tlp t = make_read(r, HostBase + 64'(32'h1000 * i), 512, 8'(8'h40 + i));
    fill.push_back(t);
    send(r, t);
  end
  wait_cycles(400);

  // r's peer read, answered at once by q's device
  held_rd = make_read(r, 64'(peer_base(q)) + 64'h100, HeldQueueBytes, 8'h21);
  send(r, held_rd);
  wait_tx_match(q, held_rd.hdr, 2000, idx);
  if (idx < 0) begin
    cal_scoreboard_pkg::fail("timeout_bound_held_queue: the held requester's read never reached its target");
    return;
  end
  held_sent = link_tx_rec[q][idx].cycle;
  held_cpl = new();
  held_cpl.hdr = ref_cpl_hdr(1, port_rid(q), CplSc, HeldQueueBytes, port_rid(r), 8'h21, 7'h00, HeldQueueBytes / 4);
  for (int d = 0; d < HeldQueueBytes / 4; d++) held_cpl.data.push_back($urandom);
  send(q, held_cpl);
  wait_cycles(100);

  // Reads that q's device never answers
  if (with_peer) begin
    for (int i = 0; i < HeldQueuePeerReads; i++) begin
      cal_tlp t = make_read(p, 64'(peer_base(q)) + 64'(32'h1000 + 32'h100 * i), HeldQueueBytes, 8'(8'h30 + i));
      peer_rd.push_back(t);
      send(p, t);
      wait_cycles(7);
    end
  end
  for (int i = 0; i < HeldQueueCpuReads; i++) begin
    bit [7:0] id = 8'(8'h60 + i);
    bit [47:0] addr = 48'(peer_base(q)) + HeldQueueCpuArea + 48'(32'h100 * i);
    u_cpu.cpu_ar(id, addr, 1, 3'd5, acc, to);
    if (to) cal_scoreboard_pkg::fail($sformatf("timeout_bound_held_queue: MMIO read ID 0x%02h not accepted", id));
    cpu_ids.push_back(id);
    cpu_addrs.push_back(addr);
  end

  // First beats at q
  last_bound = 0;
  first_bound = 0;
  foreach (peer_rd[i]) begin
    longint unsigned sent;
    wait_tx_match(q, peer_rd[i].hdr, 2000, idx);
    sent = idx < 0 ? 0 : link_tx_rec[q][idx].cycle;
    if (sent == 0) cal_scoreboard_pkg::fail($sformatf("timeout_bound_held_queue: peer read %0d of port %0d never reached port %0d", i, p, q));
    if (sent + HeldQueuePeriod + MicroCycles > last_bound) last_bound = sent + HeldQueuePeriod + MicroCycles;
    if (first_bound == 0 || sent + HeldQueuePeriod < first_bound) first_bound = sent + HeldQueuePeriod;
  end
  foreach (cpu_addrs[i]) begin
    wait_own_req(q, 64'(cpu_addrs[i]), 2000, idx);
    cpu_sent.push_back(idx < 0 ? 0 : own_req_cycle[q][idx]);
    if (idx < 0) cal_scoreboard_pkg::fail($sformatf("timeout_bound_held_queue: MMIO read %0d never left port %0d", i, q));
    if (cpu_sent[i] + HeldQueuePeriod + MicroCycles > last_bound) last_bound = cpu_sent[i] + HeldQueuePeriod + MicroCycles;
    if (first_bound == 0 || cpu_sent[i] + HeldQueuePeriod < first_bound) first_bound = cpu_sent[i] + HeldQueuePeriod;
  end

  // Credits come back well after every bound
  while (cal_scoreboard_pkg::now < last_bound + HeldQueueAfter) @(posedge clk);
  foreach (peer_rd[i]) begin
    string what = $sformatf("timeout_bound_held_queue: peer read %0d of port %0d to port %0d, tag 0x%02h", i, p, q,
                            ref_tag(peer_rd[i].hdr));
    held_queue_cpls(p, peer_rd[i], cpls);
    if (cpls.size() != 1 || cpls[0].hdr[0][31:24] != TlpCpl || cpls[0].hdr[1][15:13] != CplCa
        || int'(cpls[0].hdr[1][11:0]) != HeldQueueBytes) begin
      problems.push_back($sformatf("%s: %0d completions by cycle %0d (first hdr %h), expected one Completer Abort for %0d bytes",
                                         what, cpls.size(), cal_scoreboard_pkg::now, cpls.size() != 0 ? cpls[0].hdr : '0,
                                         HeldQueueBytes));
    end
    if (cpls.size() != 0) held_queue_window(what, held_queue_sent(q, peer_rd[i]), cpls[0].cycle, problems);
  end
  foreach (cpu_ids[i]) begin
    string what = $sformatf("timeout_bound_held_queue: MMIO read ID 0x%02h to port %0d", cpu_ids[i], q);
    axi_r_t beats[$];
    longint unsigned at[$];
    cpu_r_beats(cpu_ids[i], beats, at);
    if (beats.size() != 1 || beats[0].resp != AxiRespSlvErr || beats[0].data != '1) begin
      problems.push_back($sformatf("%s: %0d R beats by cycle %0d%s, expected one SLVERR with all ones", what,
                                         beats.size(), cal_scoreboard_pkg::now,
                                         pick_text(beats.size() != 0, $sformatf(", first resp %0d",
                                                                                  beats.size() != 0 ? beats[0].resp : AxiRespOkay), "")));
    end
    if (beats.size() != 0) held_queue_window(what, cpu_sent[i], at[0], problems);
  end

  // The held read. Its completion came in long before the expiry, so it completes
  // the read however long it then waits for r's credits, whether or not it has
  // left q's receive queue by the expiry.
  held_queue_cpls(r, held_rd, cpls);
  if (cpls.size() != 0) begin
    problems.push_back($sformatf("timeout_bound_held_queue: the held read has %0d completions at port %0d while its partner withholds credits",
                                       cpls.size(), r));
  end
  held_left_before = held_queue_left;
  link_fc_hold_class[r] = '0;
  credits_at = cal_scoreboard_pkg::now;
  for (int w = 0; w < 4000; w++) begin
    held_queue_cpls(r, held_rd, cpls);
    if (cpls.size() != 0) break;
    @(posedge clk);
  end
  wait_cycles(HeldQueueQuiet);
  held_queue_watch = 0;
  held_queue_cpls(r, held_rd, cpls);
  held_expiry = queued_cpl_tick_after(held_sent + HeldQueuePeriod);
  $display("%s", $sformatf({"timeout_bound_held_queue: held read of port %0d sent at %0d, completion in at %0d, expiry tick %0d or %0d, ",
                            "completion left port %0d's receive queue at %0d%s, credits back at %0d, %0d completion(s) at port %0d, first at %0d hdr %h"},
           r, held_sent, held_cpl.cycle, held_expiry, held_expiry + TickCycles, q, held_queue_left,
           pick_text(held_left_before == 0, " (after the credits came back)", ""), credits_at, cpls.size(), r,
           cpls.size() != 0 ? cpls[0].cycle : 0, cpls.size() != 0 ? cpls[0].hdr : '0));
  if (held_queue_left == 0) begin
    problems.push_back($sformatf("timeout_bound_held_queue: port %0d never gave back the held completion's credits", q));
  end
  if (held_left_before != 0 && held_left_before <= first_bound) begin
    problems.push_back($sformatf({"timeout_bound_held_queue: the held completion left port %0d's receive queue at %0d, ",
                                        "before the other reads could expire (from %0d), so the queue was not held while they timed out"},
                                       q, held_left_before, first_bound));
  end
  if (cpls.size() != 1 || cpls[0].hdr != held_cpl.hdr || cpls[0].data != held_cpl.data) begin
    problems.push_back($sformatf({"timeout_bound_held_queue: held read: port %0d received its completion at cycle %0d, ",
                                        "before the expiry cycle, so it must complete the read; %0d completions (first hdr %h)"},
                                       q, held_cpl.cycle, cpls.size(), cpls.size() != 0 ? cpls[0].hdr : '0));
  end

  // Logs: a timeout for every read that timed out, and no unexpected completion at q
  begin
    int unsigned count;
    read_err_count(r, ErrCplTimeout, count);
    if (count != 0) begin
      problems.push_back($sformatf("timeout_bound_held_queue: port %0d counts %0d completion timeouts, expected 0", r,
                                         count));
    end
    if (with_peer) begin
      read_err_count(p, ErrCplTimeout, count);
      if (count != HeldQueuePeerReads) begin
        problems.push_back($sformatf("timeout_bound_held_queue: port %0d counts %0d completion timeouts, expected %0d", p,
                                           count, HeldQueuePeerReads));
      end
    end
    read_err_count(q, ErrCplTimeout, count);
    if (count != HeldQueueCpuReads) begin
      problems.push_back($sformatf("timeout_bound_held_queue: port %0d counts %0d completion timeouts, expected %0d", q,
                                         count, HeldQueueCpuReads));
    end
    read_err_count(q, ErrUnexpCpl, count);
    if (count != 0) begin
      problems.push_back($sformatf("timeout_bound_held_queue: port %0d counts %0d unexpected completions, expected 0",
                                         q, count));
    end
  end
  // Every case above is printed before the first failure ends the run
  foreach (problems[i]) cal_scoreboard_pkg::fail(problems[i]);
  wait_idle(20000);
  check_credits_returned();
endtask
