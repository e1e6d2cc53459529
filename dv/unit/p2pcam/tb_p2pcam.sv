// Unit test of the peer CAM: random tables and lookups against a reference, hitless commits and busy.

module tb_p2pcam;
  import cal_pkg::*;

  localparam build_e Build = BuildLarge;
  localparam int unsigned NumPorts = build_ports(Build);
  localparam int unsigned NumEntries = build_cam_entries(Build);
  localparam int unsigned Latency = 2;
  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned MaxErrors = 10;
  localparam int unsigned HistDepth = 1 << 20;

  // CLOCK, RESET, WATCHDOG
  logic clk;
  logic rst_n;
  int unsigned cycle;
  int unsigned errors;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $error("watchdog: test still running after %0d cycles", cycle);
      $fatal(1, "tb_p2pcam watchdog");
    end
  end

  task automatic fail(string msg);
    errors++;
    $error("%s", msg);
    if (errors >= MaxErrors) begin
      $fatal(1, "tb_p2pcam: too many errors");
    end
  endtask

  // RANDOM SOURCE
  logic [63:0] rng_state;

  function automatic logic [63:0] next_random();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state;
  endfunction

  function automatic int unsigned pick(int unsigned range);
    return int'(next_random() % 64'(range));
  endfunction

  // DEVICE UNDER TEST
  cam_req_t [NumPorts-1:0] req;
  logic [NumPorts-1:0] gnt;
  cam_rsp_t [NumPorts-1:0] rsp;
  logic version;
  logic [NumPorts-1:0][1:0] inuse;
  regbus_req_t reg_req;
  regbus_rsp_t reg_rsp;

  cal_p2pcam #(
      .Build(Build)
  ) u_dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .req_i    (req),
      .gnt_o    (gnt),
      .rsp_o    (rsp),
      .version_o(version),
      .inuse_i  (inuse),
      .reg_req_i(reg_req),
      .reg_rsp_o(reg_rsp)
  );

  // REFERENCE TABLES
  typedef struct {
    bit valid;
    bit read_permit;
    bit write_permit;
    bit [2:0] egress_port;
    bit [15:0] rid;
    bit [15:0] mask;
    bit [PageWidth-1:0] base;
    bit [PageWidth-1:0] limit;
  } ref_entry_t;

  ref_entry_t shadow[NumEntries];
  ref_entry_t active[2][NumEntries];
  bit model_version;

  function automatic cam_rsp_t reference(bit table_version, bit [15:0] rid,
                                         bit [PageWidth-1:0] page, bit write);
    cam_rsp_t result;
    result = '0;
    result.valid = 1'b1;
    result.version = table_version;
    for (int index = 0; index < NumEntries; index++) begin
      ref_entry_t entry;
      entry = active[table_version][index];
      if (entry.valid && (((rid ^ entry.rid) & entry.mask) == 0) && page >= entry.base
          && page <= entry.limit) begin
        result.hit = 1'b1;
        result.permit = write ? entry.write_permit : entry.read_permit;
        result.egress_port = entry.egress_port;
        result.entry = CamIdxWidth'(index);
        return result;
      end
    end
    return result;
  endfunction

  // REGISTER ACCESS
  task automatic reg_access(bit write, logic [15:0] addr, logic [31:0] wdata,
                            output logic [31:0] rdata, output logic error);
    @(posedge clk);
    reg_req <= '{valid: 1'b1, write: write, addr: addr, wdata: wdata, strb: 4'hF};
    @(posedge clk);
    reg_req <= '0;
    #0;
    @(negedge clk);
    rdata = reg_rsp.rdata;
    error = reg_rsp.error;
  endtask

  task automatic reg_write(logic [15:0] addr, logic [31:0] wdata);
    logic [31:0] rdata;
    logic error;
    reg_access(1'b1, addr, wdata, rdata, error);
    if (error) begin
      fail($sformatf("write to 0x%04h answered with error", addr));
    end
  endtask

  task automatic reg_read(logic [15:0] addr, output logic [31:0] rdata);
    logic error;
    reg_access(1'b0, addr, '0, rdata, error);
    if (error) begin
      fail($sformatf("read of 0x%04h answered with error", addr));
    end
  endtask

  task automatic write_entry(int unsigned index, ref_entry_t entry);
    logic [15:0] base;
    logic [47:0] base_addr;
    logic [47:0] limit_addr;
    base = 16'h2100 + 16'(index * 32);
    base_addr = {entry.base, 12'h000};
    limit_addr = {entry.limit, 12'h000};
    reg_write(base + 16'h00, {entry.mask, entry.rid});
    reg_write(base + 16'h04, {base_addr[31:12], 12'h000});
    reg_write(base + 16'h08, {16'h0000, base_addr[47:32]});
    reg_write(base + 16'h0C, {limit_addr[31:12], 12'h000});
    reg_write(base + 16'h10, {16'h0000, limit_addr[47:32]});
    reg_write(base + 16'h14, {
              21'h0, entry.egress_port, 5'h0, entry.write_permit, entry.read_permit, entry.valid});
    shadow[index] = entry;
  endtask

  // Commit: the model copies the shadow table into the version that becomes active
  task automatic commit(bit expect_taken);
    bit new_version;
    new_version = !model_version;
    if (expect_taken) begin
      active[new_version] = shadow;
      model_version = new_version;
    end
    reg_write(16'h2000, 32'h1);
  endtask

  task automatic wait_idle();
    logic [31:0] status;
    int unsigned polls;
    polls = 0;
    do begin
      reg_read(16'h2000, status);
      polls++;
      if (polls > 200) begin
        fail("CAM_CTRL busy did not clear");
        break;
      end
    end while (status[0]);
    if (status[8] != model_version) begin
      fail($sformatf("CAM_CTRL version %0d, expected %0d", status[8], model_version));
    end
  endtask

  // RANDOM ENTRIES
  // Pages and requester IDs come from small pools so that entries overlap and
  // lookups hit often.
  bit [15:0] rid_pool [4] = '{16'h0100, 16'h0108, 16'h0200, 16'h3A00};
  bit [15:0] mask_pool[4] = '{16'hFFFF, 16'hFF00, 16'hFFF8, 16'h0000};

  function automatic ref_entry_t random_entry();
    ref_entry_t entry;
    bit [PageWidth-1:0] region;
    region = PageWidth'(pick(4)) << 20 | PageWidth'(36'h8_0000_0000);
    entry.valid = pick(8) != 0;
    entry.read_permit = pick(2) != 0;
    entry.write_permit = pick(2) != 0;
    entry.egress_port = 3'(pick(NumPorts));
    entry.rid = rid_pool[pick(4)];
    entry.mask = mask_pool[pick(4)];
    entry.base = region + PageWidth'(pick(24));
    entry.limit = entry.base + PageWidth'(pick(16));
    return entry;
  endfunction

  function automatic bit [PageWidth-1:0] random_page();
    bit [PageWidth-1:0] region;
    region = PageWidth'(pick(4)) << 20 | PageWidth'(36'h8_0000_0000);
    return region + PageWidth'(pick(48));
  endfunction

  // LOOKUP TRAFFIC AND CHECKS
  typedef struct {
    bit [15:0] rid;
    bit [PageWidth-1:0] page;
    bit write;
    int unsigned grant_cycle;
  } pending_t;

  pending_t pending[NumPorts][$];
  bit version_hist[HistDepth];
  bit traffic_on;
  int unsigned req_percent;
  int unsigned lookups;
  int unsigned hits;
  int unsigned denies;
  int unsigned old_after_commit;
  int unsigned commit_cycle;

  always @(posedge clk) begin
    if (!rst_n) begin
      req <= '0;
    end else begin
      version_hist[cycle%HistDepth] = version;
      for (int port = 0; port < NumPorts; port++) begin
        if (rsp[port].valid) begin
          pending_t item;
          cam_rsp_t expected;
          if (pending[port].size() == 0) begin
            fail($sformatf("port %0d: response without a lookup", port));
          end else begin
            item = pending[port].pop_front();
            if (cycle != item.grant_cycle + Latency) begin
              fail($sformatf("port %0d: response after %0d cycles", port, cycle - item.grant_cycle
                   ));
            end
            if (rsp[port].version != version_hist[(item.grant_cycle+1)%HistDepth]) begin
              fail($sformatf(
                   "port %0d: lookup read version %0d, table was %0d",
                   port,
                   rsp[port].version,
                   version_hist[(item.grant_cycle+1)%HistDepth]
                   ));
            end
            expected = reference(rsp[port].version, item.rid, item.page, item.write);
            if (rsp[port] != expected) begin
              fail($sformatf(
                   "port %0d: rid %04h page %09h w%0d got %p expected %p",
                   port,
                   item.rid,
                   item.page,
                   item.write,
                   rsp[port],
                   expected
                   ));
            end
            lookups++;
            hits += rsp[port].hit;
            denies += rsp[port].hit && !rsp[port].permit;
            if (rsp[port].version != model_version) begin
              old_after_commit++;
            end
          end
        end
        if (req[port].valid && gnt[port]) begin
          pending[port].push_back('{req[port].requester_id, req[port].page, req[port].write, cycle
                                  });
        end
        if (!req[port].valid || gnt[port]) begin
          cam_req_t next;
          next = '0;
          if (traffic_on && pick(100) < req_percent) begin
            next.valid = 1'b1;
            next.requester_id = rid_pool[pick(4)] | 16'(pick(8));
            next.page = random_page();
            next.write = pick(2) != 0;
          end
          req[port] <= next;
        end
      end
      if (gnt != '0 && $countones(gnt) > 2) begin
        fail("more than two grants in a cycle");
      end
    end
  end

  // SEQUENCE
  initial begin
    int unsigned seed;
    logic [31:0] value;
    logic error;
    ref_entry_t entry;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ 64'(seed);
    $display("tb_p2pcam: seed %0d", seed);

    cycle = 0;
    errors = 0;
    rst_n = 1'b0;
    reg_req = '0;
    inuse = '0;
    traffic_on = 1'b0;
    req_percent = 70;
    model_version = 1'b0;
    for (int index = 0; index < NumEntries; index++) begin
      shadow[index] = '{default: 0};
      active[0][index] = '{default: 0};
      active[1][index] = '{default: 0};
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Registers after reset
    reg_read(16'h2004, value);
    if (value != NumEntries) begin
      fail($sformatf("CAM_ENTRIES %0d", value));
    end
    reg_access(1'b0, 16'h2018, '0, value, error);
    if (!error) begin
      fail("hole in the entry block answered without error");
    end
    reg_access(1'b0, 16'h2100 + 16'(NumEntries * 32), '0, value, error);
    if (!error) begin
      fail("entry past the table answered without error");
    end

    // Lookups on the empty table miss
    traffic_on = 1'b1;
    repeat (200) @(posedge clk);
    if (hits != 0) begin
      fail("hit on an empty table");
    end

    // Lowest index decides: a deny at 3 over a permit at 9 for the same window
    entry = '{
        valid: 1,
        read_permit: 1,
        write_permit: 1,
        egress_port: 3'd5,
        rid: 16'h0100,
        mask: 16'h0000,
        base: 36'h8_0000_0000,
        limit: 36'h8_0000_0FFF
    };
    write_entry(9, entry);
    entry.read_permit  = 0;
    entry.write_permit = 0;
    entry.egress_port  = 3'd2;
    write_entry(3, entry);
    commit(1'b1);
    wait_idle();
    repeat (300) @(posedge clk);
    begin
      cam_rsp_t check;
      check = reference(model_version, 16'h0100, 36'h8_0000_0004, 1'b1);
      if (!check.hit || check.permit || check.entry != 3) begin
        fail("reference does not give the lower deny");
      end
    end

    // Shadow read-back
    for (int unsigned round = 0; round < 8; round++) begin
      int unsigned index;
      index = pick(NumEntries);
      entry = random_entry();
      write_entry(index, entry);
      reg_read(16'h2100 + 16'(index * 32) + 16'h14, value);
      if (value[0] != entry.valid || value[10:8] != entry.egress_port) begin
        fail($sformatf("shadow CTRL of entry %0d reads %08h", index, value));
      end
      reg_read(16'h2100 + 16'(index * 32) + 16'h0C, value);
      if (value[31:12] != entry.limit[19:0]) begin
        fail($sformatf("shadow LIMIT_LO of entry %0d reads %08h", index, value));
      end
    end
    commit(1'b1);
    wait_idle();

    // Random tables, rewritten and committed while lookups are in flight
    for (int unsigned round = 0; round < 30; round++) begin
      int unsigned rewrites;
      req_percent = 30 + pick(71);
      rewrites = 1 + pick(12);
      for (int unsigned count = 0; count < rewrites; count++) begin
        write_entry(pick(NumEntries), random_entry());
      end
      commit(1'b1);
      wait_idle();
      repeat (20 + pick(200)) @(posedge clk);
    end

    // Busy holds while a receive queue keeps an entry of the previous version
    write_entry(0, random_entry());
    commit(1'b1);
    inuse[pick(NumPorts)][!model_version] = 1'b1;
    repeat (100) @(posedge clk);
    reg_read(16'h2000, value);
    if (!value[0]) begin
      fail("busy cleared while an entry of the old version is in use");
    end
    // A commit while busy is ignored
    write_entry(1, random_entry());
    commit(1'b0);
    repeat (5) @(posedge clk);
    reg_read(16'h2000, value);
    if (!value[0] || value[8] != model_version) begin
      fail($sformatf("commit while busy changed CAM_CTRL to %08h", value));
    end
    repeat (100) @(posedge clk);
    inuse = '0;
    wait_idle();
    commit(1'b1);
    wait_idle();
    repeat (200) @(posedge clk);

    traffic_on = 1'b0;
    repeat (10) @(posedge clk);
    for (int port = 0; port < NumPorts; port++) begin
      if (pending[port].size() != 0) begin
        fail($sformatf("port %0d: %0d lookups without a response", port, pending[port].size()));
      end
    end
    $display("tb_p2pcam: %0d lookups, %0d hits, %0d denied, %0d answered from the old table",
             lookups, hits, denies, old_after_commit);
    if (hits < 100 || denies < 10) begin
      fail("too few hits or denials to exercise the table");
    end
    if (errors != 0) begin
      $fatal(1, "tb_p2pcam: %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
