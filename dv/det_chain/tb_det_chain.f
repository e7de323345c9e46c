dv/det_chain/tb_det_chain_host.sv
dv/det_chain/tb_det_chain.sv
