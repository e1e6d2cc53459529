// Reset of the small build's netlist from an unknown start, checking that every control output is known.
module tb_gate_reset;
  import cal_pkg::*;

  localparam build_e Build = BuildSmall;
  localparam int unsigned NumPorts = build_ports(Build);
  localparam int unsigned NumChannels = build_channels(Build);
  localparam int unsigned CpuIdWidth = 8;
  localparam int unsigned ResetCycles = 16;
  localparam int unsigned CheckFrom = 4;  // reset cycles before the first check
  localparam int unsigned RunCycles = 64;  // cycles checked after reset

  logic clk;
  logic rst_n;

  // INPUTS
  tlp_beat_t [NumPorts-1:0] link_rx;
  logic [NumPorts-1:0] link_tx_ready;
  fc_limit_t [NumPorts-1:0] link_fc_limit;
  logic [NumPorts-1:0] link_up;
  logic [NumChannels-1:0] mem_awready;
  logic [NumChannels-1:0] mem_wready;
  logic [NumChannels-1:0] mem_bvalid;
  logic [NumChannels-1:0][MemIdWidth-1:0] mem_bid;
  axi_resp_e [NumChannels-1:0] mem_bresp;
  logic [NumChannels-1:0] mem_arready;
  logic [NumChannels-1:0] mem_rvalid;
  logic [NumChannels-1:0][MemIdWidth-1:0] mem_rid;
  axi_r_t [NumChannels-1:0] mem_r;
  logic cpu_awvalid;
  logic [CpuIdWidth-1:0] cpu_awid;
  axi_ax_t cpu_aw;
  logic cpu_wvalid;
  axi_w_t cpu_w;
  logic cpu_bready;
  logic cpu_arvalid;
  logic [CpuIdWidth-1:0] cpu_arid;
  axi_ax_t cpu_ar;
  logic cpu_rready;
  logic dbl_awready;
  logic dbl_wready;
  logic dbl_bvalid;
  axi_resp_e dbl_bresp;
  apb_req_t apb_req;

  // OUTPUTS
  tlp_beat_t [NumPorts-1:0] link_tx;
  fc_return_t [NumPorts-1:0] link_fc_return;
  logic [NumPorts-1:0] link_disable;
  logic [NumChannels-1:0] mem_awvalid;
  logic [NumChannels-1:0][MemIdWidth-1:0] mem_awid;
  axi_ax_t [NumChannels-1:0] mem_aw;
  logic [NumChannels-1:0] mem_wvalid;
  axi_w_t [NumChannels-1:0] mem_w;
  logic [NumChannels-1:0] mem_bready;
  logic [NumChannels-1:0] mem_arvalid;
  logic [NumChannels-1:0][MemIdWidth-1:0] mem_arid;
  axi_ax_t [NumChannels-1:0] mem_ar;
  logic [NumChannels-1:0] mem_rready;
  logic cpu_awready;
  logic cpu_wready;
  logic cpu_bvalid;
  logic [CpuIdWidth-1:0] cpu_bid;
  axi_resp_e cpu_bresp;
  logic cpu_arready;
  logic cpu_rvalid;
  logic [CpuIdWidth-1:0] cpu_rid;
  axi_r_t cpu_r;
  logic dbl_awvalid;
  axi_ax_t dbl_aw;
  pcie_id_t dbl_awuser;
  logic dbl_wvalid;
  axi_w32_t dbl_w;
  logic dbl_bready;
  apb_rsp_t apb_rsp;
  logic irq_error;
  logic irq_contain;
  logic irq_event;
  logic [3:0] intx;

  cal_top dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .link_rx_i      (link_rx),
      .link_tx_o      (link_tx),
      .link_tx_ready_i(link_tx_ready),
      .link_fc_limit_i(link_fc_limit),
      .link_fc_return_o(link_fc_return),
      .link_up_i      (link_up),
      .link_disable_o (link_disable),
      .mem_awvalid_o  (mem_awvalid),
      .mem_awready_i  (mem_awready),
      .mem_awid_o     (mem_awid),
      .mem_aw_o       (mem_aw),
      .mem_wvalid_o   (mem_wvalid),
      .mem_wready_i   (mem_wready),
      .mem_w_o        (mem_w),
      .mem_bvalid_i   (mem_bvalid),
      .mem_bready_o   (mem_bready),
      .mem_bid_i      (mem_bid),
      .mem_bresp_i    (mem_bresp),
      .mem_arvalid_o  (mem_arvalid),
      .mem_arready_i  (mem_arready),
      .mem_arid_o     (mem_arid),
      .mem_ar_o       (mem_ar),
      .mem_rvalid_i   (mem_rvalid),
      .mem_rready_o   (mem_rready),
      .mem_rid_i      (mem_rid),
      .mem_r_i        (mem_r),
      .cpu_awvalid_i  (cpu_awvalid),
      .cpu_awready_o  (cpu_awready),
      .cpu_awid_i     (cpu_awid),
      .cpu_aw_i       (cpu_aw),
      .cpu_wvalid_i   (cpu_wvalid),
      .cpu_wready_o   (cpu_wready),
      .cpu_w_i        (cpu_w),
      .cpu_bvalid_o   (cpu_bvalid),
      .cpu_bready_i   (cpu_bready),
      .cpu_bid_o      (cpu_bid),
      .cpu_bresp_o    (cpu_bresp),
      .cpu_arvalid_i  (cpu_arvalid),
      .cpu_arready_o  (cpu_arready),
      .cpu_arid_i     (cpu_arid),
      .cpu_ar_i       (cpu_ar),
      .cpu_rvalid_o   (cpu_rvalid),
      .cpu_rready_i   (cpu_rready),
      .cpu_rid_o      (cpu_rid),
      .cpu_r_o        (cpu_r),
      .dbl_awvalid_o  (dbl_awvalid),
      .dbl_awready_i  (dbl_awready),
      .dbl_aw_o       (dbl_aw),
      .dbl_awuser_o   (dbl_awuser),
      .dbl_wvalid_o   (dbl_wvalid),
      .dbl_wready_i   (dbl_wready),
      .dbl_w_o        (dbl_w),
      .dbl_bvalid_i   (dbl_bvalid),
      .dbl_bready_o   (dbl_bready),
      .dbl_bresp_i    (dbl_bresp),
      .apb_i          (apb_req),
      .apb_o          (apb_rsp),
      .irq_error_o    (irq_error),
      .irq_contain_o  (irq_contain),
      .irq_event_o    (irq_event),
      .intx_o         (intx)
  );

  // CONTROL OUTPUTS
  // Valids, readies, credit returns, link controls and interrupts. Payloads
  // may stay unknown until their valid is set.
  function automatic bit control_known();
    bit known = 1'b1;
    for (int port = 0; port < NumPorts; port++) begin
      known &= !$isunknown({link_tx[port].valid, link_fc_return[port]});
    end
    known &= !$isunknown({link_disable, mem_awvalid, mem_wvalid, mem_bready, mem_arvalid,
                          mem_rready});
    known &= !$isunknown({cpu_awready, cpu_wready, cpu_bvalid, cpu_arready, cpu_rvalid});
    known &= !$isunknown({dbl_awvalid, dbl_wvalid, dbl_bready});
    known &= !$isunknown({apb_rsp.pready, apb_rsp.pslverr});
    known &= !$isunknown({irq_error, irq_contain, irq_event, intx});
    return known;
  endfunction

  initial clk = 1'b0;
  always #1389 clk = ~clk;

  initial begin
    automatic int unsigned unknown_cycles = 0;

    // Every input is held idle and known, and the links are down
    link_rx = '0;
    link_tx_ready = '0;
    link_fc_limit = '0;
    link_up = '0;
    mem_awready = '0;
    mem_wready = '0;
    mem_bvalid = '0;
    mem_bid = '0;
    mem_bresp = axi_resp_e'('0);
    mem_arready = '0;
    mem_rvalid = '0;
    mem_rid = '0;
    mem_r = '0;
    cpu_awvalid = 1'b0;
    cpu_awid = '0;
    cpu_aw = '0;
    cpu_wvalid = 1'b0;
    cpu_w = '0;
    cpu_bready = 1'b0;
    cpu_arvalid = 1'b0;
    cpu_arid = '0;
    cpu_ar = '0;
    cpu_rready = 1'b0;
    dbl_awready = 1'b0;
    dbl_wready = 1'b0;
    dbl_bvalid = 1'b0;
    dbl_bresp = axi_resp_e'('0);
    apb_req = '0;

    rst_n = 1'b0;
    for (int unsigned cycle = 0; cycle < ResetCycles; cycle++) begin
      @(negedge clk);
      if (cycle >= CheckFrom && !control_known()) begin
        unknown_cycles++;
      end
    end
    rst_n = 1'b1;

    repeat (RunCycles) begin
      @(negedge clk);
      if (!control_known()) begin
        unknown_cycles++;
      end
    end

    if (unknown_cycles != 0) begin
      $error("control outputs unknown in %0d of %0d checked cycles", unknown_cycles,
             ResetCycles - CheckFrom + RunCycles);
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
