// CPU configuration requests and MMIO reads never pass an older MMIO write of their port at the link.
typedef enum int unsigned {
  AfterMmioCfgWrite,
  AfterMmioCfgRead,
  AfterMmioMemRead
} after_mmio_kind_e;

// Cycles the class stays withheld once the round is issued, longer than the other port's limit
localparam int unsigned AfterMmioHold = 600;
localparam int unsigned AfterMmioIssueLimit = 2000;
localparam int unsigned AfterMmioAnswerLimit = 4000;
localparam longint unsigned AfterMmioOtherLimit = 360;  // address handshake to start beat at another port
// Posted TLPs that the round's port queues at its egress, then TLPs the posted write buffer holds
localparam int unsigned AfterMmioEgressPosted = 16;
localparam int unsigned AfterMmioBufferTlps = 4;
localparam bit [7:0] AfterMmioLaterId = 8'h40;
localparam bit [7:0] AfterMmioOtherWriteId = 8'h50;
localparam bit [7:0] AfterMmioOtherReadId = 8'h51;

// ROUND SETTINGS
after_mmio_kind_e after_mmio_kind;
int unsigned      after_mmio_port;
int unsigned      after_mmio_other_port;
int unsigned      after_mmio_writes;
int unsigned      after_mmio_gap;
bit               after_mmio_later_first;   // the request goes first and waits for non-posted credits
bit [47:0]        after_mmio_addr[$];
bit [255:0]       after_mmio_data[$];
bit [47:0]        after_mmio_later_addr;
bit [255:0]       after_mmio_read_old;      // device image at the read's address before the round
bit [15:0]        after_mmio_target;
bit [31:0]        after_mmio_cfg_data;
bit [47:0]        after_mmio_other_addr;
bit [255:0]       after_mmio_other_data;
bit [15:0]        after_mmio_other_target;
bit               after_mmio_issued;
bit               after_mmio_other_done;

// Totals over the test
int unsigned      after_mmio_strict_pairs;
int unsigned      after_mmio_free_pairs;
int unsigned      after_mmio_free_passed;
int unsigned      after_mmio_passed_writes;
longint unsigned  after_mmio_other_worst;    // handshake to start beat at the other port

// ADDRESS HANDSHAKES
// The k-th last W belongs to the k-th AW, because the CPU master sends W in AW order
longint unsigned  after_mmio_aw_at[bit [7:0]];
longint unsigned  after_mmio_ar_at[bit [7:0]];
bit [7:0]         after_mmio_aw_ids[$];
longint unsigned  after_mmio_wlast_at[$];
bit               after_mmio_monitor_on;

always @(posedge clk) begin
  if (rst_n && after_mmio_monitor_on) begin
    if (cpu_awvalid && cpu_awready) begin
      after_mmio_aw_at[cpu_awid] = cal_scoreboard_pkg::now + 1;
      after_mmio_aw_ids.push_back(cpu_awid);
    end
    if (cpu_wvalid && cpu_wready && cpu_w.last) after_mmio_wlast_at.push_back(cal_scoreboard_pkg::now + 1);
    if (cpu_arvalid && cpu_arready) after_mmio_ar_at[cpu_arid] = cal_scoreboard_pkg::now + 1;
  end
end

function automatic void after_mmio_clear_handshakes();
  after_mmio_aw_at.delete();
  after_mmio_ar_at.delete();
  after_mmio_aw_ids.delete();
  after_mmio_wlast_at.delete();
endfunction

// Cycle in which a write is accepted: its AW and its last W have both been taken, 0 when not
function automatic longint unsigned after_mmio_write_accepted(bit [7:0] id);
  foreach (after_mmio_aw_ids[k]) begin
    if (after_mmio_aw_ids[k] != id) continue;
    if (k >= after_mmio_wlast_at.size()) return 0;
    return (after_mmio_wlast_at[k] > after_mmio_aw_at[id]) ? after_mmio_wlast_at[k] : after_mmio_aw_at[id];
  end
  return 0;
endfunction

// Cycle of a write's last W handshake, 0 when not seen
function automatic longint unsigned after_mmio_write_wlast(bit [7:0] id);
  foreach (after_mmio_aw_ids[k]) begin
    if (after_mmio_aw_ids[k] != id) continue;
    if (k >= after_mmio_wlast_at.size()) return 0;
    return after_mmio_wlast_at[k];
  end
  return 0;
endfunction

function automatic longint unsigned after_mmio_later_accepted();
  if (after_mmio_kind == AfterMmioCfgWrite) return after_mmio_write_accepted(AfterMmioLaterId);
  if (!after_mmio_ar_at.exists(AfterMmioLaterId)) return 0;
  return after_mmio_ar_at[AfterMmioLaterId];
endfunction

function automatic string after_mmio_kind_name(after_mmio_kind_e kind);
  case (kind)
    AfterMmioCfgWrite: return "configuration write";
    AfterMmioCfgRead: return "configuration read";
    default: return "MMIO read";
  endcase
endfunction

// EXPECTED TLPS
function automatic cal_tlp after_mmio_expected_write(int unsigned p, bit [47:0] addr, bit [255:0] value);
  cal_tlp t = make_write(p, 64'(addr), 32);
  t.hdr[1][31:16] = own_id(p);
  t.data.delete();
  for (int d = 0; d < 8; d++) t.data.push_back(value[32 * d +: 32]);
  return t;
endfunction

function automatic tlp_hdr_t after_mmio_no_tag(tlp_hdr_t hdr);
  hdr[1][15:8] = '0;
  return hdr;
endfunction

function automatic bit after_mmio_is_later(cal_tlp t);
  int unsigned p = after_mmio_port;
  bit [11:0] reg_addr = after_mmio_later_addr[11:0];
  case (after_mmio_kind)
    AfterMmioCfgWrite: begin
      tlp_hdr_t want = ref_cfg_hdr(1, 0, after_mmio_target, reg_addr, own_id(p), 8'h0, 4'hF);
      return after_mmio_no_tag(t.hdr) == want && t.data.size() == 1 && t.data[0] == after_mmio_cfg_data;
    end
    AfterMmioCfgRead: begin
      tlp_hdr_t want = ref_cfg_hdr(0, 0, after_mmio_target, reg_addr, own_id(p), 8'h0, 4'hF);
      return after_mmio_no_tag(t.hdr) == want;
    end
    default: begin
      return ref_is_mem_read(t.hdr) && ref_addr(t.hdr) == 64'(after_mmio_later_addr) && ref_length(t.hdr) == 8;
    end
  endcase
endfunction

// STIMULUS
task automatic after_mmio_write(int unsigned index);
  bit [255:0] data[$];
  bit [31:0] strb[$];
  bit to;
  data.push_back(after_mmio_data[index]);
  strb.push_back('1);
  u_cpu.cpu_aw(8'(index), after_mmio_addr[index], data, strb, 3'd5, to);
  if (to) cal_scoreboard_pkg::fail($sformatf("np_after_mmio: MMIO write ID %0d: AW or W not accepted", index));
endtask

task automatic after_mmio_issue_later();
  bit to;
  longint unsigned accepted;
  if (after_mmio_kind == AfterMmioCfgWrite) begin
    bit [255:0] data[$];
    bit [31:0] strb[$];
    bit [255:0] beat = '0;
    bit [31:0] lanes = '0;
    beat[32 * after_mmio_later_addr[4:2] +: 32] = after_mmio_cfg_data;
    lanes[4 * after_mmio_later_addr[4:2] +: 4] = 4'hF;
    data.push_back(beat);
    strb.push_back(lanes);
    u_cpu.cpu_aw(AfterMmioLaterId, after_mmio_later_addr, data, strb, 3'd2, to);
  end else begin
    u_cpu.cpu_ar(AfterMmioLaterId, after_mmio_later_addr, 1, after_mmio_kind == AfterMmioMemRead ? 3'd5 : 3'd2,
                 accepted, to);
  end
  if (to) begin
    cal_scoreboard_pkg::fail($sformatf("np_after_mmio: %s ID %0d not accepted", after_mmio_kind_name(after_mmio_kind),
                                       AfterMmioLaterId));
  end
endtask

// A write and a configuration read to the other port while the round's port is held
task automatic after_mmio_other();
  bit [255:0] data[$];
  bit [31:0] strb[$];
  bit to;
  longint unsigned accepted;
  data.push_back(after_mmio_other_data);
  strb.push_back('1);
  u_cpu.cpu_aw(AfterMmioOtherWriteId, after_mmio_other_addr, data, strb, 3'd5, to);
  if (to) cal_scoreboard_pkg::fail("np_after_mmio: MMIO write to the other port not accepted");
  u_cpu.cpu_ar(AfterMmioOtherReadId, ecam_addr(after_mmio_other_target[15:8], 5'd0, 3'd0, 12'h008), 1, 3'd2,
               accepted, to);
  if (to) cal_scoreboard_pkg::fail("np_after_mmio: configuration read to the other port not accepted");
endtask

// The round's requests in AXI order, then the other port's
task automatic after_mmio_issue();
  if (after_mmio_later_first) begin
    after_mmio_issue_later();
    repeat (after_mmio_gap) @(posedge clk);
    for (int i = 0; i < after_mmio_writes; i++) after_mmio_write(i);
  end else begin
    for (int i = 0; i + 1 < after_mmio_writes; i++) after_mmio_write(i);
    if (after_mmio_kind == AfterMmioCfgWrite) begin
      after_mmio_write(after_mmio_writes - 1);
      repeat (after_mmio_gap) @(posedge clk);
      after_mmio_issue_later();
    end else begin
      // The AR is offered gap cycles after the last AW, in the same cycle for gap 0
      fork
        after_mmio_write(after_mmio_writes - 1);
        begin
          repeat (after_mmio_gap) @(posedge clk);
          after_mmio_issue_later();
        end
      join
    end
  end
  after_mmio_issued = 1;
  after_mmio_other();
  after_mmio_other_done = 1;
endtask

// CHECKS
function automatic void after_mmio_check_link(string what, int unsigned start, longint unsigned released);
  int unsigned p = after_mmio_port;
  int write_at[$];
  int later_at = -1;
  int later_count = 0;
  longint unsigned later_accepted = after_mmio_later_accepted();
  cal_tlp want[$];

  for (int i = 0; i < after_mmio_writes; i++) begin
    want.push_back(after_mmio_expected_write(p, after_mmio_addr[i], after_mmio_data[i]));
    write_at.push_back(-1);
  end

  // Every own request of the round once, and nothing else
  for (int i = start; i < link_tx_rec[p].size(); i++) begin
    cal_tlp t = link_tx_rec[p][i];
    bit matched = 0;
    if (ref_class(t.hdr) == ClassCpl || ref_requester_id(t.hdr) != own_id(p)) continue;
    for (int j = 0; j < want.size() && !matched; j++) begin
      if (after_mmio_no_tag(t.hdr) == after_mmio_no_tag(want[j].hdr) && t.data == want[j].data) begin
        matched = 1;
        if (write_at[j] >= 0) begin
          cal_scoreboard_pkg::fail($sformatf("%s: MMIO write %0d left port %0d twice, at cycles %0d and %0d", what, j,
                                             p, link_tx_rec[p][write_at[j]].cycle, t.cycle));
        end else begin
          write_at[j] = i;
        end
      end
    end
    if (!matched && after_mmio_is_later(t)) begin
      matched = 1;
      later_count++;
      if (later_at < 0) later_at = i;
    end
    if (!matched) begin
      cal_scoreboard_pkg::fail($sformatf("%s: unexpected request at port %0d, cycle %0d, hdr %h", what, p, t.cycle,
                                         t.hdr));
    end
  end
  if (later_count != 1) begin
    cal_scoreboard_pkg::fail($sformatf("%s: the %s left port %0d %0d times, expected once", what,
                                       after_mmio_kind_name(after_mmio_kind), p, later_count));
  end
  foreach (write_at[j]) begin
    if (write_at[j] < 0) cal_scoreboard_pkg::fail($sformatf("%s: MMIO write %0d never left port %0d", what, j, p));
  end
  for (int j = 1; j < write_at.size(); j++) begin
    if (write_at[j] >= 0 && write_at[j - 1] >= 0 && write_at[j] < write_at[j - 1]) begin
      cal_scoreboard_pkg::fail($sformatf("%s: MMIO write %0d left port %0d before write %0d", what, j, p, j - 1));
    end
  end
  if (later_at < 0) return;

  if (after_mmio_later_first) begin
    // Posted writes pass a request that waits for non-posted credits
    foreach (write_at[j]) begin
      if (write_at[j] < 0) continue;
      if (link_tx_rec[p][write_at[j]].cycle >= released) begin
        cal_scoreboard_pkg::fail($sformatf({"%s: MMIO write %0d left port %0d at cycle %0d, after the ",
                                            "non-posted credits returned at %0d, while the %s waited for them"},
                                           what, j, p, link_tx_rec[p][write_at[j]].cycle, released,
                                           after_mmio_kind_name(after_mmio_kind)));
      end else begin
        after_mmio_passed_writes++;
      end
    end
    if (link_tx_rec[p][later_at].cycle < released) begin
      cal_scoreboard_pkg::fail($sformatf("%s: the %s left port %0d at cycle %0d, before the credits returned at %0d",
                                         what, after_mmio_kind_name(after_mmio_kind), p,
                                         link_tx_rec[p][later_at].cycle, released));
    end
    return;
  end

  // A request accepted after a write never leaves before it. A request accepted in the cycle of the
  // write's AW or last W, or before it, may leave in either order.
  foreach (write_at[j]) begin
    longint unsigned accepted = after_mmio_write_accepted(8'(j));
    if (write_at[j] < 0) continue;
    if (accepted == 0 || later_accepted == 0 || accepted >= later_accepted) begin
      after_mmio_free_pairs++;
      if (later_at < write_at[j]) begin
        after_mmio_free_passed++;
        $display("%s", $sformatf({"%s: the %s accepted at %0d left at %0d ahead of MMIO write %0d ",
                                  "(AW at %0d, last W at %0d), which the acceptance order leaves free"},
                                 what, after_mmio_kind_name(after_mmio_kind), later_accepted,
                                 link_tx_rec[p][later_at].cycle, j,
                                 after_mmio_aw_at.exists(8'(j)) ? after_mmio_aw_at[8'(j)] : 0, accepted));
      end
      continue;
    end
    after_mmio_strict_pairs++;
    if (later_at < write_at[j]) begin
      cal_scoreboard_pkg::fail($sformatf({"%s: the %s accepted at cycle %0d left port %0d at cycle %0d (hdr %h), ",
                                          "before MMIO write %0d accepted at %0d, which left at %0d; ",
                                          "posted credits returned at %0d"},
                                         what, after_mmio_kind_name(after_mmio_kind), later_accepted, p,
                                         link_tx_rec[p][later_at].cycle, link_tx_rec[p][later_at].hdr, j, accepted,
                                         link_tx_rec[p][write_at[j]].cycle, released));
    end
  end
endfunction

// B or R of every request of the round, exactly once and with the expected answer
function automatic void after_mmio_check_answers(string what, bit read_first);
  int unsigned p = after_mmio_port;
  for (int i = 0; i < after_mmio_writes; i++) begin
    int count = 0;
    foreach (u_cpu.rec_b_id[k]) begin
      if (u_cpu.rec_b_id[k] != 8'(i)) continue;
      count++;
      if (u_cpu.rec_b_resp[k] != AxiRespOkay) begin
        cal_scoreboard_pkg::fail($sformatf("%s: MMIO write %0d BRESP %0d", what, i, u_cpu.rec_b_resp[k]));
      end
    end
    if (count != 1) cal_scoreboard_pkg::fail($sformatf("%s: MMIO write %0d has %0d B responses", what, i, count));
  end
  if (after_mmio_kind == AfterMmioCfgWrite) begin
    int count = 0;
    foreach (u_cpu.rec_b_id[k]) begin
      if (u_cpu.rec_b_id[k] != AfterMmioLaterId) continue;
      count++;
      if (u_cpu.rec_b_resp[k] != AxiRespOkay) begin
        cal_scoreboard_pkg::fail($sformatf("%s: configuration write BRESP %0d", what, u_cpu.rec_b_resp[k]));
      end
    end
    if (count != 1) cal_scoreboard_pkg::fail($sformatf("%s: configuration write has %0d B responses", what, count));
  end else begin
    axi_r_t r[$];
    longint unsigned c[$];
    bit [255:0] want = '0;
    bit [255:0] mask = '0;
    if (after_mmio_kind == AfterMmioCfgRead) begin
      want[32 * after_mmio_later_addr[4:2] +: 32] = dev_cfg_dword(p, after_mmio_target, after_mmio_later_addr[11:0]);
      mask[32 * after_mmio_later_addr[4:2] +: 32] = '1;
    end else if (read_first) begin
      // The read left ahead of the write to its address, as the order allows, so it sees the old image
      want = after_mmio_read_old;
      mask = '1;
    end else begin
      want = after_mmio_data[after_mmio_writes - 1];
      mask = '1;
    end
    cpu_r_beats(AfterMmioLaterId, r, c);
    if (r.size() != 1) begin
      cal_scoreboard_pkg::fail($sformatf("%s: the %s has %0d R beats, expected 1", what,
                                         after_mmio_kind_name(after_mmio_kind), r.size()));
    end else if (r[0].resp != AxiRespOkay || !r[0].last || (r[0].data & mask) != (want & mask)) begin
      cal_scoreboard_pkg::fail($sformatf("%s: the %s resp %0d last %0d data %h, expected OKAY and %h under %h", what,
                                         after_mmio_kind_name(after_mmio_kind), r[0].resp, r[0].last, r[0].data,
                                         want, mask));
    end
  end
endfunction

// The other port's write and read leave within 1 us of their handshakes and are answered. The
// write's W waits for the round's port only once the posted write buffer is full.
function automatic void after_mmio_check_other(string what, int unsigned start, longint unsigned released);
  int unsigned q = after_mmio_other_port;
  cal_tlp want = after_mmio_expected_write(q, after_mmio_other_addr, after_mmio_other_data);
  tlp_hdr_t want_read = ref_cfg_hdr(0, 0, after_mmio_other_target, 12'h008, own_id(q), 8'h0, 4'hF);
  longint unsigned write_accepted = after_mmio_write_accepted(AfterMmioOtherWriteId);
  longint unsigned read_accepted = after_mmio_ar_at.exists(AfterMmioOtherReadId)
                                   ? after_mmio_ar_at[AfterMmioOtherReadId] : 0;
  int writes_seen = 0;
  int reads_seen = 0;
  longint unsigned write_left = 0;
  longint unsigned read_left = 0;
  axi_r_t r[$];
  longint unsigned c[$];
  int b = cpu_b_index(AfterMmioOtherWriteId);
  bit [255:0] want_data = '0;
  longint unsigned write_wlast = after_mmio_write_wlast(AfterMmioOtherWriteId);
  bit buffer_full = !after_mmio_later_first &&
      (after_mmio_writes >= AfterMmioEgressPosted + AfterMmioBufferTlps);

  if (write_wlast == 0) begin
    cal_scoreboard_pkg::fail($sformatf("%s: no last W seen for the MMIO write to port %0d", what, q));
  end else if (buffer_full && write_wlast <= released) begin
    cal_scoreboard_pkg::fail($sformatf({"%s: the MMIO write to port %0d had its last W at %0d, before the ",
                                        "posted credits returned at %0d, while the posted write buffer was full"},
                                       what, q, write_wlast, released));
  end else if (!buffer_full && write_wlast >= released) begin
    cal_scoreboard_pkg::fail($sformatf({"%s: the last W of the MMIO write to port %0d waited until %0d, after ",
                                        "the posted credits returned at %0d, with %0d writes to port %0d"},
                                       what, q, write_wlast, released, after_mmio_writes, after_mmio_port));
  end

  for (int i = start; i < link_tx_rec[q].size(); i++) begin
    cal_tlp t = link_tx_rec[q][i];
    if (ref_class(t.hdr) == ClassCpl || ref_requester_id(t.hdr) != own_id(q)) continue;
    if (after_mmio_no_tag(t.hdr) == after_mmio_no_tag(want.hdr) && t.data == want.data) begin
      writes_seen++;
      write_left = t.cycle;
      if (write_accepted != 0 && t.cycle > write_accepted + after_mmio_other_worst) begin
        after_mmio_other_worst = t.cycle - write_accepted;
      end
      if (write_accepted == 0 || t.cycle > write_accepted + AfterMmioOtherLimit) begin
        cal_scoreboard_pkg::fail($sformatf("%s: MMIO write to port %0d accepted at %0d left at %0d, limit %0d cycles",
                                           what, q, write_accepted, t.cycle, AfterMmioOtherLimit));
      end
    end else if (after_mmio_no_tag(t.hdr) == want_read) begin
      reads_seen++;
      read_left = t.cycle;
      if (read_accepted != 0 && t.cycle > read_accepted + after_mmio_other_worst) begin
        after_mmio_other_worst = t.cycle - read_accepted;
      end
      if (read_accepted == 0 || t.cycle > read_accepted + AfterMmioOtherLimit) begin
        cal_scoreboard_pkg::fail($sformatf({"%s: configuration read to port %0d accepted at %0d left at %0d, ",
                                            "limit %0d cycles"},
                                           what, q, read_accepted, t.cycle, AfterMmioOtherLimit));
      end
    end else begin
      cal_scoreboard_pkg::fail($sformatf("%s: unexpected request at port %0d, cycle %0d, hdr %h", what, q, t.cycle,
                                         t.hdr));
    end
  end
  if (cal_scoreboard_pkg::verbose) begin
    $display("%s: other port %0d, write accepted at %0d, read accepted at %0d, worst start so far %0d cycles", what,
             q, write_accepted, read_accepted, after_mmio_other_worst);
  end
  if (writes_seen != 1 || reads_seen != 1) begin
    cal_scoreboard_pkg::fail($sformatf({"%s: port %0d sent the MMIO write %0d times and the configuration ",
                                        "read %0d times"},
                                       what, q, writes_seen, reads_seen));
  end
  if (write_accepted != 0 && read_accepted > write_accepted && read_left != 0 && write_left > read_left) begin
    cal_scoreboard_pkg::fail($sformatf({"%s: the configuration read accepted at %0d left port %0d at %0d, before ",
                                        "the MMIO write accepted at %0d, which left at %0d"},
                                       what, read_accepted, q, read_left, write_accepted, write_left));
  end
  if (b < 0 || u_cpu.rec_b_resp[b] != AxiRespOkay) begin
    cal_scoreboard_pkg::fail($sformatf("%s: MMIO write to port %0d has no OKAY B", what, q));
  end
  want_data[32 * 2 +: 32] = dev_cfg_dword(q, after_mmio_other_target, 12'h008);
  cpu_r_beats(AfterMmioOtherReadId, r, c);
  if (r.size() != 1 || r[0].resp != AxiRespOkay || r[0].data[32 * 2 +: 32] != want_data[32 * 2 +: 32]) begin
    cal_scoreboard_pkg::fail($sformatf("%s: configuration read to port %0d has %0d R beats, first resp %0d data %h",
                                       what, q, r.size(), r.size() != 0 ? r[0].resp : 0,
                                       r.size() != 0 ? r[0].data : '0));
  end
endfunction

// ROUND
task automatic after_mmio_round(int unsigned round, after_mmio_kind_e kind, int unsigned p, int unsigned writes,
                                int unsigned gap, bit later_first);
  string what = $sformatf("np_after_mmio round %0d", round);
  tlp_class_e held = later_first ? ClassNonPosted : ClassPosted;
  int unsigned q = (p + 1) % NumPorts;
  int unsigned start_p = link_tx_rec[p].size();
  int unsigned start_q = link_tx_rec[q].size();
  int unsigned waited;
  longint unsigned released;
  bit [7:0] b_ids[$];
  bit [7:0] r_ids[$];
  bit done;
  int later_at;
  int last_write_at;

  after_mmio_kind = kind;
  after_mmio_port = p;
  after_mmio_other_port = q;
  after_mmio_writes = writes;
  after_mmio_gap = gap;
  after_mmio_later_first = later_first;
  after_mmio_addr.delete();
  after_mmio_data.delete();
  for (int i = 0; i < writes; i++) begin
    after_mmio_addr.push_back(48'(peer_base(p)) + 48'h2_0000 + 48'(32'h1000 * round + 32 * i));
    after_mmio_data.push_back(order_random_beat());
  end
  after_mmio_target = {port_sec_bus(p), 5'd0, 3'd0};
  after_mmio_cfg_data = $urandom;
  after_mmio_later_addr = (kind == AfterMmioMemRead) ? after_mmio_addr[writes - 1]
                        : ecam_addr(port_sec_bus(p), 5'd0, 3'd0, 12'(12'h100 + 4 * (round % 64)));
  for (int k = 0; k < 32; k++) after_mmio_read_old[8 * k +: 8] = dev_byte(p, 64'(after_mmio_later_addr) + 64'(k));
  after_mmio_other_addr = 48'(peer_base(q)) + 48'h8_0000 + 48'(32'h1000 * round);
  after_mmio_other_data = order_random_beat();
  after_mmio_other_target = {port_sec_bus(q), 5'd0, 3'd0};
  u_cpu.rec_clear();
  after_mmio_clear_handshakes();

  // The class is withheld while the port is idle, as the link model requires
  link_fc_withhold[p][held] = 1;
  wait_cycles(4);
  after_mmio_issued = 0;
  after_mmio_other_done = 0;
  fork
    after_mmio_issue();
  join_none
  waited = 0;
  while (!after_mmio_issued && waited < AfterMmioIssueLimit) begin
    @(posedge clk);
    waited++;
  end
  if (!after_mmio_issued) begin
    $display("%s: requests still waiting for AW or AR %0d cycles after the hold began", what, waited);
  end
  wait_cycles(AfterMmioHold);
  released = cal_scoreboard_pkg::now;
  link_fc_withhold[p][held] = 0;

  waited = 0;
  while (!after_mmio_other_done && waited < AfterMmioAnswerLimit) begin
    @(posedge clk);
    waited++;
  end
  if (!after_mmio_other_done) cal_scoreboard_pkg::fail($sformatf("%s: requests not all issued", what));
  for (int i = 0; i < writes; i++) b_ids.push_back(8'(i));
  b_ids.push_back(AfterMmioOtherWriteId);
  r_ids.push_back(AfterMmioOtherReadId);
  if (kind == AfterMmioCfgWrite) b_ids.push_back(AfterMmioLaterId);
  else r_ids.push_back(AfterMmioLaterId);
  wait_cpu_b(b_ids, AfterMmioAnswerLimit, done);
  if (!done) cal_scoreboard_pkg::fail($sformatf("%s: B responses missing", what));
  wait_cpu_r(r_ids, AfterMmioAnswerLimit, done);
  if (!done) cal_scoreboard_pkg::fail($sformatf("%s: R responses missing", what));
  // Late duplicates would show here
  wait_cycles(100);

  later_at = -1;
  last_write_at = -1;
  begin
    cal_tlp last_write = after_mmio_expected_write(p, after_mmio_addr[writes - 1], after_mmio_data[writes - 1]);
    for (int i = start_p; i < link_tx_rec[p].size(); i++) begin
      cal_tlp t = link_tx_rec[p][i];
      if (later_at < 0 && after_mmio_is_later(t)) later_at = i;
      if (last_write_at < 0 && ref_requester_id(t.hdr) == own_id(p)
          && after_mmio_no_tag(t.hdr) == after_mmio_no_tag(last_write.hdr) && t.data == last_write.data) begin
        last_write_at = i;
      end
    end
  end
  $display("%s: port %0d, %s %s %0d MMIO writes, gap %0d: accepted at %0d, left at %0d, credits returned at %0d",
           what, p, after_mmio_kind_name(kind), later_first ? "before" : "after", writes, gap,
           after_mmio_later_accepted(), later_at >= 0 ? link_tx_rec[p][later_at].cycle : 0, released);
  after_mmio_check_link(what, start_p, released);
  after_mmio_check_answers(what, later_at >= 0 && last_write_at >= 0 && later_at < last_write_at);
  after_mmio_check_other(what, start_q, released);
endtask

// TEST
task automatic test_cpu_np_after_mmio();
  int unsigned writes[] = '{1, 1, 1, 2, 2, 4, 8, 16, 17, 17, 18, 20, 24};
  int unsigned gaps[] = '{0, 1, 3, 0, 2, 1, 0, 0, 0, 3, 0, 1, 0};
  int unsigned first_writes[] = '{1, 4, 16};
  int unsigned first_gaps[] = '{0, 2, 0};
  int unsigned round = 0;
  cpu_setup();
  dev_start();
  mix_cfg_write_device();
  after_mmio_monitor_on = 1;
  after_mmio_strict_pairs = 0;
  after_mmio_free_pairs = 0;
  after_mmio_free_passed = 0;
  after_mmio_passed_writes = 0;
  after_mmio_other_worst = 0;

  // Requests behind writes that wait for posted credits
  for (int k = 0; k < 3; k++) begin
    foreach (writes[i]) begin
      int unsigned p = (round % 2 == 0) ? NumPorts - 1 : 0;
      after_mmio_round(round, after_mmio_kind_e'(k), p, writes[i], gaps[i], 0);
      round++;
    end
  end

  // Writes behind a configuration request that waits for non-posted credits
  for (int k = 0; k < 2; k++) begin
    foreach (first_writes[i]) begin
      int unsigned p = (round % 2 == 0) ? NumPorts - 1 : 0;
      after_mmio_round(round, after_mmio_kind_e'(k), p, first_writes[i], first_gaps[i], 1);
      round++;
    end
  end

  $display("%s", $sformatf({"np_after_mmio: %0d rounds, %0d write and request pairs in acceptance order, ",
                            "%0d pairs with the order free (%0d of them passed), %0d writes passed a waiting request"},
                           round, after_mmio_strict_pairs, after_mmio_free_pairs, after_mmio_free_passed,
                           after_mmio_passed_writes));
  $display("np_after_mmio: the other port's requests started at most %0d cycles after their handshakes",
           after_mmio_other_worst);
  wait_idle(20000);
  check_credits_returned();
  check_error_log();
endtask
