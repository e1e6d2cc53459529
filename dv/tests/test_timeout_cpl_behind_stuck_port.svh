// CPU completions that port q receives one cycle before the programmed time and
// that may then wait in the block. In the first part q's receive queue holds
// completions for the peer reads of port r, whose partner grants no completion
// credits, when the CplD of each MMIO read to q comes in. In the second part the
// CplD of a configuration read and of an MMIO read to q's device comes in behind a
// posted write of q whose B the host memory holds until 600 cycles after the
// programmed time. Every read was answered in time, so each must get OKAY and its
// data, and every peer read of r its data, however long r's credits are held.
localparam longint unsigned StuckCplPeriod = 200 * TickCycles;      // 18,000 cycles at CPL_TIMEOUT 200
localparam longint unsigned StuckCplReply = StuckCplPeriod - 1;     // CplD after the request's first beat
localparam int unsigned StuckCplFillReads = 3;                      // 512 bytes each, past r's egress queue
localparam int unsigned StuckCplPeerReads = 6;
localparam int unsigned StuckCplPeerBytes = 256;                    // four completions of 64 bytes each
localparam int unsigned StuckCplCpuReads = 4;
localparam longint unsigned StuckCplCpuSpacing = 23;                // a different tick phase per read
localparam longint unsigned StuckCplPeerLead = 600;                 // held completions ahead of the first CplD
localparam longint unsigned StuckCplHoldAfter = 2000;               // r's credits held past every answer bound
localparam longint unsigned StuckCplBHold = StuckCplPeriod + 600;   // B held after the request's first beat
localparam longint unsigned StuckCplWriteLead = 2;                  // the write's beat ahead of the CplD
localparam longint unsigned StuckCplQuiet = 600;
localparam bit [47:0] StuckCplCpuArea = 48'h0060_0000;

bit              stuck_cpl_watch;
longint unsigned stuck_cpl_b_cycle[MaxChannels][$];   // B handshakes per channel

always @(posedge clk) begin
  if (rst_n && stuck_cpl_watch) begin
    for (int c = 0; c < NumChannels; c++) begin
      if (mem_bvalid[c] && mem_bready[c]) stuck_cpl_b_cycle[c].push_back(cal_scoreboard_pkg::now + 1);
    end
  end
end

class stuck_cpl_peer;
  cal_tlp          rd;
  longint unsigned sent;        // first beat on q's link
  cal_tlp          cpls[$];
endclass

// Completion header credits that q holds for completions still in its receive queue
function automatic longint signed stuck_cpl_held_cplh(int unsigned q);
  return fc_used[q][FcCplh] - (fc_adv[q][FcCplh] - fc_init[q][FcCplh]);
endfunction

// Completions on port p's link with the requester ID and tag of a read
function automatic void stuck_cpl_seen(int unsigned p, tlp_hdr_t rd, ref cal_tlp cpls[$]);
  cpls.delete();
  foreach (link_tx_rec[p][i]) begin
    cal_tlp c = link_tx_rec[p][i];
    if (ref_class(c.hdr) == ClassCpl && ref_requester_id(c.hdr) == ref_requester_id(rd)
        && ref_tag(c.hdr) == ref_tag(rd)) cpls.push_back(c);
  end
endfunction

// Latest own request of port p of one TLP type from record index first on, -1 when none
function automatic int stuck_cpl_find_req(int unsigned p, bit [7:0] fmt_type, int unsigned first);
  for (int i = own_req_hdr[p].size() - 1; i >= int'(first); i--) begin
    if (own_req_hdr[p][i][0][31:24] == fmt_type) return i;
  end
  return -1;
endfunction

task automatic test_timeout_cpl_behind_stuck_port();
  int unsigned q = NumPorts - 1;
  int unsigned r = 0;
  stuck_cpl_peer peers[$];
  bit [7:0] cpu_ids[$];
  bit [47:0] cpu_addrs[$];
  longint unsigned cpu_sent[$];
  cal_tlp cpu_cpls[$];
  longint unsigned last_bound = 0;
  longint unsigned held_at_cpl = 0;
  longint unsigned worst_cpu = 0;
  longint unsigned worst_peer = 0;
  int unsigned cpu_okay = 0;
  int unsigned peer_whole = 0;
  int unsigned aborts = 0;
  string problems[$];
  int idx;
  bit to;
  longint unsigned acc;

  cpu_setup();
  own_req_clear();
  cam_open_all();
  u_apb.apb_write(RegCplTimeout, 200);
  // Completions are placed to the cycle, and no device model answers
  link_rate_model[q] = 0;
  // r's egress stall is not a trigger, so it stays normal while its credits are held
  u_apb.apb_write(port_reg(r, 4), 32'h23);
  // The test checks r's completions itself, Completer Aborts included
  cal_scoreboard_pkg::cpl_abort_by_test[r] = 1;
  for (int c = 0; c < NumChannels; c++) stuck_cpl_b_cycle[c].delete();
  stuck_cpl_watch = 1;

  // STUCK REQUESTER
  // r's partner takes no completions, and host read data fills r's egress queue
  link_fc_hold_class[r] = 3'b100;
  wait_cycles(4);
  for (int i = 0; i < StuckCplFillReads; i++) send(r, make_read(r, HostBase + 64'(32'h1000 * i), 512, 8'(8'h40 + i)));
  wait_cycles(400);

  // CPU READS TO q, THEN r's PEER READS TO q
  for (int k = 0; k < StuckCplCpuReads; k++) begin
    bit [7:0] id = 8'(8'h60 + k);
    bit [47:0] addr = 48'(peer_base(q)) + StuckCplCpuArea + 48'(32'h100 * k);
    u_cpu.cpu_ar(id, addr, 1, 3'd5, acc, to);
    if (to) problems.push_back($sformatf("timeout_cpl_behind_stuck_port: MMIO read ID 0x%02h not accepted", id));
    cpu_ids.push_back(id);
    cpu_addrs.push_back(addr);
    wait_cycles(StuckCplCpuSpacing);
  end
  for (int i = 0; i < StuckCplPeerReads; i++) begin
    stuck_cpl_peer pr = new();
    pr.rd = make_read(r, 64'(peer_base(q)) + 64'(32'h1000 * (i + 1)), StuckCplPeerBytes, 8'(8'h20 + i));
    send(r, pr.rd);
    peers.push_back(pr);
  end
  foreach (cpu_addrs[k]) begin
    wait_own_req(q, 64'(cpu_addrs[k]), 2000, idx);
    if (idx < 0) begin
      cal_scoreboard_pkg::fail($sformatf("timeout_cpl_behind_stuck_port: MMIO read ID 0x%02h never left port %0d",
                                         cpu_ids[k], q));
      return;
    end
    cpu_sent.push_back(own_req_cycle[q][idx]);
    cpu_cpls.push_back(own_cpl(q, own_req_hdr[q][idx], CplSc));
    if (cpu_sent[k] + StuckCplPeriod + MicroCycles > last_bound) last_bound = cpu_sent[k] + StuckCplPeriod + MicroCycles;
  end
  foreach (peers[i]) begin
    ref_cpl_piece_t pieces[$];
    wait_tx_match(q, peers[i].rd.hdr, 2000, idx);
    if (idx < 0) begin
      cal_scoreboard_pkg::fail($sformatf("timeout_cpl_behind_stuck_port: peer read tag 0x%02h of port %0d never reached port %0d",
                                         ref_tag(peers[i].rd.hdr), r, q));
      return;
    end
    peers[i].sent = link_tx_rec[q][idx].cycle;
    if (peers[i].sent + StuckCplPeriod + MicroCycles > last_bound) last_bound = peers[i].sent + StuckCplPeriod + MicroCycles;
    ref_split_completion(ref_addr(peers[i].rd.hdr), StuckCplPeerBytes, 64, pieces);
    foreach (pieces[j]) begin
      cal_tlp c = new();
      c.hdr = ref_cpl_hdr(1, port_rid(q), CplSc, pieces[j].byte_count, port_rid(r), ref_tag(peers[i].rd.hdr),
                          pieces[j].lower_addr, pieces[j].length);
      for (int d = 0; d < pieces[j].length; d++) c.data.push_back($urandom);
      peers[i].cpls.push_back(c);
    end
  end

  // COMPLETIONS FOR r, THEN EACH CplD ONE CYCLE BEFORE THE PROGRAMMED TIME
  while (cal_scoreboard_pkg::now + StuckCplPeerLead + 4 < cpu_sent[0] + StuckCplReply) @(posedge clk);
  foreach (peers[i]) foreach (peers[i].cpls[j]) send(q, peers[i].cpls[j]);
  foreach (cpu_cpls[k]) begin
    place_tlp(q, cpu_cpls[k], cpu_sent[k] + StuckCplReply);
    if (k == 0) held_at_cpl = longint'(stuck_cpl_held_cplh(q));
  end
  foreach (peers[i]) begin
    foreach (peers[i].cpls[j]) begin
      cal_tlp c = peers[i].cpls[j];
      if (c.cycle == 0 || c.cycle >= cpu_cpls[0].cycle) begin
        problems.push_back($sformatf("timeout_cpl_behind_stuck_port: completion %0d of peer read tag 0x%02h in at cycle %0d, not ahead of the first CplD at %0d",
                                     j, ref_tag(peers[i].rd.hdr), c.cycle, cpu_cpls[0].cycle));
      end else if (c.cycle > peers[i].sent + StuckCplPeriod) begin
        problems.push_back($sformatf("timeout_cpl_behind_stuck_port: completion %0d of peer read tag 0x%02h in at cycle %0d, after its read's programmed time",
                                     j, ref_tag(peers[i].rd.hdr), c.cycle));
      end
    end
  end
  $display("timeout_cpl_behind_stuck_port: first CplD in at %0d with %0d completions holding header credits of port %0d",
           cpu_cpls[0].cycle, held_at_cpl, q);
  if (held_at_cpl == 0) begin
    problems.push_back($sformatf("timeout_cpl_behind_stuck_port: no completion held port %0d's receive queue when the first CplD came in, so the case was not built",
                                 q));
  end

  // r's credits stay held past every answer bound
  while (cal_scoreboard_pkg::now < last_bound + StuckCplHoldAfter) @(posedge clk);
  foreach (peers[i]) begin
    cal_tlp seen[$];
    stuck_cpl_seen(r, peers[i].rd.hdr, seen);
    if (seen.size() != 0) begin
      problems.push_back($sformatf("timeout_cpl_behind_stuck_port: peer read tag 0x%02h has %0d completions at port %0d while its partner withholds credits (first hdr %h)",
                                   ref_tag(peers[i].rd.hdr), seen.size(), r, seen[0].hdr));
    end
  end
  $display("timeout_cpl_behind_stuck_port: credits of port %0d back at cycle %0d, %0d completions still held at port %0d",
           r, cal_scoreboard_pkg::now, stuck_cpl_held_cplh(q), q);
  link_fc_hold_class[r] = '0;
  for (int w = 0; w < 4000; w++) begin
    int unsigned got = 0;
    foreach (peers[i]) begin
      cal_tlp seen[$];
      stuck_cpl_seen(r, peers[i].rd.hdr, seen);
      got += seen.size();
    end
    if (got >= StuckCplPeerReads * StuckCplPeerBytes / 64) break;
    @(posedge clk);
  end
  wait_cycles(StuckCplQuiet);

  // EVERY MMIO READ OKAY WITH ITS DATA
  foreach (cpu_ids[k]) begin
    axi_r_t beats[$];
    longint unsigned at[$];
    bit [255:0] want;
    longint unsigned expiry = same_cycle_tick_after(cpu_sent[k] + StuckCplPeriod);
    string what = $sformatf("timeout_cpl_behind_stuck_port: MMIO read ID 0x%02h to port %0d sent at %0d, CplD in at %0d (earliest expiry cycle %0d)",
                            cpu_ids[k], q, cpu_sent[k], cpu_cpls[k].cycle, expiry + 1);
    for (int b = 0; b < 32; b++) want[8 * b +: 8] = dev_byte(q, 64'(cpu_addrs[k]) + 64'(b));
    if (cpu_cpls[k].cycle != cpu_sent[k] + StuckCplReply) begin
      problems.push_back($sformatf("%s: CplD placed for %0d", what, cpu_sent[k] + StuckCplReply));
    end
    cpu_r_beats(cpu_ids[k], beats, at);
    if (beats.size() != 1) begin
      problems.push_back($sformatf("%s: %0d R beats, expected one OKAY with data", what, beats.size()));
      continue;
    end
    $display("%s: R resp %0d at %0d, %0d cycles after the CplD", what, beats[0].resp, at[0], at[0] - cpu_cpls[k].cycle);
    if (at[0] - cpu_cpls[k].cycle > worst_cpu) worst_cpu = at[0] - cpu_cpls[k].cycle;
    if (beats[0].resp != AxiRespOkay || beats[0].data != want) begin
      problems.push_back($sformatf("%s: resp %0d data %h at cycle %0d; its CplD came in before the expiry cycle, so expected OKAY with %h",
                                   what, beats[0].resp, beats[0].data, at[0], want));
    end else begin
      cpu_okay++;
    end
  end

  // EVERY PEER READ OF r WITH ITS DATA, NO COMPLETER ABORT
  foreach (peers[i]) begin
    cal_tlp seen[$];
    int unsigned matched = 0;
    string what = $sformatf("timeout_cpl_behind_stuck_port: peer read tag 0x%02h of port %0d to port %0d sent at %0d",
                            ref_tag(peers[i].rd.hdr), r, q, peers[i].sent);
    stuck_cpl_seen(r, peers[i].rd.hdr, seen);
    foreach (seen[j]) begin
      if (seen[j].hdr[1][15:13] == CplCa) begin
        aborts++;
        problems.push_back($sformatf("%s: Completer Abort hdr %h at cycle %0d; port %0d received every completion of the read before its expiry cycle",
                                     what, seen[j].hdr, seen[j].cycle, q));
      end
      if (j < peers[i].cpls.size() && seen[j].hdr == peers[i].cpls[j].hdr && seen[j].data == peers[i].cpls[j].data) begin
        matched++;
        if (seen[j].cycle - peers[i].cpls[j].cycle > worst_peer) worst_peer = seen[j].cycle - peers[i].cpls[j].cycle;
      end
    end
    if (seen.size() != peers[i].cpls.size() || matched != peers[i].cpls.size()) begin
      problems.push_back($sformatf("%s: %0d completions at port %0d, %0d of them the device's in order (first hdr %h); all %0d came in before the expiry, so each must be forwarded",
                                   what, seen.size(), r, matched, seen.size() != 0 ? seen[0].hdr : '0,
                                   peers[i].cpls.size()));
    end else begin
      peer_whole++;
    end
  end
  $display("timeout_cpl_behind_stuck_port: %0d of %0d MMIO reads OKAY with data, worst CplD to R %0d cycles; %0d of %0d peer reads whole, %0d Completer Aborts, worst wait at port %0d %0d cycles",
           cpu_okay, StuckCplCpuReads, worst_cpu, peer_whole, StuckCplPeerReads, aborts, q, worst_peer);

  begin
    int unsigned count;
    read_err_count(q, ErrCplTimeout, count);
    if (count != 0) problems.push_back($sformatf("timeout_cpl_behind_stuck_port: port %0d counts %0d completion timeouts, expected 0", q, count));
    read_err_count(q, ErrUnexpCpl, count);
    if (count != 0) problems.push_back($sformatf("timeout_cpl_behind_stuck_port: port %0d counts %0d unexpected completions, expected 0", q, count));
    read_err_count(r, ErrCplTimeout, count);
    if (count != 0) problems.push_back($sformatf("timeout_cpl_behind_stuck_port: port %0d counts %0d completion timeouts, expected 0", r, count));
    clear_err(q);
    clear_err(r);
  end
  u_apb.apb_write(port_reg(r, 4), 32'hA3);

  // READS BEHIND A POSTED WRITE WITH A HELD B
  stuck_cpl_behind_write(q, 1, 8'h70, 0, problems);
  stuck_cpl_behind_write(q, 0, 8'h71, NumChannels - 1, problems);
  stuck_cpl_watch = 0;

  // Every case above is printed before the first failure ends the run
  foreach (problems[i]) cal_scoreboard_pkg::fail(problems[i]);
  wait_idle(20000);
  check_credits_returned();
endtask

// One read to q's device, configuration (Type 0) or MMIO. Its CplD comes in one
// cycle before the programmed time, one beat behind a 32-byte write of the device
// to host channel chan, whose B is held until 600 cycles after the programmed time.
task automatic stuck_cpl_behind_write(int unsigned q, bit cfg_read, bit [7:0] id, int unsigned chan,
                                      ref string problems[$]);
  bit [11:0] reg_addr = 12'h10 + 12'(4 * chan);
  bit [47:0] addr = cfg_read ? ecam_addr(port_sec_bus(q), 5'd0, 3'd0, reg_addr)
                             : 48'(peer_base(q)) + StuckCplCpuArea + 48'h8000;
  string kind = cfg_read ? "configuration read" : "MMIO read";
  int unsigned first = own_req_hdr[q].size();
  int unsigned b_seen = stuck_cpl_b_cycle[chan].size();
  longint unsigned sent;
  longint unsigned b_at = 0;
  longint unsigned expiry;
  tlp_hdr_t req;
  cal_tlp write;
  cal_tlp cpl;
  axi_r_t beats[$];
  longint unsigned at[$];
  bit to;
  longint unsigned acc;
  int idx = -1;
  string what;

  mem_hold_b[chan] = 1;
  u_cpu.cpu_ar(id, addr, 1, cfg_read ? 3'd2 : 3'd5, acc, to);
  if (to) problems.push_back($sformatf("timeout_cpl_behind_stuck_port: %s ID 0x%02h not accepted", kind, id));
  for (int w = 0; w < 2000 && idx < 0; w++) begin
    @(posedge clk);
    idx = cfg_read ? stuck_cpl_find_req(q, TlpCfgRd0, first) : own_req_find(q, 64'(addr));
  end
  if (idx < 0) begin
    problems.push_back($sformatf("timeout_cpl_behind_stuck_port: %s ID 0x%02h never left port %0d", kind, id, q));
    mem_hold_b[chan] = 0;
    return;
  end
  sent = own_req_cycle[q][idx];
  req = own_req_hdr[q][idx];
  expiry = same_cycle_tick_after(sent + StuckCplPeriod);
  write = make_write(q, order_host_addr(chan, 48 + chan), 32);
  cpl = own_cpl(q, req, CplSc);
  place_tlp(q, write, sent + StuckCplReply - StuckCplWriteLead);
  place_tlp(q, cpl, sent + StuckCplReply);

  while (cal_scoreboard_pkg::now < sent + StuckCplBHold) @(posedge clk);
  mem_hold_b[chan] = 0;
  for (int w = 0; w < 4000 && cpu_r_count(id) == 0; w++) @(posedge clk);
  wait_cycles(50);
  if (stuck_cpl_b_cycle[chan].size() > b_seen) b_at = stuck_cpl_b_cycle[chan][b_seen];

  what = $sformatf("timeout_cpl_behind_stuck_port: %s ID 0x%02h to port %0d sent at %0d, write in at %0d, CplD in at %0d (earliest expiry cycle %0d), B at %0d",
                   kind, id, q, sent, write.cycle, cpl.cycle, expiry + 1, b_at);
  if (cpl.cycle != sent + StuckCplReply || write.cycle != sent + StuckCplReply - StuckCplWriteLead) begin
    problems.push_back($sformatf("%s: write and CplD placed for %0d and %0d", what,
                                 sent + StuckCplReply - StuckCplWriteLead, sent + StuckCplReply));
  end
  if (b_at == 0) problems.push_back($sformatf("%s: no B on channel %0d after the hold", what, chan));
  cpu_r_beats(id, beats, at);
  if (beats.size() != 1) begin
    problems.push_back($sformatf("%s: %0d R beats, expected one OKAY with data", what, beats.size()));
  end else begin
    bit ok;
    string want_text;
    $display("%s: R resp %0d at %0d, %0d cycles after the CplD, %0d after the B", what, beats[0].resp, at[0],
             at[0] - cpl.cycle, longint'(at[0]) - longint'(b_at));
    if (cfg_read) begin
      bit [31:0] dword = dev_cfg_dword(q, req[2][31:16], req[2][11:0]);
      ok = beats[0].resp == AxiRespOkay && beats[0].data[32 * addr[4:2] +: 32] == dword;
      want_text = $sformatf("OKAY with dword %h, not all ones", dword);
    end else begin
      bit [255:0] want;
      for (int b = 0; b < 32; b++) want[8 * b +: 8] = dev_byte(q, 64'(addr) + 64'(b));
      ok = beats[0].resp == AxiRespOkay && beats[0].data == want;
      want_text = $sformatf("OKAY with %h", want);
    end
    if (!ok) begin
      problems.push_back($sformatf("%s: resp %0d data %h at cycle %0d; its CplD came in before the expiry cycle and waited behind the write, so expected %s",
                                   what, beats[0].resp, beats[0].data, at[0], want_text));
    end else if (b_at != 0 && at[0] < b_at) begin
      problems.push_back($sformatf("%s: data at cycle %0d, before the B of the device's earlier write", what, at[0]));
    end
  end
  begin
    int unsigned count;
    read_err_count(q, ErrCplTimeout, count);
    if (count != 0) problems.push_back($sformatf("%s: port %0d counts %0d completion timeouts, expected 0", what, q, count));
    read_err_count(q, ErrUnexpCpl, count);
    if (count != 0) problems.push_back($sformatf("%s: port %0d counts %0d unexpected completions, expected 0", what, q, count));
    clear_err(q);
  end
endtask
