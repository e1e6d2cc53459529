// 128-byte peer reads of one target, each answered with two CplDs at the 64-byte
// boundary. The first arrives in the cycle before the read's programmed time runs
// out, the second 2,000 cycles after it. Each requester gets the first CplD, then
// one Completer Abort for the other 64 bytes, and logs a timeout. The second CplD
// comes long after the read was answered, so it is unexpected at the target.
localparam int unsigned QueuedSplitReads = 20;
localparam int unsigned QueuedSplitBytes = 128;
localparam longint unsigned QueuedSplitLateReply = QueuedCplPeriod + 2000;

task automatic test_peer_timeout_queued_cpl_split();
  int unsigned q = NumPorts - 1;
  int unsigned others = NumPorts - 1;
  longint unsigned worst_wait = 0;
  longint unsigned worst_abort = 0;
  longint unsigned worst_late = 0;
  int unsigned with_data = 0;
  int unsigned aborts = 0;
  int unsigned expect_timeouts[MaxPorts];
  int unsigned expect_unexpected = 0;
  int unsigned either = 0;
  longint unsigned started;
  string problems[$];

  queued_cpl_setup(q);
  for (int p = 0; p < MaxPorts; p++) expect_timeouts[p] = 0;

  // READS
  started = cal_scoreboard_pkg::now;
  for (int k = 0; k < QueuedSplitReads; k++) begin
    bit [63:0] addr = 64'(peer_base(q)) + 64'(32'h100 * k);
    queued_cpl_read r = queued_cpl_new_read(k % others, addr, QueuedSplitBytes, 8'(k));
    ref_cpl_piece_t pieces[$];
    ref_split_completion(addr, QueuedSplitBytes, 64, pieces);
    queued_cpl_add_cpl(r, q, pieces[0], QueuedCplReply, 0);
    queued_cpl_add_cpl(r, q, pieces[1], QueuedSplitLateReply, 1);
    queued_cpl_list.push_back(r);
    send(r.requester, r.rd);
    wait_cycles(QueuedCplGapMin + $urandom % (QueuedCplGapMax - QueuedCplGapMin + 1));
  end
  queued_cpl_wait_answers(started);

  // ANSWERS
  foreach (queued_cpl_list[k]) begin
    queued_cpl_read r = queued_cpl_list[k];
    string what = $sformatf("peer_timeout_queued_cpl_split: read %0d of port %0d, tag 0x%02h", k, r.requester,
                            ref_tag(r.rd.hdr));
    bit first_in_time;
    int unsigned owed;
    bit [6:0] owed_lower;
    queued_cpl_outcome(r);
    queued_cpl_timing(r);
    if (r.sent == 0 || r.arrived[0] == 0 || r.arrived[1] == 0) begin
      problems.push_back($sformatf("%s: sent to port %0d at cycle %0d, completions in at %0d and %0d", what, q,
                                   r.sent, r.arrived[0], r.arrived[1]));
      continue;
    end
    foreach (r.cpl[i]) begin
      if (r.arrived[i] != r.sent + r.reply[i]) begin
        $display("%s: completion %0d meant for cycle %0d came in at %0d, held by the port's credits", what, i,
                 r.sent + r.reply[i], r.arrived[i]);
        if (r.arrived[i] - (r.sent + r.reply[i]) > worst_late) worst_late = r.arrived[i] - (r.sent + r.reply[i]);
      end
    end
    first_in_time = r.arrived[0] <= r.expiry_cycle;
    if (!first_in_time) either++;

    // The first CplD, unless it came in after the earliest expiry cycle and lost
    if (r.data_count[0] > 1 || (r.data_count[0] == 0 && first_in_time)) begin
      problems.push_back($sformatf({"%s: the first CplD (first beat on link_rx_i[%0d] at %0d, earliest expiry cycle ",
                                    "%0d) reached the requester %0d times, expected once"},
                                   what, q, r.arrived[0], r.expiry_cycle, r.data_count[0]));
    end
    if (r.data_count[0] != 0) begin
      with_data++;
      if (r.data_at[0] - r.arrived[0] > worst_wait) worst_wait = r.data_at[0] - r.arrived[0];
    end else begin
      // A CplD that lost to the timeout after the earliest expiry cycle is unexpected
      queued_cpl_forget(r, 0);
      if (!first_in_time) expect_unexpected++;
    end

    // The second CplD comes 2,000 cycles after the latest expiry tick, long
    // after the answer that follows the first CplD's check, so it is unexpected
    if (r.data_count[1] != 0) begin
      problems.push_back($sformatf("%s: the second CplD, in at %0d after the expiry, reached the requester at %0d",
                                   what, r.arrived[1], r.data_at[1]));
    end
    expect_unexpected++;
    expect_timeouts[r.requester]++;

    // One Completer Abort for the bytes still owed, after the data
    owed = (r.data_count[0] != 0) ? QueuedSplitBytes - 64 : QueuedSplitBytes;
    owed_lower = (r.data_count[0] != 0) ? 7'(ref_addr(r.rd.hdr) + 64) : 7'(ref_addr(r.rd.hdr));
    if (r.aborts != 1 || r.others != 0) begin
      problems.push_back($sformatf("%s: %0d Completer Aborts and %0d other completions at the requester, expected one Completer Abort",
                                   what, r.aborts, r.others));
    end
    if (r.data_after_abort) problems.push_back($sformatf("%s: data after its Completer Abort", what));
    if (r.abort != null) begin
      aborts++;
      if (r.abort.hdr[0][31:24] != TlpCpl || r.abort.data.size() != 0 || int'(r.abort.hdr[1][11:0]) != owed
          || r.abort.hdr[2][6:0] != owed_lower || r.abort.hdr[1][31:16] != cfg.port_id(r.requester)) begin
        problems.push_back($sformatf({"%s: Completer Abort hdr %h, %0d dwords; expected a Cpl for %0d bytes at lower ",
                                      "address 0x%02h from completer 0x%04h"},
                                     what, r.abort.hdr, r.abort.data.size(), owed, owed_lower,
                                     cfg.port_id(r.requester)));
      end
      if (r.abort.cycle < r.expiry_cycle) begin
        problems.push_back($sformatf("%s: Completer Abort at %0d, before the earliest expiry cycle %0d", what,
                                     r.abort.cycle, r.expiry_cycle));
      end
      if (r.data_count[0] != 0 && r.abort.cycle < r.data_at[0]) begin
        problems.push_back($sformatf("%s: Completer Abort at %0d, before the first CplD at %0d", what, r.abort.cycle,
                                     r.data_at[0]));
      end
      if (r.abort.cycle > r.sent + QueuedCplPeriod && r.abort.cycle - (r.sent + QueuedCplPeriod) > worst_abort) begin
        worst_abort = r.abort.cycle - (r.sent + QueuedCplPeriod);
      end
    end
  end

  $display("peer_timeout_queued_cpl_split: %0d reads of %0d bytes from %0d requester port(s) to port %0d; %0d with the first CplD, %0d Completer Aborts",
           QueuedSplitReads, QueuedSplitBytes, others, q, with_data, aborts);
  $display("peer_timeout_queued_cpl_split: %0d first CplDs in after the earliest expiry cycle (held by credits up to %0d cycles)",
           either, worst_late);
  $display("peer_timeout_queued_cpl_split: largest wait from the first CplD's first beat at port %0d to its first beat at the requester: %0d cycles",
           q, worst_wait);
  $display("peer_timeout_queued_cpl_split: latest Completer Abort at the requester: %0d cycles after the programmed time",
           worst_abort);
  if (queued_cpl_device_late != 0) begin
    problems.push_back($sformatf("peer_timeout_queued_cpl_split: %0d completions pushed after their cycle by the testbench",
                                 queued_cpl_device_late));
  end

  // A timeout on each requester's port for each of its reads, every late CplD unexpected at the target
  for (int p = 0; p < NumPorts; p++) begin
    int unsigned count;
    read_err_count(p, ErrCplTimeout, count);
    $display("peer_timeout_queued_cpl_split: port %0d logs %0d completion timeouts", p, count);
    if (count != expect_timeouts[p]) begin
      problems.push_back($sformatf("peer_timeout_queued_cpl_split: port %0d counts %0d completion timeouts, expected %0d",
                                   p, count, expect_timeouts[p]));
    end
  end
  begin
    int unsigned unexpected;
    read_err_count(q, ErrUnexpCpl, unexpected);
    $display("peer_timeout_queued_cpl_split: port %0d logs %0d unexpected completions", q, unexpected);
    if (unexpected != expect_unexpected) begin
      problems.push_back($sformatf("peer_timeout_queued_cpl_split: port %0d counts %0d unexpected completions, expected %0d",
                                   q, unexpected, expect_unexpected));
    end
  end

  // Every case above is printed before the first failure ends the run
  foreach (problems[i]) $display("peer_timeout_queued_cpl_split: failed check: %s", problems[i]);
  foreach (problems[i]) cal_scoreboard_pkg::fail(problems[i]);
  wait_idle(20000);
  check_credits_returned();
endtask
