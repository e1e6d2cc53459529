// Unit testbench of one port's receive unit and route pipeline.
module tb_rx;
  import cal_pkg::*;

  localparam build_e Build = BuildLarge;
  localparam int unsigned NumPorts = build_ports(Build);
  localparam int unsigned NumChannels = build_channels(Build);
  localparam int unsigned PortIndex = 2;
  localparam int unsigned WatchdogCycles = 400000;

  // Partner credit values the unit must advertise
  localparam int InitPh = 64;
  localparam int InitPd = 448;
  localparam int InitNph = 32;
  localparam int InitCplh = 32;
  localparam int InitCpld = 224;

  // TEST ADDRESS MAP
  localparam logic [35:0] HostBasePage = 36'h1;
  localparam logic [35:0] HostLimitPage = 36'hF_FFFF_FFFF;
  localparam logic [35:0] MsiBasePage = 36'hFEE00;
  localparam int MsiPages = 16;

  function automatic logic [11:0] mem_base(int port);
    return 12'h800 + 12'(port * 16);
  endfunction

  function automatic logic [43:0] pref_base(int port);
    return 44'h20000 + 44'(port * 256);
  endfunction

  function automatic logic [7:0] sec_bus(int port);
    return 8'(port * 16 + 1);
  endfunction

  function automatic logic [7:0] sub_bus(int port);
    return 8'(port * 16 + 15);
  endfunction

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $error("watchdog: test hung after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  // DUT SIGNALS
  tlp_beat_t link_rx = '0;
  logic link_up = 1'b0;
  fc_return_t fc_return;
  cal_cfg_t cfg;
  port_ctl_t ctl;
  logic route_valid;
  logic route_ready;
  rx_route_req_t route_req;
  logic route_wb_valid;
  rx_route_wb_t route_wb;
  logic [2:0] head_valid;
  rx_entry_t [2:0] head;
  logic [2:0] pop = '0;
  logic p_release = 1'b0;
  rx_data_rd_t p_rd = '0;
  logic [DataWidth-1:0] p_data;
  rx_cpl_rd_t cpl_rd = '0;
  logic [DataWidth-1:0] cpl_data;
  logic [1:0] cam_inuse;
  err_report_t err;
  logic syn_valid;
  logic syn_ready = 1'b0;
  logic [2:0] issue_busy = '0;
  syn_cpl_t syn;
  logic [MaxPorts-1:0] port_down = '0;
  logic np_head_doom;
  logic np_head_skip;
  logic [MaxPorts-1:0] busy_to;
  logic [MaxPorts-1:0] route_busy_to;
  logic [MaxPorts-1:0] route_take_to;
  logic rx_busy;
  rx_cpl_count_t cpl_count;
  logic tick = 1'b0;
  rx_cpl_fence_t cpl_fence;
  rx_cpl_note_t cpl_note;
  logic [RxCplCountWidth-1:0] cpl_pops_seen = '0;
  logic cpl_hold = 1'b0;
  logic [PortIdxWidth-1:0] cpl_hold_port = '0;
  logic [MaxPorts-1:0] cpl_hold_ports;
  logic [MaxPorts-1:0] cpl_pass_ports;
  logic [RxCplCountWidth-1:0] cpl_pops_before;  // pops seen up to the cycle before

  // With cpl_mask_mode set, the out-of-order phases drive both masks directly
  logic cpl_mask_mode = 1'b0;
  logic [MaxPorts-1:0] cpl_hold_mask = '0;
  logic [MaxPorts-1:0] cpl_pass_mask = '0;

  assign cpl_hold_ports = cpl_mask_mode ? cpl_hold_mask :
      cpl_hold ? (MaxPorts'(1) << cpl_hold_port) : '0;
  assign cpl_pass_ports = cpl_mask_mode ? cpl_pass_mask : MaxPorts'(1) << cpl_hold_port;
  logic cpl_passable;
  logic cpl_passing = 1'b0;  // pops leave out of order, the count follows the releases
  logic div_valid;
  logic [PageWidth-1:0] div_page;
  logic div_chan_valid;
  logic [2:0] div_chan;
  logic div_quot_valid;
  logic [PageWidth-1:0] div_quot;
  cam_req_t cam_req;
  logic cam_gnt = 1'b0;
  cam_rsp_t cam_rsp = '0;
  logic cam_version = 1'b0;
  logic [63:0] time_count = 64'hFFFF_FFFF_FFFF_FF00;  // wraps during the run
  logic [TimeEpochWidth-1:0] time_epoch = '0;
  logic ptm_enable = 1'b0;
  ptm_rx_t ptm_rx;

  always @(posedge clk) begin
    time_count <= time_count + 64'd1;
  end

  cal_rx #(
      .Build    (Build),
      .PortIndex(PortIndex)
  ) u_rx (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .link_rx_i       (link_rx),
      .link_up_i       (link_up),
      .fc_return_o     (fc_return),
      .cfg_i           (cfg),
      .ctl_i           (ctl),
      .route_valid_o   (route_valid),
      .route_ready_i   (route_ready),
      .route_req_o     (route_req),
      .route_wb_valid_i(route_wb_valid),
      .route_wb_i      (route_wb),
      .head_valid_o    (head_valid),
      .head_o          (head),
      .pop_i           (pop),
      .p_release_i     (p_release),
      .p_rd_i          (p_rd),
      .p_data_o        (p_data),
      .cpl_rd_i        (cpl_rd),
      .cpl_data_o      (cpl_data),
      .cam_inuse_o     (cam_inuse),
      .err_o           (err),
      .syn_valid_o     (syn_valid),
      .syn_ready_i     (syn_ready),
      .syn_o           (syn),
      .port_down_i     (port_down),
      .np_held_i       (issue_busy[ClassNonPosted]),
      .np_head_doom_o  (np_head_doom),
      .np_head_skip_o  (np_head_skip),
      .busy_to_o       (busy_to),
      .busy_o          (rx_busy),
      .cpl_count_o     (cpl_count),
      .tick_i          (tick),
      .cpl_fence_o     (cpl_fence),
      .cpl_note_o      (cpl_note),
      .cpl_hold_ports_i(cpl_hold_ports),
      .cpl_pass_ports_i(cpl_pass_ports),
      .cpl_head_keep_i (issue_busy[ClassCpl]),
      .cpl_passable_o  (cpl_passable),
      .cycles_i        (time_count),
      .epoch_i         (time_epoch),
      .ptm_enable_i    (ptm_enable),
      .ptm_rx_o        (ptm_rx)
  );

  // Completion queue counts: while completions leave in order, the oldest
  // index follows pop_i two cycles later, and every committed completion has
  // left once the queues drain
  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_pops_seen <= '0;
      cpl_pops_before <= '0;
    end else begin
      if (!cpl_passing && (cpl_count.oldest != cpl_pops_before)) begin
        fail($sformatf("oldest completion index %0d, %0d pops seen", cpl_count.oldest, cpl_pops_before));
      end
      cpl_pops_seen <= cpl_passing ? cpl_count.oldest : cpl_pops_seen + RxCplCountWidth'(pop[ClassCpl]);
      cpl_pops_before <= cpl_passing ? cpl_count.oldest : cpl_pops_seen;
    end
  end

  cal_route #(
      .Build    (Build),
      .PortIndex(PortIndex)
  ) u_route (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .ctl_i           (ctl),
      .req_valid_i     (route_valid),
      .req_ready_o     (route_ready),
      .req_i           (route_req),
      .wb_valid_o      (route_wb_valid),
      .wb_o            (route_wb),
      .div_valid_o     (div_valid),
      .div_page_o      (div_page),
      .div_chan_valid_i(div_chan_valid),
      .div_chan_i      (div_chan),
      .div_quot_valid_i(div_quot_valid),
      .div_quot_i      (div_quot),
      .cam_req_o       (cam_req),
      .cam_gnt_i       (cam_gnt),
      .cam_rsp_i       (cam_rsp),
      .cam_version_i   (cam_version),
      .port_down_i     (port_down),
      .busy_to_o       (route_busy_to),
      .take_to_o       (route_take_to)
  );

  cal_cdiv_chan #(
      .NumChannels(NumChannels)
  ) u_cdiv_chan (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .valid_i     (div_valid),
      .page_i      (div_page),
      .chan_valid_o(div_chan_valid),
      .chan_o      (div_chan),
      .quot_valid_o(div_quot_valid),
      .quot_o      (div_quot)
  );

  // CONFIGURATION
  logic bus_master_en = 1'b1;
  logic [1:0] mps_sel = 2'd2;
  logic overlap_windows = 1'b0;
  logic [MaxPorts-1:0] mem_space_off = '0;  // ports whose Memory Space Enable is clear
  logic [35:0] host_limit_page = HostLimitPage;
  logic [7:0] pri_bus = 8'h00;

  always_comb begin
    cfg = '0;
    cfg.host_base = HostBasePage;
    cfg.host_limit = host_limit_page;
    cfg.msi_base = MsiBasePage;
    cfg.msi_pages = 16'(MsiPages);
    for (int port = 0; port < NumPorts; port++) begin
      cfg.port[port].bus_master_en = 1'b1;
      cfg.port[port].mem_space_en = !mem_space_off[port];
      cfg.port[port].pri_bus = pri_bus;
      cfg.port[port].sec_bus = sec_bus(port);
      cfg.port[port].sub_bus = sub_bus(port);
      cfg.port[port].mem_base = mem_base(port);
      cfg.port[port].mem_limit = mem_base(port) + 12'hF;
      cfg.port[port].pref_base = pref_base(port);
      cfg.port[port].pref_limit = pref_base(port) + 44'hFF;
      cfg.port[port].mps = Mps512;
      cfg.port[port].src_valid_en = 1'b1;
    end
    // Port 6 has no windows open
    cfg.port[6].mem_base = 12'hFFF;
    cfg.port[6].mem_limit = 12'h000;
    cfg.port[6].pref_base = '1;
    cfg.port[6].pref_limit = '0;
    cfg.port[PortIndex].bus_master_en = bus_master_en;
    cfg.port[PortIndex].mps = mps_e'(mps_sel);
    // Ports 1 and 5 open memory windows over port 3's
    if (overlap_windows) begin
      cfg.port[1].mem_base  = mem_base(3);
      cfg.port[1].mem_limit = mem_base(3) + 12'hF;
      cfg.port[5].mem_base  = mem_base(3);
      cfg.port[5].mem_limit = mem_base(3) + 12'hF;
    end
  end

  // HEADER BUILDERS
  // Dword layouts as cocotbext-pcie packs them, each dword read big-endian.
  function automatic logic [31:0] dw0(logic [7:0] fmt_type, int length, logic [2:0] tc = 3'd0,
                                      logic ep = 1'b0, logic [1:0] attr = 2'b00);
    logic [31:0] word;
    word = '0;
    word[31:24] = fmt_type;
    word[22:20] = tc;
    word[14] = ep;
    word[13:12] = attr;
    word[9:0] = 10'(length);
    return word;
  endfunction

  function automatic tlp_hdr_t mem_hdr(logic write, logic [63:0] address, int length,
                                       logic [15:0] rid, logic [7:0] tag = 8'h00);
    tlp_hdr_t hdr;
    logic is_64;
    logic [3:0] last_be;
    is_64 = (address[63:32] != '0);
    last_be = (length == 1) ? 4'h0 : 4'hF;
    hdr = '0;
    hdr[0] = dw0({1'b0, write, is_64, 5'b00000}, length);
    hdr[1] = {rid, tag, last_be, 4'hF};
    if (is_64) begin
      hdr[2] = address[63:32];
      hdr[3] = {address[31:2], 2'b00};
    end else begin
      hdr[2] = {address[31:2], 2'b00};
    end
    return hdr;
  endfunction

  function automatic tlp_hdr_t msg_hdr(logic [15:0] rid, logic [7:0] code, logic [2:0] routing);
    tlp_hdr_t hdr;
    hdr = '0;
    hdr[0] = dw0({3'b001, 2'b10, routing}, 0);
    hdr[1] = {rid, 8'h00, code};
    return hdr;
  endfunction

  function automatic tlp_hdr_t cpl_hdr(logic [15:0] completer, logic [15:0] requester,
                                       logic [7:0] tag, int length);
    tlp_hdr_t hdr;
    hdr = '0;
    hdr[0] = dw0((length > 0) ? TlpCplD : TlpCpl, length);
    hdr[1] = {completer, 3'b000, 1'b0, 12'(length * 4)};
    hdr[2] = {requester, tag, 8'h00};
    return hdr;
  endfunction

  function automatic logic [15:0] dev_rid(int port, int device = 0);
    return {sec_bus(port) + 8'(device), 5'd0, 3'd0};
  endfunction

  // REFERENCE ROUTE MODEL
  typedef struct {
    logic hit;
    logic permit;
    int   egress;
  } cam_result_t;

  function automatic cam_result_t cam_model(logic [35:0] page, logic write);
    cam_result_t result;
    logic [63:0] address;
    address = {16'h0, page, 12'h000};
    result.hit = 1'b0;
    result.permit = 1'b0;
    result.egress = 0;
    if (address[63:20] >= 44'(mem_base(3)) && address[63:20] <= 44'(mem_base(3) + 12'hF)) begin
      result.hit = 1'b1;
      result.permit = 1'b1;
      result.egress = 3;
    end else if (address[63:20] >= 44'(mem_base(
            4
        )) && address[63:20] <= 44'(mem_base(
            4
        ) + 12'hF)) begin
      result.hit = 1'b1;
      result.permit = !write;
      result.egress = 4;
    end else if (address[63:20] >= pref_base(3) && address[63:20] <= pref_base(3) + 44'hFF) begin
      result.hit = 1'b1;
      result.permit = 1'b1;
      result.egress = 3;
    end
    return result;
  endfunction

  function automatic logic in_window(logic [63:0] address, int port);
    logic mem_hit;
    logic pref_hit;
    if (port == 6) begin
      return 1'b0;
    end
    mem_hit = (address[63:32] == 0) && (address[31:20] >= mem_base(port)) &&
        (address[31:20] <= mem_base(port) + 12'hF);
    pref_hit = (address[63:20] >= pref_base(port)) && (address[63:20] <= pref_base(port) + 44'hFF);
    return mem_hit || pref_hit;
  endfunction

  function automatic route_t model_route(tlp_hdr_t hdr);
    route_t route;
    logic [7:0] fmt_type;
    logic [63:0] address;
    logic [63:0] page;
    logic peer;
    cam_result_t cam;
    fmt_type = hdr[0][31:24];
    address = hdr[0][29] ? {hdr[2], hdr[3][31:2], 2'b00} : {32'h0, hdr[2][31:2], 2'b00};
    page = address >> 12;
    route = '0;
    route.dest = RouteUr;
    route.err = ErrUnsupported;
    // A locked completion is routed by its requester ID too, and the requester
    // side drops it as unexpected
    if (fmt_type == TlpCpl || fmt_type == TlpCplD || fmt_type == TlpCplLk ||
        fmt_type == TlpCplDLk) begin
      route.dest = RouteDrop;
      route.err  = ErrUnexpCpl;
      if (hdr[2][31:16] == {pri_bus, 5'(PortIndex), 3'd0}) begin
        route.dest = RouteCpu;
        route.egress_port = PortIdxWidth'(PortIndex);
        route.err = ErrNone;
      end else begin
        for (int port = NumPorts - 1; port >= 0; port--) begin
          if (port != PortIndex && hdr[2][31:24] >= sec_bus(
                  port
              ) && hdr[2][31:24] <= sub_bus(
                  port
              )) begin
            route.dest = RoutePeer;
            route.egress_port = PortIdxWidth'(port);
            route.err = ErrNone;
          end
        end
      end
      return route;
    end
    if (fmt_type[7:3] == 5'b00110 || fmt_type[7:3] == 5'b01110) begin
      route.dest = RouteLocal;
      route.err  = ErrNone;
      return route;
    end
    if (!bus_master_en) begin
      return route;
    end
    if (!(fmt_type == TlpMemRd32 || fmt_type == TlpMemRd64 || fmt_type == TlpMemWr32 ||
          fmt_type == TlpMemWr64)) begin
      return route;
    end
    if (address < 64'h1_0000_0000_0000 && page >= 64'(MsiBasePage) &&
        page < 64'(MsiBasePage) + 64'(MsiPages)) begin
      if (fmt_type[6] && hdr[0][9:0] == 10'd1) begin
        route.dest = RouteMsi;
        route.err  = ErrNone;
      end
      return route;
    end
    if (in_window(address, PortIndex)) begin
      route.err = ErrCamDeny;
      return route;
    end
    peer = 1'b0;
    for (int port = 0; port < NumPorts; port++) begin
      if (port != PortIndex && !mem_space_off[port] && in_window(address, port)) begin
        peer = 1'b1;
      end
    end
    if (peer) begin
      cam = cam_model(page[35:0], fmt_type[6]);
      route.cam_version = cam_version;
      if (cam.hit && cam.permit) begin
        route.dest = (fmt_type[6] && port_down[cam.egress]) ? RouteDiscard : RoutePeer;
        route.egress_port = PortIdxWidth'(cam.egress);
        route.err = ErrNone;
      end else begin
        route.err = ErrCamDeny;
      end
      return route;
    end
    if (address < 64'h1_0000_0000_0000 && page >= 64'(HostBasePage) &&
        page <= 64'(host_limit_page)) begin
      route.dest = RouteHost;
      route.err = ErrNone;
      route.chan = ChanIdxWidth'(page % NumChannels);
      route.chan_addr = {36'(page / NumChannels), address[11:0]};
    end
    return route;
  endfunction

  // SCOREBOARD
  class exp_tlp;
    tlp_hdr_t hdr;
    route_t route;
    logic cam_route;
    int stamp;
    int posted_before;
    logic expect_skip;
    logic expect_stale;
    int cpl_seq;  // commit index of a completion, not reduced
    logic [31:0] payload[$];
  endclass

  exp_tlp expected[3][$];
  err_type_e exp_err[$];
  tlp_hdr_t exp_err_hdr[$];
  tlp_hdr_t exp_syn[$];
  tlp_hdr_t exp_doom[$];  // answered out of order, for a port that left normal
  int posted_commits = 0;
  int cpl_commits = 0;  // completions sent to be committed
  int cpl_pop_seq = 0;  // commit index of the completion popped in this cycle
  int cpl_consumed = 0;  // completion header credits the partner spent
  int errors_seen = 0;
  int pops_seen = 0;
  int syn_seen = 0;
  int lookups = 0;
  int last_beat_cycle = 0;
  int max_err_delay = 0;

  function automatic void fail(string msg);
    $error("%s", msg);
    $fatal(1, "check failed");
  endfunction

  function automatic void check_route(exp_tlp item, route_t got);
    route_t want;
    want = item.route;
    if (got.dest != want.dest || got.err != want.err) begin
      fail($sformatf(
           "route dest/err %0d/%0d, expected %0d/%0d for header %h",
           got.dest,
           got.err,
           want.dest,
           want.err,
           item.hdr
           ));
    end
    if ((want.dest == RoutePeer || want.dest == RouteCpu || want.dest == RouteDiscard) &&
        got.egress_port != want.egress_port) begin
      fail($sformatf("egress port %0d, expected %0d", got.egress_port, want.egress_port));
    end
    if (want.dest == RouteHost && (got.chan != want.chan || got.chan_addr != want.chan_addr)) begin
      fail($sformatf(
           "host channel %0d address %h, expected %0d %h",
           got.chan,
           got.chan_addr,
           want.chan,
           want.chan_addr
           ));
    end
    if (item.cam_route && got.cam_version != want.cam_version) begin
      fail("CAM version of the decision differs");
    end
  endfunction

  // PARTNER CREDITS
  int limit_ph, limit_pd, limit_nph, limit_cplh, limit_cpld;
  int used_ph, used_pd, used_nph, used_cplh, used_cpld;
  int inits_seen = 0;

  // COMPLETION COMMIT INDICES
  // The commit count and the oldest index are followed without reduction: each
  // moves by at most one a cycle. The oldest index never passes a completion
  // that is still queued, and the indices in use never reach the index range.
  // While cpl_guard_check is set, every completion the partner may still send
  // (those in reception and those its header credits allow) is counted too,
  // because the queue must hold back header credits before any of them could
  // take an index still in use.
  int cpl_committed_unb = 0;
  int cpl_oldest_unb = 0;
  int cpl_in_use_max = 0;
  int cpl_potential_max = 0;
  logic cpl_guard_check = 1'b0;
  int guard_base_consumed = 0;  // cpl_consumed when the guard check began
  int guard_base_committed = 0;  // cpl_committed_unb then
  logic [RxCplCountWidth-1:0] cpl_committed_prev = '0;
  logic [RxCplCountWidth-1:0] cpl_oldest_prev = '0;

  function automatic void check_cpl_indices();
    logic [RxCplCountWidth-1:0] committed_step;
    logic [RxCplCountWidth-1:0] oldest_step;
    int first_queued;
    int in_use;
    committed_step = cpl_count.committed - cpl_committed_prev;
    oldest_step = cpl_count.oldest - cpl_oldest_prev;
    cpl_committed_prev = cpl_count.committed;
    cpl_oldest_prev = cpl_count.oldest;
    if (committed_step > 1 || oldest_step > 1) begin
      fail($sformatf("completion indices stepped by %0d (committed) and %0d (oldest) in a cycle",
                     committed_step, oldest_step));
    end
    cpl_committed_unb += int'(committed_step);
    cpl_oldest_unb += int'(oldest_step);
    in_use = cpl_committed_unb - cpl_oldest_unb;
    if (in_use > cpl_in_use_max) begin
      cpl_in_use_max = in_use;
    end
    if (in_use < 0 || in_use >= 2 ** RxCplCountWidth) begin
      fail($sformatf("%0d completion indices in use (oldest %0d, committed %0d), range %0d",
                     in_use, cpl_oldest_unb, cpl_committed_unb, 2 ** RxCplCountWidth));
    end
    first_queued = (expected[ClassCpl].size() != 0) ? expected[ClassCpl][0].cpl_seq : cpl_commits;
    if (cpl_oldest_unb > first_queued) begin
      fail($sformatf("oldest completion index %0d passed completion %0d, which is still queued",
                     cpl_oldest_unb, first_queued));
    end
    if (cpl_guard_check) begin
      int pending;
      int potential;
      pending = (cpl_consumed - guard_base_consumed) - (cpl_committed_unb - guard_base_committed);
      potential = in_use + pending + (limit_cplh - used_cplh);
      if (potential > cpl_potential_max) begin
        cpl_potential_max = potential;
      end
      if (potential > 2 ** RxCplCountWidth - 1) begin
        fail($sformatf({"cycle %0d: %0d completion indices in use (oldest %0d), %0d completions in ",
                        "reception and %0d header credits at the partner: %0d indices could be in ",
                        "use, more than %0d"}, cycle, in_use, cpl_oldest_unb, pending,
                       limit_cplh - used_cplh, potential, 2 ** RxCplCountWidth - 1));
      end
    end
  endfunction

  task automatic begin_guard_check();
    guard_base_consumed = cpl_consumed;
    guard_base_committed = cpl_committed_unb;
    cpl_potential_max = 0;
    cpl_guard_check = 1'b1;
  endtask

  always @(negedge clk) begin
    if (fc_return.init) begin
      inits_seen++;
      if (fc_return.count.ph != 8'(InitPh) || fc_return.count.pd != 12'(InitPd) ||
          fc_return.count.nph != 8'(InitNph) || fc_return.count.npd != 12'd0 ||
          fc_return.count.cplh != 8'(InitCplh) || fc_return.count.cpld != 12'(InitCpld)) begin
        fail($sformatf("initial credits %p", fc_return.count));
      end
      limit_ph = InitPh;
      limit_pd = InitPd;
      limit_nph = InitNph;
      limit_cplh = InitCplh;
      limit_cpld = InitCpld;
      used_ph = 0;
      used_pd = 0;
      used_nph = 0;
      used_cplh = 0;
      used_cpld = 0;
    end else begin
      limit_ph += int'(fc_return.count.ph);
      limit_pd += int'(fc_return.count.pd);
      limit_nph += int'(fc_return.count.nph);
      limit_cplh += int'(fc_return.count.cplh);
      limit_cpld += int'(fc_return.count.cpld);
    end
    if (rst_n) begin
      check_cpl_indices();
    end
  end

  function automatic logic credits_ok(tlp_class_e cls, int data_credits);
    unique case (cls)
      ClassPosted: return (limit_ph - used_ph >= 1) && (limit_pd - used_pd >= data_credits);
      ClassNonPosted: return (limit_nph - used_nph >= 1);
      default: return (limit_cplh - used_cplh >= 1) && (limit_cpld - used_cpld >= data_credits);
    endcase
  endfunction

  function automatic void consume(tlp_class_e cls, int data_credits);
    unique case (cls)
      ClassPosted: begin
        used_ph++;
        used_pd += data_credits;
      end
      ClassNonPosted: used_nph++;
      default: begin
        used_cplh++;
        used_cpld += data_credits;
      end
    endcase
  endfunction

  function automatic void check_credit_balance(string where);
    if (limit_ph - used_ph != InitPh || limit_pd - used_pd != InitPd ||
        limit_nph - used_nph != InitNph || limit_cplh - used_cplh != InitCplh ||
        limit_cpld - used_cpld != InitCpld) begin
      fail($sformatf(
           "%s: partner credits PH %0d PD %0d NPH %0d CplH %0d CplD %0d",
           where,
           limit_ph - used_ph,
           limit_pd - used_pd,
           limit_nph - used_nph,
           limit_cplh - used_cplh,
           limit_cpld - used_cpld
           ));
    end
  endfunction

  function automatic tlp_class_e class_of(tlp_hdr_t hdr);
    logic [7:0] fmt_type;
    fmt_type = hdr[0][31:24];
    if (fmt_type[4:0] == 5'b01010 || fmt_type[4:0] == 5'b01011) begin
      return ClassCpl;
    end
    if (fmt_type[6] && fmt_type[4:3] == 2'b00 && fmt_type[2:0] == 3'b000) begin
      return ClassPosted;
    end
    if (fmt_type[4:3] == 2'b10) begin
      return ClassPosted;
    end
    return ClassNonPosted;
  endfunction

  // A TLP prefix or a format and type that no TLP of the specification has
  function automatic logic is_reserved(tlp_hdr_t hdr);
    logic [7:0] fmt_type;
    fmt_type = hdr[0][31:24];
    if (fmt_type inside {8'h00, 8'h20, 8'h01, 8'h21, 8'h40, 8'h60, 8'h02, 8'h42, 8'h04, 8'h44,
                         8'h05, 8'h45, 8'h0A, 8'h4A, 8'h0B, 8'h4B, 8'h4C, 8'h6C, 8'h4D, 8'h6D,
                         8'h4E, 8'h6E}) begin
      return 1'b0;
    end
    return !((fmt_type[7:3] == 5'b00110 || fmt_type[7:3] == 5'b01110) && fmt_type[2:0] <= 3'd5);
  endfunction

  // COMPLETION NOTES
  // A completion committed to the queue is noted in the second cycle after its
  // last beat on the link, and a pop of the completion head in the cycle after
  // the pop, each with the completion's requester ID and tag. The CPU bit
  // marks a Cpl or CplD with tag bits 8 and 9 clear whose requester ID is
  // {primary bus, port index, function 0}. No other cycle carries a note.
  localparam int ReceiptNoteLatency = 2;

  typedef struct {
    int due;  // cycle of the note
    tlp_hdr_t hdr;
  } note_due_t;

  note_due_t receipts_due[$];
  note_due_t exits_due[$];
  tlp_hdr_t cpl_pop_hdr = '0;  // header of the completion popped in this cycle
  int receipts_seen = 0;
  int receipts_cpu = 0;
  int exits_seen = 0;
  int exits_cpu = 0;

  function automatic logic cpu_completion(tlp_hdr_t hdr);
    logic [7:0] fmt_type;
    fmt_type = hdr[0][31:24];
    return (hdr[2][31:16] == {pri_bus, 5'(PortIndex), 3'd0}) &&
        (fmt_type == TlpCpl || fmt_type == TlpCplD) && !hdr[0][23] && !hdr[0][19];
  endfunction

  // Returns whether a note was due and seen
  function automatic logic check_note(string kind, rx_cpl_key_t key, ref note_due_t due[$]);
    logic want;
    tlp_hdr_t hdr;
    if (due.size() != 0 && due[0].due < int'(cycle)) begin
      fail($sformatf("cycle %0d: no %s note for completion %h in cycle %0d", cycle, kind,
                     due[0].hdr, due[0].due));
    end
    want = (due.size() != 0) && (due[0].due == int'(cycle));
    if (key.valid !== want) begin
      fail($sformatf("cycle %0d: %s note valid %0d, expected %0d (requester %h, tag %h)", cycle,
                     kind, key.valid, want, key.requester_id, key.tag));
    end
    if (!want) begin
      return 1'b0;
    end
    hdr = due[0].hdr;
    void'(due.pop_front());
    if (key.requester_id != hdr[2][31:16] || key.tag != hdr[2][15:8] ||
        key.cpu !== cpu_completion(hdr)) begin
      fail($sformatf("cycle %0d: %s note requester %h tag %h cpu %0d for completion %h", cycle,
                     kind, key.requester_id, key.tag, key.cpu, hdr));
    end
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (check_note("receipt", cpl_note.received, receipts_due)) begin
        receipts_seen++;
        receipts_cpu += int'(cpl_note.received.cpu);
      end
      if (check_note("exit", cpl_note.left, exits_due)) begin
        exits_seen++;
        exits_cpu += int'(cpl_note.left.cpu);
      end
      if (pop[ClassCpl]) begin
        exits_due.push_back(note_due_t'{due: int'(cycle) + 1, hdr: cpl_pop_hdr});
      end
    end
  end

  // LINK DRIVER
  logic ignore_credits = 1'b0;

  // inner_gap idle cycles follow every beat but the last
  // With commits set, a completion is expected to be committed to the queue.
  task automatic send(tlp_hdr_t hdr, logic [31:0] payload[$], int gap = 0, int force_dwords = -1,
                      int inner_gap = 0, logic commits = 1'b0);
    tlp_class_e cls;
    int dwords;
    int data_credits;
    int beats;
    dwords = (force_dwords >= 0) ? force_dwords : payload.size();
    cls = class_of(hdr);
    data_credits = (hdr[0][30]) ? ((((hdr[0][9:0] == 0) ? 1024 : int'(hdr[0][9:0])) + 3) / 4) : 0;
    if (!ignore_credits) begin
      while (!credits_ok(
          cls, data_credits
      )) begin
        @(negedge clk);
      end
      consume(cls, data_credits);
      if (cls == ClassCpl) begin
        cpl_consumed++;
      end
    end
    beats = (dwords + 7) / 8;
    if (beats == 0) begin
      beats = 1;
    end
    for (int beat = 0; beat < beats; beat++) begin
      tlp_beat_t item;
      item = '0;
      item.valid = 1'b1;
      item.sop = (beat == 0);
      item.eop = (beat == beats - 1);
      item.hdr = (beat == 0) ? hdr : '0;
      for (int lane = 0; lane < 8; lane++) begin
        int index;
        index = beat * 8 + lane;
        if (index < dwords) begin
          item.dw_valid[lane] = 1'b1;
          item.data[32*lane+:32] = (index < payload.size()) ? payload[index] : 32'hDEAD_0000;
        end
      end
      link_rx = item;
      if (item.eop) begin
        last_beat_cycle = cycle;
        if (commits && cls == ClassCpl) begin
          receipts_due.push_back(note_due_t'{due: int'(cycle) + ReceiptNoteLatency, hdr: hdr});
        end
      end
      @(negedge clk);
      if (!item.eop && inner_gap > 0) begin
        link_rx = '0;
        repeat (inner_gap) @(negedge clk);
      end
    end
    link_rx = '0;
    repeat (gap) @(negedge clk);
  endtask

  function automatic void random_payload(ref logic [31:0] payload[$], input int dwords);
    payload.delete();
    for (int i = 0; i < dwords; i++) begin
      payload.push_back($urandom());
    end
  endfunction

  // Sends a TLP the unit must commit, with its expected route
  task automatic send_good(tlp_hdr_t hdr, logic [31:0] payload[$], int gap = 0,
                           logic cam_route = 1'b0, int inner_gap = 0);
    exp_tlp item;
    item = new();
    item.hdr = hdr;
    item.route = model_route(hdr);
    item.cam_route = cam_route;
    item.payload = payload;
    item.stamp = posted_commits % 256;
    item.posted_before = posted_commits;
    item.expect_skip = 1'b0;
    item.expect_stale = 1'b0;
    item.cpl_seq = cpl_commits;
    if (class_of(hdr) == ClassPosted) begin
      posted_commits++;
    end
    if (class_of(hdr) == ClassCpl) begin
      cpl_commits++;
    end
    expected[class_of(hdr)].push_back(item);
    send(hdr, payload, gap, -1, inner_gap, 1'b1);
  endtask

  // Sends a TLP the unit must report and not commit
  task automatic send_bad(tlp_hdr_t hdr, logic [31:0] payload[$], err_type_e kind,
                          int force_dwords = -1, int gap = 0);
    exp_err.push_back(kind);
    exp_err_hdr.push_back(hdr);
    if (class_of(hdr) == ClassNonPosted && kind != ErrNone && !is_reserved(hdr)) begin
      exp_syn.push_back(hdr);
    end
    send(hdr, payload, gap, force_dwords);
  endtask

  // ISSUE MODEL
  // A posted entry is released after its pop, in pop order. With late_read
  // set, its payload is read only at the release, release_delay cycles or
  // more after the pop, as a host write waiting for its channel would be.
  typedef struct {
    exp_tlp item;
    rx_entry_t entry;
    int due;
    logic late;
  } held_t;

  logic issue_enable = 1'b1;
  int   pop_percent = 60;
  logic [2:0] class_hold = '0;
  logic late_read = 1'b0;
  int   release_delay = 0;
  held_t held[$];
  int   posted_pops = 0;
  int   releases_seen = 0;
  int   clear_seen = 0;
  int   not_clear_seen = 0;

  always @(posedge clk) begin
    if (pop[ClassPosted]) begin
      posted_pops <= posted_pops + 1;
    end
  end

  for (genvar cls = 0; cls < 3; cls++) begin : gen_issue
    initial begin
      forever begin
        @(negedge clk);
        if (rst_n && issue_enable && !class_hold[cls] && head_valid[cls] &&
            ($urandom_range(99) < pop_percent)) begin
          rx_entry_t entry;
          exp_tlp item;
          int beats;
          issue_busy[cls] = 1'b1;
          entry = head[cls];
          if (expected[cls].size() == 0) begin
            fail($sformatf("class %0d popped a TLP that was not expected: %h", cls, entry.hdr));
          end
          item = expected[cls].pop_front();
          if (entry.hdr != item.hdr) begin
            fail($sformatf("class %0d header %h, expected %h", cls, entry.hdr, item.hdr));
          end
          check_route(item, entry.route);
          if (entry.stale != item.expect_stale) begin
            fail($sformatf("class %0d head %h stale flag %0d, expected %0d", cls, entry.hdr,
                           entry.stale, item.expect_stale));
          end
          if (cls == ClassNonPosted && np_head_skip != item.expect_skip) begin
            fail($sformatf("NP head %h skip flag %0d, expected %0d", entry.hdr, np_head_skip,
                           item.expect_skip));
          end
          if (cls != ClassPosted && int'(entry.p_stamp) != item.stamp) begin
            fail($sformatf("class %0d order stamp %0d, expected %0d", cls, entry.p_stamp, item.stamp
                 ));
          end
          if (cls != ClassPosted) begin
            if (entry.posted_clear != (posted_pops >= item.posted_before)) begin
              fail($sformatf(
                   "class %0d posted clear %0d after %0d posted pops, entry behind %0d posted",
                   cls,
                   entry.posted_clear,
                   posted_pops,
                   item.posted_before
                   ));
            end
            if (entry.posted_clear) begin
              clear_seen++;
            end else begin
              not_clear_seen++;
            end
          end
          beats = (cls == ClassNonPosted || (cls == ClassPosted && late_read)) ? 0 :
              (item.payload.size() + 7) / 8;
          for (int beat = 0; beat < beats; beat++) begin
            if (cls == ClassPosted) begin
              p_rd = '{en: 1'b1, addr: entry.data_ptr + RxDataPtrWidth'(beat)};
            end else begin
              cpl_rd = '{en: 1'b1, follow: (beat != 0), addr: entry.data_ptr};
            end
            // Clear only this class's read port, since the out-of-order
            // completion reader may have set the other one at this edge
            @(negedge clk);
            if (cls == ClassPosted) begin
              p_rd = '0;
            end else begin
              cpl_rd = '0;
            end
            @(negedge clk);
            for (int lane = 0; lane < 8; lane++) begin
              int index;
              logic [31:0] got;
              index = beat * 8 + lane;
              got   = (cls == ClassPosted) ? p_data[32*lane+:32] : cpl_data[32*lane+:32];
              if (index < item.payload.size() && got != item.payload[index]) begin
                fail($sformatf(
                     "class %0d dword %0d is %h, expected %h", cls, index, got, item.payload[index]
                     ));
              end
            end
          end
          if (cls == ClassPosted) begin
            held_t h;
            h.item = item;
            h.entry = entry;
            h.late = late_read;
            h.due = int'(cycle) + (late_read ? release_delay + $urandom_range(100) :
                1 + $urandom_range(3));
            held.push_back(h);
          end
          if (cls == ClassCpl) begin
            cpl_pop_seq = item.cpl_seq;
            cpl_pop_hdr = item.hdr;
          end
          pop[cls] = 1'b1;
          @(negedge clk);
          pop[cls] = 1'b0;
          issue_busy[cls] = 1'b0;
          pops_seen++;
        end
      end
    end
  end

  // POSTED RELEASE MODEL
  initial begin
    forever begin
      @(negedge clk);
      if (rst_n && held.size() > 0 && int'(cycle) >= held[0].due) begin
        held_t h;
        h = held[0];
        if (h.late) begin
          for (int beat = 0; beat < (h.item.payload.size() + 7) / 8; beat++) begin
            p_rd = '{en: 1'b1, addr: h.entry.data_ptr + RxDataPtrWidth'(beat)};
            @(negedge clk);
            p_rd = '0;
            @(negedge clk);
            for (int lane = 0; lane < 8; lane++) begin
              int index;
              index = beat * 8 + lane;
              if (index < h.item.payload.size() && p_data[32*lane+:32] != h.item.payload[index])
              begin
                fail($sformatf(
                     "late read of header %h: dword %0d is %h, expected %h",
                     h.item.hdr,
                     index,
                     p_data[32*lane+:32],
                     h.item.payload[index]
                     ));
              end
            end
          end
        end
        void'(held.pop_front());
        p_release = 1'b1;
        @(negedge clk);
        p_release = 1'b0;
        releases_seen++;
      end
    end
  end

  // OUT-OF-ORDER COMPLETION ISSUE
  // While cpl_ooo is set (and class_hold[ClassCpl] keeps the in-order model
  // away), the process below serves the completion head whatever entry it is.
  // It finds the entry among the expected completions, checks its header,
  // route, commit index and payload (the first beat read at data_ptr, every
  // later one with follow set and a random address), and that every older
  // completion still queued is a peer completion for a port held since the
  // last pop (and still in the pass mask) and for another requester port than
  // the head's. Between serves it may draw new hold and pass masks from
  // cpl_mask_ports.
  logic cpl_ooo = 1'b0;
  int cpl_ooo_percent = 50;  // chance that a valid head is served in a cycle
  int cpl_mask_percent = 0;  // chance that the masks change in a cycle
  logic [MaxPorts-1:0] cpl_mask_ports = '0;
  int cpl_read_gap = 2;  // idle cycles between beat reads, at most
  logic [MaxPorts-1:0] hold_seen = '0;  // ports held since the last completion pop
  int cpl_served = 0;
  int cpl_passed_pops = 0;  // pops of a completion that passed an older one
  int cpl_pop_credits = 0;  // data credits of the completion popped in this cycle

  always @(posedge clk) begin
    if (pop[ClassCpl]) begin
      hold_seen <= cpl_hold_ports;
    end else begin
      hold_seen <= hold_seen | cpl_hold_ports;
    end
  end

  function automatic int hdr_data_credits(tlp_hdr_t hdr);
    return hdr[0][30] ? ((((hdr[0][9:0] == 0) ? 1024 : int'(hdr[0][9:0])) + 3) / 4) : 0;
  endfunction

  function automatic string cpl_name(exp_tlp item);
    if (item.route.dest == RoutePeer) begin
      return $sformatf("completion %0d for port %0d", item.cpl_seq, item.route.egress_port);
    end
    return $sformatf("completion %0d (route %0d)", item.cpl_seq, item.route.dest);
  endfunction

  // Reads the payload of a completion at the head and checks every dword
  task automatic read_cpl_payload(exp_tlp item, logic [RxDataPtrWidth-1:0] data_ptr);
    int beats;
    beats = (item.payload.size() + 7) / 8;
    for (int beat = 0; beat < beats; beat++) begin
      cpl_rd.en = 1'b1;
      cpl_rd.follow = (beat != 0);
      cpl_rd.addr = (beat == 0) ? data_ptr : RxDataPtrWidth'($urandom());
      @(negedge clk);
      cpl_rd = '0;
      for (int lane = 0; lane < 8; lane++) begin
        int index;
        index = beat * 8 + lane;
        if (index < item.payload.size() && cpl_data[32*lane+:32] != item.payload[index]) begin
          fail($sformatf("%s, header %h: dword %0d is %h, expected %h", cpl_name(item), item.hdr,
                         index, cpl_data[32*lane+:32], item.payload[index]));
        end
      end
      repeat ($urandom_range(cpl_read_gap)) @(negedge clk);
    end
  endtask

  // Checks the head and reads its payload, keeping it. Returns its place
  // among the expected completions.
  task automatic check_cpl_head(output int index, output exp_tlp item);
    rx_entry_t entry;
    logic [MaxPorts-1:0] passed;
    if (!head_valid[ClassCpl]) begin
      fail("completion head served while not valid");
    end
    issue_busy[ClassCpl] = 1'b1;
    entry = head[ClassCpl];
    index = -1;
    for (int i = 0; i < expected[ClassCpl].size(); i++) begin
      if (index < 0 && expected[ClassCpl][i].hdr == entry.hdr) begin
        index = i;
      end
    end
    if (index < 0) begin
      fail($sformatf("completion head %h not expected", entry.hdr));
    end
    item = expected[ClassCpl][index];
    check_route(item, entry.route);
    if (entry.stale != item.expect_stale) begin
      fail($sformatf("%s: stale flag %0d", cpl_name(item), entry.stale));
    end
    if (int'(entry.p_stamp) != item.stamp ||
        entry.posted_clear != (posted_pops >= item.posted_before)) begin
      fail($sformatf("%s: order stamp %0d clear %0d, expected %0d behind %0d posted", cpl_name(item),
                     entry.p_stamp, entry.posted_clear, item.stamp, item.posted_before));
    end
    if (entry.cpl_seq != RxCplCountWidth'(item.cpl_seq)) begin
      fail($sformatf("%s: commit index %0d, expected %0d", cpl_name(item), entry.cpl_seq,
                     RxCplCountWidth'(item.cpl_seq)));
    end
    if (item.route.dest == RoutePeer && cpl_hold_ports[item.route.egress_port]) begin
      fail($sformatf("%s offered while its port is held (%b)", cpl_name(item), cpl_hold_ports));
    end
    passed = hold_seen | cpl_hold_ports;
    for (int i = 0; i < index; i++) begin
      exp_tlp older;
      older = expected[ClassCpl][i];
      if (older.route.dest != RoutePeer || !passed[older.route.egress_port] ||
          !cpl_pass_ports[older.route.egress_port]) begin
        fail($sformatf("%s passed %s, with ports %b held since the last pop", cpl_name(item),
                       cpl_name(older), passed));
      end
      if (item.route.dest == RoutePeer && older.route.egress_port == item.route.egress_port) begin
        fail($sformatf("%s passed %s for the same requester port", cpl_name(item),
                       cpl_name(older)));
      end
    end
    read_cpl_payload(item, entry.data_ptr);
  endtask

  // Pops the head checked by check_cpl_head, in the cycle after this falling edge
  task automatic pop_checked_cpl(int index, exp_tlp item);
    if (index > 0) begin
      cpl_passed_pops++;
    end
    expected[ClassCpl].delete(index);
    cpl_pop_credits = hdr_data_credits(item.hdr);
    cpl_pop_seq = item.cpl_seq;
    cpl_pop_hdr = item.hdr;
    pop[ClassCpl] = 1'b1;
    @(negedge clk);
    pop[ClassCpl] = 1'b0;
    issue_busy[ClassCpl] = 1'b0;
    pops_seen++;
    cpl_served++;
  endtask

  initial begin
    forever begin
      @(negedge clk);
      if (rst_n && cpl_ooo) begin
        if ($urandom_range(99) < cpl_mask_percent) begin
          logic [MaxPorts-1:0] hold;
          // A head kept since it passed completions for a port may still pop
          // when that port is no longer held, so the ports held since the last
          // pop stay in the pass mask
          hold = MaxPorts'($urandom()) & cpl_mask_ports;
          cpl_pass_mask = hold | (MaxPorts'($urandom()) & cpl_mask_ports) | hold_seen |
              cpl_hold_mask;
          cpl_hold_mask = hold;
        end else if (head_valid[ClassCpl] && ($urandom_range(99) < cpl_ooo_percent)) begin
          int index;
          exp_tlp item;
          check_cpl_head(index, item);
          pop_checked_cpl(index, item);
        end
      end
    end
  end

  // Starts and ends an out-of-order phase: the in-order model leaves the
  // completion queue, and the oldest index is no longer held to the pops
  task automatic begin_cpl_ooo(int percent);
    class_hold[ClassCpl] = 1'b1;
    cpl_passing = 1'b1;
    cpl_mask_mode = 1'b1;
    cpl_hold_mask = '0;
    cpl_pass_mask = '0;
    cpl_mask_percent = 0;
    cpl_ooo_percent = percent;
    cpl_ooo = 1'b1;
  endtask

  // Waits until every expected completion has left and the issue side is idle
  task automatic wait_cpls_left(string where, int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (expected[ClassCpl].size() != 0 || issue_busy[ClassCpl]) begin
      @(negedge clk);
      waited++;
      if (waited > limit) begin
        fail($sformatf("%s: %0d completions did not leave", where, expected[ClassCpl].size()));
      end
    end
  endtask

  // The pass mask keeps the ports held so far until every completion has left,
  // because a head that passed their completions may still pop.
  task automatic end_cpl_ooo(string where);
    cpl_mask_percent = 0;
    cpl_hold_mask = '0;
    cpl_ooo_percent = 100;
    wait_cpls_left(where, 20000);
    cpl_ooo = 1'b0;
    cpl_pass_mask = '0;
    cpl_mask_mode = 1'b0;
    drain(where);
    // The drain can end in the cycle of the oldest index's last step, which
    // the pop count takes over at the next edge
    @(negedge clk);
    cpl_passing = 1'b0;
    class_hold[ClassCpl] = 1'b0;
  endtask

  // COMPLETION CREDIT RETURN
  // While cpl_credit_strict is set, the only completion credits returned are
  // those of pops (no completion is dropped at its last beat): the data
  // credits of a pop come back in the cycle after it, and its header credit
  // then too or later, one a cycle. The header credits held back are counted
  // and compared with the queue's own count.
  logic cpl_credit_strict = 1'b0;
  logic cpl_pop_d = 1'b0;
  int cpl_pop_credits_d = 0;
  int cplh_withheld = 0;
  int cplh_withheld_max = 0;
  int cplh_withheld_pops = 0;
  int cplh_first_withheld_in_use = -1;  // indices in use at the first header credit held back

  always @(posedge clk) begin
    cpl_pop_d <= pop[ClassCpl];
    cpl_pop_credits_d <= pop[ClassCpl] ? cpl_pop_credits : 0;
  end

  always @(negedge clk) begin
    if (rst_n && cpl_credit_strict && !fc_return.init) begin
      if (int'(fc_return.count.cpld) != cpl_pop_credits_d) begin
        fail($sformatf("cycle %0d: %0d completion data credits returned, expected %0d", cycle,
                       fc_return.count.cpld, cpl_pop_credits_d));
      end
      if (fc_return.count.cplh > 8'd1) begin
        fail($sformatf("cycle %0d: %0d completion header credits returned in a cycle", cycle,
                       fc_return.count.cplh));
      end
      if (cpl_pop_d && fc_return.count.cplh == 8'd0) begin
        if (cplh_withheld_pops == 0) begin
          cplh_first_withheld_in_use = int'(RxCplCountWidth'(cpl_count.committed - cpl_count.oldest));
        end
        cplh_withheld++;
        cplh_withheld_pops++;
      end else if (!cpl_pop_d && fc_return.count.cplh == 8'd1) begin
        if (cplh_withheld == 0) begin
          fail($sformatf("cycle %0d: completion header credit returned with none held back", cycle));
        end
        cplh_withheld--;
      end
      if (cplh_withheld > cplh_withheld_max) begin
        cplh_withheld_max = cplh_withheld;
      end
      if (cplh_withheld != int'(u_rx.gen_class[ClassCpl].gen_cpl.u_cplq.withheld_q)) begin
        fail($sformatf("cycle %0d: %0d header credits held back by the returns, %0d by the queue",
                       cycle, cplh_withheld, u_rx.gen_class[ClassCpl].gen_cpl.u_cplq.withheld_q));
      end
    end
  end

  // The unit stays busy while completion indices are in use or header
  // credits are held back
  always @(negedge clk) begin
    if (rst_n && !rx_busy && (cpl_count.committed != cpl_count.oldest ||
                              (cpl_credit_strict && cplh_withheld != 0))) begin
      fail($sformatf("cycle %0d: receive unit not busy with completion indices %0d to %0d in use, %0d header credits held back",
                     cycle, cpl_count.oldest, cpl_count.committed, cplh_withheld));
    end
  end

  // PAYLOAD BEAT LIST
  // The free list is watched through its own counters
  int beats_empty_cycles = 0;
  int beats_give_back_free = 0;  // cancelled beats put back while other beats are freed
  int beats_give_back_empty = 0;  // cancelled beats put back into an empty list
  int beats_take_free = 0;  // a beat taken while beats are freed

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_rx.u_cpl_beats.empty_q) begin
        beats_empty_cycles++;
      end
      if (u_rx.u_cpl_beats.give_back && u_rx.u_cpl_beats.free_i) begin
        beats_give_back_free++;
      end
      if (u_rx.u_cpl_beats.give_back && u_rx.u_cpl_beats.empty_q) begin
        beats_give_back_empty++;
      end
      if (u_rx.u_cpl_beats.take_i && u_rx.u_cpl_beats.free_i) begin
        beats_take_free++;
      end
    end
  end

  function automatic int beats_free();
    return int'(u_rx.u_cpl_beats.free_count);
  endfunction

  // ERROR AND COMPLETION MONITORS
  always @(negedge clk) begin
    if (rst_n && err.valid) begin
      errors_seen++;
      if (cycle - last_beat_cycle > max_err_delay) begin
        max_err_delay = cycle - last_beat_cycle;
      end
      if (exp_err.size() == 0) begin
        fail($sformatf("unexpected error report %0d for header %h", err.err, err.hdr));
      end
      if (err.err != exp_err[0] || err.hdr != exp_err_hdr[0] || !err.has_hdr ||
          err.port != PortIdxWidth'(PortIndex)) begin
        fail($sformatf(
             "error report %0d for %h, expected %0d for %h",
             err.err,
             err.hdr,
             exp_err[0],
             exp_err_hdr[0]
             ));
      end
      void'(exp_err.pop_front());
      void'(exp_err_hdr.pop_front());
    end
  end

  int syn_percent = 70;

  // Ready is chosen at the falling edge, and the request it takes is checked then.
  always @(negedge clk) begin
    logic ready;
    ready = ($urandom_range(99) < syn_percent);
    if (rst_n && syn_valid && ready) begin
      tlp_hdr_t hdr;
      int doom_index;
      syn_seen++;
      doom_index = -1;
      for (int index = 0; index < exp_doom.size(); index++) begin
        tlp_hdr_t candidate;
        candidate = exp_doom[index];
        if (syn.tag == candidate[1][15:8]) begin
          doom_index = index;
        end
      end
      if (doom_index >= 0) begin
        hdr = exp_doom[doom_index];
        exp_doom.delete(doom_index);
        // Four dwords from a 4 KB-aligned address with every byte enabled
        if (syn.byte_count != ByteCountWidth'(16) || syn.lower_addr != '0) begin
          fail($sformatf("UR completion for a port that left normal: %p", syn));
        end
      end else if (exp_syn.size() == 0) begin
        fail($sformatf("unexpected synthesized completion request %p", syn));
      end else begin
        hdr = exp_syn.pop_front();
      end
      if (syn.status != CplUr || syn.requester_id != hdr[1][31:16] || syn.tag != hdr[1][15:8] ||
          syn.port != PortIdxWidth'(PortIndex)) begin
        fail($sformatf("synthesized completion %p for header %h", syn, hdr));
      end
    end
    syn_ready = ready;
  end

  // CAM RESPONDER
  typedef struct {
    int due;
    cam_rsp_t rsp;
  } cam_pending_t;

  cam_pending_t cam_queue[$];
  int gnt_percent = 70;
  int cam_latency = 2;

  // Responses change right after the rising edge, so that every falling-edge
  // monitor sees one value for the whole cycle. The grant answers the request
  // of the current cycle, so it is chosen at the falling edge.
  always @(posedge clk) begin
    cam_rsp <= '0;
    if (cam_queue.size() > 0 && cam_queue[0].due <= int'(cycle)) begin
      cam_pending_t item;
      item = cam_queue.pop_front();
      cam_rsp <= item.rsp;
    end
  end

  always @(negedge clk) begin
    cam_gnt <= 1'b0;
    if (rst_n && cam_req.valid && ($urandom_range(99) < gnt_percent)) begin
      cam_pending_t item;
      cam_result_t  result;
      result = cam_model(cam_req.page, cam_req.write);
      item.due = int'(cycle) + cam_latency - 1;
      item.rsp = '0;
      item.rsp.valid = 1'b1;
      item.rsp.hit = result.hit;
      item.rsp.permit = result.permit;
      item.rsp.egress_port = PortIdxWidth'(result.egress);
      item.rsp.version = cam_version;
      cam_queue.push_back(item);
      cam_gnt <= 1'b1;
      lookups++;
    end
  end

  // QUIESCENCE
  task automatic drain(string where);
    int waited;
    waited = 0;
    while (expected[0].size() + expected[1].size() + expected[2].size() + exp_err.size() +
           exp_syn.size() != 0 || cam_queue.size() != 0 || issue_busy != '0 || held.size() != 0 ||
           p_release) begin
      @(negedge clk);
      waited++;
      if (waited > 40000) begin
        fail($sformatf(
             "%s: queues did not drain (P %0d NP %0d Cpl %0d err %0d syn %0d)",
             where,
             expected[0].size(),
             expected[1].size(),
             expected[2].size(),
             exp_err.size(),
             exp_syn.size()
             ));
      end
    end
    repeat (8) @(negedge clk);
    if (head_valid != '0) begin
      fail($sformatf("%s: heads left valid %b", where, head_valid));
    end
    // Completions leave in any order, and the oldest index steps by one a
    // cycle past the indices that left, so it may trail the last pop
    waited = 0;
    while (cpl_count.committed != cpl_count.oldest && waited < 2 ** RxCplCountWidth + 8) begin
      @(negedge clk);
      waited++;
    end
    if (cpl_count.committed != cpl_count.oldest) begin
      fail($sformatf("%s: %0d completions committed, oldest index %0d (modulo %0d)", where,
                     cpl_count.committed, cpl_count.oldest, 2 ** RxCplCountWidth));
    end
    if (cpl_committed_unb != cpl_commits) begin
      fail($sformatf("%s: %0d completions committed, %0d sent to be committed", where,
                     cpl_committed_unb, cpl_commits));
    end
    check_credit_balance(where);
    if (rx_busy) begin
      fail($sformatf("%s: receive unit busy with its queues empty", where));
    end
    $display("%s: done at cycle %0d", where, cycle);
  endtask

  // TESTS
  logic [31:0] payload[$];

  task automatic test_posted_host(int count);
    for (int i = 0; i < count; i++) begin
      logic [63:0] address;
      int dwords;
      int max_dwords;
      address = {16'h0, 36'($urandom_range(1, 32'hFFFF_FFFF)) | (36'($urandom()) << 32), 12'h0};
      if ($urandom_range(3) == 0) begin
        address[63:32] = 0;
        address[31:12] = 20'($urandom_range(1, 20'h7FFFF));
      end
      address[11:2] = 10'($urandom());
      max_dwords = 1024 - int'(address[11:2]);
      if (max_dwords > 128) begin
        max_dwords = 128;
      end
      dwords = $urandom_range(1, max_dwords);
      random_payload(payload, dwords);
      send_good(mem_hdr(1'b1, address, dwords, dev_rid(PortIndex, $urandom_range(3))), payload,
                $urandom_range(2));
    end
    drain("posted host writes");
  endtask

  task automatic test_errors();
    logic [15:0] rid;
    rid = dev_rid(PortIndex);
    // MPS exceeded
    mps_sel = 2'd0;
    random_payload(payload, 64);
    send_bad(mem_hdr(1'b1, 64'h1000_0000, 64, rid), payload, ErrMalformed);
    mps_sel = 2'd2;
    // 4 KB crossing, write and read
    random_payload(payload, 8);
    send_bad(mem_hdr(1'b1, 64'h1000_0FF0, 8, rid), payload, ErrMalformed);
    payload.delete();
    send_bad(mem_hdr(1'b0, 64'h1000_0F00, 128, rid), payload, ErrMalformed);
    // Read over 512 bytes
    send_bad(mem_hdr(1'b0, 64'h1000_0000, 129, rid), payload, ErrMalformed);
    // Length against the dwords received, short and long, one and several beats
    random_payload(payload, 20);
    send_bad(mem_hdr(1'b1, 64'h1000_0000, 24, rid), payload, ErrMalformed);
    random_payload(payload, 3);
    send_bad(mem_hdr(1'b1, 64'h1000_0000, 2, rid), payload, ErrMalformed);
    random_payload(payload, 17);
    send_bad(mem_hdr(1'b1, 64'h1000_0000, 16, rid), payload, ErrMalformed);
    // Read carrying data
    random_payload(payload, 1);
    send_bad(mem_hdr(1'b0, 64'h1000_0000, 1, rid), payload, ErrMalformed);
    // Reserved type and prefix
    payload.delete();
    begin
      tlp_hdr_t hdr;
      hdr = mem_hdr(1'b0, 64'h1000_0000, 1, rid);
      hdr[0][28:24] = 5'b00111;
      send_bad(hdr, payload, ErrMalformed);
      hdr = mem_hdr(1'b0, 64'h1000_0000, 1, rid);
      hdr[0][31:29] = 3'b100;
      send_bad(hdr, payload, ErrMalformed);
      // Traffic class other than 0
      random_payload(payload, 4);
      hdr = mem_hdr(1'b1, 64'h1000_0000, 4, rid);
      hdr[0][22:20] = 3'd1;
      send_bad(hdr, payload, ErrMalformed);
      // Poisoned write and completion
      hdr = mem_hdr(1'b1, 64'h1000_0000, 4, rid);
      hdr[0][14] = 1'b1;
      send_bad(hdr, payload, ErrPoisoned);
      hdr = cpl_hdr(dev_rid(PortIndex), {8'h00, 5'(PortIndex), 3'd0}, 8'h05, 4);
      hdr[0][14] = 1'b1;
      send_bad(hdr, payload, ErrPoisoned);
      // Malformed beats poisoned in precedence
      hdr = mem_hdr(1'b1, 64'h1000_0FF8, 4, rid);
      hdr[0][14] = 1'b1;
      send_bad(hdr, payload, ErrMalformed);
      // Source validation, write, read and message
      send_bad(mem_hdr(1'b1, 64'h1000_0000, 4, dev_rid(3)), payload, ErrSrcValid);
      payload.delete();
      send_bad(mem_hdr(1'b0, 64'h1000_0000, 4, dev_rid(5), 8'h44), payload, ErrSrcValid);
      send_bad(msg_hdr(dev_rid(1), MsgAssertIntA, 3'b100), payload, ErrSrcValid);
      // Poisoned beats source validation
      random_payload(payload, 4);
      hdr = mem_hdr(1'b1, 64'h1000_0000, 4, dev_rid(3));
      hdr[0][14] = 1'b1;
      send_bad(hdr, payload, ErrPoisoned);
      // Error messages, consumed messages and an undefined code
      payload.delete();
      send_bad(msg_hdr(rid, MsgErrCor, 3'b000), payload, ErrMsgCor);
      send_bad(msg_hdr(rid, MsgErrNonFatal, 3'b000), payload, ErrMsgNonFatal);
      send_bad(msg_hdr(rid, MsgErrFatal, 3'b000), payload, ErrMsgFatal);
      send(msg_hdr(rid, MsgPmPme, 3'b000), payload, 0);
      send(msg_hdr(rid, MsgLtr, 3'b100), payload, 0);
      send_bad(msg_hdr(rid, 8'h60, 3'b100), payload, ErrUnsupported);
      // Completion with a length that misses its beats
      random_payload(payload, 5);
      send_bad(cpl_hdr(dev_rid(PortIndex), {8'h00, 5'(PortIndex), 3'd0}, 8'h06, 6), payload,
               ErrMalformed, 5);
    end
    drain("error outcomes");
    $display("worst error report delay after the last beat: %0d cycles", max_err_delay);
    if (max_err_delay > 1) begin
      fail("an error was reported later than the cycle after the last beat");
    end
  endtask

  task automatic test_dropped_run(int count);
    tlp_hdr_t hdr;
    random_payload(payload, 16);
    for (int i = 0; i < count; i++) begin
      hdr = mem_hdr(1'b1, 64'h2000_0000 + 64'(i * 64), 16, dev_rid(PortIndex));
      hdr[0][14] = 1'b1;
      send_bad(hdr, payload, ErrPoisoned);
    end
    payload.delete();
    for (int i = 0; i < count / 2; i++) begin
      send_bad(mem_hdr(1'b0, 64'h2000_0000, 8, dev_rid(7), 8'(i)), payload, ErrSrcValid);
    end
    random_payload(payload, 8);
    for (int i = 0; i < 16; i++) begin
      send_good(mem_hdr(1'b1, 64'h3000_0000 + 64'(i * 4096), 8, dev_rid(PortIndex)), payload);
    end
    drain("dropped run then good traffic");
  endtask

  task automatic test_overflow();
    issue_enable = 1'b0;
    payload.delete();
    payload.push_back(32'h1234_5678);
    for (int i = 0; i < InitPh; i++) begin
      send_good(mem_hdr(1'b1, 64'h4000_0000 + 64'(i * 4), 1, dev_rid(PortIndex)), payload);
    end
    repeat (4) @(negedge clk);
    ignore_credits = 1'b1;
    send_bad(mem_hdr(1'b1, 64'h4000_1000, 1, dev_rid(PortIndex)), payload, ErrOverflow);
    ignore_credits = 1'b0;
    repeat (4) @(negedge clk);
    issue_enable = 1'b1;
    drain("receiver overflow");
  endtask

  task automatic test_decode();
    logic [15:0] rid;
    rid = dev_rid(PortIndex);
    payload.delete();
    payload.push_back(32'hCAFE_0001);
    // MSI window
    send_good(mem_hdr(1'b1, 64'hFEE0_0040, 1, rid), payload);
    payload.push_back(32'hCAFE_0002);
    send_good(mem_hdr(1'b1, 64'hFEE0_1040, 2, rid), payload);
    payload.delete();
    send_good(mem_hdr(1'b0, 64'hFEE0_0040, 1, rid), payload);
    // Own bridge windows
    random_payload(payload, 4);
    send_good(mem_hdr(1'b1, {32'h0, mem_base(PortIndex), 20'h01000}, 4, rid), payload);
    send_good(mem_hdr(1'b1, {pref_base(PortIndex), 20'h00100}, 4, rid), payload);
    // Peer windows: hit with permit, hit without, miss, through both window types
    send_good(mem_hdr(1'b1, {32'h0, mem_base(3), 20'h02000}, 4, rid), payload, 6, 1'b1);
    send_good(mem_hdr(1'b1, {32'h0, mem_base(4), 20'h02000}, 4, rid), payload, 6, 1'b1);
    send_good(mem_hdr(1'b1, {32'h0, mem_base(5), 20'h02000}, 4, rid), payload, 6, 1'b1);
    send_good(mem_hdr(1'b1, {pref_base(3), 20'h03000}, 4, rid), payload, 6, 1'b1);
    send_good(mem_hdr(1'b1, {pref_base(7), 20'h03000}, 4, rid), payload, 6, 1'b1);
    payload.delete();
    send_good(mem_hdr(1'b0, {32'h0, mem_base(4), 20'h02000}, 4, rid, 8'h21), payload, 6, 1'b1);
    send_good(mem_hdr(1'b0, {32'h0, mem_base(3), 20'h02000}, 4, rid, 8'h22), payload, 6, 1'b1);
    // Unclaimed below the host window and above the address width
    random_payload(payload, 2);
    send_good(mem_hdr(1'b1, 64'h0000_0100, 2, rid), payload);
    send_good(mem_hdr(1'b1, 64'h0001_0000_0000_1000, 2, rid), payload);
    // Window of port 6 is closed, so its range is host memory
    send_good(mem_hdr(1'b1, {32'h0, mem_base(6), 20'h00000}, 2, rid), payload);
    // IO, configuration, locked and atomic requests
    payload.delete();
    begin
      tlp_hdr_t hdr;
      hdr = mem_hdr(1'b0, 64'h0000_1000, 1, rid, 8'h30);
      hdr[0][31:24] = TlpIoRd;
      send_good(hdr, payload);
      hdr[0][31:24] = TlpCfgRd0;
      send_good(hdr, payload);
      hdr[0][31:24] = TlpMemRdLk32;
      send_good(hdr, payload);
      random_payload(payload, 1);
      hdr[0][31:24] = TlpIoWr;
      send_good(hdr, payload);
      hdr[0][31:24] = TlpFetchAdd32;
      send_good(hdr, payload);
    end
    // INTx messages are queued for the issue logic
    payload.delete();
    send_good(msg_hdr(rid, MsgAssertIntB, 3'b100), payload);
    send_good(msg_hdr(rid, MsgDeassertIntB, 3'b100), payload);
    // Completions by requester ID
    random_payload(payload, 3);
    send_good(cpl_hdr(16'h0000, {8'h00, 5'(PortIndex), 3'd0}, 8'h11, 3), payload);
    send_good(cpl_hdr(16'h0000, dev_rid(5, 2), 8'h12, 3), payload);
    send_good(cpl_hdr(16'h0000, dev_rid(PortIndex), 8'h13, 3), payload);
    send_good(cpl_hdr(16'h0000, {8'h00, 5'd1, 3'd0}, 8'h14, 3), payload);
    payload.delete();
    send_good(cpl_hdr(16'h0000, dev_rid(0), 8'h15, 0), payload);
    drain("route decode");
    // Bus master enable clear
    bus_master_en = 1'b0;
    random_payload(payload, 4);
    send_good(mem_hdr(1'b1, 64'h1000_0000, 4, rid), payload);
    send_good(mem_hdr(1'b1, {32'h0, mem_base(3), 20'h02000}, 4, rid), payload);
    payload.delete();
    send_good(mem_hdr(1'b0, 64'h1000_0000, 4, rid), payload);
    drain("bus master disabled");
    bus_master_en = 1'b1;
  endtask

  // RESERVED FORMATS AND TYPES
  // A TLP prefix or a reserved format and type is reported as malformed and
  // never answered, because its class and requester are unknown. It counts
  // against the non-posted header credits, and the credit returns with the
  // register behind its last beat. The completion-request consumer is held
  // off here, so a request for one of them would stay on syn_o.
  int nph_returned = 0;

  always @(negedge clk) begin
    if (rst_n && !fc_return.init) begin
      nph_returned += int'(fc_return.count.nph);
    end
  end

  task automatic send_reserved(tlp_hdr_t hdr, logic [31:0] payload[$], err_type_e kind);
    int returned_before;
    returned_before = nph_returned;
    send_bad(hdr, payload, kind);
    repeat (4) @(negedge clk);
    if (syn_valid) begin
      fail($sformatf("completion request %p for a TLP of reserved format or type %h", syn, hdr));
    end
    // An overflowing TLP took no credit and returns none
    if (nph_returned - returned_before != ((kind == ErrOverflow) ? 0 : 1)) begin
      fail($sformatf("%0d non-posted header credits returned after reserved TLP %h (error %0d)",
                     nph_returned - returned_before, hdr, kind));
    end
  endtask

  task automatic test_reserved_unanswered();
    logic [15:0] rid;
    tlp_hdr_t hdr;
    rid = dev_rid(PortIndex);
    syn_percent = 0;
    payload.delete();
    // A local prefix in front of a memory read from the port's device: dword 1
    // holds the read's first dword, and the requester ID and tag follow
    hdr = '0;
    hdr[0] = 32'h8000_0000;
    hdr[1] = dw0(TlpMemRd32, 1);
    hdr[2] = {rid, 8'h2A, 8'h0F};
    hdr[3] = 32'h1000_0000;
    send_reserved(hdr, payload, ErrMalformed);
    // Reserved formats and types that carry a requester ID and tag in dword 1
    begin
      logic [7:0] codes[$] = '{8'h07, 8'h03, 8'h0C, 8'h1B, 8'h24, 8'hA0};
      foreach (codes[i]) begin
        hdr = mem_hdr(1'b0, 64'h1000_0000, 1, rid, 8'(8'h30 + i));
        hdr[0][31:24] = codes[i];
        send_reserved(hdr, payload, ErrMalformed);
      end
    end
    // A reserved type with payload
    random_payload(payload, 12);
    hdr = mem_hdr(1'b1, 64'h1000_0000, 12, rid, 8'h3F);
    hdr[0][31:24] = 8'h41;
    send_reserved(hdr, payload, ErrMalformed);
    drain("reserved formats and types");
    // Beyond the non-posted credits it is an overflow, also without an answer
    issue_enable = 1'b0;
    payload.delete();
    for (int i = 0; i < InitNph; i++) begin
      send_good(mem_hdr(1'b0, 64'h1000_0000 + 64'(i * 64), 1, rid, 8'(8'h40 + i)), payload);
    end
    repeat (4) @(negedge clk);
    ignore_credits = 1'b1;
    hdr = '0;
    hdr[0] = 32'h8000_0000;
    hdr[1] = dw0(TlpMemRd32, 1);
    hdr[2] = {rid, 8'h7F, 8'h0F};
    hdr[3] = 32'h1000_0000;
    send_reserved(hdr, payload, ErrOverflow);
    ignore_credits = 1'b0;
    issue_enable = 1'b1;
    drain("reserved TLP beyond the credits");
    syn_percent = 70;
  endtask

  // MEMORY SPACE ENABLE
  // A peer window takes requests only while its port's Memory Space Enable is
  // set. A closed window's range decodes as if no peer window held it: host
  // memory inside the host window, UR outside it. The ingress port's own
  // window keeps its rule whatever its own enable.
  task automatic test_mem_space();
    logic [15:0] rid;
    rid = dev_rid(PortIndex);
    random_payload(payload, 4);
    // A permitted peer write leaves its page's decision kept
    send_good(mem_hdr(1'b1, {32'h0, mem_base(3), 20'h06000}, 4, rid), payload, 6, 1'b1);
    drain("peer write with Memory Space Enable set");
    mem_space_off[3] = 1'b1;
    mem_space_off[4] = 1'b1;
    repeat (2) @(negedge clk);
    send_good(mem_hdr(1'b1, {32'h0, mem_base(3), 20'h06000}, 4, rid), payload, 6);
    send_good(mem_hdr(1'b1, {pref_base(3), 20'h03000}, 4, rid), payload, 6);
    send_good(mem_hdr(1'b1, {32'h0, mem_base(4), 20'h02000}, 4, rid), payload, 6);
    payload.delete();
    send_good(mem_hdr(1'b0, {32'h0, mem_base(3), 20'h02000}, 4, rid, 8'h61), payload, 6);
    send_good(mem_hdr(1'b0, {pref_base(3), 20'h03000}, 4, rid, 8'h62), payload, 6);
    send_good(mem_hdr(1'b0, {32'h0, mem_base(4), 20'h02000}, 4, rid, 8'h63), payload, 6);
    drain("closed peer windows inside the host window");
    // With the host window below them, the closed windows are unclaimed
    host_limit_page = 36'h7_FFFF;
    repeat (2) @(negedge clk);
    random_payload(payload, 4);
    send_good(mem_hdr(1'b1, {32'h0, mem_base(3), 20'h06000}, 4, rid), payload, 6);
    send_good(mem_hdr(1'b1, {pref_base(3), 20'h03000}, 4, rid), payload, 6);
    payload.delete();
    send_good(mem_hdr(1'b0, {32'h0, mem_base(3), 20'h02000}, 4, rid, 8'h64), payload, 6);
    send_good(mem_hdr(1'b0, {pref_base(3), 20'h03000}, 4, rid, 8'h65), payload, 6);
    drain("closed peer windows outside the host window");
    host_limit_page = HostLimitPage;
    // The ingress port's own windows with its own enable clear
    mem_space_off[PortIndex] = 1'b1;
    repeat (2) @(negedge clk);
    random_payload(payload, 4);
    send_good(mem_hdr(1'b1, {32'h0, mem_base(PortIndex), 20'h01000}, 4, rid), payload, 6);
    payload.delete();
    send_good(mem_hdr(1'b0, {pref_base(PortIndex), 20'h00100}, 4, rid, 8'h66), payload, 6);
    drain("own windows with Memory Space Enable clear");
    // Set again, the windows take peer requests
    mem_space_off = '0;
    repeat (2) @(negedge clk);
    random_payload(payload, 4);
    send_good(mem_hdr(1'b1, {32'h0, mem_base(3), 20'h06000}, 4, rid), payload, 6, 1'b1);
    payload.delete();
    send_good(mem_hdr(1'b0, {pref_base(3), 20'h03000}, 4, rid, 8'h67), payload, 6, 1'b1);
    drain("peer windows with Memory Space Enable set again");
  endtask

  task automatic test_cache();
    int lookups_before;
    gnt_percent = 100;
    random_payload(payload, 1);
    repeat (2) begin
      lookups_before = lookups;
      for (int i = 0; i < 12; i++) begin
        send_good(mem_hdr(1'b1, {32'h0, mem_base(3), 20'h05000} + 64'(i * 4), 1, dev_rid(PortIndex)
                  ), payload, 8, 1'b1);
      end
      drain("peer write run");
      if (lookups - lookups_before != 1) begin
        fail($sformatf("a run of writes to one page took %0d lookups", lookups - lookups_before));
      end
      // A table commit must make the kept decision miss
      cam_version = !cam_version;
    end
    gnt_percent = 70;
  endtask

  task automatic test_flush();
    random_payload(payload, 4);
    send_good(mem_hdr(1'b1, 64'h5000_0000, 4, dev_rid(PortIndex)), payload, 0);
    // A long write is cut by containment in its third beat
    random_payload(payload, 64);
    fork
      send(mem_hdr(1'b1, 64'h5000_1000, 64, dev_rid(PortIndex)), payload, 0);
      begin
        repeat (3) @(negedge clk);
        ctl = '{state: PortContained, flush: 1'b1};
        @(negedge clk);
        ctl = '{state: PortContained, flush: 1'b0};
      end
    join
    // Traffic after the flush is discarded
    random_payload(payload, 2);
    ignore_credits = 1'b1;
    send(mem_hdr(1'b1, 64'h5000_2000, 2, dev_rid(PortIndex)), payload, 4);
    ignore_credits = 1'b0;
    while (expected[0].size() != 0) begin
      @(negedge clk);
    end
    repeat (20) @(negedge clk);
    if (head_valid != '0) begin
      fail("a TLP received during containment reached a queue");
    end
    restore_port(10, 5, 5);
    if (inits_seen != 2) begin
      fail($sformatf("credits advertised %0d times, expected twice", inits_seen));
    end
    test_posted_host(20);
  endtask

  // Cycles from the last beat on the link to a valid posted head
  task automatic measure_head_latency(tlp_hdr_t hdr, string what, logic cam_route);
    int start;
    issue_enable = 1'b0;
    payload.delete();
    payload.push_back(32'h600D_0001);
    send_good(hdr, payload, 0, cam_route);
    start = last_beat_cycle;
    while (!head_valid[ClassPosted]) begin
      @(negedge clk);
    end
    $display("%s: posted head valid %0d cycles after the last beat", what, cycle - start);
    if (cam_inuse[cam_version] != 1'b1 || cam_inuse[!cam_version] != 1'b0) begin
      fail($sformatf("CAM table use %b with one entry under version %0d", cam_inuse, cam_version));
    end
    issue_enable = 1'b1;
    drain(what);
    if (cam_inuse != '0) begin
      fail("CAM table use left set with the queues empty");
    end
  endtask

  task automatic test_ghost_and_latency();
    int lookups_before;
    logic [63:0] address;
    address = {32'h0, mem_base(3), 20'h07000};
    // A peer write waiting for the CAM is cut by a length error, so its lookup
    // is granted after the offer was withdrawn.
    gnt_percent = 0;
    random_payload(payload, 20);
    send_bad(mem_hdr(1'b1, address, 24, dev_rid(PortIndex)), payload, ErrMalformed);
    random_payload(payload, 2);
    send_good(mem_hdr(1'b1, 64'h7000_0000, 2, dev_rid(PortIndex)), payload);
    repeat (10) @(negedge clk);
    if (expected[ClassPosted].size() != 1 || head_valid[ClassPosted]) begin
      fail("the route pipeline did not hold behind the waiting CAM request");
    end
    lookups_before = lookups;
    gnt_percent = 100;
    drain("withdrawn CAM request");
    payload.delete();
    payload.push_back(32'h600D_0000);
    send_good(mem_hdr(1'b1, address + 64'h40, 1, dev_rid(PortIndex)), payload, 0, 1'b1);
    drain("decision kept from the withdrawn request");
    if (lookups - lookups_before != 1) begin
      fail($sformatf(
           "withdrawn request and its successor took %0d lookups", lookups - lookups_before));
    end
    // A slow lookup outlives its cancelled TLP, whose slot is already reused
    cam_latency = 20;
    random_payload(payload, 20);
    send_bad(mem_hdr(1'b1, {32'h0, mem_base(3), 20'h09000}, 24, dev_rid(PortIndex)), payload,
             ErrMalformed);
    random_payload(payload, 2);
    send_good(mem_hdr(1'b1, 64'h7200_0000, 2, dev_rid(PortIndex)), payload);
    drain("slow lookup of a cancelled TLP");
    cam_latency = 2;
    // Unloaded latency to the queue head
    measure_head_latency(mem_hdr(1'b1, {32'h0, mem_base(3), 20'h08000}, 1, dev_rid(PortIndex)),
                         "one-beat peer write, CAM lookup", 1'b1);
    measure_head_latency(mem_hdr(1'b1, {32'h0, mem_base(3), 20'h08040}, 1, dev_rid(PortIndex)),
                         "one-beat peer write, kept decision", 1'b1);
    measure_head_latency(mem_hdr(1'b1, 64'h7100_0000, 1, dev_rid(PortIndex)), "one-beat host write",
                         1'b0);
    gnt_percent = 70;
  endtask

  // Posted host writes whose payload is read hundreds of cycles after the pop,
  // while the partner keeps sending on the credits the unit returns
  task automatic test_late_release(int count);
    late_read = 1'b1;
    release_delay = 200;
    for (int i = 0; i < count; i++) begin
      int dwords;
      dwords = $urandom_range(1, 64);
      random_payload(payload, dwords);
      send_good(mem_hdr(1'b1, 64'h6000_0000 + 64'(i) * 256, dwords, dev_rid(PortIndex)), payload,
                0);
    end
    drain("late posted release");
    late_read = 1'b0;
    release_delay = 0;
  endtask

  // Posted writes pass a held read and a held completion, with a second read
  // and completion queued behind them halfway through the run
  task automatic test_posted_pass(int count);
    logic [15:0] cpu_requester;
    cpu_requester = {8'h00, 5'(PortIndex), 3'd0};
    class_hold = 3'b110;
    payload.delete();
    send_good(mem_hdr(1'b0, 64'h7300_0000, 1, dev_rid(PortIndex)), payload);
    random_payload(payload, 4);
    send_good(cpl_hdr(dev_rid(PortIndex), cpu_requester, 8'h21, 4), payload);
    for (int i = 0; i < count; i++) begin
      random_payload(payload, 1);
      send_good(mem_hdr(1'b1, 64'h7400_0000 + 64'(i) * 64, 1, dev_rid(PortIndex)), payload, 0);
      if (i == count / 2) begin
        payload.delete();
        send_good(mem_hdr(1'b0, 64'h7300_1000, 1, dev_rid(PortIndex)), payload);
        random_payload(payload, 4);
        send_good(cpl_hdr(dev_rid(PortIndex), cpu_requester, 8'h22, 4), payload);
      end
    end
    while (expected[ClassPosted].size() != 0 || held.size() != 0) begin
      @(negedge clk);
    end
    if (!head_valid[ClassNonPosted] || !head[ClassNonPosted].posted_clear ||
        !head_valid[ClassCpl] || !head[ClassCpl].posted_clear) begin
      fail($sformatf("held heads valid %b, posted clear NP %0d Cpl %0d after %0d posted pops",
                     head_valid, head[ClassNonPosted].posted_clear, head[ClassCpl].posted_clear,
                     posted_pops));
    end
    class_hold = '0;
    drain("posted writes passing a held read and completion");
  endtask

  // COMPLETIONS PASSING A PARKED PEER COMPLETION
  // Pops the completion head at the falling edge, after checking its header and
  // its commit index
  task automatic pop_cpl_head(tlp_hdr_t want, logic [RxCplCountWidth-1:0] seq, string what);
    int index;
    if (!head_valid[ClassCpl] || head[ClassCpl].hdr != want) begin
      fail($sformatf("%s: completion head valid %0d header %h, expected %h", what,
                     head_valid[ClassCpl], head[ClassCpl].hdr, want));
    end
    if (head[ClassCpl].cpl_seq != seq) begin
      fail($sformatf("%s: commit index %0d, expected %0d", what, head[ClassCpl].cpl_seq, seq));
    end
    index = -1;
    foreach (expected[ClassCpl][i]) begin
      if (index < 0 && expected[ClassCpl][i].hdr == want) begin
        index = i;
      end
    end
    if (index < 0) begin
      fail($sformatf("%s: completion %h not expected", what, want));
    end else begin
      check_route(expected[ClassCpl][index], head[ClassCpl].route);
      expected[ClassCpl].delete(index);
    end
    cpl_pop_hdr = want;
    pop[ClassCpl] = 1'b1;
    @(negedge clk);
    pop[ClassCpl] = 1'b0;
    pops_seen++;
  endtask

  // A peer completion for port 5 at the head is parked. The completions for
  // the CPU and for port 6 pass it in their own order, while the later one for
  // port 5 waits behind it. The pops of the passing completions do not move
  // the oldest index, each head carries its commit index, the passing
  // completions return their header and payload credits at their pops, and
  // the credits of every completion are back once all have left.
  task automatic test_cpl_pass();
    localparam int unsigned HoldPort = 5;
    logic [15:0] cpu_requester;
    tlp_hdr_t parked;
    tlp_hdr_t held;
    tlp_hdr_t passing[4];
    logic [RxCplCountWidth-1:0] popped_before;
    cpu_requester = {8'h00, 5'(PortIndex), 3'd0};
    class_hold = 3'b100;
    repeat (4) @(negedge clk);
    cpl_passing = 1'b1;
    popped_before = cpl_count.oldest;
    parked = cpl_hdr(dev_rid(PortIndex), dev_rid(HoldPort), 8'h60, 16);
    held = cpl_hdr(dev_rid(PortIndex), dev_rid(HoldPort), 8'h61, 4);
    passing[0] = cpl_hdr(dev_rid(PortIndex), cpu_requester, 8'h62, 4);
    passing[1] = cpl_hdr(dev_rid(PortIndex), dev_rid(6), 8'h63, 8);
    passing[2] = cpl_hdr(dev_rid(PortIndex), cpu_requester, 8'h64, 4);
    passing[3] = cpl_hdr(dev_rid(PortIndex), dev_rid(6), 8'h65, 4);

    // Commit order: parked, passing 0 and 1, held, passing 2 and 3
    random_payload(payload, 16);
    send_good(parked, payload);
    random_payload(payload, 4);
    send_good(passing[0], payload);
    random_payload(payload, 8);
    send_good(passing[1], payload);
    random_payload(payload, 4);
    send_good(held, payload);
    send_good(passing[2], payload);
    send_good(passing[3], payload);
    repeat (30) @(negedge clk);
    if (!head_valid[ClassCpl] || head[ClassCpl].hdr != parked || !cpl_passable) begin
      fail($sformatf("parked completion: head valid %0d header %h, others waiting %0d",
                     head_valid[ClassCpl], head[ClassCpl].hdr, cpl_passable));
    end

    // Passing
    cpl_hold_port = PortIdxWidth'(HoldPort);
    cpl_hold = 1'b1;
    @(negedge clk);
    @(negedge clk);
    pop_cpl_head(passing[0], popped_before + 1, "CPU completion passing a parked one");
    pop_cpl_head(passing[1], popped_before + 2, "peer completion passing a parked one");
    pop_cpl_head(passing[2], popped_before + 4, "CPU completion passing two");
    pop_cpl_head(passing[3], popped_before + 5, "peer completion passing two");
    repeat (4) @(negedge clk);
    if (head_valid[ClassCpl] || cpl_passable) begin
      fail($sformatf("only completions for port %0d wait: head valid %0d header %h, others %0d",
                     HoldPort, head_valid[ClassCpl], head[ClassCpl].hdr, cpl_passable));
    end
    if (cpl_count.oldest != popped_before) begin
      fail($sformatf("oldest index moved from %0d to %0d past a parked completion", popped_before,
                     cpl_count.oldest));
    end
    // Only the two completions for port 5 hold credits: 16 and 4 dwords
    if (limit_cplh - used_cplh != InitCplh - 2 || limit_cpld - used_cpld != InitCpld - 5) begin
      fail($sformatf("partner completion credits %0d and %0d after four passed, expected %0d and %0d",
                     limit_cplh - used_cplh, limit_cpld - used_cpld, InitCplh - 2, InitCpld - 5));
    end

    // The parked completion and the one behind it leave in order
    cpl_hold = 1'b0;
    @(negedge clk);
    @(negedge clk);
    pop_cpl_head(parked, popped_before, "parked completion");
    repeat (6) @(negedge clk);
    if (cpl_count.oldest != popped_before + RxCplCountWidth'(3)) begin
      fail($sformatf("oldest index %0d after the parked completion left, expected %0d",
                     cpl_count.oldest, popped_before + RxCplCountWidth'(3)));
    end
    pop_cpl_head(held, popped_before + 3, "completion behind the parked one");
    repeat (6) @(negedge clk);
    if (cpl_count.oldest != popped_before + RxCplCountWidth'(6)) begin
      fail($sformatf("oldest index %0d after every completion left, expected %0d",
                     cpl_count.oldest, popped_before + RxCplCountWidth'(6)));
    end
    cpl_passing = 1'b0;
    class_hold = '0;
    drain("completions passing a parked peer completion");
  endtask

  // Peer completions queued while their requester port is not normal are
  // marked stale, also when the port is normal again before they leave. A
  // completion queued after that, and one for a CPU tag, are not marked.
  task automatic test_requester_down();
    logic [15:0] cpu_requester;
    int first;
    cpu_requester = {8'h00, 5'(PortIndex), 3'd0};
    class_hold = 3'b100;
    first = expected[ClassCpl].size();
    random_payload(payload, 4);
    send_good(cpl_hdr(dev_rid(PortIndex), dev_rid(5), 8'h50, 4), payload);
    send_good(cpl_hdr(dev_rid(PortIndex), dev_rid(6), 8'h51, 4), payload);
    send_good(cpl_hdr(dev_rid(PortIndex), cpu_requester, 8'h52, 4), payload);
    repeat (30) @(negedge clk);
    if (!head_valid[ClassCpl] || head[ClassCpl].stale) begin
      fail("completion head marked stale before its requester left normal");
    end
    expected[ClassCpl][first].expect_stale = 1'b1;
    port_down[5] = 1'b1;
    send_good(cpl_hdr(dev_rid(PortIndex), dev_rid(5), 8'h53, 4), payload);
    expected[ClassCpl][first+3].expect_stale = 1'b1;
    repeat (30) @(negedge clk);
    port_down[5] = 1'b0;
    send_good(cpl_hdr(dev_rid(PortIndex), dev_rid(5), 8'h54, 4), payload);
    repeat (30) @(negedge clk);
    if (busy_to != '0) fail($sformatf("busy_to %b with every completion routed", busy_to));
    class_hold = '0;
    drain("completions queued while their requester was not normal");
  endtask

  // Reads held in the NP queue for a port that leaves normal are answered at
  // once from the queue, lowest slot first, and marked to be skipped at issue.
  task automatic test_target_down();
    logic [15:0] rid;
    int waited;
    int first;
    rid = dev_rid(PortIndex);
    class_hold = 3'b010;
    payload.delete();
    first = expected[ClassNonPosted].size();
    send_good(mem_hdr(1'b0, 64'h7300_2000, 4, rid, 8'h40), payload);
    send_good(mem_hdr(1'b0, {32'h0, mem_base(3), 20'h04000}, 4, rid, 8'h41), payload, 0, 1'b1);
    send_good(mem_hdr(1'b0, {32'h0, mem_base(4), 20'h04000}, 4, rid, 8'h42), payload, 0, 1'b1);
    send_good(mem_hdr(1'b0, {32'h0, mem_base(3), 20'h05000}, 4, rid, 8'h43), payload, 0, 1'b1);
    send_good(mem_hdr(1'b0, 64'h7300_3000, 4, rid, 8'h44), payload);
    repeat (30) @(negedge clk);
    if (!busy_to[3] || !busy_to[4] || busy_to[5]) begin
      fail($sformatf("queued peer reads give busy_to %b", busy_to));
    end
    if (np_head_doom || np_head_skip) fail("NP head marked before its target left normal");
    expected[ClassNonPosted][first+1].expect_skip = 1'b1;
    expected[ClassNonPosted][first+3].expect_skip = 1'b1;
    exp_doom.push_back(expected[ClassNonPosted][first+1].hdr);
    exp_doom.push_back(expected[ClassNonPosted][first+3].hdr);
    port_down[3] = 1'b1;
    waited = 0;
    while (exp_doom.size() != 0 && waited < 360) begin
      @(negedge clk);
      waited++;
    end
    $display("two queued reads for a port that left normal answered %0d cycles after it", waited);
    if (exp_doom.size() != 0) fail("queued reads for a port that left normal not answered in 1 us");
    repeat (4) @(negedge clk);
    if (busy_to[3] || !busy_to[4]) fail($sformatf("busy_to %b after the answers", busy_to));
    port_down[3] = 1'b0;
    class_hold = '0;
    drain("reads queued for a port that left normal");
    if (rx_busy) fail("receive unit busy with its queues empty");
  endtask

  // Peer writes routed while their target is not normal are routed to be
  // discarded and hold nothing. Writes routed while it is normal hold its
  // busy flag from the write-back, also before their last beat, and keep
  // their peer route when the target leaves normal afterwards.
  task automatic test_write_target_down();
    logic [15:0] rid;
    rid = dev_rid(PortIndex);
    class_hold = 3'b001;
    port_down[3] = 1'b1;
    random_payload(payload, 4);
    send_good(mem_hdr(1'b1, {32'h0, mem_base(3), 20'h0B000}, 4, rid), payload, 0, 1'b1);
    send_good(mem_hdr(1'b1, 64'h7500_0000, 4, rid), payload);
    send_good(mem_hdr(1'b1, {pref_base(3), 20'h0B000}, 4, rid), payload, 0, 1'b1);
    repeat (20) @(negedge clk);
    if (busy_to[3] || route_busy_to[3]) begin
      fail($sformatf("discarded writes give busy_to %b, route %b", busy_to, route_busy_to));
    end
    port_down[3] = 1'b0;
    send_good(mem_hdr(1'b1, {32'h0, mem_base(3), 20'h0B040}, 4, rid), payload, 0, 1'b1);
    repeat (10) @(negedge clk);
    if (!busy_to[3]) fail("a write routed to a normal port does not hold it");
    port_down[3] = 1'b1;
    repeat (10) @(negedge clk);
    if (!busy_to[3]) fail("a write routed before its target left normal stopped holding it");
    class_hold = '0;
    drain("peer writes routed while the target was not normal");
    port_down[3] = 1'b0;

    // A write is routed before its last beat, and holds its target from then
    gnt_percent = 100;
    random_payload(payload, 128);
    fork
      send_good(mem_hdr(1'b1, {32'h0, mem_base(3), 20'h0C000}, 128, rid), payload, 0, 1'b1);
      begin
        repeat (10) @(negedge clk);
        if (head_valid[ClassPosted] || !busy_to[3]) begin
          fail($sformatf("write in reception: head %0d, busy_to %b", head_valid[ClassPosted],
                         busy_to));
        end
      end
    join
    drain("write holding its target before its last beat");
    gnt_percent = 70;
  endtask

  // The route of a write is taken in the cycle of its write-back, two cycles
  // after the last beat of a one-beat write decided by the kept CAM decision.
  // The target leaves normal (rise) or returns to normal (fall) in cycle k
  // after that beat, and the write is discarded exactly when the target is
  // not normal in its write-back cycle.
  localparam int unsigned KeptDecisionCycles = 2;

  task automatic test_write_boundary();
    logic [15:0] rid;
    logic [63:0] address;
    rid = dev_rid(PortIndex);
    address = {32'h0, mem_base(3), 20'h0D000};
    payload.delete();
    payload.push_back(32'h5EED_0000);
    send_good(mem_hdr(1'b1, address, 1, rid), payload, 0, 1'b1);
    drain("write that keeps the CAM decision");
    for (int rise = 0; rise < 2; rise++) begin
      for (int k = 0; k <= 4; k++) begin
        logic discard;
        logic final_down;
        final_down = (rise == 1);
        discard = final_down ? (k <= int'(KeptDecisionCycles)) : (k > int'(KeptDecisionCycles));
        port_down[3] = !final_down;
        repeat (4) @(negedge clk);
        if (k == 0) port_down[3] = final_down;
        payload[0] = 32'h5EED_0000 + 32'(rise * 16 + k);
        // The change takes effect at the clock edge that starts cycle k, as the
        // port state of the error unit would
        fork
          begin
            send_good(mem_hdr(1'b1, address + 64'(4 * (k + 1)), 1, rid), payload, 0, 1'b1);
            expected[ClassPosted][$].route.dest = discard ? RouteDiscard : RoutePeer;
          end
          if (k >= 1) begin
            repeat (k) @(posedge clk);
            port_down[3] <= final_down;
          end
        join
        drain($sformatf("write with its target %s in cycle %0d", final_down ? "leaving normal" :
                        "returning to normal", k));
      end
    end
    port_down[3] = 1'b0;
    if (lookups == 0) fail("no CAM lookups");
  endtask

  // A peer read counts for every port from the cycle of its take until the CAM
  // answers, because the CAM entry may name a port other than the window
  // owner. The answer names the real target in its own cycle. A peer write
  // counts for the lowest port whose window holds the address meanwhile.
  localparam logic [MaxPorts-1:0] AllPorts = MaxPorts'({NumPorts{1'b1}});

  task automatic watch_cam_wait(input logic write, input logic [MaxPorts-1:0] stand_in,
                                output int answer_cycles, output int stand_in_cycles);
    int waited;
    logic taken;
    waited = 0;
    answer_cycles = 0;
    stand_in_cycles = 0;
    taken = 1'b0;
    while (answer_cycles == 0 && waited < 40) begin
      // The driver sets the beat at this falling edge, and the take can be in this cycle
      #1;
      if (route_valid && route_ready && (route_req.cls != ClassCpl)) begin
        taken = 1'b1;
        if (route_take_to != (write ? '0 : AllPorts)) begin
          fail($sformatf("route take_to %b in the cycle of the take", route_take_to));
        end
        if (!write && route_busy_to != AllPorts) begin
          fail($sformatf("route busy_to %b in the cycle of the take", route_busy_to));
        end
      end else if (route_take_to != '0) begin
        fail($sformatf("route take_to %b with no take", route_take_to));
      end
      if (cam_rsp.valid) begin
        answer_cycles++;
        if (route_busy_to != (MaxPorts'(1) << 3)) begin
          fail($sformatf("route busy_to %b in the cycle of the CAM answer", route_busy_to));
        end
      end else if (taken && route_busy_to == stand_in) begin
        stand_in_cycles++;
      end else if (route_busy_to != '0 && !(route_valid && route_ready)) begin
        fail($sformatf("route busy_to %b while the CAM answer is awaited", route_busy_to));
      end
      @(negedge clk);
      waited++;
    end
  endtask

  task automatic test_window_stand_in();
    logic [15:0] rid;
    int answer_cycles;
    int stand_in_cycles;
    rid = dev_rid(PortIndex);
    overlap_windows = 1'b1;
    gnt_percent = 100;
    cam_latency = 6;
    class_hold = 3'b011;
    payload.delete();
    fork
      send_good(mem_hdr(1'b0, {32'h0, mem_base(3), 20'h0E000}, 1, rid, 8'h50), payload, 0, 1'b1);
      watch_cam_wait(1'b0, AllPorts, answer_cycles, stand_in_cycles);
    join
    $display("read counted for every port for %0d cycles", stand_in_cycles);
    if (answer_cycles != 1 || stand_in_cycles == 0 || route_busy_to != '0 || !busy_to[3]) begin
      fail($sformatf("read: CAM answers %0d, cycles for every port %0d, busy_to %b and route %b after",
                     answer_cycles, stand_in_cycles, busy_to, route_busy_to));
    end
    payload.push_back(32'h0000_5A5A);
    fork
      send_good(mem_hdr(1'b1, {32'h0, mem_base(3), 20'h0E100}, 1, rid), payload, 0, 1'b1);
      watch_cam_wait(1'b1, MaxPorts'(1) << 1, answer_cycles, stand_in_cycles);
    join
    $display("window owner stood in for a write for %0d cycles", stand_in_cycles);
    if (answer_cycles != 1 || stand_in_cycles == 0 || route_busy_to != '0 || !busy_to[3]) begin
      fail($sformatf("write: CAM answers %0d, stand-in cycles %0d, busy_to %b and route %b after",
                     answer_cycles, stand_in_cycles, busy_to, route_busy_to));
    end
    class_hold = '0;
    drain("reads and writes waiting for the CAM");
    cam_latency = 2;
    gnt_percent = 70;
    overlap_windows = 1'b0;
  endtask

  // A peer read is decided in the cycle of its write-back, as a write is. Its
  // target returns to normal in cycle k after the read's only beat, and the
  // read is answered with a UR and skipped exactly when the target is not
  // normal in its write-back cycle, also when the target is normal from the
  // next cycle on.
  task automatic test_read_boundary();
    logic [15:0] rid;
    logic [63:0] address;
    rid = dev_rid(PortIndex);
    address = {32'h0, mem_base(3), 20'h0F000};
    payload.delete();
    send_good(mem_hdr(1'b0, address, 4, rid, 8'h60), payload, 0, 1'b1);
    drain("read that keeps the CAM decision");
    for (int k = 0; k <= 4; k++) begin
      logic answered;
      int waited;
      answered = (k > int'(KeptDecisionCycles));
      class_hold = 3'b010;
      port_down[3] = 1'b1;
      repeat (4) @(negedge clk);
      if (k == 0) port_down[3] = 1'b0;
      fork
        begin
          send_good(mem_hdr(1'b0, address, 4, rid, 8'(8'h61 + k)), payload, 0, 1'b1);
          if (answered) begin
            expected[ClassNonPosted][$].expect_skip = 1'b1;
            exp_doom.push_back(expected[ClassNonPosted][$].hdr);
          end
        end
        if (k >= 1) begin
          repeat (k) @(posedge clk);
          port_down[3] <= 1'b0;
        end
      join
      waited = 0;
      while (waited < 40) begin
        @(negedge clk);
        waited++;
        if (head_valid[ClassNonPosted] && (np_head_doom != answered)) begin
          fail($sformatf("read with its target back in cycle %0d: head doom %0d", k, np_head_doom));
        end
      end
      if (exp_doom.size() != 0) begin
        fail($sformatf("read with its target back in cycle %0d not answered", k));
      end
      class_hold = '0;
      drain($sformatf("read with its target returning to normal in cycle %0d", k));
    end
  endtask

  // PTM MONITOR
  // Every PTM Request's last beat is reported PtmLatency cycles after the
  // cycle in which it is on link_rx, with the counter of that cycle.
  localparam int PtmLatency = 2;

  typedef struct {
    int beat_cycle;
    logic [63:0] cycles;
    logic [TimeEpochWidth-1:0] epoch;
    logic valid;
    logic credit;
  } ptm_exp_t;

  ptm_exp_t ptm_expect[$];
  int ptm_resp_expect[$];
  logic ptm_expect_valid = 1'b0;
  logic ptm_expect_credit = 1'b1;
  logic ptm_expect_seen = 1'b1;  // cleared while the port is not normal
  tlp_hdr_t ptm_mon_hdr;
  int ptm_seen_count = 0;
  int ptm_valid_count = 0;
  int ptm_resp_count = 0;

  function automatic logic is_message(tlp_hdr_t hdr);
    return (hdr[0][31:27] == 5'b00110 || hdr[0][31:27] == 5'b01110) && (hdr[0][26:24] <= 3'd5);
  endfunction

  always @(posedge clk) begin
    if (rst_n && link_rx.valid) begin
      tlp_hdr_t hdr;
      hdr = link_rx.sop ? link_rx.hdr : ptm_mon_hdr;
      if (link_rx.sop) begin
        ptm_mon_hdr <= link_rx.hdr;
      end
      if (link_rx.eop && ptm_expect_seen && hdr[0][31:24] == TlpMsgLocal &&
          hdr[1][7:0] == MsgPtmReq) begin
        ptm_expect.push_back('{cycle, time_count, time_epoch, ptm_expect_valid, ptm_expect_credit});
      end
      if (link_rx.eop && ptm_expect_seen && is_message(hdr) && hdr[1][7:0] == MsgPtmResp) begin
        ptm_resp_expect.push_back(cycle);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (ptm_expect.size() != 0 && cycle > ptm_expect[0].beat_cycle + PtmLatency) begin
        fail($sformatf("PTM Request of cycle %0d not reported", ptm_expect[0].beat_cycle));
      end
      if (ptm_resp_expect.size() != 0 && cycle > ptm_resp_expect[0] + PtmLatency) begin
        fail($sformatf("PTM Response of cycle %0d not reported", ptm_resp_expect[0]));
      end
      if (ptm_rx.valid && !ptm_rx.seen) begin
        fail("PTM report valid without seen");
      end
      if (ptm_rx.seen) begin
        ptm_exp_t item;
        if (ptm_expect.size() == 0) begin
          fail($sformatf("PTM Request reported in cycle %0d, none sent", cycle));
        end
        item = ptm_expect.pop_front();
        ptm_seen_count++;
        if (cycle != item.beat_cycle + PtmLatency) begin
          fail($sformatf("PTM Request of cycle %0d reported in cycle %0d", item.beat_cycle, cycle));
        end
        if (ptm_rx.valid != item.valid) begin
          fail($sformatf("PTM Request of cycle %0d valid %0d, expected %0d", item.beat_cycle,
                         ptm_rx.valid, item.valid));
        end
        if (ptm_rx.valid) begin
          ptm_valid_count++;
          if (ptm_rx.cycles != item.cycles || ptm_rx.epoch != item.epoch) begin
            fail($sformatf("PTM Request of cycle %0d: counter %h epoch %0d, expected %h %0d",
                           item.beat_cycle, ptm_rx.cycles, ptm_rx.epoch, item.cycles, item.epoch));
          end
        end
        // The header credit returns from the register behind the last beat
        if (item.credit && fc_return.count.ph != 8'd1) begin
          fail($sformatf("PTM Request of cycle %0d: %0d posted header credits returned with its report",
                         item.beat_cycle, fc_return.count.ph));
        end
      end
      if (ptm_rx.resp_seen) begin
        if (ptm_resp_expect.size() == 0 || cycle != ptm_resp_expect[0] + PtmLatency) begin
          fail($sformatf("PTM Response reported in cycle %0d unexpectedly", cycle));
        end
        void'(ptm_resp_expect.pop_front());
        ptm_resp_count++;
      end
    end
  end

  task automatic test_ptm();
    tlp_hdr_t request;
    tlp_hdr_t hdr;
    int valid_before;
    int seen_before;
    request = msg_hdr(dev_rid(PortIndex), MsgPtmReq, 3'b100);
    valid_before = ptm_valid_count;
    seen_before = ptm_seen_count;
    payload.delete();

    // Good Requests, back to back and apart, across epochs
    ptm_enable = 1'b1;
    ptm_expect_valid = 1'b1;
    for (int index = 0; index < 12; index++) begin
      time_epoch = TimeEpochWidth'(index * 37);
      request[1][15:8] = 8'(index);
      send(request, payload, index % 3);
    end

    // ENABLE clear: seen only, consumed as another message code
    ptm_enable = 1'b0;
    ptm_expect_valid = 1'b0;
    send(request, payload, 0);
    send(request, payload, 2);
    ptm_enable = 1'b1;

    // Requests in error: logged, seen only
    hdr = request;
    hdr[0][22:20] = 3'd1;
    send_bad(hdr, payload, ErrMalformed);
    send_bad(request, payload, ErrMalformed, 1);
    hdr = request;
    hdr[0][14] = 1'b1;
    send_bad(hdr, payload, ErrPoisoned);
    send_bad(msg_hdr(dev_rid(3), MsgPtmReq, 3'b100), payload, ErrSrcValid);

    // Code 0x52 routed to the root is not a PTM Request
    send(msg_hdr(dev_rid(PortIndex), MsgPtmReq, 3'b000), payload, 0);

    // Responses from the device
    send(msg_hdr(dev_rid(PortIndex), MsgPtmResp, 3'b100), payload, 0);
    hdr = msg_hdr(dev_rid(PortIndex), MsgPtmResp, 3'b100);
    hdr[0][30] = 1'b1;
    hdr[0][9:0] = 10'd1;
    payload.push_back(32'h1234_5678);
    send(hdr, payload, 1);
    payload.delete();

    // A good Request after the rest
    ptm_expect_valid = 1'b1;
    send(request, payload, 0);
    drain("PTM messages");

    // Port not normal: nothing is accepted or reported, so no credit moves
    ptm_expect_valid  = 1'b0;
    ptm_expect_credit = 1'b0;
    ptm_expect_seen   = 1'b0;
    ctl = '{state: PortContained, flush: 1'b1};
    @(negedge clk);
    ctl = '{state: PortContained, flush: 1'b0};
    ignore_credits = 1'b1;
    send(request, payload, 0);
    send(request, payload, 3);
    ignore_credits = 1'b0;
    ctl = '{state: PortNormal, flush: 1'b0};
    repeat (6) @(negedge clk);
    ptm_expect_seen   = 1'b1;
    ptm_expect_credit = 1'b1;
    ptm_expect_valid  = 1'b1;
    send(request, payload, 0);
    drain("PTM Requests while the port is not normal");

    if (ptm_valid_count - valid_before != 14 || ptm_seen_count - seen_before != 20 ||
        ptm_resp_count != 2) begin
      fail($sformatf("PTM reports: %0d valid, %0d seen, %0d responses; expected 14, 20 and 2",
                     ptm_valid_count - valid_before, ptm_seen_count - seen_before, ptm_resp_count));
    end
    $display("PTM: %0d Requests seen, %0d valid, %0d Responses, report %0d cycles after the beat",
             ptm_seen_count - seen_before, ptm_valid_count - valid_before, ptm_resp_count,
             PtmLatency);
  endtask

  // LINK DOWN EDGE
  // The link drops in cycle X, and the port leaves normal with its flush in
  // X + 1, as the containment unit does. A one-beat write or PTM Request
  // whose beat is in X - 1 is taken, one in X or X + 1 is not.
  // Link down and the port back to normal, then the link up again, each after the given cycles
  task automatic restore_port(int unsigned down_cycles, int unsigned normal_cycles,
                              int unsigned up_cycles);
    link_up = 1'b0;
    ctl = '{state: PortDown, flush: 1'b0};
    repeat (down_cycles) @(negedge clk);
    ctl = '{state: PortNormal, flush: 1'b0};
    repeat (normal_cycles) @(negedge clk);
    link_up = 1'b1;
    repeat (up_cycles) @(negedge clk);
  endtask

  task automatic test_link_down_edge();
    tlp_hdr_t request;
    tlp_hdr_t write;
    int waited;
    request = msg_hdr(dev_rid(PortIndex), MsgPtmReq, 3'b100);
    ptm_enable = 1'b1;

    for (int offset = -1; offset <= 1; offset++) begin
      for (int kind = 0; kind < 2; kind++) begin
        string where;
        where = (offset < 0) ? "X - 1" : (offset == 0) ? "X" : "X + 1";
        write = mem_hdr(1'b1, 64'h5000_3000 + 64'(256 * (2 * (offset + 1) + kind)), 4,
                        dev_rid(PortIndex));
        random_payload(payload, 4);
        drain($sformatf("before the link down, beat at %s", where));

        // Credits of the taken beat return at the next link up
        ptm_expect_seen   = (offset < 0);
        ptm_expect_valid  = (offset < 0);
        ptm_expect_credit = 1'b0;
        fork
          begin
            repeat (1 + offset) @(negedge clk);
            if (kind == 0 && offset < 0) begin
              send_good(write, payload, 0);
            end else begin
              ignore_credits = 1'b1;
              if (kind == 0) begin
                send(write, payload, 0);
              end else begin
                payload.delete();
                send(request, payload, 0);
              end
              ignore_credits = 1'b0;
            end
          end
          begin
            @(negedge clk);
            link_up = 1'b0;
            @(negedge clk);
            ctl = '{state: PortDown, flush: 1'b1};
            @(negedge clk);
            ctl = '{state: PortDown, flush: 1'b0};
          end
        join

        // The taken write drains before the port is normal again
        waited = 0;
        while ((expected[0].size() != 0 || held.size() != 0 || p_release) && waited < 4000) begin
          @(negedge clk);
          waited++;
        end
        repeat (8) @(negedge clk);
        if (head_valid != '0 || expected[0].size() != 0) begin
          fail($sformatf("beat at %s: heads %b, %0d posted writes not popped", where, head_valid,
                         expected[0].size()));
        end
        ptm_expect_seen   = 1'b1;
        ptm_expect_credit = 1'b1;
        ptm_expect_valid  = 1'b1;
        ctl = '{state: PortNormal, flush: 1'b0};
        @(negedge clk);
        link_up = 1'b1;
        repeat (4) @(negedge clk);
      end
    end
    drain("link down edge");
    $display("link down edge: beats in X - 1 taken, in X and X + 1 dropped");
  endtask

  // OUT-OF-ORDER COMPLETIONS
  localparam logic [MaxPorts-1:0] PeerPorts = MaxPorts'({NumPorts{1'b1}}) & ~(MaxPorts'(1) << PortIndex);
  int cpl_uid = 0;

  // Requester of a completion: -1 is the CPU, -2 a requester no port has
  // (dropped as unexpected), 0 and up a peer port. The completer ID field
  // numbers the completions, so that each header is unique.
  function automatic tlp_hdr_t ooo_cpl_hdr(int requester, int dwords);
    logic [15:0] rid;
    tlp_hdr_t hdr;
    if (requester == -1) begin
      rid = {pri_bus, 5'(PortIndex), 3'd0};
    end else if (requester == -2) begin
      rid = dev_rid(PortIndex, 1);
    end else begin
      rid = dev_rid(requester, $urandom_range(3));
    end
    hdr = cpl_hdr(16'(cpl_uid), rid, 8'(cpl_uid), dwords);
    cpl_uid++;
    return hdr;
  endfunction

  function automatic int pick_requester();
    int roll;
    int peers[$];
    for (int port = 0; port < NumPorts; port++) begin
      if (port != PortIndex) begin
        peers.push_back(port);
      end
    end
    roll = $urandom_range(99);
    if (roll < 15) begin
      return -1;
    end
    if (roll < 20) begin
      return -2;
    end
    return peers[$urandom_range(peers.size() - 1)];
  endfunction

  function automatic int random_cpl_dwords();
    int roll;
    roll = $urandom_range(99);
    if (roll < 15) begin
      return 0;
    end
    if (roll < 50) begin
      return $urandom_range(1, 8);
    end
    if (roll < 85) begin
      return $urandom_range(9, 64);
    end
    return $urandom_range(65, 128);
  endfunction

  task automatic send_ooo_cpl(int requester, int dwords, int gap = 0);
    random_payload(payload, dwords);
    send_good(ooo_cpl_hdr(requester, dwords), payload, gap);
  endtask

  // Waits until every completion sent has been committed
  task automatic wait_cpl_commits(string where);
    int waited;
    waited = 0;
    while (cpl_committed_unb != cpl_commits) begin
      @(negedge clk);
      waited++;
      if (waited > 2000) begin
        fail($sformatf("%s: %0d completions committed of %0d", where, cpl_committed_unb,
                       cpl_commits));
      end
    end
    repeat (2) @(negedge clk);
  endtask

  task automatic check_head_is(tlp_hdr_t hdr, string where);
    if (!head_valid[ClassCpl] || head[ClassCpl].hdr != hdr) begin
      fail($sformatf("%s: completion head valid %0d header %h, expected %h", where,
                     head_valid[ClassCpl], head[ClassCpl].hdr, hdr));
    end
  endtask

  // 1. Random completions for the CPU, for peer ports and unexpected ones,
  // served as they come to the head while random hold masks change
  task automatic test_cpl_ooo_random(int count);
    int passed_before;
    int served_before;
    passed_before = cpl_passed_pops;
    served_before = cpl_served;
    begin_cpl_ooo(40);
    cpl_credit_strict = 1'b1;
    begin_guard_check();
    cpl_mask_ports = PeerPorts;
    cpl_mask_percent = 4;
    for (int i = 0; i < count; i++) begin
      if (i % 50 == 0) begin
        cpl_ooo_percent = $urandom_range(10, 90);
        cpl_read_gap = $urandom_range(2);
      end
      send_ooo_cpl(pick_requester(), random_cpl_dwords(), ($urandom_range(3) == 0) ?
                   $urandom_range(1, 4) : 0);
    end
    end_cpl_ooo("random completions leaving out of order");
    if (cplh_withheld != 0) begin
      fail($sformatf("%0d completion header credits still held back", cplh_withheld));
    end
    $display("out of order: %0d completions served, %0d passed an older one, %0d indices in use at most, %0d header credits held back",
             cpl_served - served_before, cpl_passed_pops - passed_before, cpl_in_use_max,
             cplh_withheld_pops);
    if (cpl_passed_pops == passed_before) begin
      fail("no completion passed an older one");
    end
    cpl_credit_strict = 1'b0;
    cpl_guard_check = 1'b0;
    cpl_read_gap = 2;
  endtask

  // 2. A completion for port 5 is parked at the head and its port held.
  // More completions than the queue holds pass it, and another one for port 5
  // waits behind it. The passing ones return their credits at their pops, so
  // the partner keeps sending, while the oldest index stays at the parked one.
  task automatic test_cpl_pass_many(int count);
    localparam int HoldPort = 5;
    tlp_hdr_t parked_hdr;
    exp_tlp parked;
    exp_tlp follower;
    int served_before;
    int waited;
    int credits_left;
    logic passable_seen;
    served_before = cpl_served;
    begin_cpl_ooo(0);
    cpl_credit_strict = 1'b1;
    begin_guard_check();
    cpl_pass_mask = MaxPorts'(1) << HoldPort;
    random_payload(payload, 16);
    parked_hdr = ooo_cpl_hdr(HoldPort, 16);
    send_good(parked_hdr, payload);
    parked = expected[ClassCpl][$];
    repeat (20) @(negedge clk);
    check_head_is(parked_hdr, "parked completion");
    if (cpl_passable) begin
      fail("completions passable with only one for a port that is not passable");
    end
    cpl_hold_mask = MaxPorts'(1) << HoldPort;
    @(negedge clk);
    if (head_valid[ClassCpl]) begin
      fail("parked completion offered while its port is held");
    end
    cpl_ooo_percent = 60;
    passable_seen = 1'b0;
    for (int i = 0; i < count; i++) begin
      int requester;
      requester = (i % 4 == 0) ? -1 : (i % 4 == 1) ? 3 : (i % 4 == 2) ? 6 : 0;
      send_ooo_cpl(requester, $urandom_range(1, 64));
      if (i == count / 2) begin
        send_ooo_cpl(HoldPort, 8);
        follower = expected[ClassCpl][$];
      end
      passable_seen |= cpl_passable;
    end
    waited = 0;
    while (expected[ClassCpl].size() != 2 || issue_busy[ClassCpl]) begin
      @(negedge clk);
      passable_seen |= cpl_passable;
      waited++;
      if (waited > 5000) begin
        fail($sformatf("%0d completions left that could pass the parked one",
                       expected[ClassCpl].size() - 2));
      end
    end
    repeat (10) @(negedge clk);
    if (!passable_seen) begin
      fail("completions waiting behind the parked one never passable");
    end
    if (head_valid[ClassCpl] || cpl_passable) begin
      fail($sformatf("only completions for port %0d left: head valid %0d header %h, passable %0d",
                     HoldPort, head_valid[ClassCpl], head[ClassCpl].hdr, cpl_passable));
    end
    if (expected[ClassCpl][0] != parked || expected[ClassCpl][1] != follower) begin
      fail("the completions left are not the parked one and the one behind it");
    end
    if (cpl_served - served_before != count) begin
      fail($sformatf("%0d completions passed, %0d sent", cpl_served - served_before, count));
    end
    if (cpl_count.oldest != RxCplCountWidth'(parked.cpl_seq) ||
        cpl_count.committed != RxCplCountWidth'(parked.cpl_seq + count + 2)) begin
      fail($sformatf("oldest index %0d committed %0d, expected %0d and %0d", cpl_count.oldest,
                     cpl_count.committed, RxCplCountWidth'(parked.cpl_seq),
                     RxCplCountWidth'(parked.cpl_seq + count + 2)));
    end
    credits_left = InitCpld - hdr_data_credits(parked.hdr) - hdr_data_credits(follower.hdr);
    if (limit_cplh - used_cplh != InitCplh - 2 || limit_cpld - used_cpld != credits_left) begin
      fail($sformatf("partner completion credits %0d and %0d with two parked, expected %0d and %0d",
                     limit_cplh - used_cplh, limit_cpld - used_cpld, InitCplh - 2, credits_left));
    end
    if (cplh_withheld_pops != 0) begin
      fail($sformatf("%0d header credits held back with %0d completions past the parked one",
                     cplh_withheld_pops, count + 1));
    end
    // The parked completion and the one behind it leave in order
    cpl_hold_mask = '0;
    end_cpl_ooo("completions passing a parked one, more than the queue holds");
    $display("%0d completions passed one parked for port %0d, %0d indices in use at most",
             count, HoldPort, cpl_in_use_max);
    cpl_credit_strict = 1'b0;
    cpl_guard_check = 1'b0;
  endtask

  // Sends count completions whose data credits are odd and add up to credits,
  // so that they take (credits + count) / 2 payload beats
  task automatic send_odd_fill(int count, int credits, int first_requester = -3);
    int share[$];
    for (int i = 0; i < count; i++) begin
      share.push_back(1);
    end
    for (int step = 0; step < (credits - count) / 2; step++) begin
      int pick;
      pick = $urandom_range(count - 1);
      while (share[pick] > 29) begin
        pick = (pick + 1) % count;
      end
      share[pick] += 2;
    end
    for (int i = 0; i < count; i++) begin
      send_ooo_cpl((i == 0 && first_requester != -3) ? first_requester : pick_requester(),
                   4 * share[i] - $urandom_range(3));
    end
  endtask

  // A completion for a held port reaches the head before its route is known,
  // because the earlier one for that port is passed. When the hold ends in
  // cycle k after its last beat, before, at or after its write-back, the
  // earlier completion must still leave first.
  task automatic test_cpl_hold_edge();
    localparam int HoldPort = 5;
    for (int k = 0; k <= 8; k++) begin
      begin_cpl_ooo(0);
      cpl_pass_mask = MaxPorts'(1) << HoldPort;
      cpl_hold_mask = MaxPorts'(1) << HoldPort;
      send_ooo_cpl(HoldPort, 4);
      repeat (20) @(negedge clk);
      if (head_valid[ClassCpl]) begin
        fail("completion for a held port offered");
      end
      fork
        send_ooo_cpl(HoldPort, 4);
        if (k == 0) begin
          cpl_hold_mask = '0;
        end else begin
          repeat (k) @(posedge clk);
          cpl_hold_mask <= '0;
        end
      join
      cpl_ooo_percent = 100;
      end_cpl_ooo($sformatf("hold ended in cycle %0d after the last beat of a second completion for its port",
                            k));
    end
  endtask

  // 3. The payload beats run out: 32 completions with odd data credits that
  // add up to the advertised 224 take all 128 beats. They leave in random
  // order while more completions refill the list, and the list is filled again
  // after it was scrambled.
  task automatic test_cpl_beats_full(int count);
    int empty_before;
    int passed_before;
    int take_free_before;
    take_free_before = beats_take_free;
    empty_before = beats_empty_cycles;
    passed_before = cpl_passed_pops;
    begin_cpl_ooo(0);
    cpl_credit_strict = 1'b1;
    begin_guard_check();
    cpl_mask_ports = PeerPorts;
    for (int round = 0; round < 2; round++) begin
      if (beats_free() != RxCplBeats || u_rx.u_cpl_beats.empty_q) begin
        fail($sformatf("fill %0d: %0d payload beats free before, empty %0d", round, beats_free(),
                       u_rx.u_cpl_beats.empty_q));
      end
      send_odd_fill(InitCplh, InitCpld);
      wait_cpl_commits("payload beats filled");
      if (beats_free() != 0 || !u_rx.u_cpl_beats.empty_q) begin
        fail($sformatf("fill %0d: %0d payload beats free with 224 credits in 32 completions, empty %0d",
                       round, beats_free(), u_rx.u_cpl_beats.empty_q));
      end
      if (limit_cplh - used_cplh != 0 || limit_cpld - used_cpld != 0) begin
        fail($sformatf("partner completion credits %0d and %0d with the queue full",
                       limit_cplh - used_cplh, limit_cpld - used_cpld));
      end
      cpl_mask_percent = 10;
      cpl_ooo_percent = 50;
      if (round == 0) begin
        // Mostly seven data credits in four beats, so that the partner's
        // credits, as they come back, fill the list to its last beat again
        for (int i = 0; i < count; i++) begin
          int dwords;
          dwords = random_cpl_dwords();
          if ($urandom_range(9) < 7) begin
            dwords = 28 - $urandom_range(3);
          end else if (dwords > 4) begin
            dwords = 4 * ((((dwords + 3) / 4) - 1) | 1) - $urandom_range(3);
          end
          send_ooo_cpl(pick_requester(), dwords);
        end
      end
      wait_cpls_left("full queue", 20000);
      cpl_mask_percent = 0;
      cpl_hold_mask = '0;
      cpl_pass_mask = '0;
      cpl_ooo_percent = 0;
      drain($sformatf("payload beats full, fill %0d", round));
    end
    end_cpl_ooo("payload beat list run empty and refilled");
    if (beats_free() != RxCplBeats) begin
      fail($sformatf("%0d payload beats free with the queue empty", beats_free()));
    end
    $display("payload beat list empty for %0d cycles, a beat taken while others were freed %0d times, %0d completions passed an older one",
             beats_empty_cycles - empty_before, beats_take_free - take_free_before,
             cpl_passed_pops - passed_before);
    if (beats_take_free == take_free_before) begin
      fail("no payload beat taken while others were freed");
    end
    cpl_credit_strict = 1'b0;
    cpl_guard_check = 1'b0;
  endtask

  // 4. A completion of four beats is cut while the payload beat list has only
  // its four beats free, or one more: by a length error at its last beat (one
  // beat long or two short) or by a port flush in its third beat. The head is
  // popped, and its beats freed, one cycle before the cut, in its cycle or one
  // after. The completions after it take the beats put back and keep their
  // payload.
  task automatic cancel_near_empty(int kind, int extra, int offset);
    string where;
    tlp_hdr_t cut_hdr;
    int cut_beat;
    int first_index;
    exp_tlp first;
    where = $sformatf("%s, %0d beats free, pop %0d cycles from the cut",
                      (kind == 0) ? "long completion" : (kind == 1) ? "short completion" :
                      "flush", 4 + extra, offset);
    begin_cpl_ooo(0);
    cpl_mask_ports = PeerPorts;
    // 31 completions, the first for the CPU so that it heads the queue
    for (int i = 0; i < InitCplh - 1; i++) begin
      send_ooo_cpl((i == 0) ? -1 : pick_requester(), (i == InitCplh - 2) ? 28 - 8 * extra : 28);
    end
    wait_cpl_commits(where);
    if (beats_free() != 4 + extra) begin
      fail($sformatf("%s: %0d payload beats free", where, beats_free()));
    end
    check_cpl_head(first_index, first);
    if (first_index != 0) begin
      fail($sformatf("%s: the head is not the oldest completion", where));
    end
    cut_hdr = ooo_cpl_hdr(pick_requester(), 28);
    cut_beat = (kind == 0) ? 4 : 2;
    fork
      begin
        if (kind == 0) begin
          random_payload(payload, 36);
          send_bad(cut_hdr, payload, ErrMalformed, 36);
        end else if (kind == 1) begin
          random_payload(payload, 20);
          send_bad(cut_hdr, payload, ErrMalformed, 20);
        end else begin
          random_payload(payload, 28);
          send(cut_hdr, payload, 0);
        end
      end
      begin
        repeat (cut_beat + 1 + offset) @(negedge clk);
        pop_checked_cpl(first_index, first);
      end
      if (kind == 2) begin
        repeat (cut_beat + 1) @(negedge clk);
        ctl = '{state: PortContained, flush: 1'b1};
        @(negedge clk);
        ctl = '{state: PortContained, flush: 1'b0};
      end
    join
    if (kind != 2) begin
      // Two completions take the beats put back and the freed ones
      repeat (4) @(negedge clk);
      send_ooo_cpl(pick_requester(), 28);
      send_ooo_cpl(pick_requester(), 28 - $urandom_range(3));
      wait_cpl_commits(where);
      if (beats_free() != extra) begin
        fail($sformatf("%s: %0d payload beats free after the refill, expected %0d", where,
                       beats_free(), extra));
      end
      cpl_mask_percent = 10;
      cpl_ooo_percent = 50;
      end_cpl_ooo(where);
    end else begin
      int waited;
      // The contained port's completions leave, then it drains before the link is up again
      cpl_mask_percent = 10;
      cpl_ooo_percent = 50;
      waited = 0;
      while (expected[ClassCpl].size() != 0 || issue_busy[ClassCpl] || rx_busy) begin
        @(negedge clk);
        waited++;
        if (waited > 5000) begin
          fail($sformatf("%s: %0d completions left, busy %0d", where, expected[ClassCpl].size(),
                         rx_busy));
        end
      end
      if (beats_free() != RxCplBeats) begin
        fail($sformatf("%s: %0d payload beats free after the flush", where, beats_free()));
      end
      restore_port(10, 5, 5);
      // Later completions over the beats of the list after the flush
      for (int i = 0; i < 40; i++) begin
        send_ooo_cpl(pick_requester(), random_cpl_dwords());
      end
      end_cpl_ooo(where);
    end
    if (beats_free() != RxCplBeats) begin
      fail($sformatf("%s: %0d payload beats free at the end", where, beats_free()));
    end
  endtask

  task automatic test_cpl_cancel_near_empty();
    int inits_before;
    int back_free_before;
    int back_empty_before;
    inits_before = inits_seen;
    back_free_before = beats_give_back_free;
    back_empty_before = beats_give_back_empty;
    for (int kind = 0; kind < 3; kind++) begin
      for (int extra = 0; extra < 2; extra++) begin
        for (int offset = -1; offset <= 1; offset++) begin
          cancel_near_empty(kind, extra, offset);
        end
      end
    end
    if (inits_seen - inits_before != 6) begin
      fail($sformatf("credits advertised %0d times for 6 flushes", inits_seen - inits_before));
    end
    $display("cancelled beats put back while others were freed %0d times, into an empty list %0d times",
             beats_give_back_free - back_free_before, beats_give_back_empty - back_empty_before);
    if (beats_give_back_free == back_free_before || beats_give_back_empty == back_empty_before) begin
      fail("cancelled beats never put back while others were freed, or into an empty list");
    end
  endtask

  // 5. A completion for port 5 is parked and its port held while more
  // completions pass it than the commit indices count. The queue holds back
  // header credits before an index could be in use twice, so the partner
  // stops with 255 indices in use. Data credits all come back. Once the parked
  // one leaves, the oldest index moves on, every header credit returns and the
  // rest follow. With fast pops and gaps between the completions the queue
  // stays nearly empty, so header credits are held back from about 225
  // indices on while the partner still sends, also completions of several
  // beats.
  task automatic test_cpl_credit_guard(int count, int min_dwords, int max_dwords, int gap,
                                       int percent);
    localparam int HoldPort = 5;
    tlp_hdr_t parked_hdr;
    exp_tlp parked;
    logic sender_done;
    string where;
    where = $sformatf("header credits held back, completions of %0d to %0d dwords, gap %0d",
                      min_dwords, max_dwords, gap);
    begin_cpl_ooo(0);
    cpl_credit_strict = 1'b1;
    begin_guard_check();
    cplh_withheld_pops = 0;
    cplh_withheld_max = 0;
    cplh_first_withheld_in_use = -1;
    cpl_pass_mask = MaxPorts'(1) << HoldPort;
    random_payload(payload, 8);
    parked_hdr = ooo_cpl_hdr(HoldPort, 8);
    send_good(parked_hdr, payload);
    parked = expected[ClassCpl][$];
    repeat (20) @(negedge clk);
    check_head_is(parked_hdr, where);
    cpl_hold_mask = MaxPorts'(1) << HoldPort;
    cpl_ooo_percent = percent;
    cpl_read_gap = (percent == 100) ? 0 : 2;
    sender_done = 1'b0;
    fork
      begin
        for (int i = 0; i < count; i++) begin
          int requester;
          requester = (i % 3 == 0) ? -1 : (i % 3 == 1) ? 3 : 6;
          send_ooo_cpl(requester, $urandom_range(min_dwords, max_dwords), gap);
        end
        sender_done = 1'b1;
      end
      begin
        int stalled;
        int in_use;
        stalled = 0;
        while (!sender_done && stalled < 100) begin
          @(negedge clk);
          if (limit_cplh - used_cplh == 0 && !head_valid[ClassCpl] && !issue_busy[ClassCpl]) begin
            stalled++;
          end else begin
            stalled = 0;
          end
        end
        if (sender_done) begin
          fail($sformatf("%s: %0d completions passed the parked one without the partner stopping",
                         where, count));
        end
        in_use = int'(RxCplCountWidth'(cpl_count.committed - cpl_count.oldest));
        $display("%s: partner stopped at cycle %0d with %0d indices in use, %0d header credits held back, the first with %0d in use",
                 where, cycle, in_use, cplh_withheld, cplh_first_withheld_in_use);
        if (cpl_count.oldest != RxCplCountWidth'(parked.cpl_seq) ||
            expected[ClassCpl][0] != parked) begin
          fail($sformatf("%s: oldest index %0d, parked completion %0d", where, cpl_count.oldest,
                         parked.cpl_seq));
        end
        if (in_use != 2 ** RxCplCountWidth - 1 || cplh_withheld != InitCplh - 1) begin
          fail($sformatf("%s: partner stopped with %0d indices in use and %0d header credits held back, expected %0d and %0d",
                         where, in_use, cplh_withheld, 2 ** RxCplCountWidth - 1, InitCplh - 1));
        end
        if (cplh_first_withheld_in_use < InitCplh * 7) begin
          fail($sformatf("%s: first header credit held back with %0d indices in use", where,
                         cplh_first_withheld_in_use));
        end
        if (limit_cpld - used_cpld != InitCpld - hdr_data_credits(parked_hdr)) begin
          fail($sformatf("%s: %0d data credits at the partner, expected %0d", where,
                         limit_cpld - used_cpld, InitCpld - hdr_data_credits(parked_hdr)));
        end
        // The parked completion leaves
        cpl_hold_mask = '0;
      end
    join
    cpl_hold_mask = '0;
    end_cpl_ooo(where);
    if (cplh_withheld != 0 || cplh_withheld_pops == 0) begin
      fail($sformatf("%s: %0d header credits held back of %0d", where, cplh_withheld,
                     cplh_withheld_pops));
    end
    $display("%s: %0d header credits held back in all, %0d at most, %0d indices could be in use at most",
             where, cplh_withheld_pops, cplh_withheld_max, cpl_potential_max);
    cpl_credit_strict = 1'b0;
    cpl_guard_check = 1'b0;
    cpl_read_gap = 2;
  endtask

  // The unit stays busy after the parked completion left, until the oldest
  // index has caught up and every header credit is back
  task automatic test_cpl_guard_busy();
    localparam int HoldPort = 5;
    tlp_hdr_t parked_hdr;
    int pop_cycle;
    int caught_up;
    int idle;
    begin_cpl_ooo(0);
    cpl_credit_strict = 1'b1;
    begin_guard_check();
    cpl_pass_mask = MaxPorts'(1) << HoldPort;
    random_payload(payload, 4);
    parked_hdr = ooo_cpl_hdr(HoldPort, 4);
    send_good(parked_hdr, payload);
    repeat (20) @(negedge clk);
    cpl_hold_mask = MaxPorts'(1) << HoldPort;
    cpl_ooo_percent = 100;
    for (int i = 0; i < 240; i++) begin
      send_ooo_cpl(-1, 0);
    end
    while (expected[ClassCpl].size() != 1 || issue_busy[ClassCpl]) begin
      @(negedge clk);
    end
    repeat (4) @(negedge clk);
    if (cplh_withheld == 0) begin
      fail("no header credit held back with 240 completions past a parked one");
    end
    cpl_hold_mask = '0;
    while (expected[ClassCpl].size() != 0 || issue_busy[ClassCpl]) begin
      @(negedge clk);
    end
    pop_cycle = cycle;
    caught_up = -1;
    idle = -1;
    while (idle < 0 && int'(cycle) - pop_cycle < 400) begin
      @(negedge clk);
      if (caught_up < 0 && cpl_count.committed == cpl_count.oldest) begin
        caught_up = cycle - pop_cycle;
      end
      if (!rx_busy) begin
        idle = cycle - pop_cycle;
      end
    end
    $display("parked completion left %0d completions behind: indices caught up after %0d cycles, unit idle after %0d",
             240, caught_up, idle);
    if (idle < 0 || caught_up < 200 || cplh_withheld != 0) begin
      fail($sformatf("after the parked completion left: indices caught up after %0d cycles, idle after %0d, %0d header credits held back",
                     caught_up, idle, cplh_withheld));
    end
    end_cpl_ooo("busy until the indices caught up");
    cpl_credit_strict = 1'b0;
    cpl_guard_check = 1'b0;
  endtask

  // CUT COMPLETION WATCH
  // The route pipeline's take of the watched completion is seen on the route
  // request, and its cut on the error report. The queue must report the cut
  // as taken when the take came before it or in its cycle, and no take may
  // follow the cut.
  tlp_hdr_t cut_hdr = '0;
  logic cut_watch = 1'b0;
  int cut_take_cycle = -1;
  int cut_cancel_cycle = -1;

  always @(negedge clk) begin
    if (rst_n && cut_watch) begin
      if (route_valid && route_ready && route_req.cls == ClassCpl && route_req.hdr == cut_hdr) begin
        if (cut_take_cycle >= 0 || cut_cancel_cycle >= 0) begin
          fail($sformatf("cycle %0d: route pipeline took cut completion %h again or after its cut",
                         cycle, cut_hdr));
        end
        cut_take_cycle = int'(cycle);
      end
      if (err.valid && err.hdr == cut_hdr) begin
        cut_cancel_cycle = int'(cycle);
        if (!u_rx.class_cancel[ClassCpl]) begin
          fail($sformatf("cycle %0d: cut completion %h reported but not cancelled", cycle, cut_hdr));
        end
        if (u_rx.cancel_taken != (cut_take_cycle >= 0)) begin
          fail($sformatf("cycle %0d: cut completion %h reported taken %0d, route take in cycle %0d",
                         cycle, cut_hdr, u_rx.cancel_taken, cut_take_cycle));
        end
      end
    end
  end

  // 6. A completion of two or three beats takes a slot and is cut by a length
  // error at its last beat. A window write ahead of it waits for its CAM
  // grant, so the route pipeline has not taken the cut completion, even with
  // an older completion waiting too, or takes it in its reception once the
  // grant comes. Without the write it is taken at its first beat. Two good
  // completions follow and keep their route, order and payload. The grant
  // comes grant_delay rising edges after the first beat is driven, or after
  // the good completions for -1. take_beat is the beat in whose cycle the take
  // is expected, or -1 for none.
  task automatic cut_around_take(int index, logic write_ahead, int older, int beats, int grant_delay,
                                 int take_beat);
    string where;
    int first_cycle;
    where = $sformatf("completion of %0d beats cut, %s, %0d older", beats, !write_ahead ?
                      "no write ahead" : (grant_delay < 0) ? "write ahead without grant" :
                      $sformatf("write granted at beat %0d", grant_delay - 1), older);
    begin_cpl_ooo(50);
    if (write_ahead) begin
      gnt_percent = 0;
      payload.delete();
      payload.push_back($urandom());
      send_good(mem_hdr(1'b1, {32'h0, mem_base(3), 20'h40000} + 64'(index * 32'h1000), 1,
                        dev_rid(PortIndex)), payload, 0, 1'b1);
    end
    for (int i = 0; i < older; i++) begin
      send_ooo_cpl(pick_requester(), random_cpl_dwords());
    end
    repeat (4) @(negedge clk);
    if (write_ahead && !cam_req.valid) begin
      fail($sformatf("%s: no CAM request waits for the write", where));
    end

    // Cut completion
    cut_hdr = ooo_cpl_hdr(pick_requester(), 8 * beats);
    cut_take_cycle = -1;
    cut_cancel_cycle = -1;
    cut_watch = 1'b1;
    random_payload(payload, 8 * beats - 4);
    first_cycle = int'(cycle) + 1;
    fork
      send_bad(cut_hdr, payload, ErrMalformed);
      if (grant_delay > 0) begin
        repeat (grant_delay) @(posedge clk);
        gnt_percent = 100;
      end
    join
    repeat (2) @(negedge clk);
    if (cut_cancel_cycle - first_cycle != beats - 1) begin
      fail($sformatf("%s: cut in cycle %0d of its reception", where, cut_cancel_cycle - first_cycle));
    end
    if ((take_beat < 0) ? (cut_take_cycle >= 0) : (cut_take_cycle - first_cycle != take_beat)) begin
      fail($sformatf("%s: taken in cycle %0d of its reception, expected %0d (-1 for none)", where,
                     (cut_take_cycle < 0) ? -1 : cut_take_cycle - first_cycle, take_beat));
    end

    // Good completions behind it
    send_ooo_cpl(pick_requester(), random_cpl_dwords());
    send_ooo_cpl(pick_requester(), random_cpl_dwords());
    if (write_ahead && grant_delay < 0) begin
      repeat (4) @(negedge clk);
      if (int'(u_rx.order_count_q) != 3 + older) begin
        fail($sformatf("%s: %0d headers wait for the route pipeline, expected %0d", where,
                       u_rx.order_count_q, 3 + older));
      end
      gnt_percent = 100;
    end
    end_cpl_ooo(where);
    cut_watch = 1'b0;
  endtask

  task automatic test_cpl_cut_around_take();
    cut_around_take(0, 1'b1, 0, 2, -1, -1);
    cut_around_take(1, 1'b1, 0, 3, -1, -1);
    cut_around_take(2, 1'b1, 1, 2, -1, -1);
    cut_around_take(3, 1'b1, 1, 3, -1, -1);
    cut_around_take(4, 1'b1, 0, 2, 2, -1);
    cut_around_take(5, 1'b0, 0, 2, -1, 0);
    cut_around_take(6, 1'b0, 1, 3, -1, 0);
    cut_around_take(7, 1'b1, 0, 3, 1, 1);
    cut_around_take(8, 1'b1, 0, 3, 2, 2);
    gnt_percent = 70;
  endtask

  // COMPLETION NOTES TEST
  // Sends a completion the unit must commit, with tag bits 8 and 9 and a
  // locked type as given
  task automatic send_keyed_cpl(logic [15:0] requester, logic [7:0] tag, int dwords,
                                logic [1:0] high_tag = 2'b00, logic locked = 1'b0);
    tlp_hdr_t hdr;
    hdr = cpl_hdr(16'(cpl_uid), requester, tag, dwords);
    cpl_uid++;
    hdr[0][24] = locked;
    hdr[0][23] = high_tag[1];
    hdr[0][19] = high_tag[0];
    random_payload(payload, dwords);
    send_good(hdr, payload, $urandom_range(2));
  endtask

  // The port is contained in the middle of a completion, then goes through a
  // link down to be normal again
  task automatic cut_cpl_by_flush(tlp_hdr_t hdr);
    random_payload(payload, 64);
    fork
      send(hdr, payload, 0, -1, 2);
      begin
        repeat (5) @(negedge clk);
        ctl = '{state: PortContained, flush: 1'b1};
        @(negedge clk);
        ctl = '{state: PortContained, flush: 1'b0};
      end
    join
    repeat (8) @(negedge clk);
    restore_port(4, 1, 4);
  endtask

  // Completions whose key is the CPU's and each near miss of it, under two
  // primary bus numbers, between posted and non-posted TLPs. Then CPU
  // completions dropped by each receive check, by a length error, by an
  // overflow and by a flush, which must not be noted. The note monitors
  // check every cycle, and the counts show that each kind was seen.
  task automatic test_cpl_notes();
    logic [15:0] cpu_id;
    tlp_hdr_t hdr;
    int receipts_before;
    int cpu_before;
    int exits_before;
    int exit_cpu_before;
    drain("before the completion notes");
    receipts_before = receipts_seen;
    cpu_before = receipts_cpu;
    exits_before = exits_seen;
    exit_cpu_before = exits_cpu;

    // Keys under two primary bus numbers
    for (int round = 0; round < 2; round++) begin
      pri_bus = (round == 0) ? 8'h00 : 8'h80;
      repeat (2) @(negedge clk);
      cpu_id = {pri_bus, 5'(PortIndex), 3'd0};
      send_keyed_cpl(cpu_id, 8'h21, 0);
      send_keyed_cpl(cpu_id, 8'hE2, 5);
      random_payload(payload, 4);
      send_good(mem_hdr(1'b1, 64'h3300_0000, 4, dev_rid(PortIndex)), payload);
      send_keyed_cpl(cpu_id, 8'h23, 3, 2'b01);
      send_keyed_cpl(cpu_id, 8'h24, 0, 2'b10);
      send_keyed_cpl(cpu_id, 8'h25, 9, 2'b11);
      send_keyed_cpl(cpu_id, 8'h26, 0, 2'b00, 1'b1);
      send_keyed_cpl(cpu_id, 8'h27, 12, 2'b00, 1'b1);
      payload.delete();
      send_good(mem_hdr(1'b0, 64'h3300_1000, 4, dev_rid(PortIndex), 8'h28), payload);
      send_keyed_cpl({pri_bus ^ 8'h01, 5'(PortIndex), 3'd0}, 8'h29, 2);
      send_keyed_cpl({pri_bus, 5'(PortIndex) ^ 5'h01, 3'd0}, 8'h2A, 2);
      send_keyed_cpl({pri_bus, 5'(PortIndex), 3'd1}, 8'h2B, 2);
      send_keyed_cpl(dev_rid(4, 2), 8'h2C, 7);
      drain($sformatf("completion keys under primary bus %h", pri_bus));
    end
    pri_bus = 8'h00;
    cpu_id = {pri_bus, 5'(PortIndex), 3'd0};
    repeat (2) @(negedge clk);
    if (receipts_seen - receipts_before != 22 || receipts_cpu - cpu_before != 4 ||
        exits_seen - exits_before != 22 || exits_cpu - exit_cpu_before != 4) begin
      fail($sformatf({"completion keys: %0d receipts (%0d for the CPU) and %0d exits (%0d for ",
                      "the CPU), expected 22 (4) each"}, receipts_seen - receipts_before,
                     receipts_cpu - cpu_before, exits_seen - exits_before,
                     exits_cpu - exit_cpu_before));
    end

    // Dropped at the last beat
    receipts_before = receipts_seen;
    random_payload(payload, 4);
    hdr = cpl_hdr(dev_rid(PortIndex), cpu_id, 8'h31, 4);
    hdr[0][14] = 1'b1;
    send_bad(hdr, payload, ErrPoisoned);
    hdr = cpl_hdr(dev_rid(PortIndex), cpu_id, 8'h32, 4);
    hdr[0][22:20] = 3'd2;
    send_bad(hdr, payload, ErrMalformed);
    random_payload(payload, 7);
    send_bad(cpl_hdr(dev_rid(PortIndex), cpu_id, 8'h33, 8), payload, ErrMalformed, 7);
    random_payload(payload, 20);
    send_bad(cpl_hdr(dev_rid(PortIndex), cpu_id, 8'h34, 12), payload, ErrMalformed, 20);
    mps_sel = 2'd0;
    random_payload(payload, 64);
    send_bad(cpl_hdr(dev_rid(PortIndex), dev_rid(3), 8'h35, 64), payload, ErrMalformed);
    mps_sel = 2'd2;
    drain("completions dropped by the receive checks");

    // Overflow of the header credits while no completion leaves
    class_hold[ClassCpl] = 1'b1;
    for (int i = 0; i < InitCplh; i++) begin
      send_keyed_cpl((i % 2 == 0) ? cpu_id : dev_rid(5), 8'(8'h40 + i), i % 3);
    end
    repeat (4) @(negedge clk);
    payload.delete();
    ignore_credits = 1'b1;
    send_bad(cpl_hdr(dev_rid(PortIndex), cpu_id, 8'h60, 0), payload, ErrOverflow);
    ignore_credits = 1'b0;
    repeat (8) @(negedge clk);
    if (expected[ClassCpl].size() != InitCplh || !head_valid[ClassCpl]) begin
      fail($sformatf("%0d completions wait before the overflow ends", expected[ClassCpl].size()));
    end
    class_hold[ClassCpl] = 1'b0;
    drain("completion over the header credits");

    // Cut by a flush
    cut_cpl_by_flush(cpl_hdr(dev_rid(PortIndex), cpu_id, 8'h61, 64));
    drain("completion cut by a flush");
    if (receipts_seen - receipts_before != InitCplh) begin
      fail($sformatf("%0d completions noted of %0d committed", receipts_seen - receipts_before,
                     InitCplh));
    end
    $display("completion notes: %0d receipts (%0d for the CPU), %0d exits (%0d for the CPU)",
             receipts_seen, receipts_cpu, exits_seen, exits_cpu);
  endtask

  // COMPLETION FENCE MODEL
  // The fence is followed from the link, the port state and the ticks. The
  // entry of a tick in cycle t has the expiry cycle X = t + 1. It waits for
  // the first cycle from X on that ends with no TLP open at the link, where a
  // cycle with the link down or the port not normal ends an open TLP, and
  // reads done from RxReceiptLatency cycles after that cycle on, whatever the
  // completion queue still holds. Entries shift at every tick. The model
  // starts with both entries done, as after reset, so no tick may come before
  // it starts. The commit indices are followed as well, without reduction: a
  // completion commits when every beat was taken, which needs the link up in
  // the beat's cycle and the port normal then and in the next.
  typedef struct {
    int x;
    int quiet;  // the cycle that ends the wait, -1 while waiting
    logic done;
  } fence_entry_t;

  logic fence_check = 1'b0;
  logic fence_random_ticks = 1'b0;
  int fence_tick_space = 40;  // mean cycles between random ticks
  fence_entry_t fm_entry[CplFenceTicks];
  int fm_committed = 0;
  int fm_oldest = 0;
  bit fm_popped[int];
  logic fm_open = 1'b0;  // a TLP is open at the link
  logic fm_tlp_cpl = 1'b0;
  logic fm_tlp_ok = 1'b0;  // every beat of the open TLP taken so far
  logic fm_prev_beat = 1'b0;
  logic fm_prev_ok = 1'b0;
  logic fm_prev_eop = 1'b0;

  // Cases seen
  int fm_ticks = 0;
  int fm_sop_tick = 0;  // completion starts in the tick cycle, X - 1
  int fm_sop_x = 0;  // in X
  int fm_sop_after = 0;  // in X + 1
  int fm_span = 0;  // waits that end after X
  int fm_wait_shift = 0;  // ticks while the newest entry waits
  int fm_same_quiet = 0;  // both entries end their wait in one cycle
  int fm_cut = 0;  // waits ended by a link down or a port leaving normal
  int fm_done_queued = 0;  // entries done while completions are queued

  always @(posedge clk) begin
    if (fence_check) begin
      logic normal_now;
      logic start;
      logic finish;
      logic cut;
      logic open_next;
      logic quiet_now;
      logic committed_step;
      int oldest_next;
      int quiet_set;

      for (int j = 0; j < CplFenceTicks; j++) begin
        if (cpl_fence.done[j] !== fm_entry[j].done) begin
          fail($sformatf({"cycle %0d: fence done[%0d] %0d, expected %0d (expiry cycle %0d, ",
                          "wait ended in %0d)"}, cycle, j, cpl_fence.done[j], fm_entry[j].done,
                         fm_entry[j].x, fm_entry[j].quiet));
        end
      end
      if (cpl_count.committed != RxCplCountWidth'(fm_committed) ||
          cpl_count.oldest != RxCplCountWidth'(fm_oldest)) begin
        fail($sformatf("cycle %0d: completion indices %0d to %0d, the fence model has %0d to %0d",
                       cycle, cpl_count.oldest, cpl_count.committed,
                       RxCplCountWidth'(fm_oldest), RxCplCountWidth'(fm_committed)));
      end

      // Beats and commits
      normal_now = (ctl.state == PortNormal) && !ctl.flush;
      committed_step = 1'b0;
      if (fm_prev_beat) begin
        if (!(fm_prev_ok && normal_now)) begin
          fm_tlp_ok = 1'b0;
        end
        if (fm_prev_eop && fm_tlp_cpl && fm_tlp_ok) begin
          committed_step = 1'b1;
        end
      end
      fm_prev_beat = link_rx.valid;
      if (link_rx.valid) begin
        if (link_rx.sop) begin
          fm_tlp_cpl = (class_of(link_rx.hdr) == ClassCpl);
          fm_tlp_ok  = 1'b1;
          if (fm_tlp_cpl && tick) begin
            fm_sop_tick++;
          end else if (fm_tlp_cpl && fm_entry[0].x == int'(cycle)) begin
            fm_sop_x++;
          end else if (fm_tlp_cpl && fm_entry[0].x == int'(cycle) - 1) begin
            fm_sop_after++;
          end
        end
        fm_prev_ok  = link_up && normal_now;
        fm_prev_eop = link_rx.eop;
      end

      // TLPs open at the link
      start = link_rx.valid && link_rx.sop && link_up;
      finish = link_rx.valid && link_rx.eop && link_up;
      cut = !link_up || !normal_now;
      open_next = (fm_open || start) && !finish && !cut;
      quiet_now = !open_next;

      // Oldest index
      oldest_next = fm_oldest;
      if (fm_oldest < fm_committed && fm_popped.exists(fm_oldest)) begin
        oldest_next++;
      end
      if (pop[ClassCpl]) begin
        fm_popped[cpl_pop_seq] = 1'b1;
      end

      // Entries
      quiet_set = 0;
      for (int j = 0; j < CplFenceTicks; j++) begin
        if (fm_entry[j].quiet < 0 && quiet_now) begin
          fm_entry[j].quiet = int'(cycle);
          quiet_set++;
          if (int'(cycle) > fm_entry[j].x) begin
            fm_span++;
          end
          if (cut && (fm_open || start) && !finish) begin
            fm_cut++;
          end
        end
        if (!fm_entry[j].done && fm_entry[j].quiet >= 0 &&
            int'(cycle) + 1 >= fm_entry[j].quiet + RxReceiptLatency) begin
          fm_entry[j].done = 1'b1;
          if (fm_committed > fm_oldest) begin
            fm_done_queued++;
          end
        end
      end
      if (quiet_set > 1) begin
        fm_same_quiet++;
      end

      // Shift at a tick
      if (tick) begin
        if (fm_entry[0].quiet < 0) begin
          fm_wait_shift++;
        end
        for (int j = CplFenceTicks - 1; j > 0; j--) begin
          fm_entry[j] = fm_entry[j-1];
        end
        fm_entry[0] = '{x: int'(cycle) + 1, quiet: -1, done: 1'b0};
        fm_ticks++;
      end

      fm_open = open_next;
      fm_oldest = oldest_next;
      fm_committed += int'(committed_step);
    end
  end

  // Ticks in the cycle of the falling edge it is called at, for one cycle
  task automatic pulse_tick();
    tick = 1'b1;
    @(negedge clk);
    tick = 1'b0;
  endtask

  initial begin
    forever begin
      @(negedge clk);
      if (fence_random_ticks && $urandom_range(fence_tick_space - 1) == 0) begin
        pulse_tick();
      end
    end
  end

  task automatic begin_fence_model();
    if (fm_ticks != 0 || tick) begin
      fail("fence model started after a tick");
    end
    fm_committed = cpl_commits;
    fm_oldest = cpl_commits;
    fm_popped.delete();
    fm_open = 1'b0;
    fm_prev_beat = 1'b0;
    fm_tlp_ok = 1'b0;
    fm_tlp_cpl = 1'b0;
    for (int j = 0; j < CplFenceTicks; j++) begin
      fm_entry[j] = '{x: 0, quiet: 0, done: 1'b1};
    end
    fence_check = 1'b1;
  endtask

  // Serves every queued completion, then withholds the pops again
  task automatic fence_release(string where);
    cpl_ooo_percent = 100;
    wait_cpls_left(where, 5000);
    cpl_ooo_percent = 0;
    repeat (8) @(negedge clk);
  endtask

  // Fails unless the entries read done as given, with count completions
  // still queued
  task automatic fence_expect_queued(logic [CplFenceTicks-1:0] done, int count, string where);
    if (cpl_fence.done != done) begin
      fail($sformatf("%s: fence done %b, expected %b", where, cpl_fence.done, done));
    end
    if (expected[ClassCpl].size() != count ||
        (count != 0 && cpl_count.committed == cpl_count.oldest)) begin
      fail($sformatf("%s: %0d completions queued, indices %0d to %0d, expected %0d queued", where,
                     expected[ClassCpl].size(), cpl_count.oldest, cpl_count.committed, count));
    end
  endtask

  // A one-beat completion for the CPU starts offset cycles after the expiry
  // cycle of a tick, while pops are withheld. The entry is done once the
  // completion is received, while it stays queued.
  task automatic fence_sop_offset(int offset);
    string where;
    where = $sformatf("completion starting at X %s %0d", (offset < 0) ? "-" : "+",
                      (offset < 0) ? -offset : offset);
    fork
      begin
        repeat (3) @(negedge clk);
        pulse_tick();
      end
      begin
        repeat (4 + offset) @(negedge clk);
        send_ooo_cpl(-1, 4);
      end
    join
    repeat (12) @(negedge clk);
    fence_expect_queued(2'b11, 1, where);
    fence_release(where);
  endtask

  // A completion of 16 beats with idle cycles between its beats is open at two
  // ticks. Both entries wait for its last beat and are done while it and the
  // completion queued before it stay queued. One sent after it changes
  // nothing.
  task automatic fence_span_idle();
    send_ooo_cpl(6, 8);
    random_payload(payload, 128);
    fork
      send_good(ooo_cpl_hdr(-1, 128), payload, 0, 1'b0, 2);
      begin
        repeat (6) @(negedge clk);
        pulse_tick();
        repeat (15) @(negedge clk);
        pulse_tick();
        repeat (10) @(negedge clk);
        if (cpl_fence.done != '0) begin
          fail($sformatf("fence %b while a completion open at both ticks is received",
                         cpl_fence.done));
        end
      end
    join
    send_ooo_cpl(3, 2);
    repeat (12) @(negedge clk);
    fence_expect_queued(2'b11, 3, "completion spanning two ticks");
    fence_release("completion spanning two ticks");
  endtask

  // A posted write with idle cycles is open at a tick, so the entry waits for
  // its last beat, and the completion sent right after it does not hold the
  // entry. The next tick's entry is done while that completion is queued.
  task automatic fence_span_posted();
    random_payload(payload, 64);
    fork
      send_good(mem_hdr(1'b1, 64'h3100_0000, 64, dev_rid(PortIndex)), payload, 0, 1'b0, 3);
      begin
        repeat (5) @(negedge clk);
        pulse_tick();
      end
    join
    send_ooo_cpl(-1, 16);
    repeat (12) @(negedge clk);
    fence_expect_queued(2'b11, 1, "write open at the tick, completion after it");
    pulse_tick();
    repeat (12) @(negedge clk);
    fence_expect_queued(2'b11, 1, "completion queued before the tick");
    fence_release("write open at a tick");
  endtask

  // Completions for a held port 5 and for others are queued before a tick and
  // one after it. The others leave, and port 5's stay queued over two more
  // ticks, with every entry done. Then completions before a tick leave in
  // order, slowly.
  task automatic fence_held_port();
    localparam int HoldPort = 5;
    int waited;
    send_ooo_cpl(HoldPort, 8);
    send_ooo_cpl(-1, 4);
    send_ooo_cpl(6, 16);
    send_ooo_cpl(HoldPort, 0);
    pulse_tick();
    send_ooo_cpl(-1, 2);
    cpl_pass_mask = MaxPorts'(1) << HoldPort;
    cpl_hold_mask = MaxPorts'(1) << HoldPort;
    cpl_ooo_percent = 100;
    waited = 0;
    while (expected[ClassCpl].size() != 2 || issue_busy[ClassCpl]) begin
      @(negedge clk);
      waited++;
      if (waited > 2000) begin
        fail("completions for other ports did not pass the held ones");
      end
    end
    repeat (12) @(negedge clk);
    fence_expect_queued(2'b11, 2, "completions for a held port queued before the tick");
    pulse_tick();
    repeat (12) @(negedge clk);
    fence_expect_queued(2'b11, 2, "completions for a held port queued before two ticks");
    pulse_tick();
    repeat (12) @(negedge clk);
    fence_expect_queued(2'b11, 2, "completions for a held port queued before three ticks");
    cpl_hold_mask = '0;
    fence_release("completions for a held port");
    cpl_pass_mask = '0;

    for (int i = 0; i < 6; i++) begin
      send_ooo_cpl((i % 2 == 0) ? -1 : 4, $urandom_range(1, 32));
    end
    pulse_tick();
    cpl_ooo_percent = 5;
    repeat (40) @(negedge clk);
    fence_release("completions leaving in order");
  endtask

  // The link goes down in the middle of a completion with idle cycles, in the
  // cycle after its tick, and the port leaves normal with its flush in the
  // next cycle. With contain set, the port is contained instead while the
  // link stays up, and goes through a link down afterwards to be normal
  // again. The wait ends at once, and the entry is done while the completion
  // queued before, if queued is set, stays queued.
  task automatic fence_cut(logic contain, logic queued);
    string where;
    tlp_hdr_t cut_hdr;
    where = $sformatf("%s in a completion, %s queued", contain ? "containment" : "link down",
                      queued ? "one" : "none");
    if (queued) begin
      send_ooo_cpl(-1, 8);
    end
    cut_hdr = ooo_cpl_hdr(-1, 64);
    random_payload(payload, 64);
    fork
      send(cut_hdr, payload, 0, -1, 8);
      begin
        repeat (9) @(negedge clk);
        pulse_tick();
        if (contain) begin
          ctl = '{state: PortContained, flush: 1'b1};
          @(negedge clk);
          ctl = '{state: PortContained, flush: 1'b0};
        end else begin
          link_up = 1'b0;
          @(negedge clk);
          ctl = '{state: PortDown, flush: 1'b1};
          @(negedge clk);
          ctl = '{state: PortDown, flush: 1'b0};
        end
      end
      begin
        // Done before the cut completion's last beat
        repeat (24) @(negedge clk);
        fence_expect_queued(2'b11, int'(queued), where);
        fence_release(where);
      end
    join
    if (head_valid != '0) begin
      fail($sformatf("%s: the cut completion reached the queue", where));
    end
    restore_port(4, 1, 4);
  endtask

  // Random completions, some with idle cycles between their beats, and
  // posted writes, under random ticks, pops and hold masks
  task automatic fence_random(int count);
    cpl_ooo_percent = 40;
    cpl_mask_ports = PeerPorts;
    cpl_mask_percent = 3;
    fence_random_ticks = 1'b1;
    for (int i = 0; i < count; i++) begin
      int inner_gap;
      if (i % 40 == 0) begin
        cpl_ooo_percent = $urandom_range(5, 90);
        fence_tick_space = $urandom_range(2, 60);
      end
      inner_gap = ($urandom_range(3) == 0) ? $urandom_range(1, 6) : 0;
      if ($urandom_range(9) == 0) begin
        random_payload(payload, 16);
        send_good(mem_hdr(1'b1, 64'h3200_0000 + 64'(i * 64), 16, dev_rid(PortIndex)), payload,
                  $urandom_range(2), 1'b0, inner_gap);
      end else begin
        int dwords;
        dwords = random_cpl_dwords();
        random_payload(payload, dwords);
        send_good(ooo_cpl_hdr(pick_requester(), dwords), payload,
                  ($urandom_range(2) == 0) ? $urandom_range(1, 4) : 0, 1'b0, inner_gap);
      end
    end
    fence_random_ticks = 1'b0;
    cpl_mask_percent = 0;
  endtask

  task automatic test_cpl_fence();
    int delay;
    drain("before the completion fence");
    begin_fence_model();
    begin_cpl_ooo(0);

    // Ticks over an empty queue, one of them in the cycle after another
    pulse_tick();
    delay = 0;
    while (!cpl_fence.done[0] && delay < 10) begin
      @(negedge clk);
      delay++;
    end
    $display("completion fence: done %0d cycles after the expiry cycle over an empty queue", delay);
    repeat (10) @(negedge clk);
    pulse_tick();
    pulse_tick();
    repeat (3) @(negedge clk);
    pulse_tick();
    repeat (10) @(negedge clk);
    fence_expect_queued(2'b11, 0, "empty queue");

    for (int offset = -2; offset <= 2; offset++) begin
      fence_sop_offset(offset);
    end
    fence_span_idle();
    fence_span_posted();
    fence_held_port();
    for (int kind = 0; kind < 4; kind++) begin
      fence_cut(kind[1], kind[0]);
    end
    fence_random(600);

    end_cpl_ooo("completion fence");
    fence_check = 1'b0;
    $display("%s", $sformatf({"completion fence: %0d ticks, completions starting in X - 1 %0d, ",
                              "X %0d, X + 1 %0d, waits past X %0d, ticks during a wait %0d, two ",
                              "entries ending one wait %0d, waits cut %0d, entries done with ",
                              "completions queued %0d"}, fm_ticks, fm_sop_tick, fm_sop_x,
                             fm_sop_after, fm_span, fm_wait_shift, fm_same_quiet, fm_cut,
                             fm_done_queued));
    if (fm_sop_tick == 0 || fm_sop_x == 0 || fm_sop_after == 0 || fm_span == 0 ||
        fm_wait_shift == 0 || fm_same_quiet == 0 || fm_cut == 0 || fm_done_queued == 0) begin
      fail("a case of the completion fence was not reached");
    end
  endtask

  // MAIN
  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    ctl = '{state: PortNormal, flush: 1'b0};
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);
    if (inits_seen != 0) begin
      fail("credits advertised while the link was down");
    end
    link_up = 1'b1;
    repeat (4) @(negedge clk);
    if (inits_seen != 1) begin
      fail("initial credits not advertised after reset and link up");
    end

    test_posted_host(200);
    test_late_release(300);
    test_posted_pass(320);
    test_errors();
    test_reserved_unanswered();
    test_dropped_run(150);
    test_overflow();
    test_decode();
    test_mem_space();
    test_cache();
    test_ghost_and_latency();
    test_target_down();
    test_write_target_down();
    test_write_boundary();
    test_window_stand_in();
    test_read_boundary();
    test_requester_down();
    test_cpl_pass();
    test_flush();
    test_cam_answer_behind_head();
    test_ur_completion_fields();
    test_ptm();
    test_link_down_edge();
    test_cpl_ooo_random(400);
    test_cpl_pass_many(80);
    test_cpl_hold_edge();
    test_cpl_beats_full(150);
    test_cpl_cancel_near_empty();
    test_cpl_cut_around_take();
    test_cpl_guard_busy();
    test_cpl_credit_guard(300, 1, 8, 0, 70);
    test_cpl_credit_guard(300, 1, 64, 0, 70);
    test_cpl_credit_guard(300, 9, 16, 3, 100);
    test_cpl_notes();
    test_cpl_fence();

    if (receipts_due.size() != 0 || exits_due.size() != 0) begin
      fail($sformatf("%0d receipt and %0d exit notes still due at the end", receipts_due.size(),
                     exits_due.size()));
    end
    $display("pops %0d, error reports %0d, completion requests %0d, CAM lookups %0d", pops_seen,
             errors_seen, syn_seen, lookups);
    $display("posted releases %0d, NP and Cpl pops with posted clear %0d, without %0d",
             releases_seen, clear_seen, not_clear_seen);
    if (releases_seen != posted_commits) begin
      fail($sformatf("%0d posted releases for %0d posted commits", releases_seen, posted_commits));
    end
    $display("TEST PASSED");
    $finish;
  end

  // CAM ANSWER FOR AN ENTRY BEHIND THE HEAD
  // With one-cycle CAM answers, a peer write's answer arrives while the host
  // write ahead of it still waits for its channel page, so the route pipeline
  // must keep the answer in the waiting entry.
  task automatic test_cam_answer_behind_head();
    gnt_percent = 100;
    cam_latency = 1;
    payload.delete();
    payload.push_back(32'hBEEF_0001);
    for (int pair = 0; pair < 8; pair++) begin
      send_good(mem_hdr(1'b1, 64'h7300_0000 + 64'(pair * 32'h1000), 1, dev_rid(PortIndex)),
                payload);
      send_good(mem_hdr(1'b1, {32'h0, mem_base((pair % 2 == 0) ? 3 : 4), 20'h0A000} +
                                  64'(pair * 32'h1000), 1, dev_rid(PortIndex)), payload, 0, 1'b1);
    end
    drain("CAM answers behind a waiting host write");
    cam_latency = 2;
    gnt_percent = 70;
  endtask

  // BYTE COUNT AND LOWER ADDRESS OF UR COMPLETIONS
  // A memory read's completion carries the read's byte count and the low
  // address bits of its first byte. Every other request (IO, configuration)
  // is answered with byte count 4 and lower address 0. Each failed non-posted
  // request is reported with its header, and its completion request follows in
  // the same order, so the headers are taken from the error reports.
  tlp_hdr_t ur_fields_hdr[$];
  int ur_fields_checked = 0;

  function automatic int first_be_skip(logic [3:0] be);
    for (int lane = 0; lane < 4; lane++) begin
      if (be[lane]) return lane;
    end
    return 0;
  endfunction

  function automatic int last_be_skip(logic [3:0] be);
    for (int lane = 3; lane >= 0; lane--) begin
      if (be[lane]) return 3 - lane;
    end
    return 3;
  endfunction

  function automatic void expected_ur_fields(tlp_hdr_t hdr, output logic [11:0] byte_count,
                                             output logic [6:0] lower_addr);
    logic [7:0] fmt_type;
    logic [3:0] first_be;
    logic [3:0] last_be;
    int length;
    logic [31:0] low_dword;
    fmt_type = hdr[0][31:24];
    first_be = hdr[1][3:0];
    last_be = hdr[1][7:4];
    length = (hdr[0][9:0] == 0) ? 1024 : int'(hdr[0][9:0]);
    low_dword = fmt_type[5] ? hdr[3] : hdr[2];
    if (fmt_type == TlpMemRd32 || fmt_type == TlpMemRd64 || fmt_type == TlpMemRdLk32 ||
        fmt_type == TlpMemRdLk64) begin
      if (length == 1) begin
        byte_count = (first_be == 4'h0) ? 12'd1 :
            12'(4 - first_be_skip(first_be) - last_be_skip(first_be));
      end else begin
        byte_count = 12'(length * 4 - first_be_skip(first_be) - last_be_skip(last_be));
      end
      lower_addr = {low_dword[6:2], 2'(first_be_skip(first_be))};
    end else begin
      byte_count = 12'd4;
      lower_addr = 7'h00;
    end
  endfunction

  always @(negedge clk) begin
    if (rst_n && err.valid && class_of(err.hdr) == ClassNonPosted && !is_reserved(err.hdr)) begin
      ur_fields_hdr.push_back(err.hdr);
    end
  end

  // A completion request for a queued read to a port that left normal has no
  // error report. It is matched by the main monitor and skipped here.
  always @(posedge clk) begin
    if (rst_n && syn_valid && syn_ready) begin
      int match;
      match = -1;
      for (int index = 0; index < ur_fields_hdr.size(); index++) begin
        if (match < 0 && ur_fields_hdr[index][1][31:8] == {syn.requester_id, syn.tag}) begin
          match = index;
        end
      end
      if (match >= 0) begin
        tlp_hdr_t hdr;
        logic [11:0] byte_count;
        logic [6:0] lower_addr;
        hdr = ur_fields_hdr[match];
        ur_fields_hdr.delete(match);
        expected_ur_fields(hdr, byte_count, lower_addr);
        ur_fields_checked++;
        if (syn.byte_count != byte_count || syn.lower_addr != lower_addr) begin
          fail($sformatf(
               "UR completion for header %h: byte count %0d lower address %h, expected %0d %h",
               hdr,
               syn.byte_count,
               syn.lower_addr,
               byte_count,
               lower_addr
               ));
        end
      end
    end
  end

  task automatic test_ur_completion_fields();
    tlp_hdr_t hdr;
    int checked_before;
    checked_before = ur_fields_checked;
    // Poisoned IO read and write, first bytes enabled 1 and 2, address 0x1044
    payload.delete();
    hdr = mem_hdr(1'b0, 64'h0000_1044, 1, dev_rid(PortIndex), 8'h50);
    hdr[0][31:24] = TlpIoRd;
    hdr[0][14] = 1'b1;
    hdr[1][3:0] = 4'b0110;
    send_bad(hdr, payload, ErrPoisoned);
    payload.push_back(32'h0000_5500);
    hdr[0][31:24] = TlpIoWr;
    hdr[1][15:8] = 8'h51;
    send_bad(hdr, payload, ErrPoisoned);
    // Configuration read of register 0x11 from outside the port's bus range
    payload.delete();
    hdr = mem_hdr(1'b0, 64'h0000_0044, 1, dev_rid(5), 8'h52);
    hdr[0][31:24] = TlpCfgRd0;
    hdr[1][3:0] = 4'b1000;
    send_bad(hdr, payload, ErrSrcValid);
    // Memory reads with partial first and last bytes
    hdr = mem_hdr(1'b0, 64'h1000_0024, 3, dev_rid(5), 8'h53);
    hdr[1][7:0] = 8'b0011_1100;
    send_bad(hdr, payload, ErrSrcValid);
    hdr = mem_hdr(1'b0, 64'h1000_0058, 1, dev_rid(5), 8'h54);
    hdr[1][7:0] = 8'b0000_0100;
    send_bad(hdr, payload, ErrSrcValid);
    hdr = mem_hdr(1'b0, 64'h0000_0001_0000_0064, 2, dev_rid(PortIndex), 8'h55);
    hdr[0][14] = 1'b1;
    hdr[1][7:0] = 8'b0111_1000;
    send_bad(hdr, payload, ErrPoisoned);
    drain("UR completion byte count and lower address");
    if (ur_fields_checked - checked_before != 6 || ur_fields_hdr.size() != 0) begin
      fail($sformatf(
           "%0d UR completions checked for 6 failed requests, %0d reports left",
           ur_fields_checked - checked_before,
           ur_fields_hdr.size()
           ));
    end
  endtask

endmodule
