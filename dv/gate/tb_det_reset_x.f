dv/gate/tb_det_reset_x.sv
