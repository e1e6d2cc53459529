// Reads whose device writes to host memory and then answers before the expiry,
// while host memory holds every B until 600 cycles past the programmed time. The
// completion waits behind the write for its B and must still complete its read,
// for MMIO reads to port p and for peer reads of port r to port q. A read of each
// kind that its device never answers must time out on time while the Bs are held.
localparam longint unsigned SlowBPeriod = 200 * TickCycles;      // 18,000 cycles at CPL_TIMEOUT 200
localparam longint unsigned SlowBHoldPast = 600;                 // Bs held to this far past the period
localparam longint unsigned SlowBWriteLead = 8;                  // write's first beat ahead of the CplD
localparam longint unsigned SlowBHoldLead = 16;                  // hold starts ahead of the first write
localparam longint unsigned SlowBGap = 40;                       // between the reads' requests
localparam longint unsigned SlowBWait = 4 * MicroCycles;         // for answers after the release
localparam longint unsigned SlowBQuiet = 600;
localparam int unsigned SlowBChan = 0;
localparam int unsigned SlowBLeads = 3;

// CplD this many cycles before the period ends, per answered read
function automatic longint unsigned slow_b_lead(int unsigned k);
  case (k)
    0: return 1;
    1: return 40;
    default: return 1000;
  endcase
endfunction

class slow_b_read;
  string           name;
  bit              peer;         // peer read of r to q, otherwise an MMIO read to p
  bit              silent;       // its device never answers
  longint unsigned lead;
  int unsigned     target;       // port whose device answers
  bit [7:0]        id;           // AXI ID, or the peer read's tag
  bit [47:0]       addr;
  cal_tlp          rd;           // peer MemRd as r's device sends it
  tlp_hdr_t        hdr;          // request as it left the target port
  longint unsigned sent;         // its first beat on the target's link
  cal_tlp          write;
  cal_tlp          cpl;
  longint unsigned write_at;     // planned first beats
  longint unsigned cpl_at;
  bit              write_placed;
  bit              cpl_placed;
  int unsigned     write_index;  // among its port's device writes
  longint unsigned b_at;         // B of its write, zero if none seen
  longint unsigned answered;     // R beat, or first beat at the requester; zero if none
  int unsigned     answers;
  bit              okay;         // R OKAY, or the device's CplD at the requester
  bit              aborted;      // R SLVERR, or a Completer Abort at the requester
  bit [31:0]       got;
  bit [31:0]       want;
  tlp_hdr_t        answer_hdr;
endclass

bit              slow_b_watch;
longint unsigned slow_b_b_cycle[$];     // B handshakes on the writes' channel
bit [7:0]        slow_b_b_id[$];

always @(posedge clk) begin
  if (rst_n && slow_b_watch && mem_bvalid[SlowBChan] && mem_bready[SlowBChan]) begin
    slow_b_b_cycle.push_back(cal_scoreboard_pkg::now + 1);
    slow_b_b_id.push_back(8'(mem_bid[SlowBChan]));
  end
end

// First 250 ns tick after cycle c
function automatic longint unsigned slow_b_tick_after(longint unsigned c);
  longint unsigned phase = longint'(cal_scoreboard_pkg::counter_at(c) % 64'(TickCycles));
  return c + TickCycles - phase;
endfunction

// Answer of a read: its R beats, or its completions on the requester's link
function automatic void slow_b_outcome(slow_b_read rd, int unsigned r);
  rd.answers = 0;
  rd.answered = 0;
  rd.okay = 0;
  rd.aborted = 0;
  if (!rd.peer) begin
    axi_r_t beats[$];
    longint unsigned at[$];
    cpu_r_beats(rd.id, beats, at);
    rd.answers = beats.size();
    if (beats.size() != 0) begin
      rd.answered = at[0];
      rd.got = beats[0].data[32 * rd.addr[4:2] +: 32];
      rd.okay = beats[0].resp == AxiRespOkay;
      rd.aborted = beats[0].resp == AxiRespSlvErr && beats[0].data == '1;
    end
    return;
  end
  foreach (link_tx_rec[r][i]) begin
    cal_tlp c = link_tx_rec[r][i];
    if (ref_class(c.hdr) != ClassCpl || ref_requester_id(c.hdr) != ref_requester_id(rd.rd.hdr)
        || ref_tag(c.hdr) != rd.id) continue;
    rd.answers++;
    if (rd.answered != 0) continue;
    rd.answered = c.cycle;
    rd.answer_hdr = c.hdr;
    if (!rd.silent && c.hdr == rd.cpl.hdr && c.data == rd.cpl.data) rd.okay = 1;
    rd.aborted = c.hdr[1][15:13] == CplCa;
  end
endfunction

task automatic test_timeout_cpl_behind_slow_b();
  int unsigned r = 0;
  int unsigned q = 1;
  int unsigned p = (NumPorts > 2) ? 2 : 0;
  slow_b_read reads[$];
  longint unsigned hold_at = 0;
  longint unsigned release_at = 0;
  longint unsigned held_from = 0;
  longint unsigned released = 0;
  longint unsigned worst_wait = 0;
  string worst_name = "none";
  int unsigned data_reads = 0;
  int unsigned timeouts = 0;
  int unsigned device_writes[MaxPorts];
  string problems[$];
  int idx;
  bit to;
  longint unsigned acc;

  cpu_setup();
  own_req_clear();
  cam_open_all();
  u_apb.apb_write(RegCplTimeout, 200);
  // Every TLP of the devices is placed to the cycle
  for (int k = 0; k < NumPorts; k++) link_rate_model[k] = 0;
  cal_scoreboard_pkg::cpl_abort_by_test[r] = 1;
  slow_b_b_cycle.delete();
  slow_b_b_id.delete();

  // READS
  // Answered reads first, MMIO and peer in turn, then the two that get no answer.
  // Every read leaves before the devices write, so no read waits for a write.
  for (int k = 0; k <= SlowBLeads; k++) begin
    for (int kind = 0; kind < 2; kind++) begin
      slow_b_read rd = new();
      rd.peer = kind == 1;
      rd.silent = k == SlowBLeads;
      rd.lead = rd.silent ? 0 : slow_b_lead(k);
      rd.target = rd.peer ? q : p;
      if (rd.peer) begin
        rd.id = 8'(8'h40 + k);
        rd.addr = 48'(peer_base(q)) + 48'(32'h200 * (k + 1) + 4 * k);
        rd.rd = make_read(r, 64'(rd.addr), 4, rd.id);
        rd.name = $sformatf("timeout_cpl_behind_slow_b: peer read tag 0x%02h of port %0d to port %0d", rd.id, r, q);
        send(r, rd.rd);
      end else begin
        rd.id = 8'(8'h20 + k);
        rd.addr = 48'(peer_base(p)) + 48'(32'h100 * (k + 1) + 4 * k);
        rd.name = $sformatf("timeout_cpl_behind_slow_b: MMIO read ID 0x%02h to port %0d", rd.id, p);
        u_cpu.cpu_ar(rd.id, rd.addr, 1, 3'd2, acc, to);
        if (to) problems.push_back($sformatf("%s: AR not accepted", rd.name));
      end
      if (rd.silent) rd.name = {rd.name, " (never answered)"};
      reads.push_back(rd);
      wait_cycles(SlowBGap);
    end
  end

  // Each read's first beat at its target
  foreach (reads[k]) begin
    slow_b_read rd = reads[k];
    if (rd.peer) begin
      for (int w = 0; w < 2000 && rd.sent == 0; w++) begin
        foreach (link_tx_rec[q][i]) begin
          if (link_tx_rec[q][i].hdr == rd.rd.hdr) begin
            rd.sent = link_tx_rec[q][i].cycle;
            rd.hdr = link_tx_rec[q][i].hdr;
          end
        end
        if (rd.sent == 0) @(posedge clk);
      end
    end else begin
      wait_own_req(p, 64'(rd.addr), 2000, idx);
      if (idx >= 0) begin
        rd.sent = own_req_cycle[p][idx];
        rd.hdr = own_req_hdr[p][idx];
      end
    end
    if (rd.sent == 0) begin
      cal_scoreboard_pkg::fail($sformatf("%s: never left port %0d", rd.name, rd.target));
      return;
    end
  end

  // DEVICE ANSWERS
  // A 64-byte write to host memory (RO clear), then the CplD 8 cycles after it
  for (int k = 0; k < MaxPorts; k++) device_writes[k] = 0;
  foreach (reads[k]) begin
    slow_b_read rd = reads[k];
    if (rd.silent) continue;
    rd.cpl_at = rd.sent + SlowBPeriod - rd.lead;
    rd.write_at = rd.cpl_at - SlowBWriteLead;
    rd.write = make_write(rd.target, order_host_addr(SlowBChan, k), 64);
    if (rd.peer) begin
      rd.cpl = new();
      rd.cpl.hdr = ref_cpl_hdr(1, port_rid(q), CplSc, 4, port_rid(r), rd.id, rd.addr[6:0], 1);
      rd.cpl.data.push_back($urandom);
    end else begin
      rd.cpl = own_cpl(p, rd.hdr, CplSc);
    end
    if (hold_at == 0 || rd.write_at - SlowBHoldLead < hold_at) hold_at = rd.write_at - SlowBHoldLead;
    if (rd.sent + SlowBPeriod + SlowBHoldPast > release_at) release_at = rd.sent + SlowBPeriod + SlowBHoldPast;
  end

  // Every B is held from before the first write until past every answered read's period
  slow_b_watch = 1;
  while (released == 0) begin
    @(negedge clk);
    if (held_from == 0 && cycle >= hold_at) begin
      for (int c = 0; c < NumChannels; c++) mem_hold_b[c] = 1;
      held_from = cycle;
    end
    foreach (reads[k]) begin
      slow_b_read rd = reads[k];
      if (rd.silent) continue;
      if (!rd.write_placed && cycle + 2 >= rd.write_at) begin
        if (cycle + 2 > rd.write_at) begin
          problems.push_back($sformatf("%s: write for cycle %0d placed late (now %0d)", rd.name, rd.write_at,
                                             cycle));
        end
        send(rd.target, rd.write);
        rd.write_index = device_writes[rd.target];
        device_writes[rd.target]++;
        rd.write_placed = 1;
      end
      if (!rd.cpl_placed && cycle + 2 >= rd.cpl_at) begin
        if (cycle + 2 > rd.cpl_at) begin
          problems.push_back($sformatf("%s: CplD for cycle %0d placed late (now %0d)", rd.name, rd.cpl_at,
                                             cycle));
        end
        send(rd.target, rd.cpl);
        rd.cpl_placed = 1;
      end
    end
    if (held_from != 0 && cycle >= release_at) begin
      for (int c = 0; c < NumChannels; c++) mem_hold_b[c] = 0;
      released = cycle;
    end
  end
  $display("timeout_cpl_behind_slow_b: Bs held from cycle %0d to %0d", held_from, released);

  forever begin
    bit pending = 0;
    foreach (reads[k]) begin
      slow_b_outcome(reads[k], r);
      if (reads[k].answers == 0) pending = 1;
    end
    if (!pending || cal_scoreboard_pkg::now > released + SlowBWait) break;
    wait_cycles(16);
  end
  wait_cycles(SlowBQuiet);
  slow_b_watch = 0;

  // B OF EACH WRITE
  // Writes of one port share an AXI ID, so their Bs return in the writes' order
  foreach (reads[k]) begin
    slow_b_read rd = reads[k];
    int unsigned n = 0;
    rd.b_at = 0;
    if (rd.silent) continue;
    foreach (slow_b_b_cycle[i]) begin
      if (slow_b_b_id[i] != 8'(rd.target)) continue;
      if (n == rd.write_index) rd.b_at = slow_b_b_cycle[i];
      n++;
    end
  end

  // ANSWERS
  foreach (reads[k]) begin
    slow_b_read rd = reads[k];
    longint unsigned tick = slow_b_tick_after(rd.sent + SlowBPeriod);
    slow_b_outcome(rd, r);
    if (rd.silent) begin
      $display("%s: sent at %0d, %0d answer(s), first at %0d, %0d cycles after the request (expiry tick %0d or %0d), Bs released at %0d",
               rd.name, rd.sent, rd.answers, rd.answered, longint'(rd.answered) - longint'(rd.sent), tick,
               tick + TickCycles, released);
      if (rd.answers != 1) begin
        problems.push_back($sformatf("%s: %0d answers, expected one %s", rd.name, rd.answers,
                                           pick_text(rd.peer, "Completer Abort", "SLVERR")));
        continue;
      end
      if (rd.aborted) timeouts++;
      if (!rd.peer) begin
        if (!rd.aborted) begin
          problems.push_back($sformatf("%s: answered %s, expected SLVERR with all ones", rd.name,
                                       pick_text(rd.okay, "OKAY", "with an error but not all ones")));
        end
      end else if (!rd.aborted || rd.answer_hdr[0][31:24] != TlpCpl || rd.answer_hdr[1][11:0] != 12'd4
                   || rd.answer_hdr[2][6:0] != rd.addr[6:0]) begin
        problems.push_back($sformatf("%s: answered with header %h, expected a Completer Abort Cpl for 4 bytes at lower address 0x%02h",
                                           rd.name, rd.answer_hdr, rd.addr[6:0]));
      end
      if (rd.answered < rd.sent + SlowBPeriod || rd.answered > rd.sent + SlowBPeriod + MicroCycles) begin
        problems.push_back($sformatf({"%s: answered %0d cycles after its first beat on port %0d's link, ",
                                            "expected %0d to %0d while the Bs of the other reads are held"},
                                           rd.name, longint'(rd.answered) - longint'(rd.sent), rd.target,
                                           SlowBPeriod, SlowBPeriod + MicroCycles));
      end
      // The case needs its timeout inside the hold
      if (rd.sent + SlowBPeriod + MicroCycles >= released) begin
        problems.push_back($sformatf("%s: its timeout window ends at %0d, after the Bs were released at %0d",
                                           rd.name, rd.sent + SlowBPeriod + MicroCycles, released));
      end
      continue;
    end

    $display("%s", $sformatf({"%s: sent at %0d, write in at %0d, CplD in at %0d (%0d before the period; expiry tick %0d or %0d), ",
                              "B at %0d, answered at %0d (%0d cycles after the CplD), %s"},
             rd.name, rd.sent, rd.write.cycle - 1, rd.cpl.cycle, rd.lead, tick, tick + TickCycles, rd.b_at,
             rd.answered, longint'(rd.answered) - longint'(rd.cpl.cycle),
             pick_text(rd.okay, "data", pick_text(rd.aborted, "timed out", "no data"))));
    if (rd.cpl.cycle != rd.cpl_at || rd.write.cycle != rd.write_at + 1) begin
      problems.push_back($sformatf("%s: write ended at %0d and CplD at %0d, placed to end at %0d and %0d",
                                         rd.name, rd.write.cycle, rd.cpl.cycle, rd.write_at + 1, rd.cpl_at));
    end
    if (rd.b_at == 0 || rd.b_at <= released) begin
      problems.push_back($sformatf("%s: B of its write at %0d, expected after the release at %0d", rd.name,
                                         rd.b_at, released));
    end
    if (rd.answers != 1) begin
      problems.push_back($sformatf("%s: %0d answers, expected one", rd.name, rd.answers));
    end
    if (rd.answers == 0) continue;
    if (!rd.okay) begin
      problems.push_back($sformatf({"%s: answered %s at %0d, but its CplD came in at %0d, before the expiry ",
                                          "cycle %0d, and waited for the B of an earlier write; expected %s"},
                                         rd.name, pick_text(rd.peer, $sformatf("with header %h", rd.answer_hdr),
                                                            pick_text(rd.aborted, "SLVERR", "OKAY with other data")),
                                         rd.answered, rd.cpl.cycle, tick + 1,
                                         pick_text(rd.peer, "the device's CplD", "OKAY with the device's data")));
      // The model expects the CplD, which the design did not send
      if (rd.peer) begin
        for (int i = 0; i < cal_scoreboard_pkg::exp_tx[r].size(); i++) begin
          if (cal_scoreboard_pkg::exp_tx[r][i].hdr == rd.cpl.hdr) begin
            cal_scoreboard_pkg::exp_tx[r].delete(i);
            cal_scoreboard_pkg::exp_tx_src[r].delete(i);
            cal_scoreboard_pkg::exp_tx_opt[r].delete(i);
            break;
          end
        end
      end
      continue;
    end
    if (!rd.peer) begin
      for (int b = 0; b < 4; b++) rd.want[8 * b +: 8] = dev_byte(p, 64'(rd.addr) + 64'(b));
      if (rd.got != rd.want) begin
        problems.push_back($sformatf("%s: data 0x%08h, expected 0x%08h", rd.name, rd.got, rd.want));
      end
    end
    // The completion has no RO, so it waits for the write to complete
    if (rd.b_at != 0 && rd.answered <= rd.b_at) begin
      problems.push_back($sformatf("%s: answered at %0d, before the B of the earlier write at %0d", rd.name,
                                         rd.answered, rd.b_at));
    end
    data_reads++;
    if (rd.answered - rd.cpl.cycle > worst_wait) begin
      worst_wait = rd.answered - rd.cpl.cycle;
      worst_name = rd.name;
    end
  end
  $display("timeout_cpl_behind_slow_b: %0d of %0d answered reads got their data, %0d of 2 unanswered reads timed out",
           data_reads, 2 * SlowBLeads, timeouts);
  $display("timeout_cpl_behind_slow_b: longest wait from a CplD's first beat to its answer: %0d cycles (%s)", worst_wait,
           worst_name);

  // ERROR COUNTERS
  // One timeout on each requester's port for the unanswered reads, nothing else
  begin
    int unsigned ports[$];
    ports.push_back(r);
    ports.push_back(q);
    if (p != r && p != q) ports.push_back(p);
    foreach (ports[i]) begin
      for (int e = 1; e < NumErrTypes; e++) begin
        int unsigned count;
        int unsigned expected = 0;
        if (e == ErrCplTimeout) expected = int'(ports[i] == p) + int'(ports[i] == r);
        read_err_count(ports[i], err_type_e'(e), count);
        if (e == ErrCplTimeout || e == ErrUnexpCpl || count != 0) begin
          $display("timeout_cpl_behind_slow_b: port %0d counts %0d errors of type %0d, expected %0d", ports[i], count, e,
                   expected);
        end
        if (count != expected) begin
          problems.push_back($sformatf("timeout_cpl_behind_slow_b: port %0d counts %0d errors of type %0d, expected %0d",
                                       ports[i], count, e, expected));
        end
      end
    end
  end

  // Every case above is printed before the first failure ends the run
  foreach (problems[i]) $display("timeout_cpl_behind_slow_b: failed check: %s", problems[i]);
  foreach (problems[i]) cal_scoreboard_pkg::fail(problems[i]);
  if (p != r) begin
    foreach (reads[k]) begin
      if (reads[k].silent && !reads[k].peer) check_err_log_entry(p, ErrCplTimeout, reads[k].hdr, reads[k].name);
    end
  end

  wait_idle(20000);
  check_credits_returned();
endtask
