// Interface stub of cal_dwr; its function is not built yet, and every output is held inactive.
module cal_dwr
  import cal_pkg::*;
#(
  parameter build_e Build = BuildLarge,
  localparam int unsigned NumPorts = build_ports(Build),
  localparam int unsigned NumChannels = build_channels(Build)
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  cal_cfg_t cfg_i,
  input  port_ctl_t [NumPorts-1:0] ctl_i,
  input  logic [NumPorts-1:0] host_wr_valid_i,
  output logic [NumPorts-1:0] host_wr_ready_o,
  input  host_wr_t [NumPorts-1:0] host_wr_i,
  output rx_data_rd_t [NumPorts-1:0] data_rd_o,
  input  logic [NumPorts-1:0][DataWidth-1:0] data_i,
  input  logic [NumPorts-1:0] msi_valid_i,
  output logic [NumPorts-1:0] msi_ready_o,
  input  msi_req_t [NumPorts-1:0] msi_i,
  output logic [NumPorts-1:0][NumWriteDest-1:0] wr_done_o,
  output logic [NumChannels-1:0] mem_awvalid_o,
  input  logic [NumChannels-1:0] mem_awready_i,
  output logic [NumChannels-1:0][MemIdWidth-1:0] mem_awid_o,
  output axi_ax_t [NumChannels-1:0] mem_aw_o,
  output logic [NumChannels-1:0] mem_wvalid_o,
  input  logic [NumChannels-1:0] mem_wready_i,
  output axi_w_t [NumChannels-1:0] mem_w_o,
  input  logic [NumChannels-1:0] mem_bvalid_i,
  output logic [NumChannels-1:0] mem_bready_o,
  input  logic [NumChannels-1:0][MemIdWidth-1:0] mem_bid_i,
  input  axi_resp_e [NumChannels-1:0] mem_bresp_i,
  output logic dbl_awvalid_o,
  input  logic dbl_awready_i,
  output axi_ax_t dbl_aw_o,
  output pcie_id_t dbl_awuser_o,
  output logic dbl_wvalid_o,
  input  logic dbl_wready_i,
  output axi_w32_t dbl_w_o,
  input  logic dbl_bvalid_i,
  output logic dbl_bready_o,
  input  axi_resp_e dbl_bresp_i,
  output err_report_t err_o,
  output event_t msi_event_o
);

  assign host_wr_ready_o = '0;
  assign data_rd_o = '0;
  assign msi_ready_o = '0;
  assign wr_done_o = '0;
  assign mem_awvalid_o = '0;
  assign mem_awid_o = '0;
  assign mem_aw_o = '0;
  assign mem_wvalid_o = '0;
  assign mem_w_o = '0;
  assign mem_bready_o = '0;
  assign dbl_awvalid_o = '0;
  assign dbl_aw_o = '0;
  assign dbl_awuser_o = '0;
  assign dbl_wvalid_o = '0;
  assign dbl_w_o = '0;
  assign dbl_bready_o = '0;
  assign err_o = '0;
  assign msi_event_o = '0;

endmodule
