// Every port reports an error in the same cycle, and an MSI is stamped in that cycle
// too; every event comes back from the log with its exact timestamp and none is lost
//
// Rounds are spaced wider than the time the log takes to write a waiting source's
// entry, so a source never raises an event while its last one waits. The errors are
// ones the receive checks find at the last beat, and the status is cleared after four
// rounds so that every error sets its status bit afresh. Seven rounds make at most
// 63 entries, which the RAM holds with the head.
localparam int unsigned EventRounds = 7;

typedef struct {
  event_type_e     kind;
  int unsigned     port;
  bit [15:0]       detail;
  longint unsigned stamp;      // testbench cycle the entry is stamped in
  bit              found;
} cal_event_exp_t;

function automatic cal_tlp event_error_tlp(int unsigned p, int unsigned round, output err_type_e err);
  cal_tlp t;
  case (round % 4)
    0: begin
      t = new();
      t.hdr = ref_msg_hdr(3'b000, MsgErrCor, port_rid(p), 8'h0);
      err = ErrMsgCor;
    end
    1: begin
      t = new();
      t.hdr = ref_msg_hdr(3'b000, MsgErrNonFatal, port_rid(p), 8'h0);
      err = ErrMsgNonFatal;
    end
    2: begin
      t = make_write(p, HostBase + 64'(32'h1000 * p + 32'h40 * round), 4);
      t.hdr[0][14] = 1'b1;
      err = ErrPoisoned;
    end
    default: begin
      t = make_write(p, HostBase + 64'(32'h1000 * p + 32'h40 * round), 4, 0, 16'hF000);
      err = ErrSrcValid;
    end
  endcase
  return t;
endfunction

task automatic test_event_burst();
  int unsigned spacing = 2 * NumPorts + 1 + 16;
  cal_event_exp_t expected[$];
  longint unsigned msi_latency;
  longint unsigned round_cycle;
  bit [31:0] status;
  bit [31:0] lost;
  int unsigned matched = 0;
  int unsigned msi_first;
  bit valid;
  cal_event_rec_t ev;

  reset_block();
  configure();
  wait_links_ready();
  u_apb.apb_write(RegEventCtrl, 32'h1);
  for (int p = 0; p < NumPorts; p++) link_rate_model[p] = 0;

  // MSI path delay and the counter's offset, from one MSI alone
  begin
    cal_tlp m = make_msi(0, 0);
    longint unsigned arrival = cycle + 4;
    msi_first = dbl_offer_cycle.size();
    place_tlp(0, m, arrival);
    wait_cycles(200);
    if (dbl_offer_cycle.size() != msi_first + 1) begin
      cal_scoreboard_pkg::fail("calibration MSI: no doorbell AW");
      return;
    end
    msi_latency = dbl_offer_cycle[msi_first] - arrival;
    event_pop(ev, valid);
    if (!valid || ev.kind != EventMsi) begin
      cal_scoreboard_pkg::fail($sformatf("calibration MSI: event valid %0d kind %0d", valid, ev.kind));
      return;
    end
    if (ev.cycles != ref_counter(ref_msi_event_cycle(dbl_offer_cycle[msi_first]), reset_cycle)) begin
      cal_scoreboard_pkg::fail($sformatf("calibration MSI: stamped %0d cycles, expected %0d", ev.cycles,
                                         ref_counter(ref_msi_event_cycle(dbl_offer_cycle[msi_first]), reset_cycle)));
    end
    if (ev.ns != ref_ns(ev.cycles)) begin
      cal_scoreboard_pkg::fail($sformatf("calibration MSI: %0d cycles stamped %0d ns, expected %0d", ev.cycles,
                                         ev.ns, ref_ns(ev.cycles)));
    end
    $display("event_burst: MSI AW offered %0d cycles after its last beat, stamped %0d cycles", msi_latency,
             ev.cycles);
  end

  // Rounds: an error from every port in one cycle, with one MSI stamped in that cycle
  msi_first = dbl_offer_cycle.size();
  round_cycle = cycle + 4 + msi_latency;
  for (int r = 0; r < EventRounds; r++) begin
    int unsigned msi_port = r % NumPorts;
    longint unsigned error_beat = round_cycle;
    longint unsigned msi_beat = error_beat + RefRxReportDelay + RefStatusDelay - msi_latency;
    cal_tlp m = make_msi(msi_port, r + 1);
    cal_tlp errs[MaxPorts];

    if (r == 4) begin
      for (int p = 0; p < NumPorts; p++) u_apb.apb_write(err_reg(p, 32'h00), 32'hFFFF_FFFF);
      round_cycle = cycle + 8 + msi_latency;
      error_beat = round_cycle;
      msi_beat = error_beat + RefRxReportDelay + RefStatusDelay - msi_latency;
    end

    // The MSI goes first on its port when its path is longer than the error's
    if (msi_beat >= error_beat) begin
      cal_scoreboard_pkg::fail("MSI path shorter than the error path: rounds cannot put both in one cycle");
      return;
    end
    place_tlp(msi_port, m, msi_beat);
    for (int p = 0; p < NumPorts; p++) begin
      err_type_e err;
      errs[p] = event_error_tlp(p, r, err);
      expected.push_back('{EventError, p, 16'(err), ref_error_event_cycle(error_beat), 0});
    end
    while (cycle + 2 < error_beat) @(negedge clk);
    if (cycle + 2 != error_beat) cal_scoreboard_pkg::fail($sformatf("round %0d: error TLPs placed late", r));
    for (int p = 0; p < NumPorts; p++) send(p, errs[p]);
    expected.push_back('{EventMsi, msi_port, 16'h0, 0, 0});
    round_cycle = error_beat + spacing;
    while (cycle < round_cycle - msi_latency - 8) @(posedge clk);
  end
  wait_cycles(300);

  // Stamps of the MSIs, in doorbell order
  begin
    int unsigned k = msi_first;
    foreach (expected[i]) begin
      if (expected[i].kind != EventMsi) continue;
      if (k < dbl_offer_cycle.size()) expected[i].stamp = ref_msi_event_cycle(dbl_offer_cycle[k]);
      else cal_scoreboard_pkg::fail($sformatf("MSI of port %0d: no doorbell AW", expected[i].port));
      k++;
    end
  end

  // Nothing lost, then every entry matched by kind, port and detail
  u_apb.apb_read(RegEventStatus, status);
  u_apb.apb_read(RegEventLost, lost);
  if (status[16] || lost[15:0] != 0) begin
    cal_scoreboard_pkg::fail($sformatf("event log lost events: EVENT_STATUS 0x%08h, EVENT_LOST %0d", status,
                                       lost[15:0]));
  end
  for (int n = 0; n < expected.size() + 4; n++) begin
    bit hit = 0;
    event_pop(ev, valid);
    if (!valid) break;
    if (ev.ns != ref_ns(ev.cycles)) begin
      cal_scoreboard_pkg::fail($sformatf("event %0d: %0d cycles stamped %0d ns, expected %0d", n, ev.cycles, ev.ns,
                                         ref_ns(ev.cycles)));
    end
    foreach (expected[i]) begin
      if (expected[i].found || expected[i].kind != ev.kind || expected[i].port != ev.port) continue;
      if (ev.kind == EventError && expected[i].detail != ev.detail) continue;
      // Entries of one source keep their order, so the first unmatched one is this entry
      expected[i].found = 1;
      hit = 1;
      matched++;
      if (ev.cycles != ref_counter(expected[i].stamp, reset_cycle)) begin
        cal_scoreboard_pkg::fail($sformatf("event kind %0d port %0d detail %0d: stamped %0d cycles, expected %0d",
                                           ev.kind, ev.port, ev.detail, ev.cycles,
                                           ref_counter(expected[i].stamp, reset_cycle)));
      end
      break;
    end
    if (!hit) begin
      cal_scoreboard_pkg::fail($sformatf("event kind %0d port %0d detail %0d at %0d cycles not expected", ev.kind,
                                         ev.port, ev.detail, ev.cycles));
    end
  end
  foreach (expected[i]) begin
    if (!expected[i].found) begin
      cal_scoreboard_pkg::fail($sformatf("event kind %0d port %0d detail %0d missing from the log",
                                         expected[i].kind, expected[i].port, expected[i].detail));
    end
  end
  $display("event_burst: %0d events expected, %0d read back with their stamps", expected.size(), matched);

  // Each error type twice per port; the log holds the first error after the clear
  for (int p = 0; p < NumPorts; p++) begin
    err_type_e want[$];
    for (int r = 0; r < EventRounds; r++) begin
      err_type_e err;
      void'(event_error_tlp(p, r, err));
      want.push_back(err);
    end
    check_err_counts(p, want, "event burst");
    clear_err(p);
  end
  cal_scoreboard_pkg::exp_err.delete();
  cal_scoreboard_pkg::exp_err_type.delete();
  wait_idle(10000);
  check_credits_returned();
endtask
