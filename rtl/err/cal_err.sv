// Interface stub of cal_err; its function is not built yet, and every output is held inactive.
module cal_err
  import cal_pkg::*;
#(
  parameter build_e Build = BuildLarge,
  localparam int unsigned NumPorts = build_ports(Build)
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  cal_cfg_t cfg_i,
  input  logic [NumPorts-1:0] link_up_i,
  output logic [NumPorts-1:0] link_disable_o,
  output port_ctl_t [NumPorts-1:0] ctl_o,
  input  err_report_t [NumPorts-1:0] rx_err_i,
  input  err_report_t [NumPorts-1:0] order_err_i,
  input  err_report_t dwr_err_i,
  input  err_report_t drd_err_i,
  input  err_report_t outb_err_i,
  input  logic [NumPorts-1:0] rx_syn_valid_i,
  output logic [NumPorts-1:0] rx_syn_ready_o,
  input  syn_cpl_t [NumPorts-1:0] rx_syn_i,
  input  logic [NumPorts-1:0] order_syn_valid_i,
  output logic [NumPorts-1:0] order_syn_ready_o,
  input  syn_cpl_t [NumPorts-1:0] order_syn_i,
  input  logic drd_syn_valid_i,
  output logic drd_syn_ready_o,
  input  syn_cpl_t drd_syn_i,
  output logic [NumPorts-1:0] syn_valid_o,
  input  logic [NumPorts-1:0] syn_ready_i,
  output syn_cpl_t [NumPorts-1:0] syn_o,
  input  logic [NumPorts-1:0] intx_valid_i,
  input  intx_update_t [NumPorts-1:0] intx_i,
  output logic [3:0] intx_o,
  input  logic [NumPorts-1:0] tx_progress_i,
  input  logic [NumPorts-1:0] tx_waiting_i,
  output event_t event_o,
  input  regbus_req_t reg_req_i,
  output regbus_rsp_t reg_rsp_o,
  output logic irq_error_o,
  output logic irq_contain_o
);

  assign link_disable_o = '0;
  assign ctl_o = '0;
  assign rx_syn_ready_o = '0;
  assign order_syn_ready_o = '0;
  assign drd_syn_ready_o = '0;
  assign syn_valid_o = '0;
  assign syn_o = '0;
  assign intx_o = '0;
  assign event_o = '0;
  assign reg_rsp_o = '0;
  assign irq_error_o = '0;
  assign irq_contain_o = '0;

endmodule
