// CPU PATH AND EVENT LOG HELPERS
localparam bit [15:0] RegEventCtrl = 16'h4030;
localparam bit [15:0] RegEventStatus = 16'h4034;
localparam bit [15:0] RegEventLost = 16'h4038;
localparam bit [15:0] RegEventPop = 16'h403C;
localparam bit [15:0] RegEventInfo = 16'h4040;

// Own requests as they leave each port, with the cycle of their first beat
longint unsigned own_req_cycle[MaxPorts][$];
tlp_hdr_t        own_req_hdr[MaxPorts][$];

always @(posedge clk) begin
  if (rst_n) begin
    for (int p = 0; p < NumPorts; p++) begin
      if (link_tx[p].valid && link_tx_ready[p] && link_tx[p].sop && ref_class(link_tx[p].hdr) != ClassCpl
          && ref_requester_id(link_tx[p].hdr) == cfg.port_id(p)) begin
        own_req_cycle[p].push_back(cal_scoreboard_pkg::now + 1);
        own_req_hdr[p].push_back(link_tx[p].hdr);
      end
    end
  end
end

function automatic void own_req_clear();
  for (int p = 0; p < MaxPorts; p++) begin
    own_req_cycle[p].delete();
    own_req_hdr[p].delete();
  end
endfunction

// Index of the latest own read whose address matches, -1 when none has left
function automatic int own_req_find(int unsigned p, bit [63:0] addr);
  for (int i = own_req_hdr[p].size() - 1; i >= 0; i--) begin
    if (ref_is_mem_read(own_req_hdr[p][i]) && ref_addr(own_req_hdr[p][i]) == {addr[63:2], 2'b00}) return i;
  end
  return -1;
endfunction

task automatic wait_own_req(int unsigned p, bit [63:0] addr, int unsigned timeout, output int index);
  int unsigned waited = 0;
  index = own_req_find(p, addr);
  while (index < 0 && waited < timeout) begin
    @(posedge clk);
    waited++;
    index = own_req_find(p, addr);
  end
endtask

// One completion for a request, with status and, for a successful read, data from the device image
function automatic cal_tlp own_cpl(int unsigned p, tlp_hdr_t req, cpl_status_e status);
  cal_tlp c = new();
  bit [7:0] ft = req[0][31:24];
  bit cfg_req = ft inside {TlpCfgRd0, TlpCfgRd1, TlpCfgWr0, TlpCfgWr1};
  if (status == CplSc && !cfg_req) begin
    cal_tlp cpls[$];
    cal_tlp r = new();
    r.hdr = req;
    dev_read_cpls(p, r, cpls);
    return cpls[0];
  end
  c.hdr = ref_cpl_hdr(status == CplSc, port_rid(p), status, cfg_req ? 4 : ref_byte_count(req),
                      ref_requester_id(req), ref_tag(req),
                      cfg_req ? 7'h0 : 7'(ref_addr(req) + 64'(ref_first_offset(ref_first_be(req)))),
                      status == CplSc ? 1 : 0);
  if (status == CplSc) c.data.push_back(dev_cfg_dword(p, req[2][31:16], req[2][11:0]));
  return c;
endfunction

// A one-beat TLP whose beat the design takes in the given cycle. The link model
// starts a waiting TLP at the next edge and the design takes its beat at the edge
// after, so the push happens two edges early. The port must not be paced.
task automatic place_tlp(int unsigned p, cal_tlp c, longint unsigned arrival);
  @(negedge clk);
  if (cycle + 2 > arrival) begin
    cal_scoreboard_pkg::fail($sformatf("port %0d: TLP for cycle %0d placed too late (now %0d)", p, arrival,
                                       cycle));
    return;
  end
  while (cycle + 2 < arrival) @(negedge clk);
  send(p, c);
endtask

// Last R beat of the AXI reads of one ID, in order of arrival
function automatic int cpu_r_list(bit [7:0] id, ref axi_r_t beats[$], ref longint unsigned cycles[$]);
  cpu_r_beats(id, beats, cycles);
  return beats.size();
endfunction

// ERROR REGISTERS
task automatic read_err_count(int unsigned p, err_type_e e, output int unsigned count);
  bit [31:0] value;
  u_apb.apb_read(err_reg(p, 32'h80 + 4 * e), value);
  count = value[15:0];
endtask

task automatic read_err_log(int unsigned p, output bit [31:0] info, output tlp_hdr_t hdr);
  bit [31:0] value;
  u_apb.apb_read(err_reg(p, 32'h10), info);
  for (int d = 0; d < 4; d++) begin
    u_apb.apb_read(err_reg(p, 32'h14 + 4 * d), value);
    hdr[d] = value;
  end
endtask

task automatic clear_err(int unsigned p);
  u_apb.apb_write(err_reg(p, 32'h00), 32'hFFFF_FFFF);
  for (int e = 1; e < NumErrTypes; e++) u_apb.apb_write(err_reg(p, 32'h80 + 4 * e), 32'h0);
endtask

// Every counter of the port is zero except the listed types, which hold one each
task automatic check_err_counts(int unsigned p, err_type_e want[$], string what);
  for (int e = 1; e < NumErrTypes; e++) begin
    int unsigned count;
    int unsigned expected = 0;
    foreach (want[i]) if (want[i] == e) expected++;
    read_err_count(p, err_type_e'(e), count);
    if (count != expected) begin
      cal_scoreboard_pkg::fail($sformatf("%s: port %0d error count of type %0d is %0d, expected %0d", what, p, e,
                                         count, expected));
    end
  end
endtask

// First-error log holds the type, port and header given
task automatic check_err_log_entry(int unsigned p, err_type_e e, tlp_hdr_t hdr, string what);
  bit [31:0] info;
  tlp_hdr_t got;
  read_err_log(p, info, got);
  if (!info[0] || !info[1] || info[12:8] != e || info[18:16] != 3'(p)) begin
    cal_scoreboard_pkg::fail($sformatf("%s: port %0d LOG_INFO 0x%08h, expected valid with header, type %0d", what,
                                       p, info, e));
  end else if (got != hdr) begin
    cal_scoreboard_pkg::fail($sformatf("%s: port %0d LOG_HDR %h, expected %h", what, p, got, hdr));
  end
endtask

// EVENT LOG
typedef struct {
  event_type_e     kind;
  int unsigned     port;
  bit [15:0]       detail;
  bit [63:0]       cycles;
  bit [66:0]       ns;
} cal_event_rec_t;

// Head entry, then pop; false when no entry reaches the head within the poll limit
task automatic event_pop(output cal_event_rec_t ev, output bit valid);
  bit [31:0] status;
  bit [31:0] info;
  bit [31:0] lo;
  bit [31:0] mid;
  bit [31:0] hi;
  int unsigned polls = 0;
  do begin
    u_apb.apb_read(RegEventStatus, status);
    polls++;
  end while (!status[8] && polls < 20);
  valid = status[8];
  if (!valid) return;
  u_apb.apb_read(RegEventInfo, info);
  ev.kind = event_type_e'(info[1:0]);
  ev.port = info[6:4];
  ev.detail = info[31:16];
  if (!info[8]) cal_scoreboard_pkg::fail($sformatf("event head: EVENT_INFO 0x%08h without its valid bit", info));
  u_apb.apb_read(16'h4050, lo);
  u_apb.apb_read(16'h4054, hi);
  ev.cycles = {hi, lo};
  u_apb.apb_read(16'h4044, lo);
  u_apb.apb_read(16'h4048, mid);
  u_apb.apb_read(16'h404C, hi);
  ev.ns = {hi[2:0], mid, lo};
  u_apb.apb_write(RegEventPop, 32'h0);
endtask

// Cycle in which each doorbell AW is first offered
longint unsigned dbl_offer_cycle[$];
bit              dbl_aw_waiting;

always @(posedge clk) begin
  if (!rst_n) begin
    dbl_aw_waiting <= 1'b0;
  end else if (dbl_awvalid) begin
    if (!dbl_aw_waiting) dbl_offer_cycle.push_back(cal_scoreboard_pkg::now + 1);
    dbl_aw_waiting <= !dbl_awready;
  end else begin
    dbl_aw_waiting <= 1'b0;
  end
end

