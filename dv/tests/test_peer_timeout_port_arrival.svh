// One-dword peer reads of the other ports to port 1, one every 97 cycles, so that
// they leave on port 1's link at every phase of the 250 ns tick. Port 1's device
// answers each with one CplD that starts 17,999 cycles after the read's first beat
// moved, within the programmed time of 200 ticks, so every requester must get its
// data and no Completer Abort.
localparam longint unsigned PeerArrivalDelay = 200 * TickCycles - 1;
localparam longint unsigned PeerArrivalSpacing = 97;
localparam int unsigned PeerArrivalReads = 90;
// The small build's requester has 16 read slots. Each group of 16 reads starts a
// whole number of ticks later, after the slots of the group before it are free.
localparam int unsigned PeerArrivalGroupSmall = 16;
localparam longint unsigned PeerArrivalGroupGap = 195 * TickCycles;
localparam longint unsigned PeerArrivalQuiet = 2 * MicroCycles;

class peer_arrival_read;
  int unsigned     p;
  cal_tlp          rd;
  cal_tlp          cpl;
  longint unsigned send_at;
  longint unsigned sent;       // first beat on the target's link
  longint unsigned arrival;    // the completion's beat on the target's link
  bit              placed;
endclass

task automatic test_peer_timeout_port_arrival();
  int unsigned q = 1;
  int unsigned requesters[$];
  int unsigned group = (Build == BuildLarge) ? PeerArrivalReads : PeerArrivalGroupSmall;
  peer_arrival_read reads[$];
  int unsigned next_send = 0;
  int unsigned seen_tx = 0;
  int unsigned placed = 0;
  bit phase_seen[TickCycles];
  int unsigned phases = 0;
  int unsigned answered = 0;
  int unsigned aborts = 0;
  longint unsigned start;
  longint unsigned zero;
  longint unsigned lat_min = '1;
  longint unsigned lat_max = 0;

  reset_block();
  configure(1);
  for (int p = 0; p < NumPorts; p++) begin
    link_rate_model[p] = 0;
    if (p != q) begin
      requesters.push_back(p);
      cal_scoreboard_pkg::cpl_abort_by_test[p] = 1;
    end
  end
  wait_links_ready();
  cam_open_all();
  u_apb.apb_write(RegCplTimeout, 200);
  zero = reset_cycle + RefCounterStart;

  start = cal_scoreboard_pkg::now + 20;
  for (int k = 0; k < PeerArrivalReads; k++) begin
    peer_arrival_read r = new();
    // A page of its own, so that no read reuses its port's last CAM decision and
    // every read is routed the same number of cycles after its first beat
    bit [63:0] addr = 64'(peer_base(q)) + 64'(32'h1000 * (k + 1)) + 64'(4 * (k % 8));
    r.p = requesters[k % requesters.size()];
    r.rd = make_read(r.p, addr, 4, 8'(k));
    r.send_at = start + longint'(k) * PeerArrivalSpacing + longint'(k / group) * PeerArrivalGroupGap;
    reads.push_back(r);
  end

  // One loop sends the reads, finds each on port 1's link and places its completion
  while (placed < reads.size()) begin
    @(negedge clk);
    if (next_send < reads.size() && cal_scoreboard_pkg::now >= reads[next_send].send_at) begin
      send(reads[next_send].p, reads[next_send].rd);
      next_send++;
    end
    for (; seen_tx < link_tx_rec[q].size(); seen_tx++) begin
      cal_tlp t = link_tx_rec[q][seen_tx];
      foreach (reads[k]) begin
        peer_arrival_read r = reads[k];
        if (r.sent == 0 && t.hdr == r.rd.hdr) begin
          ref_cpl_piece_t pieces[$];
          bit [63:0] first = ref_addr(r.rd.hdr) + 64'(ref_first_offset(ref_first_be(r.rd.hdr)));
          r.sent = t.cycle;
          if (r.sent - r.rd.cycle < lat_min) lat_min = r.sent - r.rd.cycle;
          if (r.sent - r.rd.cycle > lat_max) lat_max = r.sent - r.rd.cycle;
          r.arrival = t.cycle + PeerArrivalDelay;
          ref_split_completion(first, 4, 64, pieces);
          r.cpl = new();
          r.cpl.hdr = ref_cpl_hdr(1, port_rid(q), CplSc, pieces[0].byte_count, ref_requester_id(r.rd.hdr),
                                  ref_tag(r.rd.hdr), pieces[0].lower_addr, pieces[0].length);
          r.cpl.data.push_back($urandom);
        end
      end
    end
    // A completion pushed now has its beat on the link two edges later
    foreach (reads[k]) begin
      peer_arrival_read r = reads[k];
      if (r.sent == 0 || r.placed) continue;
      if (r.arrival == cycle + 2) begin
        send(q, r.cpl);
        r.placed = 1;
        placed++;
      end else if (r.arrival < cycle + 2) begin
        cal_scoreboard_pkg::fail($sformatf("peer_timeout_port_arrival: completion of tag 0x%02h placed too late",
                                           ref_tag(r.rd.hdr)));
        r.placed = 1;
        placed++;
      end
    end
    if (next_send == reads.size() && cal_scoreboard_pkg::now > reads[reads.size() - 1].send_at + 4000) begin
      foreach (reads[k]) begin
        if (reads[k].sent == 0) begin
          cal_scoreboard_pkg::fail($sformatf("peer_timeout_port_arrival: read of port %0d tag 0x%02h never reached port %0d",
                                             reads[k].p, ref_tag(reads[k].rd.hdr), q));
          reads[k].sent = 1;
          reads[k].placed = 1;
          placed++;
        end
      end
    end
  end
  wait_cycles(PeerArrivalQuiet);
  $display("peer_timeout_port_arrival: reads left port %0d %0d to %0d cycles after their beat on the requester's link",
           q, lat_min, lat_max);

  // EACH REQUESTER GOT ITS DATA, NO COMPLETER ABORT
  foreach (reads[k]) begin
    peer_arrival_read r = reads[k];
    int unsigned phase = int'((r.sent - zero) % TickCycles);
    int unsigned data_cpls = 0;
    string what = $sformatf("peer_timeout_port_arrival: read of port %0d tag 0x%02h left port %0d at cycle %0d (tick phase %0d)",
                            r.p, ref_tag(r.rd.hdr), q, r.sent, phase);
    if (r.cpl == null) continue;
    if (r.cpl.cycle != r.arrival) begin
      cal_scoreboard_pkg::fail($sformatf("%s: completion at cycle %0d, meant for %0d", what, r.cpl.cycle, r.arrival));
    end
    foreach (link_tx_rec[r.p][i]) begin
      cal_tlp c = link_tx_rec[r.p][i];
      if (ref_class(c.hdr) != ClassCpl || ref_requester_id(c.hdr) != ref_requester_id(r.rd.hdr)
          || ref_tag(c.hdr) != ref_tag(r.rd.hdr)) continue;
      if (c.hdr[1][15:13] == CplCa) begin
        aborts++;
        cal_scoreboard_pkg::fail($sformatf("%s: Completer Abort at cycle %0d, %0d cycles after the read left", what,
                                           c.cycle, c.cycle - r.sent));
      end else if (c.hdr == r.cpl.hdr && c.data == r.cpl.data) begin
        data_cpls++;
      end else begin
        cal_scoreboard_pkg::fail($sformatf("%s: completion hdr %h, expected the device's %h", what, c.hdr, r.cpl.hdr));
      end
    end
    if (data_cpls != 1) begin
      cal_scoreboard_pkg::fail($sformatf("%s: its completion reached the requester %0d times", what, data_cpls));
    end else begin
      answered++;
      if (!phase_seen[phase]) phases++;
      phase_seen[phase] = 1;
    end
  end
  $display("peer_timeout_port_arrival: %0d of %0d reads got their data, %0d Completer Aborts, %0d of %0d tick phases covered",
           answered, reads.size(), aborts, phases, TickCycles);
  for (int ph = 0; ph < TickCycles; ph++) begin
    if (!phase_seen[ph]) begin
      cal_scoreboard_pkg::fail($sformatf("peer_timeout_port_arrival: no read that left at tick phase %0d got its data",
                                         ph));
    end
  end

  // No unexpected completion at the target, no timeout at a requester
  begin
    int unsigned count;
    read_err_count(q, ErrUnexpCpl, count);
    if (count != 0) begin
      cal_scoreboard_pkg::fail($sformatf("peer_timeout_port_arrival: port %0d ERR_COUNT of ErrUnexpCpl is %0d", q,
                                         count));
    end
    foreach (requesters[i]) begin
      read_err_count(requesters[i], ErrCplTimeout, count);
      if (count != 0) begin
        cal_scoreboard_pkg::fail($sformatf("peer_timeout_port_arrival: port %0d ERR_COUNT of ErrCplTimeout is %0d",
                                           requesters[i], count));
      end
    end
  end
  wait_idle(20000);
  check_credits_returned();
endtask
