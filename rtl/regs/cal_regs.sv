// Interface stub of cal_regs; its function is not built yet, and every output is held inactive.
module cal_regs
  import cal_pkg::*;
#(
  parameter build_e Build = BuildLarge
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  apb_req_t apb_i,
  output apb_rsp_t apb_o,
  output cal_cfg_t cfg_o,
  output regbus_req_t reg_req_o,
  input  regbus_rsp_t cam_rsp_i,
  input  regbus_rsp_t err_rsp_i,
  input  regbus_rsp_t time_rsp_i,
  input  cfgbus_req_t cfgbus_req_i,
  output cfgbus_rsp_t cfgbus_rsp_o
);

  assign apb_o = '0;
  assign cfg_o = '0;
  assign reg_req_o = '0;
  assign cfgbus_rsp_o = '0;

endmodule
