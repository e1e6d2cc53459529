// A silent device with every tag and its read queue full adds no cycles to CPU
// reads and writes of other ports
localparam int unsigned CpuReadQueue = 4;   // reads waiting for tags, per port

// Serial one-dword reads and one-beat writes to every port but one; worst latency per port
task automatic cross_block_measure(int unsigned skip, bit [7:0] id_base, int unsigned rounds,
                                   ref longint unsigned rd_max[MaxPorts], ref longint unsigned wr_max[MaxPorts]);
  for (int p = 0; p < NumPorts; p++) begin
    rd_max[p] = 0;
    wr_max[p] = 0;
    if (p == skip) continue;
    for (int k = 0; k < rounds; k++) begin
      bit [7:0] id = id_base + 8'(p);
      bit [47:0] addr = 48'(peer_base(p)) + 48'(32'h200 + 32'h20 * k);
      bit [255:0] data[$];
      bit [31:0] strb[$];
      bit [7:0] ids[$];
      bit to;
      bit done;
      longint unsigned acc;
      longint unsigned start;
      int prior;
      axi_r_t r[$];
      longint unsigned c[$];

      // Read
      prior = cpu_r_count(id);
      u_cpu.cpu_ar(id, addr, 1, 3'd2, acc, to);
      if (to) cal_scoreboard_pkg::fail($sformatf("port %0d: AR of a measured read not accepted", p));
      while (cpu_r_count(id) == prior && cycle < acc + 4000) @(posedge clk);
      cpu_r_beats(id, r, c);
      if (r.size() != prior + 1 || r[prior].resp != AxiRespOkay) begin
        cal_scoreboard_pkg::fail($sformatf("port %0d: measured read %0d not answered with OKAY", p, k));
      end else if (c[prior] - acc > rd_max[p]) begin
        rd_max[p] = c[prior] - acc;
      end

      // Write
      data.push_back({8{$urandom}});
      strb.push_back(32'h0000_000F << (4 * (k % 8)));
      prior = 0;
      foreach (u_cpu.rec_b_id[i]) if (u_cpu.rec_b_id[i] == id) prior++;
      start = cal_scoreboard_pkg::now;
      u_cpu.cpu_aw(id, addr, data, strb, 3'd5, to);
      if (to) cal_scoreboard_pkg::fail($sformatf("port %0d: AW or W of a measured write not accepted", p));
      begin
        int seen = 0;
        int waited = 0;
        longint unsigned b_cycle = 0;
        while (waited < 4000) begin
          seen = 0;
          foreach (u_cpu.rec_b_id[i]) begin
            if (u_cpu.rec_b_id[i] == id) begin
              seen++;
              if (seen == prior + 1) b_cycle = u_cpu.rec_b_cycle[i];
            end
          end
          if (seen > prior) break;
          @(posedge clk);
          waited++;
        end
        if (seen <= prior) cal_scoreboard_pkg::fail($sformatf("port %0d: measured write %0d has no B", p, k));
        else if (b_cycle - start > wr_max[p]) wr_max[p] = b_cycle - start;
      end
    end
  end
endtask

task automatic test_cpu_no_cross_block();
  int unsigned silent = NumPorts - 1;
  int unsigned tags = build_tags(Build);
  int unsigned fill = tags + CpuReadQueue;
  longint unsigned rd_free[MaxPorts];
  longint unsigned wr_free[MaxPorts];
  longint unsigned rd_load[MaxPorts];
  longint unsigned wr_load[MaxPorts];
  bit [7:0] silent_ids[$];
  longint unsigned load_start;
  longint unsigned down_at;
  bit done;

  cpu_setup();
  own_req_clear();
  dev_start();
  dev_silent[silent] = 1;
  link_follow_disable[silent] = 0;

  // Unloaded latency
  cross_block_measure(silent, 8'h10, 4, rd_free, wr_free);

  // Fill the silent port: every tag and its read queue, one read each, no more
  load_start = cal_scoreboard_pkg::now;
  for (int k = 0; k < fill; k++) begin
    bit [7:0] id = 8'(8'h40 + k);
    bit to;
    longint unsigned acc;
    u_cpu.cpu_ar(id, 48'(peer_base(silent)) + 48'(32'h40 * k), 1, 3'd2, acc, to);
    if (to) begin
      cal_scoreboard_pkg::fail($sformatf("silent port: AR %0d of %0d not accepted", k, fill));
      break;
    end
    silent_ids.push_back(id);
  end
  wait_cycles(200);
  if (own_req_hdr[silent].size() != tags) begin
    cal_scoreboard_pkg::fail($sformatf("silent port: %0d reads at the link, expected every tag (%0d)",
                                       own_req_hdr[silent].size(), tags));
  end

  // Loaded latency, well inside one timeout period
  cross_block_measure(silent, 8'h20, 4, rd_load, wr_load);
  if (cal_scoreboard_pkg::now - load_start > 200 * TickCycles) begin
    cal_scoreboard_pkg::fail("loaded measurement ran past the completion timeout");
  end
  for (int p = 0; p < NumPorts; p++) begin
    if (p == silent) continue;
    $display("cpu_no_cross_block: port %0d read latency %0d unloaded, %0d loaded; write %0d unloaded, %0d loaded", p,
             rd_free[p], rd_load[p], wr_free[p], wr_load[p]);
    if (rd_load[p] > rd_free[p] || wr_load[p] > wr_free[p]) begin
      cal_scoreboard_pkg::fail($sformatf("port %0d: latency grew while port %0d was full (read %0d to %0d, write %0d to %0d)",
                                         p, silent, rd_free[p], rd_load[p], wr_free[p], wr_load[p]));
    end
  end

  // Link down answers every read to the silent port once, with SLVERR
  link_want_up[silent] = 0;
  down_at = cal_scoreboard_pkg::now;
  wait_cpu_r(silent_ids, 4 * MicroCycles, done);
  wait_cycles(MicroCycles);
  if (!done) cal_scoreboard_pkg::fail("silent port: not every read answered after link down");
  foreach (silent_ids[i]) check_r_error(silent_ids[i], 1, $sformatf("silent port read %0d", i));
  link_want_up[silent] = 1;
  wait_cycles(1000);
  // Link down is logged on the silent port, so the error log is not compared
endtask
