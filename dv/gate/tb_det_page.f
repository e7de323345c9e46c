+incdir+dv/common
dv/tb/tb_pkg.sv
dv/det_tb/tb_det_pkg.sv
dv/det_tb/tb_det_source.sv
dv/det_tb/tb_det_sink.sv
dv/common/tb_apb_master.sv
dv/common/tb_clock_reset.sv
dv/det_tb/tb_det_host.sv
dv/det_tb/tb_det_scoreboard.sv
dv/gate/tb_det_page.sv
