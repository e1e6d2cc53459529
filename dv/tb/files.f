+incdir+dv/tests
dv/ref/cal_ref_pkg.sv
dv/ref/cal_scoreboard_pkg.sv
dv/tb/cal_tb_pkg.sv
dv/tb/cal_link_bfm.sv
dv/tb/cal_axi_mem_model.sv
dv/tb/cal_doorbell_model.sv
dv/tb/cal_apb_master.sv
dv/tb/cal_cpu_master.sv
dv/tb/tb_top.sv
