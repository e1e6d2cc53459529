// A completion that meets its timeout's expiry: the cycles before, the same cycle
// and the cycles after each tick that may be the expiry
//
// The expiry tick is the first or the second tick more than the programmed time
// after the MemRd's first beat, and the expiry cycle is the cycle after it. A
// completion received in or before the cycle after the first of these ticks is in
// time whichever tick the block uses, so it must complete its read. One received
// later may complete the read or be unexpected, and the test takes either. Every
// sweep read leaves at the same tick phase as the calibration read, whose SLVERR
// gives the answer bound of a read that gets no completion.
localparam int unsigned SameCycleHalf = 3;                          // shifts -3 to +3 around each tick
localparam int unsigned SameCycleSweep = 2 * (2 * SameCycleHalf + 1);

// First tick strictly after cycle c
function automatic longint unsigned same_cycle_tick_after(longint unsigned c);
  longint unsigned zero = reset_cycle + RefCounterStart;
  return zero + ((c - zero) / TickCycles + 1) * TickCycles;
endfunction

task automatic test_cpl_timeout_same_cycle();
  int unsigned p = NumPorts - 1;
  int unsigned ticks = 200;
  longint unsigned limit = longint'(ticks) * TickCycles;
  bit [7:0] ids[$];
  bit [47:0] addrs[$];
  int req_index[$];
  longint unsigned sent[$];
  longint unsigned arrival[$];
  int shift_of[$];
  int unsigned tick_of[$];
  longint unsigned r_latency;
  longint unsigned start;
  bit done;
  bit to;
  longint unsigned acc;
  int index;
  axi_r_t r[$];
  longint unsigned c[$];
  int unsigned slverr_count = 0;
  int unsigned data_count = 0;
  int unsigned must_count = 0;
  int last_data[2] = '{-int'(SameCycleHalf) - 1, -int'(SameCycleHalf) - 1};
  int first_slverr[2] = '{int'(SameCycleHalf) + 1, int'(SameCycleHalf) + 1};
  cal_tlp sweep_cpl[$];
  string problems[$];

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
    longint unsigned at;
    u_cpu.cpu_ar(8'h01, addr, 1, 3'd5, acc, to);
    wait_own_req(p, 64'(addr), 2000, index);
    if (index < 0) begin
      cal_scoreboard_pkg::fail("latency read: no request at the port");
      return;
    end
    cpl = own_cpl(p, own_req_hdr[p][index], CplSc);
    at = own_req_cycle[p][index] + 20;
    place_tlp(p, cpl, at);
    ids.push_back(8'h01);
    wait_cpu_r(ids, 2000, done);
    cpu_r_beats(8'h01, r, c);
    if (!done || r.size() != 1 || r[0].resp != AxiRespOkay || cpl.cycle != at) begin
      cal_scoreboard_pkg::fail($sformatf("latency read: %0d R beats, completion at %0d for %0d", r.size(), cpl.cycle,
                                         at));
      return;
    end
    r_latency = c[0] - at;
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

  // One completion per sweep read. Reads 1 to 7 aim at the cycle after the first
  // possible expiry tick, reads 8 to 14 at the cycle after the second.
  arrival.push_back(0);
  shift_of.push_back(0);
  tick_of.push_back(0);
  for (int k = 1; k <= SameCycleSweep; k++) begin
    int unsigned tick = (k - 1) / (2 * SameCycleHalf + 1);
    int shift = (k - 1) % (2 * SameCycleHalf + 1) - int'(SameCycleHalf);
    longint unsigned expiry_cycle = same_cycle_tick_after(sent[k] + limit) + tick * TickCycles + 1;
    tick_of.push_back(tick);
    shift_of.push_back(shift);
    arrival.push_back(longint'(expiry_cycle) + longint'(shift));
  end
  sweep_cpl.push_back(null);
  for (int k = 1; k <= SameCycleSweep; k++) begin
    cal_tlp cpl = own_cpl(p, own_req_hdr[p][req_index[k]], CplSc);
    place_tlp(p, cpl, arrival[k]);
    sweep_cpl.push_back(cpl);
  end

  // The calibration read gets no completion
  begin
    bit [7:0] cal_id[$];
    cal_id.push_back(ids[0]);
    wait_cpu_r(cal_id, limit + 4 * MicroCycles, done);
  end
  cpu_r_beats(ids[0], r, c);
  if (!done || r.size() != 1) begin
    cal_scoreboard_pkg::fail("calibration read: no answer");
    return;
  end
  check_r_error(ids[0], 1, "calibration read");
  begin
    longint unsigned first_tick = same_cycle_tick_after(sent[0] + limit);
    $display("cpl_timeout_same_cycle: SLVERR %0d cycles after the MemRd (tick %0d is the first possible expiry at %0d, R %0d cycles after it), completion to R %0d cycles",
             c[0] - sent[0], first_tick, first_tick - sent[0], longint'(c[0]) - longint'(first_tick), r_latency);
    if (c[0] - sent[0] < limit || c[0] - sent[0] > limit + MicroCycles) begin
      problems.push_back($sformatf("calibration read: SLVERR %0d cycles after the MemRd, expected %0d to %0d",
                                   c[0] - sent[0], limit, limit + MicroCycles));
    end
  end
  wait_cycles(2 * MicroCycles);

  // Exactly one answer each. Data is required up to the cycle after the first
  // possible expiry tick. Later the specification leaves the outcome free, so
  // either answer passes, and only the answer bound is checked for a SLVERR.
  for (int k = 1; k <= SameCycleSweep; k++) begin
    int shift = shift_of[k];
    bit must = tick_of[k] == 0 && shift <= 0;
    string what = $sformatf("sweep read %0d, completion at expiry cycle %0d %s%0d", k, tick_of[k] + 1,
                            pick_text(shift < 0, "", "+"), shift);
    bit slverr;
    if (must) must_count++;
    if (sweep_cpl[k].cycle != arrival[k]) begin
      problems.push_back($sformatf("%s: completion in at cycle %0d, placed for %0d", what, sweep_cpl[k].cycle,
                                   arrival[k]));
    end
    cpu_r_beats(ids[k], r, c);
    if (r.size() != 1) begin
      problems.push_back($sformatf("%s: %0d R beats, expected 1", what, r.size()));
      continue;
    end
    slverr = r[0].resp != AxiRespOkay;
    if (slverr) begin
      slverr_count++;
      if (shift < first_slverr[tick_of[k]]) first_slverr[tick_of[k]] = shift;
      if (r[0].resp != AxiRespSlvErr || r[0].data != '1) begin
        problems.push_back($sformatf("%s: resp %0d data %h, expected SLVERR with all ones or OKAY with data", what,
                                     r[0].resp, r[0].data));
      end
      if (must) begin
        problems.push_back($sformatf("%s: SLVERR at cycle %0d, but the completion came in at %0d, by the earliest expiry cycle %0d; expected OKAY with data",
                                     what, c[0], arrival[k], arrival[k] - longint'(shift)));
      end
      if (c[0] - sent[k] > limit + MicroCycles) begin
        problems.push_back($sformatf("%s: SLVERR %0d cycles after the MemRd, limit %0d", what, c[0] - sent[k],
                                     limit + MicroCycles));
      end
    end else begin
      bit [255:0] want;
      bit [47:0] line = {addrs[k][47:5], 5'b0};
      data_count++;
      if (shift > last_data[tick_of[k]]) last_data[tick_of[k]] = shift;
      for (int b = 0; b < 32; b++) want[8 * b +: 8] = dev_byte(p, 64'(line) + 64'(b));
      if (r[0].data != want) problems.push_back($sformatf("%s: data %h, expected %h", what, r[0].data, want));
    end
    $display("cpl_timeout_same_cycle: %s: %s, R %0d cycles after the completion (%s)", what,
             pick_text(slverr, "SLVERR", "data"), longint'(c[0]) - longint'(arrival[k]),
             pick_text(must, "data required", "either allowed"));
  end
  $display("cpl_timeout_same_cycle: %0d reads with data, %0d SLVERR, %0d of them required data; last data at shifts %0d and %0d, first SLVERR at shifts %0d and %0d",
           data_count, slverr_count, must_count, last_data[0], last_data[1], first_slverr[0], first_slverr[1]);

  // Every SLVERR is a logged timeout whose late completion is unexpected
  begin
    int unsigned count;
    read_err_count(p, ErrCplTimeout, count);
    if (count != 1 + slverr_count) begin
      problems.push_back($sformatf("timeouts counted %0d, expected %0d", count, 1 + slverr_count));
    end
    read_err_count(p, ErrUnexpCpl, count);
    if (count != slverr_count) begin
      problems.push_back($sformatf("unexpected completions counted %0d, expected %0d", count, slverr_count));
    end
    check_err_log_entry(p, ErrCplTimeout, own_req_hdr[p][req_index[0]], "calibration read");
    clear_err(p);
  end
  // Every case above is printed before the first failure ends the run
  foreach (problems[i]) cal_scoreboard_pkg::fail(problems[i]);
  wait_idle(20000);
  check_credits_returned();
endtask
