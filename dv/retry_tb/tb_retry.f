+incdir+dv/common
dv/tb/tb_pkg.sv
dv/common/tb_apb_master.sv
dv/common/tb_clock_reset.sv
dv/retry_tb/tb_retry_pkg.sv
dv/retry_tb/tb_retry_source.sv
dv/retry_tb/tb_retry_sink.sv
dv/retry_tb/tb_retry_host.sv
dv/retry_tb/tb_retry_ram_probe.sv
dv/retry_tb/tb_retry_ram_monitor.sv
dv/retry_tb/tb_retry_random_start.sv
dv/retry_tb/tb_retry_top.sv
