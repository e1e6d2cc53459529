// Cover points of the top-level test plan, bound into the design.

// TOP-LEVEL PORTS
module cal_top_covers
  import cal_pkg::*;
#(
  parameter int unsigned NumPorts = 8,
  parameter int unsigned NumChannels = 6
) (
  input logic                                   clk_i,
  input logic                                   rst_ni,
  input tlp_beat_t  [   NumPorts-1:0]           link_tx_o,
  input logic       [   NumPorts-1:0]           link_tx_ready_i,
  input logic       [   NumPorts-1:0]           link_disable_o,
  input logic       [NumChannels-1:0]           mem_awvalid_o,
  input logic       [NumChannels-1:0]           mem_awready_i,
  input axi_ax_t    [NumChannels-1:0]           mem_aw_o,
  input logic       [NumChannels-1:0]           mem_wvalid_o,
  input logic       [NumChannels-1:0]           mem_wready_i,
  input axi_w_t     [NumChannels-1:0]           mem_w_o,
  input logic       [NumChannels-1:0]           mem_bvalid_i,
  input logic       [NumChannels-1:0]           mem_bready_o,
  input logic       [NumChannels-1:0]           mem_arvalid_o,
  input logic       [NumChannels-1:0]           mem_arready_i,
  input logic                                   cpu_arvalid_i,
  input logic                                   cpu_arready_o,
  input axi_ax_t                                cpu_ar_i,
  input logic                                   cpu_rvalid_o,
  input logic                                   cpu_rready_i,
  input axi_r_t                                 cpu_r_o,
  input logic                                   dbl_awvalid_o,
  input logic                                   dbl_awready_i,
  input logic       [            3:0]           intx_o
);

  // HOST WRITES AND READS, PER CHANNEL
  logic [NumChannels-1:0] w_first_q;  // next W beat starts a burst
  logic [NumChannels-1:0] b_since_msi_q;  // a B came back since the last doorbell write

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_first_q <= '1;
      b_since_msi_q <= '0;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        if (mem_wvalid_o[c] && mem_wready_i[c]) w_first_q[c] <= mem_w_o[c].last;
      end
      if (dbl_awvalid_o && dbl_awready_i) b_since_msi_q <= '0;
      else b_since_msi_q <= b_since_msi_q | (mem_bvalid_i & mem_bready_o);
    end
  end

  // One named block per channel, because Verilator merges the points of a
  // generate loop's iterations into one
`define CAL_CHANNEL_COVERS(chan) \
  if (NumChannels > chan) begin : g_chan``chan \
    c_write : cover property (@(posedge clk_i) disable iff (!rst_ni) \
      mem_awvalid_o[chan] && mem_awready_i[chan]); \
    c_read : cover property (@(posedge clk_i) disable iff (!rst_ni) \
      mem_arvalid_o[chan] && mem_arready_i[chan]); \
  end

  `CAL_CHANNEL_COVERS(0)
  `CAL_CHANNEL_COVERS(1)
  `CAL_CHANNEL_COVERS(2)
  `CAL_CHANNEL_COVERS(3)
  `CAL_CHANNEL_COVERS(4)
  `CAL_CHANNEL_COVERS(5)

`undef CAL_CHANNEL_COVERS

  // BURSTS AND STROBES
  logic aw_one_beat;
  logic aw_17_beats;
  logic aw_held;
  logic w_first_partial;
  logic w_last_partial;

  always_comb begin
    aw_one_beat = 1'b0;
    aw_17_beats = 1'b0;
    aw_held = 1'b0;
    w_first_partial = 1'b0;
    w_last_partial = 1'b0;
    for (int c = 0; c < NumChannels; c++) begin
      if (mem_awvalid_o[c] && mem_awready_i[c]) begin
        if (mem_aw_o[c].len == 8'd0) aw_one_beat = 1'b1;
        if (mem_aw_o[c].len == 8'd16) aw_17_beats = 1'b1;
      end
      if (mem_awvalid_o[c] && !mem_awready_i[c]) aw_held = 1'b1;
      if (mem_wvalid_o[c] && mem_wready_i[c]) begin
        if (w_first_q[c] && !mem_w_o[c].strb[0] && mem_w_o[c].strb != '0) w_first_partial = 1'b1;
        if (mem_w_o[c].last && !mem_w_o[c].strb[StrbWidth-1] && mem_w_o[c].strb != '0) begin
          w_last_partial = 1'b1;
        end
      end
    end
  end

  c_write_one_beat : cover property (@(posedge clk_i) disable iff (!rst_ni) aw_one_beat);
  c_write_17_beats : cover property (@(posedge clk_i) disable iff (!rst_ni) aw_17_beats);
  c_write_aw_held : cover property (@(posedge clk_i) disable iff (!rst_ni) aw_held);
  c_write_first_partial : cover property (@(posedge clk_i) disable iff (!rst_ni) w_first_partial);
  c_write_last_partial : cover property (@(posedge clk_i) disable iff (!rst_ni) w_last_partial);

  // A doorbell write after a B on every channel since the previous one
  c_msi_after_every_channel : cover property (@(posedge clk_i) disable iff (!rst_ni)
    dbl_awvalid_o && dbl_awready_i && (&b_since_msi_q));

  // COMPLETIONS AND STALLS AT THE LINKS
  logic cpl_split;
  logic cpl_ur;
  logic tx_held;

  always_comb begin
    tlp_dw0_t     dw0;
    tlp_cpl_dw1_t dw1;
    cpl_split = 1'b0;
    cpl_ur = 1'b0;
    tx_held = 1'b0;
    for (int p = 0; p < NumPorts; p++) begin
      dw0 = tlp_dw0_t'(link_tx_o[p].hdr[0]);
      dw1 = tlp_cpl_dw1_t'(link_tx_o[p].hdr[1]);
      if (link_tx_o[p].valid && link_tx_o[p].sop && link_tx_ready_i[p]
          && dw0.tlp_type == 5'b01010) begin
        if (dw0.fmt == FmtData3Dw && 32'(dw1.byte_count) > 32'(dw0.length) * 4) cpl_split = 1'b1;
        if (dw0.fmt == FmtNoData3Dw && dw1.status == CplUr) cpl_ur = 1'b1;
      end
      if (link_tx_o[p].valid && !link_tx_ready_i[p]) tx_held = 1'b1;
    end
  end

  c_cpl_split : cover property (@(posedge clk_i) disable iff (!rst_ni) cpl_split);
  c_cpl_ur : cover property (@(posedge clk_i) disable iff (!rst_ni) cpl_ur);
  c_tx_held : cover property (@(posedge clk_i) disable iff (!rst_ni) tx_held);
  c_link_disable : cover property (@(posedge clk_i) disable iff (!rst_ni) $rose(|link_disable_o));

  // CPU PATH
  c_cpu_read_burst : cover property (@(posedge clk_i) disable iff (!rst_ni)
    cpu_arvalid_i && cpu_arready_o && cpu_ar_i.len != 8'd0);
  c_cpu_read_slverr : cover property (@(posedge clk_i) disable iff (!rst_ni)
    cpu_rvalid_o && cpu_rready_i && cpu_r_o.resp == AxiRespSlvErr);

  // LEGACY INTERRUPTS
  c_intx : cover property (@(posedge clk_i) disable iff (!rst_ni) intx_o != '0);

  // Reset while writes stream; no disable, because reset is the event
  c_reset_mid_traffic : cover property (@(posedge clk_i) (|mem_wvalid_o) ##1 !rst_ni);

endmodule

// CONTAINMENT, ONE PORT
module cal_contain_covers
  import cal_pkg::*;
(
  input logic       clk_i,
  input logic       rst_ni,
  input port_ctl_t  ctl_o,
  input logic       contain_o,
  input err_type_e  cause_o
);

  c_cause_malformed : cover property (@(posedge clk_i) disable iff (!rst_ni)
    contain_o && cause_o == ErrMalformed);
  c_cause_overflow : cover property (@(posedge clk_i) disable iff (!rst_ni)
    contain_o && cause_o == ErrOverflow);
  c_cause_poisoned : cover property (@(posedge clk_i) disable iff (!rst_ni)
    contain_o && cause_o == ErrPoisoned);
  c_cause_src_valid : cover property (@(posedge clk_i) disable iff (!rst_ni)
    contain_o && cause_o == ErrSrcValid);
  c_cause_nonfatal : cover property (@(posedge clk_i) disable iff (!rst_ni)
    contain_o && cause_o == ErrMsgNonFatal);
  c_cause_fatal : cover property (@(posedge clk_i) disable iff (!rst_ni)
    contain_o && cause_o == ErrMsgFatal);
  c_cause_link_down : cover property (@(posedge clk_i) disable iff (!rst_ni)
    contain_o && cause_o == ErrLinkDown);
  c_cause_egress_stall : cover property (@(posedge clk_i) disable iff (!rst_ni)
    contain_o && cause_o == ErrEgressStall);
  c_drained : cover property (@(posedge clk_i) disable iff (!rst_ni)
    ctl_o.state == PortDrained);

endmodule

// EVENT LOG
module cal_event_covers
  import cal_pkg::*;
#(
  parameter int unsigned NumPorts = 8
) (
  input logic                                 clk_i,
  input logic                                 rst_ni,
  input logic [NumPorts-1:0][NumErrTypes-1:0] new_error_i
);

  logic [NumPorts-1:0] port_error;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) port_error[p] = new_error_i[p] != '0;
  end

  c_errors_same_cycle : cover property (@(posedge clk_i) disable iff (!rst_ni)
    $countones(port_error) > 1);

endmodule

// HOST WRITE FENCE, ONE PORT
module cal_fence_covers #(
  parameter int unsigned NumDest = 14,
  parameter int unsigned NumSnap = 2
) (
  input logic               clk_i,
  input logic               rst_ni,
  input logic [NumDest-1:0] room_o,
  input logic [NumSnap-1:0] snap_take_i,
  input logic [NumSnap-1:0] snap_met_o
);

  c_outstanding_limit : cover property (@(posedge clk_i) disable iff (!rst_ni) !(&room_o));
  c_snapshot_waits : cover property (@(posedge clk_i) disable iff (!rst_ni)
    |(snap_take_i & ~snap_met_o));

endmodule

// CAM COMMIT DURING LOOKUPS
module cal_cam_covers #(
  parameter int unsigned NumPorts = 8
) (
  input logic                clk_i,
  input logic                rst_ni,
  input logic [NumPorts-1:0] gnt_o,
  input logic                version_o
);

  c_commit_in_lookup : cover property (@(posedge clk_i) disable iff (!rst_ni)
    (|gnt_o) && $changed(version_o));

endmodule

bind cal_top cal_top_covers #(
  .NumPorts(NumPorts),
  .NumChannels(NumChannels)
) u_cover (
  .clk_i(clk_i),
  .rst_ni(rst_ni),
  .link_tx_o(link_tx_o),
  .link_tx_ready_i(link_tx_ready_i),
  .link_disable_o(link_disable_o),
  .mem_awvalid_o(mem_awvalid_o),
  .mem_awready_i(mem_awready_i),
  .mem_aw_o(mem_aw_o),
  .mem_wvalid_o(mem_wvalid_o),
  .mem_wready_i(mem_wready_i),
  .mem_w_o(mem_w_o),
  .mem_bvalid_i(mem_bvalid_i),
  .mem_bready_o(mem_bready_o),
  .mem_arvalid_o(mem_arvalid_o),
  .mem_arready_i(mem_arready_i),
  .cpu_arvalid_i(cpu_arvalid_i),
  .cpu_arready_o(cpu_arready_o),
  .cpu_ar_i(cpu_ar_i),
  .cpu_rvalid_o(cpu_rvalid_o),
  .cpu_rready_i(cpu_rready_i),
  .cpu_r_o(cpu_r_o),
  .dbl_awvalid_o(dbl_awvalid_o),
  .dbl_awready_i(dbl_awready_i),
  .intx_o(intx_o)
);

bind cal_err_contain cal_contain_covers u_cover (
  .clk_i(clk_i),
  .rst_ni(rst_ni),
  .ctl_o(ctl_o),
  .contain_o(contain_o),
  .cause_o(cause_o)
);

bind cal_err_event cal_event_covers #(
  .NumPorts(NumPorts)
) u_cover (
  .clk_i(clk_i),
  .rst_ni(rst_ni),
  .new_error_i(new_error_i)
);

bind cal_order_fence cal_fence_covers #(
  .NumDest(NumDest),
  .NumSnap(NumSnap)
) u_cover (
  .clk_i(clk_i),
  .rst_ni(rst_ni),
  .room_o(room_o),
  .snap_take_i(snap_take_i),
  .snap_met_o(snap_met_o)
);

bind cal_p2pcam cal_cam_covers #(
  .NumPorts(NumPorts)
) u_cover (
  .clk_i(clk_i),
  .rst_ni(rst_ni),
  .gnt_o(gnt_o),
  .version_o(version_o)
);
