// A completion that meets its timeout's expiry: the cycle before, the same cycle and
// the cycles after, inside a sweep of nine arrival cycles
//
// The expiry is inside the block, so the test calibrates it. A read to the silent
// device gives the SLVERR cycle, a read answered early gives the cycles from a
// completion's last beat to its R beat, and the arrival that would put R in the
// SLVERR's cycle is taken as the latest cycle the expiry can be in. The expiry cycle
// is the cycle after a tick, so it is taken as the last such cycle at or before that
// estimate, which assumes that the SLVERR follows the expiry by less than a tick.
// A completion that arrives by the expiry cycle must complete its read. One that
// arrives later may complete it or be unexpected, but the answers must stay data up
// to one arrival cycle and SLVERR after it. Every read of the sweep leaves at the same
// tick phase as the calibration read.
localparam int unsigned SameCycleSweep = 9;

task automatic test_cpl_timeout_same_cycle();
  int unsigned p = NumPorts - 1;
  int unsigned ticks = 200;
  int unsigned half = SameCycleSweep / 2;
  bit [7:0] ids[$];
  bit [47:0] addrs[$];
  int req_index[$];
  longint unsigned sent[$];
  longint unsigned r_latency;
  longint unsigned expiry_offset;
  longint unsigned start;
  bit done;
  bit to;
  longint unsigned acc;
  int index;
  axi_r_t r[$];
  longint unsigned c[$];
  int unsigned slverr_count = 0;
  int boundary = -int'(SameCycleSweep);  // below every shift until a read gets data
  bit monotone = 1;

  cpu_setup();
  own_req_clear();
  dev_start();
  dev_silent[p] = 1;
  link_rate_model[p] = 0;
  u_apb.apb_write(RegCplTimeout, ticks);

  // Completion to R, for a read answered 20 cycles after it left
  begin
    bit [47:0] addr = 48'(peer_base(p)) + 48'h20;
    cal_tlp cpl;
    longint unsigned arrival;
    u_cpu.cpu_ar(8'h01, addr, 1, 3'd5, acc, to);
    wait_own_req(p, 64'(addr), 2000, index);
    if (index < 0) begin
      cal_scoreboard_pkg::fail("latency read: no request at the port");
      return;
    end
    cpl = own_cpl(p, own_req_hdr[p][index], CplSc);
    arrival = own_req_cycle[p][index] + 20;
    place_tlp(p, cpl, arrival);
    ids.push_back(8'h01);
    wait_cpu_r(ids, 2000, done);
    cpu_r_beats(8'h01, r, c);
    if (!done || r.size() != 1 || r[0].resp != AxiRespOkay || cpl.cycle != arrival) begin
      cal_scoreboard_pkg::fail($sformatf("latency read: %0d R beats, completion at %0d for %0d", r.size(), cpl.cycle,
                                         arrival));
      return;
    end
    r_latency = c[0] - arrival;
    ids.delete();
  end

  // Calibration read, then the sweep reads at whole ticks after it
  wait_cycles(10);
  start = cycle;
  for (int k = 0; k <= SameCycleSweep; k++) begin
    bit [7:0] id = 8'(8'h10 + k);
    bit [47:0] addr = 48'(peer_base(p)) + 48'(32'h100 * (k + 1));
    while (cycle < start + ((k == 0) ? 0 : TickCycles * (k + 2))) @(posedge clk);
    u_cpu.cpu_ar(id, addr, 1, 3'd5, acc, to);
    if (to) cal_scoreboard_pkg::fail($sformatf("sweep: AR of ID %0d not accepted", id));
    ids.push_back(id);
    addrs.push_back(addr);
  end
  foreach (addrs[k]) begin
    wait_own_req(p, 64'(addrs[k]), 2000, index);
    req_index.push_back(index);
    sent.push_back(index < 0 ? 0 : own_req_cycle[p][index]);
    if (index < 0) begin
      cal_scoreboard_pkg::fail($sformatf("sweep: read %0d never left the port", k));
      return;
    end
    if ((sent[k] - sent[0]) % TickCycles != 0) begin
      cal_scoreboard_pkg::fail($sformatf("sweep: read %0d left %0d cycles after the calibration read, not whole ticks",
                                         k, sent[k] - sent[0]));
    end
  end

  // Expiry of the calibration read
  begin
    bit [7:0] cal_id[$];
    cal_id.push_back(ids[0]);
    wait_cpu_r(cal_id, ticks * TickCycles + 4 * MicroCycles, done);
  end
  cpu_r_beats(ids[0], r, c);
  if (!done || r.size() != 1) begin
    cal_scoreboard_pkg::fail("calibration read: no answer");
    return;
  end
  check_r_error(ids[0], 1, "calibration read");
  expiry_offset = c[0] - sent[0] - r_latency;
  $display("cpl_timeout_same_cycle: SLVERR %0d cycles after the MemRd, completion to R %0d cycles, expiry taken at arrival +%0d",
           c[0] - sent[0], r_latency, expiry_offset);

  // One completion per sweep read, from four cycles early to four late
  for (int k = 1; k <= SameCycleSweep; k++) begin
    cal_tlp cpl = own_cpl(p, own_req_hdr[p][req_index[k]], CplSc);
    place_tlp(p, cpl, longint'(sent[k] + expiry_offset) + longint'(k) - 1 - longint'(half));
  end
  wait_cycles(2 * MicroCycles);

  // Exactly one answer each, data up to a boundary and SLVERR after it
  for (int k = 1; k <= SameCycleSweep; k++) begin
    int shift = k - 1 - int'(half);
    bit slverr;
    cpu_r_beats(ids[k], r, c);
    if (r.size() != 1) begin
      cal_scoreboard_pkg::fail($sformatf("sweep shift %0d: %0d R beats, expected 1", shift, r.size()));
      monotone = 0;
      continue;
    end
    slverr = r[0].resp != AxiRespOkay;
    if (slverr) begin
      slverr_count++;
      check_r_error(ids[k], 1, $sformatf("sweep shift %0d", shift));
    end else begin
      bit [255:0] want;
      bit [47:0] line = {addrs[k][47:5], 5'b0};
      for (int b = 0; b < 32; b++) want[8 * b +: 8] = dev_byte(p, 64'(line) + 64'(b));
      if (r[0].data != want) begin
        cal_scoreboard_pkg::fail($sformatf("sweep shift %0d: data %h, expected %h", shift, r[0].data, want));
      end
      if (slverr_count != 0) monotone = 0;
      boundary = shift;
    end
    $display("cpl_timeout_same_cycle: completion at expiry %s%0d: %s", shift < 0 ? "" : "+", shift,
             slverr ? "SLVERR" : "data");
  end
  if (!monotone) cal_scoreboard_pkg::fail("sweep: answers are not data up to one arrival cycle and SLVERR after it");
  begin
    longint unsigned estimate = sent[0] + expiry_offset;
    longint unsigned zero = reset_cycle + RefCounterStart;
    int expiry_shift;
    // Last cycle after a tick at or before the estimate, as a shift of the sweep
    expiry_shift = -int'((estimate - zero + TickCycles - 1) % TickCycles);
    $display("cpl_timeout_same_cycle: expiry cycle taken at shift %0d, last completion with data at shift %0d",
             expiry_shift, boundary);
    if (boundary < expiry_shift) begin
      cal_scoreboard_pkg::fail($sformatf("sweep: last completion with data at shift %0d, before the expiry cycle at shift %0d",
                                         boundary, expiry_shift));
    end
  end

  // Every SLVERR is a logged timeout whose late completion is unexpected
  begin
    int unsigned count;
    read_err_count(p, ErrCplTimeout, count);
    if (count != 1 + slverr_count) begin
      cal_scoreboard_pkg::fail($sformatf("timeouts counted %0d, expected %0d", count, 1 + slverr_count));
    end
    read_err_count(p, ErrUnexpCpl, count);
    if (count != slverr_count) begin
      cal_scoreboard_pkg::fail($sformatf("unexpected completions counted %0d, expected %0d", count, slverr_count));
    end
    check_err_log_entry(p, ErrCplTimeout, own_req_hdr[p][req_index[0]], "calibration read");
    clear_err(p);
  end
  wait_idle(20000);
  check_credits_returned();
endtask
