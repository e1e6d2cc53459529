// MMIO reads of one dword whose completion starts on the port's link 17,999 or
// 18,000 cycles after the read's first beat moved, with the read leaving at each
// phase of the 250 ns tick. Both are within the programmed time of 200 ticks, so
// every read must end with OKAY and the device's data.
localparam longint unsigned PortArrivalPeriod = 200 * TickCycles;
localparam int unsigned PortArrivalStep = TickCycles + 1;   // one phase later per read
localparam longint unsigned PortArrivalLead = 400;
localparam longint unsigned PortArrivalQuiet = 2 * MicroCycles;

// Tick phase of a cycle: 0 in a tick, TickCycles - 1 in the cycle before one
function automatic int unsigned port_arrival_phase(longint unsigned c);
  longint unsigned zero = reset_cycle + RefCounterStart;
  return int'((c - zero) % TickCycles);
endfunction

// The addressed dword of an R beat against the device image
function automatic bit port_arrival_data_ok(int unsigned p, bit [47:0] addr, axi_r_t r, output bit [31:0] got,
                                            output bit [31:0] want);
  got = r.data[32 * addr[4:2] +: 32];
  for (int b = 0; b < 4; b++) want[8 * b +: 8] = dev_byte(p, 64'(addr) + 64'(b));
  return got == want;
endfunction

task automatic test_cpl_timeout_port_arrival();
  // Large build: every phase with both delays. Small build: the 16 phases around
  // the tick with both delays, which fills every tag of both ports.
  int unsigned phases = (Build == BuildLarge) ? TickCycles : 16;
  int unsigned first_phase = (Build == BuildLarge) ? 0 : TickCycles - 8;
  longint unsigned half_gap = TickCycles * ((longint'(phases) * PortArrivalStep) / TickCycles + 2);
  int unsigned total = 2 * phases;
  longint unsigned lead;
  longint unsigned base;
  longint unsigned target[$];
  longint unsigned sent[$];
  longint unsigned delay[$];
  int unsigned port_of[$];
  bit [47:0] addr_of[$];
  bit [7:0] id_of[$];
  tlp_hdr_t req_of[$];
  bit covered[2][TickCycles];
  int unsigned okay = 0;
  int unsigned missing = 0;
  int index;
  bit to;
  longint unsigned acc;

  cpu_setup();
  own_req_clear();
  // Completions are placed to the cycle, and no device model answers
  for (int p = 0; p < NumPorts; p++) link_rate_model[p] = 0;
  u_apb.apb_write(RegCplTimeout, 200);

  // CALIBRATION
  // Cycles from the AR call to the MemRd's first beat, on an idle port
  begin
    bit [47:0] addr = 48'(peer_base(0)) + 48'h10;
    bit [7:0] ids[$];
    longint unsigned called;
    bit done;
    @(posedge clk);
    called = cal_scoreboard_pkg::now;
    u_cpu.cpu_ar(8'hF0, addr, 1, 3'd2, acc, to);
    wait_own_req(0, 64'(addr), 2000, index);
    if (to || index < 0) begin
      cal_scoreboard_pkg::fail("cpl_timeout_port_arrival: calibration read never left port 0");
      return;
    end
    lead = own_req_cycle[0][index] - called;
    place_tlp(0, own_cpl(0, own_req_hdr[0][index], CplSc), own_req_cycle[0][index] + 20);
    ids.push_back(8'hF0);
    wait_cpu_r(ids, 2000, done);
    if (!done) cal_scoreboard_pkg::fail("cpl_timeout_port_arrival: calibration read not answered");
    $display("cpl_timeout_port_arrival: MemRd leaves %0d cycles after the AR call", lead);
  end

  // READS
  // Read k of each half leaves k x 91 cycles after the half starts, one tick
  // phase later than the read before it. Both halves start at the same phase.
  base = cal_scoreboard_pkg::now + PortArrivalLead;
  while (port_arrival_phase(base) != first_phase) base++;
  for (int h = 0; h < 2; h++) begin
    for (int k = 0; k < phases; k++) begin
      int unsigned n = h * phases + k;
      target.push_back(base + h * half_gap + longint'(k) * PortArrivalStep);
      delay.push_back(PortArrivalPeriod - 1 + h);
      port_of.push_back(n % NumPorts);
      addr_of.push_back(48'(peer_base(n % NumPorts)) + 48'h1000 + 48'(64 * n));
      id_of.push_back(8'(n));
    end
  end
  foreach (target[n]) begin
    do @(posedge clk); while (cal_scoreboard_pkg::now + lead < target[n]);
    u_cpu.cpu_ar(id_of[n], addr_of[n], 1, 3'd2, acc, to);
    if (to) cal_scoreboard_pkg::fail($sformatf("cpl_timeout_port_arrival: AR of ID %0d not accepted", id_of[n]));
  end
  foreach (target[n]) begin
    wait_own_req(port_of[n], 64'(addr_of[n]), 2000, index);
    if (index < 0) begin
      cal_scoreboard_pkg::fail($sformatf("cpl_timeout_port_arrival: read ID %0d never left port %0d", id_of[n],
                                         port_of[n]));
      return;
    end
    sent.push_back(own_req_cycle[port_of[n]][index]);
    req_of.push_back(own_req_hdr[port_of[n]][index]);
    if (sent[n] != target[n]) begin
      $display("cpl_timeout_port_arrival: read ID %0d left at cycle %0d, %0d cycles from its target", id_of[n], sent[n],
               longint'(sent[n]) - longint'(target[n]));
    end
  end

  // COMPLETIONS, IN ARRIVAL ORDER
  foreach (target[n]) begin
    place_tlp(port_of[n], own_cpl(port_of[n], req_of[n], CplSc), sent[n] + delay[n]);
  end
  wait_cycles(PortArrivalQuiet);

  // EVERY READ OKAY WITH ITS DATA
  foreach (target[n]) begin
    axi_r_t r[$];
    longint unsigned c[$];
    int unsigned phase = port_arrival_phase(sent[n]);
    string what = $sformatf("cpl_timeout_port_arrival: read ID %0d to port %0d left at cycle %0d (tick phase %0d), completion %0d cycles later",
                            id_of[n], port_of[n], sent[n], phase, delay[n]);
    cpu_r_beats(id_of[n], r, c);
    if (r.size() != 1) begin
      cal_scoreboard_pkg::fail($sformatf("%s: %0d R beats, expected 1", what, r.size()));
      missing++;
      continue;
    end
    if (r[0].resp != AxiRespOkay) begin
      cal_scoreboard_pkg::fail($sformatf("%s: R resp %0d at cycle %0d, expected OKAY", what, r[0].resp, c[0]));
    end else begin
      bit [31:0] got;
      bit [31:0] want;
      if (!port_arrival_data_ok(port_of[n], addr_of[n], r[0], got, want)) begin
        cal_scoreboard_pkg::fail($sformatf("%s: data 0x%08h, expected 0x%08h", what, got, want));
      end else begin
        okay++;
        covered[delay[n] - (PortArrivalPeriod - 1)][phase] = 1;
      end
    end
  end
  $display("cpl_timeout_port_arrival: %0d of %0d reads answered OKAY with their data", okay, total);

  // The sweep reached every phase it aimed at, with both delays
  for (int h = 0; h < 2; h++) begin
    for (int k = 0; k < phases; k++) begin
      int unsigned phase = (first_phase + k) % TickCycles;
      if (!covered[h][phase]) begin
        cal_scoreboard_pkg::fail($sformatf("cpl_timeout_port_arrival: no read left at tick phase %0d and got its data with its completion %0d cycles later",
                                           phase, PortArrivalPeriod - 1 + h));
      end
    end
  end

  // No timeout and no unexpected completion logged
  for (int p = 0; p < NumPorts; p++) begin
    int unsigned count;
    read_err_count(p, ErrCplTimeout, count);
    if (count != 0) begin
      cal_scoreboard_pkg::fail($sformatf("cpl_timeout_port_arrival: port %0d ERR_COUNT of ErrCplTimeout is %0d", p,
                                         count));
    end
    read_err_count(p, ErrUnexpCpl, count);
    if (count != 0) begin
      cal_scoreboard_pkg::fail($sformatf("cpl_timeout_port_arrival: port %0d ERR_COUNT of ErrUnexpCpl is %0d", p,
                                         count));
    end
  end
  wait_idle(20000);
  check_credits_returned();
endtask
