// Interface stub of cal_drd; its function is not built yet, and every output is held inactive.
module cal_drd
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
  input  logic tick_i,
  input  logic [NumPorts-1:0] rd_req_valid_i,
  output logic [NumPorts-1:0] rd_req_ready_o,
  input  rd_req_t [NumPorts-1:0] rd_req_i,
  input  logic [NumPorts-1:0] peer_chk_valid_i,
  output logic [NumPorts-1:0] peer_chk_ready_o,
  input  peer_cpl_chk_t [NumPorts-1:0] peer_chk_i,
  output logic [NumPorts-1:0] peer_rsp_valid_o,
  output peer_cpl_rsp_t [NumPorts-1:0] peer_rsp_o,
  output logic [NumChannels-1:0] mem_arvalid_o,
  input  logic [NumChannels-1:0] mem_arready_i,
  output logic [NumChannels-1:0][MemIdWidth-1:0] mem_arid_o,
  output axi_ax_t [NumChannels-1:0] mem_ar_o,
  input  logic [NumChannels-1:0] mem_rvalid_i,
  output logic [NumChannels-1:0] mem_rready_o,
  input  logic [NumChannels-1:0][MemIdWidth-1:0] mem_rid_i,
  input  axi_r_t [NumChannels-1:0] mem_r_i,
  output logic [NumPorts-1:0] push_valid_o,
  input  logic [NumPorts-1:0] push_ready_i,
  output egr_beat_t [NumPorts-1:0] push_o,
  output logic syn_valid_o,
  input  logic syn_ready_i,
  output syn_cpl_t syn_o,
  output err_report_t err_o
);

  assign rd_req_ready_o = '0;
  assign peer_chk_ready_o = '0;
  assign peer_rsp_valid_o = '0;
  assign peer_rsp_o = '0;
  assign mem_arvalid_o = '0;
  assign mem_arid_o = '0;
  assign mem_ar_o = '0;
  assign mem_rready_o = '0;
  assign push_valid_o = '0;
  assign push_o = '0;
  assign syn_valid_o = '0;
  assign syn_o = '0;
  assign err_o = '0;

endmodule
