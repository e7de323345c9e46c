dv/tb/tb_pkg.sv
dv/common/tb_apb_master.sv
dv/det_chain/tb_det_chain.sv
