// Port a's device answers CPU reads for a long time while its oldest completion for
// a port whose partner grants no completion credits waits, so that port a must
// hold back completion header credits before its completion numbers wrap
localparam int unsigned HoldBackStallLimit = 6000;
localparam int unsigned HoldBackReads = 280;         // one completion each, past the 254 after the oldest waiting
localparam int unsigned HoldBackFirst = 224;         // no credit held back before this many
localparam int unsigned HoldBackLast = 254;          // and none committed past this many while it waits
localparam int unsigned HoldBackIds = 64;
localparam longint unsigned HoldBackLag = 8;         // from the last R beat to the credit at the partner
localparam int unsigned HoldBackFit = 16;            // completions for the stuck port that fit its egress queue

bit              hold_back_on;
int unsigned     hold_back_port;
tlp_class_e      hold_back_class;
longint unsigned hold_back_rx_at[$];                 // last beat of each completion the port took
longint signed   hold_back_returned[longint unsigned];   // header credits back by each cycle
bit [47:0]       hold_back_addrs[$];                 // of each CPU read issued
bit              hold_back_done;

always @(posedge clk) begin
  if (rst_n && hold_back_on) begin
    if (link_rx[hold_back_port].valid && link_rx[hold_back_port].sop) begin
      hold_back_class = ref_class(link_rx[hold_back_port].hdr);
    end
    if (link_rx[hold_back_port].valid && link_rx[hold_back_port].eop && hold_back_class == ClassCpl) begin
      hold_back_rx_at.push_back(cal_scoreboard_pkg::now + 1);
    end
  end
end

// The link model counts returns at the rising edge, so the count is read after it
always @(negedge clk) begin
  if (hold_back_on) begin
    hold_back_returned[cycle] = fc_adv[hold_back_port][FcCplh] - fc_init[hold_back_port][FcCplh];
  end
end

function automatic int unsigned hold_back_r_lasts();
  int unsigned n = 0;
  foreach (u_cpu.rec_r[i]) if (u_cpu.rec_r[i].last) n++;
  return n;
endfunction

function automatic int unsigned hold_back_committed_by(longint unsigned at);
  int unsigned n = 0;
  foreach (hold_back_rx_at[i]) if (hold_back_rx_at[i] <= at) n++;
  return n;
endfunction

// CPU reads of port p, one completion each, with at most a given number open
task automatic hold_back_reads(string name, int unsigned p, int unsigned open);
  for (int j = 0; j < HoldBackReads; j++) begin
    bit [47:0] addr = 48'(peer_base(p)) + MixedMmioRead + 48'(128 * j);
    longint unsigned acc;
    bit to;
    while (j - hold_back_r_lasts() >= open) @(posedge clk);
    u_cpu.cpu_ar(8'(j % HoldBackIds), addr, 1, 3'd5, acc, to);
    if (to) cal_scoreboard_pkg::fail($sformatf("%s: CPU read %0d of port %0d not accepted", name, j, p));
    hold_back_addrs.push_back(addr);
  end
  hold_back_done = 1;
endtask

task automatic test_cpl_stuck_hold_back();
  string name = "cpl_stuck_hold_back";
  int unsigned q = 0;
  int unsigned a = 1;
  int unsigned open = (NumPorts > 2) ? 24 : 12;       // below the port's tags
  int unsigned oldest = HoldBackFit;                 // index of the oldest waiting completion at a
  int unsigned early = 0;
  int unsigned first_held = 0;
  longint unsigned first_held_at = 0;
  longint unsigned worst_lag = 0;
  longint unsigned hold_at;
  longint unsigned disable_at;
  longint unsigned first_at;                         // commit of the completion after which holding back may start
  longint unsigned r_last[$];
  int unsigned seen[HoldBackIds];
  int unsigned committed;

  cpu_setup();
  dev_start();
  peer_dev_start();
  cam_open_all();
  u_apb.apb_write(RegCplTimeout, 32'd200);
  u_apb.apb_write(RegStallLimit, HoldBackStallLimit);
  for (int p = 0; p < MaxPorts; p++) mix_peer_tag[p] = 0;
  hold_back_port = a;
  hold_back_rx_at.delete();
  hold_back_returned.delete();
  hold_back_addrs.delete();
  hold_back_done = 0;
  hold_back_on = 1;

  // 16 completions fill q's egress completion queue and 8 wait at a
  link_fc_hold_class[q] = 3'b100;
  wait_cycles(4);
  hold_at = cal_scoreboard_pkg::now;
  for (int i = 0; i < ManyPassPeerReads; i++) begin
    send(q, make_read(q, 64'(peer_base(a)) + 64'(ManyPassArea) + 64'(512 * i), 512,
                      mix_peer_read_tag(q, port_rid(q), a)));
  end
  wait_cycles(ManyPassSettle);
  cpl_pass_check_waiting(name, a, ManyPassWaiting, 64);
  if (hold_back_rx_at.size() != ManyPassPeerReads * 8) begin
    cal_scoreboard_pkg::fail($sformatf("%s: port %0d took %0d completions for port %0d, expected %0d", name, a,
                                       hold_back_rx_at.size(), q, ManyPassPeerReads * 8));
  end

  fork
    hold_back_reads(name, a, open);
  join_none

  // Containment by the egress stall, with the generator held by the credits
  cpl_pass_contain(name, q, HoldBackStallLimit, disable_at);
  if (disable_at == 0) return;
  committed = hold_back_committed_by(disable_at) - oldest - 1;
  $display("%s: link disable %0d cycles after the hold, %0d completions of port %0d committed after the oldest one waiting (from %0d to %0d allowed)",
           name, disable_at - hold_at, committed, a, HoldBackFirst, HoldBackLast);
  if (committed > HoldBackLast) begin
    cal_scoreboard_pkg::fail($sformatf("%s: %0d completions of port %0d committed after the oldest one waiting for port %0d, at most %0d allowed",
                                       name, committed, a, q, HoldBackLast));
  end
  if (committed < HoldBackFirst) begin
    cal_scoreboard_pkg::fail($sformatf("%s: only %0d completions of port %0d committed after the oldest one waiting for port %0d before its containment, %0d expected",
                                       name, committed, a, q, HoldBackFirst));
  end

  for (int w = 0; w < 40000 && !(hold_back_done && hold_back_r_lasts() == HoldBackReads); w++) @(posedge clk);
  if (!hold_back_done || hold_back_r_lasts() != HoldBackReads) begin
    cal_scoreboard_pkg::fail($sformatf("%s: %0d of %0d CPU reads issued, %0d answered", name, hold_back_addrs.size(),
                                       HoldBackReads, hold_back_r_lasts()));
  end
  wait_idle(60000);
  hold_back_on = 0;

  // Every read answered once, in order per ID, with OKAY and the device's data
  foreach (seen[i]) seen[i] = 0;
  foreach (u_cpu.rec_r[i]) begin
    int unsigned id = u_cpu.rec_r_id[i];
    int unsigned j = HoldBackIds * seen[id] + id;
    bit [255:0] want;
    if (!u_cpu.rec_r[i].last || id >= HoldBackIds || j >= hold_back_addrs.size()) begin
      cal_scoreboard_pkg::fail($sformatf("%s: unexpected R beat ID %0d at %0d", name, id, u_cpu.rec_r_cycle[i]));
      continue;
    end
    seen[id]++;
    for (int k = 0; k < 32; k++) want[8 * k +: 8] = dev_byte(a, 64'(hold_back_addrs[j]) + 64'(k));
    if (u_cpu.rec_r[i].resp != AxiRespOkay || u_cpu.rec_r[i].data != want) begin
      cal_scoreboard_pkg::fail($sformatf("%s: CPU read %0d answered resp %0d data %h, expected OKAY and %h", name, j,
                                         u_cpu.rec_r[i].resp, u_cpu.rec_r[i].data, want));
    end
    r_last.push_back(u_cpu.rec_r_cycle[i]);
  end

  // A completion has left a's queue by its last R beat, so its header credit is
  // back a few cycles later unless it is held back, which may start only once
  // 224 completions have been committed after the oldest one waiting
  first_at = (hold_back_rx_at.size() > oldest + HoldBackFirst) ? hold_back_rx_at[oldest + HoldBackFirst] : 0;
  foreach (r_last[i]) begin
    longint signed need = longint'(HoldBackFit + i + 1);
    longint unsigned t = r_last[i];
    while (hold_back_returned.exists(t) && hold_back_returned[t] < need) t++;
    if (!hold_back_returned.exists(t)) continue;
    if (first_at == 0 || r_last[i] + HoldBackLag < first_at) begin
      early++;
      if (t - r_last[i] > worst_lag) worst_lag = t - r_last[i];
      if (t - r_last[i] > HoldBackLag) begin
        cal_scoreboard_pkg::fail($sformatf("%s: CPU read answered at %0d has its completion header credit back at %0d, after %0d completions of port %0d following the oldest one waiting (held back from %0d on)",
                                           name, r_last[i], t,
                                           hold_back_committed_by(r_last[i]) - oldest - 1, a, HoldBackFirst));
      end
    end
    if (t - r_last[i] > HoldBackLag && first_held_at == 0) begin
      first_held_at = r_last[i];
      first_held = hold_back_committed_by(r_last[i]) - oldest - 1;
    end
  end
  $display("%s: %0d completions answered before the %0dth after the oldest waiting was committed, credits back up to %0d cycles after the last R beat (limit %0d)",
           name, early, HoldBackFirst, worst_lag, HoldBackLag);
  $display("%s: first completion header credit held back at %0d, after %0d completions following the oldest one waiting",
           name, first_held_at, first_held);
  if (first_held_at == 0) cal_scoreboard_pkg::fail({name, ": no completion header credit was held back"});
  cpl_pass_release(name, q);
endtask
