+incdir+rtl
rtl/tsr_retry_datapath.v
rtl/sva/tsr_retry_datapath_sva.sv
dv/retry_dp/tb_retry_datapath.sv
