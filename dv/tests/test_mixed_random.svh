// Every kind of traffic on every port at once, in rounds, checked by the scoreboard
localparam int unsigned MixedTxnsDefault = 160;
localparam int unsigned MixedRoundsDefault = 4;
localparam int unsigned MixedQueueDepth = 6;         // TLPs queued per link model at most
localparam int unsigned MixedRegions = 4;            // CAM regions per peer window, 64 pages each
localparam bit [31:0] MixedRegionSize = 32'h0004_0000;
localparam bit [47:0] MixedMmioWrite = 48'h0080_0000;   // offsets in a port's window
localparam bit [47:0] MixedMmioRead = 48'h00C0_0000;

typedef enum int unsigned {
  MixHostWrite,
  MixHostRead,
  MixPeerWrite,
  MixPeerRead,
  MixMsi,
  MixIntx,
  MixErrMsg,
  MixError,
  MixKinds
} mix_kind_e;

typedef enum int unsigned {
  MixEvNone,
  MixEvMalformed,
  MixEvFatal,
  MixEvPoisoned,
  MixEvSrcValid,
  MixEvLinkDown,     // link down with its trigger enabled: contained, then released
  MixEvFlush,        // link down with its trigger disabled: down, back at link up
  MixEvCount
} mix_event_e;

int unsigned mix_stage;
int unsigned mix_round;
int unsigned mix_dev[MaxPorts];              // device number of the port's peer requesters
int unsigned mix_host_tag[MaxPorts];
int unsigned mix_peer_tag[MaxPorts];
int unsigned mix_left[MaxPorts];             // TLPs still to send this round
bit          mix_hold[MaxPorts];             // the generator leaves the port alone
bit          mix_hit[MaxPorts];              // the port left normal this round
bit          mix_no_errors[MaxPorts];        // no random errors from the port this round
bit [3:0]    mix_intx[MaxPorts];             // INTx state the model expects
bit          mix_traffic_done;
bit          mix_control_done;
int unsigned mix_counts[MixKinds];
int unsigned mix_events_checked;
int unsigned mix_cpu_checked;

// CPU operations of a round, checked at its end
typedef enum int unsigned {
  CpuMmioWrite,
  CpuMmioRead,
  CpuCfgRead,
  CpuCfgWrite,
  CpuOwnRead,
  CpuOwnWrite
} mix_cpu_e;

typedef struct {
  mix_cpu_e    kind;
  bit [7:0]    id;
  int unsigned port;
  bit [47:0]   addr;
  int unsigned beats;
  bit [255:0]  data;
  bit [31:0]   strb;
  bit [15:0]   target;     // configuration target, bus 0 for the root port's own header
} mix_cpu_op_t;

mix_cpu_op_t mix_ops[$];

// Cycles in which link disable is first high and first low again, for the event stamps
bit              mix_disable_q[MaxPorts];
longint unsigned mix_disable_rise[MaxPorts][$];
longint unsigned mix_disable_fall[MaxPorts][$];

always @(posedge clk) begin
  for (int p = 0; p < NumPorts; p++) begin
    if (rst_n && link_disable[p] && !mix_disable_q[p]) mix_disable_rise[p].push_back(cal_scoreboard_pkg::now + 1);
    if (rst_n && !link_disable[p] && mix_disable_q[p]) mix_disable_fall[p].push_back(cal_scoreboard_pkg::now + 1);
    mix_disable_q[p] <= rst_n && link_disable[p];
  end
end

// ADDRESSES
function automatic bit [15:0] mix_peer_rid(int unsigned p);
  return {port_sec_bus(p) + 8'($urandom % 2), 5'(mix_dev[p]), 3'($urandom % 8)};
endfunction

// Host pages of a port: area 0 or 1, 32 pages of every channel each
function automatic bit [63:0] mix_host_addr(int unsigned p, int unsigned area, int unsigned offset);
  return host_page(p, 32 * area + $urandom % 32, $urandom % NumChannels) + 64'(offset);
endfunction

// The dwords, with the first one's unused bytes, stay within the given size
function automatic int unsigned mix_bytes(int unsigned offset, int unsigned most);
  int unsigned bytes = 1 + $urandom % (most - offset % 4);
  if (offset % 4096 + bytes > 4096) bytes = 4096 - offset % 4096;
  return bytes;
endfunction

function automatic int unsigned mix_other_port(int unsigned p);
  int unsigned q = $urandom % (NumPorts - 1);
  return (q >= p) ? q + 1 : q;
endfunction

// A peer read's tag, skipping any that a closed read of the same requester and
// target still holds in quarantine
function automatic bit [7:0] mix_peer_read_tag(int unsigned p, bit [15:0] rid, int unsigned q);
  for (int tries = 0; tries < 128; tries++) begin
    bit [7:0] tag = 8'(128 + mix_peer_tag[p] % 128);
    bit used = 0;
    foreach (cal_scoreboard_pkg::ur_exp[i]) begin
      if (cal_scoreboard_pkg::ur_exp[i].rid == rid && cal_scoreboard_pkg::ur_exp[i].tag == tag
          && cal_scoreboard_pkg::ur_exp[i].target_port == q) used = 1;
    end
    if (cal_scoreboard_pkg::quarantined(rid, tag, q)) used = 1;
    mix_peer_tag[p]++;
    if (!used) return tag;
  end
  return 8'(128 + mix_peer_tag[p] % 128);
endfunction

// CAM
// Entries 0 and 1 and the last two hold fixed wide rules. The rest form two groups.
// Round r's requesters use device number 1 + r, and its specific entries (masks
// that keep the device bits) sit in group r % 2, so the other group can be
// rewritten for round r + 1 while round r's lookups are in flight without
// changing any decision the model has taken.
function automatic int unsigned mix_group_size();
  int unsigned size = (cfg.cam_entries - 4) / 2;
  return (size > 10) ? 10 : size;
endfunction

task automatic mix_cam_entry(int unsigned index, bit [15:0] rid, bit [15:0] mask, int unsigned q);
  int unsigned first = $urandom % MixedRegions;
  int unsigned last = first + $urandom % (MixedRegions - first);
  bit [47:0] base = 48'(peer_base(q)) + 48'(MixedRegionSize * first) + 48'(4096 * ($urandom % 4));
  bit [47:0] limit = 48'(peer_base(q)) + 48'(MixedRegionSize * (last + 1)) - 48'h1000 - 48'(4096 * ($urandom % 4));
  bit valid = ($urandom % 10) != 0;
  if (limit < base) limit = base;
  cam_write(index, rid, mask, base, limit, ($urandom % 4) != 0, ($urandom % 4) != 0, q, valid);
endtask

task automatic mix_cam_group(int unsigned round);
  int unsigned first = 2 + (round % 2) * mix_group_size();
  for (int i = 0; i < mix_group_size(); i++) begin
    int unsigned p = $urandom % NumPorts;
    int unsigned q = mix_other_port(p);
    bit [15:0] rid = {port_sec_bus(p) + 8'($urandom % 2), 5'(1 + round), 3'($urandom % 8)};
    mix_cam_entry(first + i, rid, ($urandom % 2) ? 16'hFFFF : 16'hFFF8, q);
  end
endtask

task automatic mix_cam_fixed();
  int unsigned last = cfg.cam_entries - 1;
  // Deny-first rules for one region of two windows, then open rules for every window
  for (int k = 0; k < 2; k++) begin
    int unsigned q = $urandom % NumPorts;
    bit [47:0] base = 48'(peer_base(q)) + 48'(MixedRegionSize * ($urandom % MixedRegions));
    cam_write(k, 16'h0000, 16'h0000, base, base + 48'h3000, $urandom % 2, 0, q);
  end
  for (int k = 0; k < 2; k++) begin
    int unsigned q = $urandom % NumPorts;
    cam_write(last - k, 16'h0000, (k == 0) ? 16'h0000 : 16'h0F00, 48'(peer_base(q)),
              48'(peer_base(q)) + 48'(MixedRegionSize * MixedRegions) - 48'h1000, 1, 1, q);
  end
endtask

// STIMULUS
function automatic mix_kind_e mix_pick_kind(int unsigned p);
  int unsigned roll = $urandom % 100;
  mix_kind_e kind;
  if (roll < 30) kind = MixHostWrite;
  else if (roll < 45) kind = MixHostRead;
  else if (roll < 62) kind = MixPeerWrite;
  else if (roll < 76) kind = MixPeerRead;
  else if (roll < 84) kind = MixMsi;
  else if (roll < 88) kind = MixIntx;
  else if (roll < 93) kind = MixErrMsg;
  else kind = MixError;
  if (mix_stage < 2 && kind >= MixMsi) kind = mix_kind_e'($urandom % 4);
  if (mix_stage < 4 && kind == MixError) kind = MixHostWrite;
  if (mix_no_errors[p] && kind == MixError) kind = MixHostRead;
  return kind;
endfunction

function automatic cal_tlp mix_make(int unsigned p, mix_kind_e kind);
  cal_tlp t;
  int unsigned write_area = mix_round % 2;
  case (kind)
    MixHostWrite: begin
      int unsigned offset = $urandom % 4096;
      t = make_write(p, mix_host_addr(p, write_area, offset), mix_bytes(offset, 512), ($urandom % 4) == 0);
    end
    MixHostRead: begin
      int unsigned offset = $urandom % 4096;
      t = make_read(p, mix_host_addr(p, 1 - write_area, offset), mix_bytes(offset, 512), 8'(mix_host_tag[p] % 128));
      mix_host_tag[p]++;
    end
    MixPeerWrite, MixPeerRead: begin
      int unsigned q = mix_other_port(p);
      int unsigned region = $urandom % (MixedRegions + 1);
      bit [15:0] rid = mix_peer_rid(p);
      bit [63:0] page;
      // Now and then the port's own window, which is never a peer target
      if (($urandom % 16) == 0) q = p;
      page = 64'(peer_base(q)) + 64'(MixedRegionSize * region) + 64'(4096 * ($urandom % 64));
      if (kind == MixPeerWrite) begin
        int unsigned offset = $urandom % 4096;
        t = make_write(p, page + 64'(offset), mix_bytes(offset, 256), ($urandom % 4) == 0, rid);
      end else begin
        // Reads start on a 128-byte boundary, see the test plan
        int unsigned offset = 128 * ($urandom % 32);
        int unsigned bytes = 4 * (1 + $urandom % 128);
        if (offset + bytes > 4096) bytes = 4096 - offset;
        t = make_read(p, page + 64'(offset), bytes, mix_peer_read_tag(p, rid, q), rid);
      end
    end
    MixMsi: t = make_msi(p, $urandom % 64);
    MixIntx: begin
      int unsigned line = $urandom % 4;
      bit assert_int = $urandom % 2;
      msg_code_e code = msg_code_e'((assert_int ? MsgAssertIntA : MsgDeassertIntA) + line);
      t = new();
      t.hdr = ref_msg_hdr(3'b100, code, port_rid(p), 8'h0);
      mix_intx[p][line] = assert_int;
    end
    MixErrMsg: begin
      t = new();
      t.hdr = ref_msg_hdr(3'b000, ($urandom % 2) ? MsgErrCor : MsgErrNonFatal, port_rid(p), 8'h0);
    end
    default: begin
      // Poisoned, failing source validation or unclaimed; reads start on a 128-byte boundary
      int unsigned how = $urandom % 3;
      bit read = $urandom % 2;
      bit [63:0] addr = mix_host_addr(p, write_area, 128 * ($urandom % 30));
      bit [15:0] rid = port_rid(p);
      bit [7:0] tag = 8'(mix_host_tag[p] % 128);
      mix_host_tag[p]++;
      if (how == 1) rid = {port_sec_bus(p) + 8'h40, 8'h08};
      if (how == 2) addr = UnclaimedAddr + 64'(128 * ($urandom % 64));
      t = read ? make_read(p, addr, 4 * (1 + $urandom % 16), tag, rid) : make_write(p, addr, 4 * (1 + $urandom % 16), 0, rid);
      if (how == 0) t.hdr[0][14] = 1'b1;
    end
  endcase
  mix_counts[kind]++;
  return t;
endfunction

// Keeps every port's link model fed until each has sent its share
task automatic mix_generate();
  forever begin
    bit left = 0;
    for (int p = 0; p < NumPorts; p++) begin
      // Past its share a port trickles on until the round's events are over
      bit extra = mix_left[p] == 0 && !mix_control_done && ($urandom % 48) == 0;
      if (mix_left[p] == 0 && !extra) continue;
      left = 1;
      if (mix_hold[p] || link_send_q[p].size() >= MixedQueueDepth) continue;
      send(p, mix_make(p, mix_pick_kind(p)));
      if (!extra) mix_left[p]--;
    end
    if (!left && mix_control_done) break;
    @(posedge clk);
  end
endtask

// Credit freezes and READY stall changes while the round's traffic runs
task automatic mix_stall_driver();
  while (!mix_traffic_done) begin
    int unsigned p = $urandom % NumPorts;
    int unsigned hold = 10 + $urandom % 90;
    link_fc_freeze[p] = 1;
    repeat (hold) @(posedge clk);
    link_fc_freeze[p] = 0;
    if (($urandom % 4) == 0) link_tx_stall_pct[$urandom % NumPorts] = $urandom % 50;
    repeat (20 + $urandom % 200) @(posedge clk);
  end
  for (int p = 0; p < NumPorts; p++) link_fc_freeze[p] = 0;
endtask

task automatic mix_round_stalls();
  for (int c = 0; c < NumChannels; c++) begin
    mem_aw_stall_pct[c] = $urandom % 40;
    mem_w_stall_pct[c] = $urandom % 40;
    mem_ar_stall_pct[c] = $urandom % 40;
    mem_b_latency[c] = 2 + $urandom % 60;
    mem_r_latency[c] = 4 + $urandom % 60;
    mem_reorder[c] = 1;
  end
  for (int p = 0; p < NumPorts; p++) begin
    link_tx_stall_pct[p] = $urandom % 50;
    link_fc_hdr_window[p] = 2 + $urandom % 16;
    link_fc_data_window[p] = 40 + $urandom % 200;
    link_rate_model[p] = ($urandom % 4) != 0;
  end
  // The MSI stamps are exact only while the doorbell takes AW at once
  dbl_stall_pct = ($urandom % 2) ? 0 : $urandom % 40;
  dbl_b_latency = 2 + $urandom % 30;
endtask

// CPU REQUESTS
// One process issues every request of the round in turn; responses are collected
// from the CPU model's record by ID
task automatic mix_cpu_traffic(int unsigned count);
  for (int i = 0; i < count; i++) begin
    mix_cpu_op_t op;
    bit to;
    longint unsigned acc;
    int unsigned roll = $urandom % 100;
    op.id = 8'(i);
    op.port = $urandom % NumPorts;
    op.beats = 1;
    op.strb = '0;
    op.data = '0;
    op.target = '0;
    if (roll < 30) op.kind = CpuMmioWrite;
    else if (roll < 60) op.kind = CpuMmioRead;
    else if (roll < 75) op.kind = CpuCfgRead;
    else if (roll < 87) op.kind = CpuCfgWrite;
    else if (roll < 95) op.kind = CpuOwnRead;
    else op.kind = CpuOwnWrite;
    case (op.kind)
      CpuMmioWrite: begin
        int unsigned first = $urandom % 32;
        int unsigned last = first + $urandom % (32 - first);
        bit [255:0] data[$];
        bit [31:0] strb[$];
        op.addr = 48'(peer_base(op.port)) + MixedMmioWrite + 48'(32 * ($urandom % 4096));
        op.data = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
        for (int k = first; k <= last; k++) op.strb[k] = 1'b1;
        data.push_back(op.data);
        strb.push_back(op.strb);
        u_cpu.cpu_aw(op.id, op.addr, data, strb, 3'd5, to);
      end
      CpuMmioRead: begin
        op.beats = 1 + $urandom % 4;
        op.addr = 48'(peer_base(op.port)) + MixedMmioRead + 48'(32 * ($urandom % 4096));
        if (op.addr[11:0] + 32 * op.beats > 4096) op.addr = op.addr - 48'(32 * op.beats);
        u_cpu.cpu_ar(op.id, op.addr, op.beats, 3'd5, acc, to);
      end
      CpuCfgRead, CpuCfgWrite: begin
        bit type1 = $urandom % 2;
        bit [11:0] reg_addr = 12'(4 * ($urandom % 1024));
        // Type 0 only to device 0, see the test plan
        op.target = type1 ? {port_sec_bus(op.port) + 8'h1 + 8'($urandom % 4), 5'($urandom % 32), 3'($urandom % 8)}
                          : {port_sec_bus(op.port), 5'd0, 3'($urandom % 8)};
        op.addr = ecam_addr(op.target[15:8], op.target[7:3], op.target[2:0], reg_addr);
        if (op.kind == CpuCfgRead) begin
          u_cpu.cpu_ar(op.id, op.addr, 1, 3'd2, acc, to);
        end else begin
          bit [255:0] data[$];
          bit [31:0] strb[$];
          op.data[32 * op.addr[4:2] +: 32] = $urandom;
          op.strb[4 * op.addr[4:2] +: 4] = 4'hF;
          data.push_back(op.data);
          strb.push_back(op.strb);
          u_cpu.cpu_aw(op.id, op.addr, data, strb, 3'd2, to);
        end
      end
      CpuOwnRead: begin
        op.addr = ecam_addr(8'h00, 5'(op.port), 3'd0, ($urandom % 2) ? 12'h008 : 12'h00C);
        u_cpu.cpu_ar(op.id, op.addr, 1, 3'd2, acc, to);
      end
      default: begin
        // Cache line size of the root port's own header, stored only
        bit [255:0] data[$];
        bit [31:0] strb[$];
        op.addr = ecam_addr(8'h00, 5'(op.port), 3'd0, 12'h00C);
        op.data[32 * op.addr[4:2] +: 32] = {24'h0, 8'($urandom)};
        op.strb[4 * op.addr[4:2] +: 4] = 4'hF;
        data.push_back(op.data);
        strb.push_back(op.strb);
        u_cpu.cpu_aw(op.id, op.addr, data, strb, 3'd2, to);
      end
    endcase
    if (to) cal_scoreboard_pkg::fail($sformatf("mixed: CPU request ID %0d to port %0d not accepted", op.id, op.port));
    mix_ops.push_back(op);
    repeat ($urandom % 40) @(posedge clk);
  end
endtask

// Devices answer configuration writes of their root port with a successful Cpl
int unsigned mix_cfgwr_seen[MaxPorts];

task automatic mix_cfg_write_device();
  for (int p = 0; p < MaxPorts; p++) mix_cfgwr_seen[p] = 0;
  fork
    forever begin
      @(posedge clk);
      for (int p = 0; p < NumPorts; p++) begin
        while (mix_cfgwr_seen[p] < link_tx_rec[p].size()) begin
          cal_tlp t = link_tx_rec[p][mix_cfgwr_seen[p]];
          mix_cfgwr_seen[p]++;
          if (t.hdr[0][31:24] inside {TlpCfgWr0, TlpCfgWr1} && ref_requester_id(t.hdr) == own_id(p)
              && !dev_cfg_silent[p]) begin
            cal_tlp c = new();
            cal_tlp cpls[$];
            c.hdr = ref_cpl_hdr(0, 16'h0000, CplSc, 4, ref_requester_id(t.hdr), ref_tag(t.hdr), 7'h0, 0);
            cpls.push_back(c);
            dev_answer_later(p, dev_edges, cpls);
          end
        end
      end
    end
  join_none
endtask

// Every R and B of the round: exactly one answer per request, data from the device
// or header, and configuration and MMIO writes seen at the ports in order
function automatic void mix_check_cpu();
  cal_tlp writes[MaxPorts][$];
  int unsigned seen_w[MaxPorts];
  for (int p = 0; p < MaxPorts; p++) seen_w[p] = 0;
  foreach (mix_ops[i]) begin
    mix_cpu_op_t op = mix_ops[i];
    string what = $sformatf("mixed round %0d: CPU ID %0d to port %0d", mix_round, op.id, op.port);
    bit may_fail = mix_hit[op.port];
    if (op.kind inside {CpuMmioWrite, CpuCfgWrite, CpuOwnWrite}) begin
      int unsigned count = 0;
      axi_resp_e resp = AxiRespOkay;
      foreach (u_cpu.rec_b_id[k]) begin
        if (u_cpu.rec_b_id[k] == op.id) begin
          count++;
          resp = u_cpu.rec_b_resp[k];
        end
      end
      if (count != 1) begin
        cal_scoreboard_pkg::fail($sformatf("%s: %0d B responses, expected one", what, count));
        continue;
      end
      if (resp != AxiRespOkay && !(may_fail && op.kind != CpuOwnWrite)) begin
        cal_scoreboard_pkg::fail($sformatf("%s: BRESP %0d", what, resp));
      end
      mix_cpu_checked++;
    end else begin
      axi_r_t r[$];
      longint unsigned c[$];
      cpu_r_beats(op.id, r, c);
      if (r.size() != op.beats) begin
        cal_scoreboard_pkg::fail($sformatf("%s: %0d R beats, expected %0d", what, r.size(), op.beats));
        continue;
      end
      foreach (r[b]) begin
        bit [255:0] want = '0;
        bit [255:0] mask = '0;
        bit error_ok = may_fail && op.kind != CpuOwnRead && r[b].resp == AxiRespSlvErr && r[b].data == '1;
        case (op.kind)
          CpuMmioRead: begin
            bit [47:0] line = {op.addr[47:5], 5'b0} + 48'(32 * b);
            for (int k = 0; k < 32; k++) want[8 * k +: 8] = dev_byte(op.port, 64'(line) + 64'(k));
            mask = '1;
          end
          CpuCfgRead: begin
            want[32 * op.addr[4:2] +: 32] = dev_cfg_dword(op.port, op.target, op.addr[11:0]);
            mask[32 * op.addr[4:2] +: 32] = '1;
          end
          default: begin
            want[32 * op.addr[4:2] +: 32] = (op.addr[11:0] == 12'h008) ? 32'h0604_0000 : 32'h0001_0000;
            mask[32 * op.addr[4:2] +: 32] = (op.addr[11:0] == 12'h008) ? 32'hFFFF_FFFF : 32'hFFFF_FF00;
          end
        endcase
        if (!error_ok && (r[b].resp != AxiRespOkay || (r[b].data & mask) != (want & mask)
                          || r[b].last != (b == op.beats - 1))) begin
          cal_scoreboard_pkg::fail($sformatf("%s: R beat %0d resp %0d last %0d data %h, expected OKAY and %h under %h",
                                             what, b, r[b].resp, r[b].last, r[b].data, want, mask));
        end
      end
      mix_cpu_checked++;
    end
  end

  // MMIO and configuration writes leave their port in order, with their data
  for (int p = 0; p < NumPorts; p++) begin
    cal_tlp got[$];
    int unsigned g = 0;
    foreach (dev_req[p][i]) begin
      bit [7:0] ft = dev_req[p][i].hdr[0][31:24];
      if (ref_is_mem_write(dev_req[p][i].hdr) || ft inside {TlpCfgWr0, TlpCfgWr1}) got.push_back(dev_req[p][i]);
    end
    foreach (mix_ops[i]) begin
      mix_cpu_op_t op = mix_ops[i];
      cal_tlp want;
      tlp_hdr_t gh;
      tlp_hdr_t wh;
      bit landed = 0;
      if (op.port != p || !(op.kind inside {CpuMmioWrite, CpuCfgWrite})) continue;
      if (op.kind == CpuMmioWrite) begin
        int unsigned first = 0;
        int unsigned last = 31;
        while (!op.strb[first]) first++;
        while (!op.strb[last]) last--;
        want = make_write(p, 64'(op.addr) + 64'(first), last - first + 1);
        want.hdr[1][31:16] = own_id(p);
        want.data.delete();
        for (int d = first / 4; d <= last / 4; d++) want.data.push_back(op.data[32 * d +: 32]);
      end else begin
        want = new();
        want.hdr = ref_cfg_hdr(1, op.target[15:8] != port_sec_bus(p), op.target, op.addr[11:0], own_id(p), 8'h0,
                               4'hF);
        want.data.push_back(op.data[32 * op.addr[4:2] +: 32]);
      end
      wh = want.hdr;
      wh[1][15:8] = '0;
      // A request to a port that left normal this round may be dropped
      while (g < got.size()) begin
        gh = got[g].hdr;
        gh[1][15:8] = '0;
        if (gh == wh && got[g].data == want.data) begin
          landed = 1;
          g++;
          break;
        end
        if (!mix_hit[p]) break;
        g++;
      end
      if (!landed && !mix_hit[p]) begin
        cal_scoreboard_pkg::fail($sformatf("mixed round %0d: port %0d CPU ID %0d write hdr %h not seen in order (next seen %h)",
                                           mix_round, p, op.id, want.hdr, g < got.size() ? got[g].hdr : '0));
        return;
      end
    end
    if (g != got.size() && !mix_hit[p]) begin
      cal_scoreboard_pkg::fail($sformatf("mixed round %0d: port %0d sent %0d CPU writes, %0d expected", mix_round, p,
                                         got.size(), g));
    end
  end
endfunction

// CONTAINMENT AND LINK EVENTS
// Drops queued completions of a port's devices, whose link is about to go
function automatic void mix_purge_device(int unsigned p);
  for (int i = 0; i < dev_pending_cpl.size(); ) begin
    if (dev_pending_port[i] == p) begin
      dev_pending_port.delete(i);
      dev_pending_due.delete(i);
      dev_pending_cpl.delete(i);
    end else begin
      i++;
    end
  end
endfunction

task automatic mix_quiet_port(int unsigned p);
  mix_hold[p] = 1;
  dev_silent[p] = 1;
  dev_cfg_silent[p] = 1;
  peer_dev_silent[p] = 1;
  mix_purge_device(p);
endtask

task automatic mix_contain_event(int unsigned v, mix_event_e kind);
  string what = $sformatf("mixed round %0d: port %0d event %0d", mix_round, v, kind);
  bit tlp_trigger = kind inside {MixEvMalformed, MixEvFatal, MixEvPoisoned, MixEvSrcValid};
  longint unsigned at;
  bit [31:0] state;
  bit seen;
  cal_tlp t;
  err_type_e cause;

  case (kind)
    MixEvPoisoned: u_apb.apb_write(port_reg(v, 4), 32'hA3 | 32'h04);
    MixEvSrcValid: u_apb.apb_write(port_reg(v, 4), 32'hA3 | 32'h08);
    MixEvLinkDown: u_apb.apb_write(port_reg(v, 4), 32'hA3 | 32'h40);
    default: ;
  endcase
  link_follow_disable[v] = 1;
  mix_hit[v] = 1;

  if (tlp_trigger) begin
    contain_trigger_e trig = (kind == MixEvMalformed) ? TrigMalformed : (kind == MixEvFatal) ? TrigFatal
                           : (kind == MixEvPoisoned) ? TrigPoisoned : TrigSrcValid;
    cause = trigger_cause(trig);
    t = trigger_tlp(v, trig, mix_host_addr(v, mix_round % 2, 64 * ($urandom % 60)));
    mix_hold[v] = 1;
    send(v, t);
    // Traffic behind the trigger, discarded
    for (int i = 0; i < 2; i++) send(v, mix_make(v, MixHostWrite));
    wait_link_disable(v, 4000, seen);
    if (!seen) begin
      cal_scoreboard_pkg::fail($sformatf("%s: no link disable", what));
      return;
    end
    check_disable_delay(v, t, what);
    mix_quiet_port(v);
  end else begin
    // The port's last TLP must be whole before the link goes, so the model and
    // the design agree on what was received
    cause = ErrLinkDown;
    mix_quiet_port(v);
    for (int w = 0; w < 20000 && link_send_q[v].size() != 0; w++) @(posedge clk);
    wait_cycles(40);
    link_want_up[v] = 0;
    cal_scoreboard_pkg::contain_port(v);
    expect_error_nohdr(v, ErrLinkDown);
  end
  wait_cycles(4);
  drop_unsent(v);
  mix_purge_device(v);
  mix_intx[v] = '0;

  wait_port_state(v, PortDrained, 2 * DrainedBound, at, state);

  if (at == 0) begin
    cal_scoreboard_pkg::fail($sformatf("%s: not drained, PORT_STATE 0x%08h", what, state));
    mix_report_waiting();
  end else if (kind != MixEvFlush && state[12:8] != cause) begin
    cal_scoreboard_pkg::fail($sformatf("%s: containment cause %0d, expected %0d", what, state[12:8], cause));
  end
  if (kind == MixEvFlush && link_disable[v]) cal_scoreboard_pkg::fail($sformatf("%s: link disable set", what));

  // Requests sent before the flush are never answered, and nothing leaves the port
  // until it is normal again, so the devices serve from here. Taken later, the mark
  // would also skip a request sent in the first cycles after the release.
  dev_served[v] = link_tx_rec[v].size();
  peer_dev_served[v] = link_tx_rec[v].size();
  mix_cfgwr_seen[v] = link_tx_rec[v].size();
  dev_silent[v] = 0;
  dev_cfg_silent[v] = 0;
  peer_dev_silent[v] = 0;

  if (kind == MixEvFlush) cal_scoreboard_pkg::release_at_link_up[v] = 1;
  if (kind inside {MixEvLinkDown, MixEvFlush}) link_want_up[v] = 1;
  if (kind != MixEvFlush) release_and_check(v, what);
  wait_port_state(v, PortNormal, 8000, at, state);
  if (at == 0) cal_scoreboard_pkg::fail($sformatf("%s: not normal again, PORT_STATE 0x%08h", what, state));
  cal_scoreboard_pkg::release_port(v);
  u_apb.apb_write(port_reg(v, 4), 32'hA3);
  mix_hold[v] = 0;
endtask

// What the models still wait for, printed when a port does not drain
function automatic void mix_report_waiting();
  for (int c = 0; c < NumChannels; c++) begin
    for (int p = 0; p < NumPorts; p++) begin
      if (cal_scoreboard_pkg::exp_write[c][p].size() != 0 || cal_scoreboard_pkg::open_aw[c][p].size() != 0
          || cal_scoreboard_pkg::exp_read[c][p].size() != 0) begin
        $display("  chan %0d port %0d: %0d writes not issued, %0d without B, %0d reads not issued", c, p,
                 cal_scoreboard_pkg::exp_write[c][p].size(), cal_scoreboard_pkg::open_aw[c][p].size(),
                 cal_scoreboard_pkg::exp_read[c][p].size());
      end
    end
  end
  for (int p = 0; p < NumPorts; p++) begin
    $display("  port %0d: %0d MSIs and %0d TLPs expected, %0d optional, %0d queued to send, link up %0d, disable %0d, freeze %0d",
             p, cal_scoreboard_pkg::exp_msi[p].size(), cal_scoreboard_pkg::exp_tx[p].size(),
             cal_scoreboard_pkg::may_tx[p].size(), link_send_q[p].size(), link_up[p], link_disable[p],
             link_fc_freeze[p]);
    for (int i = 0; i < cal_scoreboard_pkg::exp_tx[p].size() && i < 4; i++) begin
      $display("    expected out hdr %h from %0d", cal_scoreboard_pkg::exp_tx[p][i].hdr, cal_scoreboard_pkg::exp_tx_src[p][i]);
    end
    for (int i = 0; i < cal_scoreboard_pkg::port_writes[p].size() && i < 6; i++) begin
      cal_axi_exp w = cal_scoreboard_pkg::port_writes[p][i];
      $display("    write seq %0d dest %0d ro %0d AW %0d at %0d, B %0d", w.seq, w.chan, w.ro, w.aw_seen, w.aw_cycle, w.b_seen);
    end
  end
  $display("  %0d URs owed, %0d open peer reads, %0d CPU requests issued", cal_scoreboard_pkg::contain_outstanding(0),
           cal_scoreboard_pkg::peer_slots.size(), mix_ops.size());
endfunction

// CONTROL
// All APB traffic of a round runs here, one access at a time
task automatic mix_control(mix_event_e kind, int unsigned victim);
  bit [31:0] status;
  wait_cycles(100 + $urandom % 300);
  if (mix_stage >= 3) begin
    longint unsigned start = cal_scoreboard_pkg::now;
    int unsigned polls = 0;
    mix_cam_group(mix_round + 1);
    u_apb.apb_write(RegCamCtrl, 32'h1);
    do begin
      u_apb.apb_read(RegCamCtrl, status);
      polls++;
    end while (status[0] && polls < 4000);
    if (status[0]) cal_scoreboard_pkg::fail($sformatf("mixed round %0d: CAM commit stayed busy", mix_round));
    $display("mixed round %0d: CAM group rewritten and committed in %0d cycles under traffic", mix_round,
             cal_scoreboard_pkg::now - start);
  end
  if (kind != MixEvNone) begin
    wait_cycles($urandom % 400);
    mix_contain_event(victim, kind);
  end
  mix_control_done = 1;
endtask

// EVENT LOG
// Every entry's nanoseconds are floor(cycles x 25 / 9). Errors found by the receive
// checks are stamped three cycles after the TLP's last beat, MSIs in the cycle
// their doorbell AW is first offered while the doorbell takes AW at once, and
// containment and release in the first cycle with link disable high and low.
task automatic mix_check_events(int unsigned offer_first, bit exact_msi);
  int unsigned offer = offer_first;
  bit [31:0] lost;
  for (int i = 0; i < 400; i++) begin
    cal_event_rec_t ev;
    bit valid;
    event_pop(ev, valid);
    if (!valid) break;
    mix_events_checked++;
    if (ev.ns != ref_ns(ev.cycles)) begin
      cal_scoreboard_pkg::fail($sformatf("mixed round %0d: event %0d of %0d cycles stamped %0d ns, expected %0d",
                                         mix_round, i, ev.cycles, ev.ns, ref_ns(ev.cycles)));
    end
    if (ev.kind == EventMsi && exact_msi) begin
      bit found = 0;
      while (offer < dbl_offer_cycle.size()) begin
        bit [63:0] stamp = ref_counter(ref_msi_event_cycle(dbl_offer_cycle[offer]), reset_cycle);
        offer++;
        if (stamp == ev.cycles) begin
          found = 1;
          break;
        end
      end
      if (!found) begin
        cal_scoreboard_pkg::fail($sformatf("mixed round %0d: MSI event at %0d cycles matches no doorbell AW offer",
                                           mix_round, ev.cycles));
      end
    end
    if (ev.kind inside {EventContain, EventRelease}) begin
      bit found = 0;
      if (ev.kind == EventContain) begin
        for (int k = 0; k < mix_disable_rise[ev.port].size(); k++) begin
          if (ref_counter(mix_disable_rise[ev.port][k], reset_cycle) == ev.cycles) found = 1;
        end
      end else begin
        for (int k = 0; k < mix_disable_fall[ev.port].size(); k++) begin
          if (ref_counter(mix_disable_fall[ev.port][k], reset_cycle) == ev.cycles) found = 1;
        end
      end
      if (!found) begin
        cal_scoreboard_pkg::fail($sformatf("mixed round %0d: port %0d event kind %0d stamped %0d cycles, not at a link disable edge",
                                           mix_round, ev.port, ev.kind, ev.cycles));
      end
    end
    if (ev.kind == EventError && ev.detail inside {ErrMalformed, ErrPoisoned, ErrSrcValid, ErrMsgCor,
                                                   ErrMsgNonFatal, ErrMsgFatal}) begin
      bit found = 0;
      foreach (cal_scoreboard_pkg::exp_err[k]) begin
        cal_tlp t = cal_scoreboard_pkg::exp_err[k];
        if (t.port == ev.port && cal_scoreboard_pkg::exp_err_type[k] == ev.detail
            && ref_counter(ref_error_event_cycle(t.cycle), reset_cycle) == ev.cycles) found = 1;
      end
      if (!found) begin
        cal_scoreboard_pkg::fail($sformatf("mixed round %0d: port %0d error %0d stamped %0d cycles, no such TLP",
                                           mix_round, ev.port, ev.detail, ev.cycles));
      end
    end
  end
  sample_time(0, 0);
  u_apb.apb_read(RegEventLost, lost);
  if (lost != 0) $display("mixed round %0d: %0d events lost, as the log allows", mix_round, lost[15:0]);
  u_apb.apb_write(RegEventLost, 32'h0);
endtask

// Every port is normal again, and its INTx state is what the model has let through
task automatic mix_check_intx();
  bit [31:0] value;
  bit [3:0] any = '0;
  for (int p = 0; p < NumPorts; p++) begin
    read_port_state(p, value);
    if (value[1:0] != PortNormal || value[4]) begin
      cal_scoreboard_pkg::fail($sformatf("mixed round %0d: port %0d PORT_STATE 0x%08h at the end of the round",
                                         mix_round, p, value));
    end
  end
  u_apb.apb_read(16'h300C, value);
  for (int p = 0; p < NumPorts && mix_stage >= 2; p++) begin
    any |= mix_intx[p];
    if (value[4 * p +: 4] != mix_intx[p]) begin
      cal_scoreboard_pkg::fail($sformatf("mixed round %0d: port %0d INTx state %h, expected %h", mix_round, p,
                                         value[4 * p +: 4], mix_intx[p]));
    end
  end
  if (intx != any) cal_scoreboard_pkg::fail($sformatf("mixed round %0d: intx_o %h, expected %h", mix_round, intx, any));
endtask

// ROUND
task automatic mix_run_round(int unsigned per_port);
  mix_event_e kind = MixEvNone;
  int unsigned victim = $urandom % NumPorts;
  int unsigned offer_first = dbl_offer_cycle.size();
  int unsigned cpu_count = (mix_stage >= 2) ? 8 + per_port / 4 : 0;
  bit exact_msi;
  longint unsigned round_start = cal_scoreboard_pkg::now;

  mix_round_stalls();
  exact_msi = dbl_stall_pct == 0;
  if (mix_stage >= 4) kind = mix_event_e'(1 + $urandom % (MixEvCount - 1));
  for (int p = 0; p < MaxPorts; p++) begin
    mix_left[p] = (p < NumPorts) ? per_port : 0;
    mix_hit[p] = 0;
    mix_no_errors[p] = 0;
  end
  // The victim's own random errors would trip the trigger enabled for it
  if (kind inside {MixEvPoisoned, MixEvSrcValid}) mix_no_errors[victim] = 1;
  u_cpu.rec_clear();
  mix_ops.delete();
  mix_traffic_done = 0;
  mix_control_done = 0;
  for (int p = 0; p < NumPorts; p++) mix_dev[p] = 1 + mix_round;
  $display("mixed round %0d: %0d TLPs a port, %0d CPU requests, event %0d on port %0d, doorbell stall %0d%%",
           mix_round, per_port, cpu_count, kind, victim, dbl_stall_pct);

  fork
    mix_generate();
    if (cpu_count != 0) mix_cpu_traffic(cpu_count);
    mix_control(kind, victim);
    mix_stall_driver();
  join_none
  // Generator, CPU and control finish; then the stall driver is told to stop
  begin
    bit busy = 1;
    while (busy) begin
      @(posedge clk);
      busy = 0;
      for (int p = 0; p < NumPorts; p++) if (mix_left[p] != 0 || mix_hold[p]) busy = 1;
      if (mix_ops.size() < cpu_count || !mix_control_done) busy = 1;
      if (cal_scoreboard_pkg::now > round_start + 400000) begin
        cal_scoreboard_pkg::fail($sformatf("mixed round %0d: traffic not sent within 400000 cycles", mix_round));
        for (int p = 0; p < NumPorts; p++) begin
          $display("port %0d: %0d TLPs left, %0d queued, link up %0d, link disable %0d", p, mix_left[p],
                   link_send_q[p].size(), link_up[p], link_disable[p]);
          mix_left[p] = 0;
        end
        break;
      end
    end
  end
  mix_traffic_done = 1;
  wait_idle(200000);


  // CPU answers, then the registers
  if (cpu_count != 0) begin
    bit [7:0] rd[$];
    bit [7:0] wr[$];
    bit done_r;
    bit done_b;
    foreach (mix_ops[i]) begin
      if (mix_ops[i].kind inside {CpuMmioWrite, CpuCfgWrite, CpuOwnWrite}) wr.push_back(mix_ops[i].id);
      else rd.push_back(mix_ops[i].id);
    end
    wait_cpu_r(rd, 40000, done_r);
    wait_cpu_b(wr, 40000, done_b);
    wait_cycles(100);
    mix_check_cpu();
  end
  mix_check_intx();
  mix_check_events(offer_first, exact_msi);
  check_credits_returned();
  check_error_log(1);
  own_req_clear();
  for (int p = 0; p < NumPorts; p++) dev_req[p].delete();
endtask

task automatic test_mixed_random();
  int unsigned txns;
  int unsigned rounds;
  if (!$value$plusargs("mixed_stage=%d", mix_stage)) mix_stage = 4;
  if (!$value$plusargs("mixed_txns=%d", txns)) txns = MixedTxnsDefault;
  if (!$value$plusargs("mixed_rounds=%d", rounds)) rounds = MixedRoundsDefault;
  if (rounds == 0) rounds = 1;
  $display("mixed: stage %0d, %0d TLPs a port in %0d rounds", mix_stage, txns, rounds);
  if (!$test$plusargs("max_cycles")) max_cycles = DefaultMaxCycles + 4000 * longint'(txns);

  cpu_setup();
  dev_start();
  peer_dev_start();
  mix_cfg_write_device();
  // Partner credits are finite on most ports from the start, before any TLP leaves
  for (int p = 0; p < NumPorts; p++) link_fc_infinite[p] = ($urandom % 3) == 0;
  for (int p = 0; p < MaxPorts; p++) begin
    mix_dev[p] = 1;
    mix_host_tag[p] = 0;
    mix_peer_tag[p] = 0;
    mix_hold[p] = 0;
    mix_intx[p] = '0;
  end
  foreach (mix_counts[k]) mix_counts[k] = 0;
  mix_events_checked = 0;
  mix_cpu_checked = 0;
  u_apb.apb_write(RegCplTimeout, 32'd200);
  mix_cam_fixed();
  mix_cam_group(0);
  mix_cam_group(1);
  cam_commit();
  mix_ptm_start();

  for (mix_round = 0; mix_round < rounds; mix_round++) begin
    mix_run_round((txns + rounds - 1) / rounds);
  end
  mix_ptm_finish();
  $display("mixed: %0d host writes, %0d host reads, %0d peer writes, %0d peer reads, %0d MSIs, %0d INTx",
           mix_counts[MixHostWrite], mix_counts[MixHostRead], mix_counts[MixPeerWrite], mix_counts[MixPeerRead],
           mix_counts[MixMsi], mix_counts[MixIntx]);
  $display("mixed: %0d error messages, %0d bad TLPs, %0d CPU answers and %0d events checked", mix_counts[MixErrMsg],
           mix_counts[MixError], mix_cpu_checked, mix_events_checked);
endtask
