// Interface stub of cal_time; its function is not built yet, and every output is held inactive.
module cal_time
  import cal_pkg::*;
(
  input  logic clk_i,
  input  logic rst_ni,
  input  event_t err_event_i,
  input  event_t msi_event_i,
  output logic div_valid_o,
  output logic [63:0] div_cycles_o,
  input  logic div_valid_i,
  input  logic [66:0] div_ns_i,
  output logic tick_250ns_o,
  input  regbus_req_t reg_req_i,
  output regbus_rsp_t reg_rsp_o,
  output logic irq_event_o
);

  assign div_valid_o = '0;
  assign div_cycles_o = '0;
  assign tick_250ns_o = '0;
  assign reg_rsp_o = '0;
  assign irq_event_o = '0;

endmodule
