// Interface stub of cal_p2pcam; its function is not built yet, and every output is held inactive.
module cal_p2pcam
  import cal_pkg::*;
#(
  parameter build_e Build = BuildLarge,
  localparam int unsigned NumPorts = build_ports(Build)
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  cam_req_t [NumPorts-1:0] req_i,
  output logic [NumPorts-1:0] gnt_o,
  output cam_rsp_t [NumPorts-1:0] rsp_o,
  output logic version_o,
  input  logic [NumPorts-1:0][1:0] inuse_i,
  input  regbus_req_t reg_req_i,
  output regbus_rsp_t reg_rsp_o
);

  assign gnt_o = '0;
  assign rsp_o = '0;
  assign version_o = '0;
  assign reg_rsp_o = '0;

endmodule
