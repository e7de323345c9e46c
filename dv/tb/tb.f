dv/tb/tb_pkg.sv
dv/common/tb_apb_master.sv
dv/common/tb_clock_reset.sv
dv/tb/tb_axis_source.sv
dv/tb/tb_axis_sink.sv
dv/tb/tb_scoreboard.sv
dv/tb/tb_status_wait.sv
dv/tb/tb_host.sv
dv/tb/tb_w_monitor.sv
dv/tb/tb_perf_monitor.sv
dv/tb/tb_top.sv
