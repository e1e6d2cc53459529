// CPU requests to other ports keep moving while one port's partner grants no non-posted credits.
localparam int unsigned NpStuckStallLimit = 3000;
localparam int unsigned NpStuckReads = 9;          // MMIO reads to the stuck port
localparam int unsigned NpStuckOtherRounds = 4;    // requests to each healthy port
localparam longint unsigned NpStuckBound = 360;    // offer of the address to the start beat at the port
localparam bit [7:0] NpStuckFirstId = 8'h10;
localparam bit [7:0] NpStuckOtherId = 8'h40;
localparam bit [47:0] NpStuckArea = 48'h0004_0000;

typedef enum int unsigned {
  NpStuckMemRead,
  NpStuckCfgRead,
  NpStuckCfgWrite,
  NpStuckMemWrite
} np_stuck_kind_e;

typedef struct {
  bit [7:0]        id;
  int unsigned     port;
  np_stuck_kind_e  kind;
  bit [47:0]       addr;
  bit [15:0]       target;
  bit [255:0]      data;
  longint unsigned offered;
} np_stuck_op_t;

np_stuck_op_t np_stuck_ops[$];

task automatic np_stuck_issue(input np_stuck_op_t op);
  bit to;
  longint unsigned accepted;
  bit [255:0] data[$];
  bit [31:0] strb[$];
  op.offered = cal_scoreboard_pkg::now;
  case (op.kind)
    NpStuckMemRead: u_cpu.cpu_ar(op.id, op.addr, 1, 3'd5, accepted, to);
    NpStuckCfgRead: u_cpu.cpu_ar(op.id, op.addr, 1, 3'd2, accepted, to);
    NpStuckCfgWrite: begin
      bit [255:0] beat = '0;
      bit [31:0] lanes = '0;
      beat[32 * op.addr[4:2] +: 32] = op.data[31:0];
      lanes[4 * op.addr[4:2] +: 4] = 4'hF;
      data.push_back(beat);
      strb.push_back(lanes);
      u_cpu.cpu_aw(op.id, op.addr, data, strb, 3'd2, to);
    end
    default: begin
      data.push_back(op.data);
      strb.push_back('1);
      u_cpu.cpu_aw(op.id, op.addr, data, strb, 3'd5, to);
    end
  endcase
  if (to) begin
    cal_scoreboard_pkg::fail($sformatf("np_stuck: CPU request ID 0x%02h to port %0d not accepted", op.id, op.port));
  end
  np_stuck_ops.push_back(op);
endtask

function automatic np_stuck_op_t np_stuck_make(bit [7:0] id, int unsigned p, np_stuck_kind_e kind, int unsigned index);
  np_stuck_op_t op;
  op.id = id;
  op.port = p;
  op.kind = kind;
  op.target = {port_sec_bus(p), 5'd0, 3'd0};
  op.data = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
  op.offered = 0;
  case (kind)
    NpStuckMemRead: op.addr = 48'(peer_base(p)) + NpStuckArea + 48'(128 * index);
    NpStuckMemWrite: op.addr = 48'(peer_base(p)) + NpStuckArea + 48'h8000 + 48'(32 * index);
    default: op.addr = ecam_addr(port_sec_bus(p), 5'd0, 3'd0, 12'(12'h200 + 4 * index));
  endcase
  return op;
endfunction

// First beat of the request's TLP at its port, zero when it never left
function automatic longint unsigned np_stuck_start(np_stuck_op_t op);
  int unsigned p = op.port;
  foreach (own_req_hdr[p][i]) begin
    tlp_hdr_t h = own_req_hdr[p][i];
    case (op.kind)
      NpStuckMemRead: if (ref_is_mem_read(h) && ref_addr(h) == 64'(op.addr)) return own_req_cycle[p][i];
      NpStuckMemWrite: if (ref_is_mem_write(h) && ref_addr(h) == 64'(op.addr)) return own_req_cycle[p][i];
      default: begin
        tlp_hdr_t want = ref_cfg_hdr(op.kind == NpStuckCfgWrite, 0, op.target, op.addr[11:0], own_id(p), 8'h0, 4'hF);
        if (h[0][31:24] == want[0][31:24] && h[2] == want[2]) return own_req_cycle[p][i];
      end
    endcase
  end
  return 0;
endfunction

// One answer for every request. A healthy port's request carries its data, a request to
// the stuck port gets SLVERR within the answer limit of the containment.
function automatic void np_stuck_check(int unsigned s, longint unsigned disable_at, output longint unsigned worst_other,
                                       output longint unsigned worst_stuck);
  worst_other = 0;
  worst_stuck = 0;
  foreach (np_stuck_ops[i]) begin
    np_stuck_op_t op = np_stuck_ops[i];
    string what = $sformatf("np_stuck: ID 0x%02h kind %0d to port %0d", op.id, op.kind, op.port);
    axi_resp_e resp;
    longint unsigned answered;
    bit [255:0] want = '0;
    bit [255:0] mask = '0;
    if (op.kind inside {NpStuckCfgWrite, NpStuckMemWrite}) begin
      int count = 0;
      foreach (u_cpu.rec_b_id[k]) begin
        if (u_cpu.rec_b_id[k] != op.id) continue;
        count++;
        resp = u_cpu.rec_b_resp[k];
        answered = u_cpu.rec_b_cycle[k];
      end
      if (count != 1) begin
        cal_scoreboard_pkg::fail($sformatf("%s: %0d B responses", what, count));
        continue;
      end
    end else begin
      axi_r_t r[$];
      longint unsigned c[$];
      cpu_r_beats(op.id, r, c);
      if (r.size() != 1 || !r[0].last) begin
        cal_scoreboard_pkg::fail($sformatf("%s: %0d R beats, expected one", what, r.size()));
        continue;
      end
      resp = r[0].resp;
      answered = c[0];
      if (op.port == s) begin
        want = '1;
        mask = '1;
      end else if (op.kind == NpStuckMemRead) begin
        for (int k = 0; k < 32; k++) want[8 * k +: 8] = dev_byte(op.port, 64'(op.addr) + 64'(k));
        mask = '1;
      end else begin
        want[32 * op.addr[4:2] +: 32] = dev_cfg_dword(op.port, op.target, op.addr[11:0]);
        mask[32 * op.addr[4:2] +: 32] = '1;
      end
      if ((r[0].data & mask) != (want & mask)) begin
        cal_scoreboard_pkg::fail($sformatf("%s: data %h, expected %h under %h", what, r[0].data, want, mask));
      end
    end

    if (op.port == s) begin
      if (resp != AxiRespSlvErr) cal_scoreboard_pkg::fail($sformatf("%s: resp %0d, expected SLVERR", what, resp));
      if (answered < disable_at) begin
        cal_scoreboard_pkg::fail($sformatf("%s: answered at %0d, before the containment at %0d", what, answered,
                                           disable_at));
      end else if (answered - disable_at > AnswerLimit) begin
        cal_scoreboard_pkg::fail($sformatf("%s: answered %0d cycles after the containment, limit %0d", what,
                                           answered - disable_at, AnswerLimit));
      end else if (answered - disable_at > worst_stuck) begin
        worst_stuck = answered - disable_at;
      end
    end else begin
      longint unsigned start = np_stuck_start(op);
      if (resp != AxiRespOkay) cal_scoreboard_pkg::fail($sformatf("%s: resp %0d", what, resp));
      if (start == 0) begin
        cal_scoreboard_pkg::fail($sformatf("%s: never left its port", what));
      end else if (start - op.offered > NpStuckBound) begin
        cal_scoreboard_pkg::fail($sformatf("%s: offered at %0d, started at its port at %0d, limit %0d cycles", what,
                                           op.offered, start, NpStuckBound));
      end else if (start - op.offered > worst_other) begin
        worst_other = start - op.offered;
      end
      if (answered > disable_at) begin
        cal_scoreboard_pkg::fail($sformatf("%s: answered at %0d, after the stuck port's containment at %0d", what,
                                           answered, disable_at));
      end
    end
  end
endfunction

task automatic test_cpu_np_stuck();
  int unsigned s = NumPorts - 1;
  int unsigned stuck_ops;
  int unsigned np_left;
  bit [7:0] id = NpStuckFirstId;
  bit [7:0] r_ids[$];
  bit [7:0] b_ids[$];
  longint unsigned disable_at;
  longint unsigned worst_other;
  longint unsigned worst_stuck;
  longint unsigned at;
  bit [31:0] state;
  bit seen;
  bit done;

  cpu_setup();
  dev_start();
  mix_cfg_write_device();
  u_apb.apb_write(RegStallLimit, NpStuckStallLimit);
  np_stuck_ops.delete();
  own_req_clear();
  u_cpu.rec_clear();

  // The stuck port's non-posted queue fills, one request waits in the CPU path and the
  // rest in the port's queues, below the limits at which AR or AW is held for it
  link_fc_hold_class[s] = 3'b010;
  wait_cycles(4);
  for (int i = 0; i < NpStuckReads; i++) begin
    np_stuck_op_t op = np_stuck_make(id++, s, NpStuckMemRead, i);
    np_stuck_issue(op);
  end
  begin
    np_stuck_op_t op = np_stuck_make(id++, s, NpStuckCfgRead, 0);
    np_stuck_issue(op);
    op = np_stuck_make(id++, s, NpStuckCfgWrite, 1);
    np_stuck_issue(op);
  end
  stuck_ops = np_stuck_ops.size();
  wait_cycles(50);
  np_left = 0;
  foreach (own_req_hdr[s][i]) if (ref_class(own_req_hdr[s][i]) == ClassNonPosted) np_left++;
  if (np_left != 0) cal_scoreboard_pkg::fail($sformatf("np_stuck: %0d requests left port %0d without credits", np_left, s));

  // Reads, configuration requests and MMIO writes to every other port
  id = NpStuckOtherId;
  for (int k = 0; k < NpStuckOtherRounds; k++) begin
    for (int q = 0; q < NumPorts; q++) begin
      np_stuck_op_t op;
      if (q == s) continue;
      op = np_stuck_make(id++, q, np_stuck_kind_e'(k % 4), k);
      np_stuck_issue(op);
    end
  end

  // Containment by the egress stall
  wait_link_disable(s, NpStuckStallLimit + 2000, seen);
  if (!seen) begin
    cal_scoreboard_pkg::fail($sformatf("np_stuck: port %0d not contained by the egress stall", s));
    return;
  end
  disable_at = link_disable_rise[s];
  cal_scoreboard_pkg::contain_port(s);
  expect_error_nohdr(s, ErrEgressStall);
  drop_unsent(s);
  link_fc_hold_class[s] = '0;

  foreach (np_stuck_ops[i]) begin
    if (np_stuck_ops[i].kind inside {NpStuckCfgWrite, NpStuckMemWrite}) b_ids.push_back(np_stuck_ops[i].id);
    else r_ids.push_back(np_stuck_ops[i].id);
  end
  wait_cpu_r(r_ids, 4000, done);
  if (!done) cal_scoreboard_pkg::fail("np_stuck: R responses missing");
  wait_cpu_b(b_ids, 4000, done);
  if (!done) cal_scoreboard_pkg::fail("np_stuck: B responses missing");
  // Late duplicates would show here
  wait_cycles(200);
  np_stuck_check(s, disable_at, worst_other, worst_stuck);
  $display("np_stuck: %0d requests to port %0d, answered within %0d cycles of its containment (limit %0d)", stuck_ops,
           s, worst_stuck, AnswerLimit);
  $display("np_stuck: %0d requests to other ports, started at most %0d cycles after their offer (limit %0d)",
           np_stuck_ops.size() - stuck_ops, worst_other, NpStuckBound);

  // Drained, released, and the port serves a read again
  wait_port_state(s, PortDrained, DrainedBound, at, state);
  if (at == 0) cal_scoreboard_pkg::fail($sformatf("np_stuck: not drained, PORT_STATE 0x%08h", state));
  release_and_check(s, "np_stuck");
  wait_port_state(s, PortNormal, 2000, at, state);
  if (at == 0) cal_scoreboard_pkg::fail($sformatf("np_stuck: not normal after release, PORT_STATE 0x%08h", state));
  dev_served[s] = link_tx_rec[s].size();
  mix_cfgwr_seen[s] = link_tx_rec[s].size();
  begin
    np_stuck_op_t op = np_stuck_make(8'h7F, s, NpStuckMemRead, 64);
    axi_r_t r[$];
    longint unsigned c[$];
    bit [255:0] want;
    bit [7:0] last[$];
    np_stuck_issue(op);
    last.push_back(op.id);
    wait_cpu_r(last, 4000, done);
    cpu_r_beats(op.id, r, c);
    for (int k = 0; k < 32; k++) want[8 * k +: 8] = dev_byte(s, 64'(op.addr) + 64'(k));
    if (r.size() != 1 || r[0].resp != AxiRespOkay || r[0].data != want) begin
      cal_scoreboard_pkg::fail($sformatf("np_stuck: read after the release has %0d R beats, resp %0d",
                                         r.size(), r.size() != 0 ? r[0].resp : 0));
    end
  end
  wait_idle(20000);
  check_credits_returned();
  check_error_log();
endtask
