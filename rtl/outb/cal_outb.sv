// Interface stub of cal_outb; its function is not built yet, and every output is held inactive.
module cal_outb
  import cal_pkg::*;
#(
  parameter build_e Build = BuildLarge,
  parameter int unsigned CpuIdWidth = 8,
  localparam int unsigned NumPorts = build_ports(Build)
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  cal_cfg_t cfg_i,
  input  port_ctl_t [NumPorts-1:0] ctl_i,
  input  logic tick_i,
  input  logic cpu_awvalid_i,
  output logic cpu_awready_o,
  input  logic [CpuIdWidth-1:0] cpu_awid_i,
  input  axi_ax_t cpu_aw_i,
  input  logic cpu_wvalid_i,
  output logic cpu_wready_o,
  input  axi_w_t cpu_w_i,
  output logic cpu_bvalid_o,
  input  logic cpu_bready_i,
  output logic [CpuIdWidth-1:0] cpu_bid_o,
  output axi_resp_e cpu_bresp_o,
  input  logic cpu_arvalid_i,
  output logic cpu_arready_o,
  input  logic [CpuIdWidth-1:0] cpu_arid_i,
  input  axi_ax_t cpu_ar_i,
  output logic cpu_rvalid_o,
  input  logic cpu_rready_i,
  output logic [CpuIdWidth-1:0] cpu_rid_o,
  output axi_r_t cpu_r_o,
  output logic push_valid_o,
  input  logic push_ready_i,
  output egr_beat_t push_o,
  input  logic [NumPorts-1:0] cpl_valid_i,
  output logic [NumPorts-1:0] cpl_ready_o,
  input  egr_beat_t [NumPorts-1:0] cpl_i,
  output cfgbus_req_t cfgbus_req_o,
  input  cfgbus_rsp_t cfgbus_rsp_i,
  output err_report_t err_o
);

  assign cpu_awready_o = '0;
  assign cpu_wready_o = '0;
  assign cpu_bvalid_o = '0;
  assign cpu_bid_o = '0;
  assign cpu_bresp_o = AxiRespOkay;
  assign cpu_arready_o = '0;
  assign cpu_rvalid_o = '0;
  assign cpu_rid_o = '0;
  assign cpu_r_o = '0;
  assign push_valid_o = '0;
  assign push_o = '0;
  assign cpl_ready_o = '0;
  assign cfgbus_req_o = '0;
  assign err_o = '0;

endmodule
