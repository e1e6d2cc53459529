// Interface stub of cal_rx; its function is not built yet, and every output is held inactive.
module cal_rx
  import cal_pkg::*;
#(
  parameter build_e Build = BuildLarge,
  parameter int unsigned PortIndex = 0
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  tlp_beat_t link_rx_i,
  input  logic link_up_i,
  output fc_return_t fc_return_o,
  input  cal_cfg_t cfg_i,
  input  port_ctl_t ctl_i,
  output logic route_valid_o,
  input  logic route_ready_i,
  output rx_route_req_t route_req_o,
  input  logic route_wb_valid_i,
  input  rx_route_wb_t route_wb_i,
  output logic [2:0] head_valid_o,
  output rx_entry_t [2:0] head_o,
  input  logic [2:0] pop_i,
  input  rx_data_rd_t p_rd_i,
  output logic [DataWidth-1:0] p_data_o,
  input  rx_data_rd_t cpl_rd_i,
  output logic [DataWidth-1:0] cpl_data_o,
  output logic [1:0] cam_inuse_o,
  output err_report_t err_o,
  output logic syn_valid_o,
  input  logic syn_ready_i,
  output syn_cpl_t syn_o
);

  assign fc_return_o = '0;
  assign route_valid_o = '0;
  assign route_req_o = '0;
  assign head_valid_o = '0;
  assign head_o = '0;
  assign p_data_o = '0;
  assign cpl_data_o = '0;
  assign cam_inuse_o = '0;
  assign err_o = '0;
  assign syn_valid_o = '0;
  assign syn_o = '0;

endmodule
