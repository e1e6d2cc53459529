// Peer reads of one target whose completions arrive in the cycle before each read's
// earliest expiry tick can follow, then wait in the target's receive queue. A
// completion received by the expiry cycle completes its read as long as it leaves
// that queue within two ticks of the expiry.
//
// The expiry is one of the two ticks in the half microsecond after the period, and
// the ports do not show which. A read is therefore held to its data only when its
// completion left the queue within two ticks of the earlier one. When it was
// answered with a Completer Abort instead, the cycle in which its completion left
// the queue is bounded by the first later completion of the target that reached its
// requester, because the target's completions keep their places among themselves.
localparam longint unsigned QueuedCplPeriod = 200 * TickCycles;     // 18,000 cycles at CPL_TIMEOUT 200
localparam longint unsigned QueuedCplReply = QueuedCplPeriod - 1;   // device answer after the read's first beat
localparam int unsigned QueuedCplReads = 100;
localparam int unsigned QueuedCplGapMin = 3;
localparam int unsigned QueuedCplGapMax = 9;
localparam longint unsigned QueuedCplQuiet = 600;
// Seven rounds of the small build's 16 read slots take about 130,000 cycles
localparam longint unsigned QueuedCplLimit = 300000;

typedef enum int unsigned {
  QueuedCplMustData,    // received by the expiry, left within two ticks of the earlier tick
  QueuedCplEither,      // left within two ticks of only the later tick, or arrived between the ticks
  QueuedCplMayAbort     // left more than two ticks after the later tick, or arrived after it
} queued_cpl_case_e;

class queued_cpl_read;
  int unsigned     requester;
  cal_tlp          rd;
  cal_tlp          cpl;
  longint unsigned sent;         // first beat on the target's link
  longint unsigned due;          // cycle the device's completion is placed for
  longint unsigned arrived;      // its first beat on the target's link
  longint unsigned expiry_early; // earlier of the two ticks that may be the expiry
  longint unsigned forwarded;    // first beat of the data at the requester, zero if none
  longint unsigned aborted;      // first beat of a Completer Abort at the requester, zero if none
  int unsigned     answers;
  longint unsigned left_by;      // latest cycle its completion can have left the queue, zero if unknown
  queued_cpl_case_e kind;
endclass

queued_cpl_read queued_cpl_list[$];
bit             queued_cpl_device_on;

// First tick after cycle c
function automatic longint unsigned queued_cpl_tick_after(longint unsigned c);
  longint unsigned phase = longint'(cal_scoreboard_pkg::counter_at(c) % 64'(TickCycles));
  return c + TickCycles - phase;
endfunction

function automatic string queued_cpl_case_name(queued_cpl_case_e kind);
  case (kind)
    QueuedCplMustData: return "completion in by the expiry, left within two ticks of it: data required";
    QueuedCplEither: return "left within two ticks of the later tick only: either answer allowed";
    default: return "left later than two ticks after the expiry: timeout allowed";
  endcase
endfunction

// The target's device: one CplD per peer read, placed for its due cycle. Every
// read has its own due cycle, because the reads leave the target one beat each.
task automatic queued_cpl_device(int unsigned q);
  int unsigned seen = link_tx_rec[q].size();
  queued_cpl_read waiting[$];
  queued_cpl_device_on = 1;
  fork
    while (queued_cpl_device_on) begin
      @(negedge clk);
      while (seen < link_tx_rec[q].size()) begin
        cal_tlp t = link_tx_rec[q][seen];
        seen++;
        if (!ref_is_mem_read(t.hdr)) continue;
        foreach (queued_cpl_list[k]) begin
          queued_cpl_read r = queued_cpl_list[k];
          if (r.sent == 0 && r.rd.hdr == t.hdr) begin
            r.sent = t.cycle;
            r.due = t.cycle + QueuedCplReply;
            waiting.push_back(r);
            break;
          end
        end
      end
      while (waiting.size() != 0 && cycle + 2 >= waiting[0].due) begin
        if (cycle + 2 > waiting[0].due) begin
          cal_scoreboard_pkg::fail($sformatf("peer_timeout_queued_cpl: completion for cycle %0d placed too late (now %0d)",
                                             waiting[0].due, cycle));
        end
        send(q, waiting[0].cpl);
        void'(waiting.pop_front());
      end
    end
  join_none
endtask

// Completions of a read at its requester
function automatic void queued_cpl_outcome(queued_cpl_read r);
  bit [15:0] rid = ref_requester_id(r.rd.hdr);
  bit [7:0] tag = ref_tag(r.rd.hdr);
  r.forwarded = 0;
  r.aborted = 0;
  r.answers = 0;
  foreach (link_tx_rec[r.requester][i]) begin
    cal_tlp c = link_tx_rec[r.requester][i];
    if (ref_class(c.hdr) != ClassCpl || ref_requester_id(c.hdr) != rid || ref_tag(c.hdr) != tag) continue;
    r.answers++;
    if (c.hdr == r.cpl.hdr && c.data == r.cpl.data && r.forwarded == 0) r.forwarded = c.cycle;
    else if (c.hdr[1][15:13] == CplCa && r.aborted == 0) r.aborted = c.cycle;
  end
endfunction

task automatic test_peer_timeout_queued_cpl();
  int unsigned q = NumPorts - 1;
  int unsigned others = NumPorts - 1;
  int unsigned answered;
  int unsigned last_answered;
  longint unsigned last_change;
  longint unsigned worst_wait = 0;
  int worst_read = -1;
  int unsigned count_case[3];
  int unsigned aborts = 0;
  int unsigned aborts_at[MaxPorts];
  int unsigned unexpected;
  longint unsigned started;
  string problems[$];

  reset_block();
  configure(1);
  wait_links_ready();
  cam_open_all();
  u_apb.apb_write(RegCplTimeout, 200);
  for (int p = 0; p < NumPorts; p++) begin
    link_rate_model[p] = 0;
    cal_scoreboard_pkg::cpl_abort_by_test[p] = 1;
    aborts_at[p] = 0;
  end
  foreach (count_case[i]) count_case[i] = 0;
  queued_cpl_list.delete();
  queued_cpl_device(q);

  // READS
  started = cal_scoreboard_pkg::now;
  for (int k = 0; k < QueuedCplReads; k++) begin
    queued_cpl_read r = new();
    bit [63:0] addr = 64'(peer_base(q)) + 64'(32'h100 * k);
    r.requester = k % others;
    r.rd = make_read(r.requester, addr, 4, 8'(k));
    r.cpl = new();
    r.cpl.hdr = ref_cpl_hdr(1, port_rid(q), CplSc, 4, port_rid(r.requester), 8'(k), addr[6:0], 1);
    r.cpl.data.push_back($urandom);
    r.sent = 0;
    queued_cpl_list.push_back(r);
    send(r.requester, r.rd);
    wait_cycles(QueuedCplGapMin + $urandom % (QueuedCplGapMax - QueuedCplGapMin + 1));
  end

  // Every read answered, or none for two periods. The small build's reads wait for
  // read slots, so a new answer can follow the last one by a period and the wait.
  last_change = cal_scoreboard_pkg::now;
  last_answered = 0;
  forever begin
    answered = 0;
    foreach (queued_cpl_list[k]) begin
      queued_cpl_outcome(queued_cpl_list[k]);
      if (queued_cpl_list[k].answers != 0) answered++;
    end
    if (answered != last_answered) begin
      last_answered = answered;
      last_change = cal_scoreboard_pkg::now;
    end
    if (answered == QueuedCplReads) break;
    if (cal_scoreboard_pkg::now > last_change + 2 * QueuedCplPeriod) break;
    if (cal_scoreboard_pkg::now > started + QueuedCplLimit) break;
    wait_cycles(64);
  end
  wait_cycles(QueuedCplQuiet);
  queued_cpl_device_on = 0;

  // ANSWERS
  foreach (queued_cpl_list[k]) begin
    queued_cpl_read r = queued_cpl_list[k];
    queued_cpl_outcome(r);
    r.arrived = r.cpl.cycle;
    if (r.sent != 0) r.expiry_early = queued_cpl_tick_after(r.sent + QueuedCplPeriod);
    if (r.forwarded != 0 && r.forwarded - r.arrived > worst_wait) begin
      worst_wait = r.forwarded - r.arrived;
      worst_read = k;
    end
  end
  foreach (queued_cpl_list[k]) begin
    queued_cpl_read r = queued_cpl_list[k];
    string what = $sformatf("peer_timeout_queued_cpl: read %0d of port %0d, tag 0x%02h", k, r.requester,
                            ref_tag(r.rd.hdr));
    if (r.sent == 0 || r.arrived == 0) begin
      problems.push_back($sformatf("%s: sent to port %0d at cycle %0d, completion in at %0d", what, q, r.sent,
                                         r.arrived));
      continue;
    end
    if (r.arrived != r.due) begin
      $display("%s: completion placed for cycle %0d came in at %0d, held by the port's credits", what, r.due,
               r.arrived);
    end

    // Latest cycle in which the completion can have left the queue
    r.left_by = r.forwarded;
    foreach (queued_cpl_list[j]) begin
      queued_cpl_read o = queued_cpl_list[j];
      if (o.forwarded != 0 && o.arrived >= r.arrived && (r.left_by == 0 || o.forwarded < r.left_by)) begin
        r.left_by = o.forwarded;
      end
    end
    if (r.arrived <= r.expiry_early + 1 && r.left_by != 0 && r.left_by <= r.expiry_early + 2 * TickCycles) begin
      r.kind = QueuedCplMustData;
    end else if (r.arrived <= r.expiry_early + TickCycles + 1 && r.left_by != 0
                 && r.left_by <= r.expiry_early + 3 * TickCycles) begin
      r.kind = QueuedCplEither;
    end else begin
      r.kind = QueuedCplMayAbort;
    end
    count_case[r.kind]++;

    if (r.answers != 1) begin
      problems.push_back($sformatf("%s: %0d completions at the requester, expected one", what, r.answers));
    end
    if (r.aborted != 0) begin
      aborts++;
      aborts_at[r.requester]++;
      $display("%s: Completer Abort at %0d; sent at %0d, completion in at %0d (expiry tick %0d or %0d), left the queue by %0d: %s",
               what, r.aborted, r.sent, r.arrived, r.expiry_early, r.expiry_early + TickCycles, r.left_by,
               queued_cpl_case_name(r.kind));
      if (r.kind == QueuedCplMustData) begin
        problems.push_back($sformatf({"%s: Completer Abort at cycle %0d, but its completion came in at %0d, by the ",
                                            "expiry cycle %0d or %0d, and left the queue by %0d, within two ticks of the ",
                                            "expiry; it must complete the read"},
                                           what, r.aborted, r.arrived, r.expiry_early + 1, r.expiry_early + TickCycles + 1,
                                           r.left_by));
      end
      if (r.aborted < r.sent + QueuedCplPeriod || r.aborted > r.sent + QueuedCplPeriod + MicroCycles) begin
        problems.push_back($sformatf("%s: Completer Abort %0d cycles after the read left, expected %0d to %0d", what,
                                           r.aborted - r.sent, QueuedCplPeriod, QueuedCplPeriod + MicroCycles));
      end
      // The model expects the completion forwarded, which the timeout cancelled
      for (int i = 0; i < cal_scoreboard_pkg::exp_tx[r.requester].size(); i++) begin
        if (cal_scoreboard_pkg::exp_tx[r.requester][i].hdr == r.cpl.hdr) begin
          cal_scoreboard_pkg::exp_tx[r.requester].delete(i);
          cal_scoreboard_pkg::exp_tx_src[r.requester].delete(i);
          cal_scoreboard_pkg::exp_tx_opt[r.requester].delete(i);
          break;
        end
      end
    end else if (r.forwarded == 0) begin
      problems.push_back($sformatf("%s: no data and no Completer Abort (%s)", what, queued_cpl_case_name(r.kind)));
    end
  end

  $display("peer_timeout_queued_cpl: %0d reads from %0d requester port(s) to port %0d; %0d with data, %0d aborted",
           QueuedCplReads, others, q, QueuedCplReads - aborts, aborts);
  $display("peer_timeout_queued_cpl: cases: %0d data required, %0d either answer, %0d timeout allowed",
           count_case[QueuedCplMustData], count_case[QueuedCplEither], count_case[QueuedCplMayAbort]);
  if (worst_read >= 0) begin
    $display("peer_timeout_queued_cpl: largest wait from a completion's first beat at port %0d to its requester's link: %0d cycles (read %0d)",
             q, worst_wait, worst_read);
  end
  if (aborts != 0) begin
    $display("peer_timeout_queued_cpl: the expiry tick is one of two 90 cycles apart and is not seen at the ports, so a read between the bounds is allowed either answer");
  end

  // Each abort is a logged timeout on its requester, and its completion is unexpected at the target
  for (int p = 0; p < NumPorts; p++) begin
    int unsigned count;
    read_err_count(p, ErrCplTimeout, count);
    if (count != aborts_at[p]) begin
      problems.push_back($sformatf("peer_timeout_queued_cpl: port %0d counts %0d completion timeouts, expected %0d",
                                         p, count, aborts_at[p]));
    end
  end
  read_err_count(q, ErrUnexpCpl, unexpected);
  if (unexpected != aborts) begin
    problems.push_back($sformatf("peer_timeout_queued_cpl: port %0d counts %0d unexpected completions, expected %0d",
                                       q, unexpected, aborts));
  end
  // Every case above is printed before the first failure ends the run
  foreach (problems[i]) $display("peer_timeout_queued_cpl: failed check: %s", problems[i]);
  foreach (problems[i]) cal_scoreboard_pkg::fail(problems[i]);
  wait_idle(20000);
  check_credits_returned();
endtask
