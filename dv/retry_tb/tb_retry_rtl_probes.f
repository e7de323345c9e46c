dv/retry_tb/tb_retry_idle_probe.sv
