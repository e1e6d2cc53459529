// Interface stub of cal_order; its function is not built yet, and every output is held inactive.
module cal_order
  import cal_pkg::*;
#(
  parameter build_e Build = BuildLarge,
  localparam int unsigned NumPorts = build_ports(Build)
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  cal_cfg_t cfg_i,
  input  port_ctl_t [NumPorts-1:0] ctl_i,
  input  logic [NumPorts-1:0][2:0] rx_head_valid_i,
  input  rx_entry_t [NumPorts-1:0][2:0] rx_head_i,
  output logic [NumPorts-1:0][2:0] rx_pop_o,
  output rx_data_rd_t [NumPorts-1:0] rx_p_rd_o,
  input  logic [NumPorts-1:0][DataWidth-1:0] rx_p_data_i,
  output rx_data_rd_t [NumPorts-1:0] rx_cpl_rd_o,
  input  logic [NumPorts-1:0][DataWidth-1:0] rx_cpl_data_i,
  output logic [NumPorts-1:0] host_wr_valid_o,
  input  logic [NumPorts-1:0] host_wr_ready_i,
  output host_wr_t [NumPorts-1:0] host_wr_o,
  input  rx_data_rd_t [NumPorts-1:0] dwr_data_rd_i,
  output logic [NumPorts-1:0][DataWidth-1:0] dwr_data_o,
  output logic [NumPorts-1:0] msi_valid_o,
  input  logic [NumPorts-1:0] msi_ready_i,
  output msi_req_t [NumPorts-1:0] msi_o,
  input  logic [NumPorts-1:0][NumWriteDest-1:0] wr_done_i,
  output logic [NumPorts-1:0] rd_req_valid_o,
  input  logic [NumPorts-1:0] rd_req_ready_i,
  output rd_req_t [NumPorts-1:0] rd_req_o,
  output logic [NumPorts-1:0] peer_chk_valid_o,
  input  logic [NumPorts-1:0] peer_chk_ready_i,
  output peer_cpl_chk_t [NumPorts-1:0] peer_chk_o,
  input  logic [NumPorts-1:0] peer_rsp_valid_i,
  input  peer_cpl_rsp_t [NumPorts-1:0] peer_rsp_i,
  output logic [NumPorts-1:0] cpu_cpl_valid_o,
  input  logic [NumPorts-1:0] cpu_cpl_ready_i,
  output egr_beat_t [NumPorts-1:0] cpu_cpl_o,
  output err_report_t [NumPorts-1:0] err_o,
  output logic [NumPorts-1:0] syn_valid_o,
  input  logic [NumPorts-1:0] syn_ready_i,
  output syn_cpl_t [NumPorts-1:0] syn_o,
  output logic [NumPorts-1:0] intx_valid_o,
  output intx_update_t [NumPorts-1:0] intx_o,
  input  logic outb_push_valid_i,
  output logic outb_push_ready_o,
  input  egr_beat_t outb_push_i,
  input  logic [NumPorts-1:0] drd_push_valid_i,
  output logic [NumPorts-1:0] drd_push_ready_o,
  input  egr_beat_t [NumPorts-1:0] drd_push_i,
  input  logic [NumPorts-1:0] err_syn_valid_i,
  output logic [NumPorts-1:0] err_syn_ready_o,
  input  syn_cpl_t [NumPorts-1:0] err_syn_i,
  output logic [NumPorts-1:0][2:0] egr_head_valid_o,
  output egr_entry_t [NumPorts-1:0][2:0] egr_head_o,
  input  logic [NumPorts-1:0][2:0] egr_pop_i,
  input  egr_data_rd_t [NumPorts-1:0] egr_rd_i,
  output logic [NumPorts-1:0][DataWidth-1:0] egr_data_o
);

  assign rx_pop_o = '0;
  assign rx_p_rd_o = '0;
  assign rx_cpl_rd_o = '0;
  assign host_wr_valid_o = '0;
  assign host_wr_o = '0;
  assign dwr_data_o = '0;
  assign msi_valid_o = '0;
  assign msi_o = '0;
  assign rd_req_valid_o = '0;
  assign rd_req_o = '0;
  assign peer_chk_valid_o = '0;
  assign peer_chk_o = '0;
  assign cpu_cpl_valid_o = '0;
  assign cpu_cpl_o = '0;
  assign err_o = '0;
  assign syn_valid_o = '0;
  assign syn_o = '0;
  assign intx_valid_o = '0;
  assign intx_o = '0;
  assign outb_push_ready_o = '0;
  assign drd_push_ready_o = '0;
  assign err_syn_ready_o = '0;
  assign egr_head_valid_o = '0;
  assign egr_head_o = '0;
  assign egr_data_o = '0;

endmodule
