// Interface stub of cal_route; its function is not built yet, and every output is held inactive.
module cal_route
  import cal_pkg::*;
#(
  parameter build_e Build = BuildLarge,
  parameter int unsigned PortIndex = 0
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  cal_cfg_t cfg_i,
  input  port_ctl_t ctl_i,
  input  logic req_valid_i,
  output logic req_ready_o,
  input  rx_route_req_t req_i,
  output logic wb_valid_o,
  output rx_route_wb_t wb_o,
  output logic div_valid_o,
  output logic [PageWidth-1:0] div_page_o,
  input  logic div_chan_valid_i,
  input  logic [2:0] div_chan_i,
  input  logic div_quot_valid_i,
  input  logic [PageWidth-1:0] div_quot_i,
  output cam_req_t cam_req_o,
  input  logic cam_gnt_i,
  input  cam_rsp_t cam_rsp_i,
  input  logic cam_version_i
);

  assign req_ready_o = '0;
  assign wb_valid_o = '0;
  assign wb_o = '0;
  assign div_valid_o = '0;
  assign div_page_o = '0;
  assign cam_req_o = '0;

endmodule
