// MMIO reads whose CplD arrives in the cycle before the earliest expiry tick, two
// cycles behind a posted write of the same device, and waits in the port's receive
// queue for that write's B. Host memory returns each B later than the one before,
// from about the earlier tick to far past the second tick after the later one. The
// CplD was received by the expiry cycle, so every read must get OKAY with its data
// however late the B is, and no timeout or unexpected completion is logged.
localparam longint unsigned QueuedCpuPeriod = 200 * TickCycles;     // 18,000 cycles at CPL_TIMEOUT 200
localparam longint unsigned QueuedCpuReply = QueuedCpuPeriod - 1;   // CplD after the MemRd's first beat
localparam longint unsigned QueuedCpuWriteLead = 2;                // write's beat ahead of the CplD
localparam int unsigned QueuedCpuReads = 6;
localparam longint unsigned QueuedCpuSpacing = 600;                // between reads
localparam longint unsigned QueuedCpuQuiet = 600;
localparam int unsigned QueuedCpuChan = 0;

// Cycles from the earlier of the two possible expiry ticks to the B that read k
// asks for; each is later than the one before, so the Bs keep the writes' order
function automatic longint unsigned queued_cpu_b_offset(int unsigned k);
  case (k)
    0: return 2;
    1: return TickCycles + 2;
    2: return 3 * TickCycles + 10;
    3: return 2 * MicroCycles;
    4: return 10 * MicroCycles;
    default: return 25 * MicroCycles;
  endcase
endfunction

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

// First 250 ns tick after cycle c
function automatic longint unsigned queued_cpu_tick_after(longint unsigned c);
  longint unsigned phase = longint'(cal_scoreboard_pkg::counter_at(c) % 64'(TickCycles));
  return c + TickCycles - phase;
endfunction

task automatic test_cpl_timeout_queued_cpl();
  int unsigned p = NumPorts - 1;
  queued_cpu_read reads[$];
  longint unsigned deadline;
  longint unsigned worst_wait = 0;
  int worst_read = -1;
  int unsigned okay = 0;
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

  // READS
  for (int k = 0; k < QueuedCpuReads; k++) begin
    queued_cpu_read rd = new();
    rd.id = 8'(8'h10 + k);
    rd.addr = 48'(peer_base(p)) + 48'(32'h100 * (k + 1));
    u_cpu.cpu_ar(rd.id, rd.addr, 1, 3'd5, acc, to);
    if (to) problems.push_back($sformatf("cpl_timeout_queued_cpl: AR of ID 0x%02h not accepted", rd.id));
    wait_own_req(p, 64'(rd.addr), 2000, idx);
    if (idx < 0) begin
      cal_scoreboard_pkg::fail($sformatf("cpl_timeout_queued_cpl: MMIO read ID 0x%02h never left port %0d", rd.id, p));
      return;
    end
    rd.sent = own_req_cycle[p][idx];
    rd.expiry_early = queued_cpu_tick_after(rd.sent + QueuedCpuPeriod);
    rd.cpl = own_cpl(p, own_req_hdr[p][idx], CplSc);
    reads.push_back(rd);
    if (k < QueuedCpuReads - 1) wait_cycles(QueuedCpuSpacing);
  end

  // DEVICE WRITE AND CPLD
  // The B latency is set once the write is on its way and before the next one, so
  // that the memory takes it for this write. The write's W ends some cycles after
  // its beat, which moves each B a little later than asked.
  foreach (reads[k]) begin
    queued_cpu_read rd = reads[k];
    longint unsigned arrival = rd.sent + QueuedCpuReply;
    longint unsigned write_at = arrival - QueuedCpuWriteLead;
    rd.write = make_write(p, order_host_addr(QueuedCpuChan, k), 32);
    place_tlp(p, rd.write, write_at);
    mem_b_latency[QueuedCpuChan] = int'(rd.expiry_early + queued_cpu_b_offset(k) - write_at);
    place_tlp(p, rd.cpl, arrival);
  end
  deadline = reads[QueuedCpuReads - 1].expiry_early + queued_cpu_b_offset(QueuedCpuReads - 1) + 4 * MicroCycles;
  // Every read answered and every write with its B
  forever begin
    bit pending = queued_cpu_b_cycle.size() < QueuedCpuReads;
    foreach (reads[k]) if (cpu_r_count(reads[k].id) == 0) pending = 1;
    if (!pending || cal_scoreboard_pkg::now > deadline) break;
    @(posedge clk);
  end
  wait_cycles(QueuedCpuQuiet);
  queued_cpu_watch = 0;

  // ANSWERS
  // Writes of one port share an AXI ID, so the k-th B on the channel is read k's
  foreach (reads[k]) begin
    queued_cpu_read rd = reads[k];
    string what = $sformatf("cpl_timeout_queued_cpl: MMIO read ID 0x%02h to port %0d", rd.id, p);
    bit [255:0] want;
    for (int b = 0; b < 32; b++) want[8 * b +: 8] = dev_byte(p, 64'(rd.addr) + 64'(b));
    queued_cpu_answer(rd);
    rd.b_at = (k < queued_cpu_b_cycle.size()) ? queued_cpu_b_cycle[k] : 0;
    $display("%s", $sformatf({"%s: MemRd at %0d, CplD in at %0d (expiry tick %0d or %0d), B at tick +%0d, ",
                              "R at tick +%0d with resp %0d, %0d cycles after the CplD"},
             what, rd.sent, rd.cpl.cycle, rd.expiry_early, rd.expiry_early + TickCycles,
             longint'(rd.b_at) - longint'(rd.expiry_early), longint'(rd.r_at) - longint'(rd.expiry_early), rd.resp,
             longint'(rd.r_at) - longint'(rd.cpl.cycle)));
    if (rd.cpl.cycle != rd.sent + QueuedCpuReply) begin
      problems.push_back($sformatf("%s: CplD in at cycle %0d, placed for %0d", what, rd.cpl.cycle,
                                         rd.sent + QueuedCpuReply));
    end
    if (rd.b_at == 0) problems.push_back($sformatf("%s: no B for the device's write", what));
    if (rd.beats != 1) begin
      problems.push_back($sformatf("%s: %0d R beats, expected one", what, rd.beats));
      continue;
    end
    if (rd.resp != AxiRespOkay) begin
      problems.push_back($sformatf({"%s: resp %0d at cycle %0d, but its CplD came in at %0d, before the ",
                                          "expiry cycle %0d or %0d, and waited for the write whose B was at %0d; ",
                                          "expected OKAY with data"},
                                         what, rd.resp, rd.r_at, rd.cpl.cycle, rd.expiry_early + 1,
                                         rd.expiry_early + TickCycles + 1, rd.b_at));
      continue;
    end
    if (rd.data != want) begin
      problems.push_back($sformatf("%s: data %h, expected %h", what, rd.data, want));
      continue;
    end
    // The completion has no RO, so it waits for the write to complete
    if (rd.b_at != 0 && rd.r_at <= rd.b_at) begin
      problems.push_back($sformatf("%s: R at %0d, before the B of the earlier write at %0d", what, rd.r_at,
                                         rd.b_at));
    end
    okay++;
    if (rd.r_at - rd.cpl.cycle > worst_wait) begin
      worst_wait = rd.r_at - rd.cpl.cycle;
      worst_read = k;
    end
  end
  $display("cpl_timeout_queued_cpl: %0d of %0d reads answered OKAY with their data", okay, QueuedCpuReads);
  if (worst_read >= 0) begin
    $display("cpl_timeout_queued_cpl: longest wait from a CplD's first beat to its R: %0d cycles (ID 0x%02h)",
             worst_wait, reads[worst_read].id);
  end

  // No timeout and no unexpected completion, nor any other error
  for (int e = 1; e < NumErrTypes; e++) begin
    int unsigned count;
    read_err_count(p, err_type_e'(e), count);
    if (e == ErrCplTimeout || e == ErrUnexpCpl || count != 0) begin
      $display("cpl_timeout_queued_cpl: port %0d counts %0d errors of type %0d, expected 0", p, count, e);
    end
    if (count != 0) begin
      problems.push_back($sformatf("cpl_timeout_queued_cpl: port %0d counts %0d errors of type %0d, expected 0", p,
                                   count, e));
    end
  end

  // Every case above is printed before the first failure ends the run
  foreach (problems[i]) $display("cpl_timeout_queued_cpl: failed check: %s", problems[i]);
  foreach (problems[i]) cal_scoreboard_pkg::fail(problems[i]);
  mem_b_latency[QueuedCpuChan] = 4;
  wait_idle(20000);
  check_credits_returned();
endtask
