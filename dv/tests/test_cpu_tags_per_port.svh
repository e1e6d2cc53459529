// Every port holds all its outbound tags at once with one-dword MMIO reads
task automatic test_cpu_tags_per_port();
  int unsigned tags = build_tags(Build);
  int unsigned ids_per_port = 8;
  bit [7:0] ids[$];
  bit [47:0] exp_addr[bit [7:0]][$];   // per AXI ID, in AR order
  bit [31:0] exp_data[bit [7:0]][$];
  int unsigned port_of[bit [7:0]];
  bit stalled = 0;
  bit done;
  int unsigned waited;

  cpu_setup();
  own_req_clear();
  dev_start();
  // Completions are held until every tag is out
  for (int p = 0; p < NumPorts; p++) dev_delay[p] = 1000000;

  // One-dword reads, spread over the byte lanes, each with its own dword in the device image
  for (int k = 0; k < tags && !stalled; k++) begin
    for (int p = 0; p < NumPorts && !stalled; p++) begin
      bit [7:0] id = 8'(ids_per_port * p + k % ids_per_port);
      bit [47:0] addr = 48'(peer_base(p)) + 48'(32'h80 * k + 4 * (k % 8));
      bit [31:0] value = {8'(p), 8'(k), 8'hC3, 8'(~k)};
      bit to;
      longint unsigned acc;
      for (int b = 0; b < 4; b++) dev_mem[p][64'(addr) + 64'(b)] = value[8 * b +: 8];
      u_cpu.cpu_ar(id, addr, 1, 3'd2, acc, to);
      if (to) begin
        cal_scoreboard_pkg::fail($sformatf("port %0d read %0d (ID %0d): AR not accepted with %0d reads out", p, k,
                                           id, k * NumPorts + p));
        stalled = 1;
        break;
      end
      if (!exp_addr.exists(id)) ids.push_back(id);
      exp_addr[id].push_back(addr);
      exp_data[id].push_back(value);
      port_of[id] = p;
    end
  end

  // Every tag of every port is out before any completion returns
  waited = 0;
  forever begin
    bit all = 1;
    for (int p = 0; p < NumPorts; p++) if (own_req_hdr[p].size() < tags) all = 0;
    if (all || waited > 4000) break;
    @(posedge clk);
    waited++;
  end
  for (int p = 0; p < NumPorts; p++) begin
    bit [7:0] tag_seen[bit [7:0]];
    if (own_req_hdr[p].size() != tags) begin
      cal_scoreboard_pkg::fail($sformatf("port %0d: %0d reads outstanding at the link, expected %0d", p,
                                         own_req_hdr[p].size(), tags));
    end
    foreach (own_req_hdr[p][i]) begin
      bit [7:0] tag = ref_tag(own_req_hdr[p][i]);
      if (!ref_is_mem_read(own_req_hdr[p][i]) || ref_length(own_req_hdr[p][i]) != 1) begin
        cal_scoreboard_pkg::fail($sformatf("port %0d: request %h is not a one-dword read", p, own_req_hdr[p][i]));
      end
      if (tag_seen.exists(tag)) begin
        cal_scoreboard_pkg::fail($sformatf("port %0d: tag 0x%02h used by two outstanding reads", p, tag));
      end
      tag_seen[tag] = 1;
    end
  end
  $display("cpu_tags_per_port: %0d reads accepted, requests outstanding per port: %0d (tags %0d)",
           u_cpu.rec_ar_id.size(), own_req_hdr[0].size(), tags);

  // Release the held completions in a shuffled order
  begin
    int unsigned n = dev_pending_cpl.size();
    for (int i = n - 1; i > 0; i--) begin
      int unsigned j = $urandom_range(i, 0);
      int unsigned port_tmp = dev_pending_port[i];
      cal_tlp cpl_tmp = dev_pending_cpl[i];
      dev_pending_port[i] = dev_pending_port[j];
      dev_pending_cpl[i] = dev_pending_cpl[j];
      dev_pending_port[j] = port_tmp;
      dev_pending_cpl[j] = cpl_tmp;
    end
    for (int i = 0; i < n; i++) dev_pending_due[i] = dev_edges;
  end

  // Every read of every ID answered, since each ID carries several reads
  waited = 0;
  done = 0;
  while (!done && waited < 20000) begin
    done = 1;
    foreach (ids[i]) if (cpu_r_count(ids[i]) < exp_addr[ids[i]].size()) done = 0;
    if (!done) begin
      @(posedge clk);
      waited++;
    end
  end
  if (!done) cal_scoreboard_pkg::fail("tag fill: R beats missing");
  wait_cycles(50);

  // Data and AXI order per ID
  foreach (ids[i]) begin
    bit [7:0] id = ids[i];
    axi_r_t r[$];
    longint unsigned c[$];
    cpu_r_beats(id, r, c);
    if (r.size() != exp_addr[id].size()) begin
      cal_scoreboard_pkg::fail($sformatf("ID %0d: %0d R beats, expected %0d", id, r.size(), exp_addr[id].size()));
    end
    for (int k = 0; k < r.size() && k < exp_addr[id].size(); k++) begin
      bit [31:0] got = r[k].data[32 * exp_addr[id][k][4:2] +: 32];
      if (r[k].resp != AxiRespOkay || !r[k].last || got != exp_data[id][k]) begin
        cal_scoreboard_pkg::fail($sformatf("ID %0d read %0d (port %0d, address %h): resp %0d last %0d dword %h, expected OKAY and %h",
                                           id, k, port_of[id], exp_addr[id][k], r[k].resp, r[k].last, got,
                                           exp_data[id][k]));
      end
    end
  end
  wait_idle(20000);
  check_credits_returned();
  check_error_log();
endtask
