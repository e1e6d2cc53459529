// MMIO reads whose CplD arrives in the cycle before the earliest expiry tick and
// then waits in the port's receive queue behind a posted write of the same device,
// whose B the host memory delays. The completion leaves the queue after both ticks
// that may be the expiry and within two ticks of either, so every read must get
// OKAY with its data.
//
// The cycle in which the completion leaves the queue is not seen at the ports. A
// calibration read, answered long before its expiry behind a write of the same
// kind, gives the cycles from the write's B to the read's R, and the test takes the
// completion as having left the queue by that many cycles after each later B. The
// expiry is one of two ticks 90 cycles apart, so a B is placed after the later one
// and early enough that the completion leaves within two ticks of the earlier one.
localparam longint unsigned QueuedCpuPeriod = 200 * TickCycles;     // 18,000 cycles at CPL_TIMEOUT 200
localparam longint unsigned QueuedCpuReply = QueuedCpuPeriod - 1;   // CplD after the MemRd's first beat
localparam longint unsigned QueuedCpuCalReply = 1000;              // calibration read, far from its expiry
localparam longint unsigned QueuedCpuCalLatency = 100;             // its write's B latency
localparam longint unsigned QueuedCpuWriteLead = 2;                // write's beat ahead of the CplD
localparam int unsigned QueuedCpuReads = 6;
localparam longint unsigned QueuedCpuSpacing = 600;                // between reads, one write's B at a time
localparam longint unsigned QueuedCpuEarliest = TickCycles + 2;    // B at least this far after the earlier tick
localparam longint unsigned QueuedCpuMargin = 10;                  // leave before the two-tick bound by this much
localparam longint unsigned QueuedCpuQuiet = 600;
localparam int unsigned QueuedCpuChan = 0;

bit              queued_cpu_watch;
longint unsigned queued_cpu_b_cycle[$];   // B handshakes on the writes' channel

always @(posedge clk) begin
  if (rst_n && queued_cpu_watch && mem_bvalid[QueuedCpuChan] && mem_bready[QueuedCpuChan]) begin
    queued_cpu_b_cycle.push_back(cal_scoreboard_pkg::now + 1);
  end
end

class queued_cpu_read;
  bit [7:0]        id;
  bit [47:0]       addr;
  longint unsigned sent;
  longint unsigned expiry_early;
  cal_tlp          write;
  cal_tlp          cpl;
  longint unsigned b_at;
  longint unsigned r_at;
  axi_resp_e       resp;
  bit [255:0]      data;
  int unsigned     beats;
endclass

function automatic void queued_cpu_answer(queued_cpu_read rd);
  axi_r_t beats[$];
  longint unsigned at[$];
  cpu_r_beats(rd.id, beats, at);
  rd.beats = beats.size();
  rd.r_at = 0;
  if (beats.size() != 0) begin
    rd.r_at = at[0];
    rd.resp = beats[0].resp;
    rd.data = beats[0].data;
  end
endfunction

// Device write to host memory and the read's CplD one beat behind it
task automatic queued_cpu_place(int unsigned p, queued_cpu_read rd, longint unsigned arrival, int unsigned index,
                                longint unsigned latency);
  rd.write = make_write(p, order_host_addr(QueuedCpuChan, index), 32);
  mem_b_latency[QueuedCpuChan] = latency;
  place_tlp(p, rd.write, arrival - QueuedCpuWriteLead);
  place_tlp(p, rd.cpl, arrival);
endtask

// B of the write, the first on the channel after its beat
function automatic longint unsigned queued_cpu_b_of(queued_cpu_read rd);
  foreach (queued_cpu_b_cycle[i]) if (queued_cpu_b_cycle[i] > rd.write.cycle) return queued_cpu_b_cycle[i];
  return 0;
endfunction

task automatic test_cpl_timeout_queued_cpl();
  int unsigned p = NumPorts - 1;
  queued_cpu_read reads[$];
  queued_cpu_read cal;
  longint unsigned b_to_r;
  longint unsigned overhead;
  longint latest;
  longint unsigned deadline;
  int unsigned slverrs = 0;
  string problems[$];
  int idx;
  bit to;
  longint unsigned acc;

  cpu_setup();
  own_req_clear();
  link_rate_model[p] = 0;
  u_apb.apb_write(RegCplTimeout, 200);
  queued_cpu_b_cycle.delete();
  queued_cpu_watch = 1;

  // Calibration read first, answered before the others are issued, then the reads
  // that wait past their expiry
  for (int k = 0; k <= QueuedCpuReads; k++) begin
    queued_cpu_read rd = new();
    rd.id = 8'(8'h10 + k);
    rd.addr = 48'(peer_base(p)) + 48'(32'h100 * (k + 1));
    u_cpu.cpu_ar(rd.id, rd.addr, 1, 3'd5, acc, to);
    if (to) cal_scoreboard_pkg::fail($sformatf("cpl_timeout_queued_cpl: AR of ID 0x%02h not accepted", rd.id));
    wait_own_req(p, 64'(rd.addr), 2000, idx);
    if (idx < 0) begin
      cal_scoreboard_pkg::fail($sformatf("cpl_timeout_queued_cpl: MMIO read ID 0x%02h never left port %0d", rd.id, p));
      return;
    end
    rd.sent = own_req_cycle[p][idx];
    rd.expiry_early = queued_cpl_tick_after(rd.sent + QueuedCpuPeriod);
    rd.cpl = own_cpl(p, own_req_hdr[p][idx], CplSc);
    reads.push_back(rd);
    if (k == 0) begin
      // CALIBRATION
      cal = rd;
      queued_cpu_place(p, cal, cal.sent + QueuedCpuCalReply, 0, QueuedCpuCalLatency);
      for (int w = 0; w < 2000 && cpu_r_count(cal.id) == 0; w++) @(posedge clk);
      queued_cpu_answer(cal);
      cal.b_at = queued_cpu_b_of(cal);
      if (cal.beats != 1 || cal.resp != AxiRespOkay || cal.b_at == 0 || cal.r_at <= cal.b_at) begin
        cal_scoreboard_pkg::fail($sformatf("cpl_timeout_queued_cpl: calibration read has %0d R beats (resp %0d) at %0d, B at %0d",
                                           cal.beats, cal.resp, cal.r_at, cal.b_at));
        return;
      end
      b_to_r = cal.r_at - cal.b_at;
      overhead = cal.b_at - cal.write.cycle - QueuedCpuCalLatency;
      $display("cpl_timeout_queued_cpl: calibration B %0d cycles after the write's beat (latency %0d), R %0d cycles after the B",
               cal.b_at - cal.write.cycle, QueuedCpuCalLatency, b_to_r);
    end else if (k < QueuedCpuReads) begin
      wait_cycles(QueuedCpuSpacing);
    end
  end
  latest = longint'(2 * TickCycles) - longint'(QueuedCpuMargin) - longint'(b_to_r);
  if (latest < longint'(QueuedCpuEarliest)) begin
    $display("cpl_timeout_queued_cpl: B to R takes %0d cycles, so a B after the later tick cannot leave the completion within two ticks; B placed at +%0d",
             b_to_r, latest);
  end

  // WAITING READS
  for (int k = 1; k <= QueuedCpuReads; k++) begin
    queued_cpu_read rd = reads[k];
    longint offset = longint'(QueuedCpuEarliest);
    longint unsigned arrival = rd.sent + QueuedCpuReply;
    longint unsigned target;
    if (latest > offset) offset += (latest - offset) * longint'(k - 1) / longint'(QueuedCpuReads - 1);
    else if (latest > 0) offset = latest;
    target = longint'(rd.expiry_early) + offset;
    queued_cpu_place(p, rd, arrival, k, target - (arrival - QueuedCpuWriteLead) - overhead);
  end
  deadline = reads[QueuedCpuReads].sent + QueuedCpuPeriod + 4 * MicroCycles;
  forever begin
    bit pending = 0;
    foreach (reads[k]) if (cpu_r_count(reads[k].id) == 0) pending = 1;
    if (!pending || cal_scoreboard_pkg::now > deadline) break;
    @(posedge clk);
  end
  wait_cycles(QueuedCpuQuiet);
  queued_cpu_watch = 0;

  // ANSWERS
  foreach (reads[k]) begin
    queued_cpu_read rd = reads[k];
    string what = $sformatf("cpl_timeout_queued_cpl: MMIO read ID 0x%02h to port %0d", rd.id, p);
    bit [255:0] want;
    longint unsigned left_by;
    bit must;
    for (int b = 0; b < 32; b++) want[8 * b +: 8] = dev_byte(p, 64'(rd.addr) + 64'(b));
    queued_cpu_answer(rd);
    rd.b_at = queued_cpu_b_of(rd);
    left_by = rd.b_at + b_to_r;
    must = k == 0 || (rd.cpl.cycle <= rd.expiry_early + 1 && rd.b_at != 0
                      && left_by <= rd.expiry_early + 2 * TickCycles);
    if (k != 0) begin
      $display("%s", $sformatf({"%s: MemRd at %0d, CplD in at %0d (expiry tick %0d or %0d), B at tick +%0d, ",
                                "completion out by tick +%0d, R at tick +%0d with resp %0d: %s"},
               what, rd.sent, rd.cpl.cycle, rd.expiry_early, rd.expiry_early + TickCycles,
               longint'(rd.b_at) - longint'(rd.expiry_early), longint'(left_by) - longint'(rd.expiry_early),
               longint'(rd.r_at) - longint'(rd.expiry_early), rd.resp,
               pick_text(must, "completion in by the expiry and out within two ticks of it, data required",
                         "either answer allowed")));
    end
    if (rd.cpl.cycle != rd.sent + (k == 0 ? QueuedCpuCalReply : QueuedCpuReply)) begin
      problems.push_back($sformatf("%s: CplD in at cycle %0d, placed for %0d", what, rd.cpl.cycle,
                                         rd.sent + (k == 0 ? QueuedCpuCalReply : QueuedCpuReply)));
    end
    if (rd.beats != 1) begin
      problems.push_back($sformatf("%s: %0d R beats, expected one", what, rd.beats));
      continue;
    end
    if (rd.resp != AxiRespOkay) begin
      slverrs++;
      if (must) begin
        problems.push_back($sformatf({"%s: resp %0d at cycle %0d, but its CplD came in at %0d, before the expiry ",
                                            "cycle %0d or %0d, and waited behind the write whose B was at %0d, so it left ",
                                            "the queue by %0d, within two ticks of the expiry; expected OKAY with data"},
                                           what, rd.resp, rd.r_at, rd.cpl.cycle, rd.expiry_early + 1,
                                           rd.expiry_early + TickCycles + 1, rd.b_at, left_by));
      end
    end else if (rd.data != want) begin
      problems.push_back($sformatf("%s: data %h, expected %h", what, rd.data, want));
    end
  end

  // Each SLVERR is a logged timeout, and its CplD unexpected
  begin
    int unsigned count;
    read_err_count(p, ErrCplTimeout, count);
    if (count != slverrs) begin
      problems.push_back($sformatf("cpl_timeout_queued_cpl: port %0d counts %0d completion timeouts, expected %0d",
                                         p, count, slverrs));
    end
    read_err_count(p, ErrUnexpCpl, count);
    if (count != slverrs) begin
      problems.push_back($sformatf("cpl_timeout_queued_cpl: port %0d counts %0d unexpected completions, expected %0d",
                                         p, count, slverrs));
    end
  end
  // Every case above is printed before the first failure ends the run
  foreach (problems[i]) cal_scoreboard_pkg::fail(problems[i]);
  mem_b_latency[QueuedCpuChan] = 4;
  wait_idle(20000);
  check_credits_returned();
endtask
