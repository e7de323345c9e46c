+incdir+dv/common
dv/tb/tb_pkg.sv
dv/common/tb_apb_master.sv
dv/common/tb_clock_reset.sv
dv/det_tb/tb_det_pkg.sv
dv/det_tb/tb_det_source.sv
dv/det_tb/tb_det_sink.sv
dv/det_tb/tb_det_host.sv
dv/det_tb/tb_det_scoreboard.sv
dv/det_tb/tb_det_stage_monitor.sv
dv/det_tb/tb_det_ram_probe.sv
dv/det_tb/tb_det_stall_monitor.sv
dv/det_tb/tb_det_random_start.sv
dv/det_tb/tb_det_top.sv
