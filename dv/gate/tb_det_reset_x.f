+incdir+dv/gate
dv/gate/tb_det_reset_x.sv
