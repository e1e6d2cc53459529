// Peer reads of one target whose completions arrive in the cycle before each read's
// programmed time runs out, then wait in the block behind the target's other
// completions. A completion received by the expiry cycle completes its read however
// long it waits, so every read must get its data and none a Completer Abort.
//
// The expiry tick is one of the two ticks in the half microsecond after the period,
// and the ports do not show which. A completion whose first beat is on the target's
// link by the cycle after the earlier of the two must complete its read. One that
// the device could only place later, held by the port's credits, may complete its
// read or be dropped after a Completer Abort.
localparam longint unsigned QueuedCplPeriod = 200 * TickCycles;     // 18,000 cycles at CPL_TIMEOUT 200
localparam longint unsigned QueuedCplReply = QueuedCplPeriod - 1;   // device answer after the read's first beat
localparam int unsigned QueuedCplReads = 100;
localparam int unsigned QueuedCplGapMin = 3;
localparam int unsigned QueuedCplGapMax = 9;
localparam longint unsigned QueuedCplQuiet = 600;
// Seven rounds of the small build's 16 read slots take about 130,000 cycles
localparam longint unsigned QueuedCplLimit = 300000;

typedef enum int unsigned {
  QueuedCplMustData,    // first beat in by the earliest expiry cycle: data required
  QueuedCplEither       // first beat in later: data, or a Completer Abort and an unexpected completion
} queued_cpl_case_e;

class queued_cpl_read;
  int unsigned     requester;
  cal_tlp          rd;
  cal_tlp          cpl[$];          // the device's completions, in the order it sends them
  longint unsigned reply[$];        // their first beats after the read's first beat on the target's link
  bit              late[$];         // the read is answered before this completion arrives
  bit              placed[$];
  longint unsigned sent;            // first beat of the read on the target's link
  longint unsigned arrived[$];      // first beat of each completion on the target's link
  longint unsigned expiry_cycle;    // earliest cycle that can be the read's expiry cycle
  // At the requester
  int unsigned     data_count[$];   // times each completion arrived whole
  longint unsigned data_at[$];      // first beat of its first arrival, zero if none
  int unsigned     aborts;
  cal_tlp          abort;           // the first Completer Abort
  int unsigned     others;          // completions of the read that match neither
  bit              data_after_abort;
  queued_cpl_case_e kind;
endclass

queued_cpl_read queued_cpl_list[$];
bit             queued_cpl_device_on;
int unsigned    queued_cpl_device_late;   // completions placed later than meant

// First tick after cycle c
function automatic longint unsigned queued_cpl_tick_after(longint unsigned c);
  longint unsigned phase = longint'(cal_scoreboard_pkg::counter_at(c) % 64'(TickCycles));
  return c + TickCycles - phase;
endfunction

function automatic int unsigned queued_cpl_beats(cal_tlp t);
  int unsigned beats = (t.data.size() + BeatDwords - 1) / BeatDwords;
  return (beats == 0) ? 1 : beats;
endfunction

function automatic string queued_cpl_case_name(queued_cpl_case_e kind);
  if (kind == QueuedCplMustData) return "completion in by the earliest expiry cycle, data required";
  return "completion in after the earliest expiry cycle, either answer allowed";
endfunction

// The model keeps a peer read open until its bytes are in. A completion that the
// read's timeout answers first is unexpected at the target, so the model's read
// is closed before that completion reaches the target's link.
function automatic void queued_cpl_close_model(queued_cpl_read r, int unsigned q);
  for (int i = 0; i < cal_scoreboard_pkg::peer_slots.size(); i++) begin
    cal_scoreboard_pkg::cal_peer_slot s = cal_scoreboard_pkg::peer_slots[i];
    if (s.rid == ref_requester_id(r.rd.hdr) && s.tag == ref_tag(r.rd.hdr) && s.target_port == q) begin
      cal_scoreboard_pkg::peer_slots.delete(i);
      return;
    end
  end
endfunction

// The model expects at the requester a completion that a Completer Abort replaced
function automatic void queued_cpl_forget(queued_cpl_read r, int unsigned index);
  int unsigned p = r.requester;
  for (int i = 0; i < cal_scoreboard_pkg::exp_tx[p].size(); i++) begin
    if (cal_scoreboard_pkg::exp_tx[p][i].hdr == r.cpl[index].hdr
        && cal_scoreboard_pkg::exp_tx[p][i].data == r.cpl[index].data) begin
      cal_scoreboard_pkg::exp_tx[p].delete(i);
      cal_scoreboard_pkg::exp_tx_src[p].delete(i);
      cal_scoreboard_pkg::exp_tx_opt[p].delete(i);
      return;
    end
  end
endfunction

// The target's device: each completion of a read has its first beat on the
// target's link its reply time after the read's first beat there
task automatic queued_cpl_device(int unsigned q);
  int unsigned seen = link_tx_rec[q].size();
  queued_cpl_device_on = 1;
  queued_cpl_device_late = 0;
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
            break;
          end
        end
      end

      // A TLP pushed now has its first beat on the link two edges later
      foreach (queued_cpl_list[k]) begin
        queued_cpl_read r = queued_cpl_list[k];
        if (r.sent == 0) continue;
        foreach (r.cpl[i]) begin
          if (r.placed[i] || cycle + 2 < r.sent + r.reply[i]) continue;
          if (cycle + 2 > r.sent + r.reply[i]) queued_cpl_device_late++;
          if (r.late[i]) queued_cpl_close_model(r, q);
          send(q, r.cpl[i]);
          r.placed[i] = 1;
        end
      end
    end
  join_none
endtask

// Completions of a read at its requester
function automatic void queued_cpl_outcome(queued_cpl_read r);
  bit [15:0] rid = ref_requester_id(r.rd.hdr);
  bit [7:0] tag = ref_tag(r.rd.hdr);
  r.aborts = 0;
  r.abort = null;
  r.others = 0;
  r.data_after_abort = 0;
  foreach (r.cpl[i]) begin
    r.data_count[i] = 0;
    r.data_at[i] = 0;
  end
  foreach (link_tx_rec[r.requester][j]) begin
    cal_tlp c = link_tx_rec[r.requester][j];
    bit matched = 0;
    if (ref_class(c.hdr) != ClassCpl || ref_requester_id(c.hdr) != rid || ref_tag(c.hdr) != tag) continue;
    foreach (r.cpl[i]) begin
      if (!matched && c.hdr == r.cpl[i].hdr && c.data == r.cpl[i].data) begin
        matched = 1;
        r.data_count[i]++;
        if (r.data_at[i] == 0) r.data_at[i] = c.cycle;
        if (r.aborts != 0) r.data_after_abort = 1;
      end
    end
    if (matched) continue;
    if (c.hdr[1][15:13] == CplCa) begin
      r.aborts++;
      if (r.abort == null) r.abort = c;
    end else begin
      r.others++;
    end
  end
endfunction

function automatic bit queued_cpl_answered(queued_cpl_read r);
  queued_cpl_outcome(r);
  if (r.aborts != 0) return 1;
  foreach (r.cpl[i]) if (r.data_count[i] == 0) return 0;
  return 1;
endfunction

// Reads sent to the target, completions placed and reads answered
function automatic int unsigned queued_cpl_progress();
  int unsigned steps = 0;
  foreach (queued_cpl_list[k]) begin
    queued_cpl_read r = queued_cpl_list[k];
    if (r.sent != 0) steps++;
    foreach (r.placed[i]) steps += r.placed[i];
    if (queued_cpl_answered(r)) steps++;
  end
  return steps;
endfunction

// Every read answered and every completion placed, or no progress for two periods.
// The small build's reads wait for read slots, so a step can follow the one
// before it by a period and the wait.
task automatic queued_cpl_wait_answers(longint unsigned started);
  int unsigned steps;
  int unsigned last_steps = 0;
  int unsigned all_steps = 0;
  longint unsigned last_change = cal_scoreboard_pkg::now;
  foreach (queued_cpl_list[k]) all_steps += 2 + queued_cpl_list[k].cpl.size();
  forever begin
    steps = queued_cpl_progress();
    if (steps != last_steps) begin
      last_steps = steps;
      last_change = cal_scoreboard_pkg::now;
    end
    if (steps == all_steps) break;
    if (cal_scoreboard_pkg::now > last_change + 2 * QueuedCplPeriod) break;
    if (cal_scoreboard_pkg::now > started + QueuedCplLimit) break;
    wait_cycles(64);
  end
  wait_cycles(QueuedCplQuiet);
  queued_cpl_device_on = 0;
endtask

// Arrival of each completion at the target and the earliest expiry cycle
function automatic void queued_cpl_timing(queued_cpl_read r);
  foreach (r.cpl[i]) begin
    r.arrived[i] = r.placed[i] ? r.cpl[i].cycle - longint'(queued_cpl_beats(r.cpl[i]) - 1) : 0;
  end
  r.expiry_cycle = (r.sent != 0) ? queued_cpl_tick_after(r.sent + QueuedCplPeriod) + 1 : 0;
endfunction

// New read of the list, with its completions to come
function automatic queued_cpl_read queued_cpl_new_read(int unsigned requester, bit [63:0] addr, int unsigned bytes,
                                                       bit [7:0] tag);
  queued_cpl_read r = new();
  r.requester = requester;
  r.rd = make_read(requester, addr, bytes, tag);
  r.sent = 0;
  r.aborts = 0;
  r.others = 0;
  return r;
endfunction

function automatic void queued_cpl_add_cpl(queued_cpl_read r, int unsigned q, ref_cpl_piece_t piece,
                                           longint unsigned reply, bit late);
  cal_tlp c = new();
  c.hdr = ref_cpl_hdr(1, port_rid(q), CplSc, piece.byte_count, ref_requester_id(r.rd.hdr), ref_tag(r.rd.hdr),
                      piece.lower_addr, piece.length);
  for (int d = 0; d < piece.length; d++) c.data.push_back($urandom);
  r.cpl.push_back(c);
  r.reply.push_back(reply);
  r.late.push_back(late);
  r.placed.push_back(0);
  r.arrived.push_back(0);
  r.data_count.push_back(0);
  r.data_at.push_back(0);
endfunction

task automatic queued_cpl_setup(int unsigned q);
  reset_block();
  configure(1);
  wait_links_ready();
  cam_open_all();
  u_apb.apb_write(RegCplTimeout, 200);
  for (int p = 0; p < NumPorts; p++) begin
    link_rate_model[p] = 0;
    cal_scoreboard_pkg::cpl_abort_by_test[p] = 1;
  end
  queued_cpl_list.delete();
  queued_cpl_device(q);
endtask

task automatic test_peer_timeout_queued_cpl();
  int unsigned q = NumPorts - 1;
  int unsigned others = NumPorts - 1;
  longint unsigned worst_wait = 0;
  int worst_read = -1;
  longint unsigned worst_late = 0;
  int unsigned count_case[2];
  int unsigned with_data = 0;
  int unsigned aborts = 0;
  int unsigned allowed_aborts = 0;
  int unsigned allowed_at[MaxPorts];
  int unsigned unexpected;
  longint unsigned started;
  string problems[$];

  queued_cpl_setup(q);
  for (int p = 0; p < MaxPorts; p++) allowed_at[p] = 0;
  foreach (count_case[i]) count_case[i] = 0;

  // READS
  started = cal_scoreboard_pkg::now;
  for (int k = 0; k < QueuedCplReads; k++) begin
    bit [63:0] addr = 64'(peer_base(q)) + 64'(32'h100 * k);
    queued_cpl_read r = queued_cpl_new_read(k % others, addr, 4, 8'(k));
    ref_cpl_piece_t pieces[$];
    ref_split_completion(addr, 4, 64, pieces);
    queued_cpl_add_cpl(r, q, pieces[0], QueuedCplReply, 0);
    queued_cpl_list.push_back(r);
    send(r.requester, r.rd);
    wait_cycles(QueuedCplGapMin + $urandom % (QueuedCplGapMax - QueuedCplGapMin + 1));
  end
  queued_cpl_wait_answers(started);

  // ANSWERS
  foreach (queued_cpl_list[k]) begin
    queued_cpl_read r = queued_cpl_list[k];
    string what = $sformatf("peer_timeout_queued_cpl: read %0d of port %0d, tag 0x%02h", k, r.requester,
                            ref_tag(r.rd.hdr));
    queued_cpl_outcome(r);
    queued_cpl_timing(r);
    if (r.sent == 0 || r.arrived[0] == 0) begin
      problems.push_back($sformatf("%s: sent to port %0d at cycle %0d, completion in at %0d", what, q, r.sent,
                                   r.arrived[0]));
      continue;
    end
    if (r.arrived[0] != r.sent + r.reply[0]) begin
      $display("%s: completion meant for cycle %0d came in at %0d, held by the port's credits", what,
               r.sent + r.reply[0], r.arrived[0]);
      if (r.arrived[0] - (r.sent + r.reply[0]) > worst_late) worst_late = r.arrived[0] - (r.sent + r.reply[0]);
    end
    r.kind = (r.arrived[0] <= r.expiry_cycle) ? QueuedCplMustData : QueuedCplEither;
    count_case[r.kind]++;
    if (r.data_count[0] != 0 && r.data_at[0] - r.arrived[0] > worst_wait) begin
      worst_wait = r.data_at[0] - r.arrived[0];
      worst_read = k;
    end

    if (r.data_count[0] + r.aborts + r.others != 1) begin
      problems.push_back($sformatf("%s: %0d completions at the requester (%0d with its data, %0d Completer Aborts, %0d other), expected one",
                                   what, r.data_count[0] + r.aborts + r.others, r.data_count[0], r.aborts,
                                   r.others));
    end
    if (r.data_count[0] != 0) with_data++;
    if (r.aborts == 0) begin
      if (r.data_count[0] == 0) problems.push_back($sformatf("%s: no data and no Completer Abort (%s)", what,
                                                             queued_cpl_case_name(r.kind)));
      continue;
    end

    aborts++;
    $display("%s: Completer Abort at %0d; sent at %0d, completion in at %0d (earliest expiry cycle %0d), %s",
             what, r.abort.cycle, r.sent, r.arrived[0], r.expiry_cycle, queued_cpl_case_name(r.kind));
    if (r.kind == QueuedCplMustData) begin
      problems.push_back($sformatf({"%s: Completer Abort at cycle %0d, but its completion's first beat was on ",
                                    "link_rx_i[%0d] at %0d, by the earliest expiry cycle %0d; it must complete the read"},
                                   what, r.abort.cycle, q, r.arrived[0], r.expiry_cycle));
    end else begin
      // A completion received after the expiry cycle may lose to the timeout
      allowed_aborts++;
      allowed_at[r.requester]++;
      if (r.abort.cycle < r.expiry_cycle || r.abort.cycle > r.sent + QueuedCplPeriod + MicroCycles) begin
        problems.push_back($sformatf("%s: Completer Abort %0d cycles after the read left, expected %0d to %0d", what,
                                     r.abort.cycle - r.sent, r.expiry_cycle - r.sent,
                                     QueuedCplPeriod + MicroCycles));
      end
    end
    queued_cpl_forget(r, 0);
  end

  $display("peer_timeout_queued_cpl: %0d reads from %0d requester port(s) to port %0d; %0d with data, %0d aborted",
           QueuedCplReads, others, q, with_data, aborts);
  $display("peer_timeout_queued_cpl: %0d completions in by the earliest expiry cycle, %0d later (held by credits up to %0d cycles)",
           count_case[QueuedCplMustData], count_case[QueuedCplEither], worst_late);
  if (worst_read >= 0) begin
    $display("peer_timeout_queued_cpl: largest wait from a completion's first beat at port %0d to its first beat at the requester: %0d cycles (read %0d)",
             q, worst_wait, worst_read);
  end
  if (queued_cpl_device_late != 0) begin
    problems.push_back($sformatf("peer_timeout_queued_cpl: %0d completions pushed after their cycle by the testbench",
                                 queued_cpl_device_late));
  end

  // Timeouts at the requesters, unexpected completions at the target
  for (int p = 0; p < NumPorts; p++) begin
    int unsigned count;
    read_err_count(p, ErrCplTimeout, count);
    $display("peer_timeout_queued_cpl: port %0d logs %0d completion timeouts", p, count);
    if (count != allowed_at[p]) begin
      problems.push_back($sformatf("peer_timeout_queued_cpl: port %0d counts %0d completion timeouts, expected %0d",
                                   p, count, allowed_at[p]));
    end
  end
  read_err_count(q, ErrUnexpCpl, unexpected);
  $display("peer_timeout_queued_cpl: port %0d logs %0d unexpected completions", q, unexpected);
  if (unexpected != allowed_aborts) begin
    problems.push_back($sformatf("peer_timeout_queued_cpl: port %0d counts %0d unexpected completions, expected %0d",
                                 q, unexpected, allowed_aborts));
  end

  // Every case above is printed before the first failure ends the run
  foreach (problems[i]) $display("peer_timeout_queued_cpl: failed check: %s", problems[i]);
  foreach (problems[i]) cal_scoreboard_pkg::fail(problems[i]);
  wait_idle(20000);
  check_credits_returned();
endtask
