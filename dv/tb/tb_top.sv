// Top-level testbench of the root complex with its link, memory, CPU, APB and doorbell models.
module tb_top
  import cal_pkg::*;
  import cal_ref_pkg::*;
  import cal_tb_pkg::*;
#(
  parameter cal_pkg::build_e Build = cal_pkg::BuildLarge
);

  localparam int unsigned NumPorts = build_ports(Build);
  localparam int unsigned NumChannels = build_channels(Build);
  localparam int unsigned CpuIdWidth = 8;
  localparam longint unsigned DefaultMaxCycles = 400000;

  logic clk;
  logic rst_n;

  // LINKS
  tlp_beat_t  [NumPorts-1:0] link_rx;
  tlp_beat_t  [NumPorts-1:0] link_tx;
  logic       [NumPorts-1:0] link_tx_ready;
  fc_limit_t  [NumPorts-1:0] link_fc_limit;
  fc_return_t [NumPorts-1:0] link_fc_return;
  logic       [NumPorts-1:0] link_up_sig;
  logic       [NumPorts-1:0] link_disable;

  // HOST MEMORY
  logic    [NumChannels-1:0]                 mem_awvalid;
  logic    [NumChannels-1:0]                 mem_awready;
  logic    [NumChannels-1:0][MemIdWidth-1:0] mem_awid;
  axi_ax_t [NumChannels-1:0]                 mem_aw;
  logic    [NumChannels-1:0]                 mem_wvalid;
  logic    [NumChannels-1:0]                 mem_wready;
  axi_w_t  [NumChannels-1:0]                 mem_w;
  logic    [NumChannels-1:0]                 mem_bvalid;
  logic    [NumChannels-1:0]                 mem_bready;
  logic    [NumChannels-1:0][MemIdWidth-1:0] mem_bid;
  axi_resp_e [NumChannels-1:0]               mem_bresp;
  logic    [NumChannels-1:0]                 mem_arvalid;
  logic    [NumChannels-1:0]                 mem_arready;
  logic    [NumChannels-1:0][MemIdWidth-1:0] mem_arid;
  axi_ax_t [NumChannels-1:0]                 mem_ar;
  logic    [NumChannels-1:0]                 mem_rvalid;
  logic    [NumChannels-1:0]                 mem_rready;
  logic    [NumChannels-1:0][MemIdWidth-1:0] mem_rid;
  axi_r_t  [NumChannels-1:0]                 mem_r;

  // CPU
  logic                  cpu_awvalid;
  logic                  cpu_awready;
  logic [CpuIdWidth-1:0] cpu_awid;
  axi_ax_t               cpu_aw;
  logic                  cpu_wvalid;
  logic                  cpu_wready;
  axi_w_t                cpu_w;
  logic                  cpu_bvalid;
  logic                  cpu_bready;
  logic [CpuIdWidth-1:0] cpu_bid;
  axi_resp_e             cpu_bresp;
  logic                  cpu_arvalid;
  logic                  cpu_arready;
  logic [CpuIdWidth-1:0] cpu_arid;
  axi_ax_t               cpu_ar;
  logic                  cpu_rvalid;
  logic                  cpu_rready;
  logic [CpuIdWidth-1:0] cpu_rid;
  axi_r_t                cpu_r;

  // DOORBELL, APB, INTERRUPTS
  logic      dbl_awvalid;
  logic      dbl_awready;
  axi_ax_t   dbl_aw;
  pcie_id_t  dbl_awuser;
  logic      dbl_wvalid;
  logic      dbl_wready;
  axi_w32_t  dbl_w;
  logic      dbl_bvalid;
  logic      dbl_bready;
  axi_resp_e dbl_bresp;
  apb_req_t  apb_req;
  apb_rsp_t  apb_rsp;
  logic      irq_error;
  logic      irq_contain;
  logic      irq_event;
  logic [3:0] intx;

  // DESIGN
  cal_top #(
    .Build(Build),
    .CpuIdWidth(CpuIdWidth)
  ) dut (
    .clk_i(clk),
    .rst_ni(rst_n),
    .link_rx_i(link_rx),
    .link_tx_o(link_tx),
    .link_tx_ready_i(link_tx_ready),
    .link_fc_limit_i(link_fc_limit),
    .link_fc_return_o(link_fc_return),
    .link_up_i(link_up_sig),
    .link_disable_o(link_disable),
    .mem_awvalid_o(mem_awvalid),
    .mem_awready_i(mem_awready),
    .mem_awid_o(mem_awid),
    .mem_aw_o(mem_aw),
    .mem_wvalid_o(mem_wvalid),
    .mem_wready_i(mem_wready),
    .mem_w_o(mem_w),
    .mem_bvalid_i(mem_bvalid),
    .mem_bready_o(mem_bready),
    .mem_bid_i(mem_bid),
    .mem_bresp_i(mem_bresp),
    .mem_arvalid_o(mem_arvalid),
    .mem_arready_i(mem_arready),
    .mem_arid_o(mem_arid),
    .mem_ar_o(mem_ar),
    .mem_rvalid_i(mem_rvalid),
    .mem_rready_o(mem_rready),
    .mem_rid_i(mem_rid),
    .mem_r_i(mem_r),
    .cpu_awvalid_i(cpu_awvalid),
    .cpu_awready_o(cpu_awready),
    .cpu_awid_i(cpu_awid),
    .cpu_aw_i(cpu_aw),
    .cpu_wvalid_i(cpu_wvalid),
    .cpu_wready_o(cpu_wready),
    .cpu_w_i(cpu_w),
    .cpu_bvalid_o(cpu_bvalid),
    .cpu_bready_i(cpu_bready),
    .cpu_bid_o(cpu_bid),
    .cpu_bresp_o(cpu_bresp),
    .cpu_arvalid_i(cpu_arvalid),
    .cpu_arready_o(cpu_arready),
    .cpu_arid_i(cpu_arid),
    .cpu_ar_i(cpu_ar),
    .cpu_rvalid_o(cpu_rvalid),
    .cpu_rready_i(cpu_rready),
    .cpu_rid_o(cpu_rid),
    .cpu_r_o(cpu_r),
    .dbl_awvalid_o(dbl_awvalid),
    .dbl_awready_i(dbl_awready),
    .dbl_aw_o(dbl_aw),
    .dbl_awuser_o(dbl_awuser),
    .dbl_wvalid_o(dbl_wvalid),
    .dbl_wready_i(dbl_wready),
    .dbl_w_o(dbl_w),
    .dbl_bvalid_i(dbl_bvalid),
    .dbl_bready_o(dbl_bready),
    .dbl_bresp_i(dbl_bresp),
    .apb_i(apb_req),
    .apb_o(apb_rsp),
    .irq_error_o(irq_error),
    .irq_contain_o(irq_contain),
    .irq_event_o(irq_event),
    .intx_o(intx)
  );

  // MODELS
  for (genvar p = 0; p < NumPorts; p++) begin : g_link
    cal_link_bfm #(
      .Port(p)
    ) u_link (
      .clk_i(clk),
      .rst_ni(rst_n),
      .rx_o(link_rx[p]),
      .tx_i(link_tx[p]),
      .tx_ready_o(link_tx_ready[p]),
      .fc_limit_o(link_fc_limit[p]),
      .fc_return_i(link_fc_return[p]),
      .link_up_o(link_up_sig[p]),
      .link_disable_i(link_disable[p])
    );
  end

  for (genvar c = 0; c < NumChannels; c++) begin : g_mem
    cal_axi_mem_model #(
      .Chan(c)
    ) u_mem (
      .clk_i(clk),
      .rst_ni(rst_n),
      .awvalid_i(mem_awvalid[c]),
      .awready_o(mem_awready[c]),
      .awid_i(mem_awid[c]),
      .aw_i(mem_aw[c]),
      .wvalid_i(mem_wvalid[c]),
      .wready_o(mem_wready[c]),
      .w_i(mem_w[c]),
      .bvalid_o(mem_bvalid[c]),
      .bready_i(mem_bready[c]),
      .bid_o(mem_bid[c]),
      .bresp_o(mem_bresp[c]),
      .arvalid_i(mem_arvalid[c]),
      .arready_o(mem_arready[c]),
      .arid_i(mem_arid[c]),
      .ar_i(mem_ar[c]),
      .rvalid_o(mem_rvalid[c]),
      .rready_i(mem_rready[c]),
      .rid_o(mem_rid[c]),
      .r_o(mem_r[c])
    );
  end

  cal_doorbell_model u_dbl (
    .clk_i(clk),
    .rst_ni(rst_n),
    .awvalid_i(dbl_awvalid),
    .awready_o(dbl_awready),
    .aw_i(dbl_aw),
    .awuser_i(dbl_awuser),
    .wvalid_i(dbl_wvalid),
    .wready_o(dbl_wready),
    .w_i(dbl_w),
    .bvalid_o(dbl_bvalid),
    .bready_i(dbl_bready),
    .bresp_o(dbl_bresp)
  );

  cal_apb_master u_apb (
    .clk_i(clk),
    .rst_ni(rst_n),
    .apb_o(apb_req),
    .apb_i(apb_rsp)
  );

  cal_cpu_master #(
    .IdWidth(CpuIdWidth)
  ) u_cpu (
    .clk_i(clk),
    .rst_ni(rst_n),
    .awvalid_o(cpu_awvalid),
    .awready_i(cpu_awready),
    .awid_o(cpu_awid),
    .aw_o(cpu_aw),
    .wvalid_o(cpu_wvalid),
    .wready_i(cpu_wready),
    .w_o(cpu_w),
    .bvalid_i(cpu_bvalid),
    .bready_o(cpu_bready),
    .bid_i(cpu_bid),
    .bresp_i(cpu_bresp),
    .arvalid_o(cpu_arvalid),
    .arready_i(cpu_arready),
    .arid_o(cpu_arid),
    .ar_o(cpu_ar),
    .rvalid_i(cpu_rvalid),
    .rready_o(cpu_rready),
    .rid_i(cpu_rid),
    .r_i(cpu_r)
  );

  // INTERFACE CHECKS DURING RESET
  always @(posedge clk) begin
    if (!rst_n) begin
      if (mem_awvalid != '0 || mem_wvalid != '0 || mem_arvalid != '0) begin
        cal_scoreboard_pkg::fail("host memory request valid during reset");
      end
      if (dbl_awvalid || dbl_wvalid) cal_scoreboard_pkg::fail("doorbell request valid during reset");
      if (apb_rsp.pready) cal_scoreboard_pkg::fail("PREADY asserted during reset");
    end
  end

  // CLOCK AND CYCLE COUNT
  longint unsigned cycle;          // cycles since the start of simulation
  longint unsigned reset_cycle;    // cycle of the last reset release
  longint unsigned max_cycles;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Processes at a rising edge see now = edges before it, because it moves at the falling edge
  always @(posedge clk) cycle <= cycle + 1;

  always @(negedge clk) begin
    cal_scoreboard_pkg::now = cycle;
    cal_ref_pkg::ref_now = cycle;
    if (cycle >= max_cycles) begin
      cal_scoreboard_pkg::summary();
      $error("watchdog: test did not finish within %0d cycles", max_cycles);
      $fatal(1, "TEST FAILED");
    end
  end

  // TEST LIBRARY AND TESTS
  `include "cal_test_lib.svh"
  `include "test_posted_smoke.svh"
  `include "test_posted_random.svh"
  `include "test_msi.svh"
  `include "test_unclaimed.svh"
  `include "test_errors.svh"
  `include "test_reset_mid_traffic.svh"
  `include "test_seq_write_throughput.svh"
  `include "test_peer.svh"
  `include "test_latency_p2p.svh"
  `include "test_cam_commit_inflight.svh"
  `include "test_timestamp.svh"
  `include "test_rx_credit_fill.svh"
  `include "test_golden_tlp.svh"
  `include "test_host_read.svh"
  `include "test_cpu_reset.svh"
  `include "test_p2p_small_writes.svh"
  `include "test_cpu_mmio.svh"
  `include "test_cfg_completer_zero.svh"
  `include "test_cpl_timeout.svh"
  `include "test_cpl_behind_mmio.svh"
  `include "test_intx.svh"
  `include "test_peer_timeout.svh"
  `include "test_tag_exhaust_linkdown.svh"
  `include "cal_contain_lib.svh"
  `include "test_contain_fenced_reads.svh"
  `include "test_contain_drained_time.svh"
  `include "test_contain_split_read.svh"
  `include "test_contain_queued_cpl.svh"
  // Tests that read signals inside the design, which a netlist does not keep
`ifndef CAL_GATE_NETLIST
  `include "test_contain_route_read.svh"
`endif
  `include "test_peer_late_cpl.svh"
  `include "test_egress_stall_np.svh"
  `include "test_egress_stall_enable.svh"
  `include "test_contain_release_random.svh"
  `include "test_egress_fanin.svh"
  `include "cal_cpu_lib.svh"
  `include "test_cpu_tags_per_port.svh"
  `include "test_cpu_no_cross_block.svh"
  `include "test_cpl_timeout_same_cycle.svh"
  `include "test_cpl_timeout_range.svh"
  `include "test_cpu_error_log.svh"
  `include "test_event_burst.svh"
  `include "cal_order_lib.svh"
  `include "test_order_msi_after_writes.svh"
  `include "test_order_egress_np_behind_posted.svh"
  `include "test_order_serial_wrap.svh"
  `include "test_order_unsigned_wrap.svh"
  `include "test_order_outstanding_limit.svh"
  `include "test_order_fence_met_then_held.svh"
  `include "test_order_cpl_fence_met_then_held.svh"
  `include "test_order_stamp_passed.svh"
  `include "test_order_egress_stamp_passed.svh"
  `include "test_order_egress_np_not_starved.svh"
  `include "test_order_egress_long_hold.svh"
  `include "test_order_egress_long_hold_cpl.svh"
  `include "test_order_egress_long_hold_sources.svh"
`ifndef CAL_GATE_NETLIST
  `include "test_contain_cpl_cut.svh"
`endif
  `include "test_contain_fenced_write.svh"
  `include "test_contain_last_cpl_held.svh"
`ifndef CAL_GATE_NETLIST
  `include "test_contain_tx_hold.svh"
`endif
  `include "test_peer_requester_flush.svh"
  `include "test_contain_write_after_drain.svh"
  `include "test_tx_link_down_hold.svh"
  `include "test_mixed_random.svh"
  `include "test_contain_return_read.svh"
  `include "test_contain_ur_bytes.svh"
  `include "test_peer_stale_cpl.svh"
`ifndef CAL_GATE_NETLIST
  `include "test_contain_egress_push.svh"
`endif
  `include "cal_ptm_lib.svh"
  `include "test_ptm_dialog.svh"
  `include "test_ptm_budget.svh"
  `include "test_ptm_back_to_back.svh"
  `include "test_ptm_disabled.svh"

  `include "cal_ptm_events_lib.svh"
  `include "test_ptm_posted_order.svh"
  `include "test_ptm_link_events.svh"
  `include "test_ptm_malformed_trigger.svh"
  `include "test_ptm_counter_load.svh"
  `include "cal_ptm_window_lib.svh"
  `include "test_ptm_request_length.svh"
  `include "test_ptm_enable_window.svh"

  string test_name;
  int unsigned seed;

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    reset_cycle = 0;
    max_cycles = DefaultMaxCycles;
    if (!$value$plusargs("test=%s", test_name)) test_name = "test_posted_smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = DefaultMaxCycles;
    cal_scoreboard_pkg::verbose = $test$plusargs("verbose");
    cal_scoreboard_pkg::trace = $test$plusargs("trace");
    void'($urandom(seed));
    $display("tb_top: build %s, %0d ports, %0d channels, test %s, seed %0d",
             Build == BuildLarge ? "large" : "small", NumPorts, NumChannels, test_name, seed);
    ref_init(Build);
    defaults();
    cal_scoreboard_pkg::clear();

    if (!known_test(test_name)) begin
      $error("unknown test %s", test_name);
      $fatal(1, "TEST FAILED");
    end
    test_started = 1'b1;
    wait (test_finished);

    finish_test();
  end

  function automatic bit known_test(string name);
    case (name)
      "test_posted_smoke": return 1'b1;
      "test_posted_random": return 1'b1;
      "test_msi": return 1'b1;
      "test_unclaimed": return 1'b1;
      "test_errors": return 1'b1;
      "test_reset_mid_traffic": return 1'b1;
      "test_seq_write_throughput": return 1'b1;
      "test_peer": return 1'b1;
      "test_latency_p2p": return 1'b1;
      "test_cam_commit_inflight": return 1'b1;
      "test_timestamp": return 1'b1;
      "test_rx_credit_fill": return 1'b1;
      "test_golden_tlp": return 1'b1;
      "test_host_read": return 1'b1;
      "test_cpu_reset": return 1'b1;
      "test_p2p_small_writes": return 1'b1;
      "test_cpu_mmio": return 1'b1;
      "test_cfg_completer_zero": return 1'b1;
      "test_cpl_timeout": return 1'b1;
      "test_cpl_behind_mmio": return 1'b1;
      "test_intx": return 1'b1;
      "test_peer_timeout": return 1'b1;
      "test_tag_exhaust_linkdown": return 1'b1;
      "test_contain_fenced_reads": return 1'b1;
      "test_contain_drained_time": return 1'b1;
      "test_contain_split_read": return 1'b1;
      "test_contain_queued_cpl": return 1'b1;
`ifndef CAL_GATE_NETLIST
      "test_contain_route_read": return 1'b1;
`endif
      "test_peer_late_cpl": return 1'b1;
      "test_egress_stall_np": return 1'b1;
      "test_egress_stall_enable": return 1'b1;
      "test_contain_release_random": return 1'b1;
      "test_egress_fanin": return 1'b1;
      "test_cpu_tags_per_port": return 1'b1;
      "test_cpu_no_cross_block": return 1'b1;
      "test_cpl_timeout_same_cycle": return 1'b1;
      "test_cpl_timeout_range": return 1'b1;
      "test_cpu_error_log": return 1'b1;
      "test_event_burst": return 1'b1;
      "test_order_msi_after_writes": return 1'b1;
      "test_order_egress_np_behind_posted": return 1'b1;
      "test_order_serial_wrap": return 1'b1;
      "test_order_unsigned_wrap": return 1'b1;
      "test_order_outstanding_limit": return 1'b1;
      "test_order_fence_met_then_held": return 1'b1;
      "test_order_cpl_fence_met_then_held": return 1'b1;
      "test_order_stamp_passed": return 1'b1;
      "test_order_egress_stamp_passed": return 1'b1;
      "test_order_egress_np_not_starved": return 1'b1;
      "test_order_egress_long_hold": return 1'b1;
      "test_order_egress_long_hold_cpl": return 1'b1;
      "test_order_egress_long_hold_sources": return 1'b1;
`ifndef CAL_GATE_NETLIST
      "test_contain_cpl_cut": return 1'b1;
`endif
      "test_contain_fenced_write": return 1'b1;
      "test_contain_last_cpl_held": return 1'b1;
`ifndef CAL_GATE_NETLIST
      "test_contain_tx_hold": return 1'b1;
`endif
      "test_peer_requester_flush": return 1'b1;
      "test_contain_write_after_drain": return 1'b1;
      "test_tx_link_down_hold": return 1'b1;
      "test_mixed_random": return 1'b1;
      "test_contain_return_read": return 1'b1;
      "test_contain_ur_bytes": return 1'b1;
      "test_peer_stale_cpl": return 1'b1;
`ifndef CAL_GATE_NETLIST
      "test_contain_egress_push": return 1'b1;
`endif
      "test_ptm_dialog": return 1'b1;
      "test_ptm_budget": return 1'b1;
      "test_ptm_back_to_back": return 1'b1;
      "test_ptm_disabled": return 1'b1;
      "test_ptm_posted_order": return 1'b1;
      "test_ptm_link_events": return 1'b1;
      "test_ptm_malformed_trigger": return 1'b1;
      "test_ptm_counter_load": return 1'b1;
      "test_ptm_request_length": return 1'b1;
      "test_ptm_enable_window": return 1'b1;
      "test_cpu_np_after_mmio": return 1'b1;
      "test_contain_last_cpl_flush": return 1'b1;
      "test_stuck_credits": return 1'b1;
      "test_quarantine_end": return 1'b1;
      "test_cpl_stuck_dest": return 1'b1;
      "test_cpl_stuck_pass": return 1'b1;
      "test_contain_tag_reuse": return 1'b1;
      "test_cpu_np_stuck": return 1'b1;
      "test_stuck_posted_hold": return 1'b1;
      "test_cpl_stuck_many_pass": return 1'b1;
      "test_cpl_two_stuck": return 1'b1;
      "test_cpl_stuck_hold_back": return 1'b1;
      "test_ur_byte_count": return 1'b1;
      "test_mem_bready": return 1'b1;
      "test_contain_tlp_whole": return 1'b1;
      "test_contain_axi_r_error": return 1'b1;
      "test_peer_mse_clear": return 1'b1;
      "test_rx_prefix_malformed": return 1'b1;
      "test_cpu_write_full_tlp": return 1'b1;
      "test_cpl_timeout_from_send": return 1'b1;
      "test_peer_timeout_from_send": return 1'b1;
      "test_cpl_reserved_status": return 1'b1;
      "test_peer_timeout_flush_count": return 1'b1;
      "test_cpl_timeout_port_arrival": return 1'b1;
      "test_peer_timeout_port_arrival": return 1'b1;
      "test_peer_timeout_queued_cpl": return 1'b1;
      "test_cpl_timeout_queued_cpl": return 1'b1;
      "test_timeout_bound_held_queue": return 1'b1;
      "test_peer_timeout_queued_cpl_split": return 1'b1;
      "test_timeout_cpl_behind_stuck_port": return 1'b1;
      "test_timeout_cpl_behind_slow_b": return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // Each test runs in its own process, so that the simulator builds one
  // routine per test rather than one routine holding every test. New tests go
  // last: in the second simulator a test added ahead of test_mixed_random
  // changed the random streams of its seeds.
  bit test_started;
  bit test_finished;

`define CAL_TEST_PROCESS(name) \
  initial begin : proc_``name \
    wait (test_started); \
    if (test_name == `"name`") begin \
      name(); \
      test_finished = 1'b1; \
    end \
  end

  `CAL_TEST_PROCESS(test_posted_smoke)
  `CAL_TEST_PROCESS(test_posted_random)
  `CAL_TEST_PROCESS(test_msi)
  `CAL_TEST_PROCESS(test_unclaimed)
  `CAL_TEST_PROCESS(test_errors)
  `CAL_TEST_PROCESS(test_reset_mid_traffic)
  `CAL_TEST_PROCESS(test_seq_write_throughput)
  `CAL_TEST_PROCESS(test_peer)
  `CAL_TEST_PROCESS(test_latency_p2p)
  `CAL_TEST_PROCESS(test_cam_commit_inflight)
  `CAL_TEST_PROCESS(test_timestamp)
  `CAL_TEST_PROCESS(test_rx_credit_fill)
  `CAL_TEST_PROCESS(test_golden_tlp)
  `CAL_TEST_PROCESS(test_host_read)
  `CAL_TEST_PROCESS(test_cpu_reset)
  `CAL_TEST_PROCESS(test_p2p_small_writes)
  `CAL_TEST_PROCESS(test_cpu_mmio)
  `CAL_TEST_PROCESS(test_cfg_completer_zero)
  `CAL_TEST_PROCESS(test_cpl_timeout)
  `CAL_TEST_PROCESS(test_cpl_behind_mmio)
  `CAL_TEST_PROCESS(test_intx)
  `CAL_TEST_PROCESS(test_peer_timeout)
  `CAL_TEST_PROCESS(test_tag_exhaust_linkdown)
  `CAL_TEST_PROCESS(test_contain_fenced_reads)
  `CAL_TEST_PROCESS(test_contain_drained_time)
  `CAL_TEST_PROCESS(test_contain_split_read)
  `CAL_TEST_PROCESS(test_contain_queued_cpl)
`ifndef CAL_GATE_NETLIST
  `CAL_TEST_PROCESS(test_contain_route_read)
`endif
  `CAL_TEST_PROCESS(test_peer_late_cpl)
  `CAL_TEST_PROCESS(test_egress_stall_np)
  `CAL_TEST_PROCESS(test_egress_stall_enable)
  `CAL_TEST_PROCESS(test_contain_release_random)
  `CAL_TEST_PROCESS(test_egress_fanin)
  `CAL_TEST_PROCESS(test_cpu_tags_per_port)
  `CAL_TEST_PROCESS(test_cpu_no_cross_block)
  `CAL_TEST_PROCESS(test_cpl_timeout_same_cycle)
  `CAL_TEST_PROCESS(test_cpl_timeout_range)
  `CAL_TEST_PROCESS(test_cpu_error_log)
  `CAL_TEST_PROCESS(test_event_burst)
  `CAL_TEST_PROCESS(test_order_msi_after_writes)
  `CAL_TEST_PROCESS(test_order_egress_np_behind_posted)
  `CAL_TEST_PROCESS(test_order_serial_wrap)
  `CAL_TEST_PROCESS(test_order_unsigned_wrap)
  `CAL_TEST_PROCESS(test_order_outstanding_limit)
  `CAL_TEST_PROCESS(test_order_fence_met_then_held)
  `CAL_TEST_PROCESS(test_order_cpl_fence_met_then_held)
  `CAL_TEST_PROCESS(test_order_stamp_passed)
  `CAL_TEST_PROCESS(test_order_egress_stamp_passed)
  `CAL_TEST_PROCESS(test_order_egress_np_not_starved)
  `CAL_TEST_PROCESS(test_order_egress_long_hold)
  `CAL_TEST_PROCESS(test_order_egress_long_hold_cpl)
  `CAL_TEST_PROCESS(test_order_egress_long_hold_sources)
`ifndef CAL_GATE_NETLIST
  `CAL_TEST_PROCESS(test_contain_cpl_cut)
`endif
  `CAL_TEST_PROCESS(test_contain_fenced_write)
  `CAL_TEST_PROCESS(test_contain_last_cpl_held)
`ifndef CAL_GATE_NETLIST
  `CAL_TEST_PROCESS(test_contain_tx_hold)
`endif
  `CAL_TEST_PROCESS(test_peer_requester_flush)
  `CAL_TEST_PROCESS(test_contain_write_after_drain)
  `CAL_TEST_PROCESS(test_tx_link_down_hold)
  `CAL_TEST_PROCESS(test_mixed_random)
  `CAL_TEST_PROCESS(test_contain_return_read)
  `CAL_TEST_PROCESS(test_contain_ur_bytes)
  `CAL_TEST_PROCESS(test_peer_stale_cpl)
`ifndef CAL_GATE_NETLIST
  `CAL_TEST_PROCESS(test_contain_egress_push)
`endif
  `CAL_TEST_PROCESS(test_ptm_dialog)
  `CAL_TEST_PROCESS(test_ptm_budget)
  `CAL_TEST_PROCESS(test_ptm_back_to_back)
  `CAL_TEST_PROCESS(test_ptm_disabled)

  // Processes added after the tests, so that the tests keep their random streams
  // COUNTER MIRROR
  logic rst_seen_q;

  // Reset release seen at the first edge after it
  always @(posedge clk) begin
    if (rst_n && !rst_seen_q) cal_scoreboard_pkg::time_reset(cal_scoreboard_pkg::now);
    rst_seen_q <= rst_n;
  end

  `include "cal_ptm_mix.svh"


  `CAL_TEST_PROCESS(test_ptm_posted_order)
  `CAL_TEST_PROCESS(test_ptm_link_events)
  `CAL_TEST_PROCESS(test_ptm_malformed_trigger)
  `CAL_TEST_PROCESS(test_ptm_counter_load)
  `CAL_TEST_PROCESS(test_ptm_request_length)
  `CAL_TEST_PROCESS(test_ptm_enable_window)

  `include "test_cpu_np_after_mmio.svh"
  `CAL_TEST_PROCESS(test_cpu_np_after_mmio)

  `include "test_contain_last_cpl_flush.svh"
  `CAL_TEST_PROCESS(test_contain_last_cpl_flush)

  `include "test_stuck_credits.svh"
  `CAL_TEST_PROCESS(test_stuck_credits)

  `include "test_quarantine_end.svh"
  `CAL_TEST_PROCESS(test_quarantine_end)

  `include "test_cpl_stuck_dest.svh"
  `CAL_TEST_PROCESS(test_cpl_stuck_dest)
  `CAL_TEST_PROCESS(test_cpl_stuck_pass)
  `include "test_contain_tag_reuse.svh"
  `CAL_TEST_PROCESS(test_contain_tag_reuse)
  `include "test_cpu_np_stuck.svh"
  `CAL_TEST_PROCESS(test_cpu_np_stuck)
  `include "test_stuck_posted_hold.svh"
  `CAL_TEST_PROCESS(test_stuck_posted_hold)
  `include "test_cpl_stuck_many_pass.svh"
  `CAL_TEST_PROCESS(test_cpl_stuck_many_pass)
  `include "test_cpl_two_stuck.svh"
  `CAL_TEST_PROCESS(test_cpl_two_stuck)
  `include "test_cpl_stuck_hold_back.svh"
  `CAL_TEST_PROCESS(test_cpl_stuck_hold_back)
  `include "test_ur_byte_count.svh"
  `CAL_TEST_PROCESS(test_ur_byte_count)
  `include "test_mem_bready.svh"
  `CAL_TEST_PROCESS(test_mem_bready)
  `include "test_contain_tlp_whole.svh"
  `CAL_TEST_PROCESS(test_contain_tlp_whole)
  `include "test_contain_axi_r_error.svh"
  `CAL_TEST_PROCESS(test_contain_axi_r_error)
  `include "test_peer_mse_clear.svh"
  `CAL_TEST_PROCESS(test_peer_mse_clear)
  `include "test_rx_prefix_malformed.svh"
  `CAL_TEST_PROCESS(test_rx_prefix_malformed)
  `include "test_cpu_write_full_tlp.svh"
  `CAL_TEST_PROCESS(test_cpu_write_full_tlp)
  `include "test_cpl_timeout_from_send.svh"
  `CAL_TEST_PROCESS(test_cpl_timeout_from_send)
  `include "test_peer_timeout_from_send.svh"
  `CAL_TEST_PROCESS(test_peer_timeout_from_send)
  `include "test_cpl_reserved_status.svh"
  `CAL_TEST_PROCESS(test_cpl_reserved_status)
  `include "test_peer_timeout_flush_count.svh"
  `CAL_TEST_PROCESS(test_peer_timeout_flush_count)
  `include "test_cpl_timeout_port_arrival.svh"
  `CAL_TEST_PROCESS(test_cpl_timeout_port_arrival)
  `include "test_peer_timeout_port_arrival.svh"
  `CAL_TEST_PROCESS(test_peer_timeout_port_arrival)
  `include "test_peer_timeout_queued_cpl.svh"
  `CAL_TEST_PROCESS(test_peer_timeout_queued_cpl)
  `include "test_cpl_timeout_queued_cpl.svh"
  `CAL_TEST_PROCESS(test_cpl_timeout_queued_cpl)
  `include "test_timeout_bound_held_queue.svh"
  `CAL_TEST_PROCESS(test_timeout_bound_held_queue)
  `include "test_peer_timeout_queued_cpl_split.svh"
  `CAL_TEST_PROCESS(test_peer_timeout_queued_cpl_split)
  `include "test_timeout_cpl_behind_stuck_port.svh"
  `CAL_TEST_PROCESS(test_timeout_cpl_behind_stuck_port)
  `include "test_timeout_cpl_behind_slow_b.svh"
  `CAL_TEST_PROCESS(test_timeout_cpl_behind_slow_b)

endmodule
