// ORDERING TEST HELPERS
localparam longint unsigned OrderSlotWait = 100;   // cycles from a free read slot or a credit grant to issue

// Inbound read slots per port in each build
function automatic int unsigned order_read_slots();
  return (Build == BuildLarge) ? 32 : 16;
endfunction

// Host address on a given channel: the index-th page of that channel above HostBase
function automatic bit [63:0] order_host_addr(int unsigned chan, int unsigned index, int unsigned offset = 0);
  bit [35:0] first = HostBase[47:12];
  bit [35:0] skew = 36'((chan + NumChannels - int'(first % 36'(NumChannels))) % NumChannels);
  bit [35:0] page = first + skew + 36'(NumChannels * index);
  return {16'h0, page, 12'h0} + 64'(offset);
endfunction

// CHANNEL MONITORS
// Handshake cycles per channel, in the scoreboard's cycle count
bit              order_monitor_on;
longint unsigned order_aw_cycle[MaxChannels][$];
longint unsigned order_b_cycle[MaxChannels][$];
longint unsigned order_ar_cycle[MaxChannels][$];
bit [47:0]       order_ar_addr[MaxChannels][$];
int unsigned     order_max_open[MaxChannels];        // most writes between AW and B at any cycle

// Writes that must be in host memory when the next doorbell AW is seen
cal_tlp          order_msi_watch[$];
int unsigned     order_msi_b_due[MaxChannels];       // Bs each channel must have returned by then
int unsigned     order_msi_seen;

task automatic order_monitor_start();
  for (int c = 0; c < MaxChannels; c++) begin
    order_aw_cycle[c].delete();
    order_b_cycle[c].delete();
    order_ar_cycle[c].delete();
    order_ar_addr[c].delete();
    order_max_open[c] = 0;
    order_msi_b_due[c] = 0;
  end
  order_msi_watch.delete();
  order_msi_seen = 0;
  order_monitor_on = 1;
endtask

always @(posedge clk) begin
  if (rst_n && order_monitor_on) begin
    // A B in the same cycle as the doorbell AW does not count for it
    if (dbl_awvalid && dbl_awready) order_check_msi_visible();
    for (int c = 0; c < NumChannels; c++) begin
      int open;
      if (mem_awvalid[c] && mem_awready[c]) order_aw_cycle[c].push_back(cal_scoreboard_pkg::now);
      if (mem_bvalid[c] && mem_bready[c]) order_b_cycle[c].push_back(cal_scoreboard_pkg::now);
      if (mem_arvalid[c] && mem_arready[c]) begin
        order_ar_cycle[c].push_back(cal_scoreboard_pkg::now);
        order_ar_addr[c].push_back(mem_ar[c].addr);
      end
      open = order_aw_cycle[c].size() - order_b_cycle[c].size();
      if (open > int'(order_max_open[c])) order_max_open[c] = open;
    end
  end
end

// At the doorbell AW every watched write is in the memory image and every channel
// has answered the writes sent before the MSI
function automatic void order_check_msi_visible();
  order_msi_seen++;
  for (int c = 0; c < NumChannels; c++) begin
    if (order_b_cycle[c].size() < order_msi_b_due[c]) begin
      cal_scoreboard_pkg::fail($sformatf("MSI %0d: doorbell AW with %0d of %0d Bs returned on channel %0d",
                                         order_msi_seen, order_b_cycle[c].size(), order_msi_b_due[c], c));
    end
  end
  foreach (order_msi_watch[i]) begin
    cal_tlp t = order_msi_watch[i];
    bit [63:0] addr = ref_addr(t.hdr);
    int unsigned len = ref_length(t.hdr);
    int unsigned wrong = 0;
    for (int d = 0; d < len; d++) begin
      bit [3:0] be = (d == 0) ? ref_first_be(t.hdr) : ((d == len - 1) ? ref_last_be(t.hdr) : 4'hF);
      for (int k = 0; k < 4; k++) begin
        bit [63:0] byte_addr = addr + 64'(4 * d + k);
        int unsigned c = ref_channel(byte_addr);
        bit [47:0] chan_addr = ref_chan_addr(byte_addr);
        if (!be[k]) continue;
        if (!mem_image[c].exists(chan_addr) || mem_image[c][chan_addr] != t.data[d][8 * k +: 8]) wrong++;
      end
    end
    if (wrong != 0) begin
      cal_scoreboard_pkg::fail($sformatf("MSI %0d: doorbell AW while write seq %0d at 0x%0h has %0d bytes not in memory",
                                         order_msi_seen, t.seq, addr, wrong));
    end
  end
  order_msi_watch.delete();
endfunction

// WAITS
task automatic order_wait_aw(int unsigned chan, int unsigned count, int unsigned timeout, string what);
  int unsigned waited = 0;
  while (order_aw_cycle[chan].size() < count && waited < timeout) begin
    @(posedge clk);
    waited++;
  end
  if (order_aw_cycle[chan].size() < count) begin
    cal_scoreboard_pkg::fail($sformatf("%s: %0d of %0d AWs on channel %0d within %0d cycles", what,
                                       order_aw_cycle[chan].size(), count, chan, timeout));
  end
endtask

task automatic order_wait_b(int unsigned chan, int unsigned count, int unsigned timeout, string what);
  int unsigned waited = 0;
  while (order_b_cycle[chan].size() < count && waited < timeout) begin
    @(posedge clk);
    waited++;
  end
  if (order_b_cycle[chan].size() < count) begin
    cal_scoreboard_pkg::fail($sformatf("%s: %0d of %0d Bs on channel %0d within %0d cycles", what,
                                       order_b_cycle[chan].size(), count, chan, timeout));
  end
endtask

task automatic order_wait_reads(int unsigned count, int unsigned timeout, string what);
  int unsigned waited = 0;
  while (cal_scoreboard_pkg::reads_checked < count && waited < timeout) begin
    @(posedge clk);
    waited++;
  end
  if (cal_scoreboard_pkg::reads_checked < count) begin
    cal_scoreboard_pkg::fail($sformatf("%s: %0d of %0d host reads issued within %0d cycles", what,
                                       cal_scoreboard_pkg::reads_checked, count, timeout));
  end
endtask

// Index in the port's TX record of the first TLP of a class, from a start index; -1 when none
function automatic int order_tx_find(int unsigned port, tlp_class_e cls, int unsigned from = 0);
  for (int i = from; i < link_tx_rec[port].size(); i++) begin
    if (ref_class(link_tx_rec[port][i].hdr) == cls) return i;
  end
  return -1;
endfunction

task automatic order_wait_tx(int unsigned port, tlp_class_e cls, int unsigned timeout, output int index);
  int unsigned waited = 0;
  index = order_tx_find(port, cls);
  while (index < 0 && waited < timeout) begin
    @(posedge clk);
    waited++;
    index = order_tx_find(port, cls);
  end
endtask

// AR cycle of a read at a channel address, 0 when it has not issued
function automatic longint unsigned order_ar_at(int unsigned chan, bit [47:0] chan_addr);
  foreach (order_ar_addr[chan][i]) if (order_ar_addr[chan][i] == chan_addr) return order_ar_cycle[chan][i];
  return 0;
endfunction

// Read slots filled by reads whose R data the channel holds; the slot count is taken
// from the build, and a further read that issues while they are held is an error
task automatic order_fill_read_slots(int unsigned port, int unsigned chan);
  int unsigned slots = order_read_slots();
  mem_hold_r[chan] = 1;
  for (int i = 0; i < slots; i++) send(port, make_read(port, order_host_addr(chan, 16 + i), 64, 8'(i)));
  order_wait_reads(slots, 5000, "read slot fill");
endtask

// Releases the held R data and checks that the read at chan_addr issues within
// OrderSlotWait cycles of the first completion of the held reads leaving the port.
// A slot is free by then at the latest, because the free slot itself is not seen
// at the ports.
task automatic order_release_slots(int unsigned port, int unsigned fill_chan, int unsigned chan,
                                   bit [47:0] chan_addr, string what);
  longint unsigned released;
  longint unsigned issued;
  longint unsigned freed;
  int unsigned earlier = link_tx_rec[port].size();
  int unsigned waited = 0;
  mem_hold_r[fill_chan] = 0;
  released = cal_scoreboard_pkg::now;
  while (order_ar_at(chan, chan_addr) == 0 && waited < 4000) begin
    @(posedge clk);
    waited++;
  end
  issued = order_ar_at(chan, chan_addr);
  if (issued == 0) begin
    cal_scoreboard_pkg::fail($sformatf("%s: held read never issued after the slots were released at cycle %0d",
                                       what, released));
    return;
  end
  // A read that issues before any completion has left found a slot freed earlier
  freed = (link_tx_rec[port].size() > earlier) ? link_tx_rec[port][earlier].cycle : issued;
  if (freed > issued) freed = issued;
  $display("%s: R released at %0d, first completion out at %0d, held read issued at %0d", what, released, freed,
           issued);
  if (issued > freed + OrderSlotWait) begin
    cal_scoreboard_pkg::fail($sformatf("%s: held read issued %0d cycles after the first free slot, limit %0d", what,
                                       issued - freed, OrderSlotWait));
  end
endtask

// CPU write of one full 32-byte beat
task automatic order_cpu_write(bit [7:0] id, bit [47:0] addr, bit [255:0] value);
  bit [255:0] data[$];
  bit [31:0] strb[$];
  bit to;
  data.push_back(value);
  strb.push_back('1);
  u_cpu.cpu_aw(id, addr, data, strb, 3'd5, to);
  if (to) cal_scoreboard_pkg::fail($sformatf("MMIO write ID %0d: AW or W not accepted", id));
endtask

function automatic bit [255:0] order_random_beat();
  return {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
endfunction

// One-beat R of a CPU read against the expected data
function automatic void order_check_cpu_read(bit [7:0] id, bit [255:0] want, string what);
  axi_r_t r[$];
  longint unsigned c[$];
  cpu_r_beats(id, r, c);
  if (r.size() != 1) begin
    cal_scoreboard_pkg::fail($sformatf("%s: CPU read ID %0d has %0d R beats, expected 1", what, id, r.size()));
  end else if (r[0].resp != AxiRespOkay || r[0].data != want) begin
    cal_scoreboard_pkg::fail($sformatf("%s: CPU read ID %0d resp %0d data %h, expected OKAY with %h", what, id,
                                       r[0].resp, r[0].data, want));
  end
endfunction

// Root port's own requests of one class at a port's TX, in order
function automatic int order_count_own(int unsigned port, bit write);
  int n = 0;
  foreach (link_tx_rec[port][i]) begin
    cal_tlp t = link_tx_rec[port][i];
    if (ref_class(t.hdr) == ClassCpl || ref_requester_id(t.hdr) != own_id(port)) continue;
    if (write ? ref_is_mem_write(t.hdr) : ref_is_mem_read(t.hdr)) n++;
  end
  return n;
endfunction
