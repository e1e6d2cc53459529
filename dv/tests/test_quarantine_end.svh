// Late completions of a timed-out peer read around the tick that ends its quarantine
localparam int unsigned QuarEndTicks = 300;
localparam int QuarEndFirstOffset = -4;
localparam int unsigned QuarEndRounds = 8;          // last beat at E - 4 to E + 3
localparam int unsigned QuarEndBytes = 64;
localparam int unsigned QuarEndFillReads = 6;
localparam int unsigned QuarEndFillBytes = 256;
localparam longint unsigned QuarEndHeldLead = 700;   // hold and fill before the late completion
localparam longint unsigned QuarEndGap = 40;         // from the late completion to the new read

// Latest tick before cycle c. Ticks fall every TickCycles cycles after the
// cycle in which the counter reads 0 after reset.
function automatic longint unsigned quar_end_tick_before(longint unsigned c);
  longint unsigned zero = reset_cycle + RefCounterStart;
  return zero + ((c - 1 - zero) / TickCycles) * TickCycles;
endfunction

function automatic longint unsigned quar_end_cplh_returned(int unsigned p);
  return longint'(fc_adv[p][FcCplh] - fc_init[p][FcCplh]);
endfunction

task automatic test_quarantine_end();
  int unsigned requester = 0;
  int unsigned target = 1;

  reset_block();
  configure(1);
  cal_scoreboard_pkg::cpl_abort_by_test[requester] = 1;
  // Late completions are placed to the cycle
  link_rate_model[target] = 0;
  wait_links_ready();
  cam_open_all();
  u_apb.apb_write(RegCplTimeout, QuarEndTicks);

  quar_end_batch(requester, target, 0, 8'h60);
  quar_end_batch(requester, target, 1, 8'h70);

  wait_idle(4000);
  check_credits_returned();
endtask

// One round per offset. The first reads of a batch go out together, so that
// every abort has left before the first round withholds completion credits.
task automatic quar_end_batch(int unsigned requester, int unsigned target, bit held, bit [7:0] tag_base);
  longint unsigned limit = longint'(QuarEndTicks) * TickCycles;
  longint unsigned spacing = held ? 2500 : 1500;
  longint unsigned start;
  cal_tlp first[QuarEndRounds];
  longint unsigned abort_at[QuarEndRounds];
  longint unsigned ends[QuarEndRounds];
  int unsigned found;
  int idx;

  // FIRST READS, NEVER ANSWERED
  start = cal_scoreboard_pkg::now;
  for (int k = 0; k < QuarEndRounds; k++) begin
    int unsigned tx_seen = link_tx_rec[target].size();
    while (cal_scoreboard_pkg::now < start + longint'(k) * spacing) @(posedge clk);
    first[k] = make_read(requester, 64'(peer_base(target)) + 64'(32'h100 * (k + 1)), QuarEndBytes,
                         8'(tag_base + k));
    send(requester, first[k]);
    wait_tx_match_from(target, first[k].hdr, tx_seen, 2000, idx);
    if (idx < 0) cal_scoreboard_pkg::fail($sformatf("quarantine_end: first read tag 0x%02h never reached its target",
                                                    tag_base + k));
    abort_at[k] = 0;
  end

  // ABORTS AND QUARANTINE ENDS
  found = 0;
  for (longint unsigned w = 0; w < limit + 4 * MicroCycles && found < QuarEndRounds; w++) begin
    @(posedge clk);
    found = 0;
    for (int k = 0; k < QuarEndRounds; k++) begin
      if (abort_at[k] == 0) begin
        foreach (link_tx_rec[requester][i]) begin
          cal_tlp c = link_tx_rec[requester][i];
          if (ref_class(c.hdr) == ClassCpl && ref_tag(c.hdr) == ref_tag(first[k].hdr) && c.hdr[1][15:13] == CplCa) begin
            abort_at[k] = c.cycle;
            if (int'(c.hdr[1][11:0]) != QuarEndBytes || c.data.size() != 0) begin
              cal_scoreboard_pkg::fail($sformatf("quarantine_end: abort hdr %h, expected a Cpl for %0d bytes",
                                                 c.hdr, QuarEndBytes));
            end
          end
        end
      end
      if (abort_at[k] != 0) found++;
    end
  end

  for (int k = 0; k < QuarEndRounds; k++) begin
    longint unsigned closed;
    if (abort_at[k] == 0) begin
      cal_scoreboard_pkg::fail($sformatf("quarantine_end: first read tag 0x%02h got no Completer Abort",
                                         ref_tag(first[k].hdr)));
      ends[k] = 0;
      continue;
    end
    // The read gets no completion, so it is closed after its expiry tick and by
    // the second tick after it, and its abort leaves a few cycles later. The test
    // takes the latest tick before the abort as the last tick before the closure,
    // which holds while the abort leaves in the same tick period as the closure.
    // The quarantine then ends one timeout period and one tick after that tick.
    closed = quar_end_tick_before(abort_at[k]);
    if (closed < first[k].cycle + limit) begin
      cal_scoreboard_pkg::fail($sformatf("quarantine_end: tag 0x%02h closed at tick %0d, before %0d", ref_tag(first[k].hdr),
                                         closed, first[k].cycle + limit));
    end
    ends[k] = closed + longint'(QuarEndTicks + 1) * TickCycles;
    $display("quarantine_end: tag 0x%02h read at %0d, abort at %0d, closed at tick %0d, quarantine ends at %0d",
             ref_tag(first[k].hdr), first[k].cycle, abort_at[k], closed, ends[k]);

    // The model does not time reads out
    for (int s = 0; s < cal_scoreboard_pkg::peer_slots.size(); s++) begin
      if (cal_scoreboard_pkg::peer_slots[s].rid == port_rid(requester)
          && cal_scoreboard_pkg::peer_slots[s].tag == ref_tag(first[k].hdr)) begin
        cal_scoreboard_pkg::peer_slots.delete(s);
        break;
      end
    end
  end

  // ROUNDS
  for (int k = 0; k < QuarEndRounds; k++) begin
    if (ends[k] == 0) continue;
    quar_end_round(requester, target, held, first[k], ends[k], QuarEndFirstOffset + k);
  end
endtask

// Completions with the tag that left port p from record index first on
function automatic int unsigned quar_end_tag_cpls(int unsigned p, bit [7:0] tag, int unsigned first);
  int unsigned n = 0;
  for (int i = first; i < link_tx_rec[p].size(); i++) begin
    if (ref_class(link_tx_rec[p][i].hdr) == ClassCpl && ref_tag(link_tx_rec[p][i].hdr) == tag) n++;
  end
  return n;
endfunction

// A late completion with its last beat at end_tick + offset, then a new read of the same triple
task automatic quar_end_round(int unsigned requester, int unsigned target, bit held, cal_tlp first,
                              longint unsigned end_tick, int offset);
  longint unsigned arrival = longint'(end_tick) + offset;
  bit [7:0] tag = ref_tag(first.hdr);
  bit [63:0] addr = ref_addr(first.hdr);
  // Only a completion received after the end that reaches the queue head
  // while the new read is open becomes the new read's data
  bit expect_taken = held && offset > 0;
  string what = $sformatf("quarantine_end: %s, last beat at E%s%0d", held ? "queued" : "at the head",
                          offset < 0 ? "-" : "+", offset < 0 ? -offset : offset);
  cal_tlp fill[QuarEndFillReads];
  cal_tlp late;
  cal_tlp second;
  cal_tlp answer;
  ref_cpl_piece_t pieces[$];
  longint unsigned late_cplh;
  int unsigned tx_seen;
  int unsigned cpl_seen;
  int unsigned beats;
  int unsigned got;
  int unsigned aborts;
  int unsigned answers;
  int unsigned stale;
  int unsigned count;
  int idx;

  // HELD QUEUE
  // The requester's partner grants no completion credits, and the answers of
  // reads with other tags fill the requester's egress queue and stay in the
  // target's receive queue ahead of the late completion
  if (held) begin
    if (cal_scoreboard_pkg::now + QuarEndHeldLead > arrival) begin
      cal_scoreboard_pkg::fail($sformatf("%s: round started at %0d, too late", what, cal_scoreboard_pkg::now));
      return;
    end
    while (cal_scoreboard_pkg::now + QuarEndHeldLead < arrival) @(posedge clk);
    link_fc_hold_class[requester] = 3'b100;
    tx_seen = link_tx_rec[target].size();
    for (int r = 0; r < QuarEndFillReads; r++) begin
      fill[r] = make_read(requester, 64'(peer_base(target)) + 64'h10000 + 64'(QuarEndFillBytes * r),
                          QuarEndFillBytes, 8'(8'h40 + r));
      send(requester, fill[r]);
    end
    wait_tx_match_from(target, fill[QuarEndFillReads - 1].hdr, tx_seen, 2000, idx);
    if (idx < 0) cal_scoreboard_pkg::fail($sformatf("%s: the filling reads never reached the target", what));
    for (int r = 0; r < QuarEndFillReads; r++) begin
      ref_split_completion(ref_addr(fill[r].hdr), QuarEndFillBytes, 64, pieces);
      foreach (pieces[i]) begin
        cal_tlp c = new();
        c.hdr = ref_cpl_hdr(1, port_rid(target), CplSc, pieces[i].byte_count, port_rid(requester),
                            ref_tag(fill[r].hdr), pieces[i].lower_addr, pieces[i].length);
        for (int d = 0; d < pieces[i].length; d++) c.data.push_back($urandom);
        send(target, c);
      end
    end
  end

  // LATE COMPLETION
  ref_split_completion(addr, QuarEndBytes, 64, pieces);
  late = new();
  late.hdr = ref_cpl_hdr(1, port_rid(target), CplSc, pieces[0].byte_count, port_rid(requester), tag,
                         pieces[0].lower_addr, pieces[0].length);
  for (int d = 0; d < pieces[0].length; d++) late.data.push_back($urandom);
  beats = (late.data.size() + BeatDwords - 1) / BeatDwords;
  while (link_send_q[target].size() != 0 && cal_scoreboard_pkg::now + 8 < arrival) @(posedge clk);
  if (link_send_q[target].size() != 0) begin
    cal_scoreboard_pkg::fail($sformatf("%s: the target's link was still busy before the late completion", what));
  end
  place_tlp(target, late, arrival - beats + 1);
  while (cal_scoreboard_pkg::now < arrival + 2) @(posedge clk);
  // Header credits used up to and including the late completion
  late_cplh = longint'(fc_used[target][FcCplh]);
  if (late.cycle != arrival) begin
    cal_scoreboard_pkg::fail($sformatf("%s: last beat of the late completion in cycle %0d, wanted %0d", what,
                                       late.cycle, arrival));
  end

  // At the head at once: the new read follows once the late completion has left the queue
  if (!held) begin
    for (int w = 0; w < 2000 && quar_end_cplh_returned(target) < late_cplh; w++) @(posedge clk);
    if (quar_end_cplh_returned(target) < late_cplh) begin
      cal_scoreboard_pkg::fail($sformatf("%s: the late completion never left the target's receive queue", what));
    end
  end

  // NEW READ OF THE SAME TRIPLE
  while (cal_scoreboard_pkg::now < arrival + QuarEndGap) @(posedge clk);
  second = make_read(requester, addr, QuarEndBytes, tag);
  tx_seen = link_tx_rec[target].size();
  cpl_seen = link_tx_rec[requester].size();
  send(requester, second);
  wait_tx_match_from(target, second.hdr, tx_seen, 2000, idx);
  if (idx < 0) begin
    cal_scoreboard_pkg::fail($sformatf("%s: the new read never reached the target", what));
    answer = null;
  end else begin
    // Queued: the completion ahead of the late one has not left either, so
    // the late one reaches the head after the new read is open
    if (held && quar_end_cplh_returned(target) + 1 >= late_cplh) begin
      cal_scoreboard_pkg::fail($sformatf("%s: %0d completion credits back of %0d when the new read reached the target",
                                         what, quar_end_cplh_returned(target), late_cplh));
    end
    answer = new();
    answer.hdr = late.hdr;
    foreach (late.data[d]) answer.data.push_back(~late.data[d]);
    send(target, answer);
    for (int w = 0; w < 200 && link_send_q[target].size() != 0; w++) @(posedge clk);
    @(posedge clk);
    // The model forwards the answer; where the late completion is the new
    // read's data, that completion leaves instead and the answer is unexpected
    if (expect_taken) begin
      for (int i = 0; i < cal_scoreboard_pkg::exp_tx[requester].size(); i++) begin
        if (cal_scoreboard_pkg::exp_tx[requester][i].hdr == answer.hdr
            && cal_scoreboard_pkg::exp_tx[requester][i].data == answer.data) begin
          cal_scoreboard_pkg::exp_tx[requester][i] = late.copy();
          break;
        end
      end
    end
  end
  wait_cycles(50);
  if (held) link_fc_hold_class[requester] = '0;
  for (int w = 0; w < 2000 && quar_end_tag_cpls(requester, tag, cpl_seen) == 0; w++) @(posedge clk);
  wait_cycles(100);

  // A round that failed leaves the model's expectation of its answer behind,
  // which would hold the later rounds; it has been reported by now
  for (int i = cal_scoreboard_pkg::exp_tx[requester].size() - 1; i >= 0; i--) begin
    if (ref_class(cal_scoreboard_pkg::exp_tx[requester][i].hdr) == ClassCpl
        && ref_tag(cal_scoreboard_pkg::exp_tx[requester][i].hdr) == tag) begin
      cal_scoreboard_pkg::exp_tx[requester].delete(i);
      cal_scoreboard_pkg::exp_tx_src[requester].delete(i);
      cal_scoreboard_pkg::exp_tx_opt[requester].delete(i);
    end
  end
  wait_idle(2000);

  // REQUESTER'S COMPLETIONS WITH THE TAG
  got = 0;
  aborts = 0;
  answers = 0;
  stale = 0;
  for (int i = cpl_seen; i < link_tx_rec[requester].size(); i++) begin
    cal_tlp c = link_tx_rec[requester][i];
    if (ref_class(c.hdr) != ClassCpl || ref_requester_id(c.hdr) != port_rid(requester) || ref_tag(c.hdr) != tag) continue;
    got++;
    if (c.hdr[1][15:13] == CplCa) aborts++;
    else if (c.hdr == late.hdr && c.data == late.data) stale++;
    else if (answer != null && c.hdr == answer.hdr && c.data == answer.data) answers++;
  end
  $display("%s (E %0d): %0d completions for the new read, %0d aborts, %0d with the late data, %0d answers", what,
           end_tick, got, aborts, stale, answers);
  if (got != 1 || aborts != 0) begin
    cal_scoreboard_pkg::fail($sformatf("%s: the new read got %0d completions, %0d of them aborts, expected one",
                                       what, got, aborts));
  end else if (expect_taken && stale != 1) begin
    cal_scoreboard_pkg::fail($sformatf("%s: the new read did not get the late completion, received after the end",
                                       what));
  end else if (!expect_taken && answers != 1) begin
    cal_scoreboard_pkg::fail($sformatf("%s: the new read did not get its own answer (%0d with the late data)", what,
                                       stale));
  end

  // ONE UNEXPECTED COMPLETION, ON THE TARGET'S PORT
  read_err_count(target, ErrUnexpCpl, count);
  if (count != 1) begin
    cal_scoreboard_pkg::fail($sformatf("%s: %0d unexpected completions logged on port %0d, expected 1", what, count,
                                       target));
  end
  check_err_log_entry(target, ErrUnexpCpl, late.hdr, what);
  read_err_count(requester, ErrUnexpCpl, count);
  if (count != 0) begin
    cal_scoreboard_pkg::fail($sformatf("%s: %0d unexpected completions logged on port %0d", what, count, requester));
  end
  clear_err(target);
  clear_err(requester);
endtask
