+incdir+dv/gate
dv/gate/tb_retry_reset_x.sv
