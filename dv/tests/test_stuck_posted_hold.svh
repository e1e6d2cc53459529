// Peer writes of one port to a port whose partner grants no posted credits hold the
// writing port's later traffic until the egress stall contains the stuck port
localparam int unsigned PostedHoldStallLimit = 2000;
localparam longint unsigned PostedHoldSlack = 16;     // forwarding and link disable
localparam int unsigned PostedHoldWrites = 12;        // 256 bytes each, the first 8 fill 2 KB of egress payload
localparam int unsigned PostedHoldHostWrites = 4;
localparam int unsigned PostedHoldHostReads = 4;
localparam int unsigned PostedHoldMsis = 2;
localparam int unsigned PostedHoldPeerReads = 2;      // to the stuck port, answered with UR
localparam int unsigned PostedHoldThirdTlps = 2;      // peer writes and reads to a third port, large build
localparam int unsigned PostedHoldCpuReads = 4;       // to the holding port's device
localparam bit [47:0] PostedHoldArea = 48'h0030_0000;

// First memory and doorbell handshakes after the hold starts
bit              hold_watch;
longint unsigned hold_first_aw;
longint unsigned hold_first_ar;
longint unsigned hold_first_dbl;

always @(posedge clk) begin
  if (rst_n && hold_watch) begin
    for (int c = 0; c < NumChannels; c++) begin
      if (mem_awvalid[c] && mem_awready[c] && hold_first_aw == 0) hold_first_aw = cal_scoreboard_pkg::now;
      if (mem_arvalid[c] && mem_arready[c] && hold_first_ar == 0) hold_first_ar = cal_scoreboard_pkg::now;
    end
    if (dbl_awvalid && dbl_awready && hold_first_dbl == 0) hold_first_dbl = cal_scoreboard_pkg::now;
  end
end

// A handshake of the held traffic before the containment breaks the order behind
// the waiting write
function automatic void hold_not_before(string what, longint unsigned at, longint unsigned disable_at);
  if (at != 0 && at < disable_at) begin
    cal_scoreboard_pkg::fail($sformatf("stuck_posted_hold: %s at %0d, before the containment at %0d", what, at,
                                       disable_at));
  end
endfunction

task automatic test_stuck_posted_hold();
  int unsigned s = NumPorts - 1;
  int unsigned a = 0;
  int unsigned b = 1;
  bit third = NumPorts > 2;
  cal_tlp writes[$];
  cal_tlp host_reads[$];
  int unsigned host_read_chan[$];
  cal_tlp third_tlps[$];
  bit [7:0] cpu_ids[$];
  bit [47:0] cpu_addr[$];
  longint unsigned cpu_ar_at[$];
  longint unsigned disable_at;
  longint unsigned delay;
  longint unsigned at;
  longint unsigned worst_cpu_start = 0;
  longint unsigned worst_cpl = 0;
  longint unsigned last_ar = 0;
  longint unsigned worst_ur;
  int unsigned urs;
  bit [31:0] state;
  bit seen;
  bit done;

  cpu_setup();
  dev_start();
  peer_dev_start();
  cam_open_all();
  u_apb.apb_write(RegCplTimeout, 32'd200);
  u_apb.apb_write(RegStallLimit, PostedHoldStallLimit);
  for (int c = 0; c < NumChannels; c++) mem_r_latency[c] = 16;
  for (int p = 0; p < MaxPorts; p++) mix_peer_tag[p] = 0;

  // POSTED HOLD
  // The first 8 writes fill the stuck port's posted payload, and the rest wait at
  // the holding port with everything it receives after them
  link_fc_hold_class[s] = 3'b001;
  wait_cycles(4);
  hold_first_aw = 0;
  hold_first_ar = 0;
  hold_first_dbl = 0;
  hold_watch = 1;
  for (int i = 0; i < PostedHoldWrites; i++) begin
    cal_tlp w = make_write(a, 64'(peer_base(s)) + 64'(PostedHoldArea) + 64'(256 * i), 256);
    writes.push_back(w);
    send(a, w);
  end

  // TRAFFIC BEHIND THE WRITES
  for (int i = 0; i < PostedHoldHostWrites; i++) send(a, make_write(a, host_page(a, i, i % NumChannels), 128));
  for (int i = 0; i < PostedHoldHostReads; i++) begin
    int unsigned chan = (i + 1) % NumChannels;
    cal_tlp r = make_read(a, host_page(a, 16 + i, chan), 64, 8'(8'h40 + i));
    host_reads.push_back(r);
    host_read_chan.push_back(chan);
    send(a, r);
  end
  for (int i = 0; i < PostedHoldMsis; i++) send(a, make_msi(a, i));
  for (int i = 0; i < PostedHoldPeerReads; i++) begin
    send(a, make_read(a, 64'(peer_base(s)) + 64'(PostedHoldArea) + 64'h8000 + 64'(512 * i), 64,
                      mix_peer_read_tag(a, port_rid(a), s)));
  end
  if (third) begin
    for (int i = 0; i < PostedHoldThirdTlps; i++) begin
      cal_tlp w = make_write(a, 64'(peer_base(b)) + 64'(PostedHoldArea) + 64'(256 * i), 64);
      cal_tlp r = make_read(a, 64'(peer_base(b)) + 64'(PostedHoldArea) + 64'h8000 + 64'(512 * i), 64,
                            mix_peer_read_tag(a, port_rid(a), b));
      third_tlps.push_back(w);
      third_tlps.push_back(r);
      send(a, w);
      send(a, r);
    end
  end

  // CPU reads of the holding port's device: the requests leave at once, and the
  // completions wait behind the writes
  for (int w = 0; w < 2000 && writes[$].cycle == 0; w++) @(posedge clk);
  for (int i = 0; i < PostedHoldCpuReads; i++) begin
    bit [7:0] id = 8'(i);
    bit [47:0] addr = 48'(peer_base(a)) + MixedMmioRead + 48'(128 * i);
    longint unsigned acc;
    bit to;
    u_cpu.cpu_ar(id, addr, 1, 3'd5, acc, to);
    if (to) cal_scoreboard_pkg::fail($sformatf("stuck_posted_hold: CPU read ID %0d not accepted", id));
    cpu_ids.push_back(id);
    cpu_addr.push_back(addr);
    cpu_ar_at.push_back(acc);
    wait_cycles(40);
  end

  // CONTAINMENT
  wait_link_disable(s, PostedHoldStallLimit + 4000, seen);
  if (!seen) begin
    cal_scoreboard_pkg::fail("stuck_posted_hold: the stuck port was not contained by the egress stall");
    hold_watch = 0;
    return;
  end
  disable_at = link_disable_rise[s];
  cal_scoreboard_pkg::contain_port(s);
  expect_error_nohdr(s, ErrEgressStall);
  drop_unsent(s);
  link_fc_hold_class[s] = '0;
  delay = disable_at - writes[0].cycle;
  $display("stuck_posted_hold: link disable %0d cycles after the first write's last beat (limit %0d, allowance %0d)",
           delay, PostedHoldStallLimit, PostedHoldSlack);
  if (writes[0].cycle == 0 || delay < PostedHoldStallLimit || delay > PostedHoldStallLimit + PostedHoldSlack) begin
    cal_scoreboard_pkg::fail($sformatf("stuck_posted_hold: contained %0d cycles after the first write, expected %0d to %0d",
                                       delay, PostedHoldStallLimit, PostedHoldStallLimit + PostedHoldSlack));
  end

  // Nothing behind the waiting writes moved before the containment
  hold_not_before("first host write AW", hold_first_aw, disable_at);
  hold_not_before("first host read AR", hold_first_ar, disable_at);
  hold_not_before("first MSI doorbell AW", hold_first_dbl, disable_at);
  foreach (link_tx_rec[b][k]) begin
    cal_tlp t = link_tx_rec[b][k];
    if (!third || t.cycle < writes[0].cycle || ref_requester_id(t.hdr) != port_rid(a)) continue;
    hold_not_before("peer TLP to the third port", t.cycle, disable_at);
  end
  foreach (cpu_ids[i]) begin
    foreach (u_cpu.rec_r_id[k]) begin
      if (u_cpu.rec_r_id[k] == cpu_ids[i]) hold_not_before($sformatf("CPU read ID %0d R beat", cpu_ids[i]),
                                                           u_cpu.rec_r_cycle[k], disable_at);
    end
  end

  // CPU requests to the holding port start within the fan-in bound of their AR
  foreach (cpu_ids[i]) begin
    longint unsigned start = 0;
    foreach (link_tx_rec[a][k]) begin
      cal_tlp t = link_tx_rec[a][k];
      if (start == 0 && ref_is_mem_read(t.hdr) && ref_addr(t.hdr) == 64'(cpu_addr[i])) start = t.cycle;
    end
    if (start == 0 || start < cpu_ar_at[i] || start - cpu_ar_at[i] > FaninBound) begin
      cal_scoreboard_pkg::fail($sformatf("stuck_posted_hold: CPU read ID %0d accepted at %0d started at port %0d at %0d, limit %0d",
                                         cpu_ids[i], cpu_ar_at[i], a, start, FaninBound));
    end else if (start - cpu_ar_at[i] > worst_cpu_start) begin
      worst_cpu_start = start - cpu_ar_at[i];
    end
  end

  // AFTER THE CONTAINMENT
  // Peer reads to the stuck port get their UR within 1 us, and everything else
  // behind the writes is delivered once
  wait_cycles(AnswerLimit + 100);
  worst_ur = last_ur_delay(s, disable_at, urs);
  $display("stuck_posted_hold: %0d URs, last %0d cycles after link disable (limit %0d)", urs, worst_ur, AnswerLimit);
  if (urs != PostedHoldPeerReads) begin
    cal_scoreboard_pkg::fail($sformatf("stuck_posted_hold: %0d peer reads answered with UR, expected %0d", urs,
                                       PostedHoldPeerReads));
  end
  if (worst_ur > AnswerLimit) begin
    cal_scoreboard_pkg::fail($sformatf("stuck_posted_hold: last UR %0d cycles after link disable, limit %0d",
                                       worst_ur, AnswerLimit));
  end
  wait_cpu_r(cpu_ids, 20000, done);
  if (!done) cal_scoreboard_pkg::fail("stuck_posted_hold: a CPU read of the holding port was never answered");
  wait_idle(60000);
  hold_watch = 0;
  foreach (cpu_ids[i]) begin
    int unsigned lasts = 0;
    foreach (u_cpu.rec_r_id[k]) begin
      if (u_cpu.rec_r_id[k] == cpu_ids[i] && u_cpu.rec_r[k].last) begin
        lasts++;
        if (u_cpu.rec_r[k].resp != AxiRespOkay) begin
          cal_scoreboard_pkg::fail($sformatf("stuck_posted_hold: CPU read ID %0d answered resp %0d", cpu_ids[i],
                                             u_cpu.rec_r[k].resp));
        end
      end
    end
    if (lasts != 1) begin
      cal_scoreboard_pkg::fail($sformatf("stuck_posted_hold: CPU read ID %0d answered %0d times", cpu_ids[i], lasts));
    end
  end

  // Host read completions start within the fan-in bound of their last R beat
  foreach (host_reads[i]) begin
    cal_tlp r = host_reads[i];
    int unsigned c = host_read_chan[i];
    bit [47:0] addr = ref_chan_addr(ref_addr(r.hdr)) & ~48'h1F;
    longint unsigned ready = 0;
    longint unsigned start = 0;
    foreach (mem_r_done_addr[c][k]) begin
      if (mem_r_done_addr[c][k] == addr && mem_r_done_cycle[c][k] >= writes[0].cycle) begin
        ready = mem_r_done_cycle[c][k] + 1;
      end
    end
    foreach (link_tx_rec[a][k]) begin
      cal_tlp t = link_tx_rec[a][k];
      if (start == 0 && t.cycle >= writes[0].cycle && ref_class(t.hdr) == ClassCpl
          && ref_requester_id(t.hdr) == port_rid(a) && ref_tag(t.hdr) == ref_tag(r.hdr)) start = t.cycle;
    end
    if (ready == 0 || start == 0 || start < ready || start - ready > FaninBound) begin
      cal_scoreboard_pkg::fail($sformatf("stuck_posted_hold: host read tag 0x%02h last R beat at %0d, completion at %0d, limit %0d cycles",
                                         ref_tag(r.hdr), ready, start, FaninBound));
      continue;
    end
    if (start - ready > worst_cpl) worst_cpl = start - ready;
    if (ready > last_ar) last_ar = ready;
  end
  $display("stuck_posted_hold: %0d CPU reads started at the port up to %0d cycles after AR (limit %0d)",
           cpu_ids.size(), worst_cpu_start, FaninBound);
  $display("stuck_posted_hold: first AW %0d, AR %0d, doorbell AW %0d cycles after the containment, last host read R beat %0d after it",
           longint'(hold_first_aw) - longint'(disable_at), longint'(hold_first_ar) - longint'(disable_at),
           longint'(hold_first_dbl) - longint'(disable_at), longint'(last_ar) - longint'(disable_at));
  $display("stuck_posted_hold: %0d host reads, slowest completion start %0d cycles after the last R beat (limit %0d)",
           host_reads.size(), worst_cpl, FaninBound);

  // Drained and released, then every credit is back
  wait_port_state(s, PortDrained, 2 * DrainedBound, at, state);
  if (at == 0) cal_scoreboard_pkg::fail($sformatf("stuck_posted_hold: not drained, PORT_STATE 0x%08h", state));
  else if (state[12:8] != ErrEgressStall) begin
    cal_scoreboard_pkg::fail($sformatf("stuck_posted_hold: containment cause %0d, expected %0d", state[12:8],
                                       ErrEgressStall));
  end
  release_and_check(s, "stuck_posted_hold");
  wait_port_state(s, PortNormal, 8000, at, state);
  if (at == 0) cal_scoreboard_pkg::fail($sformatf("stuck_posted_hold: not normal again, PORT_STATE 0x%08h", state));
  cal_scoreboard_pkg::release_port(s);

  // The released port takes a write from the holding port again
  send(a, make_write(a, 64'(peer_base(s)) + 64'(PostedHoldArea) + 64'h1_0000, 64));
  wait_idle(20000);
  check_credits_returned();
  check_error_log(1);
endtask
