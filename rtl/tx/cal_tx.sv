// Interface stub of cal_tx; its function is not built yet, and every output is held inactive.
module cal_tx
  import cal_pkg::*;
#(
  parameter build_e Build = BuildLarge,
  parameter int unsigned PortIndex = 0
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  cal_cfg_t cfg_i,
  input  port_ctl_t ctl_i,
  input  logic link_up_i,
  input  fc_limit_t fc_limit_i,
  input  logic [2:0] head_valid_i,
  input  egr_entry_t [2:0] head_i,
  output logic [2:0] pop_o,
  output egr_data_rd_t data_rd_o,
  input  logic [DataWidth-1:0] data_i,
  output tlp_beat_t link_tx_o,
  input  logic link_tx_ready_i,
  output logic progress_o,
  output logic waiting_o
);

  assign pop_o = '0;
  assign data_rd_o = '0;
  assign link_tx_o = '0;
  assign progress_o = '0;
  assign waiting_o = '0;

endmodule
